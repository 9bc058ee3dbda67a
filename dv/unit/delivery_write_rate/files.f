rtl/hfh_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_ram_sp.sv
rtl/hfh_fanout_queue.sv
rtl/hfh_fanout_lane.sv
rtl/hfh_fanout.sv
rtl/hfh_sched.sv
rtl/hfh_ring_pkg.sv
rtl/hfh_ring_space.sv
rtl/hfh_ring_pop.sv
rtl/hfh_ring_format.sv
rtl/hfh_ring_stage.sv
rtl/hfh_ring_burst.sv
rtl/hfh_ring_track.sv
rtl/hfh_ring_wdata.sv
rtl/hfh_ring_publish.sv
rtl/hfh_ring.sv
rtl/hfh_delivery.sv
dv/unit/ring/hfh_ref_ring_pkg.sv
dv/unit/ring/hfh_tb_host_pkg.sv
dv/unit/delivery_perf/hfh_tb_delivery.sv
dv/unit/delivery_write_rate/hfh_tb_write_rate.sv
dv/unit/delivery_write_rate/tb_delivery_write_rate.sv
dv/ref/hfh_ref_ring.c
