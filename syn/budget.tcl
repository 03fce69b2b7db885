# Unit port budget from the stitched timing

set period $::env(BSK_PERIOD)
set margin $::env(BSK_WIRE_MARGIN)
set step $::env(BSK_BUDGET_STEP)
set folder $::env(BSK_BUDGET_DIR)

# Read the stitched netlist
puts "budget: reading [llength $::env(BSK_LIBS)] libraries"
foreach lib $::env(BSK_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(BSK_NETLIST) {
  read_verilog $netlist
}
link_design bsk_lsu
read_sdc $::env(BSK_SDC)

# Allow for growth in layout
# Every cell delay is raised by the layout allowance before the boundaries are
# placed, so each part of a path, a feedthrough too, gets that much more than
# its synthesized delay.
set_timing_derate -late -cell_delay [expr {1.0 + $::env(BSK_LAYOUT_ALLOWANCE)}]

# Hold the reset inactive
# The reset's own arrivals would otherwise mix with the data paths at every
# gate that it reaches. It runs from the top port straight to every unit, so
# each unit's rst_n takes the top's input delay as its boundary.
set_case_analysis 1 [get_ports rst_n]
set reset_boundary $::env(BSK_RESET_BOUNDARY)

# Find the unit instances
set units {}
foreach cell [get_cells *] {
  set ref [get_property $cell ref_name]
  if {[string match bsk_* $ref]} {
    lappend units [list $cell [get_full_name $cell] $ref]
  }
}
puts "budget: [llength $units] unit instances"
if {[llength $units] == 0} {
  error "no unit instance in the stitched netlist"
}

# Tell a timed value from an infinite one
proc finite {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e9}]
}

# Read the worst arrival and slack of a unit pin on one edge
# The arrival is that of the net's driver. The slack of an input is read at its
# loads inside the unit and that of an output at its driver. A pin wired
# straight through the unit has neither, so it takes the slack of every load
# of the net and is marked as a wire. A pin with no timed path gives an empty
# arrival. An input whose own loads lie on no timed path takes the slack at
# the net's driver, that of the worst path through the net, so that it cannot
# start before the driver ends.
proc pin_timing {instance pin direction edge} {
  set net [[$pin term] net]
  set arrival ""
  set slack ""
  set net_slack ""
  set wire 0
  set drivers [sta::net_driver_pins $net]
  set inside {}
  foreach driver $drivers {
    set value [get_property $driver arrival_max_$edge]
    if {[finite $value] && ($arrival eq "" || $value > $arrival)} {
      set arrival $value
    }
    set value [get_property $driver slack_max_$edge]
    if {[finite $value] && ($net_slack eq "" || $value < $net_slack)} {
      set net_slack $value
    }
    if {[string first $instance/ [get_full_name $driver]] == 0} {
      lappend inside $driver
    }
  }
  if {$direction eq "input"} {
    foreach leaf [get_pins -quiet -of_objects $net] {
      if {![get_property $leaf is_hierarchical] && [get_property $leaf direction] eq "input"} {
        lappend inside $leaf
      }
    }
  }
  if {[llength $inside] == 0} {
    set inside [concat $drivers [sta::net_load_pins $net]]
    set wire 1
  }
  foreach leaf $inside {
    set value [get_property $leaf slack_max_$edge]
    if {[finite $value] && ($slack eq "" || $value < $slack)} {
      set slack $value
    }
  }
  if {$slack eq ""} {
    set slack $net_slack
  }
  return [list $arrival $slack $wire]
}

# Place the boundary of one pin on one edge
# The boundary lies halfway between the stitched arrival and the latest
# arrival that still leaves the wire margin, so it splits the slack of the
# worst path through the pin evenly between the two sides. Inputs round up and
# outputs round down, so the gap between the two sides of a boundary can only
# grow. An output wired straight from an input rounds up like the input, so
# the unit keeps the zero delay between them.
# A net with no timed path gives the whole period to the side that has one.
# Without an arrival (a constant) the receivers get it, and with an arrival
# but no slack (nothing reads the net in a timed path) the driver gets it,
# and every receiver takes the same time.
proc boundary {arrival slack direction wire} {
  global period margin step
  if {$arrival eq ""} {
    return [expr {$direction eq "input" ? 0 : $period - $margin}]
  }
  if {$slack eq ""} {
    return [expr {$period - $margin}]
  }
  set time [expr {$arrival + ($slack - $margin) / 2.0}]
  if {$direction eq "input" || $wire} {
    set time [expr {$step * ceil($time / $step)}]
  } else {
    set time [expr {$step * floor($time / $step)}]
  }
  return [expr {int(max(0, min($time, $period - $margin)))}]
}

