TESTS += slowctrl
slowctrl_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/control/control.f dv/unit/slowctrl/slowctrl_tb.f
slowctrl_TOP   := tb_slowctrl
slowctrl_SEEDS := 1 2 3
slowctrl_DUT   := oq_slowctrl
