# synthesis, layout, equivalence and the gate-level test, run outside CI

FLOW_BUILDS := large small
# the oldest release of each group, as the platform times the fast corner
FAST_LIBS = $(foreach group,AO INVBUF OA SEQ SIMPLE,\
  $(firstword $(sort $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_FF_nldm_*.lib*))))
FLOW_SDC := syn/constraints.sdc
flow_rtl = $(filter-out +% -%,$(shell cat rtl/nks_$(1).f 2> /dev/null))
flow_netlist = $(BUILD)/synth-$(1)/nks_top.v

# the preprocessing engine, synthesized and timed as the detector is
QRD_FLOW_BUILDS := qrd-large qrd-small
QRD_FLOW_TOP := nks_qrd_top
qrd_flow_list = rtl/nks_qrd_$(1:qrd-%=%).f

.PHONY: synth pnr eqcheck gls $(addprefix synth-,$(FLOW_BUILDS) $(QRD_FLOW_BUILDS)) $(addprefix pnr-,$(FLOW_BUILDS))
.PHONY: $(addprefix eqcheck-,$(FLOW_BUILDS))

synth: $(addprefix synth-,$(FLOW_BUILDS) $(QRD_FLOW_BUILDS))
pnr: pnr-small
eqcheck: $(addprefix eqcheck-,$(FLOW_BUILDS))

# synthesis at the slow corner, then hold at the fast corner, both with ideal clocks
# arguments: build name, file list, top module
define flow_synth_rules
$(BUILD)/synth-$(1)/$(3).v: $(2) $(filter-out +% -%,$(shell cat $(2) 2> /dev/null)) $(FLOW_SDC) $(SYNTH_SCRIPT)
	@$$(call need,$(SYNTH) $(PNR) python3)
	@[ -n "$$(SLOW_LIBS)" ] && [ -n "$$(FAST_LIBS)" ] || { echo "error: corner libraries missing in $$(ASAP7_LIB_DIR)" >&2; exit 1; }
	@rm -rf $(BUILD)/synth-$(1)
	@mkdir -p $(BUILD)/synth-$(1)
	NKS_TOP=$(3) $$(call synth_run,$(BUILD)/synth-$(1),$(2),$(FLOW_SDC),$$(SLOW_LIBS) $$(MACRO_LIBS)) \
	  > $(BUILD)/synth-$(1)/synth.log 2>&1 || { tail -n 20 $(BUILD)/synth-$(1)/synth.log; rm -f $$@; exit 1; }
	NKS_TOP=$(3) $$(call hold_run,$$@,$(FLOW_SDC),$$(FAST_LIBS) $$(MACRO_LIBS),$(BUILD)/synth-$(1)) \
	  > $(BUILD)/synth-$(1)/hold.log 2>&1 || { tail -n 20 $(BUILD)/synth-$(1)/hold.log; rm -f $$@; exit 1; }

synth-$(1): $(BUILD)/synth-$(1)/$(3).v
	NKS_TOP=$(3) $$(call synth_report,$(BUILD)/synth-$(1),$(1)) | tee $(BUILD)/synth-$(1)/summary.txt
endef
$(foreach build,$(FLOW_BUILDS),$(eval $(call flow_synth_rules,$(build),rtl/nks_$(build).f,nks_top)))
$(foreach build,$(QRD_FLOW_BUILDS),$(eval $(call flow_synth_rules,$(build),$(call qrd_flow_list,$(build)),$(QRD_FLOW_TOP))))

# layout of the synthesized netlist, from scratch on every call
# a PNR_MEMORY_GB of 0 sets no bound
PNR_NETLIST ?=
PNR_TIME_LIMIT ?= 5400
PNR_MEMORY_GB ?= 0
PNR_BOUND = python3 syn/run_bounded.py --time $(PNR_TIME_LIMIT) --memory-gb $(PNR_MEMORY_GB)

