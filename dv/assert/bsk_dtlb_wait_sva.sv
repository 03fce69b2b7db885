// DTLB wait table checker

`include "bsk_defines.vh"

module bsk_dtlb_wait_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic [`BSK_DTLB_WAIT_N-1:0] slot_wait,
    input logic [`BSK_DTLB_WAIT_N-1:0] slot_busy,
    input logic [`BSK_DTLB_WAIT_N-1:0] slot_fault,
    input logic [`BSK_DTLB_WAIT_N-1:0] oldest_wait,
    input logic [`BSK_DTLB_WAIT_N-1:0] youngest,
    input logic [`BSK_DTLB_WAIT_N-1:0] claimed,
    input logic [`BSK_DTLB_WAIT_N-1:0] slot_answered,
    input logic [`BSK_DTLB_WAIT_N-1:0] owner_match  [0:2],
    input logic [                 2:0] s2_first_reg,
    input logic [                 2:0] s2_entry_hit,
    input logic                        walk_start,
    input logic                        discard
);

  // One oldest waiting slot and one youngest busy slot
  a_one_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) (|slot_wait) |-> $onehot(oldest_wait));
  a_oldest_waits :
  assert property (@(posedge clk) disable iff (!rst_n) (oldest_wait & ~slot_wait) == '0);
  a_one_youngest :
  assert property (@(posedge clk) disable iff (!rst_n) (|slot_busy) |-> $onehot(youngest));

  // A walk starts only for a waiting slot, and never in a discard cycle
  a_start_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> (|slot_wait) && !discard);

  // A taken slot is waiting or answered in the next cycle
  a_claim_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (|claimed) && !discard |=> (($past(
      claimed
  ) & ~slot_busy) == '0));

  // A slot of an answered access is free in the next cycle unless a new part takes it
  a_answer_frees :
  assert property (@(posedge clk) disable iff (!rst_n) (|(slot_answered & ~claimed)) |=> (($past(
      slot_answered & ~claimed
  ) & slot_busy) == '0));

  // A discard frees every slot, including those taken in the same cycle
  a_discard_frees :
  assert property (@(posedge clk) disable iff (!rst_n) discard |=> slot_busy == '0);

  // A first part that hits an entry finds its own slot answered or has none
  // The table keeps such a slot for the second part to free, and only a DONE
  // slot is freed that way. A discard cycle is left out because the lookup
  // already uses the new satp while the slot still waits for a walk of the old
  // context, and a_discard_frees covers that slot.
  for (genvar port = 0; port < 3; port++) begin : g_port
    a_first_hit_answered :
    assert property (@(posedge clk) disable iff (!rst_n)
        s2_first_reg[port] && s2_entry_hit[port] && !discard |->
        (owner_match[port] & (slot_wait | slot_fault)) == '0);
  end

endmodule

bind bsk_dtlb_wait bsk_dtlb_wait_sva u_sva (.*);
