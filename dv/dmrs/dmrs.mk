# top-level testbench of the channel and noise estimator, run from the repository root

BUILD ?= build
DMRS_DV_BUILD := $(BUILD)/dmrs-dv
DMRS_CORES := $(shell nproc 2> /dev/null || echo 1)
DMRS_JOBS ?= $(DMRS_CORES)
DMRS_TEST_JOBS ?= $(DMRS_CORES)
DMRS_TOP ?= nks_dmrs_top
DMRS_CXXFLAGS ?= -std=c++17
DMRS_OPT_FAST ?= -O1
DMRS_OPT_SLOW ?= -O0
DMRS_TIMEOUT ?= 300
DMRS_EXTRA_FLAGS ?=
DMRS_TESTS ?= dv/dmrs/tests/tests.list
VERILATOR ?= verilator
CXX ?= g++

include tools/tools.mk

# both simulator builds share the jobs budget
.NOTPARALLEL:

DMRS_BUILDS := large small
DMRS_FILELIST_large ?= rtl/nks_dmrs_large.f
DMRS_FILELIST_small ?= rtl/nks_dmrs_small.f
DMRS_DEFINES_small := -DNKS_BUILD_SMALL
DMRS_RTL = $(filter-out +% -%,$(shell cat $(DMRS_FILELIST_$(1)) 2> /dev/null))

DMRS_MODEL_SOURCES := dv/dmrs/model/nks_dmrs_model.cpp
DMRS_BENCH_SOURCES := dv/dmrs/tb/main.cpp dv/dmrs/tb/bench.cpp dv/dmrs/tb/stimulus.cpp dv/dmrs/tests/tests.cpp \
  dv/dmrs/tests/scenarios.cpp
DMRS_SOURCES := $(DMRS_BENCH_SOURCES) $(DMRS_MODEL_SOURCES)
DMRS_HEADERS := dv/dmrs/tb/bench.h dv/dmrs/tb/stimulus.h dv/dmrs/tests/tests.h dv/dmrs/tests/scenarios.h \
  dv/dmrs/model/nks_dmrs_model.h
DMRS_INCLUDES := -I$(CURDIR)/dv/dmrs/tb -I$(CURDIR)/dv/dmrs/tests -I$(CURDIR)/dv/dmrs/model
DMRS_COVERAGE_FLAGS := --coverage-line --coverage-user

# the estimator's properties as concurrent assertions, in both models
DMRS_PROPERTY_BINDS ?= $(wildcard formal/nks_dmrs_props_bind.sv)

# cover points of the test plan, bound into the Verilator models only
DMRS_COVER_BINDS := $(wildcard dv/coverage/nks_dmrs_cover_*.sv)

# coverage data of the default test list, for the coverage report
DMRS_COVERAGE_DATA := $(DMRS_DV_BUILD)/coverage
DMRS_COVERAGE = $(if $(filter dv/dmrs/tests/tests.list,$(DMRS_TESTS)),$(DMRS_COVERAGE_DATA)/$(1))

DMRS_OBJCACHE ?= $(shell command -v ccache 2> /dev/null)
ifneq ($(DMRS_OBJCACHE),)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# the set-up code of the generated model runs once, so it is compiled at -O0
# to keep the build short, and never with -march=native
dmrs_flags = --cc --exe --build -j $(DMRS_JOBS) --output-groups 0 --top-module $(DMRS_TOP) --prefix Vnks_dmrs_top \
  --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style $(DMRS_EXTRA_FLAGS) \
  -CFLAGS "$(DMRS_CXXFLAGS) $(DMRS_INCLUDES) $(DMRS_DEFINES_$(1))" \
  -MAKEFLAGS "OPT_FAST=$(DMRS_OPT_FAST) OPT_SLOW=$(DMRS_OPT_SLOW) OPT_GLOBAL=-O2 OBJCACHE=$(DMRS_OBJCACHE)" \
  -f $(DMRS_FILELIST_$(1)) $(DMRS_DEFINES_$(1)) $(2) $(abspath $(DMRS_SOURCES)) -o Vnks_dmrs_top

dmrs_need_tools = for program in $(1); do \
	  command -v $$program > /dev/null || { echo "error: $$program is not on PATH" >&2; exit 1; }; \
	done

