# Split of the MSHR's allocation choice into bsk_mshr_alloc
# Run from the repository root, with the file before the split saved first:
#   git show f64cde5:rtl/bsk_mshr.v > build/eqy/bsk_mshr_before.v
#   eqy -f dv/mutants/eqy/bsk_mshr_split.eqy -d build/eqy/bsk_mshr_split
# Every register stays in bsk_mshr under its old name, so the registers and
# ports are matched and each partition is combinational.

[gold]
read_verilog -Irtl build/eqy/bsk_mshr_before.v
read_verilog -Irtl rtl/bsk_ram_1r1w.v
prep -flatten -top bsk_mshr

[gate]
read_verilog -Irtl rtl/bsk_mshr.v
read_verilog -Irtl rtl/bsk_mshr_alloc.v
read_verilog -Irtl rtl/bsk_ram_1r1w.v
prep -flatten -top bsk_mshr

[strategy sat]
use sat
depth 1
