# property proofs, their simulation run and the planted faults, from the repository root

BUILD ?= build
SBY ?= sby
FORMAL_PYTHON ?= python3
FORMAL_BUILD := $(BUILD)/formal
FORMAL_SIM_BUILD := $(BUILD)/formal-sim
FORMAL_SIM_TIMEOUT ?= 600
FORMAL_SIM_BUILDS := small large
FORMAL_BIND := formal/nks_props_bind.sv

# one job per proof, named unit-task
FORMAL_JOBS := nks_out-order nks_out-hold nks_admit-slots nks_admit-flow nks_admit-cover nks_ctx \
  nks_merge-order nks_merge-banks nks_merge-cover

.PHONY: formal formal-sim formal-faults $(addprefix formal-,$(FORMAL_JOBS))
.PHONY: $(addprefix formal-sim-,$(FORMAL_SIM_BUILDS))

formal: $(addprefix formal-,$(FORMAL_JOBS))

# sby exits non-zero on a failure, an error, a time-out or an undecided proof,
# and the status file is read as well so that only PASS counts
$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	@command -v $(SBY) > /dev/null || { echo "error: $(SBY) is not on PATH" >&2; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$*
	cd formal && $(SBY) -f -d $(abspath $(FORMAL_BUILD))/$* \
	  $(word 1,$(subst -, ,$*)).sby $(word 2,$(subst -, ,$*)) > $(abspath $(FORMAL_BUILD))/$*.log 2>&1 \
	  || { tail -n 20 $(FORMAL_BUILD)/$*.log; exit 1; }
	@status=$$(cut -d ' ' -f 1 $(FORMAL_BUILD)/$*/status); \
	  seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $(FORMAL_BUILD)/$*.log | tail -n 1); \
	  echo "formal $*: $$status in $$seconds s"; \
	  [ "$$status" = PASS ]

# the concurrent properties, bound into the top-level testbench
formal-sim: $(addprefix formal-sim-,$(FORMAL_SIM_BUILDS))

$(addprefix formal-sim-,$(FORMAL_SIM_BUILDS)): formal-sim-%: $(FORMAL_BIND) formal/sim_tests.list
	$(MAKE) -f dv/dv.mk dv-cases $(FORMAL_SIM_BUILD)/dv/verilator-$*/Vnks_top \
	  $(FORMAL_SIM_BUILD)/dv/simulator-$*/Vnks_top BUILD=$(FORMAL_SIM_BUILD) DV_EXTRA_$*=$(abspath $(FORMAL_BIND))
	dv/tests/run_tests.sh $(FORMAL_SIM_BUILD)/dv/verilator-$*/Vnks_top $* verilator formal/sim_tests.list \
	  $(FORMAL_SIM_BUILD)/dv/cases $(FORMAL_SIM_BUILD)/logs/verilator-$* $(FORMAL_SIM_TIMEOUT)
	dv/tests/run_tests.sh $(FORMAL_SIM_BUILD)/dv/simulator-$*/Vnks_top $* simulator formal/sim_tests.list \
	  $(FORMAL_SIM_BUILD)/dv/cases $(FORMAL_SIM_BUILD)/logs/simulator-$* $(FORMAL_SIM_TIMEOUT)

# each planted fault must end in a counterexample
formal-faults: formal/faults.tsv formal/plant_faults.py
	$(FORMAL_PYTHON) formal/plant_faults.py --table formal/faults.tsv --work $(BUILD)/formal-faults --sby $(SBY)
