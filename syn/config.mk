# Oberlin-LSU on ASAP7, for the stock OpenROAD flow

OBL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= obl_top
export DESIGN_NICKNAME ?= oberlin_lsu

# Sources, in the order of the shipped file list
export VERILOG_FILES = $(addprefix $(OBL_ROOT)/,$(shell sed -e 's|//.*||' $(OBL_ROOT)/rtl/obl_rtl.f))
export VERILOG_DEFINES = -D OBL_SYNTH_MACROS
export SDC_FILE = $(OBL_ROOT)/syn/constraints.sdc

# Table sizes as NAME=VALUE pairs, empty for the full design. Each is a
# parameter of obl_top and of every unit that holds the table, so the same
# list serves a run of the top or of one unit.
OBL_SIZES ?=
export VERILOG_TOP_PARAMS = $(subst =, ,$(OBL_SIZES))

# Front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Procedural loops over every physical register and checkpoint run past the
# default limit of 4,000 iterations. Arrays are never inferred as memories,
# because the SRQ, store buffer and SVW tables are flip-flops with several ports
# and only obl_ram_sp maps to macros.
export SYNTH_SLANG_ARGS = --unroll-limit 100000 --no-implicit-memories
export ADDER_MAP_FILE :=

# Technology mapping
# Every module above the platform's keep size is mapped on its own. ABC's speed
# script grows faster than the netlist, and the flat design did not finish it
# in an hour.
export SYNTH_HIERARCHICAL = 1

# Predictor table macros behind obl_ram_sp
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# Most units take their core from the cell area. The units whose ports
# outnumber what that perimeter holds (the flow places about ten pins per
# micron of die edge on M4 and M5) get a fixed square die instead, sized for
# their pins with a third to spare. The units that hold large tables route
# more densely, so their cells are spread thinner: the rename unit did not
# finish detailed routing at 46% utilization.
export PLACE_DENSITY = 0.55
core_utilization := 40

dense_units := obl_bypass_rename obl_svw obl_store_buffer obl_commit_pipe
ifneq ($(filter $(DESIGN_NAME),$(dense_units)),)
  core_utilization := 25
endif

# Die side in um, for units limited by their pins
die_side_obl_reset_sync := 20
die_side_obl_ssn_alloc := 50
die_side_obl_evt_mark := 46
die_side_obl_verify := 110
die_side_obl_commit_pipe := 140
die_side := $(die_side_$(DESIGN_NAME))
ifneq ($(die_side),)
  export DIE_AREA = 0 0 $(die_side) $(die_side)
  export CORE_AREA = 2 2 $(shell expr $(die_side) - 2) $(shell expr $(die_side) - 2)
else ifneq ($(DESIGN_NAME),obl_bypass_pred)
  export CORE_UTILIZATION = $(core_utilization)
endif

# The commit pipeline's 5,778 port bits would need a 210 um die at the flow's
# default of two tracks between pins, twice the core of any other unit, and the
# router's memory grows with the die. Its pins take every track instead, which
# holds them on a 140 um die.
ifeq ($(DESIGN_NAME),obl_commit_pipe)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# Predictor floorplan
# The predictor holds 36 macros and only about 1,600 um2 of cells, so its die
# is set by the macros. Each obl_ram_sp copy is a pair of macro columns, three
# macros high with 0.48 um between them, facing each other across a 14 um
# channel (row 0 mirrored on the left, row 1 on the right). A write data or
# address bit then runs straight across the channel on M4, the rows in the
# channel get tap cells, and the back edges of neighbouring pairs abut. The six
# pairs sit between two bands of rows that take the pins and the rest of the
# logic, and the side edges are left to the macro backs. The die is kept this
# small because the router's memory grows with the power-rail vias of every
# row: on a 239 um die at 25% utilization it passed 15 GB.
ifeq ($(DESIGN_NAME),obl_bypass_pred)
  export DIE_AREA = 0 0 192 150
  export CORE_AREA = 2 2 189.5 148
  export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
  export MACRO_PLACEMENT_TCL = $(OBL_ROOT)/syn/pred_macros.tcl
endif

# Placement spread
# The table units, at a quarter of their core, are spread over all of it,
# with a free site beside every cell. At a fixed density of 0.55 or 0.40
# the placer packed their cells into clusters where about a third of the cells
# abutted a neighbour. There the M2 line ends at the pins of adjacent cells can
# come within the platform's end-of-line keep-out, the largest class of
# first-pass routing violations. The global padding is the wider one to leave
# detailed placement room. The density is the flow's lower bound for the padded
# cells plus a tenth of the free space, so it follows the cell area at any
# table size.
ifneq ($(filter $(DESIGN_NAME),$(dense_units)),)
  export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
  export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
  export PLACE_DENSITY_LB_ADDON = 0.10
endif

# Timing repair
# Hold is repaired on the estimated parasitics of the clock tree and the
# global routes, and the detailed routes can come out a few ps faster, so hold
# is repaired to 10 ps rather than to zero. In the predictor the macro write
# data inputs came out 11.6 ps faster after detailed routing (-1.5 ps at BC),
# so there hold is repaired to 20 ps, which left +1.8 ps. A margin of 30 ps
# took more hold buffers than the flow allows.
ifeq ($(DESIGN_NAME),obl_bypass_pred)
  export HOLD_SLACK_MARGIN = 20
else
  export HOLD_SLACK_MARGIN = 10
endif

# Final report
# The flow reports the worst slack over both corners, so a script of ours adds
# each corner's setup and hold slack and the count of unrouted nets.
export POST_FINAL_REPORT_TCL = $(OBL_ROOT)/syn/final_corners.tcl

# Yosys's abc hangs when TMPDIR is a long path.
export TMPDIR = /tmp
