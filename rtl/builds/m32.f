+define+OQ_N_COLS=32
+define+OQ_N_ROWS=32
