TESTS += xing_fifo
xing_fifo_FILES := rtl/pkg/pkg.f rtl/common/common.f dv/unit/xing_fifo/xing_fifo_tb.f
xing_fifo_TOP   := tb_xing_fifo
xing_fifo_SEEDS := 1 2 3
xing_fifo_DUT   := oq_xing_fifo
