# Tacking-AM build, lint, elaboration and tests
SHELL := /bin/bash
ROOT := $(CURDIR)
BUILD_DIR ?= $(ROOT)/build
BUILDS := full one formal
TOP := tak_top
export TMPDIR ?= /tmp

UNIT_TESTS := $(sort $(patsubst dv/unit/%/runs,%,$(wildcard dv/unit/*/runs)))
TOP_TESTS := $(sort $(patsubst dv/top/%/runs,%,$(wildcard dv/top/*/runs)))

.PHONY: all ci lint elab test test-unit test-top lint-unit model-test mutants formal clean

all: lint elab test

# Verilator waivers are in rtl/lint.vlt, each with its reason. The builds are linted side by side.
lint: | $(BUILD_DIR)
	@for b in $(BUILDS); do \
	  ( { echo "lint $$b: verilator"; \
	      verilator --lint-only -Wall rtl/lint.vlt -f rtl/tak_$$b.f --top-module $(TOP) && \
	      echo "lint $$b: slang" && \
	      slang -q -f rtl/tak_$$b.f --top $(TOP); } >$(BUILD_DIR)/lint_$$b.log 2>&1; \
	    echo $$? >$(BUILD_DIR)/lint_$$b.rc ) & \
	done; wait
	@for b in $(BUILDS); do \
	  if [ "$$(cat $(BUILD_DIR)/lint_$$b.rc)" = 0 ]; then echo "lint $$b passed"; \
	  else echo "lint $$b failed, see $(BUILD_DIR)/lint_$$b.log"; tail -n 30 $(BUILD_DIR)/lint_$$b.log; exit 1; fi; \
	done
	@echo "lint passed on builds: $(BUILDS)"

