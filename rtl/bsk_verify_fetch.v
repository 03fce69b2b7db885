// Verify read streams

`include "bsk_defines.vh"

module bsk_verify_fetch (
    input wire clk,
    input wire rst_n,

    // Stream control
    input wire                     running,
    input wire [`BSK_LQ_PTR_W-1:0] lq_tail,
    input wire [   `BSK_SSN_W-1:0] ssn_dispatch,
    input wire [`BSK_LQ_PTR_W-1:0] hzn_lq,
    input wire [   `BSK_SSN_W-1:0] hzn_ssn,
    input wire                     restart,
    input wire [`BSK_LQ_PTR_W-1:0] restart_lq,
    input wire [   `BSK_SSN_W-1:0] restart_ssn,
    input wire                     refetch_ld,
    input wire                     refetch_st,
    input wire                     take_l0,
    input wire                     take_l1,
    input wire                     take_s,
    input wire                     s_half,
    input wire [              1:0] loads_taken,

    // LQ verify read, one entry per parity bank
    output wire [                1:0] m_lqv_rd_en,
    output wire [2*`BSK_LQ_IDX_W-1:0] m_lqv_rd_idx,
    input  wire [                1:0] m_lqv_done,
    input  wire [    2*`BSK_OP_W-1:0] m_lqv_op,
    input  wire [  2*`BSK_SIZE_W-1:0] m_lqv_size,
    input  wire [                1:0] m_lqv_signed,
    input  wire [   2*`BSK_AUX_W-1:0] m_lqv_aux,
    input  wire [   2*`BSK_PCH_W-1:0] m_lqv_pc,
    input  wire [  2*`BSK_CKPT_W-1:0] m_lqv_ckpt,
    input  wire [   2*`BSK_SSN_W-1:0] m_lqv_ssn_older,
    input  wire [   2*`BSK_RES_W-1:0] m_lqv_status,
    input  wire [    2*`BSK_PA_W-1:0] m_lqv_paddr,
    input  wire [    2*`BSK_PA_W-1:0] m_lqv_paddr2,
    input  wire [                1:0] m_lqv_split,
    input  wire [   2*`BSK_SSN_W-1:0] m_lqv_nvul_ssn,
    input  wire [   2*`BSK_EVT_W-1:0] m_lqv_nvul_evt,
    input  wire [    2*`BSK_XLEN-1:0] m_lqv_value,
    input  wire [ 2*`BSK_CAUSE_W-1:0] m_lqv_cause,

    // SQ verify read
    output wire                    m_sqv_rd_en,
    output wire [  `BSK_SSN_W-1:0] m_sqv_rd_ssn,
    input  wire                    m_sqv_addr_valid,
    input  wire                    m_sqv_data_valid,
    input  wire [   `BSK_OP_W-1:0] m_sqv_op,
    input  wire [ `BSK_SIZE_W-1:0] m_sqv_size,
    input  wire [ `BSK_CKPT_W-1:0] m_sqv_ckpt,
    input  wire [   `BSK_PA_W-1:0] m_sqv_paddr,
    // The second granule of a split store starts at byte 0.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `BSK_PA_W-1:0] m_sqv_paddr2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    m_sqv_split,
    input  wire                    m_sqv_fault,
    input  wire [`BSK_CAUSE_W-1:0] m_sqv_cause,
    input  wire [   `BSK_XLEN-1:0] m_sqv_tval,

    // Records at the consume point
    output wire [`BSK_LQ_PTR_W-1:0] cons_lq,
    output wire [   `BSK_SSN_W-1:0] cons_ssn,
    output wire                     half_done,
    output wire                     l0_present,
    output wire                     l1_present,
    output wire                     s_present,
    output wire [  `BSK_VREC_W-1:0] l0_rec,
    output wire [  `BSK_VREC_W-1:0] l1_rec,
    output wire [ `BSK_VSREC_W-1:0] s_rec
);

  localparam integer SSN = `BSK_SSN_W;
  localparam integer EVT = `BSK_EVT_W;
  localparam integer LQP = `BSK_LQ_PTR_W;
  localparam integer LQI = `BSK_LQ_IDX_W;
  localparam integer PA = `BSK_PA_W;
  localparam integer XLEN = `BSK_XLEN;
  localparam integer OPW = `BSK_OP_W;
  localparam integer RESW = `BSK_RES_W;
  localparam integer AUXW = `BSK_AUX_W;
  localparam integer PCH = `BSK_PCH_W;
  localparam integer CKW = `BSK_CKPT_W;
  localparam integer CAW = `BSK_CAUSE_W;
  localparam integer SZW = `BSK_SIZE_W;
  localparam integer LREC = `BSK_VREC_W;
  localparam integer SREC = `BSK_VSREC_W;
  localparam integer VLDW = `BSK_VLD_W;
  localparam integer VSTW = `BSK_VST_W;
  localparam integer GRAN_LSB = `BSK_PA_GRAN_LSB;
  localparam integer SPAN_W = `BSK_SPAN_W;
  localparam integer LBUF_W = 3;
  localparam integer SBUF_W = 2;
  localparam integer LBUF_N = 1 << LBUF_W;
  localparam integer SBUF_N = 1 << SBUF_W;
  localparam [LQP-1:0] LBUF_ISSUE_MAX = 6;
  localparam [SSN-1:0] SBUF_ISSUE_MAX = 3;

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

  // LQ pointer a is older than b
  function automatic lq_older;
    input [LQP-1:0] a;
    input [LQP-1:0] b;
    reg [LQP-1:0] diff;
    begin
      diff = b - a;
      lq_older = (diff != {LQP{1'b0}}) && (diff <= `BSK_LQ_N);
    end
  endfunction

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

  // Read streams and their buffers
  reg [LQP-1:0] rd_lq_reg;
  reg [LQP-1:0] cons_lq_reg;
  reg [LBUF_N-1:0] lbuf_valid_reg;
  reg [LREC-1:0] lbuf_reg[0:LBUF_N-1];
  reg [1:0] lpend_valid_reg;
  reg [2*LBUF_W-1:0] lpend_slot_reg;
  reg [2*LQP-1:0] lpend_ptr_reg;

  reg [SSN-1:0] rd_ssn_reg;
  reg [SSN-1:0] cons_ssn_reg;
  reg [SBUF_N-1:0] sbuf_valid_reg;
  reg [SREC-1:0] sbuf_reg[0:SBUF_N-1];
  reg spend_valid_reg;
  reg [SSN-1:0] spend_ssn_reg;
  reg half_done_reg;

  // Read the LQ up to two entries ahead
  wire [LQP-1:0] rd_lq_next1 = rd_lq_reg + 1'b1;
  wire [LQP-1:0] lq_fill = rd_lq_reg - cons_lq_reg;
  wire rd0_open = lq_older(rd_lq_reg, hzn_lq) && lq_older(rd_lq_reg, lq_tail);
  wire rd1_open = lq_older(rd_lq_next1, hzn_lq) && lq_older(rd_lq_next1, lq_tail);
  wire lq_issue0 = running && rd0_open && (lq_fill <= LBUF_ISSUE_MAX);
  wire lq_issue1 = lq_issue0 && rd1_open;
  wire rd_bank = rd_lq_reg[`BSK_LQ_PARITY];

  assign m_lqv_rd_en[0] = rd_bank ? lq_issue1 : lq_issue0;
  assign m_lqv_rd_en[1] = rd_bank ? lq_issue0 : lq_issue1;
  assign m_lqv_rd_idx[0*LQI+:LQI] = rd_bank ? rd_lq_next1[LQI-1:0] : rd_lq_reg[LQI-1:0];
  assign m_lqv_rd_idx[1*LQI+:LQI] = rd_bank ? rd_lq_reg[LQI-1:0] : rd_lq_next1[LQI-1:0];

  // Classify what each bank returns
  wire [2*LREC-1:0] bank_rec;
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire [OPW-1:0] op = m_lqv_op[bank*OPW+:OPW];
      wire [RESW-1:0] status = m_lqv_status[bank*RESW+:RESW];
      wire [AUXW-1:0] aux = m_lqv_aux[bank*AUXW+:AUXW];
      wire fence_orders = (aux[`BSK_AUX_FENCE_PW] || aux[`BSK_AUX_FENCE_PO]) &&
          aux[`BSK_AUX_FENCE_SR];
      reg [VLDW-1:0] load_class;
      always @* begin
        if (op == `BSK_OP_FENCE) load_class = fence_orders ? `BSK_VLD_FENCE_WAIT : `BSK_VLD_PASS;
        else if (!m_lqv_done[bank]) load_class = `BSK_VLD_WAIT;
        else if (status == `BSK_RES_FAULT) load_class = `BSK_VLD_FAULT;
        else if ((op == `BSK_OP_LOAD || op == `BSK_OP_LR) && status == `BSK_RES_DATA)
          load_class = `BSK_VLD_CHECK;
        else if (status == `BSK_RES_DEFER) load_class = `BSK_VLD_PERFORM;
        else load_class = `BSK_VLD_WAIT;
      end
      assign bank_rec[bank*LREC+:LREC] = {
        aux,
        op,
        m_lqv_cause[bank*CAW+:CAW],
        m_lqv_value[bank*XLEN+:XLEN],
        m_lqv_paddr2[bank*PA+:PA],
        m_lqv_paddr[bank*PA+:PA],
        m_lqv_signed[bank],
        m_lqv_size[bank*SZW+:SZW],
        m_lqv_pc[bank*PCH+:PCH],
        m_lqv_ckpt[bank*CKW+:CKW],
        m_lqv_split[bank],
        m_lqv_nvul_evt[bank*EVT+:EVT],
        m_lqv_nvul_ssn[bank*SSN+:SSN],
        m_lqv_ssn_older[bank*SSN+:SSN],
        lpend_ptr_reg[bank*LQP+:LQP],
        load_class
      };
    end
  endgenerate

  // Read the SQ one store ahead
  wire [SSN-1:0] sq_fill = rd_ssn_reg - cons_ssn_reg;
  wire sq_open = !ssn_older(hzn_ssn, rd_ssn_reg) && !ssn_older(ssn_dispatch, rd_ssn_reg);
  wire sq_issue = running && sq_open && (sq_fill <= SBUF_ISSUE_MAX);

  assign m_sqv_rd_en  = sq_issue;
  assign m_sqv_rd_ssn = rd_ssn_reg;

  reg [VSTW-1:0] store_class;
  always @* begin
    if (m_sqv_fault) store_class = `BSK_VST_FAULT;
    else if (m_sqv_addr_valid && m_sqv_data_valid && m_sqv_op == `BSK_OP_STORE)
      store_class = `BSK_VST_READY;
    else store_class = `BSK_VST_WAIT;
  end

  wire [SREC-1:0] sq_rec = {
    byte_span(m_sqv_size, m_sqv_paddr[GRAN_LSB-1:0]),
    m_sqv_tval,
    m_sqv_cause,
    m_sqv_ckpt,
    m_sqv_paddr2[PA-1:GRAN_LSB],
    m_sqv_paddr[PA-1:GRAN_LSB],
    m_sqv_split,
    spend_ssn_reg,
    store_class
  };

  // Consume in program order
  wire [LBUF_W-1:0] l0_slot = cons_lq_reg[LBUF_W-1:0];
  wire [LBUF_W-1:0] l1_slot = cons_lq_reg[LBUF_W-1:0] + 1'b1;
  wire [SBUF_W-1:0] s_slot = cons_ssn_reg[SBUF_W-1:0];
  assign l0_present = lbuf_valid_reg[l0_slot];
  assign l1_present = lbuf_valid_reg[l1_slot];
  assign s_present = sbuf_valid_reg[s_slot];
  assign l0_rec = lbuf_reg[l0_slot];
  assign l1_rec = lbuf_reg[l1_slot];
  assign s_rec = sbuf_reg[s_slot];

  // Advance the load stream
  integer valid_slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_lq_reg       <= {LQP{1'b0}};
      cons_lq_reg     <= {LQP{1'b0}};
      lbuf_valid_reg  <= {LBUF_N{1'b0}};
      lpend_valid_reg <= 2'b00;
    end else if (restart) begin
      rd_lq_reg       <= restart_lq;
      cons_lq_reg     <= restart_lq;
      lbuf_valid_reg  <= {LBUF_N{1'b0}};
      lpend_valid_reg <= 2'b00;
    end else if (refetch_ld) begin
      rd_lq_reg       <= cons_lq_reg + {{(LQP - 2) {1'b0}}, loads_taken};
      cons_lq_reg     <= cons_lq_reg + {{(LQP - 2) {1'b0}}, loads_taken};
      lbuf_valid_reg  <= {LBUF_N{1'b0}};
      lpend_valid_reg <= 2'b00;
    end else begin
      rd_lq_reg <= rd_lq_reg + {{(LQP - 1) {1'b0}}, lq_issue0} + {{(LQP - 1) {1'b0}}, lq_issue1};
      cons_lq_reg <= cons_lq_reg + {{(LQP - 2) {1'b0}}, loads_taken};
      lpend_valid_reg <= m_lqv_rd_en;
      for (valid_slot = 0; valid_slot < 2; valid_slot = valid_slot + 1) begin
        if (lpend_valid_reg[valid_slot]) begin
          lbuf_valid_reg[lpend_slot_reg[LBUF_W*valid_slot+:LBUF_W]] <= 1'b1;
        end
      end
      if (take_l0) lbuf_valid_reg[l0_slot] <= 1'b0;
      if (take_l1) lbuf_valid_reg[l1_slot] <= 1'b0;
    end
  end

  integer data_slot;
  always @(posedge clk) begin
    lpend_slot_reg[0+:LBUF_W] <= m_lqv_rd_idx[0+:LBUF_W];
    lpend_slot_reg[LBUF_W+:LBUF_W] <= m_lqv_rd_idx[LQI+:LBUF_W];
    lpend_ptr_reg[0+:LQP] <= rd_bank ? rd_lq_next1 : rd_lq_reg;
    lpend_ptr_reg[LQP+:LQP] <= rd_bank ? rd_lq_reg : rd_lq_next1;
    for (data_slot = 0; data_slot < 2; data_slot = data_slot + 1) begin
      if (lpend_valid_reg[data_slot]) begin
        lbuf_reg[lpend_slot_reg[LBUF_W*data_slot+:LBUF_W]] <= bank_rec[data_slot*LREC+:LREC];
      end
    end
  end

  // Advance the store stream
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ssn_reg      <= {{(SSN - 1) {1'b0}}, 1'b1};
      cons_ssn_reg    <= {{(SSN - 1) {1'b0}}, 1'b1};
      sbuf_valid_reg  <= {SBUF_N{1'b0}};
      spend_valid_reg <= 1'b0;
      half_done_reg   <= 1'b0;
    end else if (restart) begin
      rd_ssn_reg      <= restart_ssn;
      cons_ssn_reg    <= restart_ssn;
      sbuf_valid_reg  <= {SBUF_N{1'b0}};
      spend_valid_reg <= 1'b0;
      half_done_reg   <= 1'b0;
    end else if (refetch_st) begin
      rd_ssn_reg      <= cons_ssn_reg;
      sbuf_valid_reg  <= {SBUF_N{1'b0}};
      spend_valid_reg <= 1'b0;
    end else begin
      rd_ssn_reg <= rd_ssn_reg + {{(SSN - 1) {1'b0}}, sq_issue};
      spend_valid_reg <= sq_issue;
      if (spend_valid_reg) sbuf_valid_reg[spend_ssn_reg[SBUF_W-1:0]] <= 1'b1;
      if (take_s) begin
        sbuf_valid_reg[s_slot] <= 1'b0;
        cons_ssn_reg <= cons_ssn_reg + 1'b1;
        half_done_reg <= 1'b0;
      end else if (s_half) begin
        half_done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    spend_ssn_reg <= rd_ssn_reg;
    if (spend_valid_reg) sbuf_reg[spend_ssn_reg[SBUF_W-1:0]] <= sq_rec;
  end

  assign cons_lq   = cons_lq_reg;
  assign cons_ssn  = cons_ssn_reg;
  assign half_done = half_done_reg;

endmodule
