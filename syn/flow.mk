# synthesis, layout, equivalence and the gate-level test, run outside CI

FLOW_BUILDS := large small
# the oldest release of each group, as the platform times the fast corner
FAST_LIBS = $(foreach group,AO INVBUF OA SEQ SIMPLE,\
  $(firstword $(sort $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)_RVT_FF_nldm_*.lib*))))
FLOW_SDC := syn/constraints.sdc
flow_rtl = $(filter-out +% -%,$(shell cat rtl/nks_$(1).f 2> /dev/null))
flow_netlist = $(BUILD)/synth-$(1)/nks_top.v

.PHONY: synth pnr eqcheck gls $(addprefix synth-,$(FLOW_BUILDS)) $(addprefix pnr-,$(FLOW_BUILDS))
.PHONY: $(addprefix eqcheck-,$(FLOW_BUILDS))

synth: $(addprefix synth-,$(FLOW_BUILDS))
pnr: pnr-small
eqcheck: $(addprefix eqcheck-,$(FLOW_BUILDS))

# synthesis at the slow corner, then hold at the fast corner, both with ideal clocks
define flow_synth_rules
$(call flow_netlist,$(1)): rtl/nks_$(1).f $(call flow_rtl,$(1)) $(FLOW_SDC) $(SYNTH_SCRIPT)
	@$$(call need,$(SYNTH) $(PNR) python3)
	@[ -n "$$(SLOW_LIBS)" ] && [ -n "$$(FAST_LIBS)" ] || { echo "error: corner libraries missing in $$(ASAP7_LIB_DIR)" >&2; exit 1; }
	@rm -rf $(BUILD)/synth-$(1)
	@mkdir -p $(BUILD)/synth-$(1)
	$$(call synth_run,$(BUILD)/synth-$(1),rtl/nks_$(1).f,$(FLOW_SDC),$$(SLOW_LIBS) $$(MACRO_LIBS)) \
	  > $(BUILD)/synth-$(1)/synth.log 2>&1 || { tail -n 20 $(BUILD)/synth-$(1)/synth.log; rm -f $$@; exit 1; }
	$$(call hold_run,$$@,$(FLOW_SDC),$$(FAST_LIBS) $$(MACRO_LIBS),$(BUILD)/synth-$(1)) \
	  > $(BUILD)/synth-$(1)/hold.log 2>&1 || { tail -n 20 $(BUILD)/synth-$(1)/hold.log; rm -f $$@; exit 1; }

synth-$(1): $(call flow_netlist,$(1))
	$$(call synth_report,$(BUILD)/synth-$(1),$(1)) | tee $(BUILD)/synth-$(1)/summary.txt
endef
$(foreach build,$(FLOW_BUILDS),$(eval $(call flow_synth_rules,$(build))))

# layout of the synthesized netlist, from scratch on every call
$(addprefix pnr-,$(FLOW_BUILDS)): pnr-%: $(BUILD)/synth-%/nks_top.v syn/config.mk
	@$(call need,$(PNR) python3)
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || { echo "error: FLOW_HOME does not hold the flow" >&2; exit 1; }
	@rm -rf $(BUILD)/pnr-$*
	@mkdir -p $(BUILD)/pnr-$*
	@start=$$(date +%s); status=0; \
	$(call pnr_run,$(BUILD)/pnr-$*,$*,$<) > $(BUILD)/pnr-$*/flow.log 2>&1 || status=$$?; \
	echo "layout of the $* build ended with status $$status after $$(( $$(date +%s) - start )) s" \
	  | tee $(BUILD)/pnr-$*/time.txt; \
	[ $$status -eq 0 ] || { tail -n 30 $(BUILD)/pnr-$*/flow.log; exit 1; }
	$(call pnr_report,$(BUILD)/pnr-$*,$*) | tee $(BUILD)/pnr-$*/summary.txt

# equivalence of RTL and netlist, module by module, the output buffer macro compared at its pins
$(addprefix eqcheck-,$(FLOW_BUILDS)): eqcheck-%: rtl/nks_%.f $(FLOW_SDC)
	@$(call need,$(EQUIV) $(SYNTH) python3)
	$(call equiv_run,$(BUILD)/eqcheck-$*,$<,$(FLOW_SDC),$(SLOW_LIBS) $(MACRO_LIBS))

# small-build netlist from unknown state, reset values and a traffic test against the model
GLS_BUILD = $(BUILD)/gls
GLS_SEED ?= 7
GLS_CONTEXTS ?= 8
GLS_SOURCES := dv/gls/gls_vectors.cpp dv/tb/stimulus.cpp dv/model/nks_model.cpp

gls: $(call flow_netlist,small) dv/gls/nks_gls_tb.sv $(GLS_SOURCES)
	@$(call need,g++ $(firstword $(SIM_RUN)))
	@rm -rf $(GLS_BUILD)/stimulus
	@mkdir -p $(GLS_BUILD)/stimulus
	g++ -std=c++17 -O1 -DNKS_BUILD_SMALL -Idv/model -Idv/tb $(GLS_SOURCES) -o $(GLS_BUILD)/gls_vectors
	$(GLS_BUILD)/gls_vectors $(GLS_BUILD)/stimulus $(GLS_SEED) $(GLS_CONTEXTS)
	$(call gls_run,nks_gls_tb,$(GLS_BUILD),dv/gls/nks_gls_tb.sv $< rtl/models/fakeregfile_64x64.sv,\
	  +vectors=$(GLS_BUILD)/stimulus +seed=$(GLS_SEED)) > $(GLS_BUILD)/gls.log 2>&1 \
	  || { tail -n 30 $(GLS_BUILD)/gls.log; exit 1; }
	@grep -E '^gate-level test seed [0-9]+: ([0-9]+) beats of \1, [0-9]+ checks, 0 errors' $(GLS_BUILD)/gls.log \
	  || { echo "error: the gate-level test gave no passing summary" >&2; tail -n 30 $(GLS_BUILD)/gls.log; exit 1; }
