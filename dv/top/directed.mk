# =============================================================================
# directed.mk : directed top-level tests
# =============================================================================

# Test name, build and watchdog in bx cycles. The register test at 100 kHz
# holds about 1,330 I2C bit times (533,000 bx cycles), so its watchdog is
# raised above the common 200,000.
DIRECTED_TESTS := \
  fastcmd_align:m32:200000 \
  fastcmd_lock:m32:200000 \
  counter_atomic:m32:300000 \
  registers_100k:m32:700000 \
  registers_400k:m32:200000 \
  registers_1m:m32:200000 \
  bcr_in_flight:m32:200000 \
  ecr_in_flight:m32:200000 \
  wrap:m32:200000 \
  all_stations:default:200000 \
  busy_full:m32:200000 \
  bx_reset_alone:m32:200000 \
  per_reset_alone:m32:200000 \
  per_reset_after_bcr:m32:200000 \
  bx_reset_in_flight:m32:200000 \
  bx_reset_peak:default:200000 \
  bx_reset_peak_m32:m32:200000 \
  lane_change:m32:200000

# Random-traffic cases run on more seeds
top_bx_reset_peak_m32_seeds := 1 2 3 4 5 6 7 8

define top_directed_test
TESTS += top_$(1)
top_$(1)_FILES   := rtl/pkg/pkg.f rtl/oq.f dv/top/tb_top.f
top_$(1)_TOP     := tb_top
top_$(1)_SEEDS   := $(or $(top_$(1)_seeds),1)
top_$(1)_DUT     := oq_top
top_$(1)_BUILD   := $(2)
top_$(1)_ARGS    := +TEST=$(1) +WATCHDOG=$(3)
top_$(1)_TIMEOUT := 1800
endef

$(foreach entry,$(DIRECTED_TESTS),$(eval $(call top_directed_test,$(word 1,$(subst :, ,$(entry))),$(word 2,$(subst :, ,$(entry))),$(word 3,$(subst :, ,$(entry))))))