.PHONY: dmrs-test dmrs-test-verilator dmrs-test-simulator dmrs-dv-build dmrs-loopback
.PHONY: $(addprefix dmrs-test-verilator-,$(DMRS_BUILDS)) $(addprefix dmrs-test-simulator-,$(DMRS_BUILDS))
.PHONY: $(addprefix dmrs-loopback-,$(DMRS_BUILDS))
.PHONY: $(addprefix dmrs-reset-event-,$(DMRS_BUILDS))

dmrs-test: dmrs-test-verilator dmrs-test-simulator $(addprefix dmrs-reset-event-,$(DMRS_BUILDS))

dmrs-test-verilator: $(addprefix dmrs-test-verilator-,$(DMRS_BUILDS))

dmrs-test-simulator: $(addprefix dmrs-test-simulator-,$(DMRS_BUILDS))

dmrs-dv-build: $(foreach build,$(DMRS_BUILDS),$(DMRS_DV_BUILD)/verilator-$(build)/Vnks_dmrs_top \
  $(DMRS_DV_BUILD)/simulator-$(build)/Vnks_dmrs_top)

.SECONDEXPANSION:

$(DMRS_DV_BUILD)/verilator-%/Vnks_dmrs_top: $$(DMRS_FILELIST_$$*) $$(call DMRS_RTL,$$*) $(DMRS_SOURCES) $(DMRS_HEADERS) \
  $(DMRS_COVER_BINDS) $(DMRS_PROPERTY_BINDS)
	@$(call dmrs_need_tools,$(VERILATOR) $(CXX))
	@mkdir -p $(@D)
	$(VERILATOR) $(call dmrs_flags,$*,$(DMRS_COVERAGE_FLAGS) $(DMRS_COVER_BINDS) $(DMRS_PROPERTY_BINDS)) -Mdir $(@D) \
	  > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

$(DMRS_DV_BUILD)/simulator-%/Vnks_dmrs_top: $$(DMRS_FILELIST_$$*) $$(call DMRS_RTL,$$*) $(DMRS_SOURCES) $(DMRS_HEADERS) \
  $(DMRS_PROPERTY_BINDS)
	@$(call dmrs_need_tools,$(firstword $(SIM_VERILATE)) $(CXX))
	@mkdir -p $(@D)
	$(SIM_VERILATE) $(call dmrs_flags,$*,$(DMRS_PROPERTY_BINDS)) -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# the shared runner reads the list; the estimator has no case files
$(addprefix dmrs-test-verilator-,$(DMRS_BUILDS)): dmrs-test-verilator-%: $(DMRS_DV_BUILD)/verilator-%/Vnks_dmrs_top \
  $(DMRS_TESTS)
	TEST_JOBS=$(DMRS_TEST_JOBS) dv/tests/run_tests.sh $< $* verilator $(DMRS_TESTS) $(DMRS_DV_BUILD) \
	  $(DMRS_DV_BUILD)/logs/verilator-$* $(DMRS_TIMEOUT) $(call DMRS_COVERAGE,$*)

$(addprefix dmrs-test-simulator-,$(DMRS_BUILDS)): dmrs-test-simulator-%: $(DMRS_DV_BUILD)/simulator-%/Vnks_dmrs_top \
  $(DMRS_TESTS)
	TEST_JOBS=$(DMRS_TEST_JOBS) dv/tests/run_tests.sh $< $* simulator $(DMRS_TESTS) $(DMRS_DV_BUILD) \
	  $(DMRS_DV_BUILD)/logs/simulator-$* $(DMRS_TIMEOUT)

# The bench against a second model in place of the design, to check the bench
# alone. Timing figures mean nothing there, so only the Verilator lines of the
# functional tests are worth running.
dmrs-loopback: $(addprefix dmrs-loopback-,$(DMRS_BUILDS))

$(DMRS_DV_BUILD)/loopback-%/dmrs_loopback: $(DMRS_SOURCES) $(DMRS_HEADERS)
	@$(call dmrs_need_tools,$(CXX))
	@mkdir -p $(@D)
	$(CXX) $(DMRS_CXXFLAGS) -O1 -DNKS_DMRS_LOOPBACK_ONLY $(DMRS_DEFINES_$*) $(DMRS_INCLUDES) $(DMRS_SOURCES) -o $@

