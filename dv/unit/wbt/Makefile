# Tile store unit test, run from the repository root: make -f dv/unit/wbt/Makefile run [N=4]
ROOT      ?= .
BUILD     ?= $(ROOT)/build/unit/wbt
N         ?= 16
RF_AW     := 5
RF_DW     := 40
VERILATOR ?= verilator
VFLAGS    := --cc --exe --build --assert -Wall -j 2 -I$(ROOT)/rtl/include --x-assign unique --x-initial unique
TB_DIR    := $(ROOT)/dv/unit/wbt
WBT_SRC   := $(ROOT)/rtl/common/qn_ram_rf.v $(ROOT)/rtl/wb/qn_wb_transpose.v
CHECKERS  := $(ROOT)/dv/sva/qn_wb_transpose_chk.sv
RUN_ARGS  := +verilator+rand+reset+2 +verilator+seed+7

.PHONY: all run clean

WBT_BIN   := $(BUILD)/tb_wbt_n$(N)
# one register file build per N, because unit-wbt-16 and unit-wbt-4 run side by side
RF_BIN    := $(BUILD)/tb_ram_rf_n$(N)

all: $(WBT_BIN) $(RF_BIN)

$(WBT_BIN): $(TB_DIR)/tb_wbt.cpp $(WBT_SRC) $(CHECKERS)
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) -GN=$(N) -GMETA_W=20 -CFLAGS "-DTB_N=$(N) -DTB_META_W=20" \
	  --top-module qn_wb_transpose --Mdir $(BUILD)/obj_n$(N) -o $(abspath $@) \
	  $(WBT_SRC) $(CHECKERS) $(TB_DIR)/tb_wbt.cpp

$(RF_BIN): $(TB_DIR)/tb_ram_rf.cpp $(ROOT)/rtl/common/qn_ram_rf.v
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) -GAW=$(RF_AW) -GDW=$(RF_DW) -CFLAGS "-DTB_AW=$(RF_AW) -DTB_DW=$(RF_DW)" \
	  --top-module qn_ram_rf --Mdir $(BUILD)/obj_rf_n$(N) -o $(abspath $@) \
	  $(ROOT)/rtl/common/qn_ram_rf.v $(TB_DIR)/tb_ram_rf.cpp

run: all
	$(RF_BIN) $(RUN_ARGS)
	$(WBT_BIN) $(RUN_ARGS)

clean:
	rm -rf $(BUILD)
