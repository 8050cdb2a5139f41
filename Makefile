# Tacking-AM build, lint, elaboration and tests
SHELL := /bin/bash
ROOT := $(CURDIR)
BUILD_DIR ?= $(ROOT)/build
BUILDS := full one formal
TOP := tak_top
export TMPDIR ?= /tmp

UNIT_TESTS := $(sort $(patsubst dv/unit/%/runs,%,$(wildcard dv/unit/*/runs)))
TOP_TESTS := $(sort $(patsubst dv/top/%/runs,%,$(wildcard dv/top/*/runs)))

.PHONY: all ci lint elab test test-unit test-top lint-unit model-test mutants formal clean coverage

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

# The one-bank testbenches with line and covergroup coverage, checked by dv/coverage.py
coverage:
	BUILD_DIR=$(BUILD_DIR) dv/run_tests.sh --coverage --one-bank $(addprefix dv/unit/,$(UNIT_TESTS)) $(addprefix dv/top/,$(TOP_TESTS))

model-test:
	$(MAKE) -C dv/model test BUILD_DIR=$(BUILD_DIR)/model

clean:
	rm -rf $(BUILD_DIR)

# The test command that CI runs. Lint, elaboration, the model self-test, the testbenches and the
# mutants share one pool of JOBS slots (all cores by default), each step taking the slots it uses.
# The one-bank testbenches are coverage builds, so the same runs are checked by dv/coverage.py.
ci: | $(BUILD_DIR)
	@start=$$(date +%s); \
	BUILD_DIR=$(BUILD_DIR) dv/run_tests.sh --mutants --coverage --make lint:3 --make elab:3 --make model-test:1 \
	  $(addprefix dv/unit/,$(UNIT_TESTS)) $(addprefix dv/top/,$(TOP_TESTS)); rc=$$?; \
	echo "make ci: $$(( $$(date +%s) - start )) s wall, exit $$rc"; exit $$rc

# Both rate cases on the full build, 1,000 events each, on two slots (outside CI)
.PHONY: rate-full
rate-full: | $(BUILD_DIR)
	BUILD_DIR=$(BUILD_DIR) JOBS=$${JOBS:-2} python3 dv/top/tak_top/rate_full.py

# Bounded proof of context swap and kill at 16 patterns, outside CI for now
formal:
	mkdir -p $(BUILD_DIR)
	cd dv/formal/tak_bank && sby -f --prefix $(BUILD_DIR)/formal_tak_bank tak_bank.sby

# Deliberate test bugs, each applied to a copy; see dv/mutants/table.tsv
mutants: | $(BUILD_DIR)
	BUILD_DIR=$(BUILD_DIR) dv/mutants/run.sh

# Synthesis with the ORFS flow, then OpenSTA at the slow corner before placement (outside CI).
# SYNTH_TOP and SYNTH_PERIOD pick the design and the clock, synth-fit runs the fitter alone.
# The top takes tak_fit as a black box and links the netlist that synth-fit makes at 1.5 ns.
SYNTH_TOP ?= tak_top
SYNTH_PERIOD ?= 2778
FIT_PERIOD = 1500
SYNTH_WORK = $(BUILD_DIR)/synth
SYNTH_OUT = $(SYNTH_WORK)/$(SYNTH_TOP)
SYNTH_PARTS = $(if $(filter tak_top,$(SYNTH_TOP)),tak_fit) $(SYNTH_TOP)
SYNTH_NETLIST = $(SYNTH_WORK)/results/asap7/$(1)/base/1_2_yosys.v
ORFS = env TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  WORK_HOME=$(SYNTH_WORK)

.PHONY: synth synth-fit
synth:
	mkdir -p $(SYNTH_OUT)
	$(foreach part,$(SYNTH_PARTS),$(ORFS) SYNTH_TOP=$(part) \
	  SYNTH_PERIOD=$(if $(filter tak_fit,$(part)),$(FIT_PERIOD),$(SYNTH_PERIOD)) \
	  $(call SYNTH_NETLIST,$(part)) &&) true
	SYNTH_TOP=$(SYNTH_TOP) SYNTH_PERIOD=$(SYNTH_PERIOD) SYNTH_OUT=$(SYNTH_OUT) \
	  NETLIST="$(foreach part,$(SYNTH_PARTS),$(call SYNTH_NETLIST,$(part)))" \
	  STA_LIBS="$$($(ORFS) SYNTH_TOP=$(SYNTH_TOP) --no-print-directory print-LIB_FILES | \
	    sed -n 's/^LIB_FILES: //p')" \
	  /usr/bin/time -v -o $(SYNTH_OUT)/sta.time sta -no_splash -exit syn/sta.tcl >$(SYNTH_OUT)/sta.log
	python3 syn/report.py $(SYNTH_WORK) $(SYNTH_TOP) $(SYNTH_PARTS)

synth-fit:
	$(MAKE) synth SYNTH_TOP=tak_fit SYNTH_PERIOD=$(FIT_PERIOD)
