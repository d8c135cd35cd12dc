// =============================================================================
// oq_regs.h : Oiapoque-ROC register map for software
// =============================================================================

#ifndef OQ_REGS_H
#define OQ_REGS_H

// -----------------------------------------------------------------------------
// I2C access
// -----------------------------------------------------------------------------

// 7-bit target address: the upper three bits are fixed, the lower four are
// the chip identifier strapped on i_chip_id
#define OQ_I2C_ADDR_HIGH        0x5u
#define OQ_I2C_ADDR(chip_id)    ((OQ_I2C_ADDR_HIGH << 4) | ((chip_id) & 0xFu))

// -----------------------------------------------------------------------------
// Register addresses
// -----------------------------------------------------------------------------

#define OQ_REG_CHIP_INFO        0x0000u
#define OQ_REG_MODE             0x0001u
#define OQ_REG_LANES            0x0002u
#define OQ_REG_BCR_VALUE        0x0003u
#define OQ_REG_AGE_LIMIT        0x0004u
#define OQ_REG_LOCK_COUNT       0x0005u
#define OQ_REG_UNLOCK_COUNT     0x0006u
#define OQ_REG_TRIGGER_LATENCY  0x0007u
#define OQ_REG_TRIGGER_WINDOW   0x0008u
#define OQ_REG_FORMAT           0x0009u
#define OQ_REG_STATUS           0x0010u

// Aliases of OQ_CNT_FAST_CORRECTED and OQ_CNT_FAST_DROPPED
#define OQ_REG_CORRECTED_LO     0x0020u
#define OQ_REG_CORRECTED_HI     0x0021u
#define OQ_REG_DROPPED_LO       0x0022u
#define OQ_REG_DROPPED_HI       0x0023u

// Test pulses
#define OQ_REG_PULSE_DELAY      0x0200u
#define OQ_REG_PULSE_COUNT      0x0201u
#define OQ_REG_PULSE_WIDTH      0x0202u
#define OQ_REG_PULSE_PERIOD     0x0203u
#define OQ_REG_PULSE_CONTROL    0x0204u
#define OQ_REG_PULSE_STATUS     0x0205u

// Matrix configuration window
#define OQ_REG_MATRIX_COLUMN    0x1000u
#define OQ_REG_MATRIX_STATION   0x1001u
#define OQ_REG_MATRIX_MASK      0x1002u
#define OQ_REG_MATRIX_TP_ENABLE 0x1003u

// Address ranges
#define OQ_RANGE_TRIGGER_FIRST  0x0100u
#define OQ_RANGE_TRIGGER_LAST   0x01FFu
#define OQ_RANGE_PULSE_FIRST    0x0200u
#define OQ_RANGE_PULSE_LAST     0x02FFu
#define OQ_RANGE_MATRIX_FIRST   0x1000u
#define OQ_RANGE_MATRIX_LAST    0x1FFFu
#define OQ_RANGE_COUNTER_FIRST  0x2000u
#define OQ_RANGE_COUNTER_LAST   0x3FFFu

// -----------------------------------------------------------------------------
// Fields
// -----------------------------------------------------------------------------

#define OQ_CHIP_INFO_VERSION_SHIFT    8u
#define OQ_CHIP_INFO_VERSION_MASK     0xFF00u
#define OQ_CHIP_INFO_CHIP_ID_SHIFT    0u
#define OQ_CHIP_INFO_CHIP_ID_MASK     0x000Fu
#define OQ_CHIP_VERSION               0x01u

#define OQ_MODE_TRIGGER_MASK          0x0001u
#define OQ_LANES_MASK                 0x0007u
#define OQ_BCR_VALUE_MASK             0x3FFFu
#define OQ_AGE_LIMIT_MASK             0x03FFu
#define OQ_LOCK_COUNT_MASK            0x00FFu
#define OQ_UNLOCK_COUNT_MASK          0x00FFu
#define OQ_TRIGGER_LATENCY_MASK       0x01FFu
#define OQ_TRIGGER_WINDOW_MASK        0x000Fu
#define OQ_FORMAT_FINE_TIME_MASK      0x0001u

#define OQ_STATUS_LOCKED_MASK         0x0001u
#define OQ_STATUS_PER_READY_MASK      0x0002u

#define OQ_PULSE_DELAY_MASK           0xFFFFu
#define OQ_PULSE_COUNT_MASK           0xFFFFu
#define OQ_PULSE_WIDTH_MASK           0x00FFu
#define OQ_PULSE_PERIOD_MASK          0xFFFFu
#define OQ_PULSE_CONTROL_START        0x0001u
#define OQ_PULSE_CONTROL_STOP         0x0002u
#define OQ_PULSE_STATUS_BUSY_MASK     0x0001u

