TESTS += superpixel
superpixel_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/matrix/matrix.f dv/unit/superpixel/superpixel_tb.f
superpixel_TOP   := tb_superpixel
superpixel_SEEDS := 1 2 3
superpixel_DUT   := oq_superpixel

# Both slots opened in one crossing after an upset, alone and then with both
# held to the timeout
define superpixel_case
TESTS += superpixel_$(1)
superpixel_$(1)_FILES := $$(superpixel_FILES)
superpixel_$(1)_TOP   := tb_superpixel
superpixel_$(1)_SEEDS := 1
superpixel_$(1)_DUT   := oq_superpixel
superpixel_$(1)_ARGS  := +case=$(1)
endef
$(foreach case,both_open both_timeout,$(eval $(call superpixel_case,$(case))))

# The 2 x 4 super-pixel, whose packer has eight entries
TESTS += superpixel_sp2x4
superpixel_sp2x4_FILES := $(superpixel_FILES)
superpixel_sp2x4_TOP   := tb_superpixel
superpixel_sp2x4_SEEDS := 1 2 3
superpixel_sp2x4_DUT   := oq_superpixel
superpixel_sp2x4_BUILD := sp2x4
