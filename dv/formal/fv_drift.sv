// =============================================================================
// fv_drift.sv : main-tap updates only between bursts
// =============================================================================

module fv_drift
  import cou_pkg::*;
  import cou_maint_pkg::*;
#(
    parameter int NUM_BITS   = 2,
    parameter int PERIOD_MAX = 8
) (
    input logic i_clk,

    // Configuration, held after the first cycle
    input logic                      i_enable,
    input logic [DRIFT_PERIOD_W-1:0] i_period,
    input logic [DRIFT_BUDGET_W-1:0] i_budget,

    // Back end and access ports, free each cycle
    input logic     [NUM_PC-1:0] i_shadow,
    input logic     [NUM_PC-1:0] i_burst_start,
    input logic     [NUM_PC-1:0] i_burst_end,
    input logic     [NUM_PC-1:0] i_op_ready,
    input logic     [NUM_PC-1:0] i_op_done,
    input dq_mask_t [NUM_PC-1:0] i_pass,
    input tap_t                  i_look_low,
    input tap_t                  i_look_high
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
  // Bursts in flight, per pseudo-channel
  // ===========================================================================
  // A burst is in flight from its start until its end is reported. Starts and
  // ends are free, so any pattern of reads and writes on either side is
  // covered, including a burst that starts in the cycle of an update.
  logic [NUM_PC-1:0][2:0] bursts_r;
  logic [NUM_PC-1:0]      inflight;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      bursts_r <= '0;
    end else begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        bursts_r[pc] <= bursts_r[pc] + 3'(i_burst_start[pc]) - 3'(i_burst_end[pc] && bursts_r[pc] != '0);
      end
    end
  end

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      inflight[pc] = (bursts_r[pc] != '0);
      assume (!(i_burst_start[pc] && bursts_r[pc] == 3'd7));
    end
  end

  // ===========================================================================
  // Main taps, kept by the harness
  // ===========================================================================
  tap_t [NUM_PC-1:0][1:0][NUM_BITS-1:0] tap_r;
  logic                                 look_pc;
  logic                                 look_dir;
  dq_t                                  look_index;
  tap_t                                 look_tap;
  tap_t                                 old_tap;

  assign look_tap = (32'(look_index) < NUM_BITS) ? tap_r[look_pc][look_dir][look_index] : '0;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic      [NUM_PC-1:0] op_valid;
  maint_op_t [NUM_PC-1:0] op;
  phyctl_t                phyctl;
  logic                   tap_we;
  logic                   tap_pc;
  logic                   tap_dir;
  dq_t                    tap_index;
  tap_t                   tap_value;
  tap_t                   tap_low;
  tap_t                   tap_high;
  logic      [NUM_PC-1:0] hold;
  logic                   busy;
  logic                   update_inc;

  cou_drift #(
      .NUM_BITS(NUM_BITS)
  ) u_drift (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_enable    (i_enable),
      .i_period    (i_period),
      .i_budget    (i_budget),
      .i_shadow    (i_shadow),
      .i_inflight  (inflight),
      .o_op_valid  (op_valid),
      .o_op        (op),
      .i_op_ready  (i_op_ready),
      .i_op_done   (i_op_done),
      .i_pass      (i_pass),
      .o_phyctl    (phyctl),
      .o_look_pc   (look_pc),
      .o_look_dir  (look_dir),
      .o_look_index(look_index),
      .i_look_tap  (look_tap),
      .i_look_low  (i_look_low),
      .i_look_high (i_look_high),
      .o_tap_we    (tap_we),
      .o_tap_pc    (tap_pc),
      .o_tap_dir   (tap_dir),
      .o_tap_index (tap_index),
      .o_tap_value (tap_value),
      .o_tap_low   (tap_low),
      .o_tap_high  (tap_high),
      .o_hold      (hold),
      .o_busy      (busy),
      .o_update_inc(update_inc)
  );

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        for (int dir = 0; dir < 2; dir++) begin
          for (int d = 0; d < NUM_BITS; d++) begin
            tap_r[pc][dir][d] <= tap_t'(TAP_DEFAULT);
          end
        end
      end
    end else if (tap_we && 32'(tap_index) < NUM_BITS) begin
      tap_r[tap_pc][tap_dir][tap_index] <= tap_value;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  logic                      enable_r;
  logic [DRIFT_PERIOD_W-1:0] period_r;
  logic [DRIFT_BUDGET_W-1:0] budget_r;

  always_ff @(posedge i_clk) begin
    enable_r <= i_enable;
    period_r <= i_period;
    budget_r <= i_budget;
  end

  always_comb begin
    assume ((i_period != '0) && (32'(i_period) <= PERIOD_MAX));
    assume (32'(i_budget) <= 4);

    // The store keeps both window edges inside the tap range
    assume (i_look_low <= look_tap);
    assume ((7'(look_tap) + 7'(i_look_high)) <= 7'(NUM_TAPS - 1));
    if (started_r) begin
      assume (i_period == period_r);
      assume (i_budget == budget_r);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // The tracker steps a bit in the cycle after its lookup, so a written tap
  // is checked against the harness copy of that bit, which also catches a
  // step made from a stale lookup.
  logic main_update;

  assign old_tap = (32'(tap_index) < NUM_BITS) ? tap_r[tap_pc][tap_dir][tap_index] : '0;

  assign main_update = phyctl.valid && (phyctl.sel == PHYCTL_RD_MAIN || phyctl.sel == PHYCTL_WR_MAIN);

  always_comb begin
    if (rst_n) begin
      // No main-tap update while a burst is in flight on its pseudo-channel
      if (main_update) begin
        assert (!inflight[phyctl.pc]);
      end

      // One tap at most, and a moved tap reaches the PHY in the same cycle
      if (tap_we) begin
        assert (32'(tap_index) < NUM_BITS);
        assert ((tap_value == old_tap) || (tap_value == old_tap + tap_t'(1))
                || (tap_value == old_tap - tap_t'(1)));
        assert (!((old_tap == '0) && (tap_value == tap_t'(NUM_TAPS - 1))));
        assert (!((old_tap == tap_t'(NUM_TAPS - 1)) && (tap_value == '0)));
        if (tap_value != old_tap) begin
          assert (main_update && (phyctl.pc == tap_pc) && (32'(phyctl.value) == 32'(tap_value)));
        end
      end
      if (main_update) begin
        assert (tap_we && (tap_value != old_tap) && (phyctl.pc == tap_pc));
      end
    end
  end

  // Reachability of an update
  always_comb begin
    if (rst_n) begin
      cover (main_update && (tap_dir == 1'b1));
      cover (main_update && (tap_pc == 1'b1));
    end
  end

endmodule
