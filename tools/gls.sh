#!/usr/bin/env bash
# usage: gls.sh NAME TOP TB_LIST DESIGN_LIST NETLIST OUT_DIR TIMEOUT_S THREADS DEFINE 'PACKAGES' 'MODELS' 'CELL_MODELS' 'SKIP' [PLUSARG..]
set -uo pipefail

name=$1
top=$2
tb_list=$3
design_list=$4
netlist=$5
out_dir=$6
timeout_s=$7
threads=$8
define=$9
read -r -a packages <<< "${10}"
read -r -a models <<< "${11}"
read -r -a cell_models <<< "${12}"
read -r -a skip <<< "${13}"
shift 13
plusargs=("$@")

mkdir -p "$out_dir"
log=$out_dir/$name.log
result=$out_dir/$name.result
file_list=$out_dir/$name.f
rm -f "$log" "$result" "$file_list"

finish() {
  echo "$1" > "$result"
  printf 'gate-level %s: %s (%s s)\n' "$name" "$1" "$SECONDS"
  [[ $1 == PASS ]]
  exit
}

for input in "$tb_list" "$netlist" "${packages[@]}" "${models[@]}"; do
  [[ -f $input ]] || finish "FAIL missing input $input"
done
((${#cell_models[@]} > 0)) || finish "FAIL no cell models given"
for input in "${cell_models[@]}"; do
  [[ -f $input ]] || finish "FAIL missing cell model $input"
done

# file list
# The testbench list reads the design through DESIGN_LIST. That line is
# replaced by the packages, the netlist, the macro models and the cell models.
# Files of SKIP bind monitors into RTL modules and are left out.
grep -q -x -e "-f $design_list" "$tb_list" || finish "FAIL $tb_list does not read the design by -f $design_list"
skipped=()
{
  echo "+define+$define"
  while IFS= read -r line; do
    left_out=0
    for file in "${skip[@]}"; do
      [[ $line == "$file" ]] && left_out=1
    done
    if ((left_out)); then
      skipped+=("$line")
    elif [[ $line == "-f $design_list" ]]; then
      printf '%s\n' "${packages[@]}" "$netlist" "${models[@]}"
      printf -- '-v %s\n' "${cell_models[@]}"
    else
      echo "$line"
    fi
  done < "$tb_list"
} > "$file_list"

# The cell models run without their specify blocks, so the netlist has no
# delays and the simulation starts every register at x.
command=(poppy sim -f "$file_list" --top "$top" --seed 1 --threads "$threads" -nospecify +seed=1
  --status "$out_dir/$name.status" --status-ended "${plusargs[@]}")
echo "# ${command[*]}" > "$log"
((${#skipped[@]} == 0)) || echo "# left out of the gate-level build: ${skipped[*]}" >> "$log"

# progress lines get the wall-clock seconds, to measure the rate of a long run
timeout --kill-after=10 "$timeout_s" "${command[@]}" < /dev/null 2>&1 |
  while IFS= read -r line; do
    if [[ $line == progress:* ]]; then
      echo "$line, wall ${SECONDS} s"
    else
      echo "$line"
    fi
  done >> "$log"
status=${PIPESTATUS[0]}

progress=$(grep -E '^progress:' "$log" | tail -1)
if ((status == 124 || status == 137)); then
  finish "FAIL wall-clock time-out after $timeout_s s${progress:+, last $progress}"
fi
failure=$(tail -n +2 "$log" | grep -m 1 -E 'ERROR|FATAL|[Aa]ssertion failed|AssertFail|TEST FAILED')
[[ -z $failure ]] || finish "FAIL ${failure:0:160}"
((status == 0)) || finish "FAIL simulator exit status $status"
grep -q -E '^[[:space:]]*TEST PASSED[[:space:]]*$' "$log" || finish "FAIL no TEST PASSED line"
finish PASS
