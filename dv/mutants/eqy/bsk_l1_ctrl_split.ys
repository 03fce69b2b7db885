# Split of the L1 control pipe's line state and victim choice into bsk_l1_state, by equiv_*
# Run from the repository root, with the file before the split saved first:
#   git show f64cde5:rtl/bsk_l1_ctrl.v > build/eqy/bsk_l1_ctrl_before.v
#   yosys -l build/eqy/bsk_l1_ctrl_split.log dv/mutants/eqy/bsk_l1_ctrl_split.ys
# The state and replacement registers move into the new module and take their
# old names again after flattening, so that every register is paired. The RAM
# wrappers are the same on both sides and are kept as black boxes. The cells
# can be proved in three parts by giving equiv_simple and equiv_status a
# selection (w:state_reg %ci1, w:plru_reg %ci1 and the other $equiv cells),
# which took 9, 14 and 13 minutes on a loaded 8-core machine.

read_verilog -Irtl build/eqy/bsk_l1_ctrl_before.v rtl/bsk_l1_fill.v rtl/bsk_l1_victim.v rtl/bsk_l1_tags.v
read_verilog -lib rtl/bsk_ram_1p.v rtl/bsk_ram_1r1w.v
prep -flatten -top bsk_l1_ctrl
rename bsk_l1_ctrl gold
design -stash gold

read_verilog -Irtl rtl/bsk_l1_ctrl.v rtl/bsk_l1_state.v rtl/bsk_l1_fill.v rtl/bsk_l1_victim.v rtl/bsk_l1_tags.v
read_verilog -lib rtl/bsk_ram_1p.v rtl/bsk_ram_1r1w.v
prep -flatten -top bsk_l1_ctrl
cd bsk_l1_ctrl
rename u_state.state_reg state_reg
rename u_state.plru_reg plru_reg
cd ..
rename bsk_l1_ctrl gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
read_verilog -lib rtl/bsk_ram_1p.v rtl/bsk_ram_1r1w.v
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -short
equiv_induct
equiv_status -assert
