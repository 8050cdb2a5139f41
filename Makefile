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
