# Unit test of qn_vseq and qn_vec: make run BUILD=<build folder>
ROOT ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/vec
SEED ?= 1
# Evaluation code and harness build at -O1, construction code at -O0 and the Verilator runtime
# at -O2, as in the top-level testbench. Keep -O out of -CFLAGS, because it overrides these.
OPT_FLAGS = OPT_FAST=-O1 OPT_GLOBAL=-O2 OPT_SLOW=-O0

SOURCES = $(addprefix $(ROOT)/,$(filter-out +incdir+%,$(shell cat $(ROOT)/rtl/vec.f))) \
  $(ROOT)/dv/sva/qn_fifo_chk.sv \
  $(ROOT)/dv/sva/qn_vseq_chk.sv \
  $(ROOT)/dv/sva/qn_vseq_port_chk.sv \
  $(ROOT)/dv/sva/qn_vec_chk.sv \
  $(ROOT)/dv/unit/vec/qn_vec_unit_top.sv

.PHONY: build run

build: $(BUILD)/Vqn_vec_unit_top

$(BUILD)/Vqn_vec_unit_top: $(SOURCES) $(ROOT)/rtl/vec/qn_sigmoid_table.vh $(ROOT)/dv/unit/vec/tb_vec.cpp
	mkdir -p $(BUILD)
	verilator --cc --exe --build --assert -Wall -j 2 \
	  -I$(ROOT)/rtl/include -I$(ROOT)/rtl/vec --top-module qn_vec_unit_top -Mdir $(BUILD) \
	  -CFLAGS -ffp-contract=off -MAKEFLAGS "$(OPT_FLAGS)" $(SOURCES) $(ROOT)/dv/unit/vec/tb_vec.cpp

run: build
	$(BUILD)/Vqn_vec_unit_top +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) \
	  +sigmoid_table=$(ROOT)/rtl/vec/qn_sigmoid_table.vh
