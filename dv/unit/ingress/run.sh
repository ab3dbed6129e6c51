#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the ingress testbench
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/ingress}
jobs=${JOBS:-$(nproc)}
seeds=${SEEDS:-"1 2 3"}

cd "$root"
rm -rf "$build/obj"
mkdir -p "$build"
verilator --binary --timing --assert -Wno-fatal \
  --x-assign unique --x-initial unique --timescale 1ns/1ps \
  -j "$jobs" --top-module tb_ingress -f dv/unit/ingress/files.f \
  --Mdir "$build/obj" -o tb_ingress > "$build/build.log" 2>&1 || {
  tail -n 40 "$build/build.log"
  echo "ingress: 0 passed, 1 failed"
  exit 1
}

total_pass=0
total_fail=0
for seed in $seeds; do
  log="$build/run_seed$seed.log"
  status=0
  "$build/obj/tb_ingress" +verilator+rand+reset+2 "+verilator+seed+$seed" > "$log" 2>&1 || status=$?
  grep -E '^ingress: FAIL|%Error|Assertion' "$log" | sed "s/^/seed $seed: /" || true
  line=$(grep -E '^ingress: [0-9]+ beats, [0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1 || true)
  if [[ -z $line ]]; then
    echo "seed $seed: run did not complete (exit $status)"
    total_fail=$((total_fail + 1))
    continue
  fi
  read -r passed failed < <(echo "$line" | sed -E 's/ingress: [0-9]+ beats, ([0-9]+) passed, ([0-9]+) failed/\1 \2/')
  if [[ $status -ne 0 && $failed -eq 0 ]]; then
    echo "seed $seed: exit $status with no failed check"
    failed=1
  fi
  total_pass=$((total_pass + passed))
  total_fail=$((total_fail + failed))
done

echo "ingress: $total_pass passed, $total_fail failed"
[[ $total_fail -eq 0 ]]
