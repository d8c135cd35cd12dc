TESTS += bridge
bridge_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/control/control.f dv/common/upset.f dv/unit/bridge/bridge_tb.f
bridge_TOP   := tb_bridge
bridge_SEEDS := 1 2 3
bridge_DUT   := oq_bridge
