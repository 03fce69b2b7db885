// Page walker model

`include "bsk_defines.vh"

// The walk state is updated in order inside the clock process, so blocking
// assignments are intended there.
/* verilator lint_off BLKSEQ */

module bsk_walker_model (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [  `BSK_XLEN-1:0] s_satp,
    input  logic                   m_walk_valid,
    output logic                   m_walk_ready,
    input  logic [ `BSK_VPN_W-1:0] m_walk_vpn,
    input  logic [`BSK_ASID_W-1:0] m_walk_asid,
    output logic                   s_walkr_valid,
    output logic [  `BSK_XLEN-1:0] s_walkr_pte,
    output logic [            1:0] s_walkr_level,
    output logic [            1:0] s_walkr_fault
);
  import bsk_mem_pkg::*;

  bsk_walker_config cfg;
  bsk_page_table tables;
  bsk_rng rng;

  bit busy;
  bit ready_now;
  bit reply_now;
  longint cycle;
  longint due;
  bit [63:0] walk_satp;
  bit request_seen;
  bit [63:0] request_satp;
  bit [63:0] last_satp;
  bit [`BSK_VPN_W-1:0] walk_vpn;
  bit [63:0] reply_pte;
  bit [1:0] reply_level;
  bit [1:0] reply_fault;
  bit held;
  int held_flushes;
  longint taken;
  longint release_at;
  longint hold_limit;

  logic m_walk_ready_reg;
  logic s_walkr_valid_reg;
  logic [`BSK_XLEN-1:0] s_walkr_pte_reg;
  logic [1:0] s_walkr_level_reg;
  logic [1:0] s_walkr_fault_reg;

  // Hold valid and ready low in reset
  assign m_walk_ready  = rst_n && m_walk_ready_reg;
  assign s_walkr_valid = rst_n && s_walkr_valid_reg;
  assign s_walkr_pte   = s_walkr_pte_reg;
  assign s_walkr_level = s_walkr_level_reg;
  assign s_walkr_fault = s_walkr_fault_reg;

  initial begin
    cfg = walker_config();
    tables = page_tables();
    rng = new(64'(cfg.seed));
  end

  function automatic void protocol_error(string message);
    cfg.errors++;
    if (cfg.fatal != 0) $fatal(1, "[walker] cycle %0d: %s", cycle, message);
    else $display("[walker] cycle %0d: protocol error: %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    cycle++;
    reply_now = 0;

    if (!rst_n) begin
      cycle = 0;
      busy = 0;
      ready_now = 0;
      held = 0;
      request_seen = 0;
    end else begin
      // Keep satp as it stood when the request appeared, because the core may
      // switch contexts while a walk of a squashed access waits for ready. A
      // request raised in the cycle of a switch may carry the ASID of the cycle
      // before, and then walks with that satp.
      if (m_walk_valid && !request_seen) begin
        request_seen = 1;
        request_satp = s_satp;
        if (m_walk_asid != s_satp[59:44] && m_walk_asid == last_satp[59:44])
          request_satp = last_satp;
      end

      // Take a request
      if (m_walk_valid && ready_now) begin
        if (busy) protocol_error("walk request while a walk is in progress");
        if (m_walk_asid != request_satp[59:44])
          protocol_error(
              $sformatf(
              "walk asid %04h, satp.ASID %04h at the request", m_walk_asid, request_satp[59:44]));
        busy = 1;
        request_seen = 0;
        walk_satp = request_satp;
        walk_vpn = m_walk_vpn;
        due = cycle + longint'(rng.range(cfg.lat_min, cfg.lat_max));
        cfg.walks++;
        cfg.last_vpn = m_walk_vpn;
        taken = cycle;
        held = cfg.stale != 0 && cfg.hold_armed;
        hold_limit = longint'(cfg.hold_max);

        // Hold a random share of the walks for a random time
        if (!held && cfg.hold_pct != 0 && rng.chance(cfg.hold_pct)) begin
          held = 1;
          hold_limit = longint'(rng.range(cfg.lat_max, cfg.hold_max));
        end
        held_flushes = cfg.flushes;
        release_at = -1;
        if (held) cfg.held_walks++;
        if (cfg.stale != 0) tables.walk(walk_satp, walk_vpn, reply_pte, reply_level, reply_fault);
      end

      // Release a held walk a few cycles after a flush or a satp change
      if (busy && held && release_at < 0) begin
        if (cfg.flushes != held_flushes) begin
          release_at = cycle + longint'(rng.range(1, 8));
          cfg.released_by_flush++;
        end else if (s_satp != walk_satp) begin
          release_at = cycle + longint'(rng.range(0, 3));
          cfg.released_by_satp++;
        end else if (cycle - taken >= hold_limit) begin
          release_at = cycle;
          cfg.released_by_limit++;
        end
      end

      // Reply when the latency has run out
      if (busy && cycle >= due && (!held || (release_at >= 0 && cycle >= release_at))) begin
        if (cfg.stale == 0) begin
          tables.walk(walk_satp, walk_vpn, reply_pte, reply_level, reply_fault);
        end else begin
          bit [63:0] pte_now;
          bit [1:0] level_now;
          bit [1:0] fault_now;
          tables.walk(walk_satp, walk_vpn, pte_now, level_now, fault_now);
          if (pte_now != reply_pte || level_now != reply_level || fault_now != reply_fault)
            cfg.stale_replies++;
        end
        busy = 0;
        held = 0;
        reply_now = 1;
      end

      ready_now = !busy && rng.chance(cfg.ready_pct);
    end
    last_satp = s_satp;

    // Publish the reply timing for rollbacks placed around replies
    cfg.reply_before = cfg.reply_shown;
    cfg.reply_shown = reply_now;
    cfg.reply_next = rst_n && busy && cycle + 1 >= due &&
        (!held || (release_at >= 0 && cycle + 1 >= release_at));
    cfg.busy = rst_n && busy;

    m_walk_ready_reg  <= ready_now;
    s_walkr_valid_reg <= reply_now;
    if (reply_now) begin
      s_walkr_pte_reg   <= reply_pte;
      s_walkr_level_reg <= reply_level;
      s_walkr_fault_reg <= reply_fault;
    end
  end

endmodule

/* verilator lint_on BLKSEQ */
