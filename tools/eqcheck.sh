#!/usr/bin/env bash
# equivalence of a routed netlist and its RTL, with eqcheck
# usage: eqcheck.sh TOP SOURCES_FILE SEARCH_DIR NETLIST STAGES_DIR OUT_DIR BUDGET_S THREADS LIB..
set -euo pipefail

top=$1
sources_file=$2
search_dir=$3
netlist=$4
stages=$5
out_dir=$6
budget_s=$7
threads=$8
shift 8
libs=("$@")

fail() {
  echo "eqcheck $top: FAIL $*" >&2
  echo "FAIL $*" > "$out_dir/result"
  exit 1
}

mkdir -p "$out_dir"
rm -f "$out_dir/result"
for input in "$sources_file" "$netlist" "${libs[@]}"; do
  [[ -f $input ]] || fail "missing input $input"
done
[[ -d $stages ]] || fail "missing synthesis stages $stages"
command -v eqcheck > /dev/null || fail "eqcheck is not on PATH"

# The checker refuses links and inputs beside its job, so it runs in the real
# folder with its inputs one folder below.
run=$(realpath "$out_dir")/run
rm -rf "$run"
mkdir -p "$run/in"
cp "$netlist" "$run/in/net.v"
cp -r "$stages" "$run/in/stages"

# reference
mapfile -t sources < "$sources_file"
library=()
[[ $top == lrp_top ]] || library=(-y "$search_dir" +libext+.sv)
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
gatesyn ref --top "$top" "${lib_args[@]}" --findings "$run/in/findings.txt" -o "$run/in/ref.v" \
  "${library[@]}" "${sources[@]}" > "$out_dir/ref.log" 2>&1 \
  || { tail -20 "$out_dir/ref.log" >&2; fail "the reference was not written, see $out_dir/ref.log"; }
[[ -f $run/in/ref.v.boxes ]] || touch "$run/in/ref.v.boxes"

# unknown values of the RTL
# An x of the reference (an index past the end of an array, say) may take any
# value in the netlist, so the job then says golden_x: dont_care and the
# verdict names the findings. Three-state values and latches are refused.
grep -E '^(z|latch|stop)\b' "$run/in/findings.txt" > "$out_dir/refused.txt" || true
[[ ! -s $out_dir/refused.txt ]] || { cat "$out_dir/refused.txt" >&2; fail "the reference has findings that the check cannot judge, see $run/in/findings.txt"; }
grep -E '^(x|undriven|full_case|parallel_case)\b' "$run/in/findings.txt" > "$out_dir/dont_care.txt" || true
golden_x=free
note=""
if [[ -s $out_dir/dont_care.txt ]]; then
  golden_x=dont_care
  note=" with golden_x dont_care for: $(paste -sd ';' "$out_dir/dont_care.txt")"
fi

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$run/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: $budget_s
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

echo "eqcheck $top: $netlist against $(wc -l < "$sources_file") source(s), budget ${budget_s} s"
start=$(date +%s)
status=0
(cd "$run" && timeout --kill-after=60 $(( budget_s + 300 )) eqcheck --config job.yaml) > "$out_dir/eqcheck.out" 2>&1 || status=$?
echo "runtime_s $(( $(date +%s) - start ))" >> "$out_dir/eqcheck.out"
tail -5 "$out_dir/eqcheck.out"

# only an exit of 0 is a proof
case $status in
  0) echo "PASS$note" > "$out_dir/result" ;;
  1) fail "not equivalent, see $run/eqcheck.log" ;;
  2) fail "no answer within the budget, see $run/eqcheck.log" ;;
  124|137) fail "time limit reached" ;;
  *) fail "the check could not run (exit $status), see $out_dir/eqcheck.out" ;;
esac
