# bsk_mshr layout

export BSK_PNR_SIZE = full
