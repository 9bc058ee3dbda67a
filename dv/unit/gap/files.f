rtl/hfh_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_ram_sp.sv
rtl/hfh_buf_bank.sv
rtl/hfh_buf_quota.sv
rtl/hfh_buf.sv
rtl/hfh_gap_timer.sv
rtl/hfh_gap_pause.sv
rtl/hfh_gap_drain.sv
rtl/hfh_gap_place.sv
rtl/hfh_gap_link.sv
rtl/hfh_gap_provisional.sv
rtl/hfh_gap.sv
dv/unit/gap/tb_gap.sv
