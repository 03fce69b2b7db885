// MSHR full cover points

`include "bsk_defines.vh"

module bsk_cover_mshr (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] miss_valid,
    input logic [1:0] miss_block,
    input logic [1:0] miss_ack,
    input logic       lane_alloc_valid,
    input logic       s_uc_valid,
    input logic       s_ucl_valid,
    input logic       probe_valid,
    input logic       slot_a_ok,
    input logic       slot_b_ok,
    input logic       budget_one,
    input logic       budget_two
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire load_miss = (miss_valid & ~miss_block) != 2'b00;

  // Refuse a request with every MSHR busy
  c_mshr_full_load :
  cover property (load_miss && !slot_a_ok);
  c_mshr_full_drain :
  cover property (lane_alloc_valid && !slot_a_ok);
  c_mshr_full_uncached :
  cover property ((s_uc_valid || s_ucl_valid) && !slot_a_ok);
  c_mshr_full_hint :
  cover property (probe_valid && !slot_a_ok);

  // Refuse a request at the cap with entries free
  c_mshr_cap_load :
  cover property (load_miss && slot_a_ok && !budget_one);
  c_mshr_cap_drain :
  cover property (lane_alloc_valid && slot_a_ok && !budget_one);

  // Take one of two load misses with one entry left
  c_mshr_last_entry :
  cover property ((miss_valid & ~miss_block) == 2'b11 && slot_a_ok &&
      !(slot_b_ok && budget_two) && miss_ack != 2'b00 && miss_ack != 2'b11);

endmodule

// The second-entry signals live in the allocation choice
bind bsk_mshr bsk_cover_mshr u_cover_mshr (
    .*,
    .slot_b_ok (u_alloc.slot_b_ok),
    .budget_two(u_alloc.budget_two)
);
