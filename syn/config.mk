# =============================================================================
# config.mk : OpenROAD flow settings for ASAP7
# =============================================================================

# SYN_DESIGN, SYN_FILES and SYN_ROOT come from mk/syn.mk

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM           = asap7
export DESIGN_NAME        = $(SYN_DESIGN)
export DESIGN_NICKNAME    = $(SYN_DESIGN)
export VERILOG_FILES      = $(SYN_FILES)
export SDC_FILE           = $(SYN_ROOT)/syn/cpd.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export VERILOG_DEFINES    = -D CPD_RAM_MACROS

# The LLR request crossbars unroll past the default limit of 4000
export SYNTH_SLANG_ARGS   = --unroll-limit=65536

# Adders are left to the generic mapping
export ADDER_MAP_FILE    :=

# -----------------------------------------------------------------------------
# RAM macros the wrappers can pick
# -----------------------------------------------------------------------------
SYN_MACROS := fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
              fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
              fakeram7_2048x39 fakeram_32x46 fakeram_64x20 fakeram_64x22 \
              fakeram_256x64 fakeram_256x128 fakeram_512x8 \
              fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS    = $(foreach m,$(SYN_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(SYN_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY    = fake.*

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  ?= 40
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO   = 2 2

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Repair after CTS runs from syn/pnr_hold.tcl without the stock buffer limit,
# which small blocks beside RAM macros reach before their input ports are fixed
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(SYN_ROOT)/syn/pnr_hold.tcl


# -----------------------------------------------------------------------------
# Per-layout settings
# -----------------------------------------------------------------------------
# The decision buffer's and the count-buffer bank's ports reach flops and macro
# pins through little logic, and their hold repair runs on placement
# parasitics. A margin of 20 ps keeps the repaired paths positive at the fast
# corner once the routed parasitics are in.
ifneq ($(filter cpd_dbuf cpd_pnr_cw_bank,$(DESIGN_NAME)),)
export HOLD_SLACK_MARGIN  = 20
endif
