# mutation runs, from the repository root

BUILD ?= build
MUTANTS_PYTHON ?= python3
MUTANTS_TIMEOUT ?= 1800
MUTANTS_JOBS ?= 0
MUTANTS_SEED ?= 1
MUTANTS_COUNT ?= 30
MUTANTS_DRAW_UNITS ?=
MUTANTS_RUN = $(MUTANTS_PYTHON) dv/mutants/run.py --work $(BUILD)/mutants --timeout $(MUTANTS_TIMEOUT) \
  --jobs $(MUTANTS_JOBS) --cache $(BUILD)/ccache --cases $(BUILD)/dv/cases

.PHONY: mutants mutants-full mutants-draw

# the fixed CI rows, which cover every unit
mutants:
	$(MUTANTS_RUN) --ids-file dv/mutants/ci_rows.txt

# every row of the units that have joined
mutants-full:
	$(MUTANTS_RUN) --units-file dv/mutants/ci_units.txt

# by hand only, and the table is committed before any run
mutants-draw:
	$(MUTANTS_PYTHON) dv/mutants/draw.py --table dv/mutants/mutants.tsv --seed $(MUTANTS_SEED) \
	  --count $(MUTANTS_COUNT) $(addprefix --unit ,$(MUTANTS_DRAW_UNITS))
