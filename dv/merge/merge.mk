ifndef SIM_VERILATE
include tools/tools.mk
endif

BUILD ?= build
MERGE_BUILD ?= $(BUILD)/merge
MERGE_VERILATE ?= $(SIM_VERILATE)
MERGE_SEEDS ?= 1 2 3
MERGE_VECTORS ?= 3000
MERGE_COVERAGE ?=
MERGE_EXTRA ?=
MERGE_JOBS ?= 1

MERGE_RTL := rtl/nks_pkg.sv rtl/nks_merge_bank.sv rtl/nks_merge.sv
MERGE_TB := dv/merge/merge_harness.sv dv/merge/merge_tb.cpp

MERGE_FLAGS = --cc --exe --build -j $(MERGE_JOBS) --assert --x-assign unique --x-initial unique \
	-Wall -Wno-fatal --top-module merge_harness rtl/lint.vlt

# name, k max, parents per vector, row, defines, levels
define merge_config
MERGE_NAMES += $(1)

$(MERGE_BUILD)/$(1)/merge_tb: $(MERGE_RTL) $(MERGE_TB) $(MERGE_EXTRA) dv/merge/merge.mk
	@mkdir -p $(MERGE_BUILD)
	$(MERGE_VERILATE) $(MERGE_FLAGS) $(5) -GFILL=$(3) -GROW=$(4) \
		-CFLAGS "-O2 -DK_MAX=$(2) -DFILL=$(3) -DROW=$(4) -DBUILD_LEVELS=$(6)" \
		--Mdir $(MERGE_BUILD)/$(1) -o merge_tb $(MERGE_RTL) $(MERGE_TB) $(MERGE_EXTRA) \
		> $(MERGE_BUILD)/$(1).build.log 2>&1 || (tail -n 40 $(MERGE_BUILD)/$(1).build.log; false)
endef

$(eval $(call merge_config,large_level,16,16,5,,8))
$(eval $(call merge_config,large_root,16,1,7,,8))
$(eval $(call merge_config,small_level,8,8,1,+define+NKS_BUILD_SMALL,4))
$(eval $(call merge_config,small_root,8,1,3,+define+NKS_BUILD_SMALL,4))

.PHONY: merge-test
merge-test: $(foreach name,$(MERGE_NAMES),$(MERGE_BUILD)/$(name)/merge_tb)
	$(if $(MERGE_COVERAGE),@mkdir -p $(MERGE_COVERAGE))
	@passed=0; failed=0; \
	for name in $(MERGE_NAMES); do \
	  for seed in $(MERGE_SEEDS); do \
	    log=$(MERGE_BUILD)/$$name.$$seed.log; \
	    status=0; \
	    $(MERGE_BUILD)/$$name/merge_tb +seed=$$seed +vectors=$(MERGE_VECTORS) \
	      $(if $(MERGE_COVERAGE),+coverage=$(MERGE_COVERAGE)/$$name.$$seed.dat) \
	      +verilator+rand+reset+2 > $$log 2>&1 || status=$$?; \
	    line=$$(tail -n 1 $$log); \
	    echo "$$name seed $$seed: $$line"; \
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
