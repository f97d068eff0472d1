# property proofs, their simulation run and the planted faults, from the repository root

FORMAL_MAKEFILE := $(lastword $(MAKEFILE_LIST))

BUILD ?= build
SBY ?= sby
FORMAL_PYTHON ?= python3
FORMAL_BUILD := $(BUILD)/formal
FORMAL_SIM_BUILD := $(BUILD)/formal-sim
FORMAL_SIM_TIMEOUT ?= 600
FORMAL_SIM_BUILDS := small large
FORMAL_BIND := formal/nks_props_bind.sv

# one job per proof, named unit-task, the longest first
FORMAL_JOBS := nks_merge-order nks_dmrs_despread-order nks_qrd_out-order nks_dmrs_out-order nks_qrd_order-rules \
  nks_out-order nks_qrd_ring-bind nks_qrd_ring-owner nks_dmrs_despread-cover nks_dmrs_out-progress \
  nks_dmrs_despread-pairing nks_dmrs_out-reports nks_dmrs_out-cover nks_dmrs_despread-progress \
  nks_qrd_order-cover nks_qrd_ring-cover nks_out-hold nks_admit-slots nks_admit-flow \
  nks_admit-cover nks_ctx nks_merge-banks nks_merge-cover nks_qrd_out-hold

.PHONY: formal formal-sim formal-faults $(addprefix formal-,$(FORMAL_JOBS))
.PHONY: $(addprefix formal-sim-,$(FORMAL_SIM_BUILDS)) $(addprefix formal-sim-qrd-,$(FORMAL_SIM_BUILDS))
.PHONY: $(addprefix formal-sim-dmrs-,$(FORMAL_SIM_BUILDS))

FORMAL_PARALLEL ?= $(shell nproc 2> /dev/null || echo 1)

# CI proves the merge order and the estimator's despread tasks to shorter
# depths than their files state, and formal-full proves every job to the depth
# of its own file
FORMAL_DEPTH_nks_merge-order ?= 16
FORMAL_DEPTH_nks_dmrs_despread-order ?= 29
FORMAL_DEPTH_nks_dmrs_despread-progress ?= 30
FORMAL_DEPTH_nks_dmrs_despread-pairing ?= 28
FORMAL_DEPTH_nks_dmrs_despread-cover ?= 30
FORMAL_FILE_DEPTHS := $(foreach job,$(FORMAL_JOBS),FORMAL_DEPTH_$(job)=)

formal_unit = $(word 1,$(subst -, ,$(1)))
formal_task = $(word 2,$(subst -, ,$(1)))
FORMAL_OUT := $(abspath $(FORMAL_BUILD))

.PHONY: formal-full

# the proofs run side by side, one core each
formal:
	$(MAKE) -f $(FORMAL_MAKEFILE) -j $(FORMAL_PARALLEL) --output-sync=target BUILD=$(BUILD) \
	  $(addprefix formal-,$(FORMAL_JOBS))

formal-full:
	$(MAKE) -f $(FORMAL_MAKEFILE) -j $(FORMAL_PARALLEL) --output-sync=target BUILD=$(BUILD) \
	  $(FORMAL_FILE_DEPTHS) $(addprefix formal-,$(FORMAL_JOBS))

# sby exits non-zero on a failure, an error, a time-out or an undecided proof,
# and the status file is read as well so that only PASS counts
$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	@command -v $(SBY) > /dev/null || { echo "error: $(SBY) is not on PATH" >&2; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$*
	cd formal && if [ -n "$(FORMAL_DEPTH_$*)" ]; then \
	    sed -E 's/^($(call formal_task,$*): depth) [0-9]+$$/\1 $(FORMAL_DEPTH_$*)/' $(call formal_unit,$*).sby \
	      > $(FORMAL_OUT)/$*.sby; \
	    grep -qx '$(call formal_task,$*): depth $(FORMAL_DEPTH_$*)' $(FORMAL_OUT)/$*.sby \
	      || { echo "error: $(call formal_unit,$*).sby states no depth for $(call formal_task,$*)" >&2; exit 1; }; \
	    $(SBY) -f -d $(FORMAL_OUT)/$* -T $(call formal_task,$*) < $(FORMAL_OUT)/$*.sby > $(FORMAL_OUT)/$*.log 2>&1; \
	  else \
	    $(SBY) -f -d $(FORMAL_OUT)/$* $(call formal_unit,$*).sby $(call formal_task,$*) > $(FORMAL_OUT)/$*.log 2>&1; \
	  fi || { tail -n 20 $(FORMAL_OUT)/$*.log; exit 1; }
	@status=$$(cut -d ' ' -f 1 $(FORMAL_BUILD)/$*/status); \
	  seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $(FORMAL_BUILD)/$*.log | tail -n 1); \
	  echo "formal $*: $$status in $$seconds s$(if $(FORMAL_DEPTH_$*), at depth $(FORMAL_DEPTH_$*))"; \
	  [ "$$status" = PASS ]

