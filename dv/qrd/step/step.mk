# step unit testbench, one step per layer position side by side, run from the repository root

ifndef SIM_VERILATE
include tools/tools.mk
endif

BUILD ?= build
STEP_BUILD ?= $(BUILD)/qrd-step
STEP_VERILATE ?= $(SIM_VERILATE)
STEP_SEEDS ?= 1 2
STEP_CONTEXTS ?= 300
STEP_SYNTHETIC ?= 300
STEP_COVERAGE ?=
STEP_EXTRA ?=
STEP_JOBS ?= 2

STEP_RTL := rtl/nks_qrd_pkg.sv rtl/nks_qrd_rsqrt.sv rtl/nks_qrd_step.sv
STEP_HARNESS := dv/qrd/step/step_harness.sv
STEP_CPP := dv/qrd/step/step_tb.cpp dv/qrd/model/nks_qrd_model.cpp
STEP_HEADERS := dv/qrd/model/nks_qrd_model.h

STEP_FLAGS = --cc --exe --build -j $(STEP_JOBS) --assert --x-assign unique --x-initial unique \
	-Wall -Wno-fatal --top-module step_harness rtl/lint.vlt

STEP_NAMES := large small

# name, defines
define step_config
$(STEP_BUILD)/$(1)/step_tb: $(STEP_RTL) $(STEP_HARNESS) $(STEP_CPP) $(STEP_HEADERS) $(STEP_EXTRA) rtl/lint.vlt dv/qrd/step/step.mk
	@command -v $(firstword $(STEP_VERILATE)) > /dev/null || { echo "error: $(firstword $(STEP_VERILATE)) is not on PATH" >&2; exit 1; }
	@mkdir -p $(STEP_BUILD)
	$(STEP_VERILATE) $(STEP_FLAGS) $(2) -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/qrd/model $(3)" \
		--Mdir $(STEP_BUILD)/$(1) -o step_tb $(STEP_RTL) $(STEP_HARNESS) $(STEP_EXTRA) $(abspath $(STEP_CPP)) \
		> $(STEP_BUILD)/$(1).build.log 2>&1 || (tail -n 40 $(STEP_BUILD)/$(1).build.log; false)
endef

$(eval $(call step_config,large,,))
$(eval $(call step_config,small,+define+NKS_BUILD_SMALL,-DNKS_BUILD_SMALL))

.PHONY: qrd-step-test
qrd-step-test: $(foreach name,$(STEP_NAMES),$(STEP_BUILD)/$(name)/step_tb)
	$(if $(STEP_COVERAGE),@mkdir -p $(STEP_COVERAGE))
	@passed=0; failed=0; \
	for name in $(STEP_NAMES); do \
	  for seed in $(STEP_SEEDS); do \
	    log=$(STEP_BUILD)/$$name.$$seed.log; \
	    status=0; \
	    $(STEP_BUILD)/$$name/step_tb +seed=$$seed +contexts=$(STEP_CONTEXTS) +synthetic=$(STEP_SYNTHETIC) \
	      $(if $(STEP_COVERAGE),+coverage=$(STEP_COVERAGE)/$$name.$$seed.dat) \
	      +verilator+rand+reset+2 > $$log 2>&1 || status=$$?; \
	    line=$$(tail -n 1 $$log); \
	    echo "step $$name seed $$seed: $$line"; \
	    case "$$line" in \
	      *" passed, "*" failed") \
	        set -- $$line; passed=$$((passed + $$1)); failed=$$((failed + $$3)); \
	        if [ $$status -ne 0 ] && [ $$3 -eq 0 ]; then failed=$$((failed + 1)); fi;; \
	      *) failed=$$((failed + 1));; \
	    esac; \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
