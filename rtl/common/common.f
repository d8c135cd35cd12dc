rtl/common/oq_assert_start.sv
rtl/common/oq_assert_reset_seen.sv
rtl/common/oq_voter.sv
rtl/common/oq_tmr_reg.sv
rtl/common/oq_sync.sv
rtl/common/oq_tmr_reset_sync.sv
rtl/macros/oq_macro_model.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/common/oq_ram_sp.sv
rtl/common/oq_tmr_src.sv
rtl/common/oq_tmr_sync.sv
rtl/common/oq_cdc_side.sv
rtl/common/oq_cdc_fifo_core.sv
rtl/common/oq_cdc_fifo.sv
