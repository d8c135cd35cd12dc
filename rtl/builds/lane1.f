+define+OQ_N_LANES=1
