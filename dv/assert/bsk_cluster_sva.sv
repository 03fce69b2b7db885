// Cluster and walker port checker

`include "bsk_defines.vh"

module bsk_cluster_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     m_creq_valid,
    input logic                     m_creq_ready,
    input logic [  `BSK_CREQ_W-1:0] m_creq_op,
    input logic [ `BSK_CL_ID_W-1:0] m_creq_id,
    input logic [    `BSK_PA_W-1:0] m_creq_addr,
    input logic [              1:0] m_creq_size,
    input logic [             63:0] m_creq_data,
    input logic [              7:0] m_creq_mask,
    input logic                     s_cresp_valid,
    input logic [  `BSK_CRSP_W-1:0] s_cresp_op,
    input logic [ `BSK_CL_ID_W-1:0] s_cresp_id,
    input logic                     s_cresp_beat,
    input logic [ `BSK_GRANT_W-1:0] s_cresp_state,
    input logic                     s_csnp_valid,
    input logic                     s_csnp_ready,
    input logic [  `BSK_CSNP_W-1:0] s_csnp_op,
    input logic [`BSK_SNP_ID_W-1:0] s_csnp_id,
    input logic [    `BSK_PA_W-1:0] s_csnp_addr,
    input logic                     m_cwb_valid,
    input logic                     m_cwb_ready,
    input logic [   `BSK_CWB_W-1:0] m_cwb_op,
    input logic [ `BSK_WB_ID_W-1:0] m_cwb_id,
    input logic [    `BSK_PA_W-1:0] m_cwb_addr,
    input logic                     m_cwb_beat,
    input logic [  `BSK_BEAT_W-1:0] m_cwb_data,
    input logic                     m_walk_valid,
    input logic                     m_walk_ready,
    input logic [   `BSK_VPN_W-1:0] m_walk_vpn,
    input logic [  `BSK_ASID_W-1:0] m_walk_asid,
    input logic                     s_walkr_valid
);

  localparam int Ids = 1 << `BSK_CL_ID_W;
  localparam int WbIds = 1 << `BSK_WB_ID_W;

  // Transfers
  wire creq_fire = m_creq_valid && m_creq_ready;
  wire cwb_fire = m_cwb_valid && m_cwb_ready;
  wire csnp_fire = s_csnp_valid && s_csnp_ready;
  wire walk_fire = m_walk_valid && m_walk_ready;
  wire [`BSK_LINE_W-1:0] creq_line = m_creq_addr[`BSK_PA_W-1:6];
  wire creq_line_op = m_creq_op == `BSK_CREQ_READ_SHARED ||
      m_creq_op == `BSK_CREQ_READ_UNIQUE || m_creq_op == `BSK_CREQ_CLEAN_UNIQUE;
  wire creq_uncached_op = m_creq_op == `BSK_CREQ_READ_NOSNOOP ||
      m_creq_op == `BSK_CREQ_WRITE_NOSNOOP;
  wire [7:0] size_bytes = 8'd1 << m_creq_size;
  wire [7:0] expected_mask = (8'((16'd1 << size_bytes) - 16'd1)) << m_creq_addr[2:0];
  wire cwb_data_op = m_cwb_op == `BSK_CWB_WRITEBACK || m_cwb_op == `BSK_CWB_SNP_DATA;
  wire resp_data = s_cresp_valid && s_cresp_op == `BSK_CRSP_DATA;
  wire resp_final = s_cresp_valid && s_cresp_op != `BSK_CRSP_WB_ACK &&
      (s_cresp_op != `BSK_CRSP_DATA || s_cresp_beat);
  wire resp_wb_ack = s_cresp_valid && s_cresp_op == `BSK_CRSP_WB_ACK;
  wire snoop_answer_done = cwb_fire &&
      ((m_cwb_op == `BSK_CWB_SNP_ACK) || (m_cwb_op == `BSK_CWB_SNP_DATA && m_cwb_beat));

  // Tracking state
  logic [Ids-1:0] req_busy_reg;
  logic [Ids-1:0] req_line_op_reg;
  logic [`BSK_LINE_W-1:0] req_line_reg[Ids];
  logic [WbIds-1:0] wb_busy_reg;
  logic [`BSK_LINE_W-1:0] wb_line_reg[WbIds];
  logic wb_second_reg;
  logic [`BSK_CWB_W-1:0] wb_op_reg;
  logic [`BSK_WB_ID_W-1:0] wb_id_reg;
  logic [`BSK_PA_W-1:0] wb_addr_reg;
  logic [5:0] snoop_count_reg;
  logic [`BSK_SNP_ID_W-1:0] snoop_id_reg[16];
  logic [3:0] snoop_head_reg;
  logic [3:0] snoop_tail_reg;
  logic walk_busy_reg;

  // Start the checker out of reset so that the first reset edge of the
  // simulation is exempt like every other first reset edge.
  /* verilator lint_off PROCASSINIT */
  logic in_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    in_reset_reg <= !rst_n;
    if (!rst_n) begin
      req_busy_reg <= '0;
      wb_busy_reg <= '0;
      wb_second_reg <= 1'b0;
      snoop_count_reg <= '0;
      snoop_head_reg <= '0;
      snoop_tail_reg <= '0;
      walk_busy_reg <= 1'b0;
    end else begin
      // Track requests
      if (resp_final) req_busy_reg[s_cresp_id] <= 1'b0;
      if (creq_fire) begin
        req_busy_reg[m_creq_id] <= 1'b1;
        req_line_op_reg[m_creq_id] <= creq_line_op;
        req_line_reg[m_creq_id] <= creq_line;
      end

      // Track writebacks
      if (resp_wb_ack) wb_busy_reg[s_cresp_id] <= 1'b0;
      if (cwb_fire && m_cwb_op == `BSK_CWB_WRITEBACK && !m_cwb_beat) begin
        wb_busy_reg[m_cwb_id] <= 1'b1;
        wb_line_reg[m_cwb_id] <= m_cwb_addr[`BSK_PA_W-1:6];
      end

      // Track two-beat messages
      if (cwb_fire) begin
        wb_second_reg <= cwb_data_op && !m_cwb_beat;
        wb_op_reg <= m_cwb_op;
        wb_id_reg <= m_cwb_id;
        wb_addr_reg <= m_cwb_addr;
      end

      // Queue unanswered snoop ids
      snoop_count_reg <= snoop_count_reg + 6'(csnp_fire) - 6'(snoop_answer_done);
      if (csnp_fire) begin
        snoop_id_reg[snoop_tail_reg] <= s_csnp_id;
        snoop_tail_reg <= snoop_tail_reg + 4'd1;
      end
      if (snoop_answer_done) snoop_head_reg <= snoop_head_reg + 4'd1;

      // Track the walk
      if (walk_fire) walk_busy_reg <= 1'b1;
      else if (s_walkr_valid) walk_busy_reg <= 1'b0;
    end
  end

  // Match the request line against lines in flight
  logic [  Ids-1:0] same_line_request;
  logic [WbIds-1:0] same_line_writeback;
  for (genvar i = 0; i < Ids; i++) begin : g_request_match
    assign same_line_request[i] = req_busy_reg[i] && req_line_op_reg[i] &&
        req_line_reg[i] == creq_line && !(resp_final && s_cresp_id == i);
  end
  for (genvar i = 0; i < WbIds; i++) begin : g_writeback_match
    assign same_line_writeback[i] = wb_busy_reg[i] && wb_line_reg[i] == creq_line &&
        !(resp_wb_ack && s_cresp_id == i);
  end

  // Reset
  // The first edge of each reset is skipped because registered outputs only
  // take their reset value at that edge.
  a_unit_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && in_reset_reg |->
      !m_creq_valid && !m_cwb_valid && !m_walk_valid && !s_csnp_ready)
  else $error("unit valid or ready high in reset");

  a_l2_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !s_cresp_valid && !s_csnp_valid && !m_creq_ready && !m_cwb_ready &&
      !m_walk_ready && !s_walkr_valid)
  else $error("L2 or walker valid or ready high in reset");

  // Stable payload until the transfer
  a_creq_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_creq_valid && !m_creq_ready |=>
      m_creq_valid && $stable(
      m_creq_op
  ) && $stable(
      m_creq_id
  ) && $stable(
      m_creq_addr
  ) && $stable(
      m_creq_size
  ) && $stable(
      m_creq_data
  ) && $stable(
      m_creq_mask
  ))
  else $error("request dropped or changed before it was accepted");

  a_cwb_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_cwb_valid && !m_cwb_ready |=>
      m_cwb_valid && $stable(
      m_cwb_op
  ) && $stable(
      m_cwb_id
  ) && $stable(
      m_cwb_addr
  ) && $stable(
      m_cwb_beat
  ) && $stable(
      m_cwb_data
  ))
  else $error("writeback beat dropped or changed before it was accepted");

  a_csnp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_csnp_valid && !s_csnp_ready |=>
      s_csnp_valid && $stable(
      s_csnp_op
  ) && $stable(
      s_csnp_id
  ) && $stable(
      s_csnp_addr
  ))
  else $error("snoop dropped or changed before it was accepted");

  a_walk_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_walk_valid && !m_walk_ready |=>
      m_walk_valid && $stable(
      m_walk_vpn
  ) && $stable(
      m_walk_asid
  ))
  else $error("walk request dropped or changed before it was accepted");

  // Request encoding
  a_creq_op :
  assert property (@(posedge clk) disable iff (!rst_n) m_creq_valid |->
      creq_line_op || creq_uncached_op)
  else $error("request opcode %0d is not defined", m_creq_op);

  a_creq_line_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_creq_valid && creq_line_op |->
      m_creq_addr[5:0] == 6'd0)
  else $error("line request address %012h is not line aligned", m_creq_addr);

  a_creq_uncached_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_creq_valid && creq_uncached_op |->
      (m_creq_addr[2:0] & 3'(size_bytes - 8'd1)) == 3'd0)
  else $error("uncached request %012h is not aligned to its size", m_creq_addr);

  a_creq_write_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_creq_valid && m_creq_op == `BSK_CREQ_WRITE_NOSNOOP |-> m_creq_mask == expected_mask)
  else $error("WriteNoSnoop mask %02h does not match size and address", m_creq_mask);

  // Request ids and lines
  a_creq_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) creq_fire |->
      !req_busy_reg[m_creq_id] || (resp_final && s_cresp_id == m_creq_id))
  else $error("request id %0d is still outstanding", m_creq_id);

  a_creq_one_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) creq_fire && creq_line_op |->
      same_line_request == '0)
  else $error("second request for line %012h in flight", {creq_line, 6'd0});

  a_creq_after_writeback_ack :
  assert property (@(posedge clk) disable iff (!rst_n) creq_fire && creq_line_op |->
      same_line_writeback == '0)
  else $error("request for line %012h before its WritebackAck", {creq_line, 6'd0});

  // Responses
  a_cresp_op :
  assert property (@(posedge clk) disable iff (!rst_n) s_cresp_valid |->
      s_cresp_op <= `BSK_CRSP_ERROR)
  else $error("response opcode %0d is not defined", s_cresp_op);

  a_cresp_grant :
  assert property (@(posedge clk) disable iff (!rst_n) resp_data |-> s_cresp_state != 2'd0)
  else $error("Data beat without a granted state");

  a_cresp_beats_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) resp_data && !s_cresp_beat |=>
      resp_data && s_cresp_beat && $stable(
      s_cresp_id
  ) && $stable(
      s_cresp_state
  ))
  else $error("second Data beat does not follow the first");

  a_cresp_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) resp_data && s_cresp_beat |-> $past(
      resp_data && !s_cresp_beat
  ))
  else $error("second Data beat without a first");

  a_cresp_id_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) resp_final |-> req_busy_reg[s_cresp_id])
  else $error("response for id %0d with no request outstanding", s_cresp_id);

  a_cresp_wb_ack_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) resp_wb_ack |-> wb_busy_reg[s_cresp_id])
  else $error("WritebackAck for id %0d with no Writeback outstanding", s_cresp_id);

  // Writeback channel
  a_cwb_op :
  assert property (@(posedge clk) disable iff (!rst_n) m_cwb_valid |-> m_cwb_op <= `BSK_CWB_SNP_ACK)
  else $error("writeback-channel opcode %0d is not defined", m_cwb_op);

  a_cwb_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n) cwb_fire && wb_second_reg |->
      m_cwb_beat && m_cwb_op == wb_op_reg && m_cwb_id == wb_id_reg && m_cwb_addr == wb_addr_reg)
  else $error("second beat does not follow its first beat");

  a_cwb_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) cwb_fire && !wb_second_reg |-> !m_cwb_beat)
  else $error("writeback-channel message starts with beat 1");

  a_cwb_writeback_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      cwb_fire && m_cwb_op == `BSK_CWB_WRITEBACK && !m_cwb_beat |->
      !wb_busy_reg[m_cwb_id] || (resp_wb_ack && s_cresp_id == m_cwb_id))
  else $error("Writeback id %0d is still outstanding", m_cwb_id);

  a_snoop_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_answer_done |->
      snoop_count_reg != 0 || csnp_fire)
  else $error("snoop answer with no snoop outstanding");

  a_snoop_answer_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_answer_done && snoop_count_reg != 0 |->
      m_cwb_id == `BSK_WB_ID_W'(snoop_id_reg[snoop_head_reg]))
  else $error("snoop answer id %0d, oldest snoop is %0d", m_cwb_id, snoop_id_reg[snoop_head_reg]);

  // Walker
  a_walk_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) m_walk_valid |->
      !walk_busy_reg || s_walkr_valid)
  else $error("walk request while a walk is in progress");

  a_walk_reply_expected :
  assert property (@(posedge clk) disable iff (!rst_n) s_walkr_valid |-> walk_busy_reg)
  else $error("walk reply with no walk in progress");

