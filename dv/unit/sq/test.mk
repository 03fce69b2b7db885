UNIT_TESTS += sq_slots
sq_slots_TOP := tb_bsk_sq
sq_slots_FILES := rtl/bsk_sq.v rtl/bsk_ram_1r1w.v dv/assert/bsk_sq_sva.sv dv/unit/sq/tb_bsk_sq.sv
sq_slots_DEFINES :=
sq_slots_PLUSARGS :=
