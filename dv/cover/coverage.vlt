`verilator_config

// line coverage is taken of rtl/ only, and the covergroups of dv/cover still count
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
