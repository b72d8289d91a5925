# Reference model library and self-check
BUILD ?= ../../build/model
ROOT := $(abspath ../..)
CXX ?= g++
CXXFLAGS := -O2 -std=c++17 -ffp-contract=off -Wall -Wextra -I$(ROOT)/sw -I$(ROOT)/dv/model \
  -DQN_SIGMOID_TABLE='"$(ROOT)/rtl/vec/qn_sigmoid_table.vh"'

SOURCES := qn_model.cpp qn_model_dma.cpp qn_model_array.cpp qn_model_vec.cpp qn_model_commit.cpp
OBJECTS := $(addprefix $(BUILD)/,$(SOURCES:.cpp=.o))
HEADERS := qn_model.h qn_model_fp.h qn_model_cmd.h $(ROOT)/sw/qn_regs.h

.PHONY: all lib run crosscheck clean

all: lib $(BUILD)/test_model

lib: $(BUILD)/libqnmodel.a

$(BUILD):
	mkdir -p $@

$(BUILD)/%.o: %.cpp $(HEADERS) | $(BUILD)
	$(CXX) $(CXXFLAGS) -c $< -o $@

$(BUILD)/libqnmodel.a: $(OBJECTS)
	ar rcs $@ $^

$(BUILD)/test_model: test_model.cpp $(BUILD)/libqnmodel.a $(HEADERS)
	$(CXX) $(CXXFLAGS) $< $(BUILD)/libqnmodel.a -o $@

run: $(BUILD)/test_model
	$(BUILD)/test_model

clean:
	rm -rf $(OBJECTS) $(BUILD)/libqnmodel.a $(BUILD)/test_model $(BUILD)/crosscheck $(BUILD)/crosscheck_data

# model against the float64 reference
$(BUILD)/crosscheck: crosscheck.cpp $(BUILD)/libqnmodel.a $(HEADERS)
	$(CXX) $(CXXFLAGS) $< $(BUILD)/libqnmodel.a -o $@

crosscheck: $(BUILD)/crosscheck
	mkdir -p $(BUILD)/crosscheck_data
	$(BUILD)/crosscheck $(BUILD)/crosscheck_data
	./crosscheck.sh $(BUILD)/crosscheck_data $(ROOT)/dv/numpy/qn_ref.py
