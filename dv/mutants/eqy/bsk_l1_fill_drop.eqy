# Removal of the victim-pass drop register of the fill engine
# Run from the repository root, with the file before the removal saved first:
#   git show dfc840d:rtl/bsk_l1_fill.v > build/eqy/bsk_l1_fill_before.v
#   eqy -f dv/mutants/eqy/bsk_l1_fill_drop.eqy -d build/eqy/bsk_l1_fill_drop
# The write stage's line operation is loaded with the drop mark of the victim
# pass already folded in, so the removed register was never high beside it.
# The proof runs on a wrapper that resets the engine in the first cycle, leaves
# the registers between the two stages unmatched, and lets abc pdr find that
# invariant.

[gold]
read_verilog -Irtl build/eqy/bsk_l1_fill_before.v
read_verilog -Irtl dv/mutants/eqy/bsk_l1_fill_eqy.v
prep -flatten -top bsk_l1_fill_eqy

[gate]
read_verilog -Irtl rtl/bsk_l1_fill.v
read_verilog -Irtl dv/mutants/eqy/bsk_l1_fill_eqy.v
prep -flatten -top bsk_l1_fill_eqy

[match bsk_l1_fill_eqy]
gold-nomatch started
gate-nomatch started
gold-nomatch engine_rst_n
gate-nomatch engine_rst_n
gold-nomatch u_fill.*
gate-nomatch u_fill.*

[strategy sby]
use sby
depth 10
engine abc pdr
