#!/usr/bin/env bash
# =============================================================================
# mutants_run.sh : run every mutant against its catching test
# =============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
table=$(realpath -m "${MUTANT_TABLE:-$root/dv/mutants/table.csv}")
work=$(realpath -m "${MUTANT_BUILD:-$root/build/mutants}")
parallel=${JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-900}
max_waivers=2
record=0
selected=()

for arg in "$@"; do
  case $arg in
    --record) record=1 ;;
    -h | --help)
      echo "usage: $0 [--record] [ID ...]"
      exit 0
      ;;
    *) selected+=("$arg") ;;
  esac
done

# Settings shared by the unmutated and the mutated runs
export JOBS=${MUTANT_TEST_JOBS:-2}
export TMPDIR=${TMPDIR:-/tmp}
unset BUILD_DIR OVF_BUILD

# Failure evidence in a simulation log. A wall-clock kill leaves none.
evidence='%Error|%Fatal|Assertion failed|^FAIL|: FAIL|^ERROR|MISMATCH|watchdog|timeout|[^0-9][1-9][0-9]* failed'

[[ -f $table ]] || {
  echo "mutants: no table at $table"
  echo "mutants: 0 killed, 0 survived, 1 not run"
  exit 1
}

# -----------------------------------------------------------------------------
# Table access
# -----------------------------------------------------------------------------
list_rows() {
  python3 - "$table" "${selected[@]}" <<'EOF'
import csv, sys
wanted = set(sys.argv[2:])
with open(sys.argv[1], newline="") as handle:
    for row in csv.DictReader(handle):
        if wanted and row["id"] not in wanted:
            continue
        in_ci = "yes" if row["in_ci"].strip().lower().startswith("yes") else "no"
        waived = "waived" if row["waiver"].strip() else "-"
        print(row["id"], row["unit"], in_ci, waived, ",".join(row["tests"].split()))
EOF
}

apply_row() {
  python3 - "$table" "$1" "$2" <<'EOF'
import csv, pathlib, sys
table, mutant, copy = sys.argv[1:]
row = next(r for r in csv.DictReader(open(table, newline="")) if r["id"] == mutant)
path = pathlib.Path(copy) / row["file"]
lines = path.read_text().split("\n")
number = int(row["line"])
if number > len(lines) or lines[number - 1].strip() != row["old"]:
    moved = [str(i + 1) for i, text in enumerate(lines) if text.strip() == row["old"]]
    hint = f", text now at line {','.join(moved)}" if moved else ", text gone"
    print(f"{row['file']}:{number} no longer holds the old text{hint}")
    sys.exit(3)
text = lines[number - 1]
lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
path.write_text("\n".join(lines))
EOF
}

record_results() {
  python3 - "$table" "$work/results.txt" "$work/baseline" <<'EOF'
import csv, pathlib, sys
table, results, baseline = sys.argv[1:]
outcome = {}
for line in open(results):
    mutant, status = line.rstrip("\n").split("\t", 1)
    outcome[mutant] = status
with open(table, newline="") as handle:
    reader = csv.DictReader(handle)
    fields = reader.fieldnames
    rows = list(reader)
for row in rows:
    if row["id"] not in outcome:
        continue
    row["status"] = outcome[row["id"]]
    if row["in_ci"].lower().startswith("yes"):
        continue
    first = row["tests"].split()[0]
    state = pathlib.Path(baseline, first + ".result")
    if state.exists() and state.read_text().strip() == "pass":
        row["in_ci"] = "yes"
    elif state.exists():
        row["in_ci"] = f"no, {first} fails unmutated"
with open(table, "w", newline="") as handle:
    writer = csv.DictWriter(handle, fieldnames=fields, lineterminator="\n")
    writer.writeheader()
    writer.writerows(rows)
EOF
}

# -----------------------------------------------------------------------------
# Running one test in a copy
# -----------------------------------------------------------------------------
# Copies come from the committed tree, because the line numbers in the
# table refer to it and the work tree can hold edits in progress.
make_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  git -C "$root" archive HEAD rtl dv scripts | tar -x -C "$1"
}

test_script() {
  if [[ $1 == top ]]; then echo dv/tb/run.sh; else echo "dv/unit/$1/run.sh"; fi
}

test_folder() {
  if [[ $1 == top ]]; then echo build/tb; else echo "build/$1"; fi
}

test_binary() {
  case $1 in
    top) echo build/tb/obj/tb_top ;;
    regs) echo build/regs/obj/Vtb_regs ;;
    ovf) echo build/ovf/obj/sdw_ovf_tb ;;
    *) echo "build/$1/obj/tb_$1" ;;
  esac
}

# Prints one of: pass, killed, build-error, time-out, no-verdict; the
# reason follows on the same line.
run_test() {
  local name=$1 copy=$2 log=$3 status=0
  local script
  script=$(test_script "$name")
  if [[ ! -f $copy/$script ]]; then
    echo "no-verdict $script is missing"
    return
  fi
  (cd "$copy" && timeout "$limit" bash "$script" < /dev/null > "$log" 2>&1) || status=$?
  if [[ $status -eq 124 ]]; then
    echo "time-out after $limit s"
    return
  fi
  if [[ ! -x $copy/$(test_binary "$name") ]]; then
    echo "build-error $(grep -h -m1 -E '%Error|error:' "$copy/$(test_folder "$name")"/build.log \
      "$copy/$(test_folder "$name")"/logs/build.log "$log" 2>/dev/null | head -n 1 | cut -c1-160)"
    return
  fi
  if [[ $status -eq 0 ]]; then
    echo "pass"
    return
  fi
  local hit
  hit=$(find "$copy/$(test_folder "$name")" -name '*.log' ! -name 'build.log' -print0 |
    xargs -0 grep -h -m1 -E "$evidence" 2>/dev/null | head -n 1 | cut -c1-160)
  if [[ -n $hit ]]; then
    echo "killed $hit"
  elif grep -q -E 'exit 124|timed out' "$log"; then
    echo "time-out inside $script"
  else
    echo "no-verdict exit $status with no failure message"
  fi
}

