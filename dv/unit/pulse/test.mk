# =============================================================================
# test.mk : test-pulse sequencer
# =============================================================================

TESTS += pulse_seq
pulse_seq_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/control/control.f dv/unit/pulse/pulse_tb.f
pulse_seq_TOP   := tb_pulse_seq
pulse_seq_SEEDS := 1 2 3
pulse_seq_DUT   := oq_pulse_seq
