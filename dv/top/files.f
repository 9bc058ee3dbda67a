-f rtl/hfh.f
dv/tb/hfh_tb_ref_pkg.sv
dv/tb/hfh_tb_stage_pkg.sv
dv/tb/hfh_tb_pkg.sv
dv/tb/hfh_tb_recov_pkg.sv
dv/tb/hfh_tb_harness.sv
dv/tb/hfh_tb_recov.sv
dv/tb/hfh_tb_recov_lines.sv
dv/tb/hfh_tb_stage.sv
dv/tb/hfh_tb_snapshot_cut.sv
dv/tb/hfh_tb_two_lines.sv
dv/tb/hfh_tb_cut_copy.sv
dv/top/tb_top.sv
dv/ref/hfh_ref_top.c
dv/ref/hfh_ref_seq.c
dv/ref/hfh_ref_ring.c
dv/ref/hfh_ref_ingress.c
dv/ref/hfh_ref_pcap.c
