#!/usr/bin/env bash
# usage: xyz_accuracy.sh SEED OUT_DIR
# checks the coordinates of the long records in OUT_DIR/xyz_accuracy.SEED.xyz
set -uo pipefail

seed=$1
out_dir=$2
file=$out_dir/xyz_accuracy.$seed.xyz
here=$(dirname "$0")

if [[ ! -s $file ]]; then
  echo "FAIL $file missing or empty"
  echo "TEST FAILED"
  exit 1
fi
echo "# python3 $here/../numpy/check_xyz.py $file"
output=$(python3 "$here/../numpy/check_xyz.py" "$file" 2>&1)
status=$?
echo "$output"
if ((status != 0)) || ! grep -q -E '^TEST PASSED$' <<< "$output"; then
  echo "FAIL check_xyz.py exit status $status"
  echo "TEST FAILED"
  exit 1
fi
echo "TEST PASSED"