baseline_job() {
  local name=$1 copy=$work/baseline/copy
  local verdict
  verdict=$(run_test "$name" "$copy" "$work/baseline/$name.log")
  if [[ $verdict == pass ]]; then
    echo pass > "$work/baseline/$name.result.tmp"
  else
    echo "fails, ${verdict}" > "$work/baseline/$name.result.tmp"
  fi
  mv "$work/baseline/$name.result.tmp" "$work/baseline/$name.result"
}

baseline_passes() {
  local state=$work/baseline/$1.result
  while [[ ! -f $state ]]; do sleep 5; done
  [[ $(cat "$state") == pass ]]
}

# Runs the catching tests in order and stops at the first kill
mutant_job() {
  local mutant=$1 tests=$2 copy=$work/$mutant
  local outcome="" passed="" skipped="" verdict test
  make_copy "$copy"
  if ! reason=$(apply_row "$mutant" "$copy"); then
    printf 'does not apply, %s\n' "$reason" > "$work/$mutant.result"
    return
  fi
  for test in ${tests//,/ }; do
    if ! baseline_passes "$test"; then
      skipped="$skipped, $test not run as it fails unmutated"
      continue
    fi
    verdict=$(run_test "$test" "$copy" "$work/$mutant.$test.log")
    case $verdict in
      killed*)
        outcome="killed by $test${verdict#killed}"
        break
        ;;
      pass) passed="$passed $test" ;;
      build-error*)
        outcome="not run, build error${verdict#build-error}"
        break
        ;;
      *) skipped="$skipped, $test $verdict" ;;
    esac
  done

  # A row survives only when every test it could run passed
  if [[ -z $outcome && -n $passed ]]; then
    outcome="survived${passed}${skipped}"
  elif [[ -z $outcome ]]; then
    outcome="not run${skipped}"
  fi
  printf '%s\n' "$outcome" > "$work/$mutant.result"
}

# -----------------------------------------------------------------------------
# Queue: unmutated runs first, then the mutants
# -----------------------------------------------------------------------------
mkdir -p "$work/baseline"
rm -f "$work"/baseline/*.result "$work"/M*.result
mapfile -t rows < <(list_rows)
if [[ ${#rows[@]} -eq 0 ]]; then
  echo "mutants: no rows selected"
  echo "mutants: 0 killed, 0 survived, 1 not run"
  exit 1
fi

needed=()
for row in "${rows[@]}"; do
  read -r _ _ _ _ tests <<< "$row"
  for test in ${tests//,/ }; do
    [[ " ${needed[*]} " == *" $test "* ]] || needed+=("$test")
  done
done

make_copy "$work/baseline/copy"
echo "mutants: ${#rows[@]} rows, unmutated runs of ${needed[*]}, $parallel at a time"

wait_for_slot() {
  while (($(jobs -rp | wc -l) >= parallel)); do sleep 2; done
}

for test in "${needed[@]}"; do
  wait_for_slot
  baseline_job "$test" &
done
for row in "${rows[@]}"; do
  read -r mutant _ _ _ tests <<< "$row"
  wait_for_slot
  mutant_job "$mutant" "$tests" &
done
wait

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
for test in "${needed[@]}"; do
  echo "unmutated $test: $(cat "$work/baseline/$test.result")"
done

killed=0
survived=0
not_run=0
blocking=0
waivers=0
: > "$work/results.txt"
for row in "${rows[@]}"; do
  read -r mutant unit in_ci waived tests <<< "$row"
  result=$(cat "$work/$mutant.result" 2>/dev/null || echo "not run, no result")
  printf '%s\t%s\n' "$mutant" "$result" >> "$work/results.txt"
  [[ $waived == waived ]] && waivers=$((waivers + 1))
  mark=""
  case $result in
    killed*) killed=$((killed + 1)) ;;
    survived*)
      survived=$((survived + 1))
      if [[ $waived == waived ]]; then
        mark=" (waived)"
      elif [[ $in_ci == yes ]]; then
        blocking=$((blocking + 1))
      fi
      ;;
    *)
      not_run=$((not_run + 1))
      [[ $in_ci == yes ]] && blocking=$((blocking + 1))
      ;;
  esac
  printf '%-4s %-12s in CI %-3s  %s%s\n' "$mutant" "$unit" "$in_ci" "$result" "$mark"
done

if ((waivers > max_waivers)); then
  echo "mutants: $waivers survivors are waived, at most $max_waivers may be"
  blocking=$((blocking + 1))
fi
if ((record)); then
  record_results
  echo "mutants: results recorded in $table"
fi

echo "mutants: $killed killed, $survived survived, $not_run not run"
((blocking == 0))
