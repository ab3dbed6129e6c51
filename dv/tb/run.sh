#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the top-level tests
# =============================================================================
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD_DIR:-$root/build/tb}
jobs=${JOBS:-8}
vroot=$(verilator --getenv VERILATOR_ROOT)

# Fixed seed of every test
declare -A seeds=(
  [uc1_mixed]=1
  [drain]=2
  [modify_stream]=3
  [errors]=4
  [corners]=5
  [backpressure]=6
  [burst]=7
  [reset]=8
  [fill]=9
  [recovery]=10
  [stash_recovery]=11
  [clear_wait]=12
  [clear_race]=13
  [anchor_release]=14
  [reset_edges]=15
  [snapshot]=16
  [many_clears]=17
  [sliding_cases]=18
  [ovf_recovery]=19
  [uc3_limit_move]=21
  [uc3_walk]=22
  [ovf_fill]=23
  [slide_corners]=24
  [slide_drain]=25
  [empty_ladder]=26
  [window_empty]=27
  [modify_window]=28
  [deep_refill]=29
  [slide_dr1]=30
  [slide_dr5]=31
  [held_many]=32
  [slide_many_sides]=33
  [slide_flow_rate]=34
  [clear_behind_defer]=35
  [defer_errors]=36
  [held_drop]=37
  [double_loss]=38
  [slide_refill]=39
  [defer_better]=40
  [stop_spill_restore]=41
  [stop_many_books]=42
  [stop_walk]=43
  [stop_clear_gap]=44
  [stop_ovf_full]=45
  [stop_stash]=46
  [stop_port_share]=47
  [stop_snapshot]=48
  [stop_fast]=49
  [stop_sweep]=50
  [stop_empty_reset]=51
  [stop_bank_modify]=52
  [out_room_replay]=53
  [key_extremes]=54
  [refill_head_switch]=55
  [ingress_held_start]=56
  [stale_behind_error]=57
  [modify_wrap_next]=58
  [slide_loss_clear]=59
  [stash_high_water]=60
  [undefined_side_refill]=61
  [bank_modify_rounds]=62
  [hold_release_order]=63
  [switch_drain]=64
  [deep_modify_next]=65
  [reg_after_record]=66
  [counter_edges]=67
)
order="uc1_mixed drain modify_stream errors corners backpressure burst reset fill"
order+=" recovery stash_recovery many_clears clear_wait clear_race anchor_release reset_edges"
order+=" snapshot sliding_cases ovf_recovery"
order+=" uc3_limit_move uc3_walk ovf_fill slide_corners slide_drain"
order+=" empty_ladder window_empty modify_window deep_refill"
order+=" slide_dr1 slide_dr5 held_many slide_many_sides slide_flow_rate"
order+=" clear_behind_defer defer_errors held_drop double_loss slide_refill defer_better"
order+=" stop_spill_restore stop_many_books stop_walk stop_clear_gap stop_ovf_full stop_stash"
order+=" stop_port_share stop_snapshot stop_fast stop_sweep stop_empty_reset stop_bank_modify"
order+=" out_room_replay key_extremes refill_head_switch ingress_held_start"
order+=" stale_behind_error modify_wrap_next slide_loss_clear stash_high_water"
order+=" undefined_side_refill bank_modify_rounds hold_release_order switch_drain"
order+=" deep_modify_next reg_after_record counter_edges"
tests=${TESTS:-$order}

cd "$root"
mkdir -p "$build/logs"

# A test that cannot be built counts as failed
fail_all() {
  local count=0
  for test in $tests; do
    printf 'FAIL  %-14s %s\n' "$test" "$1"
    count=$((count + 1))
  done
  echo "top: 0 passed, $count failed"
  exit 1
}

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
[ -f rtl/sdw.f ] && [ -f rtl/sdw_sva.f ] || fail_all "file list missing"
rtl_files="-f rtl/sdw.f -f rtl/sdw_sva.f"

