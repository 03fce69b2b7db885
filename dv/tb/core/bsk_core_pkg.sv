// Core model

`include "bsk_defines.vh"

// Lint follows neither class members nor virtual-interface signals across
// packages, so it reports them as unused or undriven.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
// Several classes share one package file
/* verilator lint_off DECLFILENAME */

package bsk_core_pkg;

  import bsk_tb_pkg::*;
  import bsk_vm_pkg::*;
  import bsk_ref_pkg::*;

  typedef class bsk_atomic_gen;
  typedef class bsk_atomic_core;
  typedef class bsk_core_model;

  // Lines the dirty miss stream writes before its loads, one per way and set
  localparam int DirtyLines = 512;

  // Operations of one checkpoint fill burst, 192 of them loads
  localparam int FillBurstOps = 256;

  // Region of the locked read-only PMP entry of the atomics fault mix
  localparam logic [63:0] ReadOnlyBase = 64'h8006_0000;

  `include "dv/tb/core/bsk_spike_trace.svh"

  // Live checkpoint as the core sees it
  class bsk_ckpt;
    logic [3:0] id;
    lqp_t mark_lq;
    ssn_t mark_ssn;
    int mark_prog;
    longint mark_dseq;
    bit wrong_path;
    int lq_count;
    int sq_count;
    bit ctx_switch;
    int ctx_to;
  endclass

  // Group accepted in one cycle, kept for its prediction
  class bsk_disp_group;
    longint   cycle;
    bsk_tb_op slots [3];
  endclass

  // Program source: correct path and junk for wrong paths
  class bsk_program;
    bsk_tb_knobs knobs;
    bsk_tb_op ops[$];
    logic [47:0] hot_lines[$];
    logic [47:0] stream_base[3];
    int stream_pos[3];

    // Translation contexts, 0 is machine mode without translation
    bsk_vm_space space;
    bsk_ctx contexts[$];
    int gen_ctx;
    int wrong_ctx;
    int active_ctx;
    int no_switch_prog = -1;
    int vm_phase_left;
    int unc_first_prog;
    int fill_last_prog;
    bsk_atomic_gen atomics;
    bsk_spike_program spike;
    bit extra_pages_drawn[bit [63:0]];
    int spread_pct = 50;

    function new(bsk_tb_knobs knobs_in);
      bsk_ctx machine = new();
      string  spike_dir;
      knobs = knobs_in;
      // A locked PMP region without W, which machine mode cannot write either
      if (knobs.atomic_fault_pct != 0) begin
        machine.pmpcfg[0]  = 8'h99;
        machine.pmpaddr[0] = 54'((ReadOnlyBase >> 2) | 64'h1FF);
      end
      contexts.push_back(machine);
      gen_ctx = 0;
      if (knobs.vm_mode != 0) begin
        space = new();
        space.split_kinds = knobs.name == "vm_split_kinds";
        space.ctx_more = $test$plusargs("vm_ctx_more");
        void'($value$plusargs("vm_spread=%d", space.spread_pages));
        void'($value$plusargs("vm_spread_pct=%d", spread_pct));
        space.build(knobs.vm_mode);
        foreach (space.contexts[i]) contexts.push_back(space.contexts[i]);
      end
      for (int i = 0; i < int'(knobs.pool_lines); i++) begin
        hot_lines.push_back(knobs.region_base + 48'(64 * $urandom_range(knobs.region_lines - 1)));
      end
      for (int s = 0; s < 3; s++) begin
        stream_base[s] = knobs.region_base + 48'(s * 8192 + 8 * $urandom_range(511));
        stream_pos[s]  = 0;
      end
      if (knobs.name == "cross_store") begin
        add_cross_stores();
        knobs.ops = ops.size();
      end
      if (knobs.name == "mshr_full" || knobs.name == "reset_busy") add_mshr_misses();
      if (knobs.name == "wbb_full") add_set_evictions();
      if (knobs.name == "s1_cross") add_s1_case();
      if (knobs.amo_pct + knobs.lrsc_pct + knobs.unc_load_pct + knobs.sfence_pct != 0 ||
          knobs.irq_rollbacks || knobs.perf_rollback_pct != 0 || knobs.contend_gap != 0)
        atomics = new(this);
      case (knobs.name)
        "sc_stolen", "lrsc_contend", "amo_snoop", "uc_error", "amo_miss_sbfull", "amo_fwd",
            "sfence_walk", "sfence_stale", "amo_error", "snoop_hold", "mshr_full_device",
            "sc_error", "vm_fault_group":
        atomics = new(this);
        default: ;
      endcase
      if (atomics != null) begin
        case (knobs.name)
          "sc_stolen": atomics.build_sc_stolen();
          "lrsc_contend": atomics.build_lrsc_contend();
          "amo_snoop": atomics.build_amo_snoop();
          "uc_irq": atomics.build_uc_irq();
          "uc_error": atomics.build_uc_error();
          "amo_miss_sbfull": atomics.build_amo_miss_sbfull();
          "amo_fwd": atomics.build_amo_fwd();
          "uc_rollback": atomics.build_uc_rollback();
          "sfence_walk": atomics.build_sfence_walk();
          "sfence_stale": atomics.build_sfence_stale();
          "amo_error": atomics.build_amo_error();
          "snoop_hold": atomics.build_snoop_hold();
          "mshr_full_device": atomics.build_mshr_full_device();
          "sc_error": atomics.build_sc_error();
          "vm_fault_group":
          if ($test$plusargs("sta_hang")) atomics.build_sta_hang();
          else if ($test$plusargs("split_tval")) atomics.build_split_tval();
          else if ($test$plusargs("split_io")) atomics.build_split_io();
          else atomics.build_fault_group();
          default: ;
        endcase
      end
      if ($value$plusargs("spike=%s", spike_dir)) begin
        spike = new(spike_dir);
        spike.fill_program(this);
      end
      if (knobs.directed && knobs.name != "cross_store") knobs.ops = ops.size();
    endfunction

    // Expected translation and fault of an operation
    function void classify(bsk_tb_op op);
      bsk_access result;
      op.ctx = active_ctx;
      foreach (op.byte_pa[i]) op.byte_pa[i] = 0;
      if (op.is_fence()) return;
      result = check_access(contexts[op.ctx], op.va, op.bytes(), op.is_store());
      foreach (op.byte_pa[i]) op.byte_pa[i] = result.byte_pa[i];
      op.fault = result.fault;
      op.cause = result.cause;
      op.tval = result.tval;
      op.tval_alt = result.tval_alt;
      op.uncached = result.uncached && !result.fault;
      op.bus_error = 0;
      if (!op.fault && knobs.err_load_pct + knobs.err_store_pct != 0 &&
          op.byte_pa[0][47:13] == knobs.err_base[47:13]) begin
        if (op.is_store()) op.bus_error = 1;
        else begin
          op.fault = 1;
          op.cause = `BSK_CAUSE_LD_ACCESS;
        end
      end
    endfunction

    // Address in the translated test space. Draw until the access faults or not, as
    // asked, under the context of the generator.
    function logic [63:0] vm_va(int bytes, bit store);
      bit faulting = $urandom_range(99) < knobs.fault_pct;
      logic [63:0] va = 0;
      for (int attempt = 0; attempt < 40; attempt++) begin
        bsk_access result;
        va = vm_page_va(bytes, store);
        result = check_access(contexts[active_ctx], va, bytes, store);
        if (result.fault == faulting && !(result.uncached && !store)) return va;
      end
      return va;
    endfunction

    function logic [63:0] vm_page_va(int bytes, bit store);
      bsk_vm_page page;
      logic [63:0] offset;
      // Cross from a page that walks or faults into the page above it, on request
      if (bytes > 1 && $test$plusargs("cross_first") && $urandom_range(2) == 0) begin
        logic [63:0] first_pages[4] = '{
            64'h1000_1000,
            64'h1000_5000,
            64'h1000_7000,
            64'h1000_9000
        };
        int start = 4097 - bytes + int'($urandom_range(bytes - 2));
        return first_pages[$urandom_range(3)] + 64'(start);
      end

      // Cross between two neighbours of the split-kinds row
      if (space.split_kinds && bytes > 1 && $urandom_range(99) < 40) begin
        int first = $urandom_range(SplitKindsPages - 2);
        int start = 4097 - bytes + int'($urandom_range(bytes - 2));
        return space.kinds_pages[first].va + 64'(start);
      end

      // Take one of the spread pages, or one of the others
      if (space.spread.size() > 0 && $urandom_range(99) < spread_pct)
        page = space.spread[$urandom_range(space.spread.size()-1)];
      else page = space.pages[$urandom_range(space.pages.size()-1)];
      if (page.store_only && !store) page = space.pages[0];
      if (page.name == "extra") extra_pages_drawn[page.va] = 1'b1;

      // Page crossing, then hot lines of the page
      if (bytes > 1 && page.level == 0 && !page.store_only && $urandom_range(
              99
          ) < knobs.cross_page_pct) begin
        int start = 4097 - bytes + int'($urandom_range(bytes - 2));
        return page.va + 64'(start);
      end
      if (page.name == "pmp edges") begin
        int edges[6] = '{'h38, 'h48, 'h100, 'h180, 'h40, 'hF8};
        int start = edges[$urandom_range(5)] + int'($urandom_range(15)) - 8;
        offset = 64'(start);
      end else begin
        int lines[5] = '{0, 1, 2, 5, 63};
        offset = 64'(64 * lines[$urandom_range(4)]);
        if (page.level > 0) offset += 64'(4096 * $urandom_range(3) + (1 << (11 + 9 * page.level)));
        offset += 64'(8 * $urandom_range(3));
      end

      // Misalign every device store only on request, so that the draws of the
      // other translation tests stay as they were
      if (page.store_only && $test$plusargs("vm_device_misalign"))
        offset += 64'(1 + $urandom_range(6));
      else if (page.store_only || $urandom_range(99) >= knobs.misalign_pct)
        offset = offset & ~64'(bytes - 1);
      return page.va + offset;
    endfunction

    // Drop the program from a trapped operation on and continue on a new path
    function void truncate(int prog, int ctx);
      bsk_tb_op dropped[$];
      while (ops.size() > prog) dropped.push_front(ops.pop_back());
      if (atomics != null) begin
        atomics.requeue(dropped);
        if (knobs.directed && dropped.size() > 0) knobs.ops--;
      end
      gen_ctx = ctx;
      no_switch_prog = prog;

      // Requeued operations go on in the context of the last one generated
      if (atomics != null && dropped.size() > 1) gen_ctx = dropped[dropped.size()-1].ctx;
    endfunction

    // Count device writes from the first operation after the last reset
    function void restart_device_count();
      unc_first_prog = ops.size();
    endfunction

    // Device writes of the program ahead of an operation, since the last reset
    function int device_writes_before(int prog);
      int count = 0;
      for (int i = unc_first_prog; i < prog; i++)
      count += int'(ops[i].uncached && ops[i].is_store() && !ops[i].fault);
      return count;
    endfunction

    // Line of one of the crowded sets, 4 KiB apart within a set
    function logic [47:0] crowded_line();
      return knobs.region_base + 48'(64 * $urandom_range(knobs.pool_sets - 1)) +
          48'(4096 * $urandom_range(knobs.crowd_lines - 1));
    endfunction

    function logic [63:0] random_va(int bytes);
      logic [47:0] line;
      int offset;
      if (knobs.pool_sets != 0 && $urandom_range(99) < knobs.crowd_pct) line = crowded_line();
      else if ($urandom_range(99) < knobs.hot_pct) line = hot_lines[$urandom_range(hot_lines.size()-1)];
      else line = knobs.region_base + 48'(64 * $urandom_range(knobs.region_lines - 1));

      if (bytes > 1 && $urandom_range(99) < knobs.cross_page_pct) begin
        line   = {line[47:12], 12'hFC0};
        offset = 64 - bytes + 1 + $urandom_range(bytes - 2);
      end else if ($urandom_range(99) < knobs.misalign_pct) begin
        offset = $urandom_range(63);
      end else begin
        offset = bytes * $urandom_range(64 / bytes - 1);
        // Crowd accesses into a few granules so that stores and loads alias
        if ($urandom_range(99) < knobs.hot_pct) offset = (offset & 'h18) | (offset & (bytes - 1));
      end
      return {16'd0, line} + 64'(offset);
    endfunction

    // Fill in address, immediate and data of an operation
    function void fill(bsk_tb_op op, bit store, int size, logic [63:0] va);
      int imm_value = $urandom_range(4095) - 2048;
      op.op   = store ? `BSK_OP_STORE : `BSK_OP_LOAD;
      op.size = 2'(size);
      op.sign = store ? 1'b0 : 1'($urandom_range(1));
      op.va   = va;
      op.imm  = 12'(imm_value);
      op.base = va - {{52{op.imm[11]}}, op.imm};
      op.data = {$urandom(), $urandom()};
      op.aux  = 0;
      classify(op);
    endfunction

    // Starvation probe programs
    // The set stream loads from set_lines lines of set 5, 4 KiB apart, and
    // stores to a far line of set 63 every fourth operation. The buffer stream
    // dirties every line of the L1 first, then opens a new line with each load
    // and stores to a line that the L1 does not hold every store_gap operations.
    function void make_starve(bsk_tb_op op, int index);
      logic [63:0] base = {16'd0, knobs.region_base};
      int gap = int'(knobs.store_gap);
      if (knobs.name == "starve_set") begin
        if (index % 4 == 3) begin
          fill(op, 1, 3, base + 64'h20_0FC0 + 64'(8 * (index % 8)));
          op.pc = 64'h1008;
        end else begin
          int line = (index - index / 4) % int'(knobs.set_lines);
          fill(op, 0, 3, base + 64'h10_0140 + 64'(4096 * line) + 64'(8 * (index % 8)));
          op.pc = 64'h1000 + 64'(4 * (index % 2));
        end
        return;
      end

      // Dirty every way of every set
      if (index < DirtyLines) begin
        fill(op, 1, 3, base + 64'h40_0000 + 64'(64 * index + 8 * (index % 8)));
        op.pc = 64'h100C;
        return;
      end
      index -= DirtyLines;

      // Open a new line with each load or store
      if (index % gap == gap - 1) begin
        fill(op, 1, 3, base + 64'h60_0000 + 64'(64 * (index / gap) + 8 * (index % 8)));
        op.pc = 64'h1008;
      end else begin
        fill(op, 0, 3, base + 64'(64 * index + 8 * (index % 8)));
        op.pc = 64'h1000 + 64'(4 * (index % 2));
      end
    endfunction

    function bsk_tb_op make(int index, bit wrong);
      bsk_tb_op op = new();
      bit store;
      int size;
      op.prog = wrong ? -1 : index;
      op.wrong_path = wrong;

      if (knobs.stream) begin
        int stream = index % 3;
        logic [63:0] va;

        // Store-only stream over the random-address region
        if (knobs.name == "stream_store") begin
          va = {16'd0, knobs.region_base} + 64'(8 * $urandom_range(2047));
          fill(op, 1, 3, va);
          op.pc = 64'h1008;
          return op;
        end

        // Load stream that opens a new line with every load
        // Every fourth operation stores to one far line in set 63, so that
        // ssn_complete keeps moving and clears the SSBF event count.
        // Dirty every way of every set first, so that each fill of the miss
        // stream that follows evicts a dirty line
        if (knobs.name == "miss_stream_dirty") begin
          if (index < DirtyLines) begin
            va = {16'd0, knobs.region_base} + 64'h40_0000 + 64'(64 * index + 8 * (index % 8));
            fill(op, 1, 3, va);
            op.pc = 64'h100C;
            return op;
          end
          index -= DirtyLines;
        end

        // Loads alone, without the far-line stores
        if (knobs.name == "miss_stream" && knobs.miss_loads_only) begin
          va = {16'd0, knobs.region_base} + 64'(64 * index + 8 * (index % 8));
          fill(op, 0, 3, va);
          op.pc = 64'h1000 + 64'(4 * (index % 2));
          return op;
        end

        if (knobs.name == "miss_stream" || knobs.name == "miss_stream_dirty") begin
          if (index % 4 == 3) begin
            va = {16'd0, knobs.region_base} + 64'h20_0FC0 + 64'(8 * (index % 8));
            fill(op, 1, 3, va);
            op.pc = 64'h1008;
          end else begin
            va = {16'd0, knobs.region_base} + 64'(64 * (index - index / 4) + 8 * (index % 8));
            fill(op, 0, 3, va);
            op.pc = 64'h1000 + 64'(4 * (index % 2));
          end
          return op;
        end

        // Loads from an 8 KiB table, stores to an 8 KiB buffer after it, so
        // that no load reads a granule that a store of the stream has in flight
        if (knobs.name == "stream_table") begin
          va = {16'd0, knobs.region_base} + 64'(8 * $urandom_range(1023));
          if (stream == 2) va += 64'h2000;
        end else if (knobs.random_lines) begin
          va = {16'd0, knobs.region_base} + 64'(8 * $urandom_range(2047));
        end else begin
          va = {16'd0, stream_base[stream]} + 64'(8 * stream_pos[stream]);
          stream_pos[stream] = (stream_pos[stream] + 1) % 512;
        end
        fill(op, stream == 2, 3, va);
        op.pc = 64'h1000 + 64'(4 * stream);
        return op;
      end

      if (knobs.name == "starve_set" || knobs.name == "starve_wbb") begin
        make_starve(op, index);
        return op;
      end

      // Switch the translation context now and then
      if (!wrong && knobs.vm_mode != 0 && knobs.vm_phase_permille == 0 &&
          index != no_switch_prog && (gen_ctx == 0 || $urandom_range(
              999
          ) < knobs.ctx_switch_permille)) begin
        int next = 1 + $urandom_range(contexts.size() - 2);
        if (next == gen_ctx) next = 1 + next % (contexts.size() - 1);
        gen_ctx = next;
        op.ctx_switch = 1;
      end

      // Run a short translated phase now and then, in a context that reaches
      // the user pages, and go back to machine mode after it. Queued atomics
      // were drawn under the context of their first operation, so they keep it.
      if (!wrong && knobs.vm_phase_permille != 0 && index != no_switch_prog &&
          (atomics == null || atomics.queue.size() == 0)) begin
        if (gen_ctx == 0 && $urandom_range(999) < knobs.vm_phase_permille) begin
          gen_ctx = 2 + $urandom_range(contexts.size() - 3);
          vm_phase_left = 8 + $urandom_range(24);
          op.ctx_switch = 1;
        end else if (gen_ctx != 0 && vm_phase_left-- <= 0) begin
          gen_ctx = 0;
          op.ctx_switch = 1;
        end
      end
      active_ctx = wrong ? wrong_ctx : gen_ctx;

      // Queue a checkpoint fill burst in machine mode now and then
      if (!wrong && knobs.ckpt_fill != 0 && atomics != null &&
          index >= fill_last_prog + int'(knobs.ckpt_fill) && gen_ctx == 0 &&
          atomics.queue.size() == 0) begin
        fill_last_prog = index;
        queue_fill_burst();
      end

      if (atomics != null) begin
        bsk_tb_op special = atomics.make(index, wrong);
        if (special != null) begin
          if (op.ctx_switch) special.ctx_switch = 1;
          return special;
        end
      end

      if ($urandom_range(99) < knobs.fence_pct) begin
        op.op  = `BSK_OP_FENCE;
        op.aux = 8'($urandom_range(255));
        if ($urandom_range(2) == 0)
          op.aux = {($urandom_range(1) != 0) ? 4'b0100 : 4'b0001, 4'b0010};
        op.pc = 64'h1000 + 64'(index[5:0]) * 64'd4;
        op.va = 0;
        classify(op);
        return op;
      end

      store = $urandom_range(99) < knobs.store_pct;
      size  = $urandom_range(3);
      if (knobs.vm_mode != 0 && (knobs.vm_phase_permille == 0 || active_ctx != 0)) begin
        logic [63:0] va = vm_va(1 << size, store);
        fill(op, store, size, va);
        // Loads never go to the device
        if (op.uncached && !store) fill(op, 1, size, va);
      end else if (store && $urandom_range(99) < knobs.unc_pct) begin
        fill(op, 1, size, 64'h0100_0000 + 64'((8 * $urandom_range(31)) & ~((1 << size) - 1)));
      end else if ($urandom_range(99) < knobs.err_load_pct + knobs.err_store_pct) begin
        logic [63:0] line = {16'd0, knobs.err_base} + (store ? 64'h1000 : 64'h0) +
            64'(64 * $urandom_range(
            3
        ));
        fill(op, store, size, line + 64'((8 * $urandom_range(7)) & ~((1 << size) - 1)));
      end else begin
        fill(op, store, size, random_va(1 << size));
      end
      op.pc = 64'h1000 + 64'(index[5:0]) * 64'd4;
      return op;
    endfunction

    // Queue aligned cached loads and stores, one store in four
    // The burst holds more LQ and SQ operations than one checkpoint takes, so
    // that the open checkpoint reaches its limit unless something cuts it.
    function void queue_fill_burst();
      for (int i = 0; i < FillBurstOps; i++) begin
        bsk_tb_op op = new();
        int size = $urandom_range(3);
        logic [63:0] va = random_va(1 << size) & ~64'((1 << size) - 1);
        fill(op, i % 4 == 3, size, va);
        op.fill = 1;
        atomics.queue.push_back(op);
      end

      // Lengthen the program by the burst, so that the mix keeps its atomics
      knobs.ops += FillBurstOps;
      $display("[core] checkpoint fill burst of %0d operations queued at prog %0d", FillBurstOps,
               ops.size());
    endfunction

    // Line- and page-crossing stores whose second line is not in the L1
    function void add_cross_stores();
      for (int round = 0; round < 4; round++) begin
        logic [63:0] line = {16'd0, knobs.region_base} + 64'(round * 8192 + 128 * $urandom_range(
            15
        ));
        logic [63:0] page = {16'd0, knobs.region_base} + 64'(round * 8192 + 4096 - 64);
        add_op(0, 3, line);
        add_op(1, 3, line + 60);
        add_op(0, 2, line + 64);
        add_op(0, 3, line + 56);
        add_op(0, 3, page);
        add_op(1, 3, page + 60);
        add_op(0, 2, page + 64);
        add_op(0, 3, page + 56);
        add_op(1, 2, page + 62);
        add_op(0, 1, page + 64);
      end
    endfunction

    function void add_op(bit store, int size, logic [63:0] va);
      bsk_tb_op op = new();
      op.prog = ops.size();
      fill(op, store, size, va);
      op.pc = 64'h2000 + 64'(4 * ops.size());
      ops.push_back(op);
    endfunction

    // More independent misses than MSHRs
    function void add_mshr_misses();
      for (int i = 0; i < 48; i++) begin
        int offset = 64 * i + 8 * (i % 8);
        add_op(0, 3, 64'h8010_0000 + 64'(offset));
      end
      for (int i = 0; i < 16; i++) add_op(0, 3, 64'h8010_0000 + 64'(64 * i));
      for (int i = 40; i < 48; i++) add_op(1, 3, 64'h8010_0000 + 64'(64 * i));
    endfunction

    // Dirty more lines of one set than it has ways, then evict them with loads
    function void add_set_evictions();
      for (int round = 0; round < 2; round++) begin
        for (int way = 0; way < 12; way++)
        add_op(1, 3, 64'h8020_0140 + 64'(4096 * way) + 64'(8 * round));
        for (int way = 12; way < 24; way++) add_op(0, 3, 64'h8020_0140 + 64'(4096 * way));
        for (int way = 0; way < 12; way += 3) add_op(0, 3, 64'h8020_0140 + 64'(4096 * way));
      end
    endfunction

    // Second review case S1, one round per line pair so that the predictor trains
    int s1_store_prog[$];
    int s1_load_prog [$];
    function void add_s1_case();
      for (int round = 0; round < 6; round++) add_op(1, 3, 64'h8030_0008 + 64'(256 * round));
      add_op(0, 3, 64'h8030_1000);
      for (int round = 0; round < 6; round++) begin
        logic [63:0] line = 64'h8030_0000 + 64'(256 * round);
        int base = ops.size();
        add_op(1, 3, line + 60);
        add_op(0, 3, 64'h8030_1000);
        add_op(0, 2, line + 60);
        ops[base].gate   = 2 * round + 1;
        ops[base+1].gate = 2 * round + 2;
        ops[base+2].gate = 2 * round + 1;
        for (int i = 0; i < 3; i++) ops[base+i].pc = 64'h3000 + 64'(4 * i);
        s1_store_prog.push_back(base);
        s1_load_prog.push_back(base + 2);
      end
    endfunction

    function bsk_tb_op get(int index);
      while (ops.size() <= index) begin
        bsk_tb_op op = make(ops.size(), 0);
        int previous = ops.size() > 0 ? ops[ops.size()-1].ctx : 0;

        // Count the device writes ahead of a fence once its place is fixed,
        // because queued and requeued operations were drawn earlier
        if (op.is_fence()) op.unc_before = device_writes_before(ops.size());

        // Start a switch at an operation drawn under another context than the
        // one before it, where machine mode comes before the first. A trap or a
        // loop retry can requeue operations of one context behind those of
        // another without the switch between them.
        if (op.ctx != previous && !op.ctx_switch) begin
          op.ctx_switch = 1;
          $display("[core] context switch added at prog %0d, where the context changes to %0d",
                   op.prog, op.ctx);
        end
        ops.push_back(op);
      end
      return ops[index];
    endfunction
  endclass

  // One access on the CSR port
  class bsk_csr_access;
    logic [11:0] addr;
    bit write;
    logic [63:0] wdata;
    bit expect_error;
    bit error;
    logic [63:0] rdata;
    longint accepted;

    function new(logic [11:0] addr_in, bit write_in = 0, logic [63:0] wdata_in = 0,
                 bit expect_error_in = 0);
      addr = addr_in;
      write = write_in;
      wdata = wdata_in;
      expect_error = expect_error_in;
    endfunction
  endclass

  // Program points that the testbench holds, such as LSU CSR writes
  virtual class bsk_core_hooks;
    pure virtual function bit marker_before(int prog);
    pure virtual function bit dispatch_hold(int prog);
    pure virtual function bit horizon_hold(int prog);
    virtual function bit retire_hold();
      return 0;
    endfunction
  endclass

  // Hold dispatch at the first operation until the testbench releases it
  class bsk_start_hold extends bsk_core_hooks;
    bit hold = 1;

    virtual function bit marker_before(int prog);
      return 0;
    endfunction

    virtual function bit dispatch_hold(int prog);
      return hold && prog == 0;
    endfunction

    virtual function bit horizon_hold(int prog);
      return 0;
    endfunction
  endclass

  // Cycles a committed load waits for a MISMATCH request before its value is taken
  localparam longint MismatchGrace = 16;

  class bsk_core_model;
    virtual bsk_core_if vif;
    bsk_tb_knobs knobs;
    bsk_program source;
    bsk_ref_model model;
    bsk_scoreboard sb;
    bsk_core_hooks hooks;
    bsk_atomic_core atomics;

    longint cycle;
    bit in_reset;
    bit trace;

    // Resets of one cycle, each taken while a rollback request is held
    bit reset_one_cycle;

    // Dispatch state
    int next_prog;
    longint next_dseq;
    bsk_tb_op window[$];
    bsk_ckpt ckpts[$];
    logic [3:0] next_ckpt_id;
    lqp_t lq_tail;
    ssn_t ssn_disp;
    int force_marker_prog;

    // Group on the dispatch port
    bsk_tb_op group[$];
    bit group_driven;
    bit group_marker;
    int group_marker_slot;
    bit group_branch;
    bsk_disp_group pred_wait[$];

    // Wrong path
    bit on_wrong_path;
    bit wrong_pending;
    longint wrong_resolve_at;
    logic [3:0] wrong_ckpt;
    int wrong_left;

    // Rollback
    bit rollback_now;
    logic [3:0] rollback_id;
    bit rollback_next;
    longint last_rollback = -10;
    logic [3:0] rollback_next_id;
    longint rollbacks;
    longint rbq_seen;
    longint replay_rollbacks;

    // Most LQ and SQ operations the open checkpoint held
    int ckpt_lq_peak;
    int ckpt_sq_peak;
    bit replay_rollback_armed;
    bit replay_rollback_fired;

    // Commit state seen at the ports
    lqp_t lq_commit;
    ssn_t ssn_verify;
    ssn_t ssn_complete;
    longint last_progress;

    // Issue ports
    bsk_tb_op ld_hold[2];
    bsk_tb_op sta_hold;
    bsk_tb_op std_hold;
    bit retire_now;
    bit hzn_now;
    bsk_tb_op hzn_target;
    longint hzn_dseq;

    // Horizons sent since the last rollback, as cycle and last operation passed
    longint hzn_sent_cycle[$];
    longint hzn_sent_dseq[$];

    // Wake bookkeeping
    longint st_bcast[ssn_t];
    longint fill_bcast[int];
    longint tlb_bcast;

    // Silent values
    bsk_tb_op rpl_expect[$];
    bsk_tb_op rpl_stale[$];
    logic [63:0] committed_value[int];
    lqp_t committed_lq[int];
    ssn_t committed_ssn[int];
    bsk_tb_op final_wait[$];
    bit rbq_open;
    logic [3:0] rbq_open_ckpt;
    longint rbq_done_at = -1;
    int last_committed_prog = -1;

    // CSR port
    bsk_csr_access csr_queue[$];
    bit csr_busy;
    bsk_csr_access csr_now;
    bsk_csr_access csr_resp;
    bit csr_wait_resp;
    logic [63:0] csr_last[int];
    logic [63:0] csr_value[int];
    longint csr_accepted[int];
    bsk_csr_access csr_done[$];

    // Translation context and traps
    int ctx_live;
    int ctx_applied_prog = -1;
    longint ctx_switches;
    bit trap_pending;
    bsk_tb_op trap_op;
    longint traps;
    longint atomic_page_traps;
    longint atomic_read_only_traps;
    longint pma_gap_traps;
    longint walk_reserved_traps;
    longint device_misalign_traps;
    longint traps_second_part;
    longint tval_of_part;
    longint fault_results;
    int gate_open;
    bit marker_request;

    // Fence and device order
    bit fence_wait;
    ssn_t fence_wait_ssn;
    int fence_unc_need;
    longint fences_committed;
    longint fence_held_loads;

    // Cover counts of the directed tests
    longint mshr_wakes;
    longint rollbacks_behind_complete;

    // Statistics
    longint loads_committed;
    longint stores_verified;
    longint issues;
    longint replays;
    longint replays_by_wake[8];
    longint silent_loads;
    longint hit_latency[$];

    // Issue again now_reissue cycles after a REPLAY with wake NOW, plus up to
    // now_reissue_skew
    int now_reissue = -1;
    int now_reissue_skew;
    bsk_tb_op ld_now[2];
    longint now_run[longint];
    longint now_run_max;
    string now_run_op = "none";

    // Issue again mshr_reissue cycles after m_wake_mshr_free is seen high
    // following a REPLAY with wake MSHR, and pick the oldest ready load
    int mshr_reissue = -1;
    bit issue_oldest;
    longint mshr_run[longint];
    longint mshr_run_max;
    string mshr_run_op = "none";

    // Longest time lq_commit stood still with loads behind it
    longint commit_moved_at;
    longint commit_stall_max;
    string commit_stall_at = "none";

    // Longest wait of one load from its first issue to its DATA result, with
    // its REPLAY results, those with wake FILL and the DATA results of other
    // loads in the meantime
    longint load_first_issue[longint];
    int load_fill_replays[longint];
    int load_replay_count[longint];
    longint load_data_first[longint];
    longint load_data_results;
    longint load_wait_max = -1;
    int load_wait_fills;
    int load_wait_replays;
    longint load_wait_others;
    string load_wait_op = "none";
    int fill_replays_max;
    longint fill_replays_wait;
    string fill_replays_op = "none";
    longint watch_wait = -1;
    int watch_fills;
    int watch_replays;

    // Longest wait of one store from its commit to its completion, counted
    // from program index store_wait_from on
    int store_wait_from;
    longint store_verified_at[ssn_t];
    longint store_wait_max = -1;
    ssn_t store_wait_ssn;
    longint store_wait_at;

    // Squashed issues kept on the ports until taken, and when they were taken
    int keep_squashed_pct;
    int keep_squashed_hold = 16;
    bsk_tb_op ld_kept[2];
    bsk_tb_op sta_kept;
    longint lq_kept_taken[int];
    longint ssn_kept_taken[ssn_t];
    longint kept_rollbacks;
    longint kept_loads_taken;
    longint kept_stas_taken;
    int sta_issue_ctx[longint];

    // Data of a squashed store sent in the cycle after its rollback
    int keep_std_pct;
    int keep_std_hold = 16;
    bit keep_std_next;
    int keep_std_rollback_pct;
    longint keep_std_rollbacks;
    bsk_tb_op std_kept;
    logic [63:0] std_kept_data;
    bsk_tb_op std_driven;
    bsk_tb_op std_rush;
    longint std_kept_taken[ssn_t];
    longint kept_stds_taken;
    longint kept_std_meets;

    // Rollbacks that squash the second part of a split access, and second
    // rollbacks to the checkpoint of the first
    int rollback_split_pct;
    bsk_tb_op split_target;
    longint split_rollback_at;
    longint split_rollbacks;
    bit double_rollback_same;
    longint same_rollback_pairs;
    logic [3:0] last_rollback_id;

    // Stores broadcast or committed before their own issues, and loads
    // committed without one
    bit check_stray;

    // Issues sent in the cycle of a rollback, and that cycle's s_disp_ready
    int rollback_issue_pct;
    longint rollback_cycle_issues;
    longint rollback_cycles_not_ready;

    // Rollbacks placed around walker replies and over translations in flight
    int walk_rollback_pct;
    int tlb_squash_permille;
    bit tlb_squash_cross;
    longint walk_rollbacks;
    longint tlb_squashes;
    longint tlb_squashes_cross;

    // Random rollbacks only to checkpoints younger than the oldest live one
    bit rollback_young;

    // Oldest uncommitted operation and the cycle it became the oldest
    int stall_limit;
    longint oldest_dseq = -1;
    longint oldest_since;

    // Page-crossing accesses committed and trapped
    longint cross_loads_committed;
    longint cross_stores_committed;
    longint cross_traps;

    // Set for the first cycle after a reset, which carries a dispatch group
    bit reset_exit;

    // Late store addresses of the random mix, and the longest wait on the port
    int sta_late_pct;
    int sta_late_cycles = 150;
    int sta_wait_limit;
    longint sta_offer_at;

    function new(virtual bsk_core_if vif_in, bsk_tb_knobs knobs_in, bsk_ref_model model_in,
                 bsk_scoreboard sb_in);
      vif = vif_in;
      knobs = knobs_in;
      model = model_in;
      sb = sb_in;
      source = new(knobs);
      store_wait_from = knobs.name == "starve_wbb" ? DirtyLines : 0;
      if (source.atomics != null) atomics = new(this, source.atomics);
      trace = $test$plusargs("trace");
      if (!$value$plusargs("now_reissue=%d", now_reissue)) now_reissue = -1;
      if (!$value$plusargs("now_reissue_skew=%d", now_reissue_skew)) now_reissue_skew = 0;
      if (!$value$plusargs("mshr_reissue=%d", mshr_reissue)) mshr_reissue = -1;
      issue_oldest = $test$plusargs("issue_oldest");
      if (!$value$plusargs("keep_squashed=%d", keep_squashed_pct)) keep_squashed_pct = 0;
      if (!$value$plusargs("rollback_issue=%d", rollback_issue_pct)) rollback_issue_pct = 0;
      void'($value$plusargs("keep_squashed_hold=%d", keep_squashed_hold));
      if (!$value$plusargs("keep_std=%d", keep_std_pct)) keep_std_pct = 0;
      void'($value$plusargs("keep_std_hold=%d", keep_std_hold));
      keep_std_next = $test$plusargs("keep_std_next");
      if (!$value$plusargs("keep_std_rollback=%d", keep_std_rollback_pct)) keep_std_rollback_pct = 0;
      if (!$value$plusargs("rollback_split=%d", rollback_split_pct)) rollback_split_pct = 0;
      double_rollback_same = $test$plusargs("double_rollback_same");
      check_stray = keep_squashed_pct != 0 || keep_std_pct != 0 || $test$plusargs("check_stray");
      if (!$value$plusargs("sta_late_pct=%d", sta_late_pct)) sta_late_pct = 0;
      void'($value$plusargs("sta_late=%d", sta_late_cycles));
      if (!$value$plusargs("sta_wait_limit=%d", sta_wait_limit)) sta_wait_limit = 0;
      reset_one_cycle = $test$plusargs("reset_one_cycle");
      if (!$value$plusargs("walk_rollback_pct=%d", walk_rollback_pct)) walk_rollback_pct = 0;
      if (!$value$plusargs("tlb_squash_permille=%d", tlb_squash_permille)) tlb_squash_permille = 0;
      tlb_squash_cross = $test$plusargs("tlb_squash_cross");
      if (!$value$plusargs("stall_limit=%d", stall_limit)) stall_limit = 0;
      rollback_young = $test$plusargs("rollback_young");
      clear();
    endfunction

    // Find a rollback request that stays unanswered over the next edge
    function bit request_held();
      return vif.m_rbq_valid && !vif.s_ckpt_rb_valid;
    endfunction

    // Forget all unit state, as after reset
    function void note(string msg);
      if (trace) $display("[core] %0d: %s", cycle, msg);
    endfunction

    function void clear();
      bsk_ckpt first = new();
      next_dseq = 0;
      window.delete();
      ckpts.delete();
      first.id = 0;
      first.mark_lq = '0;
      first.mark_ssn = '0;
      first.mark_prog = next_prog;
      first.mark_dseq = 0;
      ckpts.push_back(first);
      next_ckpt_id = 1;
      lq_tail = '0;
      ssn_disp = '0;
      force_marker_prog = -1;
      group.delete();
      group_driven = 0;
      pred_wait.delete();
      on_wrong_path = 0;
      wrong_pending = 0;
      rollback_now = 0;
      rollback_next = 0;
      lq_commit = '0;
      ssn_verify = '0;
      ssn_complete = '0;
      ld_hold[0] = null;
      ld_hold[1] = null;
      ld_now[0] = null;
      ld_now[1] = null;
      now_run.delete();
      mshr_run.delete();
      commit_moved_at = cycle;
      ld_kept[0] = null;
      ld_kept[1] = null;
      sta_kept = null;
      lq_kept_taken.delete();
      ssn_kept_taken.delete();
      sta_issue_ctx.delete();
      std_kept = null;
      std_driven = null;
      std_rush = null;
      std_kept_taken.delete();
      split_target = null;
      sta_hold = null;
      std_hold = null;
      hzn_dseq = -1;
      st_bcast.delete();
      fill_bcast.delete();
      tlb_bcast = -1;
      rpl_expect.delete();
      rpl_stale.delete();
      committed_lq.delete();
      committed_ssn.delete();
      final_wait.delete();
      rbq_open = 0;
      csr_busy = 0;
      csr_wait_resp = 0;
      csr_last.delete();
      fence_wait = 0;
      last_progress = cycle;
      if (atomics != null) atomics.clear();
    endfunction

    // Restart the program after a reset of the unit
    function void restart();
      source.restart_device_count();
      next_prog = source.ops.size();
      knobs.ops = next_prog + knobs.ops / 2;
      clear();
      ckpts[0].mark_prog = next_prog;

      // Take up the context of the last operation drawn, because a switch
      // still pending at the reset was dropped with the rest of the program
      if (next_prog > 0) ctx_live = source.ops[next_prog-1].ctx;
      ctx_applied_prog = next_prog - 1;
    endfunction

    // Drive phase

    task drive_idle();
      vif.s_disp_valid <= '0;
      vif.s_disp_op <= '0;
      vif.s_disp_size <= '0;
      vif.s_disp_signed <= '0;
      vif.s_disp_aux <= '0;
      vif.s_disp_pc <= '0;
      vif.s_disp_ckpt_valid <= 1'b0;
      vif.s_disp_ckpt_slot <= '0;
      vif.s_ld_valid <= '0;
      vif.s_ld_lq_idx <= '0;
      vif.s_ld_op <= '0;
      vif.s_ld_size <= '0;
      vif.s_ld_signed <= '0;
      vif.s_ld_ssn_older <= '0;
      vif.s_ld_pred_hit <= '0;
      vif.s_ld_pred_ssn <= '0;
      vif.s_ld_base <= '0;
      vif.s_ld_imm <= '0;
      vif.s_ld_asid <= '0;
      vif.s_sta_valid <= 1'b0;
      vif.s_sta_ssn <= '0;
      vif.s_sta_size <= '0;
      vif.s_sta_base <= '0;
      vif.s_sta_imm <= '0;
      vif.s_std_valid <= 1'b0;
      vif.s_std_ssn <= '0;
      vif.s_std_data <= '0;
      vif.s_ckpt_rb_valid <= 1'b0;
      vif.s_ckpt_rb_id <= '0;
      vif.s_ckpt_retire <= 1'b0;
      vif.s_hzn_valid <= 1'b0;
      vif.s_hzn_lq_ptr <= '0;
      vif.s_hzn_ssn <= '0;
      vif.s_csr_valid <= 1'b0;
      vif.s_csr_write <= 1'b0;
      vif.s_csr_addr <= '0;
      vif.s_csr_wdata <= '0;
      vif.s_priv <= `BSK_PRIV_M;
      vif.s_satp <= '0;
      vif.s_mprv <= 1'b0;
      vif.s_mpp <= `BSK_PRIV_M;
      vif.s_sum <= 1'b0;
      vif.s_mxr <= 1'b0;
      vif.s_pmpcfg <= '0;
      vif.s_pmpaddr <= '0;
    endtask

    task drive_ctx();
      bsk_ctx ctx = source.contexts[ctx_live];
      logic [`BSK_PMP_N*8-1:0] cfg = '0;
      logic [`BSK_PMP_N*`BSK_PMP_ADDR_W-1:0] addr = '0;
      for (int i = 0; i < `BSK_PMP_N; i++) begin
        cfg[8*i+:8] = ctx.pmpcfg[i];
        addr[`BSK_PMP_ADDR_W*i+:`BSK_PMP_ADDR_W] = ctx.pmpaddr[i];
      end
      vif.s_priv <= ctx.priv;
      vif.s_satp <= ctx.satp;
      vif.s_mprv <= ctx.mprv;
      vif.s_mpp <= ctx.mpp;
      vif.s_sum <= ctx.sum;
      vif.s_mxr <= ctx.mxr;
      vif.s_pmpcfg <= cfg;
      vif.s_pmpaddr <= addr;
    endtask

    function bit ckpt_live(logic [3:0] id);
      foreach (ckpts[i]) if (ckpts[i].id == id) return 1;
      return 0;
    endfunction

    // Choose a rollback for this cycle
    function void plan_rollback();
      rollback_now = 0;
      if (reset_exit) return;
      if (rollback_next) begin
        rollback_next = 0;
        if (ckpt_live(rollback_next_id)) begin
          rollback_now = 1;
          rollback_id  = rollback_next_id;
          return;
        end
      end
      // Some tests send no rollback of their own while a request is visible
      if (knobs.quiet_on_request && vif.m_rbq_valid) return;

      // Loop retries, interrupts and rollbacks while an operation is performed
      if (atomics != null && atomics.plan_rollback(rollback_id)) begin
        rollback_now = 1;
        return;
      end

      // Apply a context switch once everything older has committed, and send the
      // younger operations, which may have used the old context, round again
      foreach (ckpts[i]) begin
        bsk_ckpt ckpt = ckpts[i];
        if (!ckpt.ctx_switch || ckpt.mark_prog <= ctx_applied_prog || rbq_open) continue;
        if (lq_commit != ckpt.mark_lq || ssn_verify != ckpt.mark_ssn) continue;
        rollback_now = 1;
        rollback_id = ckpt.id;
        ctx_live = ckpt.ctx_to;
        ctx_applied_prog = ckpt.mark_prog;
        ctx_switches++;
        $display("[core] cycle %0d: context %s from prog %0d", cycle,
                 source.contexts[ctx_live].describe(), ckpt.mark_prog);
        return;
      end
      if (wrong_pending && cycle >= wrong_resolve_at) begin
        rollback_now = 1;
        rollback_id  = wrong_ckpt;
        return;
      end
      if (split_rollback_planned()) return;
      if (walk_rollback_planned()) return;
      if (tlb_squash_planned()) return;
      if (kept_rollback_planned()) return;
      if (std_rollback_planned()) return;
      if (knobs.rollback_permille != 0 && !fill_burst_now() &&
          $urandom_range(999) < knobs.rollback_permille) begin
        int candidates[$];
        foreach (ckpts[i]) begin
          if (rollback_young && i == 0) continue;
          if (!ckpts[i].wrong_path && ckpts[i].mark_prog >= 0) candidates.push_back(i);
        end
        if (candidates.size() > 0) begin
          rollback_now = 1;
          rollback_id  = ckpts[candidates[$urandom_range(candidates.size()-1)]].id;
          // Now and then follow with a second rollback in the next cycle
          if ($urandom_range(99) < knobs.double_rollback_pct) begin
            rollback_next = 1;
            if (double_rollback_same || rollback_young) rollback_next_id = rollback_id;
            else rollback_next_id = ckpts[$urandom_range(ckpts.size()-1)].id;
          end
        end
      end
    endfunction

    // Roll back one or two cycles after a split access was taken, so that the
    // rollback meets its second part in the pipe
    function bit split_rollback_planned();
      int candidates[$];
      if (split_target == null || cycle != split_rollback_at) return 0;
      foreach (ckpts[i]) begin
        if (!ckpts[i].wrong_path && ckpts[i].mark_prog >= 0 &&
            ckpts[i].mark_dseq <= split_target.dseq)
          candidates.push_back(i);
      end
      note({"rollback behind the split access ", split_target.describe()});
      split_target = null;
      if (candidates.size() == 0) return 0;
      rollback_now = 1;
      rollback_id = ckpts[candidates[$urandom_range(candidates.size()-1)]].id;
      split_rollbacks++;
      return 1;
    endfunction

    function void note_split_issue(bsk_tb_op op);
      if (rollback_split_pct == 0 || split_target != null || !op.is_split()) return;
      if ($urandom_range(99) >= rollback_split_pct) return;
      split_target = op;
      split_rollback_at = cycle + 1 + longint'($urandom_range(1));
    endfunction

    // Roll back in the cycle of a walker reply, or the cycle before or after it
    function bit walk_rollback_planned();
      bsk_mem_pkg::bsk_walker_config walker = bsk_mem_pkg::walker_config();
      int candidates[$];
      if (walk_rollback_pct == 0) return 0;
      if (!(walker.reply_shown || walker.reply_next || walker.reply_before)) return 0;
      if ($urandom_range(99) >= walk_rollback_pct) return 0;
      foreach (ckpts[i]) if (!ckpts[i].wrong_path && ckpts[i].mark_prog >= 0) candidates.push_back(i);
      if (candidates.size() == 0) return 0;
      rollback_now = 1;
      rollback_id = ckpts[candidates[$urandom_range(candidates.size()-1)]].id;
      walk_rollbacks++;
      note($sformatf("rollback to checkpoint %0d at a walker reply (%0d%0d%0d)", rollback_id,
                     walker.reply_next, walker.reply_shown, walker.reply_before));
      return 1;
    endfunction

    // Translation of an operation may be in flight: waiting for a walk, in
    // the first pipe stages, or a store address just taken or refused
    function bit translation_in_flight(bsk_tb_op op);
      if (op.on_load_port() && op.state == OP_WAIT_WAKE && op.wake == `BSK_WAKE_TLB) return 1;
      if (op.on_load_port() && op.state == OP_ISSUED && cycle - op.issue_at <= 2) return 1;
      if (op.is_store() && op.sta_sent && cycle - op.sta_at <= 8) return 1;
      return op.is_store() && op == sta_hold && !vif.s_sta_ready;
    endfunction

    // Squash an operation whose translation is in flight, with everything younger
    function bit tlb_squash_planned();
      bsk_tb_op targets[$];
      bsk_tb_op target;
      int chosen = -1;
      if (tlb_squash_permille == 0 || $urandom_range(999) >= tlb_squash_permille) return 0;
      foreach (window[i]) begin
        bsk_tb_op op = window[i];
        if (op.committed || op.silent || op.wrong_path) continue;
        if (tlb_squash_cross && !op.crosses_page()) continue;
        if (translation_in_flight(op)) targets.push_back(op);
      end
      if (targets.size() == 0) return 0;
      target = targets[$urandom_range(targets.size()-1)];
      foreach (ckpts[i])
        if (!ckpts[i].wrong_path && ckpts[i].mark_prog >= 0 && ckpts[i].mark_dseq <= target.dseq)
          chosen = i;
      if (chosen < 0) return 0;
      rollback_now = 1;
      rollback_id = ckpts[chosen].id;
      tlb_squashes++;
      if (target.crosses_page()) tlb_squashes_cross++;
      note({"rollback over the translation in flight of ", target.describe()});
      return 1;
    endfunction

    // Roll back over an issue that the unit refuses in this cycle
    // The ready outputs are read before this cycle's drive, which leaves the
    // held payload as it was, so that the issue is squashed while it waits.
    function bit kept_rollback_planned();
      bsk_tb_op held[$];
      bsk_tb_op target;
      int candidates[$];
      if (keep_squashed_pct == 0 || $urandom_range(99) >= keep_squashed_pct) return 0;
      foreach (ld_hold[port])
        if (ld_hold[port] != null && !vif.s_ld_ready[port]) held.push_back(ld_hold[port]);
      if (sta_hold != null && !vif.s_sta_ready) held.push_back(sta_hold);
      if (held.size() == 0) return 0;
      target = held[$urandom_range(held.size()-1)];
      foreach (ckpts[i]) begin
        if (!ckpts[i].wrong_path && ckpts[i].mark_prog >= 0 && ckpts[i].mark_dseq <= target.dseq)
          candidates.push_back(i);
      end
      if (candidates.size() == 0) return 0;
      rollback_now = 1;
      rollback_id = ckpts[candidates[$urandom_range(candidates.size()-1)]].id;
      kept_rollbacks++;
      note({"rollback over the refused issue of ", target.describe()});
      return 1;
    endfunction

    // Roll back to a checkpoint whose first store has its data ready but not sent
    // No data is picked in a rollback cycle, so the squashed data is still owed
    // and goes out in the next cycle. A store rushed after such a rollback is
    // left alone, so that its new data follows the new dispatch.
    function bit std_rollback_planned();
      int candidates[$];
      if (keep_std_rollback_pct == 0 || keep_std_pct == 0 || std_kept != null) return 0;
      if ($urandom_range(99) >= keep_std_rollback_pct) return 0;
      foreach (ckpts[i]) begin
        bsk_ckpt ckpt = ckpts[i];
        if (ckpt.wrong_path || ckpt.mark_prog < 0) continue;
        foreach (window[j]) begin
          bsk_tb_op op = window[j];
          if (op.dseq < ckpt.mark_dseq || !op.takes_sq()) continue;
          if (op.ssn == ckpt.mark_ssn + ssn_t'(1) && op.is_store() && !op.silent &&
              !op.committed && !op.std_sent && op.std_ready_at <= cycle && op != std_rush)
            candidates.push_back(i);
          break;
        end
      end
      if (candidates.size() == 0) return 0;
      rollback_now = 1;
      rollback_id = ckpts[candidates[$urandom_range(candidates.size()-1)]].id;
      keep_std_rollbacks++;
      note($sformatf("rollback to checkpoint %0d over the owed data of its first store", rollback_id));
      return 1;
    endfunction

    // A kept issue holds its LQ index or SSN, and the operation dispatched
    // there again issues only some cycles after the kept one was taken
    function bit lq_index_kept(lqp_t ptr);
      foreach (ld_kept[port])
        if (ld_kept[port] != null && ld_kept[port].lq_ptr[7:0] == ptr[7:0]) return 1;
      return 0;
    endfunction

    function bit lq_issue_held(bsk_tb_op op);
      int idx = int'(op.lq_ptr[7:0]);
      return lq_kept_taken.exists(idx) && lq_kept_taken[idx] + longint'(keep_squashed_hold) > cycle;
    endfunction

    function bit sta_issue_held(bsk_tb_op op);
      return ssn_kept_taken.exists(op.ssn) &&
          ssn_kept_taken[op.ssn] + longint'(keep_squashed_hold) > cycle;
    endfunction

    // The unit refuses dispatch in the cycle after a rollback, so a kept data
    // issue taken in that cycle no longer holds its SSN when the group goes in
    function bit std_data_kept(ssn_t ssn);
      if (std_kept == null || std_kept.ssn != ssn) return 0;
      return !(cycle == last_rollback + 1 && vif.s_std_ready);
    endfunction

    // Send a store dispatched again at a kept SSN ahead of the others
    function bit std_rush_ready();
      return std_rush != null && !std_rush.std_sent && std_rush.std_ready_at <= cycle;
    endfunction

    function bit program_done();
      return next_prog >= knobs.ops && !on_wrong_path;
    endfunction

    function bit ckpt_full_expected();
      bsk_ckpt open = ckpts[ckpts.size()-1];
      return open.lq_count > `BSK_CKPT_MAX_LD - 2 || open.sq_count > `BSK_CKPT_MAX_ST - 1;
    endfunction

    // A context switch not yet applied, at this program index
    function bit ctx_pending_at(int prog);
      bsk_tb_op op;
      if (prog >= knobs.ops) return 0;
      op = source.get(prog);
      return op.ctx_switch && prog > ctx_applied_prog;
    endfunction

    // The switch gets a checkpoint of its own right before it
    function bit ctx_marker_needed();
      bsk_ckpt open = ckpts[ckpts.size()-1];
      if (on_wrong_path || !ctx_pending_at(next_prog)) return 0;
      return !(open.ctx_switch && open.mark_prog == next_prog);
    endfunction

    // A held program point gets a checkpoint right before it
    function bit hook_marker_needed();
      bsk_ckpt open = ckpts[ckpts.size()-1];
      if (on_wrong_path || hooks == null || !hooks.marker_before(next_prog)) return 0;
      return open.mark_prog != next_prog || open.wrong_path;
    endfunction

    function bit hook_stops_at(int prog);
      if (hooks == null) return 0;
      return hooks.marker_before(prog) || hooks.dispatch_hold(prog);
    endfunction

    // A checkpoint right after an SFENCE.VMA or a loop SC, or before a chosen operation
    function bit atomic_marker_at(int prog);
      if (on_wrong_path || source.atomics == null || !source.atomics.marker_at.exists(prog)) return 0;
      return ckpts[ckpts.size()-1].mark_prog != prog || ckpts[ckpts.size()-1].wrong_path;
    endfunction

    // The next operation belongs to a checkpoint fill burst, so the core model
    // opens no checkpoint and sends no rollback of its own choice
    function bit fill_burst_now();
      if (knobs.ckpt_fill == 0 || on_wrong_path || next_prog >= knobs.ops) return 0;
      return source.get(next_prog).fill;
    endfunction

    function bit need_marker_now();
      if (ckpt_full_expected()) return 1;
      if (!on_wrong_path && force_marker_prog == next_prog) return 1;
      if (atomic_marker_at(next_prog)) return 1;
      if (ctx_marker_needed()) return 1;
      if (hook_marker_needed()) return 1;
      return 0;
    endfunction

    // Build the next dispatch group
    function void build_group();
      int lq_slots = 0;
      int sq_slots = 0;
      bit marker_forced = need_marker_now();
      group.delete();
      group_marker = 0;
      group_marker_slot = 0;
      group_branch = 0;
      if (marker_forced && ckpts.size() >= CkptN) return;

      // A checkpoint alone, as the core opens after an LSU CSR write
      if (marker_request && !on_wrong_path && ckpts.size() < CkptN) begin
        group_marker = 1;
        return;
      end

      // Nothing past a held program point, apart from its own checkpoint
      if (!on_wrong_path && hooks != null && hooks.dispatch_hold(next_prog)) begin
        group_marker = marker_forced;
        return;
      end
      if (program_done()) return;
      if (on_wrong_path && wrong_left <= 0) return;

      if (marker_forced) group_marker = 1;
      else if (ckpts.size() < CkptN && knobs.ckpt_pct != 0 && !fill_burst_now() &&
               $urandom_range(99) < knobs.ckpt_pct)
        group_marker = 1;

      // Start a mispredicted branch, its checkpoint at slot 0
      // A trap renumbers the program after it, so the program index alone does
      // not show that the next slot lies behind the commit point.
      if (!on_wrong_path && !program_done() && ckpts.size() < CkptN - 1 && next_prog > last_committed_prog &&
          (atomics == null || !atomics.performed_from(next_prog)) &&
          !ctx_pending_at(
              next_prog
          ) && knobs.wrong_path_permille != 0 && !fill_burst_now() && $urandom_range(
              999
          ) < knobs.wrong_path_permille * 3 && !lqp_before(
              lq_tail, lq_commit
          ) && !ssn_before(
              ssn_disp, ssn_verify
          )) begin
        group_branch = 1;
        group_marker = 1;
        wrong_left   = 4 + $urandom_range(40);
      end

      for (int slot = 0; slot < 3; slot++) begin
        bsk_tb_op op;
        if (group_branch || on_wrong_path) begin
          if (wrong_left - slot <= 0) break;
          source.wrong_ctx = ctx_live;
          op = source.make(0, 1);
        end else begin
          if (next_prog + slot >= knobs.ops) break;
          if (slot > 0 && force_marker_prog == next_prog + slot) break;
          if (slot > 0 && ctx_pending_at(next_prog + slot)) break;
          if (slot > 0 && hook_stops_at(next_prog + slot)) break;
          if (slot > 0 && source.atomics != null && source.atomics.marker_at.exists(next_prog + slot))
            break;
          op = source.get(next_prog + slot).copy();
        end
        if (op.takes_lq() && lq_slots == 2) break;
        if (op.takes_sq() && sq_slots == 1) break;
        if (op.takes_lq() && lq_index_kept(lq_tail + lqp_t'(lq_slots))) break;
        if (op.takes_sq() && sta_kept != null && sta_kept.ssn == ssn_disp + ssn_t'(1)) break;
        if (op.takes_sq() && std_data_kept(ssn_disp + ssn_t'(1))) break;
        lq_slots += int'(op.takes_lq());
        sq_slots += int'(op.takes_sq());
        group.push_back(op);
      end
      if (group_marker && !marker_forced && !group_branch)
        group_marker_slot = $urandom_range(group.size());
    endfunction

    task drive_group();
      logic [  2:0] valid = '0;
      logic [  8:0] ops = '0;
      logic [  5:0] sizes = '0;
      logic [  2:0] signs = '0;
      logic [191:0] pcs = '0;
      logic [ 23:0] auxes = '0;
      foreach (group[i]) begin
        valid[i] = 1'b1;
        ops[3*i+:3] = group[i].op;
        auxes[8*i+:8] = group[i].aux;
        sizes[2*i+:2] = group[i].size;
        signs[i] = group[i].sign;
        pcs[64*i+:64] = group[i].pc;
      end
      vif.s_disp_valid <= valid;
      vif.s_disp_op <= ops;
      vif.s_disp_size <= sizes;
      vif.s_disp_signed <= signs;
      vif.s_disp_aux <= auxes;
      vif.s_disp_pc <= pcs;
      vif.s_disp_ckpt_valid <= group_marker;
      vif.s_disp_ckpt_slot <= 2'(group_marker_slot);
    endtask

    function bsk_tb_op pick_load(int port);
      bsk_tb_op choice[$];
      foreach (window[i]) begin
        bsk_tb_op op = window[i];
        if (op.on_load_port() && !op.silent && op.state == OP_READY && op.ready_at <= cycle &&
            op.lq_ptr[0] == port[0] && op.gate <= gate_open && !lq_issue_held(op))
          choice.push_back(op);
        if (choice.size() >= 6) break;
      end
      if (choice.size() == 0) return null;
      if (issue_oldest) return choice[0];
      return choice[$urandom_range(choice.size()-1)];
    endfunction

    function bsk_tb_op pick_store(bit data_port);
      bsk_tb_op choice[$];
      if (data_port && std_rush_ready()) begin
        bsk_tb_op op = std_rush;
        std_rush = null;
        return op;
      end
      foreach (window[i]) begin
        bsk_tb_op op = window[i];
        if (op.takes_sq() && !op.silent && op.gate <= gate_open) begin
          if (!data_port && op.is_store() && !op.sta_sent && op.sta_ready_at <= cycle &&
              !sta_issue_held(op))
            choice.push_back(op);
          if (data_port && !op.std_sent && op.std_ready_at <= cycle) choice.push_back(op);
        end
        if (choice.size() >= 4) break;
      end
      if (choice.size() == 0) return null;
      return choice[$urandom_range(choice.size()-1)];
    endfunction

    task drive_issue();
      logic [1:0] valid = '0;
      logic [15:0] idx = '0;
      logic [5:0] ops = '0;
      logic [3:0] sizes = '0;
      logic [1:0] signs = '0;
      logic [2*SsnW-1:0] olders = '0;
      logic [1:0] hits = '0;
      logic [2*SsnW-1:0] preds = '0;
      logic [127:0] bases = '0;
      logic [23:0] imms = '0;
      logic [31:0] asids = '0;

      for (int port = 0; port < 2; port++) begin
        bsk_tb_op op = ld_hold[port];
        if (op != null && op.state != OP_READY) op = null;

        // Put a load replayed with wake NOW ahead of the other ready loads
        if (ld_now[port] != null && ld_now[port].state != OP_READY) ld_now[port] = null;
        if (op == null && !rollback_now && ld_now[port] != null &&
            ld_now[port].ready_at <= cycle)
          op = ld_now[port];

        // Send a kept squashed issue with its old payload until it is taken
        if (ld_kept[port] != null) op = ld_kept[port];
        else begin
          if (op == null && (!rollback_now || issue_in_rollback()) &&
              $urandom_range(99) >= knobs.issue_hold_pct)
            op = pick_load(port);
          ld_hold[port] = op;
        end
        if (op != null) begin
          valid[port] = 1'b1;
          idx[8*port+:8] = op.lq_ptr[7:0];
          ops[3*port+:3] = op.op;
          sizes[2*port+:2] = op.size;
          signs[port] = op.sign;
          olders[SsnW*port+:SsnW] = op.ssn_older;
          hits[port] = op.pred_hit;
          preds[SsnW*port+:SsnW] = op.pred_ssn;
          bases[64*port+:64] = op.base;
          imms[12*port+:12] = op.imm;
          asids[16*port+:16] = op.is_sfence() ? op.asid : 16'd0;
        end
      end
      vif.s_ld_valid <= valid;
      vif.s_ld_lq_idx <= idx;
      vif.s_ld_op <= ops;
      vif.s_ld_size <= sizes;
      vif.s_ld_signed <= signs;
      vif.s_ld_ssn_older <= olders;
      vif.s_ld_pred_hit <= hits;
      vif.s_ld_pred_ssn <= preds;
      vif.s_ld_base <= bases;
      vif.s_ld_imm <= imms;
      vif.s_ld_asid <= asids;

      if (sta_kept == null && sta_hold == null && (!rollback_now || issue_in_rollback()) &&
          $urandom_range(99) >= knobs.issue_hold_pct) begin
        sta_hold = pick_store(0);
        sta_offer_at = cycle;
      end
      begin
        bsk_tb_op sta = sta_kept != null ? sta_kept : sta_hold;
        vif.s_sta_valid <= sta != null;
        if (sta != null) begin
          vif.s_sta_ssn  <= sta.ssn;
          vif.s_sta_size <= sta.size;
          vif.s_sta_base <= sta.base;
          vif.s_sta_imm  <= sta.imm;
        end
      end

      // Send a kept squashed data issue before any other
      if (std_kept != null) begin
        vif.s_std_valid <= 1'b1;
        vif.s_std_ssn <= std_kept.ssn;
        vif.s_std_data <= std_kept_data;
        std_driven = std_kept;
      end else begin
        if (std_hold == null && (!rollback_now || issue_in_rollback()) &&
            (std_rush_ready() || $urandom_range(99) >= knobs.issue_hold_pct))
          std_hold = pick_store(1);
        vif.s_std_valid <= std_hold != null;
        if (std_hold != null) begin
          vif.s_std_ssn  <= std_hold.ssn;
          vif.s_std_data <= std_hold.data;
        end
        std_driven = std_hold;
      end
    endtask

    // Issue now and then in the cycle of a rollback, which may squash the issue
    function bit issue_in_rollback();
      if (rollback_issue_pct == 0) return 0;
      return $urandom_range(99) < rollback_issue_pct;
    endfunction

    function bit may_retire();
      bsk_ckpt next;
      if (ckpts.size() < 2) return 0;
      if (hooks != null && hooks.retire_hold()) return 0;
      next = ckpts[1];
      return !lqp_before(lq_commit, next.mark_lq) && !ssn_before(ssn_verify, next.mark_ssn);
    endfunction

    // Furthest horizon the non-memory instructions allow
    function bsk_tb_op pick_horizon();
      bsk_tb_op best = null;
      foreach (window[i]) begin
        bsk_tb_op op = window[i];
        if (op.wrong_path) break;
        if (hooks != null && hooks.horizon_hold(op.prog)) break;
        if (op.ctx_switch && op.prog > ctx_applied_prog) break;
        if (op.gate > gate_open) break;
        if (atomics != null && atomics.blocks_horizon(op)) break;
        if (op.dseq <= hzn_dseq || op.silent || op.committed) continue;
        if (op.disp_cycle + longint'(knobs.hzn_lag_max) > cycle) break;
        best = op;
      end
      return best;
    endfunction

    task drive_csr();
      if (!csr_busy && csr_queue.size() > 0) begin
        csr_busy = 1;
        csr_now  = csr_queue.pop_front();
      end
      vif.s_csr_valid <= csr_busy;
      if (csr_busy) begin
        vif.s_csr_write <= csr_now.write;
        vif.s_csr_addr  <= csr_now.addr;
        vif.s_csr_wdata <= csr_now.wdata;
      end
    endtask

    task drive();
      if (in_reset) begin
        drive_idle();
        return;
      end

      plan_rollback();
      vif.s_ckpt_rb_valid <= rollback_now;
      vif.s_ckpt_rb_id <= rollback_id;
      drive_ctx();

      // Dispatch, unless a rollback is being sent
      if (rollback_now) begin
        group.delete();
        group_driven = 0;
      end else if (!group_driven) begin
        build_group();
        group_driven = group.size() > 0 || group_marker;
      end
      if (group_driven) drive_group();
      else begin
        vif.s_disp_valid <= '0;
        vif.s_disp_ckpt_valid <= 1'b0;
      end

      drive_issue();

      // Retire and horizon
      retire_now = !rollback_now && may_retire() && $urandom_range(99) < knobs.retire_pct;

      // A visible rollback request may name the oldest checkpoint, so nothing retires under it
      if (rbq_open || vif.m_rbq_valid) retire_now = 0;
      vif.s_ckpt_retire <= retire_now;
      hzn_now = 0;
      hzn_target = null;
      if (!rollback_now && (knobs.hzn_lag_max == 0 || $urandom_range(3) != 0))
        hzn_target = pick_horizon();
      if (hzn_target != null) begin
        hzn_now = 1;
        vif.s_hzn_lq_ptr <= hzn_target.lq_next;
        vif.s_hzn_ssn <= hzn_target.takes_sq() ? hzn_target.ssn : hzn_target.ssn_older;
      end
      vif.s_hzn_valid <= hzn_now;

      drive_csr();
    endtask

    // Sample phase

    // A silent SC or AMO copy stands for an original kept across the rollback
    function bsk_tb_op find_ssn(ssn_t ssn);
      if (atomics != null) begin
        bsk_tb_op kept = atomics.pending_ssn(ssn);
        if (kept != null) return kept;
      end
      for (int i = window.size() - 1; i >= 0; i--) begin
        if (window[i].silent && (window[i].is_sc() || window[i].is_amo())) continue;
        if (window[i].takes_sq() && window[i].ssn == ssn) return window[i];
      end
      return null;
    endfunction

    function bsk_ckpt find_ckpt(logic [3:0] id);
      foreach (ckpts[i]) if (ckpts[i].id == id) return ckpts[i];
      return null;
    endfunction

    function void accept_group();
      int marker_at = group_marker ? group_marker_slot : 4;
      bsk_disp_group record = new();
      lqp_t lq_expect = lq_tail;
      ssn_t ssn_expect = ssn_disp;
      record.cycle = cycle;

      for (int slot = 0; slot <= group.size(); slot++) begin
        if (slot == marker_at) begin
          bsk_ckpt fresh = new();
          fresh.id = vif.s_disp_ckpt_id;
          note($sformatf("checkpoint %0d before slot %0d", fresh.id, slot));
          if (fresh.id != next_ckpt_id)
            tb_fail($sformatf("checkpoint id %0d given, %0d expected", fresh.id, next_ckpt_id));
          next_ckpt_id = fresh.id + 1;
          fresh.mark_lq = lq_expect;
          fresh.mark_ssn = ssn_expect;
          fresh.mark_dseq = next_dseq;
          if (group_branch) begin
            fresh.wrong_path = 0;
            fresh.mark_prog = next_prog;
            wrong_ckpt = fresh.id;
            wrong_resolve_at = cycle + 10 + longint'($urandom_range(50));
            wrong_pending = 1;
            on_wrong_path = 1;
          end else begin
            fresh.wrong_path = on_wrong_path;
            fresh.mark_prog = on_wrong_path ? -1 : (slot < group.size() ? group[slot].prog : next_prog);
          end
          if (force_marker_prog >= 0 && fresh.mark_prog == force_marker_prog)
            force_marker_prog = -1;
          if (!on_wrong_path && !group_branch && slot < group.size() &&
              group[slot].ctx_switch && group[slot].prog > ctx_applied_prog) begin
            fresh.ctx_switch = 1;
            fresh.ctx_to = group[slot].ctx;
          end
          ckpts.push_back(fresh);
          if (ckpts.size() > CkptN) tb_fail("more than 16 live checkpoints");
          if (group.size() == 0) marker_request = 0;
        end
        if (slot == group.size()) break;

        begin
          bsk_tb_op op = group[slot];
          bsk_ckpt  open = ckpts[ckpts.size()-1];
          op.dseq = next_dseq++;
          op.disp_cycle = cycle;
          op.ssn_older = vif.s_disp_ssn_older[SsnW*slot+:SsnW];
          op.silent = vif.s_disp_silent[slot];
          if (op.takes_lq()) begin
            op.lq_ptr = vif.s_disp_lq_ptr[LqpW*slot+:LqpW];
            if (op.lq_ptr != lq_expect)
              tb_fail($sformatf(
                      "slot %0d got LQ pointer %h, %h expected", slot, op.lq_ptr, lq_expect));
            lq_expect  = lq_expect + 1;
            op.lq_next = lq_expect;
            open.lq_count++;
            if (open.lq_count > ckpt_lq_peak) ckpt_lq_peak = open.lq_count;
          end
          if (op.takes_sq()) begin
            op.ssn = vif.s_disp_ssn[SsnW*slot+:SsnW];
            if (op.ssn != ssn_expect + ssn_t'(1))
              tb_fail($sformatf(
                      "slot %0d got SSN %h, %h expected", slot, op.ssn, ssn_expect + ssn_t'(1)));
            ssn_expect = op.ssn;
            if (std_kept != null && std_kept.ssn == op.ssn)
              tb_fail($sformatf("cycle %0d: SSN %h dispatched again while the data issue of its squashed store is held",
                                cycle, op.ssn));
            if (!op.takes_lq()) begin
              op.lq_ptr  = lq_expect;
              op.lq_next = lq_expect;
            end
            open.sq_count++;
            if (open.sq_count > ckpt_sq_peak) ckpt_sq_peak = open.sq_count;
            st_bcast.delete(op.ssn);
          end
          if (op.ssn_older != (op.takes_sq() ? ssn_expect - ssn_t'(1) : ssn_expect))
            tb_fail($sformatf(
                    "slot %0d got ssn_older %h, %h expected",
                    slot,
                    op.ssn_older,
                    op.takes_sq() ? ssn_expect - ssn_t'(1) : ssn_expect
                    ));
          check_silent(op);
          if (!op.wrong_path) next_prog = op.prog + 1;
          else wrong_left--;

          if (op.silent) begin
            if (replay_rollback_armed && !rollback_next && !fill_burst_now() && $urandom_range(
                    99
                ) < knobs.replay_rollback_pct) begin
              replay_rollback_armed = 0;
              replay_rollback_fired = 1;
              rollback_next = 1;
              rollback_next_id = ckpts[$urandom_range(ckpts.size()-1)].id;
              replay_rollbacks++;
            end
            op.committed = 1;
            op.state = OP_DONE;
            if (atomics != null) atomics.silent_dispatch(op);
            if (op.reads()) begin
              rpl_expect.push_back(op);
              silent_loads++;
            end
          end else if (op.is_fence()) begin
            op.state = OP_DONE;
          end else if (op.is_load() || op.is_lr()) begin
            op.state = OP_WAIT_PRED;
            record.slots[slot] = op;
          end else if (op.on_load_port()) begin
            op.state = OP_READY;
            op.ready_at = cycle + 1 + longint'($urandom_range(knobs.issue_delay_max));
            op.std_ready_at = cycle + 1 + longint'($urandom_range(knobs.issue_delay_max));
          end else begin
            op.state = OP_DONE;
            op.sta_ready_at = cycle + 1 + longint'(knobs.store_delay) +
                longint'($urandom_range(knobs.issue_delay_max));
            op.std_ready_at = cycle + 1 + longint'(knobs.store_delay) +
                longint'($urandom_range(knobs.issue_delay_max));

            // Hold some store addresses back, as a late base register would
            if (source.atomics != null && source.atomics.sta_late.exists(op.pc))
              op.sta_ready_at = cycle + longint'(source.atomics.sta_late[op.pc]);
            if (sta_late_pct != 0 && op.is_store() && $urandom_range(99) < sta_late_pct)
              op.sta_ready_at += longint'(sta_late_cycles);

            // Time the data of a store dispatched again at the SSN of a kept data issue
            // With keep_std_next both halves go out at the first chance, else the
            // data waits keep_std_hold cycles after the dispatch, so that the squashed data is alone
            // in the SQ slot for a while.
            if (std_kept_taken.exists(op.ssn)) begin
              if (cycle == std_kept_taken[op.ssn] + 1) kept_std_meets++;
              if (keep_std_next) begin
                op.sta_ready_at = cycle + 1;
                op.std_ready_at = cycle + 1;
                std_rush = op;
              end else if (op.std_ready_at < cycle + longint'(keep_std_hold)) begin
                op.std_ready_at = cycle + longint'(keep_std_hold);
              end
              note($sformatf("SSN %h dispatched again, its squashed data taken at cycle %0d",
                             op.ssn, std_kept_taken[op.ssn]));
            end
          end
          if (op.takes_sq()) std_kept_taken.delete(op.ssn);
          window.push_back(op);
          if (atomics != null) atomics.dispatched(op);
          note($sformatf("dispatch slot %0d %s%s", slot, op.describe(), op.silent ? " silent" : ""
               ));
        end
      end
      lq_tail  = lq_expect;
      ssn_disp = ssn_expect;
      pred_wait.push_back(record);
    endfunction

    // Silent flag against the commit point of this cycle
    function void check_silent(bsk_tb_op op);
      bit silent_now;
      bit silent_before;
      if (op.takes_lq()) begin
        silent_now = lqp_before(op.lq_ptr, vif.m_cmt_lq_ptr);
        silent_before = lqp_before(op.lq_ptr, lq_commit);
        if (atomics != null) begin
          silent_now |= atomics.silent_expected(op, 0);
          silent_before |= atomics.silent_expected(op, 1);
        end
      end else begin
        silent_now = ssn_not_after(op.ssn, vif.m_cmt_ssn_verify);
        silent_before = ssn_not_after(op.ssn, ssn_verify);
      end
      if (op.silent != silent_now && op.silent != silent_before)
        tb_fail($sformatf(
                "%s dispatched with silent %0d, commit point lq %h ssn %h",
                op.describe(),
                op.silent,
                lq_commit,
                ssn_verify
                ));
      if (op.wrong_path && op.silent) tb_fail({"wrong-path operation silent: ", op.describe()});
      if (op.silent && op.takes_lq() && committed_lq.exists(
              op.prog
          ) && committed_lq[op.prog] != op.lq_ptr)
        tb_fail($sformatf(
                "%s replays with LQ pointer %h, committed with %h",
                op.describe(),
                op.lq_ptr,
                committed_lq[op.prog]
                ));
      if (op.silent && op.is_store() && committed_ssn.exists(
              op.prog
          ) && committed_ssn[op.prog] != op.ssn)
        tb_fail($sformatf(
                "%s replays with SSN %h, committed with %h",
                op.describe(),
                op.ssn,
                committed_ssn[op.prog]
                ));
    endfunction

    function void sample_predictions();
      while (pred_wait.size() > 0 && pred_wait[0].cycle + 2 < cycle) void'(pred_wait.pop_front());
      if (pred_wait.size() == 0 || pred_wait[0].cycle + 2 != cycle) begin
        if (vif.m_pred_valid != 0)
          tb_fail("prediction with no group dispatched two cycles earlier");
        return;
      end
      begin
        bsk_disp_group record = pred_wait.pop_front();
        for (int slot = 0; slot < 3; slot++) begin
          bsk_tb_op op = record.slots[slot];
          bit live = op != null && op.state == OP_WAIT_PRED;
          if (live && !vif.m_pred_valid[slot]) tb_fail({"no prediction for ", op.describe()});
          if (!live) continue;
          op.pred_hit = vif.m_pred_hit[slot];
          op.pred_ssn = vif.m_pred_ssn[SsnW*slot+:SsnW];
          if (op.pred_hit && !(ssn_not_after(
                  op.pred_ssn, op.ssn_older
              ) && ssn_before(
                  ssn_complete_at_disp(op), op.pred_ssn
              )))
            tb_fail($sformatf(
                    "prediction SSN %h outside (ssn_complete, %h] for %s",
                    op.pred_ssn,
                    op.ssn_older,
                    op.describe()
                    ));
          op.state = OP_READY;
          op.ready_at = cycle + 1 + longint'($urandom_range(knobs.issue_delay_max));
        end
      end
    endfunction

    // ssn_complete only grows, so the value at prediction time is at least the one at dispatch
    ssn_t complete_history[longint];
    function ssn_t ssn_complete_at_disp(bsk_tb_op op);
      if (complete_history.exists(op.disp_cycle)) return complete_history[op.disp_cycle];
      return ssn_complete;
    endfunction

    function bsk_tb_op find_issued(int idx);
      foreach (window[i]) begin
        bsk_tb_op op = window[i];
        if (op.on_load_port() && !op.silent && op.lq_ptr[7:0] == 8'(idx) &&
            (op.state == OP_ISSUED || op.state == OP_DEFERRED))
          return op;
      end
      if (atomics != null) return atomics.find_result_op(idx);
      return null;
    endfunction

    function bit wake_satisfied(bsk_tb_op op);
      case (op.wake)
        `BSK_WAKE_NOW: return 1;
        `BSK_WAKE_STORE, `BSK_WAKE_COMPLETE: return ssn_not_after(op.wake_arg, ssn_complete);
        `BSK_WAKE_MSHR: return vif.m_wake_mshr_free;
        default: return 0;
      endcase
    endfunction

    function void take_result(int pipe);
      int idx = int'(vif.m_ldr_lq_idx[8*pipe+:8]);
      logic [1:0] status = vif.m_ldr_status[2*pipe+:2];
      bsk_tb_op op = find_issued(idx);
      if (lq_kept_taken.exists(idx) && lq_kept_taken[idx] + longint'(keep_squashed_hold) > cycle &&
          (op == null || op.issue_at < lq_kept_taken[idx]))
        tb_fail($sformatf(
                "pipe %0d result status %0d for LQ index %h, whose squashed issue was taken at cycle %0d",
                pipe,
                status,
                idx,
                lq_kept_taken[idx]
                ));
      if (op == null)
        tb_fail($sformatf("pipe %0d result for LQ index %h with no issue outstanding", pipe, idx));
      if (idx % 2 != pipe) tb_fail($sformatf("LQ index %h returned on pipe %0d", idx, pipe));
      if (op.state == OP_ISSUED && op.result_at != cycle)
        tb_fail($sformatf(
                "%s issued at cycle %0d, result at %0d, expected %0d",
                op.describe(),
                op.issue_at,
                cycle,
                op.result_at
                ));
      if (rollback_now && !op.performed && !lqp_before(
              op.lq_ptr, vif.m_cmt_lq_ptr
          ) && op.dseq >= find_ckpt(
              rollback_id
          ).mark_dseq)
        tb_fail({"result in the cycle of the rollback that squashes ", op.describe()});
      if (op.state == OP_DEFERRED && status == `BSK_RES_REPLAY)
        tb_fail({"REPLAY as the final result of a deferred operation: ", op.describe()});

      // An access issued under an older context, which its switch will squash,
      // may find device memory where the model expects none
      if (atomics != null && op.issue_ctx == op.ctx)
        atomics.check_result(op, status, vif.m_ldr_data[64*pipe+:64]);

      note($sformatf(
           "result pipe %0d status %0d data %h wake %0d arg %h for %s",
           pipe,
           status,
           vif.m_ldr_data[64*pipe+:64],
           vif.m_ldr_wake[3*pipe+:3],
           vif.m_ldr_wake_arg[SsnW*pipe+:SsnW],
           op.describe()
           ));
      // Results under the context the model used must agree with its fault
      if (op.issue_ctx == op.ctx) begin
        if (status == `BSK_RES_DATA && op.fault)
          tb_fail({"DATA result, the model expects a fault: ", op.describe()});
        if (status == `BSK_RES_FAULT && !op.fault)
          tb_fail($sformatf(
                  "FAULT result cause %0d tval %h, the model expects none: %s",
                  vif.m_ldr_cause[4*pipe+:4],
                  vif.m_ldr_data[64*pipe+:64],
                  op.describe()
                  ));
        if (status == `BSK_RES_FAULT && (vif.m_ldr_cause[4*pipe+:4] != op.cause ||
            vif.m_ldr_data[64*pipe+:64] != op.tval))
          tb_fail($sformatf(
                  "FAULT result cause %0d tval %h, the model expects cause %0d tval %h: %s",
                  vif.m_ldr_cause[4*pipe+:4],
                  vif.m_ldr_data[64*pipe+:64],
                  op.cause,
                  op.tval,
                  op.describe()
                  ));
      end

      // Count the NOW replays of one load in a row
      if (status == `BSK_RES_REPLAY && vif.m_ldr_wake[3*pipe+:3] == `BSK_WAKE_NOW) begin
        if (!now_run.exists(op.dseq)) now_run[op.dseq] = 0;
        now_run[op.dseq]++;
        if (now_run[op.dseq] > now_run_max) begin
          now_run_max = now_run[op.dseq];
          now_run_op  = $sformatf("%s, last at cycle %0d", op.describe(), cycle);
        end
      end else if (now_run.exists(op.dseq)) now_run.delete(op.dseq);

      // Count the MSHR replays of one load in a row
      if (status == `BSK_RES_REPLAY && vif.m_ldr_wake[3*pipe+:3] == `BSK_WAKE_MSHR) begin
        if (!mshr_run.exists(op.dseq)) mshr_run[op.dseq] = 0;
        mshr_run[op.dseq]++;
        if (mshr_run[op.dseq] > mshr_run_max) begin
          mshr_run_max = mshr_run[op.dseq];
          mshr_run_op  = $sformatf("%s, last at cycle %0d", op.describe(), cycle);
        end
      end else if (mshr_run.exists(op.dseq)) mshr_run.delete(op.dseq);

      // Follow each load from its first issue
      if (!load_first_issue.exists(op.dseq)) begin
        load_first_issue[op.dseq] = op.issue_at;
        load_fill_replays[op.dseq] = 0;
        load_replay_count[op.dseq] = 0;
        load_data_first[op.dseq] = load_data_results;
      end
      if (status == `BSK_RES_REPLAY) begin
        load_replay_count[op.dseq]++;
        if (vif.m_ldr_wake[3*pipe+:3] == `BSK_WAKE_FILL) load_fill_replays[op.dseq]++;
      end else if (status == `BSK_RES_DATA && op.state == OP_ISSUED) begin
        note_load_wait(op);
        load_data_results++;
      end

      case (status)
        `BSK_RES_DATA: begin
          if (!op.is_split() && op.state == OP_ISSUED) hit_latency.push_back(cycle - op.issue_at);
          if (atomics != null && op.state == OP_DEFERRED)
            atomics.take_value(op, vif.m_ldr_data[64*pipe+:64], "load-result");
          op.value = vif.m_ldr_data[64*pipe+:64];
          op.have_value = 1;
          op.state = OP_DONE;
        end
        `BSK_RES_REPLAY: begin
          op.wake = vif.m_ldr_wake[3*pipe+:3];
          op.wake_arg = vif.m_ldr_wake_arg[SsnW*pipe+:SsnW];
          replays++;
          replays_by_wake[op.wake]++;
          if (op.wake == `BSK_WAKE_MSHR) mshr_wakes++;
          check_wake_promise(op);
          op.state = OP_WAIT_WAKE;
          if (wake_satisfied(op)) begin
            op.state = OP_READY;
            op.ready_at = cycle + 1 + longint'($urandom_range(knobs.issue_delay_max / 2));
          end
          if (op.wake == `BSK_WAKE_NOW && now_reissue >= 0) begin
            op.ready_at = cycle + longint'(now_reissue) + longint'($urandom_range(now_reissue_skew));
            ld_now[pipe] = op;
          end
          if (op.wake == `BSK_WAKE_MSHR && mshr_reissue >= 0 && op.state == OP_READY)
            op.ready_at = cycle + longint'(mshr_reissue);
        end
        `BSK_RES_FAULT: begin
          if (atomics != null && op.state == OP_DEFERRED) begin
            atomics.reservation.note_clear(cycle);
            if (op.performed && (op.is_amo() || op.is_sc())) model.rmw_drop(op);
          end
          op.state = OP_DONE;
          fault_results++;
          note($sformatf("fault cause %0d on %s", vif.m_ldr_cause[4*pipe+:4], op.describe()));
        end
        default: op.state = OP_DEFERRED;
      endcase
    endfunction

    // Keep the longest load wait, the most FILL replays and the watched load's figures
    function void note_load_wait(bsk_tb_op op);
      longint waited = cycle - load_first_issue[op.dseq];
      int fills = load_fill_replays[op.dseq];
      int count = load_replay_count[op.dseq];
      string where = $sformatf("%s, cycles %0d to %0d", op.describe(), load_first_issue[op.dseq],
                               cycle);
      if (waited > load_wait_max) begin
        load_wait_max = waited;
        load_wait_fills = fills;
        load_wait_replays = count;
        load_wait_others = load_data_results - load_data_first[op.dseq];
        load_wait_op = where;
      end
      if (fills > fill_replays_max) begin
        fill_replays_max = fills;
        fill_replays_wait = waited;
        fill_replays_op = where;
      end
      if (op.prog == knobs.watch_prog && !op.wrong_path) begin
        watch_wait = waited;
        watch_fills = fills;
        watch_replays = count;
      end
      load_first_issue.delete(op.dseq);
      load_fill_replays.delete(op.dseq);
      load_replay_count.delete(op.dseq);
      load_data_first.delete(op.dseq);
    endfunction

    // The unit never names a wake that a broadcast before the result cycle already satisfied.
    // An MSHR can be freed by a fill and taken again by this load, so only fills from the
    // S3 cycle of the access on count for FILL and TLB.
    function void check_wake_promise(bsk_tb_op op);
      int arg = int'(op.wake_arg);
      longint first = op.issue_at + (op.is_split() ? 4 : 3);
      case (op.wake)
        `BSK_WAKE_STORE:
        if (st_bcast.exists(op.wake_arg) && st_bcast[op.wake_arg] < cycle)
          tb_fail($sformatf(
                  "%s told to wait for store %h broadcast at cycle %0d",
                  op.describe(),
                  op.wake_arg,
                  st_bcast[op.wake_arg]
                  ));
        `BSK_WAKE_FILL:
        if (fill_bcast.exists(arg) && fill_bcast[arg] >= first && fill_bcast[arg] < cycle)
          tb_fail($sformatf(
                  "%s told to wait for MSHR %0d filled at cycle %0d",
                  op.describe(),
                  arg,
                  fill_bcast[arg]
                  ));
        `BSK_WAKE_TLB:
        if (tlb_bcast >= first && tlb_bcast < cycle)
          tb_fail($sformatf(
                  "%s told to wait for a TLB fill seen at cycle %0d", op.describe(), tlb_bcast));
        default: ;
      endcase
    endfunction

    function void take_wakes();
      for (int slot = 0; slot < 2; slot++) begin
        if (!vif.m_wake_st_valid[slot]) continue;
        st_bcast[vif.m_wake_st_ssn[SsnW*slot+:SsnW]] = cycle;
        note($sformatf("store broadcast SSN %h", vif.m_wake_st_ssn[SsnW*slot+:SsnW]));
      end

      // A store is broadcast only once its own address and data are in, or its address faults
      // An address issued under an older context, which its switch will squash, may fault
      // where the model expects none, so that store is left out.
      for (int slot = 0; slot < 2; slot++) begin
        bsk_tb_op store;
        if (!check_stray || !vif.m_wake_st_valid[slot]) continue;
        store = find_ssn(vif.m_wake_st_ssn[SsnW*slot+:SsnW]);
        if (store == null || !store.is_store() || store.silent || store.disp_cycle >= cycle) continue;
        if (store.sta_sent && sta_issue_ctx.exists(store.dseq) &&
            sta_issue_ctx[store.dseq] != store.ctx)
          continue;
        if (!(store.sta_sent && (store.std_sent || store.fault)))
          tb_fail($sformatf("cycle %0d: store broadcast on m_wake_st before its address and data were issued: %s",
                            cycle, store.describe()));
      end
      if (vif.m_wake_fill_valid) fill_bcast[int'(vif.m_wake_fill_mshr)] = cycle;
      if (vif.m_wake_tlb) tlb_bcast = cycle;

      foreach (window[i]) begin
        bsk_tb_op op = window[i];
        bit wake = 0;
        if (op.state != OP_WAIT_WAKE) continue;
        case (op.wake)
          `BSK_WAKE_STORE:
          wake = ssn_not_after(op.wake_arg, ssn_complete) ||
              (vif.m_wake_st_valid[0] && vif.m_wake_st_ssn[0+:SsnW] == op.wake_arg) ||
              (vif.m_wake_st_valid[1] && vif.m_wake_st_ssn[SsnW+:SsnW] == op.wake_arg);
          `BSK_WAKE_COMPLETE: wake = ssn_not_after(op.wake_arg, ssn_complete);
          `BSK_WAKE_FILL:
          wake = vif.m_wake_fill_valid && vif.m_wake_fill_mshr == op.wake_arg[`BSK_MSHR_W-1:0];
          `BSK_WAKE_TLB: wake = vif.m_wake_tlb;
          `BSK_WAKE_MSHR: wake = vif.m_wake_mshr_free;
          default: wake = 1;
        endcase
        if (wake) begin
          op.state = OP_READY;
          op.ready_at = cycle + 1 + longint'(knobs.wake_hold);
          if (op.wake == `BSK_WAKE_MSHR && mshr_reissue >= 0)
            op.ready_at = cycle + longint'(mshr_reissue);
        end
      end
    endfunction

    // Replay values come in dispatch order. A value still owed to a dispatch that a
    // later rollback discarded may come as well, so it is matched by index.
    function void take_replays();
      for (int slot = 0; slot < 2; slot++) begin
        int idx;
        logic [63:0] data;
        bsk_tb_op op = null;
        if (!vif.m_rpl_valid[slot]) continue;
        idx  = int'(vif.m_rpl_lq_idx[8*slot+:8]);
        data = vif.m_rpl_data[64*slot+:64];
        note($sformatf("replay slot %0d index %h data %h", slot, idx, data));
        if (rpl_expect.size() != 0 && rpl_expect[0].lq_ptr[7:0] == 8'(idx)) begin
          op = rpl_expect.pop_front();
        end else begin
          foreach (rpl_stale[i]) begin
            if (rpl_stale[i].lq_ptr[7:0] == 8'(idx)) begin
              op = rpl_stale[i];
              rpl_stale.delete(i);
              break;
            end
          end
        end
        if (op == null)
          tb_fail($sformatf(
                  "replay value for LQ index %h, expected index %s",
                  idx,
                  rpl_expect.size() != 0 ? $sformatf(
                      "%h", rpl_expect[0].lq_ptr[7:0]
                  ) : "none"
                  ));
        silent_value(op, data);
      end
    endfunction

    // A silent load gets exactly its committed value
    function void silent_value(bsk_tb_op op, logic [63:0] data);
      if (atomics != null && atomics.replay_value(op, data)) return;
      foreach (final_wait[i]) begin
        if (final_wait[i].prog == op.prog && final_wait[i].mismatch_wait) begin
          final_wait[i].value = data;
          final_wait[i].have_value = 1;
          final_wait[i].mismatch_wait = 0;
          flush_final(0);
          return;
        end
      end
      if (!committed_value.exists(op.prog)) flush_final(1);
      if (!committed_value.exists(op.prog))
        tb_fail({"replay value for a load never committed: ", op.describe()});
      if (committed_value[op.prog] != data)
        tb_fail($sformatf(
                "replay of %s gave %h, committed value %h",
                op.describe(),
                data,
                committed_value[op.prog]
                ));
    endfunction

    // Check committed loads in commit order once their value can no longer change
    function void flush_final(bit all);
      while (final_wait.size() > 0) begin
        bsk_tb_op op = final_wait[0];
        if (op.mismatch_wait) break;
        if (!all && op.commit_cycle + MismatchGrace > cycle) break;
        if (!op.have_value && op.deferred() && !(all && idle())) break;
        void'(final_wait.pop_front());
        if (atomics == null || !atomics.final_value(op)) begin
          sb.load_final(op);
          if (atomics != null) atomics.after_final(op);
        end
        committed_value[op.prog] = op.value;
        if (source.spike != null) source.spike.check_load(op, this);
      end
    endfunction

    // Translate a committed access again under the page tables of its commit
    // cycle. The stale-walk test remaps pages under traffic, and the expected
    // addresses it drew must be the ones in force when each access commits.
    longint translations_checked;

    function void check_commit_translation(bsk_tb_op op);
      bsk_access result;
      if (knobs.name != "sfence_stale" || op.ctx == 0) return;
      result = check_access(source.contexts[op.ctx], op.va, op.bytes(), op.is_store());
      if (result.fault != op.fault)
        tb_fail({"the fault at commit differs from the expected one: ", op.describe()});
      for (int i = 0; i < op.bytes(); i++) begin
        if (result.byte_pa[i] != op.byte_pa[i])
          tb_fail($sformatf(
                  "byte %0d of %s translates to %h at its commit, expected %h",
                  i,
                  op.describe(),
                  result.byte_pa[i],
                  op.byte_pa[i]
                  ));
      end
      translations_checked++;
    endfunction

    function void take_commits();
      lqp_t new_commit = vif.m_cmt_lq_ptr;
      ssn_t new_verify = vif.m_cmt_ssn_verify;
      ssn_t new_complete = vif.m_cmt_ssn_complete;

      if (lqp_before(new_commit, lq_commit))
        tb_fail($sformatf("lq_commit moved back from %h to %h", lq_commit, new_commit));
      if (ssn_before(new_verify, ssn_verify))
        tb_fail($sformatf("ssn_verify moved back from %h to %h", ssn_verify, new_verify));
      if (ssn_before(new_complete, ssn_complete))
        tb_fail($sformatf("ssn_complete moved back from %h to %h", ssn_complete, new_complete));
      if (ssn_before(new_verify, new_complete))
        tb_fail($sformatf("ssn_complete %h passed ssn_verify %h", new_complete, new_verify));
      if (new_commit != lq_commit || new_verify != ssn_verify) last_progress = cycle;

      // Time each store from its commit to its completion
      for (ssn_t ssn = ssn_verify + 1; ssn != ssn_t'(new_verify + 1); ssn++) begin
        bsk_tb_op store = find_ssn(ssn);
        if (store != null && store.prog >= store_wait_from) store_verified_at[ssn] = cycle;
      end
      for (ssn_t ssn = ssn_complete + 1; ssn != ssn_t'(new_complete + 1); ssn++) begin
        if (!store_verified_at.exists(ssn)) continue;
        if (cycle - store_verified_at[ssn] > store_wait_max) begin
          store_wait_max = cycle - store_verified_at[ssn];
          store_wait_ssn = ssn;
          store_wait_at = cycle;
        end
        store_verified_at.delete(ssn);
      end

      // Measure how long commit stands still while loads wait behind it
      if (new_commit != lq_commit || lq_commit == lq_tail) commit_moved_at = cycle;
      else if (cycle - commit_moved_at > commit_stall_max) begin
        commit_stall_max = cycle - commit_moved_at;
        commit_stall_at =
            $sformatf("LQ index %h, cycles %0d to %0d", lq_commit[7:0], commit_moved_at, cycle);
      end

      // Loads passed by lq_commit, in program order
      if (atomics != null) atomics.peek_replays();
      if (new_commit != lq_commit && atomics != null) atomics.commit_pending(new_commit);
      if (new_commit != lq_commit) begin
        foreach (window[i]) begin
          bsk_tb_op op = window[i];
          if (!op.takes_lq() || op.committed) continue;
          if (!lqp_before(op.lq_ptr, new_commit)) continue;
          if (op.wrong_path) tb_fail({"wrong-path load committed: ", op.describe()});
          if (op.fault) tb_fail({"committed although the model expects a fault: ", op.describe()});
          op.committed = 1;
          op.commit_cycle = cycle;
          committed_lq[op.prog] = op.lq_ptr;
          if (op.prog > last_committed_prog) last_committed_prog = op.prog;
          if (op.is_fence()) begin
            fences_committed++;
            if (op.fence_holds_loads()) begin
              fence_wait = 1;
              fence_wait_ssn = op.ssn_older;
              fence_unc_need = op.unc_before;
            end
            continue;
          end
          if (atomics != null && atomics.commit_lq(op)) continue;
          // Loads behind a W or O to R fence wait for the older stores to complete
          if (fence_wait) begin
            if (ssn_before(new_complete, fence_wait_ssn))
              tb_fail($sformatf(
                      "%s committed with ssn_complete %h before the fence's ssn_older %h",
                      op.describe(),
                      new_complete,
                      fence_wait_ssn
                      ));
            if (model.unc_seen < model.unc_kept + longint'(fence_unc_need))
              tb_fail($sformatf(
                      "%s committed after a fence with %0d of %0d older device writes seen",
                      op.describe(),
                      model.unc_seen,
                      model.unc_kept + longint'(fence_unc_need)
                      ));
            fence_held_loads++;
          end
          if (check_stray && !op.silent && op.issues == 0)
            tb_fail({"load committed without an issue of its own: ", op.describe()});
          check_commit_translation(op);
          loads_committed++;
          if (op.crosses_page()) cross_loads_committed++;
          final_wait.push_back(op);
        end
      end

      // Stores reached by ssn_verify, in SSN order
      while (ssn_before(
          ssn_verify, new_verify
      )) begin
        bsk_tb_op op;
        ssn_verify = ssn_verify + 1;
        op = find_ssn(ssn_verify);
        if (op == null)
          tb_fail($sformatf("ssn_verify reached %h, no store dispatched with it", ssn_verify));
        if (op.wrong_path) tb_fail({"wrong-path store committed: ", op.describe()});
        if (op.fault) tb_fail({"committed although the model expects a fault: ", op.describe()});
        if (!op.is_store()) begin
          if (op.sq_committed) continue;
          committed_ssn[op.prog] = op.ssn;
          stores_verified++;
          atomics.commit_sq(op);
          note({"commit SQ part of ", op.describe()});
          continue;
        end
        if (op.committed) continue;
        if (check_stray && !op.silent && !(op.sta_sent && op.std_sent))
          tb_fail($sformatf("cycle %0d: store committed before its address and data were issued: %s",
                            cycle, op.describe()));
        if (atomics != null) atomics.check_store_order(op);
        op.committed = 1;
        op.commit_cycle = cycle;
        committed_ssn[op.prog] = op.ssn;
        if (op.prog > last_committed_prog) last_committed_prog = op.prog;
        stores_verified++;
        if (op.crosses_page()) cross_stores_committed++;
        check_commit_translation(op);
        model.store_commit(op);
        note({"commit ", op.describe()});
      end

      if (new_complete != ssn_complete) note($sformatf("ssn_complete %h", new_complete));
      lq_commit = new_commit;
      ssn_complete = new_complete;
      complete_history[cycle] = ssn_complete;
      if (source.spike != null) source.spike.note_complete(cycle, ssn_complete);
      if (complete_history.exists(cycle - 64)) complete_history.delete(cycle - 64);
      model.complete_upto(ssn_complete, cycle);
      if (atomics != null) atomics.track_complete(ssn_complete);
      flush_final(0);
    endfunction

    function void take_rbq();
      if (!vif.m_rbq_valid) begin
        if (rbq_open)
          tb_fail($sformatf(
                  "rollback request to checkpoint %0d dropped without that rollback", rbq_open_ckpt
                  ));
        return;
      end
      if (rbq_done_at == cycle) return;
      if (atomics != null && !rbq_open && vif.m_rbq_kind == `BSK_RBQ_FAULT)
        atomics.reservation.note_clear(cycle);
      rbq_open = 1;
      rbq_open_ckpt = vif.m_rbq_ckpt;
      note($sformatf(
           "rollback request kind %0d checkpoint %0d lq %h ssn %h",
           vif.m_rbq_kind,
           vif.m_rbq_ckpt,
           vif.m_rbq_lq_ptr,
           vif.m_rbq_ssn
           ));
      case (vif.m_rbq_kind)
        `BSK_RBQ_MISMATCH: begin
          bsk_tb_op op = null;
          foreach (final_wait[i]) if (final_wait[i].lq_ptr == vif.m_rbq_lq_ptr) op = final_wait[i];
          if (op == null)
            tb_fail($sformatf(
                    "MISMATCH request at LQ pointer %h names no load committed in the last %0d cycles",
                    vif.m_rbq_lq_ptr,
                    MismatchGrace
                    ));
          op.mismatch_wait = 1;
        end
        `BSK_RBQ_SPLIT:
        if (!rollback_now) begin
          foreach (window[i]) begin
            bsk_tb_op op = window[i];
            if (op.lq_ptr == vif.m_rbq_lq_ptr && op.ssn_older == vif.m_rbq_ssn && !op.wrong_path) begin
              force_marker_prog = op.prog;
              break;
            end
          end
        end
        `BSK_RBQ_FAULT: if (!rollback_now) check_fault_request();
        `BSK_RBQ_REFETCH: if (atomics != null) atomics.refetch(vif.m_rbq_ckpt);
        default: ;
      endcase
      // A rollback in this cycle to the named checkpoint or an older one answers the request
      if (rollback_now) begin
        if (!ckpt_live(vif.m_rbq_ckpt) || vif.m_rbq_ckpt == rollback_id) rbq_open = 0;
        return;
      end
      if (!ckpt_live(vif.m_rbq_ckpt))
        tb_fail($sformatf("rollback request to checkpoint %0d, not live", vif.m_rbq_ckpt));
      rbq_seen++;
      rollback_next = 1;
      rollback_next_id = vif.m_rbq_ckpt;
    endfunction

    // The FAULT request must name the oldest uncommitted operation, which the model
    // expects to fault with this cause and tval
    function void check_fault_request();
      bsk_tb_op op = null;
      if (atomics != null) op = atomics.oldest_pending();
      foreach (window[i]) begin
        if (op != null) break;
        if (window[i].committed || window[i].silent || window[i].wrong_path) continue;
        op = window[i];
        break;
      end
      if (op == null)
        tb_fail($sformatf(
                "FAULT request cause %0d tval %h at LQ pointer %h with nothing uncommitted",
                vif.m_rbq_cause,
                vif.m_rbq_tval,
                vif.m_rbq_lq_ptr
                ));
      if (!op.fault)
        tb_fail($sformatf(
                "FAULT request cause %0d tval %h lq %h ssn %h, the model expects no fault for %s",
                vif.m_rbq_cause,
                vif.m_rbq_tval,
                vif.m_rbq_lq_ptr,
                vif.m_rbq_ssn,
                op.describe()
                ));
      if (vif.m_rbq_cause != op.cause || vif.m_rbq_tval != op.tval)
        tb_fail($sformatf(
                "FAULT request cause %0d tval %h for %s, model expects cause %0d tval %h",
                vif.m_rbq_cause,
                vif.m_rbq_tval,
                op.describe(),
                op.cause,
                op.tval
                ));
      if (vif.m_rbq_lq_ptr != op.lq_ptr ||
          (vif.m_rbq_ssn != op.ssn_older && !(op.is_store() && vif.m_rbq_ssn == op.ssn)))
        tb_fail($sformatf(
                "FAULT request at lq %h ssn %h, faulting operation is %s",
                vif.m_rbq_lq_ptr,
                vif.m_rbq_ssn,
                op.describe()
                ));
      if (op.tval_alt != op.tval) begin
        traps_second_part++;
        tval_of_part += longint'(vif.m_rbq_tval == op.tval);
      end
      trap_pending = 1;
      trap_op = op;
    endfunction

    // Apply a rollback sent this cycle
    function void do_rollback();
      bsk_ckpt target = find_ckpt(rollback_id);
      bsk_tb_op kept[$];
      bsk_tb_op squashed[$];
      if (rbq_open) begin
        int open_index = -1;
        int target_index = -1;
        foreach (ckpts[i]) begin
          if (ckpts[i].id == rbq_open_ckpt) open_index = i;
          if (ckpts[i] == target) target_index = i;
        end
        if (target_index <= open_index) begin
          rbq_open = 0;
          rbq_done_at = cycle;
        end
      end
      rollbacks++;
      if (ssn_before(target.mark_ssn, ssn_complete)) rollbacks_behind_complete++;
      if (cycle == last_rollback + 1 && rollback_id == last_rollback_id) same_rollback_pairs++;
      last_rollback_id = rollback_id;

      // Trap at the faulting operation: drop it and continue on a new path
      if (trap_pending && rbq_done_at == cycle) begin
        traps++;
        if ((trap_op.is_amo() || trap_op.is_sc()) && trap_op.cause == `BSK_CAUSE_ST_PAGE) begin
          atomic_page_traps++;
          if (trap_op.va[63:12] == ReadOnlyPageVa[63:12]) atomic_read_only_traps++;
        end
        if (trap_op.crosses_page()) cross_traps++;
        if (trap_op.va[63:12] == DevicePageVa[63:12] && trap_op.cause == `BSK_CAUSE_ST_MISALIGN)
          device_misalign_traps++;
        if (trap_op.va[63:12] == PmaGapVa[63:12] &&
            (trap_op.cause == `BSK_CAUSE_LD_ACCESS || trap_op.cause == `BSK_CAUSE_ST_ACCESS))
          pma_gap_traps++;
        if (trap_op.va[63:12] == WalkReservedVa[63:12] &&
            (trap_op.cause == `BSK_CAUSE_LD_ACCESS || trap_op.cause == `BSK_CAUSE_ST_ACCESS))
          walk_reserved_traps++;
        $display("[core] cycle %0d: trap cause %0d at %s", cycle, trap_op.cause,
                 trap_op.describe());
        if (source.atomics != null) source.atomics.io_note(trap_op);
        source.truncate(trap_op.prog, trap_op.ctx);
        if (atomics != null) atomics.forget_after(trap_op.prog - 1);

        // Undo a switch applied at the trapping operation, which belongs to the
        // dropped path. The new operation there starts its own switch if its
        // context differs from the one before it.
        if (ctx_applied_prog >= trap_op.prog) begin
          ctx_live = trap_op.prog > 0 ? source.ops[trap_op.prog-1].ctx : 0;
          ctx_applied_prog = trap_op.prog - 1;
          foreach (ckpts[i]) if (ckpts[i].mark_prog >= trap_op.prog) ckpts[i].ctx_switch = 0;
        end
        if (knobs.ops < trap_op.prog + 1) knobs.ops = trap_op.prog + 1;
      end
      trap_pending = 0;
      note($sformatf(
           "rollback to checkpoint %0d mark lq %h ssn %h prog %0d",
           rollback_id,
           target.mark_lq,
           target.mark_ssn,
           target.mark_prog
           ));
      if (atomics != null) atomics.rollback(target);
      while (ckpts[ckpts.size()-1] != target) void'(ckpts.pop_back());
      target.lq_count = 0;
      target.sq_count = 0;
      foreach (window[i]) begin
        bsk_tb_op op = window[i];
        if (op.dseq < target.mark_dseq) begin
          kept.push_back(op);
          if (op.state == OP_WAIT_WAKE) begin
            op.state = OP_READY;
            op.ready_at = cycle + 1;
          end
        end else begin
          if (!op.committed) op.state = OP_DONE;
          squashed.push_back(op);
        end
      end
      window = kept;
      foreach (rpl_expect[i]) begin
        if (rpl_expect[i].dseq >= target.mark_dseq) rpl_stale.push_back(rpl_expect[i]);
      end
      begin
        bsk_tb_op still[$];
        foreach (rpl_expect[i]) begin
          if (rpl_expect[i].dseq < target.mark_dseq) still.push_back(rpl_expect[i]);
        end
        rpl_expect = still;
      end
      foreach (ld_hold[port]) begin
        if (ld_hold[port] != null && ld_hold[port].dseq >= target.mark_dseq) begin
          if (keep_squashed_pct != 0) ld_kept[port] = ld_hold[port];
          ld_hold[port] = null;
        end
      end
      if (sta_hold != null && sta_hold.dseq >= target.mark_dseq) begin
        if (keep_squashed_pct != 0) sta_kept = sta_hold;
        sta_hold = null;
      end
      if (std_hold != null && std_hold.dseq >= target.mark_dseq) std_hold = null;
      if (std_rush != null && std_rush.dseq >= target.mark_dseq) std_rush = null;
      if (keep_std_pct != 0 && std_kept == null) keep_std_issue(target, squashed);
      foreach (pred_wait[i]) begin
        for (int slot = 0; slot < 3; slot++)
        if (pred_wait[i].slots[slot] != null && pred_wait[i].slots[slot].dseq >= target.mark_dseq)
          pred_wait[i].slots[slot] = null;
      end

      lq_tail = target.mark_lq;
      ssn_disp = target.mark_ssn;
      next_prog = target.mark_prog;
      next_ckpt_id = target.id + 1;
      on_wrong_path = 0;
      wrong_pending = 0;
      last_rollback = cycle;
      replay_rollback_armed = !replay_rollback_fired;
      replay_rollback_fired = 0;
      hzn_dseq = -1;
      foreach (window[i]) if (window[i].committed || window[i].silent) hzn_dseq = window[i].dseq;
      hzn_sent_cycle.delete();
      hzn_sent_dseq.delete();
    endfunction

    // Choose a squashed store whose data goes out in the cycle after the rollback
    // A store refused in the rollback cycle comes first, else any squashed store
    // whose data was ready and not yet sent, because each store sends its data
    // once. The squashed copy read its data register on the squashed path, so
    // every byte of the value is changed, and a unit that credits it to the store
    // dispatched again at that SSN writes bytes that the reference model does not
    // expect.
    function void keep_std_issue(bsk_ckpt target, bsk_tb_op squashed[$]);
      bsk_tb_op choice[$];
      logic [63:0] flip;
      if ($urandom_range(99) >= keep_std_pct) return;
      if (std_driven != null && std_driven.is_store() && std_driven.dseq >= target.mark_dseq &&
          !std_driven.std_sent)
        choice.push_back(std_driven);
      else
        foreach (squashed[i])
          if (squashed[i].is_store() && !squashed[i].silent && !squashed[i].committed &&
              !squashed[i].std_sent && squashed[i].std_ready_at <= cycle)
            choice.push_back(squashed[i]);

      // Take the first SSN after the mark where there is one, because it is
      // dispatched again first, and only that SSN with keep_std_next
      begin
        bsk_tb_op first[$];
        foreach (choice[i]) if (choice[i].ssn == target.mark_ssn + ssn_t'(1)) first.push_back(choice[i]);
        if (first.size() != 0 || keep_std_next) choice = first;
      end
      if (choice.size() == 0) return;
      std_kept = choice[$urandom_range(choice.size()-1)];
      for (int i = 0; i < 8; i++) flip[8*i+:8] = 8'(1 + $urandom_range(254));
      std_kept_data = std_kept.data ^ flip;
      note($sformatf("squashed store data %h kept for the next cycle: %s", std_kept_data,
                     std_kept.describe()));
    endfunction

    // First cycle since the last rollback in which a horizon past an operation
    // was sent, or -1
    function longint horizon_past(longint dseq);
      while (hzn_sent_dseq.size() > 0 && hzn_sent_dseq[0] < dseq) begin
        void'(hzn_sent_cycle.pop_front());
        void'(hzn_sent_dseq.pop_front());
      end
      return hzn_sent_cycle.size() > 0 ? hzn_sent_cycle[0] : -1;
    endfunction

    function void csr_read(logic [11:0] addr, bit expect_error = 0);
      bsk_csr_access access = new(addr, 0, 0, expect_error);
      csr_queue.push_back(access);
    endfunction

    function void csr_write(logic [11:0] addr, logic [63:0] data, bit expect_error = 0);
      bsk_csr_access access = new(addr, 1, data, expect_error);
      csr_queue.push_back(access);
    endfunction

    function bit csr_idle();
      return csr_queue.size() == 0 && !csr_busy && !csr_wait_resp;
    endfunction

    function void take_csr();
      if (csr_wait_resp) begin
        int key = int'(csr_resp.addr);
        if (!vif.s_csr_rvalid) tb_fail("no CSR response in the cycle after acceptance");
        csr_resp.error = vif.s_csr_error;
        csr_resp.rdata = vif.s_csr_rdata;
        csr_done.push_back(csr_resp);
        if (vif.s_csr_error != csr_resp.expect_error)
          tb_fail($sformatf(
                  "CSR %s %h answered with error %0d",
                  csr_resp.write ? "write" : "read",
                  csr_resp.addr,
                  vif.s_csr_error
                  ));
        if (csr_resp.write && vif.s_csr_rdata != 0)
          tb_fail($sformatf(
                  "CSR write %h answered with read data %h", csr_resp.addr, vif.s_csr_rdata));
        if (csr_resp.write) csr_last.delete(key);
        else if (!csr_resp.expect_error) begin
          if (key >= int'(`BSK_CSR_CNT_BASE) && csr_last.exists(
                  key
              ) && vif.s_csr_rdata < csr_last[key])
            tb_fail($sformatf(
                    "counter %h moved back from %0d to %0d",
                    csr_resp.addr,
                    csr_last[key],
                    vif.s_csr_rdata
                    ));
          csr_last[key]  = vif.s_csr_rdata;
          csr_value[key] = vif.s_csr_rdata;
          csr_accepted[key] = csr_resp.accepted;
        end
        csr_wait_resp = 0;
      end else if (vif.s_csr_rvalid) tb_fail("CSR response with no access outstanding");
      if (csr_busy && vif.s_csr_ready) begin
        csr_resp = csr_now;
        csr_resp.accepted = cycle;
        csr_busy = 0;
        csr_wait_resp = 1;
      end
    endfunction

    function void sample ();
      if (in_reset) return;

      // Dispatch handshake
      if (cycle == last_rollback + 1 && vif.s_disp_ready)
        tb_fail("s_disp_ready high in the cycle after a rollback");
      if (rollback_now && !vif.s_disp_ready) rollback_cycles_not_ready++;
      if (vif.s_disp_ckpt_full != ckpt_full_expected())
        tb_fail($sformatf(
                "s_disp_ckpt_full %0d, open checkpoint holds %0d LQ and %0d SQ operations",
                vif.s_disp_ckpt_full,
                ckpts[ckpts.size()-1].lq_count,
                ckpts[ckpts.size()-1].sq_count
                ));
      if (group_driven && vif.s_disp_ready) begin
        accept_group();
        group_driven = 0;
        group.delete();
      end

      // Issue handshakes
      for (int port = 0; port < 2; port++) begin
        if (ld_kept[port] != null && vif.s_ld_ready[port]) begin
          lq_kept_taken[int'(ld_kept[port].lq_ptr[7:0])] = cycle;
          kept_loads_taken++;
          note($sformatf("squashed issue taken on port %0d: %s", port, ld_kept[port].describe()));
          ld_kept[port] = null;
        end else if (ld_hold[port] != null && vif.s_ld_ready[port]) begin
          bsk_tb_op op = ld_hold[port];
          op.state = OP_ISSUED;
          op.issue_at = cycle;
          op.issue_ctx = ctx_live;
          // A misaligned LR, SC or AMO faults without being split
          op.result_at = cycle + (op.is_split() && !op.is_lr() && !op.is_sc() && !op.is_amo() ?
                                  5 : 4);
          op.issues++;
          issues++;
          if (rollback_now) rollback_cycle_issues++;
          else if (!op.is_lr() && !op.is_sc() && !op.is_amo()) note_split_issue(op);
          note($sformatf("issue port %0d %s", port, op.describe()));
          if (ld_now[port] == op) ld_now[port] = null;
          ld_hold[port] = null;
        end
      end
      if (sta_kept != null && vif.s_sta_ready) begin
        ssn_kept_taken[sta_kept.ssn] = cycle;
        kept_stas_taken++;
        note({"squashed store address taken: ", sta_kept.describe()});
        sta_kept = null;
      end else if (sta_hold != null && vif.s_sta_ready) begin
        note({"store address issued: ", sta_hold.describe()});
        sta_issue_ctx[sta_hold.dseq] = ctx_live;
        sta_hold.sta_sent = 1;
        if (!rollback_now) note_split_issue(sta_hold);
        sta_hold.sta_at = cycle;
        sta_hold = null;
      end
      if (sta_wait_limit != 0 && sta_hold != null &&
          cycle - sta_offer_at >= longint'(sta_wait_limit))
        tb_fail($sformatf(
                "store address offered from cycle %0d not taken in %0d cycles: %s",
                sta_offer_at,
                sta_wait_limit,
                sta_hold.describe()
                ));
      if (std_kept != null && vif.s_std_ready) begin
        std_kept_taken[std_kept.ssn] = cycle;
        std_kept.std_sent = 1;
        kept_stds_taken++;
        note({"squashed store data taken: ", std_kept.describe()});
        std_kept = null;
      end else if (std_hold != null && vif.s_std_ready) begin
        note({"store data issued: ", std_hold.describe()});
        std_hold.std_sent = 1;
        std_hold = null;
      end

      // Results and commits of this cycle precede the rollback sent in it
      if (atomics != null) begin
        atomics.sample_performed();
        atomics.sample_backlog();
      end
      for (int pipe = 0; pipe < 2; pipe++) if (vif.m_ldr_valid[pipe]) take_result(pipe);
      take_commits();

      if (rollback_now) do_rollback();
      if (retire_now) begin
        void'(ckpts.pop_front());
        while (window.size() > 0 && window[0].dseq < ckpts[0].mark_dseq) begin
          if (!window[0].committed)
            tb_fail({"retired checkpoint held an uncommitted operation: ", window[0].describe()});
          void'(window.pop_front());
        end
      end
      if (hzn_now) begin
        hzn_dseq = hzn_target.dseq;
        hzn_sent_cycle.push_back(cycle);
        hzn_sent_dseq.push_back(hzn_target.dseq);

        // Drop the horizons that lie behind the oldest uncommitted operation
        foreach (window[i]) begin
          if (window[i].committed || window[i].silent) continue;
          void'(horizon_past(window[i].dseq));
          break;
        end
      end

      sample_predictions();
      take_wakes();
      take_replays();
      take_rbq();
      take_csr();
      if (stall_limit != 0) check_stall();
    endfunction

    // What the core model waits for in an operation, and who holds it
    function string wait_view(bsk_tb_op op);
      string view = $sformatf("state %s, %0d issues", op.state.name(), op.issues);
      string holder = "the unit";
      bit horizon_past = hzn_dseq >= op.dseq;
      if (op.on_load_port()) begin
        view = {view, $sformatf(", last issue at %0d, result due %0d, wake %0d arg %h, ready at %0d",
                                op.issue_at, op.result_at, op.wake, op.wake_arg, op.ready_at)};
        if (op.state == OP_READY && op.ready_at <= cycle && ld_hold[op.lq_ptr[0]] != op)
          holder = "the core model (ready, not offered)";
        if (op.state == OP_READY && ld_hold[op.lq_ptr[0]] == op) holder = "the unit (s_ld_ready low)";
        if (op.state == OP_WAIT_PRED) holder = "the unit (no prediction)";
        if (op.state == OP_ISSUED && op.result_at < cycle) holder = "the unit (result missing)";
        if (op.state == OP_WAIT_WAKE && op.wake == `BSK_WAKE_TLB)
          holder = $sformatf("the unit (no m_wake_tlb since the result, last at %0d)", tlb_bcast);
      end
      if (op.takes_sq()) begin
        string address = op.sta_sent ? $sformatf("sent at %0d", op.sta_at) : "not sent";
        string data = "not sent";
        if (op.std_sent) data = "sent";
        view = {view, ", address ", address, ", data ", data,
                $sformatf(", address ready at %0d", op.sta_ready_at)};
      end
      if (op.is_store() && !op.sta_sent && op.sta_ready_at <= cycle && sta_hold != op)
        holder = "the core model (address ready, not offered)";
      if (op.is_store() && sta_hold == op) holder = "the unit (s_sta_ready low)";
      if (op.gate > gate_open) holder = "the core model (gate closed)";
      if (!horizon_past && (op.state == OP_DONE || op.is_store() && op.sta_sent && op.std_sent))
        holder = $sformatf("the core model (horizon at dseq %0d)", hzn_dseq);
      begin
        string horizon = "short of it";
        string switch_note = "";
        if (horizon_past) horizon = "past it";
        if (op.ctx_switch && op.prog > ctx_applied_prog) switch_note = " (switch pending)";
        view = {view, ", horizon ", horizon,
                $sformatf(", rollback request %0d, trap pending %0d, context %0d",
                          vif.m_rbq_valid, trap_pending, op.ctx), switch_note};
      end
      return {view, "; held by ", holder};
    endfunction

    // Fail when the oldest uncommitted operation stays the oldest too long
    function void check_stall();
      bsk_tb_op oldest = null;
      bsk_mem_pkg::bsk_walker_config walker = bsk_mem_pkg::walker_config();
      foreach (window[i]) begin
        if (window[i].committed || window[i].silent || window[i].wrong_path) continue;
        oldest = window[i];
        break;
      end
      if (oldest == null) begin
        oldest_dseq = -1;
        return;
      end
      if (oldest.dseq != oldest_dseq) begin
        oldest_dseq  = oldest.dseq;
        oldest_since = cycle;
        return;
      end
      if (cycle - oldest_since < longint'(stall_limit)) return;
      $display("[core] stall: %s", wait_view(oldest));
      $display("[core] stall: lq_commit %h ssn_verify %h ssn_complete %h, walker busy %0d, %0d walks",
               lq_commit, ssn_verify, ssn_complete, walker.busy, walker.walks);
      tb_fail($sformatf("liveness: %s is the oldest uncommitted operation since cycle %0d, %0d cycles",
                        oldest.describe(), oldest_since, cycle - oldest_since));
    endfunction

    // Everything dispatched has committed and every store is in memory
    function bit idle();
      return program_done() && !group_driven && lq_commit == lq_tail && ssn_verify == ssn_disp &&
          ssn_complete == ssn_verify && rpl_expect.size() == 0 && !wrong_pending &&
          (atomics == null || atomics.idle());
    endfunction
  endclass

`include "dv/tb/core/bsk_core_atomic.svh"

endpackage
