TESTS += slowctrl
slowctrl_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/control/control.f dv/common/upset.f dv/unit/slowctrl/slowctrl_tb.f
slowctrl_TOP   := tb_slowctrl
slowctrl_SEEDS := 1 2 3
slowctrl_DUT   := oq_slowctrl

# The 2 x 4 super-pixel fills half of each window word
TESTS += slowctrl_sp2x4
slowctrl_sp2x4_FILES := $(slowctrl_FILES)
slowctrl_sp2x4_TOP   := tb_slowctrl
slowctrl_sp2x4_SEEDS := 1
slowctrl_sp2x4_DUT   := oq_slowctrl
slowctrl_sp2x4_BUILD := sp2x4
