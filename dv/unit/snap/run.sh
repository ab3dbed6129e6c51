#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the snapshot walk unit testbench
# =============================================================================
set -uo pipefail

cd "$(dirname "$0")/../../.."
build=build/snap
mkdir -p "$build"

if ! verilator --binary --timing --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_snap --Mdir "$build/obj" -o tb_snap \
  -j "${JOBS:-2}" -CFLAGS -O1 \
  -f dv/unit/snap/files.f >"$build/build.log" 2>&1; then
  tail -n 40 "$build/build.log"
  echo "snap: 0 passed, 1 failed"
  exit 1
fi

# Fixed seeds; a run that prints no summary line or stops on an assertion
# counts as one failure
passed=0
failed=0
for seed in 1 2 3 4; do
  log="$build/run_seed$seed.log"
  timeout 900 "$build/obj/tb_snap" +verilator+rand+reset+2 +verilator+seed+$seed \
    +seed=$seed >"$log" 2>&1
  status=$?
  grep -E '^(quiet|delays|traffic|full_rate|walked_rate|backpressure|after_reset|snap):' "$log" |
    sed "s/^/seed $seed /"
  grep -E '^(ERROR|%Error)' "$log" | head -n 8 | sed "s/^/seed $seed /"
  line=$(grep -E "^snap: seed $seed: [0-9]+ passed, [0-9]+ failed$" "$log")
  if [[ $status -ne 0 || -z "$line" ]]; then
    tail -n 10 "$log"
    failed=$((failed + 1))
    continue
  fi
  passed=$((passed + $(sed -E 's/.*: ([0-9]+) passed.*/\1/' <<<"$line")))
  failed=$((failed + $(sed -E 's/.* ([0-9]+) failed$/\1/' <<<"$line")))
done

echo "snap: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
