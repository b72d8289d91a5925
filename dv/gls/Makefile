# Gate-level checks of synthesized netlists, called by make gls

SHELL := /bin/bash
ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD ?= $(ROOT)/build/gls
UNIT ?= qn_upd
NETLIST ?=
NETLIST_DIR ?=
NETLISTS ?=
RTL_PARTS ?=
ARRAY_DIM ?= 4
JOBS ?= 2
TEST ?= $(if $(filter qn_top,$(UNIT)),regs conv_layer,step_fc)
TEST_LIMIT ?= 1800
CELLS ?= inline
IVERILOG ?= iverilog
VVP ?= vvp
YOSYS ?= yosys
VERILATOR ?= verilator
PYTHON ?= python3

# Parts of the whole top
# qn_top stands for the netlist of its own logic, which instantiates the units. With UNIT=qn_top
# the files of each part are the <part>:<file> entries of NETLISTS, or NETLIST_DIR/<part>.v when
# NETLIST_DIR is given, and the parts in RTL_PARTS stay RTL. A part may come from several files
# (qn_top from the glue netlist and those of qn_rst_ctrl and qn_vseq). With another UNIT, NETLIST
# is that unit and every other part is RTL. Units without an array parameter synthesize the same
# logic at every N, so their N = 16 netlist fits the N = 4 top.
TOP_PARTS := qn_top qn_regs qn_cmd qn_dma qn_spad qn_dist qn_array qn_wb qn_vec qn_upd
WHOLE_TOP := $(filter qn_top,$(UNIT))
TOP_DIM := $(if $(WHOLE_TOP),$(ARRAY_DIM),4)
NETLIST_PARTS := $(if $(WHOLE_TOP),$(filter-out $(RTL_PARTS),$(TOP_PARTS)),$(UNIT))
netlist_of = $(if $(WHOLE_TOP),$(if $(NETLIST_DIR),$(NETLIST_DIR)/$(1).v,$(patsubst $(1):%,%,$(filter $(1):%,$(NETLISTS)))),$(NETLIST))

# Parameters that the RTL parent sets on each part, at the size of the top
MAC_W := $(shell n=$$(($(TOP_DIM) * $(TOP_DIM))); w=0; while [ $$n -gt 0 ]; do n=$$((n >> 1)); w=$$((w + 1)); done; echo $$w)
PARAMS_qn_top := ARRAY_DIM $(TOP_DIM)
PARAMS_qn_regs := MAC_W $(MAC_W)
PARAMS_qn_array := N $(TOP_DIM)
PARAMS_qn_dist := N $(TOP_DIM)
PARAMS_qn_wb := N $(TOP_DIM)

PLATFORM := $(FLOW_HOME)/platforms/asap7
PLATFORM_CELLS := $(wildcard $(PLATFORM)/verilog/stdcell/asap7sc7p5t_*.v)
XSTART_TB := $(ROOT)/dv/gls/$(UNIT)_xstart_tb.v

GLS_ROOT := $(BUILD)/root
PREPARED := $(foreach part,$(NETLIST_PARTS),$(GLS_ROOT)/gls/$(part).v)
CELL_FUNCTIONS := $(GLS_ROOT)/gls/cells.v
INLINED := $(foreach part,$(NETLIST_PARTS),$(BUILD)/inline/$(part).v)
XSTART_NETLISTS := $(if $(filter inline,$(CELLS)),$(INLINED),$(PREPARED))

# Macros come from the netlists themselves. The platform models of the register files do not
# have the pins of their liberty files, so every macro is simulated with its own model in dv/gls.
EXISTING := $(wildcard $(foreach part,$(NETLIST_PARTS),$(call netlist_of,$(part))))
MACROS := $(if $(EXISTING),$(shell sed -n 's/^ *\(fake[a-z0-9_]*\) .*/\1/p' $(EXISTING) | sort -u))
MACRO_MODELS := $(foreach macro,$(MACROS),$(ROOT)/dv/gls/$(macro).v) \
  $(if $(filter fakeregfile_%,$(MACROS)),$(ROOT)/dv/gls/fakeregfile.v)
MACRO_LIBS := $(foreach macro,$(MACROS),$(PLATFORM)/lib/NLDM/$(macro).lib)

