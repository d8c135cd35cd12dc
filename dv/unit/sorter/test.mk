SORTER_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/periphery/sorter.f dv/unit/sorter/sorter_tb.f

# Random arrivals over the window, one test per window size
TESTS += sorter
sorter_FILES := $(SORTER_FILES)
sorter_TOP   := tb_sorter
sorter_SEEDS := 1 2 3
sorter_DUT   := oq_sorter
sorter_ARGS  := +mode=random

TESTS += sorter_win64
sorter_win64_BUILD := win64
sorter_win64_FILES := $(SORTER_FILES)
sorter_win64_TOP   := tb_sorter
sorter_win64_SEEDS := 1 2 3
sorter_win64_DUT   := oq_sorter
sorter_win64_ARGS  := +mode=random

TESTS += sorter_win1024
sorter_win1024_BUILD := win1024
sorter_win1024_FILES := $(SORTER_FILES)
sorter_win1024_TOP   := tb_sorter
sorter_win1024_SEEDS := 1 2 3
sorter_win1024_DUT   := oq_sorter
sorter_win1024_ARGS  := +mode=random

# Late packets discarded and counted
TESTS += sorter_trigger
sorter_trigger_FILES := $(SORTER_FILES)
sorter_trigger_TOP   := tb_sorter
sorter_trigger_SEEDS := 1 2 3
sorter_trigger_DUT   := oq_sorter
sorter_trigger_ARGS  := +mode=trigger

# One record in and one out every cycle
TESTS += sorter_full_rate
sorter_full_rate_FILES := $(SORTER_FILES)
sorter_full_rate_TOP   := tb_sorter
sorter_full_rate_SEEDS := 1 2 3
sorter_full_rate_DUT   := oq_sorter
sorter_full_rate_ARGS  := +mode=full_rate

# Output stopped for longer than the window, slots held
TESTS += sorter_backpressure
sorter_backpressure_FILES := $(SORTER_FILES)
sorter_backpressure_TOP   := tb_sorter
sorter_backpressure_SEEDS := 1 2 3
sorter_backpressure_DUT   := oq_sorter
sorter_backpressure_ARGS  := +mode=backpressure

# Store of 256 entries filled
TESTS += sorter_store_full
sorter_store_full_BUILD := win64
sorter_store_full_FILES := dv/unit/sorter/small_store.f $(SORTER_FILES)
sorter_store_full_TOP   := tb_sorter
sorter_store_full_SEEDS := 1 2 3
sorter_store_full_DUT   := oq_sorter
sorter_store_full_ARGS  := +mode=store_full

# Bit flips forced into a link and a pool word
TESTS += sorter_link_single
sorter_link_single_FILES := $(SORTER_FILES)
sorter_link_single_TOP   := tb_sorter
sorter_link_single_SEEDS := 1 2 3
sorter_link_single_DUT   := oq_sorter
sorter_link_single_ARGS  := +mode=link_single

TESTS += sorter_link_double
sorter_link_double_FILES := $(SORTER_FILES)
sorter_link_double_TOP   := tb_sorter
sorter_link_double_SEEDS := 1 2 3
sorter_link_double_DUT   := oq_sorter
sorter_link_double_ARGS  := +mode=link_double

TESTS += sorter_pool_single
sorter_pool_single_FILES := $(SORTER_FILES)
sorter_pool_single_TOP   := tb_sorter
sorter_pool_single_SEEDS := 1 2 3
sorter_pool_single_DUT   := oq_sorter
sorter_pool_single_ARGS  := +mode=pool_single

TESTS += sorter_pool_double
sorter_pool_double_FILES := $(SORTER_FILES)
sorter_pool_double_TOP   := tb_sorter
sorter_pool_double_SEEDS := 1 2 3
sorter_pool_double_DUT   := oq_sorter
sorter_pool_double_ARGS  := +mode=pool_double

# More corrections in a cycle than the upset port passes
TESTS += sorter_upset_burst
sorter_upset_burst_FILES := $(SORTER_FILES)
sorter_upset_burst_TOP   := tb_sorter
sorter_upset_burst_SEEDS := 1
sorter_upset_burst_DUT   := oq_sorter
sorter_upset_burst_ARGS  := +mode=upset_burst

# Time base restart with crossings held
TESTS += sorter_restart
sorter_restart_FILES := $(SORTER_FILES)
sorter_restart_TOP   := tb_sorter
sorter_restart_SEEDS := 1 2 3
sorter_restart_DUT   := oq_sorter
sorter_restart_ARGS  := +mode=restart

