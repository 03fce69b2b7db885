// PMP copy checker

`include "bsk_defines.vh"

module bsk_lsu_pmp_sva (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [              `BSK_PMP_N*8-1:0] s_pmpcfg,
    input logic [`BSK_PMP_N*`BSK_PMP_ADDR_W-1:0] s_pmpaddr,
    input logic [              `BSK_PMP_N*8-1:0] pmpcfg_reg,
    input logic [`BSK_PMP_N*`BSK_PMP_ADDR_W-1:0] pmpaddr_reg
);

  // Check the copy against the ports of the cycle before
  a_pmp_copy_past :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> pmpcfg_reg == $past(s_pmpcfg) && pmpaddr_reg == $past(s_pmpaddr));

endmodule

bind bsk_lsu bsk_lsu_pmp_sva u_bsk_lsu_pmp_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_pmpcfg   (s_pmpcfg),
    .s_pmpaddr  (s_pmpaddr),
    .pmpcfg_reg (pmpcfg_reg),
    .pmpaddr_reg(pmpaddr_reg)
);
