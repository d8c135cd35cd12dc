+define+TB_STORE_DEPTH=256
