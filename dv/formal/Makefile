# SymbiYosys proofs at small sizes: make -C dv/formal all|ci BUILD=<dir>

SHELL  := /bin/bash
SBY    ?= sby
BUILD  ?= $(abspath ../../build/formal)
export TMPDIR := /tmp

UPD_TASKS    := prove gate progress reach_skip
UPD_LONG     := full reach_write
UPD_BOUND_TASKS := one two reach enter_one enter_two norm_one norm_two norm_reach \
                   pass_two_one pass_two_first pass_two_last pass_two_short
CMD_SB_TASKS := prove reach
DMA_RD_TASKS := prove release full reach
UPD_RTL      := $(wildcard ../../rtl/upd/*.v ../../rtl/upd/*.vh) ../../rtl/common/qn_fifo.v \
                ../../rtl/common/qn_fifo_ptr.v
CMD_SB_RTL   := ../../rtl/cmd/qn_cmd_sb.v ../../rtl/cmd/qn_cmd_dispatch.v
DMA_RD_RTL   := ../../rtl/dma/qn_dma_rd.v ../../rtl/dma/qn_dma_retire.v ../../rtl/dma/qn_dma_agen.v \
                ../../rtl/common/qn_fifo.v ../../rtl/common/qn_fifo_ptr.v ../../rtl/common/qn_ram_sp.v \
                ../../rtl/common/qn_fifo_rf.v ../../rtl/common/qn_ram_rf.v

# every decided task, run in parallel with a wall-clock limit each
CI_TASKS := $(addprefix qn_upd_,$(UPD_TASKS)) $(addprefix qn_upd_bound_,$(UPD_BOUND_TASKS)) \
            $(addprefix qn_cmd_sb_,$(CMD_SB_TASKS)) $(addprefix qn_dma_rd_,$(DMA_RD_TASKS))
CI_PASS  := $(addprefix $(BUILD)/,$(addsuffix .pass,$(CI_TASKS)))
CI_JOBS  ?= 8
CI_LIMIT ?= 360

# A task that runs past TASK_LIMIT seconds is killed and counts as failed.
TASK_LIMIT ?=
LIMIT_CMD   = $(if $(TASK_LIMIT),timeout -k 10 $(TASK_LIMIT))
TIME_CMD    = /usr/bin/time -f '%e s wall, %U s user, %S s system'

.PHONY: all ci long upd upd_bound cmd_sb dma_rd clean

all: upd upd_bound cmd_sb dma_rd

# Every task is run afresh, and make -k lets the others finish after a failure so the summary is
# complete.
ci:
	@mkdir -p $(BUILD)
	@rm -f $(CI_PASS)
	@TIMEFORMAT='formal ci: wall %0R s, cpu %0U s user + %0S s system'; \
	time { $(MAKE) --no-print-directory -k -j$(CI_JOBS) TASK_LIMIT=$(CI_LIMIT) $(CI_PASS); \
	  status=$$?; \
	  passed=0; failed=0; \
	  for task in $(CI_TASKS); do \
	    if [ -f $(BUILD)/$$task.pass ]; then passed=$$((passed + 1)); result=pass; \
	    else failed=$$((failed + 1)); result=FAIL; fi; \
	    printf '%-30s %-5s %s\n' $$task $$result "$$(tail -n 1 $(BUILD)/$$task.time 2>/dev/null)"; \
	  done; \
	  echo "formal: $$passed passed, $$failed failed"; \
	  [ $$status -eq 0 ] && [ $$failed -eq 0 ]; }

# deep bounded runs of the update unit, each takes several minutes
long: $(addprefix $(BUILD)/qn_upd_,$(addsuffix .pass,$(UPD_LONG))) $(BUILD)/qn_upd_bound_full.pass

upd: $(addprefix $(BUILD)/qn_upd_,$(addsuffix .pass,$(UPD_TASKS)))
upd_bound: $(addprefix $(BUILD)/qn_upd_bound_,$(addsuffix .pass,$(UPD_BOUND_TASKS)))
cmd_sb: $(addprefix $(BUILD)/qn_cmd_sb_,$(addsuffix .pass,$(CMD_SB_TASKS)))
dma_rd: $(addprefix $(BUILD)/qn_dma_rd_,$(addsuffix .pass,$(DMA_RD_TASKS)))

# sby exits non-zero on a failed, undecided or timed-out task, so make stops there
$(BUILD)/qn_upd_%.pass: qn_upd.sby qn_upd_formal.sv $(wildcard stub/*.v) $(UPD_RTL)
	@mkdir -p $(BUILD)
	$(TIME_CMD) -o $(BUILD)/qn_upd_$*.time $(LIMIT_CMD) $(SBY) -f $< $* -d $(BUILD)/qn_upd_$* \
	  > $(BUILD)/qn_upd_$*.log 2>&1 || \
	  { tail -n 20 $(BUILD)/qn_upd_$*.log; exit 1; }
	@grep "summary: Elapsed clock" $(BUILD)/qn_upd_$*.log | tail -n 1
	@touch $@

# make takes this rule before qn_upd_% for the bound tasks, because its stem is shorter
$(BUILD)/qn_upd_bound_%.pass: qn_upd_bound.sby qn_upd_bound_formal.sv $(wildcard stub/*.v) $(UPD_RTL)
	@mkdir -p $(BUILD)
	$(TIME_CMD) -o $(BUILD)/qn_upd_bound_$*.time $(LIMIT_CMD) $(SBY) -f $< $* -d $(BUILD)/qn_upd_bound_$* \
	  > $(BUILD)/qn_upd_bound_$*.log 2>&1 || \
	  { tail -n 20 $(BUILD)/qn_upd_bound_$*.log; exit 1; }
	@grep "summary: Elapsed clock" $(BUILD)/qn_upd_bound_$*.log | tail -n 1
	@touch $@

$(BUILD)/qn_cmd_sb_%.pass: qn_cmd_sb.sby qn_cmd_sb_formal.sv $(CMD_SB_RTL)
	@mkdir -p $(BUILD)
	$(TIME_CMD) -o $(BUILD)/qn_cmd_sb_$*.time $(LIMIT_CMD) $(SBY) -f $< $* -d $(BUILD)/qn_cmd_sb_$* \
	  > $(BUILD)/qn_cmd_sb_$*.log 2>&1 || \
	  { tail -n 20 $(BUILD)/qn_cmd_sb_$*.log; exit 1; }
	@grep "summary: Elapsed clock" $(BUILD)/qn_cmd_sb_$*.log | tail -n 1
	@touch $@

$(BUILD)/qn_dma_rd_%.pass: qn_dma_rd.sby qn_dma_rd_formal.sv $(wildcard stub/*.v) $(DMA_RD_RTL)
	@mkdir -p $(BUILD)
	$(TIME_CMD) -o $(BUILD)/qn_dma_rd_$*.time $(LIMIT_CMD) $(SBY) -f $< $* -d $(BUILD)/qn_dma_rd_$* \
	  > $(BUILD)/qn_dma_rd_$*.log 2>&1 || \
	  { tail -n 20 $(BUILD)/qn_dma_rd_$*.log; exit 1; }
	@grep "summary: Elapsed clock" $(BUILD)/qn_dma_rd_$*.log | tail -n 1
	@touch $@

clean:
	rm -rf $(BUILD)/qn_upd_* $(BUILD)/qn_cmd_sb_* $(BUILD)/qn_dma_rd_*
