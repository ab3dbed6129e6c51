#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the find-next unit testbench
# =============================================================================
set -uo pipefail

cd "$(dirname "$0")/../../.."
build=build/deepfind
seeds=${DEEPFIND_SEEDS:-"1 2 3"}
cycles=${DEEPFIND_CYCLES:-200000}
mkdir -p "$build"

# Build
if ! verilator --binary --timing --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_deepfind --Mdir "$build/obj" -o tb_deepfind \
  -j "${JOBS:-$(nproc)}" -CFLAGS -O1 -Idv/unit/deepfind \
  -f dv/unit/deepfind/files.f >"$build/build.log" 2>&1; then
  tail -n 40 "$build/build.log"
  echo "deepfind: 0 passed, 1 failed"
  exit 1
fi

# Fixed seeds; a seed that prints no summary line counts as one failure
passed=0
failed=0
for seed in $seeds; do
  log="$build/run_seed$seed.log"
  timeout 300 "$build/obj/tb_deepfind" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +seed="$seed" +cycles="$cycles" >"$log" 2>&1
  grep -E '^(FAIL|deepfind: (seed|results))' "$log" | sed "s/^/seed $seed /"
  line=$(grep -E '^deepfind: [0-9]+ passed, [0-9]+ failed$' "$log")
  if [[ -z $line ]]; then
    tail -n 20 "$log"
    failed=$((failed + 1))
    continue
  fi
  grep -E '^ERROR' "$log" | head -n 6 | sed "s/^/seed $seed /"
  passed=$((passed + $(sed -E 's/^deepfind: ([0-9]+) passed.*/\1/' <<<"$line")))
  failed=$((failed + $(sed -E 's/.* ([0-9]+) failed$/\1/' <<<"$line")))
done

echo "deepfind: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
