// Walker model and memory testbench

`include "bsk_defines.vh"

/* verilator lint_off BLKSEQ */

module tb_walker_model;
  import bsk_mem_pkg::*;

  localparam int RandomWalks = 300;
  localparam int ReplyTimeout = 200;
  localparam longint Watchdog = 200000;
  localparam bit [7:0] FlagsRwx = 8'hcf;
  localparam bit [7:0] FlagsUser = 8'h53;

  logic clk;
  logic rst_n;
  logic [63:0] s_satp;
  logic m_walk_valid;
  logic m_walk_ready;
  logic [`BSK_VPN_W-1:0] m_walk_vpn;
  logic [`BSK_ASID_W-1:0] m_walk_asid;
  logic s_walkr_valid;
  logic [63:0] s_walkr_pte;
  logic [1:0] s_walkr_level;
  logic [1:0] s_walkr_fault;

  bsk_walker_model u_walker (
      .clk(clk),
      .rst_n(rst_n),
      .s_satp(s_satp),
      .m_walk_valid(m_walk_valid),
      .m_walk_ready(m_walk_ready),
      .m_walk_vpn(m_walk_vpn),
      .m_walk_asid(m_walk_asid),
      .s_walkr_valid(s_walkr_valid),
      .s_walkr_pte(s_walkr_pte),
      .s_walkr_level(s_walkr_level),
      .s_walkr_fault(s_walkr_fault)
  );

  bsk_cluster_sva u_sva (
      .clk(clk),
      .rst_n(rst_n),
      .m_creq_valid(1'b0),
      .m_creq_ready(1'b0),
      .m_creq_op('0),
      .m_creq_id('0),
      .m_creq_addr('0),
      .m_creq_size('0),
      .m_creq_data('0),
      .m_creq_mask('0),
      .s_cresp_valid(1'b0),
      .s_cresp_op('0),
      .s_cresp_id('0),
      .s_cresp_beat(1'b0),
      .s_cresp_state('0),
      .s_csnp_valid(1'b0),
      .s_csnp_ready(1'b0),
      .s_csnp_op('0),
      .s_csnp_id('0),
      .s_csnp_addr('0),
      .m_cwb_valid(1'b0),
      .m_cwb_ready(1'b0),
      .m_cwb_op('0),
      .m_cwb_id('0),
      .m_cwb_addr('0),
      .m_cwb_beat(1'b0),
      .m_cwb_data('0),
      .m_walk_valid(m_walk_valid),
      .m_walk_ready(m_walk_ready),
      .m_walk_vpn(m_walk_vpn),
      .m_walk_asid(m_walk_asid),
      .s_walkr_valid(s_walkr_valid)
  );

  // One expected translation
  typedef struct {
    bit [63:0] satp;
    bit [63:0] va;
    bit [63:0] pte;
    bit [1:0] level;
    bit [1:0] fault;
    string name;
  } walk_case_t;

  bsk_mem mem;
  bsk_page_table tables;
  bsk_walker_config cfg;
  /* verilator lint_off PROCASSINIT */
  longint cycle = 0;
  /* verilator lint_on PROCASSINIT */
  walk_case_t cases[$];
  int walks_done;

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog expired");
  end

  function automatic void fail(string message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endfunction

  // Build a leaf PTE in the RISC-V layout
  function automatic bit [63:0] leaf(bit [47:0] pa, bit [7:0] flags);
    return ((64'(pa) >> 12) << 10) | 64'(flags) | 64'd1;
  endfunction

  function automatic void expect_ok(bit [63:0] satp, bit [63:0] va, bit [47:0] pa, bit [1:0] level,
                                    bit [7:0] flags, string name);
    walk_case_t entry;
    entry.satp = satp;
    entry.va = va;
    entry.pte = leaf(pa, flags);
    entry.level = level;
    entry.fault = `BSK_WALK_OK;
    entry.name = name;
    cases.push_back(entry);
  endfunction

  function automatic void expect_fault(bit [63:0] satp, bit [63:0] va, bit [1:0] fault,
                                       string name);
    walk_case_t entry;
    entry.satp = satp;
    entry.va = va;
    entry.pte = 0;
    entry.level = 0;
    entry.fault = fault;
    entry.name = name;
    cases.push_back(entry);
  endfunction

  // Send one walk and check the reply
  task automatic run_walk(walk_case_t entry, bit change_satp = 0);
    int waited = 0;
    s_satp <= entry.satp;
    m_walk_valid <= 1;
    m_walk_vpn <= entry.va[63:12];
    m_walk_asid <= entry.satp[59:44];
    @(posedge clk);
    while (!m_walk_ready) @(posedge clk);
    m_walk_valid <= 0;
    if (change_satp) s_satp <= 64'd0;

    @(posedge clk);
    while (!s_walkr_valid) begin
      @(posedge clk);
      waited++;
      if (waited > ReplyTimeout) fail($sformatf("%s: no walk reply", entry.name));
    end
    if (s_walkr_fault != entry.fault || s_walkr_pte != entry.pte || s_walkr_level != entry.level)
      fail($sformatf(
           "%s: reply fault %0d level %0d pte %016h, expected fault %0d level %0d pte %016h",
           entry.name,
           s_walkr_fault,
           s_walkr_level,
           s_walkr_pte,
           entry.fault,
           entry.level,
           entry.pte
           ));
    walks_done++;
  endtask

  task automatic case_memory();
    bsk_mem_write write;
    bit [47:0] addr = 48'h0000_2000_003d;
    $display("case: memory initial pattern, dword writes across a line, write reports");
    if (mem.read_byte(addr) != bsk_mem::initial_byte(addr)) fail("initial byte");
    if (bsk_mem::initial_byte(
            addr
        ) == bsk_mem::initial_byte(
            addr + 1
        ) && bsk_mem::initial_byte(
            addr + 1
        ) == bsk_mem::initial_byte(
            addr + 2
        ))
      fail("initial pattern is flat");
    mem.log_writes = 1;
    mem.write_dword(addr, 64'h8877_6655_4433_2211, 8'hbf);
    if (mem.read_byte(addr) != 8'h11 || mem.read_byte(addr + 2) != 8'h33) fail("first line bytes");
    if (mem.read_byte(addr + 3) != 8'h44 || mem.read_byte(addr + 7) != 8'h88)
      fail("second line bytes");
    if (mem.read_byte(addr + 6) != bsk_mem::initial_byte(addr + 6)) fail("masked byte written");
    if (mem.write_log.num() != 2) fail("a write across a line must give two reports");
    void'(mem.write_log.try_get(write));
    if (write.line != 48'h0000_2000_0000 || write.mask != 64'he000_0000_0000_0000)
      fail($sformatf("first report %s", write.describe()));
    void'(mem.write_log.try_get(write));
    if (write.line != 48'h0000_2000_0040 || write.mask != 64'h0000_0000_0000_0017)
      fail($sformatf("second report %s", write.describe()));
    mem.log_writes = 0;
    if (mem.read_dword(addr) != {8'h88, bsk_mem::initial_byte(addr + 6), 48'h6655_4433_2211})
      fail("read_dword across a line");
  endtask

  task automatic build_tables();
    bit [47:0] root39 = tables.new_root();
    bit [47:0] root48 = tables.new_root();
    bit [47:0] root_blocked = tables.new_root();
    bit [63:0] satp39 = tables.make_satp(BSK_SATP_SV39, 16'h0005, root39);
    bit [63:0] satp48 = tables.make_satp(BSK_SATP_SV48, 16'h0009, root48);
    bit [63:0] satp_blocked = tables.make_satp(BSK_SATP_SV39, 16'h0003, root_blocked);
    if (satp39 != {4'd8, 16'h0005, 8'd0, root39[47:12]}) fail("make_satp");

    // Sv39 leaves of every size
    tables.map(root39, BSK_SATP_SV39, 64'h0000_0000_0040_1000, 48'h0000_8010_2000, 0, FlagsRwx);
    expect_ok(satp39, 64'h0000_0000_0040_1abc, 48'h0000_8010_2000, 0, FlagsRwx, "sv39 4k");
    tables.map(root39, BSK_SATP_SV39, 64'h0000_0000_4020_0000, 48'h0000_8040_0000, 1, FlagsUser);
    expect_ok(satp39, 64'h0000_0000_4032_3456, 48'h0000_8040_0000, 1, FlagsUser, "sv39 2m");
    tables.map(root39, BSK_SATP_SV39, 64'h0000_0000_8000_0000, 48'h0000_c000_0000, 2, FlagsRwx);
    expect_ok(satp39, 64'h0000_0000_bfff_f000, 48'h0000_c000_0000, 2, FlagsRwx, "sv39 1g");
    tables.map(root39, BSK_SATP_SV39, 64'hffff_ffff_ffff_f000, 48'h0000_8000_5000, 0, FlagsRwx);
    expect_ok(satp39, 64'hffff_ffff_ffff_f008, 48'h0000_8000_5000, 0, FlagsRwx, "sv39 top page");
    expect_fault(satp39, 64'h0000_0080_0000_0000, `BSK_WALK_PAGE_FAULT, "sv39 not canonical");
    expect_fault(satp39, 64'h0000_0000_0040_2000, `BSK_WALK_PAGE_FAULT, "sv39 unmapped 4k");
    expect_fault(satp39, 64'h0000_0001_0000_0000, `BSK_WALK_PAGE_FAULT, "sv39 unmapped 1g");

    // Bad leaves
    tables.map_pte(root39, BSK_SATP_SV39, 64'h0000_0000_0040_3000, 0, leaf(48'h0000_8000_6000, 8'hce
                   ) & ~64'd1);
    expect_fault(satp39, 64'h0000_0000_0040_3000, `BSK_WALK_PAGE_FAULT, "leaf with V clear");
    tables.map_pte(root39, BSK_SATP_SV39, 64'h0000_0000_0040_4000, 0, leaf(48'h0000_8000_7000, 8'hc5
                   ));
    expect_fault(satp39, 64'h0000_0000_0040_4000, `BSK_WALK_PAGE_FAULT, "leaf with W and no R");
    tables.map_pte(root39, BSK_SATP_SV39, 64'h0000_0000_0040_5000, 0, leaf(
                   48'h0000_8000_8000, FlagsRwx) | (64'd1 << 60));
    expect_fault(satp39, 64'h0000_0000_0040_5000, `BSK_WALK_PAGE_FAULT, "reserved bit set");
    tables.map_pte(root39, BSK_SATP_SV39, 64'h0000_0000_4060_0000, 1, leaf(
                   48'h0000_8060_1000, FlagsRwx));
    expect_fault(satp39, 64'h0000_0000_4060_0000, `BSK_WALK_PAGE_FAULT, "misaligned 2m leaf");
    tables.map_pte(root39, BSK_SATP_SV39, 64'h0000_0000_0040_6000, 0, leaf(48'h0000_8000_9000, 8'h00
                   ));
    expect_fault(satp39, 64'h0000_0000_0040_6000, `BSK_WALK_PAGE_FAULT, "pointer at level 0");

    // Sv48 leaves of every size
    tables.map(root48, BSK_SATP_SV48, 64'h0000_0000_0040_1000, 48'h0000_9000_1000, 0, FlagsUser);
    expect_ok(satp48, 64'h0000_0000_0040_1ff8, 48'h0000_9000_1000, 0, FlagsUser, "sv48 4k");
    tables.map(root48, BSK_SATP_SV48, 64'h0000_0000_0060_0000, 48'h0000_9020_0000, 1, FlagsRwx);
    expect_ok(satp48, 64'h0000_0000_0060_0000, 48'h0000_9020_0000, 1, FlagsRwx, "sv48 2m");
    tables.map(root48, BSK_SATP_SV48, 64'h0000_0001_0000_0000, 48'h0000_4000_0000, 2, FlagsRwx);
    expect_ok(satp48, 64'h0000_0001_2345_6000, 48'h0000_4000_0000, 2, FlagsRwx, "sv48 1g");
    tables.map(root48, BSK_SATP_SV48, 64'h0000_0100_0000_0000, 48'h0080_0000_0000, 3, FlagsRwx);
    expect_ok(satp48, 64'h0000_017f_ffff_f000, 48'h0080_0000_0000, 3, FlagsRwx, "sv48 512g");
    tables.map(root48, BSK_SATP_SV48, 64'hffff_8000_0000_0000, 48'h0000_9000_3000, 0, FlagsRwx);
    expect_ok(satp48, 64'hffff_8000_0000_0000, 48'h0000_9000_3000, 0, FlagsRwx, "sv48 low half");
    expect_fault(satp48, 64'h0001_0000_0000_0000, `BSK_WALK_PAGE_FAULT, "sv48 not canonical");
    expect_fault(satp48, 64'h0000_0000_0040_2000, `BSK_WALK_PAGE_FAULT, "sv48 unmapped");

    // The same VA under two roots
    expect_fault(satp39, 64'h0000_0000_0060_0000, `BSK_WALK_PAGE_FAULT, "sv48 page under sv39");

    // Access fault on the table and a Bare satp
    tables.map(root_blocked, BSK_SATP_SV39, 64'h0000_0000_0040_1000, 48'h0000_8010_2000, 0,
               FlagsRwx);
    tables.add_access_fault(root_blocked, 48'h1000);
    expect_fault(satp_blocked, 64'h0000_0000_0040_1000, `BSK_WALK_ACCESS_FAULT,
                 "access fault on the root table");
    expect_fault({4'd0, 16'h0005, 44'd0}, 64'h0000_0000_0040_1000, `BSK_WALK_PAGE_FAULT,
                 "bare satp");
  endtask

  task automatic case_reset();
    walk_case_t entry = cases[0];
    int waited = 0;
    $display("case: reset during a walk, walk in the first cycle after reset");
    cfg.lat_min   = 40;
    cfg.lat_max   = 40;
    cfg.ready_pct = 100;
    s_satp <= entry.satp;
    m_walk_valid <= 1;
    m_walk_vpn <= entry.va[63:12];
    m_walk_asid <= entry.satp[59:44];
    @(posedge clk);
    while (!m_walk_ready) @(posedge clk);
    m_walk_valid <= 0;
    repeat (10) @(posedge clk);
    rst_n <= 0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    while (waited < 100) begin
      @(posedge clk);
      waited++;
      if (s_walkr_valid) fail("walk reply after reset");
    end
    cfg.lat_min   = 2;
    cfg.lat_max   = 30;
    cfg.ready_pct = 70;
    run_walk(entry);
  endtask

  initial begin
    mem = shared_mem();
    tables = page_tables();
    cfg = walker_config();
    rst_n = 0;
    m_walk_valid = 0;
    s_satp = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);

    case_memory();
    build_tables();

    $display("case: %0d directed walks", cases.size());
    foreach (cases[i]) run_walk(cases[i]);

    $display("case: satp changes after the request is taken");
    run_walk(cases[0], 1);
    run_walk(cases[cases.size()-3], 1);

    case_reset();

    $display("case: %0d random walks with backpressure", RandomWalks);
    cfg.ready_pct = 30;
    for (int i = 0; i < RandomWalks; i++) begin
      run_walk(cases[$urandom_range(cases.size()-1)]);
      if (i % 100 == 99) $display("  %0d walks done", i + 1);
    end

    if (cfg.errors != 0) fail($sformatf("%0d protocol errors", cfg.errors));
    $display("%0d walks in %0d cycles", walks_done, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule

/* verilator lint_on BLKSEQ */
