#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the slide engine unit testbench
# =============================================================================
set -uo pipefail

cd "$(dirname "$0")/../../.."
build=build/move
seeds=${MOVE_SEEDS:-"1 2 3"}
randoms=${MOVE_RANDOMS:-40}
mkdir -p "$build"

# Build
if ! verilator --binary --timing --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_move --Mdir "$build/obj" -o tb_move \
  -j "${JOBS:-$(nproc)}" -CFLAGS -O1 -Idv/unit/move \
  -f dv/unit/move/files.f >"$build/build.log" 2>&1; then
  tail -n 40 "$build/build.log"
  echo "move: 0 passed, 1 failed"
  exit 1
fi

# Fixed seeds; a seed that prints no summary line counts as one failure
passed=0
failed=0
for seed in $seeds; do
  log="$build/run_seed$seed.log"
  timeout 600 "$build/obj/tb_move" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +seed="$seed" +randoms="$randoms" >"$log" 2>&1
  if [[ $seed == "${seeds%% *}" ]]; then
    grep -E '^move: time' "$log" | grep -v ' random_' | sed "s/^/seed $seed /"
  fi
  grep -E '^FAIL' "$log" | sed "s/^/seed $seed /"
  line=$(grep -E '^move: [0-9]+ passed, [0-9]+ failed$' "$log")
  if [[ -z $line ]]; then
    tail -n 20 "$log"
    failed=$((failed + 1))
    continue
  fi
  grep -E '^(ERROR|%Error)' "$log" | head -n 8 | sed "s/^/seed $seed /"
  passed=$((passed + $(sed -E 's/^move: ([0-9]+) passed.*/\1/' <<<"$line")))
  failed=$((failed + $(sed -E 's/.* ([0-9]+) failed$/\1/' <<<"$line")))
done

echo "move: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
