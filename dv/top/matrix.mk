# =============================================================================
# matrix.mk : configuration, test-pulse, counter and upset tests of the top
# =============================================================================

# Test name, build, seeds joined by +, and watchdog in bx cycles. A configuration transfer
# at 1 MHz takes about 4,000 bx cycles, so the register-heavy tests get large
# watchdogs.
MATRIX_TESTS := \
  matrix_config:m32:1:1500000 \
  matrix_config_sample:default:1:400000 \
  mask:m32:1+2:1000000 \
  test_pulse:m32:1:1000000 \
  counter_traffic:m32:1:400000 \
  peak_counters:m32:1+2+3:400000 \
  upset:m32:1+2:300000 \
  counter_resets:m32:1+7:300000

define top_matrix_test
TESTS += top_$(1)
top_$(1)_FILES   := rtl/pkg/pkg.f rtl/oq.f dv/top/tb_top.f
top_$(1)_TOP     := tb_top
top_$(1)_SEEDS   := $(3)
top_$(1)_DUT     := oq_top
top_$(1)_BUILD   := $(2)
top_$(1)_ARGS    := +TEST=$(1) +WATCHDOG=$(4)
top_$(1)_TIMEOUT := 1800
endef

$(foreach entry,$(MATRIX_TESTS),$(eval $(call top_matrix_test,$(word 1,$(subst :, ,$(entry))),$(word 2,$(subst :, ,$(entry))),$(subst +, ,$(word 3,$(subst :, ,$(entry)))),$(word 4,$(subst :, ,$(entry))))))

# The upset tests reach register copies through probes bound into every
# triplicated register, which slows the simulator several times, so only
# they carry them
top_upset_FILES          += dv/common/oq_upset_probe.sv
top_counter_resets_FILES += dv/common/oq_upset_probe.sv

# A hierarchical block keeps its own copy of the upset package, where probes
# bound inside it would register out of the testbench's sight, so the
# Verilator models of these tests have none
top_upset_VERILATOR_HIER          :=
top_counter_resets_VERILATOR_HIER :=