# The concurrent properties are bound into the top-level models of dv/dv.mk,
# which every test runs with, and these tests run on them again under both
# simulators.
FORMAL_SIM_DV := $(BUILD)/dv

formal-sim: $(addprefix formal-sim-,$(FORMAL_SIM_BUILDS)) $(addprefix formal-sim-qrd-,$(FORMAL_SIM_BUILDS)) \
  $(addprefix formal-sim-dmrs-,$(FORMAL_SIM_BUILDS))

$(addprefix formal-sim-,$(FORMAL_SIM_BUILDS)): formal-sim-%: $(FORMAL_BIND) formal/sim_tests.list
	@grep -q '$(FORMAL_BIND)' dv/dv.mk || { echo "error: dv/dv.mk does not bind $(FORMAL_BIND)" >&2; exit 1; }
	$(MAKE) -f dv/dv.mk dv-cases $(FORMAL_SIM_DV)/verilator-$*/Vnks_top $(FORMAL_SIM_DV)/simulator-$*/Vnks_top \
	  BUILD=$(BUILD)
	dv/tests/run_tests.sh $(FORMAL_SIM_DV)/verilator-$*/Vnks_top $* verilator formal/sim_tests.list \
	  $(FORMAL_SIM_DV)/cases $(FORMAL_SIM_BUILD)/logs/verilator-$* $(FORMAL_SIM_TIMEOUT)
	dv/tests/run_tests.sh $(FORMAL_SIM_DV)/simulator-$*/Vnks_top $* simulator formal/sim_tests.list \
	  $(FORMAL_SIM_DV)/cases $(FORMAL_SIM_BUILD)/logs/simulator-$* $(FORMAL_SIM_TIMEOUT)

# dv/qrd/qrd.mk adds the engine's bind file to both of its models, so the
# engine tests that the top-level Makefile runs carry the properties. These
# tests of its list run on the same models again under both simulators. A
# model that was built without the bind file is built again, because make
# cannot tell it from one built with it.
QRD_PROPERTY_BINDS := formal/nks_qrd_props_bind.sv
export QRD_PROPERTY_BINDS

QRD_FORMAL_SIM_TESTS := dv/qrd/tests/tests.list
QRD_FORMAL_SIM_SEEDS ?= 11 67 71 73 75 81 111 163 167 171 173 175 181
QRD_FORMAL_SIM_DV := $(BUILD)/qrd-dv
QRD_FORMAL_SIM_LIST := $(FORMAL_SIM_BUILD)/qrd_tests.list
QRD_FORMAL_SIM_SIMULATORS := verilator simulator

# the chosen lines, by seed, each of which must run under both simulators
$(QRD_FORMAL_SIM_LIST): $(QRD_FORMAL_SIM_TESTS) $(FORMAL_MAKEFILE)
	@mkdir -p $(@D)
	awk -v seeds="$(QRD_FORMAL_SIM_SEEDS)" 'BEGIN { split(seeds, list, " "); for (i in list) wanted[list[i]] = 1 } \
	  $$1 !~ /^#/ && ($$4 in wanted) { print; found[$$4] = 1 } \
	  END { for (s in wanted) if (!(s in found)) { print "error: no test with seed " s > "/dev/stderr"; exit 1 } }' \
	  $< > $@.part
	@if awk '$$2 != "vs" { exit 1 }' $@.part; then mv $@.part $@; \
	  else echo "error: a chosen test does not run under both simulators" >&2; rm -f $@.part; exit 1; fi

