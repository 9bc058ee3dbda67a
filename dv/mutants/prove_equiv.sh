#!/usr/bin/env bash
# usage: prove_equiv.sh [-D NAME] ID TOP FILE...
# Reads TOP from FILE..., with the macro NAME defined if given, once as it is and once with row ID
# applied to its file, matches the two by name with Yosys equiv_make, and proves every equivalence
# point with equiv_simple and equiv_induct. It exits 0 only when equiv_status reports every point
# proven.
set -euo pipefail

cd "$(dirname "$0")/../.."
define=""
if [ "${1:-}" = -D ]; then
  define=$2
  shift 2
fi
id=$1
top=$2
shift 2
files=("$@")
file=$(awk -F '\t' -v id="$id" '$1 == id { print $4 }' dv/mutants/mutants.tsv)
dir=build/mutants/${id,,}_proof${define:+_${define,,}}
rm -rf "$dir"
mkdir -p "$dir"
bash dv/mutants/apply_row.sh "$id" "$dir/$(basename "$file")"

gate=()
for source in "${files[@]}"; do
  if [ "$source" = "$file" ]; then gate+=("$dir/$(basename "$file")"); else gate+=("$source"); fi
done
if [ "${gate[*]}" = "${files[*]}" ]; then
  echo "prove_equiv: $file of row $id is not among the files read" >&2
  exit 1
fi

# The reset is taken as synchronous, because the SAT model has no asynchronous flop. Every flop
# is matched by name, so a point proved over one step from matched points holds from reset on.
cat > "$dir/prove.ys" <<SCRIPT
read_slang -DSYNTHESIS ${define:+-D$define} --top $top ${files[*]}
proc
flatten
async2sync
rename $top gold
design -stash gold
read_slang -DSYNTHESIS ${define:+-D$define} --top $top ${gate[*]}
proc
flatten
async2sync
rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
SCRIPT
yosys -q -l "$dir/prove.log" "$dir/prove.ys" > /dev/null
grep -q 'Equivalence successfully proven!' "$dir/prove.log"
echo "$id${define:+ with $define}: $(grep -o '[0-9]* are proven and 0 are unproven' "$dir/prove.log"), see $dir/prove.log"
