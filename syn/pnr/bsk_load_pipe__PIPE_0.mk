# bsk_load_pipe layout, pipe 0

export BSK_PNR_SIZE = full
