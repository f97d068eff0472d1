# top-level testbench and reference model tests, run from the repository root

BUILD ?= build
DV_BUILD := $(BUILD)/dv
DV_CORES := $(shell nproc 2> /dev/null || echo 1)
DV_JOBS ?= $(DV_CORES)
DV_TEST_JOBS ?= $(DV_CORES)
DV_TOP ?= nks_top
DV_PYTHON ?= python3
DV_CXXFLAGS ?= -std=c++17
DV_OPT_FAST ?= -O1
DV_OPT_SLOW ?= -O0
DV_TIMEOUT ?= 900
DV_EXTRA_FLAGS ?=
DV_TESTS ?= dv/tests/tests.list
VERILATOR ?= verilator

include tools/tools.mk

MODEL_BUILD ?= $(BUILD)/model
ifneq ($(wildcard dv/model/model.mk),)
include dv/model/model.mk
else
.PHONY: model-test
model-test:
	@echo "error: dv/model/model.mk is missing" >&2
	@exit 1
endif

# both simulator builds share the jobs budget
.NOTPARALLEL:

DV_BUILDS := large small
DV_FILELIST_large ?= rtl/nks_large.f
DV_FILELIST_small ?= rtl/nks_small.f
DV_DEFINES_small := -DNKS_BUILD_SMALL
DV_RTL = $(filter-out +% -%,$(shell cat $(DV_FILELIST_$(1)) 2> /dev/null))

DV_SOURCES := dv/tb/main.cpp dv/tb/bench.cpp dv/tb/stimulus.cpp dv/tests/tests.cpp dv/tests/tests_errors.cpp \
  dv/tests/tests_fullk.cpp dv/tests/tests_churn.cpp dv/model/nks_model.cpp
DV_HEADERS := dv/tb/bench.h dv/tb/stimulus.h dv/tests/tests.h dv/tests/tests_errors.h dv/tests/tests_fullk.h \
  dv/tests/tests_churn.h dv/model/nks_model.h
