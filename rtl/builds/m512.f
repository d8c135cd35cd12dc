+define+OQ_N_COLS=512
+define+OQ_N_ROWS=512
