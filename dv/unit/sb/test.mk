UNIT_TESTS += sb_unit
sb_unit_TOP := tb_bsk_sb
sb_unit_FILES := rtl/bsk_sb.v dv/assert/bsk_sb_sva.sv dv/formal/sb/bsk_sb_order_sva.sv dv/unit/sb/tb_bsk_sb.sv
sb_unit_DEFINES :=
sb_unit_PLUSARGS :=

UNIT_TESTS += sb_unit_wrap
sb_unit_wrap_TOP := tb_bsk_sb
sb_unit_wrap_FILES := rtl/bsk_sb.v dv/assert/bsk_sb_sva.sv dv/formal/sb/bsk_sb_order_sva.sv dv/unit/sb/tb_bsk_sb.sv
sb_unit_wrap_DEFINES := +define+BSK_SSN_W=8
sb_unit_wrap_PLUSARGS :=

UNIT_TESTS += sb_unit_small
sb_unit_small_TOP := tb_bsk_sb
sb_unit_small_FILES := rtl/bsk_sb.v dv/assert/bsk_sb_sva.sv dv/formal/sb/bsk_sb_order_sva.sv dv/unit/sb/tb_bsk_sb.sv
sb_unit_small_DEFINES := +define+BSK_SB_W=1
sb_unit_small_PLUSARGS :=

UNIT_TESTS += sb_slot_reuse
sb_slot_reuse_TOP := tb_bsk_sb_slot
sb_slot_reuse_FILES := rtl/bsk_sb.v dv/assert/bsk_sb_sva.sv dv/unit/sb/tb_bsk_sb_slot.sv
sb_slot_reuse_DEFINES :=
sb_slot_reuse_PLUSARGS :=
