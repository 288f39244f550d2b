#!/usr/bin/env bash
# Runs one unit testbench under Verilator: sim_unit_verilator.sh FILELIST TOP SEED
set -euo pipefail
obj="$PWD/obj_dir"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -F "$1" --top-module "$2" -Mdir "$obj" -o "sim_$2" -j 2 > verilator_build.log 2>&1 ||
  { cat verilator_build.log; exit 1; }
exec "$obj/sim_$2" +verilator+seed+"$3" +verilator+rand+reset+2