#define OQ_MATRIX_COLUMN_MASK         0x00FFu
#define OQ_MATRIX_STATION_MASK        0x007Fu

// Window bit of pixel (row, column) for a super-pixel SP_COLS wide and 4 high
#define OQ_MATRIX_SP_ROWS             4u
#define OQ_MATRIX_SP_COLUMN(col, sp_cols)  ((col) / (sp_cols))
#define OQ_MATRIX_STATION(row)             ((row) / OQ_MATRIX_SP_ROWS)
#define OQ_MATRIX_BIT(row, col, sp_cols)   \
  (((row) % OQ_MATRIX_SP_ROWS) * (sp_cols) + ((col) % (sp_cols)))

// -----------------------------------------------------------------------------
// Reset values
// -----------------------------------------------------------------------------

// The lane count resets to the number of lanes of the build
#ifndef OQ_N_LANES
#define OQ_N_LANES                    4u
#endif

#define OQ_MODE_RESET                 0x0000u
#define OQ_LANES_RESET                OQ_N_LANES
#define OQ_BCR_VALUE_RESET            0x0000u
#define OQ_AGE_LIMIT_RESET            128u
#define OQ_LOCK_COUNT_RESET           4u
#define OQ_UNLOCK_COUNT_RESET         4u
#define OQ_TRIGGER_LATENCY_RESET      400u
#define OQ_TRIGGER_WINDOW_RESET       3u
#define OQ_FORMAT_RESET               0x0000u
#define OQ_PULSE_DELAY_RESET          0u
#define OQ_PULSE_COUNT_RESET          1u
#define OQ_PULSE_WIDTH_RESET          4u
#define OQ_PULSE_PERIOD_RESET         128u
#define OQ_MATRIX_COLUMN_RESET        0u
#define OQ_MATRIX_STATION_RESET       0u

// -----------------------------------------------------------------------------
// Counters
// -----------------------------------------------------------------------------

// Counter K of super-pixel column C, low half; the high half is at +1. Reading
// the low half latches the high half for the next high-half read.
#define OQ_CNT_COLUMN(c, k)           (0x2000u + 16u * (c) + 2u * (k))
#define OQ_CNT_HITS                   0u
#define OQ_CNT_LOST_HITS              1u
#define OQ_CNT_OVERFLOW_PACKETS       2u
#define OQ_CNT_OVERFLOW_HITS          3u
#define OQ_CNT_UPSETS                 4u
#define OQ_CNT_LATE_PACKETS           5u
#define OQ_CNT_UNMATCHED              6u
#define OQ_CNT_COLUMN_MAX             256u

// Chip-wide counters, low halves
#define OQ_CNT_BX_UPSETS              0x3000u
#define OQ_CNT_FAST_CORRECTED         0x3002u
#define OQ_CNT_FAST_DROPPED           0x3004u
#define OQ_CNT_FAST_TRIGGERS          0x3006u
#define OQ_CNT_FAST_BCRS              0x3008u
#define OQ_CNT_FAST_ECRS              0x300Au
#define OQ_CNT_FAST_CALS              0x300Cu

// Column counters summed over every column, bx domain
#define OQ_CNT_TOTAL_HITS             0x3010u
#define OQ_CNT_TOTAL_LOST_HITS        0x3012u
#define OQ_CNT_TOTAL_OVERFLOW_PACKETS 0x3014u
#define OQ_CNT_TOTAL_OVERFLOW_HITS    0x3016u

#define OQ_CNT_PER_UPSETS             0x3100u
#define OQ_CNT_PER_LOST_PACKETS       0x3102u
#define OQ_CNT_PER_LOST_HITS          0x3104u
#define OQ_CNT_TRIGGERS_ACCEPTED      0x3106u
#define OQ_CNT_TRIGGERS_REFUSED       0x3108u
#define OQ_CNT_UNMATCHED_PACKETS      0x310Au
#define OQ_CNT_TRUNCATED_EVENTS       0x310Cu
#define OQ_CNT_TRUNCATED_PACKETS      0x310Eu

#define OQ_CNT_HIGH(addr)             ((addr) + 1u)

// Write only
#define OQ_CNT_CLEAR                  0x3F00u
#define OQ_CNT_CLEAR_BX_MASK          0x0001u
#define OQ_CNT_CLEAR_PER_MASK         0x0002u

#endif
