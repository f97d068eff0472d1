SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

BUILD ?= build
BUILDS := large small
CORES := $(shell nproc 2> /dev/null || echo 1)
TOP := nks_top

include tools/tools.mk

VERILATOR ?= verilator
SLANG ?= slang
VERILATOR_LINT = $(VERILATOR) --lint-only -Wall --top-module $(TOP) --Mdir $(BUILD)/lint/obj rtl/lint.vlt
SLANG_LINT = $(SLANG) --top $(TOP) -Werror

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS = $(foreach group,AO INVBUF OA SEQ SIMPLE,$(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
MACRO_LIBS = $(ASAP7_LIB_DIR)/fakeregfile_64x64.lib

DV_MAKEFILE := dv/dv.mk
MERGE_MAKEFILE := dv/merge/merge.mk

# the merge testbench adds its own targets
-include $(MERGE_MAKEFILE)
-include dv/coverage/coverage.mk
-include dv/perf/perf.mk
-include formal/formal.mk
-include dv/mutants/mutants.mk
-include syn/flow.mk

LINT_TARGETS := $(addprefix lint-,$(BUILDS))
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))

need = for program in $(1); do \
	  command -v $$program > /dev/null || { echo "error: $$program is not on PATH" >&2; exit 1; }; \
	done

.PHONY: ci full ci-files lint elab test test-files clean $(LINT_TARGETS) $(ELAB_TARGETS)

# CI runs a fixed part of the mutant table and the merge order proof to a
# shorter depth, and full runs every row and every proof to its own depth
ci: lint elab test coverage formal formal-sim mutants
full: lint elab test coverage formal-full formal-sim mutants-full

# every fragment must be present, or the targets it adds cannot run
CI_FRAGMENTS := dv/coverage/coverage.mk formal/formal.mk dv/mutants/mutants.mk dv/perf/perf.mk
ci full: ci-files
ci-files:
	@for file in $(CI_FRAGMENTS); do \
	  [ -f $$file ] || { echo "error: $$file is missing, so its checks cannot run" >&2; exit 1; }; \
	done

# lint
lint: $(LINT_TARGETS)

$(LINT_TARGETS): lint-%: rtl/nks_%.f rtl/lint.vlt
	@$(call need,$(VERILATOR) $(SLANG))
	@mkdir -p $(BUILD)/lint
	$(VERILATOR_LINT) -f $< 2>&1 | tee $(BUILD)/lint/verilator-$*.log
	$(SLANG_LINT) -f $< 2>&1 | tee $(BUILD)/lint/slang-$*.log

# elaboration check
elab: $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%: rtl/nks_%.f
	@$(call need,$(firstword $(ELAB_LINT)))
	@mkdir -p $(BUILD)/elab
	$(call elab_check,$(TOP),$<) 2>&1 | tee $(BUILD)/elab/$*.log
	@if grep -Eq '$(ELAB_FAIL_PATTERN)' $(BUILD)/elab/$*.log; then \
	  echo "error: elaboration of the $* build reports a latch, loop or driver fault" >&2; \
	  exit 1; \
	fi

# tests
test: test-files
	$(MAKE) -f $(DV_MAKEFILE) test BUILD=$(BUILD)
	$(MAKE) -j $(CORES) merge-test BUILD=$(BUILD)

test-files:
	@for file in $(DV_MAKEFILE) $(MERGE_MAKEFILE); do \
	  [ -f $$file ] || { echo "error: $$file is missing, so the tests cannot run" >&2; exit 1; }; \
	done

clean:
	$(if $(filter-out / .,$(BUILD)),rm -rf -- $(BUILD))
