#!/usr/bin/env bash
# usage: coates_bins.sh SEED OUT_DIR
# compares the lane file OUT_DIR/coates_bins.SEED.lanes with the histograms of OUT_DIR/coates_bins.SEED.dump
set -uo pipefail

seed=$1
out_dir=$2
here=$(dirname "$0")
dump=$out_dir/coates_bins.$seed.dump
lanes=$out_dir/coates_bins.$seed.lanes

for input in "$dump" "$lanes"; do
  if [[ ! -s $input ]]; then
    echo "FAIL $input missing or empty"
    echo "TEST FAILED"
    exit 1
  fi
done
echo "# python3 $here/../numpy/check_coates_bins.py $dump $lanes"
output=$(python3 "$here/../numpy/check_coates_bins.py" "$dump" "$lanes" 2>&1)
status=$?
echo "$output"
if ((status != 0)) || ! grep -q -E '^TEST PASSED$' <<< "$output"; then
  echo "FAIL check_coates_bins.py exit status $status"
  echo "TEST FAILED"
  exit 1
fi
