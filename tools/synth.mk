# -----------------------------------------------------------------------------
# synth.mk
# Commands of the synthesis tool and the router
# -----------------------------------------------------------------------------

SYNTH_TOOL           ?= gatesyn
PNR_TOOL             ?= laypnr
SYNTH_SCRIPT         := $(abspath tools/synth.tcl)

# =============================================================================
# Synthesis
# =============================================================================
# Runs in the run folder, which holds the copy of rtl/, with SYNTH_TOP and
# SYNTH_LIST set. The run record says how the run ended.
SYNTH_RUN            =  SYNTH_LIBS='$(SYNTH_LIBS)' \
                        SYNTH_LEFS='$(SYNTH_LEFS)' \
                        SYNTH_DEFINES='$(SYNTH_DEFINES)' \
                        SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
                        SYNTH_RESET='$(SYNTH_RESET)' \
                        SYNTH_TIE_CELLS='$(SYNTH_TIE_CELLS)' \
                        SYNTH_MEMORY_LIMIT='$(SYNTH_MEMORY_LIMIT)' \
                        $(SYNTH_TOOL) \
                        --run-record run.json \
                        $(SYNTH_SCRIPT) $(SYNTH_TOP) $(SYNTH_LIST) $(SYNTH_SDC) . $(SYNTH_THREADS)

SYNTH_LOG            := synth.log
SYNTH_PASS_TEXT      := "end": "pass"

# =============================================================================
# Layout
# =============================================================================
# The stock flow runs on the router's binary and starts from the netlist
# of synthesis, so the flow's own synthesis step only copies it.
PNR_FLOW_RUN         =  $(MAKE) --no-print-directory \
                        -f $(FLOW_HOME)/Makefile \
                        DESIGN_CONFIG=$(PNR_CONFIG) \
                        OPENROAD_EXE=$$(command -v $(PNR_TOOL)) \
                        SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
                        NUM_CORES=$(SYNTH_THREADS)
