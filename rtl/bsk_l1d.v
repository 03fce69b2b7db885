// L1 data cache

`include "bsk_defines.vh"

module bsk_l1d (
    input wire clk,
    input wire rst_n,

    // Load pipes
    input  wire [                 1:0] s_lp_s1_valid,
    input  wire [ 2*`BSK_L1_SET_W-1:0] s_lp_s1_set,
    input  wire [                 1:0] s_lp_s2_valid,
    input  wire [ 2*`BSK_L1_TAG_W-1:0] s_lp_s2_ptag,
    output wire [                 1:0] s_lp_s2_hit,
    output wire [ 2*`BSK_L1_WAY_W-1:0] s_lp_s2_way,
    output wire [                 1:0] s_lp_s2_mshr_hit,
    output wire [   2*`BSK_MSHR_W-1:0] s_lp_s2_mshr_id,
    output wire [                 1:0] s_lp_s2_err,
    input  wire [                 1:0] s_lp_s3_rd_valid,
    input  wire [ 2*`BSK_L1_SET_W-1:0] s_lp_s3_set,
    input  wire [ 2*`BSK_L1_WAY_W-1:0] s_lp_s3_way,
    input  wire [2*`BSK_L1_BANK_W-1:0] s_lp_s3_bank,
    output wire [                 1:0] s_lp_s3_grant,
    input  wire [                 1:0] s_lp_s3_miss_valid,
    input  wire [   2*`BSK_LINE_W-1:0] s_lp_s3_miss_line,
    input  wire [                 1:0] s_lp_s3_miss_unique,
    input  wire [ 2*`BSK_LQ_IDX_W-1:0] s_lp_s3_lq_idx,
    output wire [                 1:0] s_lp_s4_kept,
    output wire [                 1:0] s_lp_s3_miss_ack,
    output wire [   2*`BSK_MSHR_W-1:0] s_lp_s3_miss_id,
    output wire [     2*`BSK_XLEN-1:0] s_lp_s4_data,
    output wire [                 1:0] s_lp_s4_cancel,

    // Store probe
    input  wire                     s_pf_s1_valid,
    input  wire [`BSK_L1_SET_W-1:0] s_pf_s1_set,
    input  wire                     s_pf_s2_valid,
    input  wire [`BSK_L1_TAG_W-1:0] s_pf_s2_ptag,
    output wire                     s_pf_s2_hit,
    output wire [  `BSK_MESI_W-1:0] s_pf_s2_state,
    input  wire                     s_pf_s3_valid,
    input  wire [  `BSK_LINE_W-1:0] s_pf_s3_line,
    input  wire                     s_pf_s3_upgrade,

    // Store drain
    input  wire [                 1:0] s_dr_req_valid,
    input  wire [   2*`BSK_LINE_W-1:0] s_dr_req_line,
    input  wire [2*`BSK_DR_SLOT_W-1:0] s_dr_req_slot,
    output wire [                 1:0] s_dr_grant_valid,
    output wire [ 2*`BSK_L1_WAY_W-1:0] s_dr_grant_way,
    output wire [                 1:0] s_dr_grant_error,
    input  wire [                 1:0] s_dr_wr_valid,
    input  wire [2*`BSK_DR_SLOT_W-1:0] s_dr_wr_slot,
    input  wire [2*`BSK_L1_BANK_W-1:0] s_dr_wr_bank,
    input  wire [     2*`BSK_XLEN-1:0] s_dr_wr_data,
    input  wire [2*`BSK_L1_MASK_W-1:0] s_dr_wr_mask,
    output wire [                 1:0] s_dr_wr_ready,
    input  wire [ 2*`BSK_DR_SLOTS-1:0] s_dr_release,
    input  wire                        sb_full,

    // Uncached store
    input  wire                      s_uc_valid,
    output wire                      s_uc_ready,
    input  wire [     `BSK_PA_W-1:0] s_uc_addr,
    input  wire [   `BSK_SIZE_W-1:0] s_uc_size,
    input  wire [     `BSK_XLEN-1:0] s_uc_data,
    input  wire [`BSK_L1_MASK_W-1:0] s_uc_mask,
    output wire                      s_uc_done_valid,
    output wire                      s_uc_done_error,

    // Atomic port
    input  wire                       s_at_valid,
    output wire                       s_at_ready,
    input  wire [ `BSK_AT_KIND_W-1:0] s_at_kind,
    input  wire [`BSK_AMO_FUNC_W-1:0] s_at_func,
    input  wire [      `BSK_PA_W-1:0] s_at_addr,
    input  wire [    `BSK_SIZE_W-1:0] s_at_size,
    input  wire [      `BSK_XLEN-1:0] s_at_data,
    output wire                       m_at_done_valid,
    output wire [      `BSK_XLEN-1:0] m_at_done_data,
    output wire                       m_at_done_error,
    input  wire                       s_resv_set,
    input  wire [    `BSK_LINE_W-1:0] s_resv_line,
    input  wire                       s_resv_clear,

    // SSBF line events
    output wire                   m_ev_valid,
    output wire                   m_ev_row,
    output wire [`BSK_LINE_W-1:0] m_ev_line,

    // Commit state for the line marks
    input wire [`BSK_LQ_PTR_W-1:0] lq_tail,
    input wire [`BSK_LQ_PTR_W-1:0] lq_commit,
    input wire                     sb_l1_ahead,
    input wire [              1:0] ld_forward,

    // Wakes
    output wire                   m_wake_fill_valid,
    output wire [`BSK_MSHR_W-1:0] m_wake_fill_mshr,
    output wire                   m_wake_mshr_free,

    // Mode
    input wire [`BSK_L1_WAYS-1:0] mode_way_en,
    input wire [   `BSK_MSHR_W:0] mode_mshr_cap,

    // Way flush
    input  wire                     s_fl_valid,
    output wire                     s_fl_ready,
    input  wire [`BSK_L1_SET_W-1:0] s_fl_set,
    input  wire [`BSK_L1_WAY_W-1:0] s_fl_way,
    output wire                     m_fl_done_valid,

    // Request channel
    output wire                      m_creq_valid,
    input  wire                      m_creq_ready,
    output wire [   `BSK_CREQ_W-1:0] m_creq_op,
    output wire [  `BSK_CL_ID_W-1:0] m_creq_id,
    output wire [     `BSK_PA_W-1:0] m_creq_addr,
    output wire [   `BSK_SIZE_W-1:0] m_creq_size,
    output wire [     `BSK_XLEN-1:0] m_creq_data,
    output wire [`BSK_L1_MASK_W-1:0] m_creq_mask,

    // Response channel
    input wire                    s_cresp_valid,
    input wire [ `BSK_CRSP_W-1:0] s_cresp_op,
    input wire [`BSK_CL_ID_W-1:0] s_cresp_id,
    input wire                    s_cresp_beat,
    input wire [`BSK_GRANT_W-1:0] s_cresp_state,
    input wire [ `BSK_BEAT_W-1:0] s_cresp_data,

    // Snoop channel
    input  wire                     s_csnp_valid,
    output wire                     s_csnp_ready,
    input  wire [  `BSK_CSNP_W-1:0] s_csnp_op,
    input  wire [`BSK_SNP_ID_W-1:0] s_csnp_id,
    input  wire [    `BSK_PA_W-1:0] s_csnp_addr,

    // Writeback channel
    output wire                    m_cwb_valid,
    input  wire                    m_cwb_ready,
    output wire [  `BSK_CWB_W-1:0] m_cwb_op,
    output wire [`BSK_WB_ID_W-1:0] m_cwb_id,
    output wire [   `BSK_PA_W-1:0] m_cwb_addr,
    output wire                    m_cwb_beat,
    output wire [ `BSK_BEAT_W-1:0] m_cwb_data,

    output wire [1:0] l1_miss_count
);

  localparam WAYS = `BSK_L1_WAYS;
  localparam BANKS = `BSK_L1_BANKS;
  localparam SW = `BSK_L1_SET_W;
  localparam WW = `BSK_L1_WAY_W;
  localparam TW = `BSK_L1_TAG_W;
  localparam BKW = `BSK_L1_BANK_W;
  localparam AW = `BSK_L1_WORD_IDX_W;
  localparam XW = `BSK_XLEN;
  localparam LW = `BSK_LINE_W;
  localparam MW = `BSK_MESI_W;
  localparam IW = `BSK_MSHR_W;

  // Control pipe and fill engine
  wire tag_wr_en;
  wire [SW-1:0] tag_wr_set;
  wire [WW-1:0] tag_wr_way;
  wire [TW-1:0] tag_wr_tag;
  wire [`BSK_L1_SETS*WAYS*MW-1:0] line_state;
  wire [1:0] touch_valid;
  wire change_valid;
  wire [SW-1:0] change_set;
  wire [WW-1:0] change_way;
  wire inst_change_valid;
  wire [SW-1:0] inst_change_set;
  wire [WW-1:0] inst_change_way;
  wire snoop_req;
  wire [LW-1:0] snoop_line;
  wire snoop_downgrade;
  wire snoop_ack;
  wire snoop_hit;
  wire snoop_dirty;
  wire snoop_data_valid;
  wire [BANKS*XW-1:0] snoop_data;
  wire [1:0] lane_req;
  wire [2*LW-1:0] lane_line;
  wire [1:0] lane_res_valid;
  wire [1:0] lane_res_code;
  wire [WW-1:0] lane_res_way;
  wire [IW-1:0] lane_res_id;
  wire lane1_older;
  wire [1:0] lane_waiting;
  wire [2*IW-1:0] lane_wait_id;
  wire [1:0] install_grant;
  wire [WW-1:0] install_way;
  wire [2*`BSK_DR_SLOTS-1:0] lock_valid;
  wire [2*`BSK_DR_SLOTS*SW-1:0] lock_set;
  wire [2*`BSK_DR_SLOTS*WW-1:0] lock_way;
  wire [LW-1:0] query_line;
  wire query_hit;
  wire [IW-1:0] query_id;
  wire query_pending;
  wire query_dirty;
  wire snoop_mark_valid;
  wire [`BSK_MSHR_W-1:0] snoop_mark_id;
  wire snoop_mark_drop;
  wire [`BSK_MSHR_W-1:0] mark_rd_id;
  wire mark_drop;
  wire mark_shared;
  wire lane_alloc_valid;
  wire [LW-1:0] lane_alloc_line;
  wire lane_alloc_upgrade;
  wire [WW-1:0] lane_alloc_way;
  wire lane_alloc_ack;
  wire [IW-1:0] lane_alloc_id;
  wire [WAYS-1:0] pin_ways;
  wire fill_valid;
  wire [IW-1:0] fill_id;
  wire [LW-1:0] fill_line;
  wire fill_upgrade;
  wire [`BSK_GRANT_W-1:0] fill_state;
  wire [WW-1:0] fill_way;
  wire fill_take;
  wire fill_done;
  wire fill_defer;
  wire drain_urgent;
  wire [IW-1:0] fill_done_id;
  wire [IW-1:0] fill_defer_id;
  wire fill_rd_en;
  wire [IW-1:0] fill_rd_id;
  wire fill_rd_beat;
  wire [`BSK_BEAT_W-1:0] fill_rd_data;
  wire wbb_alloc_valid;
  wire [LW-1:0] wbb_alloc_line;
  wire wbb_full;
  wire wbb_data_valid;
  wire [BANKS*XW-1:0] wbb_data;
  wire [`BSK_WBB_N*LW-1:0] wbb_line;
  wire [`BSK_WBB_N-1:0] wbb_pending;
  wire [`BSK_WBB_N-1:0] wbb_unsent;
  wire [1:0] maint_valid;
  wire [1:0] maint_write;
  wire [2*AW-1:0] maint_addr;
  wire [2*`BSK_BEAT_W-1:0] maint_wdata;
  wire drain_lost;
  wire load_blocked;
  wire load_starved;
  wire [`BSK_L1_BANKS-1:0] maint_taken;
  wire [`BSK_L1_BANKS-1:0] maint_banks;
  wire maint_yield;
  wire [2*BANKS*XW-1:0] copy_rdata;
  wire wake_error;
  wire wake_own;
  wire answer_valid;
  wire answer_with_data;
  wire [`BSK_SNP_ID_W-1:0] answer_id;
  wire [LW-1:0] answer_line;
  wire [BANKS*XW-1:0] answer_data;
  wire answer_done;
  wire [1:0] bank_wr_req;
  wire [1:0] bank_rd_req;
  wire [2*BKW-1:0] bank_sel;
  wire [2*AW-1:0] bank_addr;
  wire [2*XW-1:0] bank_wdata;
  wire [1:0] rmw_busy;
  wire [2*SW-1:0] lp_s2_set;
  wire [1:0] miss_block;
  wire [2*SW-1:0] lp_s3_miss_set = {s_lp_s3_miss_line[LW+:SW], s_lp_s3_miss_line[0+:SW]};
  wire [SW-1:0] pf_s2_set;
  wire probe_valid;
  wire [WW-1:0] probe_way;
  wire [1:0] bank_wr_grant;
  wire [1:0] bank_rd_grant;
  wire [2*XW-1:0] bank_rd_data;

  // Atomic engine
  wire at_lane_locked;
  wire at_rd_req;
  wire [BKW-1:0] at_rd_bank;
  wire [AW-1:0] at_rd_addr;
  wire at_rd_grant;
  wire [XW-1:0] at_rd_data;
  wire at_ucl_valid;
  wire at_ucl_ready;
  wire [`BSK_PA_W-1:0] at_ucl_addr;
  wire [`BSK_SIZE_W-1:0] at_ucl_size;
  wire at_ucl_done_valid;
  wire [XW-1:0] at_ucl_done_data;
  wire at_ucl_done_error;
  wire resv_hold;
  wire [LW-1:0] resv_line;

  // Load tag lookup
  bsk_l1_lookup u_lookup (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_lp_s1_valid   (s_lp_s1_valid),
      .s_lp_s1_set     (s_lp_s1_set),
      .s_lp_s2_valid   (s_lp_s2_valid),
      .s_lp_s2_ptag    (s_lp_s2_ptag),
      .s_lp_s2_hit     (s_lp_s2_hit),
      .s_lp_s2_way     (s_lp_s2_way),
      .s_lp_s3_miss_set(lp_s3_miss_set),
      .s_lp_s4_cancel  (s_lp_s4_cancel),
      .tag_wr_en       (tag_wr_en),
      .tag_wr_set      (tag_wr_set),
      .tag_wr_way      (tag_wr_way),
      .tag_wr_tag      (tag_wr_tag),
      .line_state      (line_state),
      .change_valid    (change_valid),
      .change_set      (change_set),
      .change_way      (change_way),
      .install_valid   (inst_change_valid),
      .install_set     (inst_change_set),
      .install_way     (inst_change_way),
      .s2_set          (lp_s2_set),
      .miss_block      (miss_block)
  );

  // Store probe lookup
  bsk_l1_probe u_probe (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_pf_s1_valid  (s_pf_s1_valid),
      .s_pf_s1_set    (s_pf_s1_set),
      .s_pf_s2_valid  (s_pf_s2_valid),
      .s_pf_s2_ptag   (s_pf_s2_ptag),
      .s_pf_s2_hit    (s_pf_s2_hit),
      .s_pf_s2_state  (s_pf_s2_state),
      .s_pf_s3_valid  (s_pf_s3_valid),
      .s_pf_s3_set    (s_pf_s3_line[SW-1:0]),
      .s_pf_s3_upgrade(s_pf_s3_upgrade),
      .tag_wr_en      (tag_wr_en),
      .tag_wr_set     (tag_wr_set),
      .tag_wr_way     (tag_wr_way),
      .tag_wr_tag     (tag_wr_tag),
      .line_state     (line_state),
      .change_valid   (change_valid),
      .change_set     (change_set),
      .install_valid  (inst_change_valid),
      .install_set    (inst_change_set),
      .s2_set         (pf_s2_set),
      .probe_valid    (probe_valid),
      .probe_way      (probe_way)
  );

  // Report an error record only for a load that misses
  wire [1:0] lookup_err;
  assign s_lp_s2_err = lookup_err & ~s_lp_s2_hit;

  // Miss status holding registers
  bsk_mshr u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .mode_mshr_cap(mode_mshr_cap),
      .lookup_valid({s_pf_s2_valid, s_lp_s2_valid}),
      .lookup_line({
        s_pf_s2_ptag,
        pf_s2_set,
        s_lp_s2_ptag[TW+:TW],
        lp_s2_set[SW+:SW],
        s_lp_s2_ptag[0+:TW],
        lp_s2_set[0+:SW]
      }),
      .lookup_hit(s_lp_s2_mshr_hit),
      .lookup_id(s_lp_s2_mshr_id),
      .lookup_err(lookup_err),
      .miss_valid(s_lp_s3_miss_valid),
      .miss_line(s_lp_s3_miss_line),
      .miss_unique(s_lp_s3_miss_unique),
      .miss_block(miss_block),
      .miss_ack(s_lp_s3_miss_ack),
      .miss_id(s_lp_s3_miss_id),
      .line_alloc(l1_miss_count),
      .miss_lq_idx(s_lp_s3_lq_idx),
      .lq_commit_idx(lq_commit[`BSK_LQ_IDX_W-1:0]),
      .miss_kept(s_lp_s4_kept),
      .probe_valid(probe_valid),
      .probe_line(s_pf_s3_line),
      .probe_upgrade(s_pf_s3_upgrade),
      .probe_way(probe_way),
      .lane_alloc_valid(lane_alloc_valid),
      .lane_alloc_line(lane_alloc_line),
      .lane_alloc_upgrade(lane_alloc_upgrade),
      .lane_alloc_way(lane_alloc_way),
      .lane_alloc_ack(lane_alloc_ack),
      .lane_alloc_id(lane_alloc_id),
      .query_line(query_line),
      .query_hit(query_hit),
      .query_id(query_id),
      .query_pending(query_pending),
      .query_dirty(query_dirty),
      .snoop_mark_valid(snoop_mark_valid),
      .snoop_mark_id(snoop_mark_id),
      .snoop_mark_drop(snoop_mark_drop),
      .mark_rd_id(mark_rd_id),
      .mark_drop(mark_drop),
      .mark_shared(mark_shared),
      .pin_ways(pin_ways),
      .fill_valid(fill_valid),
      .fill_id(fill_id),
      .fill_line(fill_line),
      .fill_upgrade(fill_upgrade),
      .fill_state(fill_state),
      .fill_way(fill_way),
      .fill_take(fill_take),
      .fill_done(fill_done),
      .fill_defer(fill_defer),
      .fill_done_id(fill_done_id),
      .fill_defer_id(fill_defer_id),
      .fill_rd_en(fill_rd_en),
      .fill_rd_id(fill_rd_id),
      .fill_rd_beat(fill_rd_beat),
      .fill_rd_data(fill_rd_data),
      .wbb_line(wbb_line),
      .wbb_pending(wbb_pending),
      .s_uc_valid(s_uc_valid),
      .s_uc_ready(s_uc_ready),
      .s_uc_addr(s_uc_addr),
      .s_uc_size(s_uc_size),
      .s_uc_data(s_uc_data),
      .s_uc_mask(s_uc_mask),
      .s_uc_done_valid(s_uc_done_valid),
      .s_uc_done_error(s_uc_done_error),
      .s_ucl_valid(at_ucl_valid),
      .s_ucl_ready(at_ucl_ready),
      .s_ucl_addr(at_ucl_addr),
      .s_ucl_size(at_ucl_size),
      .m_ucl_done_valid(at_ucl_done_valid),
      .m_ucl_done_data(at_ucl_done_data),
      .m_ucl_done_error(at_ucl_done_error),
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
      .m_wake_fill_valid(m_wake_fill_valid),
      .m_wake_fill_mshr(m_wake_fill_mshr),
      .m_wake_mshr_free(m_wake_mshr_free),
      .wake_error(wake_error),
      .wake_own(wake_own)
  );

  // Control pipe, line state and fill engine
  bsk_l1_ctrl u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .mode_way_en       (mode_way_en),
      .s_fl_valid        (s_fl_valid),
      .s_fl_ready        (s_fl_ready),
      .s_fl_set          (s_fl_set),
      .s_fl_way          (s_fl_way),
      .m_fl_done_valid   (m_fl_done_valid),
      .tag_wr_en         (tag_wr_en),
      .tag_wr_set        (tag_wr_set),
      .tag_wr_way        (tag_wr_way),
      .tag_wr_tag        (tag_wr_tag),
      .line_state        (line_state),
      .touch_valid       (touch_valid),
      .touch_set         (s_lp_s3_set),
      .touch_way         (s_lp_s3_way),
      .change_valid      (change_valid),
      .change_set        (change_set),
      .change_way        (change_way),
      .inst_change_valid (inst_change_valid),
      .inst_change_set   (inst_change_set),
      .inst_change_way   (inst_change_way),
      .m_ev_valid        (m_ev_valid),
      .m_ev_row          (m_ev_row),
      .m_ev_line         (m_ev_line),
      .store_wr_valid    (bank_wr_grant),
      .store_wr_slot     (bank_addr),
      .lq_tail           (lq_tail),
      .lq_commit         (lq_commit),
      .sb_l1_ahead       (sb_l1_ahead),
      .ld_forward        (ld_forward),
      .snoop_req         (snoop_req),
      .snoop_line        (snoop_line),
      .snoop_downgrade   (snoop_downgrade),
      .snoop_ack         (snoop_ack),
      .snoop_hit         (snoop_hit),
      .snoop_dirty       (snoop_dirty),
      .snoop_data_valid  (snoop_data_valid),
      .snoop_data        (snoop_data),
      .lane_req          (lane_req),
      .lane_line         (lane_line),
      .lane_res_valid    (lane_res_valid),
      .lane_res_code     (lane_res_code),
      .lane_res_way      (lane_res_way),
      .lane_res_id       (lane_res_id),
      .lane1_older       (lane1_older),
      .lane_waiting      (lane_waiting),
      .lane_wait_id      (lane_wait_id),
      .install_grant     (install_grant),
      .install_way       (install_way),
      .lock_valid        (lock_valid),
      .lock_set          (lock_set),
      .lock_way          (lock_way),
      .query_line        (query_line),
      .query_hit         (query_hit),
      .query_id          (query_id),
      .query_pending     (query_pending),
      .query_dirty       (query_dirty),
      .snoop_mark_valid  (snoop_mark_valid),
      .snoop_mark_id     (snoop_mark_id),
      .snoop_mark_drop   (snoop_mark_drop),
      .mark_rd_id        (mark_rd_id),
      .mark_drop         (mark_drop),
      .mark_shared       (mark_shared),
      .lane_alloc_valid  (lane_alloc_valid),
      .lane_alloc_line   (lane_alloc_line),
      .lane_alloc_upgrade(lane_alloc_upgrade),
      .lane_alloc_way    (lane_alloc_way),
      .lane_alloc_ack    (lane_alloc_ack),
      .lane_alloc_id     (lane_alloc_id),
      .pin_ways          (pin_ways),
      .fill_valid        (fill_valid),
      .fill_id           (fill_id),
      .fill_line         (fill_line),
      .fill_upgrade      (fill_upgrade),
      .fill_state        (fill_state),
      .fill_way          (fill_way),
      .fill_take         (fill_take),
      .fill_done         (fill_done),
      .fill_defer        (fill_defer),
      .fill_done_id      (fill_done_id),
      .fill_defer_id     (fill_defer_id),
      .fill_rd_en        (fill_rd_en),
      .fill_rd_id        (fill_rd_id),
      .fill_rd_beat      (fill_rd_beat),
      .fill_rd_data      (fill_rd_data),
      .wbb_alloc_valid   (wbb_alloc_valid),
      .wbb_alloc_line    (wbb_alloc_line),
      .wbb_full          (wbb_full),
      .wbb_data_valid    (wbb_data_valid),
      .wbb_data          (wbb_data),
      .drain_urgent      (drain_urgent),
      .drain_lost        (drain_lost),
      .load_blocked      (load_blocked),
      .load_starved      (load_starved),
      .maint_taken       (maint_taken),
      .maint_banks       (maint_banks),
      .maint_yield       (maint_yield),
      .maint_valid       (maint_valid),
      .maint_write       (maint_write),
      .maint_addr        (maint_addr),
      .maint_wdata       (maint_wdata),
      .copy0_rdata       (copy_rdata[0+:BANKS*XW]),
      .copy1_rdata       (copy_rdata[BANKS*XW+:BANKS*XW])
  );

  // Writeback buffer and writeback channel
  bsk_wbb u_wbb (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (wbb_alloc_valid),
      .alloc_line      (wbb_alloc_line),
      .data_valid      (wbb_data_valid),
      .data            (wbb_data),
      .full            (wbb_full),
      .wbb_line        (wbb_line),
      .wbb_pending     (wbb_pending),
      .wbb_unsent      (wbb_unsent),
      .s_cresp_valid   (s_cresp_valid),
      .s_cresp_op      (s_cresp_op),
      .s_cresp_id      (s_cresp_id),
      .answer_valid    (answer_valid),
      .answer_with_data(answer_with_data),
      .answer_id       (answer_id),
      .answer_line     (answer_line),
      .answer_data     (answer_data),
      .answer_done     (answer_done),
      .m_cwb_valid     (m_cwb_valid),
      .m_cwb_ready     (m_cwb_ready),
      .m_cwb_op        (m_cwb_op),
      .m_cwb_id        (m_cwb_id),
      .m_cwb_addr      (m_cwb_addr),
      .m_cwb_beat      (m_cwb_beat),
      .m_cwb_data      (m_cwb_data)
  );

  // Snoop unit
  bsk_snoop u_snoop (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_csnp_valid    (s_csnp_valid),
      .s_csnp_ready    (s_csnp_ready),
      .s_csnp_op       (s_csnp_op),
      .s_csnp_id       (s_csnp_id),
      .s_csnp_addr     (s_csnp_addr),
      .snoop_req       (snoop_req),
      .snoop_line      (snoop_line),
      .snoop_downgrade (snoop_downgrade),
      .snoop_ack       (snoop_ack),
      .snoop_hit       (snoop_hit),
      .snoop_dirty     (snoop_dirty),
      .snoop_data_valid(snoop_data_valid),
      .snoop_data      (snoop_data),
      .wbb_line        (wbb_line),
      .wbb_unsent      (wbb_unsent),
      .answer_valid    (answer_valid),
      .answer_with_data(answer_with_data),
      .answer_id       (answer_id),
      .answer_line     (answer_line),
      .answer_data     (answer_data),
      .answer_done     (answer_done),
      .resv_hold       (resv_hold),
      .resv_line       (resv_line)
  );

  // Drain lanes and atomic engine
  bsk_l1_lanes u_lanes (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_dr_req_valid   (s_dr_req_valid),
      .s_dr_req_line    (s_dr_req_line),
      .s_dr_req_slot    (s_dr_req_slot),
      .s_dr_grant_valid (s_dr_grant_valid),
      .s_dr_grant_way   (s_dr_grant_way),
      .s_dr_grant_error (s_dr_grant_error),
      .s_dr_wr_valid    (s_dr_wr_valid),
      .s_dr_wr_slot     (s_dr_wr_slot),
      .s_dr_wr_bank     (s_dr_wr_bank),
      .s_dr_wr_data     (s_dr_wr_data),
      .s_dr_wr_mask     (s_dr_wr_mask),
      .s_dr_wr_ready    (s_dr_wr_ready),
      .s_dr_release     (s_dr_release),
      .s_at_valid       (s_at_valid),
      .s_at_ready       (s_at_ready),
      .s_at_kind        (s_at_kind),
      .s_at_func        (s_at_func),
      .s_at_addr        (s_at_addr),
      .s_at_size        (s_at_size),
      .s_at_data        (s_at_data),
      .m_at_done_valid  (m_at_done_valid),
      .m_at_done_data   (m_at_done_data),
      .m_at_done_error  (m_at_done_error),
      .s_resv_set       (s_resv_set),
      .s_resv_line      (s_resv_line),
      .s_resv_clear     (s_resv_clear),
      .resv_hold        (resv_hold),
      .resv_line        (resv_line),
      .ev_valid         (m_ev_valid),
      .ev_line          (m_ev_line),
      .snoop_ack        (snoop_ack),
      .snoop_line       (snoop_line),
      .snoop_hit        (snoop_hit),
      .wake_valid       (m_wake_fill_valid),
      .wake_id          (m_wake_fill_mshr),
      .wake_error       (wake_error),
      .wake_own         (wake_own),
      .lane_req         (lane_req),
      .lane_line        (lane_line),
      .lane_res_valid   (lane_res_valid),
      .lane_res_code    (lane_res_code),
      .lane_res_way     (lane_res_way),
      .lane_res_id      (lane_res_id),
      .lane1_older      (lane1_older),
      .lane_waiting     (lane_waiting),
      .lane_wait_id     (lane_wait_id),
      .install_grant    (install_grant),
      .install_way      (install_way),
      .lock_valid       (lock_valid),
      .lock_set         (lock_set),
      .lock_way         (lock_way),
      .bank_wr_req      (bank_wr_req),
      .bank_rd_req      (bank_rd_req),
      .bank_sel         (bank_sel),
      .bank_addr        (bank_addr),
      .bank_wdata       (bank_wdata),
      .rmw_busy         (rmw_busy),
      .bank_wr_grant    (bank_wr_grant),
      .bank_rd_grant    (bank_rd_grant),
      .bank_rd_data     (bank_rd_data),
      .at_rd_req        (at_rd_req),
      .at_rd_bank       (at_rd_bank),
      .at_rd_addr       (at_rd_addr),
      .at_rd_grant      (at_rd_grant),
      .at_rd_data       (at_rd_data),
      .at_lane_locked   (at_lane_locked),
      .at_ucl_valid     (at_ucl_valid),
      .at_ucl_ready     (at_ucl_ready),
      .at_ucl_addr      (at_ucl_addr),
      .at_ucl_size      (at_ucl_size),
      .at_ucl_done_valid(at_ucl_done_valid),
      .at_ucl_done_data (at_ucl_done_data),
      .at_ucl_done_error(at_ucl_done_error)
  );

  // Bank arbiter and data copies
  // The atomic write must not wait behind loads, because snoops to the locked
  // line wait for it.
  wire drain_priority = drain_urgent || at_lane_locked;
  bsk_l1_banks u_banks (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_lp_s3_rd_valid(s_lp_s3_rd_valid),
      .s_lp_s3_set     (s_lp_s3_set),
      .s_lp_s3_way     (s_lp_s3_way),
      .s_lp_s3_bank    (s_lp_s3_bank),
      .s_lp_s3_grant   (s_lp_s3_grant),
      .s_lp_s4_data    (s_lp_s4_data),
      .touch_valid     (touch_valid),
      .sb_full         (sb_full),
      .drain_urgent    (drain_priority),
      .maint_valid     (maint_valid),
      .maint_banks     (maint_banks),
      .maint_yield     (maint_yield),
      .maint_taken     (maint_taken),
      .load_blocked    (load_blocked),
      .load_starved    (load_starved),
      .maint_write     (maint_write),
      .maint_addr      (maint_addr),
      .maint_wdata     (maint_wdata),
      .drain_lost      (drain_lost),
      .copy_rdata      (copy_rdata),
      .bank_wr_req     (bank_wr_req),
      .bank_rd_req     (bank_rd_req),
      .bank_sel        (bank_sel),
      .bank_addr       (bank_addr),
      .bank_wdata      (bank_wdata),
      .rmw_busy        (rmw_busy),
      .bank_wr_grant   (bank_wr_grant),
      .bank_rd_grant   (bank_rd_grant),
      .bank_rd_data    (bank_rd_data),
      .at_rd_req       (at_rd_req),
      .at_rd_bank      (at_rd_bank),
      .at_rd_addr      (at_rd_addr),
      .at_rd_grant     (at_rd_grant),
      .at_rd_data      (at_rd_data)
  );

endmodule
