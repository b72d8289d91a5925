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

# Verilator -Wall and slang on each shipped build (N = 16 and N = 4), Verilator on the bound
# checkers and on the macro branches of the storage wrappers. The six runs share nothing and run
# side by side.
LINT_RUNS := lint-verilator-16 lint-verilator-4 lint-slang-16 lint-slang-4 lint-sva lint-macros
.PHONY: lint-sva lint-macros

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

# Synthesis defines QN_ASAP7_MACROS, which no simulation build does, so the wrappers are linted
# with it against the macro models of the gate-level simulation. Each setting takes one branch:
# a storage that fills its macro, one padded to it, and the 128-word register file.
MACRO_MODELS := dv/gls/fakeram7_256x256.v dv/gls/fakeram7_256x32.v dv/gls/fakeregfile_64x64.v \
  dv/gls/fakeregfile_128x64.v dv/gls/fakeregfile.v
MACRO_WRAPPERS := rtl/common/qn_ram_rf.v rtl/common/qn_ram_sp.v rtl/common/qn_fifo_rf.v \
  rtl/common/qn_fifo_ptr.v
MACRO_SETTINGS := qn_ram_rf:-GAW=6:-GDW=64 qn_ram_rf:-GAW=4:-GDW=32 qn_ram_rf:-GAW=7:-GDW=64 \
  qn_ram_sp:-GAW=8:-GDW=256 qn_ram_sp:-GAW=8:-GDW=64 qn_ram_sp:-GAW=8:-GDW=48 \
  qn_fifo_rf:-GWIDTH=64:-GDEPTH=64 qn_fifo_rf:-GWIDTH=100:-GDEPTH=16 \
  qn_fifo_rf:-GWIDTH=64:-GDEPTH=128

lint-macros:
	@echo "lint: verilator storage wrappers with QN_ASAP7_MACROS"
	@for setting in $(MACRO_SETTINGS); do \
	  $(VERILATOR) --lint-only --quiet-stats -Wall -Irtl/include -DQN_ASAP7_MACROS \
	    $(MACRO_MODELS) $(MACRO_WRAPPERS) --top-module $$(echo $$setting | tr ':' ' ') || exit 1; \
	done

# Yosys reads the whole design: no latch, loop, undriven or multiply driven net.
# The multithreaded opt_clean of this Yosys crashes at random on the flattened design, so
# every Yosys pass of this check runs on one thread.
ELAB_RUNS := elab-slang elab-verilog
.PHONY: $(ELAB_RUNS)

elab:
	@$(MAKE) -s -j$(JOBS) --output-sync=target $(ELAB_RUNS) BUILD=$(BUILD)
	@echo "elab: passed"

