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

.PHONY: all lint test elab coverage synth pnr eq-pnr gls gls-x gls-top gls-models model formal mutants regs \
        tools-check clean eq-unit eq-split

all: lint test elab

# -----------------------------------------------------------------------------
# Tool presence
# -----------------------------------------------------------------------------

tools-check:
	@for tool in verilator slang python3 $(FLOW_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each build size, generated files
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
	python3 rtl/pkg/gen_sig_masks.py --check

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
# Gate-level simulation (outside CI): the layout netlist of make synth on the
# RAM macro models and the ASAP7 RVT cell models, from unknown state
# -----------------------------------------------------------------------------

GLS_NETLIST := $(BUILD)/synth/layout/bft_top.v
GLS_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_MODELS   = $(sort $(wildcard $(GLS_CELLS)/asap7sc7p5t_*_RVT_*.v)) $(GLS_CELLS)/empty.v
GLS_SOURCES := $(shell find rtl -type f \( -name '*.sv' -o -name '*.f' \) ! -name '*_chk.*') \
               tools/synth.tcl syn/bft_top.sdc

# A netlist older than any source is synthesized again, at the layout size alone
$(GLS_NETLIST): $(GLS_SOURCES) | tools-check
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "missing ASAP7 platform under FLOW_HOME"; exit 1; }
	@echo "synth layout"
	@rm -rf $(@D); mkdir -p $(@D)
	@$(call SYNTH_CMD,$(word 1,$(SYNTH_SETS_layout)),$(word 2,$(SYNTH_SETS_layout)),$(@D)) \
	  > $(@D)/synth.log 2>&1 || { tail -40 $(@D)/synth.log; rm -f $@; exit 1; }

# $(1): name, $(2): RTL or netlist sources, $(3): top, $(4): plusargs
define GLS_RUN
	@mkdir -p $(BUILD)/gls
	@echo "gls $(1)"; start=$$SECONDS; \
	  $(call GLS_CMD,$(2),$(3),$(4)) > $(BUILD)/gls/$(1).log 2>&1 \
	  || { tail -30 $(BUILD)/gls/$(1).log; echo "gls $(1) failed"; exit 1; }; \
	  grep -q "^TEST PASSED" $(BUILD)/gls/$(1).log || { echo "gls $(1): no TEST PASSED"; exit 1; }; \
	  echo "gls $(1) passed in $$((SECONDS - start)) s"
endef

# The fabric messages of the trace must match the RTL's, cycle by cycle
# $(1): RTL run, $(2): netlist run
define GLS_COMPARE
	@pattern='^\[[0-9]+\] [a-z0-9_]+: (REQ|RSP) '; \
	  count=$$(grep -cE "$$pattern" $(BUILD)/gls/$(1).log) || { echo "gls $(1): no fabric trace"; exit 1; }; \
	  diff <(grep -E "$$pattern" $(BUILD)/gls/$(1).log) <(grep -E "$$pattern" $(BUILD)/gls/$(2).log) \
	    > $(BUILD)/gls/$(2).diff || { head -20 $(BUILD)/gls/$(2).diff; echo "gls $(2): fabric trace differs from $(1)"; exit 1; }; \
	  echo "gls $(2): $$count fabric messages, each in the cycle of $(1)"
endef

GLS_NETLIST_SOURCES = $(GLS_NETLIST) $(GLS_MODELS)
GLS_TOP_TEST       ?= hot_counter

gls-models:
	@for group in AO INVBUF OA SEQ SIMPLE; do \
	  ls $(GLS_CELLS)/asap7sc7p5t_$${group}_RVT_*.v > /dev/null 2>&1 \
	  || { echo "missing $$group RVT cell models under $(GLS_CELLS)"; exit 1; }; done
	@test -f $(GLS_CELLS)/empty.v || { echo "missing $(GLS_CELLS)/empty.v"; exit 1; }

# DR-1 on the RTL at layout size and on the netlist
gls: $(GLS_NETLIST) gls-models
	$(call GLS_RUN,rtl_dr1,-f dv/directed/tb_directed_layout.f,tb_directed,+test=dr1_committed_increment +trace)
	$(call GLS_RUN,netlist_dr1,-f dv/directed/tb_directed_netlist.f $(GLS_NETLIST_SOURCES),tb_directed,+test=dr1_committed_increment +trace)
	$(call GLS_COMPARE,rtl_dr1,netlist_dr1)

# A top-level test of sixteen subsystems on the RTL at layout size and on
# sixteen copies of the netlist
gls-top: $(GLS_NETLIST) gls-models
	$(call GLS_RUN,rtl_top_$(GLS_TOP_TEST),-f dv/top/tb_top_layout.f,tb_top,+test=$(GLS_TOP_TEST) +seed=1)
	$(call GLS_RUN,netlist_top_$(GLS_TOP_TEST),-f dv/top/tb_top_netlist.f $(GLS_NETLIST_SOURCES),tb_top,+test=$(GLS_TOP_TEST) +seed=1)

