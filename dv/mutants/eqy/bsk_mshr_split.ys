# MSHR before its split against bsk_mshr with bsk_mshr_alloc, by equiv_*
# Run from the repository root, with the file before the split saved first:
#   git show f64cde5:rtl/bsk_mshr.v > build/eqy/bsk_mshr_before.v
#   yosys -l build/eqy/bsk_mshr_split.log dv/mutants/eqy/bsk_mshr_split.ys
# The gate side includes the miss answer formed for each pair of miss valids.
# Every register stays in bsk_mshr under its old name. The fill-buffer RAM is
# the same wrapper on both sides and is kept as a black box.

read_verilog -Irtl build/eqy/bsk_mshr_before.v
read_verilog -lib rtl/bsk_ram_1r1w.v
prep -flatten -top bsk_mshr
rename bsk_mshr gold
design -stash gold

read_verilog -Irtl rtl/bsk_mshr.v rtl/bsk_mshr_alloc.v
read_verilog -lib rtl/bsk_ram_1r1w.v
prep -flatten -top bsk_mshr
rename bsk_mshr gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
read_verilog -lib rtl/bsk_ram_1r1w.v
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_induct
equiv_status -assert