# A netlist of the array must hold N * N PEs. Synthesis keeps each PE whole, and the buffered
# netlist of the timing step is flat, so we count the generate scopes of the PEs in either.
ARRAY_NETLIST := $(filter qn_array,$(NETLIST_PARTS))
ARRAY_FILE = $(wildcard $(if $(ARRAY_NETLIST),$(call netlist_of,qn_array)))
ARRAY_PES = $(if $(ARRAY_FILE),$(shell grep -o 'g_col\[[0-9]*\]\.g_row\[[0-9]*\]\.u_pe\b' $(ARRAY_FILE) | uniq | sort -u | wc -l))

# The RTL of qn_top.f stays, except files of a module that a netlist defines, and so do the
# checkers of dv/sva, except those bound to such a module.
TOP_RTL := $(shell grep -v '^+' $(ROOT)/rtl/qn_top.f)
INCDIRS := $(shell sed -n 's/^+incdir+//p' $(ROOT)/rtl/qn_top.f)

# Parts that the harness reads by name (dv/tb/qn_tb.vlt) are not hierarchical blocks, because
# Verilator keeps the signals of such a block out of the parent model. Every submodule that
# synthesis kept in a unit is a block as well, so the eight lanes of qn_vec are verilated once.
# HIER=parts makes blocks of the units only.
HIER ?= modules
HARNESS_MODULES := $(shell sed -n 's/.*-module "\([a-z0-9_]*\)".*/\1/p' $(ROOT)/dv/tb/qn_tb.vlt | sort -u)
HIER_PARTS := $(filter-out qn_top $(HARNESS_MODULES),$(NETLIST_PARTS))
HIER_MODULES = $(HIER_PARTS) $(if $(filter modules,$(HIER)),$(foreach part,$(HIER_PARTS), \
  $(shell sed -n 's/^module \($(part)__[A-Za-z0-9_]*\).*/\1/p' $(GLS_ROOT)/gls/$(part).v)))

# Peak memory and time of a step, to the screen and to resources.log
measure = /usr/bin/time -o $(BUILD)/time.tmp -f '%e %M' $(1); status=$$?; \
  read seconds kbytes < <(tail -n 1 $(BUILD)/time.tmp); \
  echo "gls $(UNIT): $(2) $$seconds s, $$((kbytes / 1024)) MB peak" | tee -a $(BUILD)/resources.log; \
  test $$status -eq 0

.PHONY: run inputs lists prepare xstart top

run: xstart top
	@echo "gls $(UNIT): passed with netlists of $(NETLIST_PARTS)$(if $(RTL_PARTS), and RTL of $(RTL_PARTS))"

inputs:
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	@test -z "$(filter-out $(TOP_PARTS),$(RTL_PARTS))" || { echo "gls: unknown parts $(filter-out $(TOP_PARTS),$(RTL_PARTS))"; exit 1; }
	@test -n "$(NETLIST_PARTS)" || { echo "gls: every part is RTL"; exit 1; }
	@$(foreach part,$(NETLIST_PARTS),test -n "$(call netlist_of,$(part))" || \
	  { echo "gls: no netlist of $(part) given"; exit 1; };)
	@for file in $(foreach part,$(NETLIST_PARTS),$(call netlist_of,$(part))); do \
	  test -f $$file || { echo "gls: missing netlist $$file"; exit 1; }; \
	done
	@test -n "$(PLATFORM_CELLS)" || { echo "gls: missing cell models in $(PLATFORM)/verilog/stdcell"; exit 1; }
	@for file in $(MACRO_MODELS) $(MACRO_LIBS); do test -f $$file || { echo "gls: missing $$file"; exit 1; }; done
	@test -z "$(ARRAY_NETLIST)" || test "$(ARRAY_PES)" = $$(($(TOP_DIM) * $(TOP_DIM))) || \
	  { echo "gls: the array netlist has $(ARRAY_PES) PEs, not $$(($(TOP_DIM) * $(TOP_DIM))) for ARRAY_DIM=$(TOP_DIM)"; exit 1; }
	@for tool in $(IVERILOG) $(VVP) $(YOSYS) $(VERILATOR) $(PYTHON) /usr/bin/time; do \
	  command -v $$tool >/dev/null || { echo "gls: missing tool $$tool"; exit 1; }; \
	done
	@mkdir -p $(GLS_ROOT)/gls
	@rm -f $(BUILD)/resources.log