# Group the bits of one port into runs with the same time
proc add_run {name runs} {
  upvar $name lines
  foreach run $runs {
    lassign $run port first last rise fall
    lappend lines [format "  %-28s %4s %4s %5d %5d" $port $first $last $rise $fall]
  }
}

# Order entries by port, then by bit
proc bit_order {left right} {
  set order [string compare [lindex $left 0] [lindex $right 0]]
  if {$order != 0 || [lindex $left 1] eq "-"} {
    return $order
  }
  return [expr {[lindex $left 1] - [lindex $right 1]}]
}

# Read the boundary times of one budget file into a dict of port and bit
proc read_budget {file {lists {inputs outputs}}} {
  set times [dict create]
  set channel [open $file]
  set lines [split [read $channel] "\n"]
  close $channel
  foreach direction $lists {
    set first_line [lsearch -exact $lines "set budget_$direction \{"]
    set last_line [lsearch -exact -start [expr {$first_line + 1}] $lines "\}"]
    if {$first_line < 0 || $last_line < 0} {
      error "no budget_$direction list in $file"
    }
    foreach line [lrange $lines [expr {$first_line + 1}] [expr {$last_line - 1}]] {
      lassign $line port first last rise fall
      if {$first eq "-"} {
        dict set times "$port -" [list $rise $fall]
      } else {
        for {set bit $first} {$bit <= $last} {incr bit} {
          dict set times "$port $bit" [list $rise $fall]
        }
      }
    }
  }
  return $times
}

# Split a unit pin name into port and bit
proc port_bit {name} {
  if {[regexp {^(.*)\[([0-9]+)\]$} $name -> base index]} {
    return [list $base $index]
  }
  return [list $name -]
}

# Collect the boundaries of the units that keep their files
# With BSK_BUDGET_UNITS set, only those units get new files. Every net that a
# kept unit shares with a rewritten one keeps the kept unit's time on both
# sides: the time of a kept driver, or else the earliest time of the kept
# receivers. A kept boundary reached through wiring-level gates is not
# pinned, because the nets on either side differ.
set rewrite [expr {[info exists ::env(BSK_BUDGET_UNITS)] ? $::env(BSK_BUDGET_UNITS) : ""}]
set kept_driver [dict create]
set kept_receiver [dict create]
if {$rewrite ne ""} {
  foreach unit $units {
    lassign $unit cell instance ref
    if {$ref in $rewrite} {
      continue
    }
    set file [file join $folder $ref.sdc]
    if {![file exists $file]} {
      error "kept unit $ref has no budget file $file"
    }
    set times [read_budget $file]
    foreach pin [get_pins -of_objects $cell] {
      set direction [get_property $pin direction]
      set key [port_bit [string range [get_full_name $pin] [string length $instance/] end]]
      set net [$pin net]
      if {$net eq "NULL" || ![dict exists $times [join $key " "]]} {
        continue
      }
      set net [get_full_name $net]
      set time [dict get $times [join $key " "]]
      if {$direction eq "output"} {
        dict set kept_driver $net $time
      } elseif {$direction eq "input"} {
        if {[dict exists $kept_receiver $net]} {
          lassign [dict get $kept_receiver $net] rise fall
          set time [list [expr {min($rise, [lindex $time 0])}] [expr {min($fall, [lindex $time 1])}]]
        }
        dict set kept_receiver $net $time
      }
    }
  }
  puts "budget: rewriting $rewrite, [dict size $kept_driver] nets driven and\
    [dict size $kept_receiver] nets read by kept units"
}

