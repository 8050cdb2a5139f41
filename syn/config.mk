# ORFS design configuration, read with DESIGN_CONFIG from the top-level Makefile
SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYNTH_TOP ?= tak_top

# Layout of one partition (make pnr PART=<name>). A unit of up to about 60,000 cells is laid out
# whole, and the wrappers under syn/ give a top to a group of small units. A larger unit is laid
# out as its repeated sub-unit and the rest, or at reduced parameters. syn/pnr_cut.tcl writes the
# rest of a unit with its sub-units cut out and their pins brought out as ports, and
# syn/pnr_split.tcl cuts a combination slot of the fitter at its stage 15 registers into two
# halves. Both write to the work folder.
PART ?=
PART_TOP_pencmon = tak_part_pencmon
PART_TOP_csrload = tak_part_csrload
PART_TOP_ingress = tak_ingress
PART_TOP_spy = tak_spy
PART_TOP_ssmap = tak_ssmap
PART_TOP_dedup = tak_dedup
PART_TOP_fitfront = tak_fit_slot_front
PART_TOP_fitback = tak_fit_slot_back
PART_TOP_hitlayer = tak_hitbuf_layer
PART_TOP_hitrest = tak_hitbuf_rest
PART_TOP_fetch = tak_comb_fetch
PART_TOP_combrest = tak_comb_rest
PART_TOP_rw = tak_rw
PART_TOP_slice = tak_bank_slice
PART_TOP_group = tak_bank_group
# The product front end whole, 476,038 cells, too large to lay out here
PART_TOP_fitprod = tak_fit_prod
PART_TOP_trkfifo = tak_fit_trkfifo
PART_TOP_chain = tak_chain
# The product front end is laid out as one hit place (tak_fit_prod_hit, 20,678 cells) and the
# rest, cut out by syn/pnr_cut.tcl at a reduced store depth (CUT_PARAMS_tak_fit_prod in the
# Makefile).
PART_TOP_fitprodhit = tak_fit_prod_hit
PART_TOP_fitprodrest = tak_fit_prod_rest

# The glue around the units, each cut out by syn/pnr_cut.tcl: the top of the bank without its
# slices, the fitter without its product front end, slots and track FIFO, and the top without
# its units
PART_TOP_bankrest = tak_bank_rest
PART_TOP_fitrest = tak_fit_rest
PART_TOP_toprest = tak_top_rest

# The bank slice at its fewest groups, two of two patterns each. The bank stage, candidate queue
# and group pick are all there, but the pick chooses between two groups instead of sixteen.
PART_PARAMS_slice = BANK_PATTERNS 4 GROUP_PATTERNS 2

# The road warrior is 87,866 cells at its 64-road window and is laid out at a window of 4, the
# fewest at which a new road is compared with several open roads in one cycle and can drop more
# than one of them. The ring pointers and marker tags keep more than one bit.
PART_PARAMS_rw = WINDOW 4

# The ingress port holds 32 RAM macros. At 42% utilization detailed placement found no site for
# four repeaters that global routing inserted between them, so it is floorplanned at 30% with a
# wider halo around each macro.
PART_UTIL_ingress = 30
PART_HALO_ingress = 5 5

# Detailed routing of dedup at 40% was still clearing thousands of violations around the window
# compare in its second iteration, so it is floorplanned at 25%.
PART_UTIL_dedup = 25

# At 40% the macro placer left an M2 channel beside the track FIFO's twelve register files that the
# power grid could not repair (PDN-0179), so it is floorplanned at 30%.
PART_UTIL_trkfifo = 30

