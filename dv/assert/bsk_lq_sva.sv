// Load queue checker

`include "bsk_defines.vh"

module bsk_lq_sva (
    input logic clk,
    input logic rst_n,
    input logic disp_fire,
    input logic [`BSK_DISP_SLOTS-1:0] disp_lq_alloc,
    input logic [`BSK_DISP_SLOTS*`BSK_LQ_PTR_W-1:0] disp_lq_ptr,
    input logic [1:0] s_exe_valid,
    input logic [2*`BSK_LQ_IDX_W-1:0] s_exe_lq_idx,
    input logic [2*`BSK_RES_W-1:0] s_exe_status,
    input logic [1:0] s_vr_rd_en,
    input logic [2*`BSK_LQ_IDX_W-1:0] s_vr_rd_idx,
    input logic [1:0] s_rp_rd_en,
    input logic [2*`BSK_LQ_IDX_W-1:0] s_rp_rd_idx
);

  localparam int LQI = `BSK_LQ_IDX_W;
  localparam int LQP = `BSK_LQ_PTR_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Count allocations per bank
  function automatic int bank_allocs(logic bank);
    int count;
    count = 0;
    for (int slot = 0; slot < `BSK_DISP_SLOTS; slot++) begin
      if (disp_lq_alloc[slot] && disp_lq_ptr[slot*LQP] == bank) count++;
    end
    return count;
  endfunction

  a_disp_bank0 :
  assert property (disp_fire |-> bank_allocs(1'b0) <= 1);
  a_disp_bank1 :
  assert property (disp_fire |-> bank_allocs(1'b1) <= 1);

  // Ports serve their own parity
  genvar pipe;
  for (pipe = 0; pipe < 2; pipe++) begin : g_pipe
    a_exe_parity :
    assert property (s_exe_valid[pipe] |-> s_exe_lq_idx[pipe*LQI] == pipe[0]);
    a_exe_status :
    assert property (s_exe_valid[pipe] |-> s_exe_status[pipe*`BSK_RES_W+:`BSK_RES_W] != `BSK_RES_REPLAY);
    a_vr_parity :
    assert property (s_vr_rd_en[pipe] |-> s_vr_rd_idx[pipe*LQI] == pipe[0]);
    a_rp_parity :
    assert property (s_rp_rd_en[pipe] |-> s_rp_rd_idx[pipe*LQI] == pipe[0]);
  end

endmodule

bind bsk_lq bsk_lq_sva u_sva (.*);
