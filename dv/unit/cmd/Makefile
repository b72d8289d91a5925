# Command processor unit test: make -f dv/unit/cmd/Makefile run [BUILD=dir]
ROOT      ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD     ?= $(ROOT)/build/cmd/unit
VERILATOR ?= verilator
# Evaluation code and harness build at -O1, construction code at -O0 and the Verilator runtime
# at -O2, as in the top-level testbench. Keep -O out of -CFLAGS, because it overrides these.
OPT_FLAGS := OPT_FAST=-O1 OPT_GLOBAL=-O2 OPT_SLOW=-O0
VFLAGS    := --cc --exe --build --assert -Wall -j 2 -I$(ROOT)/rtl/include --x-assign unique \
             --x-initial unique -CFLAGS -std=c++17 -MAKEFLAGS "$(OPT_FLAGS)"
TB_DIR    := $(ROOT)/dv/unit/cmd
CMD_SRC   := $(shell grep -v '^+' $(ROOT)/rtl/cmd.f | sed 's|^|$(ROOT)/|')
CHECKERS  := $(ROOT)/dv/sva/qn_cmd_chk.sv $(ROOT)/dv/sva/qn_cmd_sb_chk.sv \
             $(ROOT)/dv/sva/qn_cmd_fetch_chk.sv $(ROOT)/dv/sva/qn_cmd_dispatch_chk.sv
RUN_ARGS  := +verilator+rand+reset+2 +verilator+seed+7

.PHONY: all run clean

all: $(BUILD)/tb_cmd

$(BUILD)/tb_cmd: $(TB_DIR)/tb_cmd.cpp $(CMD_SRC) $(CHECKERS)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) --top-module qn_cmd --Mdir $(BUILD)/obj -o $(abspath $@) \
	  $(CMD_SRC) $(CHECKERS) $(abspath $(TB_DIR)/tb_cmd.cpp)

run: all
	$(BUILD)/tb_cmd $(RUN_ARGS)

clean:
	rm -rf $(BUILD)
