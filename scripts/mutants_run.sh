#!/usr/bin/env bash
# =============================================================================
# mutants_run.sh : run every mutant against its catching test
# =============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
table=$(realpath -m "${MUTANT_TABLE:-$root/dv/mutants/table.csv}")
work=$(realpath -m "${MUTANT_BUILD:-$root/build/mutants}")
cores=$(nproc)
parallel=${MUTANT_PARALLEL:-$((cores > 2 ? cores * 3 / 4 : 1))}
limit=${MUTANT_TIMEOUT:-2400}
max_waivers=2
record=0
override=""
selected=()

while (($# > 0)); do
  case $1 in
    --record) record=1 ;;
    --tests)
      override=${2:-}
      shift
      ;;
    -h | --help)
      echo "usage: $0 [--record] [--tests 'CHECK ...'] [ID ...]"
      exit 0
      ;;
    *) selected+=("$1") ;;
  esac
  shift
done
if [[ -n $override && $record -eq 1 ]]; then
  echo "mutants: --tests runs other checks than the table's, so it cannot --record"
  exit 1
fi

# Settings shared by the unmutated and the mutated runs
export JOBS=${MUTANT_TEST_JOBS:-2}
export TMPDIR=${TMPDIR:-/tmp}
unset BUILD_DIR OVF_BUILD TESTS EXTRA_ARGS

# Failure evidence in a simulation log. A wall-clock kill leaves none.
evidence='%Error|%Fatal|Assertion failed|^FAIL|: FAIL|^ERROR|MISMATCH|watchdog|timeout|cycle limit|[^0-9][1-9][0-9]* failed'

start_time=$SECONDS

fail_early() {
  echo "mutants: $1"
  echo "mutants: 0 killed, 0 equivalent, 0 survived, 1 not run"
  exit 1
}

[[ -f $table ]] || fail_early "no table at $table"
git -C "$root" rev-parse --verify -q HEAD > /dev/null || fail_early "$root is not a git work tree"

# -----------------------------------------------------------------------------
# Table access
# -----------------------------------------------------------------------------
# One line per row: id, unit, in CI, waived, tests. Rows whose first test is
# slow come first, so the longest runs start at once.
list_rows() {
  python3 - "$table" "$override" "${selected[@]}" << 'EOF'
import csv, sys
override = sys.argv[2].split()
wanted = set(sys.argv[3:])
weight = {"top": 0, "ladder": 1, "eqy": 2, "levelpipe": 3}
rows = []
with open(sys.argv[1], newline="") as handle:
    for row in csv.DictReader(handle):
        if wanted and row["id"] not in wanted:
            continue
        tests = override or row["tests"].split()
        first = tests[0].split(":")[0] if tests else ""
        in_ci = "yes" if row["in_ci"].strip().lower().startswith("yes") else "no"
        waived = "waived" if row["waiver"].strip() else "-"
        rows.append((weight.get(first, 9), row["id"], row["unit"], in_ci, waived,
                     ",".join(tests) or "none"))
missing = wanted - {r[1] for r in rows}
for name in sorted(missing):
    print(f"mutants: no row {name}", file=sys.stderr)
for row in sorted(rows, key=lambda r: r[0]):
    print(*row[1:])
EOF
}

# Finds the row's old text, whatever line it is on now, and puts the new text
# in its place. Text is compared with its spacing collapsed, so a realigned
# line is still found. Where the text is gone from the row's file, every RTL
# file is searched, because a line can move into a package or a new module.
# Where the text is on several lines, the one below the row's line above is
# taken. The file and line found are printed.
apply_row() {
  python3 - "$table" "$1" "$2" << 'EOF'
import csv, pathlib, sys
table, mutant, copy = sys.argv[1:]
with open(table, newline="") as handle:
    row = next(r for r in csv.DictReader(handle) if r["id"] == mutant)
copy = pathlib.Path(copy)


def plain(text):
    return " ".join(text.split())


def above(lines, index):
    for text in reversed(lines[:index]):
        if text.strip():
            return plain(text)
    return ""


def search(names):
    found = []
    for name in names:
        lines = (copy / name).read_text().split("\n")
        found += [(name, lines, i) for i, text in enumerate(lines)
                  if plain(text) == plain(row["old"])]
    return found


home = row["file"]
found = search([home]) if (copy / home).is_file() else []
if not found:
    others = sorted(str(p.relative_to(copy)) for p in (copy / "rtl").rglob("*.sv"))
    found = search([name for name in others if name != home])
if not found:
    print(f"the old text is gone from {home} and every other RTL file")
    sys.exit(3)
if len(found) > 1:
    where = ", ".join(f"{name}:{i + 1}" for name, _, i in found)
    found = [f for f in found if row.get("above") and above(f[1], f[2]) == plain(row["above"])]
    if len(found) != 1:
        print(f"the old text is on lines {where} and its line above picks {len(found)} of them")
        sys.exit(3)
name, lines, index = found[0]
text = lines[index]
lines[index] = text[:len(text) - len(text.lstrip())] + row["new"]
(copy / name).write_text("\n".join(lines))
print(f"{name}:{index + 1}")
EOF
}

