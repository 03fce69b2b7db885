UNIT_TESTS += dsc_replay
dsc_replay_TOP := tb_bsk_dsc
dsc_replay_FILES := rtl/bsk_ssn_tracker.v rtl/bsk_lq.v rtl/bsk_dsc.v rtl/bsk_ram_1r1w.v dv/assert/bsk_ssn_tracker_sva.sv dv/assert/bsk_lq_sva.sv dv/assert/bsk_dsc_sva.sv dv/unit/dsc/tb_bsk_dsc.sv
dsc_replay_DEFINES :=
dsc_replay_PLUSARGS :=

UNIT_TESTS += dsc_ssn_wrap
dsc_ssn_wrap_TOP := tb_bsk_dsc
dsc_ssn_wrap_FILES := rtl/bsk_ssn_tracker.v rtl/bsk_lq.v rtl/bsk_dsc.v rtl/bsk_ram_1r1w.v dv/assert/bsk_ssn_tracker_sva.sv dv/assert/bsk_lq_sva.sv dv/assert/bsk_dsc_sva.sv dv/unit/dsc/tb_bsk_dsc.sv
dsc_ssn_wrap_DEFINES := +define+BSK_SSN_W=10
dsc_ssn_wrap_PLUSARGS := +cycles=60000 +reset_cycle=41000
