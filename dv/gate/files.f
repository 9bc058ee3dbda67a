dv/tb/hfh_tb_ref_pkg.sv
dv/tb/hfh_tb_pkg.sv
dv/tb/hfh_tb_harness.sv
dv/top/top_smoke/tb_top_smoke.sv
dv/gate/tb_gate.sv
dv/ref/hfh_ref_top.c
dv/ref/hfh_ref_seq.c
dv/ref/hfh_ref_ring.c
dv/ref/hfh_ref_ingress.c
dv/ref/hfh_ref_pcap.c
