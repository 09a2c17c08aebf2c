set summary_file $::env(REPORTS_DIR)/lrp_layout.rpt
set paths_file $::env(REPORTS_DIR)/lrp_paths.rpt
file delete -force $paths_file
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]

# cells and area
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match CORE_SPACER* $type] || [string match CORE_WELLTAP* $type] || [string match ENDCAP* $type]} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[string match BLOCK* $type]} {
    incr macros
  } else {
    incr cells
  }
  set cell_area [expr {$cell_area + $area}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]

# routing
# A signal net with two or more pins must carry a wire.
set signal_nets 0
set routed_nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  } elseif {[llength $unrouted] < 20} {
    lappend unrouted [$net getName]
  }
}

# router violations left on the layout
set drc_violations none
foreach category [$block getMarkerCategories] {
  if {[$category getName] eq "DRC"} {
    set drc_violations [$category getMarkerCount]
  }
}

# timing
proc worst_path {corner delay} {
  set path [lindex [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack -group_path_count 1] 0]
  if {$path eq ""} {
    return [list none - -]
  }
  return [list [format %.1f [get_property $path slack]] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

set out [open $summary_file w]
puts $out "design [$block getName]"
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "cell_area_um2 %.1f" $cell_area]
puts $out [format "core_area_um2 %.1f" $core_area]
puts $out [format "die_area_um2 %.1f" $die_area]
puts $out [format "utilization_pct %.1f" [expr {100.0 * $cell_area / $core_area}]]
puts $out "signal_nets $signal_nets"
puts $out "routed_nets $routed_nets"
foreach name $unrouted {
  puts $out "unrouted_net $name"
}
puts $out "drc_violations $drc_violations"
puts $out [format "clock_period_ps %.1f" [get_property [get_clocks i_clk] period]]
foreach corner {WC BC} {
  foreach {delay check} {max setup min hold} {
    lassign [worst_path $corner $delay] slack from to
    puts $out "${check}_slack_ps $corner $slack"
    puts $out "${check}_path $corner $from $to"
  }
}
close $out

foreach corner {WC BC} {
  foreach delay {max min} {
    report_checks -corner $corner -path_delay $delay -group_path_count 10 -format end >> $paths_file
    report_checks -corner $corner -path_delay $delay -fields {slew cap fanout} >> $paths_file
  }
}
