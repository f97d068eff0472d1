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

# the estimator, synthesized and timed as the engine is
DMRS_FLOW_BUILDS := dmrs-large dmrs-small
DMRS_FLOW_TOP := nks_dmrs_top
dmrs_flow_list = rtl/nks_dmrs_$(1:dmrs-%=%).f

.PHONY: synth pnr eqcheck gls $(addprefix synth-,$(FLOW_BUILDS) $(QRD_FLOW_BUILDS) $(DMRS_FLOW_BUILDS))
.PHONY: $(addprefix pnr-,$(FLOW_BUILDS) $(QRD_FLOW_BUILDS) $(DMRS_FLOW_BUILDS))
.PHONY: $(addprefix eqcheck-,$(FLOW_BUILDS) $(QRD_FLOW_BUILDS) $(DMRS_FLOW_BUILDS)) eqcheck-routed-small

synth: $(addprefix synth-,$(FLOW_BUILDS) $(QRD_FLOW_BUILDS) $(DMRS_FLOW_BUILDS))
pnr: pnr-small pnr-qrd-small pnr-dmrs-small
eqcheck: $(addprefix eqcheck-,$(FLOW_BUILDS) $(QRD_FLOW_BUILDS) $(DMRS_FLOW_BUILDS))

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
$(foreach build,$(DMRS_FLOW_BUILDS),$(eval $(call flow_synth_rules,$(build),$(call dmrs_flow_list,$(build)),$(DMRS_FLOW_TOP))))

# layout of the synthesized netlist, from scratch on every call
# a PNR_MEMORY_GB of 0 sets no bound
PNR_NETLIST ?=
PNR_TIME_LIMIT ?= 5400
PNR_MEMORY_GB ?= 0
PNR_BOUND = python3 syn/run_bounded.py --time $(PNR_TIME_LIMIT) --memory-gb $(PNR_MEMORY_GB)

# the netlist comes first, so it is the recipe's $<
# syn/config.mk takes the top, the file list and the macros from the build name
$(addprefix pnr-,$(FLOW_BUILDS)): pnr-%: $(or $(PNR_NETLIST),$(BUILD)/synth-%/nks_top.v) syn/config.mk syn/run_bounded.py
$(addprefix pnr-,$(QRD_FLOW_BUILDS)): pnr-%: $(or $(PNR_NETLIST),$(BUILD)/synth-%/$(QRD_FLOW_TOP).v) syn/config.mk syn/run_bounded.py
$(addprefix pnr-,$(DMRS_FLOW_BUILDS)): pnr-%: $(or $(PNR_NETLIST),$(BUILD)/synth-%/$(DMRS_FLOW_TOP).v) syn/config.mk syn/run_bounded.py
$(addprefix pnr-,$(FLOW_BUILDS) $(QRD_FLOW_BUILDS) $(DMRS_FLOW_BUILDS)): pnr-%:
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

# the routed netlist in one job when its layout is newer than the RTL, and module by module when there is
# no such layout or the job reaches no verdict within its limits
# arguments: target, build name, file list, top module, 1 to fail instead of checking module by module,
# and the reset input when the check starts from reset
routed_netlist = $(BUILD)/pnr-$(1)/results/asap7/nks_$(1)/base/6_final.v

define routed_eqcheck_rules
$(1): $(3) $$(FLOW_SDC)
	@$$(call need,$$(EQUIV) $$(SYNTH) python3)
	@mkdir -p $$(BUILD)/$$@
	@routed=$(call routed_netlist,$(2)); record=$$(BUILD)/$$@/routed.txt; proved=0; \
	sources="$(3) $(call flow_rtl,$(subst -,_,$(2))) $$(BUILD)/synth-$(2)/reference.v"; \
	if [ ! -f $$$$routed ]; then \
	  echo "routed netlist: none" | tee $$$$record; \
	elif [ -n "$$$$(find $$$$sources -newer $$$$routed 2> /dev/null)" ] || ! ls $$$$sources > /dev/null 2>&1; then \
	  echo "routed netlist: older than the RTL or its reference" | tee $$$$record; \
	else \
	  status=0; \
	  NKS_TOP=$(4) $$(call equiv_netlist_run,$$(BUILD)/$$@/routed,$$(BUILD)/synth-$(2),$$$$routed,\
	    $$(SLOW_LIBS) $$(MACRO_LIBS),$(6)) || status=$$$$?; \
	  code=$$$$status; seconds=-; verdict=NO_RESULT; \
	  read -r _ code seconds verdict 2> /dev/null < $$(BUILD)/$$@/routed/result.txt || true; \
	  echo "routed netlist: $$$$verdict, exit status $$$$code after $$$$seconds s, limits $$(EQUIV_ROUTED_TIME_LIMIT) s" \
	    "and $$(EQUIV_ROUTED_MEMORY_GB) GB" | tee $$$$record; \
	  if [ $$$$status -eq 0 ]; then \
	    proved=1; \
	  elif ! echo " $$(EQUIV_NO_ANSWER) " | grep -q " $$$$status "; then \
	    tail -n 20 $$(BUILD)/$$@/routed/run.log; \
	    echo "error: the routed netlist of the $(2) build failed its check with status $$$$status" >&2; exit 1; \
	  fi; \
	fi; \
	if [ $$$$proved -eq 1 ]; then \
	  echo "equivalence passed: the routed netlist of the $(2) build"; \
	elif [ "$(5)" = 1 ]; then \
	  echo "error: the routed netlist of the $(2) build is not proven" >&2; exit 1; \
	else \
	  echo "the $(2) build is checked module by module"; \
	  NKS_TOP=$(4) $$(call equiv_run,$$(BUILD)/$$@/modules,$(3),$$(FLOW_SDC),$$(SLOW_LIBS) $$(MACRO_LIBS)); \
	fi
