MODEL_DIR ?= dv/model
MODEL_BUILD ?= build/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra

MODEL_SOURCES := $(MODEL_DIR)/nks_model.cpp
MODEL_HEADERS := $(MODEL_DIR)/nks_model.h

.PHONY: model-test

$(MODEL_BUILD)/model_selftest: $(MODEL_DIR)/model_selftest.cpp $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_DIR)/model_selftest.cpp $(MODEL_SOURCES)

model-test: $(MODEL_BUILD)/model_selftest
	$(MODEL_BUILD)/model_selftest
