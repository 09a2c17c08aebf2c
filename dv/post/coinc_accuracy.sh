#!/usr/bin/env bash
# usage: coinc_accuracy.sh SEED OUT_DIR
# checks OUT_DIR/coinc_accuracy.SEED.dump against the candidates in OUT_DIR/coinc_accuracy.SEED.cands
set -uo pipefail

seed=$1
out_dir=$2
dump=$out_dir/coinc_accuracy.$seed.dump
cands=$out_dir/coinc_accuracy.$seed.cands
here=$(dirname "$0")

for file in "$dump" "$cands"; do
  if [[ ! -s $file ]]; then
    echo "FAIL $file missing or empty"
    echo "TEST FAILED"
    exit 1
  fi
done
echo "# python3 $here/../numpy/check_coinc.py $dump $cands"
output=$(python3 "$here/../numpy/check_coinc.py" "$dump" "$cands" 2>&1)
status=$?
echo "$output"
if ((status != 0)) || ! grep -q -E '^TEST PASSED$' <<< "$output"; then
  echo "FAIL check_coinc.py exit status $status"
  echo "TEST FAILED"
  exit 1
fi
echo "TEST PASSED"
