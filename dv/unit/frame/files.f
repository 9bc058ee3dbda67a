rtl/hfh_pkg.sv
rtl/hfh_frame_pkg.sv
rtl/hfh_ram_1r1w.sv
rtl/hfh_frame_input.sv
rtl/hfh_frame_extract.sv
rtl/hfh_frame_split.sv
rtl/hfh_frame_event.sv
rtl/hfh_frame_gearbox.sv
rtl/hfh_frame_fifo.sv
rtl/hfh_frame.sv
dv/ref/hfh_ref_pkg.sv
dv/unit/frame/tb_frame.sv
dv/ref/hfh_ref_ingress.c
dv/ref/hfh_ref_pcap.c
