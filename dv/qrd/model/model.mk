# the engine's reference model selftest, its channel cases and the rsqrt unit testbench, run from the repository root

ifndef SIM_VERILATE
include tools/tools.mk
endif

BUILD ?= build
QRD_MODEL_BUILD ?= $(BUILD)/qrd-model
QRD_CASES_DIR ?= $(BUILD)/qrd-cases
QRD_MODEL_CXX ?= g++
QRD_MODEL_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra
QRD_PYTHON ?= python3
VERILATOR ?= verilator
QRD_RSQRT_JOBS ?= 2
QRD_RSQRT_SEED ?= 1
QRD_RSQRT_COVERAGE ?=

QRD_MODEL_SOURCES := dv/qrd/model/nks_qrd_model.cpp dv/qrd/model/qrd_cases.cpp
QRD_MODEL_HEADERS := dv/qrd/model/nks_qrd_model.h dv/qrd/model/qrd_cases.h
QRD_CASE_LIST := dv/tests/cases/qrd_channels.list
QRD_CASE_GENERATOR := dv/qrd/gen/make_qrd_cases.py
QRD_SEED_SCRIPT := dv/qrd/gen/seed_table.py
QRD_PACKAGE := rtl/nks_qrd_pkg.sv

QRD_RSQRT_RTL := $(QRD_PACKAGE) rtl/nks_qrd_rsqrt.sv
QRD_RSQRT_TB := dv/qrd/rsqrt/rsqrt_harness.sv
QRD_RSQRT_CPP := dv/qrd/rsqrt/rsqrt_tb.cpp dv/qrd/model/nks_qrd_model.cpp
QRD_RSQRT_FLAGS = --cc --exe --build -j $(QRD_RSQRT_JOBS) --top-module rsqrt_harness rtl/lint.vlt --assert --x-assign unique \
  --x-initial unique -Wall -Wno-fatal -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/qrd/model" \
  $(QRD_RSQRT_RTL) $(QRD_RSQRT_TB) $(abspath $(QRD_RSQRT_CPP)) -o rsqrt_tb

.PHONY: qrd-model-test qrd-rsqrt-test qrd-cases

# channel cases
qrd-cases: $(QRD_CASES_DIR)/stamp

$(QRD_CASES_DIR)/stamp: $(QRD_CASE_LIST) $(QRD_CASE_GENERATOR)
	@mkdir -p $(QRD_CASES_DIR)
	rm -f $(QRD_CASES_DIR)/*.cases
	$(QRD_PYTHON) $(QRD_CASE_GENERATOR) --list $(QRD_CASE_LIST) --out $(QRD_CASES_DIR)
	touch $@

# model selftest
$(QRD_MODEL_BUILD)/model_selftest: dv/qrd/model/model_selftest.cpp $(QRD_MODEL_SOURCES) $(QRD_MODEL_HEADERS)
	@mkdir -p $(QRD_MODEL_BUILD)
	$(QRD_MODEL_CXX) $(QRD_MODEL_CXXFLAGS) -Idv/qrd/model -o $@ dv/qrd/model/model_selftest.cpp $(QRD_MODEL_SOURCES)

qrd-model-test: $(QRD_MODEL_BUILD)/model_selftest $(QRD_CASES_DIR)/stamp
	$(QRD_PYTHON) $(QRD_SEED_SCRIPT) --check $(QRD_PACKAGE)
	@set -- ; for file in $(QRD_CASES_DIR)/*.cases; do set -- "$$@" --cases "$$file"; done; \
	  echo "$(QRD_MODEL_BUILD)/model_selftest $$*"; \
	  $(QRD_MODEL_BUILD)/model_selftest "$$@" 2>&1 | tee $(QRD_MODEL_BUILD)/model_selftest.log

# rsqrt unit, under Verilator with line coverage and under the simulator of record
rtl/nks_qrd_rsqrt.sv:
	@echo "error: rtl/nks_qrd_rsqrt.sv is missing, so the rsqrt testbench cannot run" >&2
	@exit 1

$(QRD_MODEL_BUILD)/rsqrt-verilator/rsqrt_tb: rtl/lint.vlt $(QRD_RSQRT_RTL) $(QRD_RSQRT_TB) $(QRD_RSQRT_CPP) dv/qrd/model/nks_qrd_model.h
	@command -v $(VERILATOR) > /dev/null || { echo "error: $(VERILATOR) is not on PATH" >&2; exit 1; }
	@mkdir -p $(@D)
	$(VERILATOR) $(QRD_RSQRT_FLAGS) --coverage-line --Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

$(QRD_MODEL_BUILD)/rsqrt-simulator/rsqrt_tb: rtl/lint.vlt $(QRD_RSQRT_RTL) $(QRD_RSQRT_TB) $(QRD_RSQRT_CPP) dv/qrd/model/nks_qrd_model.h
	@command -v $(firstword $(SIM_VERILATE)) > /dev/null || { echo "error: $(firstword $(SIM_VERILATE)) is not on PATH" >&2; exit 1; }
	@mkdir -p $(@D)
	$(SIM_VERILATE) $(QRD_RSQRT_FLAGS) --Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

qrd-rsqrt-test: $(QRD_MODEL_BUILD)/rsqrt-verilator/rsqrt_tb $(QRD_MODEL_BUILD)/rsqrt-simulator/rsqrt_tb
	@status=0; \
	for kind in verilator simulator; do \
	  log=$(QRD_MODEL_BUILD)/rsqrt-$$kind.log; \
	  run=0; \
	  $(QRD_MODEL_BUILD)/rsqrt-$$kind/rsqrt_tb +seed=$(QRD_RSQRT_SEED) +verilator+rand+reset+2 \
	    $(if $(QRD_RSQRT_COVERAGE),$$([ $$kind = verilator ] && echo +coverage=$(QRD_RSQRT_COVERAGE))) \
	    > $$log 2>&1 || run=$$?; \
	  line=$$(tail -n 1 $$log); \
	  echo "rsqrt $$kind: $$line"; \
	  case "$$line" in \
	    *" passed, 0 failed") [ $$run -eq 0 ] || status=1;; \
	    *) tail -n 25 $$log; status=1;; \
	  esac; \
	done; \
	exit $$status