DV_CHECKS := dv/tb/nks_checks.sv
DV_CASES := dv/tests/cases/channels.list
DV_GENERATOR := dv/gen/make_cases.py dv/gen/check_gen.py $(wildcard dv/gen/nks_gen/*.py)

# One Verilator model per build serves the tests, the coverage and the bound
# properties, so it carries the coverage counters, the cover points and the
# property binds. The simulator of record gets the property binds only.
DV_COVER_BINDS := dv/coverage/nks_cover_top.sv dv/coverage/nks_cover_load.sv dv/coverage/nks_cover_admit.sv \
  dv/coverage/nks_cover_merge.sv
DV_PROPERTY_BINDS := formal/nks_props_bind.sv
DV_COVERAGE_FLAGS := --coverage-line --coverage-user
DV_VERILATOR_BINDS := $(DV_COVER_BINDS) $(DV_PROPERTY_BINDS)
DV_SIMULATOR_BINDS := $(DV_PROPERTY_BINDS)

# coverage data of the default test list, read by the coverage target
DV_COVERAGE_DATA := $(DV_BUILD)/coverage
DV_COVERAGE = $(if $(filter dv/tests/tests.list,$(DV_TESTS)),$(DV_COVERAGE_DATA)/$(1))

# Generated files are compiled through ccache when it is installed, keyed on
# paths relative to the repository, so that a copy of the repository under
# the build folder (as the mutants use) reuses the objects of this build.
DV_OBJCACHE ?= $(shell command -v ccache 2> /dev/null)
ifneq ($(DV_OBJCACHE),)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# the set-up code of the generated model runs once, so it is compiled at -O0
# to keep the build within the test budget, and never with -march=native
dv_flags = --cc --exe --build -j $(DV_JOBS) --output-groups 0 --top-module $(DV_TOP) --prefix Vnks_top \
  --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style $(DV_EXTRA_FLAGS) \
  -CFLAGS "$(DV_CXXFLAGS) -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/tests -I$(CURDIR)/dv/model $(DV_DEFINES_$(1))" \
  -MAKEFLAGS "OPT_FAST=$(DV_OPT_FAST) OPT_SLOW=$(DV_OPT_SLOW) OPT_GLOBAL=-O2 OBJCACHE=$(DV_OBJCACHE)" \
  -f $(DV_FILELIST_$(1)) $(DV_DEFINES_$(1)) $(DV_CHECKS) $(2) $(DV_EXTRA_$(1)) $(abspath $(DV_SOURCES)) -o Vnks_top

need_tools = for program in $(1); do \
	  command -v $$program > /dev/null || { echo "error: $$program is not on PATH" >&2; exit 1; }; \
	done

.PHONY: test test-verilator test-simulator dv-build dv-cases
.PHONY: $(addprefix test-verilator-,$(DV_BUILDS)) $(addprefix test-simulator-,$(DV_BUILDS))
.PHONY: $(addprefix reset-event-,$(DV_BUILDS))

test: model-test test-verilator perf-quick test-simulator reset-event-large reset-event-small

test-verilator: $(addprefix test-verilator-,$(DV_BUILDS))

test-simulator: $(addprefix test-simulator-,$(DV_BUILDS))

dv-build: $(foreach build,$(DV_BUILDS),$(DV_BUILD)/verilator-$(build)/Vnks_top $(DV_BUILD)/simulator-$(build)/Vnks_top)

.SECONDEXPANSION:

$(DV_BUILD)/verilator-%/Vnks_top: $$(DV_FILELIST_$$*) $$(call DV_RTL,$$*) $$(filter %.sv,$$(DV_EXTRA_$$*)) \
  $(DV_CHECKS) $(DV_VERILATOR_BINDS) $(DV_SOURCES) $(DV_HEADERS)
	@$(call need_tools,$(VERILATOR) g++)
	@mkdir -p $(@D)
	$(VERILATOR) $(call dv_flags,$*,$(DV_COVERAGE_FLAGS) $(DV_VERILATOR_BINDS)) -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

$(DV_BUILD)/simulator-%/Vnks_top: $$(DV_FILELIST_$$*) $$(call DV_RTL,$$*) $$(filter %.sv,$$(DV_EXTRA_$$*)) \
  $(DV_CHECKS) $(DV_SIMULATOR_BINDS) $(DV_SOURCES) $(DV_HEADERS)
	@$(call need_tools,$(firstword $(SIM_VERILATE)) g++)
	@mkdir -p $(@D)
	$(SIM_VERILATE) $(call dv_flags,$*,$(DV_SIMULATOR_BINDS)) -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

$(DV_BUILD)/cases/stamp: $(DV_CASES) $(DV_GENERATOR)
	@$(call need_tools,$(DV_PYTHON))
	@mkdir -p $(@D)
	$(DV_PYTHON) dv/gen/check_gen.py
	dv/tests/make_case_set.sh $(DV_PYTHON) $(DV_CASES) $(@D)
	@touch $@

dv-cases: $(DV_BUILD)/cases/stamp

# Test lists run in parallel. A run of the default list on the Verilator model
# also leaves the coverage data and a stamp that the coverage target reads.
$(addprefix test-verilator-,$(DV_BUILDS)): test-verilator-%: $(DV_BUILD)/verilator-%/Vnks_top $(DV_BUILD)/cases/stamp \
  $(DV_TESTS)
	@rm -f $(DV_COVERAGE_DATA)/$*.passed
	TEST_JOBS=$(DV_TEST_JOBS) dv/tests/run_tests.sh $< $* verilator $(DV_TESTS) $(DV_BUILD)/cases \
	  $(DV_BUILD)/logs/verilator-$* $(DV_TIMEOUT) $(call DV_COVERAGE,$*)
	$(if $(call DV_COVERAGE,$*),@touch $(DV_COVERAGE_DATA)/$*.passed)

$(addprefix test-simulator-,$(DV_BUILDS)): test-simulator-%: $(DV_BUILD)/simulator-%/Vnks_top $(DV_BUILD)/cases/stamp \
  $(DV_TESTS)
	TEST_JOBS=$(DV_TEST_JOBS) dv/tests/run_tests.sh $< $* simulator $(DV_TESTS) $(DV_BUILD)/cases \
	  $(DV_BUILD)/logs/simulator-$* $(DV_TIMEOUT)

# Resets with the clock stopped, run event-driven so that the RTL's own assertions fire as
# an integrator's simulator would report them. The bound properties and checks come along.
DV_RESET_TB := dv/reset/nks_reset_tb.sv
DV_RESET_SUMMARY = '^reset test, $(1) build: [0-9]+ checks, 0 errors, [0-9]+ edges$$'

$(addprefix reset-event-,$(DV_BUILDS)): reset-event-%: $$(DV_FILELIST_$$*) $$(call DV_RTL,$$*) $(DV_CHECKS) \
  $(DV_PROPERTY_BINDS) $(DV_RESET_TB)
	@$(call need_tools,$(firstword $(SIM_RUN)))
	@mkdir -p $(DV_BUILD)/reset-$*
	$(call sim_tb_run,nks_reset_tb,$(DV_BUILD)/reset-$*/cache,1,-f $(DV_FILELIST_$*) $(DV_DEFINES_$*) \
	  $(DV_PROPERTY_BINDS) $(DV_CHECKS) $(DV_RESET_TB)) > $(DV_BUILD)/reset-$*/run.log 2>&1 \
	  || { tail -n 40 $(DV_BUILD)/reset-$*/run.log; echo "error: the reset test of the $* build failed" >&2; exit 1; }
	@grep -E $(call DV_RESET_SUMMARY,$*) $(DV_BUILD)/reset-$*/run.log \
	  || { tail -n 40 $(DV_BUILD)/reset-$*/run.log; echo "error: the reset test of the $* build gave no summary" >&2; \
	  exit 1; }

# reduced performance runs, part of test
-include dv/perf/perf.mk

# the coverage target reuses a passing run of the default list
.PHONY: coverage-data
coverage-data: $(addprefix $(DV_COVERAGE_DATA)/,$(addsuffix .passed,$(DV_BUILDS)))

$(DV_COVERAGE_DATA)/%.passed: $(DV_BUILD)/verilator-%/Vnks_top $(DV_BUILD)/cases/stamp dv/tests/tests.list
	$(MAKE) -f dv/dv.mk test-verilator-$* BUILD=$(BUILD) DV_TESTS=dv/tests/tests.list