# Second restart while the first window drains
TESTS += sorter_restart_twice
sorter_restart_twice_FILES := $(SORTER_FILES)
sorter_restart_twice_TOP   := tb_sorter
sorter_restart_twice_SEEDS := 1 2 3
sorter_restart_twice_DUT   := oq_sorter
sorter_restart_twice_ARGS  := +mode=restart_twice

# Two bx resets seen as one restart record, with packets of the skipped and
# the old time base at the input afterwards
TESTS += sorter_restart_skip
sorter_restart_skip_FILES := $(SORTER_FILES)
sorter_restart_skip_TOP   := tb_sorter
sorter_restart_skip_SEEDS := 1 2 3
sorter_restart_skip_DUT   := oq_sorter
sorter_restart_skip_ARGS  := +mode=restart_skip

# Second restart after packets of the first new time base were stored
TESTS += sorter_restart_fed
sorter_restart_fed_FILES := $(SORTER_FILES)
sorter_restart_fed_TOP   := tb_sorter
sorter_restart_fed_SEEDS := 1 2 3
sorter_restart_fed_DUT   := oq_sorter
sorter_restart_fed_ARGS  := +mode=restart_fed

# Drains after a restart of a sparse and of a full window, with the new time
# base arriving meanwhile
TESTS += sorter_drain_sparse
sorter_drain_sparse_FILES := $(SORTER_FILES)
sorter_drain_sparse_TOP   := tb_sorter
sorter_drain_sparse_SEEDS := 1 2 3
sorter_drain_sparse_DUT   := oq_sorter
sorter_drain_sparse_ARGS  := +mode=drain_sparse

TESTS += sorter_drain_full
sorter_drain_full_FILES := $(SORTER_FILES)
sorter_drain_full_TOP   := tb_sorter
sorter_drain_full_SEEDS := 1 2 3
sorter_drain_full_DUT   := oq_sorter
sorter_drain_full_ARGS  := +mode=drain_full

# Pool alone, with pushes and pops in one cycle. The sorter never reads and
# writes one bank in the same cycle, so it cannot reach this case.
TESTS += sorter_pool
sorter_pool_FILES := rtl/pkg/pkg.f rtl/common/common.f rtl/periphery/sorter.f dv/unit/sorter/sorter_pool_tb.f
sorter_pool_TOP   := tb_sorter_pool
sorter_pool_SEEDS := 1 2 3
sorter_pool_DUT   := oq_sorter_pool

# Corrections beyond what the upset backlog holds
TESTS += sorter_upset_saturate
sorter_upset_saturate_FILES := $(SORTER_FILES)
sorter_upset_saturate_TOP   := tb_sorter
sorter_upset_saturate_SEEDS := 1
sorter_upset_saturate_DUT   := oq_sorter
sorter_upset_saturate_ARGS  := +mode=upset_saturate

# Restart while a full store stalls the input, with packets of the old time
# base in the insert and write stages
TESTS += sorter_restart_stalled
sorter_restart_stalled_BUILD := win64
sorter_restart_stalled_FILES := dv/unit/sorter/small_store.f $(SORTER_FILES)
sorter_restart_stalled_TOP   := tb_sorter
sorter_restart_stalled_SEEDS := 1 2 3
sorter_restart_stalled_DUT   := oq_sorter
sorter_restart_stalled_ARGS  := +mode=restart_stalled

# Two and three bx resets within one drain, with the output held until all
# have been taken, and with each later reset in the cycle in which the drain
# before it ends. Every bx reset must give one restart release, in order.
SORTER_BURST_CASES := restart_burst:2 restart_burst:3 restart_burst_empty:3 restart_drain_end:2 \
                      restart_drain_end:3

define sorter_burst_case
TESTS += sorter_$(1)$(2)
sorter_$(1)$(2)_FILES := $(SORTER_FILES)
sorter_$(1)$(2)_TOP   := tb_sorter
sorter_$(1)$(2)_SEEDS := 1 2 3
sorter_$(1)$(2)_DUT   := oq_sorter
sorter_$(1)$(2)_ARGS  := +mode=$(1) +restarts=$(2)
endef

$(foreach case,$(SORTER_BURST_CASES),$(eval $(call sorter_burst_case,$(word 1,$(subst :, ,$(case))),$(word 2,$(subst :, ,$(case))))))
