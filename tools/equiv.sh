#!/usr/bin/env bash
# usage: equiv.sh TOP FILE_LIST NETLIST STAGES_DIR OUT_DIR CLOCK BUDGET_S THREADS 'MACROS' LIB..
set -uo pipefail

top=$1
file_list=$2
netlist=$3
stages=$4
out_dir=$5
clock=$6
budget_s=$7
threads=$8
read -r -a macros <<< "$9"
shift 9
libs=("$@")

mkdir -p "$out_dir"
result=$out_dir/result
rm -f "$result"

finish() {
  echo "$1" > "$result"
  printf 'equivalence %s: %s (%s s)\n' "$top" "$1" "$SECONDS"
  [[ $1 == PASS ]]
  exit
}

for input in "$file_list" "$netlist" "${libs[@]}"; do
  [[ -f $input ]] || finish "FAIL missing input $input"
done
[[ -d $stages ]] || finish "FAIL no stages folder $stages: synthesize again with make synth"
[[ -s $stages/ladder.txt ]] || finish "FAIL $stages holds no ladder.txt"

# The checker refuses paths through symbolic links and inputs in the folder it
# runs in, so it runs in the real path of OUT_DIR with its inputs in in/.
rm -rf "$out_dir/in"
mkdir -p "$out_dir/in"
work=$(cd "$out_dir" && pwd -P)

mapfile -t sources < <(sed -e 's/#.*//' -e 's/\/\/.*//' "$file_list" | awk 'NF { print $1 }')
((${#sources[@]} > 0)) || finish "FAIL no sources in $file_list"

# reference
reference=(gatesyn ref --top "$top" -o "$work/in/ref.v" --findings "$work/in/findings.txt")
for lib in "${libs[@]}"; do reference+=(--lib "$lib"); done
for macro in "${macros[@]}"; do reference+=(--blackbox "$macro"); done
reference+=("${sources[@]}")
echo "# ${reference[*]}" > "$out_dir/ref.log"
"${reference[@]}" >> "$out_dir/ref.log" 2>&1 || finish "FAIL reference not written, see $out_dir/ref.log"
[[ -s $work/in/ref.v && -f $work/in/ref.v.boxes ]] || finish "FAIL reference or its box file is missing"
if grep -q -E '^stop' "$work/in/findings.txt"; then
  finish "FAIL the reference stopped: $(grep -m 1 -E '^stop' "$work/in/findings.txt")"
fi

# An x of the reference, an undriven net or a full or parallel case lets the
# netlist take either value there, which only dont_care accepts.
golden_x=free
open_kinds=$(awk '$1 ~ /^(x|undriven|full_case|parallel_case)$/ { print $1 }' "$work/in/findings.txt" | sort | uniq -c |
  awk '{ printf "%s%s %s", sep, $1, $2; sep = ", " }')
[[ -z $open_kinds ]] || golden_x=dont_care

# netlist and stages, copied so that no input is a link
cp "$netlist" "$work/in/$top.v"
cp -r "$stages" "$work/in/stages"

quoted_libs=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/$top.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['$clock']
hints: ['in/stages']
budget_wall_s: $budget_s
threads: $threads
report_json: report.json
log_file: eqcheck.log
EOF

echo "equivalence $top: golden_x $golden_x${open_kinds:+ (findings: $open_kinds)}, budget $budget_s s, $threads thread(s)"
status=0
(cd "$work" && timeout --kill-after=30 $((budget_s + 600)) eqcheck --config job.yaml > eqcheck.out 2>&1) || status=$?
tail -5 "$work/eqcheck.out"

case $status in
  0) finish PASS ;;
  1) finish "FAIL not equivalent, see $out_dir/eqcheck.out" ;;
  2) finish "FAIL no answer within the budget of $budget_s s, see $out_dir/eqcheck.out" ;;
  124 | 137) finish "FAIL wall-clock time-out" ;;
  *) finish "FAIL checker exit status $status, see $out_dir/eqcheck.out" ;;
esac
