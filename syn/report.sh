#!/usr/bin/env bash
# =============================================================================
# report.sh : synthesis figures from the flow reports
# =============================================================================
set -euo pipefail

reports=${1:?usage: report.sh REPORTS_DIR}
stat_file=$reports/synth_stat.txt
timing_file=$reports/1_Post_synthesis.rpt

fail() {
  echo "report: $*" >&2
  exit 1
}

for file in "$stat_file" "$timing_file"; do
  [[ -s $file ]] || fail "missing or empty $file"
done

# -----------------------------------------------------------------------------
# Cell, flop and macro counts
# -----------------------------------------------------------------------------
cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ { print $1; exit }' "$stat_file")
flops=$(awk '$3 ~ /^DFF.*_ASAP7_/ { sum += $1; found = 1 } END { if (found) print sum }' "$stat_file")
macros=$(awk '$3 ~ /^fake(ram|regfile)/ { sum += $1 } END { print sum + 0 }' "$stat_file")

[[ $cells =~ ^[0-9]+$ ]] || fail "no cell count in $stat_file"
[[ $flops =~ ^[0-9]+$ ]] || fail "no flop count in $stat_file"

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
# Summary
# -----------------------------------------------------------------------------
printf '%-20s %s\n' \
  "cells"             "$cells" \
  "flops"             "$flops" \
  "macros"            "$macros" \
  "worst setup slack" "$worst ps (corner ${corner:-none})" \
  "worst path start"  "$start" \
  "worst path end"    "$end"

# -----------------------------------------------------------------------------
# Worst path of each class at the slow corner
# -----------------------------------------------------------------------------
# The port delays of a unit run stand for logic that is often a flop inside
# the block, so flop-to-flop paths are reported apart from port paths.
results=${reports/\/reports\//\/results\/}
design=$(basename "$(dirname "$reports")")
lib_dir=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow directory}/platforms/asap7/lib/NLDM
libs="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
$lib_dir/fakeram7_2048x39.lib
$lib_dir/fakeregfile_128x64.lib"
netlist=$results/1_2_yosys.v
sdc=$results/1_synth.sdc

for file in $libs "$netlist" "$sdc"; do
  [[ -s $file ]] || fail "missing or empty $file"
done

class_log=$reports/paths.log
SDW_LIBS=$libs SDW_NETLIST=$netlist SDW_SDC=$sdc SDW_TOP=$design \
  sta -no_splash -exit "$(dirname "$0")/paths.tcl" >"$class_log" 2>&1 ||
  fail "sta failed, see $class_log"
! grep -q '^Error' "$class_log" || fail "sta reported errors, see $class_log"

class_paths=$(awk '
  $1 == "class"       { class = $2; next }
  $1 == "Startpoint:" { start = $2 }
  $1 == "Endpoint:"   { end = $2 }
  $2 == "slack"       { print class, $1, start, end }
' "$class_log")

for class in flop_to_flop input_to_flop flop_to_output; do
  read -r _ slack start end < <(awk -v class="$class" '$1 == class' <<< "$class_paths" |
    sort -g -k2,2 | head -n 1) || true
  [[ ${slack:-} =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || fail "no $class path in $class_log"
  printf '%-20s %s\n' \
    "${class//_/ }" "$slack ps" \
    "  start" "$start" \
    "  end" "$end"
  slack=
done
