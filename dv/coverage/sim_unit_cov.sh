#!/usr/bin/env bash
# Runs one unit testbench under Verilator with line and user coverage: sim_unit_cov.sh FILELIST TOP SEED
# With --build FILELIST TOP it only builds the testbench's coverage model.
set -uo pipefail

build_only=0
if [ "${1:-}" = "--build" ]; then
  build_only=1
  shift
fi

# One model per testbench, shared by its seeds. make coverage builds every model before
# any seed runs, so that the build does not count against a seed's wall-clock limit.
obj="${COV_OBJ_DIR:-$PWD/obj_dir}/$2"
mkdir -p "$obj"

if [ ! -f "$obj/built" ]; then
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --coverage-line --coverage-user \
    -F "$1" --top-module "$2" -Mdir "$obj" -o "sim_$2" -j "${COV_BUILD_JOBS:-2}" \
    > "$obj/verilator_build.log" 2>&1; then
    cat "$obj/verilator_build.log"
    exit 1
  fi
  touch "$obj/built"
fi
[ "$build_only" = 1 ] && exit 0

# The status file lets the report count only runs that passed
"$obj/sim_$2" +verilator+seed+"$3" +verilator+rand+reset+2 +verilator+coverage+file+"$PWD/coverage.dat"
status=$?
echo "$status" > status
exit "$status"