# The files behind each part, rewritten only when they change. A part is prepared again when it
# is taken from other files (NETLIST_DIR instead of the flow), even if those are older.
$(GLS_ROOT)/gls/%.files: FORCE | inputs
	@echo $(call netlist_of,$*) >$@.new
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

FORCE:
.PRECIOUS: $(GLS_ROOT)/gls/%.files

# One file per part, with the submodules renamed and the parameters of its RTL parent
.SECONDEXPANSION:
$(GLS_ROOT)/gls/%.v: $$(call netlist_of,$$*) $(GLS_ROOT)/gls/%.files $(ROOT)/dv/gls/prepare_netlist.tcl | inputs
	@GLS_PART=$* GLS_NETLISTS="$(call netlist_of,$*)" GLS_OUT=$@.tmp GLS_MACRO_LIBS="$(MACRO_LIBS)" \
	  GLS_PARTS="$(if $(WHOLE_TOP),$(TOP_PARTS),$*)" GLS_PARAMS="$(PARAMS_$*)" YOSYS_MAX_THREADS=1 \
	  $(call measure,$(YOSYS) -q -l $(BUILD)/prepare_$*.log -c $(ROOT)/dv/gls/prepare_netlist.tcl,prepare $*) || \
	  { echo "gls: Yosys failed on $*, see $(BUILD)/prepare_$*.log"; exit 1; }
	@mv $@.tmp $@

