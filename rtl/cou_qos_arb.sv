// =============================================================================
// cou_qos_arb.sv : per pseudo-channel DWRR admission with exclusion
// =============================================================================

module cou_qos_arb
  import cou_pkg::*;
#(
    // Cycles between an admission and its first appearance in i_col_pending or
    // i_row_pending. Own admissions are covered for that long.
    parameter int PENDING_LAG = 1,
    // Cycles for which a weighted requester whose queue ran empty still
    // holds back the refill, see the refill rule below.
    parameter int REFILL_HOLD = 128
) (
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

    // Pending work per path, for bank exclusion
    input logic [NUM_BANKS-1:0] i_col_pending,
    input logic [ NUM_VBAS-1:0] i_row_pending
);

  // Round and refill rule
  //
  // turn_r names the weighted requester that holds the round. It is admitted
  // whenever it is ready (head valid, not stopped or held, queue space, and a
  // deficit of at least the head's cost), and keeps the turn until it is not.
  // If it only lacks queue space while entries of that queue are in use, it
  // keeps the turn, and others are admitted meanwhile only into another queue
  // or into their own reserved entries. Otherwise the next ready weighted
  // requester in index order after turn_r is admitted and takes the turn.
  //
  // A refill happens in a cycle in which at least one weighted requester is
  // eligible (head valid, not stopped, not held by exclusion or a claim) and
  // no eligible weighted requester has a deficit covering its head's cost. At
  // a refill every weighted requester, idle or not, gains weight x quantum,
  // and the result is clamped to the deficit cap, so an idle requester banks
  // at most the cap. Requesters of weight 0 are neither refilled nor charged.
  //
  // A weighted requester whose head went away less than REFILL_HOLD cycles
  // ago, and whose deficit still covers the kind of its last head, also holds
  // back the refill. A port with few requests outstanding empties its queue
  // between returns, and without the hold the refill would fire in such a gap
  // and clamp its unspent deficit to the cap, so its share would follow its
  // outstanding limit rather than its weight.
  //
  // Ahead of the round, an aged head that is admissible is admitted first,
  // in index order from turn_r, and charged, so its deficit may go negative.
  // Weight 0 requesters are admitted only when no weighted requester is
  // eligible.

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int DEF_W = DEFICIT_W + 2;
  localparam int AGE_CNT_W = AGE_W + 1;
  localparam int ROW_COST = ROW_BEATS;
  localparam int ROW_ENTRIES = 4;
  localparam int ROW_CNT_W = 3;
  localparam int GAP_W = $clog2(REFILL_HOLD + 1);

  localparam logic [1:0] KIND_RD = 2'b00;
  localparam logic [1:0] KIND_WR = 2'b01;
  localparam int SHADOW_W = (PENDING_LAG > 0) ? PENDING_LAG : 1;

  // Deficit outcomes of one cycle
  localparam int NUM_OUTCOMES = 6;
  localparam int OUT_KEEP = 0;
  localparam int OUT_CHARGE_COL = 1;
  localparam int OUT_CHARGE_ROW = 2;
  localparam int OUT_REFILL = 3;
  localparam int OUT_REFILL_COL = 4;
  localparam int OUT_REFILL_ROW = 5;

  localparam logic signed [DEF_W-1:0] DEF_MIN = -(DEF_W'(1) <<< DEFICIT_W);

  typedef logic signed [DEF_W-1:0] deficit_t;

  // ===========================================================================
  // Signals
  // ===========================================================================
  // Head decode
  logic     [ NUM_REQS-1:0]                   head_row;
  logic     [ NUM_REQS-1:0]                   head_write;
  bank_t    [ NUM_REQS-1:0]                   head_bank;
  vba_t     [ NUM_REQS-1:0]                   head_vba;
  logic     [ NUM_REQS-1:0][             1:0] head_kind;

  // Eligibility
  logic     [ NUM_REQS-1:0]                   client;
  logic     [ NUM_REQS-1:0]                   stopped;
  logic     [ NUM_REQS-1:0]                   excluded;
  logic     [ NUM_REQS-1:0]                   claim_held;
  logic     [ NUM_REQS-1:0]                   eligible;
  logic     [ NUM_REQS-1:0]                   space_ok;
  logic     [ NUM_REQS-1:0]                   resv_ok;
  logic     [ NUM_REQS-1:0]                   in_use;
  logic     [ NUM_REQS-1:0]                   admissible;
  logic     [ NUM_REQS-1:0]                   weighted;
  logic     [ NUM_REQS-1:0]                   covered;
  logic     [ NUM_REQS-1:0]                   able;
  logic     [ NUM_REQS-1:0]                   ready;
  logic     [ NUM_REQS-1:0]                   alt_ok;
  logic     [ NUM_REQS-1:0]                   aged_go;
  logic     [ NUM_REQS-1:0]                   background;
  logic                                       turn_wait;
  logic                                       refill;

  // Refill hold after a queue runs empty
  logic     [ NUM_REQS-1:0][       GAP_W-1:0] gap_r;
  logic     [ NUM_REQS-1:0][       GAP_W-1:0] gap_nxt;
  logic     [ NUM_REQS-1:0]                   last_row_r;
  logic     [ NUM_REQS-1:0]                   last_row_nxt;
  logic     [ NUM_REQS-1:0]                   lapsed;

  // Selection
  logic     [ NUM_REQS-1:0]                   candidates;
  logic                                       round_pick;
  logic     [ NUM_REQS-1:0]                   grant;
  req_id_t                                    grant_idx;
  req_id_t                                    turn_r;
  req_id_t                                    turn_nxt;

  // Deficits
  deficit_t [ NUM_REQS-1:0]                   deficit_r;
  deficit_t [ NUM_REQS-1:0]                   deficit_nxt;
  deficit_t [ NUM_REQS-1:0][NUM_OUTCOMES-1:0] outcome;
  logic     [ NUM_REQS-1:0][NUM_OUTCOMES-1:0] outcome_col;
  logic     [ NUM_REQS-1:0][NUM_OUTCOMES-1:0] outcome_row;
  logic     [ NUM_REQS-1:0]                   cover_col_r;
  logic     [ NUM_REQS-1:0]                   cover_col_nxt;
  logic     [ NUM_REQS-1:0]                   cover_row_r;
  logic     [ NUM_REQS-1:0]                   cover_row_nxt;
  logic     [ NUM_REQS-1:0][   DEFICIT_W-1:0] refill_amount_r;

  // Head age
  logic     [ NUM_REQS-1:0][   AGE_CNT_W-1:0] age_r;
  logic     [ NUM_REQS-1:0][   AGE_CNT_W-1:0] age_nxt;
  logic     [ NUM_REQS-1:0][   AGE_CNT_W-1:0] age_kept;
  logic     [ NUM_REQS-1:0]                   aged_r;
  logic     [ NUM_REQS-1:0]                   aged_nxt;

  // Credits
  logic     [ NUM_REQS-1:0]                   rd_ok;
  logic     [ NUM_REQS-1:0]                   wr_ok;
  logic     [ NUM_REQS-1:0]                   rd_resv;
  logic     [ NUM_REQS-1:0]                   wr_resv;
  logic                                       rd_in_use;
  logic                                       wr_in_use;
  logic     [ NUM_REQS-1:0]                   adm_rd;
  logic     [ NUM_REQS-1:0]                   adm_wr;
  logic                                       adm_row_rd;
  logic                                       adm_row_wr;
  logic     [ROW_CNT_W-1:0]                   row_rd_used_r;
  logic     [ROW_CNT_W-1:0]                   row_rd_used_nxt;
  logic     [ROW_CNT_W-1:0]                   row_wr_used_r;
  logic     [ROW_CNT_W-1:0]                   row_wr_used_nxt;
  logic                                       row_rd_ok;
  logic                                       row_wr_ok;
  logic                                       row_rd_in_use;
  logic                                       row_wr_in_use;

  // Exclusion and claims
  logic     [ SHADOW_W-1:0][   NUM_BANKS-1:0] col_shadow_r;
  logic     [ SHADOW_W-1:0][    NUM_VBAS-1:0] row_shadow_r;
  logic     [NUM_BANKS-1:0]                   col_busy;
  logic     [ NUM_VBAS-1:0]                   row_busy;
  logic     [ NUM_REQS-1:0]                   claim_valid_r;
  logic     [ NUM_REQS-1:0]                   claim_valid_nxt;
  logic     [ NUM_REQS-1:0]                   claim_row_r;
  logic     [ NUM_REQS-1:0]                   claim_row_nxt;
  bank_t    [ NUM_REQS-1:0]                   claim_bank_r;
  bank_t    [ NUM_REQS-1:0]                   claim_bank_nxt;
  logic     [ NUM_REQS-1:0]                   claim_place;
  logic     [ NUM_REQS-1:0]                   claim_new;
  logic     [NUM_BANKS-1:0]                   col_claim_client_r;
  logic     [NUM_BANKS-1:0]                   col_claim_client_nxt;
  logic     [NUM_BANKS-1:0]                   col_claim_maint_r;
  logic     [NUM_BANKS-1:0]                   col_claim_maint_nxt;
  logic     [ NUM_VBAS-1:0]                   row_claim_client_r;
  logic     [ NUM_VBAS-1:0]                   row_claim_client_nxt;
  logic     [ NUM_VBAS-1:0]                   row_claim_maint_r;
  logic     [ NUM_VBAS-1:0]                   row_claim_maint_nxt;
  logic     [NUM_BANKS-1:0]                   col_claim;
  logic     [ NUM_VBAS-1:0]                   row_claim;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Rotating priority from a start index
  function automatic logic [NUM_REQS-1:0] pick_from(logic [NUM_REQS-1:0] vec, req_id_t start);
    logic [NUM_REQS-1:0] onehot;
    logic                found;
    int                  idx;
    onehot = '0;
    found  = 1'b0;
    for (int i = 0; i < NUM_REQS; i++) begin
      idx = int'(start) + i;
      if (idx >= NUM_REQS) begin
        idx = idx - NUM_REQS;
      end
      if (!found && vec[idx]) begin
        onehot[idx] = 1'b1;
        found       = 1'b1;
      end
    end
    return onehot;
  endfunction

  function automatic deficit_t sat_low(deficit_t value);
    return (value < DEF_MIN) ? DEF_MIN : value;
  endfunction

  function automatic deficit_t add_refill(deficit_t value, logic [DEFICIT_W-1:0] amount,
                                          logic [DEFICIT_W-1:0] cap);
    deficit_t sum;
    sum = value + deficit_t'(amount);
    return (sum > deficit_t'(cap)) ? deficit_t'(cap) : sum;
  endfunction

  function automatic bank_t vba_bank_b(vba_t vba);
    return vba_bank_a(vba) | bank_t'(4);
  endfunction

  // ===========================================================================
  // Credits
  // ===========================================================================
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      adm_rd[r] = grant[r] && (head_kind[r] == KIND_RD);
      adm_wr[r] = grant[r] && (head_kind[r] == KIND_WR);
    end
  end

  assign adm_row_rd = |(grant & head_row & ~head_write);
  assign adm_row_wr = |(grant & head_row & head_write);

  cou_qos_credit #(
      .ENTRIES(RD_ENTRIES),
      .RESV_W (RESV_RD_W)
  ) u_credit_rd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_resv        (i_cfg.resv_rd),
      .i_adm         (adm_rd),
      .i_retire_valid(i_rd_retire_valid),
      .i_retire_src  (i_rd_retire_src),
      .o_ok          (rd_ok),
      .o_resv        (rd_resv),
      .o_in_use      (rd_in_use)
  );

  cou_qos_credit #(
      .ENTRIES(WR_ENTRIES),
      .RESV_W (RESV_WR_W)
  ) u_credit_wr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_resv        (i_cfg.resv_wr),
      .i_adm         (adm_wr),
      .i_retire_valid(i_wr_retire_valid),
      .i_retire_src  (i_wr_retire_src),
      .o_ok          (wr_ok),
      .o_resv        (wr_resv),
      .o_in_use      (wr_in_use)
  );

  // Row queues are shared, without reservations
  always_comb begin
    row_rd_used_nxt = row_rd_used_r;
    row_wr_used_nxt = row_wr_used_r;
    if (adm_row_rd) begin
      row_rd_used_nxt = row_rd_used_nxt + 1'b1;
    end
    if (adm_row_wr) begin
      row_wr_used_nxt = row_wr_used_nxt + 1'b1;
    end
    if (i_row_retire_valid && !i_row_retire_write) begin
      row_rd_used_nxt = row_rd_used_nxt - 1'b1;
    end
    if (i_row_retire_valid && i_row_retire_write) begin
      row_wr_used_nxt = row_wr_used_nxt - 1'b1;
    end
  end

  assign row_rd_ok     = (row_rd_used_r < ROW_CNT_W'(ROW_ENTRIES));
  assign row_wr_ok     = (row_wr_used_r < ROW_CNT_W'(ROW_ENTRIES));
  assign row_rd_in_use = (row_rd_used_r != '0);
  assign row_wr_in_use = (row_wr_used_r != '0);

  // ===========================================================================
  // Exclusion and claims seen this cycle
  // ===========================================================================
  always_comb begin
    col_busy = i_col_pending;
    row_busy = i_row_pending;
    for (int s = 0; s < SHADOW_W; s++) begin
      col_busy = col_busy | col_shadow_r[s];
      row_busy = row_busy | row_shadow_r[s];
    end
  end

  // Client claims are void while training holds client admission
  assign col_claim = col_claim_maint_r | (i_train_active ? '0 : col_claim_client_r);
  assign row_claim = row_claim_maint_r | (i_train_active ? '0 : row_claim_client_r);

  // ===========================================================================
  // Head eligibility
  // ===========================================================================
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      head_row[r]   = i_req[r].row;
      head_write[r] = i_req[r].write;
      head_bank[r]  = i_req[r].bank;
      head_vba[r]   = bank_vba(i_req[r].bank);
      head_kind[r]  = {i_req[r].row, i_req[r].write};
      client[r]     = (r != MAINT_REQ);
      stopped[r]    = !i_admit_en || (i_train_active && client[r]);
      weighted[r]   = (i_cfg.weight[r] != '0);

      // Bank exclusion and claims of the other path
      if (head_row[r]) begin
        excluded[r]   = col_busy[vba_bank_a(head_vba[r])] || col_busy[vba_bank_b(head_vba[r])];
        claim_held[r] = col_claim[vba_bank_a(head_vba[r])] || col_claim[vba_bank_b(head_vba[r])];
      end else begin
        excluded[r]   = row_busy[head_vba[r]];
        claim_held[r] = row_claim[head_vba[r]];
      end

      // Queue space
      unique case (head_kind[r])
        2'b00:   space_ok[r] = rd_ok[r];
        2'b01:   space_ok[r] = wr_ok[r];
        2'b10:   space_ok[r] = row_rd_ok;
        default: space_ok[r] = row_wr_ok;
      endcase
      unique case (head_kind[r])
        2'b00:   in_use[r] = rd_in_use;
        2'b01:   in_use[r] = wr_in_use;
        2'b10:   in_use[r] = row_rd_in_use;
        default: in_use[r] = row_wr_in_use;
      endcase
      resv_ok[r]    = !head_row[r] && (head_write[r] ? wr_resv[r] : rd_resv[r]);

      covered[r]    = head_row[r] ? cover_row_r[r] : cover_col_r[r];
      eligible[r]   = i_req_valid[r] && !stopped[r] && !excluded[r] && !claim_held[r];
      admissible[r] = eligible[r] && space_ok[r];
      able[r]       = eligible[r] && weighted[r] && covered[r];
      ready[r]      = able[r] && space_ok[r];
      aged_go[r]    = admissible[r] && aged_r[r];
      background[r] = admissible[r] && !weighted[r];
    end
  end

  // ===========================================================================
  // Selection
  // ===========================================================================
  // The turn holder short of space blocks others from its own queue, except
  // for entries they have reserved.
  assign turn_wait = able[turn_r] && !space_ok[turn_r] && in_use[turn_r];

  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      alt_ok[r] = (head_kind[r] != head_kind[turn_r]) || resv_ok[r];
    end
  end

  always_comb begin
    candidates = '0;
    round_pick = 1'b0;
    if (|aged_go) begin
      candidates = aged_go;
    end else if (turn_wait) begin
      candidates = ready & alt_ok;
    end else if (|ready) begin
      candidates = ready;
      round_pick = 1'b1;
    end else if (!(|(eligible & weighted))) begin
      candidates = background;
    end
  end

  assign grant = pick_from(candidates, turn_r);

  always_comb begin
    grant_idx = '0;
    for (int r = 0; r < NUM_REQS; r++) begin
      if (grant[r]) begin
        grant_idx = req_id_t'(r);
      end
    end
  end

  assign turn_nxt = round_pick ? grant_idx : turn_r;

  assign o_req_grant = grant;
  assign o_adm_valid = |grant;

  // One-hot output select
  always_comb begin
    o_adm = '0;
    for (int r = 0; r < NUM_REQS; r++) begin
      if (grant[r]) begin
        o_adm.src = o_adm.src | req_id_t'(r);
        o_adm.req = o_adm.req | i_req[r];
      end
    end
  end

  // ===========================================================================
  // Deficits
  // ===========================================================================
  // Refill hold
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      gap_nxt[r]      = gap_r[r];
      last_row_nxt[r] = last_row_r[r];
      if (i_req_valid[r]) begin
        gap_nxt[r]      = '0;
        last_row_nxt[r] = head_row[r];
      end else if (gap_r[r] != GAP_W'(REFILL_HOLD)) begin
        gap_nxt[r] = gap_r[r] + 1'b1;
      end
      lapsed[r] = !i_req_valid[r] && !stopped[r] && weighted[r]
               && (gap_r[r] != GAP_W'(REFILL_HOLD))
               && (last_row_r[r] ? cover_row_r[r] : cover_col_r[r]);
    end
  end

  assign refill = (|(eligible & weighted)) && !(|able) && !(|lapsed);

  // Every outcome (charged or not, refilled or not) is prepared from the
  // registered deficit in parallel with the selection, which only picks one.
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      deficit_t charged_col;
      deficit_t charged_row;
      charged_col                = sat_low(deficit_r[r] - deficit_t'(1));
      charged_row                = sat_low(deficit_r[r] - deficit_t'(ROW_COST));

      outcome[r][OUT_KEEP]       = deficit_r[r];
      outcome[r][OUT_CHARGE_COL] = charged_col;
      outcome[r][OUT_CHARGE_ROW] = charged_row;
      outcome[r][OUT_REFILL]     = add_refill(deficit_r[r], refill_amount_r[r], i_cfg.deficit_cap);
      outcome[r][OUT_REFILL_COL] = add_refill(charged_col, refill_amount_r[r], i_cfg.deficit_cap);
      outcome[r][OUT_REFILL_ROW] = add_refill(charged_row, refill_amount_r[r], i_cfg.deficit_cap);

      for (int k = 0; k < NUM_OUTCOMES; k++) begin
        outcome_col[r][k] = (outcome[r][k] >= deficit_t'(1));
        outcome_row[r][k] = (outcome[r][k] >= deficit_t'(ROW_COST));
      end
    end
  end

  // The grant is the last select, between the charged and uncharged results
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      int kept;
      int charged;
      if (weighted[r] && refill) begin
        kept    = OUT_REFILL;
        charged = head_row[r] ? OUT_REFILL_ROW : OUT_REFILL_COL;
      end else begin
        kept    = OUT_KEEP;
        charged = head_row[r] ? OUT_CHARGE_ROW : OUT_CHARGE_COL;
      end
      if (weighted[r] && grant[r]) begin
        deficit_nxt[r]   = outcome[r][charged];
        cover_col_nxt[r] = outcome_col[r][charged];
        cover_row_nxt[r] = outcome_row[r][charged];
      end else begin
        deficit_nxt[r]   = outcome[r][kept];
        cover_col_nxt[r] = outcome_col[r][kept];
        cover_row_nxt[r] = outcome_row[r][kept];
      end
    end
  end

  // ===========================================================================
  // Head age
  // ===========================================================================
  // The age compare uses the kept value, so the grant only clears it
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      age_kept[r] = (age_r[r] != '1) ? age_r[r] + 1'b1 : age_r[r];
      age_nxt[r] = (!i_req_valid[r] || grant[r]) ? '0 : age_kept[r];
      aged_nxt[r] = i_req_valid[r] && !grant[r] && (i_cfg.age_cap != '0)
                 && (age_kept[r] > AGE_CNT_W'(i_cfg.age_cap));
    end
  end

  // ===========================================================================
  // Claims
  // ===========================================================================
  // A claim takes effect from the cycle after the head is first held, so at
  // most one admission of the other path can follow in that cycle. Only one
  // claim is placed per cycle, which keeps two opposite claims from being
  // placed together and waiting on each other.
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      claim_place[r] = i_req_valid[r] && !stopped[r] && excluded[r] && !claim_held[r]
                    && !claim_valid_r[r];
    end
  end

  assign claim_new = pick_from(claim_place, req_id_t'(0));

  always_comb begin
    claim_valid_nxt      = claim_valid_r;
    claim_row_nxt        = claim_row_r;
    claim_bank_nxt       = claim_bank_r;
    col_claim_client_nxt = '0;
    col_claim_maint_nxt  = '0;
    row_claim_client_nxt = '0;
    row_claim_maint_nxt  = '0;

    for (int r = 0; r < NUM_REQS; r++) begin
      if (grant[r] || !i_req_valid[r] || (i_train_active && client[r])) begin
        claim_valid_nxt[r] = 1'b0;
      end else if (claim_new[r]) begin
        claim_valid_nxt[r] = 1'b1;
        claim_row_nxt[r]   = head_row[r];
        claim_bank_nxt[r]  = head_bank[r];
      end

      if (claim_valid_nxt[r]) begin
        if (claim_row_nxt[r]) begin
          if (client[r]) begin
            row_claim_client_nxt[bank_vba(claim_bank_nxt[r])] = 1'b1;
          end else begin
            row_claim_maint_nxt[bank_vba(claim_bank_nxt[r])] = 1'b1;
          end
        end else begin
          if (client[r]) begin
            col_claim_client_nxt[claim_bank_nxt[r]] = 1'b1;
          end else begin
            col_claim_maint_nxt[claim_bank_nxt[r]] = 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r             <= '0;
      row_rd_used_r      <= '0;
      row_wr_used_r      <= '0;
      deficit_r          <= '0;
      cover_col_r        <= '0;
      cover_row_r        <= '0;
      refill_amount_r    <= '0;
      gap_r              <= {NUM_REQS{GAP_W'(REFILL_HOLD)}};
      last_row_r         <= '0;
      age_r              <= '0;
      aged_r             <= '0;
      col_shadow_r       <= '0;
      row_shadow_r       <= '0;
      claim_valid_r      <= '0;
      claim_row_r        <= '0;
      claim_bank_r       <= '0;
      col_claim_client_r <= '0;
      col_claim_maint_r  <= '0;
      row_claim_client_r <= '0;
      row_claim_maint_r  <= '0;
    end else begin
      turn_r             <= turn_nxt;
      row_rd_used_r      <= row_rd_used_nxt;
      row_wr_used_r      <= row_wr_used_nxt;
      deficit_r          <= deficit_nxt;
      cover_col_r        <= cover_col_nxt;
      cover_row_r        <= cover_row_nxt;
      gap_r              <= gap_nxt;
      last_row_r         <= last_row_nxt;
      age_r              <= age_nxt;
      aged_r             <= aged_nxt;
      claim_valid_r      <= claim_valid_nxt;
      claim_row_r        <= claim_row_nxt;
      claim_bank_r       <= claim_bank_nxt;
      col_claim_client_r <= col_claim_client_nxt;
      col_claim_maint_r  <= col_claim_maint_nxt;
      row_claim_client_r <= row_claim_client_nxt;
      row_claim_maint_r  <= row_claim_maint_nxt;

      // Weight times quantum, registered off the refill path
      for (int r = 0; r < NUM_REQS; r++) begin
        refill_amount_r[r] <= DEFICIT_W'(i_cfg.weight[r] * i_cfg.quantum);
      end

      // Own admissions until the pending vectors show them
      for (int s = SHADOW_W - 1; s > 0; s--) begin
        col_shadow_r[s] <= col_shadow_r[s-1];
        row_shadow_r[s] <= row_shadow_r[s-1];
      end
      col_shadow_r[0] <= '0;
      row_shadow_r[0] <= '0;
      if (o_adm_valid && (PENDING_LAG > 0)) begin
        if (o_adm.req.row) begin
          row_shadow_r[0][bank_vba(o_adm.req.bank)] <= 1'b1;
        end else begin
          col_shadow_r[0][o_adm.req.bank] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // One admission per cycle, to a valid head
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_grant));

  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_grant & ~i_req_valid) == '0);

  a_admit_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_adm_valid |-> i_admit_en);

  a_train_maint_only :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_adm_valid && i_train_active |-> (o_adm.src == req_id_t'(MAINT_REQ)));

  // Row queues within their four entries, retires only for entries in use
  a_row_queues :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (row_rd_used_r <= ROW_CNT_W'(ROW_ENTRIES)) && (row_wr_used_r <= ROW_CNT_W'(ROW_ENTRIES)));

  a_row_retire_held :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_row_retire_valid |-> (i_row_retire_write ? row_wr_in_use : row_rd_in_use));

  a_row_rd_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_row_rd |-> row_rd_ok);

  a_row_wr_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_row_wr |-> row_wr_ok);

  // Bank exclusion holds at every admission
  a_col_excl :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_adm_valid && !o_adm.req.row |-> !row_busy[bank_vba(
      o_adm.req.bank
  )]);

  a_row_excl :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_adm_valid && o_adm.req.row
    |-> !col_busy[vba_bank_a(
      bank_vba(o_adm.req.bank)
  )] && !col_busy[vba_bank_b(
      bank_vba(o_adm.req.bank)
  )]);

  // Opposite claims never coexist on one VBA
  for (genvar v = 0; v < NUM_VBAS; v++) begin : g_claim_check
    a_claims_disjoint :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      !((row_claim_client_r[v] || row_claim_maint_r[v])
        && (col_claim_client_r[vba_bank_a(
        vba_t'(v)
    )] || col_claim_maint_r[vba_bank_a(
        vba_t'(v)
    )] || col_claim_client_r[vba_bank_b(
        vba_t'(v)
    )] || col_claim_maint_r[vba_bank_b(
        vba_t'(v)
    )])));
  end

  // A claimed bank or VBA admits nothing of the other path
  a_col_claim :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_adm_valid && !o_adm.req.row |-> !row_claim[bank_vba(
      o_adm.req.bank
  )]);

  a_row_claim :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_adm_valid && o_adm.req.row
    |-> !col_claim[vba_bank_a(
      bank_vba(o_adm.req.bank)
  )] && !col_claim[vba_bank_b(
      bank_vba(o_adm.req.bank)
  )]);

  // Refill hold counters saturate at the hold
  for (genvar r = 0; r < NUM_REQS; r++) begin : g_gap_check
    a_gap_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) gap_r[r] <= GAP_W'(REFILL_HOLD));
  end

  // Deficit stays inside its range
  for (genvar r = 0; r < NUM_REQS; r++) begin : g_deficit_check
    a_deficit_range :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      (deficit_r[r] >= DEF_MIN) && (deficit_r[r] <= deficit_t'({DEFICIT_W{1'b1}})));
  end
`endif

endmodule
