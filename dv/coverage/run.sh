#!/usr/bin/env bash
# Build the top-level testbench once with coverage, run each selected test into
# its own coverage file, and merge them. The tests are jobs of the make pool.
# The merge reads OUT_DIR/selected.txt, one test a line: name, top, file list,
# expectation.
set -uo pipefail

usage() {
  echo "usage: $0 build OUT_DIR JOBS TOP FILE_LIST [SOURCE ...]" >&2
  echo "       $0 test OUT_DIR NAME SEED TIMEOUT_S TOP" >&2
  echo "       $0 merge OUT_DIR" >&2
  exit 2
}
(($# >= 2)) || usage
mode=$1
out_dir=$2
shift 2

cd "$(dirname "$0")/../.." || exit 2
verilator=${VERILATOR:-verilator}
verilator_coverage=${VERILATOR_COVERAGE:-verilator_coverage}

# build
# Registers start at zero unless a test asks for random values (the *_rinit
# variants), which needs unique initial values in the model. Generated
# functions are split at 3,000 statements: the compiler's time grows faster
# than the size of a function, and a few functions of 1 to 2 MB otherwise hold
# the build for most of its time. The split code runs about a tenth slower.
build() {
  (($# >= 3)) || usage
  local jobs=$1 top=$2 file_list=$3
  shift 3
  local sources=() configs=()
  local input
  for input in "$file_list" "$@"; do
    [[ -f $input ]] || { echo "missing input: $input" >&2; exit 2; }
  done
  # control files act only on the files read after them
  for input in "$@"; do
    if [[ $input == *.vlt ]]; then configs+=("$input"); else sources+=("$input"); fi
  done
  local obj_dir=$out_dir/obj
  local build_log=$out_dir/build.log
  rm -f "$out_dir/merged.dat" "$obj_dir/V$top"
  mkdir -p "$out_dir/run"
  echo "building $top from $file_list ${sources[*]} with line, branch and user coverage${configs:+ (controls ${configs[*]})}"
  local start=$SECONDS
  if ! "$verilator" --binary --timing --assert --coverage-line --coverage-user \
    --x-initial unique --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
    --top-module "$top" "${configs[@]}" -f "$file_list" "${sources[@]}" \
    --output-split-cfuncs 3000 -Mdir "$obj_dir" -j "$jobs" -MAKEFLAGS "OPT_FAST=-O2" > "$build_log" 2>&1; then
    grep -E '^%Error' "$build_log" | head -n 20 >&2
    echo "build failed, log in $build_log" >&2
    exit 1
  fi
  [[ -x $obj_dir/V$top ]] || { echo "no binary $obj_dir/V$top after the build" >&2; exit 1; }
  echo "built in $((SECONDS - start)) s"
}

# The post-check of a test that has one runs on the files of a passing run, as
# in make test, because make ci takes the verdicts of these runs for the tests.
# It sets verdict.
post_check() {
  local name=$1 seed=$2 timeout_s=$3 log=$4
  local post=dv/post/$name.sh
  [[ -e $post ]] || return 0
  if [[ ! -x $post ]]; then
    verdict="FAIL post-check failed: $post is not executable"
    return 0
  fi
  local left=$((timeout_s - SECONDS))
  if ((left <= 0)); then
    verdict="FAIL wall-clock time-out after $timeout_s s before the post-check"
    return 0
  fi
  local post_log=$out_dir/run/$name.post status reason
  echo "# $post $seed $out_dir/run" >> "$log"
  timeout --kill-after=10 "$left" "$post" "$seed" "$out_dir/run" < /dev/null > "$post_log" 2>&1
  status=$?
  cat "$post_log" >> "$log"
  if ((status == 124 || status == 137)); then
    verdict="FAIL wall-clock time-out after $timeout_s s in the post-check"
  elif ((status != 0)); then
    reason=$(grep -m 1 -E '^FAIL' "$post_log")
    verdict="FAIL post-check failed with exit status $status${reason:+: ${reason:0:100}}"
  elif ! grep -q -E '^[[:space:]]*TEST PASSED[[:space:]]*$' "$post_log"; then
    verdict="FAIL post-check failed: no TEST PASSED line"
  fi
}

# One test: its verdict goes to NAME.result, its coverage to NAME.dat. The
# files that the accuracy tests write for their post-checks go beside them.
run_test() {
  (($# == 4)) || usage
  local name=$1 seed=$2 timeout_s=$3 top=$4
  local binary=$out_dir/obj/V$top
  local log=$out_dir/run/$name.log
  local data=$out_dir/run/$name.dat
  local result=$out_dir/run/$name.result
  local extra=()
  mkdir -p "$out_dir/run"
  rm -f "$log" "$data" "$result"
  if [[ ! -x $binary ]]; then
    echo "FAIL no coverage build $binary" > "$result"
    printf 'FAIL  %s under coverage: no build\n' "$name"
    return
  fi
  if [[ $name == *_rinit ]]; then
    extra=(+verilator+rand+reset+2)
  fi
  timeout --kill-after=10 "$timeout_s" "$binary" "+test=$name" "+verilator+seed+$seed" "+seed=$seed" \
    "${extra[@]}" "+verilator+coverage+file+$data" "+out_dir=$out_dir/run" < /dev/null > "$log" 2>&1
  local status=$?
  local verdict=PASS
  local failure
  failure=$(grep -m 1 -E '%Error|ERROR|FATAL|[Aa]ssertion failed|TEST FAILED' "$log")
  if ((status == 124 || status == 137)); then
    verdict="FAIL wall-clock time-out after $timeout_s s"
  elif [[ -n $failure ]]; then
    verdict="FAIL ${failure:0:120}"
  elif ((status != 0)); then
    verdict="FAIL exit status $status"
  elif ! grep -q -E '^[[:space:]]*TEST PASSED[[:space:]]*$' "$log"; then
    verdict="FAIL no TEST PASSED line"
  elif [[ ! -s $data ]]; then
    verdict="FAIL no coverage file written"
  else
    post_check "$name" "$seed" "$timeout_s" "$log"
  fi
  echo "$verdict" > "$result"
  printf '%-5s %s under coverage (%s s)\n' "${verdict%% *}" "$name" "$SECONDS"
}

# verdicts, and a merge of what was written, so that a failed test still shows its coverage
merge() {
  (($# == 0)) || usage
  local selected=$out_dir/selected.txt
  [[ -s $selected ]] || { echo "no tests selected in $selected" >&2; exit 1; }
  rm -f "$out_dir/merged.dat"
  local failed=0 data_files=() name rest verdict
  while read -r name rest; do
    verdict=$(cat "$out_dir/run/$name.result" 2> /dev/null || echo "FAIL no verdict written")
    if [[ $verdict != PASS ]]; then
      echo "test $name failed under coverage: ${verdict#FAIL }" >&2
      failed=$((failed + 1))
    fi
    [[ -s $out_dir/run/$name.dat ]] && data_files+=("$out_dir/run/$name.dat")
  done < "$selected"
  if ((${#data_files[@]} == 0)); then
    echo "no coverage file was written" >&2
    exit 1
  fi
  if ! "$verilator_coverage" --write "$out_dir/merged.dat" "${data_files[@]}" > "$out_dir/merge.log" 2>&1; then
    cat "$out_dir/merge.log" >&2
    exit 1
  fi
  echo "merged ${#data_files[@]} coverage file(s) into $out_dir/merged.dat"
  if ((failed > 0)); then
    echo "$failed test(s) failed under coverage" >&2
    exit 3
  fi
}

case $mode in
  build) build "$@" ;;
  test) run_test "$@" ;;
  merge) merge "$@" ;;
  *) usage ;;
esac
