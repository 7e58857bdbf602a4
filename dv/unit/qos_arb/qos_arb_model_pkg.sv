// =============================================================================
// qos_arb_model_pkg.sv : cycle reference model of the QoS admission rules
// =============================================================================

package qos_arb_model_pkg;
  import cou_pkg::*;

  // ===========================================================================
  // Inputs of one cycle
  // ===========================================================================
  typedef struct {
    bit                 valid[NUM_REQS];
    req_t               req[NUM_REQS];
    qos_cfg_t           cfg;
    bit                 admit_en;
    bit                 train;

    // Row path: VBAs owned by a chosen or running sequence, the aged-row
    // token and the queued rows (reads in entries 0 to 3, writes in 4 to 7)
    bit [NUM_VBAS-1:0]  owned;
    bit                 token_valid;
    int                 token_vba;
    bit                 ent_valid[ROW_QUEUE_N];
    int                 ent_vba  [ROW_QUEUE_N];
    int                 ent_row  [ROW_QUEUE_N];
    int                 ent_src  [ROW_QUEUE_N];
    bit                 rd_retire;
    int                 rd_retire_src;
    bit                 wr_retire;
    int                 wr_retire_src;
    bit                 row_retire;
    bit                 row_retire_write;
    bit [NUM_VBAS-1:0]  vba_block;

    // Row round of the row command generator: credit of each requester, and
    // the ports it reports with a row read waiting to be chosen
    int                 row_credit[NUM_REQS];
    bit                 row_rd_wait[NUM_PORTS];

    // The other pseudo-channel's arbiter, which shares the deficits: its
    // eligible and covered weighted heads, its grant and the kind of its
    // granted head
    bit [NUM_REQS-1:0] other_want;
    bit [NUM_REQS-1:0] other_able;
    int                other_grant;
    bit                other_row;
  } arb_in_t;

  // ===========================================================================
  // Model
  // ===========================================================================
  class qos_arb_model;
    localparam int ROW_COST = 64;
    localparam int ROW_QUEUE = 4;
    localparam int ROW_HOLD = 4;
    localparam int DEFICIT_MIN = -65536;
    localparam int AGE_MAX = 8191;

    // State. The deficits are kept for the channel, the turn and visit for
    // this pseudo-channel.
    int       deficit            [NUM_REQS];
    int       last_refill        [NUM_REQS];
    int       turn;
    int       run;

    // Cycles left of the refill hold after a row admission
    int       row_hold           [NUM_REQS];

    // Retire reports and the configuration are registered in the arbiter,
    // so they act one cycle after they are presented
    bit       rd_retire_late;
    int       rd_retire_src_late;
    bit       wr_retire_late;
    int       wr_retire_src_late;
    qos_cfg_t cfg_late;
    qos_cfg_t cfg_now;
    int       age                [NUM_REQS];
    int       rd_used            [NUM_REQS];
    int       wr_used            [NUM_REQS];
    int       row_rd_used;
    int       row_wr_used;

    // The admission register holds last cycle's grant, which the row queue
    // shows only a cycle later, so a row there counts for the block order
    bit       last_adm;
    bit       last_adm_row;
    bit       last_adm_write;
    int       last_adm_bank;
    int       last_adm_row_addr;
    int       last_adm_src;

    // Reservation flags and the age flag are registered in the design, so
    // they follow the configuration of the previous cycle. The first cycle
    // after reset sees no column space.
    bit       fresh;
    int       prev_resv_rd       [NUM_REQS];
    int       prev_resv_wr       [NUM_REQS];
    int       prev_age_cap;

    // Row entries kept: the row read heads that stood for an entry, the
    // round credits and weights and the waiting rows as they were in the
    // previous cycle, and the row read admissions of the last three cycles
    bit       last_row_want      [NUM_REQS];
    int       last_row_credit    [NUM_REQS];
    int       last_row_weight    [NUM_REQS];
    bit       last_row_rd_wait   [NUM_REQS];
    bit       row_rd_recent      [3][NUM_REQS];
    int       keep_ahead         [NUM_REQS];
    int       keep_count         [NUM_REQS];

    // Per-cycle decisions, kept for the testbench checks
    bit       refill;
    bit       refill_want        [NUM_REQS];
    bit       refill_able        [NUM_REQS];
    bit       round_pick;
    bit       owing_pick;
    bit       aged               [NUM_REQS];
    bit       eligible           [NUM_REQS];
    head_class_e head_class      [NUM_REQS];
    bit       blocked            [NUM_REQS];
    bit       block_hold         [NUM_REQS];
    bit [NUM_VBAS-1:0] held_vba;
    bit       vba_wait           [NUM_REQS];
    bit       owing              [NUM_REQS];
    bit       space_ok           [NUM_REQS];
    bit       weighted           [NUM_REQS];
    int       expected;
    int       charged            [NUM_REQS];

    function new();
      reset();
    endfunction

    function void reset();
      for (int r = 0; r < NUM_REQS; r++) begin
        deficit[r]     = 0;
        last_refill[r] = 0;
        age[r]         = 0;
        rd_used[r]     = 0;
        wr_used[r]     = 0;
        charged[r]     = 0;
        row_hold[r]    = 0;
      end
      foreach (prev_resv_rd[r]) begin
        prev_resv_rd[r] = 0;
        prev_resv_wr[r] = 0;
      end
      prev_age_cap       = 0;
      fresh              = 1;
      rd_retire_late     = 0;
      rd_retire_src_late = 0;
      wr_retire_late     = 0;
      wr_retire_src_late = 0;
      cfg_late           = '0;
      turn               = 0;
      run                = 0;
      row_rd_used        = 0;
      row_wr_used        = 0;
      last_adm           = 0;
      held_vba           = '0;
      foreach (vba_wait[r]) vba_wait[r] = 0;
      for (int r = 0; r < NUM_REQS; r++) begin
        last_row_want[r]    = 0;
        last_row_credit[r]  = 0;
        last_row_weight[r]  = 0;
        last_row_rd_wait[r] = 0;
        keep_ahead[r]       = 0;
        keep_count[r]       = 0;
        foreach (row_rd_recent[k]) row_rd_recent[k][r] = 0;
      end
    endfunction

    // Requester q ranks ahead of r in the row round
    static function bit row_rank_ahead(int credit_q, int weight_q, int credit_r, int weight_r);
      if ((credit_q != 0) != (credit_r != 0)) return credit_q != 0;
      return weight_q > weight_r;
    endfunction

    static function bit client_row_read(int r, req_t q);
      return (r != MAINT_REQ) && q.row && !q.write;
    endfunction

    // Ports that need a row read entry ahead of client port r, from the
    // previous cycle: they rank ahead of r, stood with a row read head, were
    // not reported with a waiting row read and were not admitted one in the
    // last three cycles
    function int need_ahead(int r);
      int count;
      count = 0;
      for (int q = 0; q < NUM_PORTS; q++) begin
        bit recent;
        recent = row_rd_recent[0][q] || row_rd_recent[1][q] || row_rd_recent[2][q];
        if (q != r && r != MAINT_REQ
            && row_rank_ahead(last_row_credit[q], last_row_weight[q], last_row_credit[r],
                              last_row_weight[r])
            && last_row_want[q] && !last_row_rd_wait[q] && !recent) begin
          count++;
        end
      end
      return count;
    endfunction

    static function int vba_of(int bank);
      return ((bank >> 3) << 2) | (bank & 3);
    endfunction

    static function int bank_a(int vba);
      return ((vba >> 2) << 3) | (vba & 3);
    endfunction

    // A head waits for a queued row of its 4 KB block where admission order
    // must hold: a column request behind a row write of any port, and a
    // write, WR_row included, behind a row read of its own port
    function bit block_held(arb_in_t in, int r, req_t q);
      int vba;
      vba = vba_of(q.bank);
      for (int e = 0; e < ROW_QUEUE_N; e++) begin
        if (in.ent_valid[e] && in.ent_vba[e] == vba && in.ent_row[e] == int'(q.row_addr)
            && (((e >= ROW_QUEUE_N / 2) && !q.row)
                || ((e < ROW_QUEUE_N / 2) && q.write && in.ent_src[e] == r))) begin
          return 1;
        end
      end
      return last_adm && last_adm_row && vba_of(last_adm_bank) == vba
          && last_adm_row_addr == int'(q.row_addr)
          && ((last_adm_write && !q.row) || (!last_adm_write && q.write && last_adm_src == r));
    endfunction

    // Reservation rule for one column queue: a free entry by the requester's
    // own right while it holds none or is under its reservation, otherwise
    // while the free entries exceed the others' unused reservations
    static function bit own_right(int used[NUM_REQS], int resv[NUM_REQS], int total, int r);
      int in_use;
      in_use = 0;
      foreach (used[x]) in_use += used[x];
      return (in_use < total) && ((used[r] == 0) || (used[r] < resv[r]));
    endfunction

    static function bit may_take(int used[NUM_REQS], int resv[NUM_REQS], int total, int r);
      int in_use;
      int others;
      in_use = 0;
      others = 0;
      foreach (used[x]) in_use += used[x];
      foreach (used[x]) if (x != r && resv[x] > used[x]) others += resv[x] - used[x];
      if (total - in_use == 0) return 0;
      if (own_right(used, resv, total, r)) return 1;
      return (total - in_use) > others;
    endfunction

    function int cost_of(req_t q);
      return q.row ? ROW_COST : 1;
    endfunction

    function int kind_of(req_t q);
      return {q.row, q.write};
    endfunction

    // =========================================================================
    // Expected grant of this cycle, -1 for none
    // =========================================================================
    function int evaluate(arb_in_t in);
      int resv_rd[NUM_REQS];
      int resv_wr[NUM_REQS];
      bit able[NUM_REQS];
      bit want[NUM_REQS];
      bit standing[NUM_REQS];
      bit ready[NUM_REQS];
      bit in_use[NUM_REQS];
      bit own_resv[NUM_REQS];
      bit cand[NUM_REQS];
      bit any_aged;
      bit any_ready;
      bit any_owing;
      bit any_able;
      bit any_want;
      bit turn_wait;
      int holder;
      int sum_rd;
      int sum_wr;

      cfg_now = in.cfg;
      if (fresh) cfg_late = in.cfg;
      in.cfg = cfg_late;

      foreach (resv_rd[r]) begin
        resv_rd[r] = prev_resv_rd[r];
        resv_wr[r] = prev_resv_wr[r];
      end
      sum_rd = 0;
      sum_wr = 0;
      foreach (rd_used[r]) sum_rd += rd_used[r];
      foreach (wr_used[r]) sum_wr += wr_used[r];

      any_aged = 0;
      any_ready = 0;
      any_owing = 0;
      any_able = 0;
      any_want = 0;
      for (int r = 0; r < NUM_REQS; r++) begin
        req_t q;
        bit   stopped;
        int   vba;
        q       = in.req[r];
        vba     = vba_of(q.bank);
        stopped = !in.admit_en || (in.train && (r != MAINT_REQ));
        case (kind_of(
            q
        ))
          0: begin
            space_ok[r] = !fresh && may_take(rd_used, resv_rd, RD_ENTRIES, r);
            in_use[r]   = sum_rd != 0;
            own_resv[r] = !fresh && own_right(rd_used, resv_rd, RD_ENTRIES, r);
          end
          1: begin
            space_ok[r] = !fresh && may_take(wr_used, resv_wr, WR_ENTRIES, r);
            in_use[r]   = sum_wr != 0;
            own_resv[r] = !fresh && own_right(wr_used, resv_wr, WR_ENTRIES, r);
          end
          2: begin
            space_ok[r] = row_rd_used < ROW_QUEUE;
            in_use[r]   = row_rd_used != 0;
            own_resv[r] = 0;
          end
          default: begin
            space_ok[r] = row_wr_used < ROW_QUEUE;
            in_use[r]   = row_wr_used != 0;
            own_resv[r] = 0;
          end
        endcase
        weighted[r] = in.cfg.weight[r] != 0;
        block_hold[r] = block_held(in, r, q);

        aged[r] = (prev_age_cap != 0) && (age[r] > prev_age_cap);

        // Class table, first match. A row read is kept for at most
        // ROW_KEEP_LIMIT cycles, and never once it is aged.
        if (stopped) head_class[r] = HEAD_STOPPED;
        else if (in.vba_block[vba]) head_class[r] = HEAD_REFRESH;
        else if (!q.row && in.owned[vba]) head_class[r] = HEAD_OWNED;
        else if (block_hold[r]) head_class[r] = HEAD_BLOCK;
        else if (!q.row && in.token_valid && in.token_vba == vba && !in.train) head_class[r] = HEAD_TOKEN;
        else if (!space_ok[r]) head_class[r] = HEAD_SPACE;
        else if (client_row_read(r, q) && need_ahead(r) >= ROW_QUEUE - row_rd_used
                 && keep_count[r] < ROW_KEEP_LIMIT && !aged[r]) begin
          head_class[r] = HEAD_KEEP;
        end else head_class[r] = HEAD_ELIGIBLE;
        keep_ahead[r] = need_ahead(r);

        eligible[r] = in.valid[r] && head_class[r] == HEAD_ELIGIBLE;
        standing[r] = in.valid[r] && head_class[r] inside {HEAD_ELIGIBLE, HEAD_SPACE};
        blocked[r]  = in.valid[r] && !standing[r];
        want[r]     = standing[r] && weighted[r];
        able[r]     = want[r] && (deficit[r] >= cost_of(q));
        ready[r] = able[r] && eligible[r];
        owing[r] = eligible[r] && weighted[r];
        if (owing[r]) any_owing = 1;
        if (eligible[r] && aged[r]) any_aged = 1;

        // A kept head counts for the refill as one that stands, but never
        // holds the turn
        refill_want[r] = (want[r] || (in.valid[r] && head_class[r] == HEAD_KEEP)) && weighted[r];
        refill_able[r] = refill_want[r] && (deficit[r] >= cost_of(q));
        if (refill_want[r]) any_want = 1;
        if (refill_able[r]) any_able = 1;
        if (ready[r]) any_ready = 1;
      end

      // Column heads that wait for their VBA, shown a cycle later to the row
      // choice: held by the row path's ownership and otherwise eligible or
      // short of space, the token aside. A head that waited still waits once
      // the ownership ends, until it is admitted, so that the token stays
      // free on its VBA.
      held_vba = '0;
      for (int r = 0; r < NUM_REQS; r++) begin
        vba_wait[r] = in.valid[r] && !in.req[r].row
                   && ((head_class[r] == HEAD_OWNED && !block_hold[r])
                       || (vba_wait[r] && head_class[r] inside {HEAD_ELIGIBLE, HEAD_SPACE}));
        if (vba_wait[r]) held_vba[vba_of(in.req[r].bank)] = 1;
      end

      // The holder is the first covered weighted requester from the turn
      holder = -1;
      for (int i = 0; i < NUM_REQS; i++) begin
        if (able[(turn+i)%NUM_REQS]) begin
          holder = (turn + i) % NUM_REQS;
          break;
        end
      end
      turn_wait = (holder >= 0) && (head_class[holder] == HEAD_SPACE) && in_use[holder];

      // Uncovered weighted heads with space are admitted when no covered
      // one is, charged below zero
      round_pick    = 0;
      owing_pick    = 0;
      foreach (cand[r]) cand[r] = 0;
      if (any_aged) begin
        foreach (cand[r]) cand[r] = eligible[r] && aged[r];
      end else if (turn_wait) begin
        bit any_alt;
        any_alt = 0;
        foreach (cand[r]) begin
          cand[r] = ready[r] && ((kind_of(in.req[r]) != kind_of(in.req[holder])) || own_resv[r]);
          if (cand[r]) any_alt = 1;
        end
        if (!any_alt) begin
          foreach (cand[r]) begin
            cand[r] = owing[r] && ((kind_of(in.req[r]) != kind_of(in.req[holder])) || own_resv[r]);
          end
        end

        // Background heads under the same limit, when no weighted head is
        // eligible
        if (!any_owing) begin
          foreach (cand[r]) begin
            cand[r] = eligible[r] && !weighted[r]
                   && ((kind_of(in.req[r]) != kind_of(in.req[holder])) || own_resv[r]);
          end
        end
      end else if (any_ready) begin
        foreach (cand[r]) cand[r] = ready[r];
        round_pick = 1;
      end else if (any_owing) begin
        foreach (cand[r]) cand[r] = owing[r];
        round_pick = 1;
        owing_pick = 1;
      end else begin
        // Weight 0 only when no weighted head is eligible. Weighted heads
        // short of space are not eligible.
        foreach (cand[r]) cand[r] = eligible[r] && !weighted[r];
      end

      expected = -1;
      for (int i = 0; i < NUM_REQS; i++) begin
        int r;
        r = (turn + i) % NUM_REQS;
        if (cand[r]) begin
          expected = r;
          break;
        end
      end

      // Refill for the channel: a weighted head is eligible on either
      // pseudo-channel and none of them is covered. A requester admitted a
      // row in the last ROW_HOLD cycles that still covers another row holds
      // the refill back.
      refill = (any_want || (in.other_want != '0)) && !any_able && (in.other_able == '0);
      for (int r = 0; r < NUM_REQS; r++) begin
        if (row_hold[r] > 0 && weighted[r] && deficit[r] >= ROW_COST) refill = 0;
      end
      return expected;
    endfunction

    // =========================================================================
    // State update with the grant that was made
    // =========================================================================
    function void update(arb_in_t in, int grant);

      in.cfg = cfg_late;
      if (grant >= 0) vba_wait[grant] = 0;

      // Row entries kept: this cycle's view, used in the next
      for (int r = 0; r < NUM_REQS; r++) begin
        last_row_want[r] = in.valid[r] && client_row_read(r, in.req[r])
                        && (head_class[r] inside {HEAD_SPACE, HEAD_ELIGIBLE});
        last_row_credit[r] = in.row_credit[r];
        last_row_weight[r] = int'(in.cfg.weight[r]);
        last_row_rd_wait[r] = (r < NUM_PORTS) && in.row_rd_wait[r % NUM_PORTS];
        row_rd_recent[2][r] = row_rd_recent[1][r];
        row_rd_recent[1][r] = row_rd_recent[0][r];
        row_rd_recent[0][r] = (grant == r) && client_row_read(r, in.req[r]);
      end

      // Deficits, charged by both pseudo-channels
      for (int r = 0; r < NUM_REQS; r++) begin
        if (in.cfg.weight[r] != 0) begin
          if (grant == r) begin
            deficit[r] -= cost_of(in.req[r]);
            charged[r] += cost_of(in.req[r]);
          end
          if (in.other_grant == r) begin
            deficit[r] -= in.other_row ? ROW_COST : 1;
          end
          if (deficit[r] < DEFICIT_MIN) deficit[r] = DEFICIT_MIN;
          if (refill) begin
            deficit[r] += last_refill[r];
            if (deficit[r] > int'(in.cfg.deficit_cap)) deficit[r] = in.cfg.deficit_cap;
          end
        end
        // Weight times quantum, at most the cap, takes one cycle to reach
        // the refill
        last_refill[r] = int'(in.cfg.weight[r]) * int'(in.cfg.quantum);
        if (last_refill[r] > int'(in.cfg.deficit_cap)) last_refill[r] = in.cfg.deficit_cap;
      end

      // Refill hold, restarted by a row admission on either pseudo-channel
      for (int r = 0; r < NUM_REQS; r++) begin
        if ((grant == r && in.req[r].row) || (in.other_grant == r && in.other_row)) row_hold[r] = ROW_HOLD;
        else if (row_hold[r] > 0) row_hold[r]--;
      end

      // A visit lasts up to the holder's weight in admissions and ends at a
      // row request, and the turn then passes to the next requester
      if (round_pick && grant >= 0) begin
        int run_if;
        run_if = ((turn == grant) ? run : 0) + 1;
        if (in.req[grant].row || (run_if >= int'(in.cfg.weight[grant]))) begin
          turn = (grant + 1) % NUM_REQS;
          run  = 0;
        end else begin
          turn = grant;
          run  = run_if;
        end
      end

      // Head age
      for (int r = 0; r < NUM_REQS; r++) begin
        if (!in.valid[r] || grant == r) age[r] = 0;
        else if (age[r] < AGE_MAX) age[r]++;
        if (!in.valid[r] || grant == r) keep_count[r] = 0;
        else if (head_class[r] == HEAD_KEEP) keep_count[r]++;
      end

      // Credits
      if (grant >= 0) begin
        req_t q;
        q = in.req[grant];
        if (q.row && q.write) row_wr_used++;
        else if (q.row) row_rd_used++;
        else if (q.write) wr_used[grant]++;
        else rd_used[grant]++;
      end
      if (rd_retire_late) rd_used[rd_retire_src_late]--;
      if (wr_retire_late) wr_used[wr_retire_src_late]--;
      rd_retire_late     = in.rd_retire;
      rd_retire_src_late = in.rd_retire_src;
      wr_retire_late     = in.wr_retire;
      wr_retire_src_late = in.wr_retire_src;
      if (in.row_retire && in.row_retire_write) row_wr_used--;
      if (in.row_retire && !in.row_retire_write) row_rd_used--;

      foreach (prev_resv_rd[r]) begin
        prev_resv_rd[r] = in.cfg.resv_rd[r];
        prev_resv_wr[r] = in.cfg.resv_wr[r];
      end
      prev_age_cap = in.cfg.age_cap;
      fresh        = 0;
      cfg_late     = cfg_now;

      last_adm = grant >= 0;
      if (grant >= 0) begin
        last_adm_row      = in.req[grant].row;
        last_adm_write    = in.req[grant].write;
        last_adm_bank     = in.req[grant].bank;
        last_adm_row_addr = int'(in.req[grant].row_addr);
        last_adm_src      = grant;
      end
    endfunction

  endclass

endpackage
