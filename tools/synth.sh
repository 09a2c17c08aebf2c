#!/usr/bin/env bash
# synthesis of one top at the slow corner, with a summary of its reports
# usage: synth.sh TOP DESIGN_TOP FILE_LIST SEARCH_DIR SDC RESET OUT_DIR TIMEOUT_S THREADS MEMORY_MAX_BITS 'DONT_USE' LIB..
set -euo pipefail

top=$1
design_top=$2
file_list=$3
search_dir=$4
sdc=$5
reset=$6
out_dir=$7
timeout_s=$8
threads=$9
memory_max_bits=${10}
dont_use=${11}
shift 11
libs=("$@")

script_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)

fail() {
  echo "synth $top: FAIL $*" >&2
  echo "FAIL $*" > "$out_dir/result"
  exit 1
}

for input in "$file_list" "$sdc" "${libs[@]}"; do
  [[ -f $input ]] || { mkdir -p "$out_dir"; fail "missing input $input"; }
done

rm -rf "$out_dir"
mkdir -p "$out_dir"

# sources
# The whole design reads the file list. A unit alone reads only the packages
# of the list and its own file, and its submodules are found in SEARCH_DIR,
# so an unfinished unit elsewhere cannot stop it.
mapfile -t listed < <(sed -e 's/#.*//' -e 's/\/\/.*//' "$file_list" | awk 'NF { print $1 }')
sources=()
if [[ $top == "$design_top" ]]; then
  sources=("${listed[@]}")
else
  for file in "${listed[@]}"; do
    [[ $file == *_pkg.sv ]] && sources+=("$file")
  done
  unit_file=$search_dir/$top.sv
  [[ -f $unit_file ]] || fail "no file $unit_file for top $top"
  sources+=("$unit_file")
fi
printf '%s\n' "${sources[@]}" > "$out_dir/sources.txt"

# kept units only exist in a run of the whole design
if [[ $top != "$design_top" ]]; then
  export SYN_KEEP=""
fi

echo "synth $top: ${#sources[@]} source(s), search $search_dir, limit ${timeout_s} s, $threads thread(s), memories up to $memory_max_bits bits"
start=$(date +%s)
status=0
timeout --kill-after=30 "$timeout_s" \
  gatesyn --run-record "$out_dir/run_record.txt" "$script_dir/synth.tcl" \
    "$top" "${sources[*]}" "$search_dir" "$sdc" "$reset" "$out_dir" "$threads" "$memory_max_bits" "$dont_use" "${libs[*]}" \
    > "$out_dir/synth.log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
echo "runtime_s $seconds" >> "$out_dir/synth.log"

(( status != 124 && status != 137 )) || fail "time limit of ${timeout_s} s reached"
(( status == 0 )) || { grep -E '^(Error|ERROR)|\[[A-Z]+-[0-9]+\].*(error|refused)' "$out_dir/synth.log" | head -20 >&2; fail "synthesis exited $status, see $out_dir/synth.log"; }

# summary
for report in "$top.v" results.txt area.txt cells.txt modules.txt memories.txt slack.txt paths.txt endpoints.txt estimate.txt; do
  [[ -s $out_dir/$report ]] || fail "report $report is missing or empty"
done

cells=$(awk '$1 == "cells" { print $2 }' "$out_dir/results.txt")
registers=$(awk '$1 == "registers" { print $2 }' "$out_dir/results.txt")
area=$(awk '$1 == "area" { print $2 }' "$out_dir/results.txt")
wns=$(awk '$1 == "worst" && $2 == "slack" { print $3 }' "$out_dir/slack.txt")
tns=$(awk '$1 == "tns" || ($1 == "total" && $2 == "negative") { print $NF }' "$out_dir/slack.txt")
estimate=$(grep -o 'FLOW-040\].*' "$out_dir/synth.log" | head -1 | sed 's/^FLOW-040\] //')
start_point=$(awk '/^Startpoint/ { sub(/^Startpoint /, ""); sub(/, .*/, ""); print; exit }' "$out_dir/paths.txt")
end_point=$(awk '/^Endpoint/ { sub(/^Endpoint /, ""); sub(/, .*/, ""); print; exit }' "$out_dir/paths.txt")
failing=$(awk 'match($0, /slack -[0-9.]+/) { n++ } END { print n + 0 }' "$out_dir/endpoints.txt")

for field in cells registers area wns start_point end_point; do
  [[ -n ${!field} ]] || fail "could not read $field from the reports"
done

# figures per kept unit, which must add up to the whole design
awk -v top="$top" -f "$script_dir/synth_units.awk" "$out_dir/$top.v" "$out_dir/$top.v" "$out_dir/modules.txt" \
  > "$out_dir/units.raw" || fail "could not read the figures per unit from modules.txt and $top.v"
{
  head -2 "$out_dir/units.raw"
  sed -e '1,2d' -e '$d' "$out_dir/units.raw" | sort -V
  tail -1 "$out_dir/units.raw"
} > "$out_dir/units.txt"
rm "$out_dir/units.raw"
unit_registers=$(awk '$1 == "(all)" { print $4 }' "$out_dir/units.txt")
[[ $unit_registers == "$registers" ]] || fail "units hold $unit_registers registers, the design $registers"
units=$(( $(wc -l < "$out_dir/units.txt") - 3 ))

{
  echo "top            $top"
  echo "cells          $cells"
  echo "registers      $registers"
  echo "area_um2       $area"
  echo "wns_ps         $wns"
  echo "tns_ps         ${tns:-unknown}"
  echo "failing_ends   $failing (of the 200 worst)"
  echo "worst_from     $start_point"
  echo "worst_to       $end_point"
  echo "units          $units kept below the top (units.txt)"
  echo "runtime_s      $seconds"
  echo "estimate       $estimate"
} > "$out_dir/summary.txt"
cat "$out_dir/summary.txt"

# the clock target of the whole design, asked for by SYN_REQUIRE_MET=1
if [[ ${SYN_REQUIRE_MET:-0} == 1 ]]; then
  [[ $wns =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || fail "worst slack '$wns' is not a number"
  if awk -v slack="$wns" 'BEGIN { exit !(slack < 0) }'; then
    fail "worst netlist slack of $wns ps is negative"
  fi
  [[ $estimate == *"is met with"* ]] || fail "the layout estimate does not meet the clock: ${estimate:-no estimate}"
fi
echo PASS > "$out_dir/result"
