# =============================================================================
# Makefile : build, test, coverage and synthesis targets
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

.PHONY: all lint test elab coverage synth model formal mutants regs tools-check clean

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
	@echo "lint layout view with RAM macros"
	@verilator --lint-only -Wall $(PARAMS_layout) +define+BFT_ASAP7_MACROS \
	  -f rtl/bft_top.f -f rtl/lib/macros/bft_macros.f --top-module bft_top
	@slang --quiet $(subst -G,-G ,$(PARAMS_layout)) -D BFT_ASAP7_MACROS \
	  -f rtl/bft_top.f -f rtl/lib/macros/bft_macros.f --top bft_top
	python3 doc/gen_regs_header.py --check

# -----------------------------------------------------------------------------
# Tests on both simulators
# -----------------------------------------------------------------------------

test: tools-check
	python3 dv/run_tests.py --jobs $(JOBS) --build $(BUILD)/test

# -----------------------------------------------------------------------------
# Coverage: merges what make test left, 90 % of RTL lines and branches, every
# cover bin of dv/cover hit or waived in dv/cover/waivers.txt
# -----------------------------------------------------------------------------

coverage:
	@command -v verilator_coverage > /dev/null || { echo "missing tool: verilator_coverage"; exit 1; }
	python3 dv/cover/coverage.py --build $(BUILD)

# -----------------------------------------------------------------------------
# Synthesis read: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------

elab: tools-check
	@mkdir -p $(BUILD)/elab
	@$(foreach size,$(SIZES),echo "elab $(size)"; \
	  $(call ELAB_CMD,$(subst -G,-G ,$(PARAMS_$(size)))) > $(BUILD)/elab/$(size).log 2>&1 \
	  || { tail -40 $(BUILD)/elab/$(size).log; exit 1; };)

# -----------------------------------------------------------------------------
# Synthesis and timing (outside CI): ASAP7 slow corner at the core clock
# -----------------------------------------------------------------------------

SYNTH_SIZES       := full layout
SYNTH_SETS_full   := 128 1024
SYNTH_SETS_layout := 32 128

synth: tools-check
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "missing ASAP7 platform under FLOW_HOME"; exit 1; }
	@$(foreach size,$(SYNTH_SIZES),echo "synth $(size)"; \
	  rm -rf $(BUILD)/synth/$(size); mkdir -p $(BUILD)/synth/$(size); \
	  $(call SYNTH_CMD,$(word 1,$(SYNTH_SETS_$(size))),$(word 2,$(SYNTH_SETS_$(size))),$(BUILD)/synth/$(size)) \
	    > $(BUILD)/synth/$(size)/synth.log 2>&1 \
	  || { tail -40 $(BUILD)/synth/$(size)/synth.log; exit 1; };)
	python3 syn/report.py $(addprefix $(BUILD)/synth/,$(SYNTH_SIZES))

# -----------------------------------------------------------------------------
# Formal proofs: every SymbiYosys job under formal/ must pass
# -----------------------------------------------------------------------------

FORMAL_JOBS := $(sort $(wildcard formal/*/*.sby))
FORMAL_RUNS := $(addprefix formal-run/,$(FORMAL_JOBS))

# Each job is single-threaded, so the jobs run side by side
formal:
	@command -v sby > /dev/null || { echo "missing tool: sby"; exit 1; }
	@test -n "$(FORMAL_JOBS)" || { echo "no formal jobs found"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -j $(JOBS) $(FORMAL_RUNS)

.PHONY: $(FORMAL_RUNS)
$(FORMAL_RUNS): formal-run/%:
	@log=$(BUILD)/formal/$(basename $(notdir $*)).log; echo "formal $*"; \
	  sby -f --prefix $(BUILD)/formal/$(basename $(notdir $*)) $* > $$log 2>&1 \
	  || { tail -20 $$log; exit 1; }; \
	  grep -h "DONE " $$log

# -----------------------------------------------------------------------------
# Mutants: deliberate one-line faults of dv/mutants/mutants.tsv
# -----------------------------------------------------------------------------

# Every unit of the table: each drawn row is killed by its test
MUTANT_UNITS ?= core_port,cru,l1_mshr,l1_pipe,l2,l2_mshr,store_buffer

mutants: tools-check
	python3 dv/mutants/run.py --jobs $(JOBS) --units "$(MUTANT_UNITS)"

# -----------------------------------------------------------------------------
# Rumur models (outside CI): each configuration must finish within five minutes
# of CPU time on one core
# -----------------------------------------------------------------------------

MODEL_LIMIT   := 300
MODELS        := protocol_mixed protocol_tx3 pipeline_two pipeline_evict pipeline_acts
MODEL_THREADS ?= 1

# Configurations of the message-level model, made by substituting constants
MODEL_SRC_pipeline_two   := model/pipeline.m
MODEL_SRC_pipeline_evict := model/pipeline.m
MODEL_SRC_pipeline_acts  := model/pipeline.m
MODEL_SED_protocol_mixed :=
MODEL_SED_pipeline_evict := -e 's/NumLines   : 2;/NumLines   : 3;/' \
                            -e 's/Accesses   : 2;/Accesses   : 3;/' \
                            -e 's/FabBudget  : 1;/FabBudget  : 0;/'
MODEL_SED_pipeline_acts  := -e 's/FabBudget  : 1;/FabBudget  : 2;/' \
                            -e 's/L2Sets     : 1;/L2Sets     : 2;/' \
                            -e 's/L2Ways     : 2;/L2Ways     : 1;/' \
                            -e 's/PlainOthers : true;/PlainOthers : false;/'
MODEL_SED_protocol_tx3   := -e 's/NumTxCores : 2;/NumTxCores : 3;/' \
                            -e 's/Evictions  : true;/Evictions  : false;/' \
                            -e 's/NumValues  : 3;/NumValues  : 2;/' \
                            -e 's/QueueDepth : 3;/QueueDepth : 2;/'

model:
	@command -v rumur > /dev/null || { echo "missing tool: rumur (Debian package rumur)"; exit 1; }
	@mkdir -p $(BUILD)/model
	@$(foreach name,$(MODELS),echo "model $(name)"; \
	  sed $(or $(MODEL_SED_$(name)),-e '') $(or $(MODEL_SRC_$(name)),model/protocol.m) \
	    > $(BUILD)/model/$(name).m; \
	  rm -f $(BUILD)/model/$(name); \
	  rumur --threads $(MODEL_THREADS) $(BUILD)/model/$(name).m -o $(BUILD)/model/$(name).c \
	    && cc -O2 -mcx16 -o $(BUILD)/model/$(name) $(BUILD)/model/$(name).c -lpthread \
	    || { echo "model $(name) did not build"; exit 1; }; \
	  ( ulimit -t $(MODEL_LIMIT); $(BUILD)/model/$(name) ) > $(BUILD)/model/$(name).log 2>&1 \
	    || { tail -30 $(BUILD)/model/$(name).log; echo "model $(name) failed or used more than $(MODEL_LIMIT) s of CPU"; exit 1; }; \
	  grep -q "No error found" $(BUILD)/model/$(name).log \
	    || { echo "model $(name) gave no result"; exit 1; }; \
	  tail -2 $(BUILD)/model/$(name).log;)

# -----------------------------------------------------------------------------
# Register header
# -----------------------------------------------------------------------------

regs:
	python3 doc/gen_regs_header.py

clean:
	rm -rf $(BUILD)
