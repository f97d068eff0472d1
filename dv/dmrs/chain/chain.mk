# chain testbench, the estimator feeding the engine and the detector, run from the repository root

BUILD ?= build
DMRS_CHAIN_BUILD := $(BUILD)/dmrs-chain
DMRS_CHAIN_CORES := $(shell nproc 2> /dev/null || echo 1)
DMRS_CHAIN_JOBS ?= $(DMRS_CHAIN_CORES)
DMRS_CHAIN_TEST_JOBS ?= $(DMRS_CHAIN_CORES)
DMRS_CHAIN_TOP ?= nks_dmrs_chain_tb
DMRS_CHAIN_CXXFLAGS ?= -std=c++17
DMRS_CHAIN_OPT_FAST ?= -O1
DMRS_CHAIN_OPT_SLOW ?= -O0
DMRS_CHAIN_TIMEOUT ?= 300
DMRS_CHAIN_EXTRA_FLAGS ?=
DMRS_CHAIN_TESTS ?= dv/dmrs/chain/tests.list
VERILATOR ?= verilator
CXX ?= g++

include tools/tools.mk

# both simulator builds share the jobs budget
.NOTPARALLEL:

DMRS_CHAIN_BUILDS := large small
DMRS_CHAIN_DEFINES_small := -DNKS_BUILD_SMALL

# The RAM wrapper and its macro model are in all three lists, so they are taken
# from the detector's list only. The define of the small build is passed once.
DMRS_CHAIN_SHARED := rtl/nks_ram_1r1w.sv rtl/models/fakeregfile_64x64.sv
DMRS_CHAIN_LISTS = rtl/nks_$(1).f rtl/nks_qrd_$(1).f rtl/nks_dmrs_$(1).f
DMRS_CHAIN_RTL = $(filter-out +% -%,$(shell cat rtl/nks_$(1).f 2> /dev/null)) \
  $(filter-out +% -% $(DMRS_CHAIN_SHARED),$(shell cat rtl/nks_qrd_$(1).f 2> /dev/null)) \
  $(filter-out +% -% $(DMRS_CHAIN_SHARED),$(shell cat rtl/nks_dmrs_$(1).f 2> /dev/null)) \
  dv/dmrs/chain/nks_dmrs_chain_tb.sv

# The stimulus of the estimator's and of the engine's chain testbench is
# compiled through a file of its own each, because both sources share one name.
DMRS_CHAIN_SOURCES := dv/dmrs/chain/main.cpp dv/dmrs/chain/bench.cpp dv/dmrs/chain/host.cpp \
  dv/dmrs/chain/tests.cpp dv/dmrs/chain/estimator_stimulus.cpp dv/dmrs/chain/engine_stimulus.cpp \
  dv/dmrs/model/nks_dmrs_model.cpp dv/qrd/model/nks_qrd_model.cpp dv/model/nks_model.cpp
DMRS_CHAIN_HEADERS := dv/dmrs/chain/bench.h dv/dmrs/chain/host.h dv/dmrs/chain/tests.h \
  dv/dmrs/tb/stimulus.h dv/dmrs/tb/stimulus.cpp dv/chain/stimulus.h dv/chain/stimulus.cpp \
  dv/dmrs/model/nks_dmrs_model.h dv/qrd/model/nks_qrd_model.h dv/model/nks_model.h
DMRS_CHAIN_INCLUDES := -I$(CURDIR)/dv -I$(CURDIR)/dv/dmrs/chain -I$(CURDIR)/dv/dmrs/model \
  -I$(CURDIR)/dv/qrd/model -I$(CURDIR)/dv/model

# the set-up code of the generated model runs once, so it is compiled at -O0
# to keep the build short, and never with -march=native
dmrs_chain_flags = --cc --exe --build -j $(DMRS_CHAIN_JOBS) --output-groups 0 --top-module $(DMRS_CHAIN_TOP) \
  --prefix Vnks_dmrs_chain_tb --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  $(DMRS_CHAIN_EXTRA_FLAGS) -CFLAGS "$(DMRS_CHAIN_CXXFLAGS) $(DMRS_CHAIN_INCLUDES) $(DMRS_CHAIN_DEFINES_$(1))" \
  -MAKEFLAGS "OPT_FAST=$(DMRS_CHAIN_OPT_FAST) OPT_SLOW=$(DMRS_CHAIN_OPT_SLOW) OPT_GLOBAL=-O2" \
  $(DMRS_CHAIN_DEFINES_$(1)) $(call DMRS_CHAIN_RTL,$(1)) $(abspath $(DMRS_CHAIN_SOURCES)) -o Vnks_dmrs_chain_tb

