UNIT_TESTS += verify_random
verify_random_TOP := tb_bsk_verify
verify_random_FILES := rtl/bsk_ram_1r1w.v rtl/bsk_ssbf.v rtl/bsk_verify_order.v rtl/bsk_verify_issue.v rtl/bsk_verify_decide.v rtl/bsk_verify_rx.v rtl/bsk_verify_fetch.v rtl/bsk_verify_wait.v rtl/bsk_verify.v dv/assert/bsk_ssbf_sva.sv dv/formal/ssbf/bsk_ssbf_inv_sva.sv dv/assert/bsk_verify_sva.sv dv/unit/verify/tb_bsk_verify.sv
verify_random_DEFINES :=
verify_random_PLUSARGS := +cycles=30000

UNIT_TESTS += verify_wrap
verify_wrap_TOP := tb_bsk_verify
verify_wrap_FILES := rtl/bsk_ram_1r1w.v rtl/bsk_ssbf.v rtl/bsk_verify_order.v rtl/bsk_verify_issue.v rtl/bsk_verify_decide.v rtl/bsk_verify_rx.v rtl/bsk_verify_fetch.v rtl/bsk_verify_wait.v rtl/bsk_verify.v dv/assert/bsk_ssbf_sva.sv dv/formal/ssbf/bsk_ssbf_inv_sva.sv dv/assert/bsk_verify_sva.sv dv/unit/verify/tb_bsk_verify.sv
verify_wrap_DEFINES := +define+BSK_SSN_W=10
verify_wrap_PLUSARGS := +cycles=30000 +ssbf_hash=1 +ssbf_size=2 +mode_changes

UNIT_TESTS += fwd_pred_random
fwd_pred_random_TOP := tb_bsk_fwd_pred
fwd_pred_random_FILES := rtl/bsk_ram_1r1w.v rtl/bsk_fwd_pred.v dv/assert/bsk_fwd_pred_sva.sv dv/unit/verify/tb_bsk_fwd_pred.sv
fwd_pred_random_DEFINES := +define+BSK_PRED_DECAY_W=8
fwd_pred_random_PLUSARGS :=
fwd_pred_random_FILES += dv/unit/verify/bsk_fwd_pred_model.sv

UNIT_TESTS += verify_sbuf_fill
verify_sbuf_fill_TOP := tb_bsk_verify_sbuf
verify_sbuf_fill_FILES := $(verify_random_FILES) dv/unit/verify/tb_bsk_verify_sbuf.sv
verify_sbuf_fill_DEFINES :=
verify_sbuf_fill_PLUSARGS := +cycles=30000

UNIT_TESTS += verify_atomic
verify_atomic_TOP := tb_bsk_verify_atomic
verify_atomic_FILES := rtl/bsk_verify_order.v rtl/bsk_verify_issue.v rtl/bsk_verify_decide.v rtl/bsk_verify_rx.v rtl/bsk_verify_fetch.v rtl/bsk_verify_wait.v rtl/bsk_verify.v dv/assert/bsk_verify_sva.sv dv/unit/verify/tb_bsk_verify_atomic.sv
verify_atomic_DEFINES :=
verify_atomic_PLUSARGS :=

UNIT_TESTS += verify_wait
verify_wait_TOP := tb_bsk_verify_wait
verify_wait_FILES := rtl/bsk_verify_wait.v dv/unit/verify/tb_bsk_verify_wait.sv
verify_wait_DEFINES :=
verify_wait_PLUSARGS :=