elab-slang:
	@mkdir -p $(BUILD)/elab
	@YOSYS_MAX_THREADS=1 $(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# Synthesis reads the RTL with the Yosys Verilog front end, not slang. That front end makes one
# register per process of a variable, so a loop integer shared by two clocked blocks turns into
# conflicting drivers. We check both shipped sizes on one parse.
ELAB_VERILOG = read_verilog -I rtl/include -I rtl/upd -I rtl/vec $(shell grep -v '^+' $(TOP_F)); \
  design -save rtl; \
  hierarchy -top qn_top -chparam ARRAY_DIM 16; proc; check -assert; \
  design -load rtl; \
  hierarchy -top qn_top -chparam ARRAY_DIM 4; proc; check -assert

# The front end warns about every array it turns into registers, even with -q, so its output goes
# to the log only and a failure prints the error lines.
elab-verilog:
	@mkdir -p $(BUILD)/elab
	@YOSYS_MAX_THREADS=1 $(YOSYS) -q -l $(BUILD)/elab/verilog.log -p '$(ELAB_VERILOG)' \
	  >/dev/null 2>&1 || { grep -m 5 ERROR $(BUILD)/elab/verilog.log; \
	  echo "elab: see $(BUILD)/elab/verilog.log"; exit 1; }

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
  stream_faults_c conv_wgrad conv_wgrad_ragged conv_wgrad_ragged_random outer conv_fwd_fp32 \
  corner_kernel_map fc_fwd fc_bwd mode_switch mode_switch_fc corner_slverr_weight_wb \
  corner_nan_last_lane corner_loss_scale_limits corner_commit_table skip_latency regs_irq \
  regs_held regs_collide pooling skip_latency_wgrad commit_norm_seeds cov_nonfinite_last_lane \
  cov_outer_acc_tiles cov_mode_a_to_b regs_read_setup regs_read_access ring_size_shrink \
  ring_size_shrink_queued busy_enable_pulse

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
MAC_W       = $(shell awk 'BEGIN { while (2 ^ w < $(ARRAY_DIM) * $(ARRAY_DIM) + 1) w++; print w + 0 }')

# The reset controller and the vector sequencer sit directly in the top and have no file list of
# their own, so they take their files from the top list.
UNIT_SOURCES_qn_rst_ctrl = qn_rst_sync.v qn_rst_ctrl.v
UNIT_SOURCES_qn_vseq     = qn_fifo_ptr.v qn_fifo.v qn_vseq_port.v qn_vseq.v
unit_f      = $(if $(filter qn_top,$(1)),$(TOP_F),rtl/$(patsubst qn_%,%,$(1)).f)
unit_files  = $(addprefix $(ROOT)/,$(if $(UNIT_SOURCES_$(1)),\
  $(filter $(addprefix %/,$(UNIT_SOURCES_$(1))),$(shell grep -v '^+' $(TOP_F))),\
  $(shell grep -v '^+' $(call unit_f,$(1)))))
unit_params = $(if $(filter qn_top,$(1)),ARRAY_DIM $(ARRAY_DIM),$(if $(filter qn_array qn_dist qn_wb,$(1)),\
  N $(ARRAY_DIM),$(if $(filter qn_regs,$(1)),MAC_W $(MAC_W))))
UNIT_FILES  = $(call unit_files,$(UNIT))
UNIT_PARAMS = $(call unit_params,$(UNIT))
FLOW_ARGS   = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk QN_ROOT=$(ROOT) \
  UNIT=$(UNIT) ARRAY_DIM=$(ARRAY_DIM) UNIT_FILES="$(UNIT_FILES)" UNIT_PARAMS="$(UNIT_PARAMS)" \
  NUM_CORES=$(JOBS) WORK_HOME=$(BUILD)/flow/$(UNIT)_n$(ARRAY_DIM)

# The top is built from its units, each synthesized and buffered once by its own run, and from a
# netlist of the top with the units as black boxes. One OpenSTA run then times the whole design. A
# flat synthesis of the top needs more than 15 GB.
TOP_UNITS    = qn_rst_ctrl qn_regs qn_cmd qn_dma qn_spad qn_dist qn_array qn_wb qn_vseq qn_vec qn_upd

# Only the units that take a parameter from the top change with the array size. The others are
# synthesized once, at N = 16, and serve the top at every size.
SIZED_UNITS  = qn_regs qn_dist qn_array qn_wb
unit_dim     = $(if $(filter $(SIZED_UNITS),$(1)),$(ARRAY_DIM),16)
unit_results = $(BUILD)/flow/$(1)_n$(call unit_dim,$(1))/results/asap7/$(1)_n$(call unit_dim,$(1))/base
TOP_RESULTS  = $(BUILD)/flow/qn_top_n$(ARRAY_DIM)/results/asap7/qn_top_n$(ARRAY_DIM)/base
TOP_REPORTS  = $(BUILD)/flow/qn_top_n$(ARRAY_DIM)/reports/asap7/qn_top_n$(ARRAY_DIM)/base
TOP_GLUE     = $(TOP_RESULTS)/1_2_yosys_glue.v
TOP_NETLISTS = $(foreach unit,$(TOP_UNITS),$(call unit_results,$(unit))/1_3_buffered.v)
RTL_HEADERS  = $(wildcard $(ROOT)/rtl/include/*.vh $(ROOT)/rtl/upd/*.vh $(ROOT)/rtl/vec/*.vh)
SYNTH_SETUP  = $(ROOT)/syn/config.mk $(ROOT)/syn/constraint.sdc

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
ifeq ($(UNIT),qn_top)
	$(MAKE) -j1 -k $(TOP_NETLISTS) || { $(MAKE) synth-timing; exit 1; }
else
	$(MAKE) $(FLOW_ARGS) synth
endif
	$(MAKE) synth-timing

# A unit is synthesized again only when its files, the headers or the flow setup change. The flow
# itself only watches the unit's files, so its old results are removed first.
define unit_rules
$(call unit_results,$(1))/1_2_yosys.v: $(call unit_files,$(1)) $(RTL_HEADERS) $(SYNTH_SETUP)
	$$(MAKE) -s UNIT=$(1) ARRAY_DIM=$(call unit_dim,$(1)) synth-clean
	$$(MAKE) UNIT=$(1) ARRAY_DIM=$(call unit_dim,$(1)) synth-flow

$(call unit_results,$(1))/1_3_buffered.v: $(call unit_results,$(1))/1_2_yosys.v $(ROOT)/syn/synth_timing.tcl
	$$(MAKE) UNIT=$(1) ARRAY_DIM=$(call unit_dim,$(1)) synth-timing
endef
$(foreach unit,$(TOP_UNITS),$(eval $(call unit_rules,$(unit))))

.PHONY: synth-clean synth-flow
synth-clean:
	$(MAKE) $(FLOW_ARGS) clean_synth

synth-flow:
	$(MAKE) $(FLOW_ARGS) synth

# Setup timing of the synthesized unit at the slow corner once high-fanout nets are buffered
SYNTH_RUN     = $(BUILD)/flow/$(UNIT)_n$(ARRAY_DIM)
SYNTH_RESULTS = $(SYNTH_RUN)/results/asap7/$(UNIT)_n$(ARRAY_DIM)/base
SYNTH_TIMING  = $(SYNTH_RUN)/reports/asap7/$(UNIT)_n$(ARRAY_DIM)/base/synth_timing.rpt

# The macros come from the unit's own flow configuration, so timing reads the libraries that
# synthesis used.
flow_value = $(filter-out $(1):,$(shell $(MAKE) -s --no-print-directory $(FLOW_ARGS) print-$(1)))

ifeq ($(UNIT),qn_top)
synth-timing: $(TOP_GLUE)
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(TOP_REPORTS)
	TOP_UNITS="$(TOP_UNITS)" TOP_NETLISTS="$(TOP_NETLISTS)" TOP_GLUE=$(TOP_GLUE) \
	  SDC_FILE=$(ROOT)/syn/constraint.sdc \
	  MACRO_LIBS="$(filter %.lib,$(call flow_value,ADDITIONAL_LIBS))" \
	  sta -no_splash -exit -threads $(JOBS) $(ROOT)/syn/top_timing.tcl > $(TOP_REPORTS)/top_timing.rpt.log 2>&1; \
	  status=$$?; grep -v '^Warning 1212' $(TOP_REPORTS)/top_timing.rpt.log > $(TOP_REPORTS)/top_timing.rpt; \
	  sed -n '/^\(Ten worst\|Scratchpad grant slack\|Other paths\|Reset release slack\|Units\|Failed\)/,/^$$/p' \
	    $(TOP_REPORTS)/top_timing.rpt; \
	  test $$status -eq 0 || { grep -q '^Failed' $(TOP_REPORTS)/top_timing.rpt || tail -5 $(TOP_REPORTS)/top_timing.rpt; exit 1; }; \
	  ! grep '^Warning 201' $(TOP_REPORTS)/top_timing.rpt || { echo "synth-timing: a unit netlist does not match the ports of the glue"; exit 1; }

# The units are black boxes here, so only the top's own logic is mapped.
$(TOP_GLUE): $(ROOT)/$(TOP_F) $(call unit_files,qn_top) $(RTL_HEADERS) $(ROOT)/syn/top_glue.tcl
	mkdir -p $(TOP_RESULTS)
	ROOT=$(ROOT) TOP_F=$(ROOT)/$(TOP_F) ARRAY_DIM=$(ARRAY_DIM) GLUE=$@ \
	  $(YOSYS) -q -l $(TOP_RESULTS)/1_2_yosys_glue.log -c $(ROOT)/syn/top_glue.tcl
else
synth-timing:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f $(SYNTH_RESULTS)/1_2_yosys.v || { echo "run make synth UNIT=$(UNIT) first"; exit 1; }
	UNIT=$(UNIT) RESULTS=$(SYNTH_RESULTS) \
	  MACRO_LEFS="$(filter %.lef,$(call flow_value,ADDITIONAL_LEFS))" \
	  MACRO_LIBS="$(filter %.lib,$(call flow_value,ADDITIONAL_LIBS))" \
	  openroad -exit -no_splash -threads $(JOBS) $(ROOT)/syn/synth_timing.tcl > $(SYNTH_TIMING).log 2>&1 \
	  || { tail -20 $(SYNTH_TIMING).log; exit 1; }
	grep -v STA-1111 $(SYNTH_TIMING).log > $(SYNTH_TIMING)
	@sed -n '/^Unbuffered netlist/,$$p' $(SYNTH_TIMING) | grep -E '^(Unbuffered|Buffered|worst|tns|reset)'
endif

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(MAKE) $(FLOW_ARGS)
	$(MAKE) pnr-corners

# Sign-off of a finished layout: no router DRC violation, every net routed, and no negative setup
# or hold slack at either corner. It fails on any miss and on a missing report.
PNR_REPORTS = $(BUILD)/flow/$(UNIT)_n$(ARRAY_DIM)/reports/asap7/$(UNIT)_n$(ARRAY_DIM)/base
.PHONY: pnr-corners
pnr-corners:
	@test -d $(PNR_REPORTS) || { echo "pnr-corners: no layout of $(UNIT)"; exit 1; }
	@$(MAKE) -s $(FLOW_ARGS) run RUN_SCRIPT=$(ROOT)/syn/pnr_corners.tcl > $(PNR_REPORTS)/pnr_corners.log 2>&1; \
	  status=$$?; \
	  grep -E '^(router|unrouted|WC|BC|pnr-corners)' $(PNR_REPORTS)/pnr_corners.log; \
	  test $$status -eq 0 || { echo "pnr-corners: sign-off script exited $$status"; exit 1; }

# Gate-level checks of synthesized netlists (outside CI): make gls UNIT=qn_upd with NETLIST= for
# another netlist, or make gls UNIT=qn_top ARRAY_DIM=4 on the netlists of make synth UNIT=qn_top,
# with NETLIST_DIR=<dir> for <dir>/<part>.v instead and the parts to keep as RTL in RTL_PARTS.
# GLS_TARGET=prepare or xstart stops early.
NETLIST ?= $(BUILD)/flow/$(UNIT)_n$(ARRAY_DIM)/results/asap7/$(UNIT)_n$(ARRAY_DIM)/base/1_2_yosys.v
NETLIST_DIR ?=
RTL_PARTS ?=
GLS_TARGET ?= run

# qn_rst_ctrl and qn_vseq are synthesized as units but belong to the part qn_top, whose glue
# netlist instantiates them.
GLS_IN_TOP   = qn_rst_ctrl qn_vseq
gls_part     = $(if $(filter $(GLS_IN_TOP),$(1)),qn_top,$(1))
GLS_NETLISTS = qn_top:$(TOP_GLUE) \
  $(foreach unit,$(TOP_UNITS),$(call gls_part,$(unit)):$(call unit_results,$(unit))/1_3_buffered.v)

.PHONY: gls
gls:
	@$(MAKE) -s -f dv/gls/Makefile ROOT=$(ROOT) BUILD=$(BUILD)/gls/$(UNIT)_n$(ARRAY_DIM) UNIT=$(UNIT) \
	  NETLIST=$(NETLIST) NETLIST_DIR=$(NETLIST_DIR) NETLISTS="$(GLS_NETLISTS)" RTL_PARTS="$(RTL_PARTS)" \
	  ARRAY_DIM=$(ARRAY_DIM) JOBS=$(JOBS) $(GLS_TARGET)

clean:
	rm -rf $(BUILD)
