# Miss answer of the MSHR formed for each pair of miss valids
# Run from the repository root, with the file before the change saved first:
#   git show c12149f:rtl/bsk_mshr_alloc.v > build/eqy/bsk_mshr_alloc_before.v
#   eqy -f dv/mutants/eqy/bsk_mshr_answer.eqy -d build/eqy/bsk_mshr_answer
# The old form shares terms between the answer and the allocation, which the
# new form computes apart. The proof runs on a wrapper that inverts every
# output and leaves the module's nets unmatched, so each partition is a whole
# cone from the inputs.

[gold]
read_verilog -Irtl build/eqy/bsk_mshr_alloc_before.v
read_verilog -Irtl dv/mutants/eqy/bsk_mshr_alloc_eqy.v
prep -flatten -top bsk_mshr_alloc_eqy

[gate]
read_verilog -Irtl rtl/bsk_mshr_alloc.v
read_verilog -Irtl dv/mutants/eqy/bsk_mshr_alloc_eqy.v
prep -flatten -top bsk_mshr_alloc_eqy

[match bsk_mshr_alloc_eqy]
gold-nomatch u_alloc.*
gate-nomatch u_alloc.*
gold-nomatch view_*
gate-nomatch view_*

[strategy sat]
use sat
depth 1
