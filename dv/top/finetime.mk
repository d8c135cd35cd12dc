# =============================================================================
# finetime.mk : directed fine-time tests of the top level
# =============================================================================

# Test name and watchdog in bx cycles, all on the 32 x 32 build. The toggle
# tests hold six FORMAT writes of about 1,800 bx cycles each at 1 MHz and
# about 1,000 crossings of traffic after each, and the busy test reads the
# loss counters of every column.
FINETIME_TESTS := \
  ft_toggle:120000 \
  ft_toggle_trigger:120000 \
  ft_busy:200000 \
  ft_pulse:300000 \
  ft_per_reset:200000 \
  ft_bx_reset:200000

$(call top_m32_tests,$(FINETIME_TESTS),1800)
