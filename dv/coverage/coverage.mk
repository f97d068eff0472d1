# line, branch and cover point coverage, run from the repository root

COVERAGE_MAKEFILE := $(lastword $(MAKEFILE_LIST))

BUILD ?= build
COVERAGE_BUILD ?= $(BUILD)/coverage
COVERAGE_GOAL ?= 90
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_PYTHON ?= python3

COVERAGE_OPTIONS := --coverage-line --coverage-user
COVERAGE_MERGE_BINDS := $(abspath dv/coverage/nks_cover_merge.sv)
COVERAGE_EXCLUSIONS := dv/coverage/exclusions

# The top-level data come from the test run of the default list on the
# Verilator models, which carry the counters and cover points (dv/dv.mk).
# Only the merge testbench is built again, with Verilator and the counters.
# Every run set is merged on its own, so that cover points are reported per
# build, and the three merged files are summed for lines and branches.
COVERAGE_SETS := large small merge
COVERAGE_DATA_large := $(BUILD)/dv/coverage/large
COVERAGE_DATA_small := $(BUILD)/dv/coverage/small
COVERAGE_DATA_merge := $(COVERAGE_BUILD)/merge-data

# The engine's data come from the test run of its default list on its
# Verilator models (dv/qrd/qrd.mk), which carry the counters and its cover
# points. That run leaves no stamp, so its logs are checked instead, and a
# build whose model is out of date, or whose run did not pass or is older than
# its model or the list, runs the list again.
# Its report covers rtl/nks_qrd_*.sv alone, per build and for both together.
QRD_COVERAGE_BUILDS := large small
QRD_COVERAGE_TESTS := dv/qrd/tests/tests.list
QRD_COVERAGE_RTL := rtl/nks_qrd_
QRD_COVERAGE_POINTS := $(wildcard dv/coverage/nks_qrd_cover_*.sv)
qrd_coverage_check = $(COVERAGE_PYTHON) dv/coverage/coverage_report.py --check-run $(1) \
  --tests $(QRD_COVERAGE_TESTS) --logs $(BUILD)/qrd-dv/logs/verilator-$(1) --runs $(BUILD)/qrd-dv/coverage/$(1) \
  --model $(BUILD)/qrd-dv/verilator-$(1)/Vnks_qrd_top

# The estimator's data come the same way from the test run of its default
# list on its Verilator models (dv/dmrs/dmrs.mk), checked through its logs and
# run again where they are missing or stale. Its report covers
# rtl/nks_dmrs_*.sv alone, per build and for both together.
DMRS_COVERAGE_BUILDS := large small
DMRS_COVERAGE_TESTS := dv/dmrs/tests/tests.list
DMRS_COVERAGE_RTL := rtl/nks_dmrs_
DMRS_COVERAGE_POINTS := $(wildcard dv/coverage/nks_dmrs_cover_*.sv)
dmrs_coverage_check = $(COVERAGE_PYTHON) dv/coverage/coverage_report.py --check-run $(1) \
  --tests $(DMRS_COVERAGE_TESTS) --logs $(BUILD)/dmrs-dv/logs/verilator-$(1) --runs $(BUILD)/dmrs-dv/coverage/$(1) \
  --model $(BUILD)/dmrs-dv/verilator-$(1)/Vnks_dmrs_top

.PHONY: coverage coverage-run coverage-report coverage-qrd coverage-qrd-run coverage-qrd-report
.PHONY: coverage-dmrs coverage-dmrs-run coverage-dmrs-report

coverage:
	@for program in $(VERILATOR) $(VERILATOR_COVERAGE) $(COVERAGE_PYTHON) g++; do \
	  command -v $$program > /dev/null || { echo "error: $$program is not on PATH" >&2; exit 1; }; \
	done
	@status=0; \
	$(MAKE) -f $(COVERAGE_MAKEFILE) coverage-run || status=1; \
	$(MAKE) -f $(COVERAGE_MAKEFILE) coverage-report || status=1; \
	$(MAKE) -f $(COVERAGE_MAKEFILE) coverage-qrd-run || status=1; \
	$(MAKE) -f $(COVERAGE_MAKEFILE) coverage-qrd-report || status=1; \
	$(MAKE) -f $(COVERAGE_MAKEFILE) coverage-dmrs-run || status=1; \
	$(MAKE) -f $(COVERAGE_MAKEFILE) coverage-dmrs-report || status=1; \
	if [ $$status -ne 0 ]; then echo "error: coverage failed" >&2; fi; \
	exit $$status

