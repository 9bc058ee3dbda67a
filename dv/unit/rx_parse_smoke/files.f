rtl/hfh_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_rx_parse_group.sv
rtl/hfh_rx_parse_align.sv
rtl/hfh_rx_parse.sv
dv/unit/rx_parse_smoke/tb_rx_parse_smoke.sv
