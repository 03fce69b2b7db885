# Equivalence of mutant M130 under the atomic port rule
# scripts/mutants.sh prove M130 makes the copy and runs it from the repository root:
#   sby -f --prefix build/mutants/M130/sby dv/mutants/eqy/M130.sby
# The mutant differs from the original only in lane0_idle, which the atomic
# engine reads only while it waits to claim the lane. The harness drives the
# mutant under the store-buffer rules of drain lane 0 and the atomic port rule,
# and proves from reset that the mutant's test equals the original one in every
# such cycle. The cover task reaches an atomic that locked the lane after a
# lane-0 store.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_verilog -I. bsk_l1_atomic_alu.v bsk_l1_atomic_resv.v bsk_l1_atomic.v bsk_l1_drain.v
read_verilog -I. mutant/bsk_l1_lanes.v
read_verilog -sv -formal -I. bsk_l1_lanes_idle.sv
hierarchy -top bsk_l1_lanes_idle
proc
flatten
cd bsk_l1_lanes_idle
connect -set engine_state u_lanes.u_atomic.state_reg
connect -set lane0_idle u_lanes.lane0_idle
connect -set lane0_grant_valid u_lanes.lane0_grant_valid
cd ..
memory_map
opt -fast

[files]
rtl/bsk_defines.vh
rtl/bsk_l1_atomic_alu.v
rtl/bsk_l1_atomic_resv.v
rtl/bsk_l1_atomic.v
rtl/bsk_l1_drain.v
mutant/bsk_l1_lanes.v build/mutants/M130/rtl/bsk_l1_lanes.v
dv/mutants/eqy/bsk_l1_lanes_idle.sv
