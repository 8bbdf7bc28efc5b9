# =============================================================================
# config.mk  Layout settings of the stereo depth engine on ASAP7
# =============================================================================

export PROJECT_ROOT    ?= $(abspath $(dir $(DESIGN_CONFIG))..)

export PLATFORM         = asap7
export DESIGN_NAME     ?= dgv_top
export DESIGN_NICKNAME  = $(DESIGN_NAME)

# The flow takes the gate netlist of synthesis; the sources stay listed for its checks
export DESIGN_FILELIST ?= $(PROJECT_ROOT)/rtl/dgv_top.f
export VERILOG_FILES    = $(addprefix $(PROJECT_ROOT)/,$(filter %.sv %.v,$(shell cat $(DESIGN_FILELIST))))
export SDC_FILE         = $(PROJECT_ROOT)/syn/dgv_top.sdc

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

# Every shape that the RAM wrappers can pick
RAM_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
             fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeram7_128x64 fakeram7_2048x39

export ADDITIONAL_LEFS  = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Every pin of a register-file macro lies on M4 along one edge, and the halo
# keeps cells 6 um clear of that edge
export MACRO_PLACE_HALO     = 6 6
export GDS_ALLOW_EMPTY      = fake.*

# The access via of a register-file pin fits inside the pin only on the M5
# track at the macro edge, so each macro is moved onto that track
export POST_MACRO_PLACE_TCL = $(PROJECT_ROOT)/syn/macro_align.tcl

# M5 and M6 supply straps stop short of those pin edges, where the pins
# beneath them had no free track to leave by
export PRE_PDN_TCL          = $(PROJECT_ROOT)/syn/pdn_keepout.tcl
export POST_PDN_TCL         = $(PROJECT_ROOT)/syn/pdn_release.tcl

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# The scheduler's flat ports need more edge than its logic gives, so its pins
# take every track and its core is sparser
ifeq ($(DESIGN_NAME),dgv_sched_flat)
export CORE_UTILIZATION  = 20
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks
endif

# Six copies of the descriptor at its flat ports need more edge than its logic gives
ifeq ($(DESIGN_NAME),dgv_engine_ctrl_flat)
export CORE_UTILIZATION  = 10
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks
endif

# -----------------------------------------------------------------------------
# Cost channel
# -----------------------------------------------------------------------------

# The placer stood its 96 register files in columns with 6.1 um channels.
# Each word bank now takes one column with its pins towards a channel of its
# own (cost_macros.tcl), in a sparser core, and rows are cut 4 um clear of
# every macro.
ifeq ($(DESIGN_NAME),dgv_cost_flat)
export CORE_UTILIZATION    = 35
export MACRO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/cost_macros.tcl
export MACRO_ROWS_HALO_X   = 4
endif

# With timing, detailed routing reached each register-file pin that lies beside
# a supply pin with M4 running past the pin, inside the 72 nm spacing of wide
# metal (840 faults in every column). M5 is blocked over each pin column before
# detailed routing, so the router reaches these pins on M4 from the channel.
ifeq ($(DESIGN_NAME),dgv_cost_flat)
export PRE_DETAIL_ROUTE_TCL = $(PROJECT_ROOT)/syn/macro_pin_keepout.tcl
endif

# -----------------------------------------------------------------------------
# PE
# -----------------------------------------------------------------------------

# The PE is a hard block of the lane group, so it routes no higher than M5
# and carries its supply on M5, which leaves M6 and M7 over it to the group's
# grid and its wires
ifeq ($(DESIGN_NAME),dgv_pe)
export PDN_TCL           = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif

# Every PE pin lies on its west edge, which faces the lane logic of its group,
# so the PEs of a group stack with a gap of 2 um and no channel between them
ifeq ($(DESIGN_NAME),dgv_pe)
export PLACE_PINS_ARGS   = -exclude top:* -exclude bottom:* -exclude right:*
endif

# -----------------------------------------------------------------------------
# Lane group
# -----------------------------------------------------------------------------

# A group stands in a column of groups with the core to its west, so its size
# and pins are fixed here rather than drawn from a utilization. Eight dgv_pe
# layouts stand as hard blocks in a column at the east edge, and the register
# files of each row pair in a band level with the pair's PEs
# (np_group_macros.tcl). Rows are cut 4 um clear of every macro, because a
# register-file pin edge carries 210 pins.
ifeq ($(DESIGN_NAME),dgv_np_group)
PE_RESULTS = $(PROJECT_ROOT)/build/pnr/dgv_pe/results/$(PLATFORM)/dgv_pe/base

