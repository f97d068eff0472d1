# detection-quality runs of the preprocessing engine on the reference models, outside CI

BUILD ?= build
QRD_PERF_BUILD := $(BUILD)/qrd-perf
QRD_PERF_CXX ?= g++
QRD_PERF_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra -pthread
QRD_PERF_JOBS ?= $(shell nproc 2> /dev/null || echo 1)
QRD_PERF_TOOL := $(QRD_PERF_BUILD)/qrd_perf

QRD_PERF_SOURCES := dv/qrd/perf/qrd_perf_main.cpp dv/qrd/perf/qrd_perf_common.cpp dv/qrd/perf/qrd_perf_nmse.cpp \
  dv/qrd/perf/qrd_perf_ber.cpp dv/qrd/perf/qrd_perf_llr.cpp dv/qrd/model/nks_qrd_model.cpp dv/model/nks_model.cpp
QRD_PERF_HEADERS := dv/qrd/perf/qrd_perf.h dv/qrd/model/nks_qrd_model.h dv/model/nks_model.h

# QUICK=1 runs a few hundred contexts a point to try the flow, and its figures are not results
QRD_PERF_SIZE := $(if $(filter 1,$(QUICK)),--quick)
QRD_PERF_SUFFIX := $(if $(filter 1,$(QUICK)),-quick)
qrd_perf_run = $(QRD_PERF_TOOL) $(1) --jobs $(QRD_PERF_JOBS) $(QRD_PERF_SIZE) --out $(QRD_PERF_BUILD)/$(1)$(QRD_PERF_SUFFIX).txt

.PHONY: perf-qrd perf-qrd-ber perf-qrd-llr

perf-qrd: $(QRD_PERF_TOOL)
	$(call qrd_perf_run,nmse)

perf-qrd-ber: $(QRD_PERF_TOOL)
	$(call qrd_perf_run,ber)

perf-qrd-llr: $(QRD_PERF_TOOL)
	$(call qrd_perf_run,llr)

$(QRD_PERF_TOOL): $(QRD_PERF_SOURCES) $(QRD_PERF_HEADERS)
	@mkdir -p $(@D)
	$(QRD_PERF_CXX) $(QRD_PERF_CXXFLAGS) -Idv/qrd/perf -Idv/qrd/model -Idv/model -o $@ $(QRD_PERF_SOURCES)
