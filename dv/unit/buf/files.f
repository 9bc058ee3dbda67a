rtl/hfh_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_ram_sp.sv
rtl/hfh_buf_bank.sv
rtl/hfh_buf_quota.sv
rtl/hfh_buf.sv
dv/unit/buf/tb_buf.sv
