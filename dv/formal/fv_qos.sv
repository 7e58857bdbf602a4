// =============================================================================
// fv_qos.sv : bounded service of one weighted requester in the channel
// =============================================================================

module fv_qos
  import cou_pkg::*;
#(
    parameter int CAP_MAX     = 1,
    parameter int WEIGHT_MAX  = 2,
    parameter int QUANTUM_MAX = 2,
    parameter int WAIT_W      = DEFICIT_W + 6
) (
    input logic i_clk,

    // Configuration and requester under test, held by assumption
    input qos_cfg_t i_cfg,
    input req_id_t  i_watch,

    // From this cycle on the watched requester is guaranteed its conditions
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
      .i_req             (i_req),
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
      .i_vba_block       (i_vba_block),
      .o_col_held        ()
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  logic                            armed_r;
  logic [NUM_PC-1:0][NUM_REQS-1:0] held_r;
  req_t [NUM_PC-1:0][NUM_REQS-1:0] held_req_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      armed_r <= 1'b0;
      held_r  <= '0;
    end else begin
      armed_r <= armed_r || i_arm;
      held_r  <= i_req_valid & ~req_grant;
    end
    held_req_r <= i_req;
  end

  // Every head stays, unchanged, until it is granted, as a queue head does
  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      for (int r = 0; r < NUM_REQS; r++) begin
        if (held_r[pc][r]) begin
          assume (i_req_valid[pc][r]);
          assume (i_req[pc][r] == held_req_r[pc][r]);
        end
      end
    end
  end

  // Once armed: a column head on pseudo-channel 0 and none of the watched
  // requester on pseudo-channel 1, queue space for every head, and no
  // hold of the row path or refresh on the watched head
  always_comb begin
    if (armed_r) begin
      assume (!i_req[0][i_watch].row);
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
  // wait. A refill adds weight x quantum, or D if that is smaller.
  localparam int DEBT_W = DEFICIT_W + 2;
  localparam int CAP_W = $clog2(CAP_MAX + 1);
  localparam int PERIOD_W = $clog2(4 * CAP_MAX + 2);
  localparam int BOUND_W = WAIT_W + 2;

  logic                       counting;
  logic        [  WAIT_W-1:0] wait_r;
  logic signed [  DEBT_W-1:0] deficit_now;
  logic        [  DEBT_W-1:0] debt_now;
  logic        [  DEBT_W-1:0] debt_r;
  logic        [   CAP_W-1:0] cap;
  logic        [   CAP_W-1:0] refill_amount;
  logic        [PERIOD_W-1:0] period;
  logic        [  DEBT_W-1:0] refills;
  logic        [ BOUND_W-1:0] bound;

  assign counting    = armed_r && i_req_valid[0][i_watch] && !req_grant[0][i_watch];
  assign deficit_now = u_qos.u_deficit.deficit_now[i_watch];
  assign debt_now    = (deficit_now < 0) ? DEBT_W'(-deficit_now) : '0;

  // Cycles the armed head has waited, and its debt when the wait began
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
    cap = CAP_W'(i_cfg.deficit_cap);
    refill_amount = cap;
    if ((32'(i_cfg.weight[i_watch]) * 32'(i_cfg.quantum)) < 32'(cap)) begin
      refill_amount = CAP_W'(32'(i_cfg.weight[i_watch]) * 32'(i_cfg.quantum));
    end
    period = PERIOD_W'(4) * PERIOD_W'(cap) + PERIOD_W'(1);
    refills = (debt_r + DEBT_W'(refill_amount) - DEBT_W'(1)) / DEBT_W'(refill_amount);
    bound   = BOUND_W'(4) * (BOUND_W'(cap) + BOUND_W'(2 * WEIGHT_MAX)) + BOUND_W'(2)
            + BOUND_W'(period) * BOUND_W'(refills);
  end

  always @(posedge i_clk) begin
    if (rst_n) begin
      assert (BOUND_W'(wait_r) <= bound);
    end
  end

endmodule
