# =============================================================================
# trigger.mk : trigger-matched mode tests of the top level
# =============================================================================

# Test name, build and wall-clock limit in seconds. The target runs on the
# default build over 10,000 crossings, the latency buffer test on the
# 64-crossing sort window, and the rest on the 32 x 32 build.
TRIGGER_TOP_TESTS := \
  trigger_target:default:3600 \
  trigger_latency_buffer:win64:2400 \
  trigger_empty:m32:900 \
  trigger_per_reset:m32:900 \
  trigger_mode_change:m32:900 \
  trigger_release_lag:m32:900 \
  trigger_bcr_ecr:m32:900 \
  trigger_upset:m32:900 \
  trigger_bx_reset_drain:m32:900

define top_trigger_test
TESTS += top_$(1)
top_$(1)_FILES   := rtl/pkg/pkg.f rtl/oq.f dv/top/tb_top.f
top_$(1)_TOP     := tb_top
top_$(1)_SEEDS   := 1
top_$(1)_DUT     := oq_top
top_$(1)_BUILD   := $(2)
top_$(1)_ARGS    := +TEST=$(1)
top_$(1)_TIMEOUT := $(3)
endef

$(foreach entry,$(TRIGGER_TOP_TESTS),$(eval $(call top_trigger_test,$(word 1,$(subst :, ,$(entry))),$(word 2,$(subst :, ,$(entry))),$(word 3,$(subst :, ,$(entry))))))

# The target again with FINE_TIME set after power-up
TESTS += top_trigger_target_ft
top_trigger_target_ft_FILES   := $(top_trigger_target_FILES)
top_trigger_target_ft_TOP     := tb_top
top_trigger_target_ft_SEEDS   := 1
top_trigger_target_ft_DUT     := oq_top
top_trigger_target_ft_BUILD   := default
top_trigger_target_ft_ARGS    := +TEST=trigger_target +FINE_TIME=1
top_trigger_target_ft_TIMEOUT := 3600

# The upset case reaches register copies through the probes of the upset
# tests
top_trigger_upset_FILES          += dv/common/oq_upset_probe.sv
top_trigger_upset_VERILATOR_HIER  :=

# Three seeds of their own at the load of the failing case, and three at
# twice that load
top_trigger_bx_reset_drain_SEEDS := 11 12 13

TESTS += top_trigger_bx_reset_drain_high
top_trigger_bx_reset_drain_high_FILES   := $(top_trigger_bx_reset_drain_FILES)
top_trigger_bx_reset_drain_high_TOP     := tb_top
top_trigger_bx_reset_drain_high_SEEDS   := 21 22 23
top_trigger_bx_reset_drain_high_DUT     := oq_top
top_trigger_bx_reset_drain_high_BUILD   := m32
top_trigger_bx_reset_drain_high_ARGS    := +TEST=trigger_bx_reset_drain +CLUSTERS=0.06
top_trigger_bx_reset_drain_high_TIMEOUT := 900

# Seed 6 returns to triggerless mode with the first crossing on a lane that
# carried no event, and seed 7 starts from a state that the first-edge guard
# of the assertions must hold off
top_trigger_mode_change_SEEDS += 6 7

# A TRIGGER in one of the last two crossings before a bx reset of one to
# three bx cycles, both drawn from the seed. In the simulator seeds 1, 16
# and 8 put it at crossing R with resets of 1, 2 and 3 bx cycles, and seeds
# 5, 6 and 4 at crossing R - 1.
$(eval $(call top_trigger_test,trigger_bx_reset_edge,m32,900))
top_trigger_bx_reset_edge_SEEDS := 1 4 5 6 8 16
