#!/usr/bin/env bash
# usage: zoom_long_range.sh SEED OUT_DIR [NAME [--lanes]]
# checks the dump file OUT_DIR/NAME.SEED.dump of a zoom test (zoom_long_range by default), and with --lanes the
# corrected bins of OUT_DIR/NAME.SEED.lanes
set -uo pipefail

seed=$1
out_dir=$2
name=${3:-zoom_long_range}
with_lanes=${4:-}
dump=$out_dir/$name.$seed.dump
lanes=$out_dir/$name.$seed.lanes
here=$(dirname "$0")
failed=0

run_check() {
  local output status
  echo "# python3 $*"
  output=$(python3 "$@" 2>&1)
  status=$?
  echo "$output"
  if ((status != 0)); then
    echo "FAIL $1 exit status $status"
    failed=1
  elif ! grep -q -E '^TEST PASSED$' <<< "$output"; then
    echo "FAIL $1 printed no TEST PASSED line"
    failed=1
  fi
}

inputs=("$dump")
if [[ -n $with_lanes ]]; then
  if [[ $with_lanes != --lanes ]]; then
    echo "FAIL unknown option $with_lanes"
    echo "TEST FAILED"
    exit 1
  fi
  inputs+=("$lanes")
fi
for input in "${inputs[@]}"; do
  if [[ ! -s $input ]]; then
    echo "FAIL $input missing or empty"
    echo "TEST FAILED"
    exit 1
  fi
done
run_check "$here/../numpy/check_accuracy.py" --zoom "$dump"
# The rule check reads no dump and gives the same result every time, so
# zoom_long_range runs it and zoom_first_photon does not. The post-check of
# accuracy runs the arithmetic check.
if [[ $name == zoom_long_range ]]; then
  run_check "$here/../numpy/check_zoom_rules.py"
fi
if [[ -n $with_lanes ]]; then
  run_check "$here/../numpy/check_coates_bins.py" --zoom "$dump" "$lanes"
fi

if ((failed)); then
  echo "TEST FAILED"
  exit 1
fi
echo "TEST PASSED"
