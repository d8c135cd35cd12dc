// =============================================================================
// build.f : 32 x 64 build placed and routed by make pnr
// =============================================================================

+define+OQ_N_COLS=32
+define+OQ_N_ROWS=64
