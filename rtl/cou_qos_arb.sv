// =============================================================================
// cou_qos_arb.sv : per pseudo-channel DWRR admission with exclusion
// =============================================================================

module cou_qos_arb
  import cou_pkg::*;
#(
    // Cycles after a grant in which i_col_pending and i_row_pending may not
    // show the admission yet. Own admissions are covered for that long. The
    // admission output is registered and the scheduler shows a request from
    // the cycle after it arrives, so one cycle is covered.
    parameter int PENDING_LAG   = 1,
    // Cycles after its queue ran empty in which a requester may hold back a
    // refill, and the held cycles allowed in all between two refills, see the
    // refill rule below.
    parameter int REFILL_HOLD   = 128,
    parameter int REFILL_BUDGET = 1024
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
  // turn_oh_r names the weighted requester that holds the round. It is admitted
  // whenever it is ready (head valid, not stopped or held, queue space, and a
  // deficit of at least the head's cost), and keeps the turn until it is not.
  // If it only lacks queue space while entries of that queue are in use, it
  // keeps the turn, and others are admitted meanwhile only into another queue
  // or into their own reserved entries. Otherwise the next ready weighted
  // requester in index order after the turn is admitted and takes it.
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
  // outstanding limit rather than its weight. Such holding is budgeted to
  // REFILL_BUDGET cycles in all between two refills (hold_left_r), otherwise
  // a port that keeps running dry would restart the hold each time and delay
  // the refill without limit. A budget of 128 was too small to keep the
  // weight-8 share at 8/4/2/2, because the heavy port empties its queue many
  // times between refills.
  //
  // Ahead of the round, an aged head that is admissible is admitted first,
  // in index order from the turn, and charged, so its deficit may go negative.
  // Weight 0 requesters are admitted only when no weighted requester is
  // eligible.
  //
  // The configuration and the retire reports are registered at the input and
  // the admission at the output, so a configuration write and a returned
  // entry apply a cycle later and the scheduler receives an admission in the
  // cycle after its grant. o_req_grant stays
  // combinational, because the ports pop their heads with it.

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int DEF_W = DEFICIT_W + 2;
  localparam int AGE_CNT_W = AGE_W + 1;
  localparam int ROW_COST = ROW_BEATS;
  localparam int ROW_CNT_W = 3;
  localparam int GAP_W = $clog2(REFILL_HOLD + 1);
  localparam int BUDGET_W = $clog2(REFILL_BUDGET + 1);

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

  // Deficit with its cover flags for row and column heads
  typedef logic [DEF_W+1:0] balance_t;

  // ===========================================================================
  // Signals
  // ===========================================================================
  // Configuration, registered at the input
  qos_cfg_t                                   cfg_r;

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
  logic     [ NUM_REQS-1:0]                   claim_client;
  logic     [ NUM_REQS-1:0]                   claim_maint;
  logic     [ NUM_REQS-1:0]                   claim_held;
  logic     [ NUM_REQS-1:0]                   live;
  logic     [ NUM_REQS-1:0]                   head_free;
  logic     [ NUM_REQS-1:0]                   eligible;
  logic     [ NUM_REQS-1:0]                   space_ok;
  logic     [ NUM_REQS-1:0]                   resv_ok;
  logic     [ NUM_REQS-1:0]                   in_use;
  logic     [ NUM_REQS-1:0]                   weighted;
  logic     [ NUM_REQS-1:0]                   covered;
  logic     [ NUM_REQS-1:0]                   able;
  logic     [ NUM_REQS-1:0]                   ready;
  logic     [ NUM_REQS-1:0]                   alt_ok;
  logic     [ NUM_REQS-1:0]                   aged_go;
  logic     [ NUM_REQS-1:0]                   background;
  logic                                       turn_wait;
  logic                                       refill_due;
  logic                                       held;
  logic                                       refill;

  // Refill hold after a queue runs empty
  logic     [ NUM_REQS-1:0][       GAP_W-1:0] gap_r;
  logic     [ NUM_REQS-1:0][       GAP_W-1:0] gap_nxt;
  logic     [ NUM_REQS-1:0]                   last_row_r;
  logic     [ NUM_REQS-1:0]                   last_row_nxt;
  logic     [ NUM_REQS-1:0]                   lapsed;
  logic     [ BUDGET_W-1:0]                   hold_left_r;
  logic     [ BUDGET_W-1:0]                   hold_left_nxt;

  // Selection
  logic     [ NUM_REQS-1:0]                   turn_oh_r;
  logic     [ NUM_REQS-1:0]                   turn_oh_nxt;
  logic     [ NUM_REQS-1:0]                   turn_from_r;
  logic     [ NUM_REQS-1:0]                   turn_from_nxt;
  logic     [          1:0]                   turn_kind;
  logic     [ NUM_REQS-1:0][    NUM_REQS-1:0] turn_ahead;
  logic     [ NUM_REQS-1:0]                   pick_aged;
  logic     [ NUM_REQS-1:0]                   pick_wait;
  logic     [ NUM_REQS-1:0]                   pick_ready;
  logic     [ NUM_REQS-1:0]                   pick_background;
  logic                                       any_aged;
  logic                                       any_ready;
  logic                                       any_weighted;
  logic                                       round_pick;
  logic     [ NUM_REQS-1:0]                   grant;

  // Admission output
  logic                                       adm_valid_r;
  logic                                       adm_valid_nxt;
  adm_t                                       adm_r;
  adm_t                                       adm_nxt;

  // Deficits
  deficit_t [ NUM_REQS-1:0]                   deficit_r;
  deficit_t [ NUM_REQS-1:0]                   deficit_nxt;
  deficit_t [ NUM_REQS-1:0][NUM_OUTCOMES-1:0] outcome;
  logic     [ NUM_REQS-1:0][NUM_OUTCOMES-1:0] outcome_col;
  logic     [ NUM_REQS-1:0][NUM_OUTCOMES-1:0] outcome_row;
  balance_t [ NUM_REQS-1:0][NUM_OUTCOMES-1:0] balance;
  balance_t [ NUM_REQS-1:0]                   balance_plain;
  balance_t [ NUM_REQS-1:0]                   balance_topped;
  balance_t [ NUM_REQS-1:0]                   balance_kept;
  balance_t [ NUM_REQS-1:0]                   balance_charged;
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
  logic     [ NUM_REQS-1:0]                   head_is_rd;
  logic     [ NUM_REQS-1:0]                   head_is_wr;
  logic                                       adm_row_rd;
  logic                                       adm_row_wr;
  logic     [ROW_CNT_W-1:0]                   row_rd_used_r;
  logic     [ROW_CNT_W-1:0]                   row_rd_now;
  logic                                       row_rd_adm_r;
  logic     [ROW_CNT_W-1:0]                   row_wr_now;
  logic                                       row_wr_adm_r;
  logic     [ROW_CNT_W-1:0]                   row_rd_base;
  logic     [ROW_CNT_W-1:0]                   row_wr_base;
  logic     [ROW_CNT_W-1:0]                   row_wr_used_r;
  logic                                       row_rd_ok_r;
  logic                                       row_rd_ok_nxt;
  logic                                       row_wr_ok_r;
  logic                                       row_wr_ok_nxt;
  logic                                       row_rd_in_use_r;
  logic                                       row_rd_in_use_nxt;
  logic                                       row_wr_in_use_r;
  logic                                       row_wr_in_use_nxt;

  // Exclusion and claims
  logic     [ SHADOW_W-1:0][    NUM_VBAS-1:0] col_shadow_r;
  logic     [ SHADOW_W-1:0][    NUM_VBAS-1:0] row_shadow_r;
  logic     [ NUM_REQS-1:0][    NUM_VBAS-1:0] head_col_mark;
  logic     [ NUM_REQS-1:0][    NUM_VBAS-1:0] head_row_mark;
  logic     [ NUM_VBAS-1:0]                   col_shadow_nxt;
  logic     [ NUM_VBAS-1:0]                   row_shadow_nxt;
  logic     [ NUM_VBAS-1:0]                   row_busy;
  logic     [ NUM_REQS-1:0]                   claim_valid_r;
  logic     [ NUM_REQS-1:0]                   claim_valid_nxt;
  logic     [ NUM_REQS-1:0]                   claim_row_r;
  logic     [ NUM_REQS-1:0]                   claim_row_nxt;
  bank_t    [ NUM_REQS-1:0]                   claim_bank_r;
  bank_t    [ NUM_REQS-1:0]                   claim_bank_nxt;
  logic     [ NUM_REQS-1:0]                   claim_place;
  logic     [ NUM_REQS-1:0]                   claim_new;
  logic     [ NUM_REQS-1:0]                   claim_keep;
  logic     [ NUM_REQS-1:0][    NUM_VBAS-1:0] claim_col_mark;
  logic     [ NUM_REQS-1:0][    NUM_VBAS-1:0] claim_row_mark;
  logic     [ NUM_VBAS-1:0]                   col_claim_client_r;
  logic     [ NUM_VBAS-1:0]                   col_claim_client_nxt;
  logic     [ NUM_VBAS-1:0]                   col_claim_maint_r;
  logic     [ NUM_VBAS-1:0]                   col_claim_maint_nxt;
  logic     [ NUM_VBAS-1:0]                   row_claim_client_r;
  logic     [ NUM_VBAS-1:0]                   row_claim_client_nxt;
  logic     [ NUM_VBAS-1:0]                   row_claim_maint_r;
  logic     [ NUM_VBAS-1:0]                   row_claim_maint_nxt;
  logic     [ NUM_VBAS-1:0]                   col_busy;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Lowest set bit
  function automatic logic [NUM_REQS-1:0] pick_low(logic [NUM_REQS-1:0] vec);
    logic [NUM_REQS-1:0] onehot;
    onehot[0] = vec[0];
    for (int r = 1; r < NUM_REQS; r++) begin
      onehot[r] = vec[r] && !(|(vec & NUM_REQS'((1 << r) - 1)));
    end
    return onehot;
  endfunction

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

  function automatic balance_t choose(logic pick_first, balance_t first, balance_t second);
    return ({$bits(balance_t) {pick_first}} & first) | ({$bits(balance_t) {!pick_first}} & second);
  endfunction

  function automatic logic [NUM_VBAS-1:0] vba_mark(vba_t vba);
    logic [NUM_VBAS-1:0] mark;
    mark      = '0;
    mark[vba] = 1'b1;
    return mark;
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

  // ===========================================================================
  // Exclusion seen this cycle
  // ===========================================================================
  // Column work and column claims are kept per VBA, because only row heads
  // look at them, and a row head covers both banks of its VBA.
  always_comb begin
    for (int v = 0; v < NUM_VBAS; v++) begin
      col_busy[v] = i_col_pending[vba_bank_a(vba_t'(v))] || i_col_pending[vba_bank_b(vba_t'(v))];
    end
    row_busy = i_row_pending;
    for (int s = 0; s < SHADOW_W; s++) begin
      col_busy = col_busy | col_shadow_r[s];
      row_busy = row_busy | row_shadow_r[s];
    end
  end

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
      weighted[r]   = (cfg_r.weight[r] != '0);

      // Bank exclusion and claims of the other path
      if (head_row[r]) begin
        excluded[r]     = col_busy[head_vba[r]];
        claim_client[r] = col_claim_client_r[head_vba[r]];
        claim_maint[r]  = col_claim_maint_r[head_vba[r]];
      end else begin
        excluded[r]     = row_busy[head_vba[r]];
        claim_client[r] = row_claim_client_r[head_vba[r]];
        claim_maint[r]  = row_claim_maint_r[head_vba[r]];
      end
      claim_held[r] = claim_maint[r] || (claim_client[r] && !i_train_active);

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
      resv_ok[r]       = !head_row[r] && (head_write[r] ? wr_resv[r] : rd_resv[r]);

      // VBA that an admission of this head makes busy, by path
      head_col_mark[r] = head_row[r] ? '0 : vba_mark(head_vba[r]);
      head_row_mark[r] = head_row[r] ? vba_mark(head_vba[r]) : '0;

      // The bank lookup arrives last, so it is applied last
      covered[r]       = head_row[r] ? cover_row_r[r] : cover_col_r[r];
      live[r]          = i_req_valid[r] && !stopped[r];
      head_free[r]     = !excluded[r] && !claim_held[r];
      eligible[r]      = live[r] && head_free[r];
      able[r]          = (live[r] && weighted[r] && covered[r]) && head_free[r];
      ready[r]         = (live[r] && weighted[r] && covered[r] && space_ok[r]) && head_free[r];
      aged_go[r]       = (live[r] && space_ok[r] && aged_r[r]) && head_free[r];
      background[r]    = (live[r] && space_ok[r] && !weighted[r]) && head_free[r];
    end
  end

  // ===========================================================================
  // Selection
  // ===========================================================================
  // The turn holder short of space blocks others from its own queue, except
  // for entries they have reserved.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic [NUM_REQS-1:0] column;
      for (int r = 0; r < NUM_REQS; r++) begin
        column[r] = head_kind[r][k];
      end
      turn_kind[k] = |(turn_oh_r & column);
    end
    for (int r = 0; r < NUM_REQS; r++) begin
      alt_ok[r] = (head_kind[r] != turn_kind) || resv_ok[r];
    end
  end

  assign turn_wait    = |(turn_oh_r & able & ~space_ok & in_use);
  assign any_aged     = |aged_go;
  assign any_ready    = |ready;
  assign any_weighted = |(eligible & weighted);

  // Every class is picked in parallel, and the class only selects the result
  // Requester q is ahead of r when it comes first counting from the turn
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      for (int q = 0; q < NUM_REQS; q++) begin
        turn_ahead[r][q] = (turn_from_r[q] && !turn_from_r[r])
                        || ((turn_from_r[q] == turn_from_r[r]) && (q < r));
      end
    end
  end

  assign pick_aged       = pick_turn(aged_go, turn_ahead);
  assign pick_wait       = pick_turn(ready & alt_ok, turn_ahead);
  assign pick_ready      = pick_turn(ready, turn_ahead);
  assign pick_background = pick_turn(background, turn_ahead);

  always_comb begin
    // Background heads can only be picked when no weighted head is ready
    if (any_aged) begin
      grant = pick_aged;
    end else if (turn_wait) begin
      grant = pick_wait;
    end else begin
      grant = pick_ready | (any_weighted ? '0 : pick_background);
    end
    round_pick = !any_aged && !turn_wait && any_ready;
  end

  assign turn_oh_nxt   = round_pick ? pick_ready : turn_oh_r;
  assign turn_from_nxt = round_pick ? mask_from(pick_ready) : turn_from_r;

  assign o_req_grant   = grant;

  // ===========================================================================
  // Admission output
  // ===========================================================================
  // Registered, so the request reaches the scheduler a cycle after its grant.
  // The one-hot selects below are written as reductions over the requesters
  // because synthesis keeps a loop of ORs as a chain.
  always_comb begin
    for (int k = 0; k < $bits(req_id_t); k++) begin
      logic [NUM_REQS-1:0] column;
      for (int r = 0; r < NUM_REQS; r++) begin
        column[r] = ((r >> k) & 1) != 0;
      end
      adm_nxt.src[k] = |(grant & column);
    end
    for (int b = 0; b < $bits(req_t); b++) begin
      logic [NUM_REQS-1:0] column;
      for (int r = 0; r < NUM_REQS; r++) begin
        column[r] = i_req[r][b];
      end
      adm_nxt.req[b] = |(grant & column);
    end
  end

  assign adm_valid_nxt = |grant;
  assign o_adm_valid   = adm_valid_r;
  assign o_adm         = adm_r;

  // Own admission, before the pending vectors show it
  always_comb begin
    for (int v = 0; v < NUM_VBAS; v++) begin
      logic [NUM_REQS-1:0] col_column;
      logic [NUM_REQS-1:0] row_column;
      for (int r = 0; r < NUM_REQS; r++) begin
        col_column[r] = head_col_mark[r][v];
        row_column[r] = head_row_mark[r][v];
      end
      col_shadow_nxt[v] = |(grant & col_column);
      row_shadow_nxt[v] = |(grant & row_column);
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

  // Refill budget
  assign refill_due = (|(eligible & weighted)) && !(|able);
  assign held       = refill_due && (|lapsed) && (hold_left_r != '0);
  assign refill     = refill_due && !held;

  always_comb begin
    hold_left_nxt = hold_left_r;
    if (refill) begin
      hold_left_nxt = BUDGET_W'(REFILL_BUDGET);
    end else if (held) begin
      hold_left_nxt = hold_left_r - 1'b1;
    end
  end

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
      outcome[r][OUT_REFILL]     = add_refill(deficit_r[r], refill_amount_r[r], cfg_r.deficit_cap);
      outcome[r][OUT_REFILL_COL] = add_refill(charged_col, refill_amount_r[r], cfg_r.deficit_cap);
      outcome[r][OUT_REFILL_ROW] = add_refill(charged_row, refill_amount_r[r], cfg_r.deficit_cap);

      for (int k = 0; k < NUM_OUTCOMES; k++) begin
        outcome_col[r][k] = (outcome[r][k] >= deficit_t'(1));
        outcome_row[r][k] = (outcome[r][k] >= deficit_t'(ROW_COST));
      end
    end
  end

  // Selects in arrival order: head kind, then refill, and the grant last.
  // They are AND-OR selects, because synthesis would otherwise share the
  // adders behind a multiplexer and move them after the grant.
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      for (int k = 0; k < NUM_OUTCOMES; k++) begin
        balance[r][k] = {outcome_row[r][k], outcome_col[r][k], outcome[r][k]};
      end
      balance_plain[r] =
          choose(head_row[r], balance[r][OUT_CHARGE_ROW], balance[r][OUT_CHARGE_COL]);
      balance_topped[r] =
          choose(head_row[r], balance[r][OUT_REFILL_ROW], balance[r][OUT_REFILL_COL]);
      balance_kept[r] = choose(weighted[r] && refill, balance[r][OUT_REFILL], balance[r][OUT_KEEP]);
      balance_charged[r] = choose(weighted[r] && refill, balance_topped[r], balance_plain[r]);
      {cover_row_nxt[r], cover_col_nxt[r], deficit_nxt[r]} =
          choose(weighted[r] && grant[r], balance_charged[r], balance_kept[r]);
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
      aged_nxt[r] = i_req_valid[r] && !grant[r] && (cfg_r.age_cap != '0)
                 && (age_kept[r] > AGE_CNT_W'(cfg_r.age_cap));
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

  assign claim_new = pick_low(claim_place);

  // The grant only clears claims, after their marks are decoded
  always_comb begin
    claim_valid_nxt = claim_valid_r;
    claim_row_nxt   = claim_row_r;
    claim_bank_nxt  = claim_bank_r;

    // A new claim comes from a held head, which is neither granted nor
    // invalid, and only where no claim is kept
    for (int r = 0; r < NUM_REQS; r++) begin
      claim_keep[r] = claim_valid_r[r] && !grant[r] && i_req_valid[r]
                   && !(i_train_active && client[r]);
      claim_col_mark[r] = claim_row_r[r] ? '0 : vba_mark(bank_vba(claim_bank_r[r]));
      claim_row_mark[r] = claim_row_r[r] ? vba_mark(bank_vba(claim_bank_r[r])) : '0;
      if (claim_new[r]) begin
        claim_row_nxt[r]  = head_row[r];
        claim_bank_nxt[r] = head_bank[r];
      end
    end
    claim_valid_nxt = claim_keep | claim_new;

    for (int v = 0; v < NUM_VBAS; v++) begin
      logic [NUM_REQS-1:0] col_kept;
      logic [NUM_REQS-1:0] row_kept;
      logic [NUM_REQS-1:0] col_placed;
      logic [NUM_REQS-1:0] row_placed;
      for (int r = 0; r < NUM_REQS; r++) begin
        col_kept[r]   = claim_keep[r] && claim_col_mark[r][v];
        row_kept[r]   = claim_keep[r] && claim_row_mark[r][v];
        col_placed[r] = claim_new[r] && head_col_mark[r][v];
        row_placed[r] = claim_new[r] && head_row_mark[r][v];
      end
      col_claim_client_nxt[v] = |(client & col_kept) || |(client & col_placed);
      col_claim_maint_nxt[v]  = |(~client & col_kept) || |(~client & col_placed);
      row_claim_client_nxt[v] = |(client & row_kept) || |(client & row_placed);
      row_claim_maint_nxt[v]  = |(~client & row_kept) || |(~client & row_placed);
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_oh_r          <= NUM_REQS'(1);
      turn_from_r        <= '1;
      adm_valid_r        <= 1'b0;
      adm_r              <= '0;
      row_rd_used_r      <= '0;
      row_wr_used_r      <= '0;
      row_rd_adm_r       <= 1'b0;
      row_wr_adm_r       <= 1'b0;
      row_rd_ok_r        <= 1'b1;
      row_wr_ok_r        <= 1'b1;
      row_rd_in_use_r    <= 1'b0;
      row_wr_in_use_r    <= 1'b0;
      deficit_r          <= '0;
      cover_col_r        <= '0;
      cover_row_r        <= '0;
      refill_amount_r    <= '0;
      gap_r              <= {NUM_REQS{GAP_W'(REFILL_HOLD)}};
      last_row_r         <= '0;
      hold_left_r        <= BUDGET_W'(REFILL_BUDGET);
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
      turn_oh_r          <= turn_oh_nxt;
      turn_from_r        <= turn_from_nxt;
      adm_valid_r        <= adm_valid_nxt;
      adm_r              <= adm_nxt;
      row_rd_used_r      <= row_rd_base;
      row_wr_used_r      <= row_wr_base;
      row_rd_adm_r       <= adm_row_rd;
      row_wr_adm_r       <= adm_row_wr;
      row_rd_ok_r        <= row_rd_ok_nxt;
      row_wr_ok_r        <= row_wr_ok_nxt;
      row_rd_in_use_r    <= row_rd_in_use_nxt;
      row_wr_in_use_r    <= row_wr_in_use_nxt;
      deficit_r          <= deficit_nxt;
      cover_col_r        <= cover_col_nxt;
      cover_row_r        <= cover_row_nxt;
      gap_r              <= gap_nxt;
      last_row_r         <= last_row_nxt;
      hold_left_r        <= hold_left_nxt;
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
        refill_amount_r[r] <= DEFICIT_W'(cfg_r.weight[r] * cfg_r.quantum);
      end

      // Own admissions until the pending vectors show them
      for (int s = SHADOW_W - 1; s > 0; s--) begin
        col_shadow_r[s] <= col_shadow_r[s-1];
        row_shadow_r[s] <= row_shadow_r[s-1];
      end
      col_shadow_r[0] <= (PENDING_LAG > 0) ? col_shadow_nxt : '0;
      row_shadow_r[0] <= (PENDING_LAG > 0) ? row_shadow_nxt : '0;
    end
  end

  // The configuration is loaded in reset as well, so it is current when reset
  // ends.
  always_ff @(posedge i_clk) begin
    cfg_r <= i_cfg;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_valid_nxt |-> i_admit_en);

  a_train_maint_only :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    adm_valid_nxt && i_train_active |-> (adm_nxt.src == req_id_t'(MAINT_REQ)));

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

  // Bank exclusion holds at every admission, against the pending vectors and
  // the shadow of own admissions
  a_col_excl :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    adm_valid_nxt && !adm_nxt.req.row |-> !i_row_pending[bank_vba(
      adm_nxt.req.bank
  )] && !row_busy[bank_vba(
      adm_nxt.req.bank
  )]);

  a_row_excl :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    adm_valid_nxt && adm_nxt.req.row
    |-> !i_col_pending[vba_bank_a(
      bank_vba(adm_nxt.req.bank)
  )] && !i_col_pending[vba_bank_b(
      bank_vba(adm_nxt.req.bank)
  )] && !col_busy[bank_vba(
      adm_nxt.req.bank
  )]);

  // Opposite claims never coexist on one VBA
  a_claims_disjoint :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    ((row_claim_client_r | row_claim_maint_r) & (col_claim_client_r | col_claim_maint_r)) == '0);

  // A claimed bank or VBA admits nothing of the other path. Client claims
  // are void while training holds client admission.
  logic [NUM_VBAS-1:0] col_claim;
  logic [NUM_VBAS-1:0] row_claim;

  assign col_claim = col_claim_maint_r | (i_train_active ? '0 : col_claim_client_r);
  assign row_claim = row_claim_maint_r | (i_train_active ? '0 : row_claim_client_r);

  a_col_claim :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    adm_valid_nxt && !adm_nxt.req.row |-> !row_claim[bank_vba(
      adm_nxt.req.bank
  )]);

  a_row_claim :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    adm_valid_nxt && adm_nxt.req.row |-> !col_claim[bank_vba(
      adm_nxt.req.bank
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

  // Turn state
  logic turn_state_ok;

  assign turn_state_ok = $onehot(turn_oh_r) && (turn_from_r == mask_from(turn_oh_r));

  a_turn_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) turn_state_ok);

  // Admission output one cycle after its grant
  a_adm_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (o_adm_valid == $past(
      adm_valid_nxt
  )) && (!o_adm_valid || (o_adm == $past(
      adm_nxt
  ))));

  // An admission still on its way to the scheduler excludes the other path
  // in the next cycle, because the pending vectors do not show it yet.
  logic in_flight_clash;

  // A row request covers both banks of its VBA, so opposite paths clash on
  // any shared VBA.
  assign in_flight_clash = o_adm_valid && adm_valid_nxt && (o_adm.req.row != adm_nxt.req.row)
                        && (bank_vba(
      o_adm.req.bank
  ) == bank_vba(
      adm_nxt.req.bank
  ));

  a_in_flight_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !in_flight_clash);

  // ---------------------------------------------------------------------------
  // Refill hold budget
  // ---------------------------------------------------------------------------
  // Due refills held back since the previous refill, counted apart from
  // hold_left_r
  logic [BUDGET_W:0] held_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_count_r <= '0;
    end else if (refill) begin
      held_count_r <= '0;
    end else if (refill_due && (held_count_r != '1)) begin
      held_count_r <= held_count_r + 1'b1;
    end
  end

  a_hold_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_count_r <= (BUDGET_W + 1)'(REFILL_BUDGET));

  // ---------------------------------------------------------------------------
  // Weighted service bound
  // ---------------------------------------------------------------------------
  // A weighted column head that stays eligible is admitted within
  // 8 x D + 1 + REFILL_BUDGET cycles (D the deficit cap) while the age cap is
  // 0, every valid head has queue space, the configuration is unchanged, and
  // every weighted deficit lies between 0 and D. These are the conditions of
  // the formal proof fv_qos. A wait is counted from the first cycle in which
  // they hold and restarts whenever one of them lapses.
  localparam int WAIT_W = DEFICIT_W + 5;

  qos_cfg_t                            cfg_last_r;
  logic                                steady;
  logic     [NUM_REQS-1:0]             deficit_in_cap;
  logic     [NUM_REQS-1:0]             waiting;
  logic     [NUM_REQS-1:0][WAIT_W-1:0] wait_r;
  logic     [  WAIT_W-1:0]             wait_bound;

  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      deficit_in_cap[r] = !weighted[r]
                       || ((deficit_r[r] >= deficit_t'(0)) && (deficit_r[r] <= deficit_t'(cfg_r.deficit_cap)));
    end
  end

  assign steady = (cfg_r == cfg_last_r) && (cfg_r.age_cap == '0) && (cfg_r.quantum != '0)
               && (cfg_r.deficit_cap != '0) && ((space_ok | ~i_req_valid) == '1)
               && (deficit_in_cap == '1);
  assign waiting = {NUM_REQS{steady}} & eligible & weighted & ~head_row & ~grant;
  assign wait_bound = WAIT_W'(8) * WAIT_W'(cfg_r.deficit_cap) + WAIT_W'(1) + WAIT_W'(REFILL_BUDGET);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_last_r <= '0;
      wait_r     <= '0;
    end else begin
      cfg_last_r <= cfg_r;
      for (int r = 0; r < NUM_REQS; r++) begin
        wait_r[r] <= waiting[r] ? wait_r[r] + 1'b1 : '0;
      end
    end
  end

  for (genvar r = 0; r < NUM_REQS; r++) begin : g_service_check
    a_served_in_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[r] <= wait_bound);
  end
`endif

endmodule
