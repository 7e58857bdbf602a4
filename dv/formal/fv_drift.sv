// =============================================================================
// fv_drift.sv : drift commits in idle data cycles, one tap per round
// =============================================================================

module fv_drift
  import cou_pkg::*;
  import cou_maint_pkg::*;
#(
    parameter int NUM_BITS    = 1,
    parameter int PERIOD_MAX  = 4,
    parameter int COMMIT_LEAD = 5,
    parameter int LAT_MAX     = 7
) (
    input logic i_clk,

    // Configuration, held after the first cycle
    input logic                      i_enable,
    input logic [DRIFT_PERIOD_W-1:0] i_period,
    input logic [DRIFT_BUDGET_W-1:0] i_budget,
    input short_tck_t                i_rl,
    input short_tck_t                i_wl,
    input short_tck_t                i_rtw,
    input short_tck_t                i_wtr,

    // Column commands granted by the arbiter, and the access ports, free
    // each cycle
    input logic     [NUM_PC-1:0] i_col_valid,
    input logic     [NUM_PC-1:0] i_col_write,
    input logic     [NUM_PC-1:0] i_col_phase,
    input logic     [NUM_PC-1:0] i_shadow,
    input logic     [NUM_PC-1:0] i_last_write,
    input logic     [NUM_PC-1:0] i_port_idle,
    input logic     [NUM_PC-1:0] i_streaming,
    input logic     [NUM_PC-1:0] i_req_grant,
    input logic     [NUM_PC-1:0] i_port_quiet,
    input logic     [NUM_PC-1:0] i_ret_valid,
    input result_t  [NUM_PC-1:0] i_ret_result,
    input dq_mask_t [NUM_PC-1:0] i_ret_pass,
    input tap_t                  i_look_low,
    input tap_t                  i_look_high
);

  localparam int BUS_W = 2 * LAT_MAX + 8;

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
  // Data bus of each pseudo-channel, in tCK from this cycle's phase 0
  // ===========================================================================
  // A column command granted in this cycle reaches the PHY port in the next,
  // so its data occupies [2 + phase + latency, 4 + phase + latency). The
  // vector shifts by two tCK a cycle.
  logic [NUM_PC-1:0][BUS_W-1:0] bus_r;
  logic [NUM_PC-1:0][BUS_W-1:0] bus_add;

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      int start;
      start       = 2 + int'(i_col_phase[pc]) + int'(i_col_write[pc] ? i_wl : i_rl);
      bus_add[pc] = '0;
      if (i_col_valid[pc]) begin
        bus_add[pc][start]   = 1'b1;
        bus_add[pc][start+1] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      bus_r <= '0;
    end else begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        bus_r[pc] <= (bus_r[pc] | bus_add[pc]) >> 2;
      end
    end
  end

  // ===========================================================================
  // Stored taps, and the shadow and main taps of the PHY
  // ===========================================================================
  tap_t [NUM_PC-1:0][1:0][NUM_BITS-1:0] tap_r;
  tap_t [NUM_PC-1:0][1:0][NUM_BITS-1:0] shadow_r;
  tap_t [NUM_PC-1:0][1:0][NUM_BITS-1:0] main_r;
  logic                                 look_pc;
  logic                                 look_dir;
  dq_t                                  look_index;
  tap_t                                 look_tap;
  tap_t                                 old_tap;

  assign look_tap = (32'(look_index) < NUM_BITS) ? tap_r[look_pc][look_dir][look_index] : '0;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic      [NUM_PC-1:0]                 op_valid;
  maint_op_t [NUM_PC-1:0]                 op;
  phyctl_t                                phyctl;
  logic      [NUM_PC-1:0][NUM_PHASES-1:0] hold_rd_next;
  logic      [NUM_PC-1:0][NUM_PHASES-1:0] hold_wr_next;
  logic                                   tap_we;
  logic                                   tap_pc;
  logic                                   tap_dir;
  dq_t                                    tap_index;
  tap_t                                   tap_value;
  tap_t                                   tap_low;
  tap_t                                   tap_high;
  logic                                   busy;
  logic                                   finishing;
  logic                                   update_inc;

  cou_drift #(
      .NUM_BITS   (NUM_BITS),
      .COMMIT_LEAD(COMMIT_LEAD)
  ) u_drift (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_enable    (i_enable),
      .i_period    (i_period),
      .i_budget    (i_budget),
      .i_rl        (i_rl),
      .i_wl        (i_wl),
      .i_rtw       (i_rtw),
      .i_wtr       (i_wtr),
      .i_shadow    (i_shadow),
      .i_last_write(i_last_write),
      .o_op_valid  (op_valid),
      .o_op        (op),
      .i_port_idle (i_port_idle),
      .i_streaming (i_streaming),
      .i_req_grant (i_req_grant),
      .i_port_quiet(i_port_quiet),
      .i_ret_valid (i_ret_valid),
      .i_ret_result(i_ret_result),
      .i_ret_pass  (i_ret_pass),
      .o_phyctl    (phyctl),
      .o_hold_rd_next(hold_rd_next),
      .o_hold_wr_next(hold_wr_next),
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
      .o_busy      (busy),
      .o_finishing (finishing),
      .o_update_inc(update_inc)
  );

  // ===========================================================================
  // PHY control, registered as at the port
  // ===========================================================================
  logic    main_write;
  logic    commit;
  phyctl_t port_r;

  assign main_write = phyctl.valid && (phyctl.sel == PHYCTL_RD_MAIN || phyctl.sel == PHYCTL_WR_MAIN);
  assign commit = phyctl.valid && (phyctl.sel == PHYCTL_COMMIT);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      port_r <= '0;
    end else begin
      port_r <= phyctl;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        for (int dir = 0; dir < 2; dir++) begin
          for (int d = 0; d < NUM_BITS; d++) begin
            tap_r[pc][dir][d]    <= tap_t'(TAP_DEFAULT);
            shadow_r[pc][dir][d] <= tap_t'(TAP_DEFAULT);
            main_r[pc][dir][d]   <= tap_t'(TAP_DEFAULT);
          end
        end
      end
    end else begin
      if (tap_we && 32'(tap_index) < NUM_BITS) begin
        tap_r[tap_pc][tap_dir][tap_index] <= tap_value;
      end
      if (main_write && 32'(phyctl.index) < NUM_BITS) begin
        shadow_r[phyctl.pc][phyctl.sel==PHYCTL_WR_MAIN][phyctl.index] <= tap_t'(phyctl.value);
      end
      if (commit) begin
        main_r[phyctl.pc] <= shadow_r[phyctl.pc];
      end
    end
  end

  // ===========================================================================
  // Column holds, registered as in the command arbiter
  // ===========================================================================
  logic [NUM_PC-1:0][NUM_PHASES-1:0] hold_rd;
  logic [NUM_PC-1:0][NUM_PHASES-1:0] hold_wr;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      hold_rd <= '0;
      hold_wr <= '0;
    end else begin
      hold_rd <= hold_rd_next;
      hold_wr <= hold_wr_next;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  logic                      enable_r;
  logic [DRIFT_PERIOD_W-1:0] period_r;
  logic [DRIFT_BUDGET_W-1:0] budget_r;
  short_tck_t                rl_r;
  short_tck_t                wl_r;
  short_tck_t                rtw_r;
  short_tck_t                wtr_r;

  always_ff @(posedge i_clk) begin
    enable_r <= i_enable;
    period_r <= i_period;
    budget_r <= i_budget;
    rl_r     <= i_rl;
    wl_r     <= i_wl;
    rtw_r    <= i_rtw;
    wtr_r    <= i_wtr;
  end

  always_comb begin
    assume ((i_period != '0) && (32'(i_period) <= PERIOD_MAX));
    assume (32'(i_budget) <= 32);

    // Latencies that the commit lead covers, as RD_LAT does at the top: a
    // command granted in the cycle of the choice or before cannot reach the
    // data cycle
    assume ((32'(i_rl) <= LAT_MAX) && (32'(i_wl) <= LAT_MAX) && (32'(i_wl) >= 2));
    assume (2 * COMMIT_LEAD - 2 > LAT_MAX);

    // The command arbiter honours the hold
    for (int pc = 0; pc < NUM_PC; pc++) begin
      if (i_col_valid[pc]) begin
        assume (!(i_col_write[pc] ? hold_wr[pc][i_col_phase[pc]] : hold_rd[pc][i_col_phase[pc]]));
      end
    end

    // The store keeps both window edges inside the tap range
    assume (i_look_low <= look_tap);
    assume ((7'(look_tap) + 7'(i_look_high)) <= 7'(NUM_TAPS - 1));
    if (started_r) begin
      assume (i_period == period_r);
      assume (i_budget == budget_r);
      assume (i_rl == rl_r);
      assume (i_wl == wl_r);
      assume (i_rtw == rtw_r);
      assume (i_wtr == wtr_r);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  assign old_tap = (32'(tap_index) < NUM_BITS) ? tap_r[tap_pc][tap_dir][tap_index] : '0;

  always_comb begin
    if (rst_n) begin
      // A commit at the port finds no burst's data in its data cycle, tCK 0
      // and 1 from the port cycle's phase 0
      if (port_r.valid && (port_r.sel == PHYCTL_COMMIT)) begin
        assert (bus_r[port_r.pc][1:0] == 2'b00);
      end

      // No main tap moves by more than one tap at a commit, because each
      // shadow is written at most one tap away from the main tap
      if (main_write && 32'(phyctl.index) < NUM_BITS) begin
        assert ((tap_t'(phyctl.value) == main_r[phyctl.pc][phyctl.sel==PHYCTL_WR_MAIN][phyctl.index])
                || (tap_t'(phyctl.value) == main_r[phyctl.pc][phyctl.sel==PHYCTL_WR_MAIN][phyctl.index]
                    + tap_t'(1))
                || (tap_t'(phyctl.value) == main_r[phyctl.pc][phyctl.sel==PHYCTL_WR_MAIN][phyctl.index]
                    - tap_t'(1)));
      end

      // The stored tap moves by one at most, and a moved tap reaches its
      // shadow in the same cycle
      if (tap_we) begin
        assert (32'(tap_index) < NUM_BITS);
        assert ((tap_value == old_tap) || (tap_value == old_tap + tap_t'(1))
                || (tap_value == old_tap - tap_t'(1)));
        assert (!((old_tap == '0) && (tap_value == tap_t'(NUM_TAPS - 1))));
        assert (!((old_tap == tap_t'(NUM_TAPS - 1)) && (tap_value == '0)));
        if (tap_value != old_tap) begin
          assert (main_write && (phyctl.pc == tap_pc) && (32'(phyctl.value) == 32'(tap_value)));
        end
      end
      if (main_write) begin
        assert (tap_we && (tap_value != old_tap) && (phyctl.pc == tap_pc));
      end

      // The stored taps are the main taps once a commit has taken them
      if (!busy) begin
        assert (main_r == tap_r);
      end
    end
  end

  // Reachability of a commit
  always_comb begin
    if (rst_n) begin
      cover (port_r.valid && (port_r.sel == PHYCTL_COMMIT) && (port_r.pc == 1'b0));
      cover (port_r.valid && (port_r.sel == PHYCTL_COMMIT) && (port_r.pc == 1'b1));
    end
  end

endmodule
