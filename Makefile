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

# the preprocessing engine
QRD_TOP := nks_qrd_top
QRD_BUILDS := large small
QRD_MAKEFILES := dv/qrd/qrd.mk dv/qrd/model/model.mk dv/qrd/step/step.mk dv/chain/chain.mk

# the channel and noise estimator
DMRS_TOP := nks_dmrs_top
DMRS_BUILDS := large small
DMRS_MAKEFILES := dv/dmrs/dmrs.mk dv/dmrs/model/model.mk dv/dmrs/seq/seq.mk dv/dmrs/chain/chain.mk

# the merge testbench adds its own targets
-include $(MERGE_MAKEFILE)
-include dv/coverage/coverage.mk
-include dv/perf/perf.mk
-include dv/qrd/perf/perf.mk
-include dv/dmrs/perf/perf.mk
-include formal/formal.mk
-include dv/mutants/mutants.mk
-include syn/flow.mk
-include dv/dmrs/gls/gls.mk
-include formal/protocol/model.mk

LINT_TARGETS := $(addprefix lint-,$(BUILDS))
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))
QRD_LINT_TARGETS := $(addprefix lint-qrd-,$(QRD_BUILDS))
QRD_ELAB_TARGETS := $(addprefix elab-qrd-,$(QRD_BUILDS))
DMRS_LINT_TARGETS := $(addprefix lint-dmrs-,$(DMRS_BUILDS))
DMRS_ELAB_TARGETS := $(addprefix elab-dmrs-,$(DMRS_BUILDS))

need = for program in $(1); do \
	  command -v $$program > /dev/null || { echo "error: $$program is not on PATH" >&2; exit 1; }; \
	done

.PHONY: ci full ci-files lint elab test test-files qrd-test detector-test chain-models clean $(LINT_TARGETS) $(ELAB_TARGETS)
.PHONY: $(QRD_LINT_TARGETS) $(QRD_ELAB_TARGETS) $(DMRS_LINT_TARGETS) $(DMRS_ELAB_TARGETS) dmrs-test dmrs-chain-full

# CI runs a fixed part of the mutant table and the merge order proof to a
# shorter depth, and full runs every row and every proof to its own depth
ci: lint elab test coverage formal formal-sim mutants
full: lint elab test dmrs-chain-full coverage formal-full formal-sim mutants-full

# every fragment must be present, or the targets it adds cannot run
CI_FRAGMENTS := dv/coverage/coverage.mk formal/formal.mk dv/mutants/mutants.mk dv/perf/perf.mk
ci full: ci-files
ci-files:
	@for file in $(CI_FRAGMENTS); do \
	  [ -f $$file ] || { echo "error: $$file is missing, so its checks cannot run" >&2; exit 1; }; \
	done

# lint
lint: $(LINT_TARGETS) $(QRD_LINT_TARGETS) $(DMRS_LINT_TARGETS)

$(LINT_TARGETS): lint-%: rtl/nks_%.f rtl/lint.vlt
	@$(call need,$(VERILATOR) $(SLANG))
	@mkdir -p $(BUILD)/lint
	$(VERILATOR_LINT) -f $< 2>&1 | tee $(BUILD)/lint/verilator-$*.log
	$(SLANG_LINT) -f $< 2>&1 | tee $(BUILD)/lint/slang-$*.log

$(QRD_LINT_TARGETS): lint-qrd-%: rtl/nks_qrd_%.f rtl/lint.vlt
	@$(call need,$(VERILATOR) $(SLANG))
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module $(QRD_TOP) --Mdir $(BUILD)/lint/obj-qrd rtl/lint.vlt -f $< 2>&1 \
	  | tee $(BUILD)/lint/verilator-qrd-$*.log
	$(SLANG) --top $(QRD_TOP) -Werror -f $< 2>&1 | tee $(BUILD)/lint/slang-qrd-$*.log

$(DMRS_LINT_TARGETS): lint-dmrs-%: rtl/nks_dmrs_%.f rtl/lint.vlt
	@$(call need,$(VERILATOR) $(SLANG))
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module $(DMRS_TOP) --Mdir $(BUILD)/lint/obj-dmrs rtl/lint.vlt -f $< 2>&1 \
	  | tee $(BUILD)/lint/verilator-dmrs-$*.log
	$(SLANG) --top $(DMRS_TOP) -Werror -f $< 2>&1 | tee $(BUILD)/lint/slang-dmrs-$*.log

# elaboration check
elab: $(ELAB_TARGETS) $(QRD_ELAB_TARGETS) $(DMRS_ELAB_TARGETS)

