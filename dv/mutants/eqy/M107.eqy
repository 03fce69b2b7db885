# Equivalence of mutant M107
# scripts/mutants.sh prove M107 makes the copy and runs it from the repository root:
#   eqy -f -d build/mutants/M107/eqy dv/mutants/eqy/M107.eqy
# The mutant sets rb_pending_reg in reset. In the cycle after a reset every
# last-store valid bit is clear, so a rollback invalidation there clears
# nothing. The flag and both valid vectors are left unmatched so that one
# partition holds them, and abc pdr finds the invariant between them. eqy starts
# the original with every register undefined and compares only the outputs it
# defines, so the proof covers every state reached from a reset.

[gold]
read_verilog -Irtl rtl/bsk_ram_1r1w.v rtl/bsk_fwd_pred.v
prep -top bsk_fwd_pred

[gate]
read_verilog -Irtl rtl/bsk_ram_1r1w.v build/mutants/M107/rtl/bsk_fwd_pred.v
prep -top bsk_fwd_pred

[match bsk_fwd_pred]
gold-nomatch rb_pending_reg
gate-nomatch rb_pending_reg
gold-nomatch young_valid_reg
gate-nomatch young_valid_reg
gold-nomatch older_valid_reg
gate-nomatch older_valid_reg
gold-nomatch g_set.*
gate-nomatch g_set.*

[strategy sby]
use sby
depth 10
engine abc pdr