dmrs_chain_need_tools = for program in $(1); do \
	  command -v $$program > /dev/null || { echo "error: $$program is not on PATH" >&2; exit 1; }; \
	done

.PHONY: dmrs-chain-test dmrs-chain-test-verilator dmrs-chain-test-simulator dmrs-chain-build
.PHONY: $(addprefix dmrs-chain-test-verilator-,$(DMRS_CHAIN_BUILDS))
.PHONY: $(addprefix dmrs-chain-test-simulator-,$(DMRS_CHAIN_BUILDS))

dmrs-chain-test: dmrs-chain-test-verilator dmrs-chain-test-simulator

dmrs-chain-test-verilator: $(addprefix dmrs-chain-test-verilator-,$(DMRS_CHAIN_BUILDS))

dmrs-chain-test-simulator: $(addprefix dmrs-chain-test-simulator-,$(DMRS_CHAIN_BUILDS))

dmrs-chain-build: $(foreach build,$(DMRS_CHAIN_BUILDS),$(DMRS_CHAIN_BUILD)/verilator-$(build)/Vnks_dmrs_chain_tb \
  $(DMRS_CHAIN_BUILD)/simulator-$(build)/Vnks_dmrs_chain_tb)

.SECONDEXPANSION:

$(DMRS_CHAIN_BUILD)/verilator-%/Vnks_dmrs_chain_tb: $$(call DMRS_CHAIN_LISTS,$$*) $$(call DMRS_CHAIN_RTL,$$*) \
  $(DMRS_CHAIN_SOURCES) $(DMRS_CHAIN_HEADERS)
	@$(call dmrs_chain_need_tools,$(VERILATOR) $(CXX))
	@mkdir -p $(@D)
	$(VERILATOR) $(call dmrs_chain_flags,$*) -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

$(DMRS_CHAIN_BUILD)/simulator-%/Vnks_dmrs_chain_tb: $$(call DMRS_CHAIN_LISTS,$$*) $$(call DMRS_CHAIN_RTL,$$*) \
  $(DMRS_CHAIN_SOURCES) $(DMRS_CHAIN_HEADERS)
	@$(call dmrs_chain_need_tools,$(firstword $(SIM_VERILATE)) $(CXX))
	@mkdir -p $(@D)
	$(SIM_VERILATE) $(call dmrs_chain_flags,$*) -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# the detector's runner reads the list, which needs no case folder
$(addprefix dmrs-chain-test-verilator-,$(DMRS_CHAIN_BUILDS)): dmrs-chain-test-verilator-%: \
  $(DMRS_CHAIN_BUILD)/verilator-%/Vnks_dmrs_chain_tb $(DMRS_CHAIN_TESTS)
	TEST_JOBS=$(DMRS_CHAIN_TEST_JOBS) dv/tests/run_tests.sh $< $* verilator $(DMRS_CHAIN_TESTS) \
	  $(DMRS_CHAIN_BUILD) $(DMRS_CHAIN_BUILD)/logs/verilator-$* $(DMRS_CHAIN_TIMEOUT)

$(addprefix dmrs-chain-test-simulator-,$(DMRS_CHAIN_BUILDS)): dmrs-chain-test-simulator-%: \
  $(DMRS_CHAIN_BUILD)/simulator-%/Vnks_dmrs_chain_tb $(DMRS_CHAIN_TESTS)
	TEST_JOBS=$(DMRS_CHAIN_TEST_JOBS) dv/tests/run_tests.sh $< $* simulator $(DMRS_CHAIN_TESTS) \
	  $(DMRS_CHAIN_BUILD) $(DMRS_CHAIN_BUILD)/logs/simulator-$* $(DMRS_CHAIN_TIMEOUT)
