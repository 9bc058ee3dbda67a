`verilator_config

// the package holds the constants and types of every unit, and a unit top uses only some
lint_off -rule UNUSEDPARAM -file "*/hfh_pkg.sv"
