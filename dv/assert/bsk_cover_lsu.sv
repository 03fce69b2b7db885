// Corner case and mode cover points

`include "bsk_defines.vh"

module bsk_cover_lsu (
    input logic clk,
    input logic rst_n,

    // Dispatch and rollback
    input logic                                     disp_fire,
    input logic [              `BSK_DISP_SLOTS-1:0] s_disp_valid,
    input logic [              `BSK_DISP_SLOTS-1:0] s_disp_silent,
    input logic [              `BSK_DISP_SLOTS-1:0] disp_lq_alloc,
    input logic [              `BSK_DISP_SLOTS-1:0] disp_sq_alloc,
    input logic [  `BSK_DISP_SLOTS*`BSK_CKPT_W-1:0] disp_slot_ckpt,
    input logic [   `BSK_DISP_SLOTS*`BSK_SSN_W-1:0] s_disp_ssn,
    input logic [`BSK_DISP_SLOTS*`BSK_LQ_PTR_W-1:0] s_disp_lq_ptr,
    input logic                                     rb_valid,
    input logic [                   `BSK_SSN_W-1:0] rb_ssn,
    input logic [                   `BSK_SSN_W-1:0] ssn_verify,
    input logic [                   `BSK_SSN_W-1:0] ssn_complete,
    input logic [                              1:0] m_rpl_valid,

    // Snoops
    input logic                   s_csnp_valid,
    input logic                   s_csnp_ready,
    input logic [`BSK_CSNP_W-1:0] s_csnp_op,

    // Modes and the store buffer
    input logic                     mode_ssbd,
    input logic                     mode_pred_off,
    input logic                     mode_pred_flush,
    input logic                     mode_dsc_off,
    input logic                     mode_ssbf_reset,
    input logic [`BSK_L1_WAYS-1:0]  mode_way_en,
    input logic [  `BSK_MSHR_W:0]   mode_mshr_cap,
    input logic                     sb_full,

    // Atomics
    input logic                        at_valid,
    input logic                        at_ready,
    input logic [`BSK_AT_KIND_W-1:0]   at_kind,
    input logic [               3:0]   at_func,
    input logic [   `BSK_SIZE_W-1:0]   at_size,

    // Split accesses
    input logic [              1:0] exe_valid,
    input logic [              1:0] exe_split,
    input logic [           2*9-1:0] exe_word,
    input logic                     sq_sta_wr_valid,
    input logic                     sq_sta_wr_split,
    input logic                     sq_sta_wr_fault,
    input logic [              8:0] sta_word,

    // Forwarding decisions of both load pipes
    input logic [                 1:0] fwd_valid,
    input logic [               2*3-1:0] fwd_path,
    input logic [2*`BSK_LQ_IDX_W-1:0]  fwd_lq_idx,
    input logic [   2*`BSK_SSN_W-1:0]  fwd_ssn
);

  localparam int SSN = `BSK_SSN_W;
  localparam int CKW = `BSK_CKPT_W;
  localparam int LQI = `BSK_LQ_IDX_W;
  localparam int LQP = `BSK_LQ_PTR_W;
  localparam int SQI = `BSK_SQ_IDX_W;
  localparam logic [2:0] PATH_FORWARD = 3'd4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic ssn_after(input logic [SSN-1:0] a, input logic [SSN-1:0] b);
    logic [SSN-1:0] distance;
    distance = a - b;
    return distance != '0 && !distance[SSN-1];
  endfunction

  // Track silent replay
  // Replay runs from the first silent slot after a rollback to the first
  // slot dispatched for real.
  wire silent_fire = disp_fire && (s_disp_valid & s_disp_silent) != '0;
  wire live_fire = disp_fire && (s_disp_valid & ~s_disp_silent) != '0;
  logic in_replay_reg;
  logic behind_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_replay_reg <= 1'b0;
      behind_reg <= 1'b0;
    end else begin
      if (live_fire) in_replay_reg <= 1'b0;
      else if (silent_fire) in_replay_reg <= 1'b1;
      if (rb_valid && ssn_after(ssn_complete, rb_ssn)) behind_reg <= 1'b1;
      else if (live_fire) behind_reg <= 1'b0;
    end
  end
  wire in_replay = in_replay_reg || silent_fire;

  // Record the checkpoint of every LQ and SQ entry at dispatch
  logic [CKW-1:0] load_ckpt[`BSK_LQ_N];
  logic [CKW-1:0] store_ckpt[`BSK_SQ_N];
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < `BSK_DISP_SLOTS; slot++) begin
      if (disp_lq_alloc[slot]) begin
        load_ckpt[s_disp_lq_ptr[slot*LQP+:LQI]] <= disp_slot_ckpt[slot*CKW+:CKW];
      end
      if (disp_sq_alloc[slot]) begin
        store_ckpt[s_disp_ssn[slot*SSN+:SQI]] <= disp_slot_ckpt[slot*CKW+:CKW];
      end
    end
  end

  // Forward within one checkpoint from a store not yet in the SSBF
  for (genvar pipe = 0; pipe < 2; pipe++) begin : g_pipe
    wire [SSN-1:0] store_ssn = fwd_ssn[pipe*SSN+:SSN];
    c_corner_fwd_hole :
    cover property (fwd_valid[pipe] && fwd_path[pipe*3+:3] == PATH_FORWARD &&
        ssn_after(store_ssn, ssn_verify) &&
        load_ckpt[fwd_lq_idx[pipe*LQI+:LQI]] == store_ckpt[store_ssn[SQI-1:0]]);
  end

  // Invalidate during replay behind completed stores
  wire invalidate = s_csnp_valid && s_csnp_ready && s_csnp_op == `BSK_CSNP_INVALIDATE;
  c_rollback_behind_complete :
  cover property (rb_valid && ssn_after(ssn_complete, rb_ssn));
  c_corner_replay_snoop :
  cover property (behind_reg && in_replay && invalidate && m_rpl_valid != 2'b00);

  // Wrap the SSN with stores in flight
  c_corner_wrap_verify :
  cover property ($past(rst_n) && ssn_verify == '0 && $past(ssn_verify) != '0 &&
                  ssn_complete != ssn_verify);
  c_corner_wrap_complete :
  cover property ($past(rst_n) && ssn_complete == '0 && $past(ssn_complete) != '0 &&
                  ssn_verify != ssn_complete);

  // Find each kind of mode change as it lands
  // A reset of one cycle also moves the mode to its reset value, which is not a
  // change, so the cycle before must be out of reset.
  wire out_of_reset = $past(rst_n);
  wire ssbd_change = out_of_reset && mode_ssbd != $past(mode_ssbd);
  wire pred_off_change = out_of_reset && mode_pred_off != $past(mode_pred_off);
  wire dsc_off_change = out_of_reset && mode_dsc_off != $past(mode_dsc_off);
  wire ssbf_change = mode_ssbf_reset;
  wire way_disable = out_of_reset && ($past(mode_way_en) & ~mode_way_en) != '0;
  wire way_enable = out_of_reset && (~$past(mode_way_en) & mode_way_en) != '0;
  wire cap_change = out_of_reset && mode_mshr_cap != $past(mode_mshr_cap);

  c_mode_ssbd_replay :
  cover property (ssbd_change && in_replay);
  c_mode_pred_off_replay :
  cover property (pred_off_change && in_replay);
  c_mode_pred_flush_replay :
  cover property (mode_pred_flush && in_replay);
  c_mode_dsc_off_replay :
  cover property (dsc_off_change && in_replay);
  c_mode_ssbf_replay :
  cover property (ssbf_change && in_replay);
  c_mode_way_disable_replay :
  cover property (way_disable && in_replay);
  c_mode_way_enable_replay :
  cover property (way_enable && in_replay);
  c_mode_mshr_cap_replay :
  cover property (cap_change && in_replay);

  // Resize or disable ways during replay with a full store buffer
  c_corner_ssbf_replay_sb_full :
  cover property (ssbf_change && in_replay && sb_full);
  c_corner_way_replay_sb_full :
  cover property (way_disable && in_replay && sb_full);

  // Fill the store buffer
  c_sb_full :
  cover property (sb_full);
  c_sb_full_replay :
  cover property (sb_full && in_replay);

  // Perform every AMO function in both widths
  // The points are written out, because Verilator counts a cover point in a
  // generate loop once for every pass of the loop.
  wire amo_sent = at_valid && at_ready && at_kind == `BSK_AT_AMO;
  wire amo_word = amo_sent && at_size == `BSK_SIZE_W4;
  wire amo_double = amo_sent && at_size == `BSK_SIZE_D;

  c_amo_swap_w :
  cover property (amo_word && at_func == `BSK_AMO_SWAP);
  c_amo_swap_d :
  cover property (amo_double && at_func == `BSK_AMO_SWAP);
  c_amo_add_w :
  cover property (amo_word && at_func == `BSK_AMO_ADD);
  c_amo_add_d :
  cover property (amo_double && at_func == `BSK_AMO_ADD);
  c_amo_xor_w :
  cover property (amo_word && at_func == `BSK_AMO_XOR);
  c_amo_xor_d :
  cover property (amo_double && at_func == `BSK_AMO_XOR);
  c_amo_and_w :
  cover property (amo_word && at_func == `BSK_AMO_AND);
  c_amo_and_d :
  cover property (amo_double && at_func == `BSK_AMO_AND);
  c_amo_or_w :
  cover property (amo_word && at_func == `BSK_AMO_OR);
  c_amo_or_d :
  cover property (amo_double && at_func == `BSK_AMO_OR);
  c_amo_min_w :
  cover property (amo_word && at_func == `BSK_AMO_MIN);
  c_amo_min_d :
  cover property (amo_double && at_func == `BSK_AMO_MIN);
  c_amo_max_w :
  cover property (amo_word && at_func == `BSK_AMO_MAX);
  c_amo_max_d :
  cover property (amo_double && at_func == `BSK_AMO_MAX);
  c_amo_minu_w :
  cover property (amo_word && at_func == `BSK_AMO_MINU);
  c_amo_minu_d :
  cover property (amo_double && at_func == `BSK_AMO_MINU);
  c_amo_maxu_w :
  cover property (amo_word && at_func == `BSK_AMO_MAXU);
  c_amo_maxu_d :
  cover property (amo_double && at_func == `BSK_AMO_MAXU);

  // Split loads and stores across a line and a page
  // A word index of the page holds address bits 11 to 3.
  for (genvar pipe = 0; pipe < 2; pipe++) begin : g_split
    wire [8:0] word = exe_word[pipe*9+:9];
    c_split_load_line :
    cover property (exe_valid[pipe] && exe_split[pipe] && word[2:0] == 3'b111 &&
        word != 9'h1ff);
    c_split_load_page :
    cover property (exe_valid[pipe] && exe_split[pipe] && word == 9'h1ff);
  end
  c_split_store_line :
  cover property (sq_sta_wr_valid && !sq_sta_wr_fault && sq_sta_wr_split &&
      sta_word[2:0] == 3'b111 && sta_word != 9'h1ff);
  c_split_store_page :
  cover property (sq_sta_wr_valid && !sq_sta_wr_fault && sq_sta_wr_split && sta_word == 9'h1ff);

endmodule

bind bsk_lsu bsk_cover_lsu u_cover_lsu (
    .*,
    .exe_word({exe_paddr[`BSK_PA_W+11:`BSK_PA_W+3], exe_paddr[11:3]}),
    .sta_word(sq_sta_wr_paddr[11:3]),
    .fwd_valid({
      g_load_pipe[1].u_load_pipe.u_fwd.s3_valid_reg, g_load_pipe[0].u_load_pipe.u_fwd.s3_valid_reg
    }),
    .fwd_path({g_load_pipe[1].u_load_pipe.u_fwd.s3_path, g_load_pipe[0].u_load_pipe.u_fwd.s3_path}),
    .fwd_lq_idx({
      g_load_pipe[1].u_load_pipe.u_fwd.s3_lq_idx_reg, g_load_pipe[0].u_load_pipe.u_fwd.s3_lq_idx_reg
    }),
    .fwd_ssn({
      g_load_pipe[1].u_load_pipe.u_fwd.s3_pred_ssn_reg,
      g_load_pipe[0].u_load_pipe.u_fwd.s3_pred_ssn_reg
    })
);
