# qn_dist unit test: make -f dv/unit/dist/Makefile run BUILD=<dir> [N=4]
ROOT      ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD     ?= $(ROOT)/build/dist
N         ?= 16
VERILATOR ?= verilator
# Evaluation code and harness build at -O1, construction code at -O0 and the Verilator runtime
# at -O2, as in the top-level testbench. Keep -O out of -CFLAGS, because it overrides these.
OPT_FLAGS := OPT_FAST=-O1 OPT_GLOBAL=-O2 OPT_SLOW=-O0
TB_DIR    := $(ROOT)/dv/unit/dist
OBJ       := $(BUILD)/obj_n$(N)
BIN       := $(BUILD)/tb_dist_n$(N)
RTL       := $(ROOT)/rtl/common/qn_fifo_ptr.v $(ROOT)/rtl/common/qn_fifo.v \
             $(ROOT)/rtl/common/qn_ram_sp.v $(wildcard $(ROOT)/rtl/dist/qn_dist*.v)
SVA       := $(ROOT)/dv/sva/qn_dist_chk.sv $(ROOT)/dv/sva/qn_dist_ktrans_chk.sv \
             $(ROOT)/dv/sva/qn_fifo_chk.sv
VFLAGS    := --cc --exe --build --assert -Wall -j 2 --top-module qn_dist -GN=$(N) -I$(ROOT)/rtl/include \
             -CFLAGS "-ffp-contract=off -DTB_N=$(N)" -MAKEFLAGS "$(OPT_FLAGS)" --Mdir $(OBJ)
RUN_ARGS  := +verilator+rand+reset+2 +verilator+seed+7

.PHONY: all run clean

all: $(BIN)

$(BIN): $(TB_DIR)/tb_dist.cpp $(RTL) $(SVA)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) -o $(abspath $@) $(RTL) $(SVA) $(TB_DIR)/tb_dist.cpp

run: all
	$(BIN) $(RUN_ARGS)

clean:
	rm -rf $(BUILD)
