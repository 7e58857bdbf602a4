// =============================================================================
// cou_axi_port_rd.sv : read burst table, return space and R order
// =============================================================================

module cou_axi_port_rd
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Time base, for the handshake time of an AR
    output logic [LAT_W-1:0] o_now,

    // Read address from the skid buffer, with its decode and handshake time
    input  logic                  i_arvalid,
    output logic                  o_arready,
    input  axi_id_t               i_arid,
    input  axi_addr_t             i_araddr,
    input  logic      [      7:0] i_arlen,
    input  logic      [      2:0] i_arsize,
    input  logic      [      1:0] i_arburst,
    input  logic                  i_ar_pc,
    input  logic                  i_ar_row,
    input  logic                  i_ar_error,
    input  logic      [      6:0] i_ar_pieces,
    input  logic      [LAT_W-1:0] i_ar_stamp,
    input  logic                  i_ar_late,

    // AXI read data
    output logic            o_rvalid,
    input  logic            i_rready,
    output axi_id_t         o_rid,
    output axi_data_t       o_rdata,
    output logic      [1:0] o_rresp,
    output logic            o_rlast,

    // Read pieces toward the request queues
    output logic [NUM_PC-1:0] o_piece_valid,
    output req_t [NUM_PC-1:0] o_piece,
    output logic [NUM_PC-1:0] o_piece_first,
    output logic [NUM_PC-1:0] o_piece_last,
    input  logic [NUM_PC-1:0] i_piece_take,

    // Read pieces at the queue heads, and their admission
    input  logic     [NUM_PC-1:0] i_head_read,
    input  logic     [NUM_PC-1:0] i_head_row,
    input  burst_t   [NUM_PC-1:0] i_head_burst,
    input  logic     [NUM_PC-1:0] i_head_first,
    input  logic     [NUM_PC-1:0] i_head_last,
    input  logic     [NUM_PC-1:0] i_head_grant,
    output rb_slot_t [NUM_PC-1:0] o_head_slot,

    // Bursts at the queue heads in the next cycle, without and with a pop
    input logic   [NUM_PC-1:0] i_head_pop,
    input burst_t [NUM_PC-1:0] i_kept_burst,
    input burst_t [NUM_PC-1:0] i_next_burst,

    output logic [NUM_PC-1:0] o_head_hold,

    // Row sequences of this port chosen, and the row generator's flags
    input  logic   [NUM_PC-1:0] i_start,
    input  burst_t [NUM_PC-1:0] i_start_burst,
    output logic   [NUM_PC-1:0] o_rsv_ok,
    output logic   [NUM_PC-1:0] o_promote,

    // Parked RD_rows: this port's, and two or more of other ports'
    output logic [NUM_PC-1:0] o_parked,
    input  logic [NUM_PC-1:0] i_park_full,

    // Return-buffer writes
    input logic      [NUM_PC-1:0] i_rb_valid,
    input rb_slot_t  [NUM_PC-1:0] i_rb_slot,
    input axi_data_t [NUM_PC-1:0] i_rb_data,
    input logic      [NUM_PC-1:0] i_rb_err,

    // Read latency of each burst, at its first R beat
    output logic             o_stat_rd_first,
    output logic [LAT_W-1:0] o_stat_rd_lat
);

  localparam int PAGE_W = 12;
  localparam int PIECE_W = 7;
  localparam int NUM_IDS = 1 << AXI_ID_W;
  localparam int OUT_DEPTH = 3;

  typedef logic [PIECE_W-1:0] piece_cnt_t;
  typedef logic [LAT_W-1:0] stamp_t;
  typedef logic [MAX_BURSTS-1:0] burst_vec_t;

  // ===========================================================================
  // Free-running time base
  // ===========================================================================
  stamp_t now_r;
  stamp_t now_plus_one;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + stamp_t'(1);
    end
  end

  assign now_plus_one = now_r + stamp_t'(1);
  assign o_now        = now_r;

  // ===========================================================================
  // Burst table
  // ===========================================================================
  // Control bits
  burst_vec_t              valid_r;
  burst_vec_t              ready_r;
  burst_vec_t              selected_r;
  burst_vec_t              blocked_r;
  burst_vec_t              ovf_r;

  // Admission and start of each burst, and the older bursts of its ID
  burst_vec_t              slot_set_r;
  burst_vec_t              adm_all_r;
  burst_vec_t              started_r;
  burst_vec_t              id_wait_r;
  burst_vec_t              id_unstarted_r;
  burst_vec_t              older_r        [MAX_BURSTS];

  // Payload, written at AR acceptance
  axi_id_t                 tbl_id_r       [MAX_BURSTS];
  axi_addr_t               tbl_addr_r     [MAX_BURSTS];
  logic       [       7:0] tbl_len_r      [MAX_BURSTS];
  logic       [       2:0] tbl_size_r     [MAX_BURSTS];
  logic       [       1:0] tbl_burst_r    [MAX_BURSTS];
  logic                    tbl_pc_r       [MAX_BURSTS];
  logic                    tbl_error_r    [MAX_BURSTS];
  logic                    tbl_row_r      [MAX_BURSTS];
  rb_slot_t                tbl_slot_r     [MAX_BURSTS];
  piece_cnt_t              tbl_pieces_r   [MAX_BURSTS];
  stamp_t                  tbl_stamp_r    [MAX_BURSTS];
  burst_t                  tbl_pred_r     [MAX_BURSTS];

  // Youngest outstanding burst of each ID
  logic                    tail_valid_r   [   NUM_IDS];
  burst_t                  tail_idx_r     [   NUM_IDS];

  // ===========================================================================
  // Head grant, registered
  // ===========================================================================
  // The admission grant arrives late in the cycle, so the burst table takes
  // it from a register and writes the slot and the admission flags a cycle
  // later. Until then every reader sees them through the *_now signals, so
  // the table behaves as if written in the grant cycle.
  logic       [NUM_PC-1:0] grant_r;
  logic       [NUM_PC-1:0] grant_first_r;
  logic       [NUM_PC-1:0] grant_last_r;
  logic       [NUM_PC-1:0] grant_row_r;
  burst_t     [NUM_PC-1:0] grant_burst_r;
  rb_slot_t   [NUM_PC-1:0] grant_slot_r;
  burst_vec_t              first_set;
  burst_vec_t              last_set;
  burst_vec_t              start_set;
  burst_vec_t              slot_set_now;
  burst_vec_t              adm_all_now;
  burst_vec_t              started_now;
  rb_slot_t                slot_now       [MAX_BURSTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r <= '0;
    end else begin
      grant_r <= i_head_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    grant_first_r <= i_head_first;
    grant_last_r  <= i_head_last;
    grant_row_r   <= i_head_row;
    grant_burst_r <= i_head_burst;
    grant_slot_r  <= o_head_slot;
  end

  always_comb begin
    first_set = '0;
    last_set  = '0;
    start_set = '0;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (grant_r[pc] && grant_first_r[pc]) begin
        first_set[grant_burst_r[pc]] = 1'b1;
      end
      if (grant_r[pc] && grant_last_r[pc]) begin
        last_set[grant_burst_r[pc]] = 1'b1;
        if (!grant_row_r[pc]) begin
          start_set[grant_burst_r[pc]] = 1'b1;
        end
      end
    end
    for (int e = 0; e < MAX_BURSTS; e++) begin
      slot_now[e] = tbl_slot_r[e];
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (grant_r[pc] && grant_first_r[pc] && (grant_burst_r[pc] == burst_t'(e))) begin
          slot_now[e] = grant_slot_r[pc];
        end
      end
    end
  end

  assign slot_set_now = slot_set_r | first_set;
  assign adm_all_now  = adm_all_r | last_set;
  assign started_now  = started_r | start_set;

  // ===========================================================================
  // AR acceptance
  // ===========================================================================
  // An AR is accepted whenever a burst-table entry is free, because its
  // return space is reserved only when each read starts. The burst decode is
  // registered, and the burst is queued for its splitter in the next cycle.
  logic                    table_free;
  burst_t                  alloc_idx;
  logic                    ar_fire;
  logic                    acc_valid;
  burst_t                  acc_idx;
  logic                    acc_pc;
  logic                    acc_error;
  piece_cnt_t              acc_pieces;
  logic                    acc_alloc;
  logic                    acc_row_r;
  logic       [NUM_PC-1:0] advance;
  rb_slot_t   [NUM_PC-1:0] free_slot;

  always_comb begin
    table_free = 1'b0;
    alloc_idx  = '0;
    for (int e = MAX_BURSTS - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        table_free = 1'b1;
        alloc_idx  = burst_t'(e);
      end
    end
  end

  assign o_arready = i_rst_n && table_free;
  assign ar_fire   = i_arvalid && o_arready;
  assign acc_alloc = acc_valid && !acc_error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid <= 1'b0;
    end else begin
      acc_valid <= ar_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    acc_idx    <= alloc_idx;
    acc_pc     <= i_ar_pc;
    acc_error  <= i_ar_error;
    acc_pieces <= i_ar_pieces;
    acc_row_r  <= i_ar_row;
  end

  // ===========================================================================
  // R channel: the next burst for the beat context
  // ===========================================================================
  // Candidate selection, round robin over ready heads of their IDs. A burst
  // whose predecessor sits in the context may be picked, because it loads
  // only when that predecessor finishes.
  logic       ctx_valid;
  burst_t     ctx_idx;
  axi_id_t    ctx_id;
  logic       ctx_free;
  logic       issue_first;
  logic       finish;
  logic       ring_release;
  logic       ring_release_pc;
  rb_slot_t   ring_release_slot;

  burst_vec_t candidate;
  burst_vec_t candidate_high;
  burst_vec_t rr_mask_r;
  logic       pick_valid;
  burst_t     pick_idx;
  logic       load_ctx;

  always_comb begin
    for (int e = 0; e < MAX_BURSTS; e++) begin
      candidate[e] = valid_r[e] && ready_r[e] && adm_all_now[e] && !selected_r[e]
                  && (!blocked_r[e] || (ctx_valid && (tbl_pred_r[e] == ctx_idx)));
    end
  end

  assign candidate_high = candidate & rr_mask_r;

  always_comb begin
    pick_valid = 1'b0;
    pick_idx   = '0;
    for (int e = MAX_BURSTS - 1; e >= 0; e--) begin
      if (candidate[e]) begin
        pick_valid = 1'b1;
        pick_idx   = burst_t'(e);
      end
    end
    for (int e = MAX_BURSTS - 1; e >= 0; e--) begin
      if (candidate_high[e]) begin
        pick_idx = burst_t'(e);
      end
    end
  end

  assign load_ctx = ctx_free && pick_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r <= '0;
    end else if (load_ctx) begin
      rr_mask_r <= ~((burst_vec_t'(2) << pick_idx) - burst_vec_t'(1));
    end
  end

  cou_axi_port_rout #(
      .PAGE_W   (PAGE_W),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_rout (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_now_plus_one (now_plus_one),
      .i_load         (load_ctx),
      .i_load_idx     (pick_idx),
      .i_load_id      (tbl_id_r[pick_idx]),
      .i_load_pc      (tbl_pc_r[pick_idx]),
      .i_load_error   (tbl_error_r[pick_idx]),
      .i_load_addr    (tbl_addr_r[pick_idx][PAGE_W-1:0]),
      .i_load_len     (tbl_len_r[pick_idx]),
      .i_load_size    (tbl_size_r[pick_idx]),
      .i_load_burst   (tbl_burst_r[pick_idx]),
      .i_load_slot    (tbl_slot_r[pick_idx]),
      .i_load_stamp   (tbl_stamp_r[pick_idx]),
      .i_load_ovf     (ovf_r[pick_idx]),
      .o_ctx_valid    (ctx_valid),
      .o_ctx_idx      (ctx_idx),
      .o_ctx_id       (ctx_id),
      .o_ctx_free     (ctx_free),
      .o_issue_first  (issue_first),
      .o_finish       (finish),
      .i_rb_valid     (i_rb_valid),
      .i_rb_slot      (i_rb_slot),
      .i_rb_data      (i_rb_data),
      .i_rb_err       (i_rb_err),
      .i_advance      (advance),
      .i_free_slot    (free_slot),
      .o_release      (ring_release),
      .o_release_pc   (ring_release_pc),
      .o_release_slot (ring_release_slot),
      .o_rvalid       (o_rvalid),
      .i_rready       (i_rready),
      .o_rid          (o_rid),
      .o_rdata        (o_rdata),
      .o_rresp        (o_rresp),
      .o_rlast        (o_rlast),
      .o_stat_rd_first(o_stat_rd_first),
      .o_stat_rd_lat  (o_stat_rd_lat)
  );

  // ===========================================================================
  // Burst table control
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= '0;
      ready_r    <= '0;
      selected_r <= '0;
      blocked_r  <= '0;
      ovf_r      <= '0;
    end else begin
      for (int e = 0; e < MAX_BURSTS; e++) begin
        // First piece of the burst has data. The slots of a RD_row may hold
        // older data until the row starts.
        if (valid_r[e] && !tbl_error_r[e] && slot_set_now[e] && (!tbl_row_r[e] || started_now[e])
            && i_rb_valid[tbl_pc_r[e]] && (i_rb_slot[tbl_pc_r[e]] == slot_now[e])) begin
          ready_r[e] <= 1'b1;
        end
        if (finish && blocked_r[e] && (tbl_pred_r[e] == ctx_idx)) begin
          blocked_r[e] <= 1'b0;
        end
        if (now_plus_one == tbl_stamp_r[e]) begin
          ovf_r[e] <= 1'b1;
        end
      end

      if (load_ctx) begin
        selected_r[pick_idx] <= 1'b1;
      end
      if (finish) begin
        valid_r[ctx_idx] <= 1'b0;
      end

      if (ar_fire) begin
        valid_r[alloc_idx] <= 1'b1;
        ready_r[alloc_idx] <= 1'b0;
        selected_r[alloc_idx] <= 1'b0;
        blocked_r[alloc_idx]  <= tail_valid_r[i_arid]
                              && !(finish && (tail_idx_r[i_arid] == ctx_idx));
        ovf_r[alloc_idx] <= i_ar_late || (now_plus_one == i_ar_stamp);
      end

      // A burst refused by the firewall is ready once decoded. This comes
      // after the data check above, which may match the decoded fields the
      // entry held from its previous burst.
      if (acc_valid) begin
        ready_r[acc_idx] <= acc_error;
      end
    end
  end

  // The payload is written into the free entry whenever an AR is offered, so
  // its enables do not wait for the slot check. The entry only counts once
  // its valid bit is set at acceptance.
  always_ff @(posedge i_clk) begin
    if (i_arvalid && table_free) begin
      tbl_id_r[alloc_idx]    <= i_arid;
      tbl_addr_r[alloc_idx]  <= i_araddr;
      tbl_len_r[alloc_idx]   <= i_arlen;
      tbl_size_r[alloc_idx]  <= i_arsize;
      tbl_burst_r[alloc_idx] <= i_arburst;
      tbl_stamp_r[alloc_idx] <= i_ar_stamp;
      tbl_pred_r[alloc_idx]  <= tail_idx_r[i_arid];
    end
  end

  // Decoded fields, in the cycle after acceptance
  always_ff @(posedge i_clk) begin
    if (acc_valid) begin
      tbl_pc_r[acc_idx]     <= acc_pc;
      tbl_error_r[acc_idx]  <= acc_error;
      tbl_row_r[acc_idx]    <= acc_row_r && !acc_error;
      tbl_pieces_r[acc_idx] <= acc_pieces;
    end
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (grant_r[pc] && grant_first_r[pc]) begin
        tbl_slot_r[grant_burst_r[pc]] <= grant_slot_r[pc];
      end
    end
  end

  // ===========================================================================
  // Admission order
  // ===========================================================================
  // A burst is admitted when its last piece is, and starts then, except a
  // RD_row, which starts at the grant of its ACT A. older_r holds the
  // bursts of the same ID accepted before each burst. The two wait flags
  // are taken from the previous cycle, which only delays a piece, and are
  // set on acceptance until they are first computed.
  burst_vec_t ar_same_id;
  burst_vec_t id_wait_nxt;
  burst_vec_t id_unstarted_nxt;

  always_comb begin
    for (int e = 0; e < MAX_BURSTS; e++) begin
      ar_same_id[e]       = valid_r[e] && (tbl_id_r[e] == i_arid);
      id_wait_nxt[e]      = |(older_r[e] & valid_r & ~adm_all_now);
      id_unstarted_nxt[e] = |(older_r[e] & valid_r & ~started_now);
    end
    if (ar_fire) begin
      id_wait_nxt[alloc_idx]      = 1'b1;
      id_unstarted_nxt[alloc_idx] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_set_r     <= '0;
      adm_all_r      <= '0;
      started_r      <= '0;
      id_wait_r      <= '1;
      id_unstarted_r <= '1;
    end else begin
      id_wait_r      <= id_wait_nxt;
      id_unstarted_r <= id_unstarted_nxt;
      slot_set_r     <= slot_set_now;
      adm_all_r      <= adm_all_now;
      started_r      <= started_now;
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (i_start[pc]) begin
          started_r[i_start_burst[pc]] <= 1'b1;
        end
      end
      if (acc_valid && acc_error) begin
        adm_all_r[acc_idx] <= 1'b1;
        started_r[acc_idx] <= 1'b1;
      end
      if (ar_fire) begin
        slot_set_r[alloc_idx] <= 1'b0;
        adm_all_r[alloc_idx]  <= 1'b0;
        started_r[alloc_idx]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < MAX_BURSTS; e++) begin
        older_r[e] <= '0;
      end
    end else if (ar_fire) begin
      for (int e = 0; e < MAX_BURSTS; e++) begin
        older_r[e][alloc_idx] <= 1'b0;
      end
      older_r[alloc_idx] <= ar_same_id;
    end
  end

  // Youngest burst per ID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        tail_valid_r[i] <= 1'b0;
      end
    end else begin
      if (finish && (tail_idx_r[ctx_id] == ctx_idx)) begin
        tail_valid_r[ctx_id] <= 1'b0;
      end
      if (ar_fire) begin
        tail_valid_r[i_arid] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_fire) begin
      tail_idx_r[i_arid] <= alloc_idx;
    end
  end

  // Wait flags of the head bursts, looked up ahead for both outcomes of the
  // pop, so the request valid reads them from a flop
  logic [NUM_PC-1:0] head_wait_r;
  logic [NUM_PC-1:0] head_unstarted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_wait_r      <= '1;
      head_unstarted_r <= '1;
    end else begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        head_wait_r[pc] <= i_head_pop[pc] ? id_wait_nxt[i_next_burst[pc]]
                                          : id_wait_nxt[i_kept_burst[pc]];
        head_unstarted_r[pc] <= i_head_pop[pc] ? id_unstarted_nxt[i_next_burst[pc]]
                                               : id_unstarted_nxt[i_kept_burst[pc]];
      end
    end
  end

  // ===========================================================================
  // Return-space reservation
  // ===========================================================================
  logic    [NUM_PC-1:0][ROW_ENTRIES-1:0] row_waiting;
  burst_t  [NUM_PC-1:0][ROW_ENTRIES-1:0] row_burst;
  axi_id_t [NUM_PC-1:0][ROW_ENTRIES-1:0] row_id;
  logic    [NUM_PC-1:0]                  row_pop;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_slot
    logic rel_valid;

    assign rel_valid = ring_release && (ring_release_pc == 1'(pc));

    cou_axi_port_rsv u_rsv (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_head_read        (i_head_read[pc]),
        .i_head_row         (i_head_row[pc]),
        .i_head_id          (tbl_id_r[i_head_burst[pc]]),
        .i_head_burst       (i_head_burst[pc]),
        .i_head_id_wait     (head_wait_r[pc]),
        .i_head_id_unstarted(head_unstarted_r[pc]),
        .i_head_grant       (i_head_grant[pc]),
        .o_head_slot        (o_head_slot[pc]),
        .o_hold             (o_head_hold[pc]),
        .i_start            (i_start[pc]),
        .i_start_burst      (i_start_burst[pc]),
        .i_release          (rel_valid),
        .i_release_slot     (ring_release_slot),
        .o_advance          (advance[pc]),
        .o_free_slot        (free_slot[pc]),
        .o_rsv_ok           (o_rsv_ok[pc]),
        .o_row_waiting      (row_waiting[pc]),
        .o_row_burst        (row_burst[pc]),
        .o_row_id           (row_id[pc]),
        .o_row_pop          (row_pop[pc]),
        .o_parked           (o_parked[pc]),
        .i_park_full        (i_park_full[pc])
    );
  end

  // ===========================================================================
  // Promotion
  // ===========================================================================
  // A column read at either queue head whose ID has an older RD_row that has
  // not started promotes the oldest such row, which is the first of its ID
  // waiting on its pseudo-channel and has no older one of its ID waiting on
  // the other. The row generator promotes the port's oldest unstarted RD_row
  // there, so the rows ahead of it go too.
  logic [NUM_PC-1:0] col_head;
  logic [NUM_PC-1:0] promote_nxt;
  logic [NUM_PC-1:0] promote_r;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_col_head
    assign col_head[pc] = i_head_read[pc] && !i_head_row[pc];
  end

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      promote_nxt[pc] = 1'b0;
      for (int k = 0; k < ROW_ENTRIES; k++) begin
        logic oldest;
        logic wanted;
        oldest = row_waiting[pc][k];
        for (int j = 0; j < ROW_ENTRIES; j++) begin
          if ((j < k) && row_waiting[pc][j] && (row_id[pc][j] == row_id[pc][k])) begin
            oldest = 1'b0;
          end
          if (row_waiting[1-pc][j] && (row_id[1-pc][j] == row_id[pc][k])
              && older_r[row_burst[pc][k]][row_burst[1-pc][j]]) begin
            oldest = 1'b0;
          end
        end
        wanted = 1'b0;
        for (int h = 0; h < NUM_PC; h++) begin
          if (col_head[h] && (tbl_id_r[i_head_burst[h]] == row_id[pc][k])) begin
            wanted = 1'b1;
          end
        end
        if (oldest && wanted) begin
          promote_nxt[pc] = 1'b1;
        end
      end
      if (row_pop[pc]) begin
        promote_nxt[pc] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      promote_r <= '0;
    end else begin
      promote_r <= promote_nxt;
    end
  end

  assign o_promote = promote_r;

  // ===========================================================================
  // Splitters, one per pseudo-channel
  // ===========================================================================
  logic [NUM_PC-1:0] split_full;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_split
    burst_t head_idx;

    cou_axi_port_split u_split (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_push       (acc_alloc && (acc_pc == 1'(pc))),
        .i_push_idx   (acc_idx),
        .o_full       (split_full[pc]),
        .o_head_idx   (head_idx),
        .i_head_addr  (tbl_addr_r[head_idx]),
        .i_head_len   (tbl_len_r[head_idx][3:0]),
        .i_head_size  (tbl_size_r[head_idx]),
        .i_head_burst (tbl_burst_r[head_idx]),
        .i_head_pieces(tbl_pieces_r[head_idx]),
        .i_head_row   (tbl_row_r[head_idx]),
        .o_piece_valid(o_piece_valid[pc]),
        .o_piece      (o_piece[pc]),
        .o_piece_first(o_piece_first[pc]),
        .o_piece_last (o_piece_last[pc]),
        .i_piece_take (i_piece_take[pc])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  logic r_pop;

  assign r_pop = o_rvalid && i_rready;

  // Master obligations on AR
  a_ar_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_arvalid && !o_arready)
    |=> (i_arvalid && $stable({i_arid, i_araddr, i_arlen, i_arsize, i_arburst})));

  // Splitter queues and admission order
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_ring_check
    a_split_room   : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (acc_alloc && (acc_pc == 1'(pc))) |-> !split_full[pc]);
    a_head_live    : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_read[pc] |-> (valid_r[i_head_burst[pc]] && !adm_all_now[i_head_burst[pc]]
                           && (tbl_pc_r[i_head_burst[pc]] == 1'(pc))));
    a_head_wait    : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (head_wait_r[pc] == id_wait_r[i_head_burst[pc]])
      && (head_unstarted_r[pc] == id_unstarted_r[i_head_burst[pc]]));
    a_id_order     : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_grant[pc] |-> !(|(older_r[i_head_burst[pc]] & valid_r & ~adm_all_now)));
    a_row_start    : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start[pc] |-> (valid_r[i_start_burst[pc]] && tbl_row_r[i_start_burst[pc]]
                       && adm_all_now[i_start_burst[pc]] && !started_now[i_start_burst[pc]]));
  end

  // An R burst starts only once every piece of it is admitted
  a_r_admitted : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_ctx |-> adm_all_now[pick_idx]);

  // The table's slot is written by the time its burst can be picked
  a_slot_written : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_ctx |-> !first_set[pick_idx]);

  // Bursts of one ID finish in AR order
  a_finish_in_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    finish |-> !blocked_r[ctx_idx]);
  a_ctx_is_valid    : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctx_valid |-> valid_r[ctx_idx]);

  // Every accepted read returns its data once, in AXI ID order. A reference
  // table numbers the accepted bursts of each ID in AR order. The burst that
  // starts into the R pipeline is the next of its ID in that order. An R
  // beat belongs to the oldest outstanding burst of its ID, which must exist;
  // the burst has ARLEN + 1 beats with RLAST on the last and leaves the table
  // at RLAST. A burst refused at AR answers SLVERR with zero data on every
  // beat. The design frees a burst-table entry when the burst's last beat
  // enters the R pipeline, so up to OUT_DEPTH + 1 more bursts than it has
  // entries are outstanding at the port.
  localparam int CHK_ENTRIES = MAX_BURSTS + OUT_DEPTH + 1;
  localparam int CHK_IDX_W = $clog2(CHK_ENTRIES);
  localparam int CHK_SEQ_W = CHK_IDX_W + 1;

  typedef logic [CHK_IDX_W-1:0] chk_idx_t;
  typedef logic [CHK_SEQ_W-1:0] chk_seq_t;

  logic                        chk_valid_r  [CHK_ENTRIES];
  axi_id_t                     chk_id_r     [CHK_ENTRIES];
  chk_seq_t                    chk_seq_r    [CHK_ENTRIES];
  logic                [  7:0] chk_len_r    [CHK_ENTRIES];
  logic                [  7:0] chk_beats_r  [CHK_ENTRIES];
  logic                        chk_error_r  [CHK_ENTRIES];
  burst_t                      chk_entry_r  [CHK_ENTRIES];
  chk_seq_t                    chk_in_seq_r [   NUM_IDS];
  chk_seq_t                    chk_out_seq_r[   NUM_IDS];
  chk_seq_t                    chk_run_seq_r[   NUM_IDS];
  logic                        chk_free_found;
  chk_idx_t                    chk_free_idx;
  logic                        chk_head_found;
  chk_idx_t                    chk_head_idx;
  logic                        chk_next_found;
  chk_idx_t                    chk_next_idx;

  always_comb begin
    chk_free_found = 1'b0;
    chk_free_idx   = '0;
    chk_head_found = 1'b0;
    chk_head_idx   = '0;
    chk_next_found = 1'b0;
    chk_next_idx   = '0;
    for (int e = CHK_ENTRIES - 1; e >= 0; e--) begin
      if (!chk_valid_r[e]) begin
        chk_free_found = 1'b1;
        chk_free_idx   = chk_idx_t'(e);
      end
      if (chk_valid_r[e] && (chk_id_r[e] == o_rid) && (chk_seq_r[e] == chk_out_seq_r[o_rid])) begin
        chk_head_found = 1'b1;
        chk_head_idx   = chk_idx_t'(e);
      end
      if (chk_valid_r[e] && (chk_id_r[e] == ctx_id)
          && (chk_seq_r[e] == chk_run_seq_r[ctx_id])) begin
        chk_next_found = 1'b1;
        chk_next_idx   = chk_idx_t'(e);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < CHK_ENTRIES; e++) begin
        chk_valid_r[e] <= 1'b0;
      end
      for (int i = 0; i < NUM_IDS; i++) begin
        chk_in_seq_r[i]  <= '0;
        chk_out_seq_r[i] <= '0;
        chk_run_seq_r[i] <= '0;
      end
    end else begin
      if (r_pop && chk_head_found) begin
        chk_beats_r[chk_head_idx] <= chk_beats_r[chk_head_idx] + 8'd1;
        if (o_rlast) begin
          chk_valid_r[chk_head_idx] <= 1'b0;
          chk_out_seq_r[o_rid]      <= chk_out_seq_r[o_rid] + chk_seq_t'(1);
        end
      end
      if (finish) begin
        chk_run_seq_r[ctx_id] <= chk_run_seq_r[ctx_id] + chk_seq_t'(1);
      end
      if (ar_fire && chk_free_found) begin
        chk_entry_r[chk_free_idx] <= alloc_idx;
        chk_valid_r[chk_free_idx] <= 1'b1;
        chk_id_r[chk_free_idx]    <= i_arid;
        chk_seq_r[chk_free_idx]   <= chk_in_seq_r[i_arid];
        chk_len_r[chk_free_idx]   <= i_arlen;
        chk_beats_r[chk_free_idx] <= '0;
        chk_error_r[chk_free_idx] <= i_ar_error;
        chk_in_seq_r[i_arid]      <= chk_in_seq_r[i_arid] + chk_seq_t'(1);
      end
    end
  end

  a_rd_room       : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_fire |-> chk_free_found);
  a_rd_owed       : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rvalid |-> chk_head_found);
  a_rd_order      : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_first |-> (chk_next_found && (chk_entry_r[chk_next_idx] == ctx_idx)));
  a_rd_last       : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rvalid && chk_head_found)
    |-> (o_rlast == (chk_beats_r[chk_head_idx] == chk_len_r[chk_head_idx])));
  a_rd_refused    : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rvalid && chk_head_found && chk_error_r[chk_head_idx])
    |-> ((o_rresp == RESP_SLVERR) && (o_rdata == '0)));
`endif
// verilog_format: on

endmodule
