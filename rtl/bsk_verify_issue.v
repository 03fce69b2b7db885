// Verify pipe issue and SSBF access

`include "bsk_defines.vh"

module bsk_verify_issue (
    input wire running,

    // Stream positions and limits
    input wire [`BSK_LQ_PTR_W-1:0] cons_lq,
    input wire [   `BSK_SSN_W-1:0] cons_ssn,
    input wire [`BSK_LQ_PTR_W-1:0] hzn_lq,
    input wire [   `BSK_SSN_W-1:0] hzn_ssn,
    input wire [`BSK_LQ_PTR_W-1:0] lq_tail,
    input wire [   `BSK_SSN_W-1:0] ssn_dispatch,
    input wire [   `BSK_SSN_W-1:0] ssn_complete,

    // Records at the consume point
    input wire l0_present,
    input wire l1_present,
    input wire s_present,
    input wire half_done,
    // Only the order, address and class fields of the records are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BSK_VREC_W-1:0] l0_rec,
    input wire [`BSK_VREC_W-1:0] l1_rec,
    input wire [`BSK_VSREC_W-1:0] s_rec,
    /* verilator lint_on UNUSEDSIGNAL */

    // Items taken this cycle
    output wire       take_l0,
    output wire       take_l1,
    output wire       take_s,
    output wire       s_half,
    output wire       refetch_ld,
    output wire       refetch_st,
    output wire       halt_taken,
    output wire       acquire_taken,
    output wire [1:0] loads_before_s,

    // Atomics unit stamp
    input wire                   at_stamp_valid,
    input wire [`BSK_GRAN_W-1:0] at_stamp_gran,
    input wire [ `BSK_SSN_W-1:0] at_stamp_ssn,

    // SSBF
    output wire [                   1:0] m_ssbf_rd_valid,
    output wire [     2*`BSK_GRAN_W-1:0] m_ssbf_rd_gran,
    output wire [2*`BSK_SSBF_MASK_W-1:0] m_ssbf_rd_mask,
    output wire                          m_ssbf_gw_valid,
    output wire [       `BSK_GRAN_W-1:0] m_ssbf_gw_gran,
    output wire [  `BSK_SSBF_MASK_W-1:0] m_ssbf_gw_mask,
    output wire [        `BSK_SSN_W-1:0] m_ssbf_gw_ssn
);

  localparam integer SSN = `BSK_SSN_W;
  localparam integer OPW = `BSK_OP_W;
  localparam integer SZW = `BSK_SIZE_W;
  localparam integer GRAN_W = `BSK_GRAN_W;
  localparam integer MASK_W = `BSK_SSBF_MASK_W;
  localparam integer SPAN_W = `BSK_SPAN_W;
  localparam integer GRAN_LSB = `BSK_PA_GRAN_LSB;
  localparam integer VLDW = `BSK_VLD_W;
  localparam integer VSTW = `BSK_VST_W;

  localparam integer R_CLASS = `BSK_VREC_CLASS;
  localparam integer R_OLDER = `BSK_VREC_OLDER;
  localparam integer R_SPLIT = `BSK_VREC_SPLIT;
  localparam integer R_SIZE = `BSK_VREC_SIZE;
  localparam integer R_PADDR = `BSK_VREC_PADDR;
  localparam integer R_PADDR2 = `BSK_VREC_PADDR2;
  localparam integer R_OP = `BSK_VREC_OP;
  localparam integer R_AUX = `BSK_VREC_AUX;
  localparam integer S_CLASS = `BSK_VSREC_CLASS;
  localparam integer S_SPLIT = `BSK_VSREC_SPLIT;
  localparam integer S_GRAN = `BSK_VSREC_GRAN;
  localparam integer S_GRAN2 = `BSK_VSREC_GRAN2;
  localparam integer S_BYTES = `BSK_VSREC_BYTES;

  // Bytes of an access from its offset, the second granule in the upper half
  function automatic [SPAN_W-1:0] byte_span;
    input [SZW-1:0] size;
    input [GRAN_LSB-1:0] offset;
    reg [SPAN_W-1:0] bytes;
    begin
      bytes = ~({SPAN_W{1'b1}} << (1 << size));
      byte_span = bytes << offset;
    end
  endfunction

  // Decode the record fields
  wire [VLDW-1:0] l0_class = l0_rec[R_CLASS+:VLDW];
  wire [VLDW-1:0] l1_class = l1_rec[R_CLASS+:VLDW];
  wire [VSTW-1:0] s_class = s_rec[S_CLASS+:VSTW];
  wire l0_split = l0_rec[R_SPLIT];
  wire l1_split = l1_rec[R_SPLIT];
  wire s_split = s_rec[S_SPLIT];
  wire [GRAN_W-1:0] l0_gran = l0_rec[R_PADDR+GRAN_LSB+:GRAN_W];
  wire [GRAN_W-1:0] l0_gran2 = l0_rec[R_PADDR2+GRAN_LSB+:GRAN_W];
  wire [GRAN_W-1:0] l1_gran = l1_rec[R_PADDR+GRAN_LSB+:GRAN_W];
  wire [GRAN_W-1:0] s_write_gran = half_done ? s_rec[S_GRAN2+:GRAN_W] : s_rec[S_GRAN+:GRAN_W];

  // Find the ordering bits of an LR
  wire l0_is_lr = l0_rec[R_OP+:OPW] == `BSK_OP_LR;
  wire l1_is_lr = l1_rec[R_OP+:OPW] == `BSK_OP_LR;
  wire l0_release = l0_is_lr && l0_rec[R_AUX+`BSK_AUX_RL];
  wire l1_release = l1_is_lr && l1_rec[R_AUX+`BSK_AUX_RL];
  wire l0_acquire = l0_is_lr && l0_rec[R_AUX+`BSK_AUX_AQ];
  wire l1_acquire = l1_is_lr && l1_rec[R_AUX+`BSK_AUX_AQ];

  // Pick what goes this cycle
  wire l0_check;
  wire l1_check;

  bsk_verify_order u_order (
      .running(running),
      .cons_lq(cons_lq),
      .cons_ssn(cons_ssn),
      .hzn_lq(hzn_lq),
      .hzn_ssn(hzn_ssn),
      .lq_tail(lq_tail),
      .ssn_dispatch(ssn_dispatch),
      .ssn_complete(ssn_complete),
      .l0_present(l0_present),
      .l0_class(l0_class),
      .l0_ssn_older(l0_rec[R_OLDER+:SSN]),
      .l0_split(l0_split),
      .l0_gran(l0_gran),
      .l0_gran2(l0_gran2),
      .l0_release(l0_release),
      .l0_acquire(l0_acquire),
      .l1_present(l1_present),
      .l1_class(l1_class),
      .l1_ssn_older(l1_rec[R_OLDER+:SSN]),
      .l1_split(l1_split),
      .l1_gran(l1_gran),
      .l1_release(l1_release),
      .l1_acquire(l1_acquire),
      .s_present(s_present),
      .s_class(s_class),
      .s_split(s_split),
      .half_done(half_done),
      .s_write_gran(s_write_gran),
      .take_l0(take_l0),
      .take_l1(take_l1),
      .take_s(take_s),
      .s_half(s_half),
      .l0_check(l0_check),
      .l1_check(l1_check),
      .refetch_ld(refetch_ld),
      .refetch_st(refetch_st),
      .halt_taken(halt_taken),
      .acquire_taken(acquire_taken),
      .loads_before_s(loads_before_s)
  );

  // Issue the SSBF lookups and the store stamp
  // Each lookup and stamp carries the bytes it covers in its granule.
  wire [SPAN_W-1:0] l0_bytes = byte_span(l0_rec[R_SIZE+:SZW], l0_rec[R_PADDR+:GRAN_LSB]);
  // A split second load waits for the next cycle, so only its first granule is read here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SPAN_W-1:0] l1_span = byte_span(l1_rec[R_SIZE+:SZW], l1_rec[R_PADDR+:GRAN_LSB]);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MASK_W-1:0] l1_bytes = l1_span[0+:MASK_W];
  wire [SPAN_W-1:0] s_bytes = s_rec[S_BYTES+:SPAN_W];
  assign m_ssbf_rd_mask[0+:MASK_W] = l0_bytes[0+:MASK_W];
  assign m_ssbf_rd_mask[MASK_W+:MASK_W] = (l0_check && l0_split) ?
      l0_bytes[MASK_W+:MASK_W] : l1_bytes;
  assign m_ssbf_gw_mask = at_stamp_valid ? {MASK_W{1'b1}} :
      half_done ? s_bytes[MASK_W+:MASK_W] : s_bytes[0+:MASK_W];
  assign m_ssbf_rd_valid[0] = l0_check;
  assign m_ssbf_rd_valid[1] = (l0_check && l0_split) || l1_check;
  assign m_ssbf_rd_gran[0+:GRAN_W] = l0_gran;
  assign m_ssbf_rd_gran[GRAN_W+:GRAN_W] = (l0_check && l0_split) ? l0_gran2 : l1_gran;

  // Stamp an AMO or SC at its commit, when verification is stopped
  wire stamp_store = (take_s && s_class == `BSK_VST_READY) || s_half;
  assign m_ssbf_gw_valid = stamp_store || at_stamp_valid;
  assign m_ssbf_gw_gran  = at_stamp_valid ? at_stamp_gran : s_write_gran;
  assign m_ssbf_gw_ssn   = at_stamp_valid ? at_stamp_ssn : cons_ssn;

endmodule
