#!/usr/bin/env bash
# Equivalence proof of one surviving row with eqy: the module of the row's file
# in the unmutated copy against the same module in the row's copy. Both copies
# are left by run.sh, so make mutants runs first. Where dv/mutants/env/row<ID>_env.sv
# exists, that wrapper is the top on both sides instead: it holds the module to
# the input rules of the specification, and the proof covers legal inputs only.
# Match rules of such a proof go in dv/mutants/env/row<ID>_env.eqy.
# usage: prove.sh TABLE TEST_LIST OUT_DIR ID
set -uo pipefail

if (($# != 4)); then
  echo "usage: $0 TABLE TEST_LIST OUT_DIR ID" >&2
  exit 2
fi
table=$1
test_list=$2
out_dir=$3
id=$4
cd "$(dirname "$0")/../.." || exit 2
# the build folder may be given relative to the repository or as an absolute path
out_dir=$(realpath -m "$out_dir")

row=$(awk -F '\t' -v id="$id" '!/^#/ && $1 == id' "$table")
[[ -n $row ]] || { echo "no row $id in $table" >&2; exit 2; }
IFS=$'\t' read -r -a cell <<< "$row"
file=${cell[1]}
test=${cell[7]}
top=$(basename "$file" .sv)
env=dv/mutants/env/row${id}_env.sv
if [[ -f $env ]]; then
  top=row${id}_env
fi
files=$(awk -v name="$test" '$1 == name { print $3 }' "$test_list")
[[ -n $files ]] || { echo "no test $test in $test_list" >&2; exit 2; }

gold_dir=$out_dir/base/$test
gate_dir=$out_dir/$id
for dir in "$gold_dir" "$gate_dir"; do
  [[ -d $dir/rtl ]] || { echo "missing copy $dir: run make mutants first" >&2; exit 2; }
done

# the design sources of the test, without the macro models
sources=$(grep -E '^rtl/lrp_[A-Za-z0-9_]+\.sv$' "$files")
gold=""
gate=""
for source in $sources; do
  gold+=" $gold_dir/$source"
  gate+=" $gate_dir/$source"
done

if [[ -f $env ]]; then
  gold+=" $PWD/$env"
  gate+=" $PWD/$env"
fi

# macros stay black boxes, declared by their simulation models
macros=""
for model in rtl/model/*.sv; do
  [[ -f $model ]] || continue
  macros+=" $PWD/$model --blackboxed-module $(basename "$model" .sv)"
done

work=$out_dir/eqy
mkdir -p "$work"
config=$work/row$id.eqy
cat > "$config" << EOF
[gold]
read_slang -DSYNTHESIS $gold $macros --top $top
prep -top $top
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS $gate $macros --top $top
prep -top $top
memory_map
opt_clean

[strategy sat]
use sat
depth 5
EOF
if [[ -f ${env%.sv}.eqy ]]; then
  cat "${env%.sv}.eqy" >> "$config"
fi

cd "$work" || exit 2
rm -rf "row$id"
if eqy -j "${EQY_JOBS:-$(nproc)}" -f "row$id.eqy" > "row$id.log" 2>&1; then
  echo "row $id: $top of the copy is equivalent to the design (log in $work/row$id.log)"
  exit 0
fi
echo "row $id: no equivalence proof (log in $work/row$id.log)" >&2
exit 1
