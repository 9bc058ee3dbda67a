#!/usr/bin/env bash
# Proves row M30 equivalent: hfh_buf_quota with and without the row, in the full and the pnr
# configuration, every equivalence point of the two proved by Yosys equiv_simple and equiv_induct.
set -euo pipefail

cd "$(dirname "$0")/../../.."
bash dv/mutants/prove_equiv.sh M30 hfh_buf_quota rtl/hfh_pkg.sv rtl/hfh_buf_quota.sv
bash dv/mutants/prove_equiv.sh -D HFH_PNR M30 hfh_buf_quota rtl/hfh_pkg.sv rtl/hfh_buf_quota.sv
