#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the level pipeline unit testbench
# =============================================================================
set -euo pipefail

cd "$(dirname "$0")/../../.."
build=build/levelpipe
mkdir -p "$build"

# Each generated file is compiled alone and long model functions are split,
# so a mutated line recompiles only the files it changes and -j does not
# pack the model into two translation units of 40 MB each.
verilator --binary --timing --assert --x-assign unique --x-initial unique \
  --output-groups 0 --output-split-cfuncs 2000 \
  -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_levelpipe --Mdir "$build/obj" -o tb_levelpipe \
  -j "${JOBS:-$(nproc)}" -CFLAGS -O1 \
  -f dv/unit/levelpipe/files.f >"$build/build.log" 2>&1 || {
  tail -n 40 "$build/build.log"
  echo "levelpipe: 0 passed, 1 failed"
  exit 1
}

# Fixed seeds, JOBS at a time; a run that prints no summary line counts as
# one failure
seeds="1 2 3"
for seed in $seeds; do
  while (($(jobs -rp | wc -l) >= ${JOBS:-$(nproc)})); do sleep 1; done
  timeout 600 "$build/obj/tb_levelpipe" +verilator+rand+reset+2 +verilator+seed+$seed \
    +seed=$seed "$@" >"$build/run_seed$seed.log" 2>&1 &
done
wait

passed=0
failed=0
for seed in $seeds; do
  log="$build/run_seed$seed.log"
  grep -E '^(drain|modify_stream|events|refill|store|slide):' "$log" | sed "s/^/seed $seed /" || true
  line=$(grep -E '^levelpipe: [0-9]+ passed, [0-9]+ failed$' "$log" || true)
  if [[ -z "$line" ]]; then
    tail -n 20 "$log"
    failed=$((failed + 1))
    continue
  fi
  grep -E '^(ERROR|KNOWN)' "$log" | head -n 6 | sed "s/^/seed $seed /" || true
  passed=$((passed + $(sed -E 's/^levelpipe: ([0-9]+) passed.*/\1/' <<<"$line")))
  failed=$((failed + $(sed -E 's/.* ([0-9]+) failed$/\1/' <<<"$line")))
done

echo "levelpipe: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
