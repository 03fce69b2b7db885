# S3 wake of the load pipe formed per miss answer, against the form before, by equiv_*
# Run from the repository root, with the file before the change saved first:
#   git show c703619:rtl/bsk_load_pipe_fwd.v > build/eqy/bsk_load_pipe_fwd_before.v
#   yosys -l build/eqy/bsk_load_pipe_fwd_wake.log dv/mutants/eqy/bsk_load_pipe_fwd_wake.ys
# Every register keeps its name, so the proof is combinational.

read_verilog -Irtl build/eqy/bsk_load_pipe_fwd_before.v
prep -flatten -top bsk_load_pipe_fwd
rename bsk_load_pipe_fwd gold
design -stash gold

read_verilog -Irtl rtl/bsk_load_pipe_fwd.v
prep -flatten -top bsk_load_pipe_fwd
rename bsk_load_pipe_fwd gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_induct
equiv_status -assert
