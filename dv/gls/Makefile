# Gate-level checks of one synthesized unit or of the whole top, called by make gls

SHELL := /bin/bash
ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD ?= $(ROOT)/build/gls
UNIT ?= qn_upd
NETLIST ?=
ARRAY_DIM ?= 4
JOBS ?= 2
TEST ?= $(if $(filter qn_top,$(UNIT)),regs step_fc,step_fc)
IVERILOG ?= iverilog
VVP ?= vvp
YOSYS ?= yosys
VERILATOR ?= verilator

# A unit netlist is substituted into the N = 4 top. Units without an array parameter synthesize
# the same logic at every N, so the N = 16 netlist of such a unit fits. A netlist of the whole top
# is built at its own ARRAY_DIM.
WHOLE_TOP := $(filter qn_top,$(UNIT))
TOP_DIM := $(if $(WHOLE_TOP),$(ARRAY_DIM),4)

PLATFORM := $(FLOW_HOME)/platforms/asap7
CELL_MODELS := $(wildcard $(PLATFORM)/verilog/stdcell/asap7sc7p5t_*.v)
XSTART_TB := $(ROOT)/dv/gls/$(UNIT)_xstart_tb.v

# Macros come from the netlist itself. The platform models of the register files do not have the
# pins of their liberty files, so every macro is simulated with its own model in dv/gls.
MACROS := $(if $(wildcard $(NETLIST)),$(shell sed -n 's/^ *\(fake[a-z0-9_]*\) .*/\1/p' $(NETLIST) | sort -u))
MACRO_MODELS := $(foreach macro,$(MACROS),$(ROOT)/dv/gls/$(macro).v)
MACRO_LIBS := $(foreach macro,$(MACROS),$(PLATFORM)/lib/NLDM/$(macro).lib)

# Synthesis keeps every PE whole, so a top netlist must hold N * N instances of qn_pe.
NETLIST_PES := $(if $(and $(WHOLE_TOP),$(wildcard $(NETLIST))),$(shell grep -c '^ *qn_pe ' $(NETLIST)))

