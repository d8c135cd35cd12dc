TESTS += cdc_fifo
cdc_fifo_FILES := rtl/pkg/pkg.f rtl/common/common.f dv/unit/cdc_fifo/cdc_fifo_tb.f
cdc_fifo_TOP   := tb_cdc_fifo
cdc_fifo_SEEDS := 1 2 3
cdc_fifo_DUT   := oq_cdc_fifo

TESTS += tmr_upset
tmr_upset_FILES := rtl/pkg/pkg.f rtl/common/common.f dv/formal/tmr/tmr_tb.f
tmr_upset_TOP   := tb_tmr
tmr_upset_SEEDS := 1 2 3
tmr_upset_DUT   := oq_tmr_reg

TESTS += cdc_fifo_drain
cdc_fifo_drain_FILES := rtl/pkg/pkg.f rtl/common/common.f dv/unit/cdc_fifo/cdc_fifo_drain_tb.f
cdc_fifo_drain_TOP   := tb_cdc_fifo
cdc_fifo_drain_SEEDS := 1 2 3
cdc_fifo_drain_DUT   := oq_cdc_fifo
