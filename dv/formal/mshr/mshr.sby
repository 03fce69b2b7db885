[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 15

[engines]
smtbmc bitwuzla

[script]
read_slang -DBSK_MSHR_W=3 --top bsk_mshr_formal bsk_ram_1r1w.v bsk_mshr.v bsk_mshr_alloc.v bsk_mshr_keep.v bsk_mshr_formal.sv
prep -top bsk_mshr_formal
memory_map
opt -fast

[files]
rtl/bsk_defines.vh
rtl/bsk_ram_1r1w.v
rtl/bsk_mshr.v
rtl/bsk_mshr_alloc.v
rtl/bsk_mshr_keep.v
dv/formal/mshr/bsk_mshr_formal.sv
