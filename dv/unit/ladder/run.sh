#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the ladder unit testbench
# =============================================================================
set -euo pipefail

cd "$(dirname "$0")/../../.."
build=build/ladder
mkdir -p "$build"

verilator --binary --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_ladder --Mdir "$build/obj" -o tb_ladder \
  -j "${JOBS:-2}" -CFLAGS -O1 \
  -f dv/unit/ladder/files.f >"$build/build.log" 2>&1 || {
  tail -n 40 "$build/build.log"
  echo "ladder: 0 passed, 1 failed"
  exit 1
}

# The simulator's own $finish notice is dropped so that the summary ends the log
status=0
"$build/obj/tb_ladder" +verilator+rand+reset+2 +verilator+seed+7 +verilator+quiet "$@" 2>&1 |
  grep -v 'Verilog \$finish' | tee "$build/run.log" || status=$?

# A run that stops before its summary, or reports a failure, fails
if ! grep -Eq '^ladder: [0-9]+ passed, [0-9]+ failed$' "$build/run.log"; then
  echo "ladder: simulation stopped before its summary (exit status $status)"
  echo "ladder: 0 passed, 1 failed"
  exit 1
fi
grep -Eq '^ladder: [0-9]+ passed, 0 failed$' "$build/run.log"
