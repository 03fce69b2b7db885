// Reference model and scoreboard

// Lint follows neither class members nor virtual-interface signals across
// packages, so it reports them as unused or undriven.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
// Several classes share one package file
/* verilator lint_off DECLFILENAME */

package bsk_ref_pkg;

  import bsk_tb_pkg::*;
  import bsk_mem_pkg::*;

  // History of one byte of memory
  class bsk_ref_byte;
    logic [47:0] addr;
    logic [7:0] base;

    // Memory versions in time order
    longint ver_time[$];
    logic [7:0] ver_value[$];

    // Own committed stores in program order
    int own_prog[$];
    logic [7:0] own_value[$];
    longint own_done[$];

    function new(logic [47:0] addr_in);
      addr = addr_in;
      base = bsk_mem::initial_byte(addr_in);
    endfunction

    function logic [7:0] mem_at(longint instant);
      for (int i = ver_time.size() - 1; i >= 0; i--) begin
        if (ver_time[i] <= instant) return ver_value[i];
      end
      return base;
    endfunction

    function logic [7:0] mem_now();
      if (ver_value.size() == 0) return base;
      return ver_value[ver_value.size()-1];
    endfunction

    // A unit write that shows a pending own store makes it visible from then on
    function bit show_own(logic [7:0] value, longint instant);
      if (value == mem_now()) return 0;
      for (int i = own_prog.size() - 1; i >= 0 && own_done[i] < 0; i--) begin
        if (own_value[i] == value) begin
          for (int j = 0; j <= i; j++) if (own_done[j] < 0) own_done[j] = instant;
          ver_time.push_back(instant);
          ver_value.push_back(value);
          return 1;
        end
      end
      return 0;
    endfunction

    // Own entry of an AMO or SC registered after younger stores, in program order
    function int insert_own(int prog, logic [7:0] value);
      int slot = own_prog.size();
      while (slot > 0 && own_prog[slot-1] > prog) slot--;
      own_prog.insert(slot, prog);
      own_value.insert(slot, value);
      own_done.insert(slot, -1);
      return slot;
    endfunction

    // Memory version at a position of the history, for a write seen earlier
    function void insert_version(int index, longint instant, logic [7:0] value);
      ver_time.insert(index, instant);
      ver_value.insert(index, value);
    endfunction

    function int version_index(longint instant);
      int index = ver_time.size();
      while (index > 0 && ver_time[index-1] > instant) index--;
      return index;
    endfunction

    function logic [7:0] value_before(int index);
      return index == 0 ? base : ver_value[index-1];
    endfunction

    function bit own_pending(logic [7:0] value);
      for (int i = own_prog.size() - 1; i >= 0 && own_done[i] < 0; i--)
      if (own_value[i] == value) return 1;
      return 0;
    endfunction

    function int youngest_own_before(int prog);
      for (int i = own_prog.size() - 1; i >= 0; i--) begin
        if (own_prog[i] < prog) return i;
      end
      return -1;
    endfunction

    // Value seen by a load at program index prog at one instant
    function logic [7:0] value_for(int prog, longint instant);
      int own = youngest_own_before(prog);
      if (own >= 0 && (own_done[own] < 0 || own_done[own] > instant)) return own_value[own];
      return mem_at(instant);
    endfunction

    // Instants in (low, high] at which the value can change
    function void add_changes(int prog, longint low, longint high, ref longint instants[$]);
      int own = youngest_own_before(prog);
      foreach (ver_time[i]) begin
        if (ver_time[i] > low && ver_time[i] <= high) instants.push_back(ver_time[i]);
      end
      if (own >= 0 && own_done[own] > low && own_done[own] <= high)
        instants.push_back(own_done[own]);
    endfunction
  endclass

  // A unit write of bytes that a performed AMO or SC may have written before the
  // testbench knows its value
  class bsk_ref_tentative;
    logic [47:0] addr;
    logic [7:0] value;
    longint instant;
    int index;
    string what;
  endclass

  // A committed store waiting for ssn_complete
  class bsk_ref_store;
    int prog;
    ssn_t ssn;
    bit dropped;
    bsk_ref_byte cells[$];
    int slots[$];

    // An AMO must find memory as it read it
    bit rmw;
    logic [7:0] prior[$];
    string what;
  endclass

  // Architectural memory of the unit at transaction level
  class bsk_ref_model;
    bsk_ref_byte cells[longint];
    bsk_ref_store pending[$];
    int last_store_prog = -1;
    longint stores_committed;
    longint stores_completed;
    longint unit_writes_checked;
    longint remote_writes;
    longint early_visible;
    longint stores_dropped;

    // Cycle in which a store last completed into each line
    longint line_done[longint];

    // Device writes expected in program order
    logic [47:0] unc_addr[$];
    logic [63:0] unc_data[$];
    logic [7:0] unc_mask[$];
    longint unc_seen;
    longint unc_committed;
    longint unc_kept;
    longint unc_dropped;

    // Bytes of performed AMOs and SCs not yet registered, and unit writes to them
    int rmw_open[longint];
    bsk_ref_tentative tentative[$];

    // Other-agent writes per line, for the reservation check
    longint line_remote[longint][$];
    longint sc_failed_stores;
    longint amo_stores;

    function bsk_ref_byte byte_of(logic [47:0] addr);
      longint key = longint'(addr);
      if (!cells.exists(key)) cells[key] = new(addr);
      return cells[key];
    endfunction

    // Store committed by ssn_verify, in program order
    function void store_commit(bsk_tb_op op);
      bsk_ref_store store = new();
      if (op.prog <= last_store_prog)
        tb_fail($sformatf("store prog %0d committed after prog %0d", op.prog, last_store_prog));
      last_store_prog = op.prog;
      store.prog = op.prog;
      store.ssn = op.ssn;
      store.dropped = op.bus_error;
      for (int i = 0; i < op.bytes(); i++) begin
        bsk_ref_byte target = byte_of(op.byte_pa[i]);
        target.own_prog.push_back(op.prog);
        target.own_value.push_back(op.data[8*i+:8]);
        target.own_done.push_back(-1);
        store.cells.push_back(target);
        store.slots.push_back(target.own_prog.size() - 1);
      end
      if (op.uncached) begin
        logic [47:0] dword = {op.byte_pa[0][47:3], 3'd0};
        unc_addr.push_back(dword);
        unc_data.push_back(op.data << (8 * op.byte_pa[0][2:0]));
        unc_mask.push_back(8'(((32'd1 << op.bytes()) - 1) << op.byte_pa[0][2:0]));
        unc_committed++;
      end
      pending.push_back(store);
      stores_committed++;
    endfunction

    // Stores passed by ssn_complete become memory
    function void complete_upto(ssn_t ssn_complete, longint instant);
      while (pending.size() > 0 && ssn_not_after(
          pending[0].ssn, ssn_complete
      )) begin
        bsk_ref_store store = pending.pop_front();
        foreach (store.cells[i]) begin
          if (!store.dropped) line_done[longint'({store.cells[i].addr[47:6], 6'd0})] = instant;

          // Bytes already shown by a unit write, and dropped stores, add no version
          if (store.cells[i].own_done[store.slots[i]] >= 0) continue;
          if (store.rmw && store.cells[i].mem_now() != store.prior[i])
            tb_fail($sformatf(
                    "AMO is not atomic: byte %h read as %h, memory holds %h when the AMO becomes visible at cycle %0d: %s",
                    store.cells[i].addr,
                    store.prior[i],
                    store.cells[i].mem_now(),
                    instant,
                    store.what
                    ));
          store.cells[i].own_done[store.slots[i]] = instant;
          if (store.dropped) continue;
          store.cells[i].ver_time.push_back(instant);
          store.cells[i].ver_value.push_back(store.cells[i].own_value[store.slots[i]]);
        end
        stores_completed++;
        stores_dropped += longint'(store.dropped);
      end
    endfunction

    // Write by another agent or by a test
    function void remote_write(logic [47:0] addr, logic [7:0] value, longint instant);
      bsk_ref_byte target = byte_of(addr);
      longint line = longint'({addr[47:6], 6'd0});
      target.ver_time.push_back(instant);
      target.ver_value.push_back(value);
      remote_writes++;
      if (!line_remote.exists(line) || line_remote[line][$] != instant)
        line_remote[line].push_back(instant);
    endfunction

    // First other-agent write of a line in (after, before), or -1
    function longint remote_line_write(logic [47:0] line, longint from_cycle, longint to_cycle);
      longint key = longint'(line);
      if (!line_remote.exists(key)) return -1;
      foreach (line_remote[key][i]) begin
        if (line_remote[key][i] > from_cycle && line_remote[key][i] < to_cycle)
          return line_remote[key][i];
      end
      return -1;
    endfunction

    // Cycle at which the bytes of a committed store became memory, or its commit cycle
    function longint visible_instant(bsk_tb_op op);
      bsk_ref_byte target = byte_of(op.byte_pa[0]);
      for (int i = target.own_prog.size() - 1; i >= 0; i--) begin
        if (target.own_prog[i] == op.prog && target.own_done[i] >= 0) return target.own_done[i];
      end
      return op.commit_cycle;
    endfunction

    // Data written by the unit must be memory as the model has it, or the bytes of a
    // committed own store that has not completed, which then become visible.
    function void unit_write(logic [47:0] addr, logic [7:0] value, string what, longint instant);
      bsk_ref_byte target = byte_of(addr);
      logic [7:0] expected = target.mem_now();
      unit_writes_checked++;

      // The new bytes of an AMO may equal the old ones, so every write is held
      if (rmw_open.exists(longint'(addr)) && !target.own_pending(value)) begin
        bsk_ref_tentative write = new();
        write.addr = addr;
        write.value = value;
        write.instant = instant;
        write.index = target.ver_time.size();
        write.what = what;
        tentative.push_back(write);
        return;
      end
      if (value == expected) return;
      if (!target.own_pending(value))
        tb_fail($sformatf("%s byte %h: unit wrote %h, model has %h", what, addr, value, expected));
      if (target.show_own(value, instant)) early_visible++;
    endfunction

    // Show the rest of a store whose bytes a line write of the unit has just shown
    // A byte equal to memory shows nothing by itself. The drain holds a snoop until
    // the last bank write of an entry, so a line write that shows one byte of a
    // store shows every byte of it in that line.
    function void show_store_rest(logic [47:0] line, logic [511:0] data, logic [63:0] mask,
                                  longint instant);
      foreach (pending[k]) begin
        bsk_ref_store store = pending[k];
        bit shown_now = 0;
        foreach (store.cells[i]) begin
          if (store.cells[i].addr[47:6] == line[47:6] &&
              store.cells[i].own_done[store.slots[i]] == instant)
            shown_now = 1;
        end
        if (!shown_now) continue;
        foreach (store.cells[i]) begin
          bsk_ref_byte target = store.cells[i];
          int offset = int'(target.addr[5:0]);
          if (target.addr[47:6] != line[47:6] || target.own_done[store.slots[i]] >= 0) continue;
          if (!mask[offset] || data[8*offset+:8] != target.own_value[store.slots[i]]) continue;
          for (int j = 0; j <= store.slots[i]; j++) if (target.own_done[j] < 0) target.own_done[j] = instant;
        end
      end
    endfunction

    // A performed AMO or SC may show its bytes before it is registered
    function void rmw_expect(bsk_tb_op op);
      for (int i = 0; i < op.bytes(); i++) rmw_open[longint'(op.byte_pa[i])]++;
    endfunction

    // An AMO or SC that faulted wrote nothing
    function void rmw_drop(bsk_tb_op op);
      for (int i = 0; i < op.bytes(); i++) begin
        longint key = longint'(op.byte_pa[i]);
        bsk_ref_byte target = byte_of(op.byte_pa[i]);
        if (rmw_open.exists(key)) begin
          rmw_open[key]--;
          if (rmw_open[key] == 0) rmw_open.delete(key);
        end
        for (int t = tentative.size() - 1; t >= 0; t--) begin
          if (tentative[t].addr != op.byte_pa[i]) continue;
          if (tentative[t].value != target.value_before(tentative[t].index))
            tb_fail($sformatf(
                    "%s byte %h: unit wrote %h, model has %h and %s faulted",
                    tentative[t].what,
                    tentative[t].addr,
                    tentative[t].value,
                    target.value_before(tentative[t].index),
                    op.describe()
                    ));
          tentative.delete(t);
        end
      end
    endfunction

    // Register an AMO or SC once both its SSN has committed and its value is known.
    // complete_instant is the cycle ssn_complete passed it, or -1.
    function void rmw_commit(bsk_tb_op op, longint complete_instant);
      bit writes = !(op.is_sc() && op.value != 0);
      logic [63:0] data = op.is_amo() ? op.rmw_data : op.data;
      bsk_ref_store store = new();
      int at;
      store.prog = op.prog;
      store.ssn = op.ssn;
      store.rmw = op.is_amo();
      store.what = op.describe();
      sc_failed_stores += longint'(!writes);
      amo_stores += longint'(op.is_amo());
      stores_committed++;
      if (op.prog > last_store_prog) last_store_prog = op.prog;

      for (int i = 0; i < op.bytes(); i++) begin
        longint key = longint'(op.byte_pa[i]);
        bsk_ref_byte target = byte_of(op.byte_pa[i]);
        int slot = -1;
        longint shown = -1;
        if (rmw_open.exists(key)) begin
          rmw_open[key]--;
          if (rmw_open[key] == 0) rmw_open.delete(key);
        end
        if (writes) begin
          slot = target.insert_own(op.prog, data[8*i+:8]);
          foreach (pending[p]) begin
            foreach (pending[p].cells[c]) begin
              if (pending[p].cells[c] == target && pending[p].slots[c] >= slot) pending[p].slots[c]++;
            end
          end
        end

        // Unit writes seen before carry memory as it was or the new byte
        for (int t = tentative.size() - 1; t >= 0; t--) begin
          bsk_ref_tentative write = tentative[t];
          if (write.addr != op.byte_pa[i]) continue;
          tentative.delete(t);
          if (!(writes && write.value == data[8*i+:8]) &&
              write.value == target.value_before(write.index))
            continue;
          if (!writes || write.value != data[8*i+:8])
            tb_fail($sformatf(
                    "%s byte %h: unit wrote %h, model has %h after %s",
                    write.what,
                    write.addr,
                    write.value,
                    target.value_before(write.index),
                    op.describe()
                    ));
          if (op.is_amo() && target.value_before(write.index) != op.value[8*i+:8])
            tb_fail($sformatf(
                    "AMO is not atomic: byte %h read as %h, memory held %h when its write was shown: %s",
                    write.addr,
                    op.value[8*i+:8],
                    target.value_before(write.index),
                    op.describe()
                    ));
          target.insert_version(write.index, write.instant, write.value);
          if (shown < 0 || write.instant < shown) shown = write.instant;
          early_visible++;
        end
        if (!writes) continue;
        if (shown >= 0) begin
          target.own_done[slot] = shown;
          continue;
        end

        // Already complete: the version goes in at the completion cycle
        if (complete_instant >= 0) begin
          at = target.version_index(complete_instant);
          if (op.is_amo() && target.value_before(at) != op.value[8*i+:8])
            tb_fail($sformatf(
                    "AMO is not atomic: byte %h read as %h, memory holds %h when it completes at cycle %0d: %s",
                    op.byte_pa[i],
                    op.value[8*i+:8],
                    target.value_before(at),
                    complete_instant,
                    op.describe()
                    ));
          target.own_done[slot] = complete_instant;
          target.insert_version(at, complete_instant, data[8*i+:8]);
          continue;
        end
        store.cells.push_back(target);
        store.slots.push_back(slot);
        if (store.rmw) store.prior.push_back(op.value[8*i+:8]);
      end

      // Not complete yet: wait in SSN order for ssn_complete
      if (complete_instant < 0) begin
        at = pending.size();
        while (at > 0 && ssn_before(op.ssn, pending[at-1].ssn)) at--;
        pending.insert(at, store);
      end else begin
        stores_completed++;
      end
    endfunction

    // Device writes arrive in program order
    function void device_write(logic [47:0] line, logic [511:0] data, logic [63:0] mask);
      logic [47:0] dword;
      logic [7:0] lane_mask;
      logic [63:0] lane_data;
      int first = 0;
      while (first < 64 && !mask[first]) first++;
      dword = line + 48'(first & ~7);
      lane_mask = mask[(first&~7)+:8];
      lane_data = data[8*(first&~7)+:64];
      if (unc_addr.size() == 0)
        tb_fail($sformatf("device write to %h with no uncached store committed", dword));
      if (unc_addr[0] != dword || unc_mask[0] != lane_mask ||
          ((unc_data[0] ^ lane_data) & mask_bits(
              lane_mask
          )) != 0)
        tb_fail($sformatf(
                "device write %h mask %h data %h, next in program order is %h mask %h data %h",
                dword,
                lane_mask,
                lane_data,
                unc_addr[0],
                unc_mask[0],
                unc_data[0]
                ));
      void'(unc_addr.pop_front());
      void'(unc_data.pop_front());
      void'(unc_mask.pop_front());
      unc_seen++;
    endfunction

    static function logic [63:0] mask_bits(logic [7:0] mask);
      logic [63:0] bits;
      for (int i = 0; i < 8; i++) bits[8*i+:8] = {8{mask[i]}};
      return bits;
    endfunction

    function logic [63:0] raw_value(bsk_tb_op load, longint instant);
      logic [63:0] raw = '0;
      for (int i = 0; i < load.bytes(); i++) begin
        raw[8*i+:8] = byte_of(load.byte_pa[i]).value_for(load.prog, instant);
      end
      return raw;
    endfunction

    // Earliest instant in [low, high] at which an in-order read gives value, or -1
    function longint check_load(bsk_tb_op load, logic [63:0] value, longint low, longint high);
      longint instants[$];
      instants.push_back(low);
      for (int i = 0; i < load.bytes(); i++) begin
        byte_of(load.byte_pa[i]).add_changes(load.prog, low, high, instants);
      end
      instants.sort();
      foreach (instants[i]) begin
        logic [63:0] expected;
        expected = extend_value(raw_value(load, instants[i]), load.size, load.sign);
        if (expected == value) return instants[i];
      end
      return -1;
    endfunction

    // Latest instant in [low, high] at which an in-order read gives value, or -1
    function longint latest_load_instant(bsk_tb_op load, logic [63:0] value, longint low,
                                         longint high);
      longint instants[$];
      instants.push_back(low);
      for (int i = 0; i < load.bytes(); i++) begin
        byte_of(load.byte_pa[i]).add_changes(load.prog, low, high, instants);
      end
      instants.sort();
      for (int i = instants.size() - 1; i >= 0; i--) begin
        if (extend_value(raw_value(load, instants[i]), load.size, load.sign) == value)
          return (i == instants.size() - 1) ? high : instants[i+1] - 1;
      end
      return -1;
    endfunction

    // After a reset of the unit, memory is what the L2 holds
    function void restart();
      foreach (cells[key]) begin
        bsk_ref_byte target = cells[key];
        target.base = shared_mem().read_byte(target.addr);
        target.ver_time.delete();
        target.ver_value.delete();
        target.own_prog.delete();
        target.own_value.delete();
        target.own_done.delete();
      end
      pending.delete();

      // Drop the AMO and SC bytes still open, because the reset took away
      // their results
      rmw_open.delete();
      tentative.delete();

      // Keep the device writes that the L2 has performed. The reset drops the
      // others, committed or not, and the program does not run them again.
      unc_kept = unc_seen;
      unc_dropped += longint'(unc_addr.size());
      unc_addr.delete();
      unc_data.delete();
      unc_mask.delete();
    endfunction

    function bit drained();
      return pending.size() == 0;
    endfunction
  endclass

  // Memory write reports from the L2 model
  class bsk_ref_observer extends bsk_mem_observer;
    bsk_ref_model model;
    longint unit_lines;
    bit trace;

    function new(bsk_ref_model model_in);
      super.new();
      model = model_in;
      trace = $test$plusargs("trace");
    endfunction

    virtual function void write_seen(bsk_mem_write write);
      if (trace) $display("[mem] %s", write.describe());
      for (int i = 0; i < 64; i++) begin
        if (write.mask[i]) begin
          logic [47:0] addr = write.line + 48'(i);
          case (write.src)
            BSK_SRC_SETUP, BSK_SRC_AGENT: model.remote_write(addr, write.data[8*i+:8], write.cycle);
            BSK_SRC_WRITEBACK: model.unit_write(addr, write.data[8*i+:8], "writeback", write.cycle);
            BSK_SRC_SNOOP_DATA:
            model.unit_write(addr, write.data[8*i+:8], "snoop data", write.cycle);
            default: model.unit_write(addr, write.data[8*i+:8], "uncached write", write.cycle);
          endcase
        end
      end
      if (write.src == BSK_SRC_WRITEBACK || write.src == BSK_SRC_SNOOP_DATA)
        model.show_store_rest(write.line, write.data, write.mask, write.cycle);
      if (write.src == BSK_SRC_WRITE_NOSNOOP)
        model.device_write(write.line, write.data, write.mask);
      if (write.src != BSK_SRC_SETUP && write.src != BSK_SRC_AGENT) unit_lines++;
    endfunction
  endclass

`include "dv/tb/ref/bsk_atomic_ref.svh"

  // Committed load values against the memory-ordering rule
  class bsk_scoreboard;
    bsk_ref_model model;
    bsk_tb_op queue[$];
    longint last_instant;
    longint loads_checked;

    function new(bsk_ref_model model_in);
      model = model_in;
    endfunction

    // Take a committed load whose value is final
    function void load_final(bsk_tb_op load);
      longint instant;
      if (!load.have_value) tb_fail({"load committed without a value: ", load.describe()});
      instant = model.check_load(load, load.value, last_instant, load.commit_cycle);
      if (instant < 0) begin
        logic [63:0] at_low;
        logic [63:0] at_high;
        at_low  = extend_value(model.raw_value(load, last_instant), load.size, load.sign);
        at_high = extend_value(model.raw_value(load, load.commit_cycle), load.size, load.sign);
        tb_fail($sformatf(
                "committed load %s got %h, model allows %h at cycle %0d .. %h at cycle %0d",
                load.describe(),
                load.value,
                at_low,
                last_instant,
                at_high,
                load.commit_cycle
                ));
      end
      last_instant = instant;
      loads_checked++;
    endfunction

    function void report();
      $display(
          "[sb] loads checked %0d, stores committed %0d completed %0d dropped %0d, unit writes checked %0d",
          loads_checked, model.stores_committed, model.stores_completed, model.stores_dropped,
          model.unit_writes_checked);
      $display("[sb] device writes %0d of %0d in order, %0d committed ones dropped by a reset, own bytes shown early %0d",
               model.unc_seen, model.unc_committed, model.unc_dropped, model.early_visible);
    endfunction
  endclass

endpackage
