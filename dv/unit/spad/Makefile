# Scratchpad unit test, run from the repository root: make -f dv/unit/spad/Makefile run
ROOT      ?= .
BUILD     ?= $(ROOT)/build/spadwb/spad
VERILATOR ?= verilator
VFLAGS    := --cc --exe --build --assert -Wall -j 2 -I$(ROOT)/rtl/include --x-assign unique --x-initial unique
TB_DIR    := $(ROOT)/dv/unit/spad
SPAD_SRC  := $(shell grep -v '^+' $(ROOT)/rtl/spad.f | sed 's|^|$(ROOT)/|')
CHECKERS  := $(ROOT)/dv/sva/qn_spad_chk.sv $(ROOT)/dv/sva/qn_rr_arb_chk.sv
RUN_ARGS  := +verilator+rand+reset+2 +verilator+seed+7

.PHONY: all run clean

all: $(BUILD)/tb_spad

$(BUILD)/tb_spad: $(TB_DIR)/tb_spad.cpp $(SPAD_SRC) $(CHECKERS)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) --top-module qn_spad --Mdir $(BUILD)/obj -o $(abspath $@) \
	  $(SPAD_SRC) $(CHECKERS) $(TB_DIR)/tb_spad.cpp

run: all
	$(BUILD)/tb_spad $(RUN_ARGS)

clean:
	rm -rf $(BUILD)
