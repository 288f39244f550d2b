# Netlist simulation in Poppy with the kit's cell models and no timing:
#   make -f tools/gate.mk BUILD=<absolute folder> NETLIST=<netlist> gate-reset gate-top

GATE_MK := $(lastword $(MAKEFILE_LIST))
ROOT := $(abspath $(dir $(GATE_MK))..)

PDK_ROOT ?= /opt/pdk
BUILD ?= $(ROOT)/build/gate
NETLIST ?=
SEED ?= 1
RESET_CYCLES ?= 1
TOP_TEST ?= boot_commit_run
TOP_TIME_LIMIT ?= 7200

CELL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
CELL_MODELS := -v $(CELL_DIR)/sg13g2_udp.v -v $(CELL_DIR)/sg13g2_stdcell.v

.PHONY: gate-reset gate-top gate-netlist

gate-netlist:
	@test -n "$(NETLIST)" && test -s "$(NETLIST)" || { echo "gate: no netlist '$(NETLIST)'"; exit 1; }

# Every register starts unknown; the SRAM models start with seeded random words
gate-reset: gate-netlist
	mkdir -p $(BUILD)/reset
	cd $(BUILD)/reset && poppy sim -nospecify $(CELL_MODELS) $(abspath $(NETLIST)) \
	  -F $(ROOT)/dv/gate/tb.f --top tb_gate_reset --seed $(SEED) +reset_cycles=$(RESET_CYCLES) \
	  > tb_gate_reset.log 2>&1; status=$$?; \
	grep -E '^(before|after|ERROR|TEST)' tb_gate_reset.log | head -30; \
	test $$status -eq 0 && grep -q '^TEST PASSED' tb_gate_reset.log

# The top-level harness, built on the netlist instead of the RTL
gate-top: gate-netlist
	mkdir -p $(BUILD)/top
	$(MAKE) -C $(ROOT)/dv/harness BUILD=$(BUILD)/top VERILATE="poppy verilate" \
	  DESIGN_FILES="$(abspath $(NETLIST)) $(CELL_MODELS) -F $(ROOT)/dv/sim/sram_models.f" build
	echo "$(TOP_TEST) $(SEED)" > $(BUILD)/top/tests.list
	BUILD_DIR=$(BUILD)/top SIM_NAME=poppy TEST_TIME_LIMIT=$(TOP_TIME_LIMIT) \
	  bash $(ROOT)/dv/harness/run_tests.sh $(BUILD)/top/tests.list | tee $(BUILD)/top/summary.txt
	grep -q '^1 passed, 0 failed' $(BUILD)/top/summary.txt
