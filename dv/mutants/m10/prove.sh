#!/usr/bin/env bash
# Proves row M10 equivalent: hfh_fanout_queue with and without the row, each inside m10_view, which
# shows next_bytes_o only while next_valid_o is high, because the architecture specification
# (hfh_fanout) declares queue_next_bytes_o unknown while queue_next_valid_o is low. The register
# the row changes is left unmatched, so the shown value is proved from the two registers.
set -euo pipefail

cd "$(dirname "$0")/../../.."
bash dv/mutants/prove_equiv.sh -r -u next_bytes -u u_queue.next_bytes_o M10 m10_view \
  rtl/hfh_pkg.sv rtl/hfh_ram_1r1w.sv rtl/hfh_fanout_queue.sv dv/mutants/m10/m10_view.sv
