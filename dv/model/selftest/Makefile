# Self-checks of the reference models, without the design
BUILD ?= $(abspath ../../../build/model-check)
MODEL := ..
CXX ?= g++
CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra
SOURCES := ac_model_check.cpp $(MODEL)/blw_ac_model.cpp $(MODEL)/blw_ac_chain.cpp $(MODEL)/blw_audio_model.cpp \
  $(MODEL)/blw_map.cpp
HEADERS := $(wildcard $(MODEL)/*.h)

.PHONY: run

# Every step runs, and the target fails at the end if any of them did
run: $(BUILD)/ac_model_check
	@status=0; \
	$(BUILD)/ac_model_check $(BUILD)/ac_recording ../../tests/cases || status=1; \
	python3 test_ac_chain.py || status=1; \
	python3 $(MODEL)/ac_chain.py score $(BUILD)/ac_recording || status=1; \
	exit $$status

$(BUILD)/ac_model_check: $(SOURCES) $(HEADERS)
	mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS) -I$(MODEL) -o $@ $(SOURCES)