$(addprefix formal-sim-qrd-,$(FORMAL_SIM_BUILDS)): formal-sim-qrd-%: $(QRD_PROPERTY_BINDS) $(QRD_FORMAL_SIM_LIST)
	@for simulator in $(QRD_FORMAL_SIM_SIMULATORS); do \
	  folder=$(QRD_FORMAL_SIM_DV)/$$simulator-$*; \
	  if [ -e $$folder/Vnks_qrd_top ] && ! grep -qs '$(QRD_PROPERTY_BINDS)' $$folder/Vnks_qrd_top__verFiles.dat; then \
	    rm -f $$folder/Vnks_qrd_top; \
	  fi; \
	done
	$(MAKE) -f dv/qrd/qrd.mk $(foreach simulator,$(QRD_FORMAL_SIM_SIMULATORS),$(QRD_FORMAL_SIM_DV)/$(simulator)-$*/Vnks_qrd_top) \
	  BUILD=$(BUILD) QRD_PROPERTY_BINDS=$(QRD_PROPERTY_BINDS)
	@for simulator in $(QRD_FORMAL_SIM_SIMULATORS); do \
	  grep -qs '$(QRD_PROPERTY_BINDS)' $(QRD_FORMAL_SIM_DV)/$$simulator-$*/Vnks_qrd_top__verFiles.dat \
	    || { echo "error: the $$simulator model of the $* build lacks $(QRD_PROPERTY_BINDS)" >&2; exit 1; }; \
	done
	@for simulator in $(QRD_FORMAL_SIM_SIMULATORS); do \
	  dv/tests/run_tests.sh $(QRD_FORMAL_SIM_DV)/$$simulator-$*/Vnks_qrd_top $* $$simulator $(QRD_FORMAL_SIM_LIST) \
	    $(BUILD)/qrd-cases $(FORMAL_SIM_BUILD)/logs/qrd-$$simulator-$* $(FORMAL_SIM_TIMEOUT) || exit 1; \
	done

# dv/dmrs/dmrs.mk adds the estimator's bind file to both of its models whenever the file
# exists. The chosen tests run on those models under both simulators, and a model built
# without the bind file is built again, as for the engine.
DMRS_PROPERTY_BIND := formal/nks_dmrs_props_bind.sv
DMRS_FORMAL_SIM_TESTS := formal/dmrs_sim_tests.list
DMRS_FORMAL_SIM_DV := $(BUILD)/dmrs-dv
DMRS_FORMAL_SIM_SIMULATORS := verilator simulator

$(addprefix formal-sim-dmrs-,$(FORMAL_SIM_BUILDS)): formal-sim-dmrs-%: $(DMRS_PROPERTY_BIND) $(DMRS_FORMAL_SIM_TESTS)
	@grep -q 'formal/nks_dmrs_props_bind.sv' dv/dmrs/dmrs.mk \
	  || { echo "error: dv/dmrs/dmrs.mk does not bind $(DMRS_PROPERTY_BIND)" >&2; exit 1; }
	@for simulator in $(DMRS_FORMAL_SIM_SIMULATORS); do \
	  folder=$(DMRS_FORMAL_SIM_DV)/$$simulator-$*; \
	  if [ -e $$folder/Vnks_dmrs_top ] && ! grep -qs '$(DMRS_PROPERTY_BIND)' $$folder/Vnks_dmrs_top__verFiles.dat; then \
	    rm -f $$folder/Vnks_dmrs_top; \
	  fi; \
	done
	$(MAKE) -f dv/dmrs/dmrs.mk \
	  $(foreach simulator,$(DMRS_FORMAL_SIM_SIMULATORS),$(DMRS_FORMAL_SIM_DV)/$(simulator)-$*/Vnks_dmrs_top) BUILD=$(BUILD)
	@for simulator in $(DMRS_FORMAL_SIM_SIMULATORS); do \
	  grep -qs '$(DMRS_PROPERTY_BIND)' $(DMRS_FORMAL_SIM_DV)/$$simulator-$*/Vnks_dmrs_top__verFiles.dat \
	    || { echo "error: the $$simulator model of the $* build lacks $(DMRS_PROPERTY_BIND)" >&2; exit 1; }; \
	done
	@for simulator in $(DMRS_FORMAL_SIM_SIMULATORS); do \
	  dv/tests/run_tests.sh $(DMRS_FORMAL_SIM_DV)/$$simulator-$*/Vnks_dmrs_top $* $$simulator $(DMRS_FORMAL_SIM_TESTS) \
	    $(DMRS_FORMAL_SIM_DV) $(FORMAL_SIM_BUILD)/logs/dmrs-$$simulator-$* $(FORMAL_SIM_TIMEOUT) || exit 1; \
	done

# each planted fault must end in a counterexample
formal-faults: formal/faults.tsv formal/plant_faults.py
	$(FORMAL_PYTHON) formal/plant_faults.py --table formal/faults.tsv --work $(BUILD)/formal-faults --sby $(SBY)
