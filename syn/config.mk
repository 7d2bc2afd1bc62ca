# -----------------------------------------------------------------------------
# config.mk
# Layout settings of one unit on ASAP7
# -----------------------------------------------------------------------------

export PLATFORM              = asap7
export DESIGN_NAME           = $(PNR_TOP)
export DESIGN_NICKNAME       = $(PNR_TOP)
export SDC_FILE              = $(dir $(DESIGN_CONFIG))dn_rnic.sdc

# Placement buffers the reset, so its paths are timed from here on
export DN_TIME_RESET         = 1

# =============================================================================
# Corners
# =============================================================================
export CORNER                = WC
export CORNERS               = WC BC
export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Macros
# =============================================================================
# The kit's memories have abstract views only, so their GDS cells stay empty
PNR_MACROS                   = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 \
                               fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 \
                               fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
                               fakeram_256x128 fakeram_256x64 fakeram_32x46 \
                               fakeram_512x8 fakeram_64x20 fakeram_64x22 \
                               fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS       = $(addprefix $(FLOW_HOME)/platforms/asap7/lef/,$(addsuffix .lef,$(PNR_MACROS)))
export ADDITIONAL_LIBS       = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,$(addsuffix .lib,$(PNR_MACROS)))
export MACRO_PLACE_HALO      = 2 2
export GDS_ALLOW_EMPTY       = fake.*

# =============================================================================
# Floorplan and placement
# =============================================================================
export CORE_UTILIZATION      = 45
export CORE_ASPECT_RATIO     = 1
export CORE_MARGIN           = 2
export PLACE_DENSITY         = 0.60

# =============================================================================
# Reports
# =============================================================================
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))pnr_corners.tcl
