#!/usr/bin/env bash
# =============================================================================
# run.sh : reset check and top-level test of the synthesized netlist
# =============================================================================
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD_DIR:-$root/build/gate}
steps=${GATE_STEPS:-reset test}
memory_kb=${GATE_MEMORY_KB:-8000000}
step_timeout=${GATE_TIMEOUT:-5400}
test=${GATE_TEST:-reset}
test_args=${GATE_TEST_ARGS:-+events=400}
netlists=("$@")

cd "$root"
mkdir -p "$build"
declare -A verdict=()

# Elapsed time and peak memory of a step, from the time -v report
usage() {
  local elapsed peak
  elapsed=$(sed -n 's/.*Elapsed (wall clock) time.*: //p' "$1" 2>/dev/null)
  peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$1" 2>/dev/null)
  echo "${elapsed:-?} elapsed, peak ${peak:-?} kB"
}

# Runs a command under the memory cap and the time limit, timed
capped() {
  local timing=$1 log=$2
  shift 2
  (ulimit -v "$memory_kb" && exec /usr/bin/time -v -o "$timing" timeout -k 30 "$step_timeout" "$@") \
    > "$log" 2>&1
}

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
fail_all() {
  for step in $steps; do echo "gate: $step FAIL, $1"; done
  exit 1
}

[ -n "${FLOW_HOME:-}" ] || fail_all "FLOW_HOME must name the OpenROAD flow directory"
[ ${#netlists[@]} -gt 0 ] || fail_all "no netlist given"
for netlist in "${netlists[@]}"; do
  [ -s "$netlist" ] || fail_all "netlist $netlist missing or empty"
done
for tool in iverilog vvp verilator yosys /usr/bin/time; do
  command -v "$tool" > /dev/null || fail_all "$tool not found"
done

platform=$FLOW_HOME/platforms/asap7
cell_models=$(ls "$platform"/verilog/stdcell/*RVT*.v)
cell_models+=" $platform/verilog/stdcell/empty.v"
macro_models="dv/gate/fakeram7_2048x39.sv dv/gate/fakeregfile_128x64.sv"

# -----------------------------------------------------------------------------
# Reset from unknown state, Icarus with the platform's cell models
# -----------------------------------------------------------------------------
run_reset() {
  local dir=$build/reset
  rm -rf "$dir"
  mkdir -p "$dir"

  # shellcheck disable=SC2086
  if ! capped "$dir/compile.time" "$dir/compile.log" iverilog -g2012 -s tb_gate_reset \
    -o "$dir/tb.vvp" dv/gate/tb_gate_reset.sv $macro_models "${netlists[@]}" $cell_models; then
    grep -m 10 -iE 'error|memory|killed' "$dir/compile.log"
    verdict[reset]="FAIL, Icarus compile failed ($(usage "$dir/compile.time"))"
    return
  fi
  echo "gate: reset compiled, $(usage "$dir/compile.time")"

  capped "$dir/run.time" "$dir/run.log" vvp -n "$dir/tb.vvp" ${GATE_CYCLES:+"+cycles=$GATE_CYCLES"}
  local rc=$? result
  result=$(grep -m1 '^RESULT ' "$dir/run.log")
  grep -m 20 -E '^(INFO|ERROR)' "$dir/run.log" | sed 's/^/  /'
  if [ "$rc" = 0 ] && [[ $result == *" PASS" ]]; then
    verdict[reset]="PASS, ${result#RESULT } ($(usage "$dir/run.time"))"
  else
    verdict[reset]="FAIL, ${result:-no result line} exit $rc ($(usage "$dir/run.time"))"
  fi
}

# -----------------------------------------------------------------------------
# Top-level test, Verilator
# -----------------------------------------------------------------------------
# Verilator takes no UDP, so the cells are modelled from the functions of the
# platform's Liberty files, written out by Yosys.
run_test() {
  local dir=$build/test
  local libs=$platform/lib/NLDM
  mkdir -p "$dir"

  if ! capped "$dir/cells.time" "$dir/cells.log" yosys -q -p \
    "read_liberty -ignore_miss_func \
       $libs/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz \
       $libs/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz \
       $libs/asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz \
       $libs/asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz \
       $libs/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib; \
     write_verilog -noattr $dir/cells.v"; then
    verdict[test]="FAIL, cell models from Liberty failed, see $dir/cells.log"
    return
  fi

  # Only the ports and the nets of sdw_top itself remain, so the refill probe
  # is left out and the refill_head_switch test cannot pass here
  local files="rtl/sdw_pkg.sv $dir/cells.v $macro_models ${netlists[*]}"
  local probes=""
  grep -qE '^ *wire (\[[0-9:]+\] )?sched_regs_slide_side;' "${netlists[0]}" && probes="+define+SDW_SLIDE_PROBE"

  capped "$dir/tb.time" "$dir/tb.log" env BUILD_DIR="$dir" DUT_FILES="$files" DUT_PROBES="$probes" \
    OPT_FAST=-O0 TESTS="$test" EXTRA_ARGS="$test_args" TEST_TIMEOUT="$step_timeout" bash dv/tb/run.sh
  local rc=$? result
  result=$(grep -E '^(PASS|FAIL|KNOWN) ' "$dir/tb.log" | head -n 1)
  grep -m 10 -E '%Error|error:' "$dir/logs/build.log" 2> /dev/null | sed 's/^/  /'
  if [ "$rc" = 0 ] && [[ $result == PASS* ]]; then
    verdict[test]="PASS, $test $test_args: ${result#PASS } ($(usage "$dir/tb.time"))"
  else
    verdict[test]="FAIL, $test $test_args: ${result:-no result} exit $rc ($(usage "$dir/tb.time"))"
  fi
}

# -----------------------------------------------------------------------------
# Steps
# -----------------------------------------------------------------------------
status=0
for step in $steps; do
  case $step in
    reset) run_reset ;;
    test) run_test ;;
    *) verdict[$step]="FAIL, unknown step" ;;
  esac
  echo "gate: $step ${verdict[$step]}"
  [[ ${verdict[$step]} == PASS* ]] || status=1
done
exit $status