# File lists relative to the tree. An RTL file stays unless a netlist defines its module, and a
# checker of dv/sva stays unless it is bound to such a module.
lists: $(PREPARED) $(CELL_FUNCTIONS)
	@ln -sfn $(ROOT)/rtl $(GLS_ROOT)/rtl
	@ln -sfn $(ROOT)/dv $(GLS_ROOT)/dv
	@defined=" $$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $(PREPARED) | tr '\n' ' ')"; \
	for file in $(TOP_RTL); do \
	  module=$$(sed -n 's/^module \([a-z0-9_]*\).*/\1/p' $(ROOT)/$$file); \
	  [[ $$defined == *" $$module "* ]] || echo $$file; \
	done >$(GLS_ROOT)/gls/rtl.f.new; \
	{ grep '^+' $(ROOT)/rtl/qn_top.f; cat $(GLS_ROOT)/gls/rtl.f.new; \
	  for file in $(PREPARED) $(CELL_FUNCTIONS); do echo $${file#$(GLS_ROOT)/}; done; \
	  for file in $(MACRO_MODELS); do echo $${file#$(ROOT)/}; done; \
	  echo gls/hier.vlt; } >$(GLS_ROOT)/gls/qn_top.f.new; \
	{ echo '`verilator_config'; \
	  for module in $(HIER_MODULES); do echo "hier_block -module \"$$module\""; done; } >$(GLS_ROOT)/gls/hier.vlt.new; \
	while read -r file; do \
	  [ -n "$$file" ] || continue; \
	  for module in $$(sed -n 's/^bind \([a-z0-9_]*\) .*/\1/p' $(ROOT)/$$file); do \
	    [[ $$defined != *" $$module "* ]] || continue 2; \
	  done; \
	  echo $$file; \
	done <$(ROOT)/dv/sva/qn_sva.f >$(GLS_ROOT)/gls/qn_sva.f.new
	@for list in rtl.f qn_top.f qn_sva.f hier.vlt; do \
	  cmp -s $(GLS_ROOT)/gls/$$list.new $(GLS_ROOT)/gls/$$list && rm $(GLS_ROOT)/gls/$$list.new || \
	    mv $(GLS_ROOT)/gls/$$list.new $(GLS_ROOT)/gls/$$list; \
	done

# Every part ready for the simulators, without running them
prepare: lists $(XSTART_NETLISTS)

$(CELL_FUNCTIONS): $(ROOT)/dv/gls/cell_functions.tcl | inputs
	@GLS_OUT=$@.tmp $(YOSYS) -q -l $(BUILD)/cells.log -c $< || { echo "gls: Yosys failed, see $(BUILD)/cells.log"; exit 1; }
	@mv $@.tmp $@

# Icarus needs a scope and a set of nets for every cell instance, about 10 KB a cell, which puts
# the N = 4 top past 8 GB. With CELLS=inline every cell becomes the gates and UDPs of its model in
# the module that holds it, which roughly halves that. The platform models still supply the UDPs.
$(BUILD)/inline/%.v: $(GLS_ROOT)/gls/%.v $(ROOT)/dv/gls/inline_cells.py
	@mkdir -p $(BUILD)/inline
	@$(call measure,$(PYTHON) $(ROOT)/dv/gls/inline_cells.py $< $@.tmp $(PLATFORM_CELLS) >$(BUILD)/inline_$*.log,inline $*) || \
	  { cat $(BUILD)/inline_$*.log; echo "gls: inline_cells.py failed on $*"; exit 1; }
	@mv $@.tmp $@

# Every flop of the cell models starts at X, and so does every register of an RTL part. The run
# without reset must fail, which shows that the X of the flops reaches the outputs.
xstart: lists $(XSTART_NETLISTS)
	@test -f $(XSTART_TB) || { echo "gls: no X-start testbench for $(UNIT)"; exit 1; }
	@cd $(GLS_ROOT) && $(call measure,$(IVERILOG) -g2005 -o $(BUILD)/xstart.vvp $(addprefix -I,$(INCDIRS)) \
	  -s $(UNIT)_xstart_tb $(if $(WHOLE_TOP),-P$(UNIT)_xstart_tb.ARRAY_DIM=$(TOP_DIM) -c gls/rtl.f) \
	  $(XSTART_TB) $(XSTART_NETLISTS) $(PLATFORM_CELLS) $(MACRO_MODELS) >$(BUILD)/xstart_compile.log 2>&1,Icarus compile) || \
	  { grep -v 'sorry: ifnone' $(BUILD)/xstart_compile.log | tail -n 20; echo "gls: Icarus failed"; exit 1; }
	@! grep -E 'warning: Port .* expects' $(BUILD)/xstart_compile.log || \
	  { echo "gls: a netlist port differs in width from the port it replaces"; exit 1; }
	@$(call measure,$(VVP) -n $(BUILD)/xstart.vvp >$(BUILD)/xstart.log 2>&1,X start); \
	  grep -qx 'PASS $(UNIT) x start' $(BUILD)/xstart.log || \
	  { tail -n 20 $(BUILD)/xstart.log; echo "gls: X start of $(UNIT) failed"; exit 1; }
	@$(call measure,$(VVP) -n $(BUILD)/xstart.vvp +skip_reset >$(BUILD)/xstart_no_reset.log 2>&1,X start without reset); \
	  grep -q '^FAIL $(UNIT) x start: [1-9][0-9]* unknown' $(BUILD)/xstart_no_reset.log || \
	  { tail -n 5 $(BUILD)/xstart_no_reset.log; echo "gls: the X check passed without reset"; exit 1; }
	@echo "gls $(UNIT): X start passed ($(CELLS) cell models, macros: $(or $(MACROS),none))"

# Top-level tests of dv/tb on the tree, with every unit netlist verilated as hierarchical blocks
# so that no step holds the whole top flat
top: lists
	@$(call measure,$(MAKE) -s -C $(ROOT)/dv/tb build BUILD=$(BUILD)/tb ARRAY_DIM=$(TOP_DIM) JOBS=$(JOBS) \
	  RTL_ROOT=$(GLS_ROOT) FILELIST=gls/qn_top.f SVA_LIST=gls/qn_sva.f \
	  EXTRA_VFLAGS="$(if $(HIER_PARTS),--hierarchical) $(if $(filter qn_top,$(NETLIST_PARTS)),-CFLAGS -DQN_NETLIST_TOP)" \
	  >$(BUILD)/top_build.log 2>&1,top build) || \
	  { tail -n 30 $(BUILD)/top_build.log; echo "gls: top build failed"; exit 1; }
	@! grep -E '%Warning-WIDTH.*(Pin|port connection)' $(BUILD)/top_build.log || \
	  { echo "gls: a netlist port differs in width from the port it replaces"; exit 1; }
	@$(MAKE) -s -C $(ROOT)/dv/tb tests BUILD=$(BUILD)/tb ARRAY_DIM=$(TOP_DIM) JOBS=$(JOBS) \
	  RTL_ROOT=$(GLS_ROOT) FILELIST=gls/qn_top.f SVA_LIST=gls/qn_sva.f TEST_LIMIT=$(TEST_LIMIT) \
	  DEFAULT_TESTS="$(TEST)"
	@echo "gls $(UNIT): top-level $(TEST) passed with the netlists"
