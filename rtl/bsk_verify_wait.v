// Verify commit-point wait

`include "bsk_defines.vh"

module bsk_verify_wait (
    input wire clk,
    input wire rst_n,

    // Pipe state
    input wire                     rb_valid,
    input wire                     running,
    input wire                     rbq_valid,
    input wire [`BSK_LQ_PTR_W-1:0] lq_commit,
    input wire [   `BSK_SSN_W-1:0] ssn_verify,
    input wire [   `BSK_SSN_W-1:0] ssn_complete,
    input wire [`BSK_LQ_PTR_W-1:0] cons_lq,

    // Dispatch of LQ operations
    input wire [              `BSK_DISP_SLOTS-1:0] disp_lq_alloc,
    input wire [`BSK_DISP_SLOTS*`BSK_LQ_PTR_W-1:0] disp_lq_ptr,
    input wire [   `BSK_DISP_SLOTS*`BSK_SSN_W-1:0] disp_ssn_older,
    input wire [  `BSK_DISP_SLOTS*`BSK_CKPT_W-1:0] disp_ckpt,
    input wire [    `BSK_DISP_SLOTS*`BSK_OP_W-1:0] disp_op,
    // Only the FENCE sets of the aux field are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `BSK_DISP_SLOTS*`BSK_AUX_W-1:0] disp_aux,
    /* verilator lint_on UNUSEDSIGNAL */

    // Loads at the consume point
    input wire                     l0_present,
    input wire                     take_l0,
    input wire [   `BSK_VLD_W-1:0] l0_class,
    input wire                     l0_release,
    input wire [`BSK_LQ_PTR_W-1:0] l0_ptr,
    input wire [   `BSK_SSN_W-1:0] l0_ssn_older,
    input wire [  `BSK_CKPT_W-1:0] l0_ckpt,
    input wire                     l1_present,
    input wire                     take_l1,
    input wire [   `BSK_VLD_W-1:0] l1_class,
    input wire                     l1_release,
    input wire [`BSK_LQ_PTR_W-1:0] l1_ptr,
    input wire [   `BSK_SSN_W-1:0] l1_ssn_older,
    input wire [  `BSK_CKPT_W-1:0] l1_ckpt,

    // Operation handed to the atomics unit
    input wire                     decide_perform,
    input wire [`BSK_LQ_PTR_W-1:0] at_ptr,
    input wire [   `BSK_SSN_W-1:0] at_ssn_older,
    input wire [  `BSK_CKPT_W-1:0] at_ckpt,
    input wire                     at_busy,
    input wire                     at_performed,

    // Re-execution wait
    input wire                     rx_waiting,
    input wire [`BSK_LQ_PTR_W-1:0] rx_wait_ptr,
    input wire [   `BSK_SSN_W-1:0] rx_wait_ssn_older,
    input wire [  `BSK_CKPT_W-1:0] rx_wait_ckpt,

    // Wait report and SPLIT
    output wire                     wait_valid,
    output wire                     wait_complete,
    output wire                     wait_load,
    output wire [   `BSK_SSN_W-1:0] wait_ssn_older,
    output wire [  `BSK_CKPT_W-1:0] wait_ckpt,
    output wire [`BSK_LQ_PTR_W-1:0] wait_ptr,
    input  wire                     split_req,
    output wire                     split_now
);

  localparam integer SSN = `BSK_SSN_W;
  localparam integer LQP = `BSK_LQ_PTR_W;
  localparam integer OPW = `BSK_OP_W;
  localparam integer AUXW = `BSK_AUX_W;
  localparam integer CKW = `BSK_CKPT_W;
  localparam integer VLDW = `BSK_VLD_W;

  // a is older than b, modulo 2^SSN
  function automatic ssn_older;
    input [SSN-1:0] a;
    input [SSN-1:0] b;
    reg [SSN-1:0] diff;
    begin
      diff = b - a;
      ssn_older = (diff != {SSN{1'b0}}) && !diff[SSN-1];
    end
  endfunction

  // Report a wait at the commit point
  // The record of the next operation to consume is kept while the buffer
  // refetches it, so that a wait at the commit point shows in every cycle and
  // not only between refetches. Its fields are fixed at dispatch, so only a
  // rollback, which can dispatch the entry again, drops it. An operation
  // dispatched right at the consume point, as after a rollback, is taken from
  // the dispatch slot, because the LQ read would show it three cycles later.
  reg next_valid_reg;
  reg [LQP-1:0] next_ptr_reg;
  reg [SSN-1:0] next_ssn_older_reg;
  reg [CKW-1:0] next_ckpt_reg;
  reg next_fence_reg;
  reg next_pass_reg;
  wire next_from_l0 = l0_present && !take_l0;
  wire next_from_l1 = l1_present && take_l0 && !take_l1;
  wire [LQP-1:0] next_rec_ptr = next_from_l0 ? l0_ptr : l1_ptr;
  wire [SSN-1:0] next_rec_ssn_older = next_from_l0 ? l0_ssn_older : l1_ssn_older;
  wire [CKW-1:0] next_rec_ckpt = next_from_l0 ? l0_ckpt : l1_ckpt;
  wire [VLDW-1:0] next_rec_class = next_from_l0 ? l0_class : l1_class;
  wire next_rec_release = next_from_l0 ? l0_release : l1_release;

  // Record an LR with rl that holds its result as a fence, because the order
  // stage holds it for ssn_complete like a FENCE W,R.
  wire next_rec_fence = (next_rec_class == `BSK_VLD_FENCE_WAIT) ||
      (next_rec_release && next_rec_class == `BSK_VLD_CHECK);

  // Find a dispatch slot at the consume point
  wire [`BSK_DISP_SLOTS-1:0] disp_fence_orders;
  genvar fence_slot;
  generate
    for (fence_slot = 0; fence_slot < `BSK_DISP_SLOTS; fence_slot = fence_slot + 1) begin : g_fence
      localparam integer BASE = fence_slot * AUXW;
      assign disp_fence_orders[fence_slot] = (disp_aux[BASE+`BSK_AUX_FENCE_PW] ||
          disp_aux[BASE+`BSK_AUX_FENCE_PO]) && disp_aux[BASE+`BSK_AUX_FENCE_SR];
    end
  endgenerate

  reg next_from_disp;
  reg [SSN-1:0] disp_next_ssn_older;
  reg [CKW-1:0] disp_next_ckpt;
  reg disp_next_fence;
  reg disp_next_pass;
  integer disp_slot;

  always @* begin
    next_from_disp = 1'b0;
    disp_next_ssn_older = disp_ssn_older[0+:SSN];
    disp_next_ckpt = disp_ckpt[0+:CKW];
    disp_next_fence = 1'b0;
    disp_next_pass = 1'b0;
    for (disp_slot = 0; disp_slot < `BSK_DISP_SLOTS; disp_slot = disp_slot + 1) begin
      if (disp_lq_alloc[disp_slot] && (disp_lq_ptr[disp_slot*LQP+:LQP] == cons_lq)) begin
        next_from_disp = 1'b1;
        disp_next_ssn_older = disp_ssn_older[disp_slot*SSN+:SSN];
        disp_next_ckpt = disp_ckpt[disp_slot*CKW+:CKW];
        disp_next_fence = (disp_op[disp_slot*OPW+:OPW] == `BSK_OP_FENCE) &&
            disp_fence_orders[disp_slot];
        disp_next_pass = (disp_op[disp_slot*OPW+:OPW] == `BSK_OP_FENCE) &&
            !disp_fence_orders[disp_slot];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || rb_valid) begin
      next_valid_reg <= 1'b0;
    end else if (next_from_l0 || next_from_l1 || next_from_disp) begin
      next_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (next_from_l0 || next_from_l1) begin
      next_ptr_reg       <= next_rec_ptr;
      next_ssn_older_reg <= next_rec_ssn_older;
      next_ckpt_reg      <= next_rec_ckpt;
      next_fence_reg     <= next_rec_fence;
      next_pass_reg      <= next_rec_class == `BSK_VLD_PASS;
    end else if (next_from_disp) begin
      next_ptr_reg       <= cons_lq;
      next_ssn_older_reg <= disp_next_ssn_older;
      next_ckpt_reg      <= disp_next_ckpt;
      next_fence_reg     <= disp_next_fence;
      next_pass_reg      <= disp_next_pass;
    end
  end

  wire next_at_commit = running && next_valid_reg && (next_ptr_reg == lq_commit) &&
      (next_ssn_older_reg == ssn_verify);
  wire next_fence_wait = next_fence_reg && ssn_older(ssn_complete, next_ssn_older_reg);
  wire next_undone = !next_fence_reg && !next_pass_reg;

  // Keep the position of the operation handed to the atomics unit
  reg [LQP-1:0] at_wait_ptr_reg;
  reg [SSN-1:0] at_wait_ssn_older_reg;
  reg [CKW-1:0] at_wait_ckpt_reg;

  always @(posedge clk) begin
    if (decide_perform) begin
      at_wait_ptr_reg       <= at_ptr;
      at_wait_ssn_older_reg <= at_ssn_older;
      at_wait_ckpt_reg      <= at_ckpt;
    end
  end

  wire at_ordering = at_busy && !at_performed && ssn_older(ssn_complete, at_wait_ssn_older_reg);
  wire next_waits = next_at_commit && (next_fence_wait || next_undone);

  assign wait_valid = !rbq_valid && (rx_waiting || at_ordering || next_waits);
  assign wait_complete = rx_waiting || at_ordering || next_fence_wait;
  assign wait_load = !rx_waiting && !at_ordering && next_undone;
  assign wait_ssn_older = rx_waiting ? rx_wait_ssn_older :
      at_ordering ? at_wait_ssn_older_reg : next_ssn_older_reg;
  assign wait_ckpt = rx_waiting ? rx_wait_ckpt : at_ordering ? at_wait_ckpt_reg : next_ckpt_reg;
  assign wait_ptr = rx_waiting ? rx_wait_ptr : at_ordering ? at_wait_ptr_reg : next_ptr_reg;
  assign split_now = split_req && wait_valid && !rb_valid;

endmodule
