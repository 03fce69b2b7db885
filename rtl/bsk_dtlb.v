// Data TLB with access checks

`include "bsk_defines.vh"

module bsk_dtlb (
    input wire clk,
    input wire rst_n,

    // Lookups from the load pipes (ports 0 and 1) and the store pipe (port 2)
    input  wire [                    2:0] s_lk_valid,
    input  wire [        3*`BSK_VA_W-1:0] s_lk_va,
    input  wire [                    2:0] s_lk_store,
    input  wire [                    2:0] s_lk_atomic,
    input  wire [3*`BSK_ACCESS_LEN_W-1:0] s_lk_len,
    input  wire [       3*`BSK_SSN_W-1:0] s_lk_ssn,
    input  wire [    2*`BSK_LQ_IDX_W-1:0] s_lk_lq_idx,
    input  wire [                    2:0] s_lk_part2,
    input  wire [                    2:0] s_lk_first,
    input  wire [      `BSK_LQ_IDX_W-1:0] lq_commit_idx,
    input  wire [                    1:0] exe_valid,
    input  wire [    2*`BSK_LQ_IDX_W-1:0] exe_lq_idx,
    input  wire                           sta_wr_valid,
    input  wire [         `BSK_SSN_W-1:0] sta_wr_ssn,
    output wire [                    2:0] s_lk_hit,
    output wire [                    2:0] s_lk_miss,
    output wire [        3*`BSK_PA_W-1:0] s_lk_pa,
    output wire [                    2:0] s_lk_fault,
    output wire [     3*`BSK_CAUSE_W-1:0] s_lk_cause,
    output wire [                    2:0] s_lk_chk_fault,
    output wire [     3*`BSK_CAUSE_W-1:0] s_lk_chk_cause,
    output wire [                    2:0] s_lk_uncached,

    // SFENCE.VMA flush
    input wire                   s_sf_valid,
    input wire                   s_sf_use_va,
    input wire                   s_sf_use_asid,
    // The flush matches the page number only
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `BSK_VA_W-1:0] s_sf_va,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`BSK_ASID_W-1:0] s_sf_asid,

    // Rollback
    input wire                     rb_valid,
    input wire [`BSK_LQ_PTR_W-1:0] rb_lq_ptr,
    input wire [`BSK_LQ_PTR_W-1:0] rb_old_lq_ptr,
    input wire [   `BSK_SSN_W-1:0] rb_ssn,
    input wire [   `BSK_SSN_W-1:0] rb_old_ssn,

    // Translation state
    input wire [                           1:0] priv,
    // The root PPN in satp belongs to the walker
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                 `BSK_XLEN-1:0] satp,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                                  mprv,
    input wire [                           1:0] mpp,
    input wire                                  sum,
    input wire                                  mxr,
    input wire [  `BSK_PMP_N*`BSK_PMPCFG_W-1:0] pmpcfg,
    input wire [`BSK_PMP_N*`BSK_PMP_ADDR_W-1:0] pmpaddr,

    // Walker
    output wire                   m_walk_valid,
    input  wire                   m_walk_ready,
    output wire [ `BSK_VPN_W-1:0] m_walk_vpn,
    output wire [`BSK_ASID_W-1:0] m_walk_asid,
    input  wire                   s_walkr_valid,
    // The RSW and upper reserved PTE bits are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `BSK_XLEN-1:0] s_walkr_pte,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            1:0] s_walkr_level,
    input  wire [            1:0] s_walkr_fault,
    output wire                   m_wake_tlb
);

  localparam integer PORTS = 3;
  localparam integer N = `BSK_DTLB_N;
  localparam integer VA = `BSK_VA_W;
  localparam integer PA = `BSK_PA_W;
  localparam integer CW = `BSK_CAUSE_W;
  localparam integer ASID = `BSK_ASID_W;
  localparam integer OFFSET = `BSK_PAGE_OFF_W;
  localparam integer TAG = PA - OFFSET;
  localparam integer LEVEL = `BSK_VPN_LEVEL_W;
  localparam integer LEN = `BSK_ACCESS_LEN_W;
  localparam integer BYTE = `BSK_ADDR_WORD_LSB;

  localparam [1:0] PAGE_4K = 2'd0;
  localparam [1:0] PAGE_2M = 2'd1;
  localparam [1:0] PAGE_1G = 2'd2;

  localparam [1:0] WALK_IDLE = 2'd0;
  localparam [1:0] WALK_REQ = 2'd1;
  localparam [1:0] WALK_WAIT = 2'd2;

  localparam [3:0] SATP_SV39 = 4'd8;
  localparam [3:0] SATP_SV48 = 4'd9;

  localparam [1:0] WALK_LEVEL_4K = 2'd0;
  localparam [1:0] WALK_LEVEL_2M = 2'd1;
  localparam [1:0] WALK_LEVEL_1G = 2'd2;

  // Translation regime
  wire [1:0] eff_priv = (priv == `BSK_PRIV_M && mprv) ? mpp : priv;
  wire mode_sv39 = satp[`BSK_SATP_MODE] == SATP_SV39;
  wire mode_sv48 = satp[`BSK_SATP_MODE] == SATP_SV48;
  wire translate = (mode_sv39 || mode_sv48) && eff_priv != `BSK_PRIV_M;
  wire [ASID-1:0] satp_asid = satp[`BSK_SATP_ASID];

  // Notice a change of translation context
  // A walk under way when satp or the regime changes, or one that starts in
  // that cycle, is discarded, so that no entry is installed for a stale context.
  reg [`BSK_XLEN:0] context_reg;
  wire [`BSK_XLEN:0] context_now = {translate, satp};
  wire context_change = context_now != context_reg;

  always @(posedge clk) begin
    if (!rst_n) context_reg <= {(`BSK_XLEN + 1) {1'b0}};
    else context_reg <= context_now;
  end

  // Entries
  reg [N-1:0] valid_reg;
  reg [N-1:0] mru_reg;
  reg [TAG-1:0] vpn_reg[0:N-1];
  reg [1:0] size_reg[0:N-1];
  reg [ASID-1:0] asid_reg[0:N-1];
  reg [N-1:0] global_reg;
  reg [TAG-1:0] ppn_reg[0:N-1];
  reg [N-1:0] perm_r_reg;
  reg [N-1:0] perm_w_reg;
  reg [N-1:0] perm_x_reg;
  reg [N-1:0] perm_u_reg;
  reg [N-1:0] perm_a_reg;
  reg [N-1:0] perm_d_reg;
  reg [N-1:0] beyond_reg;

  // Walk state
  reg [1:0] walk_state_reg;
  reg walk_stale_reg;
  reg [`BSK_VPN_W-1:0] walk_vpn_reg;
  reg [ASID-1:0] walk_asid_reg;
  reg wake_reg;

  // S2 request registers
  reg [PORTS-1:0] s2_valid_reg;
  reg [VA-1:0] s2_va_reg[0:PORTS-1];
  reg [PORTS-1:0] s2_store_reg;
  reg [PORTS-1:0] s2_atomic_reg;
  reg [LEN-1:0] s2_len_reg[0:PORTS-1];

  // S3 check registers
  reg [PORTS-1:0] s3_valid_reg;
  reg [PA-1:0] s3_pa_reg[0:PORTS-1];
  reg [PORTS-1:0] s3_last_odd_reg;
  reg [PORTS-1:0] s3_store_reg;
  reg [PORTS-1:0] s3_atomic_reg;
  reg [PORTS-1:0] s3_beyond_reg;
  reg [LEN-1:0] s3_len_reg[0:PORTS-1];

  // Register the S1 request
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= {PORTS{1'b0}};
    end else begin
      s2_valid_reg <= s_lk_valid;
    end
  end

  always @(posedge clk) begin : request_data
    integer port;
    for (port = 0; port < PORTS; port = port + 1) begin
      s2_va_reg[port]  <= s_lk_va[port*VA+:VA];
      s2_len_reg[port] <= s_lk_len[port*LEN+:LEN];
    end
    s2_store_reg  <= s_lk_store;
    s2_atomic_reg <= s_lk_atomic;
  end

  // Compare every entry for every port
  reg [  N-1:0] entry_hit  [0:PORTS-1];
  reg [TAG-1:0] lookup_tag;
  always @(*) begin : entry_compare
    integer port;
    integer entry;
    for (port = 0; port < PORTS; port = port + 1) begin
      lookup_tag = s2_va_reg[port][PA-1:OFFSET];
      for (entry = 0; entry < N; entry = entry + 1) begin
        entry_hit[port][entry] = valid_reg[entry] &&
            (global_reg[entry] || asid_reg[entry] == satp_asid) &&
            vpn_reg[entry][TAG-1:2*LEVEL] == lookup_tag[TAG-1:2*LEVEL] &&
            (size_reg[entry] == PAGE_1G ||
            vpn_reg[entry][2*LEVEL-1:LEVEL] == lookup_tag[2*LEVEL-1:LEVEL]) &&
            (size_reg[entry] != PAGE_4K || vpn_reg[entry][LEVEL-1:0] == lookup_tag[LEVEL-1:0]);
      end
    end
  end

  // Resolve each lookup in S2
  reg [PORTS-1:0] lk_hit;
  reg [PORTS-1:0] lk_miss;
  reg [PORTS-1:0] lk_fault;
  reg [PORTS*CW-1:0] lk_cause;
  reg [PORTS*PA-1:0] lk_pa;
  reg [PORTS-1:0] lk_any_hit;
  reg [TAG-1:0] sel_ppn;
  reg [1:0] sel_size;
  reg sel_r;
  reg sel_w;
  reg sel_x;
  reg sel_u;
  reg sel_a;
  reg sel_d;
  reg [PORTS-1:0] lk_beyond;
  reg [VA-1:0] va;
  reg bare_fault;
  reg noncanonical;
  wire [PORTS-1:0] wait_fault;
  wire [PORTS-1:0] wait_fault_access;
  reg perm_fault;
  reg [TAG-1:0] page_ppn;
  always @(*) begin : lookup_resolve
    integer port;
    integer entry;
    for (port = 0; port < PORTS; port = port + 1) begin
      va = s2_va_reg[port];

      // Select the hitting entry
      sel_ppn = {TAG{1'b0}};
      sel_size = 2'd0;
      sel_r = 1'b0;
      sel_w = 1'b0;
      sel_x = 1'b0;
      sel_u = 1'b0;
      sel_a = 1'b0;
      sel_d = 1'b0;
      lk_beyond[port] = 1'b0;
      for (entry = 0; entry < N; entry = entry + 1) begin
        if (entry_hit[port][entry]) begin
          sel_ppn = sel_ppn | ppn_reg[entry];
          sel_size = sel_size | size_reg[entry];
          sel_r = sel_r | perm_r_reg[entry];
          sel_w = sel_w | perm_w_reg[entry];
          sel_x = sel_x | perm_x_reg[entry];
          sel_u = sel_u | perm_u_reg[entry];
          sel_a = sel_a | perm_a_reg[entry];
          sel_d = sel_d | perm_d_reg[entry];
          lk_beyond[port] = lk_beyond[port] | beyond_reg[entry];
        end
      end
      lk_any_hit[port] = |entry_hit[port];

      // Check the address form
      bare_fault = !translate && va[VA-1:PA] != {(VA - PA) {1'b0}};
      if (mode_sv39) begin
        noncanonical = translate &&
            va[VA-1:`BSK_SV39_SIGN] != {(VA - `BSK_SV39_SIGN) {va[`BSK_SV39_SIGN]}};
      end else begin
        noncanonical = translate &&
            va[VA-1:`BSK_SV48_SIGN] != {(VA - `BSK_SV48_SIGN) {va[`BSK_SV48_SIGN]}};
      end
      // Check the leaf permissions
      perm_fault = !sel_a || (s2_store_reg[port] ? !(sel_w && sel_d) : !(sel_r || (sel_x && mxr)));
      if (sel_u) perm_fault = perm_fault || eff_priv == `BSK_PRIV_S && !sum;
      else perm_fault = perm_fault || eff_priv == `BSK_PRIV_U;

      // Build the physical address from the page size
      case (sel_size)
        PAGE_2M: page_ppn = {sel_ppn[TAG-1:LEVEL], va[OFFSET+LEVEL-1:OFFSET]};
        PAGE_1G: page_ppn = {sel_ppn[TAG-1:2*LEVEL], va[OFFSET+2*LEVEL-1:OFFSET]};
        default: page_ppn = sel_ppn;
      endcase
      lk_pa[port*PA+:PA] = translate ? {page_ppn, va[OFFSET-1:0]} : va[PA-1:0];

      // Pick one answer
      lk_fault[port] = s2_valid_reg[port] && (bare_fault || noncanonical ||
          (translate && (lk_any_hit[port] ? perm_fault : wait_fault[port])));
      lk_miss[port] = s2_valid_reg[port] && translate && !noncanonical && !lk_any_hit[port] &&
          !wait_fault[port];
      lk_hit[port] = s2_valid_reg[port] && !lk_fault[port] && !lk_miss[port];
      if (bare_fault || (!noncanonical && !lk_any_hit[port] && wait_fault_access[port])) begin
        lk_cause[port*CW+:CW] = s2_store_reg[port] ? `BSK_CAUSE_ST_ACCESS : `BSK_CAUSE_LD_ACCESS;
      end else begin
        lk_cause[port*CW+:CW] = s2_store_reg[port] ? `BSK_CAUSE_ST_PAGE : `BSK_CAUSE_LD_PAGE;
      end
    end
  end

  assign s_lk_hit   = lk_hit;
  assign s_lk_miss  = lk_miss;
  assign s_lk_pa    = lk_pa;
  assign s_lk_fault = lk_fault;
  assign s_lk_cause = lk_cause;

  // Register the translated access for the checks
  // A part never crosses an 8-byte boundary, so only the word bit of its last
  // byte offset is needed to find the 4-byte word of the last byte.
  reg [BYTE-1:0] last_offset[0:PORTS-1];
  always @(*) begin : last_byte
    integer port;
    for (port = 0; port < PORTS; port = port + 1) begin
      last_offset[port] = lk_pa[port*PA+:BYTE] + s2_len_reg[port][BYTE-1:0] - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= {PORTS{1'b0}};
    end else begin
      s3_valid_reg <= lk_hit;
    end
  end

  always @(posedge clk) begin : check_data
    integer port;
    for (port = 0; port < PORTS; port = port + 1) begin
      s3_pa_reg[port] <= lk_pa[port*PA+:PA];
      s3_last_odd_reg[port] <= last_offset[port][`BSK_PMP_WORD_LSB];
      s3_len_reg[port] <= s2_len_reg[port];
    end
    s3_store_reg  <= s2_store_reg;
    s3_atomic_reg <= s2_atomic_reg;
    s3_beyond_reg <= lk_beyond & {PORTS{translate}};
  end

  // Decode the NAPOT ranges a cycle ahead
  // Address bits up to the lowest clear bit of pmpaddr are free in a NAPOT
  // range. The PMP registers change only while no access is in flight, so a
  // decode one cycle old is safe and keeps the carry chain out of S3.
  reg [`BSK_PMP_N*`BSK_PMP_ADDR_W-1:0] napot_free_reg;
  always @(posedge clk) begin : napot_decode
    integer index;
    if (!rst_n) begin
      napot_free_reg <= {(`BSK_PMP_N * `BSK_PMP_ADDR_W) {1'b0}};
    end else begin
      for (index = 0; index < `BSK_PMP_N; index = index + 1) begin
        napot_free_reg[index*`BSK_PMP_ADDR_W+:`BSK_PMP_ADDR_W] <=
            pmpaddr[index*`BSK_PMP_ADDR_W+:`BSK_PMP_ADDR_W] ^
            (pmpaddr[index*`BSK_PMP_ADDR_W+:`BSK_PMP_ADDR_W] + 1'b1);
      end
    end
  end

  // Check PMP and PMA in S3
  genvar check;
  generate
    for (check = 0; check < PORTS; check = check + 1) begin : g_check
      wire pmp_fault;
      wire pma_fault;
      wire pma_misaligned;
      wire pma_uncached;

      bsk_pmp u_pmp (
          .pmpcfg    (pmpcfg),
          .pmpaddr   (pmpaddr),
          .napot_free(napot_free_reg),
          .priv      (eff_priv),
          .first_word(s3_pa_reg[check][PA-1:`BSK_PMP_WORD_LSB]),
          .last_word ({s3_pa_reg[check][PA-1:BYTE], s3_last_odd_reg[check]}),
          .store     (s3_store_reg[check]),
          .fault     (pmp_fault)
      );

      bsk_pma u_pma (
          .pa        (s3_pa_reg[check]),
          .len       (s3_len_reg[check]),
          .atomic    (s3_atomic_reg[check]),
          .fault     (pma_fault),
          .misaligned(pma_misaligned),
          .uncached  (pma_uncached)
      );

      // A misaligned I/O access reports before any access fault. A page
      // beyond the 48-bit physical space gives an access fault here, after
      // its permissions have been checked in S2.
      assign s_lk_chk_fault[check] = s3_valid_reg[check] &&
          (pmp_fault || pma_fault || s3_beyond_reg[check]);
      assign s_lk_chk_cause[check*CW+:CW] = pma_misaligned && !s3_beyond_reg[check] ?
          (s3_store_reg[check] ? `BSK_CAUSE_ST_MISALIGN : `BSK_CAUSE_LD_MISALIGN) :
          (s3_store_reg[check] ? `BSK_CAUSE_ST_ACCESS : `BSK_CAUSE_LD_ACCESS);
      assign s_lk_uncached[check] = s3_valid_reg[check] && pma_uncached && !s3_beyond_reg[check];
    end
  endgenerate

  // Decode the walk reply
  wire [`BSK_PPN_W-1:0] reply_ppn = s_walkr_pte[`BSK_PTE_PPN];
  wire reply_v = s_walkr_pte[`BSK_PTE_V];
  wire reply_r = s_walkr_pte[`BSK_PTE_R];
  wire reply_w = s_walkr_pte[`BSK_PTE_W];
  wire reply_x = s_walkr_pte[`BSK_PTE_X];
  reg reply_misaligned;
  reg [TAG-1:0] reply_tag_ppn;
  reg [1:0] reply_size;
  always @(*) begin
    case (s_walkr_level)
      WALK_LEVEL_4K: begin
        reply_misaligned = 1'b0;
        reply_size = PAGE_4K;
        reply_tag_ppn = reply_ppn[TAG-1:0];
      end
      WALK_LEVEL_2M: begin
        reply_misaligned = reply_ppn[LEVEL-1:0] != {LEVEL{1'b0}};
        reply_size = PAGE_2M;
        reply_tag_ppn = reply_ppn[TAG-1:0];
      end
      WALK_LEVEL_1G: begin
        reply_misaligned = reply_ppn[2*LEVEL-1:0] != {(2 * LEVEL) {1'b0}};
        reply_size = PAGE_1G;
        reply_tag_ppn = reply_ppn[TAG-1:0];
      end
      default: begin
        // Keep the 1 GiB page of the 512 GiB leaf that holds the address
        reply_misaligned = reply_ppn[3*LEVEL-1:0] != {(3 * LEVEL) {1'b0}};
        reply_size = PAGE_1G;
        reply_tag_ppn = {
          reply_ppn[TAG-1:3*LEVEL], walk_vpn_reg[3*LEVEL-1:2*LEVEL], {(2 * LEVEL) {1'b0}}
        };
      end
    endcase
  end

  // PPN bits above the 48-bit physical space name no memory
  wire reply_beyond = reply_ppn[`BSK_PPN_W-1:TAG] != {(`BSK_PPN_W - TAG) {1'b0}};
  wire reply_bad_leaf = !reply_v || (reply_w && !reply_r) || !(reply_r || reply_x) ||
      reply_misaligned;
  wire walk_discard = s_sf_valid || context_change;
  wire reply_take = s_walkr_valid && walk_state_reg == WALK_WAIT && !walk_stale_reg && !walk_discard;
  wire reply_page_fault = s_walkr_fault == `BSK_WALK_PAGE_FAULT ||
      (s_walkr_fault == `BSK_WALK_OK && reply_bad_leaf);
  // Take the reserved code as an access fault, so a faulty walker never installs a leaf
  wire reply_access_fault = s_walkr_fault == `BSK_WALK_ACCESS_FAULT ||
      s_walkr_fault == `BSK_WALK_RESERVED;
  wire reply_install = reply_take && !reply_page_fault && !reply_access_fault;
  wire reply_record = reply_take && (reply_page_fault || reply_access_fault);

  // Choose a free entry, else the first one not recently used nor pinned
  // The choice is registered a cycle ahead to keep the 48-entry search off
  // the install path. Walk replies are at least three cycles apart, so the
  // registered choice never misses an install.
  // At most eight entries are pinned, so some entry is always left.
  wire [N-1:0] pinned;
  wire [N-1:0] unpinned_stale = ~mru_reg & ~pinned;
  wire [N-1:0] victim_candidates = valid_reg != {N{1'b1}} ? ~valid_reg :
      unpinned_stale != {N{1'b0}} ? unpinned_stale : ~pinned;
  wire [N-1:0] victim_lowest = victim_candidates & (~victim_candidates + 1'b1);
  reg [N-1:0] victim_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      victim_reg <= {{(N - 1) {1'b0}}, 1'b1};
    end else if (victim_lowest == {N{1'b0}}) begin
      victim_reg <= {{(N - 1) {1'b0}}, 1'b1};
    end else begin
      victim_reg <= victim_lowest;
    end
  end

  // Match entries against the flush
  reg [  N-1:0] flush_hit;
  reg [TAG-1:0] flush_tag;
  always @(*) begin : flush_match
    integer entry;
    flush_tag = s_sf_va[PA-1:OFFSET];
    for (entry = 0; entry < N; entry = entry + 1) begin
      flush_hit[entry] = s_sf_valid &&
          (!s_sf_use_asid || (!global_reg[entry] && asid_reg[entry] == s_sf_asid)) &&
          (!s_sf_use_va || (vpn_reg[entry][TAG-1:2*LEVEL] == flush_tag[TAG-1:2*LEVEL] &&
          (size_reg[entry] == PAGE_1G ||
          vpn_reg[entry][2*LEVEL-1:LEVEL] == flush_tag[2*LEVEL-1:LEVEL]) &&
          (size_reg[entry] != PAGE_4K || vpn_reg[entry][LEVEL-1:0] == flush_tag[LEVEL-1:0])));
    end
  end

  // Find entries that the installed leaf overlaps
  // A page table changed without SFENCE.VMA can give a leaf that overlaps an
  // entry, and two hits would merge two frames, so the overlapped entries go.
  // The field compares use only registers, and the reply picks among them.
  reg [N-1:0] walk_same_1g;
  reg [N-1:0] walk_same_2m;
  reg [N-1:0] walk_same_4k;
  reg [N-1:0] overlap_hit;
  always @(*) begin : overlap_match
    integer entry;
    for (entry = 0; entry < N; entry = entry + 1) begin
      walk_same_1g[entry] = vpn_reg[entry][TAG-1:2*LEVEL] == walk_vpn_reg[TAG-1:2*LEVEL];
      walk_same_2m[entry] = vpn_reg[entry][2*LEVEL-1:LEVEL] == walk_vpn_reg[2*LEVEL-1:LEVEL];
      walk_same_4k[entry] = vpn_reg[entry][LEVEL-1:0] == walk_vpn_reg[LEVEL-1:0];
      overlap_hit[entry] = reply_install && walk_same_1g[entry] &&
          (global_reg[entry] || asid_reg[entry] == walk_asid_reg || s_walkr_pte[`BSK_PTE_G]) &&
          (reply_size == PAGE_1G || size_reg[entry] == PAGE_1G || walk_same_2m[entry]) &&
          (reply_size != PAGE_4K || size_reg[entry] != PAGE_4K || walk_same_4k[entry]);
    end
  end

  // Mark used entries, keeping at least one entry unmarked
  reg [N-1:0] used;
  reg [N-1:0] mru_set;
  reg [N-1:0] mru_next;
  always @(*) begin : usage_update
    integer port;
    used = {N{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      if (s2_valid_reg[port] && translate) used = used | entry_hit[port];
    end
    if (reply_install) used = used | victim_reg;
    mru_set  = mru_reg | used;
    mru_next = (&mru_set) ? used : mru_set;
  end

  // Update entries
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {N{1'b0}};
      mru_reg   <= {N{1'b0}};
    end else begin
      valid_reg <= ((valid_reg & ~overlap_hit) | (reply_install ? victim_reg : {N{1'b0}})) &
          ~flush_hit;
      mru_reg <= mru_next & ~flush_hit;
    end
  end

  always @(posedge clk) begin : entry_install
    integer entry;
    for (entry = 0; entry < N; entry = entry + 1) begin
      if (reply_install && victim_reg[entry]) begin
        vpn_reg[entry] <= walk_vpn_reg[TAG-1:0];
        size_reg[entry] <= reply_size;
        asid_reg[entry] <= walk_asid_reg;
        global_reg[entry] <= s_walkr_pte[`BSK_PTE_G];
        ppn_reg[entry] <= reply_tag_ppn;
        perm_r_reg[entry] <= reply_r;
        perm_w_reg[entry] <= reply_w;
        perm_x_reg[entry] <= reply_x;
        perm_u_reg[entry] <= s_walkr_pte[`BSK_PTE_U];
        perm_a_reg[entry] <= s_walkr_pte[`BSK_PTE_A];
        perm_d_reg[entry] <= s_walkr_pte[`BSK_PTE_D];
        beyond_reg[entry] <= reply_beyond;
      end
    end
  end

  // Delay the commit pointer
  // Order the wait table by a pointer one cycle old to keep the input off the
  // slot choice. A load that committed in that cycle has no slot or lookup left.
  reg [`BSK_LQ_IDX_W-1:0] lq_commit_idx_reg;

  always @(posedge clk) begin
    if (!rst_n) lq_commit_idx_reg <= {`BSK_LQ_IDX_W{1'b0}};
    else lq_commit_idx_reg <= lq_commit_idx;
  end

  // Register the final answers of accesses, to keep the SQ write's squash off the slot update
  reg [                1:0] exe_valid_reg;
  reg [2*`BSK_LQ_IDX_W-1:0] exe_lq_idx_reg;
  reg                       sta_wr_valid_reg;
  reg [     `BSK_SSN_W-1:0] sta_wr_ssn_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      exe_valid_reg    <= 2'b00;
      sta_wr_valid_reg <= 1'b0;
    end else begin
      exe_valid_reg    <= exe_valid;
      sta_wr_valid_reg <= sta_wr_valid;
    end
  end

  always @(posedge clk) begin
    exe_lq_idx_reg <= exe_lq_idx;
    sta_wr_ssn_reg <= sta_wr_ssn;
  end

  // Keep each walk answer for its requester
  wire walk_start;
  wire wake_starved;
  wire [TAG-1:0] start_page;
  reg [PORTS*TAG-1:0] s2_page;
  reg [PORTS-1:0] s2_entry_hit;
  always @(*) begin : wait_lookup
    integer port;
    for (port = 0; port < PORTS; port = port + 1) begin
      s2_page[port*TAG+:TAG] = s2_va_reg[port][PA-1:OFFSET];
      s2_entry_hit[port] = s2_valid_reg[port] && translate && lk_any_hit[port];
    end
  end

  bsk_dtlb_wait u_wait (
      .clk            (clk),
      .rst_n          (rst_n),
      .s1_valid       (s_lk_valid),
      .s1_ssn         (s_lk_ssn),
      .s1_lq_idx      (s_lk_lq_idx),
      .s1_part2       (s_lk_part2),
      .s1_first       (s_lk_first),
      .lq_commit_idx  (lq_commit_idx_reg),
      .exe_valid      (exe_valid_reg),
      .exe_lq_idx     (exe_lq_idx_reg),
      .sta_wr_valid   (sta_wr_valid_reg),
      .sta_wr_ssn     (sta_wr_ssn_reg),
      .s2_valid       (s2_valid_reg),
      .s2_page        (s2_page),
      .s2_entry_hit   (s2_entry_hit),
      .s2_miss        (lk_miss),
      .s2_fault_hit   (wait_fault),
      .s2_fault_access(wait_fault_access),
      .walk_idle      (walk_state_reg == WALK_IDLE),
      .walk_start     (walk_start),
      .walk_page      (start_page),
      .reply_page     (walk_vpn_reg[TAG-1:0]),
      .reply_size     (reply_size),
      .reply_fault    (reply_record),
      .reply_access   (reply_access_fault),
      .reply_install  (reply_install),
      .victim         (victim_reg),
      .pinned         (pinned),
      .wake_now       (wake_reg),
      .wake_starved   (wake_starved),
      .discard        (walk_discard),
      .rb_valid       (rb_valid),
      .rb_lq_ptr      (rb_lq_ptr),
      .rb_old_lq_ptr  (rb_old_lq_ptr),
      .rb_ssn         (rb_ssn),
      .rb_old_ssn     (rb_old_ssn)
  );

  // Run one walk at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_state_reg <= WALK_IDLE;
      walk_stale_reg <= 1'b0;
      wake_reg <= 1'b0;
    end else begin
      wake_reg <= (s_walkr_valid && walk_state_reg == WALK_WAIT) || wake_starved;
      case (walk_state_reg)
        WALK_IDLE: begin
          if (walk_start) walk_state_reg <= WALK_REQ;
          walk_stale_reg <= 1'b0;
        end
        WALK_REQ: begin
          if (m_walk_ready) walk_state_reg <= WALK_WAIT;
          if (walk_discard) walk_stale_reg <= 1'b1;
        end
        WALK_WAIT: begin
          if (s_walkr_valid) walk_state_reg <= WALK_IDLE;
          if (walk_discard) walk_stale_reg <= 1'b1;
        end
        default: walk_state_reg <= WALK_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (walk_start) begin
      walk_vpn_reg  <= {{(`BSK_VPN_W - TAG) {start_page[TAG-1]}}, start_page};
      walk_asid_reg <= satp_asid;
    end
  end

  assign m_walk_valid = walk_state_reg == WALK_REQ;
  assign m_walk_vpn   = walk_vpn_reg;
  assign m_walk_asid  = walk_asid_reg;
  assign m_wake_tlb   = wake_reg;

endmodule
