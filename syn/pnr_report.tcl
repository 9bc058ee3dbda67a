source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report_dir $::env(HFH_REPORT_DIR)
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics at $spef"
}
set_propagated_clock [all_clocks]
read_spef $spef

proc ps {value} {
  return [format "%.0f" $value]
}

# cells and area, fill and tap cells left out of the count
set block [ord::get_db_block]
set dbu [[[$block getDb] getTech] getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match *SPACER* $type] || [string match *WELLTAP* $type] || [$master isFiller]} {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}

# a signal net with two or more pins must carry a routed wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# worst slack at each corner
set slack_rows {}
foreach corner {WC BC} {
  foreach delay {max min} {
    set slack none
    foreach path_end [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
      -endpoint_path_count 1 -sort_by_slack] {
      if {$slack eq "none"} {
        set slack [ps [get_property $path_end slack]]
      }
    }
    if {$slack eq "none"} {
      error "no constrained $delay path at corner $corner"
    }
    lappend slack_rows [expr {$delay eq "max" ? "setup" : "hold"}]_[string tolower $corner]_ps $slack
  }
}

set out [open $report_dir/layout.txt w]
puts $out "unit $::env(DESIGN_NAME)"
puts $out "cells $cells"
puts $out "macros $macros"
puts $out "area_um2 [format %.0f $area]"
puts $out "nets $nets"
puts $out "unrouted_nets $unrouted"
foreach {name value} $slack_rows {
  puts $out "$name $value"
}
close $out

sta::redirect_file_begin $report_dir/layout_paths.txt
foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -group_path_count 1 -digits 0
  report_checks -path_delay min -corner $corner -group_path_count 1 -digits 0
}
sta::redirect_file_end
