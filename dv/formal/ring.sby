[tasks]
publish
reach

[options]
publish: mode bmc
publish: depth 12
reach: mode cover
reach: depth 13

[engines]
smtbmc yices

[script]
read_slang --top hfh_ring_formal hfh_pkg.sv hfh_ram_1r1w.sv hfh_ram_sp.sv hfh_ring_pkg.sv hfh_ring_space.sv hfh_ring_pop.sv hfh_ring_format.sv hfh_ring_stage.sv hfh_ring_burst.sv hfh_ring_track.sv hfh_ring_wdata.sv hfh_ring_publish.sv hfh_ring.sv hfh_ring_check.sv hfh_ring_formal.sv
prep -flatten -top hfh_ring_formal
async2sync

[files]
../../rtl/hfh_pkg.sv
../../rtl/hfh_ram_1r1w.sv
../../rtl/hfh_ram_sp.sv
../../rtl/hfh_ring_pkg.sv
../../rtl/hfh_ring_space.sv
../../rtl/hfh_ring_pop.sv
../../rtl/hfh_ring_format.sv
../../rtl/hfh_ring_stage.sv
../../rtl/hfh_ring_burst.sv
../../rtl/hfh_ring_track.sv
../../rtl/hfh_ring_wdata.sv
../../rtl/hfh_ring_publish.sv
../../rtl/hfh_ring.sv
hfh_ring_check.sv
hfh_ring_formal.sv
