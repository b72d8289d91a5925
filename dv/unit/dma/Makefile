# DMA unit test: make -f dv/unit/dma/Makefile run BUILD=build/dma [SEEDS="1 2"] [ARGS=+soak=1500]
ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD     ?= $(ROOT)/build/dma
SEEDS     ?= 1 2
ARGS      ?=
VERILATOR ?= verilator
# Evaluation code and harness build at -O1, construction code at -O0 and the Verilator runtime
# at -O2, as in the top-level testbench. Keep -O out of -CFLAGS, because it overrides these.
OPT_FLAGS := OPT_FAST=-O1 OPT_GLOBAL=-O2 OPT_SLOW=-O0
OUT       := $(abspath $(BUILD))
BIN       := $(OUT)/tb_dma
SVA       := dv/sva/qn_dma_chk.sv dv/sva/qn_ring_read_track.sv dv/sva/qn_dma_rd_chk.sv dv/sva/qn_dma_wr_chk.sv dv/sva/qn_fifo_chk.sv \
             dv/sva/qn_fifo_rf_chk.sv
DEPS      := $(ROOT)/dv/unit/dma/tb_dma.cpp $(ROOT)/dv/tb/qn_axi_mem.h $(ROOT)/rtl/dma.f \
             $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/dma.f) $(SVA))
CFLAGS    := -std=c++17 -I$(ROOT)/dv/tb
VFLAGS    := --cc --exe --build --assert -Wall -O2 -j 2 -Irtl/include \
             --x-assign unique --x-initial unique --top-module qn_dma

.PHONY: all run lint clean

all: $(BIN)

$(BIN): $(DEPS)
	mkdir -p $(OUT)/obj
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) -Mdir $(OUT)/obj -CFLAGS "$(CFLAGS)" -MAKEFLAGS "-j2 $(OPT_FLAGS)" \
	  -o $(BIN) -f rtl/dma.f $(SVA) dv/unit/dma/tb_dma.cpp

run: $(BIN)
	@for seed in $(SEEDS); do \
	  $(BIN) +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed $(ARGS) || exit 1; \
	done

lint:
	cd $(ROOT) && $(VERILATOR) --lint-only -Wall -Irtl/include -f rtl/dma.f --top-module qn_dma

clean:
	rm -rf $(OUT)/obj $(BIN)
