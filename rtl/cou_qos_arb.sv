// =============================================================================
// cou_qos_arb.sv : per pseudo-channel weighted admission with exclusion
// =============================================================================

module cou_qos_arb
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration and mode
    input qos_cfg_t i_cfg,
    input logic     i_admit_en,
    input logic     i_train_active,

    // Requester heads
    input  logic [NUM_REQS-1:0] i_req_valid,
    input  req_t [NUM_REQS-1:0] i_req,
    output logic [NUM_REQS-1:0] o_req_grant,

    // Admission
    output logic o_adm_valid,
    output adm_t o_adm,

    // Queue credits returned by the back end
    input logic    i_rd_retire_valid,
    input req_id_t i_rd_retire_src,
    input logic    i_wr_retire_valid,
    input req_id_t i_wr_retire_src,
    input logic    i_row_retire_valid,
    input logic    i_row_retire_write,

    // Row path: VBA state, aged-row token and queued rows, and VBAs closed
    // by refresh
    input vba_state_e [   NUM_VBAS-1:0] i_vba_state,
    input logic                         i_token_valid,
    input vba_t                         i_token_vba,
    input row_entry_t [ROW_QUEUE_N-1:0] i_entry,
    input logic       [   NUM_VBAS-1:0] i_vba_block,

    // Row round: credit of each requester, and the ports with a row read
    // waiting to be chosen
    input row_credit_t [ NUM_REQS-1:0] i_row_credit,
    input logic        [NUM_PORTS-1:0] i_row_rd_wait,

    // Channel-wide deficit: cover of each requester's head, and this
    // arbiter's weighted heads that are eligible and covered
    input  logic [NUM_REQS-1:0] i_cover_col,
    input  logic [NUM_REQS-1:0] i_cover_row,
    output logic [NUM_REQS-1:0] o_head_row,
    output logic [NUM_REQS-1:0] o_want,
    output logic [NUM_REQS-1:0] o_able,

    // VBAs with a column head held only by row ownership
    output logic [NUM_VBAS-1:0] o_col_held
);

  // Round rule
  //
  // turn_oh_r names the weighted requester that holds the turn. A visit of
  // the turn holder lasts while it is ready (head valid, not stopped or held,
  // queue space, and covered by its channel-wide deficit) for at most as many
  // admissions as its weight, and ends at once after a row request. The turn
  // then passes to the next requester in index order. If the holder only
  // lacks queue space while entries of that queue are in use, it keeps the
  // turn, and others are admitted meanwhile only into another queue or into
  // their own reserved entries. A head held by the row path, block order or
  // the aged-row token does not keep the turn. When the holder is not ready,
  // the next ready requester in index order is admitted and takes the turn.
  //
  // A client row read is held, without keeping the turn, while the free row
  // read entries are no more than the other ports that rank ahead of it in
  // the row round, have no row read waiting to be chosen and have a row
  // read head. The lighter ports' rows wait longest for their turn in the
  // round, so otherwise they fill the entries that the next choices need.
  //
  // Short visits interleave the ports in proportion to their weights, so the
  // column queue holds work of every port and a heavy port receives a steady
  // rate rather than long bursts. The deficits keep the shares in data beats
  // when rows and columns mix.
  //
  // When no weighted head is ready, the next eligible weighted head with
  // queue space is admitted in the same round order all the same, and its
  // deficit is charged below zero. This keeps admission going while the other
  // pseudo-channel still holds covered heads, and the debt is repaid from
  // later refills. Refills are made by the deficit unit for the channel.
  //
  // Ahead of the round, an aged head that is admissible is admitted first,
  // in index order from the turn, and charged. Weight 0 requesters are
  // admitted only when no weighted requester is eligible. A weighted head
  // short of space does not count, and while the holder waits for space a
  // background head is limited as the weighted ones are.
  //
  // The configuration and the retire reports are registered at the input and
  // the admission at the output, so a configuration write and a returned
  // entry apply a cycle later and the scheduler receives an admission in the
  // cycle after its grant. o_req_grant stays combinational, because the ports
  // pop their heads with it.

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int AGE_CNT_W = AGE_W + 1;
  localparam int KEEP_W = $clog2(ROW_KEEP_LIMIT + 1);
  localparam int ROW_CNT_W = 3;

  localparam logic [1:0] KIND_RD = 2'b00;
  localparam logic [1:0] KIND_WR = 2'b01;

  // ===========================================================================
  // Signals
  // ===========================================================================
  // Configuration, registered at the input
  qos_cfg_t                                   cfg_r;

  // Head decode
  logic        [ NUM_REQS-1:0]                head_row;
  logic        [ NUM_REQS-1:0]                head_write;
  bank_t       [ NUM_REQS-1:0]                head_bank;
  row_t        [ NUM_REQS-1:0]                head_row_addr;
  vba_t        [ NUM_REQS-1:0]                head_vba;
  logic        [ NUM_REQS-1:0][          1:0] head_kind;

  // Classes and eligibility
  head_class_e [ NUM_REQS-1:0]                head_class;
  logic        [ NUM_REQS-1:0]                client;
  logic        [ NUM_REQS-1:0]                stopped;
  logic        [ NUM_REQS-1:0]                owned;
  logic        [ NUM_REQS-1:0]                block;
  logic        [ NUM_REQS-1:0]                token;
  logic        [ NUM_REQS-1:0]                standing;
  logic        [ NUM_REQS-1:0]                kept;
  logic        [ NUM_REQS-1:0]                eligible;
  logic        [ NUM_REQS-1:0]                short_space;
  logic        [ NUM_REQS-1:0]                space_ok;
  logic        [ NUM_REQS-1:0]                resv_ok;
  logic        [ NUM_REQS-1:0]                in_use;
  logic        [ NUM_REQS-1:0]                weighted;
  logic        [ NUM_REQS-1:0]                covered;
  logic        [ NUM_REQS-1:0]                able;
  logic        [ NUM_REQS-1:0]                ready;
  logic        [ NUM_REQS-1:0]                owing;
  logic        [ NUM_REQS-1:0]                alt_ok;
  logic        [ NUM_REQS-1:0]                aged_go;
  logic        [ NUM_REQS-1:0]                background;
  logic        [ NUM_REQS-1:0]                holder;
  logic                                       turn_wait;
  logic        [ NUM_VBAS-1:0]                col_held_r;
  logic        [ NUM_VBAS-1:0]                col_held_nxt;
  logic        [ NUM_REQS-1:0]                vba_wait;
  logic        [ NUM_REQS-1:0]                vba_wait_r;

  // Selection
  logic        [ NUM_REQS-1:0]                turn_oh_r;
  logic        [ NUM_REQS-1:0]                turn_oh_nxt;
  logic        [ NUM_REQS-1:0]                turn_from;
  logic        [ WEIGHT_W-1:0]                run_r;
  logic        [ WEIGHT_W-1:0]                run_nxt;
  logic        [ WEIGHT_W-1:0]                run_pick;
  logic        [ NUM_REQS-1:0][ WEIGHT_W-1:0] run_if;
  logic        [ NUM_REQS-1:0]                end_if;
  logic                                       visit_end;
  logic        [          1:0]                turn_kind;
  logic        [ NUM_REQS-1:0][ NUM_REQS-1:0] turn_ahead;
  logic        [ NUM_REQS-1:0]                pick_aged;
  logic        [ NUM_REQS-1:0]                pick_wait;
  logic        [ NUM_REQS-1:0]                pick_wait_owing;
  logic        [ NUM_REQS-1:0]                pick_ready;
  logic        [ NUM_REQS-1:0]                pick_owing;
  logic        [ NUM_REQS-1:0]                pick_round;
  logic        [ NUM_REQS-1:0]                pick_background;
  logic        [ NUM_REQS-1:0]                pick_wait_background;
  logic                                       any_aged;
  logic                                       any_ready;
  logic                                       any_owing;
  logic                                       round_pick;
  logic        [ NUM_REQS-1:0]                grant;

  // Admission output, the heads and grant registered and then selected
  req_t        [ NUM_REQS-1:0]                adm_head_r;
  logic        [ NUM_REQS-1:0]                adm_grant_r;
  logic                                       adm_out_valid;
  adm_t                                       adm_out;

  // Head age
  logic        [ NUM_REQS-1:0][AGE_CNT_W-1:0] age_r;
  logic        [ NUM_REQS-1:0][AGE_CNT_W-1:0] age;
  logic        [ NUM_REQS-1:0]                aged;
  logic        [ NUM_REQS-1:0][AGE_CNT_W-1:0] age_nxt;
  logic        [ NUM_REQS-1:0][AGE_CNT_W-1:0] age_kept;
  logic        [ NUM_REQS-1:0]                aged_r;
  logic        [ NUM_REQS-1:0]                aged_nxt;

  // Credits
  logic        [ NUM_REQS-1:0]                rd_ok;
  logic        [ NUM_REQS-1:0]                wr_ok;
  logic        [ NUM_REQS-1:0]                rd_resv;
  logic        [ NUM_REQS-1:0]                wr_resv;
  logic                                       rd_in_use;
  logic                                       wr_in_use;
  logic        [ NUM_REQS-1:0]                head_is_rd;
  logic        [ NUM_REQS-1:0]                head_is_wr;
  logic                                       adm_row_rd;
  logic                                       adm_row_wr;
  logic        [ROW_CNT_W-1:0]                row_rd_used_r;
  logic        [ROW_CNT_W-1:0]                row_rd_now;
  logic                                       row_rd_adm_r;
  logic        [ROW_CNT_W-1:0]                row_wr_now;
  logic                                       row_wr_adm_r;
  logic        [ROW_CNT_W-1:0]                row_rd_base;
  logic        [ROW_CNT_W-1:0]                row_wr_base;
  logic        [ROW_CNT_W-1:0]                row_wr_used_r;
  logic                                       row_rd_ok_r;
  logic                                       row_rd_ok_nxt;
  logic                                       row_wr_ok_r;
  logic                                       row_wr_ok_nxt;
  logic                                       row_rd_in_use_r;
  logic                                       row_rd_in_use_nxt;
  logic                                       row_wr_in_use_r;
  logic                                       row_wr_in_use_nxt;

  // Row read entries kept for ports ahead in the row round
  logic        [ NUM_REQS-1:0]                row_rd_head;
  logic        [ NUM_REQS-1:0]                row_want;
  logic        [ NUM_REQS-1:0]                row_waiting;
  logic        [ NUM_REQS-1:0]                row_read_adm;
  logic        [ NUM_REQS-1:0]                row_read_adm_r;
  logic        [ NUM_REQS-1:0]                row_need;
  logic        [ NUM_REQS-1:0]                row_need_r;
  logic        [ NUM_REQS-1:0]                row_need_nxt;
  logic        [ NUM_REQS-1:0][ NUM_REQS-1:0] row_ahead_r;
  logic        [ NUM_REQS-1:0][ NUM_REQS-1:0] row_ahead_nxt;
  logic        [ROW_CNT_W-1:0]                row_rd_free_r;
  logic        [ROW_CNT_W-1:0]                row_rd_free_nxt;
  logic        [ NUM_REQS-1:0][ROW_CNT_W-1:0] row_need_ahead;
  logic        [ NUM_REQS-1:0]                keep;
  logic        [ NUM_REQS-1:0][   KEEP_W-1:0] keep_cnt_r;
  logic        [ NUM_REQS-1:0][   KEEP_W-1:0] keep_cnt;
  logic        [ NUM_REQS-1:0][   KEEP_W-1:0] keep_cnt_nxt;
  logic        [ NUM_REQS-1:0]                keep_spent;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Rotating priority, with the masks of the requesters ahead of each one
  function automatic logic [NUM_REQS-1:0] pick_turn(logic [NUM_REQS-1:0] vec,
                                                    logic [NUM_REQS-1:0][NUM_REQS-1:0] ahead);
    logic [NUM_REQS-1:0] onehot;
    for (int r = 0; r < NUM_REQS; r++) begin
      onehot[r] = vec[r] && !(|(vec & ahead[r]));
    end
    return onehot;
  endfunction

  // Mask of the indices at and above a one-hot position
  function automatic logic [NUM_REQS-1:0] mask_from(logic [NUM_REQS-1:0] onehot);
    logic [NUM_REQS-1:0] mask;
    mask[0] = onehot[0];
    for (int r = 1; r < NUM_REQS; r++) begin
      mask[r] = mask[r-1] | onehot[r];
    end
    return mask;
  endfunction

  // Requester q ranks ahead of r in the row round by the row choice's own
  // key: credit left, then weight
  function automatic logic row_rank_ahead(row_credit_t credit_q, logic [WEIGHT_W-1:0] weight_q,
                                          row_credit_t credit_r, logic [WEIGHT_W-1:0] weight_r);
    return {credit_q != '0, weight_q} > {credit_r != '0, weight_r};
  endfunction

  // Next requester in index order after a one-hot position
  function automatic logic [NUM_REQS-1:0] rotate_next(logic [NUM_REQS-1:0] onehot);
    return {onehot[NUM_REQS-2:0], onehot[NUM_REQS-1]};
  endfunction

  // ===========================================================================
  // Credits
  // ===========================================================================
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      head_is_rd[r] = (head_kind[r] == KIND_RD);
      head_is_wr[r] = (head_kind[r] == KIND_WR);
    end
  end

  assign adm_row_rd = |(grant & head_row & ~head_write);
  assign adm_row_wr = |(grant & head_row & head_write);

  cou_qos_credit #(
      .ENTRIES(RD_ENTRIES),
      .RESV_W (RESV_RD_W)
  ) u_credit_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_resv         (cfg_r.resv_rd),
      .i_grant        (grant),
      .i_head_in_queue(head_is_rd),
      .i_retire_valid (i_rd_retire_valid),
      .i_retire_src   (i_rd_retire_src),
      .o_ok           (rd_ok),
      .o_resv         (rd_resv),
      .o_in_use       (rd_in_use)
  );

  cou_qos_credit #(
      .ENTRIES(WR_ENTRIES),
      .RESV_W (RESV_WR_W)
  ) u_credit_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_resv         (cfg_r.resv_wr),
      .i_grant        (grant),
      .i_head_in_queue(head_is_wr),
      .i_retire_valid (i_wr_retire_valid),
      .i_retire_src   (i_wr_retire_src),
      .o_ok           (wr_ok),
      .o_resv         (wr_resv),
      .o_in_use       (wr_in_use)
  );

  // Row queues are shared, without reservations. Their flags are prepared
  // for both admission outcomes, and the admission reaches the count a cycle
  // later, as in the column queues.
  always_comb begin
    row_rd_now  = row_rd_used_r + ROW_CNT_W'(row_rd_adm_r);
    row_wr_now  = row_wr_used_r + ROW_CNT_W'(row_wr_adm_r);
    row_rd_base = row_rd_now;
    row_wr_base = row_wr_now;
    if (i_row_retire_valid && !i_row_retire_write) begin
      row_rd_base = row_rd_now - 1'b1;
    end
    if (i_row_retire_valid && i_row_retire_write) begin
      row_wr_base = row_wr_now - 1'b1;
    end
  end

  assign row_rd_ok_nxt = (adm_row_rd && (row_rd_base < ROW_CNT_W'(ROW_ENTRIES - 1)))
                      || (!adm_row_rd && (row_rd_base < ROW_CNT_W'(ROW_ENTRIES)));
  assign row_wr_ok_nxt = (adm_row_wr && (row_wr_base < ROW_CNT_W'(ROW_ENTRIES - 1)))
                      || (!adm_row_wr && (row_wr_base < ROW_CNT_W'(ROW_ENTRIES)));
  assign row_rd_in_use_nxt = adm_row_rd || (row_rd_base != '0);
  assign row_wr_in_use_nxt = adm_row_wr || (row_wr_base != '0);
  assign row_rd_free_nxt = ROW_CNT_W'(ROW_ENTRIES) - row_rd_base - ROW_CNT_W'(adm_row_rd);

  // ===========================================================================
  // Row read entries kept
  // ===========================================================================
  // The ranks and the ports that need an entry are registered from this
  // cycle's heads and the row generator's flags, so the class reads only
  // flops. The generator's flags lag its queue by one cycle and the queue
  // lags the grant by two, so the row reads admitted in the last three
  // cycles count as waiting.
  assign row_waiting = NUM_REQS'(i_row_rd_wait);

  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      row_rd_head[r] = client[r] && head_row[r] && !head_write[r];
      row_want[r] = i_req_valid[r] && row_rd_head[r]
                 && (head_class[r] inside {HEAD_SPACE, HEAD_ELIGIBLE});
      row_read_adm[r] = adm_grant_r[r] && adm_head_r[r].row && !adm_head_r[r].write;
      for (int q = 0; q < NUM_REQS; q++) begin
        row_ahead_nxt[r][q] = client[r] && client[q] && (q != r) &&
            row_rank_ahead(i_row_credit[q], cfg_r.weight[q], i_row_credit[r], cfg_r.weight[r]);
      end
    end
  end

  assign row_need_nxt = row_want & ~row_waiting & ~row_read_adm & ~row_read_adm_r;
  assign row_need     = row_need_r & ~row_read_adm;

  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      row_need_ahead[r] = '0;
      for (int q = 0; q < NUM_REQS; q++) begin
        row_need_ahead[r] = row_need_ahead[r] + ROW_CNT_W'(row_ahead_r[r][q] && row_need[q]);
      end
      keep[r] = row_rd_head[r] && (row_need_ahead[r] >= row_rd_free_r) && !keep_spent[r]
             && !aged[r];
    end
  end

  // Cycles held by the class, cleared on the way out like the age. A head
  // that has used up the limit is not held again until it is admitted.
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      keep_cnt[r] = adm_grant_r[r] ? '0 : keep_cnt_r[r];
      keep_spent[r] = (keep_cnt[r] >= KEEP_W'(ROW_KEEP_LIMIT));
      keep_cnt_nxt[r] = !i_req_valid[r] ? '0
                      : (head_class[r] == HEAD_KEEP) ? keep_cnt[r] + 1'b1 : keep_cnt[r];
    end
  end

  // ===========================================================================
  // Holds by the row path
  // ===========================================================================
  cou_qos_excl u_excl (
      .i_head_row     (head_row),
      .i_head_write   (head_write),
      .i_head_bank    (head_bank),
      .i_head_row_addr(head_row_addr),
      .i_vba_state    (i_vba_state),
      .i_train_active (i_train_active),
      .i_token_valid  (i_token_valid),
      .i_token_vba    (i_token_vba),
      .i_entry        (i_entry),
      .i_adm_valid    (adm_out_valid),
      .i_adm          (adm_out),
      .o_owned        (owned),
      .o_block        (block),
      .o_token        (token)
  );

  // ===========================================================================
  // Head classes
  // ===========================================================================
  // Every head takes the first class that applies, in the order of the class
  // table, and all eligibility below follows from the class. Only a head
  // short of queue space stays in the round and may keep the turn.
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      head_row[r]      = i_req[r].row;
      head_write[r]    = i_req[r].write;
      head_bank[r]     = i_req[r].bank;
      head_row_addr[r] = i_req[r].row_addr;
      head_vba[r]      = bank_vba(i_req[r].bank);
      head_kind[r]     = {i_req[r].row, i_req[r].write};
      client[r]        = (r != MAINT_REQ);
      stopped[r]       = !i_admit_en || (i_train_active && client[r]);
      weighted[r]      = (cfg_r.weight[r] != '0);

      // Queue space
      unique case (head_kind[r])
        2'b00:   space_ok[r] = rd_ok[r];
        2'b01:   space_ok[r] = wr_ok[r];
        2'b10:   space_ok[r] = row_rd_ok_r;
        default: space_ok[r] = row_wr_ok_r;
      endcase
      unique case (head_kind[r])
        2'b00:   in_use[r] = rd_in_use;
        2'b01:   in_use[r] = wr_in_use;
        2'b10:   in_use[r] = row_rd_in_use_r;
        default: in_use[r] = row_wr_in_use_r;
      endcase
      resv_ok[r] = !head_row[r] && (head_write[r] ? wr_resv[r] : rd_resv[r]);

      if (stopped[r]) begin
        head_class[r] = HEAD_STOPPED;
      end else if (i_vba_block[head_vba[r]]) begin
        head_class[r] = HEAD_REFRESH;
      end else if (owned[r]) begin
        head_class[r] = HEAD_OWNED;
      end else if (block[r]) begin
        head_class[r] = HEAD_BLOCK;
      end else if (token[r]) begin
        head_class[r] = HEAD_TOKEN;
      end else if (!space_ok[r]) begin
        head_class[r] = HEAD_SPACE;
      end else if (keep[r]) begin
        head_class[r] = HEAD_KEEP;
      end else begin
        head_class[r] = HEAD_ELIGIBLE;
      end
    end
  end

  // The bank lookups arrive last, so they are applied last
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      eligible[r]    = i_req_valid[r] && (head_class[r] == HEAD_ELIGIBLE);
      short_space[r] = i_req_valid[r] && (head_class[r] == HEAD_SPACE);
      standing[r]    = eligible[r] || short_space[r];
      kept[r]        = i_req_valid[r] && (head_class[r] == HEAD_KEEP);
      covered[r]     = head_row[r] ? i_cover_row[r] : i_cover_col[r];
      able[r]        = standing[r] && weighted[r] && covered[r];
      ready[r]       = eligible[r] && weighted[r] && covered[r];
      owing[r]       = eligible[r] && weighted[r];
      aged_go[r]     = eligible[r] && aged[r];
      background[r]  = eligible[r] && !weighted[r];
    end
  end

  // Column heads held only by the row path's ownership count as pending
  // column work of their VBA for the row choice. Such a head keeps counting
  // after the ownership ends until it is admitted, so that the aged-row token
  // is not taken on its VBA in between. A head held by block order waits for
  // a queued row of its own VBA, so it never counts.
  always_comb begin
    col_held_nxt = '0;
    for (int r = 0; r < NUM_REQS; r++) begin
      vba_wait[r] = i_req_valid[r] && !head_row[r]
                 && (((head_class[r] == HEAD_OWNED) && !block[r])
                     || (vba_wait_r[r] && (head_class[r] inside {HEAD_ELIGIBLE, HEAD_SPACE})));
      if (vba_wait[r]) begin
        col_held_nxt[head_vba[r]] = 1'b1;
      end
    end
  end

  assign o_head_row = head_row;
  // A kept row read counts for the refill as if it stood in the round, so
  // that a refill does not clip the deficit of a port whose row waits. It
  // never holds the turn, so it stays out of able.
  assign o_want     = (standing | kept) & weighted;
  assign o_able     = able | (kept & weighted & covered);
  assign o_col_held = col_held_r;

  // ===========================================================================
  // Selection
  // ===========================================================================
  // The holder is the first covered weighted requester from the turn, so a
  // turn that lands on a requester without a head passes on at once rather
  // than to whichever head happens to be ready. A holder short of space
  // blocks others from its own queue, except for entries they have reserved.
  assign holder     = pick_turn(able, turn_ahead);

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic [NUM_REQS-1:0] column;
      for (int r = 0; r < NUM_REQS; r++) begin
        column[r] = head_kind[r][k];
      end
      turn_kind[k] = |(holder & column);
    end
    for (int r = 0; r < NUM_REQS; r++) begin
      alt_ok[r] = (head_kind[r] != turn_kind) || resv_ok[r];
    end
  end

  assign turn_wait = |(holder & short_space & in_use);
  assign any_aged  = |aged_go;
  assign any_ready = |ready;
  assign any_owing = |owing;

  // Requester q is ahead of r when it comes first counting from the turn
  assign turn_from = mask_from(turn_oh_r);

  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      for (int q = 0; q < NUM_REQS; q++) begin
        turn_ahead[r][q] = (turn_from[q] && !turn_from[r])
                        || ((turn_from[q] == turn_from[r]) && (q < r));
      end
    end
  end

  // Every class is picked in parallel, and the class only selects the result
  assign pick_aged            = pick_turn(aged_go, turn_ahead);
  assign pick_wait            = pick_turn(ready & alt_ok, turn_ahead);
  assign pick_wait_owing      = pick_turn(owing & alt_ok, turn_ahead);
  assign pick_ready           = pick_turn(ready, turn_ahead);
  assign pick_owing           = pick_turn(owing, turn_ahead);
  assign pick_background      = pick_turn(background, turn_ahead);
  assign pick_wait_background = pick_turn(background & alt_ok, turn_ahead);
  assign pick_round           = any_ready ? pick_ready : pick_owing;

  always_comb begin
    if (any_aged) begin
      grant = pick_aged;
    end else if (turn_wait) begin
      grant = (|(ready & alt_ok)) ? pick_wait : any_owing ? pick_wait_owing : pick_wait_background;
    end else if (any_owing) begin
      grant = pick_round;
    end else begin
      grant = pick_background;
    end
    round_pick = !any_aged && !turn_wait && any_owing;
  end

  // Visit length. Each flag is prepared for the requester being picked, so
  // the pick only selects it.
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      run_if[r] = (turn_oh_r[r] ? run_r : '0) + WEIGHT_W'(1);
      end_if[r] = head_row[r] || (run_if[r] >= cfg_r.weight[r]);
    end
  end

  assign visit_end   = |(pick_round & end_if);
  assign turn_oh_nxt = !round_pick ? turn_oh_r : visit_end ? rotate_next(pick_round) : pick_round;

  always_comb begin
    run_pick = '0;
    for (int r = 0; r < NUM_REQS; r++) begin
      run_pick = run_pick | ({WEIGHT_W{pick_round[r]}} & run_if[r]);
    end
    run_nxt = !round_pick ? run_r : visit_end ? '0 : run_pick;
  end

  assign o_req_grant = grant;

  // ===========================================================================
  // Admission output
  // ===========================================================================
  // Every head and the grant are registered as they are, and the admitted
  // head is selected after the register. The grant then drives a few flops
  // rather than a select of every request bit, which keeps its load, and so
  // o_req_grant, off a buffer tree.
  always_comb begin
    for (int k = 0; k < $bits(req_id_t); k++) begin
      logic [NUM_REQS-1:0] column;
      for (int r = 0; r < NUM_REQS; r++) begin
        column[r] = ((r >> k) & 1) != 0;
      end
      adm_out.src[k] = |(adm_grant_r & column);
    end
    for (int b = 0; b < $bits(req_t); b++) begin
      logic [NUM_REQS-1:0] column;
      for (int r = 0; r < NUM_REQS; r++) begin
        column[r] = adm_head_r[r][b];
      end
      adm_out.req[b] = |(adm_grant_r & column);
    end
  end

  assign adm_out_valid = |adm_grant_r;
  assign o_adm_valid   = adm_out_valid;
  assign o_adm         = adm_out;

  // ===========================================================================
  // Head age
  // ===========================================================================
  // The registers hold the age of every head as if it stayed, and last
  // cycle's grant clears it on the way out, so the grant only goes to flops.
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      age[r] = adm_grant_r[r] ? '0 : age_r[r];
      aged[r] = aged_r[r] && !adm_grant_r[r];
      age_kept[r] = (age[r] != '1) ? age[r] + 1'b1 : age[r];
      age_nxt[r] = !i_req_valid[r] ? '0 : age_kept[r];
      aged_nxt[r] = i_req_valid[r] && (cfg_r.age_cap != '0)
                 && (age_kept[r] > AGE_CNT_W'(cfg_r.age_cap));
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_oh_r       <= NUM_REQS'(1);
      run_r           <= '0;
      adm_grant_r     <= '0;
      row_rd_used_r   <= '0;
      row_wr_used_r   <= '0;
      row_rd_adm_r    <= 1'b0;
      row_wr_adm_r    <= 1'b0;
      row_rd_ok_r     <= 1'b1;
      row_wr_ok_r     <= 1'b1;
      row_rd_in_use_r <= 1'b0;
      row_wr_in_use_r <= 1'b0;
      col_held_r      <= '0;
      vba_wait_r      <= '0;
      age_r           <= '0;
      aged_r          <= '0;
      row_read_adm_r  <= '0;
      row_need_r      <= '0;
      row_ahead_r     <= '0;
      row_rd_free_r   <= ROW_CNT_W'(ROW_ENTRIES);
      keep_cnt_r      <= '0;
    end else begin
      turn_oh_r       <= turn_oh_nxt;
      run_r           <= run_nxt;
      adm_grant_r     <= grant;
      row_rd_used_r   <= row_rd_base;
      row_wr_used_r   <= row_wr_base;
      row_rd_adm_r    <= adm_row_rd;
      row_wr_adm_r    <= adm_row_wr;
      row_rd_ok_r     <= row_rd_ok_nxt;
      row_wr_ok_r     <= row_wr_ok_nxt;
      row_rd_in_use_r <= row_rd_in_use_nxt;
      row_wr_in_use_r <= row_wr_in_use_nxt;
      col_held_r      <= col_held_nxt;
      vba_wait_r      <= vba_wait & ~grant;
      age_r           <= age_nxt;
      aged_r          <= aged_nxt;
      row_read_adm_r  <= row_read_adm;
      row_need_r      <= row_need_nxt;
      row_ahead_r     <= row_ahead_nxt;
      row_rd_free_r   <= row_rd_free_nxt;
      keep_cnt_r      <= keep_cnt_nxt;
    end
  end

  // The configuration is loaded in reset as well, so it is current when reset
  // ends. The quantum and deficit cap are used by the deficit unit.
  always_ff @(posedge i_clk) begin
    cfg_r <= i_cfg;
  end

  // Heads of every cycle, read only with a grant
  always_ff @(posedge i_clk) begin
    adm_head_r <= i_req;
  end

  logic unused_cfg;
  assign unused_cfg = ^{cfg_r.quantum, cfg_r.deficit_cap, cfg_r.row_age};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Admission of this cycle as the output will show it
  logic adm_valid_nxt;
  adm_t adm_nxt;

  always_comb begin
    adm_nxt = '0;
    for (int r = 0; r < NUM_REQS; r++) begin
      if (grant[r]) begin
        adm_nxt.src = req_id_t'(r);
        adm_nxt.req = i_req[r];
      end
    end
  end

  assign adm_valid_nxt = |grant;

  // One admission per cycle, to a valid head
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_grant));

  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_grant & ~i_req_valid) == '0);

  a_admit_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_valid_nxt |-> i_admit_en);

  a_train_maint_only :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    adm_valid_nxt && i_train_active |-> (adm_nxt.src == req_id_t'(MAINT_REQ)));

  // Nothing is admitted to a VBA closed by refresh
  a_vba_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_valid_nxt |-> !i_vba_block[bank_vba(
      adm_nxt.req.bank
  )]);

  // Admission is never idle while a weighted head could be admitted, nor
  // while a background head could be and no weighted head is eligible. While
  // the turn holder waits for space, only heads of another queue or with
  // space by their own right count.
  logic [NUM_REQS-1:0] admissible;

  assign admissible = turn_wait ? alt_ok : '1;

  a_work_conserving :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (|(owing & admissible)) || (!any_owing && (|(background & admissible))) |-> adm_valid_nxt);

  // Row queues within their four entries, retires only for entries in use
  a_row_queues :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (row_rd_now <= ROW_CNT_W'(ROW_ENTRIES)) && (row_wr_now <= ROW_CNT_W'(ROW_ENTRIES))
    && (row_rd_ok_r == (row_rd_now < ROW_CNT_W'(ROW_ENTRIES)))
    && (row_wr_ok_r == (row_wr_now < ROW_CNT_W'(ROW_ENTRIES)))
    && (row_rd_in_use_r == (row_rd_now != '0)) && (row_wr_in_use_r == (row_wr_now != '0)));

  a_row_retire_held :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_row_retire_valid |-> (i_row_retire_write ? row_wr_in_use_r : row_rd_in_use_r));

  a_row_rd_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_row_rd |-> row_rd_ok_r);

  a_row_wr_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_row_wr |-> row_wr_ok_r);

  // Every admission is of an eligible head
  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~eligible) == '0);

  // No column request is admitted to a VBA that the row path owns or whose
  // row holds the aged-row token, nor past a queued row of its block
  a_col_excl :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    adm_valid_nxt && !adm_nxt.req.row
    |-> !(i_vba_state[bank_vba(
      adm_nxt.req.bank
  )] inside {VBA_READING, VBA_WRITING}) &&
      !(i_token_valid && !i_train_active && (i_token_vba == bank_vba(
      adm_nxt.req.bank
  ))) && !(|(grant & block)));

  // Turn state, and a visit never longer than the holder's weight
  logic turn_state_ok;

  assign turn_state_ok = $onehot(turn_oh_r);

  a_turn_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) turn_state_ok);

  logic [WEIGHT_W-1:0] turn_weight;

  always_comb begin
    turn_weight = '0;
    for (int r = 0; r < NUM_REQS; r++) begin
      turn_weight = turn_weight | ({WEIGHT_W{turn_oh_r[r]}} & cfg_r.weight[r]);
    end
  end

  // A weight rewrite in the middle of a visit may leave the count above the
  // new weight until the visit ends.
  logic                              weight_moved_r;
  logic [NUM_REQS-1:0][WEIGHT_W-1:0] weight_last_r;

  always_ff @(posedge i_clk) begin
    weight_last_r <= cfg_r.weight;
    if (!i_rst_n) begin
      weight_moved_r <= 1'b0;
    end else if (cfg_r.weight != weight_last_r) begin
      weight_moved_r <= 1'b1;
    end else if (run_r == '0) begin
      weight_moved_r <= 1'b0;
    end
  end

  a_visit_length :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    !weight_moved_r && (cfg_r.weight == weight_last_r)
    |-> ((run_r == '0) || (run_r < turn_weight)));

  // A kept head is a client row read with an entry free, at least as many
  // ports ahead of it need an entry as are free, it has been kept for less
  // than the limit and it is not aged. No requester ranks ahead of itself or
  // of one that ranks ahead of it, so the first of the ports that need an
  // entry is never kept.
  for (genvar r = 0; r < NUM_REQS; r++) begin : g_keep
    a_keep_rule :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[r] && (head_class[r] == HEAD_KEEP)
      |-> row_rd_head[r] && (row_rd_free_r != '0)
          && ($countones(
        row_ahead_r[r] & row_need
    ) >= int'(row_rd_free_r)) && (32'(keep_cnt[r]) < ROW_KEEP_LIMIT) && !aged[r]);

    a_keep_only :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[r] && (head_class[r] == HEAD_ELIGIBLE) && row_rd_head[r]
      |-> ($countones(
        row_ahead_r[r] & row_need
    ) < int'(row_rd_free_r)) || (32'(keep_cnt[r]) >= ROW_KEEP_LIMIT) || aged[r]);

    a_keep_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(keep_cnt_r[r]) <= ROW_KEEP_LIMIT);

    a_keep_wanted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kept[r] && weighted[r] |-> o_want[r] && (o_able[r] == covered[r]));

    for (genvar q = 0; q < NUM_REQS; q++) begin : g_pair
      a_keep_rank_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(row_ahead_r[r][q] && row_ahead_r[q][r]));
    end
  end

  a_keep_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(row_rd_free_r) == ROW_ENTRIES - 32'(row_rd_now));

  // Admission output one cycle after its grant
  a_adm_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (o_adm_valid == $past(
      adm_valid_nxt
  )) && (!o_adm_valid || (o_adm == $past(
      adm_nxt
  ))));

`endif

endmodule
