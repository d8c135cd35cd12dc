// =============================================================================
// oq_regs_dpi.c : software register header seen from the testbench
// =============================================================================

#include "../../../sw/oq_regs.h"

static const unsigned rw_address[] = {
  OQ_REG_MODE,         OQ_REG_LANES,         OQ_REG_BCR_VALUE,       OQ_REG_AGE_LIMIT,
  OQ_REG_LOCK_COUNT,   OQ_REG_UNLOCK_COUNT,  OQ_REG_TRIGGER_LATENCY, OQ_REG_TRIGGER_WINDOW,
  OQ_REG_FORMAT,       OQ_REG_PULSE_DELAY,   OQ_REG_PULSE_COUNT,     OQ_REG_PULSE_WIDTH,
  OQ_REG_PULSE_PERIOD, OQ_REG_MATRIX_COLUMN, OQ_REG_MATRIX_STATION
};

static const unsigned rw_mask[] = {
  OQ_MODE_TRIGGER_MASK,     OQ_LANES_MASK,         OQ_BCR_VALUE_MASK,       OQ_AGE_LIMIT_MASK,
  OQ_LOCK_COUNT_MASK,       OQ_UNLOCK_COUNT_MASK,  OQ_TRIGGER_LATENCY_MASK, OQ_TRIGGER_WINDOW_MASK,
  OQ_FORMAT_FINE_TIME_MASK, OQ_PULSE_DELAY_MASK,   OQ_PULSE_COUNT_MASK,     OQ_PULSE_WIDTH_MASK,
  OQ_PULSE_PERIOD_MASK,     OQ_MATRIX_COLUMN_MASK, OQ_MATRIX_STATION_MASK
};

static const unsigned rw_reset[] = {
  OQ_MODE_RESET,         OQ_LANES_RESET,         OQ_BCR_VALUE_RESET,       OQ_AGE_LIMIT_RESET,
  OQ_LOCK_COUNT_RESET,   OQ_UNLOCK_COUNT_RESET,  OQ_TRIGGER_LATENCY_RESET, OQ_TRIGGER_WINDOW_RESET,
  OQ_FORMAT_RESET,       OQ_PULSE_DELAY_RESET,   OQ_PULSE_COUNT_RESET,     OQ_PULSE_WIDTH_RESET,
  OQ_PULSE_PERIOD_RESET, OQ_MATRIX_COLUMN_RESET, OQ_MATRIX_STATION_RESET
};

static const unsigned constants[] = {
  OQ_REG_CHIP_INFO,
  OQ_REG_STATUS,
  OQ_REG_CORRECTED_LO,
  OQ_REG_CORRECTED_HI,
  OQ_REG_DROPPED_LO,
  OQ_REG_DROPPED_HI,
  OQ_I2C_ADDR(0xA),
  OQ_CHIP_VERSION << OQ_CHIP_INFO_VERSION_SHIFT,
  OQ_STATUS_LOCKED_MASK,
  OQ_STATUS_PER_READY_MASK,
  OQ_REG_PULSE_CONTROL,
  OQ_REG_PULSE_STATUS,
  OQ_REG_MATRIX_MASK,
  OQ_REG_MATRIX_TP_ENABLE,
  OQ_PULSE_CONTROL_START,
  OQ_PULSE_CONTROL_STOP,
  OQ_PULSE_STATUS_BUSY_MASK,
  OQ_MATRIX_BIT(6, 9, 4),
  OQ_MATRIX_SP_COLUMN(9, 4),
  OQ_MATRIX_STATION(6),
  OQ_RANGE_COUNTER_FIRST
};

// Some simulators build this file as C++
#ifdef __cplusplus
extern "C" {
#endif

int oq_header_rw_address(int index) { return (int)rw_address[index]; }
int oq_header_rw_mask(int index) { return (int)rw_mask[index]; }
int oq_header_rw_reset(int index) { return (int)rw_reset[index]; }
int oq_header_constant(int index) { return (int)constants[index]; }

#ifdef __cplusplus
}
#endif
