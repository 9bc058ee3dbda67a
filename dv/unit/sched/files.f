rtl/hfh_pkg.sv
rtl/hfh_sched.sv
dv/unit/ring/hfh_ref_ring_pkg.sv
dv/unit/sched/tb_sched.sv
dv/ref/hfh_ref_ring.c
