# Layout of one block on ASAP7 with the stock flow. The caller names the
# block (BLOCK_NAME), its top module (BLOCK_TOP) and its synthesized netlist
# (BLOCK_NETLIST).

export PLATFORM = asap7
export DESIGN_NAME = $(BLOCK_TOP)
export DESIGN_NICKNAME = $(BLOCK_NAME)

export SYNTH_NETLIST_FILES = $(BLOCK_NETLIST)
export SDC_FILE = $(dir $(lastword $(MAKEFILE_LIST)))block.sdc
ifneq ($(filter pair_%,$(BLOCK_NAME)),)
export SDC_FILE = $(dir $(lastword $(MAKEFILE_LIST)))pair.sdc
endif

# Memory macros of the arrays, the repair image, the result file, the
# analysis lane state and the recorder
MACROS = fakeram_256x128 fakeram_256x64 fakeram_512x8 fakeram_32x46 \
  fakeram7_256x32 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners. The macros have one Liberty view, used at both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40

# The online engine and the online port have many ports for their logic, so
# their pins, not their cells, set the die. A lower utilization gives them
# the perimeter that the pins need.
ifeq ($(BLOCK_NAME),online)
export CORE_UTILIZATION = 30
endif
ifeq ($(BLOCK_NAME),online_port)
export CORE_UTILIZATION = 15
endif

# The result file is one tall macro with little logic beside it, so it needs
# a core at least as high as the macro.
ifeq ($(BLOCK_NAME),result_file)
export CORE_UTILIZATION = 10
endif
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# The repair registers' clock gates are instances of the integrated
# clock-gate cell, which the platform bars from use. They are marked
# untouchable once the netlist is read, so that repair does not size or
# remove them.
LAYOUT_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
export POST_FLOORPLAN_TCL = $(LAYOUT_DIR)keep_clock_gates.tcl

# Figures per corner, clock gates and unrouted nets after the final report
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)final_figures.tcl
