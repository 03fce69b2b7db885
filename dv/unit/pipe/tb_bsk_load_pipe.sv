// Load pipe unit testbench

`include "bsk_defines.vh"

module tb_bsk_load_pipe;

  localparam int SSN = `BSK_SSN_W;
  localparam int LQI = `BSK_LQ_IDX_W;
  localparam int LQP = `BSK_LQ_PTR_W;
  localparam int MSHRS = 4;
  localparam int WALK_CYCLES = 8;
  localparam int LOG = 64;
  localparam int WATCHDOG = 200000;

  // Outcomes of one part, as the reference model sees them
  localparam int ST_DATA = 0;
  localparam int ST_REPLAY = 1;
  localparam int ST_FAULT = 2;
  localparam int ST_DEFER = 3;

  // ---------------------------------------------------------------------
  // Transactions
  // ---------------------------------------------------------------------

  // Lint counts every class member as unused, so that check is off for the classes.
  /* verilator lint_off UNUSEDSIGNAL */
  class Part;
    int s1_cycle;
    logic [63:0] va;
    logic [3:0] len;
    logic [47:0] pa;
    logic lookup;
    logic tlb_miss;
    logic tlb_fault;
    logic [3:0] tlb_cause;
    logic chk_fault;
    logic [3:0] chk_cause;
    logic uncached;
    logic l1_read;
    logic l1_hit;
    logic l1_err;
    logic mshr_hit;
    logic [4:0] mshr_id;
    logic grant;
    logic ack;
    logic [4:0] ack_id;
    logic cancel;
    logic [SSN-1:0] complete_s3;
    logic [2:0] evt_s3;
    logic [63:0] word;
    // Part outcome
    int status;
    logic [2:0] wake;
    logic [SSN-1:0] arg;
    logic [3:0] cause;
    logic [63:0] tval;
    logic tlb_replay;
    logic kept;
    logic forward;
    logic [63:0] raw;
    logic [SSN-1:0] nvul_ssn;
    logic [2:0] nvul_evt;
  endclass

  class Load;
    int id;
    bit rx;
    logic [LQI-1:0] idx;
    logic [2:0] op;
    logic [1:0] size;
    logic is_signed;
    logic [63:0] va;
    logic [15:0] asid;
    logic [SSN-1:0] ssn_older;
    logic pred_hit;
    logic [SSN-1:0] pred_ssn;
    logic [47:0] rx_paddr;
    logic [47:0] rx_paddr2;
    logic [63:0] rx_value;
    bit split;
    int nparts;
    Part parts[2];
    bit squashed;
    bit pred;
    bit mark;
    // SQ entry as read in S1
    logic fw_match;
    logic fw_addr_valid;
    logic fw_data_valid;
    logic fw_fault;
    logic [2:0] fw_op;
    logic [1:0] fw_size;
    logic [47:0] fw_paddr;
    logic fw_split;
    logic [63:0] fw_data;
  endclass
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------

  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic s_ld_valid;
  logic s_ld_ready;
  logic [LQI-1:0] s_ld_lq_idx;
  logic [2:0] s_ld_op;
  logic [1:0] s_ld_size;
  logic s_ld_signed;
  logic [SSN-1:0] s_ld_ssn_older;
  logic s_ld_pred_hit;
  logic [SSN-1:0] s_ld_pred_ssn;
  logic [63:0] s_ld_base;
  logic [11:0] s_ld_imm;
  logic [15:0] s_ld_asid;
  logic m_ldr_valid;
  logic [LQI-1:0] m_ldr_lq_idx;
  logic [1:0] m_ldr_status;
  logic [63:0] m_ldr_data;
  logic [3:0] m_ldr_cause;
  logic [2:0] m_ldr_wake;
  logic [SSN-1:0] m_ldr_wake_arg;
  logic s_rx_valid;
  logic s_rx_ready;
  logic [LQI-1:0] s_rx_lq_idx;
  logic [1:0] s_rx_size;
  logic s_rx_signed;
  logic [47:0] s_rx_paddr;
  logic [47:0] s_rx_paddr2;
  logic s_rx_split;
  logic [63:0] s_rx_value;
  logic m_rxr_valid;
  logic [LQI-1:0] m_rxr_lq_idx;
  logic [1:0] m_rxr_status;
  logic [63:0] m_rxr_value;
  logic m_tlb_valid;
  logic [63:0] m_tlb_va;
  logic m_tlb_store;
  logic m_tlb_atomic;
  logic [3:0] m_tlb_len;
  logic m_tlb_hit;
  logic m_tlb_miss;
  logic [47:0] m_tlb_pa;
  logic m_tlb_fault;
  logic [3:0] m_tlb_cause;
  logic m_tlb_chk_fault;
  logic [3:0] m_tlb_chk_cause;
  logic m_tlb_uncached;
  logic m_l1_s1_valid;
  logic [5:0] m_l1_s1_set;
  logic m_l1_s2_valid;
  logic [35:0] m_l1_s2_ptag;
  logic m_l1_s2_hit;
  logic [2:0] m_l1_s2_way;
  logic m_l1_s2_mshr_hit;
  logic [4:0] m_l1_s2_mshr_id;
  logic m_l1_s2_err;
  logic m_l1_s3_rd_valid;
  logic [5:0] m_l1_s3_set;
  logic [2:0] m_l1_s3_way;
  logic [2:0] m_l1_s3_bank;
  logic m_l1_s3_grant;
  logic m_l1_s3_miss_valid;
  logic [41:0] m_l1_s3_miss_line;
  logic m_l1_s3_miss_unique;
  logic [`BSK_LQ_IDX_W-1:0] m_l1_s3_lq_idx;
  logic m_l1_s3_miss_ack;
  logic [4:0] m_l1_s3_miss_id;
  logic [63:0] m_l1_s4_data;
  logic m_l1_s4_kept;
  logic m_l1_s4_cancel;
  logic m_fw_rd_en;
  logic [SSN-1:0] m_fw_rd_ssn;
  logic m_fw_ssn_match;
  logic m_fw_addr_valid;
  logic m_fw_data_valid;
  logic [2:0] m_fw_op;
  logic [1:0] m_fw_size;
  logic [47:0] m_fw_paddr;
  logic m_fw_split;
  logic [63:0] m_fw_data;
  logic m_fw_fault;
  logic m_exe_valid;
  logic [LQI-1:0] m_exe_lq_idx;
  logic [1:0] m_exe_status;
  logic [47:0] m_exe_paddr;
  logic [47:0] m_exe_paddr2;
  logic m_exe_split;
  logic [SSN-1:0] m_exe_nvul_ssn;
  logic [2:0] m_exe_nvul_evt;
  logic [63:0] m_exe_value;
  logic [3:0] m_exe_cause;
  logic m_exe_uncached;
  logic [SSN-1:0] ssn_complete;
  logic [2:0] evt_count;
  logic mode_ssbd;
  logic rb_valid;
  logic [LQP-1:0] rb_lq_ptr;
  logic [LQP-1:0] rb_old_lq_ptr;
  logic [LQP-1:0] lq_head;
  logic [LQP-1:0] lq_tail;
  logic [1:0] wake_st_valid;
  logic [2*SSN-1:0] wake_st_ssn;
  logic wake_fill_valid;
  logic [4:0] wake_fill_mshr;
  logic wake_tlb;
  logic pred_miss;

  bsk_load_pipe #(
      .PIPE(0)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_ld_valid         (s_ld_valid),
      .s_ld_ready         (s_ld_ready),
      .s_ld_lq_idx        (s_ld_lq_idx),
      .s_ld_op            (s_ld_op),
      .s_ld_size          (s_ld_size),
      .s_ld_signed        (s_ld_signed),
      .s_ld_ssn_older     (s_ld_ssn_older),
      .s_ld_pred_hit      (s_ld_pred_hit),
      .s_ld_pred_ssn      (s_ld_pred_ssn),
      .s_ld_base          (s_ld_base),
      .s_ld_imm           (s_ld_imm),
      .s_ld_asid          (s_ld_asid),
      .m_ldr_valid        (m_ldr_valid),
      .m_ldr_lq_idx       (m_ldr_lq_idx),
      .m_ldr_status       (m_ldr_status),
      .m_ldr_data         (m_ldr_data),
      .m_ldr_cause        (m_ldr_cause),
      .m_ldr_wake         (m_ldr_wake),
      .m_ldr_wake_arg     (m_ldr_wake_arg),
      .s_rx_valid         (s_rx_valid),
      .s_rx_ready         (s_rx_ready),
      .s_rx_lq_idx        (s_rx_lq_idx),
      .s_rx_size          (s_rx_size),
      .s_rx_signed        (s_rx_signed),
      .s_rx_paddr         (s_rx_paddr),
      .s_rx_paddr2        (s_rx_paddr2),
      .s_rx_split         (s_rx_split),
      .s_rx_value         (s_rx_value),
      .s_pr_valid         (1'b0),
      .s_pr_ready         (),
      .s_pr_lq_idx        ('0),
      .s_pr_fault         (1'b0),
      .s_pr_cause         ('0),
      .s_pr_data          ('0),
      .s_pr_report        (1'b0),
      .s_sqf_valid        (1'b0),
      .s_sqf_ssn          ('0),
      .m_rxr_valid        (m_rxr_valid),
      .m_rxr_lq_idx       (m_rxr_lq_idx),
      .m_rxr_status       (m_rxr_status),
      .m_rxr_value        (m_rxr_value),
      .m_tlb_valid        (m_tlb_valid),
      .m_tlb_va           (m_tlb_va),
      .m_tlb_store        (m_tlb_store),
      .m_tlb_atomic       (m_tlb_atomic),
      .m_tlb_len          (m_tlb_len),
      .m_tlb_hit          (m_tlb_hit),
      .m_tlb_miss         (m_tlb_miss),
      .m_tlb_pa           (m_tlb_pa),
      .m_tlb_fault        (m_tlb_fault),
      .m_tlb_cause        (m_tlb_cause),
      .m_tlb_chk_fault    (m_tlb_chk_fault),
      .m_tlb_chk_cause    (m_tlb_chk_cause),
      .m_tlb_uncached     (m_tlb_uncached),
      .m_l1_s1_valid      (m_l1_s1_valid),
      .m_l1_s1_set        (m_l1_s1_set),
      .m_l1_s2_valid      (m_l1_s2_valid),
      .m_l1_s2_ptag       (m_l1_s2_ptag),
      .m_l1_s2_hit        (m_l1_s2_hit),
      .m_l1_s2_way        (m_l1_s2_way),
      .m_l1_s2_mshr_hit   (m_l1_s2_mshr_hit),
      .m_l1_s2_mshr_id    (m_l1_s2_mshr_id),
      .m_l1_s2_err        (m_l1_s2_err),
      .m_l1_s3_rd_valid   (m_l1_s3_rd_valid),
      .m_l1_s3_set        (m_l1_s3_set),
      .m_l1_s3_way        (m_l1_s3_way),
      .m_l1_s3_bank       (m_l1_s3_bank),
      .m_l1_s3_grant      (m_l1_s3_grant),
      .m_l1_s3_miss_valid (m_l1_s3_miss_valid),
      .m_l1_s3_miss_line  (m_l1_s3_miss_line),
      .m_l1_s3_miss_unique(m_l1_s3_miss_unique),
      .m_l1_s3_lq_idx     (m_l1_s3_lq_idx),
      .m_l1_s4_kept       (m_l1_s4_kept),
      .m_l1_s3_miss_ack   (m_l1_s3_miss_ack),
      .m_l1_s3_miss_id    (m_l1_s3_miss_id),
      .m_l1_s4_data       (m_l1_s4_data),
      .m_l1_s4_cancel     (m_l1_s4_cancel),
      .m_fw_rd_en         (m_fw_rd_en),
      .m_fw_rd_ssn        (m_fw_rd_ssn),
      .m_fw_ssn_match     (m_fw_ssn_match),
      .m_fw_addr_valid    (m_fw_addr_valid),
      .m_fw_data_valid    (m_fw_data_valid),
      .m_fw_op            (m_fw_op),
      .m_fw_size          (m_fw_size),
      .m_fw_paddr         (m_fw_paddr),
      .m_fw_split         (m_fw_split),
      .m_fw_data          (m_fw_data),
      .m_fw_fault         (m_fw_fault),
      .m_exe_valid        (m_exe_valid),
      .m_exe_lq_idx       (m_exe_lq_idx),
      .m_exe_status       (m_exe_status),
      .m_exe_paddr        (m_exe_paddr),
      .m_exe_paddr2       (m_exe_paddr2),
      .m_exe_split        (m_exe_split),
      .m_exe_nvul_ssn     (m_exe_nvul_ssn),
      .m_exe_nvul_evt     (m_exe_nvul_evt),
      .m_exe_value        (m_exe_value),
      .m_exe_cause        (m_exe_cause),
      .m_exe_uncached     (m_exe_uncached),
      .ssn_complete       (ssn_complete),
      .evt_count          (evt_count),
      .mode_ssbd          (mode_ssbd),
      .mode_dsc_off       (1'b0),
      .rb_valid           (rb_valid),
      .rb_lq_ptr          (rb_lq_ptr),
      .rb_old_lq_ptr      (rb_old_lq_ptr),
      .lq_head            (lq_head),
      .lq_tail            (lq_tail),
      .wake_st_valid      (wake_st_valid),
      .wake_st_ssn        (wake_st_ssn),
      .wake_fill_valid    (wake_fill_valid),
      .wake_fill_mshr     (wake_fill_mshr),
      .wake_tlb           (wake_tlb),
      .m_mark_lq_idx      (mark_lq_idx),
      .s_mark             (wait_marks[mark_lq_idx]),
      .pred_miss          (pred_miss),
      .forward            (),
      .delay              ()
  );

  // ---------------------------------------------------------------------
  // Address map and memory
  // ---------------------------------------------------------------------

  // Virtual pages 0x40..0x47 map to scattered physical pages, so a page
  // crossing lands in two unrelated physical pages.
  localparam logic [51:0] VPN_BASE = 52'h40;
  localparam int PAGES = 8;

  bit page_present[PAGES];
  bit page_fault[PAGES];
  bit page_chk_fault[PAGES];
  bit page_uncached[PAGES];
  logic [7:0] mem_bytes[logic [47:0]];

  function automatic logic [35:0] ppn_of(input int page);
    return 36'h00123 + 36'(page * 5);
  endfunction

  function automatic int page_of(input logic [63:0] va);
    logic [51:0] vpn = va[63:12];
    if (vpn < VPN_BASE || vpn >= VPN_BASE + 52'(PAGES)) return -1;
    return int'(vpn - VPN_BASE);
  endfunction

  function automatic logic [47:0] translate(input logic [63:0] va);
    return {ppn_of(page_of(va)), va[11:0]};
  endfunction

  function automatic logic [7:0] mem_byte(input logic [47:0] pa);
    if (mem_bytes.exists(pa)) return mem_bytes[pa];
    return pa[7:0] ^ pa[15:8] ^ pa[23:16] ^ 8'h5a;
  endfunction

  function automatic logic [63:0] mem_word(input logic [47:0] pa);
    logic [63:0] word;
    for (int i = 0; i < 8; i++) word[i*8+:8] = mem_byte({pa[47:3], 3'(i)});
    return word;
  endfunction

  function automatic bit model_older(input logic [SSN-1:0] first, input logic [SSN-1:0] second);
    logic [SSN-1:0] distance = second - first;
    return distance != 0 && !distance[SSN-1];
  endfunction

  function automatic logic [63:0] model_extend(input logic [63:0] raw, input logic [1:0] size,
                                         input logic is_signed);
    case (size)
      2'd0: return {{56{is_signed & raw[7]}}, raw[7:0]};
      2'd1: return {{48{is_signed & raw[15]}}, raw[15:0]};
      2'd2: return {{32{is_signed & raw[31]}}, raw[31:0]};
      default: return raw;
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // Environment state
  // ---------------------------------------------------------------------

  int cycle;
  int errors;
  int grant_percent;
  int cancel_percent;
  int mshr_cap;

  // DTLB
  logic tlb_s2_valid;
  logic tlb_s2_miss;
  logic tlb_s2_fault;
  logic [47:0] tlb_s2_pa;
  logic tlb_s3_valid;
  logic tlb_s3_chk;
  logic tlb_s3_uncached;
  bit walk_busy;
  bit walk_done;
  int walk_page;
  int walk_timer;

  // L1 tags, with at most eight physical pages in use no line is ever evicted
  logic [35:0] tag_ram[64][8];
  bit tag_valid[64][8];
  logic [35:0] snap_tag[8];
  bit snap_valid[8];
  bit mshr_valid[MSHRS];
  logic [41:0] mshr_line[MSHRS];
  int mshr_timer[MSHRS];
  logic [41:0] err_line;
  bit err_line_valid;
  logic grant_next;
  logic [63:0] s4_data_reg;
  logic s4_cancel_reg;

  // MSHR keep answers: a refused miss kept at random, stray pulses, and a pulse forced by a case
  int keep_percent;
  int keep_noise_percent;
  logic keep_reg;
  logic keep_noise_reg;
  logic keep_force;

  // SQ
  logic fw_match_reg;
  logic fw_addr_valid_reg;
  logic fw_data_valid_reg;
  logic fw_fault_reg;
  logic [2:0] fw_op_reg;
  logic [1:0] fw_size_reg;
  logic [47:0] fw_paddr_reg;
  logic fw_split_reg;
  logic [63:0] fw_data_reg;

  localparam int SQ_N = 16;
  bit sq_alloc[SQ_N];
  logic [SSN-1:0] sq_ssn[SQ_N];
  bit sq_addr_valid[SQ_N];
  bit sq_data_valid[SQ_N];
  bit sq_fault[SQ_N];
  logic [2:0] sq_op[SQ_N];
  logic [1:0] sq_size[SQ_N];
  logic [63:0] sq_va[SQ_N];
  logic [47:0] sq_paddr[SQ_N];
  bit sq_split[SQ_N];
  logic [63:0] sq_data[SQ_N];
  logic [SSN-1:0] ssn_dispatch;

  // Broadcast log by cycle
  logic [1:0] log_st_valid[LOG];
  logic [2*SSN-1:0] log_st_ssn[LOG];
  logic log_fill_valid[LOG];
  logic [4:0] log_fill_id[LOG];
  logic log_tlb[LOG];
  logic [SSN-1:0] log_complete[LOG];

  // DTLB answers, S2 from the registered request, S3 one stage later
  assign m_tlb_hit = tlb_s2_valid & ~tlb_s2_miss;
  assign m_tlb_miss = tlb_s2_valid & tlb_s2_miss;
  assign m_tlb_fault = tlb_s2_valid & tlb_s2_fault;
  assign m_tlb_cause = `BSK_CAUSE_LD_PAGE;
  assign m_tlb_pa = tlb_s2_pa;
  assign m_tlb_chk_fault = tlb_s3_valid & tlb_s3_chk;
  assign m_tlb_chk_cause = `BSK_CAUSE_LD_ACCESS;
  assign m_tlb_uncached = tlb_s3_valid & tlb_s3_uncached;

  // L1 tag compare on the set read in S1
  always_comb begin
    m_l1_s2_hit = 1'b0;
    m_l1_s2_way = 3'd0;
    for (int way = 0; way < 8; way++) begin
      if (snap_valid[way] && snap_tag[way] == m_l1_s2_ptag) begin
        m_l1_s2_hit = 1'b1;
        m_l1_s2_way = 3'(way);
      end
    end
  end

  logic [5:0] l1_s2_set;
  wire [41:0] l1_s2_line = {m_l1_s2_ptag, l1_s2_set};

  always_comb begin
    m_l1_s2_mshr_hit = 1'b0;
    m_l1_s2_mshr_id  = 5'd0;
    for (int i = 0; i < MSHRS; i++) begin
      if (mshr_valid[i] && mshr_line[i] == l1_s2_line) begin
        m_l1_s2_mshr_hit = 1'b1;
        m_l1_s2_mshr_id  = 5'(i);
      end
    end
  end

  assign m_l1_s2_err = err_line_valid && err_line == l1_s2_line && !m_l1_s2_hit;
  assign m_l1_s3_grant = grant_next;

  // MSHR allocate or merge, same cycle
  always_comb begin
    int used;
    int free_id;
    m_l1_s3_miss_ack = 1'b0;
    m_l1_s3_miss_id = 5'd0;
    used = 0;
    free_id = -1;
    for (int i = 0; i < MSHRS; i++) begin
      if (mshr_valid[i]) used++;
      else if (free_id < 0) free_id = i;
    end
    for (int i = 0; i < MSHRS; i++) begin
      if (mshr_valid[i] && mshr_line[i] == m_l1_s3_miss_line) begin
        m_l1_s3_miss_ack = 1'b1;
        m_l1_s3_miss_id  = 5'(i);
      end
    end
    if (!m_l1_s3_miss_ack && free_id >= 0 && used < mshr_cap) begin
      m_l1_s3_miss_ack = 1'b1;
      m_l1_s3_miss_id  = 5'(free_id);
    end
  end

  assign m_l1_s4_data = s4_data_reg;
  assign m_l1_s4_cancel = s4_cancel_reg;
  assign m_l1_s4_kept = keep_reg | keep_noise_reg | keep_force;

  assign m_fw_ssn_match = fw_match_reg;
  assign m_fw_addr_valid = fw_addr_valid_reg;
  assign m_fw_data_valid = fw_data_valid_reg;
  assign m_fw_fault = fw_fault_reg;
  assign m_fw_op = fw_op_reg;
  assign m_fw_size = fw_size_reg;
  assign m_fw_paddr = fw_paddr_reg;
  assign m_fw_split = fw_split_reg;
  assign m_fw_data = fw_data_reg;

  // ---------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------

  Load stage_s1;
  Load stage_s2;
  Load stage_s3;
  Load stage_s4;
  Load stage_hold;
  int part_s1;
  int part_s2;
  int part_s3;
  int part_s4;
  bit second_pending;
  Load second_load;

  // Expected result for the next cycle
  Load expect_load;
  bit expect_valid;
  int expect_status;
  logic [2:0] expect_wake;
  logic [SSN-1:0] expect_arg;
  logic [3:0] expect_cause;
  logic [63:0] expect_tval;
  logic [63:0] expect_value;
  logic [SSN-1:0] expect_nvul_ssn;
  logic [2:0] expect_nvul_evt;
  bit expect_uncached;

  // Outcome counts
  int count_issue;
  int count_data;
  int count_forward;
  int count_replay[6];
  int count_fault;
  int count_defer;
  int count_split;
  int count_match;
  int count_mismatch;
  int count_retry;
  int count_squash;
  int count_unallocated;
  int count_part_tval;
  int count_pred_miss;
  int count_delay;
  int count_miss_idx[2];
  int count_kept_now;
  int count_kept_second;
  int count_kept_other[7];
  int next_id;

  function automatic bit store_broadcast(input int from_cycle, input int to_cycle,
                                         input logic [SSN-1:0] ssn);
    for (int c = from_cycle; c <= to_cycle; c++) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (log_st_valid[c%LOG][lane] && log_st_ssn[c%LOG][lane*SSN+:SSN] == ssn) return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit fill_broadcast(input int from_cycle, input int to_cycle,
                                        input logic [4:0] id);
    for (int c = from_cycle; c <= to_cycle; c++) begin
      if (log_fill_valid[c%LOG] && log_fill_id[c%LOG] == id) return 1;
    end
    return 0;
  endfunction

  function automatic bit tlb_broadcast(input int from_cycle, input int to_cycle);
    for (int c = from_cycle; c <= to_cycle; c++) begin
      if (log_tlb[c%LOG]) return 1;
    end
    return 0;
  endfunction

  // Decide a part in S3, following the load pipe contract
  task automatic decide_part(input Load ld, input int part_index, output bit to_l1,
                             output bit expect_pred_miss);
    Part part = ld.parts[part_index];
    bit is_load = ld.op == `BSK_OP_LOAD || ld.op == `BSK_OP_LR;
    bit is_sc_amo = ld.op == `BSK_OP_SC || ld.op == `BSK_OP_AMO;
    bit misaligned;
    bit pred_live;
    logic [7:0] load_bytes;
    logic [7:0] store_bytes;
    bit same_word;
    bit overlap;
    bit covered;
    logic [7:0] size_bytes;
    size_bytes = 8'((1 << (1 << ld.size)) - 1);
    misaligned = !ld.rx && (ld.op == `BSK_OP_LR || is_sc_amo) &&
        ((ld.va & ((64'd1 << ld.size) - 1)) != 0);
    pred_live = part_index == 0 && ld.pred && model_older(part.complete_s3, ld.pred_ssn) &&
        ld.fw_match && !ld.fw_fault;
    load_bytes = size_bytes << part.pa[2:0];
    store_bytes = 8'((1 << (1 << ld.fw_size)) - 1) << ld.fw_paddr[2:0];
    same_word = part.pa[47:3] == ld.fw_paddr[47:3];
    overlap = same_word && (load_bytes & store_bytes) != 0;
    covered = same_word && (load_bytes & ~store_bytes) == 0;
    to_l1 = 0;
    expect_pred_miss = 0;
    part.status = ST_DATA;
    part.wake = `BSK_WAKE_NOW;
    part.arg = '0;
    part.cause = '0;
    part.tval = part.va;
    part.tlb_replay = 0;
    part.forward = 0;
    part.nvul_ssn = part.complete_s3;
    part.nvul_evt = part.evt_s3;
    if (part.lookup && part.tlb_miss) begin
      part.status = ST_REPLAY;
      part.wake = `BSK_WAKE_TLB;
      part.tlb_replay = 1;
    end else if (misaligned) begin
      part.status = ST_FAULT;
      part.cause  = is_sc_amo ? `BSK_CAUSE_ST_MISALIGN : `BSK_CAUSE_LD_MISALIGN;
      part.tval   = ld.va;
    end else if (part.lookup && part.tlb_fault) begin
      part.status = ST_FAULT;
      part.cause  = `BSK_CAUSE_LD_PAGE;
    end else if (part.lookup && part.uncached && ld.split) begin
      part.status = ST_FAULT;
      part.cause  = is_sc_amo ? `BSK_CAUSE_ST_MISALIGN : `BSK_CAUSE_LD_MISALIGN;
      part.tval   = ld.va;
    end else if (part.lookup && part.chk_fault) begin
      part.status = ST_FAULT;
      part.cause  = `BSK_CAUSE_LD_ACCESS;
    end else if (!ld.rx && is_load && !part.uncached && part.l1_err) begin
      part.status = ST_FAULT;
      part.cause  = `BSK_CAUSE_LD_ACCESS;
    end else if (!ld.rx && (!is_load || part.uncached)) begin
      part.status = ST_DEFER;
    end else if (!ld.rx && mode_ssbd && model_older(part.complete_s3, ld.ssn_older)) begin
      part.status = ST_REPLAY;
      part.wake   = `BSK_WAKE_COMPLETE;
      part.arg    = ld.ssn_older;
    end else if (pred_live && (ld.fw_op != `BSK_OP_STORE || ld.split)) begin
      part.status = ST_REPLAY;
      part.wake   = `BSK_WAKE_COMPLETE;
      part.arg    = ld.pred_ssn;
    end else if (pred_live && !(ld.fw_addr_valid && ld.fw_data_valid)) begin
      part.status = ST_REPLAY;
      part.wake   = `BSK_WAKE_STORE;
      part.arg    = ld.pred_ssn;
    end else if (pred_live && (ld.fw_split || (overlap && !covered))) begin
      part.status = ST_REPLAY;
      part.wake   = `BSK_WAKE_COMPLETE;
      part.arg    = ld.pred_ssn;
    end else if (pred_live && covered) begin
      part.forward  = 1;
      part.raw      = ld.fw_data >> (8 * (part.pa[2:0] - ld.fw_paddr[2:0]));
      part.nvul_ssn = ld.pred_ssn;
      part.nvul_evt = 0;
    end else if (pred_live && ld.mark) begin
      part.status = ST_REPLAY;
      part.wake   = `BSK_WAKE_COMPLETE;
      part.arg    = ld.pred_ssn;
      count_delay++;
    end else begin
      to_l1 = 1;
      expect_pred_miss = pred_live;
    end
  endtask

  // Finish the L1 path of a part in S3
  task automatic l1_outcome(input Load ld, input int part_index);
    Part part = ld.parts[part_index];
    if (part.l1_hit) begin
      if (!part.grant) begin
        part.status = ST_REPLAY;
        part.wake   = `BSK_WAKE_NOW;
      end
    end else begin
      part.status = ST_REPLAY;
      if (part.ack) begin
        part.wake = `BSK_WAKE_FILL;
        part.arg  = SSN'(part.ack_id);
      end else if (part.mshr_hit) begin
        part.wake = `BSK_WAKE_FILL;
        part.arg  = SSN'(part.mshr_id);
      end else begin
        part.wake = `BSK_WAKE_MSHR;
      end
    end
  endtask

  // Drop a wake condition met by a broadcast before the result cycle
  function automatic logic [2:0] wake_left(input Part part, input int result_cycle);
    int last = result_cycle - 1;
    bit complete_ok = !model_older(log_complete[last%LOG], part.arg);
    if (part.status != ST_REPLAY) return part.wake;
    case (part.wake)
      `BSK_WAKE_STORE:
      if (store_broadcast(part.s1_cycle + 1, last, part.arg) || complete_ok) return `BSK_WAKE_NOW;
      `BSK_WAKE_COMPLETE: if (complete_ok) return `BSK_WAKE_NOW;
      `BSK_WAKE_FILL:
      if (fill_broadcast(part.s1_cycle + 2, last, part.arg[4:0])) return `BSK_WAKE_NOW;
      `BSK_WAKE_TLB: if (tlb_broadcast(part.s1_cycle + 1, last)) return `BSK_WAKE_NOW;
      default: ;
    endcase
    return part.wake;
  endfunction

  // Rank of a part outcome when two parts are merged
  function automatic int rank(input Part part);
    if (part.tlb_replay) return 4;
    if (part.status == ST_FAULT) return 3;
    if (part.status == ST_DEFER) return 2;
    if (part.status == ST_REPLAY) return 1;
    return 0;
  endfunction

  // Kind of a part that sees a kept pulse it must ignore
  localparam int KEPT_DATA = 0;
  localparam int KEPT_FORWARD = 1;
  localparam int KEPT_FILL = 2;
  localparam int KEPT_FAULT = 3;
  localparam int KEPT_DEFER = 4;
  localparam int KEPT_REPLAY = 5;
  localparam int KEPT_REEXECUTION = 6;

  function automatic int kept_kind(input Load ld, input Part part);
    if (ld.rx) return KEPT_REEXECUTION;
    if (part.status == ST_DATA) return part.forward ? KEPT_FORWARD : KEPT_DATA;
    if (part.status == ST_FAULT) return KEPT_FAULT;
    if (part.status == ST_DEFER) return KEPT_DEFER;
    if (part.wake == `BSK_WAKE_FILL) return KEPT_FILL;
    return KEPT_REPLAY;
  endfunction

  // Build the expected result of a finished access
  task automatic expect_result(input Load ld);
    int result_cycle = cycle + 1;
    Part first = ld.parts[0];
    Part last = ld.parts[ld.nparts-1];
    Part chosen = first;
    logic [63:0] raw;
    if (ld.nparts == 2 && rank(last) > rank(first)) chosen = last;

    // A second part that holds the kept entry wins a tie of two replays
    if (ld.nparts == 2 && rank(first) == 1 && rank(last) == 1 && last.kept) begin
      chosen = last;
      if (wake_left(first, result_cycle) != `BSK_WAKE_NOW) count_kept_second++;
    end
    expect_valid  = 1;
    expect_load   = ld;
    expect_status = chosen.status;
    expect_wake   = wake_left(chosen, result_cycle);
    expect_arg    = chosen.arg;
    expect_cause  = chosen.cause;
    expect_tval   = chosen.tval;
    if (ld.nparts == 2) begin
      raw = (first.raw >> (8 * first.pa[2:0])) | (last.raw << (8 * (8 - first.pa[2:0])));
      if (first.nvul_ssn != last.nvul_ssn ? model_older(first.nvul_ssn, last.nvul_ssn) :
          first.nvul_evt <= last.nvul_evt) begin
        expect_nvul_ssn = first.nvul_ssn;
        expect_nvul_evt = first.nvul_evt;
      end else begin
        expect_nvul_ssn = last.nvul_ssn;
        expect_nvul_evt = last.nvul_evt;
      end
    end else begin
      raw = first.forward ? first.raw : first.raw >> (8 * first.pa[2:0]);
      expect_nvul_ssn = first.nvul_ssn;
      expect_nvul_evt = first.nvul_evt;
    end
    expect_value = model_extend(raw, ld.size, ld.is_signed);
    expect_uncached = first.uncached || (ld.nparts == 2 && last.uncached);
  endtask

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

  task automatic fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  function automatic bit squash_hit(input logic [LQI-1:0] idx);
    logic [LQI-1:0] distance = idx - rb_lq_ptr[LQI-1:0];
    logic [LQP-1:0] span = rb_old_lq_ptr - rb_lq_ptr;
    return rb_valid && {1'b0, distance} < span;
  endfunction

  // The tracker allocates [lq_head, lq_tail)
  function automatic bit lq_allocated(input logic [LQI-1:0] idx);
    logic [LQI-1:0] distance = idx - lq_head[LQI-1:0];
    logic [LQP-1:0] used = lq_tail - lq_head;
    return {1'b0, distance} < used;
  endfunction

  task automatic check_result();
    bit want = expect_valid && !expect_load.squashed && !squash_hit(expect_load.idx);
    bit want_ldr = want && !expect_load.rx;
    bit want_rxr = want && expect_load.rx;
    bit want_exe;
    logic [1:0] rx_status;
    if (expect_valid && !want) count_squash++;
    if (m_ldr_valid !== want_ldr) begin
      fail($sformatf("m_ldr_valid %0b, expected %0b", m_ldr_valid, want_ldr));
      return;
    end
    if (m_rxr_valid !== want_rxr) begin
      fail($sformatf("m_rxr_valid %0b, expected %0b", m_rxr_valid, want_rxr));
      return;
    end
    if (!want) begin
      if (m_exe_valid) fail("LQ write without a result");
      return;
    end
    if (expect_load.rx) begin
      if (expect_status != ST_DATA) rx_status = `BSK_RX_RETRY;
      else if (expect_value != expect_load.rx_value) rx_status = `BSK_RX_MISMATCH;
      else rx_status = `BSK_RX_MATCH;
      if (m_rxr_lq_idx != expect_load.idx || m_rxr_status != rx_status)
        fail($sformatf("rx %0d: status %0d, expected %0d", expect_load.idx, m_rxr_status,
                       rx_status));
      if (rx_status != `BSK_RX_RETRY && m_rxr_value != expect_value)
        fail($sformatf("rx value %h, expected %h", m_rxr_value, expect_value));
      case (rx_status)
        `BSK_RX_MATCH: count_match++;
        `BSK_RX_MISMATCH: count_mismatch++;
        default: count_retry++;
      endcase
      want_exe = rx_status == `BSK_RX_MISMATCH;
    end else begin
      if (m_ldr_lq_idx != expect_load.idx || m_ldr_status != 2'(expect_status))
        fail($sformatf("load %0d: status %0d, expected %0d", expect_load.idx, m_ldr_status,
                       expect_status));
      case (expect_status)
        ST_DATA: begin
          count_data++;
          if (expect_load.parts[0].forward) count_forward++;
          if (m_ldr_data != expect_value)
            fail($sformatf("load %0d data %h, expected %h", expect_load.idx, m_ldr_data,
                           expect_value));
        end
        ST_REPLAY: begin
          count_replay[expect_wake]++;
          if (m_ldr_wake != 3'(expect_wake))
            fail($sformatf("load %0d wake %0d, expected %0d", expect_load.idx, m_ldr_wake,
                           expect_wake));
          else if (expect_wake != `BSK_WAKE_NOW && expect_wake != `BSK_WAKE_TLB &&
                   expect_wake != `BSK_WAKE_MSHR && m_ldr_wake_arg != expect_arg)
            fail($sformatf("load %0d wake arg %0d, expected %0d", expect_load.idx,
                           m_ldr_wake_arg, expect_arg));
        end
        ST_FAULT: begin
          count_fault++;
          if (expect_tval != expect_load.va) count_part_tval++;
          if (m_ldr_cause != expect_cause || m_ldr_data != expect_tval)
            fail($sformatf("load %0d fault %0d tval %h, expected %0d %h", expect_load.idx,
                           m_ldr_cause, m_ldr_data, expect_cause, expect_tval));
        end
        default: count_defer++;
      endcase
      if (expect_load.split) count_split++;
      want_exe = expect_status != ST_REPLAY;
    end
    if (m_exe_valid !== want_exe) begin
      fail($sformatf("m_exe_valid %0b, expected %0b", m_exe_valid, want_exe));
      return;
    end
    if (!want_exe) return;
    if (m_exe_lq_idx != expect_load.idx) fail("LQ write index");
    if (expect_load.rx || expect_status == ST_DATA) begin
      if (m_exe_status != `BSK_RES_DATA || m_exe_value != expect_value)
        fail($sformatf("LQ write %0d value %h, expected %h", m_exe_lq_idx, m_exe_value,
                       expect_value));
      if (m_exe_nvul_ssn != expect_nvul_ssn || m_exe_nvul_evt != expect_nvul_evt)
        fail($sformatf("LQ write %0d nvul (%0d,%0d), expected (%0d,%0d)", m_exe_lq_idx,
                       m_exe_nvul_ssn, m_exe_nvul_evt, expect_nvul_ssn, expect_nvul_evt));
    end else if (expect_status == ST_FAULT) begin
      if (m_exe_status != `BSK_RES_FAULT || m_exe_cause != expect_cause ||
          m_exe_value != expect_tval)
        fail($sformatf("LQ write %0d of a fault, cause %0d tval %h, expected %0d %h", m_exe_lq_idx,
                       m_exe_cause, m_exe_value, expect_cause, expect_tval));
    end else begin
      if (m_exe_status != `BSK_RES_DEFER || m_exe_uncached != expect_uncached)
        fail("LQ write of a deferred operation");
    end
    if (expect_status != ST_FAULT && !(expect_load.op == `BSK_OP_SFENCE)) begin
      if (m_exe_paddr != expect_load.parts[0].pa ||
          m_exe_paddr2 != expect_load.parts[expect_load.nparts-1].pa ||
          m_exe_split != expect_load.split)
        fail($sformatf("LQ write %0d paddr %h/%h split %0b, expected %h/%h %0b", m_exe_lq_idx,
                       m_exe_paddr, m_exe_paddr2, m_exe_split, expect_load.parts[0].pa,
                       expect_load.parts[expect_load.nparts-1].pa, expect_load.split));
    end
  endtask

  // ---------------------------------------------------------------------
  // Per-cycle model and environment
  // ---------------------------------------------------------------------

  // Split rule: an access that crosses an 8-byte boundary
  function automatic bit crosses(input logic [2:0] offset, input logic [1:0] size);
    return (int'(offset) + (1 << size)) > 8;
  endfunction

  task automatic start_part(input Load ld, input int part_index);
    Part part = new();
    int offset;
    part.s1_cycle = cycle;
    offset = ld.rx ? int'(ld.rx_paddr[2:0]) : int'(ld.va[2:0]);
    if (part_index == 0) begin
      part.va = ld.va;
      part.len = ld.split ? 4'(8 - offset) : 4'(1 << ld.size);
    end else begin
      part.va = {ld.va[63:3] + 61'd1, 3'b000};
      part.len = 4'(offset + (1 << ld.size) - 8);
    end
    part.lookup = !ld.rx && ld.op != `BSK_OP_SFENCE;
    part.l1_read = ld.rx || ld.op == `BSK_OP_LOAD || ld.op == `BSK_OP_LR;
    if (ld.rx) part.pa = part_index == 0 ? ld.rx_paddr : ld.rx_paddr2;
    else if (ld.op == `BSK_OP_SFENCE) part.pa = 48'(ld.asid);
    ld.parts[part_index] = part;
  endtask

  // S1 occupant and request checks
  task automatic model_s1();
    Load ld;
    int part_index;
    bit want_pred;
    stage_s1 = null;
    part_s1  = 0;
    if (s_rx_ready !== (rst_n && !second_pending)) fail("s_rx_ready");
    if (s_ld_ready !== (rst_n && !second_pending && !s_rx_valid)) fail("s_ld_ready");
    if (second_pending) begin
      ld = second_load;
      part_index = 1;
    end else if (s_rx_valid && s_rx_ready) begin
      ld = new();
      ld.id = next_id++;
      ld.rx = 1;
      ld.idx = s_rx_lq_idx;
      ld.op = `BSK_OP_LOAD;
      ld.size = s_rx_size;
      ld.is_signed = s_rx_signed;
      ld.rx_paddr = s_rx_paddr;
      ld.rx_paddr2 = s_rx_paddr2;
      ld.rx_value = s_rx_value;
      ld.split = s_rx_split;
      ld.va = 64'(s_rx_paddr);
      part_index = 0;
    end else if (s_ld_valid && s_ld_ready) begin
      ld = new();
      ld.id = next_id++;
      ld.idx = s_ld_lq_idx;
      ld.op = s_ld_op;
      ld.size = s_ld_size;
      ld.is_signed = s_ld_signed;
      ld.va = s_ld_base + {{52{s_ld_imm[11]}}, s_ld_imm};
      ld.asid = s_ld_asid;
      ld.ssn_older = s_ld_ssn_older;
      ld.pred_hit = s_ld_pred_hit;
      ld.pred_ssn = s_ld_pred_ssn;
      ld.split = ld.op == `BSK_OP_LOAD && crosses(ld.va[2:0], ld.size);
      ld.pred = s_ld_pred_hit && (ld.op == `BSK_OP_LOAD || ld.op == `BSK_OP_LR) &&
          model_older(ssn_complete, s_ld_pred_ssn) && !model_older(s_ld_ssn_older, s_ld_pred_ssn);
      part_index = 0;
      count_issue++;
    end else begin
      if (m_tlb_valid || m_l1_s1_valid || m_fw_rd_en) fail("S1 request without an access");
      return;
    end
    ld.nparts = ld.split ? 2 : 1;
    start_part(ld, part_index);
    stage_s1 = ld;
    part_s1  = part_index;

    // Drop an access whose LQ entry is not allocated, such as an issue kept over its rollback
    if (part_index == 0 && !lq_allocated(ld.idx)) begin
      ld.squashed = 1;
      ld.parts[0].lookup = 0;
      count_unallocated++;
    end

    // Check the requests of this part
    want_pred = part_index == 0 && !ld.rx && ld.pred;
    if (m_fw_rd_en !== want_pred || (want_pred && m_fw_rd_ssn != ld.pred_ssn))
      fail($sformatf("SQ read %0b, expected %0b", m_fw_rd_en, want_pred));
    if (m_tlb_valid !== ld.parts[part_index].lookup) fail("DTLB lookup valid");
    else if (m_tlb_valid) begin
      if (m_tlb_va != ld.parts[part_index].va || m_tlb_len != ld.parts[part_index].len)
        fail($sformatf("DTLB lookup va %h len %0d, expected %h %0d", m_tlb_va, m_tlb_len,
                       ld.parts[part_index].va, ld.parts[part_index].len));
      if (m_tlb_store !== (ld.op == `BSK_OP_SC || ld.op == `BSK_OP_AMO) ||
          m_tlb_atomic !== (ld.op == `BSK_OP_LR || ld.op == `BSK_OP_SC || ld.op == `BSK_OP_AMO))
        fail("DTLB lookup kind");
    end
    if (m_l1_s1_valid !== ld.parts[part_index].l1_read) fail("tag read valid");
    else if (m_l1_s1_valid && m_l1_s1_set != (ld.rx ? ld.parts[part_index].pa[11:6] :
                                              ld.parts[part_index].va[11:6]))
      fail("tag read set");
    if (want_pred) begin
      int slot = -1;
      for (int i = 0; i < SQ_N; i++) if (sq_alloc[i] && sq_ssn[i] == ld.pred_ssn) slot = i;
      ld.fw_match = slot >= 0;
      if (slot >= 0) begin
        ld.fw_addr_valid = sq_addr_valid[slot];
        ld.fw_data_valid = sq_data_valid[slot];
        ld.fw_fault = sq_fault[slot];
        ld.fw_op = sq_op[slot];
        ld.fw_size = sq_size[slot];
        ld.fw_paddr = sq_paddr[slot];
        ld.fw_split = sq_split[slot];
        ld.fw_data = sq_data[slot];
      end
    end
  endtask

  // S2 answers as given by the environment
  task automatic model_s2();
    Part part;
    if (stage_s2 == null) return;
    if (mark_lq_idx !== stage_s2.idx) fail("wait mark read at another LQ index");
    stage_s2.mark = wait_marks[stage_s2.idx];
    part = stage_s2.parts[part_s2];
    if (part.lookup) begin
      part.tlb_miss  = m_tlb_miss;
      part.tlb_fault = m_tlb_fault;
      part.tlb_cause = m_tlb_cause;
      if (!m_tlb_miss) part.pa = m_tlb_pa;
    end
    if (part.l1_read && m_l1_s2_ptag != part.pa[47:12] && !part.tlb_miss && !part.tlb_fault)
      fail("tag compare address");
    part.l1_hit   = m_l1_s2_valid && m_l1_s2_hit;
    part.l1_err   = m_l1_s2_valid && m_l1_s2_err;
    part.mshr_hit = m_l1_s2_valid && m_l1_s2_mshr_hit;
    part.mshr_id  = m_l1_s2_mshr_id;
  endtask

  // S3 decision and request checks
  task automatic model_s3();
    Part part;
    bit to_l1;
    bit want_pred_miss;
    if (stage_s3 == null) begin
      if (m_l1_s3_rd_valid || m_l1_s3_miss_valid || pred_miss) fail("S3 request without access");
      return;
    end
    part = stage_s3.parts[part_s3];
    part.chk_fault = m_tlb_chk_fault;
    part.chk_cause = m_tlb_chk_cause;
    part.uncached = m_tlb_uncached;
    part.complete_s3 = ssn_complete;
    part.evt_s3 = evt_count;
    decide_part(stage_s3, part_s3, to_l1, want_pred_miss);
    if (pred_miss !== want_pred_miss) fail("prediction miss pulse");
    if (want_pred_miss) count_pred_miss++;
    // A bank read may go out for an access that the S3 check turns into a fault or a DEFER
    if (m_l1_s3_rd_valid !== (to_l1 && part.l1_hit) &&
        !(part.chk_fault || part.uncached) && part.status != ST_DEFER)
      fail("bank read valid");
    if (m_l1_s3_miss_valid !== (to_l1 && !part.l1_hit)) fail("miss request valid");
    if (m_l1_s3_rd_valid && (m_l1_s3_set != part.pa[11:6] || m_l1_s3_bank != part.pa[5:3]))
      fail("bank read address");
    if (m_l1_s3_miss_valid && (m_l1_s3_miss_line != part.pa[47:6] ||
        m_l1_s3_miss_unique !== (!stage_s3.rx && stage_s3.op == `BSK_OP_LR)))
      fail("miss request line");
    if (m_l1_s3_miss_valid) begin
      count_miss_idx[part_s3]++;
      if (m_l1_s3_lq_idx !== stage_s3.idx)
        fail($sformatf("miss request LQ index %0d, expected %0d", m_l1_s3_lq_idx, stage_s3.idx));
    end
    if (to_l1) begin
      part.grant  = m_l1_s3_grant;
      part.ack    = m_l1_s3_miss_ack;
      part.ack_id = m_l1_s3_miss_id;
      part.word   = mem_word(part.pa);
      part.raw    = part.word;
      l1_outcome(stage_s3, part_s3);
    end
  endtask

  // S4 data, cancel, result
  task automatic model_s4();
    Part part;
    if (stage_s4 == null) return;
    part = stage_s4.parts[part_s4];
    if (part.status == ST_DATA && !part.forward && part.l1_hit) begin
      if (m_l1_s4_cancel) begin
        part.status = ST_REPLAY;
        part.wake   = `BSK_WAKE_NOW;
      end
    end

    // Turn the MSHR wake of the part that holds the kept entry into NOW
    part.kept = 0;
    if (m_l1_s4_kept) begin
      if (part.status == ST_REPLAY && part.wake == `BSK_WAKE_MSHR) begin
        part.kept = 1;
        part.wake = `BSK_WAKE_NOW;
        count_kept_now++;
      end else begin
        count_kept_other[kept_kind(stage_s4, part)]++;
      end
    end
    if (part_s4 == stage_s4.nparts - 1) expect_result(stage_s4);
  endtask

  // Squash stage occupants in the rollback cycle
  task automatic model_rollback();
    if (!rb_valid) return;
    if (stage_s1 != null && squash_hit(stage_s1.idx)) stage_s1.squashed = 1;
    if (stage_s2 != null && squash_hit(stage_s2.idx)) stage_s2.squashed = 1;
    if (stage_s3 != null && squash_hit(stage_s3.idx)) stage_s3.squashed = 1;
    if (stage_s4 != null && squash_hit(stage_s4.idx)) stage_s4.squashed = 1;
  endtask

  // Advance walks, fills and the store queue
  task automatic env_step();
    // Walk completion
    wake_tlb <= 1'b0;
    if (walk_busy) begin
      walk_timer--;
      if (walk_timer == 0) begin
        walk_busy <= 0;
        walk_done = 1;
        wake_tlb <= 1'b1;
      end
    end
    if (m_tlb_miss && !walk_busy) begin
      walk_busy  <= 1;
      walk_page  = page_s2;
      walk_timer = WALK_CYCLES;
    end

    // MSHR fills, one per cycle
    // MSHR and tag state feed same-cycle answers to the pipe, so it changes through
    // nonblocking assignments only.
    wake_fill_valid <= 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      if (mshr_valid[i] && mshr_timer[i] > 0) mshr_timer[i]--;
    end
    for (int i = 0; i < MSHRS; i++) begin
      if (mshr_valid[i] && mshr_timer[i] == 0) begin
        logic [5:0] set = mshr_line[i][5:0];
        int way = -1;
        for (int w = 0; w < 8; w++) if (!tag_valid[set][w] && way < 0) way = w;
        if (way < 0) $fatal(1, "TB: no free way in set %0d", set);
        tag_valid[set][way] <= 1;
        tag_ram[set][way] <= mshr_line[i][41:6];
        mshr_valid[i] <= 0;
        mshr_timer[i] = -1;
        wake_fill_valid <= 1'b1;
        wake_fill_mshr <= 5'(i);
        break;
      end
    end
    if (m_l1_s3_miss_valid && m_l1_s3_miss_ack && !mshr_valid[m_l1_s3_miss_id[1:0]]) begin
      mshr_valid[m_l1_s3_miss_id[1:0]] <= 1;
      mshr_line[m_l1_s3_miss_id[1:0]] <= m_l1_s3_miss_line;
      mshr_timer[m_l1_s3_miss_id[1:0]] = 6 + $urandom_range(0, 14);
    end
  endtask

  // Register the S2 answers of the access now in S1
  task automatic env_answers();
    int page;
    tlb_s2_valid <= m_tlb_valid;
    if (m_tlb_valid) begin
      page = page_of(m_tlb_va);
      tlb_s2_miss  <= page >= 0 && !page_present[page] && !page_fault[page];
      tlb_s2_fault <= page < 0 || page_fault[page];
      tlb_s2_pa    <= page >= 0 ? translate(m_tlb_va) : 48'h0;
    end
    tlb_s3_valid <= m_tlb_valid_s2;
    if (m_tlb_valid_s2) begin
      tlb_s3_chk      <= page_s2 >= 0 && page_chk_fault[page_s2];
      tlb_s3_uncached <= page_s2 >= 0 && page_uncached[page_s2];
    end
    l1_s2_set <= m_l1_s1_set;
    for (int way = 0; way < 8; way++) begin
      snap_tag[way]   <= tag_ram[m_l1_s1_set][way];
      snap_valid[way] <= tag_valid[m_l1_s1_set][way];
    end
    grant_next <= $urandom_range(0, 99) < grant_percent;
    s4_cancel_reg <= m_l1_s3_rd_valid && m_l1_s3_grant && $urandom_range(0, 99) < cancel_percent;

    // Draw no numbers for the keep answers while they are off, so the other tests keep their stimulus
    keep_reg <= 1'b0;
    keep_noise_reg <= 1'b0;
    if (keep_percent > 0 || keep_noise_percent > 0) begin
      keep_reg <= m_l1_s3_miss_valid && !m_l1_s3_miss_ack && $urandom_range(0, 99) < keep_percent;
      keep_noise_reg <= $urandom_range(0, 99) < keep_noise_percent;
    end
    if (m_l1_s3_rd_valid && m_l1_s3_grant)
      s4_data_reg <= mem_word({tag_ram[m_l1_s3_set][m_l1_s3_way], m_l1_s3_set, m_l1_s3_bank, 3'b000});
    if (m_fw_rd_en) begin
      fw_match_reg <= 1'b0;
      for (int i = 0; i < SQ_N; i++) begin
        if (sq_alloc[i] && sq_ssn[i] == m_fw_rd_ssn) begin
          fw_match_reg      <= 1'b1;
          fw_addr_valid_reg <= sq_addr_valid[i];
          fw_data_valid_reg <= sq_data_valid[i];
          fw_fault_reg      <= sq_fault[i];
          fw_op_reg         <= sq_op[i];
          fw_size_reg       <= sq_size[i];
          fw_paddr_reg      <= sq_paddr[i];
          fw_split_reg      <= sq_split[i];
          fw_data_reg       <= sq_data[i];
        end
      end
    end
  endtask

  // The DTLB pipelines its own S2 to S3 state
  logic m_tlb_valid_s2;
  int page_s2;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_tlb_valid_s2 <= 1'b0;
    end else begin
      m_tlb_valid_s2 <= m_tlb_valid;
      page_s2 <= page_of(m_tlb_va);
    end
  end

  // Main model step at every clock edge
  // The model keeps its own state in program order, so it uses blocking assignments.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_s1 = null;
      stage_s2 = null;
      stage_s3 = null;
      stage_s4 = null;
      second_pending = 0;
      expect_valid = 0;
      tlb_s2_valid <= 1'b0;
      tlb_s3_valid <= 1'b0;
      wake_tlb <= 1'b0;
      wake_fill_valid <= 1'b0;
      grant_next <= 1'b1;
      s4_cancel_reg <= 1'b0;
      keep_reg <= 1'b0;
      keep_noise_reg <= 1'b0;
    end else begin
      // Log this cycle's broadcasts
      log_st_valid[cycle%LOG] = wake_st_valid;
      log_st_ssn[cycle%LOG] = wake_st_ssn;
      log_fill_valid[cycle%LOG] = wake_fill_valid;
      log_fill_id[cycle%LOG] = wake_fill_mshr;
      log_tlb[cycle%LOG] = wake_tlb;
      log_complete[cycle%LOG] = ssn_complete;

      check_result();
      expect_valid = 0;
      model_s1();
      model_s2();
      model_s3();
      model_rollback();
      model_s4();
      walk_done = 0;
      env_step();
      env_answers();

      // The entry is written at the end of the pulse cycle, after this edge's lookups
      if (walk_done) page_present[walk_page] = 1;

      // Advance the stages
      second_pending = stage_s1 != null && part_s1 == 0 && stage_s1.split && !stage_s1.squashed;
      second_load = stage_s1;
      stage_s4 = (stage_s3 != null && !stage_s3.squashed) ? stage_s3 : null;
      part_s4 = part_s3;
      stage_s3 = (stage_s2 != null && !stage_s2.squashed) ? stage_s2 : null;
      part_s3 = part_s2;
      stage_s2 = (stage_s1 != null && !stage_s1.squashed) ? stage_s1 : null;
      part_s2 = part_s1;
    end
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish");
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------
  // Stimulus, driven at the falling edge
  // ---------------------------------------------------------------------

  // Wait for the transfer, return at the falling edge after it
  task automatic wait_load_taken();
    #1;
    while (!s_ld_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic drive_load(input logic [LQI-1:0] idx, input logic [2:0] op,
                            input logic [1:0] size, input logic is_signed, input logic [63:0] va,
                            input logic pred_hit, input logic [SSN-1:0] pred_ssn);
    s_ld_valid = 1'b1;
    s_ld_lq_idx = idx;
    s_ld_op = op;
    s_ld_size = size;
    s_ld_signed = is_signed;
    s_ld_ssn_older = ssn_dispatch;
    s_ld_pred_hit = pred_hit;
    s_ld_pred_ssn = pred_ssn;
    s_ld_base = va + 64'(40);
    s_ld_imm = -12'sd40;
    s_ld_asid = 16'h0042;
  endtask

  // Issue one load and wait until it is taken
  task automatic issue(input logic [LQI-1:0] idx, input logic [2:0] op, input logic [1:0] size,
                       input logic is_signed, input logic [63:0] va, input logic pred_hit,
                       input logic [SSN-1:0] pred_ssn);
    drive_load(idx, op, size, is_signed, va, pred_hit, pred_ssn);
    wait_load_taken();
    s_ld_valid = 1'b0;
  endtask

  task automatic reexecute(input logic [LQI-1:0] idx, input logic [1:0] size,
                           input logic [47:0] paddr, input logic [47:0] paddr2, input logic split,
                           input logic [63:0] value);
    s_rx_valid = 1'b1;
    s_rx_lq_idx = idx;
    s_rx_size = size;
    s_rx_signed = 1'b0;
    s_rx_paddr = paddr;
    s_rx_paddr2 = paddr2;
    s_rx_split = split;
    s_rx_value = value;
    #1;
    while (!s_rx_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_rx_valid = 1'b0;
  endtask

  // Place a store in the SQ model
  task automatic sq_put(input int slot, input logic [SSN-1:0] ssn, input logic [2:0] op,
                        input logic [1:0] size, input logic [63:0] va, input bit addr_valid,
                        input bit data_valid, input logic [63:0] data);
    sq_alloc[slot] = 1;
    sq_ssn[slot] = ssn;
    sq_op[slot] = op;
    sq_size[slot] = size;
    sq_va[slot] = va;
    sq_paddr[slot] = page_of(va) >= 0 ? translate(va) : 48'h0;
    sq_split[slot] = crosses(va[2:0], size);
    sq_addr_valid[slot] = addr_valid;
    sq_data_valid[slot] = data_valid;
    sq_fault[slot] = 0;
    sq_data[slot] = data;
  endtask

  // Make a store's address and data present and broadcast it
  // Flags written at a falling edge count as written at the end of the previous cycle,
  // so the broadcast goes out in the same cycle.
  task automatic sq_ready(input int slot);
    sq_addr_valid[slot] = 1;
    sq_data_valid[slot] = 1;
    wake_st_valid = 2'b01;
    wake_st_ssn = {SSN'(0), sq_ssn[slot]};
    @(negedge clk);
    wake_st_valid = 2'b00;
  endtask

  // Complete every store up to ssn, writing its bytes into memory
  task automatic complete_to(input logic [SSN-1:0] ssn);
    for (int i = 0; i < SQ_N; i++) begin
      if (sq_alloc[i] && !model_older(ssn, sq_ssn[i])) begin
        if (sq_addr_valid[i] && sq_data_valid[i] && !sq_fault[i] && sq_op[i] == `BSK_OP_STORE)
        begin
          for (int b = 0; b < (1 << sq_size[i]); b++)
            mem_bytes[translate(sq_va[i] + 64'(b))] = sq_data[i][b*8+:8];
        end
        sq_alloc[i] = 0;
      end
    end
    ssn_complete = ssn;
    evt_count = 3'd0;
  endtask

  function automatic logic [63:0] page_va(input int page, input int offset);
    return {VPN_BASE + 52'(page), 12'(offset)};
  endfunction

  // Make every line of a page resident
  task automatic warm_page(input int page);
    for (int set = 0; set < 64; set++) begin
      for (int w = 0; w < 8; w++) begin
        if (!tag_valid[set][w]) begin
          tag_valid[set][w] = 1;
          tag_ram[set][w] = ppn_of(page);
          break;
        end
      end
    end
  endtask

  // Issue until the load completes or faults, replaying as told
  task automatic run_load(input logic [LQI-1:0] idx, input logic [2:0] op, input logic [1:0] size,
                          input logic is_signed, input logic [63:0] va, input logic pred_hit,
                          input logic [SSN-1:0] pred_ssn, input int expect_final);
    int tries = 0;
    forever begin
      issue(idx, op, size, is_signed, va, pred_hit, pred_ssn);
      do @(negedge clk); while (!(m_ldr_valid && m_ldr_lq_idx == idx));
      if (m_ldr_status != `BSK_RES_REPLAY) begin
        if (int'(m_ldr_status) != expect_final)
          fail($sformatf("load %0d ended with status %0d, expected %0d", idx, m_ldr_status,
                         expect_final));
        break;
      end
      tries++;
      if (tries > 40) begin
        fail($sformatf("load %0d still replays", idx));
        break;
      end
      wait_cycles(3);
    end
  endtask

  task automatic rollback(input logic [LQP-1:0] from, input logic [LQP-1:0] to);
    rb_valid = 1'b1;
    rb_lq_ptr = from;
    rb_old_lq_ptr = to;
    @(negedge clk);
    rb_valid = 1'b0;
  endtask

  // Directed cases
  task automatic directed();
    int waits;
    logic [47:0] pa;
    logic [47:0] pa2;
    logic [63:0] word1;
    logic [63:0] word2;

    $display("directed: aligned hit, load-to-use latency");
    warm_page(0);
    warm_page(1);
    warm_page(2);
    issue(8'd0, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(0, 'h100), 1'b0, '0);
    waits = 0;
    do begin
      @(negedge clk);
      waits++;
    end while (!m_ldr_valid);
    $display("  result %0d cycles after issue", waits + 1);
    if (waits + 1 != 4) fail($sformatf("hit latency %0d, expected 4", waits + 1));

    $display("directed: sizes and sign extension");
    for (int size = 0; size < 4; size++) begin
      for (int sgn = 0; sgn < 2; sgn++) begin
        run_load(8'd2, `BSK_OP_LOAD, 2'(size), 1'(sgn), page_va(0, 'h208 + (1 << size)), 0, '0,
                 ST_DATA);
      end
    end

    $display("directed: split in one page and across a page");
    run_load(8'd4, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(1, 'h33d), 0, '0, ST_DATA);
    run_load(8'd6, `BSK_OP_LOAD, 2'd2, 1'b1, page_va(1, 'hffe), 0, '0, ST_DATA);

    $display("directed: miss, fill wake");
    run_load(8'd8, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(3, 'h040), 0, '0, ST_DATA);

    $display("directed: DTLB miss, walk, TLB wake");
    page_present[4] = 0;
    run_load(8'd10, `BSK_OP_LOAD, 2'd1, 1'b0, page_va(4, 'h010), 0, '0, ST_DATA);

    $display("directed: page fault, access fault, uncached");
    run_load(8'd12, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(7, 'h000), 0, '0, ST_FAULT);
    run_load(8'd14, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(6, 'h008), 0, '0, ST_FAULT);
    run_load(8'd16, `BSK_OP_LOAD, 2'd2, 1'b0, page_va(5, 'h010), 0, '0, ST_DEFER);

    $display("directed: line with a bus error record");
    pa = translate(page_va(3, 'h880));
    err_line = pa[47:6];
    err_line_valid = 1;
    run_load(8'd11, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(3, 'h880), 0, '0, ST_FAULT);
    err_line_valid = 0;

    $display("directed: atomics and SFENCE.VMA");
    run_load(8'd18, `BSK_OP_AMO, 2'd3, 1'b0, page_va(0, 'h300), 0, '0, ST_DEFER);
    run_load(8'd20, `BSK_OP_SC, 2'd2, 1'b0, page_va(0, 'h304), 0, '0, ST_DEFER);
    run_load(8'd22, `BSK_OP_LR, 2'd2, 1'b0, page_va(0, 'h302), 0, '0, ST_FAULT);
    run_load(8'd24, `BSK_OP_AMO, 2'd3, 1'b0, page_va(0, 'h304), 0, '0, ST_FAULT);
    run_load(8'd26, `BSK_OP_SFENCE, 2'd3, 1'b0, page_va(0, 'h000), 0, '0, ST_DEFER);
    run_load(8'd28, `BSK_OP_LR, 2'd3, 1'b0, page_va(3, 'h400), 0, '0, ST_DATA);

    $display("directed: forwarding");
    ssn_dispatch = ssn_complete + 4;
    sq_put(0, ssn_complete + 1, `BSK_OP_STORE, 2'd3, page_va(0, 'h500), 1, 1,
           64'h1122334455667788);
    sq_put(1, ssn_complete + 2, `BSK_OP_STORE, 2'd1, page_va(0, 'h600), 0, 0,
           64'h000000000000abcd);
    sq_put(2, ssn_complete + 3, `BSK_OP_AMO, 2'd3, page_va(0, 'h700), 1, 1, 64'h5);
    sq_put(3, ssn_complete + 4, `BSK_OP_STORE, 2'd2, page_va(0, 'h802), 1, 1, 64'h99887766);
    wait_cycles(1);
    run_load(8'd30, `BSK_OP_LOAD, 2'd1, 1'b1, page_va(0, 'h504), 1, sq_ssn[0], ST_DATA);
    issue(8'd32, `BSK_OP_LOAD, 2'd1, 1'b0, page_va(0, 'h600), 1, sq_ssn[1]);
    wait_cycles(8);
    sq_ready(1);
    run_load(8'd32, `BSK_OP_LOAD, 2'd1, 1'b0, page_va(0, 'h600), 1, sq_ssn[1], ST_DATA);
    issue(8'd34, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(0, 'h700), 1, sq_ssn[2]);
    issue(8'd36, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(0, 'h800), 1, sq_ssn[3]);
    issue(8'd38, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(0, 'h900), 1, sq_ssn[3]);
    issue(8'd40, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(0, 'h8fe), 1, sq_ssn[0]);
    wait_cycles(8);
    complete_to(ssn_dispatch);
    wait_cycles(2);

    $display("directed: speculative store bypass disable");
    sq_put(0, ssn_complete + 1, `BSK_OP_STORE, 2'd3, page_va(2, 'h100), 1, 1, 64'h0);
    ssn_dispatch = ssn_complete + 1;
    mode_ssbd = 1'b1;
    issue(8'd42, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(0, 'h900), 0, '0);
    wait_cycles(8);
    mode_ssbd = 1'b0;
    complete_to(ssn_dispatch);
    wait_cycles(2);

    $display("directed: re-execution match, mismatch, split, retry");
    pa = translate(page_va(0, 'ha00));
    reexecute(8'd44, 2'd3, pa, pa, 1'b0, mem_word(pa));
    reexecute(8'd46, 2'd3, pa, pa, 1'b0, mem_word(pa) ^ 64'h1);
    pa = translate(page_va(1, 'hffc));
    pa2 = translate(page_va(2, 'h000));
    word1 = mem_word(pa);
    word2 = mem_word(pa2);
    reexecute(8'd48, 2'd3, pa, pa2, 1'b1, {word2[31:0], word1[63:32]});
    pa = translate(page_va(3, 'hc00));
    reexecute(8'd50, 2'd2, pa, pa, 1'b0, 64'h0);
    wait_cycles(8);

    $display("directed: rollback of loads in flight");
    issue(8'd52, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(0, 'hb00), 0, '0);
    issue(8'd54, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(0, 'hb08), 0, '0);
    issue(8'd56, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(0, 'hb13), 0, '0);
    rollback(9'd54, 9'd60);
    wait_cycles(8);
  endtask

  // Keep squashed issues over their rollback and send them later
  task automatic held_over_rollback();
    logic [47:0] pa;

    $display("rollback: squashed issue kept over the rollback, taken in the next cycle");
    lq_tail = 9'd96;
    issue(8'd80, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(0, 'hc3d), 0, '0);
    drive_load(8'd84, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(0, 'hc48), 0, '0);
    #1;
    if (s_ld_ready) fail("issue taken while the second part holds S1");
    rollback(9'd82, 9'd96);
    lq_tail = 9'd82;
    wait_load_taken();
    s_ld_valid = 1'b0;
    wait_cycles(8);

    $display("rollback: squashed issue kept over the rollback, taken three cycles later");
    lq_tail = 9'd96;
    pa = translate(page_va(0, 'hd00));
    drive_load(8'd90, `BSK_OP_LOAD, 2'd2, 1'b0, page_va(0, 'hd10), 0, '0);
    s_rx_valid = 1'b1;
    s_rx_size = 2'd3;
    s_rx_signed = 1'b0;
    s_rx_paddr = pa;
    s_rx_paddr2 = pa;
    s_rx_split = 1'b0;
    s_rx_value = mem_word(pa);
    for (int step = 0; step < 3; step++) begin
      s_rx_lq_idx = 8'(71 + 2 * step);
      rb_valid = step == 0;
      rb_lq_ptr = 9'd86;
      rb_old_lq_ptr = 9'd96;
      @(negedge clk);
      rb_valid = 1'b0;
      lq_tail = 9'd86;
      if (s_ld_ready) fail("issue taken during a re-execution");
    end
    s_rx_valid = 1'b0;
    wait_load_taken();
    s_ld_valid = 1'b0;
    wait_cycles(8);

    $display("rollback: re-execution of an entry that is not allocated");
    reexecute(8'd87, 2'd3, pa, pa, 1'b0, mem_word(pa));
    wait_cycles(8);
    lq_tail = 9'h100;
  endtask

  // Faults of the second part of a split report that part's address
  task automatic second_part_faults();
    logic [47:0] pa;

    $display("split: page fault of the second part");
    page_fault[3] = 1;
    run_load(8'd100, `BSK_OP_LOAD, 2'd1, 1'b0, page_va(2, 'hfff), 0, '0, ST_FAULT);
    page_fault[3] = 0;

    $display("split: access fault of the second part");
    page_chk_fault[3] = 1;
    run_load(8'd102, `BSK_OP_LOAD, 2'd2, 1'b1, page_va(2, 'hffd), 0, '0, ST_FAULT);
    page_chk_fault[3] = 0;

    $display("split: uncached second part, misaligned fault of the whole load");
    page_uncached[3] = 1;
    run_load(8'd104, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(2, 'hffa), 0, '0, ST_FAULT);
    page_uncached[3] = 0;

    $display("split: bus-error record on the second line, in the same page");
    pa = translate(page_va(3, 'h9c0));
    err_line = pa[47:6];
    err_line_valid = 1;
    run_load(8'd106, `BSK_OP_LOAD, 2'd2, 1'b0, page_va(3, 'h9be), 0, '0, ST_FAULT);
    err_line_valid = 0;
    wait_cycles(8);
  endtask

  // Cycles after an issue is taken in which m_l1_s4_kept is driven, one bit each
  // An aligned load is in S4 in the third cycle, a split load in the third and fourth.
  localparam logic [7:0] KEEP_NONE = 8'h00;
  localparam logic [7:0] KEEP_EARLY = 8'h04;
  localparam logic [7:0] KEEP_S4 = 8'h08;
  localparam logic [7:0] KEEP_LATE = 8'h10;
  localparam logic [7:0] KEEP_PART2 = 8'h10;
  localparam logic [7:0] KEEP_PART2_LATE = 8'h20;
  localparam logic [7:0] KEEP_ALL = 8'h7e;

  int kept_case_misses[2];

  // Watch the miss requests and the result of one access while the mask drives m_l1_s4_kept
  task automatic kept_watch(input logic [LQI-1:0] idx, input bit rx, input logic [7:0] mask,
                            input int want_status, input logic [2:0] want_wake,
                            input int want_misses);
    int results = 0;
    int misses = 0;
    for (int k = 1; k <= 7; k++) begin
      keep_force = mask[k];
      if (m_l1_s3_miss_valid) begin
        kept_case_misses[misses > 0]++;
        misses++;
        if (m_l1_s3_lq_idx !== idx)
          fail($sformatf("miss LQ index %0d, expected %0d", m_l1_s3_lq_idx, idx));
      end
      if (rx && m_rxr_valid) begin
        results++;
        if (m_rxr_lq_idx != idx || m_rxr_status != `BSK_RX_RETRY)
          fail($sformatf("re-execution %0d status %0d, expected RETRY", m_rxr_lq_idx,
                         m_rxr_status));
      end
      if (!rx && m_ldr_valid) begin
        results++;
        if (m_ldr_lq_idx != idx || int'(m_ldr_status) != want_status ||
            (want_status == ST_REPLAY && m_ldr_wake != want_wake))
          fail($sformatf("load %0d status %0d wake %0d, expected %0d %0d", m_ldr_lq_idx,
                         m_ldr_status, m_ldr_wake, want_status, want_wake));
      end
      @(negedge clk);
    end
    keep_force = 1'b0;
    if (results != 1) fail($sformatf("%0d results for LQ index %0d", results, idx));
    if (misses != want_misses)
      fail($sformatf("%0d miss requests for LQ index %0d, expected %0d", misses, idx,
                     want_misses));
  endtask

  task automatic kept_load(input string name, input logic [LQI-1:0] idx, input logic [1:0] size,
                           input logic [63:0] va, input logic [7:0] mask, input int want_status,
                           input logic [2:0] want_wake, input int want_misses);
    $display("kept: %s", name);
    issue(idx, `BSK_OP_LOAD, size, 1'b0, va, 1'b0, '0);
    kept_watch(idx, 0, mask, want_status, want_wake, want_misses);
    wait_cycles(2);
  endtask

  // Make one line resident
  task automatic warm_line(input logic [63:0] va);
    logic [47:0] pa = translate(va);
    for (int w = 0; w < 8; w++) begin
      if (!tag_valid[pa[11:6]][w]) begin
        tag_valid[pa[11:6]][w] = 1;
        tag_ram[pa[11:6]][w] = pa[47:12];
        break;
      end
    end
  endtask

  // Kept MSHR entry: a refused miss turns into NOW only in its own S4 cycle
  // MSHR 0 is held on line 0x800 of page 4 and only one MSHR may be used, so a miss on
  // any other line is refused and a load of that line gets wake FILL on MSHR 0.
  task automatic kept_cases();
    logic [47:0] pa;
    int forwards;

    $display("kept: MSHR 0 held on one line, misses on other lines refused");
    wait_cycles(30);
    page_present[2] = 1;
    page_present[3] = 1;
    page_present[4] = 1;
    mode_ssbd = 1'b0;
    pa = translate(page_va(4, 'h800));
    mshr_valid[0] = 1;
    mshr_line[0] = pa[47:6];
    mshr_timer[0] = WATCHDOG;
    mshr_cap = 1;

    kept_load("refused, kept in S4", 8'd130, 2'd3, page_va(4, 'h840), KEEP_S4, ST_REPLAY,
              `BSK_WAKE_NOW, 1);
    kept_load("refused, not kept", 8'd132, 2'd3, page_va(4, 'h840), KEEP_NONE, ST_REPLAY,
              `BSK_WAKE_MSHR, 1);
    kept_load("refused word, kept in S4", 8'd134, 2'd2, page_va(4, 'h884), KEEP_S4, ST_REPLAY,
              `BSK_WAKE_NOW, 1);
    kept_load("refused, kept one cycle early", 8'd136, 2'd3, page_va(4, 'h840), KEEP_EARLY,
              ST_REPLAY, `BSK_WAKE_MSHR, 1);
    kept_load("refused, kept one cycle late", 8'd138, 2'd3, page_va(4, 'h840), KEEP_LATE,
              ST_REPLAY, `BSK_WAKE_MSHR, 1);
    kept_load("refused, kept in every cycle but S4", 8'd140, 2'd3, page_va(4, 'h840),
              KEEP_ALL & ~KEEP_S4, ST_REPLAY, `BSK_WAKE_MSHR, 1);

    kept_load("hit, kept throughout", 8'd142, 2'd3, page_va(0, 'h140), KEEP_ALL, ST_DATA,
              `BSK_WAKE_NOW, 0);
    kept_load("miss on the held MSHR, kept throughout", 8'd144, 2'd3, page_va(4, 'h808),
              KEEP_ALL, ST_REPLAY, `BSK_WAKE_FILL, 1);
    mshr_cap = 2;
    kept_load("miss that allocates, kept throughout", 8'd146, 2'd3, page_va(4, 'h900), KEEP_ALL,
              ST_REPLAY, `BSK_WAKE_FILL, 1);
    mshr_cap = 1;
    wait_cycles(25);
    kept_load("page fault, kept throughout", 8'd148, 2'd3, page_va(7, 'h040), KEEP_ALL, ST_FAULT,
              `BSK_WAKE_NOW, 0);
    kept_load("access fault, kept throughout", 8'd150, 2'd3, page_va(6, 'h040), KEEP_ALL,
              ST_FAULT, `BSK_WAKE_NOW, 0);
    kept_load("uncached load, kept throughout", 8'd152, 2'd3, page_va(5, 'h040), KEEP_ALL,
              ST_DEFER, `BSK_WAKE_NOW, 0);

    // Older store in the SQ, first under SSBD, then forwarded
    sq_put(0, ssn_complete + 1, `BSK_OP_STORE, 2'd3, page_va(0, 'h540), 1, 1,
           64'h0123456789abcdef);
    ssn_dispatch = ssn_complete + 1;
    mode_ssbd = 1'b1;
    kept_load("SSBD replay, kept throughout", 8'd154, 2'd3, page_va(0, 'h100), KEEP_ALL,
              ST_REPLAY, `BSK_WAKE_COMPLETE, 0);
    mode_ssbd = 1'b0;
    $display("kept: forwarded load, kept throughout");
    forwards = count_forward;
    issue(8'd156, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(0, 'h540), 1'b1, sq_ssn[0]);
    kept_watch(8'd156, 0, KEEP_ALL, ST_DATA, `BSK_WAKE_NOW, 0);
    if (count_forward != forwards + 1) fail("the load did not forward");
    complete_to(ssn_dispatch);
    wait_cycles(2);

    page_present[3] = 0;
    kept_load("DTLB miss, kept throughout", 8'd158, 2'd3, page_va(3, 'h100), KEEP_ALL, ST_REPLAY,
              `BSK_WAKE_TLB, 0);
    wait_cycles(WALK_CYCLES + 4);

    kept_load("split, first part FILL, second refused and kept", 8'd160, 2'd3, page_va(4, 'h83c),
              KEEP_PART2, ST_REPLAY, `BSK_WAKE_NOW, 2);
    kept_load("split, both refused, second kept", 8'd162, 2'd3, page_va(4, 'h87c), KEEP_PART2,
              ST_REPLAY, `BSK_WAKE_NOW, 2);
    kept_load("split, first refused and kept, second FILL", 8'd164, 2'd3, page_va(4, 'h7fc),
              KEEP_S4, ST_REPLAY, `BSK_WAKE_NOW, 2);
    kept_load("split, first refused and kept, second refused", 8'd166, 2'd3, page_va(4, 'h87c),
              KEEP_S4, ST_REPLAY, `BSK_WAKE_NOW, 2);
    kept_load("split, both kept", 8'd168, 2'd3, page_va(4, 'h87c), KEEP_S4 | KEEP_PART2,
              ST_REPLAY, `BSK_WAKE_NOW, 2);
    kept_load("split, first part FILL, second refused, not kept", 8'd170, 2'd3,
              page_va(4, 'h83c), KEEP_NONE, ST_REPLAY, `BSK_WAKE_FILL, 2);
    kept_load("split, first refused, second FILL, not kept", 8'd172, 2'd3, page_va(4, 'h7fc),
              KEEP_NONE, ST_REPLAY, `BSK_WAKE_MSHR, 2);
    kept_load("split, both refused, not kept", 8'd174, 2'd3, page_va(4, 'h87c), KEEP_NONE,
              ST_REPLAY, `BSK_WAKE_MSHR, 2);
    kept_load("split, first part FILL, kept in its S4 only", 8'd176, 2'd3, page_va(4, 'h83c),
              KEEP_S4, ST_REPLAY, `BSK_WAKE_FILL, 2);
    kept_load("split, first part FILL, second refused, kept one cycle late", 8'd178, 2'd3,
              page_va(4, 'h83c), KEEP_PART2_LATE, ST_REPLAY, `BSK_WAKE_FILL, 2);
    warm_line(page_va(4, 'h9c0));
    kept_load("split, first part hits, second refused and kept", 8'd180, 2'd3, page_va(4, 'h9fc),
              KEEP_PART2, ST_REPLAY, `BSK_WAKE_NOW, 1);
    kept_load("split, first part hits, second refused, not kept", 8'd182, 2'd3,
              page_va(4, 'h9fc), KEEP_NONE, ST_REPLAY, `BSK_WAKE_MSHR, 1);
    kept_load("split, first refused and kept, second uncached", 8'd184, 2'd3, page_va(4, 'hffc),
              KEEP_S4, ST_FAULT, `BSK_WAKE_NOW, 1);
    page_present[2] = 0;
    kept_load("split, first part misses the DTLB, second refused and kept", 8'd186, 2'd3,
              page_va(2, 'hffc), KEEP_PART2, ST_REPLAY, `BSK_WAKE_TLB, 1);
    wait_cycles(WALK_CYCLES + 4);

    $display("kept: re-execution refused, kept throughout");
    pa = translate(page_va(4, 'h840));
    reexecute(8'd189, 2'd3, pa, pa, 1'b0, mem_word(pa));
    kept_watch(8'd189, 1, KEEP_ALL, ST_REPLAY, `BSK_WAKE_NOW, 1);

    // Let MSHR 0 fill
    mshr_timer[0] = 1;
    wait_cycles(30);
  endtask

  // Random traffic with replays, stores, fills, walks and rollbacks
  task automatic random_traffic(input int loads);
    int issued = 0;
    while (issued < loads) begin
      int page = $urandom_range(0, 7);
      int kind = $urandom_range(0, 99);
      int slot;
      logic [63:0] va;
      logic [1:0] size = 2'($urandom_range(0, 3));
      logic [2:0] op = `BSK_OP_LOAD;
      logic pred_hit = 0;
      logic [SSN-1:0] pred_ssn = '0;
      logic [LQI-1:0] idx = 8'($urandom_range(0, 127) * 2);

      // Store queue activity
      wake_st_valid = 2'b00;
      if ($urandom_range(0, 3) == 0) begin
        slot = $urandom_range(0, SQ_N - 1);
        if (!sq_alloc[slot] && ssn_dispatch - ssn_complete < SSN'(SQ_N - 2)) begin
          ssn_dispatch = ssn_dispatch + 1;
          sq_put(slot, ssn_dispatch, $urandom_range(0, 9) == 0 ? `BSK_OP_SC : `BSK_OP_STORE,
                 2'($urandom_range(0, 3)), page_va($urandom_range(0, 2), $urandom_range(0, 4095)),
                 1'($urandom_range(0, 1)), 1'($urandom_range(0, 1)), {$urandom, $urandom});
          sq_fault[slot] = $urandom_range(0, 19) == 0;
        end
      end
      for (int i = 0; i < SQ_N; i++) begin
        if (sq_alloc[i] && (!sq_addr_valid[i] || !sq_data_valid[i]) &&
            $urandom_range(0, 7) == 0) begin
          sq_addr_valid[i] = 1;
          sq_data_valid[i] = 1;
          wake_st_valid = 2'b10;
          wake_st_ssn = {sq_ssn[i], SSN'(0)};
          break;
        end
      end
      if ($urandom_range(0, 5) == 0 && ssn_complete != ssn_dispatch) begin
        logic [SSN-1:0] next = ssn_complete + 1;
        bit ready = 1;
        for (int i = 0; i < SQ_N; i++)
          if (sq_alloc[i] && sq_ssn[i] == next && !(sq_addr_valid[i] && sq_data_valid[i]))
            ready = 0;
        if (ready) complete_to(next);
      end else if ($urandom_range(0, 15) == 0) begin
        evt_count = evt_count + 3'd1;
      end
      mode_ssbd = $urandom_range(0, 19) == 0;
      if ($urandom_range(0, 63) == 0) page_present[$urandom_range(3, 4)] = 0;

      // Pick the access
      va = page_va(page, $urandom_range(0, 4095));
      if (kind < 25) begin
        for (int i = 0; i < SQ_N; i++) begin
          if (sq_alloc[i] && $urandom_range(0, 1) == 0) begin
            va = sq_va[i] + 64'($urandom_range(0, 3));
            pred_hit = 1;
            pred_ssn = sq_ssn[i];
            break;
          end
        end
      end else if (kind < 30) begin
        op = `BSK_OP_LR;
      end else if (kind < 33) begin
        op = `BSK_OP_AMO;
      end else if (kind < 35) begin
        op = `BSK_OP_SFENCE;
      end else if (kind < 40) begin
        pred_hit = 1;
        pred_ssn = ssn_complete + SSN'($urandom_range(0, 6));
      end else if (kind >= 46 && kind < 56) begin
        va = page_va(page, 4088 + $urandom_range(1, 7));
      end
      if (kind >= 40 && kind < 46) begin
        logic [63:0] rx_va = page_va($urandom_range(0, 6), $urandom_range(0, 4095));
        logic [47:0] pa = translate(rx_va);
        logic [47:0] pa2 = translate({rx_va[63:3] + 61'd1, 3'b000});
        bit split = crosses(pa[2:0], size);
        reexecute(idx | 8'd1, size, pa, split ? pa2 : pa, split,
                  $urandom_range(0, 1) != 0 ? 64'(mem_word(pa) >> (8 * pa[2:0])) & ((64'd1 << (8 << size)) - 1)
                                       : {$urandom, $urandom});
      end else begin
        bit held = 0;
        drive_load(idx, op, size, 1'($urandom_range(0, 1)), va, pred_hit, pred_ssn);
        s_ld_asid = 16'(issued);
        #1;
        while (!s_ld_ready) begin
          // Roll back over the waiting issue now and then, and keep it
          if (!held && $urandom_range(0, 3) == 0) begin
            held = 1;
            rb_valid = 1'b1;
            rb_lq_ptr = 9'(idx) - 9'($urandom_range(0, idx < 8'd4 ? idx : 4));
            rb_old_lq_ptr = lq_tail;
          end
          @(negedge clk);
          wake_st_valid = 2'b00;
          if (rb_valid) begin
            rb_valid = 1'b0;
            lq_tail  = rb_lq_ptr;
          end
          #1;
        end
        @(negedge clk);
        s_ld_valid = 1'b0;
        lq_tail = 9'h100;
        issued++;
      end
      wake_st_valid = 2'b00;

      // Occasional rollback, and idle gaps
      if ($urandom_range(0, 49) == 0) begin
        rollback(9'($urandom_range(0, 511)), 9'($urandom_range(0, 511)));
      end
      if ($urandom_range(0, 3) == 0) wait_cycles($urandom_range(1, 3));
      if (issued % 500 == 0 && issued > 0 && s_ld_valid == 1'b0) begin
        $display("random: %0d loads issued", issued);
      end
    end
    wait_cycles(10);
  endtask

  // Reset in the middle of traffic, then an access in the first cycle after it
  task automatic reset_case();
    $display("reset: mid-traffic reset, access right after");
    issue(8'd60, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(0, 'h40), 0, '0);
    issue(8'd62, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(1, 'h3d), 0, '0);
    rst_n = 1'b0;
    wait_cycles(1);
    if (s_ld_ready || s_rx_ready) fail("ready high in reset");
    wait_cycles(1);
    if (m_ldr_valid || m_exe_valid || m_rxr_valid || m_tlb_valid) fail("valid high in reset");
    rst_n = 1'b1;
    issue(8'd64, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(0, 'h48), 0, '0);
    run_load(8'd66, `BSK_OP_LOAD, 2'd3, 1'b0, page_va(0, 'h50), 0, '0, ST_DATA);
    wait_cycles(8);
  endtask

  // Wait marks by LQ index, fixed for the run
  wire [LQI-1:0] mark_lq_idx;
  logic wait_marks[1 << LQI];

  initial begin
    for (int idx = 0; idx < (1 << LQI); idx++) wait_marks[idx] = 1'($urandom_range(3) == 0);
  end

  initial begin
    bit kept = $test$plusargs("kept");
    errors = 0;
    cycle = 0;
    next_id = 0;
    grant_percent = 100;
    cancel_percent = 0;
    mshr_cap = MSHRS;
    keep_percent = 0;
    keep_noise_percent = 0;
    keep_force = 1'b0;
    // Start a few hundred stores before the SSN wraps, so the random phase crosses it
    ssn_complete = SSN'(-400);
    ssn_dispatch = ssn_complete;
    evt_count = '0;
    mode_ssbd = 0;
    rb_lq_ptr = '0;
    rb_old_lq_ptr = '0;
    lq_head = '0;
    lq_tail = 9'h100;
    wake_st_valid = '0;
    wake_st_ssn = '0;
    s_ld_valid = 0;
    s_rx_valid = 0;
    rb_valid = 0;
    s_ld_lq_idx = '0;
    s_ld_op = '0;
    s_ld_size = '0;
    s_ld_signed = 0;
    s_ld_ssn_older = '0;
    s_ld_pred_hit = 0;
    s_ld_pred_ssn = '0;
    s_ld_base = '0;
    s_ld_imm = '0;
    s_ld_asid = '0;
    walk_busy = 0;
    err_line_valid = 0;
    for (int page = 0; page < PAGES; page++) begin
      page_present[page] = 1;
      page_fault[page] = 0;
      page_chk_fault[page] = 0;
      page_uncached[page] = 0;
    end
    page_uncached[5] = 1;
    page_chk_fault[6] = 1;
    page_fault[7] = 1;
    for (int set = 0; set < 64; set++) for (int w = 0; w < 8; w++) tag_valid[set][w] = 0;
    for (int i = 0; i < MSHRS; i++) mshr_valid[i] = 0;
    for (int i = 0; i < SQ_N; i++) sq_alloc[i] = 0;

    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(1);

    directed();
    held_over_rollback();
    second_part_faults();
    if (kept) kept_cases();

    $display("random: grant 85%%, cancel 5%%, MSHR cap 2, walks on pages 3 and 4");
    grant_percent = 85;
    cancel_percent = 5;
    mshr_cap = 2;
    if (kept) begin
      $display("random: MSHR cap 1, half the refused misses kept, stray kept pulses 10%%");
      mshr_cap = 1;
      keep_percent = 50;
      keep_noise_percent = 10;
    end
    page_present[3] = 0;
    page_present[4] = 0;
    random_traffic(3000);

    reset_case();

    $display("issued %0d, data %0d (forwarded %0d), fault %0d, defer %0d, split %0d",
             count_issue, count_data, count_forward, count_fault, count_defer, count_split);
    $display("replay: now %0d, store %0d, complete %0d, fill %0d, tlb %0d, mshr %0d",
             count_replay[0], count_replay[1], count_replay[2], count_replay[3], count_replay[4],
             count_replay[5]);
    $display("ssn_complete ended at %0d, ssn_dispatch at %0d", ssn_complete, ssn_dispatch);
    $display("re-execution: match %0d, mismatch %0d, retry %0d; squashed %0d; pred miss %0d",
             count_match, count_mismatch, count_retry, count_squash, count_pred_miss);
    $display("delayed on a marked prediction %0d", count_delay);
    $display("dropped as not allocated %0d; faults with the tval of the second part %0d",
             count_unallocated, count_part_tval);
    $display("miss requests: first part %0d, second part %0d", count_miss_idx[0],
             count_miss_idx[1]);
    $display("kept: MSHR wake to NOW %0d, decided by the second part %0d", count_kept_now,
             count_kept_second);
    $display("kept and ignored: data %0d, forwarded %0d, fill %0d, fault %0d, defer %0d",
             count_kept_other[KEPT_DATA], count_kept_other[KEPT_FORWARD],
             count_kept_other[KEPT_FILL], count_kept_other[KEPT_FAULT],
             count_kept_other[KEPT_DEFER]);
    $display("kept and ignored: other replays %0d, re-executions %0d",
             count_kept_other[KEPT_REPLAY], count_kept_other[KEPT_REEXECUTION]);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (count_miss_idx[0] == 0 || count_miss_idx[1] == 0)
      $fatal(1, "no miss request of a first or second part");
    if (kept && (count_kept_now == 0 || count_kept_second == 0 ||
                 count_kept_other[KEPT_DATA] == 0 || count_kept_other[KEPT_FORWARD] == 0 ||
                 count_kept_other[KEPT_FILL] == 0 || count_kept_other[KEPT_FAULT] == 0 ||
                 kept_case_misses[0] == 0 || kept_case_misses[1] == 0))
      $fatal(1, "a kept case was not reached");
    if (count_forward == 0 || count_split == 0 || count_mismatch == 0 || count_squash == 0 ||
        count_delay == 0 || count_unallocated == 0 || count_part_tval == 0)
      $fatal(1, "a case was not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
