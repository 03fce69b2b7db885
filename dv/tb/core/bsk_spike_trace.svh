// Spike commit trace replay

  typedef class bsk_program;
  typedef class bsk_core_model;

  // Kind of a committed instruction
  typedef enum int {
    SPIKE_OTHER,
    SPIKE_LOAD,
    SPIKE_STORE,
    SPIKE_FENCE,
    SPIKE_UNSUPPORTED
  } spike_kind_e;

  // One memory instruction of the trace
  class bsk_spike_access;
    int line;
    logic [63:0] pc;
    logic [31:0] insn;
    spike_kind_e kind;
    int size;
    bit sign;
    int rd;
    logic [7:0] aux;
    logic [63:0] addr;
    logic [63:0] data;
    bit has_value;
    logic [63:0] value;
    int writer[8];

    function string describe();
      return $sformatf("trace line %0d pc %h insn %h", line, pc, insn);
    endfunction
  endclass

  // Program, initial image and expected results from one Spike run
  class bsk_spike_program;
    localparam logic [63:0] MemBase = 64'h8000_0000;
    localparam logic [63:0] MemSize = 64'h10_0000;

    string dir;
    bit measure;
    bsk_spike_access accesses[$];
    logic [7:0] image[logic [47:0]];
    logic [7:0] final_image[logic [47:0]];
    int boot_commits;
    int commits;
    logic [31:0] insn_at[logic [63:0]];

    // ssn_complete after each change, in cycle order
    longint complete_cycle[$];
    ssn_t complete_ssn[$];

    longint loads_checked;
    longint loads_with_value;
    longint loads_behind_store;
    bit reported;

    function new(string dir_in);
      dir = dir_in;
      measure = $test$plusargs("spike_measure");
      complete_cycle.push_back(0);
      complete_ssn.push_back('0);
      read_image({dir, "/image.hex"});
      read_trace({dir, "/trace.log"});
      find_writers();
      $display("[spike] %s: %0d commits after %0d in the boot ROM, %0d memory instructions", dir,
               commits, boot_commits, accesses.size());
      $display("[spike] image of %0d bytes", image.num());
    endfunction

    // Read the image that objcopy wrote in its Verilog hex format
    function void read_image(string path);
      int fd;
      string word;
      logic [63:0] address = 'x;
      fd = $fopen(path, "r");
      if (fd == 0) tb_fail({"cannot open the Spike image ", path});
      forever begin
        logic [63:0] value;
        if ($fscanf(fd, "%s", word) != 1) break;
        if (word.getc(0) == "@") begin
          if (!parse_hex(word.substr(1, word.len() - 1), 16, value))
            tb_fail({"bad address in the Spike image: ", word});
          address = value;
        end else begin
          if (word.len() != 2 || !parse_hex(word, 2, value) || $isunknown(address))
            tb_fail({"bad byte in the Spike image: ", word});
          if (address < MemBase || address >= MemBase + MemSize)
            tb_fail($sformatf("Spike image byte at %h outside the program memory", address));
          image[48'(address)] = value[7:0];
          address++;
        end
      end
      $fclose(fd);
      if (image.num() == 0) tb_fail({"empty Spike image ", path});
      final_image = image;
    endfunction

    // Hex digits, with or without 0x, at most max_digits of them
    static function bit parse_hex(string text, int max_digits, output logic [63:0] value);
      int start = 0;
      value = '0;
      if (text.len() > 2 && text.substr(0, 1) == "0x") start = 2;
      if (text.len() == start || text.len() - start > max_digits) return 0;
      for (int i = start; i < text.len(); i++) begin
        byte digit = text.getc(i);
        value = value << 4;
        if (digit >= "0" && digit <= "9") value[3:0] = 4'(int'(digit) - "0");
        else if (digit >= "a" && digit <= "f") value[3:0] = 4'(int'(digit) - "a" + 10);
        else if (digit >= "A" && digit <= "F") value[3:0] = 4'(int'(digit) - "A" + 10);
        else return 0;
      end
      return 1;
    endfunction

    static function bit is_register_name(string word);
      return word.len() >= 2 && word.getc(0) inside {"x", "f", "c", "v"};
    endfunction

    static function bit is_hex_word(string word);
      return word.len() > 2 && word.substr(0, 1) == "0x";
    endfunction

    static function void split_words(string text, ref string words[$]);
      int start = -1;
      words.delete();
      for (int i = 0; i <= text.len(); i++) begin
        byte character = i == text.len() ? " " : text.getc(i);
        bit  blank = character inside {" ", "\t", "\n", "\r"};
        if (blank && start >= 0) begin
          words.push_back(text.substr(start, i - 1));
          start = -1;
        end else if (!blank && start < 0) start = i;
      end
    endfunction

    // Memory behavior of an RV64GC instruction, compressed forms included
    static function spike_kind_e decode(logic [31:0] insn, output int size, output bit sign,
                                        output int rd, output logic [7:0] aux);
      logic [2:0] funct3;
      size = 0;
      sign = 0;
      rd   = 0;
      aux  = '0;
      if (insn[1:0] != 2'b11) begin
        funct3 = insn[15:13];
        if (insn[1:0] == 2'b00) rd = 8 + int'(insn[4:2]);
        else rd = int'(insn[11:7]);
        if (insn[1:0] == 2'b01) return SPIKE_OTHER;
        case (funct3)
          3'd2: begin
            size = 2;
            sign = 1;
            return SPIKE_LOAD;
          end
          3'd3: begin
            size = 3;
            return SPIKE_LOAD;
          end
          3'd6: begin
            size = 2;
            return SPIKE_STORE;
          end
          3'd7: begin
            size = 3;
            return SPIKE_STORE;
          end
          3'd1, 3'd5: return SPIKE_UNSUPPORTED;
          default: return insn[1:0] == 2'b00 && funct3 == 3'd4 ? SPIKE_UNSUPPORTED : SPIKE_OTHER;
        endcase
      end

      funct3 = insn[14:12];
      rd = int'(insn[11:7]);
      case (insn[6:0])
        7'h03: begin
          if (funct3 == 3'd7) return SPIKE_UNSUPPORTED;
          size = int'(funct3[1:0]);
          sign = !funct3[2];
          return SPIKE_LOAD;
        end
        7'h23: begin
          if (funct3[2]) return SPIKE_UNSUPPORTED;
          size = int'(funct3[1:0]);
          return SPIKE_STORE;
        end
        7'h0F: begin
          if (funct3 != 3'd0) return SPIKE_OTHER;
          aux = insn[27:20];
          return SPIKE_FENCE;
        end
        7'h07, 7'h27, 7'h2F: return SPIKE_UNSUPPORTED;
        default: return SPIKE_OTHER;
      endcase
    endfunction

    // Read the --log-commits trace, failing on any line it does not parse
    function void read_trace(string path);
      int fd;
      int number = 0;
      bit started = 0;
      string text;
      string words[$];
      fd = $fopen(path, "r");
      if (fd == 0) tb_fail({"cannot open the Spike trace ", path});
      forever begin
        logic [63:0] pc;
        logic [63:0] insn;
        string where;
        if ($fgets(text, fd) == 0) break;
        number++;
        where = $sformatf("%s:%0d", path, number);
        split_words(text, words);

        // Check the fixed fields of a commit line
        if (!commit_header(words, pc, insn))
          tb_fail({"cannot parse Spike trace line ", where, ": ", text});

        // Skip the boot ROM up to the program entry
        if (!started && pc != MemBase) begin
          boot_commits++;
          continue;
        end
        started = 1;
        if (pc < MemBase || pc >= MemBase + MemSize)
          tb_fail($sformatf("Spike trace line %s commits at pc %h outside the program", where, pc));
        commits++;
        if (insn_at.exists(pc) && insn_at[pc] != insn[31:0])
          tb_fail($sformatf("Spike trace line %s shows a second instruction at pc %h", where, pc));
        insn_at[pc] = insn[31:0];
        parse_commit(words, number, pc, insn[31:0], where);
      end
      $fclose(fd);
      if (!started) tb_fail({"Spike trace never reaches the program entry: ", path});
      if (accesses.size() == 0) tb_fail({"Spike trace holds no memory instruction: ", path});
    endfunction

    // Fields "core 0: <privilege> <pc> (<instruction>)"
    static function bit commit_header(ref string words[$], output logic [63:0] pc,
                                      output logic [63:0] insn);
      string bracketed;
      pc   = '0;
      insn = '0;
      if (words.size() < 5 || words[0] != "core" || words[1] != "0:") return 0;
      if (words[2].len() != 1 || words[3].len() != 18) return 0;
      if (!parse_hex(words[3], 16, pc)) return 0;
      bracketed = words[4];
      if (bracketed.len() < 8 || bracketed.getc(0) != "(") return 0;
      if (bracketed.getc(bracketed.len() - 1) != ")") return 0;
      return parse_hex(bracketed.substr(1, bracketed.len() - 2), 8, insn);
    endfunction

    function void parse_commit(ref string words[$], input int number, input logic [63:0] pc,
                               input logic [31:0] insn, input string where);
      bsk_spike_access access = new();
      int mem_items = 0;
      bit have_data = 0;
      bit have_rd = 0;
      logic [63:0] rd_value = '0;
      int data_digits = 0;
      int index = 5;
      string rd_name;

      access.line = number;
      access.pc = pc;
      access.insn = insn;
      access.kind = decode(insn, access.size, access.sign, access.rd, access.aux);
      rd_name = $sformatf("x%0d", access.rd);

      // Register writes and memory items after the instruction
      while (index < words.size()) begin
        logic [63:0] value;
        if (words[index] == "mem") begin
          if (index + 1 >= words.size() || !parse_hex(words[index+1], 16, value))
            tb_fail({"bad mem item on Spike trace line ", where});
          access.addr = value;
          mem_items++;
          index += 2;
          if (index < words.size() && is_hex_word(words[index])) begin
            if (!parse_hex(words[index], 16, value))
              tb_fail({"bad store data on Spike trace line ", where});
            access.data = value;
            data_digits = words[index].len() - 2;
            have_data   = 1;
            index++;
          end
        end else begin
          bit named = is_register_name(words[index]);
          if (!named || index + 1 >= words.size() || !parse_hex(words[index+1], 16, value))
            tb_fail({"bad register item on Spike trace line ", where, ": ", words[index]});
          if (words[index] == rd_name) begin
            have_rd  = 1;
            rd_value = value;
          end
          index += 2;
        end
      end

      // Keep loads, stores and fences, and check that their items agree with the opcode
      case (access.kind)
        SPIKE_UNSUPPORTED:
        tb_fail({"memory instruction the replay does not support on Spike trace line ", where});
        SPIKE_LOAD: begin
          if (mem_items != 1 || have_data)
            tb_fail({"load without exactly one read on Spike trace line ", where});
          if (access.rd != 0 && !have_rd)
            tb_fail({"load without its register write on Spike trace line ", where});
          access.has_value = access.rd != 0;
          access.value = rd_value;
        end
        SPIKE_STORE: begin
          if (mem_items != 1 || !have_data || data_digits != 2 << access.size)
            tb_fail({"store without exactly one write of its size on Spike trace line ", where});
        end
        default: begin
          if (mem_items != 0)
            tb_fail({"memory item on a non-memory instruction on Spike trace line ", where});
        end
      endcase
      if (access.kind == SPIKE_OTHER) return;

      if (access.kind != SPIKE_FENCE) begin
        if (access.addr < MemBase || access.addr + 64'(1 << access.size) > MemBase + MemSize)
          tb_fail({"access outside the program memory on Spike trace line ", where});
      end
      accesses.push_back(access);
    endfunction

    // Youngest older store to every byte, and the image after every store
    function void find_writers();
      int last_store[logic [47:0]];
      foreach (accesses[prog]) begin
        bsk_spike_access access = accesses[prog];
        for (int i = 0; i < 8; i++) access.writer[i] = -1;
        if (access.kind == SPIKE_FENCE) continue;
        for (int i = 0; i < (1 << access.size); i++) begin
          logic [47:0] address = 48'(access.addr) + 48'(i);
          if (access.kind == SPIKE_STORE) begin
            last_store[address]  = prog;
            final_image[address] = access.data[8*i+:8];
          end else if (last_store.exists(address)) access.writer[i] = last_store[address];
        end
      end
    endfunction

    // Put the image into memory and the trace into the program
    function void fill_program(bsk_program source);
      bit lines_seen[logic [47:0]];
      logic [511:0] line_data[logic [47:0]];
      logic [63:0] line_mask[logic [47:0]];

      // Write the initial image one line at a time
      foreach (image[address]) begin
        logic [47:0] line = {address[47:6], 6'd0};
        if (!line_mask.exists(line)) begin
          line_data[line] = '0;
          line_mask[line] = '0;
        end
        line_data[line][8*address[5:0]+:8] = image[address];
        line_mask[line][address[5:0]] = 1'b1;
      end
      foreach (line_mask[line]) begin
        bsk_mem_pkg::shared_mem().write_line(line, line_data[line], line_mask[line],
                                             bsk_mem_pkg::BSK_SRC_SETUP);
      end

      // One operation per memory instruction, with Spike's address, data and pc
      source.ops.delete();
      foreach (accesses[prog]) begin
        bsk_spike_access access = accesses[prog];
        bsk_tb_op op = new();
        op.prog = prog;
        if (access.kind == SPIKE_FENCE) begin
          op.op  = `BSK_OP_FENCE;
          op.aux = access.aux;
          op.va  = 0;
          source.classify(op);
        end else begin
          source.fill(op, access.kind == SPIKE_STORE, access.size, access.addr);
          op.sign = access.sign;
          op.data = access.data;
          if (op.fault || op.uncached)
            tb_fail({"Spike access expected to fault or to be uncached: ", access.describe()});
        end
        op.pc = access.pc;
        source.ops.push_back(op);
      end
      source.knobs.ops = source.ops.size();

      // Wrong paths go to the lines that the program writes
      source.hot_lines.delete();
      foreach (accesses[prog]) begin
        logic [47:0] line = {accesses[prog].addr[47:6], 6'd0};
        if (accesses[prog].kind != SPIKE_STORE || lines_seen.exists(line)) continue;
        lines_seen[line] = 1;
        source.hot_lines.push_back(line);
      end
      if (source.hot_lines.size() == 0) source.hot_lines.push_back(48'(MemBase));
    endfunction

    function void note_complete(longint cycle, ssn_t ssn);
      if (ssn != complete_ssn[$]) begin
        complete_cycle.push_back(cycle);
        complete_ssn.push_back(ssn);
      end
    endfunction

    // Last ssn_complete seen at or before a cycle
    function ssn_t complete_at(longint cycle);
      int low = 0;
      int high = complete_cycle.size() - 1;
      while (low < high) begin
        int middle = (low + high + 1) / 2;
        if (complete_cycle[middle] <= cycle) low = middle;
        else high = middle - 1;
      end
      return complete_ssn[low];
    endfunction

    // Committed value against Spike's register write
    function void check_load(bsk_tb_op op, bsk_core_model core);
      bsk_spike_access access;
      bit behind = 0;
      if (op.prog < 0 || op.prog >= accesses.size())
        tb_fail({"committed load outside the Spike program: ", op.describe()});
      access = accesses[op.prog];
      if (access.kind != SPIKE_LOAD)
        tb_fail({"committed load is not a load in the Spike trace: ", op.describe()});
      loads_checked++;
      if (access.has_value) begin
        loads_with_value++;
        if (op.value != access.value)
          tb_fail($sformatf(
                  "committed load %s got %h, Spike wrote %h to x%0d (%s)",
                  op.describe(),
                  op.value,
                  access.value,
                  access.rd,
                  access.describe()
                  ));
      end

      // A byte whose store had not completed when the load issued
      for (int i = 0; i < (1 << access.size); i++) begin
        int writer = access.writer[i];
        if (writer < 0) continue;
        if (!core.committed_ssn.exists(writer))
          tb_fail($sformatf(
                  "load %s committed before its store at program index %0d", op.describe(), writer
                  ));
        if (!ssn_not_after(core.committed_ssn[writer], complete_at(op.issue_at))) behind = 1;
      end
      if (behind) loads_behind_store++;
    endfunction

    // The final counter read ends the test, so check the image and report there
    function void counter_seen(int address, bsk_core_model core);
      int load_key = int'(`BSK_CSR_CNT_BASE);
      int rexe_key = int'(`BSK_CSR_CNT_BASE) + 2;
      longint loads;
      longint reexec;
      if (reported || address != int'(`BSK_CSR_CNT_BASE) + `BSK_CNT_N - 1) return;
      reported = 1;
      check_final_image();
      if (loads_checked != accesses_of(SPIKE_LOAD))
        tb_fail(
            $sformatf(
            "%0d loads committed, the Spike trace has %0d", loads_checked, accesses_of(SPIKE_LOAD)
            ));
      $display("[spike] %0d committed loads checked, %0d against Spike's register value",
               loads_checked, loads_with_value);
      if (!measure) return;

      loads  = longint'(core.csr_value[load_key]);
      reexec = longint'(core.csr_value[rexe_key]);
      $display("MEASURE: loads behind a store not complete at issue: %0d of %0d (%0.2f%%)",
               loads_behind_store, loads_checked, percent(loads_behind_store, loads_checked));
      $display("MEASURE: re-execution: %0d of %0d committed loads (%0.2f%%), target < 3%%", reexec,
               loads, percent(reexec, loads));
    endfunction

    static function real percent(longint part, longint whole);
      return whole <= 0 ? 0.0 : 100.0 * real'(part) / real'(whole);
    endfunction

    function longint accesses_of(spike_kind_e kind);
      longint count = 0;
      foreach (accesses[i]) count += longint'(accesses[i].kind == kind);
      return count;
    endfunction

    // Memory against the program image with every store of the trace applied
    function void check_final_image();
      int checked = 0;
      foreach (final_image[address]) begin
        logic [7:0] seen = bsk_mem_pkg::shared_mem().read_byte(address);
        if (seen != final_image[address])
          tb_fail($sformatf(
                  "final memory byte %h is %h, Spike's stores leave %h",
                  address,
                  seen,
                  final_image[address]
                  ));
        checked++;
      end
      $display("[spike] final image: %0d bytes match the program and Spike's stores", checked);
    endfunction
  endclass
