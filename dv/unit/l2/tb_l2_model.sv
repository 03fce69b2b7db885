// L2 model testbench

`include "bsk_defines.vh"

/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */

module tb_l2_model;
  import bsk_mem_pkg::*;

  localparam int StateI = 0;
  localparam int StateS = 1;
  localparam int StateE = 2;
  localparam int StateM = 3;
  localparam int PoolLines = 12;
  localparam int RandomCycles = 30000;
  localparam int RequestTimeout = 3000;
  localparam longint Watchdog = 400000;
  localparam paddr_t PoolBase = 48'h0000_8000_0000;
  localparam paddr_t UncachedBase = 48'h0000_1000_0000;
  localparam paddr_t ErrorBase = 48'h0000_9000_0000;

  logic clk;
  logic rst_n;

  logic m_creq_valid;
  logic m_creq_ready;
  logic [`BSK_CREQ_W-1:0] m_creq_op;
  logic [`BSK_CL_ID_W-1:0] m_creq_id;
  logic [`BSK_PA_W-1:0] m_creq_addr;
  logic [1:0] m_creq_size;
  logic [63:0] m_creq_data;
  logic [7:0] m_creq_mask;
  logic s_cresp_valid;
  logic [`BSK_CRSP_W-1:0] s_cresp_op;
  logic [`BSK_CL_ID_W-1:0] s_cresp_id;
  logic s_cresp_beat;
  logic [`BSK_GRANT_W-1:0] s_cresp_state;
  logic [`BSK_BEAT_W-1:0] s_cresp_data;
  logic s_csnp_valid;
  logic s_csnp_ready;
  logic [`BSK_CSNP_W-1:0] s_csnp_op;
  logic [`BSK_SNP_ID_W-1:0] s_csnp_id;
  logic [`BSK_PA_W-1:0] s_csnp_addr;
  logic m_cwb_valid;
  logic m_cwb_ready;
  logic [`BSK_CWB_W-1:0] m_cwb_op;
  logic [`BSK_WB_ID_W-1:0] m_cwb_id;
  logic [`BSK_PA_W-1:0] m_cwb_addr;
  logic m_cwb_beat;
  logic [`BSK_BEAT_W-1:0] m_cwb_data;

  bsk_l2_model u_l2 (
      .clk(clk),
      .rst_n(rst_n),
      .m_creq_valid(m_creq_valid),
      .m_creq_ready(m_creq_ready),
      .m_creq_op(m_creq_op),
      .m_creq_id(m_creq_id),
      .m_creq_addr(m_creq_addr),
      .m_creq_size(m_creq_size),
      .m_creq_data(m_creq_data),
      .m_creq_mask(m_creq_mask),
      .s_cresp_valid(s_cresp_valid),
      .s_cresp_op(s_cresp_op),
      .s_cresp_id(s_cresp_id),
      .s_cresp_beat(s_cresp_beat),
      .s_cresp_state(s_cresp_state),
      .s_cresp_data(s_cresp_data),
      .s_csnp_valid(s_csnp_valid),
      .s_csnp_ready(s_csnp_ready),
      .s_csnp_op(s_csnp_op),
      .s_csnp_id(s_csnp_id),
      .s_csnp_addr(s_csnp_addr),
      .m_cwb_valid(m_cwb_valid),
      .m_cwb_ready(m_cwb_ready),
      .m_cwb_op(m_cwb_op),
      .m_cwb_id(m_cwb_id),
      .m_cwb_addr(m_cwb_addr),
      .m_cwb_beat(m_cwb_beat),
      .m_cwb_data(m_cwb_data)
  );

`ifndef TB_NEGATIVE
  bsk_cluster_sva u_sva (
      .clk(clk),
      .rst_n(rst_n),
      .m_creq_valid(m_creq_valid),
      .m_creq_ready(m_creq_ready),
      .m_creq_op(m_creq_op),
      .m_creq_id(m_creq_id),
      .m_creq_addr(m_creq_addr),
      .m_creq_size(m_creq_size),
      .m_creq_data(m_creq_data),
      .m_creq_mask(m_creq_mask),
      .s_cresp_valid(s_cresp_valid),
      .s_cresp_op(s_cresp_op),
      .s_cresp_id(s_cresp_id),
      .s_cresp_beat(s_cresp_beat),
      .s_cresp_state(s_cresp_state),
      .s_csnp_valid(s_csnp_valid),
      .s_csnp_ready(s_csnp_ready),
      .s_csnp_op(s_csnp_op),
      .s_csnp_id(s_csnp_id),
      .s_csnp_addr(s_csnp_addr),
      .m_cwb_valid(m_cwb_valid),
      .m_cwb_ready(m_cwb_ready),
      .m_cwb_op(m_cwb_op),
      .m_cwb_id(m_cwb_id),
      .m_cwb_addr(m_cwb_addr),
      .m_cwb_beat(m_cwb_beat),
      .m_cwb_data(m_cwb_data),
      .m_walk_valid(1'b0),
      .m_walk_ready(1'b0),
      .m_walk_vpn('0),
      .m_walk_asid('0),
      .s_walkr_valid(1'b0)
  );
`endif

  // Messages of the scripted L1
  typedef struct {
    bit [`BSK_CREQ_W-1:0] op;
    bit [`BSK_CL_ID_W-1:0] id;
    paddr_t addr;
    bit [1:0] size;
    bit [63:0] data;
    bit [7:0] mask;
  } request_t;

  typedef struct {
    bit [`BSK_CWB_W-1:0] op;
    bit [`BSK_WB_ID_W-1:0] id;
    paddr_t addr;
    bit beat;
    bit [`BSK_BEAT_W-1:0] data;
  } wb_beat_t;

  typedef struct {
    bit op;
    bit [`BSK_SNP_ID_W-1:0] id;
    paddr_t line;
  } snoop_t;

  bsk_mem mem;
  bsk_l2_config cfg;
  bsk_rng rng;
  /* verilator lint_off PROCASSINIT */
  longint cycle = 0;
  /* verilator lint_on PROCASSINIT */

  // Scripted L1 state
  int l1_state[paddr_t];
  line_data_t l1_data[paddr_t];
  line_data_t expected[paddr_t];
  bit line_busy[paddr_t];
  bit wb_busy[paddr_t];
  bit [31:0] id_busy;
  bit [`BSK_CREQ_W-1:0] id_op[32];
  paddr_t id_addr[32];
  bit [1:0] id_size[32];
  longint id_sent[32];
  bit [3:0] wbb_busy;
  paddr_t wbb_line[4];
  line_data_t wb_sent[32];
  line_data_t snoop_sent[16];
  bit [63:0] nosnoop_sent;
  bit [7:0] nosnoop_mask;
  bit uncached_busy;
  bit [`BSK_CRSP_W-1:0] last_op[paddr_t];
  bit [`BSK_GRANT_W-1:0] last_grant[paddr_t];

  request_t creq_queue[$];
  wb_beat_t cwb_queue[$];
  snoop_t snoop_received[$];
  snoop_t snoop_history[$];
  bit [`BSK_BEAT_W-1:0] beat0_data;

  // Test controls
  bit checking;
  bit snoop_ready_hold;
  bit snoop_answer_hold;
  bit random_traffic;
  bit release_next;
  bit request_at_release;
  int write_reports;
  int agent_reports;
  int answers_sent;
  int fills;
  int upgrades;
  int errors_seen;

  class count_observer extends bsk_mem_observer;
    int count;
    virtual function void write_seen(bsk_mem_write write);
      count++;
    endfunction
  endclass
  count_observer observer;

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endfunction

  function automatic paddr_t pool_line(int index);
    return PoolBase + paddr_t'(index) * 64 * 4;
  endfunction

  function automatic line_data_t initial_line(paddr_t line);
    line_data_t value;
    for (int i = 0; i < 64; i++) value[8*i+:8] = bsk_mem::initial_byte(line + paddr_t'(i));
    return value;
  endfunction

  function automatic line_data_t expected_line(paddr_t line);
    if (!expected.exists(line)) expected[line] = initial_line(line);
    return expected[line];
  endfunction

  function automatic int state_of(paddr_t line);
    return l1_state.exists(line) ? l1_state[line] : StateI;
  endfunction

  function automatic int free_id();
    for (int i = 0; i < 32; i++) if (!id_busy[i]) return i;
    return -1;
  endfunction

  function automatic int free_wbb();
    for (int i = 0; i < 4; i++) if (!wbb_busy[i]) return i;
    return -1;
  endfunction

  // Send a request with bookkeeping
  function automatic void issue(bit [`BSK_CREQ_W-1:0] op, paddr_t addr, bit [1:0] size = 3,
                                bit [63:0] data = 0, bit [7:0] mask = 0);
    request_t request;
    int id = free_id();
    if (id < 0) fail("no free request id");
    request.op   = op;
    request.id   = id[4:0];
    request.addr = addr;
    request.size = size;
    request.data = data;
    request.mask = mask;
    creq_queue.push_back(request);
    id_busy[id] = 1;
    id_op[id]   = op;
    id_addr[id] = addr;
    id_size[id] = size;
    id_sent[id] = cycle;
    if (op <= `BSK_CREQ_CLEAN_UNIQUE) line_busy[addr] = 1;
    else uncached_busy = 1;
    if (op == `BSK_CREQ_WRITE_NOSNOOP) begin
      nosnoop_sent = data;
      nosnoop_mask = mask;
    end
  endfunction

  function automatic void send_line(bit [`BSK_CWB_W-1:0] op, bit [4:0] id, paddr_t line,
                                    line_data_t data);
    wb_beat_t beat;
    beat.op   = op;
    beat.id   = id;
    beat.addr = line;
    for (int i = 0; i < 2; i++) begin
      beat.beat = i[0];
      beat.data = data[256*i+:256];
      cwb_queue.push_back(beat);
    end
  endfunction

  // Evict a dirty line
  function automatic void write_back(paddr_t line);
    int id = free_wbb();
    if (id < 0) fail("no free writeback-buffer entry");
    wbb_busy[id]  = 1;
    wbb_line[id]  = line;
    wb_busy[line] = 1;
    wb_sent[id]   = l1_data[line];
    send_line(`BSK_CWB_WRITEBACK, id[4:0], line, l1_data[line]);
    l1_state[line] = StateI;
  endfunction

  // Answer the oldest snoop from the L1 state
  function automatic void answer_snoop();
    snoop_t snoop = snoop_received.pop_front();
    int state = state_of(snoop.line);
    if (state == StateM) begin
      snoop_sent[snoop.id] = l1_data[snoop.line];
      send_line(`BSK_CWB_SNP_DATA, 5'(snoop.id), snoop.line, l1_data[snoop.line]);
    end else begin
      wb_beat_t beat;
      beat.op   = `BSK_CWB_SNP_ACK;
      beat.id   = 5'(snoop.id);
      beat.addr = snoop.line;
      beat.beat = 0;
      beat.data = '0;
      cwb_queue.push_back(beat);
    end
    if (snoop.op == `BSK_CSNP_INVALIDATE) l1_state[snoop.line] = StateI;
    else if (state != StateI) l1_state[snoop.line] = StateS;
    answers_sent++;
  endfunction

  // Take a response
  function automatic void take_response();
    int id = int'(s_cresp_id);
    paddr_t line;
    if (s_cresp_op == `BSK_CRSP_WB_ACK) begin
      if (!wbb_busy[id] && checking) fail($sformatf("WritebackAck for idle entry %0d", id));
      wbb_busy[id] = 0;
      wb_busy.delete(wbb_line[id]);
      return;
    end
    if (!id_busy[id]) begin
      if (checking) fail($sformatf("response op %0d for idle id %0d", s_cresp_op, id));
      return;
    end
    line = {id_addr[id][47:6], 6'd0};

    case (s_cresp_op)
      `BSK_CRSP_DATA: begin
        if (!s_cresp_beat) begin
          beat0_data = s_cresp_data;
          return;
        end
        if (id_op[id] > `BSK_CREQ_CLEAN_UNIQUE && checking)
          fail($sformatf("Data for uncached request id %0d", id));
        if ({s_cresp_data, beat0_data} != expected_line(line) && checking)
          fail($sformatf("fill of line %012h does not match memory", line));
        if (id_op[id] == `BSK_CREQ_READ_SHARED && s_cresp_state == `BSK_GRANT_M && checking)
          fail("ReadShared granted M");
        if (id_op[id] != `BSK_CREQ_READ_SHARED && s_cresp_state == `BSK_GRANT_S && checking)
          fail("ownership request granted S");
        l1_state[line] = int'(s_cresp_state);
        l1_data[line] = {s_cresp_data, beat0_data};
        last_grant[line] = s_cresp_state;
        fills++;
      end
      `BSK_CRSP_UPG_ACK: begin
        if (id_op[id] != `BSK_CREQ_CLEAN_UNIQUE && checking) fail("UpgradeAck for a read");
        if (state_of(line) != StateS && checking)
          fail($sformatf("UpgradeAck for line %012h that the L1 lost", line));
        l1_state[line] = StateE;
        upgrades++;
      end
      `BSK_CRSP_UNC_DATA: begin
        line_data_t memory_line = expected_line(line);
        int first = int'(id_addr[id][2:0]);
        int last = first + (1 << id_size[id]);
        for (int i = first; i < last; i++)
        if (s_cresp_data[8*i+:8] != memory_line[64*id_addr[id][5:3]+8*i+:8] && checking)
          fail($sformatf("UncachedData byte %0d of %012h", i, id_addr[id]));
        uncached_busy = 0;
      end
      `BSK_CRSP_WR_ACK: begin
        uncached_busy = 0;
      end
      `BSK_CRSP_ERROR: begin
        errors_seen++;
        if (id_op[id] > `BSK_CREQ_CLEAN_UNIQUE) uncached_busy = 0;
      end
      default: if (checking) fail($sformatf("response opcode %0d", s_cresp_op));
    endcase
    last_op[line] = s_cresp_op;
    id_busy[id]   = 0;
    line_busy.delete(line);
  endfunction

  // Apply one write report to the expected memory
  function automatic void take_report(bsk_mem_write write);
    line_data_t value = expected_line(write.line);
    write_reports++;
    if (checking) begin
      case (write.src)
        BSK_SRC_AGENT: begin
          agent_reports++;
          if (state_of(write.line) != StateI)
            fail($sformatf(
                 "agent write to line %012h while the L1 holds it in %0d",
                 write.line,
                 state_of(
                     write.line
                 )
                 ));
        end
        BSK_SRC_WRITEBACK:
        if (write.data != wb_sent[write.id] || write.mask != '1)
          fail($sformatf("Writeback %0d applied with other data", write.id));
        BSK_SRC_SNOOP_DATA:
        if (write.data != snoop_sent[write.id] || write.mask != '1)
          fail($sformatf("SnoopData %0d applied with other data", write.id));
        BSK_SRC_WRITE_NOSNOOP: begin
          for (int i = 0; i < 64; i++)
          if (write.mask[i] && (!nosnoop_mask[i%8] || write.data[8*i+:8] != nosnoop_sent[8*(i%8)+:8]))
            fail($sformatf("WriteNoSnoop byte %0d applied with other data", i));
        end
        default: begin
        end
      endcase
    end
    for (int i = 0; i < 64; i++) if (write.mask[i]) value[8*i+:8] = write.data[8*i+:8];
    expected[write.line] = value;
  endfunction

  // Drop the L1 state as the unit does in reset
  function automatic void clear_l1();
    l1_state.delete();
    l1_data.delete();
    line_busy.delete();
    wb_busy.delete();
    id_busy = 0;
    wbb_busy = 0;
    uncached_busy = 0;
    creq_queue.delete();
    cwb_queue.delete();
    snoop_received.delete();
  endfunction

  // Drive the channels
  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) fail("watchdog expired");
    if (!rst_n) begin
      clear_l1();
      m_creq_valid <= 0;
      m_cwb_valid  <= 0;
      s_csnp_ready <= 0;
      if (release_next) begin
        release_next = 0;
        if (request_at_release) begin
          issue(`BSK_CREQ_READ_SHARED, pool_line(11));
          m_creq_valid <= 1;
          m_creq_op <= creq_queue[0].op;
          m_creq_id <= creq_queue[0].id;
          m_creq_addr <= creq_queue[0].addr;
          m_creq_size <= creq_queue[0].size;
          m_creq_data <= creq_queue[0].data;
          m_creq_mask <= creq_queue[0].mask;
        end
      end
    end else begin
      // Complete transfers of this cycle
      if (m_creq_valid && m_creq_ready) void'(creq_queue.pop_front());
      if (m_cwb_valid && m_cwb_ready) void'(cwb_queue.pop_front());
      if (s_csnp_valid && s_csnp_ready) begin
        snoop_t snoop;
        snoop.op   = s_csnp_op;
        snoop.id   = s_csnp_id;
        snoop.line = s_csnp_addr;
        snoop_received.push_back(snoop);
        snoop_history.push_back(snoop);
      end
      if (s_cresp_valid) take_response();

      // Answer snoops in order
      while (!snoop_answer_hold && snoop_received.size() != 0) answer_snoop();

      if (random_traffic) random_step();

      m_creq_valid <= creq_queue.size() != 0;
      if (creq_queue.size() != 0) begin
        m_creq_op   <= creq_queue[0].op;
        m_creq_id   <= creq_queue[0].id;
        m_creq_addr <= creq_queue[0].addr;
        m_creq_size <= creq_queue[0].size;
        m_creq_data <= creq_queue[0].data;
        m_creq_mask <= creq_queue[0].mask;
      end
      m_cwb_valid <= cwb_queue.size() != 0;
      if (cwb_queue.size() != 0) begin
        m_cwb_op   <= cwb_queue[0].op;
        m_cwb_id   <= cwb_queue[0].id;
        m_cwb_addr <= cwb_queue[0].addr;
        m_cwb_beat <= cwb_queue[0].beat;
        m_cwb_data <= cwb_queue[0].data;
      end
      s_csnp_ready <= !snoop_ready_hold && rng.chance(60);
    end

    // Check for requests left unanswered
    foreach (id_busy[i])
    if (id_busy[i] && cycle - id_sent[i] > longint'(RequestTimeout) && checking)
      fail($sformatf("request id %0d to %012h unanswered", i, id_addr[i]));
  end

  // Process write reports after the edge that made them
  always @(negedge clk) begin
    bsk_mem_write write;
    while (mem.write_log.try_get(write) != 0) take_report(write);
  end

  // Random traffic from the scripted L1
  function automatic void random_step();
    paddr_t line = pool_line(int'(rng.below(PoolLines)));
    int state = state_of(line);
    if (!rng.chance(30)) return;
    if (line_busy.exists(line) || wb_busy.exists(line) || free_id() < 0) return;

    case (state)
      StateI: begin
        if (rng.chance(10) && !uncached_busy) begin
          paddr_t addr = UncachedBase + paddr_t'(8 * rng.below(16));
          if (rng.chance(50)) issue(`BSK_CREQ_READ_NOSNOOP, addr, 3);
          else issue(`BSK_CREQ_WRITE_NOSNOOP, addr, 3, rng.next(), 8'hff);
        end else begin
          issue(rng.chance(60) ? `BSK_CREQ_READ_SHARED : `BSK_CREQ_READ_UNIQUE, line);
        end
      end
      StateS: begin
        if (rng.chance(50)) issue(`BSK_CREQ_CLEAN_UNIQUE, line);
        else l1_state[line] = StateI;
      end
      StateE, StateM: begin
        int pick = int'(rng.below(10));
        if (pick < 5) begin
          l1_data[line][64*rng.below(8)+:64] = rng.next();
          l1_state[line] = StateM;
        end else if (pick < 8 && state == StateM && free_wbb() >= 0) begin
          write_back(line);
        end else if (state == StateE) begin
          l1_state[line] = StateI;
        end
      end
      default: begin
      end
    endcase
  endfunction

  // Wait helpers
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_line_idle(paddr_t line);
    int waited = 0;
    while (line_busy.exists(
        line
    ) || wb_busy.exists(
        line
    )) begin
      @(posedge clk);
      waited++;
      if (waited > RequestTimeout) fail($sformatf("line %012h never became idle", line));
    end
  endtask

  task automatic wait_snoop(paddr_t line, bit op);
    int waited = 0;
    while (1) begin
      foreach (snoop_received[i])
      if (snoop_received[i].line == line && snoop_received[i].op == op) return;
      @(posedge clk);
      waited++;
      if (waited > RequestTimeout) fail($sformatf("no snoop %0d for line %012h", op, line));
    end
  endtask

  task automatic wait_quiet();
    int waited = 0;
    while (id_busy != 0 || wbb_busy != 0 || creq_queue.size() != 0 || cwb_queue.size() != 0 ||
           snoop_received.size() != 0 || cfg.agents_active != 0 || cfg.directed_ops.size() != 0 ||
           cfg.in_flight != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 4 * RequestTimeout) fail("traffic never drained");
    end
    wait_cycles(2);
  endtask

  // Reset, optionally with a request shown in the first cycle after it
  task automatic reset_unit(int cycles, bit with_request = 0);
    rst_n <= 0;
    wait_cycles(cycles - 1);
    @(negedge clk);
    release_next = 1;
    request_at_release = with_request;
    @(posedge clk);
    rst_n <= 1;
    @(negedge clk);
  endtask

  task automatic check_state(paddr_t line, int state, string what);
    if (state_of(line) != state)
      fail($sformatf("%s: line %012h in state %0d, expected %0d", what, line, state_of(line), state
           ));
  endtask

  // Directed cases
  task automatic case_read_shared();
    paddr_t line = pool_line(0);
    $display("case: ReadShared grants E, then S while another agent holds the line");
    issue(`BSK_CREQ_READ_SHARED, line);
    wait_line_idle(line);
    if (last_op[line] != `BSK_CRSP_DATA || last_grant[line] != `BSK_GRANT_E)
      fail("ReadShared of an unshared line did not grant E");
    l1_state[line] = StateI;
    cfg.agent_read(line);
    wait_quiet();
    issue(`BSK_CREQ_READ_SHARED, line);
    wait_line_idle(line);
    check_state(line, StateS, "ReadShared after an agent read");
    l1_state[line] = StateI;
    cfg.grant_s = 1;
    issue(`BSK_CREQ_READ_SHARED, pool_line(1));
    wait_line_idle(pool_line(1));
    check_state(pool_line(1), StateS, "ReadShared with grant_s");
    cfg.grant_s = 0;
  endtask

  task automatic case_read_unique();
    paddr_t line = pool_line(2);
    $display("case: ReadUnique grants E or M");
    cfg.grant_m_pct = 100;
    issue(`BSK_CREQ_READ_UNIQUE, line);
    wait_line_idle(line);
    check_state(line, StateM, "ReadUnique with grant_m_pct 100");
    cfg.grant_m_pct = 0;
    write_back(line);
    wait_line_idle(line);
    issue(`BSK_CREQ_READ_UNIQUE, line);
    wait_line_idle(line);
    check_state(line, StateE, "ReadUnique with grant_m_pct 0");
    cfg.grant_m_pct = 25;
  endtask

  task automatic case_clean_unique();
    paddr_t line = pool_line(3);
    $display("case: CleanUnique on a Shared line gets UpgradeAck");
    cfg.grant_s = 1;
    issue(`BSK_CREQ_READ_SHARED, line);
    wait_line_idle(line);
    cfg.grant_s = 0;
    check_state(line, StateS, "ReadShared with grant_s");
    issue(`BSK_CREQ_CLEAN_UNIQUE, line);
    wait_line_idle(line);
    if (last_op[line] != `BSK_CRSP_UPG_ACK) fail("CleanUnique on a Shared line got no UpgradeAck");
    check_state(line, StateE, "after UpgradeAck");
  endtask

  task automatic case_upgrade_race();
    paddr_t line = pool_line(4);
    $display("case: Invalidate to a Shared line with a CleanUnique outstanding");
    cfg.grant_s = 1;
    issue(`BSK_CREQ_READ_SHARED, line);
    wait_line_idle(line);
    cfg.grant_s = 0;
    snoop_answer_hold = 1;
    cfg.agent_write(line + 8, 64'h0123_4567_89ab_cdef);
    wait_snoop(line, `BSK_CSNP_INVALIDATE);
    issue(`BSK_CREQ_CLEAN_UNIQUE, line);
    wait_cycles(cfg.lat_max + 10);
    if (!line_busy.exists(line)) fail("CleanUnique answered before the snoop was");
    snoop_answer_hold = 0;
    wait_line_idle(line);
    if (last_op[line] != `BSK_CRSP_DATA || last_grant[line] != `BSK_GRANT_E)
      fail("lost CleanUnique was not answered with Data granting E");
    if (l1_data[line][127:64] != 64'h0123_4567_89ab_cdef) fail("fill misses the agent write");
  endtask

  task automatic case_fill_race();
    paddr_t line = pool_line(5);
    $display("case: snoop to a line with a ReadShared outstanding");
    issue(`BSK_CREQ_READ_SHARED, line);
    wait_line_idle(line);
    l1_state[line] = StateI;
    cfg.lat_min = 300;
    cfg.lat_short = 300;
    issue(`BSK_CREQ_READ_SHARED, line);
    wait_cycles(5);
    cfg.lat_min   = 20;
    cfg.lat_short = 40;
    cfg.agent_write(line + 16, 64'hfeed_f00d_dead_beef);
    wait_line_idle(line);
    if (l1_data[line][191:128] != 64'hfeed_f00d_dead_beef) fail("fill misses the agent write");
  endtask

  task automatic case_dirty_snoops();
    paddr_t line = pool_line(6);
    $display("case: Downgrade and Invalidate of a dirty line");
    issue(`BSK_CREQ_READ_UNIQUE, line);
    wait_line_idle(line);
    l1_data[line][63:0] = 64'h1111_2222_3333_4444;
    l1_state[line] = StateM;
    cfg.agent_read(line);
    wait_quiet();
    check_state(line, StateS, "after Downgrade");
    if (mem.read_dword(line) != 64'h1111_2222_3333_4444) fail("SnoopData was not merged");
    cfg.agent_write(line + 24, 64'h5555_6666_7777_8888, 8'h0f);
    wait_quiet();
    check_state(line, StateI, "after Invalidate");
    if (mem.read_dword(
            line + 24
        ) != {bsk_mem::initial_byte(
            line + 31
        ), bsk_mem::initial_byte(
            line + 30
        ), bsk_mem::initial_byte(
            line + 29
        ), bsk_mem::initial_byte(
            line + 28
        ), 32'h7777_8888})
      fail("agent write applied with the wrong mask");
  endtask

  task automatic case_writeback_race();
    paddr_t line = pool_line(7);
    $display("case: Writeback and WritebackAck, snoop to a line in the writeback buffer");
    issue(`BSK_CREQ_READ_UNIQUE, line);
    wait_line_idle(line);
    l1_data[line][255:192] = 64'hab;
    l1_state[line] = StateM;
    write_back(line);
    wait_line_idle(line);
    if (mem.read_line(line) != l1_data[line]) fail("Writeback data not in memory");

    issue(`BSK_CREQ_READ_UNIQUE, line);
    wait_line_idle(line);
    l1_data[line][63:0] = 64'hcd;
    l1_state[line] = StateM;
    snoop_answer_hold = 1;
    cfg.agent_write(line, 64'h9900, 8'h02);
    wait_snoop(line, `BSK_CSNP_INVALIDATE);
    write_back(line);
    snoop_answer_hold = 0;
    wait_quiet();
    if (mem.read_dword(line) != 64'h99cd) fail("agent write not applied over the Writeback");
  endtask

  task automatic case_uncached();
    $display("case: ReadNoSnoop and WriteNoSnoop");
    issue(`BSK_CREQ_WRITE_NOSNOOP, UncachedBase + 4, 2, 64'haabb_ccdd_0000_0000, 8'hf0);
    wait_quiet();
    if (mem.read_dword(UncachedBase) != {32'haabb_ccdd, mem.read_dword(UncachedBase) [31:0]})
      fail("WriteNoSnoop data not in memory");
    issue(`BSK_CREQ_READ_NOSNOOP, UncachedBase + 6, 1);
    wait_quiet();
    issue(`BSK_CREQ_READ_NOSNOOP, UncachedBase, 3);
    wait_quiet();
  endtask

  task automatic case_errors();
    int previous = errors_seen;
    $display("case: Error responses on an address range and at a rate");
    issue(`BSK_CREQ_READ_SHARED, ErrorBase);
    wait_quiet();
    if (errors_seen != previous + 1) fail("no Error on the error range");
    check_state(ErrorBase, StateI, "after Error");
    cfg.err_permille = 1000;
    issue(`BSK_CREQ_READ_UNIQUE, pool_line(8));
    issue(`BSK_CREQ_READ_NOSNOOP, UncachedBase + 16);
    wait_quiet();
    cfg.err_permille = 0;
    if (errors_seen != previous + 3) fail("err_permille 1000 did not answer with Error");
  endtask

  task automatic case_snoop_holdoff();
    paddr_t line = pool_line(9);
    $display("case: L1 holds off snoops, answers two in order");
    issue(`BSK_CREQ_READ_UNIQUE, line);
    issue(`BSK_CREQ_READ_UNIQUE, pool_line(10));
    wait_line_idle(line);
    wait_line_idle(pool_line(10));
    snoop_ready_hold = 1;
    cfg.agent_write(line, 64'h1);
    cfg.agent_write(pool_line(10), 64'h2);
    begin
      int previous = agent_reports;
      wait_cycles(200);
      if (agent_reports != previous) fail("agent write applied before its snoop was answered");
    end
    snoop_ready_hold = 0;
    wait_quiet();
    check_state(line, StateI, "after held snoop");
    check_state(pool_line(10), StateI, "after second snoop");
  endtask

  task automatic case_reset();
    $display("case: reset in mid traffic, request in the first cycle after it");
    cfg.agent_permille = 50;
    random_traffic = 1;
    wait_cycles(3000);
    random_traffic = 0;
    cfg.agent_permille = 0;
    reset_unit(3, 1);
    if (cfg.in_flight != 0) fail("L2 kept transactions over reset");
    wait_quiet();
    if (state_of(pool_line(11)) == StateI) fail("request in the first cycle after reset lost");
  endtask

  task automatic case_random();
    $display("case: random traffic with other agents for %0d cycles", RandomCycles);
    cfg.agent_permille = 30;
    cfg.agent_lines.push_back(pool_line(0));
    random_traffic = 1;
    for (int i = 0; i < RandomCycles / 5000; i++) begin
      wait_cycles(5000);
      $display("  cycle %0d: %0d fills, %0d upgrades, %0d snoop answers, %0d agent writes", cycle,
               fills, upgrades, answers_sent, agent_reports);
    end
    random_traffic = 0;
    cfg.agent_permille = 0;
    wait_quiet();
    foreach (l1_state[line]) begin
      if (l1_state[line] == StateM) begin
        while (free_wbb() < 0) @(posedge clk);
        write_back(line);
      end
    end
    wait_quiet();
    foreach (expected[line])
      if (mem.read_line(line) != expected[line]) fail($sformatf("memory of line %012h", line));
    if (snoop_history.size() < 50) fail("random traffic sent too few snoops");
  endtask

  // Negative cases
  task automatic expect_error(string what);
    int previous = cfg.errors;
    wait_cycles(cfg.lat_max + 50);
    if (cfg.errors == previous) fail($sformatf("model missed: %s", what));
    $display("  caught: %s", what);
    reset_unit(2);
    wait_cycles(2);
  endtask

  task automatic negative_cases();
    request_t request;
    wb_beat_t beat;
    paddr_t   line = pool_line(0);
    cfg.fatal = 0;
    checking  = 0;
    $display("case: protocol errors are reported");

    request = '{op: 3'd6, id: 0, addr: line, size: 0, data: 0, mask: 0};
    creq_queue.push_back(request);
    expect_error("undefined request opcode");

    request = '{op: `BSK_CREQ_READ_SHARED, id: 1, addr: line + 4, size: 0, data: 0, mask: 0};
    creq_queue.push_back(request);
    expect_error("unaligned line request");

    request = '{op: `BSK_CREQ_READ_SHARED, id: 1, addr: line, size: 0, data: 0, mask: 0};
    creq_queue.push_back(request);
    request.addr = line + 64;
    creq_queue.push_back(request);
    expect_error("request id reused");

    request = '{op: `BSK_CREQ_READ_SHARED, id: 1, addr: line, size: 0, data: 0, mask: 0};
    creq_queue.push_back(request);
    request.id = 2;
    creq_queue.push_back(request);
    expect_error("second request for a line");

    request = '{
        op: `BSK_CREQ_READ_SHARED,
        id: 1,
        addr: UncachedBase,
        size: 0,
        data: 0,
        mask: 0
    };
    creq_queue.push_back(request);
    expect_error("line request to the uncached region");

    send_line(`BSK_CWB_WRITEBACK, 0, line, '0);
    expect_error("Writeback of a line not held in E/M");

    beat = '{op: `BSK_CWB_SNP_ACK, id: 0, addr: line, beat: 0, data: '0};
    cwb_queue.push_back(beat);
    expect_error("SnoopAck with no snoop outstanding");

    beat = '{op: 2'd3, id: 0, addr: line, beat: 0, data: '0};
    cwb_queue.push_back(beat);
    expect_error("undefined writeback-channel opcode");

    // Writeback with a mismatched second beat
    issue(`BSK_CREQ_READ_UNIQUE, line);
    wait_line_idle(line);
    beat = '{op: `BSK_CWB_WRITEBACK, id: 0, addr: line, beat: 0, data: '0};
    cwb_queue.push_back(beat);
    beat.id   = 1;
    beat.beat = 1;
    cwb_queue.push_back(beat);
    expect_error("second beat differs from the first");

    // Request before the WritebackAck
    cfg.wb_lat_max = 400;
    issue(`BSK_CREQ_READ_UNIQUE, line);
    wait_line_idle(line);
    l1_state[line] = StateM;
    write_back(line);
    wait_cycles(20);
    issue(`BSK_CREQ_READ_SHARED, line);
    expect_error("request before WritebackAck");
    cfg.wb_lat_max = 20;
    clear_l1();

    // SnoopData answering a snoop of a Shared line
    cfg.grant_s = 1;
    issue(`BSK_CREQ_READ_SHARED, line);
    wait_line_idle(line);
    cfg.grant_s = 0;
    l1_state[line] = StateM;
    cfg.agent_write(line, 64'h1);
    expect_error("SnoopData for a clean line");
    clear_l1();

    // Snoop answers out of order
    issue(`BSK_CREQ_READ_UNIQUE, line);
    issue(`BSK_CREQ_READ_UNIQUE, line + 64);
    wait_line_idle(line);
    wait_line_idle(line + 64);
    snoop_answer_hold = 1;
    cfg.agent_write(line, 64'h1);
    cfg.agent_write(line + 64, 64'h2);
    wait_snoop(line, `BSK_CSNP_INVALIDATE);
    wait_snoop(line + 64, `BSK_CSNP_INVALIDATE);
    begin
      snoop_t first = snoop_received.pop_front();
      snoop_received.push_back(first);
    end
    snoop_answer_hold = 0;
    expect_error("snoop answers out of order");
    clear_l1();
  endtask

  initial begin
    mem = shared_mem();
    cfg = l2_config();
    rng = new(64'd7);
    mem.log_writes = 1;
    observer = new();
    mem.add_observer(observer);
    checking = 1;
    cfg.unc_base = UncachedBase;
    cfg.unc_size = 48'h0000_1000_0000;
    cfg.err_base = ErrorBase;
    cfg.err_size = 48'h1000;
    rst_n = 0;
    wait_cycles(4);
    rst_n <= 1;
    wait_cycles(2);

`ifdef TB_NEGATIVE
    negative_cases();
`else
    case_read_shared();
    case_read_unique();
    case_clean_unique();
    case_upgrade_race();
    case_fill_race();
    case_dirty_snoops();
    case_writeback_race();
    case_uncached();
    case_errors();
    case_snoop_holdoff();
    case_reset();
    case_random();
    if (cfg.errors != 0) fail($sformatf("%0d protocol errors", cfg.errors));
    if (observer.count != write_reports) fail("observer and mailbox saw different writes");
`endif
    $display("%0d cycles, %0d fills, %0d upgrades, %0d snoops answered, %0d writes reported",
             cycle, fills, upgrades, answers_sent, write_reports);
    $display("TEST PASSED");
    $finish;
  end

endmodule

/* verilator lint_on BLKSEQ */
/* verilator lint_on DECLFILENAME */
