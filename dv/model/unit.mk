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
