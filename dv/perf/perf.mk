# performance figures

BUILD ?= build
PERF_BUILD := $(BUILD)/perf
PERF_PYTHON ?= python3
PERF_CXX ?= g++
PERF_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra
PERF_LARGE := $(BUILD)/dv/verilator-large/Vnks_top
PERF_SMALL := $(BUILD)/dv/verilator-small/Vnks_top
PERF_TOOL := $(PERF_BUILD)/perf_model
PERF_REPORT := $(PERF_PYTHON) dv/perf/perf_report.py
PERF_GENERATOR := dv/perf/perf.mk dv/gen/make_cases.py $(wildcard dv/gen/nks_gen/*.py)

# NumPy's BLAS would otherwise take every core for the ML search
export OPENBLAS_NUM_THREADS := 1

# full runs at SNR per bit in whole dB, 2,000 contexts of 10 vectors each
PERF_BER_SNRS ?= 14 15 16 17 18
PERF_BER_SHAPE := --build large --mods 2,2,2,2 --k 16 --contexts 2000 --vectors 10
PERF_NMSE_VECTORS := --contexts 2000 --vectors 10
PERF_QUICK_VECTORS := --contexts 30 --vectors 10

PERF_BER_OFF := $(foreach snr,$(PERF_BER_SNRS),$(PERF_BUILD)/large-ber-off-$(snr))
PERF_BER_ON := $(foreach snr,$(PERF_BER_SNRS),$(PERF_BUILD)/large-ber-on-$(snr))
PERF_QUICK := $(addprefix $(PERF_BUILD)/,large-quick-off large-quick-on small-quick-nmse large-quick-nmse)

.PHONY: perf perf-ber perf-nmse perf-prune perf-quick perf-floors perf-nmse-model

perf: perf-ber perf-nmse perf-prune

perf-ber: $(foreach stem,$(PERF_BER_OFF),$(stem).case $(stem).dump)
	$(PERF_REPORT) ber --out $(PERF_BUILD)/ber.txt \
	  $(foreach snr,$(PERF_BER_SNRS),--point $(snr) $(PERF_BUILD)/large-ber-off-$(snr).case $(PERF_BUILD)/large-ber-off-$(snr).dump)

perf-nmse: $(PERF_TOOL) $(foreach stem,small-nmse large-nmse,$(PERF_BUILD)/$(stem).case $(PERF_BUILD)/$(stem).dump)
	status=0; \
	{ $(PERF_TOOL) nmse small $(PERF_BUILD)/small-nmse.case $(PERF_BUILD)/small-nmse.dump -30 || status=1; \
	  $(PERF_TOOL) nmse large $(PERF_BUILD)/large-nmse.case $(PERF_BUILD)/large-nmse.dump -30 || status=1; } \
	  > $(PERF_BUILD)/nmse.txt; \
	cat $(PERF_BUILD)/nmse.txt; \
	exit $$status

perf-prune: $(PERF_TOOL) $(foreach stem,$(PERF_BER_OFF) $(PERF_BER_ON),$(stem).case $(stem).dump)
	$(PERF_REPORT) prune --tool $(PERF_TOOL) --out $(PERF_BUILD)/prune.txt \
	  $(foreach snr,$(PERF_BER_SNRS),--point $(snr) $(PERF_BUILD)/large-ber-off-$(snr).case \
	    $(PERF_BUILD)/large-ber-off-$(snr).dump $(PERF_BUILD)/large-ber-on-$(snr).dump)

# model only: every threshold floor for both alpha sets on the pruning-off cases
perf-floors: $(PERF_TOOL) $(addsuffix .case,$(PERF_BER_OFF))
	$(PERF_REPORT) floors --tool $(PERF_TOOL) --out $(PERF_BUILD)/floors.txt \
	  $(foreach snr,$(PERF_BER_SNRS),--point $(snr) $(PERF_BUILD)/large-ber-off-$(snr).case)

# model only: the bit-exact model's LLRs in place of the RTL's, with the error split into its parts
perf-nmse-model: $(PERF_TOOL) $(PERF_BUILD)/small-nmse.case $(PERF_BUILD)/large-nmse.case
	status=0; \
	{ for size in small large; do \
	    $(PERF_TOOL) nmse-model $$size $(PERF_BUILD)/$$size-nmse.case -30 || status=1; \
	    $(PERF_TOOL) nmse-parts $$size $(PERF_BUILD)/$$size-nmse.case || status=1; \
	  done; } > $(PERF_BUILD)/nmse-model.txt; \
	cat $(PERF_BUILD)/nmse-model.txt; \
	exit $$status

# a few hundred vectors each with loose bounds, run by the test target
perf-quick: $(PERF_TOOL) $(foreach stem,$(PERF_QUICK),$(stem).case $(stem).dump)
	$(PERF_REPORT) ber --sanity 1.5 5 --point 14 $(PERF_BUILD)/large-quick-off.case $(PERF_BUILD)/large-quick-off.dump
	$(PERF_REPORT) prune --sanity 3 10 --tool $(PERF_TOOL) \
	  --point 14 $(PERF_BUILD)/large-quick-off.case $(PERF_BUILD)/large-quick-off.dump $(PERF_BUILD)/large-quick-on.dump
	$(PERF_TOOL) nmse small $(PERF_BUILD)/small-quick-nmse.case $(PERF_BUILD)/small-quick-nmse.dump -15
	$(PERF_TOOL) nmse large $(PERF_BUILD)/large-quick-nmse.case $(PERF_BUILD)/large-quick-nmse.dump -15

# cases on fixed seeds, where the on and off sets share channels and noise
$(PERF_BUILD)/large-ber-off-%.case: $(PERF_GENERATOR)
	@mkdir -p $(@D)
	$(PERF_PYTHON) dv/gen/make_cases.py $(PERF_BER_SHAPE) --prune 0 --snr $* --seed 70$* --out $@

$(PERF_BUILD)/large-ber-on-%.case: $(PERF_GENERATOR)
	@mkdir -p $(@D)
	$(PERF_PYTHON) dv/gen/make_cases.py $(PERF_BER_SHAPE) --prune 1 --snr $* --seed 70$* --out $@

$(PERF_BUILD)/small-nmse.case: $(PERF_GENERATOR)
	@mkdir -p $(@D)
	$(PERF_PYTHON) dv/gen/make_cases.py --build small --mods 4,4 --k 8 --snr 30 $(PERF_NMSE_VECTORS) --seed 7201 --out $@

$(PERF_BUILD)/large-nmse.case: $(PERF_GENERATOR)
	@mkdir -p $(@D)
	$(PERF_PYTHON) dv/gen/make_cases.py --build large --mods 3,3,3,3 --k 16 --snr 24 $(PERF_NMSE_VECTORS) --seed 7202 --out $@

$(PERF_BUILD)/large-quick-off.case: $(PERF_GENERATOR)
	@mkdir -p $(@D)
	$(PERF_PYTHON) dv/gen/make_cases.py --build large --mods 2,2,2,2 --k 16 --prune 0 --snr 14 $(PERF_QUICK_VECTORS) --seed 7301 --out $@

$(PERF_BUILD)/large-quick-on.case: $(PERF_GENERATOR)
	@mkdir -p $(@D)
	$(PERF_PYTHON) dv/gen/make_cases.py --build large --mods 2,2,2,2 --k 16 --prune 1 --snr 14 $(PERF_QUICK_VECTORS) --seed 7301 --out $@

$(PERF_BUILD)/small-quick-nmse.case: $(PERF_GENERATOR)
	@mkdir -p $(@D)
	$(PERF_PYTHON) dv/gen/make_cases.py --build small --mods 4,4 --k 8 --snr 30 $(PERF_QUICK_VECTORS) --seed 7302 --out $@

$(PERF_BUILD)/large-quick-nmse.case: $(PERF_GENERATOR)
	@mkdir -p $(@D)
	$(PERF_PYTHON) dv/gen/make_cases.py --build large --mods 3,3,3,3 --k 16 --snr 24 $(PERF_QUICK_VECTORS) --seed 7303 --out $@

# RTL runs through the top-level testbench, which also compares every beat with the model
perf_rtl = $(1) +test=case +seed=5 +case=$(2) +dump=$(3) +cycle_limit=4000000 \
  +verilator+seed+5 +verilator+rand+reset+2 > $(basename $(3)).log 2>&1 \
  || { tail -20 $(basename $(3)).log; rm -f $(3); exit 1; }

$(PERF_BUILD)/large-%.dump: $(PERF_BUILD)/large-%.case $(PERF_LARGE)
	$(call perf_rtl,$(PERF_LARGE),$<,$@)

$(PERF_BUILD)/small-%.dump: $(PERF_BUILD)/small-%.case $(PERF_SMALL)
	$(call perf_rtl,$(PERF_SMALL),$<,$@)

$(PERF_TOOL): dv/perf/perf_model.cpp dv/model/nks_model.cpp dv/model/nks_model.h dv/tb/stimulus.cpp dv/tb/stimulus.h
	@mkdir -p $(@D)
	$(PERF_CXX) $(PERF_CXXFLAGS) -Idv/model -Idv/tb -o $@ dv/perf/perf_model.cpp dv/model/nks_model.cpp dv/tb/stimulus.cpp

# from the Makefile the simulator builds are made by dv/dv.mk, which checks them against their sources
ifndef DV_BUILD
.PHONY: perf-force
$(PERF_LARGE) $(PERF_SMALL): perf-force
	$(MAKE) -f dv/dv.mk BUILD=$(BUILD) $@
endif
