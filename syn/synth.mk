# -----------------------------------------------------------------------------
# synth.mk
# Synthesis and unit layout targets
# -----------------------------------------------------------------------------

include tools/synth.mk

.PHONY: synth synth-unit pnr-unit

# Runs delete their folder first, so an unset build folder is an error
$(if $(BUILD),,$(error synth.mk: BUILD is not set))
SYNTH_BUILD          := $(abspath $(BUILD)/syn)
SYNTH_SDC            := $(abspath syn/dn_rnic.sdc)
SYNTH_THREADS        ?= $(JOBS)
SYNTH_RESET          := rst
SYNTH_DEFINES        := DN_ASAP7_MACROS

# Arrays over this size belong in the RAM wrappers, which map them to macros
SYNTH_MEMORY_LIMIT   ?= 4096

# A unit reads the shared modules and its own folder of the source list, and
# takes modules of other units from their files as a library, so it builds
# while other units are edited
FULL_LIST            := rtl/dn_rnic.f
SOURCE_LIST          := rtl/dn_rnic_sources.f
UNIT_LIST            := unit.f
UNITS                := dn_csr dn_db dn_qpc dn_wqe dn_key dn_pbuf dn_dma dn_build \
                        dn_rxp dn_resp dn_rel dn_cqe dn_sched

# =============================================================================
# ASAP7 libraries
# =============================================================================
# Slow corner for setup, regular threshold cells only
ASAP7_DIR            := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR        := $(ASAP7_DIR)/lib/NLDM
ASAP7_SLOW_LIBS      := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
                        AO_RVT_SS_nldm_211120.lib.gz \
                        INVBUF_RVT_SS_nldm_220122.lib.gz \
                        OA_RVT_SS_nldm_211120.lib.gz \
                        SEQ_RVT_SS_nldm_220123.lib \
                        SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_LEFS           := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
                        $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef

# Cells that the layout flow of the kit does not place
ASAP7_DONT_USE       := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
ASAP7_TIE_CELLS      := TIEHIx1_ASAP7_75t_R H TIELOx1_ASAP7_75t_R L

ASAP7_MACROS         := fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 \
                        fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 \
                        fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
                        fakeram_256x128 fakeram_256x64 fakeram_32x46 \
                        fakeram_512x8 fakeram_64x20 fakeram_64x22 \
                        fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
MACRO_LIBS           := $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(ASAP7_MACROS)))
MACRO_LEFS           := $(addprefix $(ASAP7_DIR)/lef/,$(addsuffix .lef,$(ASAP7_MACROS)))

# The first Liberty file sets the units, so the macros come last
SYNTH_LIBS           := $(ASAP7_SLOW_LIBS) $(MACRO_LIBS)
SYNTH_LEFS           := $(ASAP7_LEFS) $(MACRO_LEFS)
SYNTH_DONT_USE       := $(ASAP7_DONT_USE)
SYNTH_TIE_CELLS      := $(ASAP7_TIE_CELLS)

# =============================================================================
# Synthesis
# =============================================================================
# Each run works on its own copy of rtl/, stamped with the time it was taken
define SYNTH_STEPS
	@test -n "$(FLOW_HOME)" || { echo "$@: FLOW_HOME is not set" >&2; exit 1; }
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@cp -a rtl $(SYNTH_DIR)/rtl
	@date -u +%Y-%m-%dT%H:%M:%SZ > $(SYNTH_DIR)/snapshot.txt
	$(SYNTH_PREPARE)
	@cd $(SYNTH_DIR) && { $(SYNTH_RUN) > $(SYNTH_LOG) 2>&1 \
	    || { tail -n 20 $(SYNTH_LOG); echo "$@: $(SYNTH_TOP) failed, see $(SYNTH_DIR)/$(SYNTH_LOG)" >&2; exit 1; }; }
	@grep -qF '$(SYNTH_PASS_TEXT)' $(SYNTH_DIR)/run.json \
	    || { echo "$@: $(SYNTH_TOP) run record does not say pass" >&2; exit 1; }
	@echo "rtl/ taken at $$(cat $(SYNTH_DIR)/snapshot.txt)" | cat - $(SYNTH_DIR)/summary.txt
	@awk '/^slack estimate/ { met = ($$NF ~ /^[0-9.]+$$/) } END { exit !met }' $(SYNTH_DIR)/summary.txt \
	    || { echo "$@: $(SYNTH_TOP) misses the clock" >&2; exit 1; }
endef

synth: SYNTH_TOP = dn_rnic
synth: SYNTH_LIST = $(FULL_LIST)
synth: SYNTH_DIR = $(SYNTH_BUILD)/dn_rnic
synth:
	$(SYNTH_STEPS)

synth-unit: SYNTH_TOP = $(UNIT)
synth-unit: SYNTH_LIST = $(UNIT_LIST)
synth-unit: SYNTH_PREPARE = @cd $(SYNTH_DIR) && \
                            awk '/^\+|^rtl\/common\/|^rtl\/$(patsubst dn_%,%,$(UNIT))\// { print; next } \
                                 /^rtl\/.*\.v$$/ { print "-v " $$0 }' $(SOURCE_LIST) > $(UNIT_LIST)
synth-unit: SYNTH_DIR = $(SYNTH_BUILD)/$(UNIT)
synth-unit:
	@test -n "$(filter $(UNIT),$(UNITS))" || { echo "synth-unit: give UNIT= one of $(UNITS)" >&2; exit 1; }
	$(SYNTH_STEPS)

# =============================================================================
# Unit layout, outside CI
# =============================================================================
# The flow runs in its own folder from the netlist that synth-unit leaves
PNR_CONFIG           := $(abspath syn/config.mk)
PNR_DIR              =  $(SYNTH_BUILD)/pnr/$(UNIT)
PNR_NETLIST          =  $(SYNTH_BUILD)/$(UNIT)/$(UNIT).v

pnr-unit:
	@test -n "$(filter $(UNIT),$(UNITS))" || { echo "pnr-unit: give UNIT= one of $(UNITS)" >&2; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "pnr-unit: no netlist of $(UNIT), run synth-unit first" >&2; exit 1; }
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)
	@cd $(PNR_DIR) && PNR_TOP=$(UNIT) $(PNR_FLOW_RUN) > flow.log 2>&1 \
	    || { tail -n 30 $(PNR_DIR)/flow.log; echo "pnr-unit: $(UNIT) stopped, see $(PNR_DIR)/flow.log" >&2; exit 1; }
	@syn/pnr_report.sh $(PNR_DIR)
