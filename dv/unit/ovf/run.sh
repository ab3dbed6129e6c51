#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the overflow store unit testbench
# =============================================================================
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${OVF_BUILD:-$root/build/ovf}
seeds=${OVF_SEEDS:-"1 2 3 4"}
ops=${OVF_OPS:-100000}

mkdir -p "$build"

# Build
if ! verilator --binary --timing --assert -j "${JOBS:-0}" \
    --x-initial unique --x-assign unique \
    -Wno-fatal \
    --top-module sdw_ovf_tb \
    -Mdir "$build/obj" -o sdw_ovf_tb \
    -CFLAGS "-O2 -std=c++17" \
    "$root/rtl/sdw_pkg.sv" \
    "$root/rtl/sdw_ovf.sv" \
    "$root/rtl/sva/sdw_ovf_sva.sv" \
    "$root/dv/unit/ovf/sdw_ovf_tb.sv" \
    "$root/dv/unit/ovf/ovf_model.cpp" >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "ovf: 0 passed, 1 failed"
  exit 1
fi

# Run every seed; a seed that stops early or prints no summary counts as failed
total_pass=0
total_fail=0
for seed in $seeds; do
  log="$build/seed$seed.log"
  "$build/obj/sdw_ovf_tb" +seed="$seed" +ops="$ops" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" >"$log" 2>&1
  status=$?
  grep -E "^ovf: (ops|outcomes|phase|early|directed|cover|MISMATCH)" "$log" | head -n 60
  line=$(grep -E "^ovf: seed $seed: [0-9]+ passed, [0-9]+ failed$" "$log")
  if [ $status -ne 0 ] || [ -z "$line" ]; then
    tail -n 15 "$log"
    echo "ovf: seed $seed did not finish"
    total_fail=$((total_fail + 1))
    continue
  fi
  echo "$line"
  pass=$(echo "$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed/\1/')
  fail=$(echo "$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed/\2/')
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + fail))
done

echo "ovf: $total_pass passed, $total_fail failed"
[ "$total_fail" -eq 0 ]
