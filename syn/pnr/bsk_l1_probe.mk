# bsk_l1_probe layout

export BSK_PNR_SIZE = full
export IO_CONSTRAINTS = $(BSK_ROOT)/syn/pnr/clock_pin.tcl
