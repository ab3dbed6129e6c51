#!/usr/bin/env bash
# =============================================================================
# unit_files.sh : RTL files of one unit, in file list order
# =============================================================================
set -euo pipefail

unit=${1:?usage: unit_files.sh MODULE}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

# Modules reached from the unit, one file per module
declare -A needed=()
pending=("$unit")
while ((${#pending[@]} > 0)); do
  module=${pending[0]}
  pending=("${pending[@]:1}")
  [[ -n ${needed[$module]:-} ]] && continue
  file=rtl/$module.sv
  [[ -f $file ]] || { echo "unit_files: no file for module $module" >&2; exit 1; }
  needed[$module]=1
  for child in $(grep -ohE '^\s*sdw_[a-z0-9_]+\s+(#\(|u_[a-z0-9_]+\s*\()' "$file" | awk '{ print $1 }'); do
    pending+=("$child")
  done
  for package in $(grep -ohE '\bsdw_([a-z0-9_]*_)?pkg::' "$file" | sed 's/::$//'); do
    needed[$package]=1
  done
done

grep -v '^//' rtl/sdw.f | while read -r file; do
  module=$(basename "$file" .sv)
  if [[ -n ${needed[$module]:-} ]]; then
    echo "$file"
  fi
done
