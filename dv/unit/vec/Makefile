# Unit test of qn_vseq and qn_vec: make run BUILD=<build folder>
ROOT ?= $(abspath ../../..)
BUILD ?= $(ROOT)/build/vec
SEED ?= 1

SOURCES = $(addprefix $(ROOT)/,$(filter-out +incdir+%,$(shell cat $(ROOT)/rtl/vec.f))) \
  $(ROOT)/dv/sva/qn_fifo_chk.sv \
  $(ROOT)/dv/sva/qn_fifo_rf_chk.sv \
  $(ROOT)/dv/sva/qn_vseq_chk.sv \
  $(ROOT)/dv/sva/qn_vseq_port_chk.sv \
  $(ROOT)/dv/sva/qn_vec_chk.sv \
  $(ROOT)/dv/sva/qn_vec_out_chk.sv \
  $(ROOT)/dv/unit/vec/qn_vec_unit_top.sv

.PHONY: build run

build: $(BUILD)/Vqn_vec_unit_top

$(BUILD)/Vqn_vec_unit_top: $(SOURCES) $(ROOT)/rtl/vec/qn_sigmoid_table.vh $(ROOT)/dv/unit/vec/tb_vec.cpp
	mkdir -p $(BUILD)
	verilator --cc --exe --build --assert -Wall -j 2 \
	  -I$(ROOT)/rtl/include -I$(ROOT)/rtl/vec --top-module qn_vec_unit_top -Mdir $(BUILD) \
	  -CFLAGS "-O1 -ffp-contract=off" $(SOURCES) $(ROOT)/dv/unit/vec/tb_vec.cpp

run: build
	$(BUILD)/Vqn_vec_unit_top +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) \
	  +sigmoid_table=$(ROOT)/rtl/vec/qn_sigmoid_table.vh
