# Equivalence of mutant M069
# scripts/mutants.sh prove M069 makes the copy and runs it from the repository root:
#   eqy -f -d build/mutants/M069/eqy dv/mutants/eqy/M069.eqy
# The hold counter is loaded by every reservation set, and the hold needs a
# valid reservation, which only a set makes. So the counter's reset value never
# reaches a snoop. The proof runs on a wrapper that keeps the valid bit and the
# counter unmatched, and abc pdr finds the invariant that links them.

[gold]
read_verilog -Irtl rtl/bsk_l1_atomic_resv.v
read_verilog -Irtl dv/mutants/eqy/bsk_l1_atomic_resv_eqy.v
prep -flatten -top bsk_l1_atomic_resv_eqy

[gate]
read_verilog -Irtl build/mutants/M069/rtl/bsk_l1_atomic_resv.v
read_verilog -Irtl dv/mutants/eqy/bsk_l1_atomic_resv_eqy.v
prep -flatten -top bsk_l1_atomic_resv_eqy

[match bsk_l1_atomic_resv_eqy]
gold-nomatch u_resv.*
gate-nomatch u_resv.*
gold-nomatch resv_valid
gate-nomatch resv_valid
gold-nomatch resv_line
gate-nomatch resv_line

[strategy sby]
use sby
depth 10
engine abc pdr