lint-unit:
	verilator --lint-only -Wall rtl/lint.vlt +incdir+rtl rtl/lib/*.v rtl/$(UNIT)*.v --top-module $(UNIT)
	slang -q +incdir+rtl rtl/lib/*.v rtl/$(UNIT)*.v --top $(UNIT)

elab:
	@for b in $(BUILDS); do \
	  ( yosys -q -l $(BUILD_DIR)/elab_$$b.log -p "read_slang -f rtl/tak_$$b.f --top $(TOP); \
	    hierarchy -check -top $(TOP); proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert" \
	    >/dev/null 2>&1; echo $$? >$(BUILD_DIR)/elab_$$b.rc ) & \
	done; wait
	@for b in $(BUILDS); do \
	  if [ "$$(cat $(BUILD_DIR)/elab_$$b.rc)" = 0 ]; then echo "elab $$b passed"; \
	  else echo "elab $$b failed, see $(BUILD_DIR)/elab_$$b.log"; tail -n 20 $(BUILD_DIR)/elab_$$b.log; exit 1; fi; \
	done
	@echo "elab passed on builds: $(BUILDS)"

$(BUILD_DIR):
	mkdir -p $@

elab: | $(BUILD_DIR)

test: model-test
	BUILD_DIR=$(BUILD_DIR) dv/run_tests.sh $(addprefix dv/unit/,$(UNIT_TESTS)) $(addprefix dv/top/,$(TOP_TESTS))

test-unit:
	BUILD_DIR=$(BUILD_DIR) dv/run_tests.sh dv/unit/$(UNIT)

test-top:
	BUILD_DIR=$(BUILD_DIR) dv/run_tests.sh $(addprefix dv/top/,$(TOP_TESTS))

model-test:
	$(MAKE) -C dv/model test BUILD_DIR=$(BUILD_DIR)/model

clean:
	rm -rf $(BUILD_DIR)

# The test command that CI runs. Lint, elaboration, the model self-test, the testbenches and the
# mutants share one pool of JOBS slots (all cores by default), each step taking the slots it uses.
ci: | $(BUILD_DIR)
	@start=$$(date +%s); \
	BUILD_DIR=$(BUILD_DIR) dv/run_tests.sh --mutants --make lint:3 --make elab:3 --make model-test:1 \
	  $(addprefix dv/unit/,$(UNIT_TESTS)) $(addprefix dv/top/,$(TOP_TESTS)); rc=$$?; \
	echo "make ci: $$(( $$(date +%s) - start )) s wall, exit $$rc"; exit $$rc

# Bounded proof of context swap and kill at 16 patterns, outside CI for now
formal:
	mkdir -p $(BUILD_DIR)
	cd dv/formal/tak_bank && sby -f --prefix $(BUILD_DIR)/formal_tak_bank tak_bank.sby

# Deliberate test bugs, each applied to a copy; see dv/mutants/table.tsv
mutants: | $(BUILD_DIR)
	BUILD_DIR=$(BUILD_DIR) dv/mutants/run.sh

# Synthesis with the ORFS flow, then OpenSTA at the slow corner before placement (outside CI).
# SYNTH_TOP and SYNTH_PERIOD pick the design and the clock, synth-fit runs the fitter alone.
# The bank group (128 instances) and the fitter are synthesized once each as parts of their own
# and linked into the top as black boxes. The fitter runs at 1.5 ns, the rest at SYNTH_PERIOD.
# SYNTH_FROM names another synthesis work folder whose finished parts are copied instead of
# synthesized again. It is meant for a part whose sources have not changed since that run.
SYNTH_TOP ?= tak_top
SYNTH_PERIOD ?= 2778
FIT_PERIOD = 1500
SYNTH_LINKED = tak_bank_group tak_fit
SYNTH_FROM ?=
SYNTH_WORK = $(BUILD_DIR)/synth
SYNTH_OUT = $(SYNTH_WORK)/$(SYNTH_TOP)
SYNTH_PARTS = $(if $(filter tak_top,$(SYNTH_TOP)),$(SYNTH_LINKED)) $(SYNTH_TOP)
SYNTH_NETLIST = $(SYNTH_WORK)/results/asap7/$(1)/base/1_2_yosys.v
PART_PERIOD = $(if $(filter tak_fit,$(1)),$(FIT_PERIOD),$(SYNTH_PERIOD))
ORFS = env TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  WORK_HOME=$(SYNTH_WORK)

# OpenSTA on one part, with the models of the parts linked into it. A linked part writes its model.
SYNTH_STA = mkdir -p $(SYNTH_WORK)/$(1) && \
  SYNTH_TOP=$(1) SYNTH_PERIOD=$(call PART_PERIOD,$(1)) SYNTH_WORK=$(SYNTH_WORK) \
  SYNTH_OUT=$(SYNTH_WORK)/$(1) NETLIST=$(call SYNTH_NETLIST,$(1)) \
  LINKED="$(if $(filter $(SYNTH_TOP),$(1)),$(filter-out $(1),$(SYNTH_PARTS)))" \
  MODEL=$(if $(filter $(SYNTH_TOP),$(1)),,$(SYNTH_WORK)/$(1)/$(1).lib) \
  STA_LIBS="$$($(ORFS) SYNTH_TOP=$(1) --no-print-directory print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
  /usr/bin/time -v -o $(SYNTH_WORK)/$(1)/sta.time sta -no_splash -exit syn/sta.tcl \
  >$(SYNTH_WORK)/$(1)/sta.log

.PHONY: synth synth-fit
synth:
	mkdir -p $(SYNTH_OUT)
	$(if $(SYNTH_FROM),syn/reuse.sh $(SYNTH_FROM) $(SYNTH_WORK) $(SYNTH_PARTS))
	$(foreach part,$(SYNTH_PARTS),$(ORFS) SYNTH_TOP=$(part) SYNTH_PERIOD=$(call PART_PERIOD,$(part)) \
	  SYNTH_LINKED="$(SYNTH_LINKED)" $(call SYNTH_NETLIST,$(part)) &&) true
	$(foreach part,$(SYNTH_PARTS),$(call SYNTH_STA,$(part)) &&) true
	python3 syn/report.py $(SYNTH_WORK) $(SYNTH_TOP) $(SYNTH_PARTS)

synth-fit:
	$(MAKE) synth SYNTH_TOP=tak_fit SYNTH_PERIOD=$(FIT_PERIOD)

# Layout of one partition with the ORFS flow (outside CI): make pnr PART=<name>, with the names in
# syn/config.mk. Setup is timed at WC and hold at BC on the extracted parasitics of the routed block.
PNR_WORK = $(BUILD_DIR)/pnr
PNR_CORES ?= 4
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PART)/base
PNR_ORFS = env TMPDIR=/tmp NUM_CORES=$(PNR_CORES) $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(PNR_WORK) PART=$(PART)

.PHONY: pnr netlist-check lint-syn
pnr:
	@test -n "$(PART)" || { echo "pnr: give PART=<name>"; exit 1; }
	$(PNR_ORFS) $(PNR_WORK)/logs/asap7/$(PART)/base/6_report.log $(PNR_RESULTS)/6_final.v
	$(PNR_ORFS) run RUN_SCRIPT=$(ROOT)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=pnr_sta >/dev/null
	python3 syn/pnr_report.py $(PNR_WORK) $(PART)

# Sequential equivalence of a routed partition with its RTL (outside CI). Yosys builds a miter on
# the cell functions of the liberty files, both sides from a zero state, and ABC proves it (dprove).
# Anything but a proof fails. Partitions with RAM macros are not supported, since the macros have
# no function to compare.
netlist-check:
	@test -n "$(PART)" || { echo "netlist-check: give PART=<name>"; exit 1; }
	mkdir -p $(PNR_WORK)/check/$(PART)
	grep -v '^-G' rtl/tak_full.f >$(PNR_WORK)/check/$(PART)/rtl.f
	CHECK_TOP=$$($(PNR_ORFS) --no-print-directory print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: //p') \
	  CHECK_OUT=$(PNR_WORK)/check/$(PART) CHECK_FILES=$(PNR_WORK)/check/$(PART)/rtl.f \
	  CHECK_WRAPPERS="$(wildcard syn/tak_part_*.v)" CHECK_NETLIST=$(PNR_RESULTS)/6_final.v \
	  CHECK_LIBS="$$($(PNR_ORFS) --no-print-directory print-LIB_FILES | sed -n 's/^LIB_FILES: //p' | \
	    tr ' ' '\n' | grep -v /fake)" \
	  yosys -q -l $(PNR_WORK)/check/$(PART)/miter.log -c syn/netlist_check.tcl
	cd $(PNR_WORK)/check/$(PART) && /usr/bin/time -f "dprove: %e s, %M kB" \
	  timeout 3600 yosys-abc -c "read_aiger miter.aig; print_stats; dprove -v" 2>&1 | tee dprove.log
	grep -q "Networks are equivalent" $(PNR_WORK)/check/$(PART)/dprove.log
	@echo "netlist-check $(PART): routed netlist equivalent to the RTL"

# The partition wrappers under syn/, linted on the full-size sources
lint-syn: | $(BUILD_DIR)
	grep -v '^-G' rtl/tak_full.f >$(BUILD_DIR)/syn.f
	for top in $(basename $(notdir $(wildcard syn/tak_part_*.v))); do \
	  verilator --lint-only -Wall rtl/lint.vlt -f $(BUILD_DIR)/syn.f syn/$$top.v --top-module $$top && \
	  slang -q -f $(BUILD_DIR)/syn.f syn/$$top.v --top $$top || exit 1; \
	done
