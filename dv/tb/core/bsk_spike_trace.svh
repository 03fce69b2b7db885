// Spike commit trace replay

  typedef class bsk_program;
  typedef class bsk_core_model;

  // Kind of a committed instruction
  typedef enum int {
    SPIKE_OTHER,
    SPIKE_LOAD,
    SPIKE_STORE,
    SPIKE_FENCE,
    SPIKE_LR,
    SPIKE_SC,
    SPIKE_AMO,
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

    // Store data, and for SC and AMO the rs2 value sent on the store-data port
    logic [63:0] data_port;
    bit writes;
    bit sc_loop;

    function bit returns_value();
      return kind inside {SPIKE_LOAD, SPIKE_LR, SPIKE_SC, SPIKE_AMO};
    endfunction

    function logic [2:0] op_class();
      case (kind)
        SPIKE_STORE: return `BSK_OP_STORE;
        SPIKE_FENCE: return `BSK_OP_FENCE;
        SPIKE_LR: return `BSK_OP_LR;
        SPIKE_SC: return `BSK_OP_SC;
        SPIKE_AMO: return `BSK_OP_AMO;
        default: return `BSK_OP_LOAD;
      endcase
    endfunction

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
    real reexec_percent;
    bsk_spike_access accesses[$];
    logic [7:0] image[logic [47:0]];
    logic [7:0] final_image[logic [47:0]];
    int boot_commits;
    int commits;
    logic [31:0] insn_at[logic [63:0]];

    // Integer registers as the trace has written them
    logic [63:0] regs[32];

    // ssn_complete after each change, in cycle order
    longint complete_cycle[$];
    ssn_t complete_ssn[$];

    longint loads_checked;
    longint loads_with_value;
    longint loads_behind_store;
    bit value_seen[int];
    bit finished;

    // Failed attempts of loop SCs, each followed by the LR and SC run again
    int retry_prog[$];
    int retry_lr[$];
    int retry_sc[$];

    function new(string dir_in);
      dir = dir_in;
      measure = $test$plusargs("spike_measure");
      complete_cycle.push_back(0);
      complete_ssn.push_back('0);
      foreach (regs[i]) regs[i] = '0;
      read_image({dir, "/image.hex"});
      read_trace({dir, "/trace.log"});
      find_writers();
      $display("[spike] %s: %0d commits after %0d in the boot ROM, %0d memory instructions", dir,
               commits, boot_commits, accesses.size());
      $display("[spike] %0d loads, %0d stores, %0d fences", accesses_of(SPIKE_LOAD), accesses_of(
               SPIKE_STORE), accesses_of(SPIKE_FENCE));
      $display("[spike] %0d LR, %0d SC, %0d AMO", accesses_of(SPIKE_LR), accesses_of(SPIKE_SC),
               accesses_of(SPIKE_AMO));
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
        7'h2F: begin
          logic [3:0] func;
          if (funct3 != 3'd2 && funct3 != 3'd3) return SPIKE_UNSUPPORTED;
          size = int'(funct3[1:0]);
          sign = funct3 == 3'd2;
          aux[`BSK_AUX_AQ] = insn[26];
          aux[`BSK_AUX_RL] = insn[25];
          if (insn[31:27] == 5'b00010) return insn[24:20] == 5'd0 ? SPIKE_LR : SPIKE_UNSUPPORTED;
          if (insn[31:27] == 5'b00011) return SPIKE_SC;
          if (!amo_function(insn[31:27], func)) return SPIKE_UNSUPPORTED;
          aux[3:0] = func;
          return SPIKE_AMO;
        end
        7'h07, 7'h27: return SPIKE_UNSUPPORTED;
        default: return SPIKE_OTHER;
      endcase
    endfunction

    // AMO function code of the unit for funct5
    static function bit amo_function(logic [4:0] funct5, output logic [3:0] func);
      func = '0;
      case (funct5)
        5'b00001: func = `BSK_AMO_SWAP;
        5'b00000: func = `BSK_AMO_ADD;
        5'b00100: func = `BSK_AMO_XOR;
        5'b01100: func = `BSK_AMO_AND;
        5'b01000: func = `BSK_AMO_OR;
        5'b10000: func = `BSK_AMO_MIN;
        5'b10100: func = `BSK_AMO_MAX;
        5'b11000: func = `BSK_AMO_MINU;
        5'b11100: func = `BSK_AMO_MAXU;
        default:  return 0;
      endcase
      return 1;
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

        // Skip the boot ROM up to the program entry, keeping its register writes
        if (!started && pc != MemBase) begin
          boot_commits++;
          parse_commit(words, number, pc, insn[31:0], where, 0);
          continue;
        end
        started = 1;
        if (pc < MemBase || pc >= MemBase + MemSize)
          tb_fail($sformatf("Spike trace line %s commits at pc %h outside the program", where, pc));
        commits++;
        if (insn_at.exists(pc) && insn_at[pc] != insn[31:0])
          tb_fail($sformatf("Spike trace line %s shows a second instruction at pc %h", where, pc));
        insn_at[pc] = insn[31:0];
        parse_commit(words, number, pc, insn[31:0], where, 1);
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
                               input logic [31:0] insn, input string where, input bit keep);
      bsk_spike_access access = new();
      logic [63:0] mem_addr[$];
      logic [63:0] mem_data[$];
      bit mem_has_data[$];
      int mem_digits[$];
      int written_reg[$];
      logic [63:0] written_value[$];
      bit have_rd = 0;
      logic [63:0] rd_value = '0;
      int index = 5;
      int rs1 = int'(insn[19:15]);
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
          mem_addr.push_back(value);
          mem_has_data.push_back(0);
          mem_data.push_back('0);
          mem_digits.push_back(0);
          index += 2;
          if (index < words.size() && is_hex_word(words[index])) begin
            if (!parse_hex(words[index], 16, value))
              tb_fail({"bad store data on Spike trace line ", where});
            mem_has_data[$] = 1;
            mem_data[$] = value;
            mem_digits[$] = words[index].len() - 2;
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
          if (words[index].getc(0) == "x") begin
            written_reg.push_back(words[index].substr(1, words[index].len() - 1).atoi());
            written_value.push_back(value);
          end
          index += 2;
        end
      end

      // Check the items against the opcode, with operands read before this line's writes
      if (keep)
        check_items(access, where, mem_addr, mem_data, mem_has_data, mem_digits, have_rd, rd_value,
                    regs[rs1], regs[int'(insn[24:20])]);

      // Track the integer registers
      foreach (written_reg[i]) begin
        if (written_reg[i] < 0 || written_reg[i] > 31)
          tb_fail({"bad integer register on Spike trace line ", where});
        if (written_reg[i] != 0) regs[written_reg[i]] = written_value[i];
      end

      if (!keep || access.kind == SPIKE_OTHER) return;
      if (access.kind != SPIKE_FENCE) begin
        if (access.addr < MemBase || access.addr + 64'(1 << access.size) > MemBase + MemSize)
          tb_fail({"access outside the program memory on Spike trace line ", where});
      end
      accesses.push_back(access);
    endfunction

    // Memory items and destination of one instruction as its opcode requires
    function void check_items(bsk_spike_access access, string where, ref logic [63:0] mem_addr[$],
                              ref logic [63:0] mem_data[$], ref bit mem_has_data[$],
                              ref int mem_digits[$], input bit have_rd, input logic [63:0] rd_value,
                              input logic [63:0] rs1_value, input logic [63:0] rs2_value);
      int digits = 2 << access.size;
      int items = mem_addr.size();
      logic [63:0] size_mask = access.size == 3 ? '1 : (64'd1 << (8 << access.size)) - 1;
      if (items > 0) access.addr = mem_addr[0];
      case (access.kind)
        SPIKE_UNSUPPORTED:
        tb_fail({"memory instruction the replay does not support on Spike trace line ", where});
        SPIKE_LOAD, SPIKE_LR: begin
          if (items != 1 || mem_has_data[0])
            tb_fail({"load without exactly one read on Spike trace line ", where});
          if (access.rd != 0 && !have_rd)
            tb_fail({"load without its register write on Spike trace line ", where});
          access.has_value = access.rd != 0;
          access.value = rd_value;
        end
        SPIKE_STORE: begin
          if (items != 1 || !mem_has_data[0] || mem_digits[0] != digits)
            tb_fail({"store without exactly one write of its size on Spike trace line ", where});
          access.data = mem_data[0];
          access.data_port = mem_data[0];
          access.writes = 1;
        end
        SPIKE_SC: begin
          // A failed SC logs no memory item, so its address comes from rs1
          access.writes = items == 1;
          if (items > 1 || (items == 1 && (!mem_has_data[0] || mem_digits[0] != digits)))
            tb_fail({"SC with other than one write of its size or none on Spike trace line ", where
                    });
          if (access.rd != 0 && (!have_rd || rd_value != 64'(!access.writes)))
            tb_fail({"SC whose result does not match its write on Spike trace line ", where});
          if (access.writes && mem_data[0] != (rs2_value & size_mask))
            tb_fail($sformatf(
                    "SC wrote %h, the traced rs2 holds %h, on Spike trace line %s",
                    mem_data[0],
                    rs2_value,
                    where
                    ));
          access.has_value = 1;
          access.value = 64'(!access.writes);
          access.data = rs2_value;
          access.data_port = rs2_value;
        end
        SPIKE_AMO: begin
          if (items != 2 || mem_has_data[0] || !mem_has_data[1] || mem_digits[1] != digits ||
              mem_addr[1] != mem_addr[0])
            tb_fail({"AMO without one read and one write of its size on Spike trace line ", where});
          if (access.rd != 0 && !have_rd)
            tb_fail({"AMO without its register write on Spike trace line ", where});
          access.has_value = access.rd != 0;
          access.value = rd_value;
          access.data = mem_data[1];
          access.data_port = rs2_value;
          access.writes = 1;
        end
        default: begin
          if (items != 0)
            tb_fail({"memory item on a non-memory instruction on Spike trace line ", where});
        end
      endcase

      // Atomics take rs1 as their address, which the trace must agree with
      if (access.kind inside {SPIKE_LR, SPIKE_SC, SPIKE_AMO}) begin
        if (items > 0 && rs1_value != access.addr)
          tb_fail($sformatf(
                  "atomic at %h, the traced rs1 holds %h, on Spike trace line %s",
                  access.addr,
                  rs1_value,
                  where
                  ));
        access.addr = rs1_value;
      end
    endfunction

    // Youngest older store to every byte, and the image after every write
    function void find_writers();
      int last_store[logic [47:0]];
      foreach (accesses[prog]) begin
        bsk_spike_access access = accesses[prog];
        for (int i = 0; i < 8; i++) access.writer[i] = -1;
        if (access.kind == SPIKE_FENCE) continue;
        if (access.kind == SPIKE_AMO) check_amo(access);
        for (int i = 0; i < (1 << access.size); i++) begin
          logic [47:0] address = 48'(access.addr) + 48'(i);
          if (access.writes) begin
            last_store[address]  = prog;
            final_image[address] = access.data[8*i+:8];
          end else if (access.kind == SPIKE_LOAD && last_store.exists(address))
            access.writer[i] = last_store[address];
        end
      end
    endfunction

    // Old value and written value of an AMO against the image and the traced rs2
    // This catches a register or image that the reader tracked wrongly.
    function void check_amo(bsk_spike_access access);
      logic [63:0] old = '0;
      logic [63:0] result;
      logic [63:0] mask = access.size == 3 ? '1 : 64'hFFFF_FFFF;
      for (int i = 0; i < (1 << access.size); i++) begin
        logic [47:0] address = 48'(access.addr) + 48'(i);
        if (!final_image.exists(address))
          tb_fail({"AMO outside the program image: ", access.describe()});
        old[8*i+:8] = final_image[address];
      end
      if (access.has_value && access.value != extend_value(old, 2'(access.size), access.sign))
        tb_fail($sformatf(
                "AMO read %h, the image holds %h: %s", access.value, old, access.describe()));
      result = amo_compute(access.aux[3:0], 2'(access.size), old, access.data_port);
      if ((result & mask) != access.data)
        tb_fail($sformatf(
                "AMO wrote %h, old %h and rs2 %h give %h: %s",
                access.data,
                old,
                access.data_port,
                result & mask,
                access.describe()
                ));
    endfunction

    // Put the image into memory and the trace into the program
    function void fill_program(bsk_program source);
      bit lines_seen[logic [47:0]];
      logic [511:0] line_data[logic [47:0]];
      logic [63:0] line_mask[logic [47:0]];
      longint atomic_count;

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

      // Atomics run through the atomics part of the core model
      atomic_count = accesses_of(SPIKE_LR) + accesses_of(SPIKE_SC) + accesses_of(SPIKE_AMO);
      if (source.atomics == null && atomic_count != 0) source.atomics = new(source);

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
          source.fill(op, !(access.kind inside {SPIKE_LOAD, SPIKE_LR}), access.size, access.addr);
          op.sign = access.sign;
          op.data = access.data_port;
          if (access.kind inside {SPIKE_LR, SPIKE_SC, SPIKE_AMO}) begin
            op.op   = access.op_class();
            op.imm  = 0;
            op.base = access.addr;
            op.aux  = access.aux;
            op.aq   = access.aux[`BSK_AUX_AQ];
            op.rl   = access.aux[`BSK_AUX_RL];
          end
          if (op.fault || op.uncached)
            tb_fail({"Spike access expected to fault or to be uncached: ", access.describe()});
        end
        op.pc = access.pc;
        source.ops.push_back(op);
        if (access.kind == SPIKE_SC) loop_of(source, prog);
      end
      source.knobs.ops = source.ops.size();

      // Wrong paths go to the lines that the program writes
      source.hot_lines.delete();
      foreach (accesses[prog]) begin
        logic [47:0] line = {accesses[prog].addr[47:6], 6'd0};
        if (!accesses[prog].writes || lines_seen.exists(line)) continue;
        lines_seen[line] = 1;
        source.hot_lines.push_back(line);
      end
      if (source.hot_lines.size() == 0) source.hot_lines.push_back(48'(MemBase));
    endfunction

    // An SC that Spike let succeed right after an LR of its address closes a loop.
    // The unit may fail it after a rollback or a snoop, so the core model runs the LR
    // and SC again as the program's branch would.
    function void loop_of(bsk_program source, int prog);
      bsk_spike_access sc = accesses[prog];
      bsk_spike_access lr;
      bsk_atomic_gen gen = source.atomics;
      int id;
      if (prog == 0 || !sc.writes) return;
      lr = accesses[prog-1];
      if (lr.kind != SPIKE_LR || lr.addr != sc.addr || lr.size != sc.size) return;
      id = gen.next_loop++;
      sc.sc_loop = 1;
      source.ops[prog].sc_loop = 1;
      source.ops[prog].loop_id = id;
      source.ops[prog-1].loop_id = id;
      gen.loop_lr[id] = source.ops[prog-1].copy();
      gen.loop_sc[id] = source.ops[prog].copy();
      gen.loop_attempts[id] = 1;
      gen.marker_at[prog+1] = 1;
    endfunction

    // Trace index of a program index, past the attempts that loops ran again
    function int access_of(int prog);
      int index = prog;
      for (int i = retry_prog.size() - 1; i >= 0; i--) begin
        if (index == retry_prog[i] + 1) return retry_lr[i];
        if (index == retry_prog[i] + 2) return retry_sc[i];
        if (index > retry_prog[i] + 2) index -= 2;
      end
      return index;
    endfunction

    // Program index of the last run of a trace index
    function int prog_of(int index);
      int prog = index;
      foreach (retry_lr[i]) if (retry_lr[i] <= index) prog += 2;
      return prog;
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
      int index = access_of(op.prog);
      if (op.prog < 0 || index >= accesses.size())
        tb_fail({"committed load outside the Spike program: ", op.describe()});
      access = accesses[index];
      if (!access.returns_value() || access.op_class() != op.op)
        tb_fail({
                "committed operation is another kind in the Spike trace: ",
                op.describe(),
                ", ",
                access.describe()
                });

      // A loop SC that failed where Spike's succeeded must be followed by the loop again
      if (access.sc_loop && op.value == 64'd1) begin
        bsk_tb_op next;
        if (op.prog + 2 >= core.knobs.ops)
          tb_fail({"loop SC failed and the loop was not run again: ", op.describe()});

        // Take the next attempt from the generator, which may not have given it out yet
        next = core.source.get(op.prog + 2);
        if (!next.is_sc() || next.loop_id != op.loop_id)
          tb_fail({"loop SC failed and the loop was not run again: ", op.describe()});
        retry_prog.push_back(op.prog);
        retry_lr.push_back(index - 1);
        retry_sc.push_back(index);
        return;
      end

      value_seen[index] = 1;
      loads_checked++;
      if (access.has_value) begin
        loads_with_value++;
        if (op.value != access.value)
          tb_fail($sformatf(
                  "committed %s got %h, Spike wrote %h to x%0d (%s)",
                  op.describe(),
                  op.value,
                  access.value,
                  access.rd,
                  access.describe()
                  ));
      end

      // A byte whose store had not completed when the load issued
      if (access.kind != SPIKE_LOAD) return;
      for (int i = 0; i < (1 << access.size); i++) begin
        int writer = access.writer[i];
        if (writer < 0) continue;
        writer = prog_of(writer);
        if (!core.committed_ssn.exists(writer))
          tb_fail($sformatf(
                  "load %s committed before its store at program index %0d", op.describe(), writer
                  ));
        if (!ssn_not_after(core.committed_ssn[writer], complete_at(op.issue_at))) behind = 1;
      end
      if (behind) loads_behind_store++;
    endfunction

    // Checks at the end of the test, after the final counter read
    function void finish(bsk_core_model core);
      int load_key = int'(`BSK_CSR_CNT_BASE);
      int rexe_key = int'(`BSK_CSR_CNT_BASE) + 2;
      longint loads;
      longint reexec;
      int expected = 0;
      if (finished) tb_fail("Spike checks run twice");
      finished = 1;
      check_final_image();

      // Every load, LR, SC and AMO of the trace committed
      foreach (accesses[i]) begin
        if (!accesses[i].returns_value()) continue;
        expected++;
        if (!value_seen.exists(i)) tb_fail({"never committed: ", accesses[i].describe()});
      end
      if (value_seen.num() != expected)
        tb_fail($sformatf("%0d values checked, the Spike trace has %0d", value_seen.num(), expected
                ));
      $display(
          "[spike] %0d loads, LRs, SCs and AMOs of the trace committed, %0d checks against Spike's register value",
          expected, loads_with_value);
      $display("[spike] %0d loop SCs failed in the unit and ran again", retry_prog.size());
      if (!measure) return;

      if (!core.csr_value.exists(load_key) || !core.csr_value.exists(rexe_key))
        tb_fail("cnt_load or cnt_rexe was not read before the Spike measurements");
      loads  = longint'(core.csr_value[load_key]);
      reexec = longint'(core.csr_value[rexe_key]);
      $display("MEASURE: loads behind a store not complete at issue: %0d of %0d (%0.2f%%)",
               loads_behind_store, loads_checked, percent(loads_behind_store, loads_checked));
      reexec_percent = percent(reexec, loads);
      $display("MEASURE: re-execution: %0d of %0d committed loads (%0.2f%%)", reexec, loads,
               reexec_percent);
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
