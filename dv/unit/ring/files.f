rtl/hfh_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_ram_sp.sv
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
dv/unit/ring/hfh_ref_ring_pkg.sv
dv/unit/ring/hfh_tb_host_pkg.sv
dv/unit/ring/tb_ring.sv
dv/ref/hfh_ref_ring.c
dv/formal/hfh_ring_check.sv
dv/formal/hfh_ring_props.sv
