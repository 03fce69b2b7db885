// Verify pipe commit decision

`include "bsk_defines.vh"

module bsk_verify_decide (
    input wire group_valid,
    input wire rb_valid,

    // Group at the stamp return
    input wire [           1:0] ld_valid,
    input wire [`BSK_VLD_W-1:0] d0_class,
    input wire                  d0_split,
    input wire [`BSK_SSN_W-1:0] d0_nvul_ssn,
    input wire [`BSK_EVT_W-1:0] d0_nvul_evt,
    input wire [`BSK_VLD_W-1:0] d1_class,
    input wire [`BSK_SSN_W-1:0] d1_nvul_ssn,
    input wire [`BSK_EVT_W-1:0] d1_nvul_evt,
    input wire                  st_valid,
    input wire [           1:0] st_pos,
    input wire [`BSK_VST_W-1:0] st_class,

    // SSBF stamps
    input wire [2*`BSK_SSN_W-1:0] ssbf_ssn,
    input wire [2*`BSK_EVT_W-1:0] ssbf_evt,
    input wire [             1:0] ssbf_store,

    // Decision
    output reg  [           1:0] decide_loads,
    output reg                   decide_store,
    output reg                   decide_rx,
    output reg                   decide_rx_second,
    output reg                   decide_fault,
    output reg                   decide_perform,
    output reg  [           1:0] fault_item,
    output wire [`BSK_SSN_W-1:0] rx_stamp_ssn,
    output wire                  rx_stamp_store
);

  localparam integer SSN = `BSK_SSN_W;
  localparam integer EVT = `BSK_EVT_W;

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

  // Stamp a is newer than stamp b
  function automatic stamp_newer;
    input [SSN-1:0] a_ssn;
    input [EVT-1:0] a_evt;
    input [SSN-1:0] b_ssn;
    input [EVT-1:0] b_evt;
    begin
      if (a_ssn == b_ssn) stamp_newer = a_evt > b_evt;
      else stamp_newer = ssn_older(b_ssn, a_ssn);
    end
  endfunction

  // Compare the stamps with each load's nvul
  wire [SSN-1:0] port0_ssn = ssbf_ssn[0+:SSN];
  wire [EVT-1:0] port0_evt = ssbf_evt[0+:EVT];
  wire [SSN-1:0] port1_ssn = ssbf_ssn[SSN+:SSN];
  wire [EVT-1:0] port1_evt = ssbf_evt[EVT+:EVT];
  wire port1_above = stamp_newer(port1_ssn, port1_evt, port0_ssn, port0_evt);
  wire d0_use_port1 = d0_split && port1_above;
  wire [SSN-1:0] d0_stamp_ssn = d0_use_port1 ? port1_ssn : port0_ssn;
  wire [EVT-1:0] d0_stamp_evt = d0_use_port1 ? port1_evt : port0_evt;
  wire d0_clean = !stamp_newer(d0_stamp_ssn, d0_stamp_evt, d0_nvul_ssn, d0_nvul_evt);
  wire d1_clean = !stamp_newer(port1_ssn, port1_evt, d1_nvul_ssn, d1_nvul_evt);

  // Walk the group in program order
  reg decide_go;
  reg [`BSK_VITEM_W-1:0] d_item;
  reg d_second;
  reg [`BSK_VLD_W-1:0] d_class;
  integer d_position;

  always @* begin
    decide_go = group_valid && !rb_valid;
    decide_loads = 2'd0;
    decide_store = 1'b0;
    decide_rx = 1'b0;
    decide_rx_second = 1'b0;
    decide_fault = 1'b0;
    decide_perform = 1'b0;
    fault_item = `BSK_VITEM_L0;
    d_class = `BSK_VLD_PASS;

    for (d_position = 0; d_position < 3; d_position = d_position + 1) begin
      if (d_position[1:0] == st_pos) d_item = `BSK_VITEM_S;
      else if (d_position[1:0] > st_pos) d_item = d_position[1:0] - 2'd1;
      else d_item = d_position[1:0];
      d_second = d_item == `BSK_VITEM_L1;

      if (decide_go) begin
        case (d_item)
          `BSK_VITEM_S: begin
            if (st_valid) begin
              if (st_class == `BSK_VST_FAULT) begin
                decide_fault = 1'b1;
                fault_item = `BSK_VITEM_S;
                decide_go = 1'b0;
              end else begin
                decide_store = 1'b1;
              end
            end
          end

          `BSK_VITEM_L0, `BSK_VITEM_L1: begin
            if (ld_valid[d_second]) begin
              d_class = d_second ? d1_class : d0_class;
              if (d_class == `BSK_VLD_FAULT) begin
                decide_fault = 1'b1;
                fault_item = d_item;
                decide_go = 1'b0;
              end else if (d_class == `BSK_VLD_PERFORM) begin
                decide_perform = 1'b1;
                decide_go = 1'b0;
              end else if (d_class == `BSK_VLD_CHECK && !(d_second ? d1_clean : d0_clean)) begin
                decide_rx = 1'b1;
                decide_rx_second = d_second;
                decide_go = 1'b0;
              end else begin
                decide_loads = decide_loads + 2'd1;
              end
            end
          end

          default: ;
        endcase
      end
    end
  end

  // Hand the deciding stamp to the re-execution
  assign rx_stamp_ssn   = decide_rx_second ? port1_ssn : d0_stamp_ssn;
  assign rx_stamp_store = (decide_rx_second || d0_use_port1) ? ssbf_store[1] : ssbf_store[0];

endmodule
