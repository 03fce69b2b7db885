// Cluster L2 model

`include "bsk_defines.vh"

// The model state lives in queues and class handles that the clock process
// updates in order, so blocking assignments are intended there.
/* verilator lint_off BLKSEQ */

module bsk_l2_model (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     m_creq_valid,
    output logic                     m_creq_ready,
    input  logic [  `BSK_CREQ_W-1:0] m_creq_op,
    input  logic [ `BSK_CL_ID_W-1:0] m_creq_id,
    input  logic [    `BSK_PA_W-1:0] m_creq_addr,
    input  logic [              1:0] m_creq_size,
    input  logic [             63:0] m_creq_data,
    input  logic [              7:0] m_creq_mask,
    output logic                     s_cresp_valid,
    output logic [  `BSK_CRSP_W-1:0] s_cresp_op,
    output logic [ `BSK_CL_ID_W-1:0] s_cresp_id,
    output logic                     s_cresp_beat,
    output logic [ `BSK_GRANT_W-1:0] s_cresp_state,
    output logic [  `BSK_BEAT_W-1:0] s_cresp_data,
    output logic                     s_csnp_valid,
    input  logic                     s_csnp_ready,
    output logic [  `BSK_CSNP_W-1:0] s_csnp_op,
    output logic [`BSK_SNP_ID_W-1:0] s_csnp_id,
    output logic [    `BSK_PA_W-1:0] s_csnp_addr,
    input  logic                     m_cwb_valid,
    output logic                     m_cwb_ready,
    input  logic [   `BSK_CWB_W-1:0] m_cwb_op,
    input  logic [ `BSK_WB_ID_W-1:0] m_cwb_id,
    input  logic [    `BSK_PA_W-1:0] m_cwb_addr,
    input  logic                     m_cwb_beat,
    input  logic [  `BSK_BEAT_W-1:0] m_cwb_data
);
  import bsk_mem_pkg::*;

  localparam int DirI = 0;
  localparam int DirS = 1;
  localparam int DirExclusive = 2;
  localparam int RecentLines = 32;
  localparam int SnoopIds = 1 << `BSK_SNP_ID_W;

  bsk_mem mem;
  bsk_l2_config cfg;
  bsk_rng rng;

  // Directory and line bookkeeping
  int dir[paddr_t];
  bit shared_by_others[paddr_t];
  bit line_requested[paddr_t];
  int response_count[paddr_t];
  longint last_beat_cycle[paddr_t];
  int writeback_count[paddr_t];
  bit agent_busy[paddr_t];
  paddr_t recent_lines[$];
  bit [31:0] id_busy;
  bit [31:0] wb_id_busy;
  int agent_count;

  // Queues
  bsk_l2_request waiting[$];
  bsk_l2_request wb_acks[$];
  bsk_l2_beat responses[$];
  bsk_l2_snoop snoop_queue[$];
  bsk_l2_snoop snoop_outstanding[$];
  bsk_l2_snoop snoop_shown;
  bit [`BSK_SNP_ID_W-1:0] next_snoop_id;

  // Second beat of a writeback-channel message
  bit wb_second;
  bit [`BSK_CWB_W-1:0] wb_op;
  bit [`BSK_WB_ID_W-1:0] wb_id;
  paddr_t wb_addr;
  bit [`BSK_BEAT_W-1:0] wb_data0;

  // Values on the outputs in the current cycle
  bit creq_ready_now;
  bit cwb_ready_now;
  bit resp_valid_now;
  bit snoop_valid_now;
  longint withheld_since;

  logic m_creq_ready_reg;
  logic m_cwb_ready_reg;
  logic s_cresp_valid_reg;
  logic [`BSK_CRSP_W-1:0] s_cresp_op_reg;
  logic [`BSK_CL_ID_W-1:0] s_cresp_id_reg;
  logic s_cresp_beat_reg;
  logic [`BSK_GRANT_W-1:0] s_cresp_state_reg;
  logic [`BSK_BEAT_W-1:0] s_cresp_data_reg;
  logic s_csnp_valid_reg;
  logic [`BSK_CSNP_W-1:0] s_csnp_op_reg;
  logic [`BSK_SNP_ID_W-1:0] s_csnp_id_reg;
  logic [`BSK_PA_W-1:0] s_csnp_addr_reg;

  // Hold every valid and ready low in reset
  assign m_creq_ready = rst_n && m_creq_ready_reg;
  assign m_cwb_ready = rst_n && m_cwb_ready_reg;
  assign s_cresp_valid = rst_n && s_cresp_valid_reg;
  assign s_cresp_op = s_cresp_op_reg;
  assign s_cresp_id = s_cresp_id_reg;
  assign s_cresp_beat = s_cresp_beat_reg;
  assign s_cresp_state = s_cresp_state_reg;
  assign s_cresp_data = s_cresp_data_reg;
  assign s_csnp_valid = rst_n && s_csnp_valid_reg;
  assign s_csnp_op = s_csnp_op_reg;
  assign s_csnp_id = s_csnp_id_reg;
  assign s_csnp_addr = s_csnp_addr_reg;

  initial begin
    mem = shared_mem();
    cfg = l2_config();
    rng = new(64'(cfg.seed));
  end

  function automatic paddr_t line_of(paddr_t addr);
    return addr & ~paddr_t'(63);
  endfunction

  function automatic int dir_state(paddr_t line);
    return dir.exists(line) ? dir[line] : DirI;
  endfunction

  function automatic void protocol_error(string message);
    cfg.errors++;
    if (cfg.fatal != 0) $fatal(1, "[l2] cycle %0d: %s", mem.cycle, message);
    else $display("[l2] cycle %0d: protocol error: %s", mem.cycle, message);
  endfunction

  function automatic int draw_latency();
    if (rng.chance(cfg.lat_long_pct)) return rng.range(cfg.lat_min, cfg.lat_max);
    return rng.range(cfg.lat_min, cfg.lat_short);
  endfunction

  function automatic bit is_line_op(bit [`BSK_CREQ_W-1:0] op);
    return op == `BSK_CREQ_READ_SHARED || op == `BSK_CREQ_READ_UNIQUE ||
        op == `BSK_CREQ_CLEAN_UNIQUE;
  endfunction

  // Queue responses
  function automatic void push_single(bit [`BSK_CRSP_W-1:0] op, bit [`BSK_CL_ID_W-1:0] id,
                                      paddr_t line, bit [63:0] data, bit writeback, bit tracked);
    bsk_l2_beat beat = new();
    beat.op = op;
    beat.id = id;
    beat.beat = 0;
    beat.state = 0;
    beat.data = {192'd0, data};
    beat.line = line;
    beat.last = 1;
    beat.writeback = writeback;
    beat.tracked = tracked;
    responses.push_back(beat);
  endfunction

  function automatic void push_line(bit [`BSK_CL_ID_W-1:0] id, paddr_t line,
                                    bit [`BSK_GRANT_W-1:0] grant);
    line_data_t data = mem.read_line(line);
    for (int i = 0; i < 2; i++) begin
      bsk_l2_beat beat = new();
      beat.op = `BSK_CRSP_DATA;
      beat.id = id;
      beat.beat = i[0];
      beat.state = grant;
      beat.data = data[256*i+:256];
      beat.line = line;
      beat.last = (i == 1);
      beat.writeback = 0;
      beat.tracked = 1;
      responses.push_back(beat);
    end
  endfunction

  // Finish an other-agent operation
  function automatic void complete_agent(bsk_agent_op op);
    if (op.is_write) begin
      mem.write_line(op.line, op.data, op.mask, BSK_SRC_AGENT);
      cfg.agent_writes++;
    end else begin
      cfg.agent_reads++;
    end
    shared_by_others[op.line] = 1;
    agent_busy.delete(op.line);
    agent_count--;
  endfunction

  // Drop the unit's transactions
  function automatic void reset_state();
    foreach (snoop_queue[i]) complete_agent(snoop_queue[i].agent);
    foreach (snoop_outstanding[i]) complete_agent(snoop_outstanding[i].agent);
    if (snoop_valid_now && snoop_shown != null) complete_agent(snoop_shown.agent);
    snoop_queue.delete();
    snoop_outstanding.delete();
    snoop_shown = null;
    waiting.delete();
    wb_acks.delete();
    responses.delete();
    dir.delete();
    line_requested.delete();
    response_count.delete();
    last_beat_cycle.delete();
    writeback_count.delete();
    id_busy = 0;
    wb_id_busy = 0;
    wb_second = 0;
    cfg.in_flight = 0;
    creq_ready_now = 0;
    cwb_ready_now = 0;
    resp_valid_now = 0;
    snoop_valid_now = 0;
    withheld_since = -1;
  endfunction

  // Retire the response beat sent in this cycle
  function automatic void retire_response();
    bsk_l2_beat beat;
    if (!resp_valid_now || responses.size() == 0) return;
    beat = responses.pop_front();
    if (!beat.last) return;
    cfg.in_flight--;
    if (beat.tracked) begin
      cfg.line_answered[beat.line] = mem.cycle;
      last_beat_cycle[beat.line] = mem.cycle;
      response_count[beat.line]--;
      if (response_count[beat.line] == 0) response_count.delete(beat.line);
    end
    if (beat.writeback) begin
      wb_id_busy[beat.id] = 0;
      writeback_count[beat.line]--;
      if (writeback_count[beat.line] == 0) writeback_count.delete(beat.line);
    end else begin
      id_busy[beat.id] = 0;
      if (beat.tracked) line_requested.delete(beat.line);
    end
  endfunction

  // Take a request
  function automatic void accept_request();
    bsk_l2_request request = new();
    paddr_t line = line_of(m_creq_addr);
    bit cached = is_line_op(m_creq_op);
    request.op   = m_creq_op;
    request.id   = m_creq_id;
    request.addr = m_creq_addr;
    request.size = m_creq_size;
    request.data = m_creq_data;
    request.mask = m_creq_mask;
    cfg.requests++;

    if (m_creq_op > `BSK_CREQ_WRITE_NOSNOOP) begin
      protocol_error($sformatf("request opcode %0d is not defined", m_creq_op));
      return;
    end
    if (id_busy[m_creq_id])
      protocol_error($sformatf("request id %0d is still outstanding", m_creq_id));
    if (cached) begin
      if (m_creq_addr[5:0] != 0)
        protocol_error($sformatf("line request to %012h is not line aligned", m_creq_addr));
      if (line_requested.exists(line))
        protocol_error($sformatf("second request for line %012h in flight", line));
      if (writeback_count.exists(line))
        protocol_error($sformatf("request for line %012h before its WritebackAck", line));
      if (cfg.check_region != 0 && cfg.is_uncached(m_creq_addr))
        protocol_error($sformatf("line request to uncached address %012h", m_creq_addr));
      line_requested[line] = 1;
      if (!cfg.is_uncached(line)) begin
        recent_lines.push_back(line);
        if (recent_lines.size() > RecentLines) void'(recent_lines.pop_front());
      end
    end else begin
      if (cfg.check_region != 0 && !cfg.is_uncached(m_creq_addr))
        protocol_error($sformatf("uncached request to cacheable address %012h", m_creq_addr));
      if ((m_creq_addr & ((48'd1 << m_creq_size) - 1)) != 0)
        protocol_error($sformatf("uncached request to %012h is not aligned to its size", m_creq_addr
                       ));
    end

    // Mark the ownership request of a performed SC's line for an Error
    if (cfg.sc_error != 0 && cfg.sc_armed && line == cfg.sc_line &&
        (m_creq_op == `BSK_CREQ_READ_UNIQUE || m_creq_op == `BSK_CREQ_CLEAN_UNIQUE) &&
        !cfg.sc_line_done.exists(line)) begin
      request.error = 1;
      cfg.sc_line_done[line] = 1;
      cfg.sc_errored.push_back(line);
      cfg.sc_errors++;
    end

    id_busy[m_creq_id] = 1;
    cfg.in_flight++;
    request.due = mem.cycle + longint'(draw_latency());
    if (cfg.slow_latency(m_creq_addr) >= 0)
      request.due = mem.cycle + longint'(cfg.slow_latency(m_creq_addr));
    waiting.push_back(request);
  endfunction

  // Answer one request
  function automatic void decide(bsk_l2_request request);
    paddr_t line = line_of(request.addr);
    bit cached = is_line_op(request.op);
    paddr_t dword = {request.addr[47:3], 3'd0};
    if (cached) response_count[line]++;
    if (request.error || cfg.is_error_addr(request.addr) || rng.chance_permille(cfg.err_permille)) begin
      push_single(`BSK_CRSP_ERROR, request.id, line, 64'd0, 0, cached);
      return;
    end

    case (request.op)
      `BSK_CREQ_READ_SHARED: begin
        if (cfg.grant_s != 0 || shared_by_others.exists(line)) begin
          dir[line] = DirS;
          push_line(request.id, line, `BSK_GRANT_S);
        end else begin
          dir[line] = DirExclusive;
          push_line(request.id, line, `BSK_GRANT_E);
        end
      end
      `BSK_CREQ_READ_UNIQUE: begin
        dir[line] = DirExclusive;
        shared_by_others.delete(line);
        push_line(request.id, line, rng.chance(cfg.grant_m_pct) ? `BSK_GRANT_M : `BSK_GRANT_E);
      end
      `BSK_CREQ_CLEAN_UNIQUE: begin
        shared_by_others.delete(line);
        if (dir_state(line) == DirS) begin
          dir[line] = DirExclusive;
          push_single(`BSK_CRSP_UPG_ACK, request.id, line, 64'd0, 0, 1);
        end else begin
          dir[line] = DirExclusive;
          push_line(request.id, line, `BSK_GRANT_E);
        end
      end
      `BSK_CREQ_READ_NOSNOOP: begin
        push_single(`BSK_CRSP_UNC_DATA, request.id, line, mem.read_dword(dword), 0, 0);
      end
      default: begin
        mem.write_dword(dword, request.data, request.mask, BSK_SRC_WRITE_NOSNOOP, int'(request.id));
        push_single(`BSK_CRSP_WR_ACK, request.id, line, 64'd0, 0, 0);
      end
    endcase

    // Write the line as another agent while it is being filled
    if (cached && cfg.fill_snoop_pct != 0 && !cfg.agent_avoid_sets[line[11:6]] &&
        rng.chance(cfg.fill_snoop_pct))
      cfg.agent_write(dword, rng.next(), rng.next() [7:0] | 8'h01);
  endfunction

  // A fill request of the chased line
  function automatic bit chased(bsk_l2_request request);
    return cfg.chase_wait != 0 && cfg.chase_valid && line_of(request.addr) == cfg.chase_line &&
        (request.op == `BSK_CREQ_READ_SHARED || request.op == `BSK_CREQ_READ_UNIQUE);
  endfunction

  // Another waiting line request of the same set, or null
  function automatic bsk_l2_request chase_partner(bsk_l2_request request);
    paddr_t line = line_of(request.addr);
    foreach (waiting[i]) begin
      paddr_t other = line_of(waiting[i].addr);
      if ((waiting[i].op == `BSK_CREQ_READ_SHARED || waiting[i].op == `BSK_CREQ_READ_UNIQUE) &&
          other != line && other[11:6] == line[11:6] && !agent_busy.exists(other))
        return waiting[i];
    end
    return null;
  endfunction

  function automatic void drop_waiting(bsk_l2_request request);
    foreach (waiting[i]) begin
      if (waiting[i] == request) begin
        waiting.delete(i);
        return;
      end
    end
  endfunction

  // Answer requests whose latency has run out
  // A chased request waits for a partner of its set, and the partner's Data
  // beats follow its own on the response channel.
  function automatic void decide_requests();
    int i = 0;
    while (i < waiting.size()) begin
      bsk_l2_request request = waiting[i];
      bit blocked = is_line_op(request.op) && agent_busy.exists(line_of(request.addr));
      if (request.due <= mem.cycle && !blocked && chased(request)) begin
        bsk_l2_request partner = chase_partner(request);
        if (partner == null && mem.cycle - request.due < longint'(cfg.chase_wait)) begin
          i++;
          continue;
        end
        decide(request);
        waiting.delete(i);
        if (partner != null) begin
          decide(partner);
          drop_waiting(partner);
          cfg.chase_pairs++;
        end else begin
          cfg.chase_alone++;
        end
        i = 0;
      end else if (request.due <= mem.cycle && !blocked) begin
        decide(request);
        waiting.delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  // Absorb a Writeback
  function automatic void absorb_writeback(bit [`BSK_WB_ID_W-1:0] id, paddr_t addr,
                                           line_data_t data);
    paddr_t line = line_of(addr);
    bsk_l2_request ack = new();
    if (addr[5:0] != 0) protocol_error($sformatf("Writeback to %012h is not line aligned", addr));
    if (dir_state(line) != DirExclusive)
      protocol_error(
          $sformatf(
          "Writeback for line %012h that the directory shows in state %0d", line, dir_state(line)));
    if (wb_id_busy[id]) protocol_error($sformatf("Writeback id %0d is still outstanding", id));
    mem.write_line(line, data, '1, BSK_SRC_WRITEBACK, int'(id));
    cfg.writeback_seen[line] = mem.cycle;
    dir.delete(line);
    foreach (snoop_outstanding[i])
    if (snoop_outstanding[i].line == line) snoop_outstanding[i].dirty_possible = 0;

    wb_id_busy[id] = 1;
    writeback_count[line]++;
    response_count[line]++;
    cfg.in_flight++;
    ack.id   = id;
    ack.addr = line;
    ack.due  = mem.cycle + longint'(rng.range(1, cfg.wb_lat_max));
    wb_acks.push_back(ack);
  endfunction

  // Send WritebackAcks that are due
  function automatic void queue_writeback_acks();
    int i = 0;
    while (i < wb_acks.size()) begin
      if (wb_acks[i].due <= mem.cycle) begin
        push_single(`BSK_CRSP_WB_ACK, wb_acks[i].id, wb_acks[i].addr, 64'd0, 1, 1);
        wb_acks.delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  // Take a snoop answer
  function automatic void answer_snoop(bit [`BSK_WB_ID_W-1:0] id, bit has_data, paddr_t addr,
                                       line_data_t data);
    bsk_l2_snoop snoop;
    if (snoop_outstanding.size() == 0) begin
      protocol_error($sformatf("snoop answer id %0d with no snoop outstanding", id));
      return;
    end
    snoop = snoop_outstanding.pop_front();
    if (id != `BSK_WB_ID_W'(snoop.id))
      protocol_error($sformatf("snoop answer id %0d, oldest snoop is %0d", id, snoop.id));
    if (has_data) begin
      if (!snoop.dirty_possible)
        protocol_error($sformatf(
                       "SnoopData for line %012h that the directory shows clean", snoop.line));
      if (line_of(addr) != snoop.line)
        protocol_error($sformatf("SnoopData address %012h, snoop was for %012h", addr, snoop.line));
      mem.write_line(snoop.line, data, '1, BSK_SRC_SNOOP_DATA, int'(id));
    end

    if (snoop.op == `BSK_CSNP_INVALIDATE) dir.delete(snoop.line);
    else if (dir_state(snoop.line) != DirI) dir[snoop.line] = DirS;
    complete_agent(snoop.agent);
  endfunction

  // Take a writeback-channel beat
  function automatic void accept_writeback_beat();
    if (wb_second) begin
      wb_second = 0;
      if (m_cwb_beat != 1 || m_cwb_op != wb_op || m_cwb_id != wb_id || m_cwb_addr != wb_addr)
        protocol_error($sformatf(
                       "second beat op %0d id %0d addr %012h beat %0d does not follow op %0d id %0d addr %012h",
                       m_cwb_op,
                       m_cwb_id,
                       m_cwb_addr,
                       m_cwb_beat,
                       wb_op,
                       wb_id,
                       wb_addr
                       ));
      if (wb_op == `BSK_CWB_WRITEBACK) absorb_writeback(wb_id, wb_addr, {m_cwb_data, wb_data0});
      else answer_snoop(wb_id, 1, wb_addr, {m_cwb_data, wb_data0});
      return;
    end

    if (m_cwb_beat != 0) protocol_error("writeback-channel message starts with beat 1");
    case (m_cwb_op)
      `BSK_CWB_WRITEBACK, `BSK_CWB_SNP_DATA: begin
        wb_second = 1;
        wb_op = m_cwb_op;
        wb_id = m_cwb_id;
        wb_addr = m_cwb_addr;
        wb_data0 = m_cwb_data;
      end
      `BSK_CWB_SNP_ACK: answer_snoop(m_cwb_id, 0, m_cwb_addr, '0);
      default: protocol_error($sformatf("writeback-channel opcode %0d is not defined", m_cwb_op));
    endcase
  endfunction

  // Pick a random other-agent operation
  function automatic bsk_agent_op random_agent_op();
    bsk_agent_op op;
    int choices = recent_lines.size() + cfg.agent_lines.size();
    int pick;
    paddr_t line;
    int offset;
    if (choices == 0) return null;
    pick = int'(rng.below(choices));
    line = line_of(pick < recent_lines.size() ? recent_lines[pick] :
                   cfg.agent_lines[pick-recent_lines.size()]);
    if (agent_busy.exists(line) || cfg.agent_avoid_sets[line[11:6]]) return null;

    op = new();
    op.line = line;
    op.is_write = rng.chance(cfg.agent_write_pct);
    if (op.is_write) begin
      bit [7:0] mask = rng.next() [7:0];
      mask[rng.below(8)] = 1'b1;
      offset = 8 * int'(rng.below(8));
      op.data = line_data_t'(rng.next()) << (8 * offset);
      op.mask = line_mask_t'(mask) << offset;
    end
    return op;
  endfunction

  // Start other-agent operations
  function automatic void start_agents();
    bsk_agent_op op = null;
    int state;
    if (agent_count >= cfg.agent_max || agent_count >= SnoopIds) return;
    if (cfg.directed_ops.size() != 0) begin
      if (!agent_busy.exists(cfg.directed_ops[0].line)) op = cfg.directed_ops.pop_front();
    end else if (cfg.agent_permille != 0 && rng.chance_permille(cfg.agent_permille)) begin
      op = random_agent_op();
    end
    if (op == null) return;

    agent_busy[op.line] = 1;
    agent_count++;
    state = dir_state(op.line);
    if ((op.is_write && state != DirI) || (!op.is_write && state == DirExclusive)) begin
      bsk_l2_snoop snoop = new();
      snoop.op = op.is_write ? `BSK_CSNP_INVALIDATE : `BSK_CSNP_DOWNGRADE;
      snoop.line = op.line;
      snoop.agent = op;
      snoop_queue.push_back(snoop);
    end else begin
      complete_agent(op);
    end
  endfunction

  // Put a snoop on the channel
  function automatic void present_snoop();
    if (snoop_valid_now) return;
    if (snoop_queue.size() == 0 || !rng.chance(cfg.snoop_send_pct)) return;

    // A snoop waits while a response of its line is still to be sent, and is
    // shown at the earliest in the cycle after that response's last beat.
    foreach (snoop_queue[i]) begin
      if (!response_count.exists(snoop_queue[i].line)) begin
        snoop_shown = snoop_queue[i];
        snoop_queue.delete(i);
        snoop_shown.id = next_snoop_id;
        snoop_shown.shown = mem.cycle;
        if (last_beat_cycle.exists(snoop_shown.line) &&
            mem.cycle - last_beat_cycle[snoop_shown.line] <= 1)
          cfg.fill_snoops++;
        next_snoop_id++;
        snoop_valid_now = 1;
        cfg.snoops++;
        return;
      end
    end
  endfunction

  // Move a snoop taken by the L1 to the outstanding list
  function automatic void take_snoop();
    if (!snoop_valid_now || !s_csnp_ready || snoop_shown == null) return;
    snoop_shown.dirty_possible = dir_state(snoop_shown.line) == DirExclusive;
    snoop_outstanding.push_back(snoop_shown);
    snoop_valid_now = 0;
  endfunction

  // Hold back the next response message while a snoop is shown or unanswered
  // The second beat of a line always follows the first, so only a message
  // boundary is held.
  function automatic bit hold_responses();
    if (cfg.withhold == 0 || responses.size() == 0 || responses[0].beat != 0) return 0;
    return snoop_valid_now || snoop_outstanding.size() != 0;
  endfunction

  // Show the oldest unanswered snoop to the testbench watchdog
  function automatic void report_snoops();
    bsk_l2_snoop oldest = null;
    if (snoop_outstanding.size() != 0) oldest = snoop_outstanding[0];
    else if (snoop_valid_now) oldest = snoop_shown;
    cfg.snoop_open_shown = (oldest == null) ? -1 : oldest.shown;
    if (oldest != null) begin
      cfg.snoop_open_line = oldest.line;
      cfg.snoop_open_id = int'(oldest.id);
      cfg.snoop_open_taken = snoop_outstanding.size() != 0;
    end
    cfg.responses_held = resp_valid_now ? 0 : responses.size();
  endfunction

  always @(posedge clk) begin
    mem.cycle++;

    if (!rst_n) begin
      reset_state();
    end else begin
      // Take the transfers of this cycle
      retire_response();
      take_snoop();
      if (m_creq_valid && creq_ready_now) accept_request();
      if (m_cwb_valid && cwb_ready_now) accept_writeback_beat();

      // Prepare the next cycle
      queue_writeback_acks();
      decide_requests();
      start_agents();
      present_snoop();
      creq_ready_now = rng.chance(cfg.creq_ready_pct);
      cwb_ready_now  = rng.chance(cfg.cwb_ready_pct);
      resp_valid_now = responses.size() != 0 && !hold_responses();
      if (hold_responses()) begin
        if (withheld_since < 0) withheld_since = mem.cycle;
        cfg.withheld_cycles++;
        if (mem.cycle - withheld_since + 1 > cfg.withheld_longest)
          cfg.withheld_longest = mem.cycle - withheld_since + 1;
      end else begin
        withheld_since = -1;
      end
    end
    cfg.agents_active = agent_count;
    report_snoops();

    m_creq_ready_reg  <= creq_ready_now;
    m_cwb_ready_reg   <= cwb_ready_now;
    s_cresp_valid_reg <= resp_valid_now;
    if (resp_valid_now) begin
      s_cresp_op_reg <= responses[0].op;
      s_cresp_id_reg <= responses[0].id;
      s_cresp_beat_reg <= responses[0].beat;
      s_cresp_state_reg <= responses[0].state;
      s_cresp_data_reg <= responses[0].data;
    end
    s_csnp_valid_reg <= snoop_valid_now;
    if (snoop_valid_now) begin
      s_csnp_op_reg   <= snoop_shown.op;
      s_csnp_id_reg   <= snoop_shown.id;
      s_csnp_addr_reg <= snoop_shown.line;
    end
  end

  final begin
    $display("[l2] %0d requests, %0d snoops, %0d agent writes, %0d agent reads, %0d errors",
             cfg.requests, cfg.snoops, cfg.agent_writes, cfg.agent_reads, cfg.errors);
    if (cfg.withhold != 0)
      $display("[l2] responses withheld behind snoops in %0d cycles, longest stretch %0d",
               cfg.withheld_cycles, cfg.withheld_longest);
    if (cfg.chase_wait != 0)
      $display("[l2] chased fills %0d with a partner of their set behind them, %0d alone",
               cfg.chase_pairs, cfg.chase_alone);
  end

endmodule

/* verilator lint_on BLKSEQ */
