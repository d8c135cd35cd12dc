// =============================================================================
// oq_config.svh : build configuration defaults
// =============================================================================

`ifndef OQ_CONFIG_SVH
`define OQ_CONFIG_SVH

`ifndef OQ_N_COLS
`define OQ_N_COLS 256
`endif

`ifndef OQ_N_ROWS
`define OQ_N_ROWS 256
`endif

`ifndef OQ_SP_COLS
`define OQ_SP_COLS 4
`endif

`ifndef OQ_N_LANES
`define OQ_N_LANES 4
`endif

`ifndef OQ_SORT_WINDOW
`define OQ_SORT_WINDOW 512
`endif

`endif