# Handshake outputs known in every cycle: 300 idle cycles, then registers and DR-1
gls-x: $(GLS_NETLIST) gls-models
	$(call GLS_RUN,rtl_xstart,-f dv/directed/tb_directed_layout.f,tb_directed,+test=xstart +trace)
	$(call GLS_RUN,netlist_xstart,-f dv/directed/tb_directed_netlist.f $(GLS_NETLIST_SOURCES),tb_directed,+test=xstart +trace)
	@grep "control outputs checked" $(BUILD)/gls/netlist_xstart.log \
	  || { echo "gls netlist_xstart: the check of the outputs did not run"; exit 1; }
	$(call GLS_COMPARE,rtl_xstart,netlist_xstart)

# -----------------------------------------------------------------------------
# Place and route of the layout build (outside CI): synthesis with stages, then
# the OpenROAD flow from floorplan to GDS at the WC and BC corners
# -----------------------------------------------------------------------------

PNR_DIR     := $(BUILD)/pnr
PNR_WORK    := $(PNR_DIR)/flow
PNR_RESULTS := $(PNR_WORK)/results/asap7/bft_top/base
PNR_REPORTS := $(PNR_WORK)/reports/asap7/bft_top/base
PNR_LOGS    := $(PNR_WORK)/logs/asap7/bft_top/base
PNR_NETLIST := $(PNR_DIR)/synth/bft_top.v

# The second flow call must not synthesize again, so make takes the copied
# netlist and constraints as they are
PNR_KEEP    := -o $(abspath $(PNR_RESULTS))/1_2_yosys.v -o $(abspath $(PNR_RESULTS))/1_2_yosys.sdc

pnr: tools-check
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "missing ASAP7 platform under FLOW_HOME"; exit 1; }
	@rm -rf $(PNR_DIR); mkdir -p $(PNR_DIR)/synth
	@date +%s > $(PNR_DIR)/start
	@echo "pnr synthesis"
	@$(call PNR_SYNTH_CMD,$(word 1,$(SYNTH_SETS_layout)),$(word 2,$(SYNTH_SETS_layout)),$(PNR_DIR)/synth,$(PNR_DIR)/synth/stages) \
	  > $(PNR_DIR)/synth/synth.log 2>&1 || { tail -40 $(PNR_DIR)/synth/synth.log; exit 1; }
	@echo "pnr register-file abstracts"
	@python3 syn/pnr/regfile_abstracts.py $(FLOW_HOME)/platforms/asap7/lef $(PNR_WORK)/abstracts \
	  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
	@echo "pnr flow (log in $(PNR_DIR)/flow.log)"
	@$(call PNR_FLOW_CMD,$(PNR_WORK),$(PNR_NETLIST),synth) > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -40 $(PNR_DIR)/flow.log; exit 1; }
	@$(call PNR_FLOW_CMD,$(PNR_WORK),$(PNR_NETLIST),finish,$(PNR_KEEP)) >> $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -40 $(PNR_DIR)/flow.log; exit 1; }
	@echo "pnr took $$(( $$(date +%s) - $$(cat $(PNR_DIR)/start) )) s"
	python3 syn/pnr_report.py $(PNR_REPORTS) $(PNR_LOGS)

# -----------------------------------------------------------------------------
# Equivalence of the routed netlist of make pnr with the RTL (outside CI)
# -----------------------------------------------------------------------------

eq-pnr: tools-check
	@test -f $(PNR_RESULTS)/6_final.v || { echo "eq-pnr needs the routed netlist of make pnr"; exit 1; }
	@date +%s > $(PNR_DIR)/eq_start
	$(call EQ_PNR_CMD,$(BUILD)/eq/pnr,$(PNR_RESULTS)/6_final.v,$(PNR_DIR)/synth/stages,-f rtl/bft_top.f $(PARAMS_layout))
	@echo "eq-pnr took $$(( $$(date +%s) - $$(cat $(PNR_DIR)/eq_start) )) s"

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
MODELS        := protocol_mixed protocol_tx3 protocol_sig pipeline_two pipeline_evict \
                 pipeline_hold pipeline_acts pipeline_three
MODEL_THREADS ?= 1

# Configurations of the message-level model, made by substituting constants
MODEL_SRC_pipeline_two   := model/pipeline.m
MODEL_SRC_pipeline_evict := model/pipeline.m
MODEL_SRC_pipeline_hold  := model/pipeline.m
MODEL_SRC_pipeline_acts  := model/pipeline.m
MODEL_SRC_pipeline_three := model/pipeline.m
MODEL_SED_protocol_mixed :=
MODEL_SED_pipeline_evict := -e 's/NumLines   : 2;/NumLines   : 3;/' \
                            -e 's/Accesses   : 2;/Accesses   : 3;/' \
                            -e 's/FabBudget  : 1;/FabBudget  : 0;/' \
                            -e 's/OwnRequests : true;/OwnRequests : false;/'
