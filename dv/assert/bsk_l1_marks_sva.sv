// Line mark checker

`include "bsk_defines.vh"

module bsk_l1_marks_sva (
    input logic clk,
    input logic rst_n,

    // LQ pointers and dispatch
    input logic [                 `BSK_LQ_PTR_W-1:0] lq_tail,
    input logic [                 `BSK_LQ_PTR_W-1:0] lq_commit,
    input logic [               `BSK_DISP_SLOTS-1:0] disp_lq_alloc,
    input logic [`BSK_DISP_SLOTS*`BSK_LQ_PTR_W-1:0] s_disp_lq_ptr,

    // Granted L1 reads of both load pipes
    input logic [                 1:0] read_grant,
    input logic [2*`BSK_LQ_IDX_W-1:0] read_lq_idx,
    input logic [  2*`BSK_LINE_W-1:0] read_line,

    // Line events
    input logic                   ev_valid,
    input logic                   ev_row,
    input logic [`BSK_LINE_W-1:0] ev_line,

    // Generation state of the marks
    input logic advance,
    input logic store_marked
);

  localparam int LQN = `BSK_LQ_N;
  localparam int LQI = `BSK_LQ_IDX_W;
  localparam int LQP = `BSK_LQ_PTR_W;
  localparam int LW = `BSK_LINE_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Keep up to two lines that each live LQ entry read from the L1
  // A split load reads two lines. A cancelled read is kept, because the
  // marks count it as well. A row write for the line ends the watch, because
  // the entry's stamp check then fails whatever comes later. A read in the
  // cycle of that row write is not kept either, because the load takes its
  // stamp from the event count before the event of its own cycle.
  logic [LQN-1:0] first_valid;
  logic [LQN-1:0] second_valid;
  logic [LW-1:0] first_line[LQN];
  logic [LW-1:0] second_line[LQN];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid  <= '0;
      second_valid <= '0;
    end else begin
      for (int slot = 0; slot < `BSK_DISP_SLOTS; slot++) begin
        if (disp_lq_alloc[slot]) begin
          first_valid[s_disp_lq_ptr[slot*LQP+:LQI]]  <= 1'b0;
          second_valid[s_disp_lq_ptr[slot*LQP+:LQI]] <= 1'b0;
        end
      end
      if (ev_row) begin
        for (int index = 0; index < LQN; index++) begin
          if (first_line[index] == ev_line) first_valid[index] <= 1'b0;
          if (second_line[index] == ev_line) second_valid[index] <= 1'b0;
        end
      end
      for (int pipe = 0; pipe < 2; pipe++) begin
        automatic logic [LQI-1:0] index = read_lq_idx[pipe*LQI+:LQI];
        automatic logic [LW-1:0] line = read_line[pipe*LW+:LW];
        if (read_grant[pipe] && !(ev_row && line == ev_line)) begin
          if (!first_valid[index]) begin
            first_valid[index] <= 1'b1;
            first_line[index]  <= line;
          end else if (first_line[index] != line) begin
            second_valid[index] <= 1'b1;
            second_line[index]  <= line;
          end
        end
      end
    end
  end

  // Find a live entry that read the line of an eviction without a row write
  // During silent replay lq_tail is behind lq_commit, and no entry is live.
  function automatic int live_reader(input logic [LW-1:0] line);
    logic [LQP-1:0] live_count;
    logic [LQI-1:0] offset;
    live_count = lq_tail - lq_commit;
    if (live_count > LQP'(LQN)) return -1;
    for (int index = 0; index < LQN; index++) begin
      offset = LQI'(index) - lq_commit[LQI-1:0];
      if ({1'b0, offset} < live_count &&
          ((first_valid[index] && first_line[index] == line) ||
           (second_valid[index] && second_line[index] == line))) begin
        return index;
      end
    end
    return -1;
  endfunction

  a_row_implies_event :
  assert property (ev_row |-> ev_valid);

  a_unmarked_no_reader :
  assert property (ev_valid && !ev_row |-> live_reader(ev_line) < 0)
  else
    $error(
        "line %h left without a row write while LQ entry %0d had read it (tail %0d, commit %0d)",
        ev_line,
        live_reader(ev_line),
        lq_tail,
        lq_commit
    );

  c_evict_unmarked :
  cover property (ev_valid && !ev_row);
  c_marks_advance :
  cover property (advance);
  c_marks_store :
  cover property (store_marked);

endmodule

bind bsk_lsu bsk_l1_marks_sva u_bsk_l1_marks_sva (
    .clk(clk),
    .rst_n(rst_n),
    .lq_tail(lq_tail),
    .lq_commit(lq_commit),
    .disp_lq_alloc(disp_lq_alloc),
    .s_disp_lq_ptr(s_disp_lq_ptr),
    .read_grant(lp_s3_grant),
    .read_lq_idx({
      g_load_pipe[1].u_load_pipe.s3_lq_idx_reg, g_load_pipe[0].u_load_pipe.s3_lq_idx_reg
    }),
    .read_line({
      g_load_pipe[1].u_load_pipe.s3_paddr_reg[`BSK_PA_W-1:`BSK_ADDR_LINE_LSB],
      g_load_pipe[0].u_load_pipe.s3_paddr_reg[`BSK_PA_W-1:`BSK_ADDR_LINE_LSB]
    }),
    .ev_valid(l1_ev_valid),
    .ev_row(l1_ev_row),
    .ev_line(l1_ev_line),
    .advance(u_l1d.u_ctrl.u_state.u_marks.advance),
    .store_marked(|u_l1d.u_ctrl.u_state.u_marks.store_wr_valid && u_l1d.u_ctrl.u_state.u_marks.forward_live)
);