$(ELAB_TARGETS): elab-%: rtl/nks_%.f
	@$(call need,$(firstword $(ELAB_LINT)))
	@mkdir -p $(BUILD)/elab
	$(call elab_check,$(TOP),$<) 2>&1 | tee $(BUILD)/elab/$*.log
	@if grep -Eq '$(ELAB_FAIL_PATTERN)' $(BUILD)/elab/$*.log; then \
	  echo "error: elaboration of the $* build reports a latch, loop or driver fault" >&2; \
	  exit 1; \
	fi

$(QRD_ELAB_TARGETS): elab-qrd-%: rtl/nks_qrd_%.f
	@$(call need,$(firstword $(ELAB_LINT)))
	@mkdir -p $(BUILD)/elab
	$(call elab_check,$(QRD_TOP),$<) 2>&1 | tee $(BUILD)/elab/qrd-$*.log
	@if grep -Eq '$(ELAB_FAIL_PATTERN)' $(BUILD)/elab/qrd-$*.log; then \
	  echo "error: elaboration of the engine's $* build reports a latch, loop or driver fault" >&2; \
	  exit 1; \
	fi

$(DMRS_ELAB_TARGETS): elab-dmrs-%: rtl/nks_dmrs_%.f
	@$(call need,$(firstword $(ELAB_LINT)))
	@mkdir -p $(BUILD)/elab
	$(call elab_check,$(DMRS_TOP),$<) 2>&1 | tee $(BUILD)/elab/dmrs-$*.log
	@if grep -Eq '$(ELAB_FAIL_PATTERN)' $(BUILD)/elab/dmrs-$*.log; then \
	  echo "error: elaboration of the estimator's $* build reports a latch, loop or driver fault" >&2; \
	  exit 1; \
	fi

# tests
# The chain models need only sources, so they are built beside the detector's tests, whose model
# builds and test runs leave a core idle for minutes on a two-core machine.
test: test-files
	$(MAKE) -j 2 --output-sync=recurse detector-test chain-models BUILD=$(BUILD)
	$(MAKE) -j $(CORES) merge-test BUILD=$(BUILD)
	$(MAKE) qrd-test BUILD=$(BUILD)
	$(MAKE) dmrs-test BUILD=$(BUILD)

# the estimator's model selftest, sequence unit testbench, top-level tests and its chain with the
# engine and the detector
dmrs-test: test-files
	$(MAKE) -f dv/dmrs/model/model.mk dmrs-model-test BUILD=$(BUILD)
	$(MAKE) -f dv/dmrs/seq/seq.mk dmrs-seq-test BUILD=$(BUILD)
	$(MAKE) -f dv/dmrs/dmrs.mk dmrs-test BUILD=$(BUILD)
	$(MAKE) -f dv/dmrs/chain/chain.mk dmrs-chain-test-verilator-small dmrs-chain-test-simulator-small \
	  dmrs-chain-test-simulator-large BUILD=$(BUILD)

# the large build of the estimator's chain under Verilator, whose model takes long to build
dmrs-chain-full: test-files
	$(MAKE) -f dv/dmrs/chain/chain.mk dmrs-chain-test-verilator-large BUILD=$(BUILD)

# the engine's model selftest, unit testbenches and top-level tests
qrd-test: test-files
	$(MAKE) -f dv/qrd/model/model.mk qrd-model-test qrd-rsqrt-test BUILD=$(BUILD)
	$(MAKE) -f dv/qrd/step/step.mk qrd-step-test BUILD=$(BUILD)
	$(MAKE) -f dv/qrd/qrd.mk qrd-test BUILD=$(BUILD)
	$(MAKE) -f dv/chain/chain.mk chain-test BUILD=$(BUILD)

detector-test: test-files
	$(MAKE) -f $(DV_MAKEFILE) test BUILD=$(BUILD)

chain-models: test-files
	$(MAKE) -f dv/chain/chain.mk chain-build BUILD=$(BUILD)
	$(MAKE) -f dv/dmrs/chain/chain.mk $(BUILD)/dmrs-chain/verilator-small/Vnks_dmrs_chain_tb BUILD=$(BUILD)

test-files:
	@for file in $(DV_MAKEFILE) $(MERGE_MAKEFILE) $(QRD_MAKEFILES) $(DMRS_MAKEFILES); do \
	  [ -f $$file ] || { echo "error: $$file is missing, so the tests cannot run" >&2; exit 1; }; \
	done

clean:
	$(if $(filter-out / .,$(BUILD)),rm -rf -- $(BUILD))
