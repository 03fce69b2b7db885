# Layout sign-off figures

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set report [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set out [open $report w]

# Count cells and area
# Fill, tap and other physical-only cells are left out, and macros are counted.
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master isEndCap] || [string match "TAPCELL*" [$master getName]]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $out [format "cells %d" $cells]
puts $out [format "macros %d" $macros]
puts $out [format "area_um2 %.1f" $area]
puts $out [format "core_um2 %.1f" $core_area]
puts $out [format "utilization_pct %.1f" [expr {100.0 * $area / $core_area}]]

# Count unrouted signal nets
# A net with two or more pins and no wire in the final database is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out [format "unrouted_nets %d" $unrouted]

# Report worst slack per corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  puts $out [format "setup_ps_%s %.1f" $corner [sta::time_sta_ui [sta::worst_slack_scene $scene max]]]
  puts $out [format "hold_ps_%s %.1f" $corner [sta::time_sta_ui [sta::worst_slack_scene $scene min]]]
}

# Report hold from named input ports
# A unit whose settings name input ports (BSK_PNR_HOLD_PORTS) gets the worst
# hold slack of the paths from those ports at each corner, the count of their
# endpoints, and the full worst path at each corner in 6_port_hold.rpt.
if {[info exists ::env(BSK_PNR_HOLD_PORTS)] && $::env(BSK_PNR_HOLD_PORTS) ne ""} {
  set ports [get_ports $::env(BSK_PNR_HOLD_PORTS)]
  set paths_report [file join $::env(REPORTS_DIR) 6_port_hold.rpt]
  file delete $paths_report
  set endpoints {}
  foreach corner $::env(CORNERS) {
    set worst ""
    foreach path [find_timing_paths -from $ports -path_delay min -scenes $corner \
                    -group_path_count 100000 -endpoint_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
      dict set endpoints [get_full_name [get_property $path endpoint]] 1
    }
    if {$worst eq ""} {
      set worst none
    } else {
      set worst [format %.1f $worst]
    }
    puts $out "port_hold_ps_$corner $worst"
    report_checks -from $ports -path_delay min -scenes $corner -format full_clock_expanded \
      >> $paths_report
  }
  puts $out [format "port_hold_endpoints %d" [dict size $endpoints]]
}

puts $out "end"
close $out
puts "Layout sign-off figures written to $report"