record_results() {
  python3 - "$table" "$work/results.txt" "$work/baseline" << 'EOF'
import csv, pathlib, sys
table, results, baseline = sys.argv[1:]
outcome = {}
for line in open(results):
    mutant, number, status = line.rstrip("\n").split("\t", 2)
    outcome[mutant] = (number, status)
with open(table, newline="") as handle:
    reader = csv.DictReader(handle)
    fields = reader.fieldnames
    rows = list(reader)
for row in rows:
    if row["id"] not in outcome:
        continue
    number, status = outcome[row["id"]]
    row["status"] = status
    if ":" in number:
        row["file"], row["line"] = number.rsplit(":", 1)
    if row["in_ci"].lower().startswith("yes"):
        continue
    first = row["tests"].split()[0].replace(":", "-")
    state = pathlib.Path(baseline, first + ".result")
    if state.exists() and state.read_text().strip() in ("pass", "proved"):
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
# Tests
# -----------------------------------------------------------------------------
# A test is a unit name (dv/unit/<name>/run.sh), top:<test> or
# top:<test>:<events> for one top-level test with its event count cut, or
# eqy:<name> for the proof dv/formal/eqy/<name>.eqy of the mutant against
# the unmutated design.
#
# Copies come from the committed tree, because the work tree can hold edits
# in progress.
make_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  git -C "$root" archive HEAD rtl dv scripts | tar -x -C "$1"
}

test_script() {
  case $1 in
    top:*) echo dv/tb/run.sh ;;
    *) echo "dv/unit/$1/run.sh" ;;
  esac
}

test_folder() {
  case $1 in
    top:*) echo build/tb ;;
    *) echo "build/$1" ;;
  esac
}

# The copy is fresh, so an executable in the object folder means the build
# passed, whatever the test names its binary
test_built() {
  [[ -n $(find "$1/$(test_folder "$2")/obj" -maxdepth 1 -type f -perm -u+x 2> /dev/null |
    head -n 1) ]]
}

# Simulation logs, without the build logs
test_logs() {
  local copy=$1 spec=$2
  case $spec in
    top:*)
      local name=${spec#top:}
      echo "$copy/build/tb/logs/${name%%:*}.log"
      ;;
    *) find "$copy/$(test_folder "$spec")" -name '*.log' ! -name 'build.log' 2> /dev/null ;;
  esac
}