endef

# the engine and the estimator
$(foreach build,$(QRD_FLOW_BUILDS),$(eval $(call routed_eqcheck_rules,eqcheck-$(build),$(build),\
  $(call qrd_flow_list,$(build)),$(QRD_FLOW_TOP),0)))
$(foreach build,$(DMRS_FLOW_BUILDS),$(eval $(call routed_eqcheck_rules,eqcheck-$(build),$(build),\
  $(call dmrs_flow_list,$(build)),$(DMRS_FLOW_TOP),0)))

# the detector's routed small build alone, with no module-by-module check after it
# It starts from reset, because from any power-up state the check found no relation between the registers.
$(eval $(call routed_eqcheck_rules,eqcheck-routed-small,small,rtl/nks_small.f,nks_top,1,rst_n))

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

# the engine's small-build netlist from unknown state: two resets, register accesses and traffic with faults
# against the engine's model
GLS_QRD_BUILD = $(BUILD)/gls-qrd
GLS_QRD_SEEDS ?= 7 21 42
GLS_QRD_CONTEXTS ?= 12
GLS_QRD_SOURCES := dv/qrd/gls/qrd_gls_vectors.cpp dv/qrd/tb/stimulus.cpp dv/qrd/model/nks_qrd_model.cpp
GLS_QRD_HEADERS := dv/qrd/tb/stimulus.h dv/qrd/model/nks_qrd_model.h
GLS_QRD_PHASE = '^phase $(1): ([0-9]+) of \1 context beats, ([0-9]+) of \2 vectors, ([0-9]+) of \3 order beats$$'
GLS_QRD_SUMMARY := $(call GLS_QRD_PHASE,1) $(call GLS_QRD_PHASE,3) \
  '^phase 2: [0-9]+ of [0-9]+ context beats, [0-9]+ of [0-9]+ vectors, [0-9]+ of [0-9]+ order beats before the reset$$' \
  '^first reset: E0 at edge ' '^second reset: E0 at edge ' \
  '^gate-level test seed [0-9]+: [0-9]+ beats checked, [0-9]+ checks, 0 errors, [0-9]+ cycles$$'

.PHONY: gls-qrd
gls-qrd: $(BUILD)/synth-qrd-small/$(QRD_FLOW_TOP).v dv/qrd/gls/nks_qrd_gls_tb.sv $(GLS_QRD_SOURCES) $(GLS_QRD_HEADERS)
	@$(call need,g++ $(firstword $(SIM_RUN)))
	@mkdir -p $(GLS_QRD_BUILD)
	g++ -std=c++17 -O1 -DNKS_BUILD_SMALL -Idv/qrd/model -Idv/qrd/tb $(GLS_QRD_SOURCES) -o $(GLS_QRD_BUILD)/qrd_gls_vectors
	@for seed in $(GLS_QRD_SEEDS); do \
	  dir=$(GLS_QRD_BUILD)/seed-$$seed; rm -rf $$dir; mkdir -p $$dir/stimulus; \
	  $(GLS_QRD_BUILD)/qrd_gls_vectors $$dir/stimulus $$seed $(GLS_QRD_CONTEXTS) || exit 1; \
	  start=$$(date +%s); \
	  $(call gls_run,nks_qrd_gls_tb,$(GLS_QRD_BUILD),dv/qrd/gls/nks_qrd_gls_tb.sv $<,\
	    +vectors=$$dir/stimulus +seed=$$seed) > $$dir/gls.log 2>&1 \
	    || { tail -n 30 $$dir/gls.log; echo "error: the engine's gate-level test failed with seed $$seed" >&2; exit 1; }; \
	  for pattern in $(GLS_QRD_SUMMARY); do \
	    grep -qE "$$pattern" $$dir/gls.log \
	      || { tail -n 30 $$dir/gls.log; echo "error: seed $$seed gave no line matching $$pattern" >&2; exit 1; }; \
	  done; \
	  grep -E '^(seed|control|phase|first reset|second reset|payload|prdata|gate-level test)' $$dir/gls.log; \
	  echo "seed $$seed took $$(( $$(date +%s) - start )) s"; \
	done
