// Verify pipe and SSBF testbench

`include "bsk_defines.vh"

module tb_bsk_verify;

  // The model step updates its own state in order within one clocked block.
  /* verilator lint_off BLKSEQ */

  localparam int SSN = `BSK_SSN_W;
  localparam int EVT = `BSK_EVT_W;
  localparam int LQP = `BSK_LQ_PTR_W;
  localparam int LQI = `BSK_LQ_IDX_W;
  localparam int LQN = `BSK_LQ_N;
  localparam int SQN = `BSK_SQ_N;
  localparam int PA = `BSK_PA_W;
  localparam int XLEN = `BSK_XLEN;
  localparam int GRAN_W = `BSK_GRAN_W;
  localparam int LINE_W = `BSK_LINE_W;
  localparam int PCH = `BSK_PCH_W;
  localparam int ROW_W = `BSK_SSBF_ROW_W;

  // Address pool: 8 lines of 4 granules, lines 6 and 7 alias lines 0 and 1 under hash 0
  localparam int LINES = 8;
  localparam int GRANS = LINES * 4;
  localparam int HISTORY = 8;
  localparam int WATCHDOG_CYCLES = 6000;
  localparam int PROGRESS_CYCLES = 5000;
  localparam logic [SSN-1:0] WINDOW = SSN'(1) << (SSN - 2);

  logic clk;
  logic rst_n;
  int cycle;

  // DUT inputs
  logic [LQP-1:0] lq_tail;
  logic [LQP-1:0] lq_commit;
  logic [SSN-1:0] ssn_dispatch;
  logic [SSN-1:0] ssn_verify;
  logic [SSN-1:0] ssn_complete;
  logic s_hzn_valid;
  logic [LQP-1:0] s_hzn_lq_ptr;
  logic [SSN-1:0] s_hzn_ssn;
  logic rb_valid;
  logic [LQP-1:0] rb_lq_ptr;
  logic [LQP-1:0] rb_old_lq_ptr;
  logic [SSN-1:0] rb_ssn;
  logic [1:0] lqv_done;
  logic [2*`BSK_OP_W-1:0] lqv_op;
  logic [2*`BSK_SIZE_W-1:0] lqv_size;
  logic [1:0] lqv_signed;
  logic [2*`BSK_AUX_W-1:0] lqv_aux;
  logic [2*PCH-1:0] lqv_pc;
  logic [2*`BSK_CKPT_W-1:0] lqv_ckpt;
  logic [2*SSN-1:0] lqv_ssn_older;
  logic [2*`BSK_RES_W-1:0] lqv_status;
  logic [2*PA-1:0] lqv_paddr;
  logic [2*PA-1:0] lqv_paddr2;
  logic [1:0] lqv_split;
  logic [2*SSN-1:0] lqv_nvul_ssn;
  logic [2*EVT-1:0] lqv_nvul_evt;
  logic [2*XLEN-1:0] lqv_value;
  logic [2*`BSK_CAUSE_W-1:0] lqv_cause;
  logic [1:0] lqv_uncached;
  logic sqv_addr_valid;
  logic sqv_data_valid;
  logic [`BSK_OP_W-1:0] sqv_op;
  logic [`BSK_SIZE_W-1:0] sqv_size;
  logic [`BSK_CKPT_W-1:0] sqv_ckpt;
  logic [PA-1:0] sqv_paddr;
  logic [PA-1:0] sqv_paddr2;
  logic sqv_split;
  logic sqv_fault;
  logic [`BSK_CAUSE_W-1:0] sqv_cause;
  logic [XLEN-1:0] sqv_tval;
  logic [1:0] rx_ready;
  logic [1:0] rxr_valid;
  logic [2*LQI-1:0] rxr_lq_idx;
  logic [2*`BSK_RX_W-1:0] rxr_status;
  logic [2*XLEN-1:0] rxr_value;
  logic [2*`BSK_WAKE_W-1:0] rxr_wake;
  logic [2*`BSK_MSHR_W-1:0] rxr_mshr;
  logic wake_fill_valid;
  logic [`BSK_MSHR_W-1:0] wake_fill_mshr;
  logic wake_mshr_free;
  logic rw_valid;
  logic [LINE_W-1:0] rw_line;
  logic l1_ssn_valid;
  logic [SSN-1:0] l1_ssn;
  logic wrap_reset;
  logic mode_reset;
  logic [1:0] mode_size;
  logic mode_hash;

  // DUT outputs
  wire [1:0] lqv_rd_en;
  wire [2*LQI-1:0] lqv_rd_idx;
  wire sqv_rd_en;
  wire [SSN-1:0] sqv_rd_ssn;
  wire [1:0] ssbf_rd_valid;
  wire [2*GRAN_W-1:0] ssbf_rd_gran;
  wire [15:0] ssbf_rd_mask;
  wire [1:0] ssbf_rd_store;
  wire [7:0] ssbf_gw_mask;
  wire [2*SSN-1:0] ssbf_rd_ssn;
  wire [2*EVT-1:0] ssbf_rd_evt;
  wire ssbf_gw_valid;
  wire [GRAN_W-1:0] ssbf_gw_gran;
  wire [SSN-1:0] ssbf_gw_ssn;
  wire [1:0] rx_valid;
  wire [2*LQI-1:0] rx_lq_idx;
  wire [2*`BSK_SIZE_W-1:0] rx_size;
  wire [1:0] rx_signed;
  wire [2*PA-1:0] rx_paddr;
  wire [2*PA-1:0] rx_paddr2;
  wire [1:0] rx_split;
  wire [2*XLEN-1:0] rx_value;
  wire train_valid;
  wire [PCH-1:0] train_pc;
  wire [SSN-1:0] train_ssn;
  wire [1:0] ld_commit_n;
  wire st_commit;
  wire performed;
  wire rbq_valid;
  wire [`BSK_RBQ_W-1:0] rbq_kind;
  wire [`BSK_CKPT_W-1:0] rbq_ckpt;
  wire [LQP-1:0] rbq_lq_ptr;
  wire [SSN-1:0] rbq_ssn;
  wire [`BSK_CAUSE_W-1:0] rbq_cause;
  wire [XLEN-1:0] rbq_tval;
  wire rx_started;
  wire mismatch;
  wire [EVT-1:0] evt_count;
  wire reset_pulse;

  bsk_verify u_verify (
      .clk             (clk),
      .rst_n           (rst_n),
      .lq_tail         (lq_tail),
      .lq_commit       (lq_commit),
      .ssn_dispatch    (ssn_dispatch),
      .ssn_verify      (ssn_verify),
      .ssn_complete    (ssn_complete),
      .s_hzn_valid     (s_hzn_valid),
      .s_hzn_lq_ptr    (s_hzn_lq_ptr),
      .s_hzn_ssn       (s_hzn_ssn),
      .rb_valid        (rb_valid),
      .rb_lq_ptr       (rb_lq_ptr),
      .rb_old_lq_ptr   (rb_old_lq_ptr),
      .rb_ssn          (rb_ssn),
      .ckpt_rb_valid   (rb_valid),
      .ckpt_rb_id      (4'd0),
      .disp_lq_alloc   ('0),
      .disp_lq_ptr     ('0),
      .disp_ssn_older  ('0),
      .disp_ckpt       ('0),
      .disp_op         ('0),
      .disp_aux        ('0),
      .m_lqv_rd_en     (lqv_rd_en),
      .m_lqv_rd_idx    (lqv_rd_idx),
      .m_lqv_done      (lqv_done),
      .m_lqv_op        (lqv_op),
      .m_lqv_size      (lqv_size),
      .m_lqv_signed    (lqv_signed),
      .m_lqv_aux       (lqv_aux),
      .m_lqv_pc        (lqv_pc),
      .m_lqv_ckpt      (lqv_ckpt),
      .m_lqv_ssn_older (lqv_ssn_older),
      .m_lqv_status    (lqv_status),
      .m_lqv_paddr     (lqv_paddr),
      .m_lqv_paddr2    (lqv_paddr2),
      .m_lqv_split     (lqv_split),
      .m_lqv_nvul_ssn  (lqv_nvul_ssn),
      .m_lqv_nvul_evt  (lqv_nvul_evt),
      .m_lqv_value     (lqv_value),
      .m_lqv_cause     (lqv_cause),
      .m_lqv_uncached  (lqv_uncached),
      .m_sqv_rd_en     (sqv_rd_en),
      .m_sqv_rd_ssn    (sqv_rd_ssn),
      .m_sqv_addr_valid(sqv_addr_valid),
      .m_sqv_data_valid(sqv_data_valid),
      .m_sqv_op        (sqv_op),
      .m_sqv_size      (sqv_size),
      .m_sqv_ckpt      (sqv_ckpt),
      .m_sqv_paddr     (sqv_paddr),
      .m_sqv_paddr2    (sqv_paddr2),
      .m_sqv_split     (sqv_split),
      .m_sqv_fault     (sqv_fault),
      .m_sqv_cause     (sqv_cause),
      .m_sqv_tval      (sqv_tval),
      .m_ssbf_rd_valid (ssbf_rd_valid),
      .m_ssbf_rd_gran  (ssbf_rd_gran),
      .m_ssbf_rd_mask  (ssbf_rd_mask),
      .m_ssbf_rd_store (ssbf_rd_store),
      .m_ssbf_rd_ssn   (ssbf_rd_ssn),
      .m_ssbf_rd_evt   (ssbf_rd_evt),
      .m_ssbf_gw_valid (ssbf_gw_valid),
      .m_ssbf_gw_gran  (ssbf_gw_gran),
      .m_ssbf_gw_mask  (ssbf_gw_mask),
      .m_ssbf_gw_ssn   (ssbf_gw_ssn),
      .m_rx_valid      (rx_valid),
      .m_rx_ready      (rx_ready),
      .m_rx_lq_idx     (rx_lq_idx),
      .m_rx_size       (rx_size),
      .m_rx_signed     (rx_signed),
      .m_rx_paddr      (rx_paddr),
      .m_rx_paddr2     (rx_paddr2),
      .m_rx_split      (rx_split),
      .m_rx_value      (rx_value),
      .s_rxr_valid     (rxr_valid),
      .s_rxr_lq_idx    (rxr_lq_idx),
      .s_rxr_status    (rxr_status),
      .s_rxr_value     (rxr_value),
      .s_rxr_wake      (rxr_wake),
      .s_rxr_mshr      (rxr_mshr),
      .wake_fill_valid (wake_fill_valid),
      .wake_fill_mshr  (wake_fill_mshr),
      .wake_mshr_free  (wake_mshr_free),
      .m_train_valid   (train_valid),
      .m_train_pc      (train_pc),
      .m_train_ssn_older (),
      .m_train_ssn     (train_ssn),
      .at_start        (),
      .at_start_ptr    (),
      .at_start_op     (),
      .at_start_size   (),
      .at_start_signed (),
      .at_start_func   (),
      .at_start_ckpt   (),
      .at_start_ssn_older(),
      .at_start_paddr  (),
      .at_start_va     (),
      .at_busy         (1'b0),
      .at_commit       (1'b0),
      .at_commit_store (1'b0),
      .at_performed    (1'b0),
      .at_stamp_valid  (1'b0),
      .at_stamp_gran   ('0),
      .at_stamp_ssn    ('0),
      .at_rbq_valid    (1'b0),
      .at_rbq_kind     ('0),
      .at_rbq_ckpt     ('0),
      .at_rbq_lq_ptr   ('0),
      .at_rbq_ssn      ('0),
      .at_rbq_cause    ('0),
      .at_rbq_tval     ('0),
      .lr_commit       (),
      .lr_line         (),
      .ld_commit_n     (ld_commit_n),
      .st_commit       (st_commit),
      .performed       (performed),
      .m_rbq_valid     (rbq_valid),
      .m_rbq_kind      (rbq_kind),
      .m_rbq_ckpt      (rbq_ckpt),
      .m_rbq_lq_ptr    (rbq_lq_ptr),
      .m_rbq_ssn       (rbq_ssn),
      .m_rbq_cause     (rbq_cause),
      .m_rbq_tval      (rbq_tval),
      .rx_started      (rx_started),
      .mismatch        (mismatch),
      .mode_hold       (1'b0),
      .wait_valid      (),
      .wait_complete   (),
      .wait_load       (),
      .wait_ssn_older  (),
      .wait_ckpt       (),
      .split_req       (1'b0)
  );

  bsk_ssbf u_ssbf (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rd_valid     (ssbf_rd_valid),
      .s_rd_gran      (ssbf_rd_gran),
      .s_rd_mask      (ssbf_rd_mask),
      .s_rd_store     (ssbf_rd_store),
      .s_rd_ssn       (ssbf_rd_ssn),
      .s_rd_evt       (ssbf_rd_evt),
      .s_gw_valid     (ssbf_gw_valid),
      .s_gw_gran      (ssbf_gw_gran),
      .s_gw_mask      (ssbf_gw_mask),
      .s_gw_ssn       (ssbf_gw_ssn),
      .s_rw_valid     (rw_valid),
      .s_rw_line      (rw_line),
      .ssn_complete   (ssn_complete),
      .ssn_verify     (ssn_verify),
      .sb_l1_ssn_valid(l1_ssn_valid),
      .sb_l1_ssn      (l1_ssn),
      .wrap_reset     (wrap_reset),
      .mode_reset     (mode_reset),
      .mode_size      (mode_size),
      .mode_hash      (mode_hash),
      .evt_count      (evt_count),
      .reset_pulse    (reset_pulse)
  );

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Model of the LQ, SQ, memory and the units around the verify pipe
  typedef struct {
    logic live;
    logic [`BSK_OP_W-1:0] op;
    logic [`BSK_AUX_W-1:0] aux;
    logic [PCH-1:0] pc;
    logic [`BSK_CKPT_W-1:0] ckpt;
    logic [SSN-1:0] ssn_older;
    logic done;
    logic [`BSK_RES_W-1:0] status;
    logic split;
    int gran;
    logic [SSN-1:0] nvul_ssn;
    logic [EVT-1:0] nvul_evt;
    logic [XLEN-1:0] value;
    logic [`BSK_CAUSE_W-1:0] cause;
  } load_t;

  typedef struct {
    logic [SSN-1:0] ssn;
    logic addr_valid;
    logic data_valid;
    logic fault;
    logic split;
    int gran;
    logic [`BSK_CKPT_W-1:0] ckpt;
    logic [XLEN-1:0] data;
    logic [`BSK_CAUSE_W-1:0] cause;
    logic [XLEN-1:0] tval;
  } store_t;

  load_t lq[LQN];
  store_t sq[SQN];
  logic [LINE_W-1:0] pool_line[LINES];
  logic [XLEN-1:0] mem[GRANS];
  logic [XLEN-1:0] mem_history[HISTORY][GRANS];
  logic [SSN-1:0] complete_history[HISTORY];

  // SSBF reference: youngest verified store per granule, last event per line
  logic store_ref_valid[GRANS];
  logic [SSN-1:0] store_ref[GRANS];
  logic event_ref_valid[LINES];
  logic [SSN-1:0] event_ref_ssn[LINES];
  logic [EVT-1:0] event_ref_evt[LINES];
  logic [EVT-1:0] count_model;
  logic [SSN-1:0] count_model_ssn;

  // Horizon as the DUT holds it
  logic [LQP-1:0] s_hzn_lq_ptr_held;
  logic [SSN-1:0] s_hzn_ssn_held;

  // Stimulus knobs, changed by phase
  int load_percent;
  int event_percent;
  int stale_percent;
  int fault_per_mille;
  int retry_percent;
  int forward_percent;
  int pool_lines;
  int complete_percent;
  bit hold_horizon;
  bit instant_execute;
  bit dispatch_on;
  bit mode_changes;

  // Re-execution pipe model, one slot per pipe
  logic rx_busy[2];
  int rx_due[2];
  logic [LQI-1:0] rx_idx_pending[2];

  // RETRY wake model: the next re-execution may go once the named fill or a free MSHR is seen
  logic [`BSK_WAKE_W-1:0] rx_sleep_wake;
  logic [`BSK_MSHR_W-1:0] rx_sleep_mshr;
  int rx_fill_due;
  int stat_fill_wakes;
  int stat_mshr_wakes;

  // A re-executed load lay before the horizon when it was sent, and a rollback does not stop it
  logic rx_sent_valid;
  logic [LQP-1:0] rx_sent_ptr;

  // Pending rollback and events
  int rollback_delay;
  logic pending_event;
  int pending_event_line;
  logic pending_event_write;
  logic split_half_written;
  logic prev_rbq;
  logic rbq_must_hold;
  int stat_younger_rollbacks;

  // Statistics
  int stat_ld_commits;
  int stat_st_commits;
  int stat_double_commit_cycles;
  int stat_clean_cycles;
  int stat_clean_double;
  int stat_match;
  int stat_mismatch;
  int stat_retry;
  int stat_fault_rbq;
  int stat_mismatch_rbq;
  int stat_train;
  int stat_resets;
  int stat_reset_pulses;
  int stat_events;
  int stat_hold_cycles;
  int stat_rollbacks;
  int last_commit_cycle;

  // Pool helpers
  function automatic logic [GRAN_W-1:0] gran_addr(int gran);
    return {pool_line[gran/4], 3'(gran % 4)};
  endfunction

  function automatic logic [PA-1:0] gran_pa(int gran);
    return {gran_addr(gran), 3'b000};
  endfunction

  function automatic logic ssn_older(logic [SSN-1:0] a, logic [SSN-1:0] b);
    logic [SSN-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[SSN-1];
  endfunction

  function automatic logic lq_older(logic [LQP-1:0] a, logic [LQP-1:0] b);
    logic [LQP-1:0] diff;
    diff = b - a;
    return (diff != '0) && (int'(diff) <= LQN);
  endfunction

  function automatic logic stamp_newer(logic [SSN-1:0] a_ssn, logic [EVT-1:0] a_evt,
                                       logic [SSN-1:0] b_ssn, logic [EVT-1:0] b_evt);
    if (a_ssn == b_ssn) return a_evt > b_evt;
    return ssn_older(b_ssn, a_ssn);
  endfunction

  // SSBF row from the specification: low line bits or XOR fold, masked to the active rows
  function automatic logic [ROW_W-1:0] ref_row(logic [LINE_W-1:0] line);
    logic [ROW_W-1:0] fold;
    fold = '0;
    for (int bit_index = 0; bit_index < LINE_W; bit_index++) begin
      fold[bit_index%ROW_W] ^= line[bit_index];
    end
    return (mode_hash ? fold : line[ROW_W-1:0]) & (ROW_W'({ROW_W{1'b1}}) >> mode_size);
  endfunction

  // A split access starts at byte 4 of its first granule, so each granule holds
  // half of it. Values are modelled byte by byte, as the SSBF checks them.
  function automatic logic [XLEN-1:0] split_value(logic [XLEN-1:0] low, logic [XLEN-1:0] high);
    return {high[31:0], low[63:32]};
  endfunction

  // Granule contents after a store of the given start granule
  function automatic logic [XLEN-1:0] store_into(logic [XLEN-1:0] old, int gran, store_t entry);
    if (!entry.split && entry.gran == gran) return entry.data;
    if (entry.split && entry.gran == gran) return {entry.data[31:0], old[31:0]};
    if (entry.split && entry.gran + 1 == gran) return {old[63:32], entry.data[63:32]};
    return old;
  endfunction

  // Granule contents in order, from memory snapshot age plus older stores not yet complete
  function automatic logic [XLEN-1:0] granule_value(int gran, logic [SSN-1:0] ssn_older_in,
                                                    int age);
    logic [SSN-1:0] ssn;
    logic [XLEN-1:0] value;
    value = mem_history[age][gran];
    ssn = complete_history[age];
    while (ssn_older(
        ssn, ssn_older_in
    )) begin
      ssn = ssn + 1'b1;
      value = store_into(value, gran, sq[int'(ssn)%SQN]);
    end
    return value;
  endfunction

  function automatic logic [XLEN-1:0] load_value(load_t entry, int age);
    logic [XLEN-1:0] low;
    low = granule_value(entry.gran, entry.ssn_older, age);
    if (!entry.split) return low;
    return split_value(low, granule_value(entry.gran + 1, entry.ssn_older, age));
  endfunction

  function automatic logic [XLEN-1:0] memory_value(int gran, logic split);
    if (!split) return mem[gran];
    return split_value(mem[gran], mem[gran+1]);
  endfunction

  function automatic logic [PA-1:0] access_pa(int gran, logic split);
    return gran_pa(gran) | (split ? PA'(4) : PA'(0));
  endfunction

  // Youngest older store to a granule that has not completed, -1 if none
  function automatic longint youngest_store(int gran, logic split, logic [SSN-1:0] ssn_older_in);
    logic [SSN-1:0] ssn;
    ssn = ssn_older_in;
    while (ssn_older(
        ssn_complete, ssn
    )) begin
      store_t entry;
      entry = sq[int'(ssn)%SQN];
      if (entry.gran == gran || (entry.split && entry.gran + 1 == gran) ||
          (split && (entry.gran == gran + 1 || (entry.split && entry.gran == gran + 1)))) begin
        return longint'(ssn);
      end
      ssn = ssn - 1'b1;
    end
    return -1;
  endfunction

  // Current event count from the specification
  function automatic logic [EVT-1:0] count_now();
    return (count_model_ssn != ssn_complete) ? '0 : count_model;
  endfunction

  function automatic int random_gran(logic split);
    int gran;
    gran = $urandom_range(pool_lines * 4 - 1);
    if (split && gran % 4 == 3) gran = gran - 1;
    return gran;
  endfunction

  // Execute a load: forward, read the L1, or read a stale line
  task automatic execute_load(int idx);
    load_t  entry;
    longint store;
    entry = lq[idx];
    if ($urandom_range(999) < fault_per_mille) begin
      entry.done = 1'b1;
      entry.status = `BSK_RES_FAULT;
      entry.cause = `BSK_CAUSE_LD_PAGE;
      entry.value = {$urandom(), $urandom()};
      lq[idx] = entry;
      return;
    end
    store = youngest_store(entry.gran, entry.split, entry.ssn_older);
    if (store >= 0) begin
      store_t producer;
      producer = sq[int'(store)%SQN];
      if (!entry.split && producer.addr_valid && producer.data_valid && !producer.fault &&
          producer.gran == entry.gran && !producer.split && $urandom_range(
              99
          ) < forward_percent) begin
        entry.value = producer.data;
        entry.nvul_ssn = SSN'(store);
        entry.nvul_evt = '0;
      end else if ($urandom_range(99) < stale_percent) begin
        entry.value = memory_value(entry.gran, entry.split);
        entry.nvul_ssn = ssn_complete;
        entry.nvul_evt = evt_count;
      end else begin
        return;
      end
    end else begin
      entry.value = memory_value(entry.gran, entry.split);
      entry.nvul_ssn = ssn_complete;
      entry.nvul_evt = evt_count;
    end
    entry.done = 1'b1;
    entry.status = `BSK_RES_DATA;
    lq[idx] = entry;
  endtask

  // Check one committed load
  task automatic check_load_commit(logic [LQP-1:0] ptr, logic [SSN-1:0] verify_after);
    load_t entry;
    bit found;
    entry = lq[ptr[LQI-1:0]];
    if (!entry.live || !lq_older(ptr, lq_tail))
      $fatal(1, "cycle %0d: commit of LQ %0d that does not exist", cycle, ptr);
    if (!lq_older(ptr, s_hzn_lq_ptr_held) && !(rx_sent_valid && rx_sent_ptr == ptr))
      $fatal(1, "cycle %0d: LQ %0d committed past the horizon", cycle, ptr);
    if (rx_sent_valid && rx_sent_ptr == ptr) rx_sent_valid = 0;
    if (ssn_older(verify_after, entry.ssn_older)) begin
      $fatal(
          1,
          "cycle %0d: LQ %0d committed before its older store %0d (verified %0d, dispatched %0d, horizon %0d/%0d)",
          cycle, ptr, entry.ssn_older, verify_after, ssn_dispatch, s_hzn_lq_ptr_held,
          s_hzn_ssn_held);
    end
    if (entry.op == `BSK_OP_FENCE) begin
      if (ssn_older(ssn_complete, entry.ssn_older) && entry.aux[4] && entry.aux[1]) begin
        $fatal(1, "cycle %0d: fence %0d committed with older stores incomplete", cycle, ptr);
      end
      return;
    end
    if (!entry.done || entry.status != `BSK_RES_DATA) begin
      $fatal(1, "cycle %0d: LQ %0d committed while not performed (done %0d status %0d)", cycle,
             ptr, entry.done, entry.status);
    end
    found = 0;
    for (int age = 0; age < HISTORY; age++) begin
      if (load_value(entry, age) == entry.value) found = 1;
    end
    if (!found) begin
      $fatal(1, "cycle %0d: LQ %0d committed value %h, in-order value %h", cycle, ptr, entry.value,
             load_value(entry, 0));
    end
  endtask

  // Model step, once per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      lq_tail <= '0;
      lq_commit <= '0;
      ssn_dispatch <= '0;
      ssn_verify <= '0;
      ssn_complete <= '0;
      s_hzn_valid <= 1'b0;
      rb_valid <= 1'b0;
      rx_ready <= 2'b00;
      rxr_valid <= 2'b00;
      wake_fill_valid <= 1'b0;
      wake_mshr_free <= 1'b0;
      rx_sleep_wake = `BSK_WAKE_NOW;
      rx_fill_due = 0;
      stat_fill_wakes = 0;
      stat_mshr_wakes = 0;
      rw_valid <= 1'b0;
      l1_ssn_valid <= 1'b0;
      wrap_reset <= 1'b0;
      mode_reset <= 1'b0;
      s_hzn_lq_ptr_held = '0;
      s_hzn_ssn_held = '0;
      count_model = '0;
      count_model_ssn = '0;
      rx_busy[0] = 0;
      rx_busy[1] = 0;
      rollback_delay = 0;
      pending_event = 0;
      split_half_written = 0;
      prev_rbq = 0;
      rx_sent_valid = 0;
      rbq_must_hold = 0;
      stat_younger_rollbacks = 0;
      for (int gran = 0; gran < GRANS; gran++) store_ref_valid[gran] = 0;
      for (int line = 0; line < LINES; line++) event_ref_valid[line] = 0;
      for (int idx = 0; idx < LQN; idx++) lq[idx].live = 0;
      for (int age = 0; age < HISTORY; age++) begin
        complete_history[age] = '0;
        for (int gran = 0; gran < GRANS; gran++) mem_history[age][gran] = mem[gran];
      end
    end else begin
      logic [LQP-1:0] next_tail;
      logic [SSN-1:0] next_dispatch;
      logic [SSN-1:0] verify_after;
      logic [LQP-1:0] commit_after;
      logic [SSN-1:0] next_complete;
      logic rolling_back;
      logic to_request;
      logic [LQP-1:0] rb_tail;
      logic [SSN-1:0] rb_dispatch;
      logic [EVT-1:0] count_cur;

      cycle++;
      if (cycle % PROGRESS_CYCLES == 0) begin
        $display(
            "cycle %0d: %0d loads and %0d stores committed, %0d re-executions, %0d mismatches, %0d rollbacks",
            cycle, stat_ld_commits, stat_st_commits, stat_match + stat_mismatch + stat_retry,
            stat_mismatch, stat_rollbacks);
      end

      // Read ports answer next cycle with the contents of this cycle
      for (int bank = 0; bank < 2; bank++) begin
        if (lqv_rd_en[bank]) begin
          load_t entry;
          logic [LQI-1:0] idx;
          idx = lqv_rd_idx[bank*LQI+:LQI];
          if (idx[0] != bank[0])
            $fatal(1, "cycle %0d: LQ bank %0d read index %0d", cycle, bank, idx);
          entry = lq[idx];
          lqv_done[bank] <= entry.done;
          lqv_op[bank*3+:3] <= entry.op;
          lqv_size[bank*2+:2] <= `BSK_SIZE_D;
          lqv_signed[bank] <= 1'b0;
          lqv_aux[bank*8+:8] <= entry.aux;
          lqv_pc[bank*PCH+:PCH] <= entry.pc;
          lqv_ckpt[bank*4+:4] <= entry.ckpt;
          lqv_ssn_older[bank*SSN+:SSN] <= entry.ssn_older;
          lqv_status[bank*2+:2] <= entry.status;
          lqv_paddr[bank*PA+:PA] <= access_pa(entry.gran, entry.split);
          lqv_paddr2[bank*PA+:PA] <= entry.split ? gran_pa(entry.gran + 1) : gran_pa(entry.gran);
          lqv_split[bank] <= entry.split;
          lqv_nvul_ssn[bank*SSN+:SSN] <= entry.nvul_ssn;
          lqv_nvul_evt[bank*EVT+:EVT] <= entry.nvul_evt;
          lqv_value[bank*XLEN+:XLEN] <= entry.value;
          lqv_cause[bank*4+:4] <= entry.cause;
          lqv_uncached[bank] <= 1'b0;
        end
      end
      if (sqv_rd_en) begin
        store_t entry;
        entry = sq[int'(sqv_rd_ssn)%SQN];
        sqv_addr_valid <= entry.addr_valid;
        sqv_data_valid <= entry.data_valid;
        sqv_op <= `BSK_OP_STORE;
        sqv_size <= `BSK_SIZE_D;
        sqv_ckpt <= entry.ckpt;
        sqv_paddr <= access_pa(entry.gran, entry.split);
        sqv_paddr2 <= entry.split ? gran_pa(entry.gran + 1) : gran_pa(entry.gran);
        sqv_split <= entry.split;
        sqv_fault <= entry.fault;
        sqv_cause <= entry.cause;
        sqv_tval <= entry.tval;
        if (entry.ssn != sqv_rd_ssn && !ssn_older(ssn_dispatch, sqv_rd_ssn)) begin
          $fatal(1, "cycle %0d: SQ read of SSN %0d finds slot of %0d", cycle, sqv_rd_ssn,
                 entry.ssn);
        end
      end

      // Event count against the specification
      count_cur = count_now();
      if (evt_count != count_cur)
        $fatal(1, "cycle %0d: evt_count %0d, expected %0d", cycle, evt_count, count_cur);

      // Commits against program order and the memory model
      verify_after = ssn_verify + SSN'(st_commit);
      commit_after = lq_commit + LQP'(ld_commit_n);
      if ((ld_commit_n != 0 || st_commit) && rbq_valid) begin
        $fatal(1, "cycle %0d: commit while a rollback request is held", cycle);
      end
      if (ld_commit_n == 3) $fatal(1, "cycle %0d: ld_commit_n is 3", cycle);
      if (performed) $fatal(1, "cycle %0d: performed raised with no performed operation", cycle);
      for (int slot = 0; slot < int'(ld_commit_n); slot++) begin
        check_load_commit(lq_commit + LQP'(slot), verify_after);
      end
      if (st_commit) begin
        store_t entry;
        logic [SSN-1:0] ssn;
        ssn   = ssn_verify + 1'b1;
        entry = sq[int'(ssn)%SQN];
        if (entry.ssn != ssn || !ssn_older(ssn_verify, ssn_dispatch + 1'b1))
          $fatal(1, "cycle %0d: commit of store %0d that does not exist", cycle, ssn);
        if (ssn_older(s_hzn_ssn_held, ssn))
          $fatal(1, "cycle %0d: store %0d committed past the horizon", cycle, ssn);
        if (!entry.addr_valid || !entry.data_valid || entry.fault)
          $fatal(1, "cycle %0d: store %0d committed unready", cycle, ssn);
        if (lq_older(
                commit_after, lq_tail
            ) && lq[commit_after[LQI-1:0]].live && ssn_older(
                lq[commit_after[LQI-1:0]].ssn_older, ssn
            )) begin
          $fatal(1, "cycle %0d: store %0d committed before older LQ %0d", cycle, ssn, commit_after);
        end
        store_ref_valid[entry.gran] = 1;
        store_ref[entry.gran] = ssn;
        if (entry.split) begin
          store_ref_valid[entry.gran+1] = 1;
          store_ref[entry.gran+1] = ssn;
        end
      end
      stat_ld_commits += int'(ld_commit_n);
      stat_st_commits += int'(st_commit);
      if (ld_commit_n == 2) stat_double_commit_cycles++;
      if (instant_execute) begin
        stat_clean_cycles++;
        if (ld_commit_n == 2) stat_clean_double++;
      end
      if (ld_commit_n != 0 || st_commit) last_commit_cycle = cycle;
      if (cycle - last_commit_cycle > WATCHDOG_CYCLES)
        $fatal(1, "cycle %0d: no commit for %0d cycles", cycle, WATCHDOG_CYCLES);

      // A mismatch of a load that the rollback of this cycle leaves alone is still taken
      for (int pipe = 0; pipe < 2; pipe++) begin
        if (rxr_valid[pipe] && rxr_status[pipe*2+:2] == `BSK_RX_MISMATCH) begin
          logic [LQI-1:0] idx;
          logic squashed;
          idx = rxr_lq_idx[pipe*LQI+:LQI];
          squashed = rb_valid && (int'(LQI'(idx - rb_lq_ptr[LQI-1:0])) <
                                  int'(LQP'(rb_old_lq_ptr - rb_lq_ptr)));
          if (!squashed && !mismatch)
            $fatal(1, "cycle %0d: mismatch of LQ %0d not taken", cycle, idx);
        end
      end

      // Rollback request held across a rollback after its position
      if (rbq_must_hold && !rbq_valid) begin
        $fatal(1, "cycle %0d: rollback request dropped by a rollback after its position", cycle);
      end
      rbq_must_hold = 0;
      if (rb_valid && rbq_valid) begin
        rbq_must_hold = lq_older(rbq_lq_ptr, rb_lq_ptr) || ssn_older(rbq_ssn, rb_ssn);
        if (rbq_must_hold) stat_younger_rollbacks++;
      end

      // Rollback request fields
      if (rbq_valid && !prev_rbq) begin
        if (rbq_kind == `BSK_RBQ_MISMATCH) begin
          load_t entry;
          logic [LQP-1:0] ptr;
          ptr   = lq_commit - 1'b1;
          entry = lq[ptr[LQI-1:0]];
          stat_mismatch_rbq++;
          if (rbq_lq_ptr != ptr || rbq_ckpt != entry.ckpt || rbq_ssn != entry.ssn_older) begin
            $fatal(1, "cycle %0d: MISMATCH request at %0d/%0d ckpt %0d, expected %0d/%0d ckpt %0d",
                   cycle, rbq_lq_ptr, rbq_ssn, rbq_ckpt, ptr, entry.ssn_older, entry.ckpt);
          end
        end else if (rbq_kind == `BSK_RBQ_FAULT) begin
          logic [SSN-1:0] ssn;
          logic load_first;
          load_t entry;
          ssn = ssn_verify + 1'b1;
          entry = lq[lq_commit[LQI-1:0]];
          load_first = lq_older(lq_commit, lq_tail) && ssn_older(entry.ssn_older, ssn);
          load_first = load_first || !ssn_older(ssn_verify, ssn_dispatch);
          stat_fault_rbq++;
          if (load_first) begin
            if (!entry.done || entry.status != `BSK_RES_FAULT || rbq_lq_ptr != lq_commit ||
                rbq_ssn != entry.ssn_older || rbq_ckpt != entry.ckpt || rbq_cause != entry.cause ||
                rbq_tval != entry.value) begin
              $fatal(1, "cycle %0d: FAULT request does not match load %0d", cycle, lq_commit);
            end
          end else begin
            store_t store;
            store = sq[int'(ssn)%SQN];
            if (!store.fault || rbq_ssn != ssn - 1'b1 || rbq_lq_ptr != lq_commit ||
                rbq_ckpt != store.ckpt || rbq_cause != store.cause || rbq_tval != store.tval) begin
              $fatal(1, "cycle %0d: FAULT request does not match store %0d", cycle, ssn);
            end
          end
        end else begin
          $fatal(1, "cycle %0d: unexpected rollback request kind %0d", cycle, rbq_kind);
        end
        rollback_delay = 1 + $urandom_range(4);
      end
      prev_rbq = rbq_valid;
      if (train_valid) begin
        stat_train++;
        // Every re-execution whose stamp came from a store entry trains, matched or not
        if (ld_commit_n != 2'd1)
          $fatal(1, "cycle %0d: training without the commit of a re-executed load", cycle);
        if (train_pc != lq[lq_commit[LQI-1:0]].pc)
          $fatal(1, "cycle %0d: training PC %h", cycle, train_pc);
      end

      // Apply commits
      lq_commit  <= commit_after;
      ssn_verify <= verify_after;
      for (int slot = 0; slot < int'(ld_commit_n); slot++)
      lq[lq_commit[LQI-1:0]+LQI'(slot)].live = 0;
      wrap_reset <= st_commit && (verify_after[SSN-3:0] == '0);
      if (wrap_reset) stat_resets++;
      if (reset_pulse) stat_reset_pulses++;

      // Re-execution pipe: accept, then answer three cycles later
      for (int pipe = 0; pipe < 2; pipe++) begin
        rxr_valid[pipe] <= 1'b0;
        if (rx_valid[pipe] && rx_ready[pipe]) begin
          load_t entry;
          logic [LQI-1:0] idx;
          idx   = rx_lq_idx[pipe*LQI+:LQI];
          entry = lq[idx];
          if (rx_busy[pipe]) $fatal(1, "cycle %0d: second re-execution on pipe %0d", cycle, pipe);
          if (rx_sleep_wake != `BSK_WAKE_NOW)
            $fatal(1, "cycle %0d: re-execution sent before its wake condition", cycle);
          if (idx[0] != pipe[0] || !rx_started)
            $fatal(1, "cycle %0d: re-execution of %0d on pipe %0d", cycle, idx, pipe);
          if (ssn_older(ssn_complete, entry.ssn_older))
            $fatal(
                1, "cycle %0d: re-execution of %0d before its older stores completed", cycle, idx
            );
          if (rx_value[pipe*XLEN+:XLEN] != entry.value || rx_paddr[pipe*PA+:PA] != access_pa(
                  entry.gran, entry.split
              ) || rx_split[pipe] != entry.split) begin
            $fatal(1, "cycle %0d: re-execution packet of %0d differs from the LQ", cycle, idx);
          end
          rx_busy[pipe] = 1;
          rx_sent_valid = 1;
          rx_sent_ptr = lq_commit;
          rx_due[pipe] = cycle + 3;
          rx_idx_pending[pipe] = idx;
        end
        if (rx_busy[pipe] && cycle >= rx_due[pipe]) begin
          load_t entry;
          logic [XLEN-1:0] value;
          entry = lq[rx_idx_pending[pipe]];
          value = memory_value(entry.gran, entry.split);
          rx_busy[pipe] = 0;
          rxr_valid[pipe] <= 1'b1;
          rxr_lq_idx[pipe*LQI+:LQI] <= rx_idx_pending[pipe];
          rxr_value[pipe*XLEN+:XLEN] <= value;
          rxr_wake[pipe*`BSK_WAKE_W+:`BSK_WAKE_W] <= `BSK_WAKE_NOW;
          if ($urandom_range(99) < retry_percent) begin
            int kind;
            rxr_status[pipe*2+:2] <= `BSK_RX_RETRY;
            stat_retry++;
            kind = $urandom_range(9);
            if (kind < 5) begin
              rx_sleep_wake = `BSK_WAKE_FILL;
              rx_sleep_mshr = `BSK_MSHR_W'($urandom);
              rx_fill_due   = cycle + $urandom_range(12);
              rxr_wake[pipe*`BSK_WAKE_W+:`BSK_WAKE_W] <= `BSK_WAKE_FILL;
              rxr_mshr[pipe*`BSK_MSHR_W+:`BSK_MSHR_W] <= rx_sleep_mshr;
            end else if (kind < 7) begin
              rx_sleep_wake = `BSK_WAKE_MSHR;
              rxr_wake[pipe*`BSK_WAKE_W+:`BSK_WAKE_W] <= `BSK_WAKE_MSHR;
            end
          end else if (value == entry.value) begin
            rxr_status[pipe*2+:2] <= `BSK_RX_MATCH;
            stat_match++;
          end else begin
            rxr_status[pipe*2+:2] <= `BSK_RX_MISMATCH;
            entry.value = value;
            entry.nvul_ssn = ssn_complete;
            entry.nvul_evt = count_cur;
            lq[rx_idx_pending[pipe]] = entry;
            stat_mismatch++;
          end
        end
        rx_ready[pipe] <= ($urandom_range(99) < 70);
      end

      // Fill and free-MSHR broadcasts, seen by the unit in the next cycle
      // A broadcast seen together with the RETRY result counts for it.
      begin
        logic [`BSK_MSHR_W-1:0] other_mshr;
        logic free_next;
        wake_fill_valid <= 1'b0;
        if (rx_sleep_wake == `BSK_WAKE_FILL && cycle >= rx_fill_due) begin
          wake_fill_valid <= 1'b1;
          wake_fill_mshr  <= rx_sleep_mshr;
          rx_sleep_wake = `BSK_WAKE_NOW;
          stat_fill_wakes++;
        end else if ($urandom_range(99) < 20) begin
          other_mshr = `BSK_MSHR_W'($urandom);
          wake_fill_valid <= 1'b1;
          wake_fill_mshr  <= other_mshr;
          if (rx_sleep_wake == `BSK_WAKE_FILL && other_mshr == rx_sleep_mshr) begin
            rx_sleep_wake = `BSK_WAKE_NOW;
          end
        end
        free_next = ($urandom_range(99) < 30);
        wake_mshr_free <= free_next;
        if (rx_sleep_wake == `BSK_WAKE_MSHR && free_next) begin
          rx_sleep_wake = `BSK_WAKE_NOW;
          stat_mshr_wakes++;
        end
      end

      // Rollback taken this cycle: squash after the mark, keep what committed meanwhile
      if (rb_valid) begin
        logic [LQP-1:0] old_tail;
        old_tail = rb_old_lq_ptr;
        rb_tail = lq_older(rb_lq_ptr, commit_after) ? commit_after : rb_lq_ptr;
        rb_dispatch = ssn_older(rb_ssn, verify_after) ? verify_after : rb_ssn;
        for (logic [LQP-1:0] ptr = rb_tail; ptr != old_tail; ptr++) lq[ptr[LQI-1:0]].live = 0;
        for (int pipe = 0; pipe < 2; pipe++) begin
          if (rx_busy[pipe] && !lq[rx_idx_pending[pipe]].live) rx_busy[pipe] = 0;
        end
        if (rx_sent_valid && !lq[rx_sent_ptr[LQI-1:0]].live) rx_sleep_wake = `BSK_WAKE_NOW;
        s_hzn_lq_ptr_held = lq_commit;
        s_hzn_ssn_held = ssn_verify;
        stat_rollbacks++;
      end

      // Rollback for next cycle, after a request or at random
      // A random rollback may come while a request waits, and then its mark lies after the request.
      rolling_back = 0;
      to_request   = 0;
      rb_valid <= 1'b0;
      if (rb_valid) begin
        rolling_back = 0;
      end else if (rollback_delay > 0) begin
        rollback_delay--;
        if (rollback_delay == 0) begin
          rolling_back = 1;
          to_request   = rbq_valid;
        end else if ($urandom_range(99) < 10) begin
          rolling_back = 1;
        end
      end else if (dispatch_on && $urandom_range(9999) < 5) begin
        rolling_back = 1;
      end

      // Load execution
      begin
        for (int attempt = 0; attempt < 4; attempt++) begin
          logic [LQP-1:0] ptr;
          int span;
          span = int'(LQP'(lq_tail - lq_commit));
          if (attempt < 2 && span > 16) span = 16;
          if (span > 0) begin
            ptr = lq_commit + LQP'($urandom_range(span - 1));
            if (lq[ptr[LQI-1:0]].live && !lq[ptr[LQI-1:0]].done && lq[ptr[LQI-1:0]].op == `BSK_OP_LOAD) begin
              execute_load(int'(ptr[LQI-1:0]));
            end
          end
        end
      end

      // Store address and data arrival
      for (int attempt = 0; attempt < 3; attempt++) begin
        int span;
        span = int'(SSN'(ssn_dispatch - ssn_verify));
        if (attempt == 0 && span > 8) span = 8;
        if (span > 0) begin
          logic [SSN-1:0] ssn;
          ssn = ssn_verify + 1'b1 + SSN'($urandom_range(span - 1));
          if ($urandom_range(1) == 0 && !sq[int'(ssn)%SQN].addr_valid) begin
            sq[int'(ssn)%SQN].addr_valid = 1;
            if ($urandom_range(999) < fault_per_mille) sq[int'(ssn)%SQN].fault = 1;
          end else begin
            sq[int'(ssn)%SQN].data_valid = 1;
          end
        end
      end

      // Line event active this cycle: reference stamp, then the other agent's write
      if (pending_event) begin
        logic [SSN-1:0] stamp_ssn;
        logic [EVT-1:0] stamp_evt;
        if (l1_ssn_valid) begin
          stamp_ssn = l1_ssn + 1'b1;
          stamp_evt = '0;
        end else if (count_cur == '1) begin
          stamp_ssn = ssn_complete + 1'b1;
          stamp_evt = '0;
        end else begin
          stamp_ssn = ssn_complete;
          stamp_evt = count_cur + 1'b1;
        end
        if (!event_ref_valid[pending_event_line] || stamp_newer(
                stamp_ssn,
                stamp_evt,
                event_ref_ssn[pending_event_line],
                event_ref_evt[pending_event_line]
            )) begin
          event_ref_ssn[pending_event_line] = stamp_ssn;
          event_ref_evt[pending_event_line] = stamp_evt;
        end
        event_ref_valid[pending_event_line] = 1;
        count_model = (count_cur == '1) ? count_cur : count_cur + 1'b1;
        if (pending_event_write)
          mem[pending_event_line*4+$urandom_range(3)] = {$urandom(), $urandom()};
        stat_events++;
      end else begin
        count_model = count_cur;
      end
      count_model_ssn = ssn_complete;
      pending_event   = 0;
      rw_valid <= 1'b0;
      if (!rolling_back && $urandom_range(99) < event_percent) begin
        pending_event = 1;
        pending_event_line = $urandom_range(LINES - 1);
        pending_event_write = ($urandom_range(99) < 60);
        rw_valid <= 1'b1;
        rw_line  <= pool_line[pending_event_line];
      end

      // Store completion into memory, the first granule of a split store one cycle early
      next_complete = ssn_complete;
      if (ssn_older(ssn_complete, ssn_verify) && $urandom_range(99) < complete_percent) begin
        store_t entry;
        entry = sq[int'(SSN'(ssn_complete+1'b1))%SQN];
        if (entry.split && !split_half_written && $urandom_range(1) == 0) begin
          mem[entry.gran] = store_into(mem[entry.gran], entry.gran, entry);
          split_half_written = 1;
          l1_ssn_valid <= 1'b1;
          l1_ssn <= ssn_complete + 1'b1;
        end else begin
          mem[entry.gran] = store_into(mem[entry.gran], entry.gran, entry);
          if (entry.split) mem[entry.gran+1] = store_into(mem[entry.gran+1], entry.gran + 1, entry);
          split_half_written = 0;
          next_complete = ssn_complete + 1'b1;
          l1_ssn_valid <= 1'b0;
        end
      end
      ssn_complete <= next_complete;

      // Dispatch
      next_tail = lq_tail;
      next_dispatch = ssn_dispatch;
      if (rb_valid) begin
        next_tail = rb_tail;
        next_dispatch = rb_dispatch;
      end else if (dispatch_on) begin
        for (int slot = 0; slot < 3; slot++) begin
          if ($urandom_range(99) < load_percent) begin
            if (int'(LQP'(next_tail - lq_commit)) < LQN - 2) begin
              load_t entry;
              entry.live = 1;
              entry.op = ($urandom_range(99) < 2) ? `BSK_OP_FENCE : `BSK_OP_LOAD;
              entry.aux = ($urandom_range(1) == 0) ? 8'h12 : 8'h00;
              entry.pc = PCH'($urandom_range(15) * 4);
              entry.ckpt = 4'($urandom_range(15));
              entry.ssn_older = next_dispatch;
              entry.done = 0;
              entry.status = `BSK_RES_DATA;
              entry.split = ($urandom_range(99) < 5);
              entry.gran = random_gran(entry.split);
              entry.cause = '0;
              entry.value = '0;
              entry.nvul_ssn = '0;
              entry.nvul_evt = '0;
              lq[next_tail[LQI-1:0]] = entry;
              if (instant_execute && entry.op == `BSK_OP_LOAD)
                execute_load(int'(next_tail[LQI-1:0]));
              next_tail++;
            end
          end else if (int'(SSN'(next_dispatch - ssn_complete)) < SQN - 1) begin
            store_t entry;
            next_dispatch++;
            entry.ssn = next_dispatch;
            entry.addr_valid = instant_execute;
            entry.data_valid = instant_execute;
            entry.fault = 0;
            entry.split = ($urandom_range(99) < 5);
            entry.gran = random_gran(entry.split);
            entry.ckpt = 4'($urandom_range(15));
            entry.data = {$urandom(), $urandom()};
            entry.cause = `BSK_CAUSE_ST_PAGE;
            entry.tval = {$urandom(), $urandom()};
            sq[int'(next_dispatch)%SQN] = entry;
          end
        end
      end
      lq_tail <= next_tail;
      ssn_dispatch <= next_dispatch;
      if (rolling_back) begin
        rb_valid <= 1'b1;
        rb_old_lq_ptr <= next_tail;
        if (to_request) begin
          rb_lq_ptr <= rbq_lq_ptr;
          rb_ssn <= rbq_ssn;
        end else begin
          logic [LQP-1:0] mark;
          mark = commit_after + LQP'($urandom_range(int'(LQP'(next_tail - commit_after))));
          rb_lq_ptr <= mark;
          rb_ssn <= (mark == next_tail) ? next_dispatch : lq[mark[LQI-1:0]].ssn_older;
        end
      end

      // Horizon, which the core never moves in a rollback cycle
      s_hzn_valid <= 1'b0;
      if (!rolling_back && !hold_horizon && $urandom_range(99) < 70) begin
        s_hzn_valid <= 1'b1;
        s_hzn_lq_ptr <= next_tail;
        s_hzn_ssn <= next_dispatch;
      end
      if (s_hzn_valid) begin
        s_hzn_lq_ptr_held = s_hzn_lq_ptr;
        s_hzn_ssn_held = s_hzn_ssn;
      end
      if (hold_horizon) stat_hold_cycles++;

      // SSBF mode change
      mode_reset <= 1'b0;
      if (mode_changes && $urandom_range(999) < 2) begin
        mode_reset <= 1'b1;
        mode_size  <= 2'($urandom_range(3));
        mode_hash  <= 1'($urandom_range(1));
      end

      // Memory history for the commit check
      for (int age = HISTORY - 1; age > 0; age--) begin
        complete_history[age] = complete_history[age-1];
        for (int gran = 0; gran < GRANS; gran++) mem_history[age][gran] = mem_history[age-1][gran];
      end
      complete_history[0] = next_complete;
      for (int gran = 0; gran < GRANS; gran++) mem_history[0][gran] = mem[gran];
    end
  end

  // Read the store stamp a full-granule lookup of an entry would take
  // The entry word is {tag, youngest SSN, its byte mask, prior stamp}.
  localparam int SSBF_TAG_W = 6;
  // A store in its write cycle is taken at its own SSN, which is never lower.
  task automatic entry_stamp(input logic [ROW_W+2:0] idx, input logic [LINE_W-1:0] line,
                             output logic valid, output logic [SSN-1:0] ssn);
    logic [2*SSN+8+SSBF_TAG_W-1:0] word;
    logic [ROW_W-1:0] row;
    row = idx[ROW_W+2:3];
    word = u_ssbf.u_store_copy.memory_reg[idx];
    valid = u_ssbf.entry_valid_reg[idx];
    if (word[2*SSN+8+:SSBF_TAG_W] == line[ROW_W+:SSBF_TAG_W]) ssn = word[SSN+8+:SSN];
    else ssn = u_ssbf.alias_ssn_reg[row];
    if (u_ssbf.write_valid_reg && u_ssbf.write_idx_reg == idx) begin
      valid = 1'b1;
      ssn   = u_ssbf.write_ssn_reg;
    end
  endtask

  // SSBF invariant: no lookup older than the youngest verified store or the last line event
  always @(posedge clk) begin
    // The arrays still hold the old mapping while the mode reset is applied
    if (rst_n && !mode_reset) begin
      for (int gran = 0; gran < GRANS; gran++) begin
        logic [ROW_W+2:0] idx;
        logic [SSN-1:0] look_ssn;
        logic [EVT-1:0] look_evt;
        logic store_valid;
        logic [SSN-1:0] store_ssn;
        int line;
        line = gran / 4;
        idx = {ref_row(pool_line[line]), 3'(gran % 4)};
        look_ssn = u_ssbf.floor_ssn_reg;
        look_evt = u_ssbf.floor_evt_reg;
        entry_stamp(idx, pool_line[line], store_valid, store_ssn);
        if (store_valid && stamp_newer(store_ssn, '0, look_ssn, look_evt)) begin
          look_ssn = store_ssn;
          look_evt = '0;
        end
        if (u_ssbf.event_valid_reg[idx[ROW_W+2:3]] && stamp_newer(
                u_ssbf.event_ssn_reg[idx[ROW_W+2:3]],
                u_ssbf.event_evt_reg[idx[ROW_W+2:3]],
                look_ssn,
                look_evt
            )) begin
          look_ssn = u_ssbf.event_ssn_reg[idx[ROW_W+2:3]];
          look_evt = u_ssbf.event_evt_reg[idx[ROW_W+2:3]];
        end
        // Count the line event held for its row write, as the lookups do
        if (u_ssbf.event_pend_valid && (u_ssbf.event_pend_all_reg ||
                                        u_ssbf.event_row == idx[ROW_W+2:3]) && stamp_newer(
                u_ssbf.event_pend_ssn_reg, u_ssbf.event_pend_evt_reg, look_ssn, look_evt
            )) begin
          look_ssn = u_ssbf.event_pend_ssn_reg;
          look_evt = u_ssbf.event_pend_evt_reg;
        end
        // Count a store taken in a reset cycle, which raises the floor next
        if (u_ssbf.write_valid_reg && u_ssbf.write_late_reg && stamp_newer(
                u_ssbf.write_ssn_reg, '0, look_ssn, look_evt
            )) begin
          look_ssn = u_ssbf.write_ssn_reg;
          look_evt = '0;
        end
        if (store_ref_valid[gran] && (ssn_verify - store_ref[gran]) < WINDOW && stamp_newer(
                store_ref[gran], '0, look_ssn, look_evt
            )) begin
          $fatal(1, "cycle %0d: SSBF granule %0d reads %0d.%0d, below verified store %0d", cycle,
                 gran, look_ssn, look_evt, store_ref[gran]);
        end
        if (event_ref_valid[line] && (ssn_verify + 1'b1 - event_ref_ssn[line]) < WINDOW &&
            stamp_newer(
                event_ref_ssn[line], event_ref_evt[line], look_ssn, look_evt
            )) begin
          $fatal(1, "cycle %0d: SSBF granule %0d reads %0d.%0d, below line event %0d.%0d", cycle,
                 gran, look_ssn, look_evt, event_ref_ssn[line], event_ref_evt[line]);
        end
      end
    end
  end

  // Run one phase and report it
  task automatic run_phase(string name, int cycles);
    int start_loads;
    int start_stores;
    start_loads  = stat_ld_commits;
    start_stores = stat_st_commits;
    $display("phase %s: %0d cycles", name, cycles);
    repeat (cycles) @(posedge clk);
    $display("phase %s: %0d loads, %0d stores committed", name, stat_ld_commits - start_loads,
             stat_st_commits - start_stores);
  endtask

  // Stop dispatch and wait until everything dispatched has committed
  task automatic drain(string name);
    int waited;
    dispatch_on = 0;
    hold_horizon = 0;
    fault_per_mille = 0;
    waited = 0;
    while ((lq_commit != lq_tail || ssn_verify != ssn_dispatch || rbq_valid || rollback_delay != 0) &&
           waited < WATCHDOG_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= WATCHDOG_CYCLES) begin
      $fatal(1, "%s: drain stuck at LQ %0d/%0d SSN %0d/%0d", name, lq_commit, lq_tail, ssn_verify,
             ssn_dispatch);
    end
    $display("%s: drained in %0d cycles", name, waited);
    dispatch_on = 1;
  endtask

  initial begin
    int cycles;
    int hash;
    int size;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 30000;
    if (!$value$plusargs("ssbf_hash=%d", hash)) hash = 0;
    if (!$value$plusargs("ssbf_size=%d", size)) size = 0;
    mode_hash = 1'(hash);
    mode_size = 2'(size);
    mode_changes = $test$plusargs("mode_changes");

    // Pool lines and memory
    for (int line = 0; line < LINES; line++) begin
      pool_line[line] = {30'($urandom()), 12'(line * 3 + 1)};
    end
    pool_line[6] = pool_line[0] ^ {LINE_W{1'b0}} ^ (LINE_W'(1) << 20);
    pool_line[7] = pool_line[1] ^ (LINE_W'(1) << 9);
    for (int gran = 0; gran < GRANS; gran++) mem[gran] = {$urandom(), $urandom()};

    cycle = 0;
    last_commit_cycle = 0;
    dispatch_on = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Clean loads, executed at dispatch, two commits a cycle expected
    load_percent = 100;
    event_percent = 0;
    stale_percent = 0;
    fault_per_mille = 0;
    retry_percent = 0;
    complete_percent = 100;
    forward_percent = 100;
    pool_lines = LINES - 2;
    hold_horizon = 0;
    instant_execute = 1;
    dispatch_on = 1;
    run_phase("clean loads", 2000);
    drain("clean loads");
    $display("clean loads: %0d of %0d cycles committed two loads", stat_clean_double,
             stat_clean_cycles);
    if (stat_clean_double * 10 < stat_clean_cycles * 7)
      $fatal(1, "clean loads committed two per cycle in under 70%% of cycles");

    // Clean mix of loads and stores
    load_percent = 66;
    stat_clean_cycles = 0;
    stat_clean_double = 0;
    run_phase("clean mix", 2000);
    drain("clean mix");
    $display("clean mix: %0d of %0d cycles committed two loads", stat_clean_double,
             stat_clean_cycles);
    instant_execute = 0;

    // Horizon held back: nothing may commit past it
    load_percent = 60;
    stale_percent = 30;
    hold_horizon = 1;
    run_phase("horizon hold", 300);
    hold_horizon = 0;
    run_phase("horizon release", 300);

    // Aliasing random traffic with line events, stale reads, faults and retries
    event_percent = 8;
    stale_percent = 40;
    forward_percent = 80;
    pool_lines = LINES;
    fault_per_mille = 3;
    retry_percent = 20;
    complete_percent = 40;
    run_phase("random", cycles);
    drain("random");

    // Verified stores wait for completion while events hit their lines
    complete_percent = 3;
    event_percent = 25;
    run_phase("events on buffered stores", cycles / 4);
    complete_percent = 40;
    drain("events on buffered stores");

    // Results
    $display("loads %0d stores %0d, two-load cycles %0d", stat_ld_commits, stat_st_commits,
             stat_double_commit_cycles);
    $display("re-executions: %0d match, %0d mismatch, %0d retry; %0d trainings", stat_match,
             stat_mismatch, stat_retry, stat_train);
    $display("retry wakes: %0d fill, %0d free MSHR", stat_fill_wakes, stat_mshr_wakes);
    $display("rollback requests: %0d mismatch, %0d fault; %0d rollbacks, %0d after a held request",
             stat_mismatch_rbq, stat_fault_rbq, stat_rollbacks, stat_younger_rollbacks);
    $display("line events %0d, conservative resets %0d (%0d pulses), horizon hold cycles %0d",
             stat_events, stat_resets, stat_reset_pulses, stat_hold_cycles);
    if (stat_match == 0 || stat_mismatch == 0 || stat_retry == 0)
      $fatal(1, "a re-execution outcome was never seen");
    if (stat_fault_rbq == 0 || stat_mismatch_rbq == 0)
      $fatal(1, "a rollback request kind was never seen");
    if (stat_fill_wakes == 0 || stat_mshr_wakes == 0) $fatal(1, "a retry wake kind was never seen");
    if (stat_younger_rollbacks == 0) $fatal(1, "no rollback came after a held request");
    if (stat_train == 0) $fatal(1, "no predictor training seen");
    if (stat_events == 0) $fatal(1, "no line events");
    if (stat_resets == 0 && SSN <= 12) $fatal(1, "small SSN build never crossed a wrap reset");
    if (stat_reset_pulses < stat_resets)
      $fatal(1, "reset_pulse count %0d below resets %0d", stat_reset_pulses, stat_resets);
    $display("TEST PASSED");
    $finish;
  end

endmodule
