// Line mark checker

`include "bsk_defines.vh"

module bsk_l1_marks_sva #(
    parameter int VALUE_DELAY = 2
) (
    input logic clk,
    input logic rst_n,

    // LQ pointers and dispatch
    input logic [                 `BSK_LQ_PTR_W-1:0] lq_tail,
    input logic [                 `BSK_LQ_PTR_W-1:0] lq_commit,
    input logic [               `BSK_DISP_SLOTS-1:0] disp_lq_alloc,
    input logic [`BSK_DISP_SLOTS*`BSK_LQ_PTR_W-1:0] s_disp_lq_ptr,

    // Granted L1 reads of both load pipes
    input logic [                 1:0] read_grant,
    input logic [                 1:0] read_late,
    input logic [2*`BSK_LQ_IDX_W-1:0] read_lq_idx,
    input logic [  2*`BSK_LINE_W-1:0] read_line,

    // Loads that took a value from their reads, per load pipe
    input logic [                 1:0] value_valid,
    input logic [2*`BSK_LQ_IDX_W-1:0] value_lq_idx,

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
  localparam int DEPTH = VALUE_DELAY + 1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Find a dispatch of an LQ index in this cycle
  function automatic logic dispatched(input logic [LQI-1:0] index);
    for (int slot = 0; slot < `BSK_DISP_SLOTS; slot++) begin
      if (disp_lq_alloc[slot] && s_disp_lq_ptr[slot*LQP+:LQI] == index) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Hold each granted read until its load's result
  // Stage k of a pipe holds a read granted k+1 cycles ago. The result comes
  // VALUE_DELAY cycles after the grant, and one cycle later for the first part
  // of a split, which waits in S4 for its second part. A row write for the
  // line in any cycle from the grant up to the result drops the read, because
  // the load takes its stamp from the event count before the event of its
  // grant cycle and its stamp check then fails whatever comes later.
  logic [DEPTH-1:0] pending_valid[2];
  logic [DEPTH-1:0] pending_late[2];
  logic [LQI-1:0] pending_lq_idx[2][DEPTH];
  logic [LW-1:0] pending_line[2][DEPTH];

  // Keep up to two lines that each live LQ entry took a value from
  // A split load reads two lines. A read enters the table only when its pipe
  // reports a value for the load in the read's result cycle, so a read that
  // the L1 cancels or that ends in REPLAY, FAULT or DEFER or in a squash is
  // left out. A row write for the line ends the watch, because the entry's
  // stamp check then fails whatever comes later.
  logic [LQN-1:0] first_valid;
  logic [LQN-1:0] second_valid;
  logic [LW-1:0] first_line[LQN];
  logic [LW-1:0] second_line[LQN];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid   <= '0;
      second_valid  <= '0;
      pending_valid <= '{default: '0};
    end else begin
      // Clear entries on dispatch and lines on a row write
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
        automatic logic [LQI-1:0] read_index = read_lq_idx[pipe*LQI+:LQI];
        automatic logic [LW-1:0] read_at = read_line[pipe*LW+:LW];
        automatic logic [LQI-1:0] value_index = value_lq_idx[pipe*LQI+:LQI];
        automatic logic first_taken = first_valid[value_index];
        automatic logic [LW-1:0] first_at = first_line[value_index];

        // Move the pending reads on, and record those whose load took a value
        // Both parts of a split come due in the same cycle, so the first slot
        // taken by one part is tracked for the other.
        for (int stage = 0; stage < DEPTH; stage++) begin
          automatic logic [LQI-1:0] index = pending_lq_idx[pipe][stage];
          automatic logic [LW-1:0] line = pending_line[pipe][stage];
          automatic logic live = pending_valid[pipe][stage] && !(ev_row && line == ev_line) &&
              !dispatched(index);
          automatic logic due = stage == VALUE_DELAY - 1 + int'(pending_late[pipe][stage]);
          if (stage + 1 < DEPTH) begin
            pending_valid[pipe][stage+1]  <= live && !due;
            pending_late[pipe][stage+1]   <= pending_late[pipe][stage];
            pending_lq_idx[pipe][stage+1] <= index;
            pending_line[pipe][stage+1]   <= line;
          end
          if (live && due && value_valid[pipe] && value_index == index) begin
            if (!first_taken) begin
              first_valid[index] <= 1'b1;
              first_line[index]  <= line;
              first_taken = 1'b1;
              first_at = line;
            end else if (first_at != line) begin
              second_valid[index] <= 1'b1;
              second_line[index]  <= line;
            end
          end
        end

        // Take the read granted in this cycle
        pending_valid[pipe][0]  <= read_grant[pipe] && !(ev_row && read_at == ev_line);
        pending_late[pipe][0]   <= read_late[pipe];
        pending_lq_idx[pipe][0] <= read_index;
        pending_line[pipe][0]   <= read_at;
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

// A load takes a value with a DATA write of its LQ entry or a MATCH or MISMATCH
// answer of its re-execution. Both carry the LQ index of one result register.
bind bsk_lsu bsk_l1_marks_sva u_bsk_l1_marks_sva (
    .clk(clk),
    .rst_n(rst_n),
    .lq_tail(lq_tail),
    .lq_commit(lq_commit),
    .disp_lq_alloc(disp_lq_alloc),
    .s_disp_lq_ptr(s_disp_lq_ptr),
    .read_grant(lp_s3_grant),
    .read_late({
      g_load_pipe[1].u_load_pipe.s3_split_reg && !g_load_pipe[1].u_load_pipe.s3_part2_reg,
      g_load_pipe[0].u_load_pipe.s3_split_reg && !g_load_pipe[0].u_load_pipe.s3_part2_reg
    }),
    .read_lq_idx({
      g_load_pipe[1].u_load_pipe.s3_lq_idx_reg, g_load_pipe[0].u_load_pipe.s3_lq_idx_reg
    }),
    .read_line({
      g_load_pipe[1].u_load_pipe.s3_paddr_reg[`BSK_PA_W-1:`BSK_ADDR_LINE_LSB],
      g_load_pipe[0].u_load_pipe.s3_paddr_reg[`BSK_PA_W-1:`BSK_ADDR_LINE_LSB]
    }),
    .value_valid({
      (exe_valid[1] && exe_status[`BSK_RES_W+:`BSK_RES_W] == `BSK_RES_DATA) ||
          (rxr_valid[1] && rxr_status[`BSK_RX_W+:`BSK_RX_W] != `BSK_RX_RETRY),
      (exe_valid[0] && exe_status[0+:`BSK_RES_W] == `BSK_RES_DATA) ||
          (rxr_valid[0] && rxr_status[0+:`BSK_RX_W] != `BSK_RX_RETRY)
    }),
    .value_lq_idx(exe_lq_idx),
    .ev_valid(l1_ev_valid),
    .ev_row(l1_ev_row),
    .ev_line(l1_ev_line),
    .advance(u_l1d.u_ctrl.u_state.u_marks.advance),
    .store_marked(|u_l1d.u_ctrl.u_state.u_marks.store_wr_valid && u_l1d.u_ctrl.u_state.u_marks.forward_live)
);
