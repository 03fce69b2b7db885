# bsk_verify layout

export BSK_PNR_SIZE = full
