# qn_dist unit test: make -f dv/unit/dist/Makefile run BUILD=<dir>
ROOT      ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD     ?= $(ROOT)/build/dist
VERILATOR ?= verilator
TB_DIR    := $(ROOT)/dv/unit/dist
OBJ       := $(BUILD)/obj_dir
RTL       := $(ROOT)/rtl/common/qn_fifo.v $(ROOT)/rtl/common/qn_ram_sp.v \
             $(wildcard $(ROOT)/rtl/dist/qn_dist*.v)
SVA       := $(ROOT)/dv/sva/qn_dist_chk.sv $(ROOT)/dv/sva/qn_fifo_chk.sv
VFLAGS    := --cc --exe --build --assert -Wall -j 2 --top-module qn_dist -I$(ROOT)/rtl/include \
             -CFLAGS "-O2 -ffp-contract=off" --Mdir $(OBJ)
RUN_ARGS  := +verilator+rand+reset+2 +verilator+seed+7

.PHONY: all run clean

all: $(BUILD)/tb_dist

$(BUILD)/tb_dist: $(TB_DIR)/tb_dist.cpp $(RTL) $(SVA)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) -o $(abspath $@) $(RTL) $(SVA) $(TB_DIR)/tb_dist.cpp

run: all
	$(BUILD)/tb_dist $(RUN_ARGS)

clean:
	rm -rf $(BUILD)
