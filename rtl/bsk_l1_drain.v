// L1 store drain lanes

`include "bsk_defines.vh"

module bsk_l1_drain (
    input wire clk,
    input wire rst_n,

    // Store buffer lanes
    input  wire [                 1:0] s_dr_req_valid,
    input  wire [   2*`BSK_LINE_W-1:0] s_dr_req_line,
    input  wire [2*`BSK_DR_SLOT_W-1:0] s_dr_req_slot,
    output wire [                 1:0] s_dr_grant_valid,
    output reg  [ 2*`BSK_L1_WAY_W-1:0] s_dr_grant_way,
    output reg  [                 1:0] s_dr_grant_error,
    input  wire [                 1:0] s_dr_wr_valid,
    input  wire [2*`BSK_DR_SLOT_W-1:0] s_dr_wr_slot,
    input  wire [2*`BSK_L1_BANK_W-1:0] s_dr_wr_bank,
    input  wire [     2*`BSK_XLEN-1:0] s_dr_wr_data,
    input  wire [2*`BSK_L1_MASK_W-1:0] s_dr_wr_mask,
    output wire [                 1:0] s_dr_wr_ready,
    input  wire [ 2*`BSK_DR_SLOTS-1:0] s_dr_release,

    // Control pipe lookups
    output wire [              1:0] lane_req,
    output wire [2*`BSK_LINE_W-1:0] lane_line,
    input  wire [              1:0] lane_res_valid,
    input  wire [              1:0] lane_res_code,
    input  wire [`BSK_L1_WAY_W-1:0] lane_res_way,
    input  wire [  `BSK_MSHR_W-1:0] lane_res_id,
    output wire                     lane1_older,
    output wire [              1:0] lane_waiting,
    output wire [2*`BSK_MSHR_W-1:0] lane_wait_id,
    input  wire [              1:0] install_grant,
    input  wire [`BSK_L1_WAY_W-1:0] install_way,

    // Fill wake of the awaited MSHR
    input wire                   wake_valid,
    input wire [`BSK_MSHR_W-1:0] wake_id,
    input wire                   wake_error,
    input wire                   wake_own,

    // Locked lines, one per lane slot
    output wire [   2*`BSK_DR_SLOTS-1:0] lock_valid,
    output wire [2*`BSK_DR_SLOTS*`BSK_L1_SET_W-1:0] lock_set,
    output wire [2*`BSK_DR_SLOTS*`BSK_L1_WAY_W-1:0] lock_way,

    // Bank access
    output reg  [                     1:0] bank_wr_req,
    output reg  [                     1:0] bank_rd_req,
    output wire [    2*`BSK_L1_BANK_W-1:0] bank_sel,
    output wire [2*`BSK_L1_WORD_IDX_W-1:0] bank_addr,
    output reg  [         2*`BSK_XLEN-1:0] bank_wdata,
    output reg  [                     1:0] rmw_busy,
    input  wire [                     1:0] bank_wr_grant,
    input  wire [                     1:0] bank_rd_grant,
    input  wire [         2*`BSK_XLEN-1:0] bank_rd_data
);

  localparam BYTE_W = 8;
  localparam LW = `BSK_LINE_W;
  localparam SW = `BSK_L1_SET_W;
  localparam WW = `BSK_L1_WAY_W;
  localparam XW = `BSK_XLEN;
  localparam SLOTS = `BSK_DR_SLOTS;
  localparam SLW = `BSK_DR_SLOT_W;

  // Lookup states
  localparam LANE_IDLE = 2'd0;
  localparam LANE_LOOKUP = 2'd1;
  localparam LANE_WAIT = 2'd2;

  // Word write states
  localparam WRITE_IDLE = 2'd0;
  localparam WRITE_MERGE = 2'd1;
  localparam WRITE_STORE = 2'd2;

  // Lane results
  localparam RES_GRANT = 2'd0;
  localparam RES_WAIT = 2'd1;

  reg [1:0] lane_state_reg[0:1];
  reg [1:0] grant_valid_reg;
  reg [1:0] write_state_reg[0:1];
  reg [LW-1:0] line_reg[0:1];
  reg [SLW-1:0] slot_reg[0:1];
  reg [`BSK_MSHR_W-1:0] wait_id_reg[0:1];
  reg [XW-1:0] merged_reg[0:1];
  reg lane1_older_reg;
  reg [2*SLOTS-1:0] lock_valid_reg;
  reg [SW-1:0] lock_set_reg[0:2*SLOTS-1];
  reg [WW-1:0] lock_way_reg[0:2*SLOTS-1];
  wire [1:0] take_request;
  wire [1:0] granting;
  wire [1:0] lane_ends;
  wire [1:0] lane_busy;

  // Merge store bytes into the old word
  function automatic [XW-1:0] merge_bytes;
    input [XW-1:0] old_word;
    input [XW-1:0] new_word;
    input [`BSK_L1_MASK_W-1:0] mask;
    integer b;
    begin
      for (b = 0; b < `BSK_L1_MASK_W; b = b + 1) begin
        merge_bytes[b*BYTE_W+:BYTE_W] = mask[b] ? new_word[b*BYTE_W+:BYTE_W] :
            old_word[b*BYTE_W+:BYTE_W];
      end
    end
  endfunction

  assign s_dr_grant_valid = grant_valid_reg & {2{rst_n}};

  genvar lane;
  genvar slot;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      wire idle = lane_state_reg[lane] == LANE_IDLE;
      wire full_word = &s_dr_wr_mask[lane*`BSK_L1_MASK_W+:`BSK_L1_MASK_W];
      wire write_idle = write_state_reg[lane] == WRITE_IDLE;
      wire [SLW-1:0] req_slot = s_dr_req_slot[lane*SLW+:SLW];
      wire [SLW-1:0] wr_slot = s_dr_wr_slot[lane*SLW+:SLW];

      // Merge the word as it comes out of the bank and offer it for writing at once
      wire [XW-1:0] merged_word = merge_bytes(
          bank_rd_data[lane*XW+:XW],
          s_dr_wr_data[lane*XW+:XW],
          s_dr_wr_mask[lane*`BSK_L1_MASK_W+:`BSK_L1_MASK_W]
      );

      // Request bank slots
      always @* begin
        bank_wr_req[lane] = (write_idle && s_dr_wr_valid[lane] && full_word) || !write_idle;
        bank_rd_req[lane] = s_dr_wr_valid[lane] && write_idle && !full_word;
        case (write_state_reg[lane])
          WRITE_MERGE: bank_wdata[lane*XW+:XW] = merged_word;
          WRITE_STORE: bank_wdata[lane*XW+:XW] = merged_reg[lane];
          default: bank_wdata[lane*XW+:XW] = s_dr_wr_data[lane*XW+:XW];
        endcase
        rmw_busy[lane] = !write_idle;
      end

      assign bank_sel[lane*`BSK_L1_BANK_W+:`BSK_L1_BANK_W] =
          s_dr_wr_bank[lane*`BSK_L1_BANK_W+:`BSK_L1_BANK_W];
      assign bank_addr[lane*`BSK_L1_WORD_IDX_W+:`BSK_L1_WORD_IDX_W] = {
        lock_set_reg[lane*SLOTS+wr_slot], lock_way_reg[lane*SLOTS+wr_slot]
      };
      assign s_dr_wr_ready[lane] = bank_wr_grant[lane];

      // Start the lookup in the request cycle, before the line is registered
      // A request in the answer cycle is new only if it names another slot.
      // A requester that keeps one slot, as the atomic engine does, still
      // shows its answered request in that cycle.
      assign take_request[lane] = s_dr_req_valid[lane] && idle &&
          !(grant_valid_reg[lane] && (req_slot == slot_reg[lane]));
      assign lane_busy[lane] = !idle;

      // Take a grant only once the older lookup has its own, and stop asking
      // while the older lane waits for the cluster
      wire other_older = (lane == 0) ? lane1_older_reg : !lane1_older_reg;
      wire older_pending = lane_busy[1-lane] && other_older;
      wire older_waiting = older_pending && (lane_state_reg[1-lane] == LANE_WAIT);
      wire wake_match = wake_valid && (wake_id == wait_id_reg[lane]);
      wire drop_error = (lane_state_reg[lane] == LANE_WAIT) && wake_match && wake_error &&
          wake_own && !install_grant[lane];
      assign granting[lane] = !older_pending &&
          (((lane_state_reg[lane] == LANE_LOOKUP) && lane_res_valid[lane] &&
          (lane_res_code == RES_GRANT)) ||
          ((lane_state_reg[lane] == LANE_WAIT) && install_grant[lane]));
      assign lane_ends[lane] = granting[lane] || drop_error;
      assign lane_req[lane] = take_request[lane] ||
          ((lane_state_reg[lane] == LANE_LOOKUP) && !older_waiting);
      assign lane_waiting[lane] = lane_state_reg[lane] == LANE_WAIT;
      assign lane_wait_id[lane*`BSK_MSHR_W+:`BSK_MSHR_W] = wait_id_reg[lane];
      assign lane_line[lane*LW+:LW] = take_request[lane] ? s_dr_req_line[lane*LW+:LW] :
          line_reg[lane];

      // Step the lookup
      always @(posedge clk) begin
        if (!rst_n) begin
          lane_state_reg[lane]   <= LANE_IDLE;
          write_state_reg[lane]  <= WRITE_IDLE;
          grant_valid_reg[lane]  <= 1'b0;
          s_dr_grant_error[lane] <= 1'b0;
        end else begin
          grant_valid_reg[lane]  <= granting[lane] || drop_error;
          s_dr_grant_error[lane] <= drop_error;
          case (lane_state_reg[lane])
            LANE_IDLE: begin
              if (take_request[lane]) begin
                lane_state_reg[lane] <= LANE_LOOKUP;
              end
            end
            LANE_LOOKUP: begin
              if (granting[lane]) begin
                lane_state_reg[lane] <= LANE_IDLE;
              end else if (lane_res_valid[lane] && (lane_res_code == RES_WAIT)) begin
                lane_state_reg[lane] <= LANE_WAIT;
              end
            end
            default: begin
              if (granting[lane] || drop_error) begin
                lane_state_reg[lane] <= LANE_IDLE;
              end else if (wake_match) begin
                lane_state_reg[lane] <= LANE_LOOKUP;
              end
            end
          endcase

          // Read, merge and store a partial word
          case (write_state_reg[lane])
            WRITE_IDLE: begin
              if (bank_rd_grant[lane]) begin
                write_state_reg[lane] <= WRITE_MERGE;
              end
            end
            WRITE_MERGE: begin
              write_state_reg[lane] <= bank_wr_grant[lane] ? WRITE_IDLE : WRITE_STORE;
            end
            default: begin
              if (bank_wr_grant[lane]) begin
                write_state_reg[lane] <= WRITE_IDLE;
              end
            end
          endcase
        end
      end

      always @(posedge clk) begin
        if (take_request[lane]) begin
          line_reg[lane] <= s_dr_req_line[lane*LW+:LW];
          slot_reg[lane] <= req_slot;
        end
        if ((lane_state_reg[lane] == LANE_LOOKUP) && lane_res_valid[lane]) begin
          wait_id_reg[lane] <= lane_res_id;
        end
        if (granting[lane]) begin
          s_dr_grant_way[lane*WW+:WW] <= (lane_state_reg[lane] == LANE_WAIT) ? install_way :
              lane_res_way;
          lock_set_reg[lane*SLOTS+slot_reg[lane]] <= line_reg[lane][SW-1:0];
          lock_way_reg[lane*SLOTS+slot_reg[lane]] <= (lane_state_reg[lane] == LANE_WAIT) ?
              install_way : lane_res_way;
        end
        if (write_state_reg[lane] == WRITE_MERGE) begin
          merged_reg[lane] <= merged_word;
        end
      end

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        assign lock_set[(lane*SLOTS+slot)*SW+:SW] = lock_set_reg[lane*SLOTS+slot];
        assign lock_way[(lane*SLOTS+slot)*WW+:WW] = lock_way_reg[lane*SLOTS+slot];
      end
    end
  endgenerate

  // Lock a slot at its grant and unlock it at its release
  always @(posedge clk) begin : lock_slots
    integer l;
    if (!rst_n) begin
      lock_valid_reg <= {2 * SLOTS{1'b0}};
    end else begin
      lock_valid_reg <= lock_valid_reg & ~s_dr_release;
      for (l = 0; l < 2; l = l + 1) begin
        if (granting[l]) lock_valid_reg[{l[0], slot_reg[l]}] <= 1'b1;
      end
    end
  end

  assign lock_valid  = lock_valid_reg;
  assign lane1_older = lane1_older_reg;

  // Track which lane holds the older lookup
  // The store buffer starts entries in order and one per cycle, so a lane
  // that takes a request while the other lookup goes on is the younger.
  wire [1:0] stays_busy = lane_busy & ~lane_ends;
  always @(posedge clk) begin
    if (!rst_n) begin
      lane1_older_reg <= 1'b0;
    end else if (take_request[0] && stays_busy[1]) begin
      lane1_older_reg <= 1'b1;
    end else if (take_request[1] && stays_busy[0]) begin
      lane1_older_reg <= 1'b0;
    end
  end

endmodule
