# bsk_load_pipe layout, pipe 1

export BSK_PNR_SIZE = full
