#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the sdw_sched_ovf_level unit test
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$root/build/ovflevel
jobs=${JOBS:-$(nproc)}
seeds=${SEEDS:-"1 2 3"}

mkdir -p "$build"
cd "$root"

# Build
verilator --binary --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique \
  --timescale 1ns/1ps --top-module tb_ovf_level \
  -Mdir "$build/obj" -j "$jobs" \
  -f dv/unit/ovflevel/files.f \
  > "$build/build.log" 2>&1 || {
    tail -n 40 "$build/build.log"
    echo "ovflevel: 0 passed, 1 failed"
    exit 1
  }

# Run every seed, counting cases
passed=0
failed=0
for seed in $seeds; do
  log=$build/seed$seed.log
  status=0
  timeout 300 "$build/obj/Vtb_ovf_level" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    > "$log" 2>&1 || status=$?
  summary=$(grep -E '^ovflevel: [0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1 || true)
  if [[ -n $summary ]]; then
    read -r case_passed case_failed < <(sed -E 's/^ovflevel: ([0-9]+) passed, ([0-9]+) failed$/\1 \2/' <<< "$summary")
  else
    case_passed=0
    case_failed=0
  fi
  if [[ $status -ne 0 || -z $summary ]]; then
    case_failed=$((case_failed + 1))
  fi
  passed=$((passed + case_passed))
  failed=$((failed + case_failed))
  if [[ $case_failed -ne 0 ]]; then
    grep -E '^FAIL|Error|Assertion' "$log" | head -n 20 || true
  fi
  echo "ovflevel seed $seed: $case_passed passed, $case_failed failed (exit $status)"
done

echo "ovflevel: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
