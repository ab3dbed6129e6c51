#!/usr/bin/env bash
# =============================================================================
# run.sh : build and run the reference model self-test
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$root/build/model
mkdir -p "$build"

gcc -O2 -Wall -Werror -std=c99 -I"$root/dv/model" \
  "$root/dv/model/test_model.c" "$root/dv/model/sdw_model.c" -o "$build/test_model"
"$build/test_model"
