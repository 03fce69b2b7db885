UNIT_TESTS += l1_atomic_unit
l1_atomic_unit_TOP := tb_bsk_l1_atomic
l1_atomic_unit_FILES := rtl/bsk_ram_1p.v rtl/bsk_ram_1r1w.v rtl/bsk_l1_tags.v rtl/bsk_l1_data.v rtl/bsk_mshr.v rtl/bsk_mshr_alloc.v rtl/bsk_mshr_keep.v rtl/bsk_wbb.v rtl/bsk_snoop.v rtl/bsk_l1_drain.v rtl/bsk_l1_ctrl.v rtl/bsk_l1_state.v rtl/bsk_l1_marks.v rtl/bsk_l1_fill.v rtl/bsk_l1_victim.v rtl/bsk_l1_lookup.v rtl/bsk_l1_probe.v rtl/bsk_l1_banks.v rtl/bsk_l1_atomic_alu.v rtl/bsk_l1_atomic_resv.v rtl/bsk_l1_atomic.v rtl/bsk_l1d.v rtl/bsk_l1_lanes.v dv/assert/bsk_l1d_sva.sv dv/assert/bsk_mshr_sva.sv dv/assert/bsk_mshr_keep_sva.sv dv/assert/bsk_l1_ctrl_sva.sv dv/assert/bsk_l1_fill_sva.sv dv/assert/bsk_l1_atomic_sva.sv dv/assert/bsk_l1_atomic_resv_sva.sv dv/unit/atomic/tb_bsk_l1_atomic.sv
l1_atomic_unit_DEFINES :=
l1_atomic_unit_PLUSARGS :=
