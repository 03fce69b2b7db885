# bsk_dsc layout

export BSK_PNR_SIZE = full
