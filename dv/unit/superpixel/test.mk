TESTS += superpixel
superpixel_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/matrix/matrix.f dv/unit/superpixel/superpixel_tb.f
superpixel_TOP   := tb_superpixel
superpixel_SEEDS := 1 2 3
superpixel_DUT   := oq_superpixel
