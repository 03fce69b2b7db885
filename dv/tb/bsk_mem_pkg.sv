// Testbench memory package

`include "bsk_defines.vh"

// Class members are not followed by Verilator between the models and the tests
// that use them, so most of them are reported as unused or undriven.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off DECLFILENAME */

package bsk_mem_pkg;

  typedef bit [7:0] byte_t;
  typedef bit [47:0] paddr_t;
  typedef bit [511:0] line_data_t;
  typedef bit [63:0] line_mask_t;

  typedef enum int {
    BSK_SRC_SETUP,
    BSK_SRC_AGENT,
    BSK_SRC_WRITEBACK,
    BSK_SRC_SNOOP_DATA,
    BSK_SRC_WRITE_NOSNOOP
  } bsk_src_e;

  // PTE flag bits
  localparam int BSK_PTE_V = 0;
  localparam int BSK_PTE_R = 1;
  localparam int BSK_PTE_W = 2;
  localparam int BSK_PTE_X = 3;
  localparam int BSK_PTE_U = 4;
  localparam int BSK_PTE_G = 5;
  localparam int BSK_PTE_A = 6;
  localparam int BSK_PTE_D = 7;

  localparam bit [3:0] BSK_SATP_BARE = 4'd0;
  localparam bit [3:0] BSK_SATP_SV39 = 4'd8;
  localparam bit [3:0] BSK_SATP_SV48 = 4'd9;

  // Random numbers
  // The models draw from their own xorshift generator so that their traffic
  // does not shift when another part of the testbench calls $urandom.
  class bsk_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      reseed(seed);
    endfunction

    function void reseed(bit [63:0] seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
    endfunction

    function bit [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int unsigned below(int unsigned bound);
      if (bound == 0) return 0;
      return int'(next() % 64'(bound));
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function bit chance_permille(int unsigned permille);
      return below(1000) < permille;
    endfunction
  endclass

  // Write report
  class bsk_mem_write;
    bsk_src_e src;
    paddr_t line;
    line_data_t data;
    line_mask_t mask;
    longint cycle;
    time stamp;
    int id;

    function string describe();
      return
          $sformatf("%s line %012h mask %016h cycle %0d id %0d", src.name(), line, mask, cycle, id);
    endfunction
  endclass

  virtual class bsk_mem_observer;
    pure virtual function void write_seen(bsk_mem_write write);
  endclass

  // Sparse physical memory
  class bsk_mem;
    byte_t bytes[paddr_t];
    bsk_mem_observer observers[$];
    bit log_writes;
    mailbox #(bsk_mem_write) write_log;
    longint cycle;

    function new();
      write_log = new();
    endfunction

    static function byte_t initial_byte(paddr_t addr);
      bit [63:0] x;
      x = {16'h0, addr} + 64'h9E37_79B9_7F4A_7C15;
      x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
      x = x ^ (x >> 31);
      return x[7:0];
    endfunction

    function byte_t read_byte(paddr_t addr);
      if (bytes.exists(addr)) return bytes[addr];
      return initial_byte(addr);
    endfunction

    function bit [63:0] read_dword(paddr_t addr);
      bit [63:0] value;
      for (int i = 0; i < 8; i++) value[8*i+:8] = read_byte(addr + paddr_t'(i));
      return value;
    endfunction

    function line_data_t read_line(paddr_t addr);
      line_data_t value;
      paddr_t line = {addr[47:6], 6'd0};
      for (int i = 0; i < 64; i++) value[8*i+:8] = read_byte(line + paddr_t'(i));
      return value;
    endfunction

    function void add_observer(bsk_mem_observer observer);
      observers.push_back(observer);
    endfunction

    // Write masked bytes of one line and report
    function void write_line(paddr_t addr, line_data_t data, line_mask_t mask, bsk_src_e src,
                             int id = -1);
      bsk_mem_write write;
      paddr_t line = {addr[47:6], 6'd0};
      if (mask == 0) return;
      for (int i = 0; i < 64; i++) if (mask[i]) bytes[line+paddr_t'(i)] = data[8*i+:8];

      write = new();
      write.src = src;
      write.line = line;
      write.data = data;
      write.mask = mask;
      write.cycle = cycle;
      write.stamp = $time;
      write.id = id;
      foreach (observers[i]) observers[i].write_seen(write);
      if (log_writes) void'(write_log.try_put(write));
    endfunction

    // Write up to 8 bytes, split at a line boundary
    function void write_dword(paddr_t addr, bit [63:0] data, bit [7:0] mask = 8'hff,
                              bsk_src_e src = BSK_SRC_SETUP, int id = -1);
      line_data_t line_data[2];
      line_mask_t line_mask[2];
      paddr_t line_addr[2];
      line_addr[0] = {addr[47:6], 6'd0};
      line_addr[1] = line_addr[0] + 64;
      line_data[0] = 0;
      line_data[1] = 0;
      line_mask[0] = 0;
      line_mask[1] = 0;
      for (int i = 0; i < 8; i++) begin
        int offset = int'(addr[5:0]) + i;
        int half = offset / 64;
        if (mask[i]) begin
          line_data[half][8*(offset%64)+:8] = data[8*i+:8];
          line_mask[half][offset%64] = 1'b1;
        end
      end
      write_line(line_addr[0], line_data[0], line_mask[0], src, id);
      write_line(line_addr[1], line_data[1], line_mask[1], src, id);
    endfunction

    function void write_byte(paddr_t addr, byte_t value, bsk_src_e src = BSK_SRC_SETUP);
      write_dword(addr, {56'd0, value}, 8'h01, src);
    endfunction
  endclass

  // Sv39 and Sv48 page tables
  class bsk_page_table;
    bsk_mem mem;
    paddr_t pool_base;
    paddr_t pool_size;
    paddr_t pool_next;
    paddr_t fault_base[$];
    paddr_t fault_size[$];
    bit [51:0] reserved_vpns[$];

    function new(bsk_mem mem_handle);
      mem = mem_handle;
      pool_base = 48'h0000_7000_0000;
      pool_size = 48'h0000_0100_0000;
      void'($value$plusargs("pt_pool_base=%h", pool_base));
      void'($value$plusargs("pt_pool_size=%h", pool_size));
      pool_next = pool_base;
    endfunction

    static function int levels_of(bit [3:0] mode);
      return (mode == BSK_SATP_SV48) ? 4 : 3;
    endfunction

    static function bit [8:0] index_of(bit [63:0] va, int level);
      return va[12+9*level+:9];
    endfunction

    static function bit [63:0] make_pte(paddr_t pa, bit [7:0] flags);
      return {10'd0, 8'd0, pa[47:12], 2'd0, flags};
    endfunction

    static function paddr_t pte_target(bit [63:0] pte);
      return {pte[45:10], 12'd0};
    endfunction

    function bit [63:0] make_satp(bit [3:0] mode, bit [15:0] asid, paddr_t root);
      return {mode, asid, 8'd0, root[47:12]};
    endfunction

    function paddr_t alloc_table();
      paddr_t table_addr = pool_next;
      if (pool_next + 4096 > pool_base + pool_size) $fatal(1, "page-table pool exhausted");
      pool_next += 4096;
      for (int i = 0; i < 64; i++)
      mem.write_line(table_addr + paddr_t'(64 * i), '0, '1, BSK_SRC_SETUP);
      return table_addr;
    endfunction

    function paddr_t new_root();
      return alloc_table();
    endfunction

    function void add_access_fault(paddr_t base, paddr_t size);
      fault_base.push_back(base);
      fault_size.push_back(size);
    endfunction

    // Answer the walks of one page with the reserved code, as a faulty walker would
    function void add_reserved_answer(bit [63:0] va);
      reserved_vpns.push_back(va[63:12]);
    endfunction

    function bit in_fault_range(paddr_t addr);
      foreach (fault_base[i])
      if (addr >= fault_base[i] && addr - fault_base[i] < fault_size[i]) return 1;
      return 0;
    endfunction

    // Find the PTE slot of va at level, building tables on the way
    function paddr_t leaf_slot(paddr_t root, bit [3:0] mode, bit [63:0] va, int level, bit create);
      paddr_t table_addr = root;
      for (int i = levels_of(mode) - 1; i > level; i--) begin
        paddr_t slot = table_addr + paddr_t'(index_of(va, i)) * 8;
        bit [63:0] pte = mem.read_dword(slot);
        if (!pte[BSK_PTE_V]) begin
          if (!create) return '1;
          pte = make_pte(alloc_table(), 8'h01);
          mem.write_dword(slot, pte);
        end else if (pte[BSK_PTE_R] || pte[BSK_PTE_X]) begin
          $fatal(1, "va %016h: leaf at level %0d is in the way of a level %0d mapping", va, i,
                 level);
        end
        table_addr = pte_target(pte);
      end
      return table_addr + paddr_t'(index_of(va, level)) * 8;
    endfunction

    function void map_pte(paddr_t root, bit [3:0] mode, bit [63:0] va, int level, bit [63:0] pte);
      if (level >= levels_of(mode)) $fatal(1, "level %0d does not exist in mode %0d", level, mode);
      mem.write_dword(leaf_slot(root, mode, va, level, 1), pte);
    endfunction

    function void map(paddr_t root, bit [3:0] mode, bit [63:0] va, paddr_t pa, int level,
                      bit [7:0] flags);
      paddr_t page_mask = (paddr_t'(1) << (12 + 9 * level)) - 1;
      if ((pa & page_mask) != 0)
        $fatal(1, "pa %012h is not aligned to a level %0d page", pa, level);
      map_pte(root, mode, va, level, make_pte(pa, flags | 8'h01));
    endfunction

    function void unmap(paddr_t root, bit [3:0] mode, bit [63:0] va, int level);
      paddr_t slot = leaf_slot(root, mode, va, level, 0);
      if (slot != '1) mem.write_dword(slot, 64'd0);
    endfunction

    // Walk as the core's walker does
    function void walk(bit [63:0] satp, bit [51:0] vpn, output bit [63:0] pte,
                       output bit [1:0] level, output bit [1:0] fault);
      bit [3:0] mode = satp[63:60];
      bit [63:0] va = {vpn, 12'd0};
      int top = levels_of(mode) - 1;
      int va_bits = 12 + 9 * (top + 1);
      paddr_t table_addr = {satp[35:0], 12'd0};
      pte   = 0;
      level = 0;
      fault = `BSK_WALK_PAGE_FAULT;
      if (mode != BSK_SATP_SV39 && mode != BSK_SATP_SV48) return;
      if ($signed(va << (64 - va_bits)) >>> (64 - va_bits) != $signed(va)) return;

      for (int i = top; i >= 0; i--) begin
        paddr_t slot = table_addr + paddr_t'(index_of(va, i)) * 8;
        bit [63:0] entry;
        if (in_fault_range(slot)) begin
          fault = `BSK_WALK_ACCESS_FAULT;
          return;
        end
        entry = mem.read_dword(slot);
        if (!entry[BSK_PTE_V] || (!entry[BSK_PTE_R] && entry[BSK_PTE_W]) || entry[63:54] != 0)
          return;
        if (entry[BSK_PTE_R] || entry[BSK_PTE_X]) begin
          bit [43:0] ppn = entry[53:10];
          if (i > 0 && (ppn & ((44'd1 << (9 * i)) - 1)) != 0) return;
          pte   = entry;
          level = 2'(i);
          fault = `BSK_WALK_OK;
          foreach (reserved_vpns[j]) if (reserved_vpns[j] == vpn) fault = `BSK_WALK_RESERVED;
          return;
        end
        table_addr = pte_target(entry);
      end
    endfunction
  endclass

  // Other-agent operation
  class bsk_agent_op;
    bit is_write;
    paddr_t line;
    line_data_t data;
    line_mask_t mask;
    bit directed;
  endclass

  // L2 request in flight
  class bsk_l2_request;
    bit [`BSK_CREQ_W-1:0] op;
    bit [`BSK_CL_ID_W-1:0] id;
    paddr_t addr;
    bit [1:0] size;
    bit [63:0] data;
    bit [7:0] mask;
    longint due;
    bit error;
  endclass

  // One message on the response channel
  class bsk_l2_beat;
    bit [`BSK_CRSP_W-1:0] op;
    bit [`BSK_CL_ID_W-1:0] id;
    bit beat;
    bit [`BSK_GRANT_W-1:0] state;
    bit [`BSK_BEAT_W-1:0] data;
    paddr_t line;
    bit last;
    bit writeback;
    bit tracked;
  endclass

  // Snoop waiting or outstanding
  class bsk_l2_snoop;
    bit [`BSK_CSNP_W-1:0] op;
    bit [`BSK_SNP_ID_W-1:0] id;
    paddr_t line;
    bit dirty_possible;
    longint shown;
    bsk_agent_op agent;
  endclass

  // L2 knobs and directed traffic
  class bsk_l2_config;
    int lat_min = 20;
    int lat_short = 40;
    int lat_max = 400;
    int lat_long_pct = 10;
    int wb_lat_max = 20;
    int creq_ready_pct = 80;
    int cwb_ready_pct = 80;
    int snoop_send_pct = 70;
    int grant_s = 0;
    int grant_m_pct = 25;
    paddr_t unc_base = 48'h0000_1000_0000;
    paddr_t unc_size = 48'h0000_1000_0000;
    int err_permille = 0;
    paddr_t err_base = 0;
    paddr_t err_size = 0;
    int agent_permille = 0;
    int agent_max = 4;
    int agent_write_pct = 70;
    bit [63:0] agent_avoid_sets = 0;
    int check_region = 1;
    int fatal = 1;
    int seed = 1;
    int withhold = 0;

    // Line requests to the slow range wait slow_lat cycles, and 100 more for
    // each 4 KiB page into the range
    paddr_t slow_base = 0;
    paddr_t slow_size = 0;
    int slow_lat = 600;

    // Share of line responses that an other-agent write of the same line
    // follows, so that its snoop comes right behind the last beat
    int fill_snoop_pct = 0;

    // A line request of chase_line waits up to chase_wait cycles past its
    // latency for a line request of another line of the same set, which is then
    // answered right behind it. The testbench names the line.
    int chase_wait = 0;
    bit chase_valid;
    paddr_t chase_line;
    int chase_pairs;
    int chase_alone;

    paddr_t agent_lines[$];
    bsk_agent_op directed_ops[$];

    // Counters kept by the model
    int errors;
    int requests;
    int snoops;
    int agent_writes;
    int agent_reads;
    int in_flight;
    int agents_active;
    int fill_snoops;

    // Oldest snoop not yet answered (shown is -1 when there is none) and the
    // responses held back behind it
    longint snoop_open_shown = -1;
    paddr_t snoop_open_line;
    int snoop_open_id;
    bit snoop_open_taken;
    int responses_held;
    longint withheld_cycles;
    longint withheld_longest;

    // Cycle of the last Writeback of each line
    longint writeback_seen[paddr_t];

    // SC ownership errors
    // With sc_error set, the ReadUnique or CleanUnique of the line of an SC
    // that is performed at the commit point is answered with Error, once per
    // line. The testbench names that line in sc_line while sc_armed is set,
    // and reads the lines answered so from sc_errored.
    int sc_error = 0;
    bit sc_armed;
    paddr_t sc_line;
    bit sc_line_done[paddr_t];
    paddr_t sc_errored[$];
    int sc_errors;

    // Cycle of the last beat of the last line answer of each line
    longint line_answered[paddr_t];

    function void load_plusargs();
      void'($value$plusargs("l2_lat_min=%d", lat_min));
      void'($value$plusargs("l2_lat_short=%d", lat_short));
      void'($value$plusargs("l2_lat_max=%d", lat_max));
      void'($value$plusargs("l2_lat_long_pct=%d", lat_long_pct));
      void'($value$plusargs("l2_wb_lat_max=%d", wb_lat_max));
      void'($value$plusargs("l2_creq_ready_pct=%d", creq_ready_pct));
      void'($value$plusargs("l2_cwb_ready_pct=%d", cwb_ready_pct));
      void'($value$plusargs("l2_snoop_send_pct=%d", snoop_send_pct));
      void'($value$plusargs("l2_grant_s=%d", grant_s));
      void'($value$plusargs("l2_grant_m_pct=%d", grant_m_pct));
      void'($value$plusargs("l2_unc_base=%h", unc_base));
      void'($value$plusargs("l2_unc_size=%h", unc_size));
      void'($value$plusargs("l2_err_permille=%d", err_permille));
      void'($value$plusargs("l2_err_base=%h", err_base));
      void'($value$plusargs("l2_err_size=%h", err_size));
      void'($value$plusargs("l2_agent_permille=%d", agent_permille));
      void'($value$plusargs("l2_agent_max=%d", agent_max));
      void'($value$plusargs("l2_agent_write_pct=%d", agent_write_pct));
      void'($value$plusargs("l2_check_region=%d", check_region));
      void'($value$plusargs("l2_fatal=%d", fatal));
      void'($value$plusargs("l2_seed=%d", seed));
      void'($value$plusargs("l2_slow_base=%h", slow_base));
      void'($value$plusargs("l2_slow_size=%h", slow_size));
      void'($value$plusargs("l2_slow_lat=%d", slow_lat));
      void'($value$plusargs("l2_fill_snoop_pct=%d", fill_snoop_pct));
      void'($value$plusargs("l2_chase_wait=%d", chase_wait));
      if ($test$plusargs("l2_sc_error")) sc_error = 1;
      if ($test$plusargs("l2_withhold")) withhold = 1;
    endfunction

    function bit is_uncached(paddr_t addr);
      return addr >= unc_base && addr - unc_base < unc_size;
    endfunction

    function int slow_latency(paddr_t addr);
      if (slow_size == 0 || addr < slow_base || addr - slow_base >= slow_size) return -1;
      return slow_lat + 100 * int'((addr - slow_base) >> 12);
    endfunction

    function bit is_error_addr(paddr_t addr);
      return err_size != 0 && addr >= err_base && addr - err_base < err_size;
    endfunction

    function void agent_write(paddr_t addr, bit [63:0] data, bit [7:0] mask = 8'hff);
      bsk_agent_op op = new();
      int offset = int'({addr[5:3], 3'd0});
      op.is_write = 1;
      op.line = {addr[47:6], 6'd0};
      op.data = line_data_t'(data) << (8 * offset);
      op.mask = line_mask_t'(mask) << offset;
      op.directed = 1;
      directed_ops.push_back(op);
    endfunction

    function void agent_read(paddr_t addr);
      bsk_agent_op op = new();
      op.is_write = 0;
      op.line = {addr[47:6], 6'd0};
      op.directed = 1;
      directed_ops.push_back(op);
    endfunction
  endclass

  // Walker knobs
  class bsk_walker_config;
    int lat_min = 2;
    int lat_max = 30;
    int ready_pct = 70;
    int fatal = 1;
    int seed = 2;

    // Stale mode: the PTE is read at the request, and a walk taken while
    // hold_armed is set replies only after a flush has been reported or satp
    // has changed, or after hold_max cycles
    int stale = 0;
    int hold_max = 5000;
    bit hold_armed;
    int flushes;

    // Hold a share of the walks, each for up to hold_max cycles, without
    // reading the PTE early
    int hold_pct = 0;

    // Reply timing as the core model sees it at the falling edge: a reply
    // shown now, one due at the next edge, and one shown in the cycle before
    bit reply_shown;
    bit reply_next;
    bit reply_before;
    bit busy;

    int errors;
    int walks;
    int held_walks;
    int released_by_flush;
    int released_by_satp;
    int released_by_limit;
    int stale_replies;
    bit [51:0] last_vpn;

    function void load_plusargs();
      void'($value$plusargs("walk_lat_min=%d", lat_min));
      void'($value$plusargs("walk_lat_max=%d", lat_max));
      void'($value$plusargs("walk_ready_pct=%d", ready_pct));
      void'($value$plusargs("walk_fatal=%d", fatal));
      void'($value$plusargs("walk_seed=%d", seed));
      if ($test$plusargs("walk_stale")) stale = 1;
      if ($test$plusargs("walk_hold_all")) hold_armed = 1;
      void'($value$plusargs("walk_hold_max=%d", hold_max));
      void'($value$plusargs("walk_hold_pct=%d", hold_pct));
    endfunction
  endclass

  // Shared objects
  bsk_mem shared_mem_handle;
  bsk_page_table page_tables_handle;
  bsk_l2_config l2_config_handle;
  bsk_walker_config walker_config_handle;

  function automatic bsk_mem shared_mem();
    if (shared_mem_handle == null) shared_mem_handle = new();
    return shared_mem_handle;
  endfunction

  function automatic bsk_page_table page_tables();
    if (page_tables_handle == null) page_tables_handle = new(shared_mem());
    return page_tables_handle;
  endfunction

  function automatic bsk_l2_config l2_config();
    if (l2_config_handle == null) begin
      l2_config_handle = new();
      l2_config_handle.load_plusargs();
    end
    return l2_config_handle;
  endfunction

  function automatic bsk_walker_config walker_config();
    if (walker_config_handle == null) begin
      walker_config_handle = new();
      walker_config_handle.load_plusargs();
    end
    return walker_config_handle;
  endfunction

endpackage

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on DECLFILENAME */
