rtl/hfh_ram_1r1w.sv
dv/unit/ram_1r1w/tb_ram_1r1w.sv
