# Gate-level checks of one synthesized unit, called by make gls

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD ?= $(ROOT)/build/gls
UNIT ?= qn_upd
NETLIST ?=
JOBS ?= 2
TEST ?= step_fc
IVERILOG ?= iverilog
VVP ?= vvp
YOSYS ?= yosys
VERILATOR ?= verilator

# The substituted top is built at N = 4. Units without an array parameter synthesize the same
# logic at every N, so the N = 16 netlist of such a unit fits.
TOP_DIM := 4

PLATFORM := $(FLOW_HOME)/platforms/asap7
CELL_MODELS := $(wildcard $(PLATFORM)/verilog/stdcell/asap7sc7p5t_*.v)
MACRO_MODELS := $(if $(filter qn_spad qn_dist qn_dma,$(UNIT)),$(PLATFORM)/verilog/fakeram7_256x256.v)
XSTART_TB := $(ROOT)/dv/gls/$(UNIT)_xstart_tb.v

# RTL of the unit that the netlist replaces in the top, and the checkers bound into it
UNIT_DIR := rtl/$(patsubst qn_%,%,$(UNIT))
UNIT_RTL = $(shell grep '^$(UNIT_DIR)/' $(ROOT)/$(UNIT_DIR).f)
UNIT_MODULES = $(shell sed -n 's/^module \([a-z0-9_]*\).*/\1/p' $(addprefix $(ROOT)/,$(UNIT_RTL)))
empty :=
space := $(empty) $(empty)
BOUND_SVA = $(shell grep -lE '^bind ($(subst $(space),|,$(strip $(UNIT_MODULES)))) ' $(ROOT)/dv/sva/*.sv)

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
	@for model in $(MACRO_MODELS); do test -f $$model || { echo "gls: missing $$model"; exit 1; }; done
	@test -f $(XSTART_TB) || { echo "gls: no X-start testbench for $(UNIT)"; exit 1; }
	@for tool in $(IVERILOG) $(VVP) $(YOSYS) $(VERILATOR); do \
	  command -v $$tool >/dev/null || { echo "gls: missing tool $$tool"; exit 1; }; \
	done

# Every flop of the UDP models starts at X. The run without reset must fail, which shows that the
# X of the flops reaches the outputs and the check can fail.
xstart: inputs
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
	@echo "gls $(UNIT): X start passed ($(words $(CELL_MODELS)) cell model files)"

# Tree for the top-level harness: the repository with the netlist in place of the unit RTL
$(SIM_NETLIST): $(NETLIST) $(ROOT)/dv/gls/netlist_to_verilator.tcl | inputs
	@mkdir -p $(GLS_ROOT)/gls
	@GLS_TOP=$(UNIT) GLS_NETLIST=$(NETLIST) GLS_OUT=$@.tmp YOSYS_MAX_THREADS=1 \
	  $(YOSYS) -q -l $(BUILD)/netlist.log -c $(ROOT)/dv/gls/netlist_to_verilator.tcl || \
	  { echo "gls: Yosys failed, see $(BUILD)/netlist.log"; exit 1; }
	@mv $@.tmp $@

top: $(SIM_NETLIST)
	@test -n "$(UNIT_RTL)" || { echo "gls: no RTL of $(UNIT) in $(UNIT_DIR).f"; exit 1; }
	@ln -sfn $(ROOT)/rtl $(GLS_ROOT)/rtl
	@ln -sfn $(ROOT)/dv $(GLS_ROOT)/dv
	@grep -vxF $(addprefix -e ,$(UNIT_RTL)) $(ROOT)/rtl/qn_top.f >$(GLS_ROOT)/gls/qn_top.f.new
	@echo gls/$(UNIT).v >>$(GLS_ROOT)/gls/qn_top.f.new
	@grep -vxF $(addprefix -e ,$(patsubst $(ROOT)/%,%,$(BOUND_SVA))) -e '' $(ROOT)/dv/sva/qn_sva.f \
	  >$(GLS_ROOT)/gls/qn_sva.f.new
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
