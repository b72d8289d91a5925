# Register file unit test, run from the repository root: make -f dv/unit/regs/Makefile run
ROOT      ?= .
BUILD     ?= $(ROOT)/build/regs
VERILATOR ?= verilator
VFLAGS    := --cc --exe --build --assert -Wall -j 2 -I$(ROOT)/rtl/include --x-assign unique --x-initial unique \
             -CFLAGS -I$(abspath $(ROOT))/sw
TB_DIR    := $(ROOT)/dv/unit/regs
REGS_SRC  := $(shell grep -v '^+' $(ROOT)/rtl/regs.f | sed 's|^|$(ROOT)/|')
CHECKERS  := $(ROOT)/dv/sva/qn_regs_chk.sv
RUN_ARGS  := +verilator+rand+reset+2 +verilator+seed+7

.PHONY: all run clean

all: $(BUILD)/tb_regs

$(BUILD)/tb_regs: $(TB_DIR)/tb_regs.cpp $(REGS_SRC) $(CHECKERS) $(ROOT)/sw/qn_regs.h
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) --top-module qn_regs --Mdir $(BUILD)/obj -o $(abspath $@) \
	  $(REGS_SRC) $(CHECKERS) $(TB_DIR)/tb_regs.cpp

run: all
	$(BUILD)/tb_regs $(RUN_ARGS)

clean:
	rm -rf $(BUILD)
