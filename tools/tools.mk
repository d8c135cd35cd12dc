# =============================================================================
# tools.mk : command lines of the simulator and synthesis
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
synth_estimate = grep -o 'FLOW-040.*' $(1) | head -1

SYNTH_VERSION := gatesyn --version
