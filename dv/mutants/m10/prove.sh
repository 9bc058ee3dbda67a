#!/usr/bin/env bash
# Proves row M10 equivalent: hfh_fanout_queue with and without the row, each inside m10_view, which
# shows next_bytes_o only while next_valid_o is high, because the architecture specification
# (hfh_fanout) declares queue_next_bytes_o unknown while queue_next_valid_o is low. Yosys equiv_make
# matches the two by name and equiv_simple and equiv_induct prove every equivalence point.
set -euo pipefail

cd "$(dirname "$0")/../../.."
dir=build/mutants/m10_proof
rm -rf "$dir"
mkdir -p "$dir"
bash dv/mutants/apply_row.sh M10 "$dir/hfh_fanout_queue.sv"

# The RAMs are read as black boxes, and equiv_struct merges each pair once their inputs are
# matched, so both copies read the same data and the proof does not unroll the arrays.
cat > "$dir/ram_ports.v" <<VERILOG
(* blackbox *)
module hfh_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter AddrW = 6,
    parameter Tiled = 0
) (
    input              clk_i,
    input              write_i,
    input  [AddrW-1:0] write_addr_i,
    input  [WIDTH-1:0] write_data_i,
    input              read_i,
    input  [AddrW-1:0] read_addr_i,
    output [WIDTH-1:0] read_data_o
);
endmodule
VERILOG

# The register the row changes is left unmatched, so the masked output is proved from the two
# registers themselves.
printf '%s\n' next_bytes u_queue.next_bytes_o > "$dir/unmatched.txt"

# the reset is taken as synchronous, because the SAT model has no asynchronous flop
read="read_slang -DSYNTHESIS --blackboxed-module hfh_ram_1r1w --top m10_view rtl/hfh_pkg.sv"
read="$read rtl/hfh_ram_1r1w.sv"
cat > "$dir/prove.ys" <<SCRIPT
$read rtl/hfh_fanout_queue.sv dv/mutants/m10/m10_view.sv
proc
async2sync
rename m10_view gold
design -stash gold
$read $dir/hfh_fanout_queue.sv dv/mutants/m10/m10_view.sv
proc
async2sync
rename m10_view gate
design -stash gate
read_verilog -lib $dir/ram_ports.v
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist $dir/unmatched.txt gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2 -ignore-unknown-cells
equiv_induct -seq 2 -ignore-unknown-cells
equiv_status -assert
SCRIPT
yosys -q -l "$dir/prove.log" "$dir/prove.ys" > /dev/null
grep -q 'Equivalence successfully proven!' "$dir/prove.log"
echo "M10: equivalent with next_bytes_o seen only under next_valid_o, see $dir/prove.log"
