# Full-size synthesis with gatesyn: make -f tools/synth.mk BUILD=<absolute folder> synth

SYNTH_MK := $(lastword $(MAKEFILE_LIST))
TOOLS_DIR := $(dir $(SYNTH_MK))

PDK_ROOT ?= /opt/pdk
BUILD ?= $(abspath build/synth)
TOP ?= blw_top
RTL_F ?= rtl/blw.f
SDC ?= syn/blw.sdc
THREADS ?= $(shell nproc)

STDCELL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
MACROS := RM_IHPSG13_1P_2048x64_c2_bm_bist \
          RM_IHPSG13_2P_1024x32_c2_bm_bist \
          RM_IHPSG13_1P_256x32_c2_bm_bist
TECH_LEF := $(STDCELL_DIR)/lef/sg13g2_tech.lef

# Slow corner, 1.08 V and 125 C; the first library sets the units
SLOW_LIBS := $(STDCELL_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
             $(foreach macro,$(MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)

# Top-level units, reported apart
UNITS := blw_rst_sync blw_timebase blw_frontend blw_beamformer blw_agc blw_filterbank \
         blw_envelope blw_noise_red blw_loudness blw_chan_select blw_scheduler \
         blw_link_framer blw_link_super blw_control blw_afc blw_ac_path blw_rcv_out

REPORTS := results.rpt timing.rpt endpoints.rpt estimate.rpt cells.rpt area.rpt slack.rpt

.PHONY: synth synth-check

synth:
	mkdir -p $(BUILD)
	rm -f $(addprefix $(BUILD)/,$(REPORTS) $(TOP).v)
	gatesyn $(TOOLS_DIR)synth.tcl $(BUILD) $(TOP) $(RTL_F) $(SDC) $(TECH_LEF) $(THREADS) \
	  "$(UNITS)" $(SLOW_LIBS) > $(BUILD)/synth.log 2>&1 || { tail -20 $(BUILD)/synth.log; exit 1; }
	$(MAKE) -f $(SYNTH_MK) BUILD=$(BUILD) TOP=$(TOP) synth-check

# A missing report section or an unparsed slack fails, as does negative setup slack
synth-check:
	@test -s $(BUILD)/$(TOP).v || { echo "synth: no netlist"; exit 1; }
	@grep -q '^Endpoint .*, slack ' $(BUILD)/timing.rpt || { echo "synth: timing report has no paths"; exit 1; }
	@grep -q '^Path from .* slack ' $(BUILD)/estimate.rpt || { echo "synth: estimate has no paths"; exit 1; }
	@grep -q '^=== design hierarchy ===' $(BUILD)/cells.rpt || { echo "synth: cell report has no total"; exit 1; }
	@for unit in $(UNITS) $(TOP); do \
	  grep -q "^$$unit " $(BUILD)/area.rpt || { echo "synth: no area for $$unit"; exit 1; }; \
	done
	@grep -q 'FLOW-040.* cells, .* registers, area ' $(BUILD)/synth.log || { echo "synth: no result note"; exit 1; }
	@grep -E 'FLOW-04[0-2]' $(BUILD)/synth.log
	@cat $(BUILD)/area.rpt $(BUILD)/slack.rpt
	@awk '$$1 == "estimate_setup_slack" { found = 1; \
	        if ($$2 !~ /^-?[0-9]+(\.[0-9]+)?$$/) { print "synth: slack not parsed: " $$2; exit 1 } \
	        if ($$2 < 0) { print "synth: negative setup slack " $$2 " ns"; exit 1 } } \
	      END { if (!found) { print "synth: no setup slack"; exit 1 } }' $(BUILD)/slack.rpt
