# ============================================================================
# config.mk : layout settings for every run on ASAP7
# ============================================================================

# ============================================================================
# Run
# ============================================================================
# PNR_RUN names the run, PNR_TOP its top module and PNR_NETLIST the netlist
# from synthesis. The Makefile sets all three.
PNR_DIR                := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM         = asap7
export DESIGN_NAME      = $(PNR_TOP)
export DESIGN_NICKNAME  = $(PNR_RUN)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE         = $(PNR_DIR)rp_pnr.sdc

# ============================================================================
# Macros
# ============================================================================
NLDM_DIR                = $(PLATFORM_DIR)/lib/NLDM
MACROS                  = fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64

export ADDITIONAL_LEFS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACROS),$(NLDM_DIR)/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ============================================================================
# Corners
# ============================================================================
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    ?= 0.60

# The scheduler alone has some 6,800 pins and the register block some 8,100,
# which need a wider die edge than their cells do.
ifneq ($(filter $(PNR_RUN),rp_sched rp_csr),)
export CORE_UTILIZATION = 20
export PLACE_DENSITY    = 0.45
endif

ifeq ($(PNR_RUN),rp_csr)
export POST_MACRO_PLACE_TCL = $(abspath $(PNR_DIR)macro_orient.tcl)
endif

# ============================================================================
# Reset timing
# ============================================================================
# The reset stays a false path until global placement is done and is timed
# in every later step, once repair_design has buffered its net.
RESET_HOOK              = $(abspath $(PNR_DIR)time_reset.tcl)

export PRE_RESIZE_TCL   = $(RESET_HOOK)
export PRE_DETAIL_PLACE_TCL = $(RESET_HOOK)
export PRE_CTS_TCL      = $(RESET_HOOK)

# ============================================================================
# Sign-off report
# ============================================================================
export POST_FINAL_REPORT_TCL = $(abspath $(PNR_DIR)report_signoff.tcl)
