# the estimator's reference model selftest, run from the repository root

BUILD ?= build
DMRS_MODEL_BUILD ?= $(BUILD)/dmrs-model
DMRS_MODEL_CXX ?= g++
DMRS_MODEL_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra

DMRS_MODEL_SOURCES := dv/dmrs/model/nks_dmrs_model.cpp dv/dmrs/model/gold_serial.cpp
DMRS_MODEL_HEADERS := dv/dmrs/model/nks_dmrs_model.h dv/dmrs/model/gold_serial.h

.PHONY: dmrs-model-test

$(DMRS_MODEL_BUILD)/model_selftest: dv/dmrs/model/model_selftest.cpp $(DMRS_MODEL_SOURCES) $(DMRS_MODEL_HEADERS)
	@mkdir -p $(@D)
	$(DMRS_MODEL_CXX) $(DMRS_MODEL_CXXFLAGS) -Idv/dmrs/model -o $@ dv/dmrs/model/model_selftest.cpp $(DMRS_MODEL_SOURCES)

# the run fails on a nonzero exit or a missing closing line
dmrs-model-test: $(DMRS_MODEL_BUILD)/model_selftest
	@log=$(DMRS_MODEL_BUILD)/model_selftest.log; \
	status=0; \
	$(DMRS_MODEL_BUILD)/model_selftest > $$log 2>&1 || status=$$?; \
	grep '^FAIL' $$log | head -n 40; \
	line=$$(tail -n 1 $$log); \
	echo "dmrs model: $$line"; \
	case "$$line" in \
	  *" passed, 0 failed") exit $$status;; \
	  *) exit 1;; \
	esac