file mkdir $folder
set short 0
set pinned 0
foreach unit $units {
  lassign $unit cell instance ref
  if {$rewrite ne "" && $ref ni $rewrite} {
    continue
  }
  set times [dict create input {} output {}]
  set pins [get_pins -of_objects $cell]
  puts "budget: $ref: [llength $pins] pins"
  foreach pin $pins {
    set direction [get_property $pin direction]
    set port [string range [get_full_name $pin] [string length $instance/] end]
    if {$port eq "clk" || $direction ni {input output}} {
      continue
    }
    set times_of_pin {}
    foreach edge {rise fall} {
      lassign [pin_timing $instance $pin $direction $edge] arrival slack wire
      if {$slack ne "" && $slack < $margin && $port ne "rst_n"} {
        incr short
      }
      lappend times_of_pin [boundary $arrival $slack $direction $wire]
    }
    if {$port eq "rst_n"} {
      set times_of_pin [list $reset_boundary $reset_boundary]
    } elseif {$rewrite ne "" && [$pin net] ne "NULL"} {
      set net [get_full_name [$pin net]]
      if {[dict exists $kept_driver $net]} {
        set times_of_pin [dict get $kept_driver $net]
        incr pinned
      } elseif {[dict exists $kept_receiver $net]} {
        set times_of_pin [dict get $kept_receiver $net]
        incr pinned
      }
    }
    set bit -
    if {[regexp {^(.*)\[([0-9]+)\]$} $port -> base index]} {
      set port $base
      set bit $index
    }
    dict lappend times $direction [list $port $bit {*}$times_of_pin]
  }

  # Write the unit's budget file
  set out [open [file join $folder $ref.sdc] w]
  puts $out "# $ref port budget"
  puts $out "# Generated by syn/budget.sh from the stitched timing of make synth (RTL of"
  puts $out "# commit $::env(BSK_COMMIT)). Run it again rather than editing this file."
  if {$rewrite ne ""} {
    puts $out "# Nets shared with a unit outside BUDGET_UNITS ($rewrite)"
    puts $out "# keep that unit's boundary time."
  }
  foreach direction {input output} {
    set runs {}
    foreach entry [lsort -command bit_order [dict get $times $direction]] {
      lassign $entry port bit rise fall
      set previous [lindex $runs end]
      if {$bit ne "-" && [lindex $previous 0] eq $port && [lindex $previous 2] == $bit - 1 \
          && [lindex $previous 3] == $rise && [lindex $previous 4] == $fall} {
        lset runs end 2 $bit
      } else {
        lappend runs [list $port $bit $bit $rise $fall]
      }
    }
    set lines {}
    add_run lines $runs
    puts $out ""
    puts $out "# Boundary times of the ${direction}s (port, first and last bit, rise and fall, ps)"
    puts $out "set budget_${direction}s \{"
    puts $out [join $lines "\n"]
    puts $out "\}"
  }
  puts $out ""
  puts $out {# Apply the budget
foreach {port first last rise fall} $budget_inputs {
  set ports [budget_ports $port $first $last]
  foreach edge {rise fall} {
    set delay [expr {[set $edge] + $wire_margin}]
    set_input_delay -max -$edge $delay -clock core_clock {*}$input_reference $ports
  }
}
foreach {port first last rise fall} $budget_outputs {
  set ports [budget_ports $port $first $last]
  foreach edge {rise fall} {
    set delay [expr {$clk_period - [set $edge]}]
    set_output_delay -max -$edge $delay -clock core_clock {*}$output_reference $ports
  }
}}
  close $out
}
puts "budget: $short unit pins lie on paths with less than $margin ps of slack"
puts "budget: $pinned unit pins take the time of a kept unit"

# Check that the two sides of every net meet
# Every budget file is read back, the kept ones too, and each receiver must
# start no earlier than the driver of its net ends. A constant net may give
# the driver the whole period and its receivers 0 ps, and nothing else may
# cross.
set net_drivers [dict create]
set net_receivers [dict create]
foreach unit $units {
  lassign $unit cell instance ref
  set file [file join $folder $ref.sdc]
  set inputs [read_budget $file inputs]
  set outputs [read_budget $file outputs]
  foreach pin [get_pins -of_objects $cell] {
    set net [$pin net]
    if {$net eq "NULL"} {
      continue
    }
    set name [get_full_name $pin]
    set key [join [port_bit [string range $name [string length $instance/] end]] " "]
    if {[dict exists $outputs $key]} {
      dict lappend net_drivers $net [list $name {*}[dict get $outputs $key]]
    } elseif {[dict exists $inputs $key]} {
      dict lappend net_receivers $net [list $name {*}[dict get $inputs $key]]
    }
  }
}
set crossed 0
dict for {net drivers} $net_drivers {
  if {![dict exists $net_receivers $net]} {
    continue
  }
  foreach driver $drivers {
    foreach receiver [dict get $net_receivers $net] {
      foreach edge {rise fall} index {1 2} {
        set end [lindex $driver $index]
        set start [lindex $receiver $index]
        if {$start >= $end} {
          continue
        }
        set constant [expr {$end == $period - $margin && $start == 0}]
        foreach source [sta::net_driver_pins $net] {
          if {[finite [get_property $source arrival_max_$edge]]} {
            set constant 0
          }
        }
        if {!$constant} {
          puts [format "budget: crossed %s %s: %s ends at %d ps, %s starts at %d ps" \
            [get_full_name $net] $edge [lindex $driver 0] $end [lindex $receiver 0] $start]
          incr crossed
        }
      }
    }
  }
}
puts "budget: $crossed boundaries where a receiver starts before its driver ends"
puts "budget: done"
