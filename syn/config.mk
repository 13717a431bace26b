# Butterfly-DMC flow configuration

# pick the unit
UNIT ?= bfy_sched

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# read the shipped file list without checkers, the NoC's for NoC units
ifneq ($(filter bfy_noc_%,$(UNIT)),)
RTL_LIST := rtl/bfy_noc.f
else
RTL_LIST := rtl/bfy_dmc.f
endif
export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(shell cat $(PROJECT_DIR)/$(RTL_LIST)))
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Leave the adder map empty to keep adders out of the platform's
# half-strength full and half adder cells, which are slow at the WC corner.
export ADDER_MAP_FILE =

# slow and fast corners, signed off at the slow one
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LIBS ?=
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# macro handling, no macro is expected
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Timing repair after clock tree synthesis and global route goes through
# a hook that raises the resizer's buffer limit, so that the input hold
# paths can be buffered in full.
export PRE_CTS_TCL = $(SYN_DIR)/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/hold_repair.tcl

# floorplan defaults
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON ?= 0.20

# per-unit settings
include $(SYN_DIR)/units/$(UNIT).mk