# the engine alone
coverage-qrd:
	@for program in $(VERILATOR) $(VERILATOR_COVERAGE) $(COVERAGE_PYTHON) g++; do \
	  command -v $$program > /dev/null || { echo "error: $$program is not on PATH" >&2; exit 1; }; \
	done
	@status=0; \
	$(MAKE) -f $(COVERAGE_MAKEFILE) coverage-qrd-run || status=1; \
	$(MAKE) -f $(COVERAGE_MAKEFILE) coverage-qrd-report || status=1; \
	if [ $$status -ne 0 ]; then echo "error: coverage of the engine failed" >&2; fi; \
	exit $$status

# the estimator alone
coverage-dmrs:
	@for program in $(VERILATOR) $(VERILATOR_COVERAGE) $(COVERAGE_PYTHON) g++; do \
	  command -v $$program > /dev/null || { echo "error: $$program is not on PATH" >&2; exit 1; }; \
	done
	@status=0; \
	$(MAKE) -f $(COVERAGE_MAKEFILE) coverage-dmrs-run || status=1; \
	$(MAKE) -f $(COVERAGE_MAKEFILE) coverage-dmrs-report || status=1; \
	if [ $$status -ne 0 ]; then echo "error: coverage of the estimator failed" >&2; fi; \
	exit $$status

coverage-run:
	@status=0; \
	$(MAKE) -f dv/dv.mk coverage-data BUILD=$(BUILD) || status=1; \
	rm -rf $(COVERAGE_DATA_merge); \
	$(MAKE) -f dv/merge/merge.mk -j $$(nproc) merge-test MERGE_BUILD=$(COVERAGE_BUILD)/merge \
	  MERGE_VERILATE="$(VERILATOR) $(COVERAGE_OPTIONS)" MERGE_EXTRA="$(COVERAGE_MERGE_BINDS)" \
	  MERGE_COVERAGE=$(abspath $(COVERAGE_DATA_merge)) \
	  || status=1; \
	exit $$status

