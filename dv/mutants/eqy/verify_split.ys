# Equivalence of the bsk_verify split
# Run from the repository root after extracting the RTL from before the split:
#   mkdir -p build/eqy/verify_split_gold
#   git archive 2e03452 rtl | tar -x -C build/eqy/verify_split_gold
#   yosys -l build/eqy/verify_split.log dv/mutants/eqy/verify_split.ys
# Both sides are flattened, so the consume order moves from u_order to
# u_issue.u_order without changing the name of a register.

# Read the design before the split
read_verilog -Ibuild/eqy/verify_split_gold/rtl build/eqy/verify_split_gold/rtl/bsk_verify_order.v
read_verilog -Ibuild/eqy/verify_split_gold/rtl build/eqy/verify_split_gold/rtl/bsk_verify_decide.v
read_verilog -Ibuild/eqy/verify_split_gold/rtl build/eqy/verify_split_gold/rtl/bsk_verify_rx.v
read_verilog -Ibuild/eqy/verify_split_gold/rtl build/eqy/verify_split_gold/rtl/bsk_verify_fetch.v
read_verilog -Ibuild/eqy/verify_split_gold/rtl build/eqy/verify_split_gold/rtl/bsk_verify_wait.v
read_verilog -Ibuild/eqy/verify_split_gold/rtl build/eqy/verify_split_gold/rtl/bsk_verify.v
prep -flatten -top bsk_verify
memory_map
opt_clean
rename bsk_verify gold
design -stash gold

# Read the design after the split
read_verilog -Irtl rtl/bsk_verify_order.v
read_verilog -Irtl rtl/bsk_verify_issue.v
read_verilog -Irtl rtl/bsk_verify_decide.v
read_verilog -Irtl rtl/bsk_verify_rx.v
read_verilog -Irtl rtl/bsk_verify_fetch.v
read_verilog -Irtl rtl/bsk_verify_wait.v
read_verilog -Irtl rtl/bsk_verify.v
prep -flatten -top bsk_verify
memory_map
opt_clean
rename bsk_verify gate
design -stash gate

# Match the two by name and prove every output and register equal
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
