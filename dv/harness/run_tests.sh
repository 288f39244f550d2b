#!/usr/bin/env bash
# Runs every test of a list, several at a time, and prints "N passed, N failed"
set -u

list=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
build_dir=${BUILD_DIR:-$root/build/harness}
sim_name=${SIM_NAME:-verilator}
binary=$build_dir/$sim_name/blw_harness
limit=${TEST_TIME_LIMIT:-600}
jobs=${TEST_JOBS:-$(nproc)}
run_dir=$build_dir/$sim_name/run

if [ ! -x "$binary" ]; then
  echo "FAIL build: $binary missing"
  echo "0 passed, 1 failed"
  exit 1
fi

run_one() {
  local name=$1 seed=$2 rest=$3
  local out=$run_dir/${name}_$seed
  [ "$name" = chain_model ] && out=$run_dir/chain_model_${rest}_$seed
  mkdir -p "$out"
  local start status cpu
  start=$(date +%s)
  # the processor time, user and system, goes beside the wall-clock time, because on a
  # shared machine only the first tells what a test costs
  TIMEFORMAT='%U %S'
  if [ "$name" = chain_model ]; then
    # scores the levels that an earlier test of the list recorded
    { time python3 "$root/dv/model/chain_model.py" "$run_dir/${rest}_$seed/$rest" > "$out/run.log" 2>&1; } 2> "$out/cpu"
  else
    # shellcheck disable=SC2086
    { time timeout "$limit" "$binary" "$name" +seed="$seed" +outdir="$out" $rest > "$out/run.log" 2>&1; } 2> "$out/cpu"
  fi
  status=$?
  cpu=$(awk '{ printf "%.0f", $1 + $2 }' "$out/cpu" 2>/dev/null)
  [ $status -eq 124 ] && echo "wall-clock limit of $limit s reached" >> "$out/run.log"
  if [ $status -eq 0 ] && grep -q "^PASS" "$out/run.log"; then
    echo "PASS $(( $(date +%s) - start )) ${cpu:-0}" > "$out/result"
  else
    echo "FAIL $(( $(date +%s) - start )) ${cpu:-0}" > "$out/result"
  fi
}

entries=()
while read -r name seed rest; do
  case "$name" in ''|'#'*) continue ;; esac
  entries+=("$name|$seed|$rest")
done < "$list"

# simulations first, several at a time, then the model runs that read their recordings
for pass in simulation model; do
  for entry in "${entries[@]}"; do
    IFS='|' read -r name seed rest <<< "$entry"
    if { [ $pass = simulation ] && [ "$name" = chain_model ]; } || { [ $pass = model ] && [ "$name" != chain_model ]; }; then
      continue
    fi
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    run_one "$name" "$seed" "$rest" &
  done
  wait
done

# known failures: "test seed reason", the reason printed with the result
known_file=${KNOWN_FAILURES:-$root/dv/tests/known_failures_top.txt}
declare -A known=()
if [ -f "$known_file" ]; then
  while read -r name seed reason; do
    case "$name" in ''|'#'*) continue ;; esac
    known["$name|$seed"]=$reason
  done < "$known_file"
fi

passed=0
failed=0
known_failed=0
cpu_total=0
for entry in "${entries[@]}"; do
  IFS='|' read -r name seed rest <<< "$entry"
  out=$run_dir/${name}_$seed
  [ "$name" = chain_model ] && out=$run_dir/chain_model_${rest}_$seed
  verdict=FAIL
  seconds=0
  cpu=0
  [ -f "$out/result" ] && read -r verdict seconds cpu < "$out/result"
  cpu_total=$((cpu_total + ${cpu:-0}))
  label="$name${rest:+ $rest} seed $seed"
  key="$name|$seed"
  [ "$name" = chain_model ] && key="chain_model_$rest|$seed"
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    if [ -n "${known[$key]+set}" ]; then
      echo "PASS $label (${seconds} s, ${cpu} s CPU, listed as a known failure)"
    else
      echo "PASS $label (${seconds} s, ${cpu} s CPU)"
    fi
  elif [ -n "${known[$key]+set}" ]; then
    known_failed=$((known_failed + 1))
    echo "KNOWN FAILURE $label (${seconds} s, ${cpu} s CPU, log $out/run.log): ${known[$key]}"
  else
    failed=$((failed + 1))
    echo "FAIL $label (${seconds} s, ${cpu} s CPU, log $out/run.log)"
    grep -E "CHECK FAILED|SCOREBOARD ERROR|IMPLANT CHECK|^ERROR|aborted|%Error|Assertion|FAIL chain" "$out/run.log" | head -5 | sed 's/^/    /'
  fi
done

echo "processor time of the list: $cpu_total s"
[ "$known_failed" -gt 0 ] && echo "known failures, not counted below: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