# Prints one of: pass, killed, build-error, time-out, no-verdict; the
# reason follows on the same line.
run_simulation() {
  local spec=$1 copy=$2 log=$3 status=0
  local script top_test="" top_events=""
  script=$(test_script "$spec")
  if [[ $spec == top:* ]]; then
    top_test=${spec#top:}
    if [[ $top_test == *:* ]]; then
      top_events=${top_test#*:}
      top_test=${top_test%%:*}
    fi
  fi
  if [[ ! -f $copy/$script ]]; then
    echo "no-verdict $script is missing"
    return
  fi
  (
    cd "$copy" || exit 1
    if [[ -n $top_test ]]; then
      export TESTS=$top_test
      [[ -n $top_events ]] && export EXTRA_ARGS="+events=$top_events"
    fi
    timeout -k 30 "$limit" bash "$script" < /dev/null > "$log" 2>&1
  ) || status=$?
  if [[ $status -eq 124 || $status -eq 137 ]]; then
    echo "time-out after $limit s"
    return
  fi
  if ! test_built "$copy" "$spec"; then
    echo "build-error $(grep -h -m1 -E '%Error|error:' "$copy/$(test_folder "$spec")"/build.log \
      "$copy/$(test_folder "$spec")"/logs/build.log "$log" 2> /dev/null | head -n 1 | cut -c1-160)"
    return
  fi
  if [[ $status -eq 0 ]]; then
    echo "pass"
    return
  fi
  local hit
  hit=$(test_logs "$copy" "$spec" | tr '\n' '\0' |
    xargs -0 -r grep -h -m1 -E "$evidence" 2> /dev/null | head -n 1 | cut -c1-160)
  if [[ -n $hit ]]; then
    echo "killed $hit"
  else
    echo "no-verdict exit $status with no failure message"
  fi
}

# The proof runs in a folder holding the unmutated copy as gold and the
# mutated copy as gate. Prints proved, differs or undecided with the reason.
run_proof() {
  local spec=$1 gold=$2 gate=$3 log=$4 status=0
  local name=${spec#eqy:}
  local folder=$gate.eqy
  local config=dv/formal/eqy/$name.eqy
  if [[ ! -f $gold/$config ]]; then
    echo "undecided $config is missing"
    return
  fi
  if ! command -v eqy > /dev/null; then
    echo "undecided eqy is not installed"
    return
  fi
  rm -rf "$folder"
  mkdir -p "$folder"
  ln -s "$gold" "$folder/gold"
  ln -s "$gate" "$folder/gate"
  (cd "$folder" && timeout -k 30 "$limit" eqy -j "$JOBS" -f -d proof "gold/$config" \
    < /dev/null > "$log" 2>&1) || status=$?
  if [[ $status -eq 124 || $status -eq 137 ]]; then
    echo "undecided, time-out after $limit s"
  elif [[ $status -eq 0 ]] && grep -q 'DONE (PASS' "$log"; then
    echo "proved $(grep -c 'Proved equivalence of partition' "$log") partitions"
  elif grep -q 'partitions not equivalent' "$log"; then
    echo "differs $(grep -m1 'partitions not equivalent' "$log" | sed 's/.*partition //' | cut -c1-120)"
  else
    echo "undecided, eqy exit $status $(grep -m1 -E 'ERROR|unknown|timeout' "$log" | cut -c1-120)"
  fi
}

run_test() {
  case $1 in
    eqy:*) run_proof "$1" "$work/baseline/copy" "$2" "$3" ;;
    *) run_simulation "$@" ;;
  esac
}

# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------
# Each unmutated run has a copy of its own, so top-level runs of different
# tests never share a build folder.
baseline_job() {
  local spec=$1 tag=${1//:/-}
  local state=$work/baseline/$tag.result verdict
  if [[ $spec == eqy:* ]]; then
    # The gold design against itself must prove
    verdict=$(run_proof "$spec" "$work/baseline/copy" "$work/baseline/$tag.copy" \
      "$work/baseline/$tag.log")
    case $verdict in
      proved*) echo proved > "$state.tmp" ;;
      *) echo "fails, $verdict" > "$state.tmp" ;;
    esac
  else
    verdict=$(run_simulation "$spec" "$work/baseline/$tag.copy" "$work/baseline/$tag.log")
    if [[ $verdict == pass ]]; then
      echo pass > "$state.tmp"
    else
      echo "fails, $verdict" > "$state.tmp"
    fi
  fi
  mv "$state.tmp" "$state"
}