coverage-report:
	@mkdir -p $(COVERAGE_BUILD)
	@for set in large small; do \
	  [ -f $(BUILD)/dv/coverage/$$set.passed ] || { echo "error: no passing test run left coverage data for $$set" >&2; exit 1; }; \
	done
	@for set in $(COVERAGE_SETS); do \
	  case $$set in large) data=$(COVERAGE_DATA_large);; small) data=$(COVERAGE_DATA_small);; \
	    *) data=$(COVERAGE_DATA_merge);; esac; \
	  files=$$(ls $$data/*.dat 2> /dev/null); \
	  [ -n "$$files" ] || { echo "error: no coverage data for $$set" >&2; exit 1; }; \
	  $(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/$$set.dat $$files || exit 1; \
	done
	$(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/total.dat $(addprefix $(COVERAGE_BUILD)/,$(addsuffix .dat,$(COVERAGE_SETS)))
	$(VERILATOR_COVERAGE) --write-info $(COVERAGE_BUILD)/total.info $(COVERAGE_BUILD)/total.dat
	rm -rf $(COVERAGE_BUILD)/annotated
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_BUILD)/annotated $(COVERAGE_BUILD)/total.dat \
	  > $(COVERAGE_BUILD)/annotate.log
	@status=0; \
	$(COVERAGE_PYTHON) dv/coverage/coverage_report.py --goal $(COVERAGE_GOAL) \
	  --exclusions $(COVERAGE_EXCLUSIONS) --missed $(COVERAGE_BUILD)/missed.txt \
	  --skip $(QRD_COVERAGE_RTL) --skip $(DMRS_COVERAGE_RTL) $(foreach set,$(COVERAGE_SETS),--data $(set)=$(COVERAGE_BUILD)/$(set).dat) \
	  > $(COVERAGE_BUILD)/report.txt 2>&1 || status=$$?; \
	cat $(COVERAGE_BUILD)/report.txt; \
	exit $$status

coverage-qrd-run:
	@status=0; \
	for build in $(QRD_COVERAGE_BUILDS); do \
	  if ! $(MAKE) -s -q -f dv/qrd/qrd.mk BUILD=$(BUILD) $(BUILD)/qrd-dv/verilator-$$build/Vnks_qrd_top \
	    || ! $(call qrd_coverage_check,$$build) > /dev/null 2>&1; then \
	    echo "no passing run of $(QRD_COVERAGE_TESTS) left the engine's $$build data, so it runs again"; \
	    $(MAKE) -f dv/qrd/qrd.mk qrd-test-verilator-$$build BUILD=$(BUILD) QRD_TESTS=$(QRD_COVERAGE_TESTS) \
	      || status=1; \
	  fi; \
	done; \
	exit $$status

coverage-qrd-report:
	@mkdir -p $(COVERAGE_BUILD)
	@for build in $(QRD_COVERAGE_BUILDS); do \
	  files=$$($(call qrd_coverage_check,$$build)) || exit 1; \
	  [ -n "$$files" ] || { echo "error: no coverage data for the engine's $$build build" >&2; exit 1; }; \
	  $(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/qrd-$$build.dat $$files || exit 1; \
	done
	$(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/qrd-total.dat \
	  $(foreach build,$(QRD_COVERAGE_BUILDS),$(COVERAGE_BUILD)/qrd-$(build).dat)
	$(VERILATOR_COVERAGE) --write-info $(COVERAGE_BUILD)/qrd-total.info $(COVERAGE_BUILD)/qrd-total.dat
	rm -rf $(COVERAGE_BUILD)/qrd-annotated
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_BUILD)/qrd-annotated $(COVERAGE_BUILD)/qrd-total.dat \
	  > $(COVERAGE_BUILD)/qrd-annotate.log
	@status=0; \
	$(COVERAGE_PYTHON) dv/coverage/coverage_report.py --goal $(COVERAGE_GOAL) --per-set \
	  --exclusions $(COVERAGE_EXCLUSIONS) --rtl $(QRD_COVERAGE_RTL) --missed $(COVERAGE_BUILD)/qrd-missed.txt \
	  $(addprefix --cover-source ,$(QRD_COVERAGE_POINTS)) \
	  $(foreach build,$(QRD_COVERAGE_BUILDS),--data qrd-$(build)=$(COVERAGE_BUILD)/qrd-$(build).dat) \
	  > $(COVERAGE_BUILD)/qrd-report.txt 2>&1 || status=$$?; \
	cat $(COVERAGE_BUILD)/qrd-report.txt; \
	exit $$status

coverage-dmrs-run:
	@status=0; \
	for build in $(DMRS_COVERAGE_BUILDS); do \
	  if ! $(MAKE) -s -q -f dv/dmrs/dmrs.mk BUILD=$(BUILD) $(BUILD)/dmrs-dv/verilator-$$build/Vnks_dmrs_top \
	    || ! $(call dmrs_coverage_check,$$build) > /dev/null 2>&1; then \
	    echo "no passing run of $(DMRS_COVERAGE_TESTS) left the estimator's $$build data, so it runs again"; \
	    $(MAKE) -f dv/dmrs/dmrs.mk dmrs-test-verilator-$$build BUILD=$(BUILD) DMRS_TESTS=$(DMRS_COVERAGE_TESTS) \
	      || status=1; \
	  fi; \
	done; \
	exit $$status

coverage-dmrs-report:
	@mkdir -p $(COVERAGE_BUILD)
	@for build in $(DMRS_COVERAGE_BUILDS); do \
	  files=$$($(call dmrs_coverage_check,$$build)) || exit 1; \
	  [ -n "$$files" ] || { echo "error: no coverage data for the estimator's $$build build" >&2; exit 1; }; \
	  $(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/dmrs-$$build.dat $$files || exit 1; \
	done
	$(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/dmrs-total.dat \
	  $(foreach build,$(DMRS_COVERAGE_BUILDS),$(COVERAGE_BUILD)/dmrs-$(build).dat)
	$(VERILATOR_COVERAGE) --write-info $(COVERAGE_BUILD)/dmrs-total.info $(COVERAGE_BUILD)/dmrs-total.dat
	rm -rf $(COVERAGE_BUILD)/dmrs-annotated
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_BUILD)/dmrs-annotated $(COVERAGE_BUILD)/dmrs-total.dat \
	  > $(COVERAGE_BUILD)/dmrs-annotate.log
	@[ -n "$(DMRS_COVERAGE_POINTS)" ] || { echo "error: no cover point files dv/coverage/nks_dmrs_cover_*.sv" >&2; exit 1; }
	@status=0; \
	$(COVERAGE_PYTHON) dv/coverage/coverage_report.py --goal $(COVERAGE_GOAL) --per-set \
	  --exclusions $(COVERAGE_EXCLUSIONS) --rtl $(DMRS_COVERAGE_RTL) --missed $(COVERAGE_BUILD)/dmrs-missed.txt \
	  $(addprefix --cover-source ,$(DMRS_COVERAGE_POINTS)) \
	  $(foreach build,$(DMRS_COVERAGE_BUILDS),--data dmrs-$(build)=$(COVERAGE_BUILD)/dmrs-$(build).dat) \
	  > $(COVERAGE_BUILD)/dmrs-report.txt 2>&1 || status=$$?; \
	cat $(COVERAGE_BUILD)/dmrs-report.txt; \
	exit $$status
