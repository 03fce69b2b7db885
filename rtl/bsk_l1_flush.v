// L1 way-disable flush walker

`include "bsk_defines.vh"

module bsk_l1_flush (
    input wire clk,
    input wire rst_n,

    input wire [`BSK_L1_WAYS-1:0] mode_way_en,

    // Eviction requests to the L1 control pipe
    output wire                     m_fl_valid,
    input  wire                     m_fl_ready,
    output wire [`BSK_L1_SET_W-1:0] m_fl_set,
    output wire [`BSK_L1_WAY_W-1:0] m_fl_way,
    input  wire                     s_fl_done_valid,

    output wire busy
);

  localparam integer WAYS = `BSK_L1_WAYS;
  localparam integer WAY_W = `BSK_L1_WAY_W;
  localparam integer SET_W = `BSK_L1_SET_W;
  localparam integer OUT_W = WAY_W + SET_W + 1;
  localparam [SET_W-1:0] LAST_SET = {SET_W{1'b1}};

  reg [WAYS-1:0] way_en_reg;
  reg [WAYS-1:0] pending_reg;
  reg walking_reg;
  reg [WAY_W-1:0] way_reg;
  reg [SET_W-1:0] set_reg;
  reg [OUT_W-1:0] outstanding_reg;

  // Find ways that the last change disabled
  wire [WAYS-1:0] disabled_now = way_en_reg & ~mode_way_en;

  // Walk one way through every set
  // A way enabled again stops at the next request boundary, so a request on
  // the port is never withdrawn. If it is disabled once more, it is walked
  // again from set 0.
  reg abort_reg;
  wire request_taken = walking_reg && m_fl_ready;
  wire abort_now = abort_reg || mode_way_en[way_reg];
  wire way_finished = request_taken && (set_reg == LAST_SET);
  wire way_stops = request_taken && (way_finished || abort_now);
  wire [WAYS-1:0] walked_mask = {{(WAYS - 1) {1'b0}}, way_finished && !abort_now} << way_reg;
  wire [WAYS-1:0] candidates = pending_reg & ~walked_mask & ~mode_way_en;

  // Pick the lowest pending way
  reg [WAY_W-1:0] next_way;
  integer way;

  always @* begin
    next_way = {WAY_W{1'b0}};
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      if (candidates[way]) next_way = way[WAY_W-1:0];
    end
  end

  wire start = (!walking_reg || way_stops) && (candidates != {WAYS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      way_en_reg  <= {WAYS{1'b1}};
      pending_reg <= {WAYS{1'b0}};
      walking_reg <= 1'b0;
      abort_reg   <= 1'b0;
      way_reg     <= {WAY_W{1'b0}};
      set_reg     <= {SET_W{1'b0}};
    end else begin
      way_en_reg  <= mode_way_en;
      pending_reg <= ((pending_reg & ~walked_mask) | disabled_now) & ~mode_way_en;
      if (start) begin
        walking_reg <= 1'b1;
        abort_reg   <= 1'b0;
        way_reg     <= next_way;
        set_reg     <= {SET_W{1'b0}};
      end else if (way_stops) begin
        walking_reg <= 1'b0;
        abort_reg   <= 1'b0;
      end else if (request_taken) begin
        set_reg <= set_reg + 1'b1;
      end else if (walking_reg && mode_way_en[way_reg]) begin
        abort_reg <= 1'b1;
      end
    end
  end

  // Count requests that have not finished
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {OUT_W{1'b0}};
    end else if (request_taken && !s_fl_done_valid) begin
      outstanding_reg <= outstanding_reg + 1'b1;
    end else if (!request_taken && s_fl_done_valid) begin
      outstanding_reg <= outstanding_reg - 1'b1;
    end
  end

  assign m_fl_valid = walking_reg;
  assign m_fl_set = set_reg;
  assign m_fl_way = way_reg;
  assign busy = walking_reg || (pending_reg != {WAYS{1'b0}}) ||
      (disabled_now != {WAYS{1'b0}}) || (outstanding_reg != {OUT_W{1'b0}});

endmodule
