// PMP copy checker

`include "bsk_defines.vh"

module bsk_lsu_pmp_sva (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [              `BSK_PMP_N*8-1:0] s_pmpcfg,
    input logic [`BSK_PMP_N*`BSK_PMP_ADDR_W-1:0] s_pmpaddr,
    input logic [              `BSK_PMP_N*8-1:0] pmpcfg_reg,
    input logic [`BSK_PMP_N*`BSK_PMP_ADDR_W-1:0] pmpaddr_reg,
    input logic [                           2:0] check_valid
);

  // Check the copy against the ports of the cycle before
  a_pmp_copy_past :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> pmpcfg_reg == $past(s_pmpcfg) && pmpaddr_reg == $past(s_pmpaddr));

  // Check every S3 access against the live levels
  // A legal core can apply a PMP change while a younger access is in S3 and roll
  // that access back afterwards, which fails this check with no fault in the
  // unit. Leave it out for such a core.
  a_pmp_copy_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      |check_valid |-> pmpcfg_reg == s_pmpcfg && pmpaddr_reg == s_pmpaddr &&
      $past(pmpaddr_reg) == pmpaddr_reg);

endmodule

bind bsk_lsu bsk_lsu_pmp_sva u_bsk_lsu_pmp_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_pmpcfg   (s_pmpcfg),
    .s_pmpaddr  (s_pmpaddr),
    .pmpcfg_reg (pmpcfg_reg),
    .pmpaddr_reg(pmpaddr_reg),
    .check_valid(u_dtlb.s3_valid_reg)
);
