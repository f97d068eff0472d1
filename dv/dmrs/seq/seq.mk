# sequence unit testbench, the job queue feeding seq, run from the repository root

ifndef SIM_VERILATE
include tools/tools.mk
endif

BUILD ?= build
DMRS_SEQ_BUILD ?= $(BUILD)/dmrs-seq
DMRS_SEQ_VERILATE ?= $(SIM_VERILATE)
DMRS_SEQ_SEEDS ?= 1 2
DMRS_SEQ_JOBS ?= 400
DMRS_SEQ_DIRECT ?= 400
DMRS_SEQ_COVERAGE ?=
DMRS_SEQ_EXTRA ?=
DMRS_SEQ_BUILD_JOBS ?= 2

DMRS_SEQ_RTL := rtl/nks_dmrs_tables_pkg.sv rtl/nks_dmrs_pkg.sv rtl/nks_dmrs_job.sv rtl/nks_dmrs_seq.sv
DMRS_SEQ_HARNESS := dv/dmrs/seq/seq_harness.sv
DMRS_SEQ_CPP := dv/dmrs/seq/seq_tb.cpp

DMRS_SEQ_FLAGS = --cc --exe --build -j $(DMRS_SEQ_BUILD_JOBS) --assert --x-assign unique --x-initial unique \
	-Wall -Wno-fatal --top-module seq_harness rtl/lint.vlt

DMRS_SEQ_NAMES := large small

# name, simulator defines, compiler defines
define dmrs_seq_config
$(DMRS_SEQ_BUILD)/$(1)/seq_tb: $(DMRS_SEQ_RTL) $(DMRS_SEQ_HARNESS) $(DMRS_SEQ_CPP) $(DMRS_SEQ_EXTRA) rtl/lint.vlt dv/dmrs/seq/seq.mk
	@command -v $(firstword $(DMRS_SEQ_VERILATE)) > /dev/null || { echo "error: $(firstword $(DMRS_SEQ_VERILATE)) is not on PATH" >&2; exit 1; }
	@mkdir -p $(DMRS_SEQ_BUILD)
	$(DMRS_SEQ_VERILATE) $(DMRS_SEQ_FLAGS) $(2) -CFLAGS "-O2 -std=c++17 $(3)" \
		--Mdir $(DMRS_SEQ_BUILD)/$(1) -o seq_tb $(DMRS_SEQ_RTL) $(DMRS_SEQ_HARNESS) $(DMRS_SEQ_EXTRA) \
		$(abspath $(DMRS_SEQ_CPP)) > $(DMRS_SEQ_BUILD)/$(1).build.log 2>&1 \
		|| (tail -n 40 $(DMRS_SEQ_BUILD)/$(1).build.log; false)
endef

$(eval $(call dmrs_seq_config,large,,))
$(eval $(call dmrs_seq_config,small,+define+NKS_BUILD_SMALL,-DNKS_BUILD_SMALL))

.PHONY: dmrs-seq-test
dmrs-seq-test: $(foreach name,$(DMRS_SEQ_NAMES),$(DMRS_SEQ_BUILD)/$(name)/seq_tb)
	$(if $(DMRS_SEQ_COVERAGE),@mkdir -p $(DMRS_SEQ_COVERAGE))
	@failed=0; runs=0; \
	for name in $(DMRS_SEQ_NAMES); do \
	  for seed in $(DMRS_SEQ_SEEDS); do \
	    log=$(DMRS_SEQ_BUILD)/$$name.$$seed.log; \
	    status=0; runs=$$((runs + 1)); \
	    $(DMRS_SEQ_BUILD)/$$name/seq_tb +seed=$$seed +jobs=$(DMRS_SEQ_JOBS) +direct=$(DMRS_SEQ_DIRECT) \
	      $(if $(DMRS_SEQ_COVERAGE),+coverage=$(DMRS_SEQ_COVERAGE)/$$name.$$seed.dat) \
	      +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1 || status=$$?; \
	    line=$$(tail -n 1 $$log); \
	    echo "seq $$name seed $$seed: $$line"; \
	    case "$$line" in \
	      *" checks, 0 errors") test $$status -eq 0 || failed=$$((failed + 1));; \
	      *) failed=$$((failed + 1)); grep -m 5 error $$log;; \
	    esac; \
	  done; \
	done; \
	echo "$$runs runs, $$failed failed"; \
	test $$runs -gt 0 && test $$failed -eq 0
