TESTS += lane_rx
lane_rx_FILES := rtl/pkg/pkg.f dv/unit/framer/lane_rx_tb.f
lane_rx_TOP   := tb_lane_rx
lane_rx_SEEDS := 1 2 3
lane_rx_DUT   := tb_lane_rx
