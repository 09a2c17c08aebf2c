#!/usr/bin/env bash
# usage: code_first_photon.sh SEED OUT_DIR
set -uo pipefail

dump=$2/code_first_photon.$1.dump
lanes=$2/code_first_photon.$1.lanes
for input in "$dump" "$lanes"; do
  if [[ ! -s $input ]]; then
    echo "FAIL $input missing or empty"
    echo "TEST FAILED"
    exit 1
  fi
done
output=$(python3 "$(dirname "$0")/../numpy/check_coates_bins.py" "$dump" "$lanes" 2>&1)
status=$?
echo "$output"
if ((status != 0)) || ! grep -q -E '^TEST PASSED$' <<< "$output"; then
  echo "FAIL check_coates_bins.py exit status $status"
  echo "TEST FAILED"
  exit 1
fi
echo "TEST PASSED"
