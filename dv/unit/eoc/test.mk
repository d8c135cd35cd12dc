TESTS += eoc
eoc_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/eoc/eoc.f dv/unit/eoc/eoc_tb.f
eoc_TOP   := tb_eoc
eoc_SEEDS := 1 2 3
eoc_DUT   := oq_eoc
