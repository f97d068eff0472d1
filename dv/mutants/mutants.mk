# mutation runs, from the repository root

BUILD ?= build
MUTANTS_PYTHON ?= python3
MUTANTS_TIMEOUT ?= 1800
MUTANTS_JOBS ?= 1
MUTANTS_SEED ?= 1

.PHONY: mutants mutants-draw

mutants:
	$(MUTANTS_PYTHON) dv/mutants/run.py --units-file dv/mutants/ci_units.txt \
	  --work $(BUILD)/mutants --timeout $(MUTANTS_TIMEOUT) --jobs $(MUTANTS_JOBS)

# by hand only, and the table is committed before any run
mutants-draw:
	$(MUTANTS_PYTHON) dv/mutants/draw.py --table dv/mutants/mutants.tsv --seed $(MUTANTS_SEED)
