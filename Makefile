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

.PHONY: ci lint elab test test-unit test-top test-top-16 test-top-4 test-model tools coverage mutants \
  formal synth synth-timing pnr clean

# Each step prints its wall-clock time, so a slow step shows in the CI log.
CI_STEPS := tools lint elab test coverage formal mutants

ci:
	@for step in $(CI_STEPS); do \
	  start=$$(date +%s); \
	  $(MAKE) -s $$step BUILD=$(BUILD) JOBS=$(JOBS) || { echo "ci: $$step failed"; exit 1; }; \
	  echo "ci: $$step took $$(($$(date +%s) - start)) s"; \
	done

# every tool a target needs must be there, a missing one fails the run
tools:
	@for tool in $(VERILATOR) verilator_coverage $(SLANG) $(YOSYS) yosys-abc eqy sby yices-smt2 python3 g++ \
	  timeout xargs /usr/bin/time; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@python3 -c "import numpy, ml_dtypes" || { echo "missing python packages numpy, ml_dtypes"; exit 1; }

# Verilator -Wall and slang on each shipped build (N = 16 and N = 4), and Verilator on the bound
# checkers. The five runs share nothing and run side by side.
LINT_RUNS := lint-verilator-16 lint-verilator-4 lint-slang-16 lint-slang-4 lint-sva
.PHONY: lint-sva

lint:
	@$(MAKE) -s -j$(JOBS) --output-sync=target $(LINT_RUNS)
	@echo "lint: passed"

lint-verilator-%:
	@echo "lint: verilator ARRAY_DIM=$*"
	@$(VERILATOR) --lint-only -Wall -Irtl/include -f $(TOP_F) --top-module qn_top -GARRAY_DIM=$*

lint-slang-%:
	@echo "lint: slang ARRAY_DIM=$*"
	@$(SLANG) -q -Irtl/include -f $(TOP_F) --top qn_top -GARRAY_DIM=$*

lint-sva:
	@echo "lint: verilator bound checkers"
	@$(VERILATOR) --lint-only -Wall --assert -Wno-UNUSEDSIGNAL -Irtl/include -f $(TOP_F) -f $(SVA_F) \
	  --top-module qn_top

