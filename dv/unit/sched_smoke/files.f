rtl/hfh_pkg.sv
rtl/hfh_sched.sv
dv/unit/sched_smoke/tb_sched_smoke.sv
