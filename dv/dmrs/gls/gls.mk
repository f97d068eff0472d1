# gate-level test of the estimator's small-build netlist, run outside CI

BUILD ?= build
ifndef gls_run
include tools/tools.mk
endif

GLS_DMRS_BUILD = $(BUILD)/gls-dmrs
GLS_DMRS_NETLIST = $(BUILD)/synth-dmrs-small/nks_dmrs_top.v
GLS_DMRS_SEEDS ?= 7 21 42
GLS_DMRS_JOBS ?= 16
GLS_DMRS_SOURCES := dv/dmrs/gls/dmrs_gls_vectors.cpp dv/dmrs/tb/stimulus.cpp dv/dmrs/model/nks_dmrs_model.cpp
GLS_DMRS_HEADERS := dv/dmrs/tb/stimulus.h dv/dmrs/model/nks_dmrs_model.h
GLS_DMRS_PHASE = '^phase $(1): ([0-9]+) of \1 channel beats, ([0-9]+) of \2 report beats$$'
GLS_DMRS_SUMMARY := $(call GLS_DMRS_PHASE,1) $(call GLS_DMRS_PHASE,3) \
  '^phase 2: [0-9]+ of [0-9]+ channel beats, [0-9]+ of [0-9]+ report beats, [0-9]+ of [0-9]+ sample beats before the reset$$' \
  '^first reset: E0 at edge ' '^second reset: E0 at edge ' \
  '^control outputs unknown at 0 sampled edges after the first release$$' \
  '^gate-level test seed [0-9]+: [1-9][0-9]* channel and [1-9][0-9]* report beats checked, [0-9]+ checks, 0 errors, [0-9]+ cycles$$'

.PHONY: gls-dmrs
gls-dmrs: $(GLS_DMRS_NETLIST) dv/dmrs/gls/nks_dmrs_gls_tb.sv $(GLS_DMRS_SOURCES) $(GLS_DMRS_HEADERS)
	@for program in g++ $(firstword $(SIM_RUN)); do \
	  command -v $$program > /dev/null || { echo "error: $$program is not on PATH" >&2; exit 1; }; \
	done
	@[ -f "$(GLS_CELLS)/empty.v" ] || { echo "error: no cell models in $(GLS_CELLS)" >&2; exit 1; }
	@mkdir -p $(GLS_DMRS_BUILD)
	g++ -std=c++17 -O1 -DNKS_BUILD_SMALL -Idv/dmrs/model -Idv/dmrs/tb $(GLS_DMRS_SOURCES) \
	  -o $(GLS_DMRS_BUILD)/dmrs_gls_vectors
	@for seed in $(GLS_DMRS_SEEDS); do \
	  dir=$(GLS_DMRS_BUILD)/seed-$$seed; rm -rf $$dir; mkdir -p $$dir/stimulus; \
	  $(GLS_DMRS_BUILD)/dmrs_gls_vectors $$dir/stimulus $$seed $(GLS_DMRS_JOBS) > $$dir/vectors.log \
	    || { cat $$dir/vectors.log; echo "error: no stimulus for seed $$seed" >&2; exit 1; }; \
	  sed 's|^.*/stimulus/||' $$dir/vectors.log; \
	  start=$$(date +%s); \
	  $(call gls_run,nks_dmrs_gls_tb,$(GLS_DMRS_BUILD),dv/dmrs/gls/nks_dmrs_gls_tb.sv $<,\
	    +vectors=$$dir/stimulus +seed=$$seed) > $$dir/gls.log 2>&1 \
	    || { tail -n 30 $$dir/gls.log; echo "error: the estimator's gate-level test failed with seed $$seed" >&2; \
	      exit 1; }; \
	  for pattern in $(GLS_DMRS_SUMMARY); do \
	    grep -qE "$$pattern" $$dir/gls.log \
	      || { tail -n 30 $$dir/gls.log; echo "error: seed $$seed gave no line matching $$pattern" >&2; exit 1; }; \
	  done; \
	  grep -E '^(seed|control|phase|first reset|second reset|irq|payload|prdata|gate-level test)' $$dir/gls.log; \
	  echo "seed $$seed took $$(( $$(date +%s) - start )) s"; \
	done
