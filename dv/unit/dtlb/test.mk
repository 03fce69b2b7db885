UNIT_TESTS += dtlb_unit
dtlb_unit_TOP := tb_bsk_dtlb
dtlb_unit_FILES := rtl/bsk_pmp.v rtl/bsk_pma.v rtl/bsk_dtlb.v rtl/bsk_dtlb_wait.v dv/assert/bsk_dtlb_sva.sv dv/assert/bsk_dtlb_wait_sva.sv dv/unit/dtlb/tb_bsk_dtlb.sv
dtlb_unit_DEFINES :=
dtlb_unit_PLUSARGS :=
