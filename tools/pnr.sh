#!/usr/bin/env bash
# place and route of one netlist under OpenROAD-flow-scripts with laypnr
# usage: pnr.sh TOP NETLIST CONFIG OUT_DIR CORES TIMEOUT_S
set -euo pipefail

top=$1
netlist=$2
config=$3
out_dir=$4
cores=$5
timeout_s=$6

fail() {
  echo "pnr $top: FAIL $*" >&2
  echo "FAIL $*" > "$out_dir/result"
  exit 1
}

mkdir -p "$out_dir"
rm -f "$out_dir/result"
[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || fail "FLOW_HOME does not hold the flow"
for input in "$netlist" "$config"; do
  [[ -f $input ]] || fail "missing input $input"
done
laypnr=$(command -v laypnr) || fail "laypnr is not on PATH"

work=$(realpath "$out_dir")/flow
config=$(realpath "$config")
results=$work/results/asap7/$top/base
rm -rf "$work"
mkdir -p "$results"

# The netlist and constraints stand in for the flow's own synthesis, which
# make is told to take as done.
cp "$netlist" "$results/1_2_yosys.v"
cp "$(dirname "$config")/lrp.sdc" "$results/1_2_yosys.sdc"

echo "pnr $top: $cores core(s), limit ${timeout_s} s, run in $work"
start=$(date +%s)
status=0
timeout --kill-after=60 "$timeout_s" \
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work" \
    DESIGN_NAME="$top" SYNTH_NETLIST_FILES="$(realpath "$netlist")" \
    OPENROAD_EXE="$laypnr" NUM_CORES="$cores" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish \
    > "$out_dir/flow.log" 2>&1 || status=$?
echo "runtime_s $(( $(date +%s) - start ))" | tee -a "$out_dir/flow.log"

(( status != 124 && status != 137 )) || fail "time limit of ${timeout_s} s reached, see $out_dir/flow.log"
(( status == 0 )) || { tail -20 "$out_dir/flow.log" >&2; fail "the flow exited $status, see $out_dir/flow.log"; }
[[ -s $results/6_final.v ]] || fail "no routed netlist $results/6_final.v"
echo PASS > "$out_dir/result"
