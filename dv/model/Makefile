# Reference model: driver builds and self-tests
BUILD_DIR ?= ../../build/model
VERILATOR_ROOT ?= $(shell verilator --getenv VERILATOR_ROOT)
CC := gcc
CFLAGS := -std=c99 -O2 -Wall -Wextra -Werror
PYTHON ?= python3
CASES := ../tests/cases

MODEL_SRC := tak_fit_ref.c tak_model.c
HEADERS := tak_model.h

.PHONY: test fit-test block-test selftest-test chain-test dpi-check regs-check

test: fit-test block-test selftest-test chain-test dpi-check regs-check
	@$(PYTHON) tests/summary.py $(BUILD_DIR)/fit_vectors.log $(BUILD_DIR)/fit_check.log \
	  $(BUILD_DIR)/block.log $(BUILD_DIR)/selftest.log $(BUILD_DIR)/chain.log $(BUILD_DIR)/dpi.log \
	  $(BUILD_DIR)/regs.log

$(BUILD_DIR):
	mkdir -p $@

$(BUILD_DIR)/fit_main: tak_fit_ref.c tests/fit_main.c $(HEADERS) | $(BUILD_DIR)
	$(CC) $(CFLAGS) -I. tak_fit_ref.c tests/fit_main.c -o $@

$(BUILD_DIR)/block_main: $(MODEL_SRC) tests/block_main.c $(HEADERS) | $(BUILD_DIR)
	$(CC) $(CFLAGS) -I. $(MODEL_SRC) tests/block_main.c -o $@

$(BUILD_DIR)/selftest_main: $(MODEL_SRC) tests/selftest_main.c $(HEADERS) | $(BUILD_DIR)
	$(CC) $(CFLAGS) -I. $(MODEL_SRC) tests/selftest_main.c -o $@

$(BUILD_DIR)/chain_main: $(MODEL_SRC) tests/chain_main.c $(HEADERS) | $(BUILD_DIR)
	$(CC) $(CFLAGS) -I. $(MODEL_SRC) tests/chain_main.c -o $@

# Fit alone: hand-worked vectors, then toy-detector combinations against NumPy
fit-test: $(BUILD_DIR)/fit_main
	@-$(BUILD_DIR)/fit_main --vectors >$(BUILD_DIR)/fit_vectors.log 2>&1
	@-$(PYTHON) tests/fit_check.py --driver $(BUILD_DIR)/fit_main \
	  --constants $(CASES)/toy_constants.txt >$(BUILD_DIR)/fit_check.log 2>&1

# Whole block on hand-worked events
block-test: $(BUILD_DIR)/block_main
	@-$(BUILD_DIR)/block_main >$(BUILD_DIR)/block.log 2>&1

# Bank self-test and upsets on hand-worked cases
selftest-test: $(BUILD_DIR)/selftest_main
	@-$(BUILD_DIR)/selftest_main >$(BUILD_DIR)/selftest.log 2>&1

# Merges of a chained chip on hand-worked cases
chain-test: $(BUILD_DIR)/chain_main
	@-$(BUILD_DIR)/chain_main >$(BUILD_DIR)/chain.log 2>&1

# Verilator compiles .c sources as C++, so every source must build both ways
dpi-check: | $(BUILD_DIR)
	@-{ $(CC) $(CFLAGS) -I. -I$(VERILATOR_ROOT)/include -I$(VERILATOR_ROOT)/include/vltstd \
	    -c tak_dpi.c -o $(BUILD_DIR)/tak_dpi.o \
	  && for f in $(MODEL_SRC) tak_dpi.c tak_pattern_dpi.c tak_check_ref.c; do \
	    g++ -x c++ -O2 -Wall -Werror -I. -I$(VERILATOR_ROOT)/include -I$(VERILATOR_ROOT)/include/vltstd \
	      -c $$f -o $(BUILD_DIR)/cxx_$${f%.c}.o || exit 1; done; } >$(BUILD_DIR)/dpi.log 2>&1 \
	  && echo "dpi wrappers: 1 passed, 0 failed" >>$(BUILD_DIR)/dpi.log \
	  || echo "dpi wrappers: 0 passed, 1 failed" >>$(BUILD_DIR)/dpi.log

# The software header compiled and compared with the RTL's offsets and fields
regs-check: | $(BUILD_DIR)
	@-$(PYTHON) tests/regs_check.py --build $(BUILD_DIR)/regs --cc $(CC) >$(BUILD_DIR)/regs.log 2>&1
