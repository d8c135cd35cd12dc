TRIGGER_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/periphery/trigger.f dv/common/oq_upset_pkg.sv \
                 dv/unit/trigger/trigger_tb.f

# Scenario name and seeds; each run starts from its own random state
TRIGGER_CASES := passthrough:1 passthrough_bp:1 overlap:1,2 pending:1 latency1_w1:1 latency1_w8:1 \
                 latency500:1 wrap:1 full:1 empty:1 backpressure:1 lag:1 per_reset:1,2 per_reset_one:1 per_reset_pending:1,2 \
                 restart:1,2 restart_stall:1,2 restart_held:1,2 refused_saturation:1 latency_change:1,2 latency_raise:1,2 latency_max_raise:1,2 \
                 mode_change:1,2 random:1,2,3,4,5,6,7,8 restart_drain:1,2,3 restart_drain_twice:1,2 \
                 restart_drain_return:1,2 restart_drain_reset:1,2 restart_mode_set:1,2 restart_mode_with:1,2 \
                 restart_burst:1,2,3 restart_burst_two:1,2,3 restart_burst_pass:1,2,3 restart_drain_cover:2,4,5,6

define trigger_case
TESTS += trigger_$(1)
trigger_$(1)_FILES := $(TRIGGER_FILES)
trigger_$(1)_TOP   := tb_trigger
trigger_$(1)_SEEDS := $(subst $(comma), ,$(2))
trigger_$(1)_DUT   := oq_trigger
trigger_$(1)_ARGS  := +scenario=$(1)
endef

comma := ,
$(foreach case,$(TRIGGER_CASES),$(eval $(call trigger_case,$(word 1,$(subst :, ,$(case))),$(word 2,$(subst :, ,$(case))))))

# Random traffic with single-copy upsets, through probes bound into every
# triplicated register
TESTS += trigger_upset
trigger_upset_FILES := $(TRIGGER_FILES) dv/common/oq_upset_probe.sv
trigger_upset_TOP   := tb_trigger
trigger_upset_SEEDS := 1 2
trigger_upset_DUT   := oq_trigger
trigger_upset_ARGS  := +scenario=random +upsets

# Register values out of range, the refused field saturated by a restart,
# heads read as their triggers are taken, and markers of old losses forgotten
TRIGGER_RANGE_CASES := clamp_low:1 clamp_high:1 refused_restart:1 sparse:1 forget:1
$(foreach case,$(TRIGGER_RANGE_CASES),$(eval $(call trigger_case,$(word 1,$(subst :, ,$(case))),$(word 2,$(subst :, ,$(case))))))
