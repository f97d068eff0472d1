# top-level testbench of the preprocessing engine, run from the repository root

BUILD ?= build
QRD_DV_BUILD := $(BUILD)/qrd-dv
QRD_CORES := $(shell nproc 2> /dev/null || echo 1)
QRD_JOBS ?= $(QRD_CORES)
QRD_TEST_JOBS ?= $(QRD_CORES)
QRD_TOP ?= nks_qrd_top
QRD_CXXFLAGS ?= -std=c++17
QRD_OPT_FAST ?= -O1
QRD_OPT_SLOW ?= -O0
QRD_TIMEOUT ?= 300
QRD_EXTRA_FLAGS ?=
QRD_TESTS ?= dv/qrd/tests/tests.list
VERILATOR ?= verilator

include tools/tools.mk

# both simulator builds share the jobs budget
.NOTPARALLEL:

QRD_BUILDS := large small
QRD_FILELIST_large ?= rtl/nks_qrd_large.f
QRD_FILELIST_small ?= rtl/nks_qrd_small.f
QRD_DEFINES_small := -DNKS_BUILD_SMALL
QRD_RTL = $(filter-out +% -%,$(shell cat $(QRD_FILELIST_$(1)) 2> /dev/null))

QRD_SOURCES := dv/qrd/tb/main.cpp dv/qrd/tb/bench.cpp dv/qrd/tb/stimulus.cpp dv/qrd/tests/common.cpp \
  dv/qrd/tests/tests.cpp dv/qrd/tests/tests_directed.cpp dv/qrd/tests/tests_cases.cpp dv/qrd/model/nks_qrd_model.cpp \
  dv/qrd/model/qrd_cases.cpp
QRD_HEADERS := dv/qrd/tb/bench.h dv/qrd/tb/stimulus.h dv/qrd/tests/common.h dv/qrd/tests/tests.h \
  dv/qrd/model/nks_qrd_model.h dv/qrd/model/qrd_cases.h
QRD_COVERAGE_FLAGS := --coverage-line --coverage-user

# the engine's properties as concurrent assertions, in both models
QRD_PROPERTY_BINDS ?= formal/nks_qrd_props_bind.sv

# cover points of the test plan, bound into the Verilator models only
QRD_COVER_BINDS := dv/coverage/nks_qrd_cover_top.sv dv/coverage/nks_qrd_cover_load.sv \
  dv/coverage/nks_qrd_cover_step.sv dv/coverage/nks_qrd_cover_form.sv dv/coverage/nks_qrd_cover_ring.sv \
  dv/coverage/nks_qrd_cover_apply.sv dv/coverage/nks_qrd_cover_out.sv

# channel cases, written by the model's make fragment
QRD_CASES_DIR ?= $(BUILD)/qrd-cases
QRD_CASE_INPUTS := dv/tests/cases/qrd_channels.list dv/qrd/gen/make_qrd_cases.py

# coverage data of the default test list, for the coverage report
QRD_COVERAGE_DATA := $(QRD_DV_BUILD)/coverage
QRD_COVERAGE = $(if $(filter dv/qrd/tests/tests.list,$(QRD_TESTS)),$(QRD_COVERAGE_DATA)/$(1))

QRD_OBJCACHE ?= $(shell command -v ccache 2> /dev/null)
ifneq ($(QRD_OBJCACHE),)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# the set-up code of the generated model runs once, so it is compiled at -O0
# to keep the build short, and never with -march=native
qrd_flags = --cc --exe --build -j $(QRD_JOBS) --output-groups 0 --top-module $(QRD_TOP) --prefix Vnks_qrd_top \
  --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style $(QRD_EXTRA_FLAGS) \
  -CFLAGS "$(QRD_CXXFLAGS) -I$(CURDIR)/dv/qrd/tb -I$(CURDIR)/dv/qrd/tests -I$(CURDIR)/dv/qrd/model \
  $(QRD_DEFINES_$(1))" \
  -MAKEFLAGS "OPT_FAST=$(QRD_OPT_FAST) OPT_SLOW=$(QRD_OPT_SLOW) OPT_GLOBAL=-O2 OBJCACHE=$(QRD_OBJCACHE)" \
  -f $(QRD_FILELIST_$(1)) $(QRD_DEFINES_$(1)) $(2) $(abspath $(QRD_SOURCES)) -o Vnks_qrd_top

qrd_need_tools = for program in $(1); do \
	  command -v $$program > /dev/null || { echo "error: $$program is not on PATH" >&2; exit 1; }; \
	done

.PHONY: qrd-test qrd-test-verilator qrd-test-simulator qrd-dv-build
.PHONY: $(addprefix qrd-test-verilator-,$(QRD_BUILDS)) $(addprefix qrd-test-simulator-,$(QRD_BUILDS))
.PHONY: $(addprefix qrd-reset-event-,$(QRD_BUILDS))

qrd-test: qrd-test-verilator qrd-test-simulator qrd-reset-event-large qrd-reset-event-small

qrd-test-verilator: $(addprefix qrd-test-verilator-,$(QRD_BUILDS))

qrd-test-simulator: $(addprefix qrd-test-simulator-,$(QRD_BUILDS))

qrd-dv-build: $(foreach build,$(QRD_BUILDS),$(QRD_DV_BUILD)/verilator-$(build)/Vnks_qrd_top \
  $(QRD_DV_BUILD)/simulator-$(build)/Vnks_qrd_top)

.SECONDEXPANSION:

