#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the sdw_fifo unit test
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$root/build/fifo
jobs=${JOBS:-$(nproc)}
seeds=${SEEDS:-"1 2 3"}

mkdir -p "$build"
cd "$root"

# Build, once with the checker and once with pushes while full and pops
# while empty. The checker forbids those, so the second build leaves it out.
verilator --binary --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique \
  --timescale 1ns/1ps --top-module tb_fifo \
  -Mdir "$build/obj" -j "$jobs" \
  rtl/sdw_fifo.sv rtl/sva/sdw_fifo_sva.sv \
  dv/unit/fifo/fifo_harness.sv dv/unit/fifo/tb_fifo.sv \
  > "$build/build.log" 2>&1 &&
verilator --binary --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique \
  --timescale 1ns/1ps --top-module tb_fifo -GGUARD=1 \
  -Mdir "$build/guard_obj" -j "$jobs" \
  rtl/sdw_fifo.sv \
  dv/unit/fifo/fifo_harness.sv dv/unit/fifo/tb_fifo.sv \
  > "$build/guard_build.log" 2>&1 || {
    tail -n 40 "$build/build.log" "$build/guard_build.log" 2> /dev/null
    echo "fifo: 0 passed, 1 failed"
    exit 1
  }

# Run every seed of both builds and add up the cases
passed=0
failed=0
runs=""
for folder in obj guard_obj; do
  for seed in $seeds; do
    runs+="$folder:$seed "
  done
done
for run in $runs; do
  folder=${run%%:*}
  label=${folder%_obj}
  seed=${run#*:}
  log=$build/${folder%obj}seed$seed.log
  if timeout 120 "$build/$folder/Vtb_fifo" +verilator+rand+reset+2 +verilator+seed+"$seed" \
       +seed="$seed" > "$log" 2>&1; then
    status=0
  else
    status=$?
  fi
  summary=$(grep -E '^fifo: [0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1 || true)
  if [[ $status -eq 0 && -n $summary ]]; then
    counts=${summary#fifo: }
    seed_passed=${counts%% passed*}
    seed_failed=${counts#*passed, }
    seed_failed=${seed_failed%% failed}
    passed=$((passed + seed_passed))
    failed=$((failed + seed_failed))
    grep -E '^FAIL' "$log" | head -n 20 || true
    echo "fifo ${label/#obj/checked} seed $seed: $counts"
  else
    failed=$((failed + 1))
    grep -E '^FAIL|Error|Assertion' "$log" | head -n 20 || true
    echo "fifo ${label/#obj/checked} seed $seed: failed (exit $status, ${summary:-no summary})"
  fi
done

echo "fifo: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
