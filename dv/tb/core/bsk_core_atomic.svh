// Atomics, uncached loads and SFENCE.VMA in the core model

  // Dispatch aux bits of the acquire and release flags
  localparam int AuxAq = 5;
  localparam int AuxRl = 4;

  // Attempts a constrained LR/SC loop may take against one contending agent
  localparam int LoopAttemptBound = 8;

  localparam logic [63:0] DeviceBase = 64'h0100_0000;

  // Pages of the translated phases of the atomics mix, as the test page tables map them
  localparam logic [63:0] UserPageVa = 64'h1000_1000;
  localparam logic [63:0] ReadOnlyPageVa = 64'h1000_4000;
  localparam logic [63:0] NoDirtyPageVa = 64'h1000_6000;
  localparam logic [63:0] DevicePageVa = 64'h1000_F000;

  // Rounds of the SC ownership error test
  localparam int ScErrorRounds = 6;

  // Rounds and pages of the translation-fault progress test
  localparam int FaultGroupRounds = 2;
  localparam logic [63:0] FaultGroupVa = 64'h1002_0000;
  localparam logic [63:0] SuperPageVa = 64'h1000_0000;

  // Unmapped pages and late store addresses of the store-address hang test
  localparam logic [63:0] StaHangVa = 64'h1006_0000;
  localparam int StaHangLoads = 6;
  localparam int StaHangStores = 31;
  localparam int StaLateCycles = 150;
  localparam logic [63:0] StaLatePc = 64'h0002_0000;

  // PCs of the split I/O test, one per access, and the outcome kinds of its shapes
  localparam logic [63:0] SplitIoPc = 64'h0003_0000;
  localparam int IoNoFault = 0;
  localparam int IoMisaligned = 1;
  localparam int IoFirstPart = 2;

  // Drain rounds of the snoop hold test and their stores
  localparam int HoldDrainRounds = 8;
  localparam int HoldBurst = 16;

  // Atomic and ordering operations of the program
  class bsk_atomic_gen;
    bsk_program prog;
    bsk_tb_knobs knobs;

    // Operations that follow in program order, taken before anything new
    bsk_tb_op queue[$];

    // Checkpoint markers the core must place before these program indices
    bit marker_at[int];

    // LR/SC loops
    int next_loop;
    bsk_tb_op loop_lr[int];
    bsk_tb_op loop_sc[int];
    int loop_attempts[int];

    // Directed-test bookkeeping
    int phase_end[$];
    logic [47:0] sc_error_lines[$];
    logic [47:0] steal_lines[$];
    logic [47:0] contend_line;

    // Traps a directed translation program must take, and store addresses
    // held back by the core, as cycles after dispatch by PC
    int traps_expected = -1;
    int second_part_expected;
    int sta_late[logic [63:0]];

    // Shapes of the split I/O test: accesses built and reached, by shape and
    // by context, and the shape and context of each PC
    int io_built[string];
    int io_reached[string];
    int io_ctx_built[string];
    int io_ctx_reached[string];
    string io_shape_of[logic [63:0]];
    string io_ctx_of[logic [63:0]];
    string io_errors[$];
    bit io_switch_next;

    function new(bsk_program prog_in);
      prog  = prog_in;
      knobs = prog_in.knobs;
    endfunction

    // A translated phase of the random mix is running
    function bit in_vm_phase();
      return knobs.vm_phase_permille != 0 && prog.active_ctx != 0;
    endfunction

    // Aligned address in the hot lines, or in the two user pages during a
    // translated phase
    function logic [63:0] atomic_va(int bytes);
      logic [47:0] line = prog.hot_lines[$urandom_range(prog.hot_lines.size()-1)];
      int offset = 8 * $urandom_range(3);
      if (knobs.pool_sets != 0 && $urandom_range(1) == 0) line = prog.crowded_line();
      if (bytes == 4 && $urandom_range(1) != 0) offset += 4;
      if (in_vm_phase())
        line = 48'(UserPageVa) + 48'(4096 * $urandom_range(1) + 64 * $urandom_range(3));
      return {16'd0, line} + 64'(offset);
    endfunction

    function bsk_tb_op atomic_op(logic [2:0] kind, int size, logic [63:0] va);
      bsk_tb_op op = new();
      prog.fill(op, kind != `BSK_OP_LR, size, va);
      op.op   = kind;
      op.sign = size == 2;
      op.imm  = 0;
      op.base = va;
      op.aq   = $urandom_range(3) == 0;
      op.rl   = $urandom_range(3) == 0;
      if (kind == `BSK_OP_AMO) op.aux = 8'($urandom_range(8));
      op.aux[AuxAq] = op.aq;
      op.aux[AuxRl] = op.rl;

      // A misaligned atomic faults as misaligned before any translation or
      // check, and one outside cacheable memory as an access fault
      if ((va & 64'((1 << size) - 1)) != 0) begin
        op.fault = 1;
        op.cause = kind == `BSK_OP_LR ? `BSK_CAUSE_LD_MISALIGN : `BSK_CAUSE_ST_MISALIGN;
        op.tval = va;
        op.tval_alt = va;
      end else if (!op.fault && op.uncached) begin
        op.fault = 1;
        op.cause = kind == `BSK_OP_LR ? `BSK_CAUSE_LD_ACCESS : `BSK_CAUSE_ST_ACCESS;
        op.tval = va;
        op.tval_alt = va;
      end
      if (op.fault) begin
        op.uncached  = 0;
        op.bus_error = 0;
      end

      // An Error on the line of an AMO or SC is a store/AMO access fault
      if (op.bus_error) begin
        op.bus_error = 0;
        op.fault = 1;
        op.cause = `BSK_CAUSE_ST_ACCESS;
      end
      return op;
    endfunction

    function bsk_tb_op amo(logic [63:0] va, int size, int func = -1);
      bsk_tb_op op = atomic_op(`BSK_OP_AMO, size, va);
      if (func >= 0) op.aux[3:0] = 4'(func);
      return op;
    endfunction

    function bsk_tb_op uncached_load(int size, logic [63:0] va);
      bsk_tb_op op = new();
      prog.fill(op, 0, size, va);
      return op;
    endfunction

    function bsk_tb_op device_va_load();
      int size = $urandom_range(3);
      logic [63:0] base = in_vm_phase() ? DevicePageVa : DeviceBase;
      return uncached_load(size, base + 64'((8 * $urandom_range(31)) & ~((1 << size) - 1)));
    endfunction

    function bsk_tb_op sfence(logic [1:0] flags, logic [63:0] va, logic [15:0] asid);
      bsk_tb_op op = new();
      op.op   = `BSK_OP_SFENCE;
      op.size = 3;
      op.aux  = {6'd0, flags};
      op.va   = va;
      op.base = va;
      op.imm  = 0;
      op.asid = asid;
      op.ctx  = prog.active_ctx;
      foreach (op.byte_pa[i]) op.byte_pa[i] = 0;
      return op;
    endfunction

    // An atomic that faults: misaligned, to the read-only PMP region (AMO and SC)
    // or to the device page. During a translated phase the read-only pick goes to
    // a page without W (or, one time in four, with D clear) instead. An LR there
    // reads, so it comes with an SC that faults behind its reservation, except
    // on a wrong path, which takes no pair.
    function bsk_tb_op faulting_atomic(bit correct_path);
      int size = 2 + $urandom_range(1);
      int pick = $urandom_range(2);
      logic [2:0] kind;
      logic [63:0] va;
      case ($urandom_range(2))
        0: kind = `BSK_OP_LR;
        1: kind = `BSK_OP_SC;
        default: kind = `BSK_OP_AMO;
      endcase

      // Favour the pages without write permission during a phase
      if (in_vm_phase() && $urandom_range(1) == 0) pick = 1;
      if (pick == 1 && in_vm_phase()) begin
        bit no_dirty = $urandom_range(3) == 0;
        va = (no_dirty ? NoDirtyPageVa : ReadOnlyPageVa) + 64'(8 * $urandom_range(63));
        if (correct_path) faults_drawn[no_dirty ? 4 : 3]++;
        if (kind == `BSK_OP_LR && correct_path) begin
          lr_sc(va, size, 0);
          return null;
        end
        if (kind == `BSK_OP_LR) kind = `BSK_OP_AMO;
        return atomic_op(kind, size, va);
      end
      case (pick)
        0: va = atomic_va(8) + 64'(size == 3 ? 4 * $urandom_range(1) + 1 + $urandom_range(2) :
                                   1 + $urandom_range(2));
        1: begin
          if (kind == `BSK_OP_LR) kind = `BSK_OP_AMO;
          va = ReadOnlyBase + 64'(8 * $urandom_range(63));
        end
        default: va = (in_vm_phase() ? DevicePageVa : DeviceBase) + 64'(8 * $urandom_range(31));
      endcase
      if (correct_path) faults_drawn[pick]++;
      return atomic_op(kind, size, va);
    endfunction

    // Faulting atomics drawn for the correct path: misaligned, read-only PMP
    // region, device page, page without W, page with D clear
    int faults_drawn[5];

    // LR then SC on one address, as a retry loop or a single attempt
    function void lr_sc(logic [63:0] va, int size, bit loop, int gate = 0);
      bsk_tb_op lr = atomic_op(`BSK_OP_LR, size, va);
      bsk_tb_op sc = atomic_op(`BSK_OP_SC, size, va);
      sc.sc_loop = loop;
      sc.gate = gate;
      if (loop) begin
        lr.loop_id = next_loop;
        sc.loop_id = next_loop;
        loop_lr[next_loop] = lr.copy();
        loop_sc[next_loop] = sc.copy();
        loop_attempts[next_loop] = 1;
        next_loop++;
      end
      queue.push_back(lr);
      queue.push_back(sc);
    endfunction

    // Give a queued operation its program index
    function bsk_tb_op take(int index);
      bsk_tb_op op = queue.pop_front();
      op.prog = index;
      if (op.pc == 0) op.pc = 64'h1000 + 64'(index[5:0]) * 64'd4;
      if (op.is_sfence() || op.sc_loop) marker_at[index+1] = 1;
      return op;
    endfunction

    // Next operation of the random mix, or null for a plain one
    function bsk_tb_op make(int index, bit wrong);
      int pick;
      bsk_tb_op op = null;
      if (!wrong && queue.size() > 0) return take(index);
      pick = $urandom_range(99);

      if (pick < int'(knobs.amo_pct)) begin
        int size = 2 + $urandom_range(1);
        op = amo(atomic_va(1 << size), size);
      end else if ((pick -= int'(knobs.amo_pct)) < int'(knobs.lrsc_pct)) begin
        int size = 2 + $urandom_range(1);
        logic [63:0] va = atomic_va(1 << size);
        if (wrong) begin
          op = atomic_op($urandom_range(1) != 0 ? `BSK_OP_LR : `BSK_OP_SC, size, va);
        end else begin
          lr_sc(va, size, knobs.lrsc_loops && $urandom_range(1) != 0);
          return take(index);
        end
      end else if ((pick -= int'(knobs.lrsc_pct)) < int'(knobs.unc_load_pct)) begin
        op = device_va_load();
      end else if ((pick -= int'(knobs.unc_load_pct)) < int'(knobs.sfence_pct)) begin
        op = sfence(2'($urandom_range(3)), atomic_va(8), 16'($urandom_range(3)));
      end else if ((pick -= int'(knobs.sfence_pct)) < int'(knobs.atomic_fault_pct)) begin
        op = faulting_atomic(!wrong);
        if (op == null && !wrong) return take(index);
      end
      if (op == null) return null;
      if (wrong) begin
        op.prog = -1;
        op.wrong_path = 1;
        op.pc = 64'h1000 + 64'(index[5:0]) * 64'd4;
        return op;
      end
      queue.push_back(op);
      return take(index);
    endfunction

    // A failed SC in a loop: the program runs the loop again from its LR, then the
    // operations that followed the SC
    function void retry(bsk_tb_op sc);
      bsk_tb_op tail[$];
      bsk_tb_op lr_again;
      bsk_tb_op sc_again;
      int id = sc.loop_id;
      while (prog.ops.size() > sc.prog + 1) tail.push_front(prog.ops.pop_back());
      foreach (marker_at[index]) if (index > sc.prog + 1) marker_at.delete(index);
      loop_attempts[id]++;
      lr_again = loop_lr[id].copy();
      sc_again = loop_sc[id].copy();
      lr_again.pc = prog.ops[sc.prog-1].pc;
      sc_again.pc = sc.pc;

      // The untaken rest of the program follows the operations already generated
      for (int i = tail.size() - 1; i >= 0; i--) queue.push_front(tail[i].copy());
      queue.push_front(sc_again);
      queue.push_front(lr_again);
      knobs.ops += 2;
      if (loop_attempts[id] > LoopAttemptBound)
        tb_fail($sformatf(
                "LR/SC loop %0d failed %0d times, the bound is %0d attempts: %s",
                id,
                loop_attempts[id] - 1,
                LoopAttemptBound,
                sc.describe()
                ));
    endfunction

    // A trap dropped the program from one operation on. The operations after it
    // come back in order, so that a directed program goes on.
    function void requeue(bsk_tb_op dropped[$]);
      for (int i = dropped.size() - 1; i >= 1; i--) queue.push_front(dropped[i].copy());

      // Hand a context switch of the trapped operation on to the one that takes
      // its place, so that the operations drawn after the switch keep it
      if (dropped.size() > 1 && dropped[0].ctx_switch) queue[0].ctx_switch = 1;
    endfunction

    // Directed programs

    function void add(bsk_tb_op op, int gate = 0);
      op.gate = gate;
      queue.push_back(op);
    endfunction

    function void add_plain(bit store, int size, logic [63:0] va, int gate = 0);
      bsk_tb_op op = new();
      prog.fill(op, store, size, va);
      add(op, gate);
    endfunction

    // Move the queued program into the program list
    function void commit_queue();
      while (queue.size() > 0) begin
        bsk_tb_op op = take(prog.ops.size());
        prog.ops.push_back(op);
      end
      knobs.ops = prog.ops.size();
    endfunction

    // Reservations stolen by a snoop before the SC
    function void build_sc_stolen();
      for (int round = 0; round < 6; round++) begin
        logic [63:0] va = 64'h8050_0000 + 64'(512 * round + 8 * (round % 4));
        int size = 2 + round % 2;
        steal_lines.push_back(48'(va & ~64'h3F));
        add_plain(1, 3, 64'h8050_8000 + 64'(64 * round));
        lr_sc(va, size, 1, round + 1);
        add_plain(0, size, va, round + 1);
        add_plain(0, 3, 64'h8050_8000 + 64'(64 * round), round + 1);
        commit_queue();
        phase_end.push_back(prog.ops.size());
      end
    endfunction

    // Snoops held by the drain lock and by the reservation hold
    // The drain rounds come first and hold no loop, so their program indices
    // stay fixed. Each burst alternates two lines, so that every store is an
    // entry of its own and the drain locks the first line again and again.
    logic [47:0] drain_lines[$];
    int drain_first[$];
    int resv_gate_base;

    function void build_snoop_hold();
      for (int round = 0; round < HoldDrainRounds; round++) begin
        logic [63:0] line_a = 64'h8058_0000 + 64'(128 * round);
        logic [63:0] line_b = line_a + 64'h1000;
        drain_lines.push_back(48'(line_a));
        add_plain(1, 3, line_a);
        add_plain(1, 3, line_b);
        drain_first.push_back(prog.ops.size() + queue.size());
        for (int i = 0; i < HoldBurst; i++)
        add_plain(1, 3, ((i % 2) != 0 ? line_b : line_a) + 64'(8 * (i / 2)), round + 1);
        add_plain(0, 3, line_a + 64'(8 * (round % 8)), round + 1);
        commit_queue();
      end

      // Reservation rounds: the SC waits until the snoop of its line is answered
      resv_gate_base = HoldDrainRounds;
      for (int round = 0; round < 4; round++) begin
        logic [63:0] va = 64'h8059_0000 + 64'(512 * round + 8 * (round % 4));
        int size = 2 + round % 2;
        steal_lines.push_back(48'(va & ~64'h3F));
        add_plain(1, 3, 64'h8059_8000 + 64'(64 * round));
        lr_sc(va, size, 1, resv_gate_base + round + 1);
        add_plain(0, size, va, resv_gate_base + round + 1);
        commit_queue();
      end
    endfunction

    // LR/SC loops on one line against a contending agent
    function void build_lrsc_contend();
      contend_line = 48'h8051_0000;
      for (int round = 0; round < 24; round++) begin
        int size = 2 + round % 2;
        logic [63:0] va = {16'd0, contend_line} + 64'(8 * (round % 8));
        lr_sc(va, size, 1);
        if (round % 3 == 0) add_plain(0, 3, 64'h8051_1000 + 64'(64 * (round % 4)));
        if (round % 4 == 1) add_plain(1, 3, 64'h8051_2000 + 64'(64 * (round % 4)));
      end
      commit_queue();
    endfunction

    // AMOs with a snoop of their line near the cycle they are performed
    function void build_amo_snoop();
      for (int round = 0; round < 24; round++) begin
        logic [63:0] va = 64'h8052_0000 + 64'(64 * (round % 2) + 8 * (round % 8));
        int size = 2 + round % 2;
        add(amo(va, size, round % 9));
        add_plain(0, size, va);
        add_plain(1, 3, 64'h8052_1000 + 64'(8 * (round % 4)));
      end
      commit_queue();
    endfunction

    // Slow device loads with a checkpoint right before each
    function void build_uc_irq();
      for (int round = 0; round < 8; round++) begin
        add_plain(1, 2, DeviceBase + 64'(8 * round));
        add_plain(0, 3, 64'h8053_0000 + 64'(64 * (round % 3)));
        add(uncached_load(2 + round % 2, DeviceBase + 64'(8 * ((round + 5) % 16))));
        marker_at[prog.ops.size() + queue.size() - 1] = 1;
        add_plain(1, 3, 64'h8053_0000 + 64'(64 * (round % 3)));
        add_plain(0, 3, 64'h8053_0000 + 64'(64 * (round % 3)));
      end
      commit_queue();
    endfunction

    // Device loads answered with an error, each followed by a store
    function void build_uc_error();
      for (int round = 0; round < 4; round++) begin
        add(uncached_load(3, DeviceBase + 64'(8 * round)));
        add_plain(1, 3, 64'h8054_0000 + 64'(64 * round));
        add(uncached_load(2, 64'h0100_2000 + 64'(8 * round)));
        add_plain(1, 3, 64'h8054_0000 + 64'(64 * round + 8));
        add_plain(0, 3, 64'h8054_0000 + 64'(64 * round));
      end
      commit_queue();
    endfunction

    // An AMO that misses behind a store buffer full of missing stores
    function void build_amo_miss_sbfull();
      for (int round = 0; round < 3; round++) begin
        logic [63:0] amo_va = 64'h8056_0000 + 64'(4096 * round + 8 * round);
        for (int line = 0; line < 12; line++)
        add_plain(1, 3, 64'h8055_0000 + 64'(4096 * round + 64 * line + 8 * (line % 8)));
        add(amo(amo_va, 2 + round % 2, `BSK_AMO_ADD + round));
        add_plain(0, 3, amo_va & ~64'h7);
        add_plain(0, 3, 64'h8055_0000 + 64'(4096 * round));
      end
      commit_queue();
    endfunction

    // R2: a trained store, amoadd, load loop, then SCs that fail after a steal
    // with a younger load of the same address
    function void build_amo_fwd();
      for (int round = 0; round < 40; round++) begin
        logic [63:0] va = 64'h8057_0000 + 64'(8 * (round % 2));
        bsk_tb_op store = new();
        bsk_tb_op add_op = amo(va, 3, `BSK_AMO_ADD);
        bsk_tb_op load = new();
        prog.fill(store, 1, 3, va);
        prog.fill(load, 0, 3, va);
        store.pc  = 64'h4000;
        add_op.pc = 64'h4004;
        load.pc   = 64'h4008;
        add(store);
        add(add_op);
        add(load);
      end
      commit_queue();
      phase_end.push_back(prog.ops.size());
      for (int round = 0; round < 8; round++) begin
        logic [63:0] va = 64'h8057_1000 + 64'(256 * round);
        bsk_tb_op load = new();
        steal_lines.push_back(48'(va));
        lr_sc(va, 3, 0, round + 1);
        queue[queue.size()-1].pc = 64'h4104;
        prog.fill(load, 0, 3, va);
        load.pc = 64'h4108;
        add(load, round + 1);
        commit_queue();
        phase_end.push_back(prog.ops.size());
      end
    endfunction

    // Pages of the SFENCE.VMA test and their targets in each round
    localparam logic [63:0] RemapVa = 64'h1000_0000;
    localparam logic [63:0] WalkVa = 64'h1000_D000;
    localparam logic [63:0] MissVa = 64'h1000_E000;
    localparam bit [7:0] SuperRw = 8'hC6;
    logic [47:0] remap_pa[3] = '{48'h8001_0000, 48'h8001_E000, 48'h8001_0000};
    logic [47:0] walk_pa[3] = '{48'h8001_D000, 48'h8001_F000, 48'h8001_F000};

    function void remap(int round);
      bsk_vm_space space = prog.space;
      bsk_mem_pkg::page_tables().map(space.root[0], space.mode, RemapVa, remap_pa[round], 0, SuperRw);
      bsk_mem_pkg::page_tables().map(space.root[0], space.mode, WalkVa, walk_pa[round], 0, SuperRw);
    endfunction

    // R5 and S5: a page remapped, a missing store ahead of SFENCE.VMA, and younger
    // accesses that translate early or walk across the flush. The expected
    // addresses of each round are drawn under that round's mapping.
    function void build_sfence_walk();
      bsk_vm_space space = prog.space;
      bsk_mem_pkg::page_tables().map(space.root[0], space.mode, MissVa, 48'h8003_0000, 0, SuperRw);
      remap(0);
      prog.active_ctx = 1;

      // Warm the TLB with the old entries
      add_plain(0, 3, RemapVa);
      add_plain(0, 3, RemapVa + 8);
      add_plain(1, 3, RemapVa + 16);
      add_plain(0, 3, MissVa);
      queue[0].ctx_switch = 1;
      commit_queue();
      phase_end.push_back(prog.ops.size());

      for (int round = 1; round < 3; round++) begin
        remap(round);
        add_plain(1, 3, MissVa + 64'(256 * round), round);
        add(sfence(round == 1 ? 2'd0 : 2'd1, round == 1 ? 64'd0 : RemapVa, 16'd0), round);
        add_plain(0, 3, RemapVa, round);
        add_plain(0, 3, RemapVa + 8, round);
        add_plain(0, 3, WalkVa + 64'(8 * round), round);
        add_plain(1, 3, RemapVa + 24, round);
        add_plain(0, 3, RemapVa + 24, round);
        add_plain(0, 3, WalkVa + 64'(8 * round), round);
        commit_queue();
        phase_end.push_back(prog.ops.size());
      end
      remap(0);
    endfunction

    // Pages of the stale-walk test, one per round, and their targets before and
    // after the remap of that round
    logic [63:0] stale_va[3] = '{64'h0, 64'h1001_0000, 64'h1001_1000};
    logic [47:0] stale_old_pa[3] = '{48'h0, 48'h8002_0000, 48'h8002_1000};
    logic [47:0] stale_new_pa[3] = '{48'h0, 48'h8002_4000, 48'h8002_5000};

    function void remap_stale(int round, bit after);
      bsk_vm_space space = prog.space;
      bsk_mem_pkg::page_tables().map(space.root[0], space.mode, stale_va[round],
                                     after ? stale_new_pa[round] : stale_old_pa[round], 0, SuperRw);
    endfunction

    // A walk of a page that is remapped while the walk is in flight, with the
    // reply held until after the SFENCE.VMA flush. The first round flushes every
    // entry and the second one the page's address. The expected addresses are
    // drawn under the new mapping.
    function void build_sfence_stale();
      bsk_vm_space space = prog.space;
      bsk_mem_pkg::page_tables().map(space.root[0], space.mode, MissVa, 48'h8003_0000, 0, SuperRw);
      prog.active_ctx = 1;

      // Warm the TLB for the missing stores
      add_plain(0, 3, MissVa);
      add_plain(0, 3, MissVa + 8);
      queue[0].ctx_switch = 1;
      commit_queue();
      phase_end.push_back(prog.ops.size());

      for (int round = 1; round < 3; round++) begin
        remap_stale(round, 1);
        add_plain(1, 3, MissVa + 64'(256 * round), round);
        add(sfence(round == 1 ? 2'd0 : 2'd1, round == 1 ? 64'd0 : stale_va[round], 16'd0), round);
        add_plain(0, 3, stale_va[round] + 64'(8 * round), round);
        add_plain(1, 3, stale_va[round] + 64'(16 * round), round);
        add_plain(0, 3, stale_va[round] + 64'(16 * round), round);
        add_plain(0, 3, stale_va[round] + 64'(8 * round + 64), round);

        // Walk the store page again after a full flush, because a held walk
        // would keep the next round's store from translating
        add_plain(0, 3, MissVa + 64'(256 * round + 8), round);
        commit_queue();
        phase_end.push_back(prog.ops.size());
      end
      for (int round = 1; round < 3; round++) remap_stale(round, 0);
    endfunction

    // AMOs whose ReadUnique is answered with Error, each followed by a store and a load
    function void build_amo_error();
      for (int round = 0; round < 4; round++) begin
        logic [63:0] good = 64'h8059_0000 + 64'(64 * round);
        add_plain(1, 3, good);
        add(amo(64'h8090_0000 + 64'(64 * round + 8 * round), 2 + round % 2, round));
        add_plain(1, 3, good + 8);
        add_plain(0, 3, good);
        add(amo(good + 16, 3, `BSK_AMO_ADD));
      end
      commit_queue();
    endfunction

    // A device store and a device load that reach the commit point while
    // younger misses hold every MSHR
    // One miss goes first, so that the device operations wait for its fill while
    // the misses behind them outnumber the MSHRs.
    function void build_mshr_full_device();
      for (int round = 0; round < 4; round++) begin
        logic [63:0] base = 64'h805A_0000 + 64'(8192 * round);
        add_plain(0, 3, base);
        add_plain(1, 3, DeviceBase + 64'(8 * round));
        add(uncached_load(3, DeviceBase + 64'(8 * (round + 8))));
        for (int line = 1; line < 80; line++) add_plain(0, 3, base + 64'(64 * line + 8 * (line % 8)));
      end
      commit_queue();
    endfunction

    // SCs whose ownership request is answered with Error
    // A load brings each line in as Shared first, and the rest of its round
    // waits behind a gate until the line has arrived, so that the LR hits and
    // the SC after it has to ask for ownership. A second SC without an LR must
    // then fail, and a new LR/SC pair on the line is answered normally.
    function void build_sc_error();
      for (int round = 0; round < ScErrorRounds; round++) begin
        logic [63:0] line = 64'h805B_0000 + 64'(4096 * round + 128 * round);
        logic [63:0] va = line + 64'(8 * (round % 4));
        int size = 2 + round % 2;
        int first;
        sc_error_lines.push_back(48'(line));
        add_plain(0, 3, line);
        first = queue.size();
        lr_sc(va, size, 0);
        add_plain(0, size, va);
        add(atomic_op(`BSK_OP_SC, size, va));
        add_plain(0, 3, line + 64'h20);
        lr_sc(va, size, 0);
        add_plain(0, size, va);
        for (int i = first; i < queue.size(); i++) queue[i].gate = round + 1;
      end
      commit_queue();
    endfunction

    // Groups of loads that fault at the walk, each on a page of its own
    // Every load traps in turn, because the loads behind a trap come back.
    function void build_fault_group();
      prog.gen_ctx = 1;
      prog.active_ctx = 1;
      for (int round = 0; round < FaultGroupRounds; round++) begin
        add_plain(0, 3, SuperPageVa + 64'(64 * round));
        if (round == 0) queue[0].ctx_switch = 1;
        for (int i = 0; i < int'(knobs.fault_group); i++)
        add_plain(0, 3, FaultGroupVa + 64'(4096 * i + 64 * round + 8 * (i % 4)));
        add_plain(1, 3, SuperPageVa + 64'(64 * round + 8));
      end
      commit_queue();
    endfunction

    // A mapped store whose address comes late, younger loads and stores that
    // fault at the walk on pages of their own, a second late store among them
    function void build_sta_hang();
      prog.gen_ctx = 1;
      prog.active_ctx = 1;
      add_plain(1, 3, SuperPageVa + 64'h100);
      queue[0].ctx_switch = 1;
      queue[0].pc = StaLatePc;
      for (int i = 0; i < StaHangLoads; i++)
      add_plain(0, 3, StaHangVa + 64'(4096 * i + 8 * (i % 8)));
      add_plain(1, 3, SuperPageVa + 64'h108);
      queue[queue.size()-1].pc = StaLatePc + 64'h4;
      for (int i = 0; i < StaHangStores; i++)
      add_plain(1, 3, StaHangVa + 64'(4096 * (StaHangLoads + i) + 8 * (i % 8)));
      add_plain(0, 3, SuperPageVa + 64'h100);
      add_plain(0, 3, SuperPageVa + 64'h108);
      sta_late[StaLatePc] = StaLateCycles;
      sta_late[StaLatePc+64'h4] = StaLateCycles;
      traps_expected = StaHangLoads + StaHangStores;
      second_part_expected = 0;
      commit_queue();
    endfunction

    // Loads and stores of 2 and 8 bytes across each boundary of the split-fault
    // pages, in U mode and then in S mode
    // The pages alternate between good and faulting, so that the second part
    // faults at the odd boundaries and the first part at the even ones.
    function void build_split_tval();
      int contexts[2] = '{2, 1};
      logic [63:0] bases[2] = '{SplitUserVa, SplitSuperVa};
      traps_expected = 0;
      second_part_expected = 0;
      for (int mode = 0; mode < 2; mode++) begin
        int first = queue.size();
        prog.gen_ctx = contexts[mode];
        prog.active_ctx = contexts[mode];
        for (int boundary = 1; boundary < SplitPages; boundary++) begin
          logic [63:0] page = bases[mode] + 64'(4096 * boundary);
          for (int store = 0; store < 2; store++) begin
            add_plain(store[0], 1, page - 64'd1);
            add_plain(store[0], 3, page - 64'd3);
          end
        end
        queue[first].ctx_switch = 1;
        for (int i = first; i < queue.size(); i++) begin
          traps_expected += int'(queue[i].fault);
          second_part_expected += int'(queue[i].fault && queue[i].tval != queue[i].va);
        end
      end
      commit_queue();
    endfunction

    // Split I/O test

    function int context_named(string name);
      foreach (prog.contexts[i]) if (prog.contexts[i].name == name) return i;
      tb_fail({"no context named ", name});
      return 0;
    endfunction

    // Offset below a boundary at which an access of 2, 4 or 8 bytes starts
    function int io_below(bit store, int size);
      int loads[4] = '{0, 1, 3, 5};
      int stores[4] = '{0, 1, 1, 7};
      return store ? stores[size] : loads[size];
    endfunction

    // Queue one access of a shape under the context being built
    // The model gives the outcome. The shape only says whether that outcome is
    // the misaligned fault or the first part's own fault, so that a page table
    // or PMP setup that misses the shape is caught before the run.
    function void add_io(string shape, int kind, bit store, int size, logic [63:0] va);
      bsk_tb_op op = new();
      string ctx_name = prog.contexts[prog.active_ctx].name;
      bit [3:0] misalign_cause = store ? `BSK_CAUSE_ST_MISALIGN : `BSK_CAUSE_LD_MISALIGN;
      prog.fill(op, store, size, va);
      op.pc = SplitIoPc + 64'(4 * (prog.ops.size() + queue.size()));
      op.ctx_switch = io_switch_next;
      io_switch_next = 0;

      // Check the model's outcome against the shape
      if (kind == IoMisaligned && !(op.fault && op.cause == misalign_cause && op.tval == va) ||
          kind == IoFirstPart && !(op.fault && op.cause != misalign_cause && op.tval == va) ||
          kind == IoNoFault && op.fault)
        io_errors.push_back($sformatf("%s in %s: the model gives fault %0d cause %0d tval %h for %s",
                                      shape, ctx_name, op.fault, op.cause, op.tval,
                                      op.describe()));
      add(op);
      traps_expected += int'(op.fault);
      second_part_expected += int'(op.fault && op.tval != op.va);

      // Track every access but the value stores
      if (kind == IoNoFault && store) return;
      if (kind == IoNoFault) shape = op.uncached ? "device load value" : "memory load value";
      io_shape_of[op.pc] = shape;
      io_ctx_of[op.pc] = ctx_name;
      if (!io_built.exists(shape)) io_reached[shape] = 0;
      if (!io_ctx_built.exists(ctx_name)) io_ctx_reached[ctx_name] = 0;
      io_built[shape]++;
      io_ctx_built[ctx_name]++;
    endfunction

    // Every size across one boundary, loads then stores
    function void io_cross(string shape, int kind, logic [63:0] boundary);
      for (int store = 0; store < 2; store++)
      for (int size = 1; size < 4; size++)
      add_io(shape, kind, store[0], size, boundary - 64'(io_below(store[0], size)));
    endfunction

    // Misaligned accesses inside one device page: across a word, and within one
    function void io_in_page(string word_shape, string within_shape, logic [63:0] page);
      io_cross(word_shape, IoMisaligned, page + 64'h48);
      if (within_shape == "") return;
      for (int store = 0; store < 2; store++) begin
        add_io(within_shape, IoMisaligned, store[0], 1, page + 64'h81 + 64'(2 * store));
        add_io(within_shape, IoMisaligned, store[0], 2, page + 64'h91 + 64'(store));
      end
    endfunction

    // Aligned stores and loads of the words next to the boundaries, which must
    // not fault and whose loads are checked like any other
    function void io_values(logic [63:0] words[$], bit stores);
      foreach (words[i]) begin
        if (stores) add_io("", IoNoFault, 1, 3, words[i]);
        for (int size = 0; size < 4; size++)
        add_io("", IoNoFault, 0, size, words[i] + 64'((i % (8 >> size)) << size));
      end
    endfunction

    // Start the accesses of one context
    function void io_context(string name);
      prog.gen_ctx = context_named(name);
      prog.active_ctx = prog.gen_ctx;
      io_switch_next = 1;
    endfunction

    // Page-crossing and word-crossing accesses of the translated pages
    function void io_sv39(string ctx_name, logic [63:0] base);
      logic [63:0] words[$] = '{base + 64'h0FF8, base + 64'h1000, base + 64'h1FF8, base + 64'h2000,
                                base + 64'h5000, base + 64'h8000, base + 64'hB000};
      io_context(ctx_name);
      io_values(words, 1);
      io_cross("memory to device", IoMisaligned, base + 64'h1000);
      io_cross("device to memory", IoMisaligned, base + 64'h2000);
      io_cross("memory to denied device", IoMisaligned, base + 64'h3000);
      io_cross("denied device to denied memory", IoMisaligned, base + 64'h4000);
      io_cross("denied memory to device", IoFirstPart, base + 64'h5000);
      io_cross("device to unmapped", IoMisaligned, base + 64'h6000);
      io_cross("unmapped to device", IoFirstPart, base + 64'h7000);
      io_cross("device to device", IoMisaligned, base + 64'h8000);
      io_cross("device to outside PMA", IoMisaligned, base + 64'h9000);
      io_cross("outside PMA to denied device", IoFirstPart, base + 64'hA000);
      io_cross("denied device to memory", IoMisaligned, base + 64'hB000);
      io_in_page("word in device", "within a device word", base + 64'h1000);
      io_in_page("word in denied device", "", base + 64'h3000);
      io_values(words, 0);
    endfunction

    // The same without translation, where the I/O range borders only the PMA gap
    function void io_bare(string ctx_name);
      logic [63:0] device = {16'd0, IoDeniedPa};
      logic [63:0] words[$] = '{device - 64'h1008, device - 64'h1000, device - 64'h8,
                                device + 64'h1000, 64'h0FFF_FFF8};
      io_context(ctx_name);
      io_values(words, 1);
      io_cross("device to device", IoMisaligned, device - 64'h1000);
      io_cross("device to denied device", IoMisaligned, device);
      io_cross("denied device to device", IoMisaligned, device + 64'h1000);
      io_cross("device to outside PMA", IoMisaligned, 64'h1000_0000);
      io_in_page("word in device", "within a device word", device - 64'h1000);
      io_in_page("word in denied device", "", device);
      io_values(words, 0);
    endfunction

    // Misaligned loads and stores of every size into device regions, under
    // Sv39 in U, S and M with MPRV, and bare in M, S and U
    function void build_split_io();
      traps_expected = 0;
      second_part_expected = 0;
      io_sv39("U asid 1", SplitIoUserVa);
      io_sv39("S asid 1", SplitIoSuperVa);
      io_sv39("M mprv to S asid 1", SplitIoSuperVa);
      io_bare("M bare split io");
      io_bare("S bare split io");
      io_bare("U bare split io");
      foreach (io_errors[i]) $display("[split io] %s", io_errors[i]);
      if (io_errors.size() != 0)
        tb_fail($sformatf("%0d accesses of the split I/O test miss their shape", io_errors.size()));
      $display("[split io] %0d accesses in %0d shapes, %0d must trap", io_shape_of.size(),
               io_built.num(), traps_expected);
      commit_queue();
    endfunction

    // Count a trap or a committed load of the split I/O test
    function void io_note(bsk_tb_op op);
      if (!io_shape_of.exists(op.pc)) return;
      io_reached[io_shape_of[op.pc]]++;
      io_ctx_reached[io_ctx_of[op.pc]]++;
    endfunction

    // Print the shape counts and return the number of shapes not reached in full
    function int io_report();
      int missed = 0;
      foreach (io_built[shape]) begin
        $display("[split io] shape %-32s built %3d reached %3d", shape, io_built[shape],
                 io_reached[shape]);
        missed += int'(io_reached[shape] != io_built[shape]);
      end
      foreach (io_ctx_built[name]) begin
        $display("[split io] context %-30s built %3d reached %3d", name, io_ctx_built[name],
                 io_ctx_reached[name]);
        missed += int'(io_ctx_reached[name] != io_ctx_built[name]);
      end
      return missed;
    endfunction

    // Rollbacks while device loads, AMOs and SCs are performed
    function void build_uc_rollback();
      for (int round = 0; round < 10; round++) begin
        logic [63:0] va = 64'h8058_0000 + 64'(64 * (round % 3) + 8 * (round % 4));
        add(uncached_load(3, DeviceBase + 64'(8 * (round % 8))));
        add_plain(0, 3, 64'h8058_1000 + 64'(64 * (round % 2)));
        add(amo(va, 2 + round % 2, round % 9));
        add_plain(1, 3, 64'h8058_1000 + 64'(64 * (round % 2)));
        lr_sc(va, 3, round % 2 == 0);
        add_plain(0, 3, va);
      end
      commit_queue();
    endfunction
  endclass

  // Runtime state and checks of the operations performed at the commit point
  class bsk_atomic_core;
    bsk_core_model core;
    bsk_atomic_gen gen;
    bsk_tb_knobs knobs;
    bsk_ref_model model;
    bsk_reservation reservation;

    // Operations taken out of the window by a rollback that may still complete
    bsk_tb_op pending[$];
    bsk_tb_op squashed[$];
    bit performed_last;

    // Loop SCs whose branch the horizon must not pass yet
    bsk_tb_op open_loops[$];
    bsk_tb_op retry_sc;
    bit retry_pending;

    // Interrupt and performed-operation rollbacks
    bit irq_before_done[int];
    bit irq_after_done[int];
    bsk_tb_op irq_after_op;
    bit perf_rolled[int];

    // Counts
    longint amo_committed;
    longint lr_committed;
    longint sc_committed;
    longint unc_loads_committed;
    longint sfence_committed;
    longint refetches;
    longint irq_before;
    longint irq_after;
    longint perf_rollbacks;
    longint silent_performed;
    longint retries;
    int max_sb_backlog;
    longint snoops_while_performed;
    longint unc_performed_mshr_busy;

    function new(bsk_core_model core_in, bsk_atomic_gen gen_in);
      core = core_in;
      gen = gen_in;
      knobs = core_in.knobs;
      model = core_in.model;
      reservation = new();
    endfunction

    function void clear();
      pending.delete();
      squashed.delete();
      open_loops.delete();
      retry_pending = 0;
      irq_after_op = null;
      performed_last = 0;
    endfunction

    // The uncommitted LQ operation at a pointer
    function bsk_tb_op op_at(lqp_t lq_ptr);
      foreach (pending[i]) if (pending[i].lq_ptr == lq_ptr && !pending[i].committed) return pending[i];
      foreach (core.window[i]) begin
        bsk_tb_op op = core.window[i];
        if (op.takes_lq() && op.lq_ptr == lq_ptr && !op.silent && !op.committed) return op;
      end
      return null;
    endfunction

    function bsk_ckpt youngest_ckpt_before(longint dseq);
      bsk_ckpt best = null;
      foreach (core.ckpts[i]) begin
        if (!core.ckpts[i].wrong_path && core.ckpts[i].mark_prog >= 0 &&
            core.ckpts[i].mark_dseq <= dseq)
          best = core.ckpts[i];
      end
      return best;
    endfunction

    // Sample phase

    // An operation is performed only at the commit point, after every older store
    // has completed
    function void sample_performed();
      bsk_tb_op op;
      bit performed = core.vif.m_cmt_performed;
      if (performed) begin
        op = op_at(core.vif.m_cmt_lq_ptr);
        if (op == null) op = claim_squashed(core.vif.m_cmt_lq_ptr);
        if (op == null)
          tb_fail($sformatf(
                  "m_cmt_performed with no operation outstanding at LQ pointer %h",
                  core.vif.m_cmt_lq_ptr
                  ));
        if (!op.deferred())
          tb_fail({"m_cmt_performed for an operation that is not performed at commit: ",
                   op.describe()});
        if (!op.performed) begin
          if (ssn_before(core.vif.m_cmt_ssn_complete, op.ssn_older))
            tb_fail($sformatf(
                    "%s performed with ssn_complete %h before its older stores",
                    op.describe(),
                    core.vif.m_cmt_ssn_complete
                    ));
          op.performed = 1;
          op.perform_cycle = core.cycle;
          if (op.is_amo() || op.is_sc()) model.rmw_expect(op);
          core.note({"performed ", op.describe()});
          if (op.is_load()) irq_after_op = op;
          if (op.is_load() && op.uncached && !core.vif.m_wake_mshr_free) unc_performed_mshr_busy++;
          if (op.is_amo() || op.is_sc()) begin
            int backlog = int'(ssn_t'(core.vif.m_cmt_ssn_verify - core.vif.m_cmt_ssn_complete));
            if (backlog > max_sb_backlog) max_sb_backlog = backlog;
          end
        end
      end
      performed_last = performed;
    endfunction

    // Committed stores ahead of each AMO, seen when it reaches the commit point
    function void sample_backlog();
      bsk_tb_op op = op_at(core.vif.m_cmt_lq_ptr);
      if (op != null && op.is_amo()) begin
        int backlog = int'(ssn_t'(core.vif.m_cmt_ssn_verify - core.vif.m_cmt_ssn_complete));
        if (backlog > max_sb_backlog) max_sb_backlog = backlog;
      end
    endfunction

    // A squashed operation turns out to have been performed in the rollback cycle
    function bsk_tb_op claim_squashed(lqp_t lq_ptr);
      for (int i = squashed.size() - 1; i >= 0; i--) begin
        if (squashed[i].lq_ptr == lq_ptr && squashed[i].state == OP_DEFERRED) begin
          bsk_tb_op op = squashed[i];
          squashed.delete(i);
          op.performed = 1;
          op.perform_cycle = core.cycle;
          if (op.is_amo() || op.is_sc()) model.rmw_expect(op);
          pending.push_back(op);
          return op;
        end
      end
      return null;
    endfunction

    function bsk_tb_op find_result_op(int idx);
      foreach (pending[i]) begin
        if (pending[i].lq_ptr[7:0] == 8'(idx) && pending[i].state == OP_DEFERRED) return pending[i];
      end
      foreach (squashed[i]) begin
        if (squashed[i].lq_ptr[7:0] == 8'(idx) && squashed[i].state == OP_DEFERRED)
          return claim_squashed(squashed[i].lq_ptr);
      end
      return null;
    endfunction

    // Result checks by operation class
    function void check_result(bsk_tb_op op, logic [1:0] status, logic [63:0] data);
      bit first = op.state == OP_ISSUED;
      if (status == `BSK_RES_DEFER && !op.deferred())
        tb_fail({"DEFER result for an operation performed at issue: ", op.describe()});
      if (first && status == `BSK_RES_DATA && op.deferred())
        tb_fail({"DATA at issue for an operation performed at the commit point: ", op.describe()});
      if (status != `BSK_RES_DATA || first) return;
      if (op.is_sfence() && data != 0)
        tb_fail($sformatf("SFENCE.VMA result %h, expected 0: %s", data, op.describe()));
      if (op.is_sc() && data > 1)
        tb_fail($sformatf("SC result %h is neither 0 nor 1: %s", data, op.describe()));
    endfunction

    // A value for a deferred operation, from the result or the replay port
    function void take_value(bsk_tb_op op, logic [63:0] data, string source);
      bit first = !op.have_value;
      if (op.have_value && op.value != data)
        tb_fail($sformatf(
                "%s gave %h on the %s port, %h before", op.describe(), data, source, op.value));
      op.value = data;
      op.have_value = 1;
      if (first && op.is_sc() && op.sc_loop && !op.wrong_path) loop_result(op);
      if (first && op.sq_committed) register(op);
      foreach (pending[i]) begin
        if (pending[i] == op && op.committed && (!op.takes_sq() || op.registered)) begin
          pending.delete(i);
          break;
        end
      end
    endfunction

    // A loop SC that failed sends the program round the loop again
    function void loop_result(bsk_tb_op sc);
      if (sc.value == 0 || sc.prog < 0 || (retry_sc != null && retry_sc.prog == sc.prog &&
                                           retry_pending)) begin
        if (sc.value == 0) close_loop(sc);
        return;
      end
      if (core.source.ops[sc.prog].loop_id != sc.loop_id) begin
        close_loop(sc);
        return;
      end
      retries++;
      core.note({"loop SC failed, running the loop again: ", sc.describe()});
      gen.retry(sc);
      forget_after(sc.prog);

      // Program indices after the SC now name other operations
      begin
        int stale[$];
        foreach (core.committed_lq[prog]) if (prog > sc.prog) stale.push_back(prog);
        foreach (core.committed_ssn[prog]) if (prog > sc.prog) stale.push_back(prog);
        foreach (stale[i]) begin
          core.committed_lq.delete(stale[i]);
          core.committed_ssn.delete(stale[i]);
          core.committed_value.delete(stale[i]);
        end
      end

      // Drop the context switches of checkpoints opened for the old program. The
      // rollback keeps the one right after the SC, and its stale switch would
      // otherwise apply to the LR of the new round.
      if (core.ctx_applied_prog > sc.prog)
        tb_fail($sformatf("context switch at prog %0d applied behind a failed loop SC: %s",
                          core.ctx_applied_prog, sc.describe()));
      foreach (core.ckpts[i]) if (core.ckpts[i].mark_prog > sc.prog) core.ckpts[i].ctx_switch = 0;
      retry_sc = sc;
      retry_pending = 1;
    endfunction

    function void retry_done();
      retry_pending = 0;
      close_loop(retry_sc);
    endfunction

    function void close_loop(bsk_tb_op sc);
      bsk_tb_op still[$];
      foreach (open_loops[i]) if (open_loops[i] != sc) still.push_back(open_loops[i]);
      open_loops = still;
    endfunction

    // Dispatch of an operation: loop SCs hold the horizon until their result
    function void dispatched(bsk_tb_op op);
      if (op.silent) return;
      if (op.is_sc() && op.sc_loop && !op.wrong_path) open_loops.push_back(op);
    endfunction

    function bit blocks_horizon(bsk_tb_op op);
      foreach (open_loops[i]) if (open_loops[i].dseq < op.dseq) return 1;
      return 0;
    endfunction

    // The performed operation at the commit point is silent on dispatch
    function bit silent_expected(bsk_tb_op op, bit previous);
      lqp_t commit = previous ? core.lq_commit : core.vif.m_cmt_lq_ptr;
      bit performed = previous ? performed_last : core.vif.m_cmt_performed;
      return op.takes_lq() && op.lq_ptr == commit && performed;
    endfunction

    // A silent dispatch of a performed operation names the original
    function bit same_op(bsk_tb_op a, bsk_tb_op b);
      return a.prog == b.prog && a.lq_ptr == b.lq_ptr && a.op == b.op && a.va == b.va &&
          a.size == b.size && a.data == b.data;
    endfunction

    // A loop retry or a trap replaced the program after this index
    function void forget_after(int prog);
      for (int i = squashed.size() - 1; i >= 0; i--) if (squashed[i].prog > prog) squashed.delete(i);
    endfunction

    function void silent_dispatch(bsk_tb_op op);
      if (!op.deferred() || lqp_before(op.lq_ptr, core.vif.m_cmt_lq_ptr)) return;
      foreach (pending[i]) begin
        if (same_op(pending[i], op)) begin
          silent_performed++;
          return;
        end
      end

      // Performed in the cycle of the rollback, so it was put aside as squashed
      for (int i = squashed.size() - 1; i >= 0; i--) begin
        if (same_op(squashed[i], op)) begin
          bsk_tb_op kept = squashed[i];
          squashed.delete(i);
          kept.performed = 1;
          kept.perform_cycle = core.cycle;
          if (kept.is_amo() || kept.is_sc()) model.rmw_expect(kept);
          pending.push_back(kept);
          silent_performed++;
          forget_after(kept.prog - 1);
          return;
        end
      end
    endfunction

    // Replay value for a performed operation kept across a rollback
    function bit replay_value(bsk_tb_op op, logic [63:0] data);
      foreach (pending[i]) begin
        if (same_op(pending[i], op)) begin
          take_value(pending[i], data, "replay");
          return 1;
        end
      end
      return 0;
    endfunction

    // Take the replay values of this cycle before its commits, because lq_commit
    // can pass a performed operation in the cycle its value reaches the replay port
    function void peek_replays();
      for (int slot = 0; slot < 2; slot++) begin
        if (!core.vif.m_rpl_valid[slot]) continue;
        foreach (pending[i]) begin
          if (pending[i].lq_ptr[7:0] == core.vif.m_rpl_lq_idx[8*slot+:8] && !pending[i].have_value)
            take_value(pending[i], core.vif.m_rpl_data[64*slot+:64], "replay");
        end
      end
    endfunction

    // Rollback to a checkpoint: keep what is performed or half committed
    function void rollback(bsk_ckpt target);
      foreach (core.window[i]) begin
        bsk_tb_op op = core.window[i];
        if (op.dseq < target.mark_dseq || op.silent) continue;
        // A FAULT result ends the operation, which never commits
        if ((op.performed && !op.committed && !(op.state == OP_DONE && !op.have_value)) ||
            (op.committed && op.takes_sq() && !op.is_store() && !op.registered))
          pending.push_back(op);
        else if (op.state == OP_DEFERRED && !op.committed && !op.wrong_path) squashed.push_back(op);
      end
      begin
        bsk_tb_op still[$];
        foreach (open_loops[i]) begin
          if (open_loops[i].dseq < target.mark_dseq || open_loops[i].performed)
            still.push_back(open_loops[i]);
        end
        open_loops = still;
      end
      if (retry_pending && target.mark_prog <= retry_sc.prog + 1) retry_done();
      while (squashed.size() > 8) void'(squashed.pop_front());
    endfunction

    // A rollback of our own this cycle
    function bit plan_rollback(output logic [3:0] id);
      bsk_tb_op op;
      bsk_ckpt target;
      id = 0;
      if (core.vif.m_rbq_valid) return 0;

      // Round the loop again once the SC has failed
      if (retry_pending) begin
        foreach (core.ckpts[i]) begin
          if (!core.ckpts[i].wrong_path && core.ckpts[i].mark_prog == retry_sc.prog + 1) begin
            id = core.ckpts[i].id;
            return 1;
          end
        end
        if (core.next_prog <= retry_sc.prog + 1 && !core.on_wrong_path) retry_done();
      end

      // Interrupts: never between a performed operation and its commit
      if (knobs.irq_rollbacks && !core.vif.m_cmt_performed && !performed_last) begin
        op = op_at(core.vif.m_cmt_lq_ptr);
        if (op != null && op.is_load() && op.uncached && op.state == OP_DEFERRED &&
            !op.performed && !irq_before_done.exists(op.prog)) begin
          target = youngest_ckpt_before(op.dseq);
          irq_before_done[op.prog] = 1;
          if (target != null) begin
            irq_before++;
            id = target.id;
            $display("[core] cycle %0d: interrupt before the device load %s", core.cycle,
                     op.describe());
            return 1;
          end
        end
        if (irq_after_op != null && irq_after_op.committed &&
            !irq_after_done.exists(irq_after_op.prog)) begin
          op = irq_after_op;
          irq_after_done[op.prog] = 1;
          irq_after_op = null;
          target = youngest_ckpt_before(op.dseq);
          if (target != null) begin
            irq_after++;
            id = target.id;
            $display("[core] cycle %0d: interrupt after the device load %s", core.cycle,
                     op.describe());
            return 1;
          end
        end
      end

      // Rollbacks while an operation is performed and its result outstanding
      if (knobs.perf_rollback_pct != 0 && core.vif.m_cmt_performed &&
          $urandom_range(99) < knobs.perf_rollback_pct) begin
        // Only the first attempt of a loop, because every rollback clears the reservation
        op = op_at(core.vif.m_cmt_lq_ptr);
        if (op != null && op.sc_loop && gen.loop_attempts[op.loop_id] > 1) op = null;
        if (op != null && op.prog >= 0 && !perf_rolled.exists(op.prog)) begin
          perf_rolled[op.prog] = 1;
          target = youngest_ckpt_before(op.dseq);
          if (target != null) begin
            perf_rollbacks++;
            id = target.id;
            core.note({"rollback while performed: ", op.describe()});
            return 1;
          end
        end
      end
      return 0;
    endfunction

    // Commit of the LQ part. Returns 1 when the operation is not a plain load. The
    // value of an operation that a rollback passed may still be owed to the replay
    // port.
    function bit commit_lq(bsk_tb_op op, bit kept = 0);
      if (op.is_load()) gen.io_note(op);
      if (op.deferred() && !op.performed)
        tb_fail({"committed without m_cmt_performed first: ", op.describe()});
      for (int i = squashed.size() - 1; i >= 0; i--) if (squashed[i].prog == op.prog) squashed.delete(i);
      if (op.is_load() && op.uncached) begin
        bsk_tb_op source_op = core.source.ops[op.prog];
        unc_loads_committed++;
        if (source_op.unc_requests != 1)
          tb_fail($sformatf(
                  "device load committed after %0d ReadNoSnoop requests: %s",
                  source_op.unc_requests,
                  op.describe()
                  ));
        return 0;
      end
      if (op.is_sfence()) begin
        sfence_committed++;
        if (!op.have_value && !kept)
          tb_fail({"SFENCE.VMA committed without a result: ", op.describe()});
        return 1;
      end
      if (op.is_lr()) begin
        if (op.rl && ssn_before(core.vif.m_cmt_ssn_complete, op.ssn_older))
          tb_fail($sformatf(
                  "LR with rl committed with ssn_complete %h before its ssn_older: %s",
                  core.vif.m_cmt_ssn_complete,
                  op.describe()
                  ));
        lr_committed++;
        core.final_wait.push_back(op);
        return 1;
      end
      if (op.is_sc() || op.is_amo()) begin
        if (!op.have_value && !kept)
          tb_fail({"committed before its result arrived: ", op.describe()});
        if (op.is_sc()) sc_committed++;
        else amo_committed++;
        core.final_wait.push_back(op);
        return 1;
      end
      return 0;
    endfunction

    // Commit of the SQ part of an SC or AMO. Its bytes go to the model once its
    // value is known as well.
    function void commit_sq(bsk_tb_op op);
      bit kept = 0;
      foreach (pending[i]) kept |= pending[i] == op;
      if (!op.have_value && !kept)
        tb_fail({"ssn_verify passed an operation whose result has not arrived: ", op.describe()});
      if (ssn_before(core.vif.m_cmt_ssn_complete, op.ssn))
        tb_fail($sformatf(
                "ssn_verify passed %s with ssn_complete %h behind it",
                op.describe(),
                core.vif.m_cmt_ssn_complete
                ));
      op.sq_committed = 1;
      if (op.have_value) register(op);
      else late.push_back(op);
      foreach (pending[i]) begin
        if (pending[i] == op && op.committed && op.registered) begin
          pending.delete(i);
          break;
        end
      end
    endfunction

    // SC and AMO whose SSN has committed before their value arrived
    bsk_tb_op late[$];

    function void register(bsk_tb_op op);
      if (op.registered) return;
      if (op.is_amo()) op.rmw_data = amo_compute(op.aux[3:0], op.size, op.value, op.data);
      op.registered = 1;
      model.rmw_commit(op, op.complete_cycle);
      foreach (late[i]) begin
        if (late[i] == op) begin
          late.delete(i);
          break;
        end
      end
      foreach (pending[i]) begin
        if (pending[i] == op && op.committed) begin
          pending.delete(i);
          break;
        end
      end
    endfunction

    // ssn_complete passing an SC or AMO that is not registered yet
    function void track_complete(ssn_t ssn_complete);
      foreach (late[i]) begin
        if (late[i].complete_cycle < 0 && ssn_not_after(late[i].ssn, ssn_complete))
          late[i].complete_cycle = core.cycle;
      end
    endfunction

    // Nothing younger than an operation performed at commit commits before it
    function void check_store_order(bsk_tb_op store);
      foreach (pending[i]) begin
        if (!pending[i].committed && pending[i].deferred() && !pending[i].is_sfence())
          tb_fail($sformatf(
                  "%s committed before the older %s", store.describe(), pending[i].describe()));
      end
      foreach (core.window[i]) begin
        bsk_tb_op op = core.window[i];
        if (op.dseq >= store.dseq) break;
        if (!op.committed && !op.silent && !op.wrong_path && op.deferred())
          tb_fail($sformatf("%s committed before the older %s", store.describe(), op.describe()));
      end
    endfunction

    // Pending operations that lq_commit has passed, before those of the window
    function void commit_pending(lqp_t new_commit);
      foreach (pending[i]) begin
        bsk_tb_op op = pending[i];
        if (op.committed || !lqp_before(op.lq_ptr, new_commit)) continue;
        op.committed = 1;
        op.commit_cycle = core.cycle;
        core.committed_lq[op.prog] = op.lq_ptr;
        if (!commit_lq(op, 1)) begin
          core.loads_committed++;
          core.final_wait.push_back(op);
        end
      end
      for (int i = pending.size() - 1; i >= 0; i--) begin
        if (pending[i].committed && (!pending[i].takes_sq() || pending[i].registered) &&
            (pending[i].have_value || !pending[i].reads()))
          pending.delete(i);
      end
    endfunction

    // No branch is mispredicted ahead of a performed operation, because the
    // horizon has passed it
    function bit performed_from(int prog);
      foreach (pending[i]) if (!pending[i].committed && pending[i].prog >= prog) return 1;
      return 0;
    endfunction

    // A performed operation kept across a rollback is older than the whole window
    function bsk_tb_op oldest_pending();
      foreach (pending[i]) if (!pending[i].committed) return pending[i];
      return null;
    endfunction

    // The SC or AMO that ssn_verify reaches, kept across a rollback
    function bsk_tb_op pending_ssn(ssn_t ssn);
      foreach (pending[i]) if (pending[i].takes_sq() && pending[i].ssn == ssn) return pending[i];
      return null;
    endfunction

    // Scoreboard of the committed value, in commit order
    function bit final_value(bsk_tb_op op);
      if (op.is_sc()) begin
        reservation.sc_final(model, op);
        return 1;
      end
      return 0;
    endfunction

    function void after_final(bsk_tb_op op);
      if (op.is_lr()) reservation.lr_final(model, op, core.sb.last_instant);
    endfunction

    // Every ReadNoSnoop belongs to the device load at the commit point, once
    function void unc_request(logic [47:0] addr, logic [1:0] size);
      bsk_tb_op op = op_at(core.vif.m_cmt_lq_ptr);
      bsk_tb_op source_op;
      if (op == null || !op.is_load() || !op.uncached)
        tb_fail($sformatf(
                "ReadNoSnoop %h with no device load at the commit point (lq_commit %h)",
                addr,
                core.vif.m_cmt_lq_ptr
                ));
      if (addr != op.byte_pa[0] || size != op.size)
        tb_fail($sformatf(
                "ReadNoSnoop %h size %0d for the device load %s", addr, size, op.describe()));
      source_op = core.source.ops[op.prog];
      source_op.unc_requests++;
      if (source_op.unc_requests > 1)
        tb_fail($sformatf("second ReadNoSnoop for the device load %s", op.describe()));
      core.note({"ReadNoSnoop for ", op.describe()});
    endfunction

    // SFENCE.VMA refetch to the checkpoint opened right after it
    function void refetch(logic [3:0] ckpt_id);
      bsk_ckpt target = core.find_ckpt(ckpt_id);
      bsk_tb_op fence_op;
      if (target == null || target.mark_prog < 1)
        tb_fail($sformatf("REFETCH request to checkpoint %0d, not opened after an SFENCE.VMA",
                          ckpt_id));
      fence_op = core.source.ops[target.mark_prog-1];
      if (!fence_op.is_sfence())
        tb_fail($sformatf(
                "REFETCH request to checkpoint %0d, whose mark follows %s",
                ckpt_id,
                fence_op.describe()
                ));
      if (core.vif.m_rbq_lq_ptr != target.mark_lq || core.vif.m_rbq_ssn != target.mark_ssn)
        tb_fail($sformatf(
                "REFETCH request at lq %h ssn %h, the position after the SFENCE.VMA is lq %h ssn %h",
                core.vif.m_rbq_lq_ptr,
                core.vif.m_rbq_ssn,
                target.mark_lq,
                target.mark_ssn
                ));
      refetches++;
    endfunction

    function bit idle();
      return pending.size() == 0 && late.size() == 0 && !retry_pending;
    endfunction

    function void report();
      $display(
          "[atomics] AMO %0d LR %0d SC %0d (success %0d fail %0d) device loads %0d SFENCE.VMA %0d refetches %0d",
          amo_committed, lr_committed, sc_committed, reservation.sc_success, reservation.sc_fail,
          unc_loads_committed, sfence_committed, refetches);
      $display(
          "[atomics] loop retries %0d, interrupts before %0d after %0d, rollbacks while performed %0d, silent performed %0d, most committed stores ahead %0d",
          retries, irq_before, irq_after, perf_rollbacks, silent_performed, max_sb_backlog);
    endfunction
  endclass
