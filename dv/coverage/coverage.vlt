`verilator_config

// Coverage exclusions
// Every line here takes code out of the line and branch figures of make
// coverage and gives the reason. Cover points in bound checkers are counted
// whatever this file says.

// Measure the RTL only, not the testbench, the checkers or the simulator library
coverage_off -file "dv/*"
coverage_off -file "*verilated_std.sv"

// Case defaults of state registers that are only ever loaded with named states
// A default arm is kept in every case for synthesis and for an unknown state
// out of reset, and no legal sequence reaches it.
// bsk_atomics state_reg names all 8 codes of its 3 bits
coverage_off -file "rtl/bsk_atomics.v" -lines 258
// walk_state_reg takes WALK_IDLE, WALK_REQ and WALK_WAIT only
coverage_off -file "rtl/bsk_dtlb.v" -lines 647
// state_reg takes the 10 AT_* codes only
coverage_off -file "rtl/bsk_l1_atomic.v" -lines 239
// uc_state_reg takes UC_IDLE, UC_SEND and UC_WAIT only
coverage_off -file "rtl/bsk_sb.v" -lines 513
// state_reg takes the 5 SNOOP_* codes only
coverage_off -file "rtl/bsk_snoop.v" -lines 115
// state_reg takes the 5 RX_* codes only
coverage_off -file "rtl/bsk_verify_rx.v" -lines 229

// Case defaults of values that are formed in range
// c1_src is a source index from 0 to 4 set by the priority loop above the case
coverage_off -file "rtl/bsk_l1_ctrl.v" -lines 252
// d_item is the walk position with the store slot taken out, so it is never BSK_VITEM_NONE
coverage_off -file "rtl/bsk_verify_decide.v" -lines 135

// Guards behind a sizing rule
// At most BSK_DTLB_WAIT_N (8) of the 48 DTLB entries are pinned, so a victim
// candidate always exists and the fallback to entry 0 is never taken. Line 452
// also carries the point of the else arm below it, which is reached.
coverage_off -file "rtl/bsk_dtlb.v" -lines 452-453

// Code with no caller
// ssn_older is declared in bsk_load_pipe_tag but never called there
coverage_off -file "rtl/bsk_load_pipe_tag.v" -lines 117-123
// wake_after is called with fill_seen tied low, and no path wake is BSK_WAKE_FILL,
// because only a miss waits on a fill
coverage_off -file "rtl/bsk_load_pipe_fwd.v" -lines 181
