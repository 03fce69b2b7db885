# Equivalence of mutant M046
# scripts/mutants.sh prove M046 makes the copy and runs it from the repository root:
#   eqy -f -d build/mutants/M046/eqy dv/mutants/eqy/M046.eqy
# next_way is read only when some way is a candidate, so its default never reaches
# a register. The signals between the two are left unmatched so that the proof
# sees that condition.

[gold]
read_verilog -Irtl rtl/bsk_l1_flush.v
prep -top bsk_l1_flush

[gate]
read_verilog -Irtl build/mutants/M046/rtl/bsk_l1_flush.v
prep -top bsk_l1_flush

[match bsk_l1_flush]
gold-nomatch next_way
gate-nomatch next_way
gold-nomatch start
gate-nomatch start
gold-nomatch candidates
gate-nomatch candidates
gold-nomatch walked_mask
gate-nomatch walked_mask
gold-nomatch way_stops
gate-nomatch way_stops

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
