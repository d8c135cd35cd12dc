TESTS += chain
chain_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/eoc/eoc.f rtl/matrix/matrix.f rtl/periphery/sorter.f dv/unit/chain/chain_tb.f
chain_TOP   := tb_chain
chain_SEEDS := 1 2 3
chain_DUT   := oq_merge
