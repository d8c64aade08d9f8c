# ============================================================================
# config.mk : OpenROAD flow settings for the bridge units on ASAP7
# ============================================================================

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# The block is laid out one unit at a time, each from its own netlist of
# synthesis with the unit constraints. make pnr names the layout (RBT_UNIT),
# which is also the name of its work folder, and its top module (RBT_TOP),
# which differs where one module is laid out at several parameter settings.
RBT_UNIT ?= rbt_regs
RBT_TOP  ?= $(RBT_UNIT)

export PLATFORM        = asap7
export DESIGN_NAME     = $(RBT_TOP)
export DESIGN_NICKNAME = $(RBT_UNIT)

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
# The flow starts from the netlist that make pnr synthesizes for the unit in
# its own build folder, and make pnr names it. There is no default, so that
# no netlist of another build folder is laid out by mistake.
ifndef SYNTH_NETLIST_FILES
$(error SYNTH_NETLIST_FILES must name the netlist of the unit, as make pnr does)
endif
export SYNTH_NETLIST_FILES
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(SYN_DIR)/rbt_unit.sdc

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
# Each unit lists the macros that its netlist holds, which are those the RAM
# wrappers chose for its arrays. The list is read once, because the flow
# reads this file again for every step.
RBT_MACROS := $(sort $(shell grep -ho 'fake[a-z0-9]*_[0-9]*x[0-9]*' $(SYNTH_NETLIST_FILES) 2>/dev/null))

export ADDITIONAL_LEFS  = $(foreach m,$(RBT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(RBT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*

# Macros are placed by the flow's macro placer. A halo of 2 um leaves room
# for the macro power straps and pin access and no more, because a wider
# halo costs area on every side. The sixteen register files of the cell
# links (rbt_buf_cells) stand in two rows, where a 2 um halo leaves some pin
# edges 2.5 um from the back of the next macro, and the router could not
# clear that channel on every run. They keep 6 um.
RBT_HALO_rbt_buf_cells = 6 6

export MACRO_PLACE_HALO = $(or $(RBT_HALO_$(RBT_UNIT)),2 2)

# The data macros of the buffer cell store stand in a regular array with a
# channel at every pin edge (syn/pnr_buf_data_macros.tcl). Left to the macro
# placer, they were packed with their pin edges 2 to 4 um from the next
# macro, and global routing stopped on congestion in those channels.
RBT_MACRO_PLACEMENT_rbt_buf_data = $(SYN_DIR)/pnr_buf_data_macros.tcl

export MACRO_PLACEMENT_TCL = $(RBT_MACRO_PLACEMENT_$(RBT_UNIT))

# Its slot handshake pins and clock pin stand together beside the middle of
# the array (syn/pnr_buf_data_pins.tcl).
RBT_PIN_PLACEMENT_rbt_buf_data = $(SYN_DIR)/pnr_buf_data_pins.tcl

export PRE_IO_PLACEMENT_TCL = $(RBT_PIN_PLACEMENT_$(RBT_UNIT))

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
# A square core at 40% utilization leaves the router room for the wide
# buses between the pipeline stages. The core area counts the macros too.
# rbt_buffer and rbt_sched are set lower, because their macro channels carry
# wide read and write buses. The cell store of the buffer alone is mostly
# macro area and is set higher, at 45%.
# The scheduler registers drive the settings of all eight ports on 23,388
# pins, which a core of its cell area at 40% cannot hold on its edges. Its
# pins take every track of M4, M5 and M7, and its core is set at 8% to give
# them room.
# The list summary select of the scheduler (rbt_sched_sum) reads the list
# figures of every port and bank on 19,256 pins with some 1,600 um2 of
# cells, and the lookup selects of the buffer (rbt_buf_look) read the 2,048
# written flags on 2,566 pins with some 220 um2. Both take the same pin
# layers, with their cores set at 4% and 20% so that the edges hold the
# pins. The top join (rbt_top_join) has a handful of cells, and at 40% its
# core is too narrow for the M6 power straps. It is set at 0.5%, which gives
# a core of about 8.5 um a side.
RBT_UTILIZATION_rbt_buffer     = 30
RBT_UTILIZATION_rbt_sched      = 35
RBT_UTILIZATION_rbt_buf_data   = 45
RBT_UTILIZATION_rbt_sched_regs = 8
RBT_UTILIZATION_rbt_sched_sum  = 4
RBT_UTILIZATION_rbt_buf_look   = 20
RBT_UTILIZATION_rbt_top_join   = 0.5

ifneq ($(filter $(RBT_UNIT),rbt_sched_regs rbt_sched_sum rbt_buf_look),)
export IO_PLACER_H     = M4
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

export CORE_UTILIZATION  = $(or $(RBT_UTILIZATION_$(RBT_UNIT)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55

# Hold is repaired with 10 ps to spare at the fast corner, to cover the
# difference between the parasitics of global and detailed routing.
export HOLD_SLACK_MARGIN = 10

# ----------------------------------------------------------------------------
# Hooks
# ----------------------------------------------------------------------------
# The reset is timed from the clock tree on, once placement has buffered it.
# The port delays move to a register clock pin once the tree is built, the
# macro pins are opened to wires on their own track only before global
# routing, and the sign-off figures are written after the final report.
export PRE_CTS_TCL           = $(SYN_DIR)/pnr_reset.tcl
export POST_CTS_TCL          = $(SYN_DIR)/pnr_port_clock.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(SYN_DIR)/pnr_macro_access.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_signoff.tcl

# Timing is repaired after global routing only. The repair at the clock tree
# step runs before the port delays move, and there it buffered every port
# path for hold against the full insertion delay of the tree.
export SKIP_CTS_REPAIR_TIMING = 1