baseline_passes() {
  local state=$work/baseline/${1//:/-}.result
  while [[ ! -f $state ]]; do sleep 5; done
  [[ $(cat "$state") == pass || $(cat "$state") == proved ]]
}

# Runs the catching tests in order and stops at the first kill
mutant_job() {
  local mutant=$1 tests=$2 copy=$work/$mutant
  local outcome="" passed="" skipped="" verdict spec number
  make_copy "$copy"
  if ! number=$(apply_row "$mutant" "$copy"); then
    printf '%s\tnot run, %s\n' "-" "$number" > "$work/$mutant.result"
    return
  fi
  for spec in ${tests//,/ }; do
    verdict=$(run_test "$spec" "$copy" "$work/$mutant.${spec//:/-}.log")
    if ! baseline_passes "$spec"; then
      skipped="$skipped, $spec not counted as it fails unmutated"
      continue
    fi
    case $verdict in
      killed*)
        outcome="killed by $spec${verdict#killed}"
        break
        ;;
      proved*)
        outcome="equivalent, proved by $spec (${verdict#proved })"
        break
        ;;
      pass) passed="$passed $spec" ;;
      differs*) passed="$passed $spec (${verdict#differs })" ;;
      build-error*)
        outcome="not run, build error${verdict#build-error}"
        break
        ;;
      *) skipped="$skipped, $spec $verdict" ;;
    esac
  done

  # A row survives only when every test it could run passed
  if [[ -z $outcome && -n $passed ]]; then
    outcome="survived${passed}${skipped}"
  elif [[ -z $outcome ]]; then
    outcome="not run${skipped}"
  fi
  printf '%s\t%s\n' "$number" "$outcome" > "$work/$mutant.result"
}

# -----------------------------------------------------------------------------
# Queue: unmutated runs first, then the mutants
# -----------------------------------------------------------------------------
mkdir -p "$work/baseline"
rm -f "$work"/baseline/*.result "$work"/M*.result
mapfile -t rows < <(list_rows)
[[ ${#rows[@]} -gt 0 ]] || fail_early "no rows selected"

needed=()
for row in "${rows[@]}"; do
  read -r _ _ _ _ tests <<< "$row"
  for spec in ${tests//,/ }; do
    [[ " ${needed[*]} " == *" $spec "* ]] || needed+=("$spec")
  done
done

make_copy "$work/baseline/copy"
for spec in "${needed[@]}"; do
  if [[ $spec == eqy:* ]]; then
    make_copy "$work/baseline/${spec//:/-}.copy"
  else
    cp -a "$work/baseline/copy" "$work/baseline/${spec//:/-}.copy.tmp"
    rm -rf "$work/baseline/${spec//:/-}.copy"
    mv "$work/baseline/${spec//:/-}.copy.tmp" "$work/baseline/${spec//:/-}.copy"
  fi
done
echo "mutants: ${#rows[@]} rows, unmutated runs of ${needed[*]}, $parallel at a time"

wait_for_slot() {
  while (($(jobs -rp | wc -l) >= parallel)); do sleep 2; done
}

for spec in "${needed[@]}"; do
  wait_for_slot
  baseline_job "$spec" &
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
for spec in "${needed[@]}"; do
  echo "unmutated $spec: $(cat "$work/baseline/${spec//:/-}.result")"
done

killed=0
equivalent=0
survived=0
not_run=0
blocking=0
waivers=0
: > "$work/results.txt"
mapfile -t ordered < <(printf '%s\n' "${rows[@]}" | sort)
for row in "${ordered[@]}"; do
  read -r mutant unit in_ci waived tests <<< "$row"
  result=$(cat "$work/$mutant.result" 2> /dev/null || printf '%s\t%s' "-" "not run, no result")
  number=${result%%$'\t'*}
  result=${result#*$'\t'}
  printf '%s\t%s\t%s\n' "$mutant" "$number" "$result" >> "$work/results.txt"
  [[ $waived == waived ]] && waivers=$((waivers + 1))
  mark=""
  case $result in
    killed*) killed=$((killed + 1)) ;;
    equivalent*)
      equivalent=$((equivalent + 1))
      if [[ $waived != waived ]]; then
        mark=" (needs a waiver)"
        [[ $in_ci == yes ]] && blocking=$((blocking + 1))
      fi
      ;;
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
  printf '%-4s %-12s at %-30s in CI %-3s  %s%s\n' "$mutant" "$unit" "$number" "$in_ci" \
    "$result" "$mark"
done

if ((waivers > max_waivers)); then
  echo "mutants: $waivers rows are waived, at most $max_waivers may be"
  blocking=$((blocking + 1))
fi
if ((record)); then
  record_results
  echo "mutants: results recorded in $table"
fi

echo "mutants: $killed killed, $equivalent equivalent, $survived survived, $not_run not run" \
  "in $((SECONDS - start_time)) s"
((blocking == 0))