# The slide tests probe the slide counter nets of sdw_top, the ladder fill
# monitor the ladder's result and status, and one refill test the contexts of
# the scheduler
probe="+define+SDW_SLIDE_PROBE +define+SDW_UNIT_PROBE"

# A netlist and its models replace the RTL and its checkers where DUT_FILES
# names them, with the probes that DUT_PROBES names. gcc at -O2 needs about
# ten times the time and memory of -O0 on a netlist, so OPT_FAST can lower it.
if [ -n "${DUT_FILES:-}" ]; then
  rtl_files=$DUT_FILES
  probe=${DUT_PROBES:-}
fi

# The model object is not a make dependency of the binary, so relink always
rm -f "$build/obj/tb_top"

gcc -O2 -std=gnu11 -Wall -DSDW_DPI -I"$vroot/include/vltstd" -Idv/model \
  -c dv/model/sdw_model.c -o "$build/sdw_model.o" || fail_all "model build failed"

# Each generated file is compiled alone and long model functions are split.
# Otherwise -j groups every file into one translation unit per job, and gcc
# spends most of the build on a few functions of 50,000 lines at -O2.
split="--output-groups 0 --output-split-cfuncs 2000"

# shellcheck disable=SC2086
if ! verilator --cc --exe --main --timing -j "$jobs" --assert $split \
  --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
  --top-module tb_top -Mdir "$build/obj" -o tb_top \
  $probe $rtl_files -f dv/tb/files.f "$build/sdw_model.o" \
  > "$build/logs/build.log" 2>&1; then
  grep -m 20 '%Error' "$build/logs/build.log"
  fail_all "build failed, see $build/logs/build.log"
fi

# The testbench's initial processes form one coroutine of over 100,000 lines
# that no option splits. gcc spends 13 CPU minutes on it at -O2 and under one
# at -O0, which costs the simulation about 9% of its speed. A file holding
# such a coroutine is therefore built like the -O0 class files, with their
# precompiled header. Files are started largest first, so it starts at once.
cd "$build/obj"
long_processes=$(awk 'FNR == 1 { start = 0 }
  /^VlCoroutine .*\) \{$/ { start = FNR }
  /^}$/ { if (start && FNR - start > 10000) { print FILENAME; nextfile } start = 0 }' \
  Vtb_top___024root__*.cpp)
{
  echo "include Vtb_top.mk"
  echo "OPT_FAST = ${OPT_FAST:--O2}"
  for file in $long_processes; do
    echo "${file%.cpp}.o: private OPT_FAST = \$(OPT_SLOW)"
    echo "${file%.cpp}.o: private VK_PCH_I_FAST = \$(VK_PCH_I_SLOW)"
    echo "${file%.cpp}.o: \$(VK_PCH_H).slow.gch"
  done
} > order.mk
# shellcheck disable=SC2012
goals=$(ls -S Vtb_top*.cpp | sed 's/\.cpp$/.o/')
# shellcheck disable=SC2086
if ! make -f order.mk -j "$jobs" $goals tb_top >> "$build/logs/build.log" 2>&1; then
  grep -m 20 -E '%Error|error:' "$build/logs/build.log"
  fail_all "build failed, see $build/logs/build.log"
fi
cd "$root"

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
run_one() {
  local test=$1 seed=$2
  local start=$SECONDS
  rm -f "$build/logs/$test.log" "$build/logs/$test.rc"
  timeout -k 30 "${TEST_TIMEOUT:-1800}" "$build/obj/tb_top" +test="$test" +seed="$seed" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" ${EXTRA_ARGS:-} \
    > "$build/logs/$test.log" 2>&1
  echo $? > "$build/logs/$test.rc"
  echo $((SECONDS - start)) > "$build/logs/$test.time"
}

for test in $tests; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
  run_one "$test" "${seeds[$test]:-1}" &
done
wait

