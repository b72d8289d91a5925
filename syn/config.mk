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

# Storage above 4,096 bits sits in macros, and what stays in flops is written as registers, so the
# flow's limit only has to catch a RAM that was meant for a macro and fell back to flops.
export SYNTH_MEMORY_MAX_BITS = 4096

# Macros of each unit: the scratchpad banks and the kernel transposer (fakeram7_256x256, two
# fakeram7_256x32 for the 64-bit transposer at N = 4), the landing FIFO of the DMA and the output
# FIFO of the vector unit (fakeregfile_64x64), and the writeback tile store (fakeregfile_64x64 at
# both sizes).
QN_KTRANS_MACRO   = $(if $(filter 4,$(ARRAY_DIM)),fakeram7_256x32,fakeram7_256x256)
QN_MACROS_qn_spad = fakeram7_256x256
QN_MACROS_qn_dist = $(QN_KTRANS_MACRO)
QN_MACROS_qn_dma  = fakeregfile_64x64
QN_MACROS_qn_vec  = fakeregfile_64x64
QN_MACROS_qn_wb   = fakeregfile_64x64
QN_MACROS_qn_top  = $(sort fakeram7_256x256 $(QN_KTRANS_MACRO) fakeregfile_64x64)
QN_MACROS         = $(QN_MACROS_$(UNIT))

ifneq ($(QN_MACROS),)
export ADDITIONAL_LEFS     = $(foreach macro,$(QN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(QN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
endif
