# ORFS design configuration, read with DESIGN_CONFIG from the top-level Makefile
SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYNTH_TOP ?= tak_top

# Layout of one partition (make pnr PART=<name>). Each partition names its top module, and the
# wrappers under syn/ give a top to the ones that are a group of units. A combination slot of the
# fitter is too large for one layout here, so syn/pnr_split.tcl cuts it at its stage 15 registers
# into two halves, written to the work folder.
PART ?=
PART_TOP_group = tak_bank_group
PART_TOP_front = tak_part_front
PART_TOP_road = tak_part_road
PART_TOP_control = tak_part_control
PART_TOP_fitfront = tak_fit_slot_front
PART_TOP_fitback = tak_fit_slot_back
PART_SPLIT = $(if $(filter fitfront fitback,$(PART)),$(WORK_HOME)/split/tak_fit_slot_split.v)
ifneq ($(PART),)
override SYNTH_TOP := $(PART_TOP_$(PART))
ifeq ($(SYNTH_TOP),)
$(error unknown partition $(PART))
endif
endif
SYNTH_PERIOD ?= 2778
RTL_LIST := $(shell cat $(SYN_ROOT)/rtl/tak_full.f)
# Another build of the top for make gls (SYNTH_BUILD=one reads rtl/tak_one.f)
ifneq ($(SYNTH_BUILD),)
RTL_LIST := $(shell cat $(SYN_ROOT)/rtl/tak_$(SYNTH_BUILD).f)
endif

export PLATFORM = asap7
export DESIGN_NAME = $(SYNTH_TOP)
export DESIGN_NICKNAME = $(or $(PART),$(SYNTH_TOP))

# Sources of the full-size build, with the macro models left out
export VERILOG_FILES = $(addprefix $(SYN_ROOT)/,$(filter-out rtl/lib/fake% rtl/lib/tak_macro_model.v,$(filter %.v,$(RTL_LIST))))
export VERILOG_FILES += $(if $(PART),$(wildcard $(SYN_ROOT)/syn/tak_part_*.v) $(PART_SPLIT))
export VERILOG_INCLUDE_DIRS = $(SYN_ROOT)/rtl
include $(SYN_ROOT)/syn/parts.mk
ifeq ($(SYNTH_TOP),tak_top)
export VERILOG_TOP_PARAMS = $(subst =, ,$(patsubst -G%,%,$(filter -G%,$(RTL_LIST))))
endif
# The linked parts are synthesized alone, each once, and linked for timing. Every module is kept,
# because the size threshold of keep_hierarchy fails on a black box without a cost.
ifneq ($(SYNTH_LINKS_$(SYNTH_TOP)),)
export SYNTH_BLACKBOXES = $(SYNTH_LINKS_$(SYNTH_TOP))
export SYNTH_MINIMUM_KEEP_SIZE =
endif
export SDC_FILE = $(SYN_ROOT)/syn/constraint.sdc
export ABC_CLOCK_PERIOD_IN_PS = $(SYNTH_PERIOD)

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

# Every RAM goes through the wrappers, which keep at most 4,096 bits in flops. The limit is raised
# for two register arrays that are read in parallel and cannot be macros: the track FIFO of the
# fitter (64 x 258, two writes and two reads per cycle) and the road window of rw (64 x 144).
export SYNTH_MEMORY_MAX_BITS = 16512

# RAM macros that the wrappers in rtl/lib instantiate
MACROS = fakeram7_2048x39 fakeram_256x64 fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and repair of a partition. The hold margin is kept at the fast corner.
ifneq ($(PART),)
export SYNTH_HIERARCHICAL = 0
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export HOLD_SLACK_MARGIN = 20
endif

# The fitter halves run at the fitter's stage limit. Their ports are register and macro pins on
# both sides, so they take smaller port budgets than the units.
ifneq ($(PART_SPLIT),)
export SYNTH_PERIOD = 1500
export SDC_FILE = $(SYN_ROOT)/syn/pnr_fit.sdc
endif
