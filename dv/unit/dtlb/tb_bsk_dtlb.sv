// DTLB, PMP and PMA unit test

`include "bsk_defines.vh"

module tb_bsk_dtlb;

  localparam int PORTS = 3;
  localparam int RANDOM_REGIONS = 28;
  localparam int BULK_PAGES = 64;
  localparam int REGIONS = RANDOM_REGIONS + BULK_PAGES;
  localparam logic [63:0] BULK_VA = 64'h0000_0030_0000_0000;
  localparam int CW = `BSK_CAUSE_W;
  localparam logic [63:0] GIB = 64'h4000_0000;
  localparam logic [63:0] HOLE_VA = 64'h0000_0020_0000_0000;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // DUT ports
  logic [PORTS-1:0] lk_valid;
  logic [63:0] lk_va[PORTS];
  logic [PORTS-1:0] lk_store;
  logic [PORTS-1:0] lk_atomic;
  logic [3:0] lk_len[PORTS];
  logic [`BSK_SSN_W-1:0] lk_ssn[PORTS];
  logic [`BSK_LQ_IDX_W-1:0] lk_lq_idx[2];
  logic [PORTS-1:0] lk_part2;
  logic [PORTS-1:0] lk_first;
  logic [`BSK_LQ_IDX_W-1:0] lq_commit;
  logic rb_valid;
  logic [`BSK_LQ_PTR_W-1:0] rb_lq_ptr;
  logic [`BSK_LQ_PTR_W-1:0] rb_old_lq_ptr;
  logic [`BSK_SSN_W-1:0] rb_ssn;
  logic [`BSK_SSN_W-1:0] rb_old_ssn;
  logic [PORTS-1:0] lk_hit;
  logic [PORTS-1:0] lk_miss;
  logic [PORTS*48-1:0] lk_pa;
  logic [PORTS-1:0] lk_fault;
  logic [PORTS*CW-1:0] lk_cause;
  logic [PORTS-1:0] lk_chk_fault;
  logic [PORTS*CW-1:0] lk_chk_cause;
  logic [PORTS-1:0] lk_uncached;
  logic sf_valid;
  logic sf_use_va;
  logic sf_use_asid;
  logic [63:0] sf_va;
  logic [15:0] sf_asid;
  logic [1:0] priv;
  logic [63:0] satp;
  logic mprv;
  logic [1:0] mpp;
  logic sum;
  logic mxr;
  logic [7:0] pmpcfg[16];
  logic [53:0] pmpaddr[16];
  logic walk_valid;
  logic walk_ready;
  logic [51:0] walk_vpn;
  logic [15:0] walk_asid;
  logic walkr_valid;
  logic [63:0] walkr_pte;
  logic [1:0] walkr_level;
  logic [1:0] walkr_fault;
  logic wake_tlb;
  logic [1:0] exe_valid;
  logic [`BSK_LQ_IDX_W-1:0] exe_lq_idx[2];
  logic sta_wr_valid;
  logic [`BSK_SSN_W-1:0] sta_wr_ssn;

  logic [PORTS*64-1:0] lk_va_flat;
  logic [PORTS*4-1:0] lk_len_flat;
  logic [PORTS*`BSK_SSN_W-1:0] lk_ssn_flat;
  logic [2*`BSK_LQ_IDX_W-1:0] lk_lq_idx_flat;
  logic [2*`BSK_LQ_IDX_W-1:0] exe_lq_idx_flat;
  logic [16*8-1:0] pmpcfg_flat;
  logic [16*54-1:0] pmpaddr_flat;
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      lk_va_flat[p*64+:64] = lk_va[p];
      lk_len_flat[p*4+:4] = lk_len[p];
      lk_ssn_flat[p*`BSK_SSN_W+:`BSK_SSN_W] = lk_ssn[p];
      if (p < 2) lk_lq_idx_flat[p*`BSK_LQ_IDX_W+:`BSK_LQ_IDX_W] = lk_lq_idx[p];
      if (p < 2) exe_lq_idx_flat[p*`BSK_LQ_IDX_W+:`BSK_LQ_IDX_W] = exe_lq_idx[p];
    end
    for (int i = 0; i < 16; i++) begin
      pmpcfg_flat[i*8+:8] = pmpcfg[i];
      pmpaddr_flat[i*54+:54] = pmpaddr[i];
    end
  end

  bsk_dtlb dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_lk_valid    (lk_valid),
      .s_lk_va       (lk_va_flat),
      .s_lk_store    (lk_store),
      .s_lk_atomic   (lk_atomic),
      .s_lk_len      (lk_len_flat),
      .s_lk_ssn      (lk_ssn_flat),
      .s_lk_lq_idx   (lk_lq_idx_flat),
      .s_lk_part2    (lk_part2),
      .s_lk_first    (lk_first),
      .lq_commit_idx (lq_commit),
      .exe_valid     (exe_valid),
      .exe_lq_idx    (exe_lq_idx_flat),
      .sta_wr_valid  (sta_wr_valid),
      .sta_wr_ssn    (sta_wr_ssn),
      .s_lk_hit      (lk_hit),
      .s_lk_miss     (lk_miss),
      .s_lk_pa       (lk_pa),
      .s_lk_fault    (lk_fault),
      .s_lk_cause    (lk_cause),
      .s_lk_chk_fault(lk_chk_fault),
      .s_lk_chk_cause(lk_chk_cause),
      .s_lk_uncached (lk_uncached),
      .s_sf_valid    (sf_valid),
      .s_sf_use_va   (sf_use_va),
      .s_sf_use_asid (sf_use_asid),
      .s_sf_va       (sf_va),
      .s_sf_asid     (sf_asid),
      .rb_valid      (rb_valid),
      .rb_lq_ptr     (rb_lq_ptr),
      .rb_old_lq_ptr (rb_old_lq_ptr),
      .rb_ssn        (rb_ssn),
      .rb_old_ssn    (rb_old_ssn),
      .priv          (priv),
      .satp          (satp),
      .mprv          (mprv),
      .mpp           (mpp),
      .sum           (sum),
      .mxr           (mxr),
      .pmpcfg        (pmpcfg_flat),
      .pmpaddr       (pmpaddr_flat),
      .m_walk_valid  (walk_valid),
      .m_walk_ready  (walk_ready),
      .m_walk_vpn    (walk_vpn),
      .m_walk_asid   (walk_asid),
      .s_walkr_valid (walkr_valid),
      .s_walkr_pte   (walkr_pte),
      .s_walkr_level (walkr_level),
      .s_walkr_fault (walkr_fault),
      .m_wake_tlb    (wake_tlb)
  );

  // Page table model with one leaf per region
  logic [63:0] rg_va[REGIONS];
  logic [1:0] rg_level[REGIONS];
  logic [63:0] rg_pte[REGIONS];
  logic [1:0] rg_fault[REGIONS];

  function automatic logic [63:0] level_size(logic [1:0] level);
    return 64'd4096 << (9 * level);
  endfunction

  function automatic int find_region(logic [63:0] va);
    for (int r = 0; r < REGIONS; r++) begin
      if (va >= rg_va[r] && va - rg_va[r] < level_size(rg_level[r])) return r;
    end
    return -1;
  endfunction

  function automatic logic [3:0] cause_of(bit store, bit page);
    if (page) return store ? `BSK_CAUSE_ST_PAGE : `BSK_CAUSE_LD_PAGE;
    return store ? `BSK_CAUSE_ST_ACCESS : `BSK_CAUSE_LD_ACCESS;
  endfunction

  function automatic logic [1:0] eff_priv();
    return (priv == `BSK_PRIV_M && mprv) ? mpp : priv;
  endfunction

  // Translation model with a fault flag and a 56-bit address
  function automatic void model_translate(input logic [63:0] va, input bit store, output bit fault,
                                          output logic [3:0] cause, output logic [55:0] pa);
    int r;
    logic [63:0] pte;
    logic [43:0] ppn;
    logic [1:0] level;
    bit ok;
    fault = 1'b0;
    cause = '0;
    pa = '0;
    if (eff_priv() == `BSK_PRIV_M || satp[63:60] == 4'd0) begin
      if (va[63:48] != 0) begin
        fault = 1'b1;
        cause = cause_of(store, 1'b0);
      end
      pa = {8'd0, va[47:0]};
      return;
    end
    if ((satp[63:60] == 4'd8 && va[63:38] != {26{va[38]}}) ||
        (satp[63:60] == 4'd9 && va[63:47] != {17{va[47]}})) begin
      fault = 1'b1;
      cause = cause_of(store, 1'b1);
      return;
    end
    r = find_region(va);
    if (r < 0 || rg_fault[r] == 2'd1) begin
      fault = 1'b1;
      cause = cause_of(store, 1'b1);
      return;
    end
    if (rg_fault[r] == 2'd2 || rg_fault[r] == 2'd3) begin
      fault = 1'b1;
      cause = cause_of(store, 1'b0);
      return;
    end
    pte = rg_pte[r];
    ppn = pte[53:10];
    level = rg_level[r];
    ok = pte[0] && !(pte[2] && !pte[1]) && (pte[1] || pte[3]);
    if (level != 0 && (ppn & ((44'd1 << (9 * level)) - 1)) != 0) ok = 1'b0;
    if (!pte[6]) ok = 1'b0;
    if (store && !(pte[2] && pte[7])) ok = 1'b0;
    if (!store && !(pte[1] || (pte[3] && mxr))) ok = 1'b0;
    if (pte[4] && eff_priv() == `BSK_PRIV_S && !sum) ok = 1'b0;
    if (!pte[4] && eff_priv() == `BSK_PRIV_U) ok = 1'b0;
    if (!ok) begin
      fault = 1'b1;
      cause = cause_of(store, 1'b1);
      return;
    end
    pa = ({ppn, 12'd0} & ~56'(level_size(level) - 1)) | 56'(va & (level_size(level) - 1));
  endfunction

  // PMP model over single bytes
  function automatic bit pmp_byte_in(int i, logic [55:0] addr);
    logic [57:0] lo;
    logic [57:0] hi;
    logic [53:0] a;
    int ones;
    a = pmpaddr[i];
    case (pmpcfg[i][4:3])
      2'd1: begin
        lo = (i == 0) ? 58'd0 : {2'b00, pmpaddr[i-1], 2'b00};
        hi = {2'b00, a, 2'b00};
      end
      2'd2: begin
        lo = {2'b00, a, 2'b00};
        hi = lo + 4;
      end
      2'd3: begin
        ones = 0;
        while (ones < 54 && a[ones]) ones++;
        lo = {2'b00, a, 2'b00} & ~((58'd8 << ones) - 1);
        hi = lo + (58'd8 << ones);
      end
      default: return 1'b0;
    endcase
    return {2'b00, addr} >= lo && {2'b00, addr} < hi;
  endfunction

  function automatic bit model_pmp(logic [55:0] pa, int len, bit store);
    int hits;
    for (int i = 0; i < 16; i++) begin
      hits = 0;
      for (int k = 0; k < len; k++) if (pmp_byte_in(i, pa + 56'(k))) hits++;
      if (hits != 0) begin
        if (hits != len) return 1'b0;
        if (eff_priv() == `BSK_PRIV_M && !pmpcfg[i][7]) return 1'b1;
        return store ? pmpcfg[i][1] : pmpcfg[i][0];
      end
    end
    return eff_priv() == `BSK_PRIV_M;
  endfunction

  // Access check model over the PMA table and PMP
  function automatic void model_check(input logic [55:0] pa, input int len, input bit store,
                                      input bit atomic, output bit fault, output logic [3:0] cause,
                                      output bit uncached);
    bit io;
    bit mem;
    io = pa < 56'h1000_0000;
    mem = pa >= 56'h8000_0000 && pa < 56'h80_0000_0000;
    uncached = io;
    fault = 1'b0;
    cause = cause_of(store, 1'b0);
    if (io && (len & (len - 1)) != 0 || io && pa % 56'(len) != 0) begin
      fault = 1'b1;
      cause = store ? `BSK_CAUSE_ST_MISALIGN : `BSK_CAUSE_LD_MISALIGN;
      return;
    end
    if (!io && !mem) fault = 1'b1;
    if (atomic && !mem) fault = 1'b1;
    if (!model_pmp(pa, len, store)) fault = 1'b1;
  endfunction

  // Walker model
  int walk_delay;
  bit walk_busy;
  logic [51:0] walk_vpn_q;
  int walks;
  int wakes;
  bit walk_hold;
  bit walk_gate;
  logic [51:0] walk_log[$];
  always @(posedge clk) begin
    walkr_valid <= 1'b0;
    if (!rst_n) begin
      walk_busy <= 1'b0;
    end else begin
      if (walk_valid && walk_ready) begin
        if (walk_busy) $fatal(1, "second walk while one is outstanding");
        if (walk_asid != satp[59:44])
          $fatal(1, "walk ASID %h, satp ASID %h", walk_asid, satp[59:44]);
        walk_busy  <= 1'b1;
        walk_vpn_q <= walk_vpn;
        walk_log.push_back(walk_vpn);
        walk_delay <= $urandom_range(8);
        walks++;
      end else if (walk_busy && !walk_hold) begin
        if (walk_delay != 0) begin
          walk_delay <= walk_delay - 1;
        end else begin
          int r;
          r = find_region({walk_vpn_q, 12'd0});
          walkr_valid <= 1'b1;
          walkr_pte   <= r < 0 ? 64'd0 : rg_pte[r];
          walkr_level <= r < 0 ? 2'd0 : rg_level[r];
          walkr_fault <= r < 0 ? 2'd1 : rg_fault[r];
          walk_busy   <= 1'b0;
        end
      end
      if (wake_tlb) wakes++;
    end
  end

  always @(posedge clk) walk_ready <= !walk_gate && $urandom_range(3) != 0;

  // Expected answers follow each lookup down the pipe
  logic [PORTS-1:0] s2_valid;
  logic [63:0] s2_va[PORTS];
  logic [PORTS-1:0] s2_store;
  logic [PORTS-1:0] s2_atomic;
  logic [3:0] s2_len[PORTS];
  logic [PORTS-1:0] s3_valid;
  logic [63:0] s3_va[PORTS];
  logic [PORTS-1:0] s3_store;
  logic [PORTS-1:0] s3_atomic;
  logic [3:0] s3_len[PORTS];
  int hits;
  int misses;
  int faults;
  int chk_faults;
  int uncached_hits;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= '0;
      s3_valid <= '0;
    end else begin
      s2_valid <= lk_valid;
      s3_valid <= s2_valid & lk_hit;
      for (int p = 0; p < PORTS; p++) begin
        s2_va[p]  <= lk_va[p];
        s2_len[p] <= lk_len[p];
        s3_va[p]  <= s2_va[p];
        s3_len[p] <= s2_len[p];
      end
      s2_store  <= lk_store;
      s2_atomic <= lk_atomic;
      s3_store  <= s2_store;
      s3_atomic <= s2_atomic;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        bit fault;
        bit uncached;
        logic [3:0] cause;
        logic [55:0] pa;
        if (!s2_valid[p] && (lk_hit[p] || lk_miss[p] || lk_fault[p])) begin
          $fatal(1, "port %0d answers without a lookup", p);
        end
        if (s2_valid[p]) begin
          model_translate(s2_va[p], s2_store[p], fault, cause, pa);
          if (int'(lk_hit[p]) + int'(lk_miss[p]) + int'(lk_fault[p]) != 1) begin
            $fatal(1, "port %0d: hit %b miss %b fault %b", p, lk_hit[p], lk_miss[p], lk_fault[p]);
          end
          if (lk_hit[p] && (fault || lk_pa[p*48+:48] != pa[47:0])) begin
            $fatal(1, "port %0d va %h: hit pa %h, model fault %b pa %h", p, s2_va[p],
                   lk_pa[p*48+:48], fault, pa);
          end
          if (lk_fault[p] && (!fault || lk_cause[p*CW+:CW] != cause)) begin
            $fatal(1, "port %0d va %h: fault cause %0d, model fault %b cause %0d", p, s2_va[p],
                   lk_cause[p*CW+:CW], fault, cause);
          end
          if (lk_miss[p] && (eff_priv() == `BSK_PRIV_M || satp[63:60] == 4'd0)) begin
            $fatal(1, "port %0d va %h: miss without translation", p, s2_va[p]);
          end
          hits += int'(lk_hit[p]);
          misses += int'(lk_miss[p]);
          faults += int'(lk_fault[p]);
        end
        if (s3_valid[p]) begin
          model_translate(s3_va[p], s3_store[p], fault, cause, pa);
          model_check(pa, int'(s3_len[p]), s3_store[p], s3_atomic[p], fault, cause, uncached);
          if (lk_chk_fault[p] != fault || (fault && lk_chk_cause[p*CW+:CW] != cause)) begin
            $fatal(1, "port %0d pa %h len %0d: check fault %b cause %0d, model %b cause %0d", p,
                   pa, s3_len[p], lk_chk_fault[p], lk_chk_cause[p*CW+:CW], fault, cause);
          end
          if (!fault && lk_uncached[p] != uncached) begin
            $fatal(1, "port %0d pa %h: uncached %b, model %b", p, pa, lk_uncached[p], uncached);
          end
          chk_faults += int'(lk_chk_fault[p]);
          uncached_hits += int'(lk_uncached[p] && !lk_chk_fault[p]);
        end else if (lk_chk_fault[p] || lk_uncached[p]) begin
          $fatal(1, "port %0d: check answer without a translated lookup", p);
        end
      end
    end
  end

  // Watchdog
  int cycle;
  always @(posedge clk) begin
    cycle++;
    if (cycle > 300000) $fatal(1, "watchdog expired");
  end

  // Stimulus helpers
  function automatic logic [63:0] pick_va();
    int r;
    logic [63:0] va;
    int kind;
    kind = $urandom_range(99);
    r = $urandom_range(RANDOM_REGIONS - 1);
    va = rg_va[r] + ({$urandom, $urandom} & (level_size(rg_level[r]) - 1));
    if (kind < 8) va = va ^ (64'd1 << $urandom_range(63, 39));
    else if (kind < 14) va = va + 64'h10_0000_0000;
    else if (kind < 20) va = {$urandom, $urandom} & 64'h0000_0000_FFFF_FFFF;
    return va;
  endfunction

  task automatic drive_random(int cycles, int pct);
    for (int c = 0; c < cycles; c++) begin
      @(posedge clk);
      #1;
      for (int p = 0; p < PORTS; p++) begin
        int offset;
        lk_valid[p] = $urandom_range(99) < pct;
        lk_va[p] = pick_va();
        lk_store[p] = p == 2 || $urandom_range(7) == 0;
        lk_atomic[p] = $urandom_range(7) == 0;
        offset = int'(lk_va[p][2:0]);
        lk_len[p] = 4'($urandom_range(8 - offset, 1));
        lk_ssn[p] = `BSK_SSN_W'($urandom_range(4000, 16));
        if (p < 2) lk_lq_idx[p] = `BSK_LQ_IDX_W'($urandom);
        lk_part2[p] = $urandom_range(3) == 0;
        lk_first[p] = !lk_part2[p] && $urandom_range(3) == 0;
      end
    end
    @(posedge clk);
    #1 lk_valid = '0;
    rollback_all();

    // Translation state may change only with no walk outstanding
    repeat (3) @(posedge clk);
    while (walk_valid || walk_busy || walkr_valid) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // Sweep accesses of every length across the PMP range edges
  task automatic sweep_edges(logic [47:0] edges[6]);
    int port;
    port = 0;
    foreach (edges[e]) begin
      for (int offset = -8; offset < 8; offset++) begin
        for (int len = 1; len <= 8; len++) begin
          logic [47:0] addr;
          addr = edges[e] + 48'(offset);
          if (int'(addr[2:0]) + len > 8) continue;
          if (port == 0) begin
            @(posedge clk);
            #1 lk_valid = '0;
          end
          lk_valid[port] = 1'b1;
          lk_va[port] = {16'd0, addr};
          lk_store[port] = len % 2 == 0;
          lk_atomic[port] = 1'b0;
          lk_len[port] = 4'(len);
          port = (port + 1) % PORTS;
        end
      end
    end
    @(posedge clk);
    #1 lk_valid = '0;
    repeat (3) @(posedge clk);
  endtask

  // One lookup on port 0 until it translates or faults
  task automatic translate(input logic [63:0] va, input bit store, output bit hit,
                           output logic [47:0] pa, output int tries);
    tries = 0;
    forever begin
      @(posedge clk);
      #1;
      lk_valid = 3'b001;
      lk_va[0] = va;
      lk_store[0] = store;
      lk_atomic[0] = 1'b0;
      lk_len[0] = 4'd1;
      lk_ssn[0] = '0;
      lk_lq_idx[0] = '0;
      lk_part2[0] = 1'b0;
      lk_first[0] = 1'b0;
      @(posedge clk);
      #1 lk_valid = '0;
      tries++;
      if (!lk_miss[0]) break;
      if (tries > 20) $fatal(1, "va %h never translates", va);
      while (!wake_tlb) @(posedge clk);
    end
    hit = lk_hit[0];
    pa  = lk_pa[47:0];
    repeat (2) @(posedge clk);
  endtask

  task automatic expect_hit(logic [63:0] va, logic [47:0] expected_pa, int max_tries, string what);
    bit hit;
    logic [47:0] pa;
    int tries;
    translate(va, 1'b0, hit, pa, tries);
    if (!hit || pa != expected_pa || tries > max_tries) begin
      $fatal(1, "%s: va %h hit %b pa %h tries %0d, expected pa %h in %0d", what, va, hit, pa,
             tries, expected_pa, max_tries);
    end
  endtask

  // Translate on port 0 and count the walks it took
  task automatic expect_walks(logic [63:0] va, logic [47:0] expected_pa, int expected_walks,
                              string what);
    bit hit;
    logic [47:0] pa;
    int tries;
    int walks_before;
    walks_before = walks;
    translate(va, 1'b0, hit, pa, tries);
    if (!hit || pa != expected_pa || walks - walks_before != expected_walks) begin
      $fatal(1, "%s: va %h hit %b pa %h after %0d walks, expected pa %h after %0d", what, va, hit,
             pa, walks - walks_before, expected_pa, expected_walks);
    end
  endtask

  task automatic flush(bit use_va, bit use_asid, logic [63:0] va, logic [15:0] asid);
    @(posedge clk);
    #1;
    sf_valid = 1'b1;
    sf_use_va = use_va;
    sf_use_asid = use_asid;
    sf_va = va;
    sf_asid = asid;
    @(posedge clk);
    #1 sf_valid = 1'b0;
  endtask


  // Squash everything that waits
  task automatic rollback_all();
    @(posedge clk);
    #1;
    rb_valid = 1'b1;
    rb_lq_ptr = '0;
    rb_old_lq_ptr = `BSK_LQ_PTR_W'(`BSK_LQ_N);
    rb_ssn = '0;
    rb_old_ssn = '1;
    @(posedge clk);
    #1 rb_valid = 1'b0;
  endtask

  // Squash the loads of one LQ range
  task automatic rollback_loads(int first, int count);
    @(posedge clk);
    #1;
    rb_valid = 1'b1;
    rb_lq_ptr = `BSK_LQ_PTR_W'(first);
    rb_old_lq_ptr = `BSK_LQ_PTR_W'(first + count);
    rb_ssn = '0;
    rb_old_ssn = '0;
    @(posedge clk);
    #1 rb_valid = 1'b0;
  endtask

  // One access part of the late-issue cases, with its requester
  typedef struct {
    int port;
    logic [63:0] va;
    int ssn;
    int lq_idx;
    bit part2;
    bit first;
  } access_t;

  function automatic int access_key(access_t a);
    return a.ssn * 2 + int'(a.port < 2);
  endfunction

  // Raise a rollback over one part's requester, loads by LQ range, stores by (rb_ssn, rb_old_ssn]
  task automatic squash_range(access_t a);
    rb_valid = 1'b1;
    rb_lq_ptr = `BSK_LQ_PTR_W'(a.lq_idx);
    rb_old_lq_ptr = `BSK_LQ_PTR_W'(a.port < 2 ? a.lq_idx + 1 : a.lq_idx);
    rb_ssn = `BSK_SSN_W'(a.port < 2 ? a.ssn : a.ssn - 1);
    rb_old_ssn = `BSK_SSN_W'(a.ssn);
  endtask

  // Squash one part's requester
  task automatic rollback_part(access_t a);
    @(posedge clk);
    #1 squash_range(a);
    @(posedge clk);
    #1 rb_valid = 1'b0;
  endtask

  // Look one part up, answer 0 hit, 1 miss or 2 fault
  task automatic look(access_t a, bit squash, output int answer, output logic [3:0] cause);
    @(posedge clk);
    #1;
    lk_valid = '0;
    lk_valid[a.port] = 1'b1;
    lk_va[a.port] = a.va;
    lk_store[a.port] = a.port == 2;
    lk_atomic[a.port] = 1'b0;
    lk_len[a.port] = 4'd1;
    lk_ssn[a.port] = `BSK_SSN_W'(a.ssn);
    if (a.port < 2) lk_lq_idx[a.port] = `BSK_LQ_IDX_W'(a.lq_idx);
    lk_part2[a.port] = a.part2;
    lk_first[a.port] = a.first;
    if (squash) squash_range(a);
    @(posedge clk);
    #1 lk_valid = '0;
    rb_valid = 1'b0;
    answer = lk_hit[a.port] ? 0 : lk_miss[a.port] ? 1 : 2;
    cause = lk_cause[a.port*CW+:CW];
  endtask

  // Final answer of one access: the LQ write of a load result or the SQ write of a store address
  task automatic give_answer(access_t a);
    @(posedge clk);
    #1;
    if (a.port < 2) begin
      exe_valid[a.port]  = 1'b1;
      exe_lq_idx[a.port] = `BSK_LQ_IDX_W'(a.lq_idx);
    end else begin
      sta_wr_valid = 1'b1;
      sta_wr_ssn   = `BSK_SSN_W'(a.ssn);
    end
    @(posedge clk);
    #1;
    exe_valid = '0;
    sta_wr_valid = 1'b0;
  endtask

  // Wait until the walker has been idle for a while
  task automatic walks_settle();
    int quiet;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (walk_valid || walk_busy || walkr_valid) quiet = 0;
      else quiet++;
    end
  endtask

  // Check that no slot is left busy once every access has finished
  task automatic expect_table_empty(string what);
    @(posedge clk);
    #1;
    if (dut.u_wait.slot_busy != '0) begin
      for (int slot = 0; slot < `BSK_DTLB_WAIT_N; slot++) begin
        $display("  slot %0d state %0d page %h ssn %0d lq %0d part2 %b", slot,
                 dut.u_wait.state_reg[slot], dut.u_wait.page_reg[slot], dut.u_wait.ssn_reg[slot],
                 dut.u_wait.lq_idx_reg[slot], dut.u_wait.part2_reg[slot]);
      end
      $fatal(1, "%s: slots %b left busy", what, dut.u_wait.slot_busy);
    end
  endtask

  // State of the slot that one part owns, FREE when it has none
  function automatic logic [1:0] owned_state(access_t a);
    for (int slot = 0; slot < `BSK_DTLB_WAIT_N; slot++) begin
      if (dut.u_wait.state_reg[slot] != 2'd0 && dut.u_wait.load_reg[slot] == (a.port < 2) &&
          dut.u_wait.ssn_reg[slot] == `BSK_SSN_W'(a.ssn) &&
          dut.u_wait.lq_idx_reg[slot] == (a.port < 2 ? `BSK_LQ_IDX_W'(a.lq_idx) : '0) &&
          dut.u_wait.part2_reg[slot] == a.part2) begin
        return dut.u_wait.state_reg[slot];
      end
    end
    return 2'd0;
  endfunction

  // Look both parts of a split up on one port in consecutive cycles, as the pipes do
  task automatic look_split(access_t first, access_t second, output int answer_first,
                            output int answer_second);
    access_t parts[2];
    int answers[2];
    parts = '{first, second};
    @(posedge clk);
    for (int i = 0; i < 2; i++) begin
      access_t a;
      a = parts[i];
      #1;
      if (i == 1) answers[0] = lk_hit[a.port] ? 0 : lk_miss[a.port] ? 1 : 2;
      lk_valid = '0;
      lk_valid[a.port] = 1'b1;
      lk_va[a.port] = a.va;
      lk_store[a.port] = a.port == 2;
      lk_atomic[a.port] = 1'b0;
      lk_len[a.port] = 4'd4;

      // Give the idle ports the other part's bits, which the table must not take
      lk_part2 = {PORTS{!a.part2}};
      lk_first = {PORTS{!a.first}};
      lk_ssn[a.port] = `BSK_SSN_W'(a.ssn);
      if (a.port < 2) lk_lq_idx[a.port] = `BSK_LQ_IDX_W'(a.lq_idx);
      lk_part2[a.port] = a.part2;
      lk_first[a.port] = a.first;
      @(posedge clk);
    end
    #1 lk_valid = '0;
    answers[1] = lk_hit[second.port] ? 0 : lk_miss[second.port] ? 1 : 2;
    answer_first = answers[0];
    answer_second = answers[1];
  endtask

  // Both parts of a page-crossing access from the last word of one page
  function automatic void build_split(ref access_t first, ref access_t second, input int port,
                                      input logic [63:0] page_va, input int ssn, input int lq_idx);
    first.port = port;
    first.va = page_va + 64'hFFC;
    first.ssn = ssn;
    first.lq_idx = port < 2 ? lq_idx : 0;
    first.part2 = 1'b0;
    first.first = 1'b1;
    second = first;
    second.va = page_va + 64'h1000;
    second.part2 = 1'b1;
    second.first = 1'b0;
  endfunction

  // Fault parts on distinct unmapped pages with shuffled program order
  function automatic void build_holes(ref access_t parts[$], input int count, input int base);
    int keys[$];
    parts.delete();
    for (int i = 0; i < count; i++) keys.push_back(100 + 8 * i);
    keys.shuffle();
    for (int i = 0; i < count; i++) begin
      access_t a;
      a.port = i % 3;
      a.va = HOLE_VA + 64'(base + i) * 4096 + 64'h40;
      a.ssn = keys[i];
      a.lq_idx = 2 * (base + i) + a.port % 2;
      a.part2 = 1'b0;
      a.first = 1'b0;
      parts.push_back(a);
    end
  endfunction

  // Miss every part with the walker stopped, then check the walk order
  task automatic miss_all(access_t parts[$], string what);
    int answer;
    logic [3:0] cause;
    access_t rest[$];
    walk_log.delete();
    walk_gate = 1'b1;
    foreach (parts[i]) begin
      look(parts[i], 1'b0, answer, cause);
      if (answer != 1) $fatal(1, "%s: part %0d answered %0d, not a miss", what, i, answer);
    end
    walk_gate = 1'b0;
    walks_settle();
    if (walk_log.size() != parts.size()) begin
      $fatal(1, "%s: %0d walks for %0d parts", what, walk_log.size(), parts.size());
    end

    // The first walk went out at once, the rest oldest first
    rest = parts[1:$];
    rest.sort(a) with (access_key(a));
    if (walk_log[0] != parts[0].va[63:12]) $fatal(1, "%s: first walk %h", what, walk_log[0]);
    foreach (rest[i]) begin
      if (walk_log[i+1] != rest[i].va[63:12]) begin
        $fatal(1, "%s: walk %0d is %h, oldest waiting is %h", what, i + 1, walk_log[i+1],
               rest[i].va[63:12]);
      end
    end
    $display("  %0d walks in program order", walk_log.size());
  endtask

  // Issue every part again late and count the rounds until all have faulted
  task automatic reissue_until_fault(access_t parts[$], int max_rounds, bit squash_faulted,
                                     string what);
    int answer;
    logic [3:0] cause;
    int rounds;
    bit done[$];
    int left;
    foreach (parts[i]) done.push_back(1'b0);
    left   = parts.size();
    rounds = 0;
    while (left > 0) begin
      int order[$];
      rounds++;
      if (rounds > max_rounds) $fatal(1, "%s: %0d parts still waiting", what, left);
      repeat (50) @(posedge clk);
      foreach (parts[i]) order.push_back(i);
      order.shuffle();
      foreach (order[k]) begin
        int i;
        i = order[k];
        if (done[i]) continue;
        look(parts[i], 1'b0, answer, cause);
        if (answer == 0) $fatal(1, "%s: part %0d hit an unmapped page", what, i);
        if (answer == 2) begin
          if (cause != (parts[i].port == 2 ? `BSK_CAUSE_ST_PAGE : `BSK_CAUSE_LD_PAGE)) begin
            $fatal(1, "%s: part %0d cause %0d", what, i, cause);
          end
          done[i] = 1'b1;
          left--;
          if (squash_faulted) rollback_part(parts[i]);
        end
      end
      walks_settle();
    end
    $display("  %s: %0d parts faulted in %0d rounds", what, parts.size(), rounds);
  endtask

  // Every part misses, waits for the others' faulting walks, then faults on its first return
  task automatic late_faults(int count, int base);
    access_t parts[$];
    int walks_before;
    string what;
    what = $sformatf("late faults x%0d", count);
    build_holes(parts, count, base);
    miss_all(parts, what);
    walks_before = walks;
    reissue_until_fault(parts, 1, 1'b0, what);
    if (walks != walks_before) $fatal(1, "%s: %0d walks again", what, walks - walks_before);
    rollback_all();
  endtask

  // Build the page table
  task automatic build_regions();
    logic [63:0] targets[6];
    targets = '{
        56'h0000_8000_0000,
        56'h0000_0000_0000,
        56'h0000_2000_0000,
        56'h0040_0000_0000,
        56'h0100_0000_0000,
        56'h1_0000_0000_0000
    };
    for (int r = 0; r < RANDOM_REGIONS; r++) begin
      logic [63:0] pa;
      logic [ 1:0] level;
      logic [ 9:0] flags;
      level = 2'($urandom_range(2));
      rg_level[r] = level;
      rg_va[r] = 64'(r + 1) * 2 * GIB +
          ({$urandom, $urandom} & (GIB - 1) & ~(level_size(level) - 1));
      if (r % 2 == 1) rg_va[r] = rg_va[r] | 64'hFFFF_FFC0_0000_0000;
      pa = targets[$urandom_range(5)] + ({$urandom, $urandom} & 64'h0FFF_F000);
      pa = pa & ~(level_size(level) - 1);
      if ($urandom_range(9) == 0) pa = pa | 64'h20_0000;
      flags = 10'h0CF | 10'(($urandom & 32'h3F) << 1);
      if ($urandom_range(9) == 0) flags[0] = 1'b0;
      if ($urandom_range(5) == 0) flags[6] = 1'b0;
      if ($urandom_range(3) == 0) flags[7] = 1'b0;
      rg_pte[r]   = {10'd0, pa[55:12], flags};
      rg_fault[r] = $urandom_range(9) == 0 ? 2'($urandom_range(3, 1)) : 2'd0;
    end
    // A 512 GiB leaf, reachable under Sv48 only
    rg_level[RANDOM_REGIONS-1] = 2'd3;
    rg_va[RANDOM_REGIONS-1] = 64'h0000_1000_0000_0000;
    rg_pte[RANDOM_REGIONS-1] = {10'd0, 44'h0_0080_0000_0, 10'h0DF};
    rg_fault[RANDOM_REGIONS-1] = 2'd0;

    // Small pages for the replacement test
    for (int i = 0; i < BULK_PAGES; i++) begin
      rg_level[RANDOM_REGIONS+i] = 2'd0;
      rg_va[RANDOM_REGIONS+i] = BULK_VA + 64'(i) * 4096;
      rg_pte[RANDOM_REGIONS+i] = {10'd0, 44'h0_0000_8800_0 + 44'(i), 10'h0C7};
      rg_fault[RANDOM_REGIONS+i] = 2'd0;
    end
  endtask

  // PMP settings
  task automatic pmp_open();
    for (int i = 0; i < 16; i++) begin
      pmpcfg[i]  = 8'h00;
      pmpaddr[i] = '0;
    end
    pmpcfg[15]  = 8'h1F;
    pmpaddr[15] = '1;
  endtask

  task automatic pmp_random();
    logic [55:0] targets[4];
    targets = '{56'h0000_8000_0000, 56'h0000_0000_0000, 56'h0040_0000_0000, 56'h0000_0000_1000};
    for (int i = 0; i < 16; i++) begin
      logic [55:0] base;
      int k;
      base = targets[$urandom_range(3)] + 56'($urandom & 32'h0FFF_FFF8);
      pmpcfg[i] = {$urandom_range(4) == 0, 2'b00, 2'($urandom_range(3)), 3'($urandom_range(7))};
      case (pmpcfg[i][4:3])
        2'd3: begin
          k = $urandom_range(40, 3);
          base = base & ~((56'd1 << k) - 1);
          pmpaddr[i] = 54'(base >> 2) | 54'((56'd1 << (k - 3)) - 1);
        end
        default: pmpaddr[i] = 54'(base >> 2) + 54'($urandom_range(3));
      endcase
    end
    if ($urandom_range(1) == 0) begin
      pmpcfg[15]  = 8'h1F;
      pmpaddr[15] = '1;
    end
  endtask

  task automatic set_state(logic [1:0] p, bit m_prv, logic [1:0] m_pp, bit s_um, bit m_xr,
                           logic [3:0] mode, logic [15:0] asid);
    priv = p;
    mprv = m_prv;
    mpp  = m_pp;
    sum  = s_um;
    mxr  = m_xr;
    satp = {mode, asid, 44'h123};
  endtask

  initial begin
    rst_n = 1'b0;
    lk_valid = '0;
    sf_valid = 1'b0;
    sf_use_va = 1'b0;
    sf_use_asid = 1'b0;
    sf_va = '0;
    sf_asid = '0;
    walk_hold = 1'b0;
    walk_gate = 1'b0;
    rb_valid = 1'b0;
    rb_lq_ptr = '0;
    rb_old_lq_ptr = '0;
    rb_ssn = '0;
    rb_old_ssn = '0;
    lk_part2 = '0;
    lk_first = '0;
    lq_commit = '0;
    exe_valid = '0;
    exe_lq_idx = '{'0, '0};
    sta_wr_valid = 1'b0;
    sta_wr_ssn = '0;
    for (int p = 0; p < PORTS; p++) begin
      lk_va[p]  = '0;
      lk_len[p] = 4'd1;
      lk_ssn[p] = '0;
      if (p < 2) lk_lq_idx[p] = '0;
    end
    lk_store  = '0;
    lk_atomic = '0;
    set_state(`BSK_PRIV_S, 1'b0, 2'd0, 1'b0, 1'b0, 4'd8, 16'h0001);
    pmp_open();
    build_regions();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Random traffic over privilege and translation modes
    for (int phase = 0; phase < 24; phase++) begin
      logic [1:0] p;
      logic [3:0] mode;
      p = phase % 3 == 0 ? `BSK_PRIV_U : phase % 3 == 1 ? `BSK_PRIV_S : `BSK_PRIV_M;
      mode = phase % 8 < 3 ? 4'd8 : phase % 8 < 6 ? 4'd9 : 4'd0;
      set_state(p, phase % 4 == 2, 2'($urandom_range(1)), phase % 5 < 2, phase % 7 < 3, mode,
                16'(phase % 3));
      if (phase % 6 == 5) pmp_random();
      else pmp_open();
      if (phase % 8 == 4) begin
        build_regions();
        flush(1'b0, 1'b0, '0, '0);
      end
      $display("phase %0d: priv %0d mprv %b mode %0d asid %0d", phase, p, mprv, mode, satp[59:44]);
      drive_random(1500, 70);
      $display("  hits %0d misses %0d faults %0d check faults %0d uncached %0d walks %0d", hits,
               misses, faults, chk_faults, uncached_hits, walks);
    end
    if (wakes < walks) $fatal(1, "%0d walks but %0d wakes", walks, wakes);

    // PMP range edges, untranslated
    $display("directed: PMP edges");
    begin
      logic [47:0] edges[6];
      edges = '{
          48'h8000_1004,
          48'h8000_1008,
          48'h8000_2014,
          48'h8000_3000,
          48'h8000_3044,
          48'h8000_4000
      };
      for (int i = 0; i < 16; i++) begin
        pmpcfg[i]  = 8'h00;
        pmpaddr[i] = '0;
      end
      pmpcfg[0]  = 8'h11;
      pmpaddr[0] = 54'h8000_1004 >> 2;
      pmpcfg[1]  = 8'h0B;
      pmpaddr[1] = 54'h8000_2014 >> 2;
      pmpcfg[2]  = 8'h19;
      pmpaddr[2] = (54'h8000_3000 >> 2) | 54'h7;
      pmpcfg[3]  = 8'h0F;
      pmpaddr[3] = 54'h8000_3044 >> 2;
      pmpcfg[4]  = 8'h90;
      pmpaddr[4] = 54'h8000_4000 >> 2;
      pmpcfg[5]  = 8'h1B;
      pmpaddr[5] = (54'h8000_0000 >> 2) | 54'hFFF_FFFF;
      set_state(`BSK_PRIV_S, 1'b0, 2'd0, 1'b0, 1'b0, 4'd0, 16'h0);
      sweep_edges(edges);
      set_state(`BSK_PRIV_M, 1'b0, 2'd0, 1'b0, 1'b0, 4'd8, 16'h0);
      sweep_edges(edges);
      set_state(`BSK_PRIV_M, 1'b1, `BSK_PRIV_U, 1'b0, 1'b0, 4'd0, 16'h0);
      sweep_edges(edges);
      $display("  check faults %0d", chk_faults);
    end

    // Touch more pages than entries and keep the recent ones
    $display("directed: replacement");
    set_state(`BSK_PRIV_S, 1'b0, 2'd0, 1'b0, 1'b0, 4'd8, 16'h0003);
    pmp_open();
    flush(1'b0, 1'b0, '0, '0);
    for (int i = 0; i < BULK_PAGES; i++) begin
      expect_hit(BULK_VA + 64'(i) * 4096 + 64'h18, 48'h8800_0018 + 48'(i) * 4096, 2, "bulk fill");
    end
    for (int i = BULK_PAGES - 8; i < BULK_PAGES; i++) begin
      expect_hit(BULK_VA + 64'(i) * 4096, 48'h8800_0000 + 48'(i) * 4096, 1, "recent page");
    end
    begin
      int walks_before;
      walks_before = walks;
      for (int i = 0; i < BULK_PAGES; i++) begin
        expect_hit(BULK_VA + 64'(i) * 4096 + 64'h20, 48'h8800_0020 + 48'(i) * 4096, 2,
                   "bulk again");
      end
      $display("  second pass over %0d pages took %0d walks", BULK_PAGES, walks - walks_before);
      if (walks - walks_before < BULK_PAGES - `BSK_DTLB_N) $fatal(1, "replacement: too few walks");
    end

    // Directed translation cases
    $display("directed: installs, ASIDs and flushes");
    set_state(`BSK_PRIV_S, 1'b0, 2'd0, 1'b1, 1'b0, 4'd9, 16'h0005);
    pmp_open();
    flush(1'b0, 1'b0, '0, '0);
    rg_va[0] = 64'h0000_0000_4000_0000;
    rg_level[0] = 2'd0;
    rg_pte[0] = {10'd0, 44'h0_0000_8000_1, 10'h0C7};
    rg_fault[0] = 2'd0;
    rg_va[1] = 64'h0000_0000_4020_0000;
    rg_level[1] = 2'd1;
    rg_pte[1] = {10'd0, 44'h0_0000_8040_0, 10'h0E7};
    rg_fault[1] = 2'd0;
    rg_va[2] = 64'h0000_0000_4040_0000;
    rg_level[2] = 2'd0;
    rg_pte[2] = '0;
    rg_fault[2] = 2'd1;

    // Miss, walk, then hit without another walk
    expect_hit(64'h0000_0000_4000_0123, 48'h0000_8000_1123, 2, "install 4K");
    expect_hit(64'h0000_0000_4000_0FF8, 48'h0000_8000_1FF8, 1, "hit 4K");
    expect_hit(64'h0000_0000_4023_4567, 48'h0000_8043_4567, 2, "install 2M global");
    expect_hit(64'h0000_0000_4030_0000, 48'h0000_8050_0000, 1, "hit 2M global");
    expect_hit(64'h0000_1000_1234_5678, 48'h0080_1234_5678, 2, "512G leaf");

    // Walker page fault answers from the record without a second walk
    begin
      bit hit;
      logic [47:0] pa;
      int tries;
      int walks_before;
      walks_before = walks;
      translate(64'h0000_0000_4040_0010, 1'b1, hit, pa, tries);
      if (hit || lk_cause[3:0] != `BSK_CAUSE_ST_PAGE || tries != 2) begin
        $fatal(1, "fault record: hit %b cause %0d tries %0d", hit, lk_cause[3:0], tries);
      end
      translate(64'h0000_0000_4040_0020, 1'b0, hit, pa, tries);
      if (hit || tries != 1 || walks != walks_before + 1) begin
        $fatal(1, "fault record reuse: hit %b tries %0d walks %0d", hit, tries,
               walks - walks_before);
      end
    end

    // Give another ASID its own mapping and keep the global page
    set_state(`BSK_PRIV_S, 1'b0, 2'd0, 1'b1, 1'b0, 4'd9, 16'h0006);
    rg_pte[0] = {10'd0, 44'h0_0000_8000_7, 10'h0C7};
    expect_hit(64'h0000_0000_4000_0123, 48'h0000_8000_7123, 2, "new ASID");
    expect_hit(64'h0000_0000_4030_0000, 48'h0000_8050_0000, 1, "global in new ASID");
    set_state(`BSK_PRIV_S, 1'b0, 2'd0, 1'b1, 1'b0, 4'd9, 16'h0005);
    rg_pte[0] = {10'd0, 44'h0_0000_8000_1, 10'h0C7};
    expect_hit(64'h0000_0000_4000_0123, 48'h0000_8000_1123, 1, "old ASID kept");

    // Flush one ASID and expect a walk for its own page only
    flush(1'b0, 1'b1, '0, 16'h0005);
    expect_hit(64'h0000_0000_4000_0123, 48'h0000_8000_1123, 2, "after ASID flush");
    expect_hit(64'h0000_0000_4030_0000, 48'h0000_8050_0000, 1, "global after ASID flush");

    // Flush one address and expect a walk for that page only
    flush(1'b1, 1'b0, 64'h0000_0000_4021_0000, '0);
    expect_hit(64'h0000_0000_4030_0000, 48'h0000_8050_0000, 2, "after VA flush");
    expect_hit(64'h0000_0000_4000_0123, 48'h0000_8000_1123, 1, "other page after VA flush");

    // Flush everything after a remap
    rg_pte[0] = {10'd0, 44'h0_0000_8000_9, 10'h0C7};
    flush(1'b0, 1'b0, '0, '0);
    expect_hit(64'h0000_0000_4000_0123, 48'h0000_8000_9123, 2, "after full flush");

    // A flush during a walk discards the reply but still wakes
    begin
      bit hit;
      logic [47:0] pa;
      int tries;
      int wakes_before;
      walk_hold = 1'b1;
      rg_pte[0] = {10'd0, 44'h0_0000_8000_A, 10'h0C7};
      flush(1'b0, 1'b0, '0, '0);
      @(posedge clk);
      #1;
      lk_valid = 3'b001;
      lk_va[0] = 64'h0000_0000_4000_0123;
      lk_store[0] = 1'b0;
      @(posedge clk);
      #1 lk_valid = '0;
      if (!lk_miss[0]) $fatal(1, "stale walk: no miss after flush");
      while (!walk_busy) @(posedge clk);
      rg_pte[0] = {10'd0, 44'h0_0000_8000_B, 10'h0C7};
      flush(1'b0, 1'b0, '0, '0);
      wakes_before = wakes;
      walk_hold = 1'b0;
      repeat (20) @(posedge clk);
      if (wakes != wakes_before + 1) $fatal(1, "stale walk: no wake");
      translate(64'h0000_0000_4000_0123, 1'b0, hit, pa, tries);
      if (!hit || pa != 48'h0000_8000_B123 || tries != 2) begin
        $fatal(1, "stale walk: hit %b pa %h tries %0d", hit, pa, tries);
      end
    end

    // A satp change during a walk discards the reply, which was walked under the old root
    $display("directed: satp change during a walk");
    begin
      bit hit;
      logic [47:0] pa;
      int tries;
      int wakes_before;
      int walks_before;
      walk_hold = 1'b1;
      flush(1'b0, 1'b0, '0, '0);
      @(posedge clk);
      #1;
      lk_valid = 3'b001;
      lk_va[0] = 64'h0000_0000_4000_0123;
      lk_store[0] = 1'b0;
      @(posedge clk);
      #1 lk_valid = '0;
      if (!lk_miss[0]) $fatal(1, "satp change: no miss after flush");
      while (!walk_busy) @(posedge clk);
      #1 satp[43:0] = satp[43:0] + 44'd1;
      rg_pte[0] = {10'd0, 44'h0_0000_8000_C, 10'h0C7};
      wakes_before = wakes;
      walks_before = walks;
      walk_hold = 1'b0;
      repeat (20) @(posedge clk);
      if (wakes != wakes_before + 1) $fatal(1, "satp change: no wake");
      translate(64'h0000_0000_4000_0123, 1'b0, hit, pa, tries);
      if (!hit || pa != 48'h0000_8000_C123 || tries != 2 || walks != walks_before + 1) begin
        $fatal(1, "satp change: hit %b pa %h tries %0d walks %0d", hit, pa, tries,
               walks - walks_before);
      end
      $display("  stale reply discarded, one new walk");
    end

    // Faults on distinct pages kept for requesters that come back late
    $display("directed: late faults");
    set_state(`BSK_PRIV_S, 1'b0, 2'd0, 1'b1, 1'b0, 4'd8, 16'h0007);
    pmp_open();
    flush(1'b0, 1'b0, '0, '0);
    rollback_all();
    walks_settle();
    late_faults(3, 0);
    late_faults(6, 8);

    // Split load with both pages faulting, between two other faulting loads
    $display("directed: late split faults");
    begin
      access_t parts[$];
      build_holes(parts, 3, 20);
      parts[0].va = HOLE_VA + 64'(30) * 4096 + 64'hFFC;
      parts[0].port = 0;
      parts[0].lq_idx = 60;
      parts[0].first = 1'b1;
      parts[1] = parts[0];
      parts[1].first = 1'b0;
      parts[1].va = HOLE_VA + 64'(31) * 4096;
      parts[1].part2 = 1'b1;
      parts[1].ssn = parts[0].ssn;
      miss_all(parts, "late split");
      reissue_until_fault(parts, 1, 1'b0, "late split");
      rollback_all();
    end

    // More waiting parts than slots, each squashed once its fault is raised
    $display("directed: more waiting parts than slots");
    begin
      access_t parts[$];
      access_t oldest;
      int answer;
      logic [3:0] cause;
      build_holes(parts, `BSK_DTLB_WAIT_N + 4, 32);
      walk_gate = 1'b1;
      foreach (parts[i]) look(parts[i], 1'b0, answer, cause);
      walk_gate = 1'b0;
      walks_settle();
      oldest = parts[0];
      foreach (parts[i]) if (access_key(parts[i]) < access_key(oldest)) oldest = parts[i];
      repeat (50) @(posedge clk);
      look(oldest, 1'b0, answer, cause);
      if (answer != 2) $fatal(1, "overflow: oldest part answered %0d", answer);
      reissue_until_fault(parts, 4, 1'b1, "overflow");
      rollback_all();
    end

    // Flush, satp change and reset while parts wait
    $display("directed: late faults across a flush, a satp change and a reset");
    begin
      access_t parts[$];
      int answer;
      logic [3:0] cause;
      build_holes(parts, 3, 48);
      walk_gate = 1'b1;
      foreach (parts[i]) look(parts[i], 1'b0, answer, cause);
      flush(1'b0, 1'b0, '0, '0);
      walk_gate = 1'b0;
      walks_settle();
      reissue_until_fault(parts, 2, 1'b0, "after flush");
      rollback_all();

      walk_hold = 1'b1;
      foreach (parts[i]) look(parts[i], 1'b0, answer, cause);
      while (!walk_busy) @(posedge clk);
      #1 satp[59:44] = 16'h0008;
      walk_hold = 1'b0;
      walks_settle();
      reissue_until_fault(parts, 2, 1'b0, "after satp change");
      rollback_all();

      walk_gate = 1'b1;
      foreach (parts[i]) look(parts[i], 1'b0, answer, cause);
      @(posedge clk);
      #2 rst_n = 1'b0;
      repeat (3) @(posedge clk);
      #1 rst_n = 1'b1;
      walk_gate = 1'b0;
      walks_settle();
      reissue_until_fault(parts, 2, 1'b0, "after reset");
      rollback_all();
    end

    // A rollback frees the slots of squashed parts only
    $display("directed: rollback of waiting parts");
    begin
      access_t parts[$];
      access_t late;
      int answer;
      logic [3:0] cause;
      int walks_before;
      build_holes(parts, 2, 52);
      parts[0].port   = 0;
      parts[0].lq_idx = 100;
      parts[1].port   = 0;
      parts[1].lq_idx = 102;
      foreach (parts[i]) look(parts[i], 1'b0, answer, cause);
      walks_settle();
      rollback_loads(102, 1);
      walks_before = walks;
      look(parts[0], 1'b0, answer, cause);
      if (answer != 2) $fatal(1, "rollback: kept part answered %0d", answer);
      look(parts[1], 1'b0, answer, cause);
      if (answer != 1) $fatal(1, "rollback: squashed part answered %0d", answer);
      walks_settle();
      look(parts[1], 1'b0, answer, cause);
      if (answer != 2 || walks != walks_before + 1) begin
        $fatal(1, "rollback: part answered %0d after %0d walks", answer, walks - walks_before);
      end

      // A lookup squashed in its S1 cycle takes no slot
      late = parts[0];
      late.va = HOLE_VA + 64'(54) * 4096;
      late.lq_idx = 104;
      walks_before = walks;
      look(late, 1'b1, answer, cause);
      walks_settle();
      if (walks != walks_before) $fatal(1, "rollback: squashed lookup walked");
      rollback_all();
      $display("  squashed parts walk again, kept parts keep their fault");
    end

    // A translation stays for its waiting part across more installs than entries
    $display("directed: translation pinned for a waiting part");
    begin
      access_t held;
      int answer;
      logic [3:0] cause;
      int walks_before;
      held.port = 1;
      held.va = BULK_VA + 64'h18;
      held.ssn = 50;
      held.lq_idx = 7;
      held.part2 = 1'b0;
      held.first = 1'b0;
      flush(1'b0, 1'b0, '0, '0);
      look(held, 1'b0, answer, cause);
      if (answer != 1) $fatal(1, "pin: first lookup answered %0d", answer);
      walks_settle();
      for (int i = 1; i < BULK_PAGES; i++) begin
        expect_hit(BULK_VA + 64'(i) * 4096, 48'h8800_0000 + 48'(i) * 4096, 2, "pin fill");
      end
      walks_before = walks;
      look(held, 1'b0, answer, cause);
      if (answer != 0 || lk_pa[95:48] != 48'h8800_0018 || walks != walks_before) begin
        $fatal(1, "pin: held part answered %0d pa %h", answer, lk_pa[95:48]);
      end
      rollback_all();
      $display("  held part hit after %0d other installs", BULK_PAGES - 1);
    end

    // The store at rb_ssn survives a rollback and must keep or take its slot
    $display("directed: rollback at both ends of a store range");
    begin
      access_t kept;
      access_t squashed;
      access_t first;
      access_t second;
      access_t reader;
      int answer;
      int answer_second;
      logic [3:0] cause;
      flush(1'b0, 1'b0, '0, '0);
      walks_settle();
      for (int stage = 1; stage <= 2; stage++) begin
        int wakes_before;
        kept.port = 2;
        kept.va = HOLE_VA + 64'(60 + stage) * 4096 + 64'h80;
        kept.ssn = 400 + 8 * stage;
        kept.lq_idx = 0;
        kept.part2 = 1'b0;
        kept.first = 1'b0;
        wakes_before = wakes;

        // Miss with the rollback of the younger stores in the S1 or S2 cycle
        @(posedge clk);
        #1;
        lk_valid = 3'b100;
        lk_va[2] = kept.va;
        lk_store[2] = 1'b1;
        lk_atomic[2] = 1'b0;
        lk_len[2] = 4'd1;
        lk_ssn[2] = `BSK_SSN_W'(kept.ssn);
        lk_part2[2] = 1'b0;
        lk_first[2] = 1'b0;
        rb_lq_ptr = '0;
        rb_old_lq_ptr = '0;
        rb_ssn = `BSK_SSN_W'(kept.ssn);
        rb_old_ssn = `BSK_SSN_W'(kept.ssn + 2);
        rb_valid = stage == 1;
        @(posedge clk);
        #1 lk_valid = '0;
        rb_valid = stage == 2;
        if (!lk_miss[2]) $fatal(1, "store range: kept store in S%0d did not miss", stage);
        @(posedge clk);
        #1 rb_valid = 1'b0;

        // Expect its own walk and the wake that follows
        for (int c = 0; c < 60 && wakes == wakes_before; c++) @(posedge clk);
        if (wakes == wakes_before) begin
          $fatal(1, "store range: store %0d kept by a rollback in its S%0d cycle never woken",
                 kept.ssn, stage);
        end
        walks_settle();
        look(kept, 1'b0, answer, cause);
        if (answer != 2) $fatal(1, "store range: kept store answered %0d, not its fault", answer);
        rollback_part(kept);
        expect_table_empty("store range: kept store");
        $display("  store kept by a rollback in its S%0d cycle walked and faulted", stage);
      end

      // The youngest squashed store leaves no slot behind
      squashed.port = 2;
      squashed.va = HOLE_VA + 64'(63) * 4096 + 64'h80;
      squashed.ssn = 430;
      squashed.lq_idx = 0;
      squashed.part2 = 1'b0;
      squashed.first = 1'b0;
      look(squashed, 1'b0, answer, cause);
      if (answer != 1) $fatal(1, "store range: squashed store answered %0d, not a miss", answer);
      walks_settle();
      if (owned_state(squashed) != 2'd2) $fatal(1, "store range: no FAULT slot for the store");
      rollback_part(squashed);

      // Let the next store of that SSN cross between two translated pages
      expect_hit(BULK_VA + 64'(10) * 4096, 48'h8800_0000 + 48'(10) * 4096, 2, "store range page");
      expect_hit(BULK_VA + 64'(11) * 4096, 48'h8800_0000 + 48'(11) * 4096, 2, "store range page");
      build_split(first, second, 2, BULK_VA + 64'(10) * 4096, squashed.ssn, 0);
      look_split(first, second, answer, answer_second);
      if (answer != 0 || answer_second != 0) begin
        $fatal(1, "store range: split store answered %0d and %0d", answer, answer_second);
      end
      expect_table_empty("store range: squashed store");

      // The squashed store's page is walked again
      reader = squashed;
      reader.port = 0;
      reader.lq_idx = 90;
      look(reader, 1'b0, answer, cause);
      if (answer != 1) $fatal(1, "store range: a stale fault answered the squashed page");
      walks_settle();
      rollback_all();
      expect_table_empty("store range: after the last rollback");
      $display("  squashed store left no slot, its SSN reused by a split store");
    end

    // Split parts whose first page walks slowly or faults while the second page hits
    $display("directed: split with a waiting or faulting first part");
    begin
      access_t first;
      access_t second;
      access_t other;
      int answer;
      int answer_second;
      logic [3:0] cause;

      // Hold the walk of the first page, shared with an older load, over three issues
      flush(1'b0, 1'b0, '0, '0);
      expect_hit(BULK_VA + 64'(21) * 4096, 48'h8800_0000 + 48'(21) * 4096, 2, "split: second page");
      build_split(first, second, 0, BULK_VA + 64'(20) * 4096, 500, 120);
      other = first;
      other.port = 1;
      other.va = BULK_VA + 64'(20) * 4096 + 64'h40;
      other.ssn = 499;
      other.lq_idx = 118;
      other.first = 1'b0;
      walk_hold = 1'b1;
      look(other, 1'b0, answer, cause);
      if (answer != 1) $fatal(1, "split: older load answered %0d, not a miss", answer);
      for (int round = 0; round < 3; round++) begin
        look_split(first, second, answer, answer_second);
        if (answer != 1 || answer_second != 0) begin
          $fatal(1, "split: held walk, parts answered %0d and %0d", answer, answer_second);
        end
        if (owned_state(first) != 2'd1) $fatal(1, "split: first part's slot is not WAIT");
        repeat (20) @(posedge clk);
      end
      walk_hold = 1'b0;
      walks_settle();
      if (owned_state(first) != 2'd3 || owned_state(other) != 2'd3) begin
        $fatal(1, "split: the shared walk did not answer both slots");
      end

      // Issue again after a hold, as the core does with woken loads
      repeat (150) @(posedge clk);
      look_split(first, second, answer, answer_second);
      if (answer != 0 || answer_second != 0) begin
        $fatal(1, "split: after the walk, parts answered %0d and %0d", answer, answer_second);
      end
      look(other, 1'b0, answer, cause);
      if (answer != 0) $fatal(1, "split: older load answered %0d after the walk", answer);
      expect_table_empty("split: slow first page");
      $display("  slow first page: both parts translated in one issue");

      // Fault the first page at the walk, a page fault for a load and an access fault for a store
      for (int kind = 1; kind <= 2; kind++) begin
        int page;
        page = 30 + 2 * kind;
        rg_fault[RANDOM_REGIONS+page] = 2'(kind);
        flush(1'b0, 1'b0, '0, '0);
        expect_hit(BULK_VA + 64'(page + 1) * 4096, 48'h8800_0000 + 48'(page + 1) * 4096, 2,
                   "split fault: second page");
        build_split(first, second, kind == 1 ? 0 : 2, BULK_VA + 64'(page) * 4096, 510 + 8 * kind,
                    124);
        look_split(first, second, answer, answer_second);
        if (answer != 1 || answer_second != 0) begin
          $fatal(1, "split fault: parts answered %0d and %0d", answer, answer_second);
        end
        walks_settle();
        for (int round = 0; round < 2; round++) begin
          repeat (150) @(posedge clk);
          look_split(first, second, answer, answer_second);
          if (answer != 2 || answer_second != 0 || owned_state(first) != 2'd2) begin
            $fatal(1, "split fault: round %0d, parts answered %0d and %0d, first slot %0d", round,
                   answer, answer_second, owned_state(first));
          end
        end
        rollback_part(first);
        expect_table_empty("split fault: after the squash");
        rg_fault[RANDOM_REGIONS+page] = 2'd0;
        if (kind == 1) $display("  page fault of the first page kept, freed by the squash");
        else $display("  access fault of the first page kept, freed by the squash");
      end
    end

    // Faulting loads and stores younger than an unsent store fill every slot, then get their
    // answers while verification still waits at that store
    $display("directed: answered parts give up their slots");
    begin
      access_t parts[$];
      access_t younger;
      access_t older;
      access_t first;
      access_t second;
      int answer;
      int answer_second;
      logic [3:0] cause;
      int walks_before;
      set_state(`BSK_PRIV_S, 1'b0, 2'd0, 1'b1, 1'b0, 4'd8, 16'h0007);
      pmp_open();
      flush(1'b0, 1'b0, '0, '0);
      rollback_all();
      walks_settle();

      // Fill the table with loads LQ 0 to 5 after store 1, and stores 3 and 4
      for (int i = 0; i < `BSK_DTLB_WAIT_N; i++) begin
        access_t a;
        a.port = i < 6 ? i % 2 : 2;
        a.va = HOLE_VA + 64'(70 + i) * 4096 + 64'h40;
        a.ssn = i < 6 ? 1 : i - 3;
        a.lq_idx = i < 6 ? i : 0;
        a.part2 = 1'b0;
        a.first = 1'b0;
        parts.push_back(a);
        look(a, 1'b0, answer, cause);
        if (answer != 1) $fatal(1, "answered parts: part %0d answered %0d, not a miss", i, answer);
      end
      walks_settle();
      foreach (parts[i]) begin
        if (owned_state(parts[i]) != 2'd2)
          $fatal(1, "answered parts: part %0d has no FAULT slot", i);
      end

      // Issue every part again, the first load twice as if its result were a replay
      walks_before = walks;
      foreach (parts[i]) begin
        look(parts[i], 1'b0, answer, cause);
        if (answer != 2)
          $fatal(1, "answered parts: part %0d answered %0d, not its fault", i, answer);
      end
      look(parts[0], 1'b0, answer, cause);
      if (answer != 2 || walks != walks_before) begin
        $fatal(1, "answered parts: load issued again answered %0d after %0d walks", answer,
               walks - walks_before);
      end

      // Give the load results and the SQ writes
      foreach (parts[i]) give_answer(parts[i]);

      // A younger store takes a slot, walks and faults
      younger = parts[7];
      younger.ssn = 5;
      younger.va = HOLE_VA + 64'(78) * 4096 + 64'h40;
      look(younger, 1'b0, answer, cause);
      @(posedge clk);
      #1;
      if (answer != 1 || owned_state(younger) == 2'd0) begin
        $fatal(1, "answered parts: younger store answered %0d with slot state %0d", answer,
               owned_state(younger));
      end
      walks_settle();
      look(younger, 1'b0, answer, cause);
      if (answer != 2) $fatal(1, "answered parts: younger store answered %0d, not a fault", answer);
      give_answer(younger);

      // The older store translates
      older = parts[7];
      older.ssn = 1;
      older.va = BULK_VA + 64'(44) * 4096 + 64'h48;
      look(older, 1'b0, answer, cause);
      if (answer != 1) $fatal(1, "answered parts: older store answered %0d, not a miss", answer);
      walks_settle();
      look(older, 1'b0, answer, cause);
      if (answer != 0) $fatal(1, "answered parts: older store answered %0d, not a hit", answer);
      give_answer(older);
      expect_table_empty("answered parts");
      $display("  answered parts freed their slots, a younger store faulted, an older one hit");

      // A split store whose second part misses after its first part faulted
      rg_fault[RANDOM_REGIONS+46] = 2'd1;
      flush(1'b0, 1'b0, '0, '0);
      build_split(first, second, 2, BULK_VA + 64'(46) * 4096, 7, 0);
      look(first, 1'b0, answer, cause);
      walks_settle();
      look_split(first, second, answer, answer_second);
      if (answer != 2 || answer_second != 1) begin
        $fatal(1, "answered parts: split parts answered %0d and %0d", answer, answer_second);
      end
      walks_settle();
      give_answer(first);
      expect_table_empty("answered parts: split store");
      rg_fault[RANDOM_REGIONS+46] = 2'd0;
      flush(1'b0, 1'b0, '0, '0);
      $display("  SQ write of a split store freed the slots of both parts");
    end

    // A leaf from a page table changed without SFENCE.VMA invalidates the entries it overlaps
    $display("directed: overlapping leaves");
    begin
      logic [63:0] overlap_va;
      logic [63:0] saved_va[2];
      logic [1:0] saved_level[2];
      logic [63:0] saved_pte[2];
      logic [1:0] saved_fault[2];
      overlap_va = 64'h0000_0000_6000_0000;
      for (int i = 0; i < 2; i++) begin
        saved_va[i] = rg_va[3+i];
        saved_level[i] = rg_level[3+i];
        saved_pte[i] = rg_pte[3+i];
        saved_fault[i] = rg_fault[3+i];
        rg_fault[3+i] = 2'd0;
      end
      rg_va[4] = 64'hFFFF_F000_0000_0000;
      set_state(`BSK_PRIV_S, 1'b0, 2'd0, 1'b1, 1'b0, 4'd8, 16'h000A);
      flush(1'b0, 1'b0, '0, '0);

      // Replace a 4 KiB page by a 2 MiB leaf over it
      rg_va[3] = overlap_va + 64'h5000;
      rg_level[3] = 2'd0;
      rg_pte[3] = {10'd0, 44'h0_0000_9000_2, 10'h0C7};
      expect_walks(overlap_va + 64'h5123, 48'h9000_2123, 1, "overlap: 4 KiB page");
      rg_va[3] = overlap_va;
      rg_level[3] = 2'd1;
      rg_pte[3] = {10'd0, 44'h0_0000_8040_0, 10'h0C7};
      expect_walks(overlap_va + 64'h7_0040, 48'h8047_0040, 1, "overlap: 2 MiB leaf");
      expect_walks(overlap_va + 64'h5123, 48'h8040_5123, 0, "overlap: 4 KiB page in the leaf");

      // Let a global 4 KiB leaf under another ASID remove the 2 MiB entry
      rg_va[4] = rg_va[3];
      rg_level[4] = rg_level[3];
      rg_pte[4] = rg_pte[3];
      rg_va[3] = overlap_va + 64'h9000;
      rg_level[3] = 2'd0;
      rg_pte[3] = {10'd0, 44'h0_0000_9000_9, 10'h0E7};
      set_state(`BSK_PRIV_S, 1'b0, 2'd0, 1'b1, 1'b0, 4'd8, 16'h000B);
      expect_walks(overlap_va + 64'h9040, 48'h9000_9040, 1, "overlap: global 4 KiB leaf");
      set_state(`BSK_PRIV_S, 1'b0, 2'd0, 1'b1, 1'b0, 4'd8, 16'h000A);
      expect_walks(overlap_va + 64'h7_0040, 48'h8047_0040, 1, "overlap: 2 MiB leaf walked again");

      // The 2 MiB leaf walked again removes the global entry in turn
      rg_va[3] = rg_va[4];
      rg_level[3] = rg_level[4];
      rg_pte[3] = rg_pte[4];
      expect_walks(overlap_va + 64'h9040, 48'h8040_9040, 0, "overlap: global entry replaced");

      // Leave the entry alone for a non-global leaf of another ASID
      rg_va[3] = overlap_va + 64'h3000;
      rg_level[3] = 2'd0;
      rg_pte[3] = {10'd0, 44'h0_0000_9000_3, 10'h0C7};
      set_state(`BSK_PRIV_S, 1'b0, 2'd0, 1'b1, 1'b0, 4'd8, 16'h000B);
      expect_walks(overlap_va + 64'h3040, 48'h9000_3040, 1, "overlap: leaf of another ASID");
      rg_va[3] = rg_va[4];
      rg_level[3] = rg_level[4];
      rg_pte[3] = rg_pte[4];
      set_state(`BSK_PRIV_S, 1'b0, 2'd0, 1'b1, 1'b0, 4'd8, 16'h000A);
      expect_walks(overlap_va + 64'h7_0040, 48'h8047_0040, 0, "overlap: own ASID's entry kept");
      expect_walks(overlap_va + 64'h3040, 48'h8040_3040, 0, "overlap: own ASID's page");

      // Let a 2 MiB leaf over a page that faulted at the walk answer that page's waiting part
      begin
        access_t faulted;
        int answer;
        logic [3:0] cause;
        faulted.port = 1;
        faulted.va = 64'h0000_0000_6060_1040;
        faulted.ssn = 700;
        faulted.lq_idx = 60;
        faulted.part2 = 1'b0;
        faulted.first = 1'b0;
        look(faulted, 1'b0, answer, cause);
        walks_settle();
        if (answer != 1 || owned_state(faulted) != 2'd2) begin
          $fatal(1, "overlap: faulting page answered %0d, slot %0d", answer, owned_state(faulted));
        end
        rg_va[3] = 64'h0000_0000_6060_0000;
        rg_level[3] = 2'd1;
        rg_pte[3] = {10'd0, 44'h0_0000_8080_0, 10'h0C7};
        expect_walks(64'h0000_0000_6061_0040, 48'h8081_0040, 1, "overlap: leaf over a fault");
        if (owned_state(faulted) != 2'd3) $fatal(1, "overlap: the leaf did not answer the fault");
        look(faulted, 1'b0, answer, cause);
        if (answer != 0 || lk_pa[95:48] != 48'h8080_1040) begin
          $fatal(1, "overlap: faulted part answered %0d pa %h", answer, lk_pa[95:48]);
        end
        expect_table_empty("overlap: leaf over a fault");
      end

      // Restore the regions once the last lookup has left S3
      repeat (2) @(posedge clk);
      for (int i = 0; i < 2; i++) begin
        rg_va[3+i] = saved_va[i];
        rg_level[3+i] = saved_level[i];
        rg_pte[3+i] = saved_pte[i];
        rg_fault[3+i] = saved_fault[i];
      end
      flush(1'b0, 1'b0, '0, '0);
      $display("  overlapped entries of the same ASID or global went, others stayed");
    end

    // A reserved walker answer over a leaf that would translate faults like an access fault
    $display("directed: reserved walker answer");
    begin
      access_t load;
      access_t store;
      int answer;
      logic [3:0] cause;
      int walks_before;
      int page;
      page = 40;
      set_state(`BSK_PRIV_S, 1'b0, 2'd0, 1'b1, 1'b0, 4'd9, 16'h0005);
      rg_fault[RANDOM_REGIONS+page] = 2'd3;
      flush(1'b0, 1'b0, '0, '0);
      load.port = 0;
      load.va = BULK_VA + 64'(page) * 4096 + 64'h80;
      load.ssn = 800;
      load.lq_idx = 70;
      load.part2 = 1'b0;
      load.first = 1'b0;
      store.port = 2;
      store.va = BULK_VA + 64'(page) * 4096 + 64'h100;
      store.ssn = 801;
      store.lq_idx = 0;
      store.part2 = 1'b0;
      store.first = 1'b0;

      // Walk once, then fault the load and a store from the recorded answer
      walks_before = walks;
      look(load, 1'b0, answer, cause);
      if (answer != 1) $fatal(1, "reserved answer: first lookup answered %0d, not a miss", answer);
      walks_settle();
      look(load, 1'b0, answer, cause);
      if (answer != 2 || cause != `BSK_CAUSE_LD_ACCESS || owned_state(load) != 2'd2) begin
        $fatal(1, "reserved answer: load answered %0d cause %0d slot %0d", answer, cause,
               owned_state(load));
      end
      look(store, 1'b0, answer, cause);
      if (answer != 2 || cause != `BSK_CAUSE_ST_ACCESS || walks != walks_before + 1) begin
        $fatal(1, "reserved answer: store answered %0d cause %0d after %0d walks", answer, cause,
               walks - walks_before);
      end

      // Squash the load and expect a miss, because nothing was installed
      rollback_part(load);
      expect_table_empty("reserved answer: after the squash");
      look(load, 1'b0, answer, cause);
      if (answer != 1) $fatal(1, "reserved answer: page answered %0d after the squash", answer);
      walks_settle();
      look(load, 1'b0, answer, cause);
      if (answer != 2 || cause != `BSK_CAUSE_LD_ACCESS || walks != walks_before + 2) begin
        $fatal(1, "reserved answer: second walk gave answer %0d cause %0d", answer, cause);
      end
      rollback_part(load);
      expect_table_empty("reserved answer: end");

      // Translate the page once the walker answers it properly
      rg_fault[RANDOM_REGIONS+page] = 2'd0;
      expect_walks(load.va, 48'h8800_0000 + 48'(page) * 4096 + 48'h80, 1,
                   "reserved answer: page after a good walk");
      flush(1'b0, 1'b0, '0, '0);
      $display("  load and store took access faults, nothing installed");
    end

    // Reset in mid-traffic, then a lookup in the first cycle after it
    $display("directed: reset");
    fork
      drive_random(200, 90);
      begin
        repeat (100) @(posedge clk);
        #2 rst_n = 1'b0;
        repeat (3) @(posedge clk);
        #1 rst_n = 1'b1;
      end
    join
    set_state(`BSK_PRIV_S, 1'b0, 2'd0, 1'b1, 1'b0, 4'd9, 16'h0005);
    repeat (10) @(posedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    if (walk_valid || wake_tlb || lk_hit != 0 || lk_miss != 0 || lk_fault != 0) begin
      $fatal(1, "reset: outputs active in reset");
    end
    rst_n = 1'b1;
    lk_valid = 3'b001;
    lk_va[0] = 64'h0000_0000_4000_0123;
    @(posedge clk);
    #1 lk_valid = '0;
    if (!lk_miss[0]) $fatal(1, "reset: entry survived reset");

    $display("hits %0d misses %0d faults %0d check faults %0d walks %0d", hits, misses, faults,
             chk_faults, walks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
