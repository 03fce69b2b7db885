// Store pipe unit testbench

`include "bsk_defines.vh"

module tb_bsk_store_pipe;

  localparam int SSN = `BSK_SSN_W;
  localparam int WALK_CYCLES = 8;
  localparam int WATCHDOG = 100000;
  localparam logic [51:0] VPN_BASE = 52'h80;
  localparam int PAGES = 8;

  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic s_sta_valid;
  logic s_sta_ready;
  logic [SSN-1:0] s_sta_ssn;
  logic [1:0] s_sta_size;
  logic [63:0] s_sta_base;
  logic [11:0] s_sta_imm;
  logic s_std_valid;
  logic s_std_ready;
  logic [SSN-1:0] s_std_ssn;
  logic [63:0] s_std_data;
  logic m_tlb_valid;
  logic [63:0] m_tlb_va;
  logic m_tlb_store;
  logic m_tlb_atomic;
  logic [3:0] m_tlb_len;
  logic [SSN-1:0] m_tlb_ssn;
  logic m_tlb_hit;
  logic m_tlb_miss;
  logic [47:0] m_tlb_pa;
  logic m_tlb_fault;
  logic [3:0] m_tlb_cause;
  logic m_tlb_chk_fault;
  logic [3:0] m_tlb_chk_cause;
  logic m_tlb_uncached;
  logic m_sta_wr_valid;
  logic [SSN-1:0] m_sta_wr_ssn;
  logic [47:0] m_sta_wr_paddr;
  logic [47:0] m_sta_wr_paddr2;
  logic m_sta_wr_split;
  logic m_sta_wr_uncached;
  logic m_sta_wr_fault;
  logic [3:0] m_sta_wr_cause;
  logic [63:0] m_sta_wr_tval;
  logic m_std_wr_valid;
  logic [SSN-1:0] m_std_wr_ssn;
  logic [63:0] m_std_wr_data;
  logic m_pf_s1_valid;
  logic [5:0] m_pf_s1_set;
  logic m_pf_s2_valid;
  logic [35:0] m_pf_s2_ptag;
  logic m_pf_s2_hit;
  logic [1:0] m_pf_s2_state;
  logic m_pf_s3_valid;
  logic [41:0] m_pf_s3_line;
  logic m_pf_s3_upgrade;
  logic wake_tlb;
  logic rb_valid;
  logic [SSN-1:0] rb_ssn;
  logic [SSN-1:0] rb_old_ssn;
  logic [SSN-1:0] ssn_dispatch;
  logic disp_sq;

  bsk_store_pipe u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_sta_valid      (s_sta_valid),
      .s_sta_ready      (s_sta_ready),
      .s_sta_ssn        (s_sta_ssn),
      .s_sta_size       (s_sta_size),
      .s_sta_base       (s_sta_base),
      .s_sta_imm        (s_sta_imm),
      .s_std_valid      (s_std_valid),
      .s_std_ready      (s_std_ready),
      .s_std_ssn        (s_std_ssn),
      .s_std_data       (s_std_data),
      .m_tlb_valid      (m_tlb_valid),
      .m_tlb_va         (m_tlb_va),
      .m_tlb_store      (m_tlb_store),
      .m_tlb_atomic     (m_tlb_atomic),
      .m_tlb_len        (m_tlb_len),
      .m_tlb_ssn        (m_tlb_ssn),
      .m_tlb_hit        (m_tlb_hit),
      .m_tlb_miss       (m_tlb_miss),
      .m_tlb_pa         (m_tlb_pa),
      .m_tlb_fault      (m_tlb_fault),
      .m_tlb_cause      (m_tlb_cause),
      .m_tlb_chk_fault  (m_tlb_chk_fault),
      .m_tlb_chk_cause  (m_tlb_chk_cause),
      .m_tlb_uncached   (m_tlb_uncached),
      .m_sta_wr_valid   (m_sta_wr_valid),
      .m_sta_wr_ssn     (m_sta_wr_ssn),
      .m_sta_wr_paddr   (m_sta_wr_paddr),
      .m_sta_wr_paddr2  (m_sta_wr_paddr2),
      .m_sta_wr_split   (m_sta_wr_split),
      .m_sta_wr_uncached(m_sta_wr_uncached),
      .m_sta_wr_fault   (m_sta_wr_fault),
      .m_sta_wr_cause   (m_sta_wr_cause),
      .m_sta_wr_tval    (m_sta_wr_tval),
      .m_std_wr_valid   (m_std_wr_valid),
      .m_std_wr_ssn     (m_std_wr_ssn),
      .m_std_wr_data    (m_std_wr_data),
      .m_pf_s1_valid    (m_pf_s1_valid),
      .m_pf_s1_set      (m_pf_s1_set),
      .m_pf_s2_valid    (m_pf_s2_valid),
      .m_pf_s2_ptag     (m_pf_s2_ptag),
      .m_pf_s2_hit      (m_pf_s2_hit),
      .m_pf_s2_state    (m_pf_s2_state),
      .m_pf_s3_valid    (m_pf_s3_valid),
      .m_pf_s3_line     (m_pf_s3_line),
      .m_pf_s3_upgrade  (m_pf_s3_upgrade),
      .wake_tlb         (wake_tlb),
      .rb_valid         (rb_valid),
      .rb_ssn           (rb_ssn),
      .rb_old_ssn       (rb_old_ssn),
      .ssn_dispatch     (ssn_dispatch),
      .disp_sq          (disp_sq)
  );

  // ---------------------------------------------------------------------
  // Address map, page attributes and line states
  // ---------------------------------------------------------------------

  bit page_present[PAGES];
  bit page_fault[PAGES];
  bit page_chk_fault[PAGES];
  bit page_uncached[PAGES];
  bit denied_valid;
  logic [63:0] denied_word;

  function automatic int page_of(input logic [63:0] va);
    logic [51:0] vpn = va[63:12];
    if (vpn < VPN_BASE || vpn >= VPN_BASE + 52'(PAGES)) return -1;
    return int'(vpn - VPN_BASE);
  endfunction

  function automatic logic [47:0] translate(input logic [63:0] va);
    int page = page_of(va);
    return {36'h00777 + 36'(page * 3), va[11:0]};
  endfunction

  function automatic logic [63:0] page_va(input int page, input int offset);
    return {VPN_BASE + 52'(page), 12'(offset)};
  endfunction

  // Line state in the probe copy: 0 absent, else the MESI state
  function automatic logic [1:0] line_state(input logic [41:0] line);
    return line[1:0] ^ line[7:6];
  endfunction

  // One 8-byte word that the access check denies, to split a fault inside a page
  function automatic bit word_denied(input logic [63:0] va);
    return denied_valid && va[63:3] == denied_word[63:3];
  endfunction

  function automatic bit crosses(input logic [2:0] offset, input logic [1:0] size);
    return (int'(offset) + (1 << size)) > 8;
  endfunction

  function automatic bit ssn_in_range(input logic [SSN-1:0] ssn, input logic [SSN-1:0] from,
                                      input logic [SSN-1:0] to);
    logic [SSN-1:0] distance = ssn - from;
    return distance != 0 && distance <= SSN'(to - from);
  endfunction

  // SSN already dispatched, or dispatched in this cycle
  function automatic bit ssn_dispatched(input logic [SSN-1:0] ssn);
    logic [SSN-1:0] distance = ssn - ssn_dispatch;
    return distance == 0 || distance[SSN-1] || (disp_sq && distance == 1);
  endfunction

  // ---------------------------------------------------------------------
  // DTLB and probe models
  // ---------------------------------------------------------------------

  int cycle;
  int errors;
  logic tlb_s2_valid;
  logic [63:0] tlb_s2_va;
  logic tlb_s3_valid;
  logic [63:0] tlb_s3_va;
  logic [5:0] probe_set;
  localparam int WALK_IDLE = 0;
  localparam int WALK_RUNNING = 1;
  localparam int WALK_REPLY = 2;
  int walk_state;
  bit foreign_walks;
  int walk_page;
  int walk_timer;

  wire tlb_s2_page_ok = page_of(tlb_s2_va) >= 0;
  assign m_tlb_miss = tlb_s2_valid && tlb_s2_page_ok && !page_present[page_of(tlb_s2_va)] &&
      !page_fault[page_of(tlb_s2_va)];
  assign m_tlb_fault = tlb_s2_valid && !m_tlb_miss &&
      (!tlb_s2_page_ok || page_fault[page_of(tlb_s2_va)]);
  assign m_tlb_hit = tlb_s2_valid && !m_tlb_miss;
  assign m_tlb_pa = translate(tlb_s2_va);
  assign m_tlb_cause = `BSK_CAUSE_ST_PAGE;
  assign m_tlb_chk_fault = tlb_s3_valid && page_of(tlb_s3_va) >= 0 &&
      (page_chk_fault[page_of(tlb_s3_va)] || word_denied(tlb_s3_va));
  assign m_tlb_chk_cause = `BSK_CAUSE_ST_ACCESS;
  assign m_tlb_uncached = tlb_s3_valid && page_of(tlb_s3_va) >= 0 &&
      page_uncached[page_of(tlb_s3_va)];
  assign m_pf_s2_hit = line_state({m_pf_s2_ptag, probe_set}) != `BSK_MESI_I;
  assign m_pf_s2_state = line_state({m_pf_s2_ptag, probe_set});

  // ---------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------

  typedef struct {
    logic [47:0] paddr;
    logic [47:0] paddr2;
    logic split;
    logic uncached;
    logic fault;
    logic [3:0] cause;
    logic [63:0] tval;
    bit tval_part2;
    int issue_cycle;
  } sq_write_t;

  sq_write_t expected[logic [SSN-1:0]];
  logic [63:0] expected_data[logic [SSN-1:0]];
  int count_written;
  int count_split;
  int count_fault;
  int count_uncached;
  int count_hint;
  int count_upgrade;
  int count_squashed;
  int count_part2_tval;
  int count_undispatched;
  int count_data;
  int max_latency;
  int min_latency;

  // Expected SQ fields of one store
  function automatic sq_write_t expect_store(input logic [63:0] va, input logic [1:0] size);
    sq_write_t entry;
    logic [63:0] va2 = {va[63:3] + 61'd1, 3'b000};
    int page1 = page_of(va);
    int page2 = page_of(va2);
    bit fault1 = page1 < 0 || page_fault[page1] || page_chk_fault[page1] || word_denied(va);
    bit fault2 = page2 < 0 || page_fault[page2] || page_chk_fault[page2] || word_denied(va2);
    entry.split = crosses(va[2:0], size);
    entry.paddr = translate(va);
    entry.paddr2 = entry.split ? translate(va2) : entry.paddr;
    entry.uncached = (page1 >= 0 && page_uncached[page1]) ||
        (entry.split && page2 >= 0 && page_uncached[page2]);
    entry.fault = fault1 || (entry.split && fault2);
    entry.tval = va;
    entry.tval_part2 = 0;
    // A split store to I/O is misaligned, below a page fault of the same part
    if (entry.split && page1 >= 0 && !page_fault[page1] && page_uncached[page1]) begin
      entry.fault = 1;
      entry.cause = `BSK_CAUSE_ST_MISALIGN;
    end else if (fault1) begin
      entry.cause = (page1 < 0 || page_fault[page1]) ? `BSK_CAUSE_ST_PAGE : `BSK_CAUSE_ST_ACCESS;
    end else if (entry.split && page2 >= 0 && !page_fault[page2] && page_uncached[page2]) begin
      entry.fault = 1;
      entry.cause = `BSK_CAUSE_ST_MISALIGN;
    end else begin
      entry.cause = (page2 < 0 || page_fault[page2]) ? `BSK_CAUSE_ST_PAGE : `BSK_CAUSE_ST_ACCESS;
      entry.tval = va2;
      entry.tval_part2 = entry.fault;
    end
    return entry;
  endfunction

  task automatic fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // Hint expected for the part whose probe tag was compared last cycle
  logic hint_due;
  logic [41:0] hint_line;
  logic rb_last;

  // The model keeps its own state in program order, so it uses blocking assignments.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      tlb_s2_valid <= 1'b0;
      tlb_s3_valid <= 1'b0;
      wake_tlb <= 1'b0;
      hint_due <= 1'b0;
      rb_last <= 1'b0;
    end else begin
      // DTLB pipeline registers
      tlb_s2_valid <= m_tlb_valid;
      tlb_s2_va <= m_tlb_va;
      tlb_s3_valid <= tlb_s2_valid && !m_tlb_miss;
      tlb_s3_va <= tlb_s2_va;
      probe_set <= m_pf_s1_set;

      // Check the lookup kind
      if (m_pf_s1_valid !== m_tlb_valid) fail("probe read without a lookup");
      if (m_tlb_valid && (!m_tlb_store || m_tlb_atomic)) fail("lookup kind");
      if (m_tlb_valid && (m_tlb_len == 0 || m_tlb_len > 8 ||
          int'(m_tlb_va[2:0]) + int'(m_tlb_len) > 8))
        fail($sformatf("lookup length %0d at %h", m_tlb_len, m_tlb_va));

      // Walks, the entry lands at the end of the pulse cycle
      // Walker: the entry lands at the end of the pulse cycle, and the walker counts as
      // busy through that cycle, so a miss in it starts no walk of its own.
      wake_tlb <= 1'b0;
      if (walk_state == WALK_REPLY) begin
        page_present[walk_page] <= 1;
        walk_state = WALK_IDLE;
      end else if (walk_state == WALK_RUNNING) begin
        walk_timer--;
        if (walk_timer == 0) begin
          walk_state = WALK_REPLY;
          wake_tlb <= 1'b1;
        end
      end else if (m_tlb_miss) begin
        walk_state = WALK_RUNNING;
        walk_page  = page_of(tlb_s2_va);
        walk_timer = WALK_CYCLES;
      end else if (foreign_walks && $urandom_range(0, 199) == 0) begin
        // Walks for the load pipes share the walker and the wake pulse
        walk_state = WALK_RUNNING;
        walk_page  = $urandom_range(0, 3);
        walk_timer = $urandom_range(2, WALK_CYCLES);
      end

      // Prefetch hints
      if (m_pf_s3_valid !== (hint_due && !rb_last)) begin
        if (!rb_last) fail($sformatf("hint %0b, expected %0b", m_pf_s3_valid, hint_due));
      end
      if (m_pf_s3_valid) begin
        count_hint++;
        if (m_pf_s3_upgrade) count_upgrade++;
        if (m_pf_s3_line != hint_line ||
            m_pf_s3_upgrade !== (line_state(hint_line) == `BSK_MESI_S))
          fail("hint line");
      end
      hint_due <= m_pf_s2_valid && page_of(tlb_s2_va) >= 0 &&
          !page_chk_fault[page_of(tlb_s2_va)] && !word_denied(tlb_s2_va) &&
          !page_uncached[page_of(tlb_s2_va)] &&
          (line_state(m_tlb_pa[47:6]) == `BSK_MESI_I || line_state(m_tlb_pa[47:6]) == `BSK_MESI_S);
      hint_line <= m_tlb_pa[47:6];
      rb_last <= rb_valid;
      if (m_pf_s2_valid && m_pf_s2_ptag != m_tlb_pa[47:12]) fail("probe tag");

      // SQ address writes
      if (m_sta_wr_valid) begin
        if (!expected.exists(m_sta_wr_ssn)) begin
          fail($sformatf("unexpected SQ address write for SSN %0d", m_sta_wr_ssn));
        end else begin
          sq_write_t entry;
          int latency;
          entry = expected[m_sta_wr_ssn];
          latency = cycle - entry.issue_cycle;
          if (m_sta_wr_paddr != entry.paddr || m_sta_wr_paddr2 != entry.paddr2 ||
              m_sta_wr_split !== entry.split || m_sta_wr_uncached !== entry.uncached ||
              m_sta_wr_fault !== entry.fault ||
              (entry.fault && (m_sta_wr_cause != entry.cause || m_sta_wr_tval != entry.tval)))
            fail($sformatf(
                {"SSN %0d: paddr %h/%h split %0b uc %0b fault %0b/%0d tval %h, ",
                 "expected %h/%h %0b %0b %0b/%0d tval %h"},
                m_sta_wr_ssn, m_sta_wr_paddr, m_sta_wr_paddr2, m_sta_wr_split, m_sta_wr_uncached,
                m_sta_wr_fault, m_sta_wr_cause, m_sta_wr_tval, entry.paddr, entry.paddr2,
                entry.split, entry.uncached, entry.fault, entry.cause, entry.tval));

          if (latency > max_latency) max_latency = latency;
          if (latency < min_latency) min_latency = latency;
          count_written++;
          if (entry.split) count_split++;
          if (entry.fault) count_fault++;
          if (entry.fault && entry.tval_part2) count_part2_tval++;
          if (entry.uncached) count_uncached++;
          expected.delete(m_sta_wr_ssn);
        end
      end

      // SQ data writes
      if (m_std_wr_valid) begin
        if (!expected_data.exists(m_std_wr_ssn) || expected_data[m_std_wr_ssn] != m_std_wr_data)
          fail($sformatf("SQ data write for SSN %0d", m_std_wr_ssn));
        else expected_data.delete(m_std_wr_ssn);
        count_data++;
      end
      if (s_std_valid && s_std_ready) expected_data[s_std_ssn] = s_std_data;

      // Rollback drops every store in the range not yet written
      if (rb_valid) begin
        logic [SSN-1:0] dropped[$];
        dropped.delete();
        foreach (expected[ssn]) if (ssn_in_range(ssn, rb_ssn, rb_old_ssn)) dropped.push_back(ssn);
        foreach (dropped[i]) expected.delete(dropped[i]);
        count_squashed += dropped.size();
        dropped.delete();
        foreach (expected_data[ssn])
          if (ssn_in_range(ssn, rb_ssn, rb_old_ssn)) dropped.push_back(ssn);
        foreach (dropped[i]) expected_data.delete(dropped[i]);
      end

      // Accepted store addresses
      // An issue of a squashed store taken after the rollback must do nothing at all.
      if (m_tlb_valid && !ssn_dispatched(m_tlb_ssn))
        fail($sformatf("lookup for SSN %0d, dispatched up to %0d", m_tlb_ssn, ssn_dispatch));
      if (s_sta_valid && s_sta_ready && !ssn_dispatched(s_sta_ssn)) count_undispatched++;
      if (s_sta_valid && s_sta_ready && ssn_dispatched(s_sta_ssn) &&
          !(rb_valid && ssn_in_range(s_sta_ssn, rb_ssn, rb_old_ssn))) begin
        sq_write_t entry;
        entry = expect_store(s_sta_base + {{52{s_sta_imm[11]}}, s_sta_imm}, s_sta_size);
        entry.issue_cycle = cycle;
        expected[s_sta_ssn] = entry;
      end
      foreach (expected[ssn]) begin
        if (cycle - expected[ssn].issue_cycle == 60) fail($sformatf("SSN %0d never written", ssn));
      end

      // The DTLB answers are combinational, so the fill lands through a nonblocking write
    end
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish");
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------
  // Stimulus, driven at the falling edge
  // ---------------------------------------------------------------------

  logic [SSN-1:0] next_ssn;

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Dispatch the store a cycle ahead, or in the issue cycle when it is the next SSN
  task automatic store_address(input logic [SSN-1:0] ssn, input logic [1:0] size,
                               input logic [63:0] va);
    logic [SSN-1:0] ahead = ssn - ssn_dispatch;
    bit same_cycle = ahead == 1 && $urandom_range(0, 1) == 0;
    if (!same_cycle && ahead != 0 && !ahead[SSN-1]) begin
      ssn_dispatch = ssn;
      @(negedge clk);
    end
    issue_address(ssn, size, va, same_cycle);
  endtask

  task automatic issue_address(input logic [SSN-1:0] ssn, input logic [1:0] size,
                               input logic [63:0] va, input bit same_cycle);
    s_sta_valid = 1'b1;
    s_sta_ssn = ssn;
    s_sta_size = size;
    s_sta_base = va - 64'(100);
    s_sta_imm = 12'd100;
    disp_sq = same_cycle;
    #1;
    while (!s_sta_ready) begin
      @(negedge clk);
      if (same_cycle) ssn_dispatch = ssn;
      same_cycle = 0;
      disp_sq = 1'b0;
      #1;
    end
    @(negedge clk);
    if (same_cycle) ssn_dispatch = ssn;
    disp_sq = 1'b0;
    s_sta_valid = 1'b0;
  endtask

  // Roll back to the mark at SSN mark, the next store dispatched again is mark + 1
  task automatic rollback(input logic [SSN-1:0] mark);
    rb_valid = 1'b1;
    rb_ssn = mark;
    rb_old_ssn = ssn_dispatch;
    @(negedge clk);
    rb_valid = 1'b0;
    ssn_dispatch = mark;
    next_ssn = mark + 1;
  endtask

  task automatic store_data(input logic [SSN-1:0] ssn, input logic [63:0] data);
    s_std_valid = 1'b1;
    s_std_ssn = ssn;
    s_std_data = data;
    @(negedge clk);
    s_std_valid = 1'b0;
  endtask

  task automatic drain();
    int waited = 0;
    while (expected.size() != 0 && waited < 300) begin
      @(negedge clk);
      waited++;
    end
    if (expected.size() != 0) fail("stores still pending");
  endtask

  task automatic directed();
    int start;
    int part2_before;
    $display("directed: aligned store, SQ write three cycles after issue");
    store_address(next_ssn, 2'd3, page_va(0, 'h100));
    start = cycle;
    while (!m_sta_wr_valid) @(negedge clk);
    $display("  written %0d cycles after issue", cycle - start + 1);
    if (cycle - start + 1 != 3) fail("store address latency");
    next_ssn++;
    drain();

    $display("directed: split in a page and across a page");
    store_address(next_ssn++, 2'd3, page_va(0, 'h1fd));
    store_address(next_ssn++, 2'd2, page_va(0, 'hffe));
    drain();

    $display("directed: DTLB miss, hold, retry after the walk");
    page_present[2] = 0;
    store_address(next_ssn++, 2'd3, page_va(2, 'h010));
    store_address(next_ssn++, 2'd1, page_va(0, 'h020));
    drain();

    $display("directed: split whose second page misses");
    page_present[3] = 0;
    store_address(next_ssn++, 2'd3, page_va(2, 'hffc));
    drain();

    $display("directed: faults and uncached");
    store_address(next_ssn++, 2'd3, page_va(5, 'h000));
    store_address(next_ssn++, 2'd3, page_va(6, 'h008));
    store_address(next_ssn++, 2'd2, page_va(7, 'h010));
    store_address(next_ssn++, 2'd3, page_va(4, 'hffd));
    drain();

    $display("directed: store data, same cycle as the address");
    fork
      store_address(next_ssn, 2'd3, page_va(0, 'h200));
      store_data(next_ssn, 64'h0123456789abcdef);
    join
    next_ssn++;
    drain();

    $display("directed: rollback with a store held for a walk");
    page_present[2] = 0;
    store_address(next_ssn++, 2'd3, page_va(2, 'h400));
    wait_cycles(2);
    rollback(next_ssn - 2);
    wait_cycles(20);
    drain();

    $display("directed: split stores whose second part faults");
    part2_before = count_part2_tval;
    page_fault[1] = 1;
    store_address(next_ssn++, 2'd3, page_va(0, 'hffc));
    store_address(next_ssn++, 2'd1, page_va(0, 'hfff));
    drain();
    page_fault[1] = 0;
    page_chk_fault[1] = 1;
    store_address(next_ssn++, 2'd2, page_va(0, 'hffe));
    drain();
    page_chk_fault[1] = 0;
    store_address(next_ssn++, 2'd3, page_va(3, 'hffa));
    store_address(next_ssn++, 2'd3, page_va(5, 'hffc));
    drain();

    // A denied second word inside a page reports that word too
    denied_word = page_va(0, 'h808);
    denied_valid = 1;
    store_address(next_ssn++, 2'd3, page_va(0, 'h804));
    store_address(next_ssn++, 2'd2, page_va(0, 'h806));
    drain();
    denied_valid = 0;
    $display("  %0d faults with the second part's address", count_part2_tval - part2_before);
    if (count_part2_tval - part2_before != 5) fail("second-part faults not all seen");

    for (int kind = 0; kind < 3; kind++) begin
      held_squashed_issue(kind);
    end
  endtask

  // An issue that the core keeps over the rollback that squashes its store
  // Kind 0 is taken in the cycle after the rollback, kind 1 some cycles later, and kind 2 is
  // withdrawn in the cycle after it. The SSN is then dispatched again with another address.
  task automatic held_squashed_issue(input int kind);
    logic [SSN-1:0] mark;
    int undispatched_before = count_undispatched;
    $display("directed: squashed store issue kept over the rollback, case %0d", kind);

    // Close the port for a cycle with a second part, or for a walk with a held store
    if (kind == 0) begin
      store_address(next_ssn++, 2'd3, page_va(0, 'h1fc));
    end else begin
      page_present[2] = 0;
      store_address(next_ssn++, 2'd3, page_va(2, 'h500));
      wait_cycles(1);
    end
    mark = next_ssn - 1;
    ssn_dispatch = next_ssn;
    s_sta_valid = 1'b1;
    s_sta_ssn = next_ssn;
    s_sta_size = 2'd3;
    s_sta_base = page_va(1, 'h700) - 64'(100);
    s_sta_imm = 12'd100;
    #1;
    if (s_sta_ready) fail("port open with a store held");

    // Roll back while the issue waits, then keep it or withdraw it
    rb_valid = 1'b1;
    rb_ssn = mark;
    rb_old_ssn = ssn_dispatch;
    @(negedge clk);
    rb_valid = 1'b0;
    ssn_dispatch = mark;
    if (kind == 2) begin
      s_sta_valid = 1'b0;
    end else begin
      #1;
      while (!s_sta_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      s_sta_valid = 1'b0;
    end
    wait_cycles(30);
    if (kind != 2 && count_undispatched != undispatched_before + 1)
      fail("squashed issue was not taken");

    // Dispatch the SSN again and issue it late to another address
    next_ssn = mark + 1;
    wait_cycles(8);
    store_address(next_ssn++, 2'd3, page_va(0, 'h7f0));
    drain();
  endtask

  task automatic random_traffic(input int stores);
    for (int i = 0; i < stores; i++) begin
      int page = $urandom_range(0, 7);
      int offset = $urandom_range(0, 9) == 0 ? 4088 + $urandom_range(0, 7) : $urandom_range(0, 4095);
      if ($urandom_range(0, 99) < (foreign_walks ? 20 : 1)) page_present[$urandom_range(1, 3)] = 0;
      fork
        store_address(next_ssn, 2'($urandom_range(0, 3)), page_va(page, offset));
        if ($urandom_range(0, 1) == 0) store_data(next_ssn, {$urandom, $urandom});
      join
      next_ssn++;
      if ($urandom_range(0, 39) == 0) rollback(next_ssn - SSN'($urandom_range(1, 6)));
      if ($urandom_range(0, 3) == 0) wait_cycles($urandom_range(1, 4));
      if (i % 500 == 499) $display("random: %0d stores issued", i + 1);
    end
    drain();
  endtask

  // Reset in the middle of traffic, then a store in the first cycle after it
  task automatic reset_case();
    $display("reset: mid-traffic reset, store right after");
    store_address(next_ssn++, 2'd3, page_va(0, 'h300));
    rst_n = 1'b0;
    expected.delete();
    expected_data.delete();
    wait_cycles(1);
    if (s_sta_ready || s_std_ready) fail("ready high in reset");
    wait_cycles(1);
    if (m_sta_wr_valid || m_std_wr_valid || m_tlb_valid) fail("valid high in reset");
    rst_n = 1'b1;
    store_address(next_ssn++, 2'd3, page_va(0, 'h308));
    drain();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    // Start a few hundred stores before the SSN wraps, so the random phase crosses it
    next_ssn = SSN'(-1000);
    min_latency = 1000;
    max_latency = 0;
    walk_state = WALK_IDLE;
    foreign_walks = 0;
    s_sta_valid = 0;
    s_std_valid = 0;
    rb_valid = 0;
    rb_ssn = '0;
    rb_old_ssn = '0;
    ssn_dispatch = next_ssn - 1;
    disp_sq = 1'b0;
    s_sta_ssn = '0;
    s_sta_size = '0;
    s_sta_base = '0;
    s_sta_imm = '0;
    s_std_ssn = '0;
    s_std_data = '0;
    for (int page = 0; page < PAGES; page++) begin
      page_present[page] = 1;
      page_fault[page] = 0;
      page_chk_fault[page] = 0;
      page_uncached[page] = 0;
    end
    denied_valid = 0;
    denied_word = '0;
    page_uncached[4] = 1;
    page_fault[5] = 1;
    page_chk_fault[6] = 1;
    page_uncached[7] = 1;

    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(1);

    directed();
    $display("random: stores with walks, faults, splits and rollbacks");
    random_traffic(3000);
    $display("random: walks for other ports share the walker");
    foreign_walks = 1;
    random_traffic(3000);
    foreign_walks = 0;
    reset_case();

    $display("written %0d (split %0d, fault %0d, uncached %0d), squashed %0d, data %0d",
             count_written, count_split, count_fault, count_uncached, count_squashed, count_data);
    $display("squashed issues taken after a rollback %0d", count_undispatched);
    $display("last SSN %0d", next_ssn - 1);
    $display("hints %0d (upgrades %0d), latency %0d to %0d cycles", count_hint, count_upgrade,
             min_latency, max_latency);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (count_split == 0 || count_squashed == 0 || count_upgrade == 0 || max_latency < 10 ||
        count_undispatched < 2)
      $fatal(1, "a case was not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
