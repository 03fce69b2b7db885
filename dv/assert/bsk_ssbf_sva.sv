// SSBF checker

`include "bsk_defines.vh"

module bsk_ssbf_sva (
    input logic clk,
    input logic rst_n,
    input logic [1:0] s_rd_valid,
    input logic [2*`BSK_SSN_W-1:0] s_rd_ssn,
    input logic [2*`BSK_EVT_W-1:0] s_rd_evt,
    input logic s_gw_valid,
    input logic [`BSK_SSN_W-1:0] s_gw_ssn,
    input logic s_rw_valid,
    input logic [`BSK_SSN_W-1:0] ssn_complete,
    input logic [`BSK_SSN_W-1:0] ssn_verify,
    input logic wrap_reset,
    input logic mode_reset,
    input logic [`BSK_EVT_W-1:0] evt_count,
    input logic reset_pulse,
    input logic [`BSK_SSBF_ROWS*`BSK_SSBF_GRANS-1:0] entry_valid_reg,
    input logic [`BSK_SSN_W-1:0] entry_ssn_reg[`BSK_SSBF_ROWS*`BSK_SSBF_GRANS],
    input logic [`BSK_EVT_W-1:0] entry_evt_reg[`BSK_SSBF_ROWS*`BSK_SSBF_GRANS],
    input logic [`BSK_SSN_W-1:0] floor_ssn_reg,
    input logic [`BSK_EVT_W-1:0] floor_evt_reg,
    input logic [`BSK_SSN_W-1:0] event_ssn,
    input logic [`BSK_EVT_W-1:0] event_evt,
    input logic [`BSK_SSBF_ROW_W-1:0] event_row,
    input logic [`BSK_SSBF_ROW_W+2:0] store_idx
);

  localparam int SSN = `BSK_SSN_W;
  localparam int EVT = `BSK_EVT_W;
  localparam int ENTRIES = `BSK_SSBF_ROWS * `BSK_SSBF_GRANS;

  function automatic logic newer(logic [SSN-1:0] a_ssn, logic [EVT-1:0] a_evt,
                                 logic [SSN-1:0] b_ssn, logic [EVT-1:0] b_evt);
    logic [SSN-1:0] diff;
    diff = a_ssn - b_ssn;
    if (diff == '0) return a_evt > b_evt;
    return !diff[SSN-1];
  endfunction

  // Lookup of every entry, kept from the previous cycle
  logic [SSN-1:0] last_ssn[ENTRIES];
  logic [EVT-1:0] last_evt[ENTRIES];
  logic last_known;
  logic last_gw;
  logic [$bits(store_idx)-1:0] last_store_idx;
  logic [SSN-1:0] last_gw_ssn;
  logic last_rw;
  logic [$bits(event_row)-1:0] last_event_row;
  logic [SSN-1:0] last_event_ssn;
  logic [EVT-1:0] last_event_evt;

  // The SSBF invariant, entry by entry: only a store stamp may lower a lookup, a store
  // stamp lands where it was written and an event raises every entry of its row.
  always @(posedge clk) begin
    if (!rst_n) begin
      last_known <= 1'b0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        logic [SSN-1:0] look_ssn;
        logic [EVT-1:0] look_evt;
        look_ssn = floor_ssn_reg;
        look_evt = floor_evt_reg;
        if (entry_valid_reg[entry] && newer(
                entry_ssn_reg[entry], entry_evt_reg[entry], floor_ssn_reg, floor_evt_reg
            )) begin
          look_ssn = entry_ssn_reg[entry];
          look_evt = entry_evt_reg[entry];
        end
        if (last_known) begin
          if (!(last_gw && int'(last_store_idx) == entry)) begin
            assert (!newer(last_ssn[entry], last_evt[entry], look_ssn, look_evt))
            else
              $error(
                  "SSBF entry %0d fell from %0d.%0d to %0d.%0d",
                  entry,
                  last_ssn[entry],
                  last_evt[entry],
                  look_ssn,
                  look_evt
              );
          end else begin
            assert (!newer(last_gw_ssn, '0, look_ssn, look_evt))
            else $error("SSBF entry %0d lost its store stamp %0d", entry, last_gw_ssn);
          end
          if (last_rw && entry / `BSK_SSBF_GRANS == int'(last_event_row)) begin
            assert (!newer(last_event_ssn, last_event_evt, look_ssn, look_evt))
            else
              $error(
                  "SSBF entry %0d below event stamp %0d.%0d", entry, last_event_ssn, last_event_evt
              );
          end
        end
        last_ssn[entry] <= look_ssn;
        last_evt[entry] <= look_evt;
      end
      last_known <= 1'b1;
    end
    last_gw <= s_gw_valid && !wrap_reset && !mode_reset;
    last_store_idx <= store_idx;
    last_gw_ssn <= s_gw_ssn;
    last_rw <= s_rw_valid && !wrap_reset && !mode_reset;
    last_event_row <= event_row;
    last_event_ssn <= event_ssn;
    last_event_evt <= event_evt;
  end

  // Stores are stamped before they verify, so a store stamp is always above ssn_verify
  property p_store_stamp_unverified;
    @(posedge clk) disable iff (!rst_n) s_gw_valid |-> newer(
        s_gw_ssn, '0, ssn_verify, '0
    );
  endproperty
  a_store_stamp_unverified :
  assert property (p_store_stamp_unverified);

  // Event stamps never fall below the completion point
  property p_event_above_complete;
    @(posedge clk) disable iff (!rst_n) s_rw_valid |-> !newer(
        ssn_complete, '0, event_ssn, event_evt
    );
  endproperty
  a_event_above_complete :
  assert property (p_event_above_complete);

  // The floor only rises
  property p_floor_rises;
    @(posedge clk) disable iff (!rst_n) ##1 !newer(
        $past(floor_ssn_reg), $past(floor_evt_reg), floor_ssn_reg, floor_evt_reg
    );
  endproperty
  a_floor_rises :
  assert property (p_floor_rises);

  // One reset pulse per conservative reset
  property p_reset_pulse;
    @(posedge clk) disable iff (!rst_n) (wrap_reset || mode_reset) |=> reset_pulse;
  endproperty
  a_reset_pulse :
  assert property (p_reset_pulse);

  property p_reset_pulse_cause;
    @(posedge clk) disable iff (!rst_n) reset_pulse |-> $past(
        wrap_reset || mode_reset
    );
  endproperty
  a_reset_pulse_cause :
  assert property (p_reset_pulse_cause);

  // The event count starts over whenever ssn_complete moves
  property p_count_clears;
    @(posedge clk) disable iff (!rst_n) (ssn_complete != $past(
        ssn_complete
    )) |-> evt_count == '0;
  endproperty
  a_count_clears :
  assert property (p_count_clears);

  // Lookups answer with a stamp not below the floor
  property p_lookup_floor(int port);
    @(posedge clk) disable iff (!rst_n) s_rd_valid[port] |-> ##2 !newer(
        $past(floor_ssn_reg), $past(floor_evt_reg), s_rd_ssn[port*SSN+:SSN], s_rd_evt[port*EVT+:EVT]
    );
  endproperty
  a_lookup_floor_0 :
  assert property (p_lookup_floor(0));
  a_lookup_floor_1 :
  assert property (p_lookup_floor(1));

endmodule

bind bsk_ssbf bsk_ssbf_sva u_sva (.*);
