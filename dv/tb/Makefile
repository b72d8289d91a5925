# qn_top testbench, see README.md

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ARRAY_DIM ?= 16
BUILD ?= $(ROOT)/build/tb
TEST ?= regs
SEED ?= 1
ARGS ?=
JOBS ?= 2
TEST_LIMIT ?= 1800
RUN_ARGS = +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) $(ARGS)

OBJ := $(BUILD)/obj_n$(ARRAY_DIM)
BIN := $(OBJ)/Vqn_top
# RTL_ROOT can point at an exported snapshot of the repository (rtl/, dv/sva/)
RTL_ROOT ?= $(ROOT)
FILELIST ?= rtl/qn_top.f
SVA_LIST ?= dv/sva/qn_sva.f
SVA_FLAGS := -f $(SVA_LIST)

TB_DIR := $(ROOT)/dv/tb
TB_CONFIG := $(TB_DIR)/qn_tb.vlt
MODEL_DIR := $(ROOT)/dv/model
TB_SOURCES := $(TB_DIR)/tb_top.cpp $(sort $(wildcard $(TB_DIR)/tests_*.cpp))
MODEL_SOURCES := $(sort $(wildcard $(MODEL_DIR)/qn_model*.cpp))
HEADERS := $(wildcard $(TB_DIR)/*.h) $(wildcard $(MODEL_DIR)/*.h) $(ROOT)/sw/qn_regs.h

CXXFLAGS_TB := -std=c++17 -O2 -ffp-contract=off -Wall -Wextra \
  -I$(TB_DIR) -I$(MODEL_DIR) -I$(ROOT)/sw -DQN_ARRAY_DIM=$(ARRAY_DIM)

VERILATOR ?= verilator
VLINT ?= -Wall -Wno-fatal
EXTRA_VFLAGS ?=
# RTL_SEARCH=1 also finds modules missing from the file list by name in rtl/*/
RTL_SEARCH ?= 0
ifeq ($(RTL_SEARCH),1)
EXTRA_VFLAGS += $(addprefix -y ,$(patsubst $(RTL_ROOT)/%/,%,$(wildcard $(RTL_ROOT)/rtl/*/)))
endif
VFLAGS := --cc --exe --assert $(VLINT) $(EXTRA_VFLAGS) -O2 -j $(JOBS) \
  --top-module qn_top -GARRAY_DIM=$(ARRAY_DIM) --x-initial unique --x-assign unique \
  -Mdir $(OBJ) -o Vqn_top -CFLAGS "$(CXXFLAGS_TB)"

# COVERAGE=1 builds a model of its own with line, branch and cover-point counts, and every test
# writes its counts to COV_DIR/TEST.dat. Asserts and bound checkers stay in.
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
OBJ := $(BUILD)/obj_n$(ARRAY_DIM)_cov
BIN := $(OBJ)/Vqn_top
COV_DIR ?= $(BUILD)/cov_n$(ARRAY_DIM)
VFLAGS += --coverage-line --coverage-user -Mdir $(OBJ)
RUN_ARGS += +coverage_dir=$(COV_DIR)
endif

DEFAULT_TESTS := regs checker_sanity conv_random conv_random_bwd_wide conv_layer conv_fwd_fp32 conv_wgrad \
  malformed axi_errors hard_reset soft_reset speed review_step_order review_soft_reset_queue \
  review_skip_latency review_cvt_align review_fetch_room review_commit_late_fault \
  review_stale_nan_gradient review_raw_not_screened review_loss_scale review_first_fault outer \
  conv_bwd_large_k fc_fwd fc_bwd mode_switch mode_switch_fc regs_irq regs_held regs_perf \
  regs_collide skip_latency skip_latency_wgrad pooling step_conv step_fc corner_commit_table \
  corner_loss_scale_limits corner_slverr_weight_wb corner_reset_commit corner_mode_switch \
  corner_nan_last_lane corner_kernel_map
LONG_TESTS := conv_layer_long sigmoid_sweep util_step train200

.PHONY: build run tests long selftest modelcheck clean

build: $(BIN)

# Verilation reruns only when the RTL changes, and harness edits only recompile the harness.
RTL_FILES := $(addprefix $(RTL_ROOT)/,$(shell cat $(RTL_ROOT)/$(FILELIST) $(wildcard $(RTL_ROOT)/$(SVA_LIST)) 2>/dev/null | sed -n '/^[^+]/p'))
$(OBJ)/Vqn_top.mk: $(RTL_ROOT)/$(FILELIST) $(RTL_FILES) $(wildcard $(RTL_ROOT)/$(SVA_LIST)) $(TB_CONFIG)
	mkdir -p $(OBJ)
	cd $(RTL_ROOT) && $(VERILATOR) $(VFLAGS) $(TB_CONFIG) -f $(FILELIST) $(SVA_FLAGS) +incdir+rtl/include \
	  $(TB_SOURCES) $(MODEL_SOURCES)

$(BIN): $(OBJ)/Vqn_top.mk $(TB_SOURCES) $(MODEL_SOURCES) $(HEADERS)
	$(MAKE) -C $(OBJ) -f Vqn_top.mk -j$(JOBS) OPT_FAST=-O2 OPT_GLOBAL=-O2 Vqn_top

run: $(BIN)
	cd $(ROOT) && $(BIN) $(RUN_ARGS) +test=$(TEST)

# Tests of one binary run as parallel processes, each under a wall-clock limit.
tests: $(BIN)
	@cd $(ROOT) && $(TB_DIR)/run_tests.sh $(BIN) $(BUILD)/logs_n$(ARRAY_DIM) $(JOBS) $(TEST_LIMIT) \
	  "$(RUN_ARGS)" $(DEFAULT_TESTS)

long: $(BIN)
	@cd $(ROOT) && $(TB_DIR)/run_tests.sh $(BIN) $(BUILD)/logs_n$(ARRAY_DIM) $(JOBS) $(TEST_LIMIT) \
	  "$(RUN_ARGS)" $(LONG_TESTS)

$(BUILD)/selftest: $(TB_DIR)/selftest_axi.cpp $(HEADERS)
	mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS_TB) -o $@ $<

selftest: $(BUILD)/selftest
	$(BUILD)/selftest

$(BUILD)/model_check_n$(ARRAY_DIM): $(TB_DIR)/model_check.cpp $(MODEL_SOURCES) $(HEADERS)
	mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS_TB) -o $@ $< $(MODEL_SOURCES)

modelcheck: $(BUILD)/model_check_n$(ARRAY_DIM)
	cd $(ROOT) && $(BUILD)/model_check_n$(ARRAY_DIM)

clean:
	rm -rf $(BUILD)
