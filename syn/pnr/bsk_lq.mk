# bsk_lq layout

export BSK_PNR_SIZE = full