$(addprefix pnr-,$(FLOW_BUILDS)): pnr-%: $(or $(PNR_NETLIST),$(BUILD)/synth-%/nks_top.v) syn/config.mk syn/run_bounded.py
	@$(call need,$(PNR) python3)
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || { echo "error: FLOW_HOME does not hold the flow" >&2; exit 1; }
	@rm -rf $(BUILD)/pnr-$*
	@mkdir -p $(BUILD)/pnr-$*
	@status=0; \
	$(PNR_BOUND) --record $(BUILD)/pnr-$*/run.txt -- $(call pnr_run,$(BUILD)/pnr-$*,$*,$<) \
	  > $(BUILD)/pnr-$*/flow.log 2>&1 || status=$$?; \
	echo "layout of the $* build ended with status $$status"; \
	[ $$status -eq 0 ] || tail -n 30 $(BUILD)/pnr-$*/flow.log
	$(call pnr_report,$(BUILD)/pnr-$*,$*) | tee $(BUILD)/pnr-$*/summary.txt

# equivalence of RTL and netlist, module by module, the output buffer macro compared at its pins
$(addprefix eqcheck-,$(FLOW_BUILDS)): eqcheck-%: rtl/nks_%.f $(FLOW_SDC)
	@$(call need,$(EQUIV) $(SYNTH) python3)
	$(call equiv_run,$(BUILD)/eqcheck-$*,$<,$(FLOW_SDC),$(SLOW_LIBS) $(MACRO_LIBS))

# small-build netlist from unknown state: two resets, register accesses and traffic with faults against the model
GLS_BUILD = $(BUILD)/gls
GLS_SEEDS ?= 7 21 42
GLS_CONTEXTS ?= 160
GLS_SOURCES := dv/gls/gls_vectors.cpp dv/tb/stimulus.cpp dv/model/nks_model.cpp
GLS_SUMMARY := '^phase 1: ([0-9]+) beats of \1$$' '^phase 2: [0-9]+ beats of [0-9]+ before the reset$$' \
  '^phase 3: ([0-9]+) beats of \1$$' '^first reset: E0 at edge ' '^second reset: E0 at edge ' \
  '^gate-level test seed [0-9]+: [0-9]+ beats checked, [0-9]+ checks, 0 errors, [0-9]+ cycles$$'

gls: $(call flow_netlist,small) dv/gls/nks_gls_tb.sv $(GLS_SOURCES)
	@$(call need,g++ $(firstword $(SIM_RUN)))
	@mkdir -p $(GLS_BUILD)
	g++ -std=c++17 -O1 -DNKS_BUILD_SMALL -Idv/model -Idv/tb $(GLS_SOURCES) -o $(GLS_BUILD)/gls_vectors
	@for seed in $(GLS_SEEDS); do \
	  dir=$(GLS_BUILD)/seed-$$seed; rm -rf $$dir; mkdir -p $$dir/stimulus; \
	  $(GLS_BUILD)/gls_vectors $$dir/stimulus $$seed $(GLS_CONTEXTS) || exit 1; \
	  start=$$(date +%s); \
	  $(call gls_run,nks_gls_tb,$(GLS_BUILD),dv/gls/nks_gls_tb.sv $< rtl/models/fakeregfile_64x64.sv,\
	    +vectors=$$dir/stimulus +seed=$$seed) > $$dir/gls.log 2>&1 \
	    || { tail -n 30 $$dir/gls.log; echo "error: the gate-level test failed with seed $$seed" >&2; exit 1; }; \
	  for pattern in $(GLS_SUMMARY); do \
	    grep -qE "$$pattern" $$dir/gls.log \
	      || { tail -n 30 $$dir/gls.log; echo "error: seed $$seed gave no line matching $$pattern" >&2; exit 1; }; \
	  done; \
	  grep -E '^(phase|first reset|second reset|LLR payload|gate-level test)' $$dir/gls.log; \
	  echo "seed $$seed took $$(( $$(date +%s) - start )) s"; \
	done
