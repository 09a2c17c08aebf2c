#!/usr/bin/env bash
# Run the rows of the mutant table: each fault goes into its own copy of rtl/,
# and the row's unit test runs on that copy through the test hook. A surviving
# row passes only as "equivalent", proved again by prove.sh, or as one of at
# most two "waived" rows. Each copy is one job of the make pool.
# usage: run.sh prepare TABLE TEST_LIST OUT_DIR SEED TIMEOUT_S [ID ...]
#        SIM_TEST='HOOK' run.sh job TABLE TEST_LIST COPY
#        run.sh report TABLE OUT_DIR SEED
set -uo pipefail

usage() {
  echo "usage: $0 prepare TABLE TEST_LIST OUT_DIR SEED TIMEOUT_S [ID ...]" >&2
  echo "       SIM_TEST='HOOK' $0 job TABLE TEST_LIST COPY" >&2
  echo "       $0 report TABLE OUT_DIR SEED" >&2
  exit 2
}
mode=${1:-}
case $mode in
  prepare) (($# >= 6)) || usage; table=$2 test_list=$3 out_dir=$4 list_dir=$4 seed=$5 timeout_s=$6; shift 6 ;;
  job) (($# == 4)) || usage; table=$2 test_list=$3 out_dir=$(dirname "$4") name=$(basename "$4") ;;
  report) (($# == 4)) || usage; table=$2 test_list="" out_dir=$3 seed=$4; shift 4 ;;
  *) usage ;;
esac
wanted=" $* "
max_waivers=2

out_dir=$(realpath -m "$out_dir")
cd "$(dirname "$0")/../.." || exit 2
# prove.sh names the copies from the repository root
out_dir=$(realpath -m --relative-to=. "$out_dir")

# The prepared copies are listed in OUT_DIR/prepared.tsv, each with ok or the
# reason it cannot run, and their jobs in OUT_DIR/jobs.txt, a line each: the test
# that orders the job in the pool and the verdict file that make builds.
prepared_file=$out_dir/prepared.tsv
jobs_file=$out_dir/jobs.txt
[[ $mode == prepare ]] && rm -f "$prepared_file" "$jobs_file"

for input in "$table" $test_list; do
  [[ -f $input ]] || { echo "missing input: $input" >&2; exit 2; }
done

# one copy: its simulation, then the proof of a row that claims equivalence and survived
if [[ $mode == job ]]; then
  if [[ -z ${SIM_TEST:-} ]]; then
    echo "SIM_TEST is not set: the test hook comes from tools/tools.mk" >&2
    exit 2
  fi
  copy=$out_dir/$name
  [[ -s $copy/job ]] || { echo "no job in $copy: run.sh prepare first" >&2; exit 2; }
  read -r -a hook_args < "$copy/job"
  # the hook is a command with its arguments, split here on purpose
  # shellcheck disable=SC2086
  $SIM_TEST "${hook_args[@]}" > "$copy/run.log" 2>&1
  echo "mutants: $copy ran in $SECONDS s"
  result=$copy/${hook_args[4]}.${hook_args[0]}.result
  if [[ -f $copy/prove && $(head -n 1 "$result" 2> /dev/null) == PASS ]]; then
    start=$SECONDS
    EQY_JOBS=1 bash dv/mutants/prove.sh "$table" "$test_list" "$out_dir" "$name" > "$copy/prove.log" 2>&1
    echo $? > "$copy/prove.status"
    echo "mutants: proof of row $name ended in $((SECONDS - start)) s"
  fi
  exit 0
fi

# table rows
declare -A row_file row_line row_class row_old row_new row_test row_survivor
ids=()
bad=0
line_number=0
while IFS= read -r raw || [[ -n $raw ]]; do
  line_number=$((line_number + 1))
  [[ -z $raw || $raw == \#* ]] && continue
  IFS=$'\t' read -r -a cell <<< "$raw"
  if [[ ${cell[0]} == id ]]; then
    continue
  fi
  if ((${#cell[@]} < 8 || ${#cell[@]} > 9)) || [[ ! ${cell[0]} =~ ^[0-9]+$ ]] ||
    [[ ! ${cell[2]} =~ ^[0-9]+$ ]] || [[ ${cell[3]} != control && ${cell[3]} != data ]]; then
    echo "$table:$line_number: expected id, file, line, class, operator, old, new, test, survivor" >&2
    bad=1
    continue
  fi
  id=${cell[0]}
  if [[ -n ${row_file[$id]+set} ]]; then
    echo "$table:$line_number: row $id is listed twice" >&2
    bad=1
    continue
  fi
  row_file[$id]=${cell[1]}
  row_line[$id]=${cell[2]}
  row_class[$id]=${cell[3]}
  row_old[$id]=${cell[5]}
  row_new[$id]=${cell[6]}
  row_test[$id]=${cell[7]}
  row_survivor[$id]=${cell[8]:-}
  if [[ -n ${row_survivor[$id]} && ! ${row_survivor[$id]} =~ ^(equivalent|waived):\ [^[:space:]] ]]; then
    echo "$table:$line_number: the survivor column reads 'equivalent: reason' or 'waived: reason'" >&2
    bad=1
  fi
  if [[ $wanted == "  " || $wanted == *" $id "* ]]; then
    ids+=("$id")
  fi
done < "$table"
((bad)) && exit 2
if ((${#ids[@]} == 0)); then
  echo "no rows to run in $table" >&2
  exit 2
fi

waivers=0
for id in "${!row_survivor[@]}"; do
  [[ ${row_survivor[$id]} == waived:* ]] && waivers=$((waivers + 1))
done

declare -A prepared

if [[ $mode == prepare ]]; then
  # tests
  declare -A test_top test_files
  while read -r name top files expect; do
    [[ -z $name || $name == \#* ]] && continue
    test_top[$name]=$top
    test_files[$name]=$files
  done < "$test_list"

  # file lists of a copy: every rtl/ path points into the copy
  rewrite_list() {
    local source=$1 target=$2 copy=$3
    awk -v copy="$copy" '{
        for (i = 1; i <= NF; i++) {
          if ($i ~ /^rtl\//) $i = copy "/" $i
          else if ($i ~ /^(\+incdir\+|-I)rtl(\/|$)/) sub(/rtl/, copy "/rtl", $i)
        }
        print }' "$source" > "$target"
  }

  prepare_copy() {
    local copy=$1 list=$2
    rm -rf "$copy"
    mkdir -p "$copy"
    cp -r rtl "$copy/rtl"
    local nested
    while IFS= read -r nested; do
      rewrite_list "$nested" "$nested.tmp" "$copy" && mv "$nested.tmp" "$nested"
    done < <(find "$copy/rtl" -name '*.f')
    rewrite_list "$list" "$copy/files.f" "$copy"
    if grep -q -E '^[[:space:]]*-[fF][[:space:]]+[^r]' "$copy/files.f"; then
      echo "nested file list outside rtl/ in $list" > "$copy/prepare.err"
      return 1
    fi
  }

  listed_in_copy() {
    local copy=$1 file=$2
    grep -q -x -F "$copy/$file" "$copy/files.f" ||
      grep -q -x -F "$copy/$file" $(find "$copy/rtl" -name '*.f') /dev/null
  }

  # A row with a proof to repeat runs longest, so its job is listed under - to
  # start with the proof tasks of the pool. The verdict files are named from
  # OUT_DIR as given, as make names its targets.
  add_job() {
    local copy=$1 test=$2 key=$3
    echo "$seed $copy $timeout_s 1 $test ${test_top[$test]} $copy/files.f pass" > "$copy/job"
    echo "$key $list_dir/${copy#"$out_dir"/}/$test.$seed.result" >> "$jobs_file"
  }

  mkdir -p "$out_dir"
  : > "$jobs_file"

  # one unmutated copy a test shows that the copy and its file list pass
  declare -A base_of
  for id in "${ids[@]}"; do
    test=${row_test[$id]}
    [[ -n ${base_of[$test]+set} ]] && continue
    base_of[$test]=$out_dir/base/$test
    if [[ -z ${test_top[$test]+set} ]]; then
      prepared[base.$test]="no test $test in $test_list"
      continue
    fi
    if prepare_copy "$out_dir/base/$test" "${test_files[$test]}"; then
      add_job "$out_dir/base/$test" "$test" "$test"
      prepared[base.$test]=ok
    else
      prepared[base.$test]=$(cat "$out_dir/base/$test/prepare.err" 2> /dev/null || echo "copy failed")
    fi
  done

  # one copy a row, with its fault
  for id in "${ids[@]}"; do
    copy=$out_dir/$id
    test=${row_test[$id]}
    file=${row_file[$id]}
    if [[ -z ${test_top[$test]+set} ]]; then
      prepared[$id]="error: no test $test in $test_list"
      continue
    fi
    if ! prepare_copy "$copy" "${test_files[$test]}"; then
      prepared[$id]="error: $(cat "$copy/prepare.err" 2> /dev/null)"
      continue
    fi
    if [[ ! -f $copy/$file ]]; then
      prepared[$id]="line gone: $file does not exist"
      continue
    fi
    OLD=${row_old[$id]} NEW=${row_new[$id]} awk -v target="${row_line[$id]}" '
        FNR == target {
          text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text)
          if (text != ENVIRON["OLD"]) { found = 0; exit 3 }
          match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; found = 1; next }
        { print }
        END { if (!found) exit 3 }' "$file" > "$copy/$file.tmp"
    status=$?
    if ((status != 0)); then
      prepared[$id]="line gone: line ${row_line[$id]} of $file is no longer the old text"
      continue
    fi
    mv "$copy/$file.tmp" "$copy/$file"
    changed=$(diff "$file" "$copy/$file" | grep -c '^[<>]')
    if ((changed != 2)); then
      prepared[$id]="error: the copy differs from $file in $changed lines, not one"
      continue
    fi
    if ! listed_in_copy "$copy" "$file"; then
      prepared[$id]="error: $file is not in the file list of $test"
      continue
    fi
    if [[ ${row_survivor[$id]} == equivalent:* ]]; then
      touch "$copy/prove"
      add_job "$copy" "$test" -
    else
      add_job "$copy" "$test" "$test"
    fi
    prepared[$id]=ok
  done

  for key in "${!prepared[@]}"; do
    printf '%s\t%s\n' "$key" "${prepared[$key]}"
  done > "$prepared_file"
  echo "mutants: $(wc -l < "$jobs_file") simulation(s) of ${#ids[@]} row(s) prepared, time-out $timeout_s s"
  exit 0
fi

# report
if [[ ! -s $prepared_file ]]; then
  echo "no prepared rows in $prepared_file: run.sh prepare first" >&2
  exit 2
fi
while IFS=$'\t' read -r key status; do
  prepared[$key]=$status
done < "$prepared_file"
prepared_ids=()
for id in "${ids[@]}"; do
  [[ -n ${prepared[$id]+set} ]] && prepared_ids+=("$id")
done
ids=("${prepared_ids[@]}")
if ((${#ids[@]} == 0)); then
  echo "no row of $table in $prepared_file" >&2
  exit 2
fi

# verdicts of the hook: PASS, or FAIL and a reason
verdict_of() {
  local file=$1/$2.$seed.result
  if [[ -s $file ]]; then head -n 1 "$file"; else echo "FAIL no verdict written"; fi
}

classify() {
  local verdict=$1
  case $verdict in
    PASS) echo survived ;;
    "FAIL wall-clock time-out"*) echo timeout ;;
    "FAIL file list"* | "FAIL no verdict written") echo error ;;
    # stopped without a checker message: the copy did not build
    "FAIL simulator exit status"*) echo no-build ;;
    "FAIL no TEST PASSED line") echo no-verdict ;;
    FAIL*) echo killed ;;
    *) echo error ;;
  esac
}

results=$out_dir/results.tsv
printf 'id\tfile:line\tclass\ttest\tresult\tdetail\n' > "$results"
failed=0
declare -A tally
for id in "${ids[@]}"; do
  test=${row_test[$id]}
  detail=""
  if [[ ${prepared[$id]} != ok ]]; then
    result=${prepared[$id]%%:*}
    detail=${prepared[$id]#*: }
  elif [[ ${prepared[base.$test]:-} != ok ]]; then
    result=error
    detail="unmutated copy not run: ${prepared[base.$test]:-}"
  else
    base_verdict=$(verdict_of "$out_dir/base/$test" "$test")
    verdict=$(verdict_of "$out_dir/$id" "$test")
    if [[ $base_verdict != PASS ]]; then
      result=error
      detail="unmutated copy fails: ${base_verdict#FAIL }"
    else
      result=$(classify "$verdict")
      detail=${verdict#FAIL }
      [[ $verdict == PASS ]] && detail="test passes with the fault"
    fi
  fi
  survivor=${row_survivor[$id]}
  if [[ $result == survived && $survivor == waived:* ]]; then
    result=waived
    detail=${survivor#waived: }
  elif [[ $result == survived && $survivor == equivalent:* ]]; then
    # the claim holds only while the proof does
    if [[ $(cat "$out_dir/$id/prove.status" 2> /dev/null) == 0 ]]; then
      result=equivalent
      detail=${survivor#equivalent: }
    else
      detail="no equivalence proof: $(tail -n 1 "$out_dir/$id/prove.log" 2> /dev/null || echo "the proof did not run")"
    fi
  elif [[ $result != survived && -n $survivor ]]; then
    detail="${survivor%%:*} row that did not survive; $detail"
    failed=1
  fi
  [[ $result == killed || $result == waived || $result == equivalent ]] || failed=1
  tally[$result]=$((${tally[$result]:-0} + 1))
  printf '%s\t%s:%s\t%s\t%s\t%s\t%s\n' "$id" "${row_file[$id]}" "${row_line[$id]}" \
    "${row_class[$id]}" "$test" "$result" "${detail:0:100}" >> "$results"
done

column -t -s $'\t' "$results"
echo
summary=""
for result in killed equivalent waived survived no-build timeout no-verdict "line gone" error; do
  [[ -n ${tally[$result]:-} ]] && summary+="$result ${tally[$result]}, "
done
echo "mutants: ${summary%, } of ${#ids[@]} rows (results in $results)"
if ((waivers > max_waivers)); then
  echo "the table waives $waivers rows, at most $max_waivers are allowed" >&2
  failed=1
fi
if [[ -n ${tally[no-build]:-}${tally["line gone"]:-} ]]; then
  echo "rows that do not build or whose line is gone leave the table, and a draw with a new seed adds rows" >&2
fi
exit $failed
