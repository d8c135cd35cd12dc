// =============================================================================
// oq_seu_pkg.sv : counter bank addresses and access records
// =============================================================================

package oq_seu_pkg;

  import oq_pkg::CNT_ADDR_W;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  localparam int COUNT_W = 32;
  localparam int HALF_W = 16;
  localparam int INDEX_W = 8;
  localparam int KIND_W = 3;
  localparam int COLUMNS_MAX = 1 << INDEX_W;
  localparam int MUX_WAYS = 16;

  typedef logic [COUNT_W-1:0] oq_count_t;

  // Counter index K inside a column
  typedef enum logic [KIND_W-1:0] {
    COL_HITS              = 3'd0,
    COL_LOST_HITS         = 3'd1,
    COL_OVERFLOW_PACKETS  = 3'd2,
    COL_OVERFLOW_HITS     = 3'd3,
    COL_UPSETS            = 3'd4,
    COL_LATE_PACKETS      = 3'd5,
    COL_UNMATCHED_PACKETS = 3'd6
  } oq_column_counter_e;

  localparam int COLUMN_BX_COUNTERS = 5;

  // Chip-wide counters of the bx domain
  typedef enum logic [KIND_W-1:0] {
    BX_UPSETS      = 3'd0,
    FAST_CORRECTED = 3'd1,
    FAST_DROPPED   = 3'd2,
    FAST_TRIGGERS  = 3'd3,
    FAST_BCRS      = 3'd4,
    FAST_ECRS      = 3'd5,
    FAST_CALS      = 3'd6
  } oq_bx_counter_e;

  localparam int BX_COUNTERS = 7;

  // Column counters of the bx domain summed over every column, in the order
  // of their column counters
  localparam int TOTAL_COUNTERS = 4;

  // Chip-wide counters of the periphery
  typedef enum logic [KIND_W-1:0] {
    PER_UPSETS        = 3'd0,
    PER_LOST_PACKETS  = 3'd1,
    PER_LOST_HITS     = 3'd2,
    TRIGGERS_ACCEPTED = 3'd3,
    TRIGGERS_REFUSED  = 3'd4,
    UNMATCHED_PACKETS = 3'd5,
    TRUNCATED_EVENTS  = 3'd6,
    TRUNCATED_PACKETS = 3'd7
  } oq_per_counter_e;

  localparam int PER_COUNTERS = 8;

  // ---------------------------------------------------------------------------
  // Offsets inside the counter range
  // ---------------------------------------------------------------------------

  typedef logic [CNT_ADDR_W-1:0] oq_cnt_offset_t;

  // Column C, counter K, half H at 16 C + 2 K + H below 0x1000
  localparam int OFFSET_CHIP_BIT = 12;
  localparam logic [INDEX_W-1:0] PAGE_BX = 8'h00;
  localparam logic [INDEX_W-1:0] PAGE_TOTAL = 8'h01;
  localparam logic [INDEX_W-1:0] PAGE_PER = 8'h10;
  localparam oq_cnt_offset_t OFFSET_CLEAR = 13'h1F00;

  localparam int CLEAR_BX_BIT = 0;
  localparam int CLEAR_PER_BIT = 1;

  // ---------------------------------------------------------------------------
  // Access path into the periphery
  // ---------------------------------------------------------------------------

  localparam int TAG_W = 2;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic               clear;
    logic               chip_wide;
    logic               unmatched;
    logic [INDEX_W-1:0] index;
  } oq_cnt_request_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    oq_count_t        value;
  } oq_cnt_response_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic oq_count_t add_saturate(oq_count_t count, oq_count_t increment);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + {1'b0, increment};
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

endpackage
