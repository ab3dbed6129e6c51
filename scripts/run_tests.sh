#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run every unit and top-level test suite
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

logs=build/test
jobs=${JOBS:-$(nproc)}
parallel=${TEST_PARALLEL:-$(( jobs > 1 ? jobs / 2 : 1 ))}
limit=${TEST_TIMEOUT:-3600}
summary_re='^[A-Za-z0-9_]+: ([0-9]+) passed, ([0-9]+) failed$'

export JOBS=$jobs
mkdir -p "$logs"

# Suites: every dv/unit/*/run.sh, then the top-level tests
names=()
scripts=()
for script in dv/unit/*/run.sh; do
  [[ -e $script ]] || continue
  names+=("$(basename "$(dirname "$script")")")
  scripts+=("$script")
done
names+=(top)
scripts+=(dv/tb/run.sh)

run_suite() {
  local name=$1 script=$2 status=0
  if [[ ! -f $script ]]; then
    echo "$script is missing" > "$logs/$name.log"
    status=127
  else
    timeout "$limit" bash "$script" < /dev/null > "$logs/$name.log" 2>&1 || status=$?
  fi
  echo "$status" > "$logs/$name.rc"
}

# Run
rm -f "$logs"/*.rc
for i in "${!names[@]}"; do
  while (( $(jobs -rp | wc -l) >= parallel )); do
    sleep 1
  done
  echo "test: ${scripts[$i]}"
  run_suite "${names[$i]}" "${scripts[$i]}" &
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
    [[ $status -eq 124 ]] && echo "  $name | timed out after $limit s"
    [[ -z $line ]] && echo "  $name | no count line"
  fi
  passed=$((passed + suite_passed))
  failed=$((failed + suite_failed))
  printf '%-10s %d passed, %d failed (exit %s, log %s)\n' \
    "$name" "$suite_passed" "$suite_failed" "$status" "$log"
done

echo "test: $passed passed, $failed failed"
(( failed == 0 && passed > 0 ))
