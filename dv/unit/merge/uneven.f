+define+OQ_N_COLS=288
