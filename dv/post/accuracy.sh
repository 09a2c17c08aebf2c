#!/usr/bin/env bash
# usage: accuracy.sh SEED OUT_DIR [NAME]
# checks the dump file OUT_DIR/NAME.SEED.dump of the test NAME (accuracy by default)
set -uo pipefail

seed=$1
out_dir=$2
name=${3:-accuracy}
dump=$out_dir/$name.$seed.dump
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

if [[ ! -s $dump ]]; then
  echo "FAIL dump file $dump missing or empty"
  echo "TEST FAILED"
  exit 1
fi
run_check "$here/../numpy/check_accuracy.py" "$dump"
# The arithmetic check reads no dump and gives the same result every time, so
# accuracy runs it and the tests that share this script do not.
if [[ $name == accuracy ]]; then
  run_check "$here/../numpy/check_coates.py"
fi

if ((failed)); then
  echo "TEST FAILED"
  exit 1
fi
echo "TEST PASSED"
