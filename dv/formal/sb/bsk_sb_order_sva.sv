// Store buffer order checker

`include "bsk_defines.vh"

module bsk_sb_order_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic [      `BSK_SSN_W-1:0] elig_ssn,
    input logic [      `BSK_SSN_W-1:0] ssn_complete,
    input logic                        m_sbf_rd_en,
    input logic [      `BSK_SSN_W-1:0] m_sbf_rd_ssn,
    input logic [       `BSK_OP_W-1:0] m_sbf_op,
    input logic [     `BSK_SIZE_W-1:0] m_sbf_size,
    input logic [       `BSK_PA_W-1:0] m_sbf_paddr,
    input logic [       `BSK_PA_W-1:0] m_sbf_paddr2,
    input logic                        m_sbf_split,
    input logic                        m_sbf_uncached,
    input logic [       `BSK_XLEN-1:0] m_sbf_data,
    input logic [                 1:0] m_dr_req_valid,
    input logic [   2*`BSK_LINE_W-1:0] m_dr_req_line,
    input logic [ 2*`BSK_DR_SLOT_W-1:0] m_dr_req_slot,
    input logic [                 1:0] m_dr_grant_valid,
    input logic [                 1:0] m_dr_grant_error,
    input logic [                 1:0] m_dr_wr_valid,
    input logic [ 2*`BSK_DR_SLOT_W-1:0] m_dr_wr_slot,
    input logic [2*`BSK_L1_BANK_W-1:0] m_dr_wr_bank,
    input logic [     2*`BSK_XLEN-1:0] m_dr_wr_data,
    input logic [                15:0] m_dr_wr_mask,
    input logic [                 1:0] m_dr_wr_ready,
    input logic                        cmp_valid,
    input logic [      `BSK_SSN_W-1:0] cmp_ssn
);

  localparam int SSN = `BSK_SSN_W;
  localparam int LINE = `BSK_LINE_W;
  localparam int PA = `BSK_PA_W;
  localparam int SQ_W = `BSK_SQ_IDX_W;
  localparam int SLOTS = `BSK_DR_SLOTS;
  localparam int SLW = `BSK_DR_SLOT_W;

  function automatic logic ssn_after(input logic [SSN-1:0] a, input logic [SSN-1:0] b);
    logic [SSN-1:0] distance;
    distance = a - b;
    return distance != '0 && distance < (SSN'(1) << (SSN - 1));
  endfunction

  // Watch the first byte of the first cacheable plain store read after reset
  logic watching_reg;
  logic [PA-1:0] watch_addr_reg;
  logic fill_reg;
  logic [SSN-1:0] fill_ssn_reg;
  wire [SQ_W-1:0] fill_slot = fill_ssn_reg[SQ_W-1:0];
  wire plain_store = m_sbf_op == `BSK_OP_STORE && !m_sbf_uncached;

  // Skip a read of a completed SSN, whose slot may hold a younger store by then
  wire fill_now = fill_reg && plain_store && ssn_after(fill_ssn_reg, ssn_complete);
  wire watching = watching_reg || fill_now;
  wire [PA-1:0] watch_addr = watching_reg ? watch_addr_reg : m_sbf_paddr;

  // Record the watched byte of each store read from the SQ, by slot
  logic [7:0] value_by_slot[`BSK_SQ_N];
  logic [`BSK_SQ_N-1:0] covers_by_slot;

  // Locate the watched byte in either part of the store
  // The part past the first 8-byte word goes to m_sbf_paddr2, which lies on
  // another page when the store crosses one.
  wire [3:0] store_bytes = 4'd1 << m_sbf_size;
  wire [3:0] first_bytes = m_sbf_split ? 4'd8 - {1'b0, m_sbf_paddr[2:0]} : store_bytes;
  wire [PA-1:0] first_offset = watch_addr - m_sbf_paddr;
  wire [PA-1:0] second_offset = watch_addr - m_sbf_paddr2;
  wire in_first = watch_addr >= m_sbf_paddr && first_offset < PA'(first_bytes);
  wire in_second = m_sbf_split && watch_addr >= m_sbf_paddr2 &&
      second_offset < PA'(store_bytes - first_bytes);
  wire covers_watch = fill_now && (in_first || in_second);
  wire [2:0] watch_byte = in_first ? first_offset[2:0] : 3'(first_bytes + 4'(second_offset[2:0]));
  logic dropped_reg;

  // Track the line of each lane slot and the last value of the watched byte
  logic written_reg;
  logic [7:0] written_value_reg;
  // The request drops in its grant cycle, so the granted line is the one
  // requested in the cycle before.
  logic [LINE-1:0] req_line_reg[2];
  logic [SLW-1:0] req_slot_reg[2];
  logic [LINE-1:0] slot_line_reg[2][SLOTS];
  logic [LINE-1:0] write_line[2];
  logic [1:0] lane_hit;
  logic [7:0] lane_value[2];
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      write_line[lane] = m_dr_grant_valid[lane] &&
          m_dr_wr_slot[lane*SLW+:SLW] == req_slot_reg[lane] ? req_line_reg[lane] :
          slot_line_reg[lane][m_dr_wr_slot[lane*SLW+:SLW]];
      lane_hit[lane] = m_dr_wr_valid[lane] && m_dr_wr_ready[lane] &&
          write_line[lane] == watch_addr[PA-1:6] &&
          m_dr_wr_bank[lane*3+:3] == watch_addr[5:3] && m_dr_wr_mask[lane*8+int'(watch_addr[2:0])];
      lane_value[lane] = m_dr_wr_data[lane*64+watch_addr[2:0]*8+:8];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching_reg <= 1'b0;
      fill_reg <= 1'b0;
      written_reg <= 1'b0;
      dropped_reg <= 1'b0;
      covers_by_slot <= '0;
    end else begin
      fill_reg <= m_sbf_rd_en;
      fill_ssn_reg <= m_sbf_rd_ssn;
      watching_reg <= watching;
      watch_addr_reg <= watch_addr;
      if (m_dr_grant_error != 2'b00) dropped_reg <= 1'b1;
      if (covers_watch) begin
        covers_by_slot[fill_slot] <= 1'b1;
        value_by_slot[fill_slot]  <= m_sbf_data[watch_byte*8+:8];
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (m_dr_req_valid[lane]) begin
          req_line_reg[lane] <= m_dr_req_line[lane*LINE+:LINE];
          req_slot_reg[lane] <= m_dr_req_slot[lane*SLW+:SLW];
        end
        if (m_dr_grant_valid[lane]) slot_line_reg[lane][req_slot_reg[lane]] <= req_line_reg[lane];
      end
      if (|lane_hit) begin
        written_reg <= 1'b1;
        written_value_reg <= lane_hit[1] ? lane_value[1] : lane_value[0];
      end
      if (cmp_valid) begin
        for (logic [SSN-1:0] ssn = ssn_complete + 1'b1; ssn != cmp_ssn + 1'b1; ssn++) begin
          covers_by_slot[ssn[SQ_W-1:0]] <= 1'b0;
        end
      end
    end
  end

  // Find the youngest store to the watched byte that completes now
  logic due;
  logic [7:0] due_value;
  logic [`BSK_SQ_N-1:0] completing;
  always_comb begin
    due = 1'b0;
    due_value = '0;
    completing = '0;
    if (cmp_valid) begin
      for (logic [SSN-1:0] ssn = ssn_complete + 1'b1; ssn != cmp_ssn + 1'b1; ssn++) begin
        completing[ssn[SQ_W-1:0]] = 1'b1;
        if (covers_by_slot[ssn[SQ_W-1:0]]) begin
          due = 1'b1;
          due_value = value_by_slot[ssn[SQ_W-1:0]];
        end
      end
    end
  end

  // Match the last written value against the younger stores read so far
  logic written_younger;
  always_comb begin
    written_younger = 1'b0;
    for (int slot = 0; slot < `BSK_SQ_N; slot++) begin
      if (covers_by_slot[slot] && !completing[slot] && value_by_slot[slot] == written_value_reg) begin
        written_younger = 1'b1;
      end
    end
  end

  // Read only eligible stores from the SQ
  a_fill_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) m_sbf_rd_en |-> !ssn_after(
      m_sbf_rd_ssn, elig_ssn
  ));

  // Move completion forward, over eligible stores only
  a_complete_order :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_valid |-> ssn_after(
      cmp_ssn, ssn_complete
  ) && !ssn_after(
      cmp_ssn, elig_ssn
  ));

  // Find a completed store's value in the L1
  // The check stops after the first dropped entry, because a bus error completes a store unwritten.
  // A younger own store may hold the byte already, because lanes write ahead of completion.
  a_complete_visible :
  assert property (@(posedge clk) disable iff (!rst_n)
      due && !dropped_reg && m_dr_grant_error == 2'b00 |->
      written_reg && (written_value_reg == due_value || written_younger))
  else
    $error(
        "byte %h: completion %h to %h expects %h or a younger value, last written %h (written %0d)",
        watch_addr,
        ssn_complete,
        cmp_ssn,
        due_value,
        written_value_reg,
        written_reg
    );

endmodule

bind bsk_sb bsk_sb_order_sva u_sb_order_sva (.*);
