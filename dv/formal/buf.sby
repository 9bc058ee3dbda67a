[tasks]
pool

[options]
mode bmc
depth 7

[engines]
smtbmc yices

[script]
read_slang --top hfh_buf_formal hfh_pkg.sv hfh_ram_1r1w.sv hfh_ram_sp.sv hfh_buf_bank.sv hfh_buf_quota.sv hfh_buf.sv hfh_buf_check.sv hfh_buf_bind.sv hfh_buf_formal.sv
prep -flatten -top hfh_buf_formal
cutpoint c:*u_cells*
async2sync

[files]
../../rtl/hfh_pkg.sv
../../rtl/hfh_ram_1r1w.sv
../../rtl/hfh_ram_sp.sv
../../rtl/hfh_buf_bank.sv
../../rtl/hfh_buf_quota.sv
../../rtl/hfh_buf.sv
hfh_buf_check.sv
hfh_buf_bind.sv
hfh_buf_formal.sv
