UNIT_TESTS += l1_flush_walk
l1_flush_walk_TOP := tb_bsk_l1_flush
l1_flush_walk_FILES := rtl/bsk_l1_flush.v dv/assert/bsk_l1_flush_sva.sv dv/unit/flush/tb_bsk_l1_flush.sv
l1_flush_walk_DEFINES :=
l1_flush_walk_PLUSARGS :=
