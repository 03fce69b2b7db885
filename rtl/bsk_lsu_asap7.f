+incdir+rtl
rtl/asap7/bsk_ram_1p.v
rtl/asap7/bsk_ram_1r1w.v
