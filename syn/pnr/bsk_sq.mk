# bsk_sq layout

export BSK_PNR_SIZE = full
