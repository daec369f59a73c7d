# Model self-test

BUILD ?= ../../../build/model
CXX ?= g++
CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -I..

MODEL_SRC := $(wildcard ../*.cpp)
TEST_SRC := $(wildcard *.cpp)

.PHONY: run clean
run: $(BUILD)/model_test
	$(BUILD)/model_test

$(BUILD)/model_test: $(MODEL_SRC) $(TEST_SRC) $(wildcard ../*.h) $(wildcard *.h)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS) -o $@ $(MODEL_SRC) $(TEST_SRC)

clean:
	rm -rf $(BUILD)
