# Split of the L1 control pipe's line state and victim choice into bsk_l1_state
# Run from the repository root, with the file before the split saved first:
#   git show f64cde5:rtl/bsk_l1_ctrl.v > build/eqy/bsk_l1_ctrl_before.v
#   eqy -f dv/mutants/eqy/bsk_l1_ctrl_split.eqy -d build/eqy/bsk_l1_ctrl_split
# The state and replacement registers move into the new module. They take
# their old names again after flattening, so that every register is matched.

[gold]
read_verilog -Irtl build/eqy/bsk_l1_ctrl_before.v
read_verilog -Irtl rtl/bsk_l1_fill.v rtl/bsk_l1_victim.v rtl/bsk_l1_tags.v rtl/bsk_ram_1p.v rtl/bsk_ram_1r1w.v
prep -flatten -top bsk_l1_ctrl

[gate]
read_verilog -Irtl rtl/bsk_l1_ctrl.v rtl/bsk_l1_state.v
read_verilog -Irtl rtl/bsk_l1_fill.v rtl/bsk_l1_victim.v rtl/bsk_l1_tags.v rtl/bsk_ram_1p.v rtl/bsk_ram_1r1w.v
prep -flatten -top bsk_l1_ctrl
cd bsk_l1_ctrl
rename u_state.state_reg state_reg
rename u_state.plru_reg plru_reg
cd ..

[strategy sat]
use sat
depth 1
