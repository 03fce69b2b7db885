// Store-set forwarding predictor

`include "bsk_defines.vh"

module bsk_fwd_pred (
    input wire clk,
    input wire rst_n,

    // Dispatch
    // The alloc flags already include the accept and the slot valid.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                                     disp_fire,
    input wire [              `BSK_DISP_SLOTS-1:0] disp_valid,
    input wire [`BSK_DISP_SLOTS*`BSK_LQ_PTR_W-1:0] disp_lq_ptr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [              `BSK_DISP_SLOTS-1:0] disp_lq_alloc,
    input wire [              `BSK_DISP_SLOTS-1:0] disp_sq_alloc,
    input wire [    `BSK_DISP_SLOTS*`BSK_OP_W-1:0] disp_op,
    input wire [    `BSK_DISP_SLOTS*`BSK_PC_W-1:0] disp_pc,
    input wire [   `BSK_DISP_SLOTS*`BSK_SSN_W-1:0] disp_ssn,
    input wire [   `BSK_DISP_SLOTS*`BSK_SSN_W-1:0] disp_ssn_older,

    input wire [`BSK_SSN_W-1:0] ssn_complete,
    input wire                  mode_pred_off,
    input wire                  mode_pred_flush,

    // Rollback, commit and SSBF reset
    input wire                  rb_valid,
    input wire [`BSK_SSN_W-1:0] rb_ssn,
    input wire [`BSK_SSN_W-1:0] rb_old_ssn,
    input wire [`BSK_SSN_W-1:0] ssn_verify,
    input wire [           1:0] ld_commit_n,
    input wire                  ssbf_reset,

    // Prediction, two cycles after dispatch
    output wire [           `BSK_DISP_SLOTS-1:0] m_pred_valid,
    output wire [           `BSK_DISP_SLOTS-1:0] m_pred_hit,
    output wire [`BSK_DISP_SLOTS*`BSK_SSN_W-1:0] m_pred_ssn,

    // Wait marks for the load pipes
    input  wire [2*`BSK_LQ_IDX_W-1:0] s_mark_lq_idx,
    output wire [                1:0] m_mark,

    // Training from verify
    input wire                  s_train_valid,
    input wire [`BSK_PCH_W-1:0] s_train_pc,
    input wire [`BSK_SSN_W-1:0] s_train_ssn_older,
    input wire [`BSK_SSN_W-1:0] s_train_ssn
);

  localparam integer SSN = `BSK_SSN_W;
  localparam integer SLOTS = `BSK_DISP_SLOTS;
  localparam integer OPW = `BSK_OP_W;
  localparam integer PCW = `BSK_PC_W;
  localparam integer PCH = `BSK_PCH_W;
  localparam integer LD_W = `BSK_LDPRED_W;
  localparam integer ST_W = `BSK_STPRED_W;
  localparam integer SET_W = `BSK_SSID_W;
  localparam integer LD_N = 1 << LD_W;
  localparam integer ST_N = 1 << ST_W;
  localparam integer SET_N = 1 << SET_W;
  localparam integer LQI = `BSK_LQ_IDX_W;
  localparam integer LQP = `BSK_LQ_PTR_W;
  localparam integer LQ_N = `BSK_LQ_N;
  localparam integer SLOT_IDX_W = `BSK_SQ_IDX_W;
  localparam integer STAMP_IDX_W = SLOT_IDX_W + 1;
  localparam integer STAMP_N = 1 << STAMP_IDX_W;
  localparam integer CHECK_W = (SSN - STAMP_IDX_W < 4) ? SSN - STAMP_IDX_W : 4;
  localparam integer DECAY_W = `BSK_PRED_DECAY_W;
  localparam integer CONF_W = 2;
  localparam [CONF_W-1:0] CONF_MAX = {CONF_W{1'b1}};
  localparam [CONF_W-1:0] CONF_WAIT = `BSK_PRED_WAIT_MIN;

  // Load-PC valid bits and wait confidences
  reg [LD_N-1:0] load_valid_reg;
  reg [CONF_W-1:0] load_conf_reg[0:LD_N-1];

  // Store-PC valid bits
  reg [ST_N-1:0] store_valid_reg;

  // Last-store instances of each set
  reg [SET_N-1:0] young_valid_reg;
  reg [SSN-1:0] young_ssn_reg[0:SET_N-1];
  reg [SET_N-1:0] older_valid_reg;
  reg [SSN-1:0] older_ssn_reg[0:SET_N-1];

  // Store PC of each recent SSN
  reg [STAMP_N-1:0] stamp_valid_reg;
  reg [CHECK_W-1:0] stamp_check_reg[0:STAMP_N-1];
  reg [ST_W-1:0] stamp_pc_reg[0:STAMP_N-1];
  reg [STAMP_N-1:0] stamp_atomic_reg;

  // Wait marks by LQ entry
  reg [LQ_N-1:0] mark_reg;

  // XOR fold of a PC[16:1] hash
  function automatic [LD_W-1:0] load_index;
    input [PCH-1:0] pch;
    reg [PCH+LD_W-1:0] padded;
    integer chunk;
    begin
      padded = {{LD_W{1'b0}}, pch};
      load_index = {LD_W{1'b0}};
      for (chunk = 0; chunk < PCH; chunk = chunk + LD_W) begin
        load_index = load_index ^ padded[chunk+:LD_W];
      end
    end
  endfunction

  function automatic [ST_W-1:0] store_index;
    input [PCH-1:0] pch;
    reg [PCH+ST_W-1:0] padded;
    integer chunk;
    begin
      padded = {{ST_W{1'b0}}, pch};
      store_index = {ST_W{1'b0}};
      for (chunk = 0; chunk < PCH; chunk = chunk + ST_W) begin
        store_index = store_index ^ padded[chunk+:ST_W];
      end
    end
  endfunction

  function automatic [SET_W-1:0] new_set;
    input [PCH-1:0] pch;
    reg [PCH+SET_W-1:0] padded;
    integer chunk;
    begin
      padded  = {{SET_W{1'b0}}, pch};
      new_set = {SET_W{1'b0}};
      for (chunk = 0; chunk < PCH; chunk = chunk + SET_W) begin
        new_set = new_set ^ padded[chunk+:SET_W];
      end
    end
  endfunction

  // a is older than b, modulo 2^SSN
  function automatic older;
    input [SSN-1:0] a;
    input [SSN-1:0] b;
    reg [SSN-1:0] diff;
    begin
      diff  = b - a;
      older = (diff != {SSN{1'b0}}) && !diff[SSN-1];
    end
  endfunction

  // Stage A registers
  reg [SLOTS-1:0] a_load_reg;
  reg [SLOTS-1:0] a_entry_valid_reg;
  reg [SLOTS*CONF_W-1:0] a_conf_reg;
  reg [SLOTS*SSN-1:0] a_ssn_older_reg;
  reg [SLOTS-1:0] a_store_reg;
  reg [SLOTS-1:0] a_store_valid_reg;
  reg [SLOTS*SSN-1:0] a_store_ssn_reg;
  reg [SLOTS-1:0] a_lq_alloc_reg;
  reg [SLOTS*LQI-1:0] a_lq_idx_reg;
  wire [SLOTS*SET_W-1:0] a_load_set;
  wire [SLOTS*SET_W-1:0] a_store_set;
  wire [SLOTS-1:0] a_mark;

  // Stage B registers
  reg [SLOTS-1:0] pred_valid_reg;
  reg [SLOTS-1:0] pred_hit_reg;
  reg [SLOTS*SSN-1:0] pred_ssn_reg;

  // Training pipeline
  reg train_valid_reg;
  reg [PCH-1:0] train_pc_reg;
  reg [STAMP_IDX_W+CHECK_W-1:0] train_stamp_reg;
  reg train_younger_reg;
  reg merge_valid_reg;
  reg [LD_W-1:0] merge_load_idx_reg;
  reg [ST_W-1:0] merge_store_idx_reg;
  reg [SET_W-1:0] merge_new_set_reg;
  reg last_valid_reg;
  reg [LD_W-1:0] last_load_idx_reg;
  reg [ST_W-1:0] last_store_idx_reg;
  reg [SET_W-1:0] last_set_reg;

  // Look the stamping store up in the stamp table
  wire [STAMP_IDX_W-1:0] train_entry = train_stamp_reg[STAMP_IDX_W-1:0];
  wire train_hit = train_valid_reg && !train_younger_reg && stamp_valid_reg[train_entry] &&
      stamp_check_reg[train_entry] == train_stamp_reg[STAMP_IDX_W+:CHECK_W] &&
      !stamp_atomic_reg[train_entry];
  wire [LD_W-1:0] train_load_idx = load_index(train_pc_reg);
  wire [ST_W-1:0] train_store_idx = stamp_pc_reg[train_entry];

  // Merge the two sets
  wire [SET_W-1:0] merge_load_ram;
  wire [SET_W-1:0] merge_store_ram;
  wire merge_load_valid = load_valid_reg[merge_load_idx_reg];
  wire merge_store_valid = store_valid_reg[merge_store_idx_reg];
  wire [SET_W-1:0] merge_load_set =
      (last_valid_reg && last_load_idx_reg == merge_load_idx_reg) ? last_set_reg : merge_load_ram;
  wire [SET_W-1:0] merge_store_set =
      (last_valid_reg && last_store_idx_reg == merge_store_idx_reg) ? last_set_reg :
      merge_store_ram;
  reg [SET_W-1:0] merge_set;

  always @(*) begin
    case ({
      merge_load_valid, merge_store_valid
    })
      2'b10:   merge_set = merge_load_set;
      2'b01:   merge_set = merge_store_set;
      2'b11:   merge_set = (merge_store_set < merge_load_set) ? merge_store_set : merge_load_set;
      default: merge_set = merge_new_set_reg;
    endcase
  end

  wire merge_write = merge_valid_reg && !mode_pred_flush;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [OPW-1:0] op = disp_op[slot*OPW+:OPW];
      wire [PCH-1:0] pch = disp_pc[slot*PCW+1+:PCH];
      wire is_load = disp_lq_alloc[slot] && (op == `BSK_OP_LOAD || op == `BSK_OP_LR);
      wire is_store = disp_sq_alloc[slot] && (op == `BSK_OP_STORE);
      wire [LD_W-1:0] ld_idx = load_index(pch);
      wire [ST_W-1:0] st_idx = store_index(pch);

      // Read this slot's copies of both set-id RAMs
      bsk_ram_1r1w #(
          .DEPTH(LD_N),
          .WIDTH(SET_W)
      ) u_load_sets (
          .clk    (clk),
          .rd_en  (is_load),
          .rd_addr(ld_idx),
          .rd_data(a_load_set[slot*SET_W+:SET_W]),
          .wr_en  (merge_write),
          .wr_addr(merge_load_idx_reg),
          .wr_data(merge_set)
      );

      bsk_ram_1r1w #(
          .DEPTH(ST_N),
          .WIDTH(SET_W)
      ) u_store_sets (
          .clk    (clk),
          .rd_en  (is_store),
          .rd_addr(st_idx),
          .rd_data(a_store_set[slot*SET_W+:SET_W]),
          .wr_en  (merge_write),
          .wr_addr(merge_store_idx_reg),
          .wr_data(merge_set)
      );

      // Register the slot and its PC entries
      always @(posedge clk) begin
        if (!rst_n) begin
          a_load_reg[slot]     <= 1'b0;
          a_store_reg[slot]    <= 1'b0;
          a_lq_alloc_reg[slot] <= 1'b0;
        end else begin
          a_load_reg[slot]     <= is_load;
          a_store_reg[slot]    <= is_store;
          a_lq_alloc_reg[slot] <= disp_lq_alloc[slot];
        end
      end

      always @(posedge clk) begin
        a_entry_valid_reg[slot]         <= load_valid_reg[ld_idx] && !mode_pred_flush;
        a_conf_reg[slot*CONF_W+:CONF_W] <= load_conf_reg[ld_idx];
        a_store_valid_reg[slot]         <= store_valid_reg[st_idx] && !mode_pred_flush;
        a_ssn_older_reg[slot*SSN+:SSN]  <= disp_ssn_older[slot*SSN+:SSN];
        a_store_ssn_reg[slot*SSN+:SSN]  <= disp_ssn[slot*SSN+:SSN];
        a_lq_idx_reg[slot*LQI+:LQI]     <= disp_lq_ptr[slot*LQP+:LQI];
      end

      // Find the youngest older store of the set in this group
      wire [SET_W-1:0] set = a_load_set[slot*SET_W+:SET_W];
      reg bypass_hit;
      reg [SSN-1:0] bypass_ssn;
      integer earlier;
      always @* begin
        bypass_hit = 1'b0;
        bypass_ssn = {SSN{1'b0}};
        for (earlier = 0; earlier < slot; earlier = earlier + 1) begin
          if (a_store_reg[earlier] && a_store_valid_reg[earlier] &&
              a_store_set[earlier*SET_W+:SET_W] == set) begin
            bypass_hit = 1'b1;
            bypass_ssn = a_store_ssn_reg[earlier*SSN+:SSN];
          end
        end
      end

      // Pick the youngest instance in the window
      wire [SSN-1:0] ssn_older = a_ssn_older_reg[slot*SSN+:SSN];
      wire [SSN-1:0] young_ssn = young_ssn_reg[set];
      wire [SSN-1:0] older_ssn = older_ssn_reg[set];
      wire bypass_fits = bypass_hit && older(
          ssn_complete, bypass_ssn
      ) && !older(
          ssn_older, bypass_ssn
      );
      wire young_fits = young_valid_reg[set] && older(
          ssn_complete, young_ssn
      ) && !older(
          ssn_older, young_ssn
      );
      wire older_fits = older_valid_reg[set] && older(
          ssn_complete, older_ssn
      ) && !older(
          ssn_older, older_ssn
      );
      wire store_known = bypass_hit || young_valid_reg[set] || older_valid_reg[set];
      wire waiting = a_conf_reg[slot*CONF_W+:CONF_W] >= CONF_WAIT;

      // Fall back to the youngest older store when the set has lost its instances
      // A rollback can squash both instances of a set, and the load would then read the L1
      // ahead of the older store it collided with.
      wire fallback = !store_known && waiting && older(ssn_complete, ssn_older);
      wire in_window = bypass_fits || young_fits || older_fits || fallback;
      wire [SSN-1:0] candidate = bypass_fits ? bypass_ssn : young_fits ? young_ssn :
          older_fits ? older_ssn : ssn_older;
      wire hit = a_load_reg[slot] && a_entry_valid_reg[slot] && in_window && !mode_pred_off;
      assign a_mark[slot] = hit && waiting;

      // Register the prediction
      always @(posedge clk) begin
        if (!rst_n) begin
          pred_valid_reg[slot] <= 1'b0;
          pred_hit_reg[slot]   <= 1'b0;
        end else begin
          pred_valid_reg[slot] <= a_load_reg[slot];
          pred_hit_reg[slot]   <= hit;
        end
      end

      always @(posedge clk) begin
        pred_ssn_reg[slot*SSN+:SSN] <= hit ? candidate : {SSN{1'b0}};
      end
    end
  endgenerate

  // Read the training copies
  bsk_ram_1r1w #(
      .DEPTH(LD_N),
      .WIDTH(SET_W)
  ) u_train_load_sets (
      .clk    (clk),
      .rd_en  (train_hit),
      .rd_addr(train_load_idx),
      .rd_data(merge_load_ram),
      .wr_en  (merge_write),
      .wr_addr(merge_load_idx_reg),
      .wr_data(merge_set)
  );

  bsk_ram_1r1w #(
      .DEPTH(ST_N),
      .WIDTH(SET_W)
  ) u_train_store_sets (
      .clk    (clk),
      .rd_en  (train_hit),
      .rd_addr(train_store_idx),
      .rd_data(merge_store_ram),
      .wr_en  (merge_write),
      .wr_addr(merge_store_idx_reg),
      .wr_data(merge_set)
  );

  // Register the training request
  always @(posedge clk) begin
    if (!rst_n) begin
      train_valid_reg <= 1'b0;
      merge_valid_reg <= 1'b0;
      last_valid_reg  <= 1'b0;
    end else begin
      train_valid_reg <= s_train_valid;
      merge_valid_reg <= train_hit && !mode_pred_flush;
      last_valid_reg  <= merge_write;
    end
  end

  always @(posedge clk) begin
    if (s_train_valid) begin
      train_pc_reg      <= s_train_pc;
      train_stamp_reg   <= s_train_ssn[STAMP_IDX_W+CHECK_W-1:0];
      train_younger_reg <= older(s_train_ssn_older, s_train_ssn);
    end
  end

  always @(posedge clk) begin
    if (train_hit) begin
      merge_load_idx_reg  <= train_load_idx;
      merge_store_idx_reg <= train_store_idx;
      merge_new_set_reg   <= new_set(train_pc_reg);
    end
  end

  // Keep the last write for a request right behind it
  always @(posedge clk) begin
    if (merge_write) begin
      last_load_idx_reg  <= merge_load_idx_reg;
      last_store_idx_reg <= merge_store_idx_reg;
      last_set_reg       <= merge_set;
    end
  end

  // Count committed loads for the decay
  reg [DECAY_W-1:0] decay_count_reg;
  reg decay_tick_reg;
  wire [DECAY_W:0] decay_sum = {1'b0, decay_count_reg} + {{(DECAY_W - 1) {1'b0}}, ld_commit_n};

  always @(posedge clk) begin
    if (!rst_n || mode_pred_flush) begin
      decay_count_reg <= {DECAY_W{1'b0}};
      decay_tick_reg  <= 1'b0;
    end else begin
      decay_count_reg <= decay_sum[DECAY_W-1:0];
      decay_tick_reg  <= decay_sum[DECAY_W];
    end
  end

  // Write the load-PC valid bits and confidences
  always @(posedge clk) begin
    if (!rst_n || mode_pred_flush) begin
      load_valid_reg <= {LD_N{1'b0}};
    end else if (merge_valid_reg) begin
      load_valid_reg[merge_load_idx_reg] <= 1'b1;
    end
  end

  integer entry;
  always @(posedge clk) begin
    for (entry = 0; entry < LD_N; entry = entry + 1) begin
      if (!rst_n || mode_pred_flush) begin
        load_conf_reg[entry] <= {CONF_W{1'b0}};
      end else if (merge_valid_reg && merge_load_idx_reg == entry[LD_W-1:0]) begin
        load_conf_reg[entry] <= CONF_MAX;
      end else if (decay_tick_reg && load_conf_reg[entry] != {CONF_W{1'b0}}) begin
        load_conf_reg[entry] <= load_conf_reg[entry] - 1'b1;
      end
    end
  end

  // Write the store-PC valid bits
  always @(posedge clk) begin
    if (!rst_n || mode_pred_flush) begin
      store_valid_reg <= {ST_N{1'b0}};
    end else if (merge_valid_reg) begin
      store_valid_reg[merge_store_idx_reg] <= 1'b1;
    end
  end

  // Register the rollback range
  // Committed stores are not squashed, so the range starts above ssn_verify.
  reg rb_pending_reg;
  reg [SLOT_IDX_W-1:0] rb_first_reg;
  reg [SLOT_IDX_W:0] rb_span_reg;
  wire [SSN-1:0] rb_base = older(rb_ssn, ssn_verify) ? ssn_verify : rb_ssn;
  // Keep the low bits of the span only, because a rollback squashes at most one SQ of stores.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SSN-1:0] rb_span = rb_old_ssn - rb_base;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_pending_reg <= 1'b0;
    end else begin
      rb_pending_reg <= rb_valid;
    end
  end

  always @(posedge clk) begin
    if (rb_valid) begin
      rb_first_reg <= rb_base[SLOT_IDX_W-1:0] + 1'b1;
      rb_span_reg  <= rb_span[SLOT_IDX_W:0];
    end
  end

  // Write the last-store table in slot order
  genvar set_entry;
  generate
    for (set_entry = 0; set_entry < SET_N; set_entry = set_entry + 1) begin : g_set
      wire [SLOT_IDX_W-1:0] young_distance =
          young_ssn_reg[set_entry][SLOT_IDX_W-1:0] - rb_first_reg;
      wire [SLOT_IDX_W-1:0] older_distance =
          older_ssn_reg[set_entry][SLOT_IDX_W-1:0] - rb_first_reg;
      wire young_squashed = rb_pending_reg && ({1'b0, young_distance} < rb_span_reg);
      wire older_squashed = rb_pending_reg && ({1'b0, older_distance} < rb_span_reg);
      reg young_valid;
      reg older_valid;
      reg [SSN-1:0] young_ssn;
      reg [SSN-1:0] older_ssn;
      integer store_slot;

      always @* begin
        young_valid = young_valid_reg[set_entry] && !young_squashed;
        older_valid = older_valid_reg[set_entry] && !older_squashed;
        young_ssn   = young_ssn_reg[set_entry];
        older_ssn   = older_ssn_reg[set_entry];
        for (store_slot = 0; store_slot < SLOTS; store_slot = store_slot + 1) begin
          if (a_store_reg[store_slot] && a_store_valid_reg[store_slot] &&
              a_store_set[store_slot*SET_W+:SET_W] == set_entry) begin
            older_valid = young_valid;
            older_ssn   = young_ssn;
            young_valid = 1'b1;
            young_ssn   = a_store_ssn_reg[store_slot*SSN+:SSN];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n || mode_pred_flush || ssbf_reset) begin
          young_valid_reg[set_entry] <= 1'b0;
          older_valid_reg[set_entry] <= 1'b0;
        end else begin
          young_valid_reg[set_entry] <= young_valid;
          older_valid_reg[set_entry] <= older_valid;
        end
      end

      always @(posedge clk) begin
        young_ssn_reg[set_entry] <= young_ssn;
        older_ssn_reg[set_entry] <= older_ssn;
      end
    end
  endgenerate

  // Write the wait marks of the group
  integer mark_slot;
  always @(posedge clk) begin
    if (!rst_n || mode_pred_flush) begin
      mark_reg <= {LQ_N{1'b0}};
    end else begin
      for (mark_slot = 0; mark_slot < SLOTS; mark_slot = mark_slot + 1) begin
        if (a_lq_alloc_reg[mark_slot]) begin
          mark_reg[a_lq_idx_reg[mark_slot*LQI+:LQI]] <= a_mark[mark_slot];
        end
      end
    end
  end

  assign m_mark[0] = mark_reg[s_mark_lq_idx[0+:LQI]];
  assign m_mark[1] = mark_reg[s_mark_lq_idx[LQI+:LQI]];

  // Write the stamp table at dispatch for every SQ operation
  // The flush clears the table before the group of its own cycle is written,
  // because that group lies after the flush.
  integer sq_slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      stamp_valid_reg <= {STAMP_N{1'b0}};
    end else begin
      if (mode_pred_flush) begin
        stamp_valid_reg <= {STAMP_N{1'b0}};
      end
      for (sq_slot = 0; sq_slot < SLOTS; sq_slot = sq_slot + 1) begin
        if (disp_sq_alloc[sq_slot]) begin
          stamp_valid_reg[disp_ssn[sq_slot*SSN+:STAMP_IDX_W]] <= 1'b1;
        end
      end
    end
  end

  integer fill_slot;
  always @(posedge clk) begin
    for (fill_slot = 0; fill_slot < SLOTS; fill_slot = fill_slot + 1) begin
      if (disp_sq_alloc[fill_slot]) begin
        stamp_check_reg[disp_ssn[fill_slot*SSN+:STAMP_IDX_W]] <=
            disp_ssn[fill_slot*SSN+STAMP_IDX_W+:CHECK_W];
        stamp_pc_reg[disp_ssn[fill_slot*SSN+:STAMP_IDX_W]] <= store_index(
            disp_pc[fill_slot*PCW+1+:PCH]
        );
        stamp_atomic_reg[disp_ssn[fill_slot*SSN+:STAMP_IDX_W]] <=
            disp_op[fill_slot*OPW+:OPW] == `BSK_OP_SC || disp_op[fill_slot*OPW+:OPW] == `BSK_OP_AMO;
      end
    end
  end

  assign m_pred_valid = pred_valid_reg;
  assign m_pred_hit   = pred_hit_reg;
  assign m_pred_ssn   = pred_ssn_reg;

endmodule
