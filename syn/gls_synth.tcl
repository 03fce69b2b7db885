# Gate-level test netlist
# Run as yosys -c syn/gls_synth.tcl with GLS_LIBS, GLS_DEFINES and GLS_NETLIST set.

set libs $::env(GLS_LIBS)
set netlist $::env(GLS_NETLIST)
set defines {}
foreach define $::env(GLS_DEFINES) {
  lappend defines -D $define
}

# Read the cells and the ASAP7 view
puts "gls-synth: reading the libraries"
foreach lib $libs {
  yosys read_liberty -lib -ignore_miss_func $lib
}
puts "gls-synth: reading rtl/bsk_lsu_asap7.f with $::env(GLS_DEFINES)"
yosys read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions {*}$defines \
  -f rtl/bsk_lsu_asap7.f --top bsk_lsu
yosys hierarchy -check -top bsk_lsu

# Map each unit on its own
# Every module keeps its hierarchy, so ABC sees one unit at a time.
puts "gls-synth: generic synthesis"
yosys synth -top bsk_lsu -noabc -run :fine
yosys synth -top bsk_lsu -noabc -run fine:check
yosys opt -purge

# Keep every synchronous reset as a library gate at the flop
# ABC drops a reset AND whose cone is already 0 in reset, and the cone that is
# left can hold x & ~x of the flop's own output, which keeps the flop X from an
# X start. The gate is placed outside ABC, as a sync-reset directive would.
# GLS_RESET_GATES=0 leaves them to ABC, to show what the reset check finds then.
if {![info exists ::env(GLS_RESET_GATES)] || $::env(GLS_RESET_GATES) != 0} {
  puts "gls-synth: keeping the synchronous reset gates"
  yosys techmap -map syn/gls_sync_reset.v
  yosys opt -purge
} else {
  puts "gls-synth: leaving the synchronous resets to ABC"
}

# Map flops and gates to the ASAP7 cells
# Only the plain flops have a model that Verilator reads, so the others are
# kept out of the mapping.
puts "gls-synth: mapping to ASAP7 cells"
set seq_lib [lsearch -inline $libs *SEQ*]
yosys dfflibmap -liberty $seq_lib -dont_use DFFHQx4* -dont_use DFFL* -dont_use ASYNC* \
  -dont_use DHL* -dont_use DLL* -dont_use SDF* -dont_use ICG*
yosys opt
yosys setundef -zero
set liberty_args {}
foreach lib $libs {
  if {![string match *fake* $lib]} {
    lappend liberty_args -liberty $lib
  }
}
yosys abc {*}$liberty_args -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* \
  -dont_use SDF* -dont_use ICG*
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys splitnets
yosys opt_clean -purge
yosys check -assert

# Write the netlist
yosys tee -o [file rootname $netlist].stat stat
yosys write_verilog -noattr -noexpr -nohex -nodec $netlist
puts "gls-synth: wrote $netlist"
