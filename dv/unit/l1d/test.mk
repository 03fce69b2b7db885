UNIT_TESTS += l1d_unit
l1d_unit_TOP := tb_bsk_l1d
l1d_unit_FILES := rtl/bsk_ram_1p.v rtl/bsk_ram_1r1w.v rtl/bsk_l1_tags.v rtl/bsk_l1_data.v rtl/bsk_mshr.v rtl/bsk_mshr_alloc.v rtl/bsk_mshr_keep.v rtl/bsk_wbb.v rtl/bsk_snoop.v rtl/bsk_l1_drain.v rtl/bsk_l1_ctrl.v rtl/bsk_l1_state.v rtl/bsk_l1_marks.v rtl/bsk_l1_fill.v rtl/bsk_l1_victim.v rtl/bsk_l1_lookup.v rtl/bsk_l1_probe.v rtl/bsk_l1_banks.v rtl/bsk_l1_atomic_alu.v rtl/bsk_l1_atomic_resv.v rtl/bsk_l1_atomic.v rtl/bsk_l1d.v rtl/bsk_l1_lanes.v dv/assert/bsk_l1d_sva.sv dv/assert/bsk_mshr_sva.sv dv/assert/bsk_mshr_keep_sva.sv dv/assert/bsk_l1_ctrl_sva.sv dv/assert/bsk_l1_fill_sva.sv dv/assert/bsk_l1_drain_sva.sv dv/assert/bsk_l1_banks_sva.sv dv/assert/bsk_l1_marks_sva.sv dv/unit/l1d/tb_bsk_l1d.sv
l1d_unit_DEFINES :=
l1d_unit_PLUSARGS :=

UNIT_TESTS += l1d_unit_stress
l1d_unit_stress_TOP := tb_bsk_l1d
l1d_unit_stress_FILES := $(l1d_unit_FILES)
l1d_unit_stress_DEFINES :=
l1d_unit_stress_BUILD := l1d_unit
l1d_unit_stress_PLUSARGS := +stress +seed=7

UNIT_TESTS += l1d_unit_atomics
l1d_unit_atomics_TOP := tb_bsk_l1d
l1d_unit_atomics_FILES := $(l1d_unit_FILES)
l1d_unit_atomics_DEFINES :=
l1d_unit_atomics_BUILD := l1d_unit
l1d_unit_atomics_PLUSARGS := +atomics +seed=11

UNIT_TESTS += l1d_unit_flush_race
l1d_unit_flush_race_TOP := tb_bsk_l1d
l1d_unit_flush_race_FILES := $(l1d_unit_FILES)
l1d_unit_flush_race_DEFINES :=
l1d_unit_flush_race_BUILD := l1d_unit
l1d_unit_flush_race_PLUSARGS := +flush_race +seed=5

UNIT_TESTS += l1d_unit_fill_stream
l1d_unit_fill_stream_TOP := tb_bsk_l1d
l1d_unit_fill_stream_FILES := $(l1d_unit_FILES)
l1d_unit_fill_stream_DEFINES :=
l1d_unit_fill_stream_BUILD := l1d_unit
l1d_unit_fill_stream_PLUSARGS := +fill_stream +seed=3

UNIT_TESTS += l1d_unit_drain_progress
l1d_unit_drain_progress_TOP := tb_bsk_l1d
l1d_unit_drain_progress_FILES := $(l1d_unit_FILES)
l1d_unit_drain_progress_DEFINES :=
l1d_unit_drain_progress_BUILD := l1d_unit
l1d_unit_drain_progress_PLUSARGS := +drain_progress +seed=9

UNIT_TESTS += l1d_unit_strike_limit
l1d_unit_strike_limit_TOP := tb_bsk_l1d
l1d_unit_strike_limit_FILES := $(l1d_unit_FILES)
l1d_unit_strike_limit_DEFINES :=
l1d_unit_strike_limit_BUILD := l1d_unit
l1d_unit_strike_limit_PLUSARGS := +strike_limit +seed=13

UNIT_TESTS += l1d_unit_marks_watch
l1d_unit_marks_watch_TOP := tb_bsk_l1d
l1d_unit_marks_watch_FILES := $(l1d_unit_FILES)
l1d_unit_marks_watch_DEFINES :=
l1d_unit_marks_watch_BUILD := l1d_unit
l1d_unit_marks_watch_PLUSARGS := +marks_watch +seed=17

UNIT_TESTS += l1d_unit_marks_cancel
l1d_unit_marks_cancel_TOP := tb_bsk_l1d
l1d_unit_marks_cancel_FILES := $(l1d_unit_FILES)
l1d_unit_marks_cancel_DEFINES :=
l1d_unit_marks_cancel_BUILD := l1d_unit
l1d_unit_marks_cancel_PLUSARGS := +marks_cancel +seed=19

UNIT_TESTS += l1_banks_mark
l1_banks_mark_TOP := tb_bsk_l1_banks
l1_banks_mark_FILES := rtl/bsk_ram_1p.v rtl/bsk_l1_data.v rtl/bsk_l1_banks.v dv/assert/bsk_l1_banks_sva.sv dv/unit/l1d/tb_bsk_l1_banks.sv
l1_banks_mark_DEFINES :=
l1_banks_mark_PLUSARGS :=
