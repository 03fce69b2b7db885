// Gate-level reset and replay testbench

`timescale 1ns / 10ps
`include "bsk_defines.vh"
`include "bsk_gls_ports.vh"

module bsk_gls_unpack #(
    parameter WIDTH = 1
) (
    input wire [WIDTH-1:0] packed_outputs,
    output wire s_disp_ready,
    output wire s_disp_ckpt_full,
    output wire [`BSK_DISP_SLOTS*`BSK_LQ_PTR_W-1:0] s_disp_lq_ptr,
    output wire [`BSK_DISP_SLOTS*`BSK_SSN_W-1:0] s_disp_ssn,
    output wire [`BSK_DISP_SLOTS*`BSK_SSN_W-1:0] s_disp_ssn_older,
    output wire [`BSK_DISP_SLOTS-1:0] s_disp_silent,
    output wire [`BSK_CKPT_W-1:0] s_disp_ckpt_id,
    output wire [`BSK_DISP_SLOTS-1:0] m_pred_valid,
    output wire [`BSK_DISP_SLOTS-1:0] m_pred_hit,
    output wire [`BSK_DISP_SLOTS*`BSK_SSN_W-1:0] m_pred_ssn,
    output wire [1:0] s_ld_ready,
    output wire [1:0] m_ldr_valid,
    output wire [2*`BSK_LQ_IDX_W-1:0] m_ldr_lq_idx,
    output wire [2*`BSK_RES_W-1:0] m_ldr_status,
    output wire [2*`BSK_XLEN-1:0] m_ldr_data,
    output wire [2*`BSK_CAUSE_W-1:0] m_ldr_cause,
    output wire [2*`BSK_WAKE_W-1:0] m_ldr_wake,
    output wire [2*`BSK_SSN_W-1:0] m_ldr_wake_arg,
    output wire s_sta_ready,
    output wire s_std_ready,
    output wire [1:0] m_wake_st_valid,
    output wire [2*`BSK_SSN_W-1:0] m_wake_st_ssn,
    output wire m_wake_fill_valid,
    output wire [`BSK_MSHR_W-1:0] m_wake_fill_mshr,
    output wire m_wake_tlb,
    output wire m_wake_mshr_free,
    output wire [1:0] m_rpl_valid,
    output wire [2*`BSK_LQ_IDX_W-1:0] m_rpl_lq_idx,
    output wire [2*`BSK_XLEN-1:0] m_rpl_data,
    output wire [`BSK_LQ_PTR_W-1:0] m_cmt_lq_ptr,
    output wire [`BSK_SSN_W-1:0] m_cmt_ssn_verify,
    output wire [`BSK_SSN_W-1:0] m_cmt_ssn_complete,
    output wire m_cmt_performed,
    output wire m_rbq_valid,
    output wire [`BSK_RBQ_W-1:0] m_rbq_kind,
    output wire [`BSK_CKPT_W-1:0] m_rbq_ckpt,
    output wire [`BSK_LQ_PTR_W-1:0] m_rbq_lq_ptr,
    output wire [`BSK_SSN_W-1:0] m_rbq_ssn,
    output wire [`BSK_CAUSE_W-1:0] m_rbq_cause,
    output wire [`BSK_XLEN-1:0] m_rbq_tval,
    output wire m_walk_valid,
    output wire [`BSK_VPN_W-1:0] m_walk_vpn,
    output wire [`BSK_ASID_W-1:0] m_walk_asid,
    output wire s_csr_ready,
    output wire s_csr_rvalid,
    output wire [`BSK_XLEN-1:0] s_csr_rdata,
    output wire s_csr_error,
    output wire m_creq_valid,
    output wire [`BSK_CREQ_W-1:0] m_creq_op,
    output wire [`BSK_CL_ID_W-1:0] m_creq_id,
    output wire [`BSK_PA_W-1:0] m_creq_addr,
    output wire [`BSK_SIZE_W-1:0] m_creq_size,
    output wire [`BSK_XLEN-1:0] m_creq_data,
    output wire [7:0] m_creq_mask,
    output wire s_csnp_ready,
    output wire m_cwb_valid,
    output wire [`BSK_CWB_W-1:0] m_cwb_op,
    output wire [`BSK_WB_ID_W-1:0] m_cwb_id,
    output wire [`BSK_PA_W-1:0] m_cwb_addr,
    output wire m_cwb_beat,
    output wire [`BSK_BEAT_W-1:0] m_cwb_data,
    output wire m_err_irq
);

  assign `BSK_GLS_OUTPUTS = packed_outputs;

endmodule

module tb_gls;

  localparam TRACE_MAX = 65536;
  localparam HALF_PERIOD = 5;

  reg clk;
  reg rst_n;
  reg [`BSK_DISP_SLOTS-1:0] s_disp_valid;
  reg [`BSK_DISP_SLOTS*`BSK_OP_W-1:0] s_disp_op;
  reg [`BSK_DISP_SLOTS*`BSK_SIZE_W-1:0] s_disp_size;
  reg [`BSK_DISP_SLOTS-1:0] s_disp_signed;
  reg [`BSK_DISP_SLOTS*`BSK_AUX_W-1:0] s_disp_aux;
  reg [`BSK_DISP_SLOTS*`BSK_PC_W-1:0] s_disp_pc;
  reg s_disp_ckpt_valid;
  reg [`BSK_SLOT_W-1:0] s_disp_ckpt_slot;
  wire s_disp_ready;
  wire s_disp_ckpt_full;
  wire [`BSK_DISP_SLOTS*`BSK_LQ_PTR_W-1:0] s_disp_lq_ptr;
  wire [`BSK_DISP_SLOTS*`BSK_SSN_W-1:0] s_disp_ssn;
  wire [`BSK_DISP_SLOTS*`BSK_SSN_W-1:0] s_disp_ssn_older;
  wire [`BSK_DISP_SLOTS-1:0] s_disp_silent;
  wire [`BSK_CKPT_W-1:0] s_disp_ckpt_id;
  wire [`BSK_DISP_SLOTS-1:0] m_pred_valid;
  wire [`BSK_DISP_SLOTS-1:0] m_pred_hit;
  wire [`BSK_DISP_SLOTS*`BSK_SSN_W-1:0] m_pred_ssn;
  reg [1:0] s_ld_valid;
  wire [1:0] s_ld_ready;
  reg [2*`BSK_LQ_IDX_W-1:0] s_ld_lq_idx;
  reg [2*`BSK_OP_W-1:0] s_ld_op;
  reg [2*`BSK_SIZE_W-1:0] s_ld_size;
  reg [1:0] s_ld_signed;
  reg [2*`BSK_SSN_W-1:0] s_ld_ssn_older;
  reg [1:0] s_ld_pred_hit;
  reg [2*`BSK_SSN_W-1:0] s_ld_pred_ssn;
  reg [2*`BSK_VA_W-1:0] s_ld_base;
  reg [2*`BSK_IMM_W-1:0] s_ld_imm;
  reg [2*`BSK_ASID_W-1:0] s_ld_asid;
  wire [1:0] m_ldr_valid;
  wire [2*`BSK_LQ_IDX_W-1:0] m_ldr_lq_idx;
  wire [2*`BSK_RES_W-1:0] m_ldr_status;
  wire [2*`BSK_XLEN-1:0] m_ldr_data;
  wire [2*`BSK_CAUSE_W-1:0] m_ldr_cause;
  wire [2*`BSK_WAKE_W-1:0] m_ldr_wake;
  wire [2*`BSK_SSN_W-1:0] m_ldr_wake_arg;
  reg s_sta_valid;
  wire s_sta_ready;
  reg [`BSK_SSN_W-1:0] s_sta_ssn;
  reg [`BSK_SIZE_W-1:0] s_sta_size;
  reg [`BSK_VA_W-1:0] s_sta_base;
  reg [`BSK_IMM_W-1:0] s_sta_imm;
  reg s_std_valid;
  wire s_std_ready;
  reg [`BSK_SSN_W-1:0] s_std_ssn;
  reg [`BSK_XLEN-1:0] s_std_data;
  wire [1:0] m_wake_st_valid;
  wire [2*`BSK_SSN_W-1:0] m_wake_st_ssn;
  wire m_wake_fill_valid;
  wire [`BSK_MSHR_W-1:0] m_wake_fill_mshr;
  wire m_wake_tlb;
  wire m_wake_mshr_free;
  wire [1:0] m_rpl_valid;
  wire [2*`BSK_LQ_IDX_W-1:0] m_rpl_lq_idx;
  wire [2*`BSK_XLEN-1:0] m_rpl_data;
  reg s_ckpt_rb_valid;
  reg [`BSK_CKPT_W-1:0] s_ckpt_rb_id;
  reg s_ckpt_retire;
  reg s_hzn_valid;
  reg [`BSK_LQ_PTR_W-1:0] s_hzn_lq_ptr;
  reg [`BSK_SSN_W-1:0] s_hzn_ssn;
  wire [`BSK_LQ_PTR_W-1:0] m_cmt_lq_ptr;
  wire [`BSK_SSN_W-1:0] m_cmt_ssn_verify;
  wire [`BSK_SSN_W-1:0] m_cmt_ssn_complete;
  wire m_cmt_performed;
  wire m_rbq_valid;
  wire [`BSK_RBQ_W-1:0] m_rbq_kind;
  wire [`BSK_CKPT_W-1:0] m_rbq_ckpt;
  wire [`BSK_LQ_PTR_W-1:0] m_rbq_lq_ptr;
  wire [`BSK_SSN_W-1:0] m_rbq_ssn;
  wire [`BSK_CAUSE_W-1:0] m_rbq_cause;
  wire [`BSK_XLEN-1:0] m_rbq_tval;
  reg [1:0] s_priv;
  reg [`BSK_XLEN-1:0] s_satp;
  reg s_mprv;
  reg [1:0] s_mpp;
  reg s_sum;
  reg s_mxr;
  reg [`BSK_PMP_N*8-1:0] s_pmpcfg;
  reg [`BSK_PMP_N*`BSK_PMP_ADDR_W-1:0] s_pmpaddr;
  wire m_walk_valid;
  reg m_walk_ready;
  wire [`BSK_VPN_W-1:0] m_walk_vpn;
  wire [`BSK_ASID_W-1:0] m_walk_asid;
  reg s_walkr_valid;
  reg [`BSK_XLEN-1:0] s_walkr_pte;
  reg [1:0] s_walkr_level;
  reg [1:0] s_walkr_fault;
  reg s_csr_valid;
  wire s_csr_ready;
  reg s_csr_write;
  reg [`BSK_CSR_ADDR_W-1:0] s_csr_addr;
  reg [`BSK_XLEN-1:0] s_csr_wdata;
  wire s_csr_rvalid;
  wire [`BSK_XLEN-1:0] s_csr_rdata;
  wire s_csr_error;
  wire m_creq_valid;
  reg m_creq_ready;
  wire [`BSK_CREQ_W-1:0] m_creq_op;
  wire [`BSK_CL_ID_W-1:0] m_creq_id;
  wire [`BSK_PA_W-1:0] m_creq_addr;
  wire [`BSK_SIZE_W-1:0] m_creq_size;
  wire [`BSK_XLEN-1:0] m_creq_data;
  wire [7:0] m_creq_mask;
  reg s_cresp_valid;
  reg [`BSK_CRSP_W-1:0] s_cresp_op;
  reg [`BSK_CL_ID_W-1:0] s_cresp_id;
  reg s_cresp_beat;
  reg [`BSK_GRANT_W-1:0] s_cresp_state;
  reg [`BSK_BEAT_W-1:0] s_cresp_data;
  reg s_csnp_valid;
  wire s_csnp_ready;
  reg [`BSK_CSNP_W-1:0] s_csnp_op;
  reg [`BSK_SNP_ID_W-1:0] s_csnp_id;
  reg [`BSK_PA_W-1:0] s_csnp_addr;
  wire m_cwb_valid;
  reg m_cwb_ready;
  wire [`BSK_CWB_W-1:0] m_cwb_op;
  wire [`BSK_WB_ID_W-1:0] m_cwb_id;
  wire [`BSK_PA_W-1:0] m_cwb_addr;
  wire m_cwb_beat;
  wire [`BSK_BEAT_W-1:0] m_cwb_data;
  wire m_err_irq;

  localparam IN_W = $bits(`BSK_GLS_INPUTS);
  localparam OUT_W = $bits(`BSK_GLS_OUTPUTS);
  localparam CONTROL_W = $bits(`BSK_GLS_CONTROL);

  reg [IN_W-1:0] trace_inputs[0:TRACE_MAX-1];
  reg [OUT_W-1:0] trace_outputs[0:TRACE_MAX-1];
  reg [OUT_W-1:0] expected_vector;
  wire [OUT_W-1:0] actual_vector = `BSK_GLS_OUTPUTS;
  wire [CONTROL_W-1:0] control_vector = `BSK_GLS_CONTROL;

  integer reset_cycles;
  integer idle_cycles;
  integer replay_cycles;
  integer trace_cycles;
  integer cycle;
  integer errors;
  integer checked;
  integer valid_cycles;
  integer field_lane;
  reg [1023:0] trace_dir;
  reg replay_phase;
  reg idle_only;

  bsk_lsu dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_disp_valid(s_disp_valid),
      .s_disp_op(s_disp_op),
      .s_disp_size(s_disp_size),
      .s_disp_signed(s_disp_signed),
      .s_disp_aux(s_disp_aux),
      .s_disp_pc(s_disp_pc),
      .s_disp_ckpt_valid(s_disp_ckpt_valid),
      .s_disp_ckpt_slot(s_disp_ckpt_slot),
      .s_disp_ready(s_disp_ready),
      .s_disp_ckpt_full(s_disp_ckpt_full),
      .s_disp_lq_ptr(s_disp_lq_ptr),
      .s_disp_ssn(s_disp_ssn),
      .s_disp_ssn_older(s_disp_ssn_older),
      .s_disp_silent(s_disp_silent),
      .s_disp_ckpt_id(s_disp_ckpt_id),
      .m_pred_valid(m_pred_valid),
      .m_pred_hit(m_pred_hit),
      .m_pred_ssn(m_pred_ssn),
      .s_ld_valid(s_ld_valid),
      .s_ld_ready(s_ld_ready),
      .s_ld_lq_idx(s_ld_lq_idx),
      .s_ld_op(s_ld_op),
      .s_ld_size(s_ld_size),
      .s_ld_signed(s_ld_signed),
      .s_ld_ssn_older(s_ld_ssn_older),
      .s_ld_pred_hit(s_ld_pred_hit),
      .s_ld_pred_ssn(s_ld_pred_ssn),
      .s_ld_base(s_ld_base),
      .s_ld_imm(s_ld_imm),
      .s_ld_asid(s_ld_asid),
      .m_ldr_valid(m_ldr_valid),
      .m_ldr_lq_idx(m_ldr_lq_idx),
      .m_ldr_status(m_ldr_status),
      .m_ldr_data(m_ldr_data),
      .m_ldr_cause(m_ldr_cause),
      .m_ldr_wake(m_ldr_wake),
      .m_ldr_wake_arg(m_ldr_wake_arg),
      .s_sta_valid(s_sta_valid),
      .s_sta_ready(s_sta_ready),
      .s_sta_ssn(s_sta_ssn),
      .s_sta_size(s_sta_size),
      .s_sta_base(s_sta_base),
      .s_sta_imm(s_sta_imm),
      .s_std_valid(s_std_valid),
      .s_std_ready(s_std_ready),
      .s_std_ssn(s_std_ssn),
      .s_std_data(s_std_data),
      .m_wake_st_valid(m_wake_st_valid),
      .m_wake_st_ssn(m_wake_st_ssn),
      .m_wake_fill_valid(m_wake_fill_valid),
      .m_wake_fill_mshr(m_wake_fill_mshr),
      .m_wake_tlb(m_wake_tlb),
      .m_wake_mshr_free(m_wake_mshr_free),
      .m_rpl_valid(m_rpl_valid),
      .m_rpl_lq_idx(m_rpl_lq_idx),
      .m_rpl_data(m_rpl_data),
      .s_ckpt_rb_valid(s_ckpt_rb_valid),
      .s_ckpt_rb_id(s_ckpt_rb_id),
      .s_ckpt_retire(s_ckpt_retire),
      .s_hzn_valid(s_hzn_valid),
      .s_hzn_lq_ptr(s_hzn_lq_ptr),
      .s_hzn_ssn(s_hzn_ssn),
      .m_cmt_lq_ptr(m_cmt_lq_ptr),
      .m_cmt_ssn_verify(m_cmt_ssn_verify),
      .m_cmt_ssn_complete(m_cmt_ssn_complete),
      .m_cmt_performed(m_cmt_performed),
      .m_rbq_valid(m_rbq_valid),
      .m_rbq_kind(m_rbq_kind),
      .m_rbq_ckpt(m_rbq_ckpt),
      .m_rbq_lq_ptr(m_rbq_lq_ptr),
      .m_rbq_ssn(m_rbq_ssn),
      .m_rbq_cause(m_rbq_cause),
      .m_rbq_tval(m_rbq_tval),
      .s_priv(s_priv),
      .s_satp(s_satp),
      .s_mprv(s_mprv),
      .s_mpp(s_mpp),
      .s_sum(s_sum),
      .s_mxr(s_mxr),
      .s_pmpcfg(s_pmpcfg),
      .s_pmpaddr(s_pmpaddr),
      .m_walk_valid(m_walk_valid),
      .m_walk_ready(m_walk_ready),
      .m_walk_vpn(m_walk_vpn),
      .m_walk_asid(m_walk_asid),
      .s_walkr_valid(s_walkr_valid),
      .s_walkr_pte(s_walkr_pte),
      .s_walkr_level(s_walkr_level),
      .s_walkr_fault(s_walkr_fault),
      .s_csr_valid(s_csr_valid),
      .s_csr_ready(s_csr_ready),
      .s_csr_write(s_csr_write),
      .s_csr_addr(s_csr_addr),
      .s_csr_wdata(s_csr_wdata),
      .s_csr_rvalid(s_csr_rvalid),
      .s_csr_rdata(s_csr_rdata),
      .s_csr_error(s_csr_error),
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
      .s_cresp_data(s_cresp_data),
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
      .m_err_irq(m_err_irq)
  );

  bsk_gls_unpack #(
      .WIDTH(OUT_W)
  ) u_actual (
      .packed_outputs(actual_vector)
  );

  bsk_gls_unpack #(
      .WIDTH(OUT_W)
  ) u_expected (
      .packed_outputs(expected_vector)
  );

  // Report one failed check and stop after a few
  task report_error(input [8*40-1:0] what, input [255:0] got, input [255:0] want);
    begin
      errors = errors + 1;
      if (field_lane >= 0) begin
        $display("[gls] cycle %0d: %0s lane %0d is %h, expected %h", cycle, what, field_lane, got,
                 want);
      end else begin
        $display("[gls] cycle %0d: %0s is %h, expected %h", cycle, what, got, want);
      end
      if (errors >= 20) begin
        $display("[gls] stopping after %0d errors", errors);
        $display("TEST FAILED");
        $finish;
      end
    end
  endtask

  // Check one field that its valid qualifies
  // A field of the replay is compared with the Verilator run of the same
  // netlist. In the idle phase it must only be known.
  task check_field(input [8*40-1:0] what, input qualified, input [255:0] got, input [255:0] want);
    begin
      if (qualified === 1'bx) begin
        report_error(what, got, want);
      end else if (qualified) begin
        checked = checked + 1;
        if (^got === 1'bx || (replay_phase && got !== want)) report_error(what, got, want);
      end
    end
  endtask

  // Check every output in the cycle before the edge
  task check_outputs;
    integer lane;
    begin
      check_field("s_disp_ready", 1'b1, s_disp_ready, u_expected.s_disp_ready);
      check_field("s_disp_ckpt_full", 1'b1, s_disp_ckpt_full, u_expected.s_disp_ckpt_full);
      check_field("m_pred_valid", 1'b1, m_pred_valid, u_expected.m_pred_valid);
      check_field("s_ld_ready", 1'b1, s_ld_ready, u_expected.s_ld_ready);
      check_field("m_ldr_valid", 1'b1, m_ldr_valid, u_expected.m_ldr_valid);
      check_field("s_sta_ready", 1'b1, s_sta_ready, u_expected.s_sta_ready);
      check_field("s_std_ready", 1'b1, s_std_ready, u_expected.s_std_ready);
      check_field("m_wake_st_valid", 1'b1, m_wake_st_valid, u_expected.m_wake_st_valid);
      check_field("m_wake_fill_valid", 1'b1, m_wake_fill_valid, u_expected.m_wake_fill_valid);
      check_field("m_wake_tlb", 1'b1, m_wake_tlb, u_expected.m_wake_tlb);
      check_field("m_wake_mshr_free", 1'b1, m_wake_mshr_free, u_expected.m_wake_mshr_free);
      check_field("m_rpl_valid", 1'b1, m_rpl_valid, u_expected.m_rpl_valid);
      check_field("m_cmt_lq_ptr", 1'b1, m_cmt_lq_ptr, u_expected.m_cmt_lq_ptr);
      check_field("m_cmt_ssn_verify", 1'b1, m_cmt_ssn_verify, u_expected.m_cmt_ssn_verify);
      check_field("m_cmt_ssn_complete", 1'b1, m_cmt_ssn_complete, u_expected.m_cmt_ssn_complete);
      check_field("m_cmt_performed", 1'b1, m_cmt_performed, u_expected.m_cmt_performed);
      check_field("m_rbq_valid", 1'b1, m_rbq_valid, u_expected.m_rbq_valid);
      check_field("m_walk_valid", 1'b1, m_walk_valid, u_expected.m_walk_valid);
      check_field("s_csr_ready", 1'b1, s_csr_ready, u_expected.s_csr_ready);
      check_field("s_csr_rvalid", 1'b1, s_csr_rvalid, u_expected.s_csr_rvalid);
      check_field("m_creq_valid", 1'b1, m_creq_valid, u_expected.m_creq_valid);
      check_field("s_csnp_ready", 1'b1, s_csnp_ready, u_expected.s_csnp_ready);
      check_field("m_cwb_valid", 1'b1, m_cwb_valid, u_expected.m_cwb_valid);
      check_field("m_err_irq", 1'b1, m_err_irq, u_expected.m_err_irq);

      // Dispatch answers
      for (lane = 0; lane < `BSK_DISP_SLOTS; lane = lane + 1) begin
        field_lane = lane;
        check_field("s_disp_lq_ptr", s_disp_valid[lane] && s_disp_ready,
                    s_disp_lq_ptr[lane*`BSK_LQ_PTR_W+:`BSK_LQ_PTR_W],
                    u_expected.s_disp_lq_ptr[lane*`BSK_LQ_PTR_W+:`BSK_LQ_PTR_W]);
        check_field("s_disp_ssn", s_disp_valid[lane] && s_disp_ready,
                    s_disp_ssn[lane*`BSK_SSN_W+:`BSK_SSN_W],
                    u_expected.s_disp_ssn[lane*`BSK_SSN_W+:`BSK_SSN_W]);
        check_field("s_disp_ssn_older", s_disp_valid[lane] && s_disp_ready,
                    s_disp_ssn_older[lane*`BSK_SSN_W+:`BSK_SSN_W],
                    u_expected.s_disp_ssn_older[lane*`BSK_SSN_W+:`BSK_SSN_W]);
        check_field("s_disp_silent", s_disp_valid[lane] && s_disp_ready, s_disp_silent[lane],
                    u_expected.s_disp_silent[lane]);
        check_field("m_pred_hit", m_pred_valid[lane], m_pred_hit[lane], u_expected.m_pred_hit[lane]);
        check_field("m_pred_ssn", m_pred_valid[lane] && m_pred_hit[lane],
                    m_pred_ssn[lane*`BSK_SSN_W+:`BSK_SSN_W],
                    u_expected.m_pred_ssn[lane*`BSK_SSN_W+:`BSK_SSN_W]);
      end
      field_lane = -1;
      check_field("s_disp_ckpt_id", s_disp_ckpt_valid && s_disp_ready, s_disp_ckpt_id,
                  u_expected.s_disp_ckpt_id);

      // Load results, store wakes and replay values
      for (lane = 0; lane < 2; lane = lane + 1) begin
        field_lane = lane;
        check_field("m_ldr_lq_idx", m_ldr_valid[lane],
                    m_ldr_lq_idx[lane*`BSK_LQ_IDX_W+:`BSK_LQ_IDX_W],
                    u_expected.m_ldr_lq_idx[lane*`BSK_LQ_IDX_W+:`BSK_LQ_IDX_W]);
        check_field("m_ldr_status", m_ldr_valid[lane], m_ldr_status[lane*`BSK_RES_W+:`BSK_RES_W],
                    u_expected.m_ldr_status[lane*`BSK_RES_W+:`BSK_RES_W]);
        check_field("m_ldr_data",
                    m_ldr_valid[lane] && m_ldr_status[lane*`BSK_RES_W+:`BSK_RES_W] == `BSK_RES_DATA,
                    m_ldr_data[lane*`BSK_XLEN+:`BSK_XLEN],
                    u_expected.m_ldr_data[lane*`BSK_XLEN+:`BSK_XLEN]);
        check_field("m_ldr_cause",
                    m_ldr_valid[lane] && m_ldr_status[lane*`BSK_RES_W+:`BSK_RES_W] == `BSK_RES_FAULT,
                    m_ldr_cause[lane*`BSK_CAUSE_W+:`BSK_CAUSE_W],
                    u_expected.m_ldr_cause[lane*`BSK_CAUSE_W+:`BSK_CAUSE_W]);
        check_field("m_ldr_wake",
                    m_ldr_valid[lane] && m_ldr_status[lane*`BSK_RES_W+:`BSK_RES_W] == `BSK_RES_REPLAY,
                    m_ldr_wake[lane*`BSK_WAKE_W+:`BSK_WAKE_W],
                    u_expected.m_ldr_wake[lane*`BSK_WAKE_W+:`BSK_WAKE_W]);
        check_field("m_wake_st_ssn", m_wake_st_valid[lane], m_wake_st_ssn[lane*`BSK_SSN_W+:`BSK_SSN_W],
                    u_expected.m_wake_st_ssn[lane*`BSK_SSN_W+:`BSK_SSN_W]);
        check_field("m_rpl_lq_idx", m_rpl_valid[lane],
                    m_rpl_lq_idx[lane*`BSK_LQ_IDX_W+:`BSK_LQ_IDX_W],
                    u_expected.m_rpl_lq_idx[lane*`BSK_LQ_IDX_W+:`BSK_LQ_IDX_W]);
        check_field("m_rpl_data", m_rpl_valid[lane], m_rpl_data[lane*`BSK_XLEN+:`BSK_XLEN],
                    u_expected.m_rpl_data[lane*`BSK_XLEN+:`BSK_XLEN]);
      end
      field_lane = -1;
      check_field("m_wake_fill_mshr", m_wake_fill_valid, m_wake_fill_mshr,
                  u_expected.m_wake_fill_mshr);

      // Rollback requests
      check_field("m_rbq_kind", m_rbq_valid, m_rbq_kind, u_expected.m_rbq_kind);
      check_field("m_rbq_ckpt", m_rbq_valid, m_rbq_ckpt, u_expected.m_rbq_ckpt);
      check_field("m_rbq_lq_ptr", m_rbq_valid, m_rbq_lq_ptr, u_expected.m_rbq_lq_ptr);
      check_field("m_rbq_ssn", m_rbq_valid, m_rbq_ssn, u_expected.m_rbq_ssn);
      check_field("m_rbq_cause", m_rbq_valid && m_rbq_kind == `BSK_RBQ_FAULT, m_rbq_cause,
                  u_expected.m_rbq_cause);
      check_field("m_rbq_tval", m_rbq_valid && m_rbq_kind == `BSK_RBQ_FAULT, m_rbq_tval,
                  u_expected.m_rbq_tval);

      // Walker, CSR and cluster requests
      check_field("m_walk_vpn", m_walk_valid, m_walk_vpn, u_expected.m_walk_vpn);
      check_field("m_walk_asid", m_walk_valid, m_walk_asid, u_expected.m_walk_asid);
      check_field("s_csr_rdata", s_csr_rvalid, s_csr_rdata, u_expected.s_csr_rdata);
      check_field("s_csr_error", s_csr_rvalid, s_csr_error, u_expected.s_csr_error);
      check_field("m_creq_op", m_creq_valid, m_creq_op, u_expected.m_creq_op);
      check_field("m_creq_id", m_creq_valid, m_creq_id, u_expected.m_creq_id);
      check_field("m_creq_addr", m_creq_valid, m_creq_addr, u_expected.m_creq_addr);
      check_field("m_creq_size", m_creq_valid && m_creq_op >= `BSK_CREQ_READ_NOSNOOP, m_creq_size,
                  u_expected.m_creq_size);
      check_field("m_creq_data", m_creq_valid && m_creq_op == `BSK_CREQ_WRITE_NOSNOOP, m_creq_data,
                  u_expected.m_creq_data);
      check_field("m_creq_mask", m_creq_valid && m_creq_op == `BSK_CREQ_WRITE_NOSNOOP, m_creq_mask,
                  u_expected.m_creq_mask);
      check_field("m_cwb_op", m_cwb_valid, m_cwb_op, u_expected.m_cwb_op);
      check_field("m_cwb_id", m_cwb_valid, m_cwb_id, u_expected.m_cwb_id);
      check_field("m_cwb_addr", m_cwb_valid, m_cwb_addr, u_expected.m_cwb_addr);
      check_field("m_cwb_beat", m_cwb_valid, m_cwb_beat, u_expected.m_cwb_beat);
      check_field("m_cwb_data", m_cwb_valid && m_cwb_op != `BSK_CWB_SNP_ACK, m_cwb_data,
                  u_expected.m_cwb_data);
    end
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  initial begin
    errors = 0;
    checked = 0;
    field_lane = -1;
    valid_cycles = 0;
    replay_phase = 1'b0;
    expected_vector = {OUT_W{1'b0}};
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 16;
    if (!$value$plusargs("idle_cycles=%d", idle_cycles)) idle_cycles = 200;
    if (!$value$plusargs("replay_cycles=%d", replay_cycles)) replay_cycles = 2000;
    idle_only = $test$plusargs("idle_only");
    if (idle_only) begin
      replay_cycles = 0;
      $display("[gls] reset and idle only, no replay");
    end else if (!$value$plusargs("trace=%s", trace_dir)) begin
      $display("[gls] no +trace=<folder> given");
      $display("TEST FAILED");
      $finish;
    end

    // Read the trace of the Verilator run
    if (!idle_only) begin
      if (!$value$plusargs("trace_cycles=%d", trace_cycles)) trace_cycles = 0;
      if (trace_cycles <= 0 || trace_cycles > TRACE_MAX) begin
        $display("[gls] trace length %0d is not in 1 to %0d", trace_cycles, TRACE_MAX);
        $display("TEST FAILED");
        $finish;
      end
      if (replay_cycles > trace_cycles) replay_cycles = trace_cycles;
      $readmemh({trace_dir, "/inputs.hex"}, trace_inputs, 0, trace_cycles - 1);
      $readmemh({trace_dir, "/outputs.hex"}, trace_outputs, 0, trace_cycles - 1);
      if (^trace_inputs[trace_cycles-1] === 1'bx || ^trace_outputs[trace_cycles-1] === 1'bx) begin
        $display("[gls] trace in %0s is shorter than %0d cycles", trace_dir, trace_cycles);
        $display("TEST FAILED");
        $finish;
      end
    end
    $display("[gls] %0d input and %0d output bits, %0d control bits", IN_W, OUT_W, CONTROL_W);

    // Hold reset from the unknown start with every input idle
    `BSK_GLS_INPUTS = {IN_W{1'b0}};
    cycle = 0;
    $display("[gls] holding reset for %0d cycles", reset_cycles);
    repeat (reset_cycles) begin
      @(negedge clk);
      cycle = cycle + 1;

      // Check that no port accepts a transfer in reset
      #(2 * HALF_PERIOD - 1);
      if ({s_disp_ready, s_ld_ready, s_sta_ready, s_std_ready, s_csr_ready, s_csnp_ready} !== 7'd0) begin
        report_error("ready outputs in reset",
                     {s_disp_ready, s_ld_ready, s_sta_ready, s_std_ready, s_csr_ready, s_csnp_ready},
                     7'd0);
      end
    end
    @(negedge clk);

    // Leave reset and stay idle
    rst_n = 1'b1;
    $display("[gls] idle for %0d cycles", idle_cycles);
    repeat (idle_cycles) begin
      #(HALF_PERIOD - 1);
      check_outputs;
      @(negedge clk);
      cycle = cycle + 1;
    end
    $display("[gls] idle done, %0d fields checked, %0d errors", checked, errors);
    if (idle_only) begin
      if (errors == 0 && checked > 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED");
      end
      $finish;
    end

    // Replay the stimulus of the Verilator run
    // The stimulus was drawn against the outputs of that run, so every
    // checked output must agree with it for the replay to stay valid.
    replay_phase = 1'b1;
    $display("[gls] replaying %0d of %0d cycles from %0s", replay_cycles, trace_cycles, trace_dir);
    for (cycle = 0; cycle < replay_cycles; cycle = cycle + 1) begin
      `BSK_GLS_INPUTS = trace_inputs[cycle];
      expected_vector = trace_outputs[cycle];
      #(HALF_PERIOD - 1);
      if (rst_n) begin
        check_outputs;
        valid_cycles = valid_cycles + 1;
      end
      @(negedge clk);
      if (cycle % 250 == 249) begin
        $display("[gls] cycle %0d: %0d fields checked, %0d errors", cycle + 1, checked, errors);
      end
    end

    $display("[gls] %0d replayed cycles out of reset, %0d fields checked, %0d errors", valid_cycles,
             checked, errors);
    if (errors == 0 && valid_cycles > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
