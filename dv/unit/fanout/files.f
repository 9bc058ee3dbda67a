rtl/hfh_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_fanout_queue.sv
rtl/hfh_fanout_lane.sv
rtl/hfh_fanout.sv
dv/unit/ring/hfh_ref_ring_pkg.sv
dv/unit/fanout/tb_fanout.sv
dv/ref/hfh_ref_ring.c
dv/formal/hfh_fanout_check.sv
dv/formal/hfh_fanout_props.sv
