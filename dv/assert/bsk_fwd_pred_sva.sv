// Forwarding predictor checker

`include "bsk_defines.vh"

module bsk_fwd_pred_sva (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [           `BSK_DISP_SLOTS-1:0] disp_lq_alloc,
    input logic [ `BSK_DISP_SLOTS*`BSK_OP_W-1:0] disp_op,
    input logic [`BSK_DISP_SLOTS*`BSK_SSN_W-1:0] disp_ssn_older,
    input logic [                `BSK_SSN_W-1:0] ssn_complete,
    input logic                                  mode_pred_off,
    input logic                                  mode_pred_flush,
    input logic [           `BSK_DISP_SLOTS-1:0] m_pred_valid,
    input logic [           `BSK_DISP_SLOTS-1:0] m_pred_hit,
    input logic [`BSK_DISP_SLOTS*`BSK_SSN_W-1:0] m_pred_ssn,
    input logic [        (1<<`BSK_LDPRED_W)-1:0] load_valid_reg,
    input logic [          (1<<`BSK_SSID_W)-1:0] young_valid_reg,
    input logic [          (1<<`BSK_SSID_W)-1:0] older_valid_reg,
    input logic [                 `BSK_LQ_N-1:0] mark_reg,
    input logic [           `BSK_DISP_SLOTS-1:0] a_mark,
    input logic [           `BSK_DISP_SLOTS-1:0] a_load_reg
);

  localparam int SSN = `BSK_SSN_W;
  localparam int OPW = `BSK_OP_W;

  function automatic logic ssn_older(logic [SSN-1:0] a, logic [SSN-1:0] b);
    logic [SSN-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[SSN-1];
  endfunction

  for (genvar slot = 0; slot < `BSK_DISP_SLOTS; slot++) begin : g_slot
    wire is_load = disp_lq_alloc[slot] &&
        (disp_op[slot*OPW+:OPW] == `BSK_OP_LOAD || disp_op[slot*OPW+:OPW] == `BSK_OP_LR);
    wire [SSN-1:0] pred = m_pred_ssn[slot*SSN+:SSN];

    // A prediction comes two cycles after the dispatch of a load or LR
    logic load_1;
    logic load_2;
    logic [SSN-1:0] older_1;
    logic [SSN-1:0] older_2;
    logic [SSN-1:0] complete_1;
    logic off_1;
    logic armed_1;
    logic armed_2;
    always_ff @(posedge clk) begin
      load_1 <= is_load;
      load_2 <= load_1;
      older_1 <= disp_ssn_older[slot*SSN+:SSN];
      older_2 <= older_1;
      complete_1 <= ssn_complete;
      off_1 <= mode_pred_off;
      armed_1 <= rst_n;
      armed_2 <= armed_1 && rst_n;
    end

    a_valid_timing :
    assert property (@(posedge clk) disable iff (!rst_n) armed_2 |-> (m_pred_valid[slot] == load_2));

    a_hit_valid :
    assert property (@(posedge clk) disable iff (!rst_n) m_pred_hit[slot] |-> m_pred_valid[slot]);

    // A hit lies in (ssn_complete, ssn_older] as seen when it was made
    a_hit_window :
    assert property (@(posedge clk) disable iff (!rst_n) m_pred_hit[slot] |-> (ssn_older(
        complete_1, pred
    ) && !ssn_older(
        older_2, pred
    )));

    a_hit_off :
    assert property (@(posedge clk) disable iff (!rst_n) off_1 |-> !m_pred_hit[slot]);
  end

  // A flush clears every load-PC entry, last-store instance and wait mark at once
  a_flush :
  assert property (@(posedge clk) disable iff (!rst_n) mode_pred_flush |=> (load_valid_reg == '0));

  a_flush_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mode_pred_flush |=> (young_valid_reg == '0 && older_valid_reg == '0));

  a_flush_marks :
  assert property (@(posedge clk) disable iff (!rst_n) mode_pred_flush |=> (mark_reg == '0));

  // Only a load can be marked, and never with prediction off
  a_mark_load :
  assert property (@(posedge clk) disable iff (!rst_n) (a_mark & ~a_load_reg) == '0);

  a_mark_off :
  assert property (@(posedge clk) disable iff (!rst_n) mode_pred_off |-> (a_mark == '0));

endmodule

bind bsk_fwd_pred bsk_fwd_pred_sva u_sva (.*);
