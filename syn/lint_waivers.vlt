`verilator_config

// the package holds the constants and types of every unit, and a unit top uses only some
lint_off -rule UNUSEDPARAM -file "*/hfh_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/hfh_frame_pkg.sv"

// disable iff (!rst_ni) in the assertions samples the asynchronous reset, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*/rtl/hfh_*.sv" -match "*rst_ni*"
