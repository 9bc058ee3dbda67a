[tasks]
order
reach

[options]
order: mode bmc
order: depth 9
reach: mode cover
reach: depth 9

[engines]
smtbmc yices

[script]
read_slang --top hfh_fanout_formal hfh_pkg.sv hfh_ram_1r1w.sv hfh_fanout_queue.sv hfh_fanout_lane.sv hfh_fanout.sv hfh_fanout_check.sv hfh_fanout_formal.sv
prep -flatten -top hfh_fanout_formal
async2sync

[files]
../../rtl/hfh_pkg.sv
../../rtl/hfh_ram_1r1w.sv
../../rtl/hfh_fanout_queue.sv
../../rtl/hfh_fanout_lane.sv
../../rtl/hfh_fanout.sv
hfh_fanout_check.sv
hfh_fanout_formal.sv
