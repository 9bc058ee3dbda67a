rtl/hfh_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_ram_sp.sv
rtl/hfh_rx_parse_align.sv
rtl/hfh_rx_parse_group.sv
rtl/hfh_rx_parse.sv
dv/ref/hfh_ref_pkg.sv
dv/unit/rx_parse/tb_rx_parse.sv
dv/ref/hfh_ref_ingress.c
dv/ref/hfh_ref_pcap.c
