UNIT_TESTS += mshr_unit
mshr_unit_TOP := tb_bsk_mshr
mshr_unit_FILES := rtl/bsk_ram_1r1w.v rtl/bsk_mshr.v rtl/bsk_mshr_alloc.v rtl/bsk_mshr_keep.v dv/assert/bsk_mshr_sva.sv dv/assert/bsk_mshr_keep_sva.sv dv/formal/mshr/bsk_mshr_noloss_sva.sv dv/unit/mshr/tb_bsk_mshr.sv
mshr_unit_DEFINES :=
mshr_unit_PLUSARGS :=

UNIT_TESTS += mshr_unit_keep
mshr_unit_keep_TOP := tb_bsk_mshr
mshr_unit_keep_FILES := $(mshr_unit_FILES)
mshr_unit_keep_DEFINES :=
mshr_unit_keep_BUILD := mshr_unit
mshr_unit_keep_PLUSARGS := +keep
