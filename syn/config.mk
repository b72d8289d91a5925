# OpenROAD flow configuration, one unit at a time: make pnr UNIT=qn_upd (ARRAY_DIM for array units)
export PLATFORM            = asap7
export DESIGN_NAME         = $(UNIT)
export DESIGN_NICKNAME     = $(UNIT)_n$(ARRAY_DIM)
export VERILOG_FILES       = $(UNIT_FILES)
export VERILOG_INCLUDE_DIRS = $(QN_ROOT)/rtl/include $(QN_ROOT)/rtl/upd $(QN_ROOT)/rtl/vec
export VERILOG_DEFINES     = -DQN_ASAP7_MACROS
export SDC_FILE            = $(QN_ROOT)/syn/constraint.sdc
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 1
export VERILOG_TOP_PARAMS  = $(UNIT_PARAMS)
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*
export ADDER_MAP_FILE      :=
export HOLD_SLACK_MARGIN   = 0
export SKIP_LAST_GASP      = 1

# The PE is mapped once and instantiated N * N times. We read the RTL with the Yosys Verilog
# front end because slang turns every instance into a module of its own, which sent all 256 PEs
# through ABC one by one. The PE is kept whole, since the flow's size estimate puts it below the
# platform's minimum keep size and it would otherwise be flattened into the array 256 times.
export SYNTH_HDL_FRONTEND  =
ifneq ($(filter qn_top qn_array,$(UNIT)),)
export SYNTH_KEEP_MODULES  = qn_pe
endif

# Staging windows, the command queue and the sigmoid coefficient tables are read in parallel or
# every cycle, so they stay in flops. The largest is the writeback transpose tile store, 32 kbit
# at N = 16, which is written by rows and read by columns.
export SYNTH_MEMORY_MAX_BITS = 32768

# SRAM macros of the scratchpad banks, the kernel transposer and the DMA read buffer
ifneq ($(filter qn_top qn_spad qn_dist qn_dma,$(UNIT)),)
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
endif
