+incdir+rtl
rtl/bsk_ram_1p.v
rtl/bsk_ram_1r1w.v