# RTL that the netlist replaces in the top, and the checkers bound into it. Every checker binds
# below qn_top, so none is left for a netlist of the whole top.
UNIT_DIR := rtl/$(patsubst qn_%,%,$(UNIT))
UNIT_LIST := $(if $(WHOLE_TOP),rtl/qn_top.f,$(UNIT_DIR).f)
UNIT_RTL = $(shell grep $(if $(WHOLE_TOP),-v '^+','^$(UNIT_DIR)/') $(ROOT)/$(UNIT_LIST))
UNIT_MODULES = $(shell sed -n 's/^module \([a-z0-9_]*\).*/\1/p' $(addprefix $(ROOT)/,$(UNIT_RTL)))
empty :=
space := $(empty) $(empty)
BOUND_SVA = $(shell grep -lE '^bind ($(subst $(space),|,$(strip $(UNIT_MODULES)))) ' $(ROOT)/dv/sva/*.sv)

# Modules whose signals the harness reads by name (dv/tb/qn_tb.vlt) stay whole in the netlist.
HARNESS_MODULES := $(shell sed -n 's/.*-module "\([a-z0-9_]*\)".*/\1/p' $(ROOT)/dv/tb/qn_tb.vlt | sort -u)

GLS_ROOT := $(BUILD)/root
SIM_NETLIST := $(GLS_ROOT)/gls/$(UNIT).v

.PHONY: run inputs xstart top

run: xstart top
	@echo "gls $(UNIT): passed"

inputs:
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	@test -n "$(NETLIST)" || { echo "gls: no NETLIST given"; exit 1; }
	@test -f "$(NETLIST)" || { echo "gls: missing netlist $(NETLIST)"; exit 1; }
	@test -n "$(CELL_MODELS)" || { echo "gls: missing cell models in $(PLATFORM)/verilog/stdcell"; exit 1; }
	@for file in $(MACRO_MODELS) $(MACRO_LIBS); do test -f $$file || { echo "gls: missing $$file"; exit 1; }; done
	@test -z "$(WHOLE_TOP)" || test "$(NETLIST_PES)" = $$(($(TOP_DIM) * $(TOP_DIM))) || \
	  { echo "gls: the netlist has $(NETLIST_PES) PEs, not $$(($(TOP_DIM) * $(TOP_DIM))) for ARRAY_DIM=$(TOP_DIM)"; exit 1; }
	@for tool in $(IVERILOG) $(VVP) $(YOSYS) $(VERILATOR); do \
	  command -v $$tool >/dev/null || { echo "gls: missing tool $$tool"; exit 1; }; \
	done

# Every flop of the UDP models starts at X. The run without reset must fail, which shows that the
# X of the flops reaches the outputs and the check can fail.
xstart: inputs
	@test -f $(XSTART_TB) || { echo "gls: no X-start testbench for $(UNIT)"; exit 1; }
	@mkdir -p $(BUILD)
	@$(IVERILOG) -g2005 -o $(BUILD)/xstart.vvp -I$(ROOT)/rtl/include -s $(UNIT)_xstart_tb \
	  $(XSTART_TB) $(NETLIST) $(CELL_MODELS) $(MACRO_MODELS) >$(BUILD)/xstart_compile.log 2>&1 || \
	  { grep -v 'sorry: ifnone' $(BUILD)/xstart_compile.log; echo "gls: Icarus failed"; exit 1; }
	@$(VVP) -n $(BUILD)/xstart.vvp >$(BUILD)/xstart.log 2>&1; \
	  grep -qx 'PASS $(UNIT) x start' $(BUILD)/xstart.log || \
	  { tail -n 20 $(BUILD)/xstart.log; echo "gls: X start of $(UNIT) failed"; exit 1; }
	@$(VVP) -n $(BUILD)/xstart.vvp +skip_reset >$(BUILD)/xstart_no_reset.log 2>&1; \
	  grep -q '^FAIL $(UNIT) x start: [1-9][0-9]* unknown' $(BUILD)/xstart_no_reset.log || \
	  { tail -n 5 $(BUILD)/xstart_no_reset.log; echo "gls: the X check passed without reset"; exit 1; }
	@echo "gls $(UNIT): X start passed ($(words $(CELL_MODELS)) cell model files, macros: $(or $(MACROS),none))"

# Tree for the top-level harness: the repository with the netlist in place of the unit RTL
$(SIM_NETLIST): $(NETLIST) $(ROOT)/dv/gls/netlist_to_verilator.tcl | inputs
	@mkdir -p $(GLS_ROOT)/gls
	@GLS_TOP=$(UNIT) GLS_NETLIST=$(NETLIST) GLS_OUT=$@.tmp GLS_MACRO_LIBS="$(MACRO_LIBS)" \
	  GLS_KEEP="$(if $(WHOLE_TOP),$(HARNESS_MODULES))" GLS_PARAMS="$(if $(WHOLE_TOP),ARRAY_DIM $(TOP_DIM))" \
	  YOSYS_MAX_THREADS=1 $(YOSYS) -q -l $(BUILD)/netlist.log -c $(ROOT)/dv/gls/netlist_to_verilator.tcl || \
	  { echo "gls: Yosys failed, see $(BUILD)/netlist.log"; exit 1; }
	@mv $@.tmp $@

top: $(SIM_NETLIST)
	@test -n "$(UNIT_RTL)" || { echo "gls: no RTL of $(UNIT) in $(UNIT_LIST)"; exit 1; }
	@ln -sfn $(ROOT)/rtl $(GLS_ROOT)/rtl
	@ln -sfn $(ROOT)/dv $(GLS_ROOT)/dv
	@{ grep -vxF $(addprefix -e ,$(UNIT_RTL)) $(ROOT)/rtl/qn_top.f; echo gls/$(UNIT).v; \
	  for model in $(patsubst $(ROOT)/%,%,$(MACRO_MODELS)); do echo $$model; done; } \
	  >$(GLS_ROOT)/gls/qn_top.f.new
	@$(if $(WHOLE_TOP),: >$(GLS_ROOT)/gls/qn_sva.f.new, \
	  grep -vxF $(addprefix -e ,$(patsubst $(ROOT)/%,%,$(BOUND_SVA))) -e '' $(ROOT)/dv/sva/qn_sva.f \
	  >$(GLS_ROOT)/gls/qn_sva.f.new)
	@for list in qn_top.f qn_sva.f; do \
	  cmp -s $(GLS_ROOT)/gls/$$list.new $(GLS_ROOT)/gls/$$list && rm $(GLS_ROOT)/gls/$$list.new || \
	    mv $(GLS_ROOT)/gls/$$list.new $(GLS_ROOT)/gls/$$list; \
	done
	@$(MAKE) -s -C $(ROOT)/dv/tb build BUILD=$(BUILD)/tb ARRAY_DIM=$(TOP_DIM) JOBS=$(JOBS) \
	  RTL_ROOT=$(GLS_ROOT) FILELIST=gls/qn_top.f SVA_LIST=gls/qn_sva.f >$(BUILD)/top_build.log 2>&1 || \
	  { tail -n 30 $(BUILD)/top_build.log; echo "gls: top build failed"; exit 1; }
	@$(MAKE) -s -C $(ROOT)/dv/tb tests BUILD=$(BUILD)/tb ARRAY_DIM=$(TOP_DIM) JOBS=$(JOBS) \
	  RTL_ROOT=$(GLS_ROOT) FILELIST=gls/qn_top.f SVA_LIST=gls/qn_sva.f DEFAULT_TESTS="$(TEST)"
	@echo "gls $(UNIT): top-level $(TEST) passed with the netlist"
