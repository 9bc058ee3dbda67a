#!/usr/bin/env bash
# Proves row M19 equivalent: hfh_regs_stats with and without the row, every equivalence point of
# the two proved by Yosys equiv_simple and equiv_induct. prev_valid_q and the forward flag it
# drives are left unmatched in every counter bank, because they differ in the cycle after reset.
set -euo pipefail

cd "$(dirname "$0")/../../.."
unmatched=()
for source in 0 1 2 3; do
  for lane in 0 1; do
    unmatched+=(-u "gen_source[$source].gen_lane[$lane].prev_valid_q")
    unmatched+=(-u "gen_source[$source].gen_lane[$lane].forward")
  done
done
bash dv/mutants/prove_equiv.sh -r "${unmatched[@]}" M19 hfh_regs_stats rtl/hfh_pkg.sv \
  rtl/hfh_regs_pkg.sv rtl/hfh_ram_1r1w.sv rtl/hfh_regs_stats.sv
