# =============================================================================
# test.mk : peak-load and per-build smoke tests of the top level
# =============================================================================

TOP_TB_FILES := rtl/pkg/pkg.f rtl/oq.f dv/top/tb_top.f

# -----------------------------------------------------------------------------
# Peak load
# -----------------------------------------------------------------------------

TESTS += top_peak
top_peak_FILES   := $(TOP_TB_FILES)
top_peak_TOP     := tb_top
top_peak_SEEDS   := 1
top_peak_DUT     := oq_top
top_peak_BUILD   := default
# Each column's counters take about 10,000 bx cycles of I2C, so the full
# build checks the counters of its first column alone and balances the
# whole matrix on the chip-wide totals
top_peak_ARGS    := +TEST=peak +RECONCILE_COLUMNS=1 +WATCHDOG=60000
top_peak_TIMEOUT := 3600

# The same load with FINE_TIME set, against the same targets
TESTS += top_peak_ft
top_peak_ft_FILES   := $(TOP_TB_FILES)
top_peak_ft_TOP     := tb_top
top_peak_ft_SEEDS   := 1
top_peak_ft_DUT     := oq_top
top_peak_ft_BUILD   := default
top_peak_ft_ARGS    := $(top_peak_ARGS) +FINE_TIME=1
top_peak_ft_TIMEOUT := 3600

# -----------------------------------------------------------------------------
# Smoke runs per build
# -----------------------------------------------------------------------------

# Light loads in hits per super-pixel column per crossing, well inside what
# each build's lanes carry
top_smoke_rate_default   := 0.05
top_smoke_rate_m32       := 0.10
top_smoke_rate_m512      := 0.02
top_smoke_rate_sp2x4     := 0.05
top_smoke_rate_lane1     := 0.04
top_smoke_rate_win64     := 0.05
top_smoke_rate_win1024   := 0.05

top_smoke_length_default := 400
top_smoke_length_m32     := 400
top_smoke_length_m512    := 200
top_smoke_length_sp2x4   := 400
top_smoke_length_lane1   := 400
top_smoke_length_win64   := 400
top_smoke_length_win1024 := 400

top_smoke_seeds_default  := 1
top_smoke_seeds_m32      := 1 2 3
top_smoke_seeds_m512     := 1
top_smoke_seeds_sp2x4    := 1
top_smoke_seeds_lane1    := 1
top_smoke_seeds_win64    := 1
top_smoke_seeds_win1024  := 1

# $(call top_smoke_test,BUILD,NAME,ARGS): the smoke run of BUILD as
# top_NAME_BUILD, with more plusargs
define top_smoke_test
TESTS += top_$(2)_$(1)
top_$(2)_$(1)_FILES   := $$(TOP_TB_FILES)
top_$(2)_$(1)_TOP     := tb_top
top_$(2)_$(1)_SEEDS   := $$(top_smoke_seeds_$(1))
top_$(2)_$(1)_DUT     := oq_top
top_$(2)_$(1)_BUILD   := $(1)
top_$(2)_$(1)_ARGS    := +TEST=smoke +RATE=$$(top_smoke_rate_$(1)) +CROSSINGS=$$(top_smoke_length_$(1))$(3)
top_$(2)_$(1)_TIMEOUT := 3600
endef

$(foreach build,default m32 m512 sp2x4 lane1 win64 win1024,$(eval $(call top_smoke_test,$(build),smoke)))

# Smoke runs with FINE_TIME set after power-up
$(foreach build,m32 m512 sp2x4 lane1,$(eval $(call top_smoke_test,$(build),smoke_ft, +FINE_TIME=1)))
