# bsk_l1_ctrl layout

export BSK_PNR_SIZE = full
