MODEL_DIR ?= dv/model
MODEL_BUILD ?= build/model
PYTHON ?= python3
CXX ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra -Werror -pthread

MODEL_SRCS := $(wildcard $(MODEL_DIR)/*.cpp)
MODEL_HDRS := $(wildcard $(MODEL_DIR)/*.h)
MODEL_OBJS := $(patsubst $(MODEL_DIR)/%.cpp,$(MODEL_BUILD)/obj/%.o,$(MODEL_SRCS))
MODEL_LIB := $(MODEL_BUILD)/libgdr_model.a
MODEL_SELFTEST := $(MODEL_BUILD)/gdr_model_selftest
MODEL_CASES := $(MODEL_BUILD)/cases

UNIT_TESTS += unit-model

.PHONY: unit-model model-lib

model-lib: $(MODEL_LIB)

$(MODEL_BUILD)/obj/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HDRS)
	@mkdir -p $(dir $@)
	$(CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	@mkdir -p $(dir $@)
	rm -f $@
	ar rcs $@ $^

$(MODEL_SELFTEST): $(MODEL_DIR)/selftest/gdr_model_selftest.cpp $(MODEL_LIB) $(MODEL_HDRS)
	$(CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) $< $(MODEL_LIB) -o $@

$(MODEL_CASES)/done: $(wildcard $(MODEL_DIR)/selftest/*.py) scripts/gen_vectors.py doc/layer_order.rst
	@mkdir -p $(MODEL_CASES)
	$(PYTHON) -B $(MODEL_DIR)/selftest/gen_cases.py --out $(MODEL_CASES)
	touch $@

unit-model: $(MODEL_SELFTEST) $(MODEL_CASES)/done
	$(MODEL_SELFTEST) --cases $(MODEL_CASES) --layer-doc doc/layer_order.rst

# BLER of the model against the float reference for every configuration of
# the target, outside CI. Finished points are kept in BLER_POINTS, so an
# interrupted run picks up where it stopped.
BLER_BLOCKS ?= 20000
BLER_THREADS ?= 2
BLER_POINTS ?= doc/bler_points_$(BLER_BLOCKS).txt
BLER_OPTIONS ?=
BLER_SAMPLES := $(MODEL_BUILD)/gdr_bler_samples

.PHONY: bler bler-smoke bler-reference

bler: build/la/gdr_harness
	build/la/gdr_harness --bler --model-only --snr 0.5:0.25:3.0 --blocks $(BLER_BLOCKS) \
	  --threads $(BLER_THREADS) --points $(BLER_POINTS) $(BLER_OPTIONS)

# the same search at Zc 64 and 100 blocks per point. The 1 dB bound only
# catches a broken decoder or search.
bler-smoke: build/la/gdr_harness
	build/la/gdr_harness --bler --model-only --snr 0.5:0.25:3.0 --blocks 100 --zc 64 \
	  --threads 2 --gap-limit 1.0

# the float decoders against py3gpp's nrRateRecoverLDPC and nrLDPCDecode
$(BLER_SAMPLES): $(MODEL_DIR)/selftest/gdr_bler_samples.cpp $(MODEL_LIB) $(MODEL_HDRS)
	$(CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) $< $(MODEL_LIB) -o $@

bler-reference: $(BLER_SAMPLES)
	$(BLER_SAMPLES) $(MODEL_BUILD)/bler_samples.txt 2
	$(PYTHON) -B $(MODEL_DIR)/selftest/check_reference.py $(MODEL_BUILD)/bler_samples.txt

UNIT_TESTS += bler-reference
