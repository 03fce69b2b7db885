UNIT_TESTS += atomics_unit
atomics_unit_TOP := tb_bsk_atomics
atomics_unit_FILES := rtl/bsk_atomics.v dv/assert/bsk_atomics_sva.sv dv/unit/atomics/tb_bsk_atomics.sv
atomics_unit_DEFINES :=
atomics_unit_PLUSARGS :=
