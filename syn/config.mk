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
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# Final report
# The flow reports the worst slack over both corners, so a script of ours adds
# each corner's setup and hold slack and the count of unrouted nets.
export POST_FINAL_REPORT_TCL = $(OBL_ROOT)/syn/final_corners.tcl

# Yosys's abc hangs when TMPDIR is a long path.
export TMPDIR = /tmp
