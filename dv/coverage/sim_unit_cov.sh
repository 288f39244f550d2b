#!/usr/bin/env bash
# Runs one unit testbench under Verilator with line and user coverage: sim_unit_cov.sh FILELIST TOP SEED
set -uo pipefail

# One model per testbench, built by its first seed and shared by the others. The runner
# takes the seeds of a testbench one after another, so no two builds meet in one folder.
obj="${COV_OBJ_DIR:-$PWD/obj_dir}/$2"
mkdir -p "$obj"

if [ ! -f "$obj/built" ]; then
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --coverage-line --coverage-user \
    -F "$1" --top-module "$2" -Mdir "$obj" -o "sim_$2" -j "${COV_BUILD_JOBS:-2}" \
    > verilator_build.log 2>&1; then
    cat verilator_build.log
    exit 1
  fi
  touch "$obj/built"
fi

# The status file lets the report count only runs that passed
"$obj/sim_$2" +verilator+seed+"$3" +verilator+rand+reset+2 +verilator+coverage+file+"$PWD/coverage.dat"
status=$?
echo "$status" > status
exit "$status"
