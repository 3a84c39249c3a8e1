MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra -Werror

# the transaction-level model itself, which the harness and the unit testbenches link
MODEL_CORE_SRCS := $(wildcard $(MODEL_DIR)/hmp_model*.cpp)
MODEL_CORE_OBJS := $(patsubst $(MODEL_DIR)/%.cpp,$(MODEL_BUILD)/%.o,$(MODEL_CORE_SRCS))
MODEL_LIB := $(MODEL_BUILD)/libhmp_model.a
MODEL_HDRS := $(wildcard $(MODEL_DIR)/*.h)

.PHONY: model-check model-lib

model-lib: $(MODEL_LIB)

model-check: $(MODEL_BUILD)/model_check
	$(MODEL_BUILD)/model_check

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HDRS) $(MODEL_DIR)/hmp_coef.h
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) -c $< -o $@

$(MODEL_LIB): $(MODEL_CORE_OBJS)
	@rm -f $@
	ar rcs $@ $^

$(MODEL_BUILD)/model_check: $(MODEL_BUILD)/model_check.o $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $^
