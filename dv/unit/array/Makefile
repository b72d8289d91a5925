# Array unit tests, run from the repository root: make -f dv/unit/array/Makefile
ROOT      ?= .
BUILD     ?= $(ROOT)/build/array
VERILATOR ?= verilator
# Evaluation code and harness build at -O1, construction code at -O0 and the Verilator runtime
# at -O2, as in the top-level testbench. Keep -O out of -CFLAGS, because it overrides these.
OPT_FLAGS := OPT_FAST=-O1 OPT_GLOBAL=-O2 OPT_SLOW=-O0
VFLAGS    := --cc --exe --build --assert -Wall -j 2 -I$(ROOT)/rtl/include --x-assign unique --x-initial unique \
             -MAKEFLAGS "$(OPT_FLAGS)"
TB_DIR    := $(ROOT)/dv/unit/array
FP_FILES  := $(ROOT)/rtl/common/qn_fp_unpack.v $(ROOT)/rtl/common/qn_bf16_mul.v \
             $(ROOT)/rtl/common/qn_fp_add.v $(ROOT)/rtl/common/qn_fp_mul.v \
             $(ROOT)/rtl/common/qn_f32_to_bf16.v
ARR_FILES := -f $(ROOT)/rtl/array.f $(ROOT)/dv/sva/qn_array_chk.sv $(ROOT)/dv/sva/qn_pe_chk.sv

.PHONY: all run clean

all: $(BUILD)/tb_array_fp $(BUILD)/tb_array_n4 $(BUILD)/tb_array_n16

$(BUILD)/tb_array_fp: $(TB_DIR)/tb_array.cpp $(TB_DIR)/tb_fp_top.sv $(FP_FILES)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) --top-module tb_fp_top --Mdir $(BUILD)/obj_fp -CFLAGS -DTB_FP \
	  -o $(abspath $@) $(TB_DIR)/tb_fp_top.sv $(FP_FILES) $(TB_DIR)/tb_array.cpp

$(BUILD)/tb_array_n%: $(TB_DIR)/tb_array.cpp $(wildcard $(ROOT)/rtl/array/*.v) $(FP_FILES) \
                      $(wildcard $(ROOT)/dv/sva/qn_array_chk.sv $(ROOT)/dv/sva/qn_pe_chk.sv)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) --top-module qn_array -GN=$* --Mdir $(BUILD)/obj_n$* \
	  -CFLAGS -DTB_ARRAY_N=$* -o $(abspath $@) $(ARR_FILES) $(TB_DIR)/tb_array.cpp

RUN_ARGS  := +verilator+rand+reset+2 +verilator+seed+7

run: all
	$(BUILD)/tb_array_fp $(RUN_ARGS)
	$(BUILD)/tb_array_n4 $(RUN_ARGS)
	$(BUILD)/tb_array_n16 $(RUN_ARGS)

clean:
	rm -rf $(BUILD)
