rtl/hfh_ram_sp.sv
dv/unit/ram_sp/tb_ram_sp.sv
