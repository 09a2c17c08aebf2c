#!/usr/bin/env bash
set -uo pipefail

seed=$1
out_dir=$2
timeout_s=$3
threads=$4
name=$5
top=$6
file_list=$7
expect=$8

log=$out_dir/$name.$seed.log
result=$out_dir/$name.$seed.result
rm -f "$log" "$result"

# known fails at every seed, known:4,5 at seeds 4 and 5 only
known_here=0
pass_note=""
if [[ $expect == known ]] || [[ $expect == known:* && ,${expect#known:}, == *",$seed,"* ]]; then
  known_here=1
  pass_note=", a known failure at this seed"
fi

finish() {
  local verdict=$1
  echo "$verdict" > "$result"
  if [[ $verdict == PASS ]]; then
    printf 'pass  %s (seed %s, %s s)%s\n' "$name" "$seed" "$SECONDS" "$pass_note"
  elif ((known_here)); then
    printf 'known %s (seed %s, %s s): %s\n' "$name" "$seed" "$SECONDS" "${verdict#FAIL }"
  else
    printf 'FAIL  %s (seed %s, %s s): %s\n' "$name" "$seed" "$SECONDS" "${verdict#FAIL }"
  fi
  exit 0
}

if [[ ! -f $file_list ]]; then
  echo "file list $file_list not found" > "$log"
  finish "FAIL file list $file_list not found"
fi

# the compile gets as many threads as the run, so that a job of the pool holds one core
command=(poppy sim -f "$file_list" --top "$top" --seed "$seed" --threads "$threads" --build-threads "$threads"
  "+test=$name" "+seed=$seed")
# variants named *_rinit start every register and RAM of the design from random values
if [[ $name == *_rinit ]]; then
  command+=(--two-state=random:"$seed" --two-state-module lrp_top)
fi
# a test with a post-check is told where its outputs go
post=dv/post/$name.sh
if [[ -e $post ]]; then
  command+=("+out_dir=$out_dir")
fi
echo "# ${command[*]}" > "$log"

# the whole process group is killed on time-out, so no compile or run is left behind
timeout --kill-after=10 "$timeout_s" "${command[@]}" < /dev/null >> "$log" 2>&1
status=$?

if ((status == 124 || status == 137)); then
  finish "FAIL wall-clock time-out after $timeout_s s"
fi

# the simulator prints $error, $fatal and failed assertions as ERROR and FATAL lines
failure=$(tail -n +2 "$log" | grep -m 1 -E 'ERROR|FATAL|[Aa]ssertion failed|AssertFail|TEST FAILED')
if [[ -n $failure ]]; then
  finish "FAIL ${failure:0:120}"
fi
if ((status != 0)); then
  finish "FAIL simulator exit status $status"
fi
if ! grep -q -E '^[[:space:]]*TEST PASSED[[:space:]]*$' "$log"; then
  finish "FAIL no TEST PASSED line"
fi

# post-check of a passing simulation, within what is left of the time limit
if [[ -e $post ]]; then
  [[ -x $post ]] || finish "FAIL post-check failed: $post is not executable"
  left=$((timeout_s - SECONDS))
  ((left > 0)) || finish "FAIL wall-clock time-out after $timeout_s s before the post-check"
  post_log=$out_dir/$name.$seed.post
  echo "# $post $seed $out_dir" >> "$log"
  timeout --kill-after=10 "$left" "$post" "$seed" "$out_dir" < /dev/null > "$post_log" 2>&1
  status=$?
  cat "$post_log" >> "$log"
  if ((status == 124 || status == 137)); then
    finish "FAIL wall-clock time-out after $timeout_s s in the post-check"
  fi
  if ((status != 0)); then
    reason=$(grep -m 1 -E '^FAIL' "$post_log")
    finish "FAIL post-check failed with exit status $status${reason:+: ${reason:0:100}}"
  fi
  if ! grep -q -E '^[[:space:]]*TEST PASSED[[:space:]]*$' "$post_log"; then
    finish "FAIL post-check failed: no TEST PASSED line"
  fi
fi
finish PASS
