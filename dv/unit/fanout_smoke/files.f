rtl/hfh_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_fanout_queue.sv
rtl/hfh_fanout_lane.sv
rtl/hfh_fanout.sv
dv/unit/fanout_smoke/tb_fanout_smoke.sv
