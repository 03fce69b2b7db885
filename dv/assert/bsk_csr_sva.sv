// CSR block checker

`include "bsk_defines.vh"

module bsk_csr_sva (
    input logic clk,
    input logic rst_n,
    input logic s_csr_valid,
    input logic s_csr_ready,
    input logic s_csr_write,
    input logic [`BSK_CSR_ADDR_W-1:0] s_csr_addr,
    input logic s_csr_rvalid,
    input logic s_csr_error,
    input logic [`BSK_MSHR_W:0] mode_mshr_cap,
    input logic m_err_irq,
    input logic bus_error,
    input logic mode_change
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // One response per accepted access, in the next cycle
  a_response :
  assert property (s_csr_valid && s_csr_ready |=> s_csr_rvalid);
  a_no_extra_response :
  assert property (!(s_csr_valid && s_csr_ready) |=> !s_csr_rvalid);
  a_error_with_response :
  assert property (s_csr_error |-> s_csr_rvalid);

  // Only a mode write waits, and only during a change
  a_ready_low_for_mode_write :
  assert property (!s_csr_ready |-> s_csr_write && s_csr_addr == `BSK_CSR_MODE && mode_change);

  // A change holds verification for three cycles
  wire mode_write = s_csr_valid && s_csr_ready && s_csr_write && s_csr_addr == `BSK_CSR_MODE;
  a_change_holds :
  assert property (mode_write |-> mode_change ##1 mode_change ##1 mode_change);
  a_change_ends :
  assert property (mode_write |=> ##2 !mode_change || mode_write);

  // Active mode ranges
  a_mshr_cap :
  assert property (mode_mshr_cap >= 1 && mode_mshr_cap <= `BSK_MSHR_N);

  // Bus error is sticky
  a_bus_error_sets :
  assert property (bus_error |=> m_err_irq);

endmodule

bind bsk_csr bsk_csr_sva u_sva (.*);
