// L1 atomic engine

`include "bsk_defines.vh"

module bsk_l1_atomic (
    input wire clk,
    input wire rst_n,

    // Atomic port
    input  wire                       s_at_valid,
    output wire                       s_at_ready,
    input  wire [ `BSK_AT_KIND_W-1:0] s_at_kind,
    input  wire [`BSK_AMO_FUNC_W-1:0] s_at_func,
    input  wire [      `BSK_PA_W-1:0] s_at_addr,
    input  wire [    `BSK_SIZE_W-1:0] s_at_size,
    input  wire [      `BSK_XLEN-1:0] s_at_data,
    output reg                        m_at_done_valid,
    output reg  [      `BSK_XLEN-1:0] m_at_done_data,
    output reg                        m_at_done_error,

    // Reservation
    input  wire                   s_resv_set,
    input  wire [`BSK_LINE_W-1:0] s_resv_line,
    input  wire                   s_resv_clear,
    output wire                   resv_hold,
    output wire [`BSK_LINE_W-1:0] resv_line,

    // Line events and snoop lookups
    input wire                   ev_valid,
    input wire [`BSK_LINE_W-1:0] ev_line,
    input wire                   snoop_ack,
    input wire [`BSK_LINE_W-1:0] snoop_line,

    // Drain lane borrowed for ownership and the write
    input  wire                      lane_idle,
    output wire                      lane_active,
    output wire                      lane_req_valid,
    output wire [   `BSK_LINE_W-1:0] lane_req_line,
    input  wire                      lane_lookup_valid,
    input  wire                      lane_lookup_present,
    input  wire                      lane_grant_valid,
    input  wire [ `BSK_L1_WAY_W-1:0] lane_grant_way,
    input  wire                      lane_grant_error,
    output wire                      lane_wr_valid,
    output wire [`BSK_L1_BANK_W-1:0] lane_wr_bank,
    output wire [     `BSK_XLEN-1:0] lane_wr_data,
    output wire [`BSK_L1_MASK_W-1:0] lane_wr_mask,
    input  wire                      lane_wr_ready,
    output wire                      lane_release,
    output wire                      lane_locked,

    // Bank read of the locked word
    output wire                          rd_req,
    output wire [    `BSK_L1_BANK_W-1:0] rd_bank,
    output wire [`BSK_L1_WORD_IDX_W-1:0] rd_addr,
    input  wire                          rd_grant,
    input  wire [         `BSK_XLEN-1:0] rd_data,

    // Uncached read
    output wire                   ucl_valid,
    input  wire                   ucl_ready,
    output wire [  `BSK_PA_W-1:0] ucl_addr,
    output wire [`BSK_SIZE_W-1:0] ucl_size,
    input  wire                   ucl_done_valid,
    input  wire [  `BSK_XLEN-1:0] ucl_done_data,
    input  wire                   ucl_done_error
);

  localparam XW = `BSK_XLEN;
  localparam LW = `BSK_LINE_W;
  localparam SW = `BSK_L1_SET_W;
  localparam WW = `BSK_L1_WAY_W;
  localparam BITS_B = `BSK_BITS_B;
  localparam BITS_H = `BSK_BITS_H;
  localparam BITS_W4 = `BSK_BITS_W4;

  // Engine states
  localparam AT_IDLE = 4'd0;
  localparam AT_CLAIM = 4'd1;
  localparam AT_OWN = 4'd2;
  localparam AT_READ = 4'd3;
  localparam AT_DATA = 4'd4;
  localparam AT_ALU = 4'd5;
  localparam AT_WRITE = 4'd6;
  localparam AT_RELEASE = 4'd7;
  localparam AT_UC_REQ = 4'd8;
  localparam AT_UC_WAIT = 4'd9;

  reg [3:0] state_reg;
  reg [`BSK_AT_KIND_W-1:0] kind_reg;
  reg [`BSK_AMO_FUNC_W-1:0] func_reg;
  reg [`BSK_PA_W-1:0] addr_reg;
  reg [`BSK_SIZE_W-1:0] size_reg;
  reg [XW-1:0] operand_reg;
  reg [WW-1:0] way_reg;
  reg [XW-1:0] old_reg;
  reg [XW-1:0] new_reg;
  reg lost_reg;
  reg sc_fail_reg;

  wire [LW-1:0] line = addr_reg[`BSK_PA_W-1:`BSK_AT_LINE_LSB];
  wire is_sc = kind_reg == `BSK_AT_SC;
  wire word = size_reg != `BSK_SIZE_D;
  wire upper = addr_reg[`BSK_AT_HALF_BIT];

  // Hold the reservation
  wire resv_valid;
  wire sc_clear = m_at_done_valid && is_sc;
  bsk_l1_atomic_resv u_resv (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_resv_set  (s_resv_set),
      .s_resv_line (s_resv_line),
      .s_resv_clear(s_resv_clear),
      .sc_clear    (sc_clear),
      .ev_valid    (ev_valid),
      .ev_line     (ev_line),
      .snoop_ack   (snoop_ack),
      .snoop_line  (snoop_line),
      .resv_valid  (resv_valid),
      .resv_line   (resv_line),
      .resv_hold   (resv_hold)
  );

  // Check the reservation of an SC
  wire accept = s_at_valid && s_at_ready;
  wire accept_resv_ok = resv_valid && (resv_line == s_at_addr[`BSK_PA_W-1:`BSK_AT_LINE_LSB]);
  wire grant_resv_ok = resv_valid && (resv_line == line) && !lost_reg;

  // Compute the new value
  wire [XW-1:0] old_part = (word && upper) ?
      {{(XW - BITS_W4) {1'b0}}, old_reg[XW-1:BITS_W4]} : old_reg;
  wire [XW-1:0] alu_result;
  bsk_l1_atomic_alu u_alu (
      .func     (is_sc ? `BSK_AMO_SWAP : func_reg),
      .word     (word),
      .old_value(old_part),
      .operand  (operand_reg),
      .result   (alu_result)
  );
  wire [XW-1:0] merged = !word ? alu_result :
      upper ? {alu_result[BITS_W4-1:0], old_reg[BITS_W4-1:0]} :
      {old_reg[XW-1:BITS_W4], alu_result[BITS_W4-1:0]};

  // Place uncached bytes in the low bytes
  reg [XW-1:0] uc_value;
  always @* begin
    uc_value = ucl_done_data >> {addr_reg[`BSK_AT_GRAN_LSB-1:0], 3'd0};
    case (size_reg)
      `BSK_SIZE_B: uc_value = {{(XW - BITS_B) {1'b0}}, uc_value[BITS_B-1:0]};
      `BSK_SIZE_H: uc_value = {{(XW - BITS_H) {1'b0}}, uc_value[BITS_H-1:0]};
      `BSK_SIZE_W4: uc_value = {{(XW - BITS_W4) {1'b0}}, uc_value[BITS_W4-1:0]};
      default: ;
    endcase
  end

  // Step the engine
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= AT_IDLE;
      m_at_done_valid <= 1'b0;
      m_at_done_error <= 1'b0;
      lost_reg <= 1'b0;
      sc_fail_reg <= 1'b0;
    end else begin
      m_at_done_valid <= 1'b0;
      m_at_done_error <= 1'b0;
      case (state_reg)
        AT_IDLE: begin
          lost_reg <= 1'b0;
          sc_fail_reg <= 1'b0;
          if (accept) begin
            if (s_at_kind == `BSK_AT_UCLD) begin
              state_reg <= AT_UC_REQ;
            end else if ((s_at_kind == `BSK_AT_SC) && !accept_resv_ok) begin
              m_at_done_valid <= 1'b1;
            end else begin
              state_reg <= AT_CLAIM;
            end
          end
        end
        AT_CLAIM: begin
          if (lane_idle) begin
            state_reg <= AT_OWN;
          end
        end

        // A lookup that finds the line absent means another agent may have
        // written it unseen, so a later grant must not let an SC succeed.
        AT_OWN: begin
          if (lane_lookup_valid && !lane_lookup_present) begin
            lost_reg <= 1'b1;
          end
          if (lane_grant_valid) begin
            if (lane_grant_error) begin
              state_reg <= AT_IDLE;
              m_at_done_valid <= 1'b1;
              m_at_done_error <= 1'b1;
            end else if (is_sc && !grant_resv_ok) begin
              state_reg   <= AT_RELEASE;
              sc_fail_reg <= 1'b1;
            end else begin
              state_reg <= AT_READ;
            end
          end
        end
        AT_READ: begin
          if (rd_grant) begin
            state_reg <= AT_DATA;
          end
        end
        AT_DATA: begin
          state_reg <= AT_ALU;
        end
        AT_ALU: begin
          state_reg <= AT_WRITE;
        end
        AT_WRITE: begin
          if (lane_wr_ready) begin
            state_reg <= AT_RELEASE;
          end
        end
        AT_RELEASE: begin
          state_reg <= AT_IDLE;
          m_at_done_valid <= 1'b1;
        end
        AT_UC_REQ: begin
          if (ucl_ready) begin
            state_reg <= AT_UC_WAIT;
          end
        end
        AT_UC_WAIT: begin
          if (ucl_done_valid) begin
            state_reg <= AT_IDLE;
            m_at_done_valid <= 1'b1;
            m_at_done_error <= ucl_done_error;
          end
        end
        default: state_reg <= AT_IDLE;
      endcase
    end
  end

  // Capture the request and the data path
  always @(posedge clk) begin
    if (accept) begin
      kind_reg <= s_at_kind;
      func_reg <= s_at_func;
      addr_reg <= s_at_addr;
      size_reg <= s_at_size;
      operand_reg <= s_at_data;
    end
    if ((state_reg == AT_OWN) && lane_grant_valid) begin
      way_reg <= lane_grant_way;
    end
    if (state_reg == AT_DATA) begin
      old_reg <= rd_data;
    end
    if (state_reg == AT_ALU) begin
      new_reg <= merged;
    end

    // Pick the result
    if ((state_reg == AT_IDLE) && accept) begin
      m_at_done_data <= {{(XW - 1) {1'b0}}, 1'b1};
    end
    if (state_reg == AT_OWN) begin
      m_at_done_data <= {XW{1'b0}};
    end
    if (state_reg == AT_RELEASE) begin
      if (is_sc) begin
        m_at_done_data <= {{(XW - 1) {1'b0}}, sc_fail_reg};
      end else begin
        m_at_done_data <= word ? {{(XW - BITS_W4) {1'b0}}, old_part[BITS_W4-1:0]} : old_reg;
      end
    end
    if ((state_reg == AT_UC_WAIT) && ucl_done_valid) begin
      m_at_done_data <= ucl_done_error ? {XW{1'b0}} : uc_value;
    end
  end

  assign s_at_ready = rst_n && (state_reg == AT_IDLE);
  assign lane_active = (state_reg == AT_OWN) || (state_reg == AT_READ) ||
      (state_reg == AT_DATA) || (state_reg == AT_ALU) || (state_reg == AT_WRITE) ||
      (state_reg == AT_RELEASE);
  assign lane_locked = lane_active && (state_reg != AT_OWN);
  assign lane_req_valid = state_reg == AT_OWN;
  assign lane_req_line = line;
  assign lane_wr_valid = state_reg == AT_WRITE;
  assign lane_wr_bank = addr_reg[`BSK_AT_BANK_LSB+:`BSK_L1_BANK_W];
  assign lane_wr_data = new_reg;
  assign lane_wr_mask = {`BSK_L1_MASK_W{1'b1}};
  assign lane_release = state_reg == AT_RELEASE;
  assign rd_req = state_reg == AT_READ;
  assign rd_bank = addr_reg[`BSK_AT_BANK_LSB+:`BSK_L1_BANK_W];
  assign rd_addr = {addr_reg[`BSK_AT_LINE_LSB+:SW], way_reg};
  assign ucl_valid = state_reg == AT_UC_REQ;
  assign ucl_addr = addr_reg;
  assign ucl_size = size_reg;

endmodule
