# Quadrant-NPU build, lint and test entry points

SHELL      := /bin/bash
ROOT       := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD      ?= $(ROOT)/build
JOBS       ?= 2
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
TOP_F      := rtl/qn_top.f
SVA_F      := dv/sva/qn_sva.f
export TMPDIR ?= /tmp

.PHONY: ci lint elab test test-unit test-top test-model tools mutants formal synth pnr clean

ci: tools lint elab test mutants

# every tool a target needs must be there, a missing one fails the run
tools:
	@for tool in $(VERILATOR) $(SLANG) $(YOSYS) python3 g++; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@python3 -c "import numpy, ml_dtypes" || { echo "missing python packages numpy, ml_dtypes"; exit 1; }

# Verilator -Wall and slang on each shipped build (N = 16 and N = 4)
lint:
	@for n in 16 4; do \
	  echo "lint: verilator ARRAY_DIM=$$n"; \
	  $(VERILATOR) --lint-only -Wall -Irtl/include -f $(TOP_F) --top-module qn_top -GARRAY_DIM=$$n || exit 1; \
	  echo "lint: slang ARRAY_DIM=$$n"; \
	  $(SLANG) -q -Irtl/include -f $(TOP_F) --top qn_top -GARRAY_DIM=$$n || exit 1; \
	done
	@echo "lint: verilator bound checkers"
	@$(VERILATOR) --lint-only -Wall --assert -Wno-UNUSEDSIGNAL -Irtl/include -f $(TOP_F) -f $(SVA_F) \
	  --top-module qn_top
	@echo "lint: passed"

# Yosys reads the whole design: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	@$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: passed"

test: test-model test-unit test-top

test-model:
	@$(MAKE) -s -C dv/model run BUILD=$(BUILD)/model

test-unit:
	@mkdir -p $(BUILD)/unit
	@$(MAKE) -s -f dv/unit/array/Makefile ROOT=$(ROOT) BUILD=$(BUILD)/unit/array run
	@$(MAKE) -s -f dv/unit/spad/Makefile ROOT=$(ROOT) BUILD=$(BUILD)/unit/spad run
	@$(MAKE) -s -f dv/unit/wb/Makefile ROOT=$(ROOT) BUILD=$(BUILD)/unit/wb run N=16
	@$(MAKE) -s -f dv/unit/wb/Makefile ROOT=$(ROOT) BUILD=$(BUILD)/unit/wb run N=4
	@$(MAKE) -s -f dv/unit/dist/Makefile run BUILD=$(BUILD)/unit/dist N=16
	@$(MAKE) -s -f dv/unit/dist/Makefile run BUILD=$(BUILD)/unit/dist N=4
	@$(MAKE) -s -C dv/unit/vec run BUILD=$(BUILD)/unit/vec
	@$(MAKE) -s -f dv/unit/dma/Makefile run BUILD=$(BUILD)/unit/dma
	@$(MAKE) -s -f dv/unit/cmd/Makefile ROOT=$(ROOT) BUILD=$(BUILD)/unit/cmd run

test-top:
	@$(MAKE) -s -C dv/tb tests BUILD=$(BUILD)/tb ARRAY_DIM=16 JOBS=$(JOBS)
	@$(MAKE) -s -C dv/tb tests BUILD=$(BUILD)/tb ARRAY_DIM=4 JOBS=$(JOBS) \
	  DEFAULT_TESTS="conv_layer conv_fwd_fp32 corner_commit_table corner_loss_scale_limits corner_slverr_weight_wb"

# deliberate test bugs of dv/mutants/mutants.tsv, each run on a copy of the tree
mutants:
	@dv/mutants/run.sh -j $(JOBS)

# SymbiYosys proofs at small sizes
formal:
	@$(MAKE) -s -C dv/formal all BUILD=$(BUILD)/formal

# OpenROAD flow, one unit at a time (outside CI): make pnr UNIT=qn_upd, make synth UNIT=qn_top
UNIT       ?= qn_top
ARRAY_DIM  ?= 16
UNIT_F     := $(if $(filter qn_top,$(UNIT)),$(TOP_F),rtl/$(patsubst qn_%,%,$(UNIT)).f)
UNIT_FILES  = $(addprefix $(ROOT)/,$(shell grep -v '^+' $(UNIT_F)))
UNIT_PARAMS = $(if $(filter qn_top,$(UNIT)),ARRAY_DIM $(ARRAY_DIM),$(if $(filter qn_array qn_dist qn_wb,$(UNIT)),N $(ARRAY_DIM)))
FLOW_ARGS   = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk QN_ROOT=$(ROOT) \
  UNIT=$(UNIT) ARRAY_DIM=$(ARRAY_DIM) UNIT_FILES="$(UNIT_FILES)" UNIT_PARAMS="$(UNIT_PARAMS)" \
  NUM_CORES=$(JOBS) WORK_HOME=$(BUILD)/flow/$(UNIT)_n$(ARRAY_DIM)

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(MAKE) $(FLOW_ARGS) synth-report

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(MAKE) $(FLOW_ARGS)

clean:
	rm -rf $(BUILD)
