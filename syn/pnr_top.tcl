# Routed units timed together

set report $::env(BSK_REPORT)
set margin $::env(BSK_WIRE_MARGIN)

# Read both corners
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(BSK_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}

# Read the routed units under the wiring levels
foreach netlist $::env(BSK_NETLIST) {
  read_verilog $netlist
}
link_design bsk_lsu
read_sdc $::env(BSK_SDC)

# Read each unit's extracted wires
foreach {instance spef} $::env(BSK_SPEF) {
  puts "pnr-top: reading the wires of $instance"
  read_spef -path $instance $spef
}
set_propagated_clock [all_clocks]

# Report both corners
set out [open $report w]
foreach corner {WC BC} {
  puts $out "== $corner setup"
  puts $out [format "worst %.1f" [sta::time_sta_ui [sta::worst_slack_scene [sta::find_scene $corner] max]]]
  puts $out "== $corner hold"
  puts $out [format "worst %.1f" [sta::time_sta_ui [sta::worst_slack_scene [sta::find_scene $corner] min]]]
}
close $out
foreach corner {WC BC} {
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 20 -endpoint_path_count 1 \
      -format end >> $report
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 -fields {fanout} \
      -digits 1 >> $report
  }
}

# List the paths between units under the wire margin
# The wires between the units are not placed yet, so every path that passes a
# unit pin must keep the margin that the budget left for them.
set boundary {}
foreach cell [get_cells *] {
  if {[string match bsk_* [get_property $cell ref_name]]} {
    lappend boundary {*}[get_pins -of_objects $cell]
  }
}
set count 0
set out [open [file join [file dirname $report] crossing.tsv] w]
foreach path_end [find_timing_paths -path_delay max -scenes WC -through $boundary \
    -slack_max $margin -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack] {
  puts $out [format "%.1f\t%s\t%s" [get_property $path_end slack] \
    [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]]
  incr count
}
close $out
puts "pnr-top: $count paths between units under $margin ps at WC"
puts "pnr-top: done"