$(QRD_DV_BUILD)/verilator-%/Vnks_qrd_top: $$(QRD_FILELIST_$$*) $$(call QRD_RTL,$$*) $(QRD_COVER_BINDS) $(QRD_SOURCES) \
  $(QRD_HEADERS) $(QRD_PROPERTY_BINDS)
	@$(call qrd_need_tools,$(VERILATOR) g++)
	@mkdir -p $(@D)
	$(VERILATOR) $(call qrd_flags,$*,$(QRD_COVERAGE_FLAGS) $(QRD_COVER_BINDS) $(QRD_PROPERTY_BINDS)) -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

$(QRD_DV_BUILD)/simulator-%/Vnks_qrd_top: $$(QRD_FILELIST_$$*) $$(call QRD_RTL,$$*) $(QRD_SOURCES) $(QRD_HEADERS) \
  $(QRD_PROPERTY_BINDS)
	@$(call qrd_need_tools,$(firstword $(SIM_VERILATE)) g++)
	@mkdir -p $(@D)
	$(SIM_VERILATE) $(call qrd_flags,$*,$(QRD_PROPERTY_BINDS)) -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

$(QRD_CASES_DIR)/stamp: $(QRD_CASE_INPUTS)
	$(MAKE) -f dv/qrd/model/model.mk qrd-cases BUILD=$(BUILD) QRD_CASES_DIR=$(QRD_CASES_DIR)

# the detector's runner reads the list
$(addprefix qrd-test-verilator-,$(QRD_BUILDS)): qrd-test-verilator-%: $(QRD_DV_BUILD)/verilator-%/Vnks_qrd_top \
  $(QRD_CASES_DIR)/stamp $(QRD_TESTS)
	TEST_JOBS=$(QRD_TEST_JOBS) dv/tests/run_tests.sh $< $* verilator $(QRD_TESTS) $(QRD_CASES_DIR) \
	  $(QRD_DV_BUILD)/logs/verilator-$* $(QRD_TIMEOUT) $(call QRD_COVERAGE,$*)

$(addprefix qrd-test-simulator-,$(QRD_BUILDS)): qrd-test-simulator-%: $(QRD_DV_BUILD)/simulator-%/Vnks_qrd_top \
  $(QRD_CASES_DIR)/stamp $(QRD_TESTS)
	TEST_JOBS=$(QRD_TEST_JOBS) dv/tests/run_tests.sh $< $* simulator $(QRD_TESTS) $(QRD_CASES_DIR) \
	  $(QRD_DV_BUILD)/logs/simulator-$* $(QRD_TIMEOUT)

# stopped-clock resets in the event-driven simulator, with the RTL's assertions and the bound properties
QRD_RESET_BUILD := $(BUILD)/qrd-reset
QRD_RESET_SEED ?= 1
QRD_RESET_CONTEXTS ?= 3
QRD_RESET_TB := dv/qrd/reset/nks_qrd_reset_tb.sv
QRD_RESET_SOURCES := dv/qrd/reset/qrd_reset_vectors.cpp dv/qrd/tb/stimulus.cpp dv/qrd/model/nks_qrd_model.cpp
QRD_RESET_HEADERS := dv/qrd/tb/stimulus.h dv/qrd/model/nks_qrd_model.h

# the testbench reads exactly four phases
QRD_RESET_PHASES := 4

$(QRD_RESET_BUILD)/%/qrd_reset_vectors: $(QRD_RESET_SOURCES) $(QRD_RESET_HEADERS)
	@$(call qrd_need_tools,g++)
	@mkdir -p $(@D)
	g++ $(QRD_CXXFLAGS) -O1 -Wall $(QRD_DEFINES_$*) -Idv/qrd/model -Idv/qrd/tb $(QRD_RESET_SOURCES) -o $@

$(addprefix qrd-reset-event-,$(QRD_BUILDS)): qrd-reset-event-%: $(QRD_RESET_BUILD)/%/qrd_reset_vectors $(QRD_RESET_TB) \
  $(QRD_PROPERTY_BINDS) $$(QRD_FILELIST_$$*) $$(call QRD_RTL,$$*)
	@$(call qrd_need_tools,$(firstword $(SIM_RUN)))
	@[ -n "$(strip $(QRD_PROPERTY_BINDS))" ] || { echo "error: no bind file for the engine's properties" >&2; exit 1; }
	@rm -rf $(QRD_RESET_BUILD)/$*/stimulus
	@mkdir -p $(QRD_RESET_BUILD)/$*/stimulus
	$< $(QRD_RESET_BUILD)/$*/stimulus $(QRD_RESET_SEED) $(QRD_RESET_PHASES) $(QRD_RESET_CONTEXTS)
	$(call sim_tb_run,nks_qrd_reset_tb,$(QRD_RESET_BUILD)/$*/cache,$(QRD_RESET_SEED),-f $(QRD_FILELIST_$*) \
	  $(QRD_PROPERTY_BINDS) $(QRD_RESET_TB) +vectors=$(QRD_RESET_BUILD)/$*/stimulus) > $(QRD_RESET_BUILD)/$*/run.log 2>&1 \
	  || { tail -n 60 $(QRD_RESET_BUILD)/$*/run.log; echo "error: the $* build failed the reset event test" >&2; exit 1; }
	@grep -Eq '^reset event test: 5 resets, [0-9]+ beats checked, [0-9]+ checks, 0 errors$$' $(QRD_RESET_BUILD)/$*/run.log \
	  || { tail -n 60 $(QRD_RESET_BUILD)/$*/run.log; echo "error: the $* build's reset event log has no passing summary" >&2; \
	  exit 1; }
	@grep -E '^(power-up|reset after|phase|reset event test)' $(QRD_RESET_BUILD)/$*/run.log
