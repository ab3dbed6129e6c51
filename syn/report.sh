#!/usr/bin/env bash
# =============================================================================
# report.sh : synthesis figures from the flow reports
# =============================================================================
set -euo pipefail

usage="usage: report.sh REPORTS_DIR PATHS_LOG STAT_FILE..."
reports=${1:?$usage}
paths_log=${2:?$usage}
shift 2
(($# > 0)) || { echo "$usage" >&2; exit 1; }
stat_files=("$@")
timing_file=$reports/1_Post_synthesis.rpt

fail() {
  echo "report: $*" >&2
  exit 1
}

for file in "${stat_files[@]}" "$timing_file" "$paths_log"; do
  [[ -s $file ]] || fail "missing or empty $file"
done

# -----------------------------------------------------------------------------
# Cell, flop and macro counts and area
# -----------------------------------------------------------------------------
# A netlist whose units are black boxes counts them as cells, so those are
# taken off, and each unit counts once per black box instance. Stat files
# must therefore come before the files of the units they hold.
count() {
  awk "$1" "$2"
}
declare -A weight=()
declare -A counted=()
cells=0
flops=0
macros=0
area=0
for file in "${stat_files[@]}"; do
  module=$(count '/^=== .* ===$/ { print $2; exit }' "$file")
  [[ -n $module ]] || fail "no module name in $file"
  counted[$module]=1
  times=${weight[$module]:-1}
  while read -r number box; do
    box=${box#\\}
    [[ -z ${counted[$box]:-} ]] || fail "stat of $box comes before the stat that holds it"
    weight[$box]=$(( ${weight[$box]:-0} + number * times ))
  done < <(count 'NF <= 3 && $1 ~ /^[0-9]+$/ && $NF ~ /^\\?sdw_/ { print $1, $NF }' "$file")
  file_cells=$(count '$NF == "cells" && $1 ~ /^[0-9]+$/ { print $1; exit }' "$file")
  file_boxes=$(count 'NF <= 3 && $1 ~ /^[0-9]+$/ && $NF ~ /^\\?sdw_/ { sum += $1 } END { print sum + 0 }' "$file")
  file_flops=$(count '$3 ~ /^DFF.*_ASAP7_/ { sum += $1 } END { print sum + 0 }' "$file")
  file_macros=$(count '$3 ~ /^fake(ram|regfile)/ { sum += $1 } END { print sum + 0 }' "$file")
  file_area=$(count '/^ *Chip area for module / { print $NF; exit }' "$file")
  [[ $file_cells =~ ^[0-9]+$ ]] || fail "no cell count in $file"
  # A netlist of black boxes alone has no area line
  if [[ -z $file_area && $file_cells == "$file_boxes" ]]; then
    file_area=0
  fi
  [[ $file_area =~ ^[0-9]+(\.[0-9]+)?$ ]] || fail "no chip area in $file"
  cells=$((cells + times * (file_cells - file_boxes)))
  flops=$((flops + times * file_flops))
  macros=$((macros + times * file_macros))
  area=$(awk -v a="$area" -v b="$file_area" -v n="$times" 'BEGIN { printf "%.1f", a + n * b }')
done

# -----------------------------------------------------------------------------
# Worst setup slack and its path
# -----------------------------------------------------------------------------
worst=$(awk '$1 == "worst" && $2 == "slack" && $3 == "max" { print $4; exit }' "$timing_file")
[[ $worst =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || fail "no worst setup slack in $timing_file"

# Every max path of the report, one line each: slack, corner, start, end
paths=$(awk '
  /report_checks -path_delay max$/ { inside = 1; next }
  /report_checks/                  { inside = 0 }
  !inside                          { next }
  $1 == "Startpoint:"              { start = $2 }
  $1 == "Endpoint:"                { end = $2 }
  $1 == "Corner:"                  { corner = $2 }
  $2 == "slack"                    { print $1, corner, start, end }
' "$timing_file")
[[ -n $paths ]] || fail "no max path in $timing_file"

read -r path_slack corner start end < <(sort -g -k1,1 <<< "$paths" | head -n 1)

# The listed worst path must be the one behind the worst slack
awk -v a="$path_slack" -v b="$worst" 'BEGIN { d = a - b; exit !(d < 0.01 && d > -0.01) }' ||
  fail "worst path slack $path_slack does not match worst slack $worst"

# -----------------------------------------------------------------------------
# Path groups
# -----------------------------------------------------------------------------
# Paths into and out of the RAM macros are not buffered before placement, so
# they are listed apart from the flop-to-flop paths.
grep -qx "paths done" "$paths_log" || fail "path report incomplete in $paths_log"
groups=$(grep -E '^group ' "$paths_log") || fail "no path group in $paths_log"
for name in flop_to_flop input_to_flop flop_to_output into_macro out_of_macro; do
  grep -qE "^group $name (none|-?[0-9]+\.[0-9] [^ ]+ [^ ]+)$" <<< "$groups" ||
    fail "group $name missing or unparsed in $paths_log"
done

# Flop-to-flop endpoints under the wire margin, as many as the report lists
margin=$(grep -E '^margin flop_to_flop [0-9]+ limit [0-9]+$' "$paths_log") ||
  fail "flop-to-flop margin list missing or unparsed in $paths_log"
read -r _ _ under_count _ under_limit <<< "$margin"
under=$(grep -E '^under -?[0-9]+\.[0-9] [^ ]+ [^ ]+$' "$paths_log" || true)
[[ $(grep -c . <<< "$under") -eq $under_count ]] ||
  fail "flop-to-flop margin list does not hold $under_count paths in $paths_log"

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
printf '%-20s %s\n' \
  "cells"             "$cells" \
  "flops"             "$flops" \
  "macros"            "$macros" \
  "area"              "$area um^2" \
  "worst setup slack" "$worst ps (corner ${corner:-none})" \
  "worst path start"  "$start" \
  "worst path end"    "$end"
awk '{ printf "%-20s %s ps, %s to %s\n", $2, $3, $4, $5 }' <<< "$groups" | sed 's/ none ps, *to *$/ no path/'
if ((under_count == 0)); then
  echo "flop_to_flop under margin: none"
else
  suffix=""
  ((under_count < under_limit)) || suffix=" (list cut at $under_limit)"
  echo "flop_to_flop under margin: $under_count endpoints$suffix"
  awk '{ printf "  %s ps, %s to %s\n", $2, $3, $4 }' <<< "$under"
fi
