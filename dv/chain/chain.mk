# chain testbench, the engine feeding the detector, run from the repository root

BUILD ?= build
CHAIN_BUILD := $(BUILD)/chain
CHAIN_CORES := $(shell nproc 2> /dev/null || echo 1)
CHAIN_JOBS ?= $(CHAIN_CORES)
CHAIN_TEST_JOBS ?= $(CHAIN_CORES)
CHAIN_TOP ?= nks_chain_tb
CHAIN_CXXFLAGS ?= -std=c++17
CHAIN_OPT_FAST ?= -O1
CHAIN_OPT_SLOW ?= -O0
CHAIN_TIMEOUT ?= 300
CHAIN_EXTRA_FLAGS ?=
CHAIN_TESTS ?= dv/chain/tests.list
VERILATOR ?= verilator

include tools/tools.mk

# both simulator builds share the jobs budget
.NOTPARALLEL:

CHAIN_BUILDS := large small
CHAIN_DEFINES_small := -DNKS_BUILD_SMALL

# Both blocks read the RAM wrapper and its macro model, so they are taken from
# the detector's list only. The define of the small build is passed once, for both.
CHAIN_SHARED := rtl/nks_ram_1r1w.sv rtl/models/fakeregfile_64x64.sv
CHAIN_LISTS = rtl/nks_$(1).f rtl/nks_qrd_$(1).f
CHAIN_RTL = $(filter-out +% -%,$(shell cat rtl/nks_$(1).f 2> /dev/null)) \
  $(filter-out +% -% $(CHAIN_SHARED),$(shell cat rtl/nks_qrd_$(1).f 2> /dev/null)) dv/chain/nks_chain_tb.sv

CHAIN_SOURCES := dv/chain/main.cpp dv/chain/bench.cpp dv/chain/stimulus.cpp dv/chain/tests.cpp \
  dv/qrd/model/nks_qrd_model.cpp dv/model/nks_model.cpp
CHAIN_HEADERS := dv/chain/bench.h dv/chain/stimulus.h dv/chain/tests.h dv/qrd/model/nks_qrd_model.h \
  dv/model/nks_model.h

# the set-up code of the generated model runs once, so it is compiled at -O0
# to keep the build short, and never with -march=native
chain_flags = --cc --exe --build -j $(CHAIN_JOBS) --output-groups 0 --top-module $(CHAIN_TOP) --prefix Vnks_chain_tb \
  --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style $(CHAIN_EXTRA_FLAGS) \
  -CFLAGS "$(CHAIN_CXXFLAGS) -I$(CURDIR)/dv/chain -I$(CURDIR)/dv/qrd/model -I$(CURDIR)/dv/model \
  $(CHAIN_DEFINES_$(1))" \
  -MAKEFLAGS "OPT_FAST=$(CHAIN_OPT_FAST) OPT_SLOW=$(CHAIN_OPT_SLOW) OPT_GLOBAL=-O2" \
  $(CHAIN_DEFINES_$(1)) $(call CHAIN_RTL,$(1)) $(abspath $(CHAIN_SOURCES)) -o Vnks_chain_tb

chain_need_tools = for program in $(1); do \
	  command -v $$program > /dev/null || { echo "error: $$program is not on PATH" >&2; exit 1; }; \
	done

.PHONY: chain-test chain-test-verilator chain-test-simulator chain-build
.PHONY: $(addprefix chain-test-verilator-,$(CHAIN_BUILDS)) $(addprefix chain-test-simulator-,$(CHAIN_BUILDS))

chain-test: chain-test-verilator chain-test-simulator

chain-test-verilator: $(addprefix chain-test-verilator-,$(CHAIN_BUILDS))

chain-test-simulator: $(addprefix chain-test-simulator-,$(CHAIN_BUILDS))

chain-build: $(foreach build,$(CHAIN_BUILDS),$(CHAIN_BUILD)/verilator-$(build)/Vnks_chain_tb \
  $(CHAIN_BUILD)/simulator-$(build)/Vnks_chain_tb)

.SECONDEXPANSION:

$(CHAIN_BUILD)/verilator-%/Vnks_chain_tb: $$(call CHAIN_LISTS,$$*) $$(call CHAIN_RTL,$$*) $(CHAIN_SOURCES) \
  $(CHAIN_HEADERS)
	@$(call chain_need_tools,$(VERILATOR) g++)
	@mkdir -p $(@D)
	$(VERILATOR) $(call chain_flags,$*) -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

$(CHAIN_BUILD)/simulator-%/Vnks_chain_tb: $$(call CHAIN_LISTS,$$*) $$(call CHAIN_RTL,$$*) $(CHAIN_SOURCES) \
  $(CHAIN_HEADERS)
	@$(call chain_need_tools,$(firstword $(SIM_VERILATE)) g++)
	@mkdir -p $(@D)
	$(SIM_VERILATE) $(call chain_flags,$*) -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# the detector's runner reads the list, which needs no case folder
$(addprefix chain-test-verilator-,$(CHAIN_BUILDS)): chain-test-verilator-%: \
  $(CHAIN_BUILD)/verilator-%/Vnks_chain_tb $(CHAIN_TESTS)
	TEST_JOBS=$(CHAIN_TEST_JOBS) dv/tests/run_tests.sh $< $* verilator $(CHAIN_TESTS) $(CHAIN_BUILD) \
	  $(CHAIN_BUILD)/logs/verilator-$* $(CHAIN_TIMEOUT)

$(addprefix chain-test-simulator-,$(CHAIN_BUILDS)): chain-test-simulator-%: \
  $(CHAIN_BUILD)/simulator-%/Vnks_chain_tb $(CHAIN_TESTS)
	TEST_JOBS=$(CHAIN_TEST_JOBS) dv/tests/run_tests.sh $< $* simulator $(CHAIN_TESTS) $(CHAIN_BUILD) \
	  $(CHAIN_BUILD)/logs/simulator-$* $(CHAIN_TIMEOUT)
