rtl/hfh_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_rx_parse_group.sv
rtl/hfh_rx_parse_align.sv
rtl/hfh_rx_parse.sv
rtl/hfh_regs_pkg.sv
rtl/hfh_regs_lite.sv
rtl/hfh_regs_global.sv
rtl/hfh_regs_port.sv
rtl/hfh_regs_channel.sv
rtl/hfh_regs_stats.sv
rtl/hfh_regs.sv
dv/unit/regs_smoke/tb_regs_smoke.sv
