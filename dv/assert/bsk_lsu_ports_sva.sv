// Core-side port checker

`include "bsk_defines.vh"

module bsk_lsu_ports_sva (
    input logic clk,
    input logic rst_n,
    input logic [`BSK_DISP_SLOTS-1:0] s_disp_valid,
    input logic [`BSK_DISP_SLOTS*`BSK_OP_W-1:0] s_disp_op,
    input logic [`BSK_DISP_SLOTS*`BSK_SIZE_W-1:0] s_disp_size,
    input logic [`BSK_DISP_SLOTS-1:0] s_disp_signed,
    input logic [`BSK_DISP_SLOTS*`BSK_AUX_W-1:0] s_disp_aux,
    input logic [`BSK_DISP_SLOTS*`BSK_PC_W-1:0] s_disp_pc,
    input logic s_disp_ckpt_valid,
    input logic [`BSK_SLOT_W-1:0] s_disp_ckpt_slot,
    input logic s_disp_ready,
    input logic [`BSK_DISP_SLOTS-1:0] m_pred_valid,
    input logic [1:0] s_ld_valid,
    input logic [1:0] s_ld_ready,
    input logic [2*`BSK_LQ_IDX_W-1:0] s_ld_lq_idx,
    input logic [2*`BSK_OP_W-1:0] s_ld_op,
    input logic [2*`BSK_SIZE_W-1:0] s_ld_size,
    input logic [1:0] s_ld_signed,
    input logic [2*`BSK_SSN_W-1:0] s_ld_ssn_older,
    input logic [1:0] s_ld_pred_hit,
    input logic [2*`BSK_SSN_W-1:0] s_ld_pred_ssn,
    input logic [2*`BSK_VA_W-1:0] s_ld_base,
    input logic [2*`BSK_IMM_W-1:0] s_ld_imm,
    input logic [2*`BSK_ASID_W-1:0] s_ld_asid,
    input logic [1:0] m_ldr_valid,
    // Only the parity bit of each result index is checked
    // verilator lint_off UNUSEDSIGNAL
    input logic [2*`BSK_LQ_IDX_W-1:0] m_ldr_lq_idx,
    // verilator lint_on UNUSEDSIGNAL
    input logic s_sta_valid,
    input logic s_sta_ready,
    input logic [`BSK_SSN_W-1:0] s_sta_ssn,
    input logic [`BSK_SIZE_W-1:0] s_sta_size,
    input logic [`BSK_VA_W-1:0] s_sta_base,
    input logic [`BSK_IMM_W-1:0] s_sta_imm,
    input logic s_std_valid,
    input logic s_std_ready,
    input logic [`BSK_SSN_W-1:0] s_std_ssn,
    input logic [`BSK_XLEN-1:0] s_std_data,
    input logic [1:0] m_wake_st_valid,
    input logic m_wake_fill_valid,
    input logic [1:0] m_rpl_valid,
    input logic s_ckpt_rb_valid,
    input logic s_ckpt_retire,
    input logic s_hzn_valid,
    input logic [`BSK_LQ_PTR_W-1:0] m_cmt_lq_ptr,
    input logic [`BSK_SSN_W-1:0] m_cmt_ssn_verify,
    input logic [`BSK_SSN_W-1:0] m_cmt_ssn_complete,
    input logic m_rbq_valid,
    input logic [`BSK_RBQ_W-1:0] m_rbq_kind,
    input logic [`BSK_CKPT_W-1:0] m_rbq_ckpt,
    input logic [`BSK_LQ_PTR_W-1:0] m_rbq_lq_ptr,
    input logic [`BSK_SSN_W-1:0] m_rbq_ssn,
    input logic [`BSK_CAUSE_W-1:0] m_rbq_cause,
    input logic [`BSK_XLEN-1:0] m_rbq_tval,
    input logic s_csr_valid,
    input logic s_csr_ready,
    input logic s_csr_write,
    input logic [`BSK_CSR_ADDR_W-1:0] s_csr_addr,
    input logic [`BSK_XLEN-1:0] s_csr_wdata,
    input logic s_csr_rvalid,
    input logic [`BSK_XLEN-1:0] s_csr_rdata,
    input logic s_csr_error,
    input logic s_csnp_ready
);

  localparam int SsnW = `BSK_SSN_W;
  localparam int LqpW = `BSK_LQ_PTR_W;

  // Modulo order of pointers and sequence numbers
  function automatic bit ssn_before(logic [SsnW-1:0] a, logic [SsnW-1:0] b);
    logic [SsnW-1:0] distance = b - a;
    return distance != 0 && distance < (1 << (SsnW - 1));
  endfunction

  function automatic bit lqp_before(logic [LqpW-1:0] a, logic [LqpW-1:0] b);
    logic [LqpW-1:0] distance = b - a;
    return distance != 0 && distance < (1 << (LqpW - 1));
  endfunction

  wire disp_any = |s_disp_valid || s_disp_ckpt_valid;

  // Hold a stalled dispatch group
  // Each hold counts only a handshake shown out of reset, because a reset of
  // one cycle clears it at its own edge.
  a_disp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && disp_any && !s_disp_ready
  ) && !s_ckpt_rb_valid |-> disp_any && $stable(
      s_disp_valid
  ) && $stable(
      s_disp_op
  ) && $stable(
      s_disp_size
  ) && $stable(
      s_disp_signed
  ) && $stable(
      s_disp_aux
  ) && $stable(
      s_disp_pc
  ) && $stable(
      s_disp_ckpt_valid
  ) && $stable(
      s_disp_ckpt_slot
  ));

  a_disp_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_disp_valid == 3'b000 || s_disp_valid == 3'b001 || s_disp_valid == 3'b011 ||
    s_disp_valid == 3'b111);

  a_disp_after_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && s_ckpt_rb_valid
  ) |-> !s_disp_ready);

  a_rollback_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_ckpt_rb_valid |-> !disp_any && !s_ckpt_retire && !s_hzn_valid);

  // Hold stalled load issues
  // The core may drop the issue of an operation that the rollback of this or the
  // previous cycle squashed, so those cycles are not checked.
  for (genvar port = 0; port < 2; port++) begin : g_ld
    a_ld_hold :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n && s_ld_valid[port] && !s_ld_ready[port]
    ) && !s_ckpt_rb_valid && !$past(
        s_ckpt_rb_valid
    ) |-> s_ld_valid[port] && $stable(
        s_ld_lq_idx[8*port+:8]
    ) && $stable(
        s_ld_op[3*port+:3]
    ) && $stable(
        s_ld_size[2*port+:2]
    ) && $stable(
        s_ld_signed[port]
    ) && $stable(
        s_ld_ssn_older[SsnW*port+:SsnW]
    ) && $stable(
        s_ld_pred_hit[port]
    ) && $stable(
        s_ld_pred_ssn[SsnW*port+:SsnW]
    ) && $stable(
        s_ld_base[64*port+:64]
    ) && $stable(
        s_ld_imm[12*port+:12]
    ) && $stable(
        s_ld_asid[16*port+:16]
    ));

    a_ld_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
      s_ld_valid[port] |-> s_ld_lq_idx[8*port] == 1'(port));

    a_ldr_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
      m_ldr_valid[port] |-> m_ldr_lq_idx[8*port] == 1'(port));

    c_ld_stall :
    cover property (@(posedge clk) disable iff (!rst_n) s_ld_valid[port] && !s_ld_ready[port]);
  end

  // Hold stalled store issues
  a_sta_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && s_sta_valid && !s_sta_ready
  ) && !s_ckpt_rb_valid && !$past(
      s_ckpt_rb_valid
  ) |-> s_sta_valid && $stable(
      s_sta_ssn
  ) && $stable(
      s_sta_size
  ) && $stable(
      s_sta_base
  ) && $stable(
      s_sta_imm
  ));

  a_std_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && s_std_valid && !s_std_ready
  ) && !s_ckpt_rb_valid && !$past(
      s_ckpt_rb_valid
  ) |-> s_std_valid && $stable(
      s_std_ssn
  ) && $stable(
      s_std_data
  ));

  // CSR access and response
  a_csr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && s_csr_valid && !s_csr_ready
  ) |-> s_csr_valid && $stable(
      s_csr_write
  ) && $stable(
      s_csr_addr
  ) && $stable(
      s_csr_wdata
  ));

  a_csr_response :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> s_csr_rvalid == $past(
      s_csr_valid && s_csr_ready
  ));

  a_csr_write_data :
  assert property (@(posedge clk) disable iff (!rst_n) s_csr_rvalid && $past(
      s_csr_write
  ) |-> s_csr_rdata == '0);

  // Commit outputs move forward only
  a_commit_forward :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> !lqp_before(
      m_cmt_lq_ptr, $past(m_cmt_lq_ptr)
  ) && !ssn_before(
      m_cmt_ssn_verify, $past(m_cmt_ssn_verify)
  ) && !ssn_before(
      m_cmt_ssn_complete, $past(m_cmt_ssn_complete)
  ));

  a_complete_behind_verify :
  assert property (@(posedge clk) disable iff (!rst_n) !ssn_before(
      m_cmt_ssn_verify, m_cmt_ssn_complete
  ));

  // Rollback request held until the core rolls back
  a_rbq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && m_rbq_valid && !s_ckpt_rb_valid
  ) |-> m_rbq_valid && $stable(
      m_rbq_kind
  ) && $stable(
      m_rbq_ckpt
  ) && $stable(
      m_rbq_lq_ptr
  ) && $stable(
      m_rbq_ssn
  ) && $stable(
      m_rbq_cause
  ) && $stable(
      m_rbq_tval
  ));

  // Nothing moves while in reset
  // The state before the first reset is unknown, so the output check starts with
  // the second cycle of the first reset that follows traffic.
  bit after_traffic;
  bit reset_held;
  always @(posedge clk) begin
    if (rst_n) after_traffic <= 1'b1;
    reset_held <= after_traffic && !rst_n;
  end

  a_reset_outputs :
  assert property (@(posedge clk)
    reset_held && !rst_n |-> !s_disp_ready && s_ld_ready == '0 && !s_sta_ready && !s_std_ready && !s_csr_ready &&
      !s_csnp_ready && m_ldr_valid == '0 && m_rpl_valid == '0 && m_pred_valid == '0 &&
      m_wake_st_valid == '0 && !m_wake_fill_valid && !m_rbq_valid && !s_csr_rvalid);

  a_reset_inputs :
  assert property (@(posedge clk)
    !rst_n |-> !disp_any && s_ld_valid == '0 && !s_sta_valid && !s_std_valid && !s_csr_valid &&
      !s_ckpt_rb_valid && !s_ckpt_retire && !s_hzn_valid);

  // Cover points of the test plan
  c_disp_stall :
  cover property (@(posedge clk) disable iff (!rst_n) disp_any && !s_disp_ready);

  c_disp_full_group :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_disp_ready && s_disp_valid == 3'b111 && s_disp_ckpt_valid);

  c_sta_std_same_ssn :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_sta_valid && s_sta_ready && s_std_valid && s_std_ready && s_sta_ssn == s_std_ssn);

  c_sta_stall :
  cover property (@(posedge clk) disable iff (!rst_n) s_sta_valid && !s_sta_ready);

  c_wake_two_stores :
  cover property (@(posedge clk) disable iff (!rst_n) m_wake_st_valid == 2'b11);

  c_fill_wake :
  cover property (@(posedge clk) disable iff (!rst_n) m_wake_fill_valid);

  c_replay_two :
  cover property (@(posedge clk) disable iff (!rst_n) m_rpl_valid == 2'b11);

  c_rollback :
  cover property (@(posedge clk) disable iff (!rst_n) s_ckpt_rb_valid);

  c_rollback_twice :
  cover property (@(posedge clk) disable iff (!rst_n) s_ckpt_rb_valid && $past(
      rst_n && s_ckpt_rb_valid
  ));

  c_rollback_in_replay :
  cover property (@(posedge clk) disable iff (!rst_n) s_ckpt_rb_valid && |m_rpl_valid);

  c_ssn_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && m_cmt_ssn_verify == '0 && $past(
      m_cmt_ssn_verify
  ) != '0);

  c_csr_error :
  cover property (@(posedge clk) disable iff (!rst_n) s_csr_rvalid && s_csr_error);

endmodule

bind bsk_lsu bsk_lsu_ports_sva u_bsk_lsu_ports_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_disp_valid(s_disp_valid),
    .s_disp_op(s_disp_op),
    .s_disp_size(s_disp_size),
    .s_disp_signed(s_disp_signed),
    .s_disp_aux(s_disp_aux),
    .s_disp_pc(s_disp_pc),
    .s_disp_ckpt_valid(s_disp_ckpt_valid),
    .s_disp_ckpt_slot(s_disp_ckpt_slot),
    .s_disp_ready(s_disp_ready),
    .m_pred_valid(m_pred_valid),
    .s_ld_valid(s_ld_valid),
    .s_ld_ready(s_ld_ready),
    .s_ld_lq_idx(s_ld_lq_idx),
    .s_ld_op(s_ld_op),
    .s_ld_size(s_ld_size),
    .s_ld_signed(s_ld_signed),
    .s_ld_ssn_older(s_ld_ssn_older),
    .s_ld_pred_hit(s_ld_pred_hit),
    .s_ld_pred_ssn(s_ld_pred_ssn),
    .s_ld_base(s_ld_base),
    .s_ld_imm(s_ld_imm),
    .s_ld_asid(s_ld_asid),
    .m_ldr_valid(m_ldr_valid),
    .m_ldr_lq_idx(m_ldr_lq_idx),
    .s_sta_valid(s_sta_valid),
    .s_sta_ready(s_sta_ready),
    .s_sta_ssn(s_sta_ssn),
    .s_sta_size(s_sta_size),
    .s_sta_base(s_sta_base),
    .s_sta_imm(s_sta_imm),
    .s_std_valid(s_std_valid),
    .s_std_ready(s_std_ready),
    .s_std_ssn(s_std_ssn),
    .s_std_data(s_std_data),
    .m_wake_st_valid(m_wake_st_valid),
    .m_wake_fill_valid(m_wake_fill_valid),
    .m_rpl_valid(m_rpl_valid),
    .s_ckpt_rb_valid(s_ckpt_rb_valid),
    .s_ckpt_retire(s_ckpt_retire),
    .s_hzn_valid(s_hzn_valid),
    .m_cmt_lq_ptr(m_cmt_lq_ptr),
    .m_cmt_ssn_verify(m_cmt_ssn_verify),
    .m_cmt_ssn_complete(m_cmt_ssn_complete),
    .m_rbq_valid(m_rbq_valid),
    .m_rbq_kind(m_rbq_kind),
    .m_rbq_ckpt(m_rbq_ckpt),
    .m_rbq_lq_ptr(m_rbq_lq_ptr),
    .m_rbq_ssn(m_rbq_ssn),
    .m_rbq_cause(m_rbq_cause),
    .m_rbq_tval(m_rbq_tval),
    .s_csr_valid(s_csr_valid),
    .s_csr_ready(s_csr_ready),
    .s_csr_write(s_csr_write),
    .s_csr_addr(s_csr_addr),
    .s_csr_wdata(s_csr_wdata),
    .s_csr_rvalid(s_csr_rvalid),
    .s_csr_rdata(s_csr_rdata),
    .s_csr_error(s_csr_error),
    .s_csnp_ready(s_csnp_ready)
);
