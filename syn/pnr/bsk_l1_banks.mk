# bsk_l1_banks layout

export BSK_PNR_SIZE = full
