#!/usr/bin/env bash
# Proves row M15 equivalent: hfh_sched with and without the row, every equivalence point of the
# two proved by Yosys equiv_make, opt_merge, equiv_simple and equiv_induct.
set -euo pipefail

cd "$(dirname "$0")/../../.."
bash dv/mutants/prove_equiv.sh M15 hfh_sched rtl/hfh_pkg.sv rtl/hfh_sched.sv
