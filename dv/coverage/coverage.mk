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

.PHONY: coverage coverage-run coverage-report

coverage:
	@for program in $(VERILATOR) $(VERILATOR_COVERAGE) $(COVERAGE_PYTHON) g++; do \
	  command -v $$program > /dev/null || { echo "error: $$program is not on PATH" >&2; exit 1; }; \
	done
	@status=0; \
	$(MAKE) -f $(COVERAGE_MAKEFILE) coverage-run || status=1; \
	$(MAKE) -f $(COVERAGE_MAKEFILE) coverage-report || status=1; \
	if [ $$status -ne 0 ]; then echo "error: coverage failed" >&2; fi; \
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
	  $(foreach set,$(COVERAGE_SETS),--data $(set)=$(COVERAGE_BUILD)/$(set).dat) \
	  > $(COVERAGE_BUILD)/report.txt 2>&1 || status=$$?; \
	cat $(COVERAGE_BUILD)/report.txt; \
	exit $$status
