// Translation contexts and access checks

`include "bsk_defines.vh"

// Lint follows neither class members nor virtual-interface signals across
// packages, so it reports them as unused or undriven.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
// Several classes share one package file
/* verilator lint_off DECLFILENAME */

package bsk_vm_pkg;

  import bsk_mem_pkg::*;

  localparam int PmpN = `BSK_PMP_N;

  // PMP configuration bits
  localparam bit [7:0] PmpR = 8'h01;
  localparam bit [7:0] PmpW = 8'h02;
  localparam bit [7:0] PmpX = 8'h04;
  localparam bit [7:0] PmpTor = 8'h08;
  localparam bit [7:0] PmpNa4 = 8'h10;
  localparam bit [7:0] PmpNapot = 8'h18;

  // Translation state driven on the s_priv .. s_pmpaddr inputs
  class bsk_ctx;
    string name = "M bare";
    bit [1:0] priv = `BSK_PRIV_M;
    bit [63:0] satp = 0;
    bit mprv = 0;
    bit [1:0] mpp = `BSK_PRIV_M;
    bit sum = 0;
    bit mxr = 0;
    bit [7:0] pmpcfg[PmpN];
    bit [53:0] pmpaddr[PmpN];

    function new();
      foreach (pmpcfg[i]) begin
        pmpcfg[i]  = 0;
        pmpaddr[i] = 0;
      end
    endfunction

    function bit [1:0] data_priv();
      return (priv == `BSK_PRIV_M && mprv) ? mpp : priv;
    endfunction

    function string describe();
      return $sformatf("%s (priv %0d satp %h mprv %0d sum %0d mxr %0d)", name, priv, satp, mprv,
                       sum, mxr);
    endfunction
  endclass

  // Expected outcome of one access
  class bsk_access;
    bit fault;
    bit [3:0] cause;
    // tval is the address of the faulting part, tval_alt that of the access
    bit [63:0] tval;
    bit [63:0] tval_alt;
    bit uncached;
    bit [47:0] byte_pa[8];
  endclass

  // Bytes [pa, pa + len) against one PMP entry: 0 none, 1 some, 2 all
  function automatic int pmp_match(bsk_ctx ctx, int index, bit [63:0] pa, int len);
    bit [63:0] low;
    bit [63:0] high;
    bit [1:0] mode = ctx.pmpcfg[index][4:3];
    int covered = 0;
    case (mode)
      2'd1: begin
        low  = index == 0 ? 64'd0 : {8'd0, ctx.pmpaddr[index-1], 2'd0};
        high = {8'd0, ctx.pmpaddr[index], 2'd0};
      end
      2'd2: begin
        low  = {8'd0, ctx.pmpaddr[index], 2'd0};
        high = low + 4;
      end
      2'd3: begin
        int ones = 0;
        while (ones < 54 && ctx.pmpaddr[index][ones]) ones++;
        low  = {8'd0, ctx.pmpaddr[index], 2'd0} & ~((64'd1 << (ones + 3)) - 1);
        high = low + (64'd1 << (ones + 3));
      end
      default: return 0;
    endcase
    for (int i = 0; i < len; i++) covered += int'(pa + 64'(i) >= low && pa + 64'(i) < high);
    if (covered == 0) return 0;
    return covered == len ? 2 : 1;
  endfunction

  // PMP check of one part, privilege already resolved
  function automatic bit pmp_allows(bsk_ctx ctx, bit [1:0] priv, bit [63:0] pa, int len, bit store);
    for (int i = 0; i < PmpN; i++) begin
      int match = pmp_match(ctx, i, pa, len);
      if (match == 0) continue;
      if (match == 1) return 0;
      if (priv == `BSK_PRIV_M && !ctx.pmpcfg[i][7]) return 1;
      return store ? ctx.pmpcfg[i][1] : ctx.pmpcfg[i][0];
    end
    return priv == `BSK_PRIV_M;
  endfunction

  // Translate and check one part of an access
  function automatic bit check_part(bsk_ctx ctx, bit [63:0] va, int len, bit store,
                                    output bit [63:0] pa, output bit [3:0] cause,
                                    output bit translated);
    bit [1:0] priv = ctx.data_priv();
    bit [3:0] page_cause = store ? `BSK_CAUSE_ST_PAGE : `BSK_CAUSE_LD_PAGE;
    bit [3:0] access_cause = store ? `BSK_CAUSE_ST_ACCESS : `BSK_CAUSE_LD_ACCESS;
    pa = va;
    cause = 0;
    translated = 0;

    // Walk and leaf checks
    if (priv != `BSK_PRIV_M && ctx.satp[63:60] != 0) begin
      bit [63:0] pte;
      bit [ 1:0] level;
      bit [ 1:0] walk_fault;
      bit [63:0] offset_mask;
      page_tables().walk(ctx.satp, va[63:12], pte, level, walk_fault);
      if (walk_fault == `BSK_WALK_PAGE_FAULT) begin
        cause = page_cause;
        return 1;
      end
      if (walk_fault == `BSK_WALK_ACCESS_FAULT || walk_fault == `BSK_WALK_RESERVED) begin
        cause = access_cause;
        return 1;
      end
      if ((priv == `BSK_PRIV_U && !pte[BSK_PTE_U]) ||
          (priv == `BSK_PRIV_S && pte[BSK_PTE_U] && !ctx.sum) ||
          (!store && !pte[BSK_PTE_R] && !(pte[BSK_PTE_X] && ctx.mxr)) ||
          (store && !pte[BSK_PTE_W]) || !pte[BSK_PTE_A] || (store && !pte[BSK_PTE_D])) begin
        cause = page_cause;
        return 1;
      end
      offset_mask = (64'd1 << (12 + 9 * int'(level))) - 1;
      pa = (({20'd0, pte[53:10]} << 12) & ~offset_mask) | (va & offset_mask);
    end

    translated = 1;

    // PMP, then the PMA table
    if (!pmp_allows(ctx, priv, pa, len, store)) begin
      cause = access_cause;
      return 1;
    end
    if (pa >= 64'h0000_0000_1000_0000 && pa < 64'h0000_0000_8000_0000 ||
        pa >= 64'h0000_0080_0000_0000) begin
      cause = access_cause;
      return 1;
    end
    return 0;
  endfunction

  function automatic bit is_io(bit [63:0] pa);
    return pa < 64'h0000_0000_1000_0000;
  endfunction

  // Expected outcome of an access: each part is translated and checked on its own
  function automatic bsk_access check_access(bsk_ctx ctx, bit [63:0] va, int bytes, bit store);
    bsk_access result = new();
    int first_len = 8 - int'(va[2:0]);
    int lens[2];
    bit [63:0] starts[2];
    int parts = 1;
    lens[0]   = bytes;
    starts[0] = va;
    if (first_len < bytes) begin
      parts = 2;
      lens[0] = first_len;
      lens[1] = bytes - first_len;
      starts[1] = {va[63:3] + 61'd1, 3'd0};
    end
    result.tval = va;
    result.tval_alt = va;

    for (int part = 0; part < parts; part++) begin
      bit [63:0] pa;
      bit [3:0] cause;
      bit translated;
      bit part_fault;
      int base = part == 0 ? 0 : lens[0];
      part_fault = check_part(ctx, starts[part], lens[part], store, pa, cause, translated);

      // Fault a split part that reaches I/O as misaligned, ahead of its PMP and PMA checks
      // The misaligned fault belongs to the whole access, so its tval is the access address.
      if (parts == 2 && translated && is_io(pa)) begin
        result.fault = 1;
        result.cause = store ? `BSK_CAUSE_ST_MISALIGN : `BSK_CAUSE_LD_MISALIGN;
        return result;
      end

      if (part_fault) begin
        result.fault = 1;
        result.cause = cause;
        result.tval = starts[part];
        return result;
      end
      for (int i = 0; i < lens[part]; i++) result.byte_pa[base+i] = 48'(pa + 64'(i));
      if (is_io(pa)) result.uncached = 1;
    end

    // Misaligned device accesses fault
    if (result.uncached && (va & 64'(bytes - 1)) != 0) begin
      result.fault = 1;
      result.cause = store ? `BSK_CAUSE_ST_MISALIGN : `BSK_CAUSE_LD_MISALIGN;
    end
    return result;
  endfunction

  // Page whose target lies between the I/O range and cacheable memory
  localparam bit [63:0] PmaGapVa = 64'h1000_D000;

  // Page whose walks the walker answers with the reserved code
  localparam bit [63:0] WalkReservedVa = 64'h1003_0000;

  // Pages beyond the DTLB size, mapped for the capacity test
  localparam bit [63:0] ExtraPageVa = 64'h1100_0000;
  localparam bit [63:0] FaultGroupPageVa = 64'h1002_0000;
  localparam int FaultGroupPages = 8;

  // Pages of the split-fault test, good and faulting in turn, for U and S mode
  localparam bit [63:0] SplitUserVa = 64'h1004_0000;
  localparam bit [63:0] SplitSuperVa = 64'h1005_0000;
  localparam int SplitPages = 7;

  // Pages of the split I/O test for U and S mode, and the device page that the
  // PMP of its contexts denies
  localparam bit [63:0] SplitIoUserVa = 64'h100A_0000;
  localparam bit [63:0] SplitIoSuperVa = 64'h100B_0000;
  localparam int SplitIoPages = 12;
  localparam bit [47:0] IoDeniedPa = 48'h0210_3000;
  localparam int ExtraPages = 64;

  // Row of pages of the split-kinds test, each good one on a frame of its own
  // out of order, so that good neighbours never sit on neighbouring frames
  localparam bit [63:0] SplitKindsVa = 64'h1006_0000;
  localparam bit [47:0] SplitKindsPa = 48'h8300_0000;
  localparam int SplitKindsPages = 8;

  // Pages of the spread mix, one frame each in reverse order
  localparam bit [63:0] SpreadPageVa = 64'h1200_0000;
  localparam bit [47:0] SpreadPagePa = 48'h8200_0000;
  localparam int SpreadPagesMax = 256;

  // One page of the test address space
  class bsk_vm_page;
    string name;
    bit [63:0] va;
    int level;
    bit faults;
    bit store_only;
  endclass

  // Page tables, PMP regions and contexts of the translation tests
  class bsk_vm_space;
    bit [3:0] mode;
    paddr_t root[2];
    bsk_ctx contexts[$];
    bsk_vm_page pages[$];

    // Optional page sets and contexts, chosen before build
    bit split_kinds;
    int spread_pages;
    bit ctx_more;
    bsk_vm_page kinds_pages[$];
    bsk_vm_page spread[$];

    // Map one page in both roots, or a different target in the second
    function void add(string name, bit [63:0] va, bit [47:0] pa, int level, bit [7:0] flags,
                      bit faults = 0, bit [47:0] pa_second = 0, bit store_only = 0);
      bsk_vm_page page = new();
      page_tables().map(root[0], mode, va, pa, level, flags);
      page_tables().map(root[1], mode, va, pa_second != 0 ? pa_second : pa, level, flags);
      page.name = name;
      page.va = va;
      page.level = level;
      page.faults = faults;
      page.store_only = store_only;
      pages.push_back(page);
    endfunction

    function void add_raw(string name, bit [63:0] va, int level, bit [63:0] pte);
      bsk_vm_page page = new();
      page_tables().map_pte(root[0], mode, va, level, pte);
      page_tables().map_pte(root[1], mode, va, level, pte);
      page.name = name;
      page.va = va;
      page.level = level;
      page.faults = 1;
      pages.push_back(page);
    endfunction

    function void add_hole(string name, bit [63:0] va);
      bsk_vm_page page = new();
      page.name = name;
      page.va = va;
      page.level = 0;
      page.faults = 1;
      pages.push_back(page);
    endfunction

    // Good pages around a page with A clear, a hole and a page outside PMP
    function void add_split_pages(bit [63:0] va, bit [47:0] pa, bit [7:0] flags);
      add("split good", va, pa, 0, flags);
      add("split no A", va + 64'h1000, pa + 48'h1000, 0, flags & ~8'h40, 1);
      add("split good", va + 64'h2000, pa + 48'h2000, 0, flags);
      add_hole("split unmapped", va + 64'h3000);
      add("split good", va + 64'h4000, pa + 48'h4000, 0, flags);
      add("split outside PMP", va + 64'h5000, 48'h2_0000_0000 + 48'(pa[19:0]), 0, flags, 1);
      add("split good", va + 64'h6000, pa + 48'h6000, 0, flags);
    endfunction

    // Good, no-A and unmapped pages in one row, for page-crossing accesses
    function void add_split_kinds_pages(bit [7:0] flags);
      int frames[SplitKindsPages] = '{5, 2, 7, 3, 0, -1, 6, 1};
      for (int page = 0; page < SplitKindsPages; page++) begin
        bit [63:0] va = SplitKindsVa + 64'(4096 * page);
        bit [47:0] pa = SplitKindsPa + 48'(4096 * frames[page]);
        if (frames[page] < 0) add_hole("kinds unmapped", va);
        else if (page == 3) add("kinds no A", va, pa, 0, flags & ~8'h40, 1);
        else add("kinds good", va, pa, 0, flags);
        kinds_pages.push_back(pages[pages.size()-1]);
      end
    endfunction

    // Many good pages, so that the DTLB keeps missing
    // They are kept apart from the page list, so that the draw over the other
    // pages stays as it was.
    function void add_spread_pages(int count, bit [7:0] flags);
      if (count > SpreadPagesMax) count = SpreadPagesMax;
      for (int page = 0; page < count; page++) begin
        add("spread", SpreadPageVa + 64'(4096 * page),
            SpreadPagePa + 48'(4096 * (SpreadPagesMax - 1 - page)), 0, flags);
        spread.push_back(pages.pop_back());
      end
    endfunction

    // Memory, device, denied, unmapped and PMA-gap pages side by side
    function void add_split_io_pages(bit [63:0] va, bit [47:0] memory, bit [47:0] device,
                                     bit [7:0] flags);
      add("io memory", va, memory, 0, flags);
      add("io device", va + 64'h1000, device + 48'h1000, 0, flags);
      add("io memory", va + 64'h2000, memory + 48'h2000, 0, flags);
      add("io denied device", va + 64'h3000, IoDeniedPa, 0, flags, 1);
      add("io denied memory", va + 64'h4000, 48'h2_0000_4000 + 48'(memory[19:16]) * 48'h1_0000,
          0, flags, 1);
      add("io device", va + 64'h5000, device + 48'h5000, 0, flags);
      add_hole("io unmapped", va + 64'h6000);
      add("io device", va + 64'h7000, device + 48'h7000, 0, flags);
      add("io device", va + 64'h8000, device + 48'h8000, 0, flags);
      add("io outside PMA", va + 64'h9000, 48'h4000_9000 + 48'(memory[19:16]) * 48'h1_0000, 0,
          flags, 1);
      add("io denied device", va + 64'hA000, IoDeniedPa, 0, flags, 1);
      add("io memory", va + 64'hB000, memory + 48'hB000, 0, flags);
    endfunction

    function void build(bit [3:0] mode_in);
      bit [7:0] user_rw = 8'hD6;  // D A U W R
      bit [7:0] super_rw = 8'hC6;
      paddr_t leaf_slot;
      mode = mode_in;
      root[0] = page_tables().new_root();
      root[1] = page_tables().new_root();

      // 4 KiB pages, valid ones first
      add("super", 64'h1000_0000, 48'h8001_0000, 0, super_rw);
      add("user", 64'h1000_1000, 48'h8001_1000, 0, user_rw);
      add("user next", 64'h1000_2000, 48'h8001_2000, 0, user_rw);
      add("pmp edges", 64'h1000_3000, 48'h8000_3000, 0, user_rw);
      add("global", 64'h1000_A000, 48'h8001_A000, 0, user_rw | 8'h20);
      add("per asid", 64'h1000_B000, 48'h8001_B000, 0, user_rw, 0, 48'h8001_C000);
      add("device", 64'h1000_F000, 48'h0100_0000, 0, user_rw, 0, 0, 1);
      add("2 MiB", 64'h0060_0000, 48'h8060_0000, 1, user_rw);
      add("1 GiB", 64'h1_0000_0000, 48'h1_0000_0000, 2, user_rw);
      if (mode == BSK_SATP_SV48) add("512 GiB", 64'h80_0000_0000, 48'h0, 3, user_rw);

      // Pages that fault on some or every access
      add("read only", 64'h1000_4000, 48'h8001_4000, 0, 8'h52, 1);
      add("no A", 64'h1000_5000, 48'h8001_5000, 0, 8'h96, 1);
      add("no D", 64'h1000_6000, 48'h8001_6000, 0, 8'h56, 1);
      add_hole("unmapped", 64'h1000_7000);

      // Add two neighbouring holes on request, so that a page-crossing access
      // faults at the walk in both of its pages
      if ($test$plusargs("cross_holes")) begin
        add_hole("unmapped pair low", 64'h1000_D000);
        add_hole("unmapped pair high", 64'h1000_E000);
      end
      // Add the pages of the split-fault test only in that test
      if ($test$plusargs("split_tval")) begin
        add_split_pages(SplitUserVa, 48'h807C_0000, user_rw);
        add_split_pages(SplitSuperVa, 48'h807D_0000, super_rw);
      end
      if ($test$plusargs("split_io")) begin
        add_split_io_pages(SplitIoUserVa, 48'h807E_0000, 48'h0210_0000, user_rw);
        add_split_io_pages(SplitIoSuperVa, 48'h807F_0000, 48'h0211_0000, super_rw);
      end

      // Add unmapped pages for the fault groups only in that test
      if ($test$plusargs("fault_group")) begin
        for (int page = 0; page < FaultGroupPages; page++)
        add_hole("fault group", FaultGroupPageVa + 64'(4096 * page));
      end
      add("execute only", 64'h1000_8000, 48'h8001_8000, 0, 8'hD8, 1);
      add("pte access fault", 64'h1000_9000, 48'h8001_9000, 0, user_rw, 1);
      add("outside PMP", 64'h1000_C000, 48'h2_0000_0000, 0, user_rw, 1);

      // Map a page into the PMA gap below cacheable memory only on request, so
      // that the page draws of the other translation tests stay as they were
      if ($test$plusargs("vm_pma_gap")) add("outside PMA", PmaGapVa, 48'h4000_0000, 0, user_rw, 1);

      // Map a good leaf whose walk the walker answers with the reserved code, on request
      if ($test$plusargs("vm_walk_reserved")) begin
        add("reserved walk answer", WalkReservedVa, 48'h8004_0000, 0, user_rw, 1);
        page_tables().add_reserved_answer(WalkReservedVa);
      end

      // Map more pages than the DTLB holds, also only on request
      if ($test$plusargs("vm_many_pages")) begin
        for (int page = 0; page < ExtraPages; page++)
        add("extra", ExtraPageVa + 64'(4096 * page), 48'h8078_0000 + 48'(4096 * page), 0, user_rw);
      end

      // Add the optional page sets
      if (split_kinds) add_split_kinds_pages(user_rw);
      if (spread_pages > 0) add_spread_pages(spread_pages, user_rw);
      add_raw("misaligned 1 GiB", 64'h1_4000_0000, 2, bsk_page_table::make_pte(
              48'h1_4000_1000, user_rw | 8'h01));
      leaf_slot = page_tables().leaf_slot(root[0], mode, 64'h1000_9000, 0, 0);
      page_tables().add_access_fault(leaf_slot, 8);
      leaf_slot = page_tables().leaf_slot(root[1], mode, 64'h1000_9000, 0, 0);
      page_tables().add_access_fault(leaf_slot, 8);

      build_contexts();
    endfunction

    function bsk_ctx new_ctx(string name, bit [1:0] priv, int asid_index);
      bsk_ctx ctx = new();
      ctx.name = name;
      ctx.priv = priv;
      ctx.satp = page_tables().make_satp(mode, 16'(asid_index + 1), root[asid_index]);

      // Tight regions in the page at 0x8000_3000, then a permissive TOR up to 8 GiB
      ctx.pmpaddr[0] = 54'(48'h8000_3000 >> 2) | 54'h7;
      ctx.pmpcfg[0] = PmpNapot | PmpR;
      ctx.pmpaddr[1] = 54'(48'h8000_3048 >> 2);
      ctx.pmpcfg[1] = PmpNa4;
      ctx.pmpaddr[2] = 54'(48'h8000_3100 >> 2);
      ctx.pmpaddr[3] = 54'(48'h8000_3180 >> 2);
      ctx.pmpcfg[3] = PmpTor | PmpX;
      ctx.pmpaddr[15] = 54'(48'h2_0000_0000 >> 2);
      ctx.pmpcfg[15] = PmpTor | PmpR | PmpW | PmpX;

      // Deny one device page in the split I/O test
      if ($test$plusargs("split_io")) begin
        ctx.pmpaddr[4] = 54'(IoDeniedPa >> 2) | 54'h1FF;
        ctx.pmpcfg[4]  = PmpNapot;
      end
      return ctx;
    endfunction

    function void build_contexts();
      bsk_ctx ctx;
      contexts.push_back(new_ctx("S asid 1", `BSK_PRIV_S, 0));
      contexts.push_back(new_ctx("U asid 1", `BSK_PRIV_U, 0));
      ctx = new_ctx("S asid 2 sum", `BSK_PRIV_S, 1);
      ctx.sum = 1;
      contexts.push_back(ctx);
      ctx = new_ctx("U asid 2 mxr", `BSK_PRIV_U, 1);
      ctx.mxr = 1;
      contexts.push_back(ctx);
      ctx = new_ctx("M mprv to S asid 1", `BSK_PRIV_M, 0);
      ctx.mprv = 1;
      ctx.mpp = `BSK_PRIV_S;
      ctx.sum = 1;
      contexts.push_back(ctx);
      ctx = new_ctx("S asid 2 sum mxr", `BSK_PRIV_S, 1);
      ctx.sum = 1;
      ctx.mxr = 1;
      contexts.push_back(ctx);

      // Add six more ASIDs over the same two roots on request
      if (ctx_more) begin
        for (int extra = 0; extra < 6; extra++) begin
          bit user = extra % 3 == 0;
          ctx = new_ctx($sformatf("%s asid %0d", user ? "U" : "S", 3 + extra),
                        user ? `BSK_PRIV_U : `BSK_PRIV_S, extra % 2);
          ctx.satp = page_tables().make_satp(mode, 16'(3 + extra), root[extra%2]);
          ctx.sum = !user;
          ctx.mxr = extra == 4;
          contexts.push_back(ctx);
        end
      end

      // Add contexts without translation for the split I/O test
      // Machine mode sees the denied device page only through a locked entry.
      if ($test$plusargs("split_io")) begin
        ctx = new_ctx("M bare split io", `BSK_PRIV_M, 0);
        ctx.satp = 0;
        ctx.pmpcfg[4] = 8'h80 | PmpNapot;
        contexts.push_back(ctx);
        ctx = new_ctx("S bare split io", `BSK_PRIV_S, 0);
        ctx.satp = 0;
        contexts.push_back(ctx);
        ctx = new_ctx("U bare split io", `BSK_PRIV_U, 0);
        ctx.satp = 0;
        contexts.push_back(ctx);
      end
    endfunction
  endclass

endpackage