export ADDITIONAL_LEFS     += $(PE_RESULTS)/dgv_pe.lef
export ADDITIONAL_GDS       = $(PE_RESULTS)/6_final.gds
export WC_LIB_FILES        += $(PE_RESULTS)/dgv_pe_WC.lib
export BC_LIB_FILES        += $(PE_RESULTS)/dgv_pe_BC.lib
export CORE_UTILIZATION     =
export DIE_AREA             = 0 0 206 458.6
export CORE_AREA            = 2 2 204 456.6
export IO_CONSTRAINTS       = $(PROJECT_ROOT)/syn/np_group_pins.tcl
export MACRO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/np_group_macros.tcl
export MACRO_ROWS_HALO_X    = 4
export PDN_TCL              = $(PROJECT_ROOT)/syn/np_group_pdn.tcl
export PRE_DETAIL_ROUTE_TCL = $(PROJECT_ROOT)/syn/macro_pin_keepout.tcl
export MAX_ROUTING_LAYER    = M7
endif

# With the port latency of syn/dgv_top.sdc its least hold slack was 9 ps at
# BC, at register-file write pins, whose clocks the tree reaches first, so
# hold repair aims 20 ps higher
ifeq ($(DESIGN_NAME),dgv_np_group)
export HOLD_SLACK_MARGIN    = 20
endif

# -----------------------------------------------------------------------------
# Node-plane store and message array
# -----------------------------------------------------------------------------

# The unit places the layout of the lane group as a hard block, and the
# columns of groups, the core's strip and its register files stand as
# np_array_geometry.tcl and np_array_macros.tcl give them. Two groups stand in
# one column east of the strip, with the ports on the west edge. Beside a
# single column of eight groups, 3.7 mm tall, the reset and the clock tree
# had to cross 1.9 mm from the port, so eight groups fold into two
# half-columns on either side of the strip, with the ports as M7 pins over the
# middle of the strip (np_array_pins.tcl).
ifeq ($(DESIGN_NAME),dgv_np_array_flat)
export DIE_AREA             = 0 0 634 1895
export CORE_AREA            = 10 10 624 1885
endif

# The two-group column for the unit of 16 rows
ifeq ($(DESIGN_NAME),dgv_np_array16_flat)
export DIE_AREA             = 0 0 365 960
export CORE_AREA            = 10 10 355 950
endif

# Both sizes take the abstract, timing models and GDS of the group layout, and
# the GDS of the PE layout that the group's GDS places
ifneq ($(filter dgv_np_array_flat dgv_np_array16_flat,$(DESIGN_NAME)),)
GROUP_RESULTS = $(PROJECT_ROOT)/build/pnr/dgv_np_group/results/$(PLATFORM)/dgv_np_group/base
PE_RESULTS    = $(PROJECT_ROOT)/build/pnr/dgv_pe/results/$(PLATFORM)/dgv_pe/base

export ADDITIONAL_LEFS     += $(GROUP_RESULTS)/dgv_np_group.lef
export ADDITIONAL_GDS       = $(GROUP_RESULTS)/6_final.gds $(PE_RESULTS)/6_final.gds
export WC_LIB_FILES        += $(GROUP_RESULTS)/dgv_np_group_WC.lib
export BC_LIB_FILES        += $(GROUP_RESULTS)/dgv_np_group_BC.lib
export PDN_TCL              = $(PROJECT_ROOT)/syn/np_array_pdn.tcl
export MACRO_PLACEMENT_TCL  = $(PROJECT_ROOT)/syn/np_array_macros.tcl
export IO_CONSTRAINTS       = $(PROJECT_ROOT)/syn/np_array_pins.tcl
export PRE_DETAIL_ROUTE_TCL = $(PROJECT_ROOT)/syn/macro_pin_keepout.tcl
export PLACE_PINS_ARGS      = -min_distance 1 -min_distance_in_tracks
export MACRO_ROWS_HALO_X    = 4
export MACRO_ROWS_HALO_Y    = 2
export CORE_UTILIZATION     =
endif

# The group carries its supply on M7 and routes no higher, and the unit's
# supply straps run on M8 over it. With M9 as the top layer, detailed routing
# of 16 rows left two minimum-step faults on M8 wires, so the unit's signals
# stay on M7 and below, which the core strip has room for.
ifneq ($(filter dgv_np_array_flat dgv_np_array16_flat,$(DESIGN_NAME)),)
export MAX_ROUTING_LAYER    = M7
export PRE_FINAL_REPORT_TCL = $(PROJECT_ROOT)/syn/upper_layer_rc.tcl
endif

# With one port latency of 600 ps, repair met hold with 60 ps in hand before
# routing, and the routed wires then took up to 93 ps of it at the outputs at
# BC, so repair keeps 100 ps in hand
ifneq ($(filter dgv_np_array_flat dgv_np_array16_flat,$(DESIGN_NAME)),)
export HOLD_SLACK_MARGIN    = 100
endif

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(PROJECT_ROOT)/syn/signoff.tcl
