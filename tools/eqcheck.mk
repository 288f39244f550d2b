# Equivalence checks by eqcheck:
#   make -f tools/eqcheck.mk BUILD=<folder> NAME=synth NETLIST=<netlist> HINTS=<stages> equiv
#   make -f tools/eqcheck.mk BUILD=<folder> SYNTH_NETLIST=<netlist> NETLIST=<routed> equiv-layout

EQCHECK_MK := $(lastword $(MAKEFILE_LIST))
TOOLS_DIR := $(dir $(EQCHECK_MK))

PDK_ROOT ?= /opt/pdk
BUILD ?= $(abspath build/eqcheck)
TOP ?= blw_top
RTL_F ?= rtl/blw.f
NAME ?= routed
NETLIST ?=
HINTS ?=
SYNTH_NETLIST ?=
THREADS ?= $(shell nproc)
BUDGET ?= 900

STDCELL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
MACROS := RM_IHPSG13_1P_2048x64_c2_bm_bist \
          RM_IHPSG13_2P_1024x32_c2_bm_bist \
          RM_IHPSG13_1P_256x32_c2_bm_bist
LIBS := $(STDCELL_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
        $(foreach macro,$(MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)

empty :=
space := $(empty) $(empty)
comma := ,
LIB_LIST := $(subst $(space),$(comma)$(space),$(strip $(foreach lib,$(LIBS),'$(lib)')))

.PHONY: equiv equiv-ref equiv-layout

# The checker refuses a run folder reached through a symbolic link and inputs
# that lie in the run folder itself, so inputs go one folder below the real path
equiv-ref:
	mkdir -p $(BUILD)/in
	gatesyn ref --top $(TOP) $(addprefix --lib ,$(LIBS)) --ignore-assertions \
	  --findings $(BUILD)/in/findings.txt -o $(BUILD)/in/ref.v -F $(RTL_F) > $(BUILD)/ref.log 2>&1 \
	  || { tail -20 $(BUILD)/ref.log; exit 1; }
	@if grep -Eq '^(stop|undriven|z|latch|full_case|parallel_case) ' $(BUILD)/in/findings.txt; then \
	  grep -E '^(stop|undriven|z|latch|full_case|parallel_case) ' $(BUILD)/in/findings.txt; \
	  echo "eqcheck: reference findings need review"; exit 1; fi

# Only exit 0 passes; no answer within the budget is a failure
equiv: equiv-ref
	@test -n "$(NETLIST)" && test -s "$(NETLIST)" || { echo "eqcheck: no netlist '$(NETLIST)'"; exit 1; }
	cp $(NETLIST) $(BUILD)/in/$(NAME).v
	rm -rf $(BUILD)/in/$(NAME)_hints
	$(if $(HINTS),cp -r $(HINTS) $(BUILD)/in/$(NAME)_hints)
	sed -e "s|@NAME@|$(NAME)|g" -e "s|@TOP@|$(TOP)|g" -e "s|@LIBS@|$(LIB_LIST)|" \
	  -e "s|@HINTS@|$(if $(HINTS),'in/$(NAME)_hints')|" \
	  -e "s|@THREADS@|$(THREADS)|" -e "s|@BUDGET@|$(BUDGET)|" \
	  $(TOOLS_DIR)eqcheck_job.yaml > $(BUILD)/$(NAME).yaml
	@cd $$(cd $(BUILD) && pwd -P) && \
	eqcheck --config $(NAME).yaml > $(NAME).out 2>&1; status=$$?; \
	tail -5 $(NAME).out; \
	case $$status in \
	  0) echo "eqcheck $(NAME): equivalent" ;; \
	  1) echo "eqcheck $(NAME): NOT equivalent, see $(BUILD)/$(NAME)_report.json" ;; \
	  2) echo "eqcheck $(NAME): no answer within $(BUDGET) s, counted as a failure" ;; \
	  *) echo "eqcheck $(NAME): refused or could not run (exit $$status)" ;; \
	esac; \
	exit $$status

# Routed against synthesized netlist, register by register; layout moves no register
equiv-layout:
	@test -s "$(SYNTH_NETLIST)" && test -s "$(NETLIST)" || { echo "eqcheck: no netlists"; exit 1; }
	mkdir -p $(BUILD)/layout/in
	cp $(SYNTH_NETLIST) $(BUILD)/layout/in/synth.v
	cp $(NETLIST) $(BUILD)/layout/in/routed.v
	@cd $$(cd $(BUILD)/layout && pwd -P) && \
	eqcheck in/synth.v in/routed.v --top $(TOP) $(addprefix --lib ,$(LIBS)) --paired --clock clk_i \
	  --wall $(BUDGET) --threads $(THREADS) --report layout_report.json --log layout.log > layout.out 2>&1; \
	status=$$?; \
	tail -6 layout.out; \
	case $$status in \
	  0) echo "eqcheck layout: routed equals synthesized" ;; \
	  2) echo "eqcheck layout: no answer within $(BUDGET) s, counted as a failure" ;; \
	  *) echo "eqcheck layout: failed (exit $$status)" ;; \
	esac; \
	exit $$status
