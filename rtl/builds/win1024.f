+define+OQ_SORT_WINDOW=1024
