# Pre-placement timing at the slow corner
# Run as sta -exit syn/sta.tcl with BSK_NETLIST, BSK_SDC, BSK_LIBS and
# BSK_REPORT set.

set report $::env(BSK_REPORT)

# Read the libraries and the netlist
puts "sta: reading [llength $::env(BSK_LIBS)] libraries"
foreach lib $::env(BSK_LIBS) {
  read_liberty $lib
}
puts "sta: reading $::env(BSK_NETLIST)"
read_verilog $::env(BSK_NETLIST)
link_design bsk_lsu
read_sdc $::env(BSK_SDC)

# Reset tree
# The reset net has no buffers before placement, so its paths are left out
# here. Layout buffers it and times it with the other inputs.
set_false_path -from [get_ports rst_n]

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

set out [open $report a]
puts $out "== end"
close $out
puts "sta: done"
