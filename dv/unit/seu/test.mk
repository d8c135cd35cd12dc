# =============================================================================
# test.mk : counter bank and scrubber
# =============================================================================

TESTS += seu
seu_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/seu/seu.f dv/unit/seu/seu_tb.f
seu_TOP   := tb_seu
seu_SEEDS := 1 2 3
seu_DUT   := oq_seu
