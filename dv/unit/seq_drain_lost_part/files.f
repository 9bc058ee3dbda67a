rtl/hfh_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_seq_pkg.sv
rtl/hfh_seq_piece.sv
rtl/hfh_seq_control.sv
rtl/hfh_seq_judge.sv
rtl/hfh_seq_message.sv
rtl/hfh_seq_close.sv
rtl/hfh_seq_classify.sv
rtl/hfh_seq_arb.sv
rtl/hfh_seq_route.sv
rtl/hfh_seq_core.sv
rtl/hfh_seq.sv
dv/unit/seq_common/hfh_ref_seq_pkg.sv
dv/unit/seq_common/hfh_tb_seq_neighbour.sv
dv/unit/seq_common/hfh_tb_seq_bench.sv
dv/unit/seq_judge/tb_seq_judge.sv
dv/unit/seq_drain_lost_part/tb_seq_drain_lost_part.sv
dv/ref/hfh_ref_seq.c
