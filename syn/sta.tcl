# Pre-placement timing at the slow corner

set report $::env(BSK_REPORT)
set top $::env(BSK_TOP)

# Read the libraries and the netlist
puts "sta: reading [llength $::env(BSK_LIBS)] libraries"
foreach lib $::env(BSK_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(BSK_NETLIST) {
  puts "sta: reading $netlist"
  read_verilog $netlist
}
link_design $top
read_sdc $::env(BSK_SDC)

# Check the constraints
puts "sta: writing $report"
check_setup -verbose -unconstrained_endpoints -no_clock -multiple_clock -loops > $report.check
set out [open $report w]
puts $out "== clock"
close $out
report_clock_properties >> $report

# Slack summary
set out [open $report a]
puts $out "== worst slack"
close $out
report_worst_slack -max -digits 1 >> $report
report_worst_slack -min -digits 1 >> $report
report_tns -digits 1 >> $report
set out [open $report a]
puts $out "== ten worst endpoints"
close $out
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -format summary >> $report

# Worst paths in full
set out [open $report a]
puts $out "== worst paths"
close $out
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 >> $report

# Failing endpoints
set out [open $report a]
puts $out "== failing endpoints"
close $out
report_checks -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
  -slack_max 0 -format end >> $report

# Hold at the slow corner
set out [open $report a]
puts $out "== worst hold paths"
close $out
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 \
  -format summary >> $report
report_checks -path_delay min -group_path_count 1 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 >> $report
set out [open $report a]
puts $out "== failing hold endpoints"
close $out
report_checks -path_delay min -group_path_count 100000 -endpoint_path_count 1 \
  -slack_max 0 -format end >> $report

set out [open $report a]
puts $out "== end"
close $out

# Slack and worst paths for the summary
# A pin is named after the unit instance it sits in, or "port" at the top. In
# the stitched netlist a cell of the wiring levels is named "wiring".
set unit_of [dict create]
foreach cell [get_cells *] {
  set ref [get_property $cell ref_name]
  if {[info exists ::env(BSK_PER_UNIT)] && ![string match bsk_* $ref]} {
    set ref wiring
  }
  dict set unit_of [get_full_name $cell] $ref
}
proc unit_name {pin} {
  set name [get_full_name $pin]
  set slash [string first / $name]
  if {$slash < 0} {
    return port
  }
  set cell [string range $name 0 [expr {$slash - 1}]]
  if {[dict exists $::unit_of $cell]} {
    return [dict get $::unit_of $cell]
  }
  return $cell
}

# Read paths at once
# Path objects do not outlive the next search.
proc path_lines {path_ends} {
  set lines {}
  foreach path_end $path_ends {
    set from [get_property $path_end startpoint]
    set to [get_property $path_end endpoint]
    set slack [format %.1f [get_property $path_end slack]]
    lappend lines [list $slack [get_full_name $from] [get_full_name $to] [unit_name $from] [unit_name $to]]
  }
  return $lines
}
proc write_paths {file lines} {
  set out [open $file w]
  foreach line $lines {
    puts $out [join $line "\t"]
  }
  close $out
}
set folder [file dirname $report]
set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fake*" *]
set macro_clocks {}
set macro_inputs {}
foreach pin [get_pins -quiet -of_objects $macros -filter "direction == input"] {
  if {[get_property $pin is_clock]} {
    lappend macro_clocks $pin
  } else {
    lappend macro_inputs $pin
  }
}
if {[info exists ::env(BSK_PER_UNIT)]} {
  # Rank each unit on its own
  # The worst endpoints of one unit can fill any global list, so every unit
  # and the output ports get their own worst endpoints.
  set endpoints [dict create]
  foreach pin [concat [all_registers -data_pins] $macro_inputs] {
    dict lappend endpoints [unit_name $pin] $pin
  }
  dict set endpoints port [all_outputs]
  set lines {}
  dict for {unit pins} $endpoints {
    puts "sta: ranking the endpoints of $unit"
    lappend lines {*}[path_lines [find_timing_paths -path_delay max -to $pins \
      -group_path_count 200 -endpoint_path_count 1 -sort_by_slack]]
  }
  set lines [lsort -real -index 0 $lines]
} else {
  set lines [path_lines [find_timing_paths -path_delay max -group_path_count 2000 \
    -endpoint_path_count 1 -sort_by_slack]]
}
write_paths [file join $folder paths.tsv] $lines
write_paths [file join $folder holds.tsv] [path_lines [find_timing_paths -path_delay min \
  -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]]

# Paths between units
# A path that passes a pin of a unit instance leaves or enters that unit, and
# in the stitched netlist it must keep BSK_CROSS_MARGIN picoseconds for the
# wires it crosses. Paths from input ports and to output ports are included,
# because a port sits at the edge of the LSU and its wire to the unit is not
# in the port delay. Each endpoint gives its worst such path, with the units
# it passes in order ("wiring" for the cells of the wiring levels, "port" for
# a top-level port at either end).
proc path_units {path_end} {
  set units {}
  if {[unit_name [get_property $path_end startpoint]] eq "port"} {
    lappend units port
  }
  foreach pin [lreverse [[$path_end path] pins]] {
    set unit [unit_name $pin]
    if {$unit eq "port"} {
      continue
    }
    if {![string match bsk_* $unit]} {
      set unit wiring
    }
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  if {[unit_name [get_property $path_end endpoint]] eq "port"} {
    lappend units port
  }
  return [join $units >]
}
if {[info exists ::env(BSK_CROSS_MARGIN)]} {
  set margin $::env(BSK_CROSS_MARGIN)
  set boundary {}
  foreach cell [get_cells *] {
    if {[string match bsk_* [get_property $cell ref_name]]} {
      lappend boundary {*}[get_pins -of_objects $cell]
    }
  }
  set launch [concat [all_registers -clock_pins] $macro_clocks [all_inputs -no_clocks]]
  set capture [concat [all_registers -data_pins] $macro_inputs [all_outputs]]
  puts "sta: [llength $boundary] unit pins, [llength $launch] startpoints, [llength $capture] endpoints"
  if {[llength $boundary] == 0 || [llength $launch] == 0 || [llength $capture] == 0} {
    error "no unit pin, startpoint or endpoint to search paths between units"
  }
  set lines {}
  foreach path_end [find_timing_paths -path_delay max -from $launch -through $boundary \
      -to $capture -slack_max $margin -group_path_count 100000 -endpoint_path_count 1 \
      -sort_by_slack] {
    set from [get_property $path_end startpoint]
    set to [get_property $path_end endpoint]
    lappend lines [list [format %.1f [get_property $path_end slack]] [get_full_name $from] \
      [get_full_name $to] [unit_name $from] [unit_name $to] [path_units $path_end]]
  }
  if {[llength $lines] >= 100000} {
    error "the search for paths between units stopped at 100000 paths"
  }
  write_paths [file join $folder crossing.tsv] $lines
  puts "sta: [llength $lines] paths between units under $margin ps"
}

# Register and macro paths of one unit
# Port paths carry the 40% budgets, so the paths that stay inside the unit are
# listed apart. They are the ones a unit owner can fix alone.
set internal {}
if {![info exists ::env(BSK_PER_UNIT)]} {
  set launch [concat [all_registers -clock_pins] $macro_clocks]
  set capture [concat [all_registers -data_pins] $macro_inputs]
  if {[llength $launch] > 0 && [llength $capture] > 0} {
    set internal [path_lines [find_timing_paths -path_delay max -from $launch -to $capture \
      -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]]
  }
}
write_paths [file join $folder internal.tsv] $internal

set out [open [file join $folder slack.txt] w]
puts $out "worst_slack_max [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $out "worst_slack_min [sta::format_time [sta::worst_slack_cmd min] 1]"
close $out

puts "sta: done"
