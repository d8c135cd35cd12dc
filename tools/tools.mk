# =============================================================================
# tools.mk : command lines of the simulator, synthesis and layout
# =============================================================================

# Programs that CI needs on PATH
TOOL_COMMANDS := poppy gatesyn

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------

# $(call sim_command,STATUS_FILE,SEED,DUT): compile and run at once, with the
# DUT started from a random state drawn from the seed and assertions on
sim_command = poppy sim --seed $(2) --two-state=random:$(2) --two-state-module $(3) \
              --status $(1) --status-ended

# $(call sim_netlist_command,STATUS_FILE,SEED,RANDOM_START): a gate netlist
# with its cell models' timing off, from unknown values, or with every flop
# started from a state drawn from the seed where RANDOM_START is not empty.
# The flops' tables take the random start, because --two-state runs a gate
# netlist at the plain pace.
sim_netlist_command = poppy sim --seed $(2) -nospecify $(if $(3),-initreg random:$(2)) \
                      --status $(1) --status-ended

# First word of the status file when the sources did not compile
SIM_REFUSED := refused

SIM_VERSION := poppy --version

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

ASAP7_LIB_DIR  = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIB = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
                   AO_RVT_SS_nldm_211120.lib.gz          \
                   INVBUF_RVT_SS_nldm_220122.lib.gz      \
                   OA_RVT_SS_nldm_211120.lib.gz          \
                   SEQ_RVT_SS_nldm_220123.lib            \
                   SIMPLE_RVT_SS_nldm_211120.lib.gz)
# The RAM macros come last, since the first library sets the time unit
ASAP7_MACRO_LIB = $(addprefix $(ASAP7_LIB_DIR)/, \
                    fakeram7_2048x39.lib           \
                    fakeram7_256x256.lib           \
                    fakeram7_64x256.lib            \
                    fakeram_256x128.lib            \
                    fakeram_256x64.lib)

# $(call synth_lint,RECORD,TOP): refuse latches, loops, undriven and multiply
# driven nets in the design read from the file lists that follow
synth_lint = gatesyn --run-record $(1) lint --top $(2) --rules chip --no-latches

# $(call synth_run,RECORD,TOP,OUT_DIR,SDC,LISTS,SCRIPT_WORDS)
synth_run = gatesyn --run-record $(1) tools/synth.tcl top=$(2) out=$(3) sdc=$(4) \
            $(addprefix lib=,$(ASAP7_SLOW_LIB) $(ASAP7_MACRO_LIB)) $(addprefix list=,$(5)) $(6)

# $(call synth_copies,NETLIST,N): flip-flops of copy N of the triplicated
# registers, as named in the netlist
synth_copies = grep -cE '^ *DFF[A-Za-z0-9_]* +[^ ]*copy$(2)_r\[' $(1) || true

# $(call synth_estimate,LOG): the closing note on the clock, timed with
# estimated wires, clock tree and port buffers; a missed clock reads "missed"
synth_estimate = grep -o 'FLOW-040\] .*' $(1) | head -1

SYNTH_VERSION := gatesyn --version

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------

# The stock OpenROAD-flow-scripts flow runs with laypnr as its OpenROAD
PNR_EXE = $(shell command -v laypnr)

# $(call pnr_flow,CONFIG,WORK_DIR,VARIABLES): the flow's make with the
# layout's config and its own work folder, followed by the flow's targets.
# The flow runs one step at a time, because with parallel jobs it looked for
# 2_1_floorplan.sdc before the floorplan step had written it.
pnr_flow = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
           WORK_HOME=$(abspath $(2)) FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(PNR_EXE) $(3)

PNR_VERSION := laypnr -version

# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------

# $(call eq_reference,TOP,FILE,LISTS,BOXES,PARAMETERS): the RTL of TOP written
# as the reference of the check, with the RAM macros and the modules BOXES as
# boxes. PARAMETERS are NAME=VALUE words for the top. Boxes are named by their
# parameters, and FILE.boxes gives the values of each in a comment.
eq_reference = gatesyn ref --top $(1) $(addprefix --lib ,$(ASAP7_SLOW_LIB) $(ASAP7_MACRO_LIB)) \
               $(addprefix --blackbox ,$(4)) $(addprefix -G ,$(5)) $(if $(4),--boxes-by-parameters) \
               -o $(2) --findings $(2).findings $(addprefix -f ,$(3))

# Comment lines of a boxes file: "// BOX: MODULE #(.NAME(VALUE), ..)"
EQ_BOX_COMMENT := ^// ([^:]+): ([^ ]+) \#\((.*)\)$$

comma := ,

# $(call eq_job,JOB,TOP,CLOCKS,BUDGET_S,GOLDEN_X,GOLDEN_KIND,HINTS): a job on
# in/ref.v and in/net.v, to be run from the folder of JOB. With two clocks the
# pulse and crossing rule is off, so the crossings are left to the
# constraints and the tests. GOLDEN_X is EQ_X_FREE. GOLDEN_KIND is rtl for a
# reference of gatesyn ref and gates for a gate netlist. HINTS is a folder of
# synthesis stages below the job's folder, or empty.
define eq_job
	printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(2)'" \
	  "verilog_design2_top: '$(2)'" \
	  "liberty_files: [$(subst $(eval) ,$(comma) ,$(patsubst %,'%',$(ASAP7_SLOW_LIB) $(ASAP7_MACRO_LIB)))]" \
	  "mode: replace" \
	  "golden_x: $(5)" \
	  "coarse_cells: $(if $(filter gates,$(6)),false,true)" \
	  "clock: [$(subst $(eval) ,$(comma) ,$(patsubst %,'%',$(3)))]" \
	  $(if $(word 2,$(3)),"control_rule: off") \
	  $(if $(7),"hints: ['$(7)']") \
	  "budget_wall_s: $(4)" \
	  "report_json: 'report.json'" > $(1)
endef

# $(call eq_run,DIR,JOB): exit code 0 only for a proof
eq_run = cd $(1) && eqcheck --config $(2)

# $(call eq_x_findings,FINDINGS): the findings of a reference that would
# need golden_x: dont_care. The targets fail a reference that has any, and
# run every check with EQ_X_FREE.
eq_x_findings = grep -E '^(x|undriven|full_case|parallel_case) ' $(1) || true
EQ_X_FREE    := free

EQ_VERSION := eqcheck --version
