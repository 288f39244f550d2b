# Line, branch and cover-point coverage under Verilator, included by the top Makefile

COV_MAKEFILE := $(firstword $(MAKEFILE_LIST))
COV_BUILD ?= $(BUILD)/coverage
COV_JOBS ?= $(shell nproc)
COV_VERILATE ?= verilator --coverage-line --coverage-user
# Counting slows the harness down, so a test gets more wall-clock time than in make test
COV_TIME_LIMIT ?= 1800
COV_DESIGN_FILES = -F $(abspath rtl/blw.f) -F $(abspath rtl/blw_chk.f) \
  -F $(abspath dv/sim/sram_models.f)
COV_UNIT_NAMES = $(notdir $(patsubst %/,%,$(wildcard dv/tb/*/)))

.PHONY: coverage coverage-unit coverage-top coverage-report

# The runs may fail; the report lists every run it leaves out and decides the result
coverage:
	-$(MAKE) -f $(COV_MAKEFILE) -j2 coverage-unit coverage-top
	$(MAKE) -f $(COV_MAKEFILE) coverage-report

coverage-unit:
	rm -rf $(COV_BUILD)/unit
	mkdir -p $(COV_BUILD)/unit
	printf '%s\n' $(COV_UNIT_NAMES) | \
	  SIM_UNIT=$(abspath dv/coverage/sim_unit_cov.sh) COV_OBJ_DIR=$(abspath $(COV_BUILD))/unit-obj \
	  xargs -P $(COV_JOBS) -I{} scripts/run_unit_tests.sh $(COV_BUILD)/unit {} > $(COV_BUILD)/unit.log 2>&1; \
	  status=$$?; grep -E '^(PASS|FAIL|KNOWN)' $(COV_BUILD)/unit.log; exit $$status

# The harness build does not follow RTL changes, so its binary is removed first
coverage-top:
	rm -rf $(COV_BUILD)/top/verilator/run $(COV_BUILD)/top/verilator/blw_harness
	TEST_TIME_LIMIT=$(COV_TIME_LIMIT) $(MAKE) -C dv/harness BUILD=$(abspath $(COV_BUILD))/top \
	  VERILATE="$(COV_VERILATE)" DESIGN_FILES="$(COV_DESIGN_FILES)" JOBS=$(COV_JOBS) run

coverage-report:
	python3 scripts/coverage_report.py --root . --unit $(COV_BUILD)/unit \
	  --top $(COV_BUILD)/top/verilator/run --merged $(COV_BUILD)/merged.dat \
	  --uncovered $(COV_BUILD)/uncovered.txt; \
	  status=$$?; \
	  [ ! -f $(COV_BUILD)/merged.dat ] || \
	    verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat > /dev/null; \
	  exit $$status
