# Tacking-AM build, lint, elaboration and tests
SHELL := /bin/bash
ROOT := $(CURDIR)
BUILD_DIR ?= $(ROOT)/build
BUILDS := full one formal
TOP := tak_top
export TMPDIR ?= /tmp

UNIT_TESTS := $(sort $(patsubst dv/unit/%/runs,%,$(wildcard dv/unit/*/runs)))
TOP_TESTS := $(sort $(patsubst dv/top/%/runs,%,$(wildcard dv/top/*/runs)))

.PHONY: all ci lint elab test test-unit test-top lint-unit model-test mutants formal formal-deep clean coverage test-full mutants-eqy mutants-check

all: lint elab test

# The Verilator waivers are inline in the RTL, each after a comment that gives its reason, and
# rtl/lint.vlt holds none. slang has no waivers. The builds are linted side by side. Every file
# of rtl/ and rtl/lib/ must also be exactly as verible-verilog-format writes it.
RTL_SOURCES := $(wildcard rtl/*.v rtl/*.vh rtl/lib/*.v)
lint: | $(BUILD_DIR)
	@command -v verible-verilog-format >/dev/null || { echo "lint failed: verible-verilog-format not found"; exit 1; }
	@differ=$$(for f in $(RTL_SOURCES); do verible-verilog-format --verify $$f >/dev/null 2>&1 || echo $$f; done); \
	if [ -n "$$differ" ]; then echo "lint failed, not formatted by verible-verilog-format:" $$differ; exit 1; fi; \
	echo "lint: $(words $(RTL_SOURCES)) files formatted as verible-verilog-format writes them"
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
	BUILD_DIR=$(BUILD_DIR) dv/run_tests.sh --make reset-x:1 $(addprefix dv/unit/,$(UNIT_TESTS)) \
	  $(addprefix dv/top/,$(TOP_TESTS))

test-unit:
	BUILD_DIR=$(BUILD_DIR) dv/run_tests.sh dv/unit/$(UNIT)

test-top:
	BUILD_DIR=$(BUILD_DIR) dv/run_tests.sh $(addprefix dv/top/,$(TOP_TESTS))

# The one-bank testbenches with line and covergroup coverage, checked by dv/coverage.py
coverage:
	BUILD_DIR=$(BUILD_DIR) dv/run_tests.sh --coverage --builds one $(addprefix dv/unit/,$(UNIT_TESTS)) $(addprefix dv/top/,$(TOP_TESTS))

model-test:
	$(MAKE) -C dv/model test BUILD_DIR=$(BUILD_DIR)/model

# Reset from X on the RTL in Icarus, by the reset testbench of the netlist runs, on the one-bank
# and formal builds after a reset of each length in RESET_X_CYCLES. make test and make ci run it
# as one job of their pool.
RESET_X_BUILDS ?= one formal
RESET_X_CYCLES ?= 1 16
.PHONY: reset-x
reset-x: | $(BUILD_DIR)
	@rc=0; \
	for build in $(RESET_X_BUILDS); do for cycles in $(RESET_X_CYCLES); do \
	  out=$(BUILD_DIR)/reset_x_$$cycles; mkdir -p $$out; start=$$(date +%s); \
	  if BUILD_DIR=$$out dv/gls/reset_x.sh rtl/tak_$$build.f +reset_cycles=$$cycles >$$out/$$build.log 2>&1; \
	  then result=passed; else result=failed; rc=1; fi; \
	  echo "reset-x $$build build, $$cycles-cycle reset: $$result in $$(( $$(date +%s) - start )) s"; \
	  grep -E '^(PASS|FAIL)' $$out/$$build.log | head -n 5; \
	done; done; exit $$rc

clean:
	rm -rf $(BUILD_DIR)

# The test command that CI runs. Lint, elaboration, the model self-test, the proofs, reset from X,
# the one-bank testbenches and the mutants share one pool of JOBS slots (all CPUs by default),
# each step taking the slots it uses. The one-bank testbenches are coverage builds, so the same runs are checked by
# dv/coverage.py. The full-build runs are left to test-full, because their build and simulation
# alone would take most of CI's CPU budget, and the mutant rows on the tak_bank and tak_top
# testbenches to make mutants (dv/mutants/ci lists the folders whose rows run in CI). CI_STEPS
# lists the make targets that join the pool.
CI_STEPS ?= mutants-check:1 lint:3 elab:3 model-test:1 formal:2 reset-x:1
ci: | $(BUILD_DIR)
	@start=$$(date +%s); \
	BUILD_DIR=$(BUILD_DIR) MUTANT_FOLDERS=dv/mutants/ci \
	  dv/run_tests.sh --mutants --coverage --builds one $(addprefix --make ,$(CI_STEPS)) \
	  $(addprefix dv/unit/,$(UNIT_TESTS)) $(addprefix dv/top/,$(TOP_TESTS)); rc=$$?; \
	echo "make ci: $$(( $$(date +%s) - start )) s wall, exit $$rc"; exit $$rc

# The runs of dv/top/tak_top/runs.full on the full build (outside CI)
test-full: | $(BUILD_DIR)
	BUILD_DIR=$(BUILD_DIR) dv/run_tests.sh --builds full dv/top/tak_top

# The bank self-test runs that CI leaves out: runs.selftest of dv/top/tak_top on the one-bank
# build, and runs.selftest.full on the full build. The other one-bank self-test runs are in runs.
.PHONY: test-selftest test-selftest-full
test-selftest: | $(BUILD_DIR)
	BUILD_DIR=$(BUILD_DIR) dv/run_tests.sh --list selftest --builds one dv/top/tak_top

test-selftest-full: | $(BUILD_DIR)
	BUILD_DIR=$(BUILD_DIR) dv/run_tests.sh --list selftest --builds full dv/top/tak_top

# Both rate cases on the full build, 1,000 events each, on two slots (outside CI)
.PHONY: rate-full
rate-full: | $(BUILD_DIR)
	BUILD_DIR=$(BUILD_DIR) JOBS=$${JOBS:-2} python3 dv/top/tak_top/rate_full.py

# Proofs of dv/formal, one after the other on FORMAL_JOBS cores. An entry proof:task runs one
# task of the proof's sby file. Each sby file sets its own time limit, and a failed, undecided
# or timed-out proof fails the target. formal-deep runs the bank proof's deeper BMC and its
# covers, which take hours, and the self-test's BMC with the real bank, and stays outside CI.
FORMAL_PROOFS := tak_fifo tak_ingress_fifo tak_fit_credit tak_fit_trkfifo tak_bank_pattern tak_bank_leaf tak_bank:bmc \
  tak_bank_readout:prove tak_bank_readout:cover tak_bank_readout:swap tak_bank_fired:prove \
  tak_bank_fired:cover tak_selftest:prove tak_selftest:cover tak_chain:prove tak_chain:cover
FORMAL_DEEP := tak_bank:deep tak_bank:cover tak_selftest:wired
FORMAL_JOBS ?= 2
define run_proofs
	@mkdir -p $(BUILD_DIR)/formal; rc=0; \
	for entry in $(1); do \
	  p=$${entry%%:*}; task=$$( [ "$$p" = "$$entry" ] || echo $${entry#*:} ); \
	  log=$(BUILD_DIR)/formal/$$p$${task:+_$$task}.log; start=$$(date +%s); \
	  ( cd dv/formal/$$p && sby -f -j $(FORMAL_JOBS) --prefix $(BUILD_DIR)/formal/$$p $$p.sby $$task ) \
	    >$$log 2>&1; r=$$?; \
	  if [ $$r = 0 ]; then result=passed; else result=failed; rc=1; fi; \
	  echo "formal $$entry $$result in $$(( $$(date +%s) - start )) s"; \
	  grep -E 'DONE|failed assertion' $$log | sed 's/^SBY [0-9:]* //'; \
	done; exit $$rc
endef

# The harnesses and the concurrent form of their checkers also run in Verilator, from random
# initial state with a fixed seed as the testbenches do, the induction lemmas of the self-test
# harness included (LEMMAS). The width waiver of three harnesses is in tb_formal_sim.vlt with its
# reason.
FORMAL_SIM_SEED ?= 1
FORMAL_SIM_FILES := dv/formal/sim/tb_formal_sim.vlt rtl/lib/tak_fifo.v rtl/tak_ingress_fifo.v rtl/lib/tak_ram_1r1w.v \
  rtl/lib/tak_ram_1r1w_model.v rtl/lib/tak_macro_model.v rtl/lib/fakeregfile_128x64.v rtl/lib/fakeregfile_32x46.v \
  rtl/tak_bank_pattern.v rtl/tak_bank_leaf.v rtl/tak_bank_group.v rtl/tak_bank_slice.v \
  rtl/tak_bank_stage.v rtl/tak_bank.v rtl/tak_penc.v rtl/tak_csr_selftest.v rtl/tak_chain_queue.v \
  rtl/tak_chain_up.v rtl/tak_chain_merge.v rtl/tak_chain_out.v rtl/tak_chain.v dv/check/tak_fifo_chk.sv \
  dv/check/tak_ingress_fifo_ref_chk.sv dv/check/tak_bank_leaf_ref_chk.sv \
  dv/check/tak_bank_pattern_ref_chk.sv dv/check/tak_bank_road_chk.sv \
  dv/check/tak_bank_fired_ref_chk.sv \
  dv/formal/tak_fifo/tak_fifo_fv.sv dv/formal/tak_ingress_fifo/tak_ingress_fifo_fv.sv \
  dv/formal/tak_bank_leaf/tak_bank_leaf_fv.sv dv/formal/tak_bank_pattern/tak_bank_pattern_fv.sv \
  dv/formal/lib/tak_bank_penc_fv.sv dv/formal/tak_bank/tak_bank_fv.sv \
  dv/formal/tak_bank_fired/tak_bank_fired_fv.sv dv/formal/tak_selftest/tak_selftest_fv.sv \
  dv/check/tak_chain_chk.sv dv/formal/tak_chain/tak_chain_fv.sv \
  dv/formal/sim/tb_formal_sim.sv

formal: | $(BUILD_DIR)
	$(call run_proofs,$(FORMAL_PROOFS))
	@start=$$(date +%s); \
	verilator --binary --timing --assert --x-assign unique --x-initial unique +incdir+rtl +define+LEMMAS \
	  $(FORMAL_SIM_FILES) --top-module tb_formal_sim -Mdir $(BUILD_DIR)/formal/sim -o tb_formal_sim \
	  -j $(FORMAL_JOBS) >$(BUILD_DIR)/formal/sim.log 2>&1 && \
	$(BUILD_DIR)/formal/sim/tb_formal_sim +verilator+rand+reset+2 +verilator+seed+$(FORMAL_SIM_SEED) \
	  >>$(BUILD_DIR)/formal/sim.log 2>&1; \
	r=$$?; echo "formal sim (seed $(FORMAL_SIM_SEED)) $$( [ $$r = 0 ] && echo passed || echo failed ) in $$(( $$(date +%s) - start )) s"; \
	[ $$r = 0 ] || { tail -n 20 $(BUILD_DIR)/formal/sim.log; exit 1; }

formal-deep: | $(BUILD_DIR)
	$(call run_proofs,$(FORMAL_DEEP))

# eqy proof that tak_fit_prod is unchanged by moving its hit places into tak_fit_prod_hit, against
# the tree before that commit, which the script takes from git (outside CI, as a shallow clone has
# no such tree). An undecided partition, a time-out or more than 4 GB fails it. The planted target
# runs the same proof against a copy carrying dv/formal/tak_fit_prod_split/planted.tsv and passes
# only when eqy finds a partition that differs.
.PHONY: formal-fitsplit formal-fitsplit-planted
formal-fitsplit: | $(BUILD_DIR)
	python3 dv/formal/tak_fit_prod_split/run.py --build $(BUILD_DIR) --jobs $(FORMAL_JOBS)

formal-fitsplit-planted: | $(BUILD_DIR)
	python3 dv/formal/tak_fit_prod_split/run.py --build $(BUILD_DIR) --jobs $(FORMAL_JOBS) --planted

# Deliberate test bugs, each applied to a copy; see dv/mutants/table.tsv
mutants: mutants-check | $(BUILD_DIR)
	BUILD_DIR=$(BUILD_DIR) dv/mutants/run.sh

# Every row of the mutant table reads its old text at its line, in a second
mutants-check:
	python3 dv/mutants/check.py

# The eqy, Yosys and SymbiYosys proofs of the rows in dv/mutants/equivalent, on their own, JOBS of them
# side by side (every CPU by default). make mutants and make ci run them as jobs of the pool.
mutants-eqy: | $(BUILD_DIR)
	python3 dv/mutants/eqy.py --build $(BUILD_DIR)

# Synthesis with the ORFS flow, then OpenSTA at the slow corner before placement (outside CI).
# SYNTH_TOP and SYNTH_PERIOD pick the design and the clock, synth-fit runs the fitter alone.
# Repeated modules and the fitter are synthesized once each as parts of their own and linked into
# the design above them as black boxes (syn/parts.mk). The parts run side by side on SYNTH_JOBS
# slots. The fitter runs at 1.5 ns, the rest at SYNTH_PERIOD.
# SYNTH_FROM names another synthesis work folder whose finished parts are copied instead of
# synthesized again. It is meant for a part whose sources have not changed since that run.
include syn/parts.mk
SYNTH_TOP ?= tak_top
SYNTH_PERIOD ?= 2778
FIT_PERIOD = 1500
SYNTH_JOBS ?= 4
SYNTH_FROM ?=
# SYNTH_BUILD=one synthesizes the one-bank build of the top in a work folder of its own. Its linked
# parts take their defaults as in the full build, so their netlists are the same, apart from rw,
# which takes the bank count of the build (SYNTH_BUILD_PARAMS in syn/parts.mk). The formal build
# cannot be linked this way, because its bank slice has 16 patterns.
export SYNTH_BUILD ?=
SYNTH_WORK = $(BUILD_DIR)/synth$(if $(SYNTH_BUILD),_$(SYNTH_BUILD))
SYNTH_OUT = $(SYNTH_WORK)/$(SYNTH_TOP)
SYNTH_PARTS = $(sort $(call SYNTH_TREE,$(SYNTH_TOP)))
SYNTH_NETLIST = $(SYNTH_WORK)/results/asap7/$(1)/base/1_2_yosys.v
PART_PERIOD = $(if $(filter tak_fit,$(1)),$(FIT_PERIOD),$(SYNTH_PERIOD))
ORFS = env TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  WORK_HOME=$(SYNTH_WORK)

# OpenSTA on one part, with the models of the parts linked into it. A linked part writes its model.
# A second and third argument time the part at another period into another folder, without a model.
# Endpoints under LIST_SLACK are listed, 700 ps for the margin the array stages need, failing only
# for the fitter.
SYNTH_STA = mkdir -p $(or $(3),$(SYNTH_WORK)/$(1)) && \
  SYNTH_TOP=$(1) SYNTH_PERIOD=$(or $(2),$(call PART_PERIOD,$(1))) SYNTH_WORK=$(SYNTH_WORK) \
  SYNTH_OUT=$(or $(3),$(SYNTH_WORK)/$(1)) NETLIST=$(call SYNTH_NETLIST,$(1)) LINKED="$(SYNTH_LINKS_$(1))" \
  LIST_SLACK=$(if $(filter tak_fit,$(1)),0,700) \
  MODEL=$(if $(3)$(filter $(SYNTH_TOP),$(1)),,$(SYNTH_WORK)/$(1)/$(1).lib) \
  STA_LIBS="$$($(ORFS) SYNTH_TOP=$(1) --no-print-directory print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
  /usr/bin/time -v -o $(or $(3),$(SYNTH_WORK)/$(1))/sta.time sta -no_splash -exit syn/sta.tcl \
  >$(or $(3),$(SYNTH_WORK)/$(1))/sta.log

# The flow reads the sources again only when they change. A part whose black boxes or settings
# changed in syn/parts.mk or syn/config.mk is read again by removing its first netlist.
SYNTH_STALE = canon=$(SYNTH_WORK)/results/asap7/$(1)/base/1_1_yosys_canonicalize.rtlil; \
  if [ syn/config.mk -nt $$canon ] || [ syn/parts.mk -nt $$canon ]; then rm -f $$canon; fi

# Netlist and timing of each part. A part is timed once the parts linked into it have their models.
define SYNTH_PART
.PHONY: synth-netlist-$(1) synth-sta-$(1)
synth-netlist-$(1):
	$$(call SYNTH_STALE,$(1))
	$$(ORFS) SYNTH_TOP=$(1) SYNTH_PERIOD=$$(call PART_PERIOD,$(1)) $$(call SYNTH_NETLIST,$(1))
synth-sta-$(1): synth-netlist-$(1) $(addprefix synth-sta-,$(SYNTH_LINKS_$(1)))
	$$(call SYNTH_STA,$(1))
endef
$(foreach part,$(SYNTH_PARTS),$(eval $(call SYNTH_PART,$(part))))

.PHONY: synth synth-fit
synth:
	mkdir -p $(SYNTH_OUT)
	$(if $(SYNTH_FROM),syn/reuse.sh $(SYNTH_FROM) $(SYNTH_WORK) $(SYNTH_PARTS))
	$(MAKE) -j$(SYNTH_JOBS) --no-print-directory synth-sta-$(SYNTH_TOP)
	python3 syn/report.py $(SYNTH_WORK) $(SYNTH_TOP) $(SYNTH_PARTS)

synth-fit:
	$(MAKE) synth SYNTH_TOP=tak_fit SYNTH_PERIOD=$(FIT_PERIOD)

# The fitter's netlist from synth-fit timed again at the chip clock
.PHONY: synth-fit-chip
synth-fit-chip:
	test -f $(call SYNTH_NETLIST,tak_fit) || { echo "synth-fit-chip: run make synth-fit first"; exit 1; }
	$(call SYNTH_STA,tak_fit,$(SYNTH_PERIOD),$(SYNTH_WORK)/tak_fit_chip)
	@echo "tak_fit at $(SYNTH_PERIOD) ps, worst setup slack per unit and per stage (ps, endpoints):"
	@cat $(SYNTH_WORK)/tak_fit_chip/slack.rpt $(SYNTH_WORK)/tak_fit_chip/stages.rpt

# Gate-level simulation of the one-bank build (outside CI). The netlists of make synth
# SYNTH_BUILD=one are brought up to date, linked as make synth links them and run through one
# top-level test in Verilator and the reset testbench in Icarus (dv/gls/run.sh). Combinational
# cells become assigns of their library function. In Verilator each linked part, and the fitter's
# multiplier array, is verilated and compiled alone into a library, so that no process of a part
# needs more than GLS_PROCESS_GB (6) of memory. A part whose netlist and command are unchanged is
# not built again. With SYNTH_FROM, every linked part whose netlist there is newer than ours is
# copied instead of synthesized, which is how a new fitter netlist from make synth-fit comes in.
# The top and rw are never copied, because their netlists differ per build. dv/gls/link.py stops
# the run when a part was synthesized with other parameters than its instance passes.
GLS_WORK = $(BUILD_DIR)/synth_one
GLS_PARTS = $(call SYNTH_TREE,tak_top)
GLS_PER_BUILD = tak_top $(foreach part,$(GLS_PARTS),$(if $(SYNTH_BUILD_PARAMS_$(part)),$(part)))
GLS_LINKED = $(sort $(filter-out $(GLS_PER_BUILD),$(GLS_PARTS)))

.PHONY: gls
gls:
	@for part in $(if $(SYNTH_FROM),$(GLS_LINKED)); do \
	  netlist=results/asap7/$$part/base/1_2_yosys.v; \
	  if [ $(SYNTH_FROM)/$$netlist -nt $(GLS_WORK)/$$netlist ]; then \
	    rm -rf $(GLS_WORK)/{results,logs,reports,objects}/asap7/$$part; \
	  fi; \
	done
	$(if $(SYNTH_FROM),syn/reuse.sh $(SYNTH_FROM) $(GLS_WORK) $(GLS_LINKED))
	@start=$$(date +%s); \
	$(MAKE) -j$(SYNTH_JOBS) --no-print-directory SYNTH_BUILD=one SYNTH_FROM= \
	  $(addprefix synth-netlist-,$(sort $(GLS_PARTS))) >$(BUILD_DIR)/gls_synth.log 2>&1; \
	r=$$?; echo "gls synthesis $$( [ $$r = 0 ] && echo done || echo failed ) in $$(( $$(date +%s) - start )) s, log $(BUILD_DIR)/gls_synth.log"; \
	[ $$r = 0 ] || { tail -n 20 $(BUILD_DIR)/gls_synth.log; exit 1; }
	dv/gls/run.sh $(GLS_WORK) $(BUILD_DIR)/gls $(GLS_PARTS)

# Layout with the ORFS flow (outside CI). make pnr lays out every partition of PNR_PARTS, which
# together hold every unit of the design, and make pnr PART=<name> one of them. Setup and hold are
# timed at WC and BC on the extracted parasitics of the routed block. The report fails on a failed
# layout, a missing or unparsed figure, unrouted nets, router DRC, negative setup or hold slack,
# hold under the 20 ps margin at BC (rst_n paths included) and, for a fitter partition, a stage of
# 1.5 ns or more over every path. The partitions run one at a time (PNR_JOBS), because the larger
# ones take up to 18 GB, and a failed one does not stop the others. A partition whose layout and
# timing are up to date is not run again.
PNR_WORK = $(BUILD_DIR)/pnr
PNR_CORES ?= 4
PNR_JOBS ?= 1
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PART)/base
PNR_ORFS = env TMPDIR=/tmp NUM_CORES=$(PNR_CORES) $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(PNR_WORK) PART=$(PART)

# The product front end whole (fitprod) is not among them, because it is laid out as its hit
# place and its rest.
PNR_PARTS = pencmon csrload ingress ssmap slice group bankrest rw hitlayer hitrest fetch combrest \
  dedup spy chain fitprodhit fitprodrest fitfront fitback trkfifo fitrest toprest

PNR_SPLIT = $(if $(filter fitfront fitback,$(PART)),$(PNR_WORK)/split/tak_fit_slot_split.v)
PNR_CUT = $(addprefix $(PNR_WORK)/cut/,$(if $(filter hitrest,$(PART)),tak_hitbuf_rest.v) \
  $(if $(filter combrest,$(PART)),tak_comb_rest.v) \
  $(if $(filter fitprodrest,$(PART)),tak_fit_prod_rest.v) \
  $(if $(filter bankrest,$(PART)),tak_bank_rest.v) \
  $(if $(filter fitrest,$(PART)),tak_fit_rest.v) \
  $(if $(filter toprest,$(PART)),tak_top_rest.v))
PNR_SOURCES = $(PNR_SPLIT) $(PNR_CUT)

# The fitter's partitions. Their runs also write each port's part of the stages it cuts
# (syn/pnr_ports.tcl), from which syn/pnr_stage.py gives the stage figure over every path. That
# took 10 to 17 minutes on the floorplan of fitrest, so other partitions leave it out.
FIT_PARTS = fitfront fitback fitprodhit fitprodrest fitprod trkfifo fitrest
PNR_FIT = $(filter $(FIT_PARTS),$(PART))
PNR_PRINT = $(PNR_ORFS) --no-print-directory print-$(1) | sed -n 's/^$(1): //p'
PNR_SLACK = $(PNR_WORK)/reports/asap7/$(PART)/base/pnr_slack.txt

.PHONY: pnr pnr-part pnr-floorplan pnr-stage netlist-check netlist-sim lint-syn
PNR_ALL_SOURCES = $(PNR_WORK)/split/tak_fit_slot_split.v $(addprefix $(PNR_WORK)/cut/,tak_hitbuf_rest.v \
  tak_comb_rest.v tak_fit_prod_rest.v tak_bank_rest.v tak_fit_rest.v tak_top_rest.v)
ifeq ($(PART),)
pnr: $(PNR_ALL_SOURCES)
	mkdir -p $(PNR_WORK)
	@start=$$(date +%s); \
	$(MAKE) -k -j$(PNR_JOBS) --no-print-directory $(addprefix pnr-part-,$(PNR_PARTS)); \
	layouts=$$?; \
	echo "pnr: layouts ended in $$(( $$(date +%s) - start )) s"; \
	HOLD_SLACK_MARGIN=$$($(MAKE) --no-print-directory pnr-print-margin PART=pencmon) \
	  FIT_PERIOD=$(FIT_PERIOD) python3 syn/pnr_report.py $(PNR_WORK) $(PNR_PARTS) || exit 1; \
	[ $$layouts = 0 ] || { echo "pnr: a layout failed"; exit 1; }

# Each layout's output goes to its own log beside the work folders. A failed layout loses its
# timing, so that the report cannot read an older one.
pnr-part-%:
	@echo "pnr: $* started"; \
	if $(MAKE) --no-print-directory pnr-part PART=$* >$(PNR_WORK)/pnr_$*.log 2>&1; \
	then echo "pnr: $* laid out and timed"; \
	else echo "pnr: $* failed, see $(PNR_WORK)/pnr_$*.log"; tail -n 5 $(PNR_WORK)/pnr_$*.log; \
	  rm -f $(PNR_WORK)/reports/asap7/$*/base/pnr_slack.txt $(PNR_WORK)/reports/asap7/$*/base/pnr_ports_final.txt; \
	  exit 1; fi
else
pnr: pnr-part
	HOLD_SLACK_MARGIN=$$($(call PNR_PRINT,SIGNOFF_HOLD_MARGIN)) FIT_PERIOD=$(FIT_PERIOD) \
	  python3 syn/pnr_report.py $(PNR_WORK) $(PART)
endif

.PHONY: pnr-print-margin
pnr-print-margin:
	@$(call PNR_PRINT,SIGNOFF_HOLD_MARGIN)

# The flow up to its final report, and sign-off timing of the routed partition. The flow follows
# its sources but not the settings of syn/config.mk, so a partition whose settings or headers
# changed since its last run is started again from synthesis.
PNR_SETTINGS = DESIGN_NAME VERILOG_TOP_PARAMS CORE_UTILIZATION DIE_AREA CORE_AREA MACRO_PLACE_HALO \
  HOLD_SLACK_MARGIN SIGNOFF_HOLD_MARGIN PLACE_DENSITY
pnr-part: $(PNR_SOURCES)
	@test -n "$(PART)" || { echo "pnr-part: give PART=<name>"; exit 1; }
	@mkdir -p $(PNR_WORK)/settings; \
	settings=$$($(PNR_ORFS) --no-print-directory $(addprefix print-,$(PNR_SETTINGS)); cat rtl/*.vh | md5sum); \
	if ! echo "$$settings" | cmp -s - $(PNR_WORK)/settings/$(PART).txt; then \
	  echo "pnr-part: settings of $(PART) changed, its layout starts again"; \
	  rm -rf $(addprefix $(PNR_WORK)/,$(addsuffix /asap7/$(PART),results logs reports objects)); \
	  echo "$$settings" >$(PNR_WORK)/settings/$(PART).txt; \
	fi
	$(PNR_ORFS) $(PNR_WORK)/logs/asap7/$(PART)/base/6_report.log $(PNR_RESULTS)/6_final.v \
	  $(PNR_RESULTS)/6_final.sdc
	@if [ ! -s $(PNR_SLACK) ] || [ ! -f $(PNR_RESULTS)/6_final.spef ] || \
	  [ $(PNR_SLACK) -ot $(PNR_RESULTS)/6_final.odb ] || [ $(PNR_SLACK) -ot $(PNR_RESULTS)/6_final.spef ] || \
	  [ $(PNR_SLACK) -ot syn/pnr_sta.tcl ] || [ $(PNR_SLACK) -ot syn/pnr_ports.tcl ] || \
	  [ $(PNR_SLACK) -ot syn/constraint.sdc ]; then \
	  rm -f $(PNR_SLACK) $(PNR_WORK)/reports/asap7/$(PART)/base/pnr_ports_final.txt; \
	  echo "$(PNR_ORFS) run RUN_SCRIPT=$(ROOT)/syn/pnr_sta.tcl"; \
	  $(PNR_ORFS) run RUN_SCRIPT=$(ROOT)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=pnr_sta \
	    PNR_PORTS=$(if $(PNR_FIT),1,0) >/dev/null; \
	fi

# Synthesis and floorplan of a partition, and its pins placed on the floorplan, without placing or
# routing any cell (outside CI). The time and peak memory of each step are at the end of its log.
# A fitter partition also writes its port figures for make pnr-stage on the floorplan.
pnr-floorplan: $(PNR_SOURCES)
	@test -n "$(PART)" || { echo "pnr-floorplan: give PART=<name>"; exit 1; }
	$(PNR_ORFS) $(PNR_RESULTS)/2_floorplan.odb $(PNR_RESULTS)/2_floorplan.sdc
	$(PNR_ORFS) run RUN_SCRIPT=$(ROOT)/syn/pnr_pins.tcl RUN_LOG_NAME_STEM=pnr_pins >/dev/null
	rm -f $(PNR_WORK)/reports/asap7/$(PART)/base/pnr_ports_floorplan.txt
	$(if $(PNR_FIT),$(PNR_ORFS) run RUN_SCRIPT=$(ROOT)/syn/pnr_ports.tcl RUN_LOG_NAME_STEM=pnr_ports >/dev/null)
	cd $(PNR_WORK)/logs/asap7/$(PART)/base && grep -H 'Elapsed time' [12]_*.log && \
	  grep -h 'PPL-000[12]\|^pnr_pins:' pnr_pins.log && grep -q '^pnr_pins:' pnr_pins.log
	$(if $(PNR_FIT),test -s $(PNR_WORK)/reports/asap7/$(PART)/base/pnr_ports_floorplan.txt)

# The stage figure of a fitter partition over every path before placement, from the floorplans of
# that partition and of every fitter partition it shares a stage with (make pnr-floorplan)
pnr-stage:
	@test -n "$(PART)" || { echo "pnr-stage: give PART=<name>"; exit 1; }
	FIT_PERIOD=$(FIT_PERIOD) python3 syn/pnr_stage.py $(PNR_WORK) floorplan $(PART)

# The two halves of a fitter slot, cut from the RTL by Yosys
$(PNR_WORK)/split/tak_fit_slot_split.v: syn/pnr_split.tcl $(filter %.v,$(shell cat rtl/tak_full.f)) \
  $(wildcard rtl/*.vh)
	mkdir -p $(@D)
	grep -v '^-G' rtl/tak_full.f >$(@D)/rtl.f
	SPLIT_OUT=$(@D) SPLIT_FILES=$(@D)/rtl.f TMPDIR=/tmp yosys -q -l $(@D)/split.log -c syn/pnr_split.tcl

# The rest of a unit with its sub-units cut out by Yosys: the hit buffer without its layers, the
# comb without its fetch units, the product front end without its hit places, the bank without its
# slices, the fitter without its product front end, slots and track FIFO, and the top without any
# of its units
CUT_BOXES_tak_hitbuf = tak_hitbuf_layer
CUT_BOXES_tak_comb = tak_comb_fetch
CUT_BOXES_tak_fit_prod = tak_fit_prod_hit
CUT_BOXES_tak_bank = tak_bank_slice
CUT_BOXES_tak_fit = tak_fit_prod tak_fit_slot tak_fit_trkfifo
CUT_BOXES_tak_top = tak_csr tak_load tak_ingress tak_ssmap tak_hitbuf tak_bank tak_penc tak_rw \
  tak_mon tak_chain tak_comb tak_fit tak_dedup tak_spy
# The product store is cut at 2 hits per buffer instead of 16. The rest is 292,270 cells after
# synthesis at 16, 90,753 at 4 and 60,648 at 2, nearly all of it the store and its 16 read ports.
# Below 8 hits only the first SLOTS hit places feed the store, so the others drop out of the rest.
CUT_PARAMS_tak_fit_prod = SLOTS=2
# The boxes and parameters of each cut, kept in a file that changes only when they do
$(PNR_WORK)/cut/%.settings: FORCE
	@mkdir -p $(@D)
	@echo "$(CUT_BOXES_$*) $(CUT_PARAMS_$*)" | cmp -s - $@ || echo "$(CUT_BOXES_$*) $(CUT_PARAMS_$*)" >$@

.PHONY: FORCE
.PRECIOUS: $(PNR_WORK)/cut/%.settings
FORCE:

$(PNR_WORK)/cut/%_rest.v: syn/pnr_cut.tcl syn/pnr_wires.py $(PNR_WORK)/cut/%.settings \
  $(filter %.v,$(shell cat rtl/tak_full.f)) $(wildcard rtl/*.vh)
	mkdir -p $(@D)
	grep -v '^-G' rtl/tak_full.f >$(@D)/$*.f
	$(if $(CUT_PARAMS_$*),printf -- '-G%s\n' $(CUT_PARAMS_$*) >>$(@D)/$*.f)
	CUT_TOP=$* CUT_BOXES="$(CUT_BOXES_$*)" CUT_OUT=$(@D) CUT_FILES=$(@D)/$*.f TMPDIR=/tmp \
	  yosys -q -l $(@D)/$*.log -c syn/pnr_cut.tcl

# Sequential equivalence of a routed partition with its RTL (outside CI). Yosys builds a miter on
# the cell functions of the liberty files, both sides from a zero state, and ABC proves it (dprove)
# within 20 minutes. Anything but a proof fails. The RAM macros have no function to compare, so
# both sides leave them out and share their outputs as free inputs.
netlist-check: $(PNR_SOURCES)
	@test -n "$(PART)" || { echo "netlist-check: give PART=<name>"; exit 1; }
	mkdir -p $(PNR_WORK)/check/$(PART)
	grep -v '^-G' rtl/tak_full.f >$(PNR_WORK)/check/$(PART)/rtl.f
	CHECK_TOP=$$($(call PNR_PRINT,DESIGN_NAME)) CHECK_PARAMS="$$($(call PNR_PRINT,VERILOG_TOP_PARAMS))" \
	  CHECK_OUT=$(PNR_WORK)/check/$(PART) CHECK_FILES=$(PNR_WORK)/check/$(PART)/rtl.f \
	  CHECK_WRAPPERS="$(wildcard syn/tak_part_*.v) $(PNR_SOURCES)" CHECK_NETLIST=$(PNR_RESULTS)/6_final.v \
	  CHECK_LIBS="$$($(call PNR_PRINT,LIB_FILES) | tr ' ' '\n' | grep -v /fake)" \
	  CHECK_MACRO_LIBS="$$($(call PNR_PRINT,LIB_FILES) | tr ' ' '\n' | grep /fake)" \
	  yosys -q -l $(PNR_WORK)/check/$(PART)/miter.log -c syn/netlist_check.tcl
	cd $(PNR_WORK)/check/$(PART) && /usr/bin/time -f "dprove: %e s, %M kB" \
	  timeout 1200 yosys-abc -c "read_aiger miter.aig; print_stats; dprove -v" 2>&1 | tee dprove.log
	grep -q "Networks are equivalent" $(PNR_WORK)/check/$(PART)/dprove.log
	@echo "netlist-check $(PART): routed netlist equivalent to the RTL"

# Fallback where the proof does not decide (outside CI): the routed netlist and its RTL side by
# side in Icarus from an unknown state, on random inputs, every output bit that the RTL gives as 0
# or 1 compared each cycle after reset. It is a simulation, not a proof.
netlist-sim: $(PNR_SOURCES)
	@test -n "$(PART)" || { echo "netlist-sim: give PART=<name>"; exit 1; }
	mkdir -p $(PNR_WORK)/sim/$(PART)
	grep -v '^-G' rtl/tak_full.f >$(PNR_WORK)/sim/$(PART)/rtl.f
	python3 syn/netlist_sim.py --top $$($(call PNR_PRINT,DESIGN_NAME)) \
	  --params "$$($(call PNR_PRINT,VERILOG_TOP_PARAMS))" --netlist $(PNR_RESULTS)/6_final.v \
	  --files $(PNR_WORK)/sim/$(PART)/rtl.f --wrappers "$(wildcard syn/tak_part_*.v) $(PNR_SOURCES)" \
	  --cells "$(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	    $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v" --out $(PNR_WORK)/sim/$(PART)

# The partition wrappers under syn/, linted on the full-size sources
lint-syn: | $(BUILD_DIR)
	grep -v '^-G' rtl/tak_full.f >$(BUILD_DIR)/syn.f
	for top in $(basename $(notdir $(wildcard syn/tak_part_*.v))); do \
	  verilator --lint-only -Wall rtl/lint.vlt -f $(BUILD_DIR)/syn.f syn/$$top.v --top-module $$top && \
	  slang -q -f $(BUILD_DIR)/syn.f syn/$$top.v --top $$top || exit 1; \
	done
