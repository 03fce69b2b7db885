# Elaboration check
# Run as yosys -c scripts/elab.tcl with BSK_TOP and BSK_FILE_LIST set.

set top $::env(BSK_TOP)
set file_list $::env(BSK_FILE_LIST)

# Read the design
puts "elab: reading $file_list with top $top"
yosys read_slang -f $file_list --top $top
yosys hierarchy -check -top $top

# Convert processes and reject latches
puts "elab: converting processes"
yosys proc
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Flatten and check nets
puts "elab: checking for undriven, multiply driven and looped nets"
yosys flatten
yosys check -assert
yosys stat
puts "elab: passed"
