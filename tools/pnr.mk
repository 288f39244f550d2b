# Place and route with laypnr in the stock flow: make -f tools/pnr.mk BUILD=<absolute folder> pnr

PNR_MK := $(lastword $(MAKEFILE_LIST))
TOOLS_DIR := $(dir $(PNR_MK))

FLOW_HOME ?= /opt/orfs/flow
BUILD ?= $(abspath build/pnr)
TOP ?= blw_top
THREADS ?= $(shell nproc)
DESIGN_CONFIG ?= $(abspath syn/config.mk)
NETLIST = $(BUILD)/synth/$(TOP).v
ROUTED = $(BUILD)/flow/results/ihp-sg13g2/blw/base/6_final.v

# The flow takes the gatesyn netlist as it stands and runs every later step on laypnr
FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(DESIGN_CONFIG) WORK_HOME=$(BUILD)/flow \
       OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(THREADS) \
       SYNTH_NETLIST_FILES=$(NETLIST) VERILOG_FILES=$(NETLIST)

.PHONY: pnr pnr-netlist pnr-flow pnr-check pnr-signoff pnr-signoff-direct

pnr: pnr-netlist pnr-flow pnr-check pnr-signoff

pnr-netlist:
	$(MAKE) -f $(TOOLS_DIR)synth.mk BUILD=$(BUILD)/synth synth

pnr-flow:
	mkdir -p $(BUILD)/flow
	$(FLOW) finish

# Slack at both corners, opens and router DRC on the finished layout
pnr-check:
	$(FLOW) run RUN_SCRIPT=$(abspath $(TOOLS_DIR)pnr_check.tcl) RUN_LOG_NAME_STEM=6_signoff

# Netlists against the RTL in two steps (synthesized against RTL, routed against
# synthesized), reset from X and one top-level test on the netlist. The direct proof of
# the routed netlist against the RTL ends undecided within its budget, so it is not part
# of the pass and runs only as pnr-signoff-direct.
pnr-signoff:
	$(MAKE) -f $(TOOLS_DIR)eqcheck.mk BUILD=$(BUILD)/equiv NAME=synth NETLIST=$(NETLIST) HINTS=$(BUILD)/synth/stages equiv
	$(MAKE) -f $(TOOLS_DIR)eqcheck.mk BUILD=$(BUILD)/equiv SYNTH_NETLIST=$(NETLIST) NETLIST=$(ROUTED) equiv-layout
	$(MAKE) -f $(TOOLS_DIR)gate.mk BUILD=$(BUILD)/gate NETLIST=$(NETLIST) gate-reset gate-top

pnr-signoff-direct:
	$(MAKE) -f $(TOOLS_DIR)eqcheck.mk BUILD=$(BUILD)/equiv NAME=routed NETLIST=$(ROUTED) HINTS=$(BUILD)/synth/stages equiv