MODEL_SED_pipeline_hold  := -e 's/NumLines   : 2;/NumLines   : 3;/' \
                            -e 's/L2Ways     : 2;/L2Ways     : 1;/' \
                            -e 's/Accesses   : 2;/Accesses   : 3;/' \
                            -e 's/FabBudget  : 1;/FabBudget  : 0;/' \
                            -e 's/OwnRequests : true;/OwnRequests : false;/' \
                            -e 's/HoldPutAcks : false;/HoldPutAcks : true;/'
MODEL_SED_pipeline_acts  := -e 's/FabBudget  : 1;/FabBudget  : 2;/' \
                            -e 's/L2Sets     : 1;/L2Sets     : 2;/' \
                            -e 's/L2Ways     : 2;/L2Ways     : 1;/' \
                            -e 's/PlainOthers : true;/PlainOthers : false;/' \
                            -e 's/L1Ways     : 1;/L1Ways     : 2;/'
MODEL_SED_pipeline_three := -e 's/NumLines   : 2;/NumLines   : 3;/' \
                            -e 's/L1Ways     : 1;/L1Ways     : 2;/' \
                            -e 's/L2Sets     : 1;/L2Sets     : 3;/' \
                            -e 's/L2Ways     : 2;/L2Ways     : 1;/' \
                            -e 's/Accesses   : 2;/Accesses   : 3;/' \
                            -e 's/Stores     : Accesses;/Stores     : 1;/' \
                            -e 's/FabBudget  : 1;/FabBudget  : 2;/' \
                            -e 's/NumTx      : 1;/NumTx      : 0;/' \
                            -e 's/PlainOthers : true;/PlainOthers : false;/' \
                            -e 's/OtherReads  : true;/OtherReads  : false;/' \
                            -e 's/SharedStart : true;/SharedStart : false;/'
MODEL_SED_protocol_tx3   := -e 's/NumTxCores : 2;/NumTxCores : 3;/' \
                            -e 's/Evictions  : true;/Evictions  : false;/' \
                            -e 's/NumValues  : 3;/NumValues  : 2;/' \
                            -e 's/QueueDepth : 3;/QueueDepth : 2;/'
MODEL_SED_protocol_sig   := -e 's/Signature  : false;/Signature  : true;/' \
                            -e 's/NumValues  : 3;/NumValues  : 2;/' \
                            -e 's/QueueDepth : 3;/QueueDepth : 2;/' \
                            -e 's/PlainLoads : false;/PlainLoads : true;/'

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
	  ( ulimit -t $(MODEL_LIMIT); TIMEFORMAT="cpu %U s"; time $(BUILD)/model/$(name) ) \
	    > $(BUILD)/model/$(name).log 2>&1 \
	    || { tail -30 $(BUILD)/model/$(name).log; echo "model $(name) failed or used more than $(MODEL_LIMIT) s of CPU"; exit 1; }; \
	  grep -q "No error found" $(BUILD)/model/$(name).log \
	    || { echo "model $(name) gave no result"; exit 1; }; \
	  grep -Eq "^[[:space:]]*[1-9][0-9]* states" $(BUILD)/model/$(name).log \
	    || { echo "model $(name) explored no state"; exit 1; }; \
	  grep "rules fired" $(BUILD)/model/$(name).log | tail -1; grep "^cpu " $(BUILD)/model/$(name).log;)

# -----------------------------------------------------------------------------
# Equivalence of one unit with an earlier revision (outside CI), for changes
# that must keep the logic, such as a split into modules:
#   make eq-unit UNIT=bft_snoop BASE=<revision> [EQ_PARAMS="-G L1Sets=32 ..."]
# -----------------------------------------------------------------------------

EQ_PARAMS ?=

eq-unit: tools-check
	@test -n "$(UNIT)" -a -n "$(BASE)" || { echo "eq-unit needs UNIT and BASE"; exit 1; }
	$(call EQ_UNIT_CMD,$(UNIT),$(BASE),$(BUILD)/eq/$(UNIT),-f rtl/bft_top.f $(EQ_PARAMS))

# -----------------------------------------------------------------------------
# Equivalence of the L1 and L2 pipeline splits with eqy (outside CI), at the
# layout size with the RAM macros as black boxes
# -----------------------------------------------------------------------------

eq-split:
	formal/eq/run_split.sh

# -----------------------------------------------------------------------------
# Register header
# -----------------------------------------------------------------------------

regs:
	python3 doc/gen_regs_header.py

clean:
	rm -rf $(BUILD)
