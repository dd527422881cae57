MODEL_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILD ?= $(abspath $(MODEL_DIR)/../../build/model)

CXX ?= g++
CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra -Wpedantic
AR ?= ar

SOURCES := code.cpp channel.cpp float_decoder.cpp fixed_decoder.cpp
OBJECTS := $(addprefix $(BUILD)/,$(SOURCES:.cpp=.o))
LIBRARY := $(BUILD)/libhtd_model.a
HEADER := $(MODEL_DIR)/htd_model.h

TEST_SOURCES := $(wildcard $(MODEL_DIR)/tests/*.cpp)
TEST_BINARY := $(BUILD)/model_tests
PERF_BINARY := $(BUILD)/model_perf
CASE_BINARY := $(BUILD)/bound_window_case
CASE_DIR := $(abspath $(MODEL_DIR)/../tests/cases)

# The perf program links its own -O3 build of the library, which runs about twice as fast
PERF_CXXFLAGS ?= -std=c++17 -O3 -Wall -Wextra -Wpedantic -pthread
PERF_OBJECTS := $(addprefix $(BUILD)/perf/,$(SOURCES:.cpp=.o))
PERF_ARGS ?=

.PHONY: all lib test perf perf-check cases clean

all: lib

lib: $(LIBRARY)

$(BUILD):
	mkdir -p $@

$(BUILD)/%.o: $(MODEL_DIR)/%.cpp $(HEADER) | $(BUILD)
	$(CXX) $(CXXFLAGS) -I$(MODEL_DIR) -c $< -o $@

$(LIBRARY): $(OBJECTS)
	rm -f $@
	$(AR) rcs $@ $^

$(TEST_BINARY): $(TEST_SOURCES) $(wildcard $(MODEL_DIR)/tests/*.h) $(MODEL_DIR)/casegen/bound_case.h $(LIBRARY)
	$(CXX) $(CXXFLAGS) -I$(MODEL_DIR) -DHTD_CASE_DIR='"$(CASE_DIR)"' $(TEST_SOURCES) $(LIBRARY) -o $@

$(CASE_BINARY): $(MODEL_DIR)/casegen/bound_window_case.cpp $(MODEL_DIR)/casegen/bound_case.h $(LIBRARY)
	$(CXX) $(CXXFLAGS) -I$(MODEL_DIR) $< $(LIBRARY) -o $@

$(BUILD)/perf:
	mkdir -p $@

$(BUILD)/perf/%.o: $(MODEL_DIR)/%.cpp $(HEADER) | $(BUILD)/perf
	$(CXX) $(PERF_CXXFLAGS) -I$(MODEL_DIR) -c $< -o $@

$(PERF_BINARY): $(MODEL_DIR)/perf/perf.cpp $(PERF_OBJECTS)
	$(CXX) $(PERF_CXXFLAGS) -I$(MODEL_DIR) $< $(PERF_OBJECTS) -o $@

test: $(TEST_BINARY)
	$(TEST_BINARY)

# PERF_ARGS runs the program after the build, for example
# make perf PERF_ARGS="--k 1024 --start 0.8 --threads 3"
perf: $(PERF_BINARY)
	$(if $(strip $(PERF_ARGS)),$(PERF_BINARY) $(PERF_ARGS))

# The requirement's runs, RTL numerics at the default quantizer scale, each K with seeds 1 and 2.
# Every run is made before the target fails, so one report holds all four. The counts do not
# depend on PERF_THREADS.
PERF_THREADS ?= 2
PERF_CHECK_ARGS := --min-errors 100 --blocks 40000 --max-loss 0.15
PERF_CHECK_1024 := --k 1024 --start 0.8 --stop 1.5
PERF_CHECK_6144 := --k 6144 --start 0.6 --stop 1.2
PERF_CHECK_RUNS := 1024_1 1024_2 6144_1 6144_2

perf-check: $(PERF_BINARY)
	@status=0; \
	for run in $(PERF_CHECK_RUNS); do \
	  set -- $$(echo $$run | tr _ ' '); \
	  case $$1 in 1024) sweep="$(PERF_CHECK_1024)" ;; 6144) sweep="$(PERF_CHECK_6144)" ;; \
	    *) echo "perf-check: no sweep for K=$$1" >&2; exit 2 ;; esac; \
	  echo "$(PERF_BINARY) --threads $(PERF_THREADS) $(PERF_CHECK_ARGS) $$sweep --seed $$2"; \
	  $(PERF_BINARY) --threads $(PERF_THREADS) $(PERF_CHECK_ARGS) $$sweep --seed $$2 || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "perf-check: the coding loss requirement is not met" >&2; fi; \
	exit $$status

# rewrites the committed case files
cases: $(CASE_BINARY)
	mkdir -p $(CASE_DIR)
	$(CASE_BINARY) $(CASE_DIR)

clean:
	rm -rf $(BUILD)
