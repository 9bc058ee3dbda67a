rtl/hfh_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_ram_sp.sv
rtl/hfh_buf_bank.sv
rtl/hfh_buf_quota.sv
rtl/hfh_buf.sv
dv/formal/hfh_buf_check.sv
dv/formal/hfh_buf_bind.sv
dv/unit/buf/tb_buf.sv
dv/formal/hfh_buf_link_check.sv
dv/formal/hfh_buf_props.sv
