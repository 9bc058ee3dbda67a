# cells and macros as blackboxes with their port directions
foreach library $::env(GATE_CONE_LIBERTY) {
  yosys read_liberty -lib $library
}
foreach model $::env(GATE_CONE_MACROS) {
  yosys read_verilog -sv -lib $model
}

# the netlist modules, each already converted to RTLIL on its own
foreach part [lsort [glob $::env(GATE_CONE_DIR)/modules/*.il]] {
  yosys read_rtlil $part
}
yosys read_verilog $::env(GATE_CONE_DIR)/wrapper.v
set top $::env(GATE_CONE_TOP)
yosys hierarchy -check -top ${top}_cone

yosys setattr -mod -unset keep_hierarchy
yosys flatten -noscopeinfo
yosys hierarchy -top ${top}_cone
yosys tee -o $::env(GATE_CONE_DIR)/stat_full.txt stat

# opt_clean walks back from the output bits through every driving cell, flop and macro, and
# removes only the cells it never reached
yosys opt_clean
yosys tee -o $::env(GATE_CONE_DIR)/stat_cone.txt stat

yosys rename ${top}_cone $top
yosys write_verilog -noattr $::env(GATE_CONE_DIR)/netlist.v
