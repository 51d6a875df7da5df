# =============================================================================
# Makefile : lint, test, elab and model targets
# =============================================================================

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

include tools/flow.mk

JOBS  ?= $(shell nproc)
BUILD ?= build

# Build sizes of bft_top: L1 sets and L2 sets
SIZES        := full layout tb
PARAMS_full   := -GL1Sets=128 -GL2Sets=1024
PARAMS_layout := -GL1Sets=32 -GL2Sets=128
PARAMS_tb     := -GL1Sets=4 -GL2Sets=16

.PHONY: all lint test elab model regs tools-check clean

all: lint test elab

# -----------------------------------------------------------------------------
# Tool presence
# -----------------------------------------------------------------------------

tools-check:
	@for tool in verilator slang python3 $(FLOW_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each build size, register header
# -----------------------------------------------------------------------------

lint: tools-check
	@$(foreach size,$(SIZES),echo "lint verilator $(size)"; \
	  verilator --lint-only -Wall $(PARAMS_$(size)) -f rtl/bft_top.f --top-module bft_top;)
	@$(foreach size,$(SIZES),echo "lint slang $(size)"; \
	  slang --quiet $(subst -G,-G ,$(PARAMS_$(size))) -f rtl/bft_top.f --top bft_top;)
	python3 doc/gen_regs_header.py --check

# -----------------------------------------------------------------------------
# Tests on both simulators
# -----------------------------------------------------------------------------

test: tools-check
	python3 dv/run_tests.py --jobs $(JOBS) --build $(BUILD)/test

# -----------------------------------------------------------------------------
# Synthesis read: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------

elab: tools-check
	@mkdir -p $(BUILD)/elab
	@$(foreach size,$(SIZES),echo "elab $(size)"; \
	  $(call ELAB_CMD,$(subst -G,-G ,$(PARAMS_$(size)))) > $(BUILD)/elab/$(size).log 2>&1 \
	  || { tail -40 $(BUILD)/elab/$(size).log; exit 1; };)

# -----------------------------------------------------------------------------
# Register header
# -----------------------------------------------------------------------------

regs:
	python3 doc/gen_regs_header.py

clean:
	rm -rf $(BUILD)
