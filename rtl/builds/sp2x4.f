+define+OQ_SP_COLS=2