# -----------------------------------------------------------------------------
# Collect
# -----------------------------------------------------------------------------
# A listed test is a known failure only when it fails in the class of its
# row and ends on the testbench's own $fatal after its result line. A crash,
# a checker stop or a time-out of a listed test still fails the run.
known_file=dv/tb/known_failures
fail_rc=1
declare -A known_class=() known_issue=()
if [ -f "$known_file" ]; then
  while read -r name class issue; do
    [[ -z $name || $name == \#* ]] && continue
    known_class[$name]=$class
    known_issue[$name]=$issue
  done < "$known_file"
fi

# Named count of the result line, empty if it is missing
count() {
  sed -n "s/.* $1=\([0-9][0-9]*\) .*/\1/p" <<< "$2"
}

# Prints nothing if the failure fits the test's row, else why it does not
misfit() {
  local test=$1 result=$2 rc=$3 log=$4
  local class=${known_class[$test]} figures checks mismatches first_error
  figures=$(count figures "$result")
  checks=$(count checks "$result")
  mismatches=$(count mismatches "$result")
  first_error=$(grep -m1 -E '%(Error|Fatal)' "$log")
  if [ "$rc" != "$fail_rc" ]; then
    echo "exit $rc"
  elif [[ $result != *" FAIL" ]] || [ -z "$figures" ] || [ -z "$checks" ] || [ -z "$mismatches" ]; then
    echo "unparsed result line"
  elif [[ $first_error != *"test $test failed"* ]]; then
    echo "stopped by: ${first_error:0:100}"
  elif [ "$class" = figures ]; then
    [ "$checks" = 0 ] && [ "$mismatches" = 0 ] || echo "mismatches=$mismatches checks=$checks"
  elif [[ $class =~ ^mismatches=([0-9]+)$ ]]; then
    local allowed=${BASH_REMATCH[1]}
    [ "$mismatches" = "$allowed" ] && [ "$checks" = "$allowed" ] && [ "$figures" = 0 ] ||
      echo "mismatches=$mismatches checks=$checks figures=$figures"
  else
    echo "its row names no class"
  fi
}

passed=0
failed=0
known_failed=0
for test in $tests; do
  log="$build/logs/$test.log"
  rc=$(cat "$build/logs/$test.rc" 2>/dev/null || echo "?")
  result=$(grep -m1 '^RESULT ' "$log" 2>/dev/null)
  seconds=$(cat "$build/logs/$test.time" 2>/dev/null || echo "?")
  row=""
  [ -n "${known_class[$test]:-}" ] && row="known ${known_issue[$test]%% *} ${known_class[$test]}"

  if [ "$rc" = 0 ] && [[ "$result" == *" PASS" ]]; then
    passed=$((passed + 1))
    [ -n "$row" ] && result+=" ($row, so its row should go)"
    printf 'PASS  %-18s %4ss  %s\n' "$test" "$seconds" "${result#RESULT }"
    continue
  fi

  if [ "$rc" = 124 ] || [ "$rc" = 137 ]; then
    result="stopped at the limit of ${TEST_TIMEOUT:-1800} s, exit $rc"
  elif [ -z "$result" ]; then
    result="no result line, exit $rc"
  elif [ -n "$row" ]; then
    reason=$(misfit "$test" "$result" "$rc" "$log")
    if [ -z "$reason" ]; then
      known_failed=$((known_failed + 1))
      printf 'KNOWN %-18s %4ss  %s (%s)\n' "$test" "$seconds" "${result#RESULT }" "$row"
      continue
    fi
    result+=" ($row, but $reason)"
  fi
  failed=$((failed + 1))
  printf 'FAIL  %-18s %4ss  %s\n' "$test" "$seconds" "${result#RESULT }"
done

if [ "$known_failed" -gt 0 ]; then
  echo "top: $known_failed known failures, listed in doc/known_issues.rst"
fi
echo "top: $passed passed, $failed failed"
[ "$failed" = 0 ]
