// =============================================================================
// cou_refresh.sv : per-bank refresh batches of one pseudo-channel
// =============================================================================

module cou_refresh
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic                         i_refresh_en,
    input logic        [ REF_CAP_W-1:0] i_ref_cap,
    input timing_t                      i_timing,
    input issued_cmd_t [NUM_PHASES-1:0] i_issued,

    // Sweep after reset
    input  logic i_recovered,
    output logic o_swept,

    // Work held by the schedulers
    input logic [ NUM_VBAS-1:0] i_row_pending,
    input logic [NUM_BANKS-1:0] i_col_pending,
    input logic [NUM_BANKS-1:0] i_bank_open,

    // REFPB offer
    output ref_cmd_t o_ref_cmd,
    input  logic     i_ref_grant,

    // Bank and VBA control
    output logic [NUM_BANKS-1:0] o_bank_need,
    output logic [NUM_BANKS-1:0] o_bank_block,
    output logic [ NUM_VBAS-1:0] o_vba_block,
    output logic [ NUM_VBAS-1:0] o_vba_refreshing,
    output logic                 o_shadow,

    // Counter events
    output logic o_postpone_inc,
    output logic o_forced_inc
);

  // ===========================================================================
  // Sizes and states
  // ===========================================================================
  // A cap above 7 would let a bank miss the device deadline of
  // 32 x tREFIpb, so the engine clamps it.
  localparam int REF_CAP_MAX = 7;
  localparam int SWEEP_W = VBA_W + 1;

  typedef logic [REF_CAP_W-1:0] owed_t;
  typedef logic [SWEEP_W-1:0] sweep_t;

  typedef enum logic [1:0] {
    REF_IDLE   = 2'd0,
    REF_FIRST  = 2'd1,
    REF_SECOND = 2'd2
  } ref_state_e;

  // ===========================================================================
  // Signals
  // ===========================================================================
  ref_state_e                  state_r;
  ref_state_e                  state_nxt;
  tck_t                        interval_r;
  tck_t                        interval_nxt;
  owed_t                       owed_r;
  owed_t                       owed_nxt;
  owed_t                       cap_r;
  owed_t                       cap_nxt;
  vba_t                        head_r;
  vba_t                        head_nxt;
  vba_t                        batch_vba_r;
  vba_t                        batch_vba_nxt;
  logic                        batch_forced_r;
  logic                        batch_forced_nxt;
  logic                        batch_sweep_r;
  logic                        batch_sweep_nxt;
  logic                        swept_r;
  logic                        swept_nxt;
  sweep_t                      sweep_left_r;
  sweep_t                      sweep_left_nxt;
  short_tck_t                  spacing_r;
  short_tck_t                  spacing_nxt;
  tck_t       [  NUM_VBAS-1:0] rfc_left_r;
  tck_t       [  NUM_VBAS-1:0] rfc_left_nxt;
  logic                        grant_phase_r;
  logic                        spacing_load_r;
  logic                        spacing_hold_r;
  logic                        spacing_hold_nxt;
  logic                        rfc_load_r;
  logic                        rfc_hold_r;
  logic                        rfc_hold_nxt;
  logic                        refresh_en_r;
  logic                        postpone_inc_r;
  logic                        postpone_inc_nxt;
  logic                        forced_inc_r;
  logic                        forced_inc_nxt;

  logic                        run;
  logic                        tick;
  logic                        start;
  logic                        finish;
  logic                        owed_dec;
  logic                        forced_due;
  logic                        grant_phase;
  bank_t                       head_bank_a;
  bank_t                       head_bank_b;
  logic                        head_idle;
  logic                        sweep_go;
  logic                        normal_go;
  logic       [  NUM_VBAS-1:0] head_need;
  logic       [  NUM_VBAS-1:0] rfc_busy;
  short_tck_t                  spacing_late;
  tck_t                        rfc_late;
  logic       [NUM_PHASES-1:0] spacing_long;
  logic       [NUM_PHASES-1:0] rfc_long;
  timing_t                     unused_timing;

  // ===========================================================================
  // Bank pair of a VBA
  // ===========================================================================
  function automatic bank_t vba_bank_b(vba_t vba);
    return vba_bank_a(vba) | bank_t'(4);
  endfunction

  function automatic logic [NUM_VBAS-1:0] vba_onehot(vba_t vba);
    return NUM_VBAS'(1) << vba;
  endfunction

  // ===========================================================================
  // Interval timer
  // ===========================================================================
  // One batch is owed every 2 x tREFIpb tCK, which is tREFIpb controller
  // cycles. The timer runs only after the sweep and while refresh is enabled.
  // The enable is registered on entry, so that no output of the engine
  // depends on an input in the same cycle.
  assign unused_timing = i_timing;

  assign run = swept_r && refresh_en_r;
  assign tick = run && (interval_r == '0);

  always_comb begin
    tck_t period;
    period = (i_timing.t_refipb == '0) ? '0 : i_timing.t_refipb - 1'b1;

    if (!run || (interval_r == '0)) begin
      interval_nxt = period;
    end else begin
      interval_nxt = interval_r - 1'b1;
    end
  end

  // ===========================================================================
  // Owed count and cap
  // ===========================================================================
  assign start    = (state_r == REF_FIRST) && i_ref_grant;
  assign finish   = (state_r == REF_SECOND) && i_ref_grant;
  assign owed_dec = start && !batch_sweep_r && (owed_r != '0);

  always_comb begin
    logic [REF_CAP_W:0] sum;
    sum = {1'b0, owed_r} + (REF_CAP_W + 1)'(tick) - (REF_CAP_W + 1)'(owed_dec);

    if (!run) begin
      owed_nxt = '0;
    end else if (sum[REF_CAP_W]) begin
      owed_nxt = '1;
    end else begin
      owed_nxt = sum[REF_CAP_W-1:0];
    end

    cap_nxt = (i_ref_cap > owed_t'(REF_CAP_MAX)) ? owed_t'(REF_CAP_MAX) : i_ref_cap;
  end

  // The head batch is forced once more than cap batches are owed
  assign forced_due = run && (owed_r > cap_r);

  // ===========================================================================
  // Batch start
  // ===========================================================================
  assign head_bank_a = vba_bank_a(head_r);
  assign head_bank_b = vba_bank_b(head_r);
  assign head_idle = !i_row_pending[head_r]
                  && !i_col_pending[head_bank_a] && !i_col_pending[head_bank_b]
                  && !i_bank_open[head_bank_a] && !i_bank_open[head_bank_b];

  assign sweep_go = i_recovered && !swept_r && (sweep_left_r != '0);
  assign normal_go = run && (owed_r != '0) && (forced_due || head_idle);

  // ===========================================================================
  // Batch sequence
  // ===========================================================================
  assign grant_phase = !(i_issued[0].valid && (i_issued[0].kind == CMD_REFPB));

  always_comb begin
    state_nxt        = state_r;
    head_nxt         = head_r;
    batch_vba_nxt    = batch_vba_r;
    batch_forced_nxt = batch_forced_r;
    batch_sweep_nxt  = batch_sweep_r;
    sweep_left_nxt   = sweep_left_r;
    swept_nxt        = swept_r;

    unique case (state_r)
      REF_IDLE: begin
        if (sweep_go || normal_go) begin
          state_nxt        = REF_FIRST;
          batch_vba_nxt    = head_r;
          batch_forced_nxt = sweep_go || forced_due;
          batch_sweep_nxt  = sweep_go;
        end
      end
      REF_FIRST: begin
        if (forced_due) begin
          batch_forced_nxt = 1'b1;
        end
        if (i_ref_grant) begin
          state_nxt = REF_SECOND;
          head_nxt  = head_r + 1'b1;
          if (batch_sweep_r) begin
            sweep_left_nxt = sweep_left_r - 1'b1;
          end
        end
      end
      REF_SECOND: begin
        if (i_ref_grant) begin
          state_nxt = REF_IDLE;
          if (batch_sweep_r && (sweep_left_r == '0)) begin
            swept_nxt = 1'b1;
          end
        end
      end
      default: begin
        state_nxt = REF_IDLE;
      end
    endcase
  end

  // ===========================================================================
  // REFPB spacing and tRFCpb
  // ===========================================================================
  // After a REFPB at phase p the next offer waits until a phase at least
  // tRREFD later exists in its cycle: (p + tRREFD) / 2 cycles, rounded down.
  // The VBA stays refreshing for (p + tRFCpb) / 2 cycles, rounded up.
  //
  // Both counters take a grant one cycle later with a load one smaller, to
  // keep the grant and its phase from cou_cmd_arb off the adders. In that
  // cycle the hold flags, picked by phase before their registers, keep the
  // offer back and the VBA refreshing wherever a load in the grant cycle
  // would have been nonzero.
  always_comb begin
    logic [SHORT_T_W:0] spacing_cycles[NUM_PHASES];
    logic [ TIMING_W:0] rfc_cycles    [NUM_PHASES];

    for (int p = 0; p < NUM_PHASES; p++) begin
      spacing_cycles[p] = ({1'b0, i_timing.t_rrefd} + (SHORT_T_W + 1)'(p)) >> 1;
      rfc_cycles[p]     = ({1'b0, i_timing.t_rfcpb} + (TIMING_W + 1)'(p) + 1'b1) >> 1;
      spacing_long[p]   = (spacing_cycles[p] >= (SHORT_T_W + 1)'(2));
      rfc_long[p]       = (rfc_cycles[p] >= (TIMING_W + 1)'(2));
    end

    spacing_late = spacing_long[grant_phase_r] ?
        short_tck_t'(spacing_cycles[grant_phase_r] - (SHORT_T_W + 1)'(2)) : '0;
    rfc_late = rfc_long[grant_phase_r] ?
        tck_t'(rfc_cycles[grant_phase_r] - (TIMING_W + 1)'(2)) : '0;

    spacing_hold_nxt = i_ref_grant && spacing_long[grant_phase];
    rfc_hold_nxt = finish && rfc_long[grant_phase];

    if (spacing_load_r) begin
      spacing_nxt = spacing_late;
    end else if (spacing_r != '0) begin
      spacing_nxt = spacing_r - 1'b1;
    end else begin
      spacing_nxt = '0;
    end

    for (int v = 0; v < NUM_VBAS; v++) begin
      if (rfc_load_r && (batch_vba_r == vba_t'(v))) begin
        rfc_left_nxt[v] = rfc_late;
        rfc_busy[v]     = rfc_hold_r;
      end else begin
        rfc_left_nxt[v] = (rfc_left_r[v] != '0) ? rfc_left_r[v] - 1'b1 : '0;
        rfc_busy[v]     = (rfc_left_r[v] != '0);
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= REF_IDLE;
      interval_r     <= '0;
      owed_r         <= '0;
      cap_r          <= '0;
      head_r         <= '0;
      batch_vba_r    <= '0;
      batch_forced_r <= 1'b0;
      batch_sweep_r  <= 1'b0;
      swept_r        <= 1'b0;
      sweep_left_r   <= sweep_t'(NUM_VBAS);
      spacing_r      <= '0;
      rfc_left_r     <= '0;
      grant_phase_r  <= 1'b0;
      spacing_load_r <= 1'b0;
      spacing_hold_r <= 1'b0;
      rfc_load_r     <= 1'b0;
      rfc_hold_r     <= 1'b0;
      refresh_en_r   <= 1'b0;
      postpone_inc_r <= 1'b0;
      forced_inc_r   <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      interval_r     <= interval_nxt;
      owed_r         <= owed_nxt;
      cap_r          <= cap_nxt;
      head_r         <= head_nxt;
      batch_vba_r    <= batch_vba_nxt;
      batch_forced_r <= batch_forced_nxt;
      batch_sweep_r  <= batch_sweep_nxt;
      swept_r        <= swept_nxt;
      sweep_left_r   <= sweep_left_nxt;
      spacing_r      <= spacing_nxt;
      rfc_left_r     <= rfc_left_nxt;
      grant_phase_r  <= grant_phase;
      spacing_load_r <= i_ref_grant;
      spacing_hold_r <= spacing_hold_nxt;
      rfc_load_r     <= finish;
      rfc_hold_r     <= rfc_hold_nxt;
      refresh_en_r   <= i_refresh_en;
      postpone_inc_r <= postpone_inc_nxt;
      forced_inc_r   <= forced_inc_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_swept = swept_r;

  assign o_ref_cmd.valid = (state_r != REF_IDLE) && (spacing_r == '0) && !spacing_hold_r;

  // The second REFPB always goes as forced, so that its tRFCpb overlaps the
  // first and no lower-priority traffic can stretch the batch.
  assign o_ref_cmd.forced = batch_forced_r || forced_due || (state_r == REF_SECOND);

  always_comb begin
    if (state_r == REF_SECOND) begin
      o_ref_cmd.bank = vba_bank_b(batch_vba_r);
    end else begin
      o_ref_cmd.bank = vba_bank_a(batch_vba_r);
    end
  end

  // A started or forced batch holds its VBA. The head VBA is asked to close
  // its banks as soon as a batch is owed.
  always_comb begin
    o_vba_block = '0;
    if (state_r != REF_IDLE) begin
      o_vba_block = o_vba_block | vba_onehot(batch_vba_r);
    end
    if (forced_due) begin
      o_vba_block = o_vba_block | vba_onehot(head_r);
    end

    head_need = (run && (owed_r != '0)) ? vba_onehot(head_r) : '0;

    for (int b = 0; b < NUM_BANKS; b++) begin
      o_bank_block[b] = o_vba_block[bank_vba(bank_t'(b))];
      o_bank_need[b]  = o_vba_block[bank_vba(bank_t'(b))] || head_need[bank_vba(bank_t'(b))];
    end

    for (int v = 0; v < NUM_VBAS; v++) begin
      o_vba_refreshing[v] = ((state_r == REF_SECOND) && (batch_vba_r == vba_t'(v))) || rfc_busy[v];
    end
  end

  assign o_shadow = |o_vba_refreshing;

  // Counter events leave a cycle late, off the grant
  assign postpone_inc_nxt = tick && ((owed_r - owed_t'(owed_dec)) != '0);
  assign forced_inc_nxt   = start && !batch_sweep_r && (batch_forced_r || forced_due);
  assign o_postpone_inc   = postpone_inc_r;
  assign o_forced_inc     = forced_inc_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Handshake: an offer stays, with its bank, until granted
  a_grant_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ref_grant |-> o_ref_cmd.valid);
  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ref_cmd.valid && !i_ref_grant) |=> o_ref_cmd.valid && $stable(
      o_ref_cmd.bank
  ) && !$fell(
      o_ref_cmd.forced
  ));
  a_grant_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_grant |-> ((i_issued[grant_phase].valid && (i_issued[grant_phase].kind == CMD_REFPB)
                      && (i_issued[grant_phase].bank == o_ref_cmd.bank))));

  // Never postponed past the cap: a tick never raises the owed count above
  // cap + 1. A count already above it comes from a lowered cap and drains.
  a_ref_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((owed_r <= cap_r + 1'b1) && run) |-> (owed_nxt <= cap_r + 1'b1));

  // The VBA of a forced batch is closed to both paths
  a_forced_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    forced_due |-> o_vba_block[head_r] && o_bank_block[head_bank_a] && o_bank_block[head_bank_b]);

  // Round-robin order and pairing, seen on the issued commands
  logic [VBA_W:0] order_r;
  logic [   31:0] cycle_r;
  logic [   31:0] last_ref_at_r;
  logic           ref_seen_r;
  logic [    4:0] sweep_refs_r;
  logic [   31:0] rfc_end_r     [NUM_VBAS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_r       <= '0;
      cycle_r       <= '0;
      last_ref_at_r <= '0;
      ref_seen_r    <= 1'b0;
      sweep_refs_r  <= '0;
      for (int v = 0; v < NUM_VBAS; v++) begin
        rfc_end_r[v] <= '0;
      end
    end else begin
      cycle_r <= cycle_r + 1'b1;
      if (finish) begin
        rfc_end_r[batch_vba_r] <= 2 * cycle_r + 32'(grant_phase) + 32'(i_timing.t_rfcpb);
      end
      if (i_ref_grant) begin
        order_r       <= order_r + 1'b1;
        last_ref_at_r <= 2 * cycle_r + 32'(grant_phase);
        ref_seen_r    <= 1'b1;
        if (sweep_refs_r != 5'd16) begin
          sweep_refs_r <= sweep_refs_r + 1'b1;
        end
      end
    end
  end

  a_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_grant |-> (o_ref_cmd.bank == (order_r[0] ? vba_bank_b(
      vba_t'(order_r[VBA_W:1])
  ) : vba_bank_a(
      vba_t'(order_r[VBA_W:1])
  ))));

  // Batch spacing: REFPB commands of this engine are tRREFD apart
  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ref_grant && ref_seen_r)
        |-> (2 * cycle_r + 32'(grant_phase) - last_ref_at_r >= 32'(i_timing.t_rrefd)));

  // Late loads: an offer returns at the first cycle whose phase 1 is tRREFD
  // after the last REFPB, and a VBA refreshes from its second REFPB until
  // the cycle that holds the tCK where its tRFCpb ends.
  a_spacing_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != REF_IDLE)
        |-> (o_ref_cmd.valid
             == (!ref_seen_r || (2 * cycle_r + 1 >= last_ref_at_r + 32'(i_timing.t_rrefd)))));

  for (genvar v = 0; v < NUM_VBAS; v++) begin : g_rfc_window
    a_rfc_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_vba_refreshing[v]
          == (((state_r == REF_SECOND) && (batch_vba_r == vba_t'(v)))
              || (2 * cycle_r < rfc_end_r[v])));
  end

  a_rfc_load_vba :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rfc_load_r |-> (state_r == REF_IDLE) && $stable(
      batch_vba_r
  ));

  // Sweep: nothing before recovery, and every VBA once before o_swept
  a_quiet_before_recovery :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_recovered && !swept_r |-> !o_ref_cmd.valid);
  a_swept_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_swept |-> (sweep_refs_r == 5'd16));

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {REF_IDLE, REF_FIRST, REF_SECOND});
`endif

endmodule
