# ============================================================================
# Makefile : path and engine models, self-tests and waveform metrics
# ============================================================================

ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD   ?= $(ROOT)/build/model
CXX     ?= g++
CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra
CASES   := nr100q256_nr40qpsk nr40q256_nr40qpsk

MODEL_OBJS  := $(BUILD)/hld_tx_model.o $(BUILD)/hld_double_model.o $(BUILD)/hld_case.o
ENGINE_OBJS := $(BUILD)/hld_tx_model.o $(BUILD)/hld_engine_model.o $(BUILD)/hld_engine_double.o \
               $(BUILD)/hld_pa_model.o

.PHONY: all waves selftest engine study metrics check clean

all: $(BUILD)/model_selftest $(BUILD)/model_run $(BUILD)/engine_selftest

$(BUILD)/%.o: $(ROOT)/dv/model/%.cpp $(wildcard $(ROOT)/dv/model/*.h)
	@mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS) -c $< -o $@

$(BUILD)/model_selftest: $(BUILD)/model_selftest.o $(MODEL_OBJS)
	$(CXX) -o $@ $^

$(BUILD)/model_run: $(BUILD)/model_run.o $(MODEL_OBJS)
	$(CXX) -o $@ $^

$(BUILD)/engine_selftest: $(BUILD)/engine_selftest.o $(ENGINE_OBJS)
	$(CXX) -o $@ $^

# Waveforms
waves: $(BUILD)/waves/.done

$(BUILD)/waves/.done: $(ROOT)/dv/scripts/gen_waves.py
	python3 $< $(BUILD)/waves
	touch $@

selftest: $(BUILD)/model_selftest waves
	$(BUILD)/model_selftest $(addprefix $(BUILD)/waves/,$(CASES))

# Engine model checks and the closed loop
engine: $(BUILD)/engine_selftest
	@status=0; \
	$(BUILD)/engine_selftest --dump $(BUILD)/engine_normal.txt || status=1; \
	python3 $(ROOT)/dv/scripts/check_lstsq.py $(BUILD)/engine_normal.txt || status=1; \
	exit $$status

# Linearization study: output NMSE stage by stage, recommended basis set
STUDY_BASIS := 0:0:0-6,1:1:0-4,2:2:0-4,0:1:1-4,3:3:0-2
study: $(BUILD)/engine_selftest
	$(BUILD)/engine_selftest --table $(STUDY_BASIS) --captures 6 --lambda 64
	$(BUILD)/engine_selftest --table $(STUDY_BASIS) --captures 6 --lambda 64 --halfband

# Both models on every case, then PAPR and EVM against the targets
metrics: $(BUILD)/model_run waves
	@set -e; for c in $(CASES); do \
	  mkdir -p $(BUILD)/out/$$c; \
	  $(BUILD)/model_run $(BUILD)/waves/$$c $(BUILD)/out/$$c; \
	  python3 $(ROOT)/dv/scripts/metrics.py $(BUILD)/waves/$$c \
	    $(BUILD)/out/$$c/dac_double.txt $(BUILD)/out/$$c/dac_fixed.txt; \
	done

check: selftest engine metrics

clean:
	rm -rf $(BUILD)
