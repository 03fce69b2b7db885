// Atomics and ordering unit

`include "bsk_defines.vh"

module bsk_atomics (
    input wire clk,
    input wire rst_n,

    // Operation handed over by verify at the commit point
    input  wire                       start,
    input  wire [  `BSK_LQ_PTR_W-1:0] start_ptr,
    input  wire [      `BSK_OP_W-1:0] start_op,
    input  wire [    `BSK_SIZE_W-1:0] start_size,
    input  wire                       start_signed,
    input  wire [`BSK_AMO_FUNC_W-1:0] start_func,
    input  wire [    `BSK_CKPT_W-1:0] start_ckpt,
    input  wire [     `BSK_SSN_W-1:0] start_ssn_older,
    input  wire [      `BSK_PA_W-1:0] start_paddr,
    input  wire [      `BSK_XLEN-1:0] start_va,
    output wire                       busy,

    // Tracker state
    input wire [`BSK_SSN_W-1:0] ssn_complete,

    // Rollback broadcast and the held request
    input wire                     rb_valid,
    input wire [`BSK_LQ_PTR_W-1:0] rb_lq_ptr,
    input wire [`BSK_LQ_PTR_W-1:0] rb_old_lq_ptr,
    input wire                     rbq_held,
    input wire [   `BSK_RBQ_W-1:0] rbq_held_kind,

    // Dispatch, to follow a silent operation into its new checkpoint
    input wire                                     disp_fire,
    input wire [              `BSK_DISP_SLOTS-1:0] disp_valid,
    input wire [    `BSK_DISP_SLOTS*`BSK_OP_W-1:0] disp_op,
    input wire [              `BSK_DISP_SLOTS-1:0] disp_silent,
    input wire [`BSK_DISP_SLOTS*`BSK_LQ_PTR_W-1:0] disp_lq_ptr,
    input wire [  `BSK_DISP_SLOTS*`BSK_CKPT_W-1:0] disp_slot_ckpt,

    // LR commits from verify and L1 line events
    input wire                   lr_commit,
    input wire [`BSK_LINE_W-1:0] lr_line,
    input wire                   ev_valid,
    input wire [`BSK_LINE_W-1:0] ev_line,

    // SSBF lookups and re-execution issue of verify
    input wire [              1:0] lookup_valid,
    // Only the line of a granule is watched.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2*`BSK_GRAN_W-1:0] lookup_gran,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                     rx_issue,
    input wire [  `BSK_LINE_W-1:0] rx_line,

    // Commit, completion and SSBF stamp
    output wire                   commit,
    output wire                   commit_store,
    output wire                   performed,
    output wire                   cmp_valid,
    output wire [ `BSK_SSN_W-1:0] cmp_ssn,
    output wire                   stamp_valid,
    output wire [`BSK_GRAN_W-1:0] stamp_gran,
    output wire [ `BSK_SSN_W-1:0] stamp_ssn,

    // Rollback request
    output wire                     rbq_valid,
    output wire [   `BSK_RBQ_W-1:0] rbq_kind,
    output wire [  `BSK_CKPT_W-1:0] rbq_ckpt,
    output wire [`BSK_LQ_PTR_W-1:0] rbq_lq_ptr,
    output wire [   `BSK_SSN_W-1:0] rbq_ssn,
    output wire [ `BSK_CAUSE_W-1:0] rbq_cause,
    output wire [    `BSK_XLEN-1:0] rbq_tval,

    // SQ data read through the forwarding port of a load pipe
    output wire [            1:0] m_sqf_valid,
    output wire [ `BSK_SSN_W-1:0] m_sqf_ssn,
    input  wire [            1:0] s_sqf_match,
    input  wire [            1:0] s_sqf_data_valid,
    input  wire [2*`BSK_XLEN-1:0] s_sqf_data,

    // Final result, carried by the load pipe of the LQ parity
    output wire [              1:0] m_pr_valid,
    input  wire [              1:0] m_pr_ready,
    output wire [`BSK_LQ_IDX_W-1:0] m_pr_lq_idx,
    output wire                     m_pr_fault,
    output wire [ `BSK_CAUSE_W-1:0] m_pr_cause,
    output wire [    `BSK_XLEN-1:0] m_pr_data,
    output wire                     m_pr_report,

    // LQ execute writes and replay results
    input wire [                1:0] exe_valid,
    input wire [2*`BSK_LQ_IDX_W-1:0] exe_lq_idx,
    input wire [                1:0] rpl_valid,
    input wire [2*`BSK_LQ_IDX_W-1:0] rpl_lq_idx,

    // L1 atomic port
    output wire                       m_at_valid,
    input  wire                       m_at_ready,
    output wire [ `BSK_AT_KIND_W-1:0] m_at_kind,
    output wire [`BSK_AMO_FUNC_W-1:0] m_at_func,
    output wire [      `BSK_PA_W-1:0] m_at_addr,
    output wire [    `BSK_SIZE_W-1:0] m_at_size,
    output wire [      `BSK_XLEN-1:0] m_at_data,
    input  wire                       s_atd_valid,
    input  wire [      `BSK_XLEN-1:0] s_atd_data,
    input  wire                       s_atd_error,
    output reg                        m_resv_set,
    output reg  [    `BSK_LINE_W-1:0] m_resv_line,
    output reg                        m_resv_clear,

    // DTLB flush
    output wire                   m_sf_valid,
    output wire                   m_sf_use_va,
    output wire                   m_sf_use_asid,
    output wire [  `BSK_VA_W-1:0] m_sf_va,
    output wire [`BSK_ASID_W-1:0] m_sf_asid
);

  localparam integer SSN = `BSK_SSN_W;
  localparam integer LQP = `BSK_LQ_PTR_W;
  localparam integer LQI = `BSK_LQ_IDX_W;
  localparam integer PA = `BSK_PA_W;
  localparam integer XLEN = `BSK_XLEN;
  localparam integer OPW = `BSK_OP_W;
  localparam integer CKW = `BSK_CKPT_W;
  localparam integer SLOTS = `BSK_DISP_SLOTS;
  localparam integer LINE = `BSK_LINE_W;
  localparam integer GRAN = `BSK_GRAN_W;
  localparam integer LOOKUPS = 2;
  localparam integer BITS_B = `BSK_BITS_B;
  localparam integer BITS_H = `BSK_BITS_H;
  localparam integer BITS_W4 = `BSK_BITS_W4;

  localparam [2:0] AT_IDLE = 3'd0;
  localparam [2:0] AT_ORDER = 3'd1;
  localparam [2:0] AT_SEND = 3'd2;
  localparam [2:0] AT_WAIT = 3'd3;
  localparam [2:0] AT_FLUSH = 3'd4;
  localparam [2:0] AT_RESULT = 3'd5;
  localparam [2:0] AT_WRITE = 3'd6;
  localparam [2:0] AT_FINISH = 3'd7;

  localparam [1:0] FETCH_ASK = 2'd0;
  localparam [1:0] FETCH_CHECK = 2'd1;
  localparam [1:0] FETCH_PAUSE = 2'd2;
  localparam [1:0] FETCH_HAVE = 2'd3;

  // An absent operand is asked for again after this many cycles.
  localparam [2:0] FETCH_RETRY = 3'd6;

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

  // Sign or zero extension by size
  function automatic [XLEN-1:0] extend;
    input [XLEN-1:0] raw;
    input [`BSK_SIZE_W-1:0] size;
    input is_signed;
    begin
      case (size)
        `BSK_SIZE_B:  extend = {{(XLEN - BITS_B) {is_signed & raw[BITS_B-1]}}, raw[BITS_B-1:0]};
        `BSK_SIZE_H:  extend = {{(XLEN - BITS_H) {is_signed & raw[BITS_H-1]}}, raw[BITS_H-1:0]};
        `BSK_SIZE_W4: extend = {{(XLEN - BITS_W4) {is_signed & raw[BITS_W4-1]}}, raw[BITS_W4-1:0]};
        default:      extend = raw;
      endcase
    end
  endfunction

  // Operation under way
  reg [2:0] state_reg;
  reg [LQP-1:0] ptr_reg;
  reg [OPW-1:0] op_reg;
  reg [`BSK_SIZE_W-1:0] size_reg;
  reg signed_reg;
  reg [`BSK_AMO_FUNC_W-1:0] func_reg;
  reg [CKW-1:0] ckpt_reg;
  reg [SSN-1:0] ssn_older_reg;
  reg [PA-1:0] paddr_reg;
  reg [XLEN-1:0] va_reg;
  reg performed_reg;
  reg silent_reg;
  reg redispatched_reg;
  reg replayed_reg;
  reg [XLEN-1:0] result_reg;
  reg error_reg;

  // Operand fetch
  reg [1:0] fetch_state_reg;
  reg [2:0] fetch_wait_reg;
  reg [XLEN-1:0] operand_reg;

  // Held reservation events
  reg rbq_held_last_reg;

  // Decode the operation
  wire is_amo = (op_reg == `BSK_OP_AMO);
  wire is_sc = (op_reg == `BSK_OP_SC);
  wire is_sfence = (op_reg == `BSK_OP_SFENCE);
  wire has_ssn = is_amo || is_sc;
  wire parity = ptr_reg[`BSK_AT_PARITY_BIT];
  wire [LQI-1:0] idx = ptr_reg[LQI-1:0];
  wire [SSN-1:0] own_ssn = ssn_older_reg + 1'b1;

  // Find out whether a rollback squashes the operation
  wire [LQP-1:0] rb_span = rb_old_lq_ptr - rb_lq_ptr;
  wire [LQP-1:0] rb_offset = ptr_reg - rb_lq_ptr;
  wire covered = rb_valid && (rb_offset < rb_span);
  wire squashed = covered && !performed_reg;

  // Wait for every older store and for the operand
  wire older_done = !ssn_older(ssn_complete, ssn_older_reg);
  wire operand_ready = !has_ssn || (fetch_state_reg == FETCH_HAVE);
  wire order_done = older_done && operand_ready;

  // Take the L1 answer and the LQ write
  wire answered = (state_reg == AT_WAIT) && s_atd_valid;
  wire written = (state_reg == AT_WRITE) && exe_valid[parity] &&
      (exe_lq_idx[parity*LQI+:LQI] == idx);

  // Notice the replay result of the silent copy
  wire replay_seen = (rpl_valid[0] && rpl_lq_idx[0+:LQI] == idx) ||
      (rpl_valid[1] && rpl_lq_idx[LQI+:LQI] == idx);

  // Finish outside rollback cycles, and end a silent operation only once the core has it again
  // A silent operation commits after the replay port has sent its value, so the
  // core holds the value before lq_commit passes it. It faults once it is back
  // in a checkpoint.
  // A silent SFENCE.VMA has no replay value to wait for
  wire silent_ready = error_reg ? redispatched_reg : (replayed_reg || is_sfence);
  wire finish_ok = (state_reg == AT_FINISH) && !rb_valid && (!silent_reg || silent_ready);
  wire finish_error = finish_ok && error_reg;
  wire finish_commit = finish_ok && !error_reg;

  // Step the operation
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= AT_IDLE;
    end else if (squashed) begin
      state_reg <= AT_IDLE;
    end else begin
      case (state_reg)
        AT_IDLE:   if (start) state_reg <= AT_ORDER;
        AT_ORDER:  if (order_done) state_reg <= is_sfence ? AT_FLUSH : AT_SEND;
        AT_SEND:   if (m_at_ready) state_reg <= AT_WAIT;
        AT_WAIT:   if (s_atd_valid) state_reg <= AT_RESULT;
        AT_FLUSH:  state_reg <= AT_RESULT;
        AT_RESULT: if (m_pr_ready[parity]) state_reg <= AT_WRITE;
        AT_WRITE:  if (written) state_reg <= AT_FINISH;
        AT_FINISH: if (finish_ok) state_reg <= AT_IDLE;
        default:   state_reg <= AT_IDLE;
      endcase
    end
  end

  // Capture the operation
  always @(posedge clk) begin
    if (start && state_reg == AT_IDLE) begin
      ptr_reg       <= start_ptr;
      op_reg        <= start_op;
      size_reg      <= start_size;
      signed_reg    <= start_signed;
      func_reg      <= start_func;
      ssn_older_reg <= start_ssn_older;
      paddr_reg     <= start_paddr;
      va_reg        <= start_va;
    end
  end

  // Follow the checkpoint of the operation
  // After a rollback behind a performed operation the core dispatches it again
  // as silent, possibly into a checkpoint with another id. A fault is raised
  // only once that id is known.
  reg redispatch_seen;
  reg [CKW-1:0] redispatch_ckpt;
  integer slot;

  always @* begin
    redispatch_seen = 1'b0;
    redispatch_ckpt = ckpt_reg;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (disp_fire && disp_valid[slot] && disp_silent[slot] &&
          (disp_op[slot*OPW+:OPW] != `BSK_OP_STORE) && (disp_lq_ptr[slot*LQP+:LQP] == ptr_reg)) begin
        redispatch_seen = 1'b1;
        redispatch_ckpt = disp_slot_ckpt[slot*CKW+:CKW];
      end
    end
  end

  always @(posedge clk) begin
    if (start && state_reg == AT_IDLE) begin
      ckpt_reg <= start_ckpt;
    end else if (redispatch_seen && silent_reg) begin
      ckpt_reg <= redispatch_ckpt;
    end
  end

  // Track the performed mark and silence
  always @(posedge clk) begin
    if (!rst_n) begin
      performed_reg    <= 1'b0;
      silent_reg       <= 1'b0;
      redispatched_reg <= 1'b0;
      replayed_reg     <= 1'b0;
    end else if (state_reg == AT_IDLE) begin
      performed_reg    <= 1'b0;
      silent_reg       <= 1'b0;
      redispatched_reg <= 1'b0;
      replayed_reg     <= 1'b0;
    end else begin
      if (state_reg == AT_ORDER && order_done && !squashed) performed_reg <= 1'b1;
      if (finish_ok) performed_reg <= 1'b0;
      if (covered && performed_reg) begin
        silent_reg       <= 1'b1;
        redispatched_reg <= 1'b0;
        replayed_reg     <= 1'b0;
      end else begin
        if (redispatch_seen && silent_reg) redispatched_reg <= 1'b1;
        if (replay_seen && silent_reg) replayed_reg <= 1'b1;
      end
    end
  end

  // Fetch the AMO or SC operand from the SQ
  always @(posedge clk) begin
    if (!rst_n || state_reg == AT_IDLE) begin
      fetch_state_reg <= FETCH_ASK;
      fetch_wait_reg  <= 3'd0;
    end else if (state_reg == AT_ORDER && has_ssn) begin
      case (fetch_state_reg)
        FETCH_ASK: fetch_state_reg <= FETCH_CHECK;
        FETCH_CHECK: begin
          if (s_sqf_match[parity] && s_sqf_data_valid[parity]) begin
            fetch_state_reg <= FETCH_HAVE;
          end else begin
            fetch_state_reg <= FETCH_PAUSE;
            fetch_wait_reg  <= FETCH_RETRY;
          end
        end
        FETCH_PAUSE: begin
          fetch_wait_reg <= fetch_wait_reg - 3'd1;
          if (fetch_wait_reg == 3'd0) fetch_state_reg <= FETCH_ASK;
        end
        default:   fetch_state_reg <= FETCH_HAVE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (fetch_state_reg == FETCH_CHECK) operand_reg <= s_sqf_data[parity*XLEN+:XLEN];
  end

  wire fetch_ask = (state_reg == AT_ORDER) && has_ssn && (fetch_state_reg == FETCH_ASK);
  assign m_sqf_valid = {fetch_ask && parity, fetch_ask && !parity};
  assign m_sqf_ssn   = own_ssn;

  // Keep the result
  // AMO W results are sign-extended, SC returns 0 or 1 and an uncached load
  // is extended like any load.
  always @(posedge clk) begin
    if (state_reg == AT_FLUSH) begin
      result_reg <= {XLEN{1'b0}};
      error_reg  <= 1'b0;
    end else if (answered) begin
      error_reg <= s_atd_error;
      if (s_atd_error) result_reg <= va_reg;
      else if (is_sc) result_reg <= {{(XLEN - 1) {1'b0}}, s_atd_data[0]};
      else result_reg <= extend(s_atd_data, size_reg, signed_reg || is_amo);
    end
  end

  // Drive the L1 atomic port
  assign m_at_valid = (state_reg == AT_SEND);
  assign m_at_kind = is_amo ? `BSK_AT_AMO : is_sc ? `BSK_AT_SC : `BSK_AT_UCLD;
  assign m_at_func = func_reg;
  assign m_at_addr = paddr_reg;
  assign m_at_size = size_reg;
  assign m_at_data = operand_reg;

  // Flush the DTLB
  // The LQ keeps the VA of an SFENCE.VMA in its value field and the rs2 value
  // in its address field.
  assign m_sf_valid = (state_reg == AT_FLUSH);
  assign m_sf_use_va = func_reg[`BSK_AT_SF_VA_BIT];
  assign m_sf_use_asid = func_reg[`BSK_AT_SF_ASID_BIT];
  assign m_sf_va = va_reg;
  assign m_sf_asid = paddr_reg[`BSK_ASID_W-1:0];

  // Hand the result to the load pipe
  wire result_up = (state_reg == AT_RESULT);
  assign m_pr_valid = {result_up && parity, result_up && !parity};
  assign m_pr_lq_idx = idx;
  assign m_pr_fault = error_reg;
  assign m_pr_cause = (is_amo || is_sc) ? `BSK_CAUSE_ST_ACCESS : `BSK_CAUSE_LD_ACCESS;
  assign m_pr_data = result_reg;
  assign m_pr_report = !silent_reg;

  // Commit, complete and stamp
  // Completion moves ssn_complete in the commit cycle. The store buffer holds
  // nothing older and nothing younger has verified, so it never completes in
  // the same cycle.
  assign commit = finish_commit;
  assign commit_store = finish_commit && has_ssn;
  assign cmp_valid = finish_commit && has_ssn;
  assign stamp_valid = finish_commit && has_ssn;
  assign cmp_ssn = own_ssn;
  assign stamp_gran = paddr_reg[PA-1:`BSK_AT_GRAN_LSB];
  assign stamp_ssn = own_ssn;
  assign performed = performed_reg;
  assign busy = (state_reg != AT_IDLE);

  // Request a fault or a refetch
  // A flush that a rollback has already passed needs no refetch, because
  // every younger operation was dispatched again after the flush.
  assign rbq_valid = finish_error || (finish_commit && is_sfence && !silent_reg);
  assign rbq_kind = finish_error ? `BSK_RBQ_FAULT : `BSK_RBQ_REFETCH;

  assign rbq_ckpt = error_reg ? ckpt_reg : ckpt_reg + 1'b1;
  assign rbq_lq_ptr = error_reg ? ptr_reg : ptr_reg + 1'b1;
  assign rbq_ssn = ssn_older_reg;
  assign rbq_cause = m_pr_cause;
  assign rbq_tval = va_reg;

  // Watch the LR's line from its SSBF lookup
  // Verify decides a load exactly two cycles after its lookup, so each lookup
  // port keeps its line and a clean bit for two cycles. An event in the lookup
  // cycle already sends the LR to re-execution, and clearing the bit for it
  // costs nothing.
  reg [LOOKUPS-1:0] look1_valid_reg;
  reg [LOOKUPS-1:0] look1_clean_reg;
  reg [LOOKUPS-1:0] look2_valid_reg;
  reg [LOOKUPS-1:0] look2_clean_reg;
  reg [LINE-1:0] look1_line_reg[0:LOOKUPS-1];
  reg [LINE-1:0] look2_line_reg[0:LOOKUPS-1];
  wire [LOOKUPS-1:0] look_match;
  wire [LOOKUPS-1:0] look_clean_now;

  genvar port;
  generate
    for (port = 0; port < LOOKUPS; port = port + 1) begin : g_look
      wire [LINE-1:0] line = lookup_gran[port*GRAN+`BSK_AT_GRAN_LINE_LSB+:LINE];
      wire ev_now = ev_valid && (ev_line == line);
      wire ev_look1 = ev_valid && (ev_line == look1_line_reg[port]);

      always @(posedge clk) begin
        if (!rst_n) begin
          look1_valid_reg[port] <= 1'b0;
          look1_clean_reg[port] <= 1'b0;
          look2_valid_reg[port] <= 1'b0;
          look2_clean_reg[port] <= 1'b0;
        end else begin
          look1_valid_reg[port] <= lookup_valid[port];
          look1_clean_reg[port] <= !ev_now;
          look2_valid_reg[port] <= look1_valid_reg[port];
          look2_clean_reg[port] <= look1_clean_reg[port] && !ev_look1;
        end
      end

      always @(posedge clk) begin
        look1_line_reg[port] <= line;
        look2_line_reg[port] <= look1_line_reg[port];
      end

      wire ev_look2 = ev_valid && (ev_line == look2_line_reg[port]);

      assign look_match[port] = look2_valid_reg[port] && (look2_line_reg[port] == lr_line);
      assign look_clean_now[port] = look2_clean_reg[port] && !ev_look2;
    end
  endgenerate

  // Watch the line of the last re-execution from its issue
  // Verification stops while a re-execution runs, so the watch belongs to the
  // load that commits next on the re-execution path. A lookup ends it.
  reg rx_watch_valid_reg;
  reg rx_watch_clean_reg;
  reg [LINE-1:0] rx_watch_line_reg;
  wire ev_rx_issue = ev_valid && (ev_line == rx_line);
  wire ev_rx_watch = ev_valid && (ev_line == rx_watch_line_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_watch_valid_reg <= 1'b0;
      rx_watch_clean_reg <= 1'b0;
    end else if (rx_issue) begin
      rx_watch_valid_reg <= 1'b1;
      rx_watch_clean_reg <= !ev_rx_issue;
    end else if (lr_commit || (lookup_valid != {LOOKUPS{1'b0}})) begin
      rx_watch_valid_reg <= 1'b0;
    end else if (ev_rx_watch) begin
      rx_watch_clean_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rx_issue) rx_watch_line_reg <= rx_line;
  end

  wire rx_match = rx_watch_valid_reg && (rx_watch_line_reg == lr_line);

  // Decide whether the committing LR is clean
  // A watch that began before the LR's own start only saw more events, so
  // taking any clean match of the line is safe. The event of the commit cycle
  // is compared with the watched lines rather than with lr_line, so that the
  // two late inputs meet only in the final AND.
  wire look_clean = |(look_match & look_clean_now);
  wire rx_clean = rx_match && rx_watch_clean_reg && !ev_rx_watch;
  wire lr_clean = look_clean || rx_clean;

  // Set and clear the reservation
  // A FAULT request or a bus error clears it, and a clear wins over an LR
  // commit of the same cycle. Other rollbacks keep it, because a committed LR
  // stays committed and replays silently.
  wire fault_rise = rbq_held && !rbq_held_last_reg && (rbq_held_kind == `BSK_RBQ_FAULT);
  wire resv_kill = fault_rise || finish_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      rbq_held_last_reg <= 1'b0;
      m_resv_set        <= 1'b0;
      m_resv_clear      <= 1'b0;
    end else begin
      rbq_held_last_reg <= rbq_held;
      m_resv_set        <= lr_commit && !resv_kill && lr_clean;
      m_resv_clear      <= resv_kill || (lr_commit && !lr_clean);
    end
  end

  always @(posedge clk) begin
    if (lr_commit) m_resv_line <= lr_line;
  end

endmodule