PART_SPLIT = $(if $(filter fitfront fitback,$(PART)),$(WORK_HOME)/split/tak_fit_slot_split.v)
PART_RESTS = hitrest combrest fitprodrest bankrest fitrest toprest
PART_CUT = $(if $(filter $(PART_RESTS),$(PART)),$(WORK_HOME)/cut/$(PART_TOP_$(PART)).v)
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
export VERILOG_FILES += $(if $(PART),$(wildcard $(SYN_ROOT)/syn/tak_part_*.v) $(PART_SPLIT) $(PART_CUT))
export VERILOG_INCLUDE_DIRS = $(SYN_ROOT)/rtl
include $(SYN_ROOT)/syn/parts.mk
ifeq ($(SYNTH_TOP),tak_top)
export VERILOG_TOP_PARAMS = $(subst =, ,$(patsubst -G%,%,$(filter -G%,$(RTL_LIST))))
endif
ifneq ($(SYNTH_BUILD),)
ifneq ($(SYNTH_BUILD_PARAMS_$(SYNTH_TOP)),)
BUILD_PARAMS := $(filter $(foreach name,$(SYNTH_BUILD_PARAMS_$(SYNTH_TOP)),-G$(name)=%),$(RTL_LIST))
export VERILOG_TOP_PARAMS = $(subst =, ,$(patsubst -G%,%,$(BUILD_PARAMS)))
endif
endif
ifneq ($(PART_PARAMS_$(PART)),)
export VERILOG_TOP_PARAMS = $(PART_PARAMS_$(PART))
endif
# The linked parts are synthesized alone, each once, and linked for timing. Every module is kept,
# because the size threshold of keep_hierarchy fails on a black box without a cost.
# A partition takes no links and is synthesized whole, apart from its own black boxes below.
ifeq ($(PART),)
ifneq ($(SYNTH_LINKS_$(SYNTH_TOP)),)
export SYNTH_BLACKBOXES = $(SYNTH_LINKS_$(SYNTH_TOP))
export SYNTH_MINIMUM_KEEP_SIZE =
endif
endif
export SDC_FILE = $(SYN_ROOT)/syn/constraint.sdc
export ABC_CLOCK_PERIOD_IN_PS = $(SYNTH_PERIOD)

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

# The top parameters of each read go into its log, where dv/gls/link.py finds those of a linked part
export SYNTH_CANONICALIZE_TCL = $(SYN_ROOT)/syn/log_params.tcl

# Every synchronous reset or set is kept as the last gate ahead of its flop, so that a netlist
# leaves reset from X in simulation too. The map replaces the platform's latch map, which is the
# flow's one techmap ahead of dfflibmap, and maps the two latches as well.
export LATCH_MAP_FILE = $(SYN_ROOT)/syn/tak_reset_last.v

# Every RAM goes through the wrappers, which keep at most 4,096 bits in flops. The limit is raised
# for the road window of rw (64 x 144), a register array whose words are all compared at once, so
# it cannot be a macro.
export SYNTH_MEMORY_MAX_BITS = 9216

# RAM macros that the wrappers in rtl/lib instantiate
MACROS = fakeram7_2048x39 fakeram_256x64 fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = $(or $(PART_HALO_$(PART)),2 2)

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and repair of a partition. Sign-off asks for 20 ps of hold at the fast corner. Repair
# aims at 40 ps, because detailed routing took up to 13 ps of hold from the repaired paths (dedup,
# spy, the ingress).
ifneq ($(PART),)
export SYNTH_HIERARCHICAL = 0
export CORE_UTILIZATION ?= $(or $(PART_UTIL_$(PART)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
SIGNOFF_HOLD_MARGIN = 20
export HOLD_SLACK_MARGIN = 40

# The netlist check compares both sides from the zero state, which is only the same state when
# the netlist keeps the register encoding of the RTL, so state machines are not recoded.
export SYNTH_ARGS += -nofsm
endif

# A rest is mostly wiring to its cut sub-units, so its square die is sized for the port bits
# instead of the cells, at about 3.6 port bits per micron of core edge, with the core 2 um inside
# the die. The wires that pass straight from an input of a rest to an output are not in it
# (syn/pnr_wires.py), because they join sub-units or ports of the unit and belong with the wires
# between partitions, which no layout holds.
PART_DIE_hitrest = 56
PART_DIE_toprest = 62
PART_DIE_bankrest = 170
PART_DIE_combrest = 180
PART_DIE_fitrest = 180

# The rest of the product front end has 8,007 port bits at its reduced store, 4,352 of them the
# products to the slots and 2,304 the constants to its two hit places, and none is a straight wire.
PART_DIE_fitprodrest = 560

ifneq ($(PART_CUT),)
PART_DIE := $(PART_DIE_$(PART))
PART_CORE := $(shell expr $(PART_DIE) - 2)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 $(PART_DIE) $(PART_DIE)
export CORE_AREA = 2 2 $(PART_CORE) $(PART_CORE)
endif

# Detailed routing of the rest of the comb on a 280 um die for all of its port bits went past the
# machine's 24 GB on six threads, with most of it held by the workers, so the rest of the product
# front end, the one rest still sized for several thousand port bits, routes on three threads.
ifeq ($(PART),fitprodrest)
export NUM_CORES = 3
endif
