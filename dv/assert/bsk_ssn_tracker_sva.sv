// Tracker checker

`include "bsk_defines.vh"

module bsk_ssn_tracker_sva (
    input logic clk,
    input logic rst_n,
    input logic [`BSK_DISP_SLOTS-1:0] s_disp_valid,
    input logic s_disp_ckpt_valid,
    input logic [`BSK_SLOT_W-1:0] s_disp_ckpt_slot,
    input logic s_disp_ckpt_full,
    input logic s_ckpt_rb_valid,
    input logic [`BSK_CKPT_W-1:0] s_ckpt_rb_id,
    input logic s_ckpt_retire,
    input logic disp_fire,
    input logic [`BSK_DISP_SLOTS-1:0] disp_lq_alloc,
    input logic [`BSK_DISP_SLOTS-1:0] disp_sq_alloc,
    input logic retire_fire,
    input logic rb_block_reg,
    input logic sb_cmp_valid,
    input logic [`BSK_SSN_W-1:0] sb_cmp_ssn,
    input logic at_cmp_valid,
    input logic [`BSK_SSN_W-1:0] at_cmp_ssn,
    input logic [`BSK_CKPT_W-1:0] oldest_ckpt_reg,
    input logic [`BSK_CKPT_W-1:0] open_ckpt_reg,
    input logic [`BSK_CKPT_W-1:0] next_oldest,
    input logic [`BSK_CKPT_W-1:0] new_ckpt,
    input logic [`BSK_LQ_PTR_W-1:0] mark_lq_reg[`BSK_CKPT_N],
    input logic [`BSK_SSN_W-1:0] mark_ssn_reg[`BSK_CKPT_N],
    input logic [`BSK_SSN_W-1:0] ssn_verify_reg,
    input logic [`BSK_SSN_W-1:0] ssn_complete_reg,
    input logic [`BSK_LQ_PTR_W-1:0] lq_tail_reg,
    input logic [`BSK_LQ_PTR_W-1:0] lq_commit_reg,
    input logic [`BSK_LQ_PTR_W-1:0] lq_head_reg,
    input logic wrap_reset_reg
);

  localparam int SSN = `BSK_SSN_W;
  localparam int LQP = `BSK_LQ_PTR_W;
  localparam logic [SSN-1:0] SSN_HALF = {1'b1, {(SSN - 1) {1'b0}}};

  wire [LQP-1:0] next_mark_lq = mark_lq_reg[next_oldest];
  wire [SSN-1:0] next_mark_ssn = mark_ssn_reg[next_oldest];
  wire [LQP-1:0] commit_span = lq_commit_reg - lq_head_reg;
  wire [LQP-1:0] mark_span = next_mark_lq - lq_head_reg;
  wire [LQP-1:0] tail_span = lq_tail_reg - lq_head_reg;
  wire [`BSK_CKPT_W-1:0] live_span = open_ckpt_reg - oldest_ckpt_reg;
  wire [`BSK_CKPT_W-1:0] rb_span = s_ckpt_rb_id - oldest_ckpt_reg;

  // SSN distances, below half the SSN space when in order
  wire [SSN-1:0] verify_past_mark = ssn_verify_reg - next_mark_ssn;
  wire [SSN-1:0] verify_past_complete = ssn_verify_reg - ssn_complete_reg;
  wire [SSN-1:0] cmp_step = sb_cmp_ssn - ssn_complete_reg;
  wire [SSN-1:0] verify_past_cmp = ssn_verify_reg - sb_cmp_ssn;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Full checkpoint closed by a marker at slot 0
  a_full_needs_marker :
  assert property (disp_fire && s_disp_ckpt_full |-> s_disp_ckpt_valid && s_disp_ckpt_slot == 0);

  // Retire only behind the commit point
  a_retire_lq_committed :
  assert property (retire_fire |-> commit_span >= mark_span);
  a_retire_ssn_verified :
  assert property (retire_fire |-> verify_past_mark < SSN_HALF);
  a_retire_keeps_one :
  assert property (s_ckpt_retire && !s_ckpt_rb_valid |-> oldest_ckpt_reg != open_ckpt_reg);

  // At most 16 live checkpoints
  a_ckpt_limit :
  assert property (disp_fire && s_disp_ckpt_valid |-> new_ckpt != oldest_ckpt_reg);

  // Roll back only to a live checkpoint
  a_rollback_live :
  assert property (s_ckpt_rb_valid |-> rb_span <= live_span);

  // No dispatch in a rollback cycle or the one after
  a_no_dispatch_rollback :
  assert property (s_ckpt_rb_valid || rb_block_reg |-> !disp_fire);

  // Group shape
  a_group_lq :
  assert property ($countones(disp_lq_alloc) <= 2);
  a_group_sq :
  assert property ($countones(disp_sq_alloc) <= 1);
  a_alloc_valid :
  assert property (((disp_lq_alloc | disp_sq_alloc) & ~s_disp_valid) == '0);

  // Counter order
  a_complete_verified :
  assert property (verify_past_complete < SSN_HALF);
  a_cmp_forward :
  assert property (sb_cmp_valid |-> cmp_step < SSN_HALF && verify_past_cmp < SSN_HALF);

  // The atomics unit completes its own SSN, next after ssn_complete, and never with the store buffer
  a_atomic_cmp_alone :
  assert property (!(sb_cmp_valid && at_cmp_valid));
  a_atomic_cmp_next :
  assert property (at_cmp_valid |-> at_cmp_ssn == ssn_complete_reg + 1'b1);
  a_lq_occupancy :
  assert property (tail_span <= LQP'(`BSK_LQ_N));
  a_commit_in_queue :
  assert property (commit_span <= LQP'(`BSK_LQ_N));

  // Wrap reset is a pulse
  a_wrap_pulse :
  assert property (wrap_reset_reg |=> !wrap_reset_reg);

endmodule

bind bsk_ssn_tracker bsk_ssn_tracker_sva u_sva (.*);
