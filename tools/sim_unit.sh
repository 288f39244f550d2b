#!/usr/bin/env bash
# Runs one unit testbench in the simulator: sim_unit.sh FILELIST TOP SEED
set -euo pipefail
# The run ends at its first error report. A checker that fails in every cycle would
# otherwise write a log of many gigabytes, and the first report is the one we read.
exec poppy sim -F "$1" --top "$2" --seed "$3" --stop-after-errors 1
