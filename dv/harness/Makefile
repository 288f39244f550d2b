# Top-level harness build and run

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD ?= $(ROOT)/build/harness
BUILD_DIR ?= $(BUILD)
VERILATE ?= verilator
SIM_NAME ?= $(firstword $(VERILATE))
JOBS ?= $(shell nproc)

DESIGN_FILES ?= -F $(ROOT)/rtl/blw.f -F $(ROOT)/rtl/blw_chk.f -F $(ROOT)/dv/sim/sram_models.f
# The probe and the VPI access to the map banks go into RTL builds only. A netlist has
# no map bank registers to reach, and with VPI the simulator builds a netlist into a
# program about fifty times slower.
RTL_BUILD = $(findstring rtl/blw.f,$(DESIGN_FILES))
PROBE_FILES = $(if $(RTL_BUILD),$(ROOT)/dv/harness/blw_tb_probe.sv $(ROOT)/dv/harness/blw_bin_probe.sv $(ROOT)/dv/harness/blw_ac_probe.sv)
HARNESS_SOURCES := $(wildcard $(ROOT)/dv/harness/*.cpp) $(wildcard $(ROOT)/dv/model/*.cpp)
HARNESS_HEADERS := $(wildcard $(ROOT)/dv/harness/*.h) $(wildcard $(ROOT)/dv/model/*.h)
PUBLIC_CONFIG := $(ROOT)/dv/harness/public.vlt
DESIGN_SOURCES := $(wildcard $(ROOT)/rtl/*.f $(ROOT)/rtl/*/*.sv $(ROOT)/dv/sim/*.sv $(ROOT)/dv/sim/*.f) $(PROBE_FILES)
OBJ_DIR := $(BUILD_DIR)/$(SIM_NAME)
BINARY := $(OBJ_DIR)/blw_harness

VPI_FLAGS = $(if $(RTL_BUILD),--vpi $(PUBLIC_CONFIG))
# Every step of a checker's sequence asks the Verilator runtime whether its assertion was
# killed. That call took about a third of the run time, and link-time optimization with
# constant-argument clones turns it into a load. Verilator would compile the harness and the
# reference model at -Os. The other simulator keeps the plain flags.
ifeq ($(SIM_NAME),verilator)
CXX_OPT ?= -O2 -fipa-cp-clone -flto
LINK_OPT ?= $(CXX_OPT) -flto=$(JOBS)
MAKE_OPT ?= -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2"
else
CXX_OPT ?= -O2
endif
VFLAGS := --cc --exe --build --assert --timing -Wno-fatal \
  --top-module blw_top --x-assign unique --x-initial unique \
  -j $(JOBS) --Mdir $(OBJ_DIR) -o blw_harness \
  -CFLAGS "-std=c++17 $(CXX_OPT) -I$(ROOT)/dv/model -I$(ROOT)/dv/harness $(if $(RTL_BUILD),,-DBLW_NETLIST)" \
  -LDFLAGS "$(LINK_OPT) -Wl,-u,flip_bit" $(MAKE_OPT)

.PHONY: build run run-long clean

build: $(BINARY)

$(BINARY): $(HARNESS_SOURCES) $(HARNESS_HEADERS) $(PUBLIC_CONFIG) $(DESIGN_SOURCES)
	mkdir -p $(OBJ_DIR)
	cd $(ROOT) && $(VERILATE) $(VFLAGS) $(VPI_FLAGS) $(DESIGN_FILES) $(PROBE_FILES) $(HARNESS_SOURCES)

run: build
	BUILD_DIR=$(BUILD_DIR) SIM_NAME=$(SIM_NAME) bash $(ROOT)/dv/harness/run_tests.sh $(ROOT)/dv/harness/tests.list

run-long: build
	BUILD_DIR=$(BUILD_DIR) SIM_NAME=$(SIM_NAME) bash $(ROOT)/dv/harness/run_tests.sh $(ROOT)/dv/harness/tests_long.list

clean:
	rm -rf $(OBJ_DIR)