endmodule

// Model self-tests leave out the bind, so they build without the unit
`ifndef BSK_CLUSTER_SVA_NO_BIND
bind bsk_lsu bsk_cluster_sva u_bsk_cluster_sva (
    .clk(clk),
    .rst_n(rst_n),
    .m_creq_valid(m_creq_valid),
    .m_creq_ready(m_creq_ready),
    .m_creq_op(m_creq_op),
    .m_creq_id(m_creq_id),
    .m_creq_addr(m_creq_addr),
    .m_creq_size(m_creq_size),
    .m_creq_data(m_creq_data),
    .m_creq_mask(m_creq_mask),
    .s_cresp_valid(s_cresp_valid),
    .s_cresp_op(s_cresp_op),
    .s_cresp_id(s_cresp_id),
    .s_cresp_beat(s_cresp_beat),
    .s_cresp_state(s_cresp_state),
    .s_csnp_valid(s_csnp_valid),
    .s_csnp_ready(s_csnp_ready),
    .s_csnp_op(s_csnp_op),
    .s_csnp_id(s_csnp_id),
    .s_csnp_addr(s_csnp_addr),
    .m_cwb_valid(m_cwb_valid),
    .m_cwb_ready(m_cwb_ready),
    .m_cwb_op(m_cwb_op),
    .m_cwb_id(m_cwb_id),
    .m_cwb_addr(m_cwb_addr),
    .m_cwb_beat(m_cwb_beat),
    .m_cwb_data(m_cwb_data),
    .m_walk_valid(m_walk_valid),
    .m_walk_ready(m_walk_ready),
    .m_walk_vpn(m_walk_vpn),
    .m_walk_asid(m_walk_asid),
    .s_walkr_valid(s_walkr_valid)
);
`endif