# Yosys reads the whole design: no latch, loop, undriven or multiply driven net.
# The multithreaded opt_clean of this Yosys crashes at random on the flattened design, so
# every Yosys pass of this check runs on one thread.
elab:
	@mkdir -p $(BUILD)/elab
	@YOSYS_MAX_THREADS=1 $(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: passed"

# The parts share nothing. The N = 16 model is the longest build, so it starts first, and the
# unit testbenches and the N = 4 model fill the cores beside it.
test:
	@$(MAKE) -s -j4 --output-sync=recurse test-top-16 test-unit test-top-4 test-model

test-model:
	@$(MAKE) -s -C dv/model run BUILD=$(BUILD)/model

# unit testbenches, independent of each other
UNIT_RUNS := unit-array unit-spad unit-wb-16 unit-wb-4 unit-wbt-16 unit-wbt-4 unit-dist-16 unit-dist-4 \
  unit-vec unit-dma unit-cmd unit-regs

test-unit:
	@mkdir -p $(BUILD)/unit
	@$(MAKE) -s -j$(JOBS) --output-sync=target $(UNIT_RUNS)
	@echo "test-unit: passed"

unit-array:
	@$(MAKE) -s -f dv/unit/array/Makefile ROOT=$(ROOT) BUILD=$(BUILD)/unit/array run

unit-spad:
	@$(MAKE) -s -f dv/unit/spad/Makefile ROOT=$(ROOT) BUILD=$(BUILD)/unit/spad run

unit-wb-%:
	@$(MAKE) -s -f dv/unit/wb/Makefile ROOT=$(ROOT) BUILD=$(BUILD)/unit/wb run N=$*

unit-wbt-%:
	@$(MAKE) -s -f dv/unit/wbt/Makefile ROOT=$(ROOT) BUILD=$(BUILD)/unit/wbt run N=$*

unit-dist-%:
	@$(MAKE) -s -f dv/unit/dist/Makefile run BUILD=$(BUILD)/unit/dist N=$*

unit-vec:
	@$(MAKE) -s -C dv/unit/vec run BUILD=$(BUILD)/unit/vec

unit-dma:
	@$(MAKE) -s -f dv/unit/dma/Makefile run BUILD=$(BUILD)/unit/dma

unit-cmd:
	@$(MAKE) -s -f dv/unit/cmd/Makefile ROOT=$(ROOT) BUILD=$(BUILD)/unit/cmd run

unit-regs:
	@$(MAKE) -s -f dv/unit/regs/Makefile ROOT=$(ROOT) BUILD=$(BUILD)/unit/regs run

# Each model is built once and its tests run as parallel processes. NAME/N runs a test as N
# shards (see dv/tb/Makefile).
TOP_N4_TESTS := conv_layer conv_random/2 conv_random_bwd_wide/2 conv_bwd_large_k/2 stream_mixed_a \
  stream_faults_c conv_wgrad outer conv_fwd_fp32 corner_kernel_map fc_fwd fc_bwd mode_switch \
  mode_switch_fc corner_slverr_weight_wb corner_nan_last_lane corner_loss_scale_limits \
  corner_commit_table skip_latency regs_irq regs_held regs_collide pooling skip_latency_wgrad \
  commit_norm_seeds cov_nonfinite_last_lane cov_outer_acc_tiles cov_mode_a_to_b regs_read_setup \
  regs_read_access

test-top:
	@$(MAKE) -s -j2 --output-sync=recurse test-top-16 test-top-4

test-top-16:
	@$(MAKE) -s -C dv/tb tests BUILD=$(BUILD)/tb ARRAY_DIM=16 JOBS=$(JOBS)

test-top-4:
	@$(MAKE) -s -C dv/tb tests BUILD=$(BUILD)/tb ARRAY_DIM=4 JOBS=$(JOBS) DEFAULT_TESTS="$(TOP_N4_TESTS)"

# Deliberate test bugs of dv/mutants/mutants.tsv, each run on a copy of the tree. The baseline
# runs in place on the builds of make test.
mutants:
	@dv/mutants/run.sh -j $(JOBS) --work $(BUILD)/mutants --base-build $(BUILD)

# Line, branch and cover-point coverage of the N = 4 top-level tests on an instrumented model
coverage:
	@$(MAKE) -s -C dv/cov coverage BUILD=$(BUILD)/cov JOBS=$(JOBS) TESTS="$(TOP_N4_TESTS)"

# SymbiYosys proofs at small sizes
formal:
	@$(MAKE) -s -C dv/formal ci BUILD=$(BUILD)/formal CI_JOBS=$(JOBS)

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
	$(MAKE) $(FLOW_ARGS) synth
	$(MAKE) synth-timing

# Setup timing of the synthesized unit at the slow corner once high-fanout nets are buffered
SYNTH_RUN     = $(BUILD)/flow/$(UNIT)_n$(ARRAY_DIM)
SYNTH_RESULTS = $(SYNTH_RUN)/results/asap7/$(UNIT)_n$(ARRAY_DIM)/base
SYNTH_TIMING  = $(SYNTH_RUN)/reports/asap7/$(UNIT)_n$(ARRAY_DIM)/base/synth_timing.rpt

# The macros come from the unit's own flow configuration, so timing reads the libraries that
# synthesis used.
flow_value = $(filter-out $(1):,$(shell $(MAKE) -s --no-print-directory $(FLOW_ARGS) print-$(1)))

synth-timing:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f $(SYNTH_RESULTS)/1_2_yosys.v || { echo "run make synth UNIT=$(UNIT) first"; exit 1; }
	UNIT=$(UNIT) RESULTS=$(SYNTH_RESULTS) \
	  MACRO_LEFS="$(filter %.lef,$(call flow_value,ADDITIONAL_LEFS))" \
	  MACRO_LIBS="$(filter %.lib,$(call flow_value,ADDITIONAL_LIBS))" \
	  openroad -exit -no_splash -threads $(JOBS) $(ROOT)/syn/synth_timing.tcl > $(SYNTH_TIMING).log 2>&1 \
	  || { tail -20 $(SYNTH_TIMING).log; exit 1; }
	grep -v STA-1111 $(SYNTH_TIMING).log > $(SYNTH_TIMING)
	@sed -n '/^Unbuffered netlist/,$$p' $(SYNTH_TIMING) | grep -E '^(Unbuffered|Buffered|worst|tns)'

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(MAKE) $(FLOW_ARGS)
	$(MAKE) pnr-corners

# Worst setup and hold slack at both corners, and the router's DRC count, of a finished layout
PNR_REPORTS = $(BUILD)/flow/$(UNIT)_n$(ARRAY_DIM)/reports/asap7/$(UNIT)_n$(ARRAY_DIM)/base
.PHONY: pnr-corners
pnr-corners:
	@test -f $(PNR_REPORTS)/5_route_drc.rpt || { echo "no routed layout of $(UNIT)"; exit 1; }
	@echo "router DRC violations: $$(grep -c '^violation type' $(PNR_REPORTS)/5_route_drc.rpt)"
	@$(MAKE) -s $(FLOW_ARGS) run RUN_SCRIPT=$(ROOT)/syn/pnr_corners.tcl 2>&1 | grep -E 'slack|pnr-corners'

# Gate-level checks of synthesized netlists (outside CI): make gls UNIT=qn_upd with NETLIST= for
# another netlist, or make gls UNIT=qn_top ARRAY_DIM=4 with the netlists of the top in NETLIST_DIR
# and the parts to keep as RTL in RTL_PARTS
NETLIST ?= $(BUILD)/flow/$(UNIT)_n$(ARRAY_DIM)/results/asap7/$(UNIT)_n$(ARRAY_DIM)/base/1_2_yosys.v
NETLIST_DIR ?= $(BUILD)/flow/qn_top_n$(ARRAY_DIM)/results/asap7/qn_top_n$(ARRAY_DIM)/base/units
RTL_PARTS ?=
.PHONY: gls
gls:
	@$(MAKE) -s -f dv/gls/Makefile ROOT=$(ROOT) BUILD=$(BUILD)/gls/$(UNIT)_n$(ARRAY_DIM) UNIT=$(UNIT) \
	  NETLIST=$(NETLIST) NETLIST_DIR=$(NETLIST_DIR) RTL_PARTS="$(RTL_PARTS)" ARRAY_DIM=$(ARRAY_DIM) JOBS=$(JOBS)

clean:
	rm -rf $(BUILD)
