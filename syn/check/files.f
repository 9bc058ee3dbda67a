+define+HFH_MACROS
rtl/hfh_ram_1r1w.sv
rtl/hfh_ram_sp.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_64x64.sv
syn/models/fakeregfile_32x46.sv
syn/models/fakeram7_256x256.sv
syn/models/fakeram7_64x256.sv
syn/models/fakeram7_128x64.sv
syn/models/fakeram7_256x32.sv
syn/models/fakeram7_2048x39.sv
syn/check/tiles_1r1w_check.sv
syn/check/tiles_sp_check.sv
syn/check/tb_ram_tiles.sv
