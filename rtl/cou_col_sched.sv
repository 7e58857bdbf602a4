// =============================================================================
// cou_col_sched.sv : FR-FCFS column scheduler of one pseudo-channel
// =============================================================================

module cou_col_sched
  import cou_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input sched_cfg_t i_cfg,

    // Admission
    input logic i_adm_valid,
    input adm_t i_adm,

    // Entry release, credits back to the QoS arbiter
    output logic                    o_rd_retire_valid,
    output req_id_t                 o_rd_retire_src,
    output logic                    o_wr_retire_valid,
    output req_id_t                 o_wr_retire_src,
    output logic    [NUM_BANKS-1:0] o_bank_pending,

    // Banks wanted by the row path or refresh, and banks closed to columns
    input logic [NUM_BANKS-1:0] i_bank_need,
    input logic [NUM_BANKS-1:0] i_bank_block,

    // Bank state and readiness from the tracker
    input logic [ NUM_BANKS-1:0]                i_bank_open,
    input row_t [ NUM_BANKS-1:0]                i_bank_row,
    input logic [NUM_PHASES-1:0][NUM_BANKS-1:0] i_ready_act,
    input logic [NUM_PHASES-1:0][NUM_BANKS-1:0] i_ready_pre,
    input logic [NUM_PHASES-1:0][NUM_BANKS-1:0] i_ready_rd,
    input logic [NUM_PHASES-1:0][NUM_BANKS-1:0] i_ready_wr,

    // Command offers
    output col_cmd_t o_col_cmd,
    input  logic     i_col_grant,
    output row_cmd_t o_row_cmd,
    input  logic     i_row_grant,

    // A queued request has a hit or a row command to serve
    output logic o_work,

    // Read-modify-write read data merged and ready
    input logic     i_rmw_done_valid,
    input rmw_idx_t i_rmw_done_idx
);

  // ===========================================================================
  // Local parameters and types
  // ===========================================================================
  localparam int BATCH_CYCLES = 8;
  localparam int BATCH_W = 4;
  localparam int RMW_HOLD_CYCLES = 16;
  localparam int PASS_AGE = 128;

  typedef enum logic {
    DIR_READ  = 1'b0,
    DIR_WRITE = 1'b1
  } dir_e;

  // ===========================================================================
  // Signals
  // ===========================================================================
  // Configuration
  logic       [     AGE_W-1:0]                 age_cap_r;
  logic       [  HITCAP_W-1:0]                 hit_cap_r;

  // Banks opened
  logic       [ NUM_BANKS-1:0]                 open_last_r;
  logic       [ NUM_BANKS-1:0]                 bank_opened;
  row_t                                        opened_row;

  // Admission stage
  logic                                        adm_column;
  logic                                        adm_valid_r;
  adm_t                                        adm_r;
  logic                                        rd_alloc;
  logic                                        wr_alloc;

  // Read queue
  logic       [RD_ENTRIES-1:0]                 rd_match;
  logic                                        rd_full;
  logic       [RD_ENTRIES-1:0]                 rd_valid;
  bank_t      [RD_ENTRIES-1:0]                 rd_bank;
  row_t       [RD_ENTRIES-1:0]                 rd_row;
  col_t       [RD_ENTRIES-1:0]                 rd_col;
  req_id_t    [RD_ENTRIES-1:0]                 rd_src;
  rb_slot_t   [RD_ENTRIES-1:0]                 rd_slot;
  probe_t     [RD_ENTRIES-1:0]                 rd_probe;
  logic       [RD_ENTRIES-1:0]                 rd_hit;
  logic       [RD_ENTRIES-1:0]                 rd_elig;
  logic       [RD_ENTRIES-1:0]                 rd_live_hit;
  logic       [RD_ENTRIES-1:0]                 rd_first_hit;
  logic       [RD_ENTRIES-1:0]                 rd_first;
  logic       [RD_ENTRIES-1:0][RD_ENTRIES-1:0] rd_older;
  logic       [RD_ENTRIES-1:0]                 rd_urgent;
  logic       [RD_ENTRIES-1:0]                 rd_aged;
  logic       [WR_ENTRIES-1:0]                 rd_wait_on_wr;
  logic       [ NUM_BANKS-1:0]                 rd_bank_valid;

  // Write queue
  logic       [WR_ENTRIES-1:0]                 wr_match;
  logic                                        wr_full;
  logic       [  WR_ENTRY_W:0]                 wr_count;
  logic       [WR_ENTRIES-1:0]                 wr_valid;
  bank_t      [WR_ENTRIES-1:0]                 wr_bank;
  row_t       [WR_ENTRIES-1:0]                 wr_row;
  col_t       [WR_ENTRIES-1:0]                 wr_col;
  req_id_t    [WR_ENTRIES-1:0]                 wr_src;
  wb_slot_t   [WR_ENTRIES-1:0]                 wr_slot;
  word_mask_t [WR_ENTRIES-1:0]                 wr_word_en;
  probe_t     [WR_ENTRIES-1:0]                 wr_probe;
  logic       [WR_ENTRIES-1:0]                 wr_rmw_read;
  logic       [WR_ENTRIES-1:0]                 wr_merge;
  rmw_idx_t   [WR_ENTRIES-1:0]                 wr_rmw_idx;
  logic       [WR_ENTRIES-1:0]                 wr_hit;
  logic       [WR_ENTRIES-1:0]                 wr_elig;
  logic       [WR_ENTRIES-1:0]                 wr_live_hit;
  logic       [WR_ENTRIES-1:0]                 wr_first_hit;
  logic       [WR_ENTRIES-1:0]                 wr_first;
  logic       [WR_ENTRIES-1:0][WR_ENTRIES-1:0] wr_older;
  logic       [WR_ENTRIES-1:0]                 wr_urgent;
  logic       [WR_ENTRIES-1:0]                 wr_aged;
  logic       [ NUM_BANKS-1:0]                 wr_bank_valid;

  // Merge index pool
  logic                                        rmw_free_any;
  rmw_idx_t                                    rmw_free_idx;
  logic                                        merge_valid;
  wr_entry_t                                   merge_entry;

  // Bank state and stage 1
  logic       [ NUM_BANKS-1:0]                 need_r;
  logic       [ NUM_BANKS-1:0]                 block_r;
  logic       [ NUM_BANKS-1:0]                 bank_closing;
  logic       [ NUM_BANKS-1:0]                 settled;
  logic       [ NUM_BANKS-1:0][RD_ENTRIES-1:0] rd_in_bank;
  logic       [ NUM_BANKS-1:0][WR_ENTRIES-1:0] wr_in_bank;
  logic       [RD_ENTRIES-1:0]                 rd_pick_r;
  logic       [WR_ENTRIES-1:0]                 wr_pick_r;
  logic       [RD_ENTRIES-1:0]                 act_rd_r;
  logic       [WR_ENTRIES-1:0]                 act_wr_r;
  logic       [ NUM_BANKS-1:0]                 row_req_r;
  logic       [ NUM_BANKS-1:0]                 row_act_r;
  logic       [ NUM_BANKS-1:0]                 row_need_r;
  logic       [ NUM_BANKS-1:0]                 ahead_r;
  logic                                        rd_issuable_r;
  logic                                        wr_issuable_r;
  logic                                        rd_urgent_r;
  logic                                        wr_urgent_r;

  // Direction
  dir_e                                        dir_r;
  dir_e                                        dir_now;
  logic       [   BATCH_W-1:0]                 batch_r;
  logic                                        drain_r;
  logic                                        served_r;
  logic                                        rd_pref;
  logic                                        wr_pref;
  logic                                        batch_done;

  // Stage 2
  logic       [ NUM_BANKS-1:0]                 ready_act_any;
  logic       [ NUM_BANKS-1:0]                 ready_pre_any;
  logic       [ NUM_BANKS-1:0]                 ready_rd_any;
  logic       [ NUM_BANKS-1:0]                 ready_wr_any;
  logic       [ NUM_BANKS-1:0]                 col_bank_free;
  logic       [RD_ENTRIES-1:0][ NUM_BANKS-1:0] rd_bank_oh;
  logic       [WR_ENTRIES-1:0][ NUM_BANKS-1:0] wr_bank_oh;
  logic       [RD_ENTRIES-1:0]                 rd_sel;
  logic       [WR_ENTRIES-1:0]                 wr_sel;
  logic                                        col_new_valid;
  col_cmd_t                                    col_new;
  logic                                        col_new_rmw;
  wr_entry_t                                   wr_sel_idx;

  // Offers and grants
  col_cmd_t                                    col_offer_r;
  logic                                        off_write_r;
  logic                                        off_rmw_r;
  logic       [RD_ENTRIES-1:0]                 off_rd_oh_r;
  logic       [WR_ENTRIES-1:0]                 off_wr_oh_r;
  wr_entry_t                                   off_wr_idx_r;
  row_cmd_t                                    row_offer;
  logic                                        col_granted;
  logic                                        row_granted;
  logic       [RD_ENTRIES-1:0]                 rd_issue;
  logic       [WR_ENTRIES-1:0]                 wr_issue;
  logic       [WR_ENTRIES-1:0]                 rmw_issue;

  // Retire
  logic                                        rd_retire_r;
  req_id_t                                     rd_retire_src_r;
  logic                                        wr_retire_r;
  req_id_t                                     wr_retire_src_r;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // The caps are registered here because they feed the deep stage 1 logic.
  // A change takes effect one cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_cap_r <= '0;
      hit_cap_r <= '0;
    end else begin
      age_cap_r <= i_cfg.wr_age_cap;
      hit_cap_r <= i_cfg.hit_cap;
    end
  end

  // ===========================================================================
  // Banks opened
  // ===========================================================================
  // A queued hit flag changes only when its bank opens or closes. One row
  // command issues per cycle, so at most one bank opens, and each entry
  // compares its row with that bank's row instead of selecting its own
  // bank's row. The copy of the open vector is a delay of the input and
  // needs no reset.
  always_ff @(posedge i_clk) begin
    open_last_r <= i_bank_open;
  end

  always_comb begin
    bank_opened = i_bank_open & ~open_last_r;
    opened_row  = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      opened_row = opened_row | (i_bank_row[b] & {ROW_W{bank_opened[b]}});
    end
  end

  // ===========================================================================
  // Admission stage
  // ===========================================================================
  // The admitted request is registered before it is compared with the
  // queues, so the block compare starts from flops. Row requests go to the
  // row command generator and are not taken here.
  assign adm_column = i_adm_valid && !i_adm.req.row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_valid_r <= 1'b0;
    end else begin
      adm_valid_r <= adm_column;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adm_column) begin
      adm_r <= i_adm;
    end
  end

  assign rd_alloc = adm_valid_r && !adm_r.req.write;
  assign wr_alloc = adm_valid_r && adm_r.req.write;

  // ===========================================================================
  // Entry queues
  // ===========================================================================
  cou_col_sched_rdq #(
      .PASS_AGE(PASS_AGE)
  ) u_rdq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_age_cap    (age_cap_r),
      .i_alloc_valid(rd_alloc),
      .i_adm        (adm_r),
      .o_full       (rd_full),
      .o_match      (rd_match),
      .i_wr_match   (wr_match),
      .i_issue      (rd_issue),
      .i_wr_issue   (wr_issue),
      .i_offered    (off_rd_oh_r),
      .i_bank_open  (i_bank_open),
      .i_bank_row   (i_bank_row),
      .i_bank_opened(bank_opened),
      .i_opened_row (opened_row),
      .o_valid      (rd_valid),
      .o_bank       (rd_bank),
      .o_row        (rd_row),
      .o_col        (rd_col),
      .o_src        (rd_src),
      .o_slot       (rd_slot),
      .o_probe      (rd_probe),
      .o_hit        (rd_hit),
      .o_elig       (rd_elig),
      .o_live_hit   (rd_live_hit),
      .o_first_hit  (rd_first_hit),
      .o_first      (rd_first),
      .o_older      (rd_older),
      .o_urgent     (rd_urgent),
      .o_aged       (rd_aged),
      .o_wait_on_wr (rd_wait_on_wr),
      .o_bank_valid (rd_bank_valid)
  );

  cou_col_sched_wrq #(
      .PASS_AGE(PASS_AGE)
  ) u_wrq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_age_cap      (age_cap_r),
      .i_alloc_valid  (wr_alloc),
      .i_adm          (adm_r),
      .o_full         (wr_full),
      .o_count        (wr_count),
      .o_match        (wr_match),
      .i_rd_match     (rd_match),
      .i_issue        (wr_issue),
      .i_rmw_issue    (rmw_issue),
      .i_rmw_idx      (col_offer_r.rtag.rmw),
      .i_rd_issue     (rd_issue),
      .i_offered      (off_wr_oh_r),
      .i_rmw_avail    (rmw_free_any),
      .i_merge_valid  (merge_valid),
      .i_merge_entry  (merge_entry),
      .i_bank_open    (i_bank_open),
      .i_bank_row     (i_bank_row),
      .i_bank_opened  (bank_opened),
      .i_opened_row   (opened_row),
      .i_bank_need    (bank_closing),
      .i_rd_wait_on_wr(rd_wait_on_wr),
      .o_valid        (wr_valid),
      .o_bank         (wr_bank),
      .o_row          (wr_row),
      .o_col          (wr_col),
      .o_src          (wr_src),
      .o_slot         (wr_slot),
      .o_word_en      (wr_word_en),
      .o_probe        (wr_probe),
      .o_rmw_read     (wr_rmw_read),
      .o_merge        (wr_merge),
      .o_rmw_idx      (wr_rmw_idx),
      .o_hit          (wr_hit),
      .o_elig         (wr_elig),
      .o_live_hit     (wr_live_hit),
      .o_first_hit    (wr_first_hit),
      .o_first        (wr_first),
      .o_older        (wr_older),
      .o_urgent       (wr_urgent),
      .o_aged         (wr_aged),
      .o_bank_valid   (wr_bank_valid)
  );

  cou_col_sched_rmw #(
      .HOLD_CYCLES(RMW_HOLD_CYCLES)
  ) u_rmw (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc_valid  (|rmw_issue),
      .i_alloc_idx    (col_offer_r.rtag.rmw),
      .i_alloc_entry  (off_wr_idx_r),
      .i_done_valid   (i_rmw_done_valid),
      .i_done_idx     (i_rmw_done_idx),
      .i_release_valid((|wr_issue) && col_offer_r.wtag.merge),
      .i_release_idx  (col_offer_r.wtag.rmw),
      .i_reserve_valid(col_offer_r.valid && off_rmw_r),
      .i_reserve_idx  (col_offer_r.rtag.rmw),
      .o_free_any     (rmw_free_any),
      .o_free_idx     (rmw_free_idx),
      .o_done_valid   (merge_valid),
      .o_done_entry   (merge_entry)
  );

  // ===========================================================================
  // Bank state and stage 1
  // ===========================================================================
  cou_col_sched_bank u_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_hit_cap     (hit_cap_r),
      .i_bank_open   (i_bank_open),
      .i_bank_need   (i_bank_need),
      .i_bank_block  (i_bank_block),
      .i_dir_write   (dir_r == DIR_WRITE),
      .i_col_granted (col_granted),
      .i_col_bank    (col_offer_r.bank),
      .i_col_write   (off_write_r),
      .i_row_granted (row_granted),
      .i_row_bank    (row_offer.bank),
      .i_rd_bank     (rd_bank),
      .i_rd_hit      (rd_hit),
      .i_rd_elig     (rd_elig),
      .i_rd_live_hit (rd_live_hit),
      .i_rd_first_hit(rd_first_hit),
      .i_rd_first    (rd_first),
      .i_rd_urgent   (rd_urgent),
      .i_rd_aged     (rd_aged),
      .i_wr_bank     (wr_bank),
      .i_wr_hit      (wr_hit),
      .i_wr_elig     (wr_elig),
      .i_wr_live_hit (wr_live_hit),
      .i_wr_first_hit(wr_first_hit),
      .i_wr_first    (wr_first),
      .i_wr_urgent   (wr_urgent),
      .i_wr_aged     (wr_aged),
      .o_rd_in_bank  (rd_in_bank),
      .o_wr_in_bank  (wr_in_bank),
      .o_need        (need_r),
      .o_block       (block_r),
      .o_settled     (settled),
      .o_rd_pick     (rd_pick_r),
      .o_wr_pick     (wr_pick_r),
      .o_act_rd      (act_rd_r),
      .o_act_wr      (act_wr_r),
      .o_row_req     (row_req_r),
      .o_row_act     (row_act_r),
      .o_row_need    (row_need_r),
      .o_ahead       (ahead_r),
      .o_rd_issuable (rd_issuable_r),
      .o_wr_issuable (wr_issuable_r),
      .o_rd_urgent   (rd_urgent_r),
      .o_wr_urgent   (wr_urgent_r)
  );

  // ===========================================================================
  // Direction
  // ===========================================================================
  // Writes drain from the high watermark down to the low one and whenever an
  // urgent write is eligible. An urgent read overrides the drain. A direction
  // is kept until it has issued once and for BATCH_CYCLES after that before
  // a preference can turn it, unless it has nothing left to issue.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= 1'b0;
    end else if (wr_count >= (WR_ENTRY_W + 1)'(i_cfg.wr_high)) begin
      drain_r <= 1'b1;
    end else if (wr_count <= (WR_ENTRY_W + 1)'(i_cfg.wr_low)) begin
      drain_r <= 1'b0;
    end
  end

  // With both directions urgent the batches alternate. A batch is counted
  // from its first command, because the write-to-read turn alone can outlast
  // BATCH_CYCLES, and a write batch that first has to open its rows would
  // otherwise end after a single write.
  assign wr_pref    = wr_urgent_r || (drain_r && !rd_urgent_r);
  assign rd_pref    = rd_urgent_r || !(drain_r || wr_urgent_r);
  assign batch_done = (batch_r == BATCH_W'(BATCH_CYCLES)) && served_r;

  always_comb begin
    dir_now = dir_r;
    if (dir_r == DIR_READ) begin
      if (wr_issuable_r && ((wr_pref && batch_done) || !rd_issuable_r)) begin
        dir_now = DIR_WRITE;
      end
    end else begin
      if (rd_issuable_r && ((rd_pref && batch_done) || !wr_issuable_r)) begin
        dir_now = DIR_READ;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dir_r    <= DIR_READ;
      batch_r  <= '0;
      served_r <= 1'b0;
    end else begin
      dir_r <= dir_now;
      if (dir_now != dir_r) begin
        batch_r  <= '0;
        served_r <= 1'b0;
      end else begin
        if (served_r && (batch_r != BATCH_W'(BATCH_CYCLES))) begin
          batch_r <= batch_r + BATCH_W'(1);
        end
        if (col_granted && (off_write_r == (dir_r == DIR_WRITE))) begin
          served_r <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: pick across banks among ready candidates
  // ===========================================================================
  // A needed bank keeps serving its hits and a blocked bank takes none
  assign bank_closing = need_r | block_r;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      ready_act_any[b] = |{i_ready_act[1][b], i_ready_act[0][b]};
      ready_pre_any[b] = |{i_ready_pre[1][b], i_ready_pre[0][b]};
      ready_rd_any[b] = |{i_ready_rd[1][b], i_ready_rd[0][b]};
      ready_wr_any[b] = |{i_ready_wr[1][b], i_ready_wr[0][b]};
      col_bank_free[b] = settled[b] && !block_r[b]
                       && !(row_offer.valid && (row_offer.bank == bank_t'(b)));
      for (int e = 0; e < RD_ENTRIES; e++) begin
        rd_bank_oh[e][b] = rd_in_bank[b][e];
      end
      for (int j = 0; j < WR_ENTRIES; j++) begin
        wr_bank_oh[j][b] = wr_in_bank[b][j];
      end
    end
  end

  // Column offer
  cou_col_sched_offer u_offer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dir_write   (dir_now == DIR_WRITE),
      .i_rd_pick     (rd_pick_r),
      .i_rd_valid    (rd_valid),
      .i_rd_offered  (off_rd_oh_r),
      .i_rd_bank     (rd_bank),
      .i_rd_bank_oh  (rd_bank_oh),
      .i_rd_row      (rd_row),
      .i_rd_col      (rd_col),
      .i_rd_src      (rd_src),
      .i_rd_slot     (rd_slot),
      .i_rd_probe    (rd_probe),
      .i_rd_older    (rd_older),
      .i_wr_pick     (wr_pick_r),
      .i_wr_valid    (wr_valid),
      .i_wr_offered  (off_wr_oh_r),
      .i_wr_bank     (wr_bank),
      .i_wr_bank_oh  (wr_bank_oh),
      .i_wr_row      (wr_row),
      .i_wr_col      (wr_col),
      .i_wr_src      (wr_src),
      .i_wr_slot     (wr_slot),
      .i_wr_word_en  (wr_word_en),
      .i_wr_probe    (wr_probe),
      .i_wr_rmw_read (wr_rmw_read),
      .i_wr_merge    (wr_merge),
      .i_wr_rmw_idx  (wr_rmw_idx),
      .i_wr_older    (wr_older),
      .i_offer_valid (col_offer_r.valid),
      .i_offer_bank  (col_offer_r.bank),
      .i_ready_rd    (ready_rd_any),
      .i_ready_wr    (ready_wr_any),
      .i_bank_free   (col_bank_free),
      .i_bank_ahead  (ahead_r),
      .i_rmw_free_any(rmw_free_any),
      .i_rmw_free_idx(rmw_free_idx),
      .o_valid       (col_new_valid),
      .o_cmd         (col_new),
      .o_rmw         (col_new_rmw),
      .o_rd_sel      (rd_sel),
      .o_wr_sel      (wr_sel),
      .o_wr_sel_idx  (wr_sel_idx)
  );

  // Row offer
  cou_col_sched_row u_row (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_row_req   (row_req_r),
      .i_row_act   (row_act_r),
      .i_row_need  (row_need_r),
      .i_settled   (settled),
      .i_bank_block(block_r),
      .i_ready_act (ready_act_any),
      .i_ready_pre (ready_pre_any),
      .i_col_valid (col_offer_r.valid),
      .i_col_bank  (col_offer_r.bank),
      .i_act_rd    (act_rd_r),
      .i_rd_in_bank(rd_in_bank),
      .i_rd_row    (rd_row),
      .i_act_wr    (act_wr_r),
      .i_wr_in_bank(wr_in_bank),
      .i_wr_row    (wr_row),
      .o_row_cmd   (row_offer),
      .i_grant     (i_row_grant),
      .o_granted   (row_granted)
  );

  // ===========================================================================
  // Offers and grants
  // ===========================================================================
  // An offer that is not granted is held until a new candidate replaces it.
  // A held column command is dropped once its bank is blocked, because it
  // would hold off the precharge.
  assign col_granted = i_col_grant && col_offer_r.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_offer_r  <= '0;
      off_write_r  <= 1'b0;
      off_rmw_r    <= 1'b0;
      off_rd_oh_r  <= '0;
      off_wr_oh_r  <= '0;
      off_wr_idx_r <= '0;
    end else if (col_new_valid) begin
      col_offer_r  <= col_new;
      off_write_r  <= (dir_now == DIR_WRITE);
      off_rmw_r    <= col_new_rmw;
      off_rd_oh_r  <= (dir_now == DIR_READ) ? rd_sel : '0;
      off_wr_oh_r  <= (dir_now == DIR_WRITE) ? wr_sel : '0;
      off_wr_idx_r <= wr_sel_idx;
    end else if (col_granted || !col_offer_r.valid || block_r[col_offer_r.bank]) begin
      col_offer_r <= '0;
      off_write_r <= 1'b0;
      off_rmw_r   <= 1'b0;
      off_rd_oh_r <= '0;
      off_wr_oh_r <= '0;
    end
  end

  assign o_col_cmd = col_offer_r;
  assign o_row_cmd = row_offer;

  // Work that shows no offer yet, such as a write waiting for the data bus
  // behind a row read stream. The command arbiter keeps its column window
  // open for it.
  assign o_work    = rd_issuable_r || wr_issuable_r;

  assign rd_issue  = (col_granted && !off_write_r) ? off_rd_oh_r : '0;
  assign wr_issue  = (col_granted && off_write_r && !off_rmw_r) ? off_wr_oh_r : '0;
  assign rmw_issue = (col_granted && off_write_r && off_rmw_r) ? off_wr_oh_r : '0;

  // ===========================================================================
  // Retire and pending banks
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_retire_r <= 1'b0;
      wr_retire_r <= 1'b0;
    end else begin
      rd_retire_r <= |rd_issue;
      wr_retire_r <= |wr_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_retire_src_r <= col_offer_r.rtag.src;
    wr_retire_src_r <= col_offer_r.wtag.src;
  end

  assign o_rd_retire_valid = rd_retire_r;
  assign o_rd_retire_src   = rd_retire_src_r;
  assign o_wr_retire_valid = wr_retire_r;
  assign o_wr_retire_src   = wr_retire_src_r;

  // The staged admission counts as pending, so a request admitted in the
  // previous cycle is seen before it reaches its queue.
  always_comb begin
    o_bank_pending = rd_bank_valid | wr_bank_valid;
    if (adm_valid_r) begin
      o_bank_pending[adm_r.req.bank] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_rd_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_alloc |-> !rd_full);
  a_wr_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_alloc |-> !wr_full);
  a_wr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wr_count) <= WR_ENTRIES);
  a_col_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_cmd.valid |-> (o_col_cmd.kind inside {CMD_RD, CMD_WR}));
  a_col_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_col_grant |-> o_col_cmd.valid);
  a_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({off_rd_oh_r, off_wr_oh_r}));
  a_offer_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_col_cmd.valid |-> ($onehot(
      {off_rd_oh_r, off_wr_oh_r}
  ) && ((off_rd_oh_r & ~rd_valid) == '0) && ((off_wr_oh_r & ~wr_valid) == '0)));
  a_one_col_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {rd_issue, wr_issue, rmw_issue}
  ));
  a_offer_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_col_cmd.valid && o_row_cmd.valid) |-> (o_col_cmd.bank != o_row_cmd.bank));
  a_pending_rd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_cmd.valid && !off_write_r |-> o_bank_pending[o_col_cmd.bank]);

  // Hit flags rely on one opening per cycle and on rows that change only
  // across a closed cycle
  a_one_opened :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_opened));
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_open_check
    a_row_steady :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_bank_open[b] && open_last_r[b]) |-> (i_bank_row[b] == $past(
        i_bank_row[b]
    )));
  end

  // A bank blocked for two cycles has no column or ACT offer
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_block_check
    a_block_col :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (block_r[b] && $past(
        block_r[b]
    )) |-> !(o_col_cmd.valid && (o_col_cmd.bank == bank_t'(b))));
    a_block_act :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (block_r[b] && $past(
        block_r[b]
    )) |-> !(o_row_cmd.valid && (o_row_cmd.kind == CMD_ACT) && (o_row_cmd.bank == bank_t'(b))));
  end

  // Issue once: an admission takes exactly one free entry
  a_rd_alloc_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_alloc |=> ($countones(
      rd_valid & ~$past(rd_valid)
  ) == 1));
  a_rd_alloc_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rd_alloc |=> ((rd_valid & ~$past(
      rd_valid
  )) == '0));
  a_wr_alloc_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_alloc |=> ($countones(
      wr_valid & ~$past(wr_valid)
  ) == 1));
  a_wr_alloc_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wr_alloc |=> ((wr_valid & ~$past(
      wr_valid
  )) == '0));

  // Issue once: at most one valid entry issues per cycle
  a_rd_issue_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      rd_issue
  ) && ((rd_issue & ~rd_valid) == '0));
  a_wr_issue_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      wr_issue
  ) && ((wr_issue & ~wr_valid) == '0));

  // Issue once: an entry is kept until it issues and freed when it does
  for (genvar e = 0; e < RD_ENTRIES; e++) begin : g_rd_once
    a_rd_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd_valid[e] && !rd_issue[e]) |=> rd_valid[e]);
    a_rd_freed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue[e] |=> !rd_valid[e]);
  end

  for (genvar j = 0; j < WR_ENTRIES; j++) begin : g_wr_once
    a_wr_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_valid[j] && !wr_issue[j]) |=> wr_valid[j]);
    a_wr_freed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_issue[j] |=> !wr_valid[j]);
  end
`endif

endmodule
