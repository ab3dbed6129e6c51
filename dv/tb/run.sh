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

# The slide tests probe the slide counter nets of sdw_top
probe="+define+SDW_SLIDE_PROBE"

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
  echo "OPT_FAST = -O2"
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

# A failing test listed in known_failures stays in the suite and is reported,
# but it does not fail the run.
known_file=dv/tb/known_failures
declare -A known=()
if [ -f "$known_file" ]; then
  while read -r name issue; do
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=$issue
  done < "$known_file"
fi

passed=0
failed=0
known_failed=0
for test in $tests; do
  log="$build/logs/$test.log"
  rc=$(cat "$build/logs/$test.rc" 2>/dev/null || echo 1)
  result=$(grep -m1 '^RESULT ' "$log" 2>/dev/null)
  seconds=$(cat "$build/logs/$test.time" 2>/dev/null || echo "?")
  if [ "$rc" = 0 ] && [[ "$result" == *" PASS" ]]; then
    passed=$((passed + 1))
    printf 'PASS  %-14s %4ss  %s\n' "$test" "$seconds" "${result#RESULT }"
  else
    [ -z "$result" ] && result="no result line, exit $rc"
    # A known failure that hangs is a new failure, so a time-out always counts
    if [ "$rc" = 124 ] || [ "$rc" = 137 ]; then
      result="stopped at the limit of ${TEST_TIMEOUT:-1800} s, exit $rc"
    fi
    if [ -n "${known[$test]:-}" ] && [ "$rc" != 124 ] && [ "$rc" != 137 ]; then
      known_failed=$((known_failed + 1))
      printf 'KNOWN %-14s %4ss  %s (known issue %s)\n' "$test" "$seconds" "${result#RESULT }" \
        "${known[$test]}"
    else
      failed=$((failed + 1))
      printf 'FAIL  %-14s %4ss  %s\n' "$test" "$seconds" "${result#RESULT }"
    fi
  fi
done

if [ "$known_failed" -gt 0 ]; then
  echo "top: $known_failed known failures, listed in doc/known_issues.rst"
fi
echo "top: $passed passed, $failed failed"
[ "$failed" = 0 ]
