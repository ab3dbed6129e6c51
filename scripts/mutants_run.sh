#!/usr/bin/env bash
# =============================================================================
# mutants_run.sh : run every mutant against its catching check
# =============================================================================

# The braces make bash read the whole script before it runs any of it, so an
# edit made during a long pass cannot change the pass.
{
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
table=$(realpath -m "${MUTANT_TABLE:-$root/dv/mutants/table.csv}")
work=$(realpath -m "${MUTANT_BUILD:-$root/build/mutants}")
test_jobs=${MUTANT_TEST_JOBS:-2}
cores=${JOBS:-$(nproc)}
parallel=${MUTANT_JOBS:-$((cores / test_jobs > 0 ? cores / test_jobs : 1))}
limit=${MUTANT_TIMEOUT:-1800}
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
export JOBS=$test_jobs
export TMPDIR=${TMPDIR:-/tmp}
unset BUILD_DIR OVF_BUILD TESTS EXTRA_ARGS SEEDS OVF_SEEDS OVF_OPS EVENTS

# Compiler cache for the simulator builds, shared with make test. Verilator
# flattens a testbench into one model, so a mutated line rebuilds it, but the
# runtime library, the testbench's C++ models and every generated file that
# the mutant leaves unchanged come from the cache, and so does every
# unmutated build that make test has already compiled. Every copy lies under
# the repository, so their paths do not count, and generated headers are
# always new, so their times are not checked.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
  export CCACHE_BASEDIR=$root
  export CCACHE_NOHASHDIR=true
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# Lines that show a check, an assertion or a testbench watchdog firing. A
# crash, a run stopped by a wall-clock limit and a simulator error such as a
# model that does not converge print none of them.
evidence='Assertion failed|^%(Error|Fatal): [^ ]+\.s?vh?:[0-9]+:|(^|: )(ERROR|FAIL)\b|MISMATCH|watchdog|^[a-z]+: timeout$|: [0-9]+ passed, [1-9][0-9]* failed$'
not_evidence="didn't converge"

start_time=$SECONDS

# Stops a process and everything below it. Each process is frozen before its
# children are listed, so nothing in the tree can start another one meanwhile.
stop_tree() {
  local frozen=() queue=("$1") pid child
  while ((${#queue[@]} > 0)); do
    pid=${queue[0]}
    queue=("${queue[@]:1}")
    kill -STOP "$pid" 2> /dev/null || continue
    frozen+=("$pid")
    for child in $(ps -o pid= --ppid "$pid"); do queue+=("$child"); done
  done
  ((${#frozen[@]} > 0)) && kill -KILL "${frozen[@]}" 2> /dev/null
  return 0
}

fail_early() {
  echo "mutants: $1"
  echo "mutants: 0 killed, 0 equivalent, 0 survived, 1 error, 0 gone"
  exit 1
}

[[ -f $table ]] || fail_early "no table at $table"
git -C "$root" rev-parse --verify -q HEAD > /dev/null || fail_early "$root is not a git work tree"

# -----------------------------------------------------------------------------
# Table access
# -----------------------------------------------------------------------------
# One line per row: id, unit, in CI, waived, checks. Rows whose check runs
# longest come first.
list_rows() {
  python3 - "$table" "$override" "${selected[@]}" << 'EOF'
import csv, sys
override = sys.argv[2].split()
wanted = set(sys.argv[3:])
weight = {"top": 0, "levelpipe": 1, "ladder": 2, "eqy": 3, "sby": 3, "snap": 4, "regs": 5}
rows = []
with open(sys.argv[1], newline="") as handle:
    for row in csv.DictReader(handle):
        if wanted and row["id"] not in wanted:
            continue
        checks = override or row["tests"].split()
        first = checks[0].split(":")[0] if checks else ""
        in_ci = "yes" if row["in_ci"].strip().lower().startswith("yes") else "no"
        # Other checks than the table's must kill or prove, waiver or not
        waived = "waived" if row["waiver"].strip() and not override else "-"
        rows.append((weight.get(first, 9), row["id"], row["unit"], in_ci, waived,
                     ",".join(checks) or "none"))
missing = wanted - {r[1] for r in rows}
for name in sorted(missing):
    print(f"mutants: no row {name}", file=sys.stderr)
for row in sorted(rows, key=lambda r: r[0]):
    print(*row[1:])
EOF
}

# Finds the row's old text, whatever line it is on now, and puts the new text
# in its place. Text is compared with its spacing collapsed, so a realigned
# line is still found. Where the text is gone from the row's file, the other
# files of the row's unit and the shared package are searched, because a line
# can move into a new module of its unit. Where the text is on several lines,
# the one below the row's line above is taken. The file and line found are
# printed. Exit status 3 means the line is gone, 4 that it is not unique.
apply_row() {
  python3 - "$table" "$1" "$2" "${3:-apply}" << 'EOF'
import csv, pathlib, sys
table, mutant, copy, mode = sys.argv[1:]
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
    sys.dont_write_bytecode = True
    sys.path.insert(0, str(copy / "scripts"))
    import mutants_draw
    others = mutants_draw.unit_files(row["unit"]) + ["rtl/sdw_pkg.sv"]
    found = search([name for name in others if name != home and (copy / name).is_file()])
if not found:
    print(f"the old text is in neither {home} nor any other file of {row['unit']}")
    sys.exit(3)
if len(found) > 1:
    where = ", ".join(f"{name}:{i + 1}" for name, _, i in found)
    found = [f for f in found if row.get("above") and above(f[1], f[2]) == plain(row["above"])]
    if len(found) != 1:
        print(f"the old text is on lines {where} and its line above picks {len(found)} of them")
        sys.exit(4)
name, lines, index = found[0]
text = lines[index]
lines[index] = text[:len(text) - len(text.lstrip())] + row["new"]
if mode == "apply":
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
    if state.exists() and state.read_text().startswith(("pass", "proved", "bounded")):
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
# Copies
# -----------------------------------------------------------------------------
# Copies come from the committed tree, because the work tree can hold edits
# in progress.
make_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  git -C "$root" archive HEAD rtl dv scripts | tar -x -C "$1"
}

test_name() {
  case $1 in
    top:*) echo top ;;
    *) echo "$1" ;;
  esac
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

# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
# A check is a unit test (<unit>, dv/unit/<unit>/run.sh), one top-level test
# (top:<test> or top:<test>:<events>), or a miter of the mutated design
# against the unmutated one (sby:<name> for dv/formal/sby/<name>.sby).

# Simulation logs, without the build logs
test_logs() {
  local copy=$1 spec=$2
  case $spec in
    top:*)
      local name=${spec#top:}
      echo "$copy/build/tb/logs/${name%%:*}.log"
      ;;
    *) find "$copy/$(test_folder "$spec")" -name '*.log' ! -name '*build.log' 2> /dev/null ;;
  esac
}

# First line of a check's simulation logs that shows a failure
first_failure() {
  test_logs "$1" "$2" | tr '\n' '\0' |
    xargs -0 -r grep -h -E "$evidence" 2> /dev/null | grep -v "$not_evidence" |
    head -n 1 | cut -c1-160
}

# A fresh executable in the object folder means the build passed
built() {
  [[ -n $(find "$1/$(test_folder "$2")/obj" -maxdepth 1 -type f -perm -u+x \
    -newer "$1/.started" 2> /dev/null | head -n 1) ]]
}

# Prints pass, killed or error, with the reason on the same line. With a
# fourth argument of early, the check is stopped at the first failure in its
# simulation logs, which is used only where the unmutated run printed none.
run_simulation() {
  local spec=$1 copy=$2 log=$3 mode=${4:-full} status=0
  local script name top_test="" top_events="" summary failed hit check
  script=$(test_script "$spec")
  name=$(test_name "$spec")
  if [[ $spec == top:* ]]; then
    top_test=${spec#top:}
    if [[ $top_test == *:* ]]; then
      top_events=${top_test#*:}
      top_test=${top_test%%:*}
    fi
  fi
  if [[ ! -f $copy/$script ]]; then
    echo "error, $script is missing"
    return
  fi
  touch "$copy/.started"
  (
    cd "$copy" || exit 1
    if [[ -n $top_test ]]; then
      export TESTS=$top_test
      [[ -n $top_events ]] && export EXTRA_ARGS="+events=$top_events"
    fi
    # Line-buffered output keeps what a simulation printed before a
    # timeout command inside the check stopped it
    exec timeout -k 30 "$limit" stdbuf -oL -eL bash "$script" < /dev/null > "$log" 2>&1
  ) &
  check=$!
  while kill -0 "$check" 2> /dev/null; do
    if [[ $mode == early ]] && built "$copy" "$spec"; then
      hit=$(first_failure "$copy" "$spec")
      if [[ -n $hit ]]; then
        stop_tree "$check"
        wait "$check" 2> /dev/null
        echo "killed, $hit (stopped at the first failure)"
        return
      fi
    fi
    sleep 2
  done
  wait "$check" || status=$?
  if [[ $status -eq 124 || $status -eq 137 ]]; then
    echo "error, stopped at the wall-clock limit of $limit s"
    return
  fi

  if ! built "$copy" "$spec"; then
    hit=$(grep -h -m1 -E '%Error|error:' "$copy/$(test_folder "$spec")"/*build.log \
      "$copy/$(test_folder "$spec")"/logs/build.log "$log" 2> /dev/null | head -n 1 | cut -c1-160)
    echo "error, build failed: ${hit:-no message}"
    return
  fi

  summary=$(grep -E "^$name: [0-9]+ passed, [0-9]+ failed$" "$log" | tail -n 1)
  if [[ -z $summary ]]; then
    echo "error, no summary line (exit $status)"
    return
  fi
  failed=${summary##*passed, }
  failed=${failed%% failed}
  if [[ $status -eq 0 && $failed -eq 0 ]]; then
    echo "pass"
    return
  fi
  hit=$(first_failure "$copy" "$spec")
  if [[ -n $hit ]]; then
    echo "killed, $hit"
  else
    echo "error, $summary (exit $status) with no failed check, assertion or watchdog in its logs"
  fi
}

# The proof runs in a folder holding the unmutated copy as gold and the
# mutated copy as gate. Prints proved, differs or undecided with the reason.
run_proof() {
  local spec=$1 gold=$2 gate=$3 log=$4 status=0
  local tool=${spec%%:*} name=${spec#*:}
  local folder=$gate.$tool config options
  config=dv/formal/$tool/$name.$tool
  if [[ ! -f $gold/$config ]]; then
    echo "undecided, $config is missing"
    return
  fi
  if ! command -v "$tool" > /dev/null; then
    echo "undecided, $tool is not installed"
    return
  fi
  rm -rf "$folder"
  mkdir -p "$folder"
  ln -s "$gold" "$folder/gold"
  ln -s "$gate" "$folder/gate"
  options=(-f -d proof)
  [[ $tool == eqy ]] && options+=(-j "$JOBS")
  (cd "$folder" && timeout -k 30 "$limit" "$tool" "${options[@]}" "gold/$config" \
    < /dev/null > "$log" 2>&1) || status=$?
  # A bounded miter that finds no difference is no proof
  if [[ $status -eq 124 || $status -eq 137 ]]; then
    echo "undecided, stopped at the wall-clock limit of $limit s"
  elif [[ $tool == eqy ]]; then
    if [[ $status -eq 0 ]] && grep -q 'Successfully proved designs equivalent' "$log"; then
      echo "proved by eqy, $(grep -c 'Proved equivalence of partition' "$log") partitions"
    elif grep -q 'partitions not equivalent' "$log"; then
      echo "differs, $(grep -m1 'partitions not equivalent' "$log" | sed 's/.*partition //' | cut -c1-120)"
    else
      echo "undecided, eqy exit $status $(grep -m1 -E 'Could not prove|ERROR|error' "$log" | cut -c1-120)"
    fi
  elif [[ $status -eq 0 ]] && grep -q 'DONE (PASS' "$log"; then
    if grep -qE '^mode +bmc' "$gold/$config"; then
      echo "bounded, no difference in $(awk '$1 == "depth" {print $2}' "$gold/$config") cycles from the zero state"
    else
      echo "proved by sby, $(awk '$1 == "mode" {print $2}' "$gold/$config") with $(grep -A1 '^\[engines\]' "$gold/$config" | tail -n 1)"
    fi
  elif grep -q 'DONE (FAIL' "$log"; then
    echo "differs, $(grep -m1 -E 'Assert failed|failed assertion' "$log" | cut -c1-120)"
  else
    echo "undecided, $tool exit $status $(grep -m1 -E 'ERROR|UNKNOWN|timeout' "$log" | cut -c1-120)"
  fi
}

run_check() {
  local mode=full
  [[ -f $work/baseline/${1//:/-}.quiet ]] && mode=early
  case $1 in
    sby:* | eqy:*) run_proof "$1" "$work/baseline/copy" "$2" "$3" ;;
    *) run_simulation "$1" "$2" "$3" "$mode" ;;
  esac
}

# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------
# Each unmutated check has a copy of its own, so checks that share a build
# folder never meet.
baseline_job() {
  local spec=$1 tag=${1//:/-} began=$SECONDS verdict state
  state=$work/baseline/$tag.result
  if [[ $spec == sby:* || $spec == eqy:* ]]; then
    # The unmutated design must prove equal to itself
    verdict=$(run_proof "$spec" "$work/baseline/copy" "$work/baseline/$tag.copy" \
      "$work/baseline/$tag.log")
  else
    verdict=$(run_simulation "$spec" "$work/baseline/$tag.copy" "$work/baseline/$tag.log")
  fi
  case $verdict in
    pass | proved* | bounded*) ;;
    *) verdict="fails, $verdict" ;;
  esac

  # A check whose unmutated logs show no failure line can stop a mutant at
  # its first one
  if [[ $verdict == pass ]]; then
    [[ -z $(first_failure "$work/baseline/$tag.copy" "$spec") ]] && touch "$work/baseline/$tag.quiet"
  fi
  echo "$verdict in $((SECONDS - began)) s" > "$state.tmp"
  mv "$state.tmp" "$state"
}

baseline_state() {
  local state=$work/baseline/${1//:/-}.result
  if [[ ! -f $state ]]; then
    echo waiting
  elif [[ $(cat "$state") =~ ^(pass|proved|bounded) ]]; then
    echo pass
  else
    echo fails
  fi
}

# Runs the catching checks in order and stops at the first kill
mutant_job() {
  local mutant=$1 checks=$2 copy=$work/$mutant began=$SECONDS
  local outcome="" passed="" verdict spec number when
  when=$(date -u '+%Y-%m-%d %H:%M UTC')
  make_copy "$copy"
  number=$(apply_row "$mutant" "$copy")
  case $? in
    0) ;;
    3)
      printf '%s\t%s\n' "-" "gone, $number" > "$work/$mutant.result"
      return
      ;;
    *)
      printf '%s\t%s\n' "-" "error, not applied: $number" > "$work/$mutant.result"
      return
      ;;
  esac
  for spec in ${checks//,/ }; do
    verdict=$(run_check "$spec" "$copy" "$work/$mutant.${spec//:/-}.log")
    case $verdict in
      killed*)
        outcome="killed by $spec${verdict#killed}"
        break
        ;;
      proved*)
        outcome="equivalent, $spec ${verdict#proved }"
        break
        ;;
      pass) passed="$passed $spec" ;;
      differs* | bounded*) passed="$passed $spec ($verdict)" ;;
      *)
        outcome="error in $spec: ${verdict#error, }"
        break
        ;;
    esac
  done

  # A row survives only when every check it names ran and none failed
  [[ -n $outcome ]] || outcome="survived${passed}"
  printf '%s\t%s, run %s in %d s\n' "$number" "$outcome" "$when" $((SECONDS - began)) \
    > "$work/$mutant.result"
}

# -----------------------------------------------------------------------------
# Queue
# -----------------------------------------------------------------------------
# The unmutated checks start first. A row starts once every check it names
# has passed unmutated, and is not run if one of them fails there.
mkdir -p "$work/baseline"
rm -f "$work"/baseline/*.result "$work"/baseline/*.quiet "$work"/*.result "$work/jobs" "$work/test_jobs"
mapfile -t rows < <(list_rows)
[[ ${#rows[@]} -gt 0 ]] || fail_early "no rows selected"

needed=()
for row in "${rows[@]}"; do
  read -r _ _ _ _ checks <<< "$row"
  for spec in ${checks//,/ }; do
    [[ " ${needed[*]} " == *" $spec "* ]] || needed+=("$spec")
  done
done

make_copy "$work/baseline/copy"
for spec in "${needed[@]}"; do
  rm -rf "$work/baseline/${spec//:/-}.copy"
  cp -a "$work/baseline/copy" "$work/baseline/${spec//:/-}.copy"
done
# A row whose line is gone is reported at once, whatever its checks do
for row in "${rows[@]}"; do
  read -r mutant _ <<< "$row"
  number=$(apply_row "$mutant" "$work/baseline/copy" find)
  [[ $? -eq 3 ]] && printf '%s\t%s\n' "-" "gone, $number" > "$work/$mutant.result"
done

echo "mutants: ${#rows[@]} rows, unmutated runs of ${needed[*]}," \
  "$parallel at a time with JOBS=$JOBS, wall-clock limit $limit s"

running() {
  jobs -rp | wc -l
}

# A stopped pass stops its checks too
trap 'for job in $(jobs -p); do stop_tree "$job"; done; exit 130' INT TERM

for spec in "${needed[@]}"; do
  while (($(running) >= parallel)); do sleep 2; done
  baseline_job "$spec" &
done

# A number written into the file jobs in the work folder changes the checks
# at a time for the rest of the pass, and one in test_jobs the build jobs of
# every check started after it.
pending=("${rows[@]}")
while ((${#pending[@]} > 0)); do
  if [[ -f $work/jobs ]] && [[ $(cat "$work/jobs") =~ ^[1-9][0-9]*$ ]]; then
    parallel=$(cat "$work/jobs")
  fi
  if [[ -f $work/test_jobs ]] && [[ $(cat "$work/test_jobs") =~ ^[1-9][0-9]*$ ]]; then
    export JOBS=$(cat "$work/test_jobs")
  fi
  left=()
  for row in "${pending[@]}"; do
    read -r mutant _ _ _ checks <<< "$row"
    [[ -f $work/$mutant.result ]] && continue
    ready=pass
    for spec in ${checks//,/ }; do
      case $(baseline_state "$spec") in
        fails) ready=fails ;;
        waiting) [[ $ready == fails ]] || ready=waiting ;;
      esac
    done
    if [[ $ready == fails ]]; then
      printf '%s\t%s\n' "-" "error, a check it names fails unmutated" > "$work/$mutant.result"
    elif [[ $ready == waiting ]] || (($(running) >= parallel)); then
      left+=("$row")
    else
      mutant_job "$mutant" "$checks" &
    fi
  done
  pending=("${left[@]}")
  ((${#pending[@]} == 0)) || sleep 2
done
wait

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
broken=0
for spec in "${needed[@]}"; do
  echo "unmutated $spec: $(cat "$work/baseline/${spec//:/-}.result")"
  [[ $(baseline_state "$spec") == pass ]] || broken=$((broken + 1))
done

killed=0
equivalent=0
survived=0
errors=0
gone=0
blocking=0
waivers=0
: > "$work/results.txt"
mapfile -t ordered < <(printf '%s\n' "${rows[@]}" | sort)
for row in "${ordered[@]}"; do
  read -r mutant unit in_ci waived checks <<< "$row"
  result=$(cat "$work/$mutant.result" 2> /dev/null || printf '%s\t%s' "-" "error, no result")
  number=${result%%$'\t'*}
  result=${result#*$'\t'}
  printf '%s\t%s\t%s\n' "$mutant" "$number" "$result" >> "$work/results.txt"
  [[ $waived == waived ]] && waivers=$((waivers + 1))
  mark=""
  case $result in
    killed*) killed=$((killed + 1)) ;;
    equivalent*) equivalent=$((equivalent + 1)) ;;
    survived*)
      survived=$((survived + 1))
      if [[ $waived == waived ]]; then
        mark=" (waived)"
      elif [[ $in_ci == yes ]]; then
        blocking=$((blocking + 1))
      fi
      ;;
    gone*)
      # The row must move to removed.csv, so the pass fails until it does
      gone=$((gone + 1))
      blocking=$((blocking + 1))
      ;;
    *)
      errors=$((errors + 1))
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
if ((broken > 0)); then
  echo "mutants: $broken checks fail unmutated"
  blocking=$((blocking + 1))
fi
if ((record)); then
  record_results
  echo "mutants: results recorded in $table"
fi

echo "mutants: $killed killed, $equivalent equivalent, $survived survived, $errors error," \
  "$gone gone in $((SECONDS - start_time)) s"
((blocking == 0))
exit
}
