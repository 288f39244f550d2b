# Line, branch and cover-point coverage under Verilator, included by the top Makefile.
# CI runs both test lists here, on coverage builds only, so a failed test fails this target.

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

# Both lists always run to the end and the report always runs, so that a failing test
# still leaves its figures. Each list leaves its runner's exit status for the report.
coverage:
	rm -f $(COV_BUILD)/unit.status $(COV_BUILD)/top.status
	-$(MAKE) -f $(COV_MAKEFILE) -j2 coverage-unit coverage-top
	$(MAKE) -f $(COV_MAKEFILE) coverage-report

# One coverage model per unit testbench, run by every seed. The models are built first,
# because the canceller's takes longer to compile than a seed's wall-clock limit on a busy
# machine. A model that fails to build is tried again by its first seed, which then fails.
coverage-unit:
	rm -rf $(COV_BUILD)/unit $(COV_BUILD)/unit-obj
	mkdir -p $(COV_BUILD)/unit
	printf '%s\n' $(COV_UNIT_NAMES) | \
	  COV_OBJ_DIR=$(abspath $(COV_BUILD))/unit-obj \
	  xargs -P $(COV_JOBS) -I{} dv/coverage/sim_unit_cov.sh --build dv/tb/{}/tb.f tb_{} \
	  > $(COV_BUILD)/unit-build.log 2>&1 || true
	printf '%s\n' $(COV_UNIT_NAMES) | \
	  SIM_UNIT=$(abspath dv/coverage/sim_unit_cov.sh) COV_OBJ_DIR=$(abspath $(COV_BUILD))/unit-obj \
	  xargs -P $(COV_JOBS) -I{} scripts/run_unit_tests.sh $(COV_BUILD)/unit {} > $(COV_BUILD)/unit.log 2>&1; \
	  status=$$?; \
	  grep -E '^(PASS|FAIL|KNOWN|    )' $(COV_BUILD)/unit.log; \
	  echo "unit tests: $$(grep -c '^PASS' $(COV_BUILD)/unit.log) passed, $$(grep -c '^FAIL' $(COV_BUILD)/unit.log) failed, $$(grep -c '^KNOWN' $(COV_BUILD)/unit.log) known failures"; \
	  echo $$status > $(COV_BUILD)/unit.status; \
	  exit $$status

# The harness is rebuilt from scratch, because its build does not see a change of options
coverage-top:
	rm -rf $(COV_BUILD)/top/verilator
	mkdir -p $(COV_BUILD)
	TEST_TIME_LIMIT=$(COV_TIME_LIMIT) $(MAKE) -C dv/harness BUILD=$(abspath $(COV_BUILD))/top \
	  VERILATE="$(COV_VERILATE)" DESIGN_FILES="$(COV_DESIGN_FILES)" JOBS=$(COV_JOBS) run \
	  > $(COV_BUILD)/top.log 2>&1; \
	  status=$$?; \
	  sed -n '/^\(PASS\|FAIL\|KNOWN\|known failures\|processor time\|[0-9]* passed\|    \)/p' $(COV_BUILD)/top.log; \
	  grep -q '^[0-9]* passed, ' $(COV_BUILD)/top.log || tail -n 30 $(COV_BUILD)/top.log; \
	  echo $$status > $(COV_BUILD)/top.status; \
	  exit $$status

coverage-report:
	python3 scripts/coverage_report.py --root . --unit $(COV_BUILD)/unit \
	  --top $(COV_BUILD)/top/verilator/run --merged $(COV_BUILD)/merged.dat \
	  --status unit=$(COV_BUILD)/unit.status --status top=$(COV_BUILD)/top.status \
	  --uncovered $(COV_BUILD)/uncovered.txt; \
	  status=$$?; \
	  [ ! -f $(COV_BUILD)/merged.dat ] || \
	    verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat > /dev/null; \
	  exit $$status
