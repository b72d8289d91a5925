# Writeback unit test, run from the repository root: make -f dv/unit/wb/Makefile run [N=4]
ROOT      ?= .
BUILD     ?= $(ROOT)/build/spadwb/wb
N         ?= 16
VERILATOR ?= verilator
VFLAGS    := --cc --exe --build --assert -Wall -j 2 -I$(ROOT)/rtl/include --x-assign unique --x-initial unique \
             -GN=$(N) -CFLAGS -DTB_N=$(N)
TB_DIR    := $(ROOT)/dv/unit/wb
WB_SRC    := $(shell grep -v '^+' $(ROOT)/rtl/wb.f | sed 's|^|$(ROOT)/|')
CHECKERS  := $(ROOT)/dv/sva/qn_wb_chk.sv $(ROOT)/dv/sva/qn_wb_b_chk.sv $(ROOT)/dv/sva/qn_wb_transpose_chk.sv $(ROOT)/dv/sva/qn_fifo_chk.sv $(ROOT)/dv/sva/qn_rr_arb_chk.sv
RUN_ARGS  := +verilator+rand+reset+2 +verilator+seed+7

.PHONY: all run clean

BIN       := $(BUILD)/tb_wb_n$(N)

all: $(BIN)

$(BIN): $(TB_DIR)/tb_wb.cpp $(WB_SRC) $(CHECKERS)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) --top-module qn_wb --Mdir $(BUILD)/obj_n$(N) -o $(abspath $@) \
	  $(WB_SRC) $(CHECKERS) $(TB_DIR)/tb_wb.cpp

run: all
	$(BIN) $(RUN_ARGS)

clean:
	rm -rf $(BUILD)
