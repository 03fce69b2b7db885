// In-order verification and commit

`include "bsk_defines.vh"

module bsk_verify (
    input wire clk,
    input wire rst_n,

    // Tracker state
    input wire [`BSK_LQ_PTR_W-1:0] lq_tail,
    input wire [`BSK_LQ_PTR_W-1:0] lq_commit,
    input wire [   `BSK_SSN_W-1:0] ssn_dispatch,
    input wire [   `BSK_SSN_W-1:0] ssn_verify,
    input wire [   `BSK_SSN_W-1:0] ssn_complete,

    // Horizon
    input wire                     s_hzn_valid,
    input wire [`BSK_LQ_PTR_W-1:0] s_hzn_lq_ptr,
    input wire [   `BSK_SSN_W-1:0] s_hzn_ssn,

    // Rollback broadcast
    // Every rollback restarts verification from the commit point. The squash
    // range matters only to a re-execution and a held request.
    input wire                     rb_valid,
    input wire [`BSK_LQ_PTR_W-1:0] rb_lq_ptr,
    input wire [`BSK_LQ_PTR_W-1:0] rb_old_lq_ptr,
    input wire [   `BSK_SSN_W-1:0] rb_ssn,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                     ckpt_rb_valid,
    input wire [  `BSK_CKPT_W-1:0] ckpt_rb_id,
    /* verilator lint_on UNUSEDSIGNAL */

    // Dispatch of LQ operations
    input wire [              `BSK_DISP_SLOTS-1:0] disp_lq_alloc,
    input wire [`BSK_DISP_SLOTS*`BSK_LQ_PTR_W-1:0] disp_lq_ptr,
    input wire [   `BSK_DISP_SLOTS*`BSK_SSN_W-1:0] disp_ssn_older,
    input wire [  `BSK_DISP_SLOTS*`BSK_CKPT_W-1:0] disp_ckpt,
    input wire [    `BSK_DISP_SLOTS*`BSK_OP_W-1:0] disp_op,
    // Only the FENCE sets of the aux field are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `BSK_DISP_SLOTS*`BSK_AUX_W-1:0] disp_aux,
    /* verilator lint_on UNUSEDSIGNAL */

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
    // Uncached loads arrive with status DEFER, which marks them as performed at commit.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                1:0] m_lqv_uncached,
    /* verilator lint_on UNUSEDSIGNAL */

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

    // SSBF
    output wire [                   1:0] m_ssbf_rd_valid,
    output wire [     2*`BSK_GRAN_W-1:0] m_ssbf_rd_gran,
    output wire [2*`BSK_SSBF_MASK_W-1:0] m_ssbf_rd_mask,
    input  wire [      2*`BSK_SSN_W-1:0] m_ssbf_rd_ssn,
    input  wire [      2*`BSK_EVT_W-1:0] m_ssbf_rd_evt,
    input  wire [                   1:0] m_ssbf_rd_store,
    output wire                          m_ssbf_gw_valid,
    output wire [       `BSK_GRAN_W-1:0] m_ssbf_gw_gran,
    output wire [  `BSK_SSBF_MASK_W-1:0] m_ssbf_gw_mask,
    output wire [        `BSK_SSN_W-1:0] m_ssbf_gw_ssn,

    // Re-execution, one per load pipe
    output wire [                1:0] m_rx_valid,
    input  wire [                1:0] m_rx_ready,
    output wire [2*`BSK_LQ_IDX_W-1:0] m_rx_lq_idx,
    output wire [  2*`BSK_SIZE_W-1:0] m_rx_size,
    output wire [                1:0] m_rx_signed,
    output wire [    2*`BSK_PA_W-1:0] m_rx_paddr,
    output wire [    2*`BSK_PA_W-1:0] m_rx_paddr2,
    output wire [                1:0] m_rx_split,
    output wire [    2*`BSK_XLEN-1:0] m_rx_value,
    input  wire [                1:0] s_rxr_valid,
    input  wire [2*`BSK_LQ_IDX_W-1:0] s_rxr_lq_idx,
    input  wire [    2*`BSK_RX_W-1:0] s_rxr_status,
    input  wire [  2*`BSK_WAKE_W-1:0] s_rxr_wake,
    input  wire [  2*`BSK_MSHR_W-1:0] s_rxr_mshr,
    // The pipe writes the new value into the LQ itself.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    2*`BSK_XLEN-1:0] s_rxr_value,
    /* verilator lint_on UNUSEDSIGNAL */

    // Wake broadcasts
    input wire                   wake_fill_valid,
    input wire [`BSK_MSHR_W-1:0] wake_fill_mshr,
    input wire                   wake_mshr_free,

    // Predictor training
    output wire                  m_train_valid,
    output wire [`BSK_PCH_W-1:0] m_train_pc,
    output wire [`BSK_SSN_W-1:0] m_train_ssn_older,
    output wire [`BSK_SSN_W-1:0] m_train_ssn,

    // Atomics unit
    output wire                       at_start,
    output wire [  `BSK_LQ_PTR_W-1:0] at_start_ptr,
    output wire [      `BSK_OP_W-1:0] at_start_op,
    output wire [    `BSK_SIZE_W-1:0] at_start_size,
    output wire                       at_start_signed,
    output wire [`BSK_AMO_FUNC_W-1:0] at_start_func,
    output wire [    `BSK_CKPT_W-1:0] at_start_ckpt,
    output wire [     `BSK_SSN_W-1:0] at_start_ssn_older,
    output wire [      `BSK_PA_W-1:0] at_start_paddr,
    output wire [      `BSK_XLEN-1:0] at_start_va,
    input  wire                       at_busy,
    input  wire                       at_commit,
    input  wire                       at_commit_store,
    input  wire                       at_performed,
    input  wire                       at_stamp_valid,
    input  wire [    `BSK_GRAN_W-1:0] at_stamp_gran,
    input  wire [     `BSK_SSN_W-1:0] at_stamp_ssn,
    input  wire                       at_rbq_valid,
    input  wire [     `BSK_RBQ_W-1:0] at_rbq_kind,
    input  wire [    `BSK_CKPT_W-1:0] at_rbq_ckpt,
    input  wire [  `BSK_LQ_PTR_W-1:0] at_rbq_lq_ptr,
    input  wire [     `BSK_SSN_W-1:0] at_rbq_ssn,
    input  wire [   `BSK_CAUSE_W-1:0] at_rbq_cause,
    input  wire [      `BSK_XLEN-1:0] at_rbq_tval,
    output wire                       lr_commit,
    output wire [    `BSK_LINE_W-1:0] lr_line,

    // Commit advance
    output wire [1:0] ld_commit_n,
    output wire       st_commit,
    output wire       performed,

    // Rollback request
    output wire                     m_rbq_valid,
    output wire [   `BSK_RBQ_W-1:0] m_rbq_kind,
    output wire [  `BSK_CKPT_W-1:0] m_rbq_ckpt,
    output wire [`BSK_LQ_PTR_W-1:0] m_rbq_lq_ptr,
    output wire [   `BSK_SSN_W-1:0] m_rbq_ssn,
    output wire [ `BSK_CAUSE_W-1:0] m_rbq_cause,
    output wire [    `BSK_XLEN-1:0] m_rbq_tval,

    // Events
    output wire rx_started,
    output wire mismatch,

    // Mode change hold and SPLIT
    input  wire                   mode_hold,
    output wire                   wait_valid,
    output wire                   wait_complete,
    output wire                   wait_load,
    output wire [ `BSK_SSN_W-1:0] wait_ssn_older,
    output wire [`BSK_CKPT_W-1:0] wait_ckpt,
    input  wire                   split_req
);

  localparam integer SSN = `BSK_SSN_W;
  localparam integer EVT = `BSK_EVT_W;
  localparam integer LQP = `BSK_LQ_PTR_W;
  localparam integer PA = `BSK_PA_W;
  localparam integer XLEN = `BSK_XLEN;
  localparam integer OPW = `BSK_OP_W;
  localparam integer PCH = `BSK_PCH_W;
  localparam integer CKW = `BSK_CKPT_W;
  localparam integer CAW = `BSK_CAUSE_W;
  localparam integer SZW = `BSK_SIZE_W;

  // Record layouts
  localparam integer R_CLASS = `BSK_VREC_CLASS;
  localparam integer R_PTR = `BSK_VREC_PTR;
  localparam integer R_OLDER = `BSK_VREC_OLDER;
  localparam integer R_NVUL_SSN = `BSK_VREC_NVUL_SSN;
  localparam integer R_NVUL_EVT = `BSK_VREC_NVUL_EVT;
  localparam integer R_SPLIT = `BSK_VREC_SPLIT;
  localparam integer R_CKPT = `BSK_VREC_CKPT;
  localparam integer R_PC = `BSK_VREC_PC;
  localparam integer R_SIZE = `BSK_VREC_SIZE;
  localparam integer R_SIGNED = `BSK_VREC_SIGNED;
  localparam integer R_PADDR = `BSK_VREC_PADDR;
  localparam integer R_PADDR2 = `BSK_VREC_PADDR2;
  localparam integer R_VALUE = `BSK_VREC_VALUE;
  localparam integer R_CAUSE = `BSK_VREC_CAUSE;
  localparam integer R_OP = `BSK_VREC_OP;
  localparam integer R_AUX = `BSK_VREC_AUX;
  localparam integer LREC = `BSK_VREC_W;
  localparam integer S_CLASS = `BSK_VSREC_CLASS;
  localparam integer S_SSN = `BSK_VSREC_SSN;
  localparam integer S_CKPT = `BSK_VSREC_CKPT;
  localparam integer S_CAUSE = `BSK_VSREC_CAUSE;
  localparam integer S_TVAL = `BSK_VSREC_TVAL;
  localparam integer SREC = `BSK_VSREC_W;

  // Store fields carried to the decision
  localparam integer D_CLASS = 0;
  localparam integer D_SSN = D_CLASS + `BSK_VST_W;
  localparam integer D_CKPT = D_SSN + SSN;
  localparam integer D_CAUSE = D_CKPT + CKW;
  localparam integer D_TVAL = D_CAUSE + CAW;
  localparam integer DREC = D_TVAL + XLEN;

  localparam integer VLDW = `BSK_VLD_W;
  localparam integer VSTW = `BSK_VST_W;
  localparam integer LINE_LSB = `BSK_PA_LINE_LSB;

  // Horizon, held
  reg [LQP-1:0] hzn_lq_reg;
  reg [SSN-1:0] hzn_ssn_reg;

  // Stop after a fault marker until the decision raises it
  reg halt_reg;

  // Pipeline to the stamp return: P1 one cycle after consume, P2 two
  reg p1_valid_reg;
  reg [1:0] p1_ld_valid_reg;
  reg [2*LREC-1:0] p1_ld_rec_reg;
  reg p1_st_valid_reg;
  reg [1:0] p1_st_pos_reg;
  reg [DREC-1:0] p1_st_rec_reg;
  reg [LQP-1:0] p1_st_lq_reg;

  reg p2_valid_reg;
  reg [1:0] p2_ld_valid_reg;
  reg [2*LREC-1:0] p2_ld_rec_reg;
  reg p2_st_valid_reg;
  reg [1:0] p2_st_pos_reg;
  reg [DREC-1:0] p2_st_rec_reg;
  reg [LQP-1:0] p2_st_lq_reg;

  // Hold younger loads behind an LR with aq until the LR has been decided
  reg acquire_reg;
  reg p1_acquire_reg;
  reg p2_acquire_reg;

  wire rx_active;
  wire running = !m_rbq_valid && !rx_active && !halt_reg && !at_busy && !acquire_reg && !mode_hold;

  // Read the LQ and SQ ahead of the consume point
  wire [LQP-1:0] cons_lq;
  wire [SSN-1:0] cons_ssn;
  wire half_done;
  wire l0_present;
  wire l1_present;
  wire s_present;
  wire [LREC-1:0] l0_rec;
  wire [LREC-1:0] l1_rec;
  wire [SREC-1:0] s_rec;
  wire restart;
  wire [LQP-1:0] restart_lq;
  wire [SSN-1:0] restart_ssn;
  wire take_l0;
  wire take_l1;
  wire take_s;
  wire s_half;
  wire refetch_ld;
  wire refetch_st;
  wire [1:0] loads_taken;

  bsk_verify_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .lq_tail(lq_tail),
      .ssn_dispatch(ssn_dispatch),
      .hzn_lq(hzn_lq_reg),
      .hzn_ssn(hzn_ssn_reg),
      .restart(restart),
      .restart_lq(restart_lq),
      .restart_ssn(restart_ssn),
      .refetch_ld(refetch_ld),
      .refetch_st(refetch_st),
      .take_l0(take_l0),
      .take_l1(take_l1),
      .take_s(take_s),
      .s_half(s_half),
      .loads_taken(loads_taken),
      .m_lqv_rd_en(m_lqv_rd_en),
      .m_lqv_rd_idx(m_lqv_rd_idx),
      .m_lqv_done(m_lqv_done),
      .m_lqv_op(m_lqv_op),
      .m_lqv_size(m_lqv_size),
      .m_lqv_signed(m_lqv_signed),
      .m_lqv_aux(m_lqv_aux),
      .m_lqv_pc(m_lqv_pc),
      .m_lqv_ckpt(m_lqv_ckpt),
      .m_lqv_ssn_older(m_lqv_ssn_older),
      .m_lqv_status(m_lqv_status),
      .m_lqv_paddr(m_lqv_paddr),
      .m_lqv_paddr2(m_lqv_paddr2),
      .m_lqv_split(m_lqv_split),
      .m_lqv_nvul_ssn(m_lqv_nvul_ssn),
      .m_lqv_nvul_evt(m_lqv_nvul_evt),
      .m_lqv_value(m_lqv_value),
      .m_lqv_cause(m_lqv_cause),
      .m_sqv_rd_en(m_sqv_rd_en),
      .m_sqv_rd_ssn(m_sqv_rd_ssn),
      .m_sqv_addr_valid(m_sqv_addr_valid),
      .m_sqv_data_valid(m_sqv_data_valid),
      .m_sqv_op(m_sqv_op),
      .m_sqv_size(m_sqv_size),
      .m_sqv_ckpt(m_sqv_ckpt),
      .m_sqv_paddr(m_sqv_paddr),
      .m_sqv_paddr2(m_sqv_paddr2),
      .m_sqv_split(m_sqv_split),
      .m_sqv_fault(m_sqv_fault),
      .m_sqv_cause(m_sqv_cause),
      .m_sqv_tval(m_sqv_tval),
      .cons_lq(cons_lq),
      .cons_ssn(cons_ssn),
      .half_done(half_done),
      .l0_present(l0_present),
      .l1_present(l1_present),
      .s_present(s_present),
      .l0_rec(l0_rec),
      .l1_rec(l1_rec),
      .s_rec(s_rec)
  );

  wire [VLDW-1:0] l0_class = l0_rec[R_CLASS+:VLDW];
  wire [VLDW-1:0] l1_class = l1_rec[R_CLASS+:VLDW];
  wire l0_release = (l0_rec[R_OP+:OPW] == `BSK_OP_LR) && l0_rec[R_AUX+`BSK_AUX_RL];
  wire l1_release = (l1_rec[R_OP+:OPW] == `BSK_OP_LR) && l1_rec[R_AUX+`BSK_AUX_RL];

  // Pick what goes this cycle and issue its SSBF accesses
  wire halt_taken;
  wire acquire_taken;
  wire [1:0] loads_before_s;

  bsk_verify_issue u_issue (
      .running(running),
      .cons_lq(cons_lq),
      .cons_ssn(cons_ssn),
      .hzn_lq(hzn_lq_reg),
      .hzn_ssn(hzn_ssn_reg),
      .lq_tail(lq_tail),
      .ssn_dispatch(ssn_dispatch),
      .ssn_complete(ssn_complete),
      .l0_present(l0_present),
      .l1_present(l1_present),
      .s_present(s_present),
      .half_done(half_done),
      .l0_rec(l0_rec),
      .l1_rec(l1_rec),
      .s_rec(s_rec),
      .take_l0(take_l0),
      .take_l1(take_l1),
      .take_s(take_s),
      .s_half(s_half),
      .refetch_ld(refetch_ld),
      .refetch_st(refetch_st),
      .halt_taken(halt_taken),
      .acquire_taken(acquire_taken),
      .loads_before_s(loads_before_s),
      .at_stamp_valid(at_stamp_valid),
      .at_stamp_gran(at_stamp_gran),
      .at_stamp_ssn(at_stamp_ssn),
      .m_ssbf_rd_valid(m_ssbf_rd_valid),
      .m_ssbf_rd_gran(m_ssbf_rd_gran),
      .m_ssbf_rd_mask(m_ssbf_rd_mask),
      .m_ssbf_gw_valid(m_ssbf_gw_valid),
      .m_ssbf_gw_gran(m_ssbf_gw_gran),
      .m_ssbf_gw_mask(m_ssbf_gw_mask),
      .m_ssbf_gw_ssn(m_ssbf_gw_ssn)
  );

  assign loads_taken = {1'b0, take_l0} + {1'b0, take_l1};

  // Decide commits on the returned stamps
  wire [LREC-1:0] d0_rec = p2_ld_rec_reg[0+:LREC];
  wire [LREC-1:0] d1_rec = p2_ld_rec_reg[LREC+:LREC];
  wire [VLDW-1:0] d0_class = d0_rec[R_CLASS+:VLDW];
  wire [VLDW-1:0] d1_class = d1_rec[R_CLASS+:VLDW];
  wire [1:0] decide_loads;
  wire decide_store;
  wire decide_rx;
  wire decide_rx_second;
  wire decide_fault;
  wire decide_perform;
  wire [1:0] fault_item;
  wire [SSN-1:0] rx_stamp_ssn;
  wire rx_stamp_store;

  bsk_verify_decide u_decide (
      .group_valid(p2_valid_reg),
      .rb_valid(rb_valid),
      .ld_valid(p2_ld_valid_reg),
      .d0_class(d0_class),
      .d0_split(d0_rec[R_SPLIT]),
      .d0_nvul_ssn(d0_rec[R_NVUL_SSN+:SSN]),
      .d0_nvul_evt(d0_rec[R_NVUL_EVT+:EVT]),
      .d1_class(d1_class),
      .d1_nvul_ssn(d1_rec[R_NVUL_SSN+:SSN]),
      .d1_nvul_evt(d1_rec[R_NVUL_EVT+:EVT]),
      .st_valid(p2_st_valid_reg),
      .st_pos(p2_st_pos_reg),
      .st_class(p2_st_rec_reg[D_CLASS+:VSTW]),
      .ssbf_ssn(m_ssbf_rd_ssn),
      .ssbf_evt(m_ssbf_rd_evt),
      .ssbf_store(m_ssbf_rd_store),
      .decide_loads(decide_loads),
      .decide_store(decide_store),
      .decide_rx(decide_rx),
      .decide_rx_second(decide_rx_second),
      .decide_fault(decide_fault),
      .decide_perform(decide_perform),
      .fault_item(fault_item),
      .rx_stamp_ssn(rx_stamp_ssn),
      .rx_stamp_store(rx_stamp_store)
  );

  // Hand a performed operation to the atomics unit
  // A performed operation ends its group, so it is the second load whenever
  // the group holds two. The record is chosen by that alone and not by the
  // stamp compare.
  wire [LREC-1:0] at_rec = p2_ld_valid_reg[1] ? d1_rec : d0_rec;
  assign at_start = decide_perform;
  assign at_start_ptr = at_rec[R_PTR+:LQP];
  assign at_start_op = at_rec[R_OP+:OPW];
  assign at_start_size = at_rec[R_SIZE+:SZW];
  assign at_start_signed = at_rec[R_SIGNED];
  assign at_start_func = at_rec[R_AUX+`BSK_AUX_AMO_FUNC_LSB+:`BSK_AMO_FUNC_W];
  assign at_start_ckpt = at_rec[R_CKPT+:CKW];
  assign at_start_ssn_older = at_rec[R_OLDER+:SSN];
  assign at_start_paddr = at_rec[R_PADDR+:PA];
  assign at_start_va = at_rec[R_VALUE+:XLEN];

  // Report a wait at the commit point
  wire rx_waiting;
  wire [LQP-1:0] rx_wait_ptr;
  wire [SSN-1:0] rx_wait_ssn_older;
  wire [CKW-1:0] rx_wait_ckpt;
  wire [LQP-1:0] wait_ptr;
  wire split_now;

  bsk_verify_wait u_wait (
      .clk(clk),
      .rst_n(rst_n),
      .rb_valid(rb_valid),
      .running(running),
      .rbq_valid(m_rbq_valid),
      .lq_commit(lq_commit),
      .ssn_verify(ssn_verify),
      .ssn_complete(ssn_complete),
      .cons_lq(cons_lq),
      .disp_lq_alloc(disp_lq_alloc),
      .disp_lq_ptr(disp_lq_ptr),
      .disp_ssn_older(disp_ssn_older),
      .disp_ckpt(disp_ckpt),
      .disp_op(disp_op),
      .disp_aux(disp_aux),
      .l0_present(l0_present),
      .take_l0(take_l0),
      .l0_class(l0_class),
      .l0_release(l0_release),
      .l0_ptr(l0_rec[R_PTR+:LQP]),
      .l0_ssn_older(l0_rec[R_OLDER+:SSN]),
      .l0_ckpt(l0_rec[R_CKPT+:CKW]),
      .l1_present(l1_present),
      .take_l1(take_l1),
      .l1_class(l1_class),
      .l1_release(l1_release),
      .l1_ptr(l1_rec[R_PTR+:LQP]),
      .l1_ssn_older(l1_rec[R_OLDER+:SSN]),
      .l1_ckpt(l1_rec[R_CKPT+:CKW]),
      .decide_perform(decide_perform),
      .at_ptr(at_rec[R_PTR+:LQP]),
      .at_ssn_older(at_rec[R_OLDER+:SSN]),
      .at_ckpt(at_rec[R_CKPT+:CKW]),
      .at_busy(at_busy),
      .at_performed(at_performed),
      .rx_waiting(rx_waiting),
      .rx_wait_ptr(rx_wait_ptr),
      .rx_wait_ssn_older(rx_wait_ssn_older),
      .rx_wait_ckpt(rx_wait_ckpt),
      .wait_valid(wait_valid),
      .wait_complete(wait_complete),
      .wait_load(wait_load),
      .wait_ssn_older(wait_ssn_older),
      .wait_ckpt(wait_ckpt),
      .wait_ptr(wait_ptr),
      .split_req(split_req),
      .split_now(split_now)
  );

  // Re-execute, train and request rollbacks
  wire rx_commit;
  wire fault_second = fault_item == `BSK_VITEM_L1;
  wire fault_store = (fault_item == `BSK_VITEM_S);
  wire [LREC-1:0] rx_rec = decide_rx_second ? d1_rec : d0_rec;

  // Take a rollback request of the atomics unit as a fault of this pipe
  wire request = decide_fault || at_rbq_valid;
  wire [CKW-1:0] request_ckpt = at_rbq_valid ? at_rbq_ckpt :
      fault_store ? p2_st_rec_reg[D_CKPT+:CKW] :
      fault_second ? d1_rec[R_CKPT+:CKW] : d0_rec[R_CKPT+:CKW];
  wire [LQP-1:0] request_ptr = at_rbq_valid ? at_rbq_lq_ptr :
      fault_store ? p2_st_lq_reg :
      fault_second ? d1_rec[R_PTR+:LQP] : d0_rec[R_PTR+:LQP];
  wire [SSN-1:0] request_ssn_older = at_rbq_valid ? at_rbq_ssn :
      fault_store ? p2_st_rec_reg[D_SSN+:SSN] - 1'b1 :
      fault_second ? d1_rec[R_OLDER+:SSN] : d0_rec[R_OLDER+:SSN];
  wire [CAW-1:0] request_cause = at_rbq_valid ? at_rbq_cause :
      fault_store ? p2_st_rec_reg[D_CAUSE+:CAW] :
      fault_second ? d1_rec[R_CAUSE+:CAW] : d0_rec[R_CAUSE+:CAW];
  wire [XLEN-1:0] request_tval = at_rbq_valid ? at_rbq_tval :
      fault_store ? p2_st_rec_reg[D_TVAL+:XLEN] :
      fault_second ? d1_rec[R_VALUE+:XLEN] : d0_rec[R_VALUE+:XLEN];
  wire [`BSK_RBQ_W-1:0] request_kind = at_rbq_valid ? at_rbq_kind : `BSK_RBQ_FAULT;

  bsk_verify_rx u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .rb_valid(rb_valid),
      .rb_lq_ptr(rb_lq_ptr),
      .rb_old_lq_ptr(rb_old_lq_ptr),
      .rb_ssn(rb_ssn),
      .ssn_complete(ssn_complete),
      .start(decide_rx),
      .start_ptr(rx_rec[R_PTR+:LQP]),
      .start_ssn_older(rx_rec[R_OLDER+:SSN]),
      .start_ckpt(rx_rec[R_CKPT+:CKW]),
      .start_pc(rx_rec[R_PC+:PCH]),
      .start_size(rx_rec[R_SIZE+:SZW]),
      .start_signed(rx_rec[R_SIGNED]),
      .start_paddr(rx_rec[R_PADDR+:PA]),
      .start_paddr2(rx_rec[R_PADDR2+:PA]),
      .start_split(rx_rec[R_SPLIT]),
      .start_value(rx_rec[R_VALUE+:XLEN]),
      .start_stamp_ssn(rx_stamp_ssn),
      .start_stamp_store(rx_stamp_store),
      .fault(request),
      .fault_kind(request_kind),
      .fault_ckpt(request_ckpt),
      .fault_ptr(request_ptr),
      .fault_ssn_older(request_ssn_older),
      .fault_cause(request_cause),
      .fault_tval(request_tval),
      .split(split_now),
      .split_ckpt(wait_ckpt),
      .split_ptr(wait_ptr),
      .split_ssn_older(wait_ssn_older),
      .waiting(rx_waiting),
      .wait_ptr(rx_wait_ptr),
      .wait_ssn_older(rx_wait_ssn_older),
      .wait_ckpt(rx_wait_ckpt),
      .m_rx_valid(m_rx_valid),
      .m_rx_ready(m_rx_ready),
      .m_rx_lq_idx(m_rx_lq_idx),
      .m_rx_size(m_rx_size),
      .m_rx_signed(m_rx_signed),
      .m_rx_paddr(m_rx_paddr),
      .m_rx_paddr2(m_rx_paddr2),
      .m_rx_split(m_rx_split),
      .m_rx_value(m_rx_value),
      .s_rxr_valid(s_rxr_valid),
      .s_rxr_lq_idx(s_rxr_lq_idx),
      .s_rxr_status(s_rxr_status),
      .s_rxr_wake(s_rxr_wake),
      .s_rxr_mshr(s_rxr_mshr),
      .wake_fill_valid(wake_fill_valid),
      .wake_fill_mshr(wake_fill_mshr),
      .wake_mshr_free(wake_mshr_free),
      .m_train_valid(m_train_valid),
      .m_train_pc(m_train_pc),
      .m_train_ssn_older(m_train_ssn_older),
      .m_train_ssn(m_train_ssn),
      .m_rbq_valid(m_rbq_valid),
      .m_rbq_kind(m_rbq_kind),
      .m_rbq_ckpt(m_rbq_ckpt),
      .m_rbq_lq_ptr(m_rbq_lq_ptr),
      .m_rbq_ssn(m_rbq_ssn),
      .m_rbq_cause(m_rbq_cause),
      .m_rbq_tval(m_rbq_tval),
      .active(rx_active),
      .commit(rx_commit),
      .rx_started(rx_started),
      .mismatch(mismatch)
  );

  // Drive the commit outputs
  assign ld_commit_n = (rx_commit || at_commit) ? 2'd1 : decide_loads;
  assign st_commit   = decide_store || at_commit_store;
  assign performed   = at_performed;

  // Set the reservation for the youngest LR that commits
  wire d0_lr = d0_rec[R_OP+:OPW] == `BSK_OP_LR;
  wire d1_lr = d1_rec[R_OP+:OPW] == `BSK_OP_LR;
  wire decide_lr0 = (decide_loads != 2'd0) && d0_lr;
  wire decide_lr1 = (decide_loads == 2'd2) && d1_lr;
  reg rx_lr_reg;
  reg [`BSK_LINE_W-1:0] rx_line_reg;

  always @(posedge clk) begin
    if (decide_rx) begin
      rx_lr_reg   <= rx_rec[R_OP+:OPW] == `BSK_OP_LR;
      rx_line_reg <= rx_rec[R_PADDR+LINE_LSB+:`BSK_LINE_W];
    end
  end

  assign lr_commit = decide_lr0 || decide_lr1 || (rx_commit && rx_lr_reg);
  assign lr_line = rx_commit ? rx_line_reg :
      decide_lr1 ? d1_rec[R_PADDR+LINE_LSB+:`BSK_LINE_W] : d0_rec[R_PADDR+LINE_LSB+:`BSK_LINE_W];

  // Restart from the commit point that follows this cycle's commits
  assign restart = rb_valid || decide_rx || decide_fault || rx_commit || decide_perform ||
      at_commit || at_rbq_valid;
  assign restart_lq = lq_commit + {{(LQP - 2) {1'b0}}, ld_commit_n};
  assign restart_ssn = ssn_verify + {{(SSN - 1) {1'b0}}, st_commit} + 1'b1;
  wire consume_ok = !restart;

  // Hold the horizon
  always @(posedge clk) begin
    if (!rst_n) begin
      hzn_lq_reg  <= {LQP{1'b0}};
      hzn_ssn_reg <= {SSN{1'b0}};
    end else if (rb_valid) begin
      hzn_lq_reg  <= lq_commit;
      hzn_ssn_reg <= ssn_verify;
    end else if (s_hzn_valid) begin
      hzn_lq_reg  <= s_hzn_lq_ptr;
      hzn_ssn_reg <= s_hzn_ssn;
    end
  end

  // Halt behind a fault or a performed operation
  always @(posedge clk) begin
    if (!rst_n || restart) halt_reg <= 1'b0;
    else if (halt_taken) halt_reg <= 1'b1;
  end

  // Hold behind an LR with aq until its group is decided
  always @(posedge clk) begin
    if (!rst_n || restart || p2_acquire_reg) acquire_reg <= 1'b0;
    else if (acquire_taken && consume_ok) acquire_reg <= 1'b1;
  end

  // Carry each group to the stamp return
  always @(posedge clk) begin
    if (!rst_n || restart) begin
      p1_valid_reg   <= 1'b0;
      p2_valid_reg   <= 1'b0;
      p1_acquire_reg <= 1'b0;
      p2_acquire_reg <= 1'b0;
    end else begin
      p1_valid_reg   <= consume_ok && (take_l0 || take_s);
      p2_valid_reg   <= p1_valid_reg;
      p1_acquire_reg <= consume_ok && acquire_taken;
      p2_acquire_reg <= p1_acquire_reg;
    end
  end

  always @(posedge clk) begin
    p1_ld_valid_reg <= {take_l1, take_l0};
    p1_ld_rec_reg <= {l1_rec, l0_rec};
    p1_st_valid_reg <= take_s;
    p1_st_pos_reg <= take_s ? loads_before_s : 2'd3;
    p1_st_rec_reg <= {
      s_rec[S_TVAL+:XLEN],
      s_rec[S_CAUSE+:CAW],
      s_rec[S_CKPT+:CKW],
      s_rec[S_SSN+:SSN],
      s_rec[S_CLASS+:VSTW]
    };
    p1_st_lq_reg <= cons_lq + {{(LQP - 2) {1'b0}}, loads_before_s};

    p2_ld_valid_reg <= p1_ld_valid_reg;
    p2_ld_rec_reg <= p1_ld_rec_reg;
    p2_st_valid_reg <= p1_st_valid_reg;
    p2_st_pos_reg <= p1_st_pos_reg;
    p2_st_rec_reg <= p1_st_rec_reg;
    p2_st_lq_reg <= p1_st_lq_reg;
  end

endmodule