$(addprefix dmrs-loopback-,$(DMRS_BUILDS)): dmrs-loopback-%: $(DMRS_DV_BUILD)/loopback-%/dmrs_loopback
	grep -Ev '^[a-z]+ +[a-z]*x|[[:space:]](rate|latency)[[:space:]]' $(DMRS_TESTS) > $(DMRS_DV_BUILD)/loopback-$*/tests.list
	TEST_JOBS=$(DMRS_TEST_JOBS) dv/tests/run_tests.sh $< $* verilator $(DMRS_DV_BUILD)/loopback-$*/tests.list \
	  $(DMRS_DV_BUILD) $(DMRS_DV_BUILD)/logs/loopback-$* $(DMRS_TIMEOUT)

# Event-driven reset test, with the RTL's assertions and the bound properties. The stimulus and the
# expected beats are phase 2 of the gate-level test's vectors, eight jobs with no fault.
DMRS_RESET_BUILD := $(BUILD)/dmrs-reset
DMRS_RESET_TB := dv/dmrs/reset/nks_dmrs_reset_tb.sv
DMRS_RESET_BIND := formal/nks_dmrs_props_bind.sv
DMRS_RESET_SEED ?= 1
DMRS_RESET_VECTOR_SEED ?= 5
DMRS_RESET_JOBS := 8
DMRS_RESET_SOURCES := dv/dmrs/gls/dmrs_gls_vectors.cpp dv/dmrs/tb/stimulus.cpp $(DMRS_MODEL_SOURCES)
DMRS_RESET_SUMMARY := '^nks_dmrs reset test: 4 resets, [1-9][0-9]* channel and [1-9][0-9]* report beats checked, [0-9]+ checks, 0 errors$$'

$(DMRS_RESET_BUILD)/%/dmrs_vectors: $(DMRS_RESET_SOURCES) dv/dmrs/tb/stimulus.h dv/dmrs/model/nks_dmrs_model.h
	@$(call dmrs_need_tools,$(CXX))
	@mkdir -p $(@D)
	$(CXX) $(DMRS_CXXFLAGS) -O1 $(DMRS_DEFINES_$*) -Idv/dmrs/model -Idv/dmrs/tb $(DMRS_RESET_SOURCES) -o $@

$(addprefix dmrs-reset-event-,$(DMRS_BUILDS)): dmrs-reset-event-%: $(DMRS_RESET_BUILD)/%/dmrs_vectors $(DMRS_RESET_TB) \
  $(DMRS_RESET_BIND) $$(DMRS_FILELIST_$$*) $$(call DMRS_RTL,$$*)
	@$(call dmrs_need_tools,$(firstword $(SIM_RUN)))
	@rm -rf $(DMRS_RESET_BUILD)/$*/vectors
	@mkdir -p $(DMRS_RESET_BUILD)/$*/vectors
	$< $(DMRS_RESET_BUILD)/$*/vectors $(DMRS_RESET_VECTOR_SEED) $(DMRS_RESET_JOBS) > $(DMRS_RESET_BUILD)/$*/vectors.log \
	  || { cat $(DMRS_RESET_BUILD)/$*/vectors.log; echo "error: no vectors for the $* build" >&2; exit 1; }
	$(call sim_tb_run,nks_dmrs_reset_tb,$(DMRS_RESET_BUILD)/$*/cache,$(DMRS_RESET_SEED),\
	  -f $(DMRS_FILELIST_$*) $(DMRS_RESET_BIND) $(DMRS_RESET_TB) +vectors=$(DMRS_RESET_BUILD)/$*/vectors/phase2) \
	  > $(DMRS_RESET_BUILD)/$*/reset.log 2>&1 \
	  || { tail -n 40 $(DMRS_RESET_BUILD)/$*/reset.log; echo "error: the $* build failed the reset test" >&2; exit 1; }
	@grep -qE $(DMRS_RESET_SUMMARY) $(DMRS_RESET_BUILD)/$*/reset.log \
	  || { tail -n 40 $(DMRS_RESET_BUILD)/$*/reset.log; echo "error: the $* build gave no passing summary" >&2; exit 1; }
	@grep -E '^(nks_dmrs reset test|.*: E0 at)' $(DMRS_RESET_BUILD)/$*/reset.log
