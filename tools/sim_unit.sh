#!/usr/bin/env bash
# Runs one unit testbench in the simulator: sim_unit.sh FILELIST TOP SEED
set -euo pipefail
exec poppy sim -F "$1" --top "$2" --seed "$3"
