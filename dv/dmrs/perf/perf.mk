# precision and chain BER runs of the estimator on the reference models, outside CI

BUILD ?= build
DMRS_PERF_BUILD := $(BUILD)/dmrs-perf
DMRS_PERF_CXX ?= g++
DMRS_PERF_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra -pthread
DMRS_PERF_JOBS ?= 3
DMRS_PERF_TOOL := $(DMRS_PERF_BUILD)/dmrs_perf

DMRS_PERF_SOURCES := dv/dmrs/perf/dmrs_perf_main.cpp dv/dmrs/perf/dmrs_perf_common.cpp dv/dmrs/perf/dmrs_perf_nmse.cpp \
  dv/dmrs/perf/dmrs_perf_ber.cpp dv/dmrs/model/nks_dmrs_model.cpp dv/dmrs/tb/stimulus.cpp \
  dv/qrd/perf/qrd_perf_common.cpp dv/qrd/model/nks_qrd_model.cpp dv/model/nks_model.cpp
DMRS_PERF_HEADERS := dv/dmrs/perf/dmrs_perf.h dv/dmrs/model/nks_dmrs_model.h dv/dmrs/tb/stimulus.h \
  dv/qrd/perf/qrd_perf.h dv/qrd/model/nks_qrd_model.h dv/model/nks_model.h
DMRS_PERF_INCLUDES := -Idv/dmrs/perf -Idv/dmrs/model -Idv/dmrs/tb -Idv/qrd/perf -Idv/qrd/model -Idv/model

# QUICK=1 runs a small share of each point to try the flow, and its figures are not results
DMRS_PERF_SIZE := $(if $(filter 1,$(QUICK)),--quick)
DMRS_PERF_SUFFIX := $(if $(filter 1,$(QUICK)),-quick)
dmrs_perf_run = $(DMRS_PERF_TOOL) $(1) --jobs $(DMRS_PERF_JOBS) $(DMRS_PERF_SIZE) \
  --out $(DMRS_PERF_BUILD)/$(1)$(DMRS_PERF_SUFFIX).txt

.PHONY: perf-dmrs perf-dmrs-ber

perf-dmrs: $(DMRS_PERF_TOOL)
	$(call dmrs_perf_run,nmse)

perf-dmrs-ber: $(DMRS_PERF_TOOL)
	$(call dmrs_perf_run,ber)

$(DMRS_PERF_TOOL): $(DMRS_PERF_SOURCES) $(DMRS_PERF_HEADERS)
	@mkdir -p $(@D)
	$(DMRS_PERF_CXX) $(DMRS_PERF_CXXFLAGS) $(DMRS_PERF_INCLUDES) -o $@ $(DMRS_PERF_SOURCES)
