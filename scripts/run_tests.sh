#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run every unit and top-level test suite
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

logs=build/test
jobs=${JOBS:-$(nproc)}
unit_jobs=${TEST_UNIT_JOBS:-2}
unit_parallel=${TEST_PARALLEL:-$(( jobs / 4 > 1 ? jobs / 4 : 1 ))}
limit=${TEST_TIMEOUT:-3600}
summary_re='^[A-Za-z0-9_]+: ([0-9]+) passed, ([0-9]+) failed$'

mkdir -p "$logs"

# One compiler cache for every build of the pass and of the mutant pass after
# it, so a build that the mutant pass repeats unmutated is not compiled again
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
  export CCACHE_BASEDIR=$root
  export CCACHE_NOHASHDIR=true
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# Suites: the top-level tests first, because their build is the longest,
# then every dv/unit/*/run.sh
names=(top)
scripts=(dv/tb/run.sh)
for script in dv/unit/*/run.sh; do
  [[ -e $script ]] || continue
  names+=("$(basename "$(dirname "$script")")")
  scripts+=("$script")
done

run_suite() {
  local name=$1 script=$2 suite_jobs=$3 niceness=$4 began=$SECONDS status=0
  if [[ ! -f $script ]]; then
    echo "$script is missing" > "$logs/$name.log"
    status=127
  else
    JOBS=$suite_jobs timeout -k 30 "$limit" nice -n "$niceness" bash "$script" < /dev/null \
      > "$logs/$name.log" 2>&1 || status=$?
  fi
  echo "$((SECONDS - began))" > "$logs/$name.seconds"
  echo "$status" > "$logs/$name.rc"
}

# Run
# The top-level suite takes every core, and its longest test alone sets the
# end of the pass. The unit suites run beside it at a lower priority, so they
# use the cores it leaves idle without slowing that test.
rm -f "$logs"/*.rc "$logs"/*.seconds
began=$SECONDS
echo "test: ${scripts[0]} with JOBS=$jobs"
run_suite "${names[0]}" "${scripts[0]}" "$jobs" 0 &
top_job=$!
for i in "${!names[@]}"; do
  (( i > 0 )) || continue
  while (( $(jobs -rp | grep -cvx "$top_job") >= unit_parallel )); do
    sleep 1
  done
  echo "test: ${scripts[$i]} with JOBS=$unit_jobs"
  run_suite "${names[$i]}" "${scripts[$i]}" "$unit_jobs" 10 &
done
wait

# Collect
# A suite that exits non-zero, times out or ends without its count line
# counts one failure more than it reports.
passed=0
failed=0
for name in "${names[@]}"; do
  log=$logs/$name.log
  status=$(cat "$logs/$name.rc" 2>/dev/null || echo 1)
  seconds=$(cat "$logs/$name.seconds" 2>/dev/null || echo "?")
  line=$(grep -E "$summary_re" "$log" | tail -n 1 || true)
  suite_passed=0
  suite_failed=0
  if [[ $line =~ $summary_re ]]; then
    suite_passed=${BASH_REMATCH[1]}
    suite_failed=${BASH_REMATCH[2]}
  fi
  if [[ $status -ne 0 || -z $line ]]; then
    if [[ $suite_failed -eq 0 ]]; then
      suite_failed=1
    fi
    tail -n 20 "$log" | sed "s/^/  $name | /"
    [[ $status -eq 124 || $status -eq 137 ]] && echo "  $name | timed out after $limit s"
    [[ -z $line ]] && echo "  $name | no count line"
  fi
  passed=$((passed + suite_passed))
  failed=$((failed + suite_failed))
  printf '%-10s %d passed, %d failed in %s s (exit %s, log %s)\n' \
    "$name" "$suite_passed" "$suite_failed" "$seconds" "$status" "$log"
done

echo "test: all suites in $((SECONDS - began)) s"
echo "test: $passed passed, $failed failed"
(( failed == 0 && passed > 0 ))
