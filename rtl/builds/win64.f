+define+OQ_SORT_WINDOW=64
