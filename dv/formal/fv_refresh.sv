// =============================================================================
// fv_refresh.sv : refresh cap, order, spacing and tRFCpb window
// =============================================================================

module fv_refresh
  import cou_pkg::*;
#(
    parameter int REFI      = 16,
    parameter int RREFD_MAX = 3,
    parameter int RFCPB_MAX = 7,
    parameter int GRANT_MAX = 3,
    parameter int CAP_LIMIT = 7
) (
    input logic i_clk,

    // Configuration: the cap is held, refresh_en is free
    input logic [REF_CAP_W-1:0] i_ref_cap,
    input logic                 i_refresh_en,
    input logic                 i_recovered,
    input logic [          2:0] i_rrefd,
    input logic [          2:0] i_rfcpb,

    // Scheduler state, free each cycle
    input logic [ NUM_VBAS-1:0] i_row_pending,
    input logic [NUM_BANKS-1:0] i_col_pending,
    input logic [NUM_BANKS-1:0] i_bank_open,

    // Arbiter: grant and its phase, free within the assumptions below
    input logic i_ref_grant,
    input logic i_grant_phase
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
  // Timing table with small intervals, tRREFD and tRFCpb held from reset
  // ===========================================================================
  timing_t timing;

  always_comb begin
    timing          = TIMING_DEFAULT;
    timing.t_refipb = tck_t'(REFI);
    timing.t_rrefd  = short_tck_t'(i_rrefd);
    timing.t_rfcpb  = tck_t'(i_rfcpb);
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  issued_cmd_t [NUM_PHASES-1:0] issued;
  logic                         swept;
  ref_cmd_t                     ref_cmd;
  logic        [ NUM_BANKS-1:0] bank_need;
  logic        [ NUM_BANKS-1:0] bank_block;
  logic        [  NUM_VBAS-1:0] vba_block;
  logic        [  NUM_VBAS-1:0] vba_refreshing;
  logic                         shadow;
  logic                         postpone_inc;
  logic                         forced_inc;

  always_comb begin
    issued = '0;
    if (i_ref_grant) begin
      issued[i_grant_phase].valid = 1'b1;
      issued[i_grant_phase].kind  = CMD_REFPB;
      issued[i_grant_phase].bank  = ref_cmd.bank;
    end
  end

  cou_refresh u_refresh (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_refresh_en    (i_refresh_en),
      .i_ref_cap       (i_ref_cap),
      .i_timing        (timing),
      .i_issued        (issued),
      .i_recovered     (i_recovered),
      .o_swept         (swept),
      .i_row_pending   (i_row_pending),
      .i_col_pending   (i_col_pending),
      .i_bank_open     (i_bank_open),
      .o_ref_cmd       (ref_cmd),
      .i_ref_grant     (i_ref_grant),
      .o_bank_need     (bank_need),
      .o_bank_block    (bank_block),
      .o_vba_block     (vba_block),
      .o_vba_refreshing(vba_refreshing),
      .o_shadow        (shadow),
      .o_postpone_inc  (postpone_inc),
      .o_forced_inc    (forced_inc)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The arbiter grants only what is offered, and grants a forced offer within
  // GRANT_MAX cycles, which stands for the specification's bound at the cap.
  logic [REF_CAP_W-1:0] cap_r;
  logic                 recovered_r;
  logic [          2:0] rrefd_r;
  logic [          2:0] rfcpb_r;
  logic [          3:0] forced_wait_r;

  always_ff @(posedge i_clk) begin
    cap_r       <= i_ref_cap;
    recovered_r <= i_recovered;
    rrefd_r     <= i_rrefd;
    rfcpb_r     <= i_rfcpb;
    if (!rst_n || !ref_cmd.valid || !ref_cmd.forced || i_ref_grant) begin
      forced_wait_r <= '0;
    end else begin
      forced_wait_r <= forced_wait_r + 1'b1;
    end
  end

  always_comb begin
    if (started_r) begin
      assume (i_ref_cap == cap_r);
      assume (!recovered_r || i_recovered);
      assume (i_rrefd == rrefd_r);
      assume (i_rfcpb == rfcpb_r);
    end
    assume ((i_rrefd != '0) && (32'(i_rrefd) <= RREFD_MAX));
    assume ((i_rfcpb != '0) && (32'(i_rfcpb) <= RFCPB_MAX));
    assume (!i_ref_grant || ref_cmd.valid);
    assume (!(ref_cmd.valid && ref_cmd.forced && !i_ref_grant
              && (32'(forced_wait_r) >= GRANT_MAX - 1)));
  end

  // ===========================================================================
  // Reference schedule
  // ===========================================================================
  // Ticks every REFI cycles while refresh runs after the sweep, the first one
  // REFI - 1 cycles after it starts to run. A batch leaves the owed count when
  // its first REFPB is granted. The engine registers refresh_en and its
  // counter events, so the schedule runs on the enable of the last cycle and
  // a postponement leaves the cycle after its tick.
  localparam int COUNT_W = 6;

  logic [COUNT_W-1:0] timer_r;
  logic [COUNT_W-1:0] owed_r;
  logic [COUNT_W-1:0] cap_eff;
  logic [        4:0] refs_r;
  logic [        4:0] sweep_refs_r;
  logic               run;
  logic               run_r;
  logic               refresh_en_r;
  logic               tick;
  logic               tick_r;
  logic               first;

  assign run     = swept && refresh_en_r;
  assign tick    = run && (run_r ? (timer_r == '0) : (REFI == 1));
  assign first   = i_ref_grant && !refs_r[0];
  assign cap_eff = (32'(i_ref_cap) > CAP_LIMIT) ? COUNT_W'(CAP_LIMIT) : COUNT_W'(i_ref_cap);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      timer_r <= '0;
      owed_r <= '0;
      refs_r <= '0;
      run_r <= 1'b0;
      refresh_en_r <= 1'b0;
      tick_r <= 1'b0;
      sweep_refs_r <= '0;
    end else begin
      run_r <= run;
      refresh_en_r <= i_refresh_en;
      tick_r <= tick;
      if (!run) begin
        timer_r <= '0;
      end else if (!run_r) begin
        timer_r <= COUNT_W'(REFI - 2);
      end else if (timer_r == '0) begin
        timer_r <= COUNT_W'(REFI - 1);
      end else begin
        timer_r <= timer_r - 1'b1;
      end

      if (!run) begin
        owed_r <= '0;
      end else begin
        owed_r <= owed_r + COUNT_W'(tick) - COUNT_W'(first && (owed_r != '0));
      end

      if (i_ref_grant) begin
        refs_r <= refs_r + 1'b1;
        if (sweep_refs_r != 5'd16) begin
          sweep_refs_r <= sweep_refs_r + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Spacing and tRFCpb in tCK
  // ===========================================================================
  // tCK still to run at phase 0 of this cycle, counted down by two a cycle:
  // tRREFD from the last REFPB and tRFCpb from the second REFPB of each VBA.
  localparam int REM_W = 5;

  logic [REM_W-1:0] gap_rem_r;
  logic [REM_W-1:0] rfc_rem_r [NUM_VBAS];

  function automatic logic [REM_W-1:0] after_cycle(int value);
    return (value > 2) ? REM_W'(value - 2) : '0;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      gap_rem_r <= '0;
      for (int v = 0; v < NUM_VBAS; v++) begin
        rfc_rem_r[v] <= '0;
      end
    end else begin
      if (i_ref_grant) begin
        gap_rem_r <= after_cycle(32'(i_grant_phase) + 32'(i_rrefd));
      end else begin
        gap_rem_r <= after_cycle(32'(gap_rem_r));
      end
      for (int v = 0; v < NUM_VBAS; v++) begin
        if (i_ref_grant && refs_r[0] && (refs_r[3:1] == v[2:0])) begin
          rfc_rem_r[v] <= after_cycle(32'(i_grant_phase) + 32'(i_rfcpb));
        end else begin
          rfc_rem_r[v] <= after_cycle(32'(rfc_rem_r[v]));
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (started_r) begin
      // Never postponed past the cap
      assert (owed_r <= cap_eff + 1'b1);

      // A batch past the cap is offered as forced and closes its VBA
      if (run && (owed_r > cap_eff)) begin
        assert (vba_block[refs_r[3:1]]);
        assert (!ref_cmd.valid || ref_cmd.forced);
      end

      // Pairs in round-robin order
      if (i_ref_grant) begin
        assert (ref_cmd.bank ==
                (refs_r[0] ? (vba_bank_a(refs_r[3:1]) | bank_t'(4)) : vba_bank_a(refs_r[3:1])));
      end

      // Nothing before recovery, and the sweep ends after 16 REFPB
      if (!i_recovered) begin
        assert (!ref_cmd.valid);
      end
      if (swept) begin
        assert (sweep_refs_r == 5'd16);
      end

      // Postponements are counted at ticks only
      assert (!postpone_inc || tick_r);

      // An offer waits until phase 1 of its cycle is tRREFD after the last
      // REFPB, and the second REFPB of a batch is offered from that cycle on
      assert (!ref_cmd.valid || (gap_rem_r <= 1));
      if (refs_r[0]) begin
        assert (ref_cmd.valid == (gap_rem_r <= 1));
      end

      // A VBA is refreshing from its second REFPB to the end of its tRFCpb
      for (int v = 0; v < NUM_VBAS; v++) begin
        assert (vba_refreshing[v]
                == ((refs_r[0] && (refs_r[3:1] == v[2:0])) || (rfc_rem_r[v] != '0)));
      end
      assert (shadow == |vba_refreshing);
    end
  end

endmodule
