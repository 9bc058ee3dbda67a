#!/usr/bin/env bash
# usage: prove_equiv.sh [-D NAME] [-r] [-u SIGNAL]... ID TOP FILE...
# Reads TOP from FILE... once as it is and once with row ID applied to its file, matches the two by
# name with Yosys equiv_make, merges the cells that are alike in both with opt_merge, and proves the
# remaining equivalence points with equiv_simple and equiv_induct. It exits 0 only when
# equiv_status reports every point proven.
#   -D NAME    defines the macro NAME in both reads
#   -r         reads hfh_ram_1r1w as a black box, whose two copies equiv_struct merges once their
#              inputs are matched, so both read the same data and the arrays are not unrolled
#   -u SIGNAL  leaves SIGNAL unmatched, for a register the row changes where it cannot be seen
set -euo pipefail

cd "$(dirname "$0")/../.."
define=""
rams=0
unmatched=()
while [[ ${1:-} == -* ]]; do
  case $1 in
    -D)
      define=$2
      shift 2
      ;;
    -r)
      rams=1
      shift
      ;;
    -u)
      unmatched+=("$2")
      shift 2
      ;;
    *)
      echo "prove_equiv: unknown option $1" >&2
      exit 2
      ;;
  esac
done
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

read="read_slang -DSYNTHESIS${define:+ -D$define}"
library=""
struct=""
unknown=""
if [ $rams -eq 1 ]; then
  read="$read --blackboxed-module hfh_ram_1r1w"
  library="read_verilog -lib dv/mutants/ram_ports.v"
  struct=equiv_struct
  unknown=" -ignore-unknown-cells"
fi
: > "$dir/unmatched.txt"
for signal in "${unmatched[@]}"; do
  echo "$signal" >> "$dir/unmatched.txt"
done

# The reset is taken as synchronous, because the SAT model has no asynchronous flop. Every other
# flop is matched by name, so a point proved over one step from matched points holds from reset on.
cat > "$dir/prove.ys" <<SCRIPT
$read --top $top ${files[*]}
proc
flatten
async2sync
rename $top gold
design -stash gold
$read --top $top ${gate[*]}
proc
flatten
async2sync
rename $top gate
design -stash gate
$library
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist $dir/unmatched.txt gold gate equiv
hierarchy -top equiv
$struct
opt_merge
opt_clean
equiv_simple -seq 2$unknown
equiv_induct -seq 2$unknown
equiv_status -assert
SCRIPT
yosys -q -l "$dir/prove.log" "$dir/prove.ys" > /dev/null
grep -q 'Equivalence successfully proven!' "$dir/prove.log"
points=$(grep -o '[0-9]* are proven and 0 are unproven' "$dir/prove.log")
echo "$id${define:+ with $define}: $points, see $dir/prove.log"
