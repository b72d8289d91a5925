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
# The optimization levels go to the generated makefile instead of -CFLAGS. The evaluation code,
# the harness and the model compile at -O1 and the construction and reset code at -O0, which cut
# the compile time of the N = 4 model to a quarter for about 8% more simulation time.
VFLAGS := --cc --exe --assert $(VLINT) $(EXTRA_VFLAGS) -O2 -j $(JOBS) \
  --top-module qn_top -GARRAY_DIM=$(ARRAY_DIM) --x-initial unique --x-assign unique \
  -Mdir $(OBJ) -o Vqn_top -CFLAGS "$(filter-out -O2,$(CXXFLAGS_TB))"
OPT_FLAGS := OPT_FAST=-O1 OPT_GLOBAL=-O2 OPT_SLOW=-O0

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

# conv_wgrad_ragged_random runs in the default list at N = 4 and in the long list at N = 16, to
# keep the N = 16 list short.
ifeq ($(ARRAY_DIM),4)
WGRAD_RAGGED_TESTS := conv_wgrad_ragged conv_wgrad_ragged_random
WGRAD_RAGGED_LONG :=
else
WGRAD_RAGGED_TESTS := conv_wgrad_ragged
WGRAD_RAGGED_LONG := conv_wgrad_ragged_random
endif

# Longest first, so the short tests fill the cores behind them. NAME/N runs a test as N
# processes, each taking every Nth case of its list (+shard=K/N).
DEFAULT_TESTS := conv_layer review_commit_late_fault step_conv conv_random/3 \
  conv_random_bwd_wide/3 conv_bwd_large_k/3 speed stream_mixed_a stream_mixed_b stream_mixed_c \
  stream_faults_c stream_faults_d stream_case_fault_in_pending_step stream_faults_a \
  stream_faults_b stream_reset_a stream_memory_b stream_case_load_error_in_step \
  stream_case_store_error_in_step stream_case_partial_overlap stream_case_mixed_responses \
  corner_reset_commit ctrl_abort_commit soft_reset ctrl_soft_reset_enable ctrl_soft_reset_repeat \
  hard_reset conv_wgrad $(WGRAD_RAGGED_TESTS) outer \
  corner_kernel_map review_soft_reset_queue review_loss_scale review_fetch_room fc_bwd \
  corner_mode_switch malformed fc_fwd conv_fwd_fp32 step_fc regs_perf corner_slverr_weight_wb \
  corner_commit_table axi_errors mode_switch mode_switch_fc corner_loss_scale_limits regs_held \
  corner_nan_last_lane review_stale_nan_gradient regs skip_latency review_step_order \
  review_cvt_align pooling review_skip_latency review_raw_not_screened regs_collide regs_irq \
  skip_latency_wgrad review_first_fault review_tail_move_in_flight review_base_move_in_flight \
  regs_read_setup regs_read_access ring_fetch_enable ring_fetch_soft_reset ring_size_shrink \
  ring_size_shrink_queued busy_after_doorbell busy_enable_pulse checker_sanity
LONG_TESTS := conv_layer_long sigmoid_sweep util_step train200 perf_conv_bwd_large_k perf_conv_wgrad \
  perf_fc_step stream_soak stream_soak_step_errors stream_soak_reset $(WGRAD_RAGGED_LONG)

.PHONY: build run tests long selftest modelcheck clean

build: $(BIN)

# Verilation reruns only when the RTL changes, and harness edits only recompile the harness.
RTL_FILES := $(addprefix $(RTL_ROOT)/,$(shell cat $(RTL_ROOT)/$(FILELIST) $(wildcard $(RTL_ROOT)/$(SVA_LIST)) 2>/dev/null | sed -n '/^[^+]/p'))
$(OBJ)/Vqn_top.mk: $(RTL_ROOT)/$(FILELIST) $(RTL_FILES) $(wildcard $(RTL_ROOT)/$(SVA_LIST)) $(TB_CONFIG)
	mkdir -p $(OBJ)
	cd $(RTL_ROOT) && $(VERILATOR) $(VFLAGS) $(TB_CONFIG) -f $(FILELIST) $(SVA_FLAGS) +incdir+rtl/include \
	  $(TB_SOURCES) $(MODEL_SOURCES)

$(BIN): $(OBJ)/Vqn_top.mk $(TB_SOURCES) $(MODEL_SOURCES) $(HEADERS)
	$(MAKE) -C $(OBJ) -f Vqn_top.mk -j$(JOBS) $(OPT_FLAGS) Vqn_top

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
