# ============================================================================
# config.mk : OpenROAD flow settings for the bridge on ASAP7
# ============================================================================

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export PLATFORM        = asap7
export DESIGN_NAME     = rbt_top
export DESIGN_NICKNAME = rbt_top

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
# The RTL list is the synthesis list with the ASAP7 RAM views. The flow
# normally starts from the netlist of make synth.
export VERILOG_FILES       = $(addprefix $(RTL_DIR)/,$(filter-out -%,$(shell cat $(RTL_DIR)/rbt_asap7.f)))
export SDC_FILE            = $(SYN_DIR)/rbt_top.sdc
export SYNTH_NETLIST_FILES ?= $(abspath $(SYN_DIR)/../build/synth/rbt_top.v)

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
# The macros that the RAM views of the full build choose, as make synth
# reports them.
RBT_MACROS = fakeram7_256x256 fakeram7_256x32 fakeram7_64x28 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach m,$(RBT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RBT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# Setup at the slow corner and hold at the fast one.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY     = 0.55
export HOLD_SLACK_MARGIN = 20
