// =============================================================================
// fv_qos_any.sv : service bound for a wait from any reachable state
// =============================================================================

module fv_qos_any
  import cou_pkg::*;
#(
    parameter int CAP_MAX     = 1,
    parameter int WEIGHT_MAX  = 2,
    parameter int QUANTUM_MAX = 2,
    parameter int WAIT_W      = DEFICIT_W + 6,
    // Heads carry only kind and bank, on banks 0, 1, 4 and 5 (VBAs 0 and 1)
    parameter bit SMALL_HEADS = 1'b0
) (
    input logic i_clk,

    // Configuration and requester under test, held by assumption
    input qos_cfg_t i_cfg,
    input req_id_t  i_watch,

    // Starts a watch of the requester's head on pseudo-channel 0
    input logic i_arm,

    // Requester heads, credits and pending work of both pseudo-channels,
    // free each cycle
    input logic    [NUM_PC-1:0][ NUM_REQS-1:0] i_req_valid,
    input req_t    [NUM_PC-1:0][ NUM_REQS-1:0] i_req,
    input logic    [NUM_PC-1:0]                i_rd_retire_valid,
    input req_id_t [NUM_PC-1:0]                i_rd_retire_src,
    input logic    [NUM_PC-1:0]                i_wr_retire_valid,
    input req_id_t [NUM_PC-1:0]                i_wr_retire_src,
    input logic    [NUM_PC-1:0]                i_row_retire_valid,
    input logic    [NUM_PC-1:0]                i_row_retire_write,
    input vba_state_e  [NUM_PC-1:0][   NUM_VBAS-1:0] i_vba_state,
    input logic        [NUM_PC-1:0]                  i_token_valid,
    input vba_t        [NUM_PC-1:0]                  i_token_vba,
    input row_entry_t  [NUM_PC-1:0][ROW_QUEUE_N-1:0] i_entry,
    input row_credit_t [NUM_PC-1:0][   NUM_REQS-1:0] i_row_credit,
    input logic        [NUM_PC-1:0][  NUM_PORTS-1:0] i_row_rd_wait,
    input logic    [NUM_PC-1:0][ NUM_VBAS-1:0] i_vba_block
);

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================
  logic rst_n;
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r;

  // ===========================================================================
  // Constants
  // ===========================================================================
  qos_cfg_t cfg_r;
  req_id_t  watch_r;

  always_ff @(posedge i_clk) begin
    cfg_r   <= i_cfg;
    watch_r <= i_watch;
  end

  always_comb begin
    if (started_r) begin
      assume (i_cfg == cfg_r);
      assume (i_watch == watch_r);
    end
    assume (32'(i_watch) < NUM_REQS);
    assume ((i_cfg.quantum != '0) && (32'(i_cfg.quantum) <= QUANTUM_MAX));
    assume ((i_cfg.deficit_cap != '0) && (32'(i_cfg.deficit_cap) <= CAP_MAX));
    for (int r = 0; r < NUM_REQS; r++) begin
      assume (32'(i_cfg.weight[r]) <= WEIGHT_MAX);
    end
    assume (i_cfg.weight[i_watch] != '0);
  end

  // ===========================================================================
  // Head shaping
  // ===========================================================================
  // The small form drops the payload that admission does not read and keeps
  // two VBAs, so the fields become constants in the netlist rather than
  // assumptions the engine must carry.
  localparam bank_t SMALL_BANK_MASK = bank_t'(4'b0101);

  req_t [NUM_PC-1:0][ NUM_REQS-1:0] req_in;
  logic [NUM_PC-1:0][ NUM_VBAS-1:0] vba_block_in;

  always_comb begin
    req_in         = i_req;
    vba_block_in   = i_vba_block;
    if (SMALL_HEADS) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        for (int r = 0; r < NUM_REQS; r++) begin
          req_in[pc][r]       = '0;
          req_in[pc][r].write = i_req[pc][r].write;
          req_in[pc][r].row   = i_req[pc][r].row;
          req_in[pc][r].bank  = i_req[pc][r].bank & SMALL_BANK_MASK;
        end
        for (int v = 2; v < NUM_VBAS; v++) begin
          vba_block_in[pc][v] = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  // The age cap is tied off, so no head is admitted ahead of the round
  qos_cfg_t                            cfg;
  logic     [NUM_PC-1:0][NUM_REQS-1:0] req_grant;
  logic     [NUM_PC-1:0]               adm_valid;
  adm_t     [NUM_PC-1:0]               adm;

  always_comb begin
    cfg         = i_cfg;
    cfg.age_cap = '0;
  end

  cou_qos u_qos (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_admit_en        (1'b1),
      .i_train_active    (1'b0),
      .i_req_valid       (i_req_valid),
      .i_req             (req_in),
      .o_req_grant       (req_grant),
      .o_adm_valid       (adm_valid),
      .o_adm             (adm),
      .i_rd_retire_valid (i_rd_retire_valid),
      .i_rd_retire_src   (i_rd_retire_src),
      .i_wr_retire_valid (i_wr_retire_valid),
      .i_wr_retire_src   (i_wr_retire_src),
      .i_row_retire_valid(i_row_retire_valid),
      .i_row_retire_write(i_row_retire_write),
      .i_vba_state       (i_vba_state),
      .i_token_valid     (i_token_valid),
      .i_token_vba       (i_token_vba),
      .i_entry           (i_entry),
      .i_row_credit      (i_row_credit),
      .i_row_rd_wait     (i_row_rd_wait),
      .i_vba_block       (vba_block_in),
      .o_col_held        ()
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // A watch starts on i_arm in any cycle and ends with the grant of the
  // watched head on pseudo-channel 0. Outside a watch nothing is assumed of
  // the watched requester, so each watch starts from a reachable state left
  // by a free environment.
  logic                            active_r;
  logic                            watching;
  logic [NUM_PC-1:0][NUM_REQS-1:0] held_r;
  req_t [NUM_PC-1:0][NUM_REQS-1:0] held_req_r;

  assign watching = active_r || i_arm;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      active_r <= 1'b0;
      held_r   <= '0;
    end else begin
      active_r <= watching && !req_grant[0][i_watch];
      held_r   <= i_req_valid & ~req_grant;
    end
    held_req_r <= req_in;
  end

  // Every head stays, unchanged, until it is granted, as a queue head does
  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      for (int r = 0; r < NUM_REQS; r++) begin
        if (held_r[pc][r]) begin
          assume (i_req_valid[pc][r]);
          assume (req_in[pc][r] == held_req_r[pc][r]);
        end
      end
    end
  end

  // During a watch: a column head on pseudo-channel 0 and none of the
  // watched requester on pseudo-channel 1, queue space for every head, and
  // no hold of the row path or refresh on the watched head
  always_comb begin
    if (watching) begin
      assume (i_req_valid[0][i_watch]);
      assume (!req_in[0][i_watch].row);
      assume (!i_req_valid[1][i_watch]);
      assume (u_qos.g_arb[0].u_arb.space_ok == '1);
      assume (u_qos.g_arb[1].u_arb.space_ok == '1);
      assume (u_qos.g_arb[0].u_arb.head_class[i_watch] == HEAD_ELIGIBLE);
    end
  end

  // Retires only for entries in use
  always_comb begin
    assume (!i_row_retire_valid[0] || (i_row_retire_write[0] ? u_qos.g_arb[0].u_arb.row_wr_in_use_r
                                                              : u_qos.g_arb[0].u_arb.row_rd_in_use_r));
    assume (!i_row_retire_valid[1] || (i_row_retire_write[1] ? u_qos.g_arb[1].u_arb.row_wr_in_use_r
                                                              : u_qos.g_arb[1].u_arb.row_rd_in_use_r));
  end

  // ===========================================================================
  // Property
  // ===========================================================================
  // The bound is N plus one refill period of 4 x D + 1 cycles for every
  // refill the watched requester needs to repay its debt at the start of the
  // wait. The proof runs at a deficit cap of 1, where a refill adds exactly
  // 1, so the number of refills is the debt itself and no divider is needed.
  localparam int DEBT_W = DEFICIT_W + 2;
  localparam int CAP_W = $clog2(CAP_MAX + 1);
  localparam int PERIOD_W = $clog2(4 * CAP_MAX + 2);
  localparam int BOUND_W = WAIT_W + 4;
  localparam logic signed [DEBT_W-1:0] DEFICIT_FLOOR = -(DEBT_W'(1) <<< DEFICIT_W);

  if (CAP_MAX != 1) begin : g_cap_check
    $error("fv_qos_any states the bound for a deficit cap of 1 only");
  end

  logic                       counting;
  logic                       covered;
  logic                       refill;
  logic        [  WAIT_W-1:0] wait_r;
  logic signed [  DEBT_W-1:0] deficit_now;
  logic        [  DEBT_W-1:0] debt_now;
  logic        [  DEBT_W-1:0] debt_r;
  logic        [   CAP_W-1:0] cap;
  logic        [PERIOD_W-1:0] period;
  logic        [ BOUND_W-1:0] bound;

  assign counting    = watching && !req_grant[0][i_watch];
  assign deficit_now = u_qos.u_deficit.deficit_now[i_watch];
  assign debt_now    = (deficit_now < 0) ? DEBT_W'(-deficit_now) : '0;
  assign covered     = u_qos.u_deficit.cover_col[i_watch];
  assign refill      = u_qos.u_deficit.refill;

  // Cycles the watched head has waited, and its debt when the wait began
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      wait_r <= '0;
      debt_r <= '0;
    end else if (counting) begin
      wait_r <= (wait_r == '1) ? wait_r : wait_r + 1'b1;
      if (wait_r == '0) begin
        debt_r <= debt_now;
      end
    end else begin
      wait_r <= '0;
    end
  end

  // The cap is at most CAP_MAX by assumption, so it is narrowed here
  always_comb begin
    cap    = CAP_W'(i_cfg.deficit_cap);
    period = PERIOD_W'(4) * PERIOD_W'(cap) + PERIOD_W'(1);
    bound  = BOUND_W'(4) * (BOUND_W'(cap) + BOUND_W'(2 * WEIGHT_MAX)) + BOUND_W'(2)
           + BOUND_W'(period) * BOUND_W'(debt_r);
  end

  always @(posedge i_clk) begin
    if (rst_n) begin
      assert (BOUND_W'(wait_r) <= bound);
    end
  end

  // ===========================================================================
  // Steps of the bound
  // ===========================================================================
  // The wait is split into its cycles before and after the watched head is
  // covered. Before, every other weighted requester starts a stretch between
  // refills with at most one covered head and each cycle without a refill
  // admits one of them, so a refill comes within five cycles and adds one.
  // After, no refill comes and each cycle admits the watched head or uncovers
  // another requester. These checks carry the proof and are asserted with the
  // bound, so none of them is assumed.
  logic [  WAIT_W-1:0] before_r;
  logic [  WAIT_W-1:0] after_r;
  logic [  WAIT_W-1:0] refills_r;
  logic [         2:0] gap_r;
  logic [         2:0] others_covered;
  logic                settled;
  logic [         1:0] settle_r;

  always_comb begin
    others_covered = '0;
    for (int r = 0; r < NUM_REQS; r++) begin
      if ((req_id_t'(r) != i_watch) && (i_cfg.weight[r] != '0)) begin
        others_covered = others_covered + 3'(u_qos.u_deficit.cover_col[r]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      before_r  <= '0;
      after_r   <= '0;
      refills_r <= '0;
      gap_r     <= '0;
      settle_r  <= '0;
    end else begin
      if (settle_r != 2'd3) begin
        settle_r <= settle_r + 1'b1;
      end
      if (!counting) begin
        before_r  <= '0;
        after_r   <= '0;
        refills_r <= '0;
        gap_r     <= '0;
      end else if (covered) begin
        after_r <= (after_r == '1) ? after_r : after_r + 1'b1;
        gap_r   <= '0;
      end else begin
        before_r  <= (before_r == '1) ? before_r : before_r + 1'b1;
        refills_r <= (refills_r == '1) || !refill ? refills_r : refills_r + 1'b1;
        gap_r     <= refill ? '0 : (gap_r == '1) ? gap_r : gap_r + 1'b1;
      end
    end
  end

  assign settled = (settle_r == 2'd3);

  // The refill amount register is loaded in the cycle after reset, so a
  // watch starts once it holds weight x quantum
  always_comb begin
    if (!settled) begin
      assume (!i_arm);
    end
  end

  always @(posedge i_clk) begin
    if (rst_n) begin
      // Deficit unit: cover flags follow the deficit, which stays within the
      // cap, and the refill amount is loaded
      for (int r = 0; r < NUM_REQS; r++) begin
        assert (u_qos.u_deficit.cover_col[r] == (u_qos.u_deficit.deficit_now[r] >= 1));
        assert (u_qos.u_deficit.deficit_now[r] <= $signed({2'b00, cap}));
        assert (u_qos.u_deficit.deficit_now[r] >= DEFICIT_FLOOR);
        assert (!u_qos.u_deficit.cover_row[r]);
        if (settled) begin
          assert (u_qos.u_deficit.refill_amount_r[r] == ((i_cfg.weight[r] != '0) ? DEFICIT_W'(1)
                                                                                  : '0));
        end
      end

      // Arbiters: no head ages with the age cap tied off
      assert (u_qos.g_arb[0].u_arb.aged_r == '0);
      assert (u_qos.g_arb[1].u_arb.aged_r == '0);

      // Debt at the start of the wait, at most the deficit floor
      assert (debt_r <= DEBT_W'(-DEFICIT_FLOOR));

      if (wait_r != '0) begin
        // Split of the wait
        assert (BOUND_W'(wait_r) == BOUND_W'(before_r) + BOUND_W'(after_r));
        assert (BOUND_W'(before_r) <= BOUND_W'(period) * BOUND_W'(refills_r) + BOUND_W'(gap_r));

        // Before cover: one refill in five cycles, each adding one
        if (!covered) begin
          assert (BOUND_W'(gap_r) + BOUND_W'(others_covered) <= BOUND_W'(4) * BOUND_W'(cap));
          assert (BOUND_W'(refills_r) <= BOUND_W'(debt_r));
          assert (deficit_now == $signed(DEBT_W'(refills_r)) - $signed(debt_r));
          assert (after_r == '0);
        end else begin
          assert (BOUND_W'(refills_r) <= BOUND_W'(debt_r) + BOUND_W'(1));
          assert (gap_r == '0);
        end

        // After cover: each cycle admits the watched head or uncovers another
        if (covered) begin
          assert (BOUND_W'(after_r) + BOUND_W'(others_covered) <= BOUND_W'(4) * BOUND_W'(cap));
        end
      end
    end
  end

endmodule
