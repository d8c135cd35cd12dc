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

define top_finetime_test
TESTS += top_$(1)
top_$(1)_FILES   := rtl/pkg/pkg.f rtl/oq.f dv/top/tb_top.f
top_$(1)_TOP     := tb_top
top_$(1)_SEEDS   := 1 2 3
top_$(1)_DUT     := oq_top
top_$(1)_BUILD   := m32
top_$(1)_ARGS    := +TEST=$(1) +WATCHDOG=$(2)
top_$(1)_TIMEOUT := 1800
endef

$(foreach entry,$(FINETIME_TESTS),$(eval $(call top_finetime_test,$(word 1,$(subst :, ,$(entry))),$(word 2,$(subst :, ,$(entry))))))
