#!/usr/bin/env bash
# Proves row M16 equivalent: hfh_gap_place with and without the row, compared by a Yosys SAT miter
# in which the append fields count only while append_valid_o is high, since hfh_gap_drain reads
# them only then.
set -euo pipefail

cd "$(dirname "$0")/../../.."
IFS=$'\t' read -r _ _ _ file _ < <(awk -F '\t' '$1 == "M16"' dv/mutants/mutants.tsv)
dir=build/mutants/m16_proof
rm -rf "$dir"
mkdir -p "$dir"

bash dv/mutants/apply_row.sh M16 "$dir/applied.sv"
sed 's/^module hfh_gap_place /module hfh_gap_place_mutant /' "$dir/applied.sv" > "$dir/mutant.sv"
grep -q '^module hfh_gap_place_mutant ' "$dir/mutant.sv"

cat > "$dir/prove.ys" <<SCRIPT
read_slang -DSYNTHESIS --top m16_miter rtl/hfh_pkg.sv $file $dir/mutant.sv dv/mutants/m16/m16_miter.sv
hierarchy -top m16_miter
proc
flatten
opt -fast
sat -prove ok 1 -verify -show-ports
SCRIPT
yosys -q -l "$dir/prove.log" "$dir/prove.ys" > /dev/null
grep -q 'SAT proof finished - no model found: SUCCESS!' "$dir/prove.log"
echo "M16: equivalent under the append_valid_o condition, see $dir/prove.log"
