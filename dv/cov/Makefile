# Line, branch and cover-point coverage of the N = 4 top-level tests

SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD ?= $(ROOT)/build/cov
JOBS ?= 2
MINIMUM ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

# TESTS is the N = 4 top-level list of the caller. The error, reset and cover tests are added.
TESTS ?=
COV_TESTS := cov_queue_full cov_record_error malformed axi_errors soft_reset hard_reset regs
ALL_TESTS := $(TESTS) $(COV_TESTS)
# conv_random/2 leaves conv_random.1of2.dat and conv_random.2of2.dat
count_stems = $(foreach test,$(1),$(if $(findstring /,$(test)),$(foreach k,$(shell seq 1 $(lastword $(subst /, ,$(test)))),$(firstword $(subst /, ,$(test))).$(k)of$(lastword $(subst /, ,$(test)))),$(test)))
ALL_STEMS := $(call count_stems,$(ALL_TESTS))

DAT_DIR := $(BUILD)/tb/cov_n4
MERGED := $(BUILD)/merged.dat

.PHONY: coverage report clean

coverage:
	@test -n "$(strip $(TESTS))" || { echo "coverage: TESTS is empty"; exit 1; }
	@for tool in $(VERILATOR_COVERAGE) python3; do \
	  command -v $$tool >/dev/null || { echo "coverage: missing tool $$tool"; exit 1; }; \
	done
	@rm -rf $(DAT_DIR)
	@$(MAKE) -s -C $(ROOT)/dv/tb tests COVERAGE=1 ARRAY_DIM=4 BUILD=$(BUILD)/tb JOBS=$(JOBS) \
	  COV_DIR=$(DAT_DIR) DEFAULT_TESTS="$(ALL_TESTS)"
	@$(MAKE) -s report

# A test that passed but left no counts is a failure as well.
report:
	@for test in $(ALL_STEMS); do \
	  test -s $(DAT_DIR)/$$test.dat || { echo "coverage: no counts from $$test"; exit 1; }; \
	done
	@$(VERILATOR_COVERAGE) --write $(MERGED) $(addprefix $(DAT_DIR)/,$(addsuffix .dat,$(ALL_STEMS)))
	@python3 $(ROOT)/dv/cov/cov_report.py $(MERGED) --root $(ROOT) \
	  --exclusions $(ROOT)/dv/cov/exclusions.txt --doc $(ROOT)/doc/verification.rst \
	  --details $(BUILD)/uncovered.txt --minimum $(MINIMUM) \
	  --known-misses $(ROOT)/dv/cov/known_misses.txt

clean:
	rm -rf $(BUILD)
