# cells and macros as blackboxes with their port directions
foreach library $::env(GATE_CONE_LIBERTY) {
  yosys read_liberty -lib $library
}
foreach model $::env(GATE_CONE_MACROS) {
  yosys read_verilog -sv -lib $model
}

# netlist modules, each already converted to RTLIL on its own, and their instances
set parts [lsort [glob $::env(GATE_CONE_DIR)/modules/*.il]]
set modules {}
set instances {}
foreach part $parts {
  yosys read_rtlil $part
  set file [open $part r]
  while {[gets $file line] >= 0} {
    if {[regexp {^module (\S+)} $line -> name]} {
      set module $name
      dict set modules $module {}
    } elseif {[regexp {^  cell (\S+) } $line -> type]} {
      dict lappend instances $module $type
    }
  }
  close $file
}
yosys read_verilog $::env(GATE_CONE_DIR)/wrapper.v
set top $::env(GATE_CONE_TOP)
yosys hierarchy -check -top ${top}_cone

# A single flatten held every module twice and passed 7 GB on the hfh netlist, so the modules are
# inlined into the wrapper one at a time from the top down and each is deleted once inlined.
foreach module [dict keys $modules] {
  yosys setattr -mod -set keep_hierarchy 1 $module
}
set order [list "\\$top"]
for {set index 0} {$index < [llength $order]} {incr index} {
  set module [lindex $order $index]
  if {[dict exists $instances $module]} {
    foreach type [dict get $instances $module] {
      if {[dict exists $modules $type]} { lappend order $type }
    }
  }
}
foreach module $order {
  yosys setattr -mod -unset keep_hierarchy $module
  yosys flatten -noscopeinfo ${top}_cone
  yosys delete $module
}
yosys hierarchy -top ${top}_cone
yosys tee -o $::env(GATE_CONE_DIR)/stat_full.txt stat

# opt_clean walks back from the output bits through every driving cell, flop and macro, and
# removes only the cells it never reached
yosys opt_clean
yosys tee -o $::env(GATE_CONE_DIR)/stat_cone.txt stat

yosys rename ${top}_cone $top
yosys write_verilog -noattr $::env(GATE_CONE_DIR)/netlist.v
