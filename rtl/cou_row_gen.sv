// =============================================================================
// cou_row_gen.sv : row command generator of one pseudo-channel
// =============================================================================

module cou_row_gen
  import cou_pkg::*;
#(
    parameter int PC = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input timing_t                              i_timing,
    input logic    [NUM_REQS-1:0][WEIGHT_W-1:0] i_weight,
    input logic    [   AGE_W-1:0]               i_row_age,

    // Admission and the training hold
    input logic i_adm_valid,
    input adm_t i_adm,
    input logic i_train_busy,

    // Port side: return space, promotion and the start of a row read
    input  logic   [NUM_PORTS-1:0] i_rsv_ok,
    input  logic   [NUM_PORTS-1:0] i_promote,
    output logic                   o_rd_start_valid,
    output port_t                  o_rd_start_port,
    output burst_t                 o_rd_start_burst,

    // Column work: pending per bank, and heads held by row ownership per VBA
    input logic [NUM_BANKS-1:0] i_col_pending,
    input logic [ NUM_VBAS-1:0] i_col_held,

    // Entry release and row-path state
    output logic                          o_row_retire_valid,
    output logic                          o_row_retire_write,
    output logic        [   NUM_VBAS-1:0] o_row_pending,
    output logic                          o_row_work,
    output vba_state_e  [   NUM_VBAS-1:0] o_vba_state,
    output logic        [  NUM_BANKS-1:0] o_bank_need,
    output logic                          o_token_valid,
    output vba_t                          o_token_vba,
    output row_entry_t  [ROW_QUEUE_N-1:0] o_entry,
    output row_credit_t [   NUM_REQS-1:0] o_row_credit,
    output logic        [  NUM_PORTS-1:0] o_row_rd_wait,

    // Bank state and readiness from the tracker
    input logic        [ NUM_BANKS-1:0]                i_bank_open,
    input logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] i_ready_act,
    input logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] i_ready_rd,
    input logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] i_ready_wr,
    input issued_cmd_t [NUM_PHASES-1:0]                i_issued,

    // Refresh
    input logic [NUM_VBAS-1:0] i_ref_block,
    input logic [NUM_VBAS-1:0] i_vba_refreshing,

    // Command offers
    output row_cmd_t o_act_cmd,
    input  logic     i_act_grant,
    output col_cmd_t o_col_cmd,
    input  logic     i_col_grant,
    output logic     o_col_first,
    output logic     o_seq_active
);

  // ===========================================================================
  // Local parameters and types
  // ===========================================================================
  localparam int NUM_ENTRIES = ROW_QUEUE_N;
  localparam int SEQ_COLS = ROW_BEATS;
  localparam int IDX_W = $clog2(SEQ_COLS);
  localparam int CYCLE_TCK = NUM_PHASES;
  localparam int WAIT_W = SHORT_T_W + 2;

  // Bank B of a VBA is bank A in the next bank group
  localparam int GROUP_STRIDE = NUM_BANKS / NUM_GROUPS;

  // Cycles by which the choice of the next sequence precedes the end of the
  // running one, beyond the activate-to-column time: choice, offer and a few
  // cycles of an activate held behind other row-class commands.
  localparam int LEAD_MARGIN = 8;

  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [IDX_W-1:0] idx_t;

  // Sequence held in a pipeline slot
  typedef struct packed {
    logic     write;
    vba_t     vba;
    row_t     row;
    wb_slot_t base;
    req_id_t  src;
    probe_t   probe;
  } seq_t;

  // Wait loads for a grant in phase p, already reduced by one cycle
  typedef struct packed {
    wait_t act_a;
    wait_t act_b;
    wait_t spacing;
  } load_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic bank_t seq_bank_a(vba_t vba);
    return vba_bank_a(vba);
  endfunction

  function automatic bank_t seq_bank_b(vba_t vba);
    return vba_bank_a(vba) | bank_t'(GROUP_STRIDE);
  endfunction

  function automatic wait_t drain(wait_t value);
    return (value > wait_t'(CYCLE_TCK)) ? value - wait_t'(CYCLE_TCK) : '0;
  endfunction

  // interval + phase - 2, saturating at zero
  function automatic wait_t phase_load(logic [WAIT_W:0] interval, logic phase);
    logic [WAIT_W:0] offset;
    offset = interval + (WAIT_W + 1)'(phase);
    return (offset > (WAIT_W + 1)'(CYCLE_TCK)) ? wait_t'(offset - (WAIT_W + 1)'(CYCLE_TCK)) : '0;
  endfunction

  // Column i of a sequence: bank A on even i, bank B on odd i, auto-precharge
  // on the last column of each bank
  function automatic col_cmd_t seq_column(seq_t seq, idx_t idx);
    col_cmd_t cmd;
    logic     last;
    cmd       = '0;
    last      = (idx[IDX_W-1:1] == '1);
    cmd.valid = 1'b1;
    cmd.bank  = idx[0] ? seq_bank_b(seq.vba) : seq_bank_a(seq.vba);
    cmd.row   = seq.row;
    cmd.col   = col_t'(idx[IDX_W-1:1]);
    cmd.probe = seq.probe;
    if (seq.write) begin
      cmd.kind         = last ? CMD_WRA : CMD_WR;
      cmd.wtag.slot    = {seq.base[WB_SLOT_W-1:WB_OFFSET_W], seq.base[WB_OFFSET_W-1:0] + idx};
      cmd.wtag.src     = seq.src;
      cmd.wtag.word_en = '1;
    end else begin
      cmd.kind      = last ? CMD_RDA : CMD_RD;
      cmd.rtag.kind = (seq.src == req_id_t'(MAINT_REQ)) ? RTAG_MAINT : RTAG_CLIENT;
      cmd.rtag.src  = seq.src;
      cmd.rtag.slot = rb_slot_t'(seq.base) + rb_slot_t'(idx);
      cmd.rtag.bank = cmd.bank;
      cmd.rtag.row  = seq.row;
      cmd.rtag.col  = cmd.col;
    end
    return cmd;
  endfunction

  // ===========================================================================
  // Signals
  // ===========================================================================
  // Timing loads, by direction and phase
  load_t      [            1:0][NUM_PHASES-1:0] load_r;
  load_t      [            1:0][NUM_PHASES-1:0] load_nxt;
  idx_t                                         lead_r;
  idx_t                                         lead_nxt;
  logic                                         ccds_two_r;

  // Queue
  logic       [NUM_ENTRIES-1:0]                 q_valid;
  vba_t       [NUM_ENTRIES-1:0]                 q_vba;
  row_t       [NUM_ENTRIES-1:0]                 q_row;
  wb_slot_t   [NUM_ENTRIES-1:0]                 q_base;
  req_id_t    [NUM_ENTRIES-1:0]                 q_src;
  burst_t     [NUM_ENTRIES-1:0]                 q_burst;
  probe_t     [NUM_ENTRIES-1:0]                 q_probe;
  logic       [   NUM_VBAS-1:0]                 q_pending;
  logic                                         choose;
  logic       [   NUM_VBAS-1:0]                 vba_ready;
  logic                                         pick_valid;
  logic       [NUM_ENTRIES-1:0]                 pick;
  logic                                         pick_first;
  seq_t                                         pick_seq;
  burst_t                                       pick_burst;
  logic       [   NUM_VBAS-1:0]                 col_busy;
  logic       [   NUM_VBAS-1:0]                 col_adm_vba;
  logic       [   NUM_VBAS-1:0]                 col_adm_r;
  logic                                         adm_clash;
  logic                                         rd_start_valid_r;
  port_t                                        rd_start_port_r;
  burst_t                                       rd_start_burst_r;

  // Next sequence: chosen, activating or activated
  logic                                         next_valid_r;
  logic       [NUM_ENTRIES-1:0]                 next_entry_r;
  seq_t                                         next_seq_r;
  logic                                         next_act_a_r;
  logic                                         next_act_b_r;
  wait_t                                        next_wait_r;
  logic                                         next_first_r;
  burst_t                                       next_burst_r;
  logic                                         next_valid_nxt;
  logic       [NUM_ENTRIES-1:0]                 next_entry_nxt;
  seq_t                                         next_seq_nxt;
  logic                                         next_act_a_nxt;
  logic                                         next_act_b_nxt;
  wait_t                                        next_wait_nxt;
  wait_t                                        next_drained;
  logic       [ NUM_PHASES-1:0]                 load_a_larger;
  logic       [ NUM_PHASES-1:0]                 load_b_larger;
  logic                                         next_drop;

  // Running sequence: its columns are on offer
  logic                                         run_valid_r;
  logic       [NUM_ENTRIES-1:0]                 run_entry_r;
  seq_t                                         run_seq_r;
  idx_t                                         run_idx_r;
  logic                                         run_started_r;
  wait_t                                        run_wait_r;
  logic                                         run_valid_nxt;
  logic       [NUM_ENTRIES-1:0]                 run_entry_nxt;
  seq_t                                         run_seq_nxt;
  idx_t                                         run_idx_nxt;
  logic                                         run_started_nxt;
  wait_t                                        run_wait_nxt;
  logic                                         run_end;
  logic                                         transfer;

  // Offers and grants
  row_cmd_t                                     act_offer_r;
  row_cmd_t                                     act_offer_nxt;
  logic                                         act_offer_b_r;
  logic                                         act_offer_b_nxt;
  col_cmd_t                                     col_offer_r;
  col_cmd_t                                     col_offer_nxt;
  logic                                         col_first_r;
  logic                                         col_first_nxt;
  logic                                         act_granted;
  logic                                         act_phase;
  logic                                         act_a_granted;
  logic                                         act_b_granted;
  load_t                                        act_load;
  logic                                         col_granted;
  logic                                         col_late_phase;
  logic                                         first_early;
  logic                                         first_late;
  logic                                         first_ok;
  wait_t                                        first_wait;

  // Spacing of sequences on one VBA (tR2RS, tW2WS)
  wait_t      [   NUM_VBAS-1:0]                 space_wait_r;
  wait_t      [   NUM_VBAS-1:0]                 space_wait_nxt;

  // Outputs
  vba_state_e [   NUM_VBAS-1:0]                 vba_state_r;
  vba_state_e [   NUM_VBAS-1:0]                 vba_state_nxt;
  logic       [   NUM_VBAS-1:0]                 started;
  logic                                         retire_valid_r;
  logic                                         retire_write_r;

  // ===========================================================================
  // Timing loads
  // ===========================================================================
  // Registered from the timing registers, so a write applies a cycle later.
  // The first column of a sequence may go at ACT A + tRCD and at ACT B +
  // tRCD - tCCDS, because its second column, to bank B, follows one cycle
  // later.
  always_comb begin
    logic [WAIT_W:0] rcd;
    logic [WAIT_W:0] rcd_b;
    logic [WAIT_W:0] spacing;
    logic [WAIT_W:0] lead;

    for (int d = 0; d < 2; d++) begin
      rcd     = (d == 1) ? (WAIT_W + 1)'(i_timing.t_rcdwr) : (WAIT_W + 1)'(i_timing.t_rcdrd);
      rcd_b   = (rcd > (WAIT_W + 1)'(i_timing.t_ccds)) ? rcd - (WAIT_W + 1)'(i_timing.t_ccds) : '0;
      spacing = (d == 1) ? (WAIT_W + 1)'(i_timing.t_w2ws) : (WAIT_W + 1)'(i_timing.t_r2rs);
      for (int p = 0; p < NUM_PHASES; p++) begin
        load_nxt[d][p].act_a   = phase_load(rcd, 1'(p));
        load_nxt[d][p].act_b   = phase_load(rcd_b, 1'(p));
        load_nxt[d][p].spacing = phase_load(spacing, 1'(p));
      end
    end

    lead = (WAIT_W + 1)'(i_timing.t_rrds) + (WAIT_W + 1)'(i_timing.t_rcdrd);
    if (i_timing.t_rcdwr > i_timing.t_rcdrd) begin
      lead = (WAIT_W + 1)'(i_timing.t_rrds) + (WAIT_W + 1)'(i_timing.t_rcdwr);
    end
    lead = (lead >> 1) + (WAIT_W + 1)'(LEAD_MARGIN);
    lead_nxt = (lead > (WAIT_W + 1)'(SEQ_COLS - 1)) ? idx_t'(SEQ_COLS - 1) : idx_t'(lead);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r     <= '0;
      lead_r     <= '0;
      ccds_two_r <= 1'b0;
    end else begin
      load_r     <= load_nxt;
      lead_r     <= lead_nxt;
      ccds_two_r <= (i_timing.t_ccds >= short_tck_t'(CYCLE_TCK));
    end
  end

  // ===========================================================================
  // Entry queue and choice
  // ===========================================================================
  // A VBA is ready for a new sequence when refresh leaves it alone, its
  // spacing has run out and both banks are closed with bank A ready for ACT.
  always_comb begin
    for (int v = 0; v < NUM_VBAS; v++) begin
      vba_ready[v] = !i_ref_block[v] && !i_vba_refreshing[v] && (space_wait_r[v] == '0)
                  && !i_bank_open[seq_bank_a(vba_t'(v))] && !i_bank_open[seq_bank_b(vba_t'(v))] &&
          (i_ready_act[0][seq_bank_a(vba_t'(v))] || i_ready_act[1][seq_bank_a(vba_t'(v))]);
    end
  end

  // The next sequence is chosen late in the running one, so a request of a
  // heavier requester admitted meanwhile can still be taken. No row is
  // chosen while training runs, so training waits only for the chosen and
  // running sequences and the queued rows keep their places.
  assign choose = !i_train_busy && !next_valid_r
               && (!run_valid_r
                   || (run_started_r && ((idx_t'(SEQ_COLS - 1) - run_idx_r) <= lead_r)));

  // Column work of a VBA as the choice sees it: the scheduler's pending
  // banks, the admission arriving now and the one before it, which the
  // scheduler may not show yet.
  always_comb begin
    col_adm_vba = '0;
    if (i_adm_valid && !i_adm.req.row) begin
      col_adm_vba[bank_vba(i_adm.req.bank)] = 1'b1;
    end
    for (int v = 0; v < NUM_VBAS; v++) begin
      col_busy[v] = i_col_pending[seq_bank_a(vba_t'(v))] || i_col_pending[seq_bank_b(vba_t'(v))] ||
          col_adm_vba[v] || col_adm_r[v];
    end
  end

  cou_row_gen_queue #(
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_weight      (i_weight),
      .i_row_age     (i_row_age),
      .i_train_busy  (i_train_busy),
      .i_rsv_ok      (i_rsv_ok),
      .i_promote     (i_promote),
      .i_adm_valid   (i_adm_valid),
      .i_adm         (i_adm),
      .i_col_busy    (col_busy),
      .i_col_held    (i_col_held),
      .i_choose      (choose),
      .i_vba_ready   (vba_ready),
      .o_pick_valid  (pick_valid),
      .o_pick        (pick),
      .o_pick_first  (pick_first),
      .i_start_valid (act_a_granted),
      .i_start       (next_entry_r),
      .i_drop_valid  (next_drop),
      .i_drop        (next_entry_r),
      .i_retire_valid(run_end),
      .i_retire      (run_entry_r),
      .o_valid       (q_valid),
      .o_vba         (q_vba),
      .o_row         (q_row),
      .o_base        (q_base),
      .o_src         (q_src),
      .o_burst       (q_burst),
      .o_probe       (q_probe),
      .o_pending     (q_pending),
      .o_token_valid (o_token_valid),
      .o_token_vba   (o_token_vba),
      .o_credit      (o_row_credit),
      .o_rd_wait     (o_row_rd_wait)
  );

  always_comb begin
    pick_seq   = '0;
    pick_burst = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (pick[e]) begin
        pick_seq.write = (e >= ROW_ENTRIES);
        pick_seq.vba   = q_vba[e];
        pick_seq.row   = q_row[e];
        pick_seq.base  = q_base[e];
        pick_seq.src   = q_src[e];
        pick_seq.probe = q_probe[e];
        pick_burst     = q_burst[e];
      end
    end
  end

  // Entries for the block order at admission
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      o_entry[e].valid = q_valid[e];
      o_entry[e].vba   = q_vba[e];
      o_entry[e].row   = q_row[e];
      o_entry[e].src   = q_src[e];
    end
  end

  // ===========================================================================
  // Grants
  // ===========================================================================
  // One row-class command is granted per cycle, so the ACT seen in the issued
  // commands is the offered one.
  assign act_granted = i_act_grant && o_act_cmd.valid;
  assign act_phase = i_issued[1].valid && (i_issued[1].kind == CMD_ACT);
  assign act_a_granted = act_granted && !act_offer_b_r;
  assign act_b_granted = act_granted && act_offer_b_r;
  assign act_load = load_r[next_seq_r.write][act_phase];

  assign col_granted = i_col_grant && col_offer_r.valid;
  assign col_late_phase = i_issued[1].valid && is_col_kind(i_issued[1].kind);
  assign run_end = col_granted && (run_idx_r == idx_t'(SEQ_COLS - 1));

  // ===========================================================================
  // Next sequence
  // ===========================================================================
  // Both phases' loads are compared with the running wait ahead of the
  // grant, so the grant and its phase only select.
  assign next_drained = drain(next_wait_r);

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      load_a_larger[p] = (load_r[next_seq_r.write][p].act_a > next_drained);
      load_b_larger[p] = (load_r[next_seq_r.write][p].act_b > next_drained);
    end
  end

  // A chosen sequence returns to the queue if refresh blocks its VBA before
  // ACT A is granted. After ACT A it runs to its end. The arbiter sees the
  // ownership a cycle after the choice, so a column request to the VBA can
  // be admitted in the cycle of the choice. It arrives here a cycle later,
  // when its ACT A is withheld and the choice is returned, so the column
  // request is served first. A row read therefore starts, for its port and
  // the queue, only at the grant of ACT A.
  assign adm_clash = next_valid_r && !next_act_a_r && col_adm_vba[next_seq_r.vba];
  assign next_drop = next_valid_r && !next_act_a_r && !act_a_granted
                  && (i_ref_block[next_seq_r.vba] || i_vba_refreshing[next_seq_r.vba] || adm_clash);
  assign transfer = next_valid_r && next_act_b_r && (!run_valid_r || run_end);

  always_comb begin
    next_valid_nxt = next_valid_r;
    next_entry_nxt = next_entry_r;
    next_seq_nxt   = next_seq_r;
    next_act_a_nxt = next_act_a_r || act_a_granted;
    next_act_b_nxt = next_act_b_r || act_b_granted;
    next_wait_nxt  = next_drained;

    if (act_a_granted && load_a_larger[act_phase]) begin
      next_wait_nxt = act_load.act_a;
    end
    if (act_b_granted && load_b_larger[act_phase]) begin
      next_wait_nxt = act_load.act_b;
    end

    if (pick_valid) begin
      next_valid_nxt = 1'b1;
      next_entry_nxt = pick;
      next_seq_nxt   = pick_seq;
      next_act_a_nxt = 1'b0;
      next_act_b_nxt = 1'b0;
      next_wait_nxt  = '0;
    end else if (transfer || next_drop) begin
      next_valid_nxt = 1'b0;
      next_entry_nxt = '0;
      next_act_a_nxt = 1'b0;
      next_act_b_nxt = 1'b0;
    end
  end

  // ACT A of a new choice is offered at once, and ACT B as soon as ACT A is
  // granted. The tracker's check spaces ACT B by tRRDS in whatever phase is
  // free.
  always_comb begin
    act_offer_nxt   = '0;
    act_offer_b_nxt = 1'b0;
    if (pick_valid) begin
      act_offer_nxt.valid = 1'b1;
      act_offer_nxt.kind  = CMD_ACT;
      act_offer_nxt.bank  = seq_bank_a(pick_seq.vba);
      act_offer_nxt.row   = pick_seq.row;
    end else if (next_valid_r && !next_drop && !transfer && !next_act_b_nxt) begin
      act_offer_nxt.valid = 1'b1;
      act_offer_nxt.kind = CMD_ACT;
      act_offer_nxt.bank = next_act_a_nxt ? seq_bank_b(next_seq_r.vba) : seq_bank_a(next_seq_r.vba);
      act_offer_nxt.row = next_seq_r.row;
      act_offer_b_nxt = next_act_a_nxt;
    end
  end

  // A client row read that was not started when it was chosen is reported
  // to its port in the cycle after its ACT A grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_first_r <= 1'b0;
    end else if (pick_valid) begin
      next_first_r <= pick_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_valid) begin
      next_burst_r <= pick_burst;
    end
  end

  // ===========================================================================
  // Running sequence
  // ===========================================================================
  // The first column may go in phase q of the next cycle when the wait is at
  // most q. A column granted in phase 1 now keeps the next one out of phase 0
  // (tCCDS of two tCK or more), so a wait of one is then enough.
  assign first_wait  = transfer ? drain(next_wait_r) : drain(run_wait_r);
  assign first_early = (first_wait == '0);
  assign first_late  = (first_wait <= wait_t'(1)) && ccds_two_r;
  assign first_ok    = first_early || (first_late && col_late_phase);

  always_comb begin
    run_valid_nxt   = run_valid_r;
    run_entry_nxt   = run_entry_r;
    run_seq_nxt     = run_seq_r;
    run_idx_nxt     = run_idx_r;
    run_started_nxt = run_started_r;
    run_wait_nxt    = drain(run_wait_r);
    col_offer_nxt   = col_offer_r;
    col_first_nxt   = col_first_r;

    if (transfer) begin
      run_valid_nxt   = 1'b1;
      run_entry_nxt   = next_entry_r;
      run_seq_nxt     = next_seq_r;
      run_idx_nxt     = '0;
      run_started_nxt = 1'b0;
      run_wait_nxt    = drain(next_wait_r);
      col_offer_nxt   = first_ok ? seq_column(next_seq_r, '0) : '0;
      col_first_nxt   = first_ok;
    end else if (run_end) begin
      run_valid_nxt   = 1'b0;
      run_entry_nxt   = '0;
      run_started_nxt = 1'b0;
      col_offer_nxt   = '0;
      col_first_nxt   = 1'b0;
    end else if (col_granted) begin
      run_idx_nxt     = run_idx_r + 1'b1;
      run_started_nxt = 1'b1;
      col_offer_nxt   = seq_column(run_seq_r, run_idx_r + 1'b1);
      col_first_nxt   = 1'b0;
    end else if (run_valid_r && !run_started_r && !col_offer_r.valid && first_ok) begin
      col_offer_nxt = seq_column(run_seq_r, '0);
      col_first_nxt = 1'b1;
    end
  end

  // ===========================================================================
  // Spacing on one VBA
  // ===========================================================================
  // A sequence's ACT A waits tR2RS after the ACT A of the previous sequence
  // on its VBA if that was a read, or tW2WS if it was a write.
  always_comb begin
    for (int v = 0; v < NUM_VBAS; v++) begin
      space_wait_nxt[v] = drain(space_wait_r[v]);
      if (act_a_granted && (next_seq_r.vba == vba_t'(v))) begin
        space_wait_nxt[v] = act_load.spacing;
      end
    end
  end

  // ===========================================================================
  // VBA state
  // ===========================================================================
  // The row path owns a VBA from the choice of its sequence to its last
  // column command. Admission holds column requests to an owned VBA.
  always_comb begin
    for (int v = 0; v < NUM_VBAS; v++) begin
      started[v] = (run_valid_r && (run_seq_r.vba == vba_t'(v)))
                || (next_valid_r && next_act_a_r && (next_seq_r.vba == vba_t'(v)));
    end

    for (int v = 0; v < NUM_VBAS; v++) begin
      vba_state_nxt[v] = VBA_IDLE;
      if (i_vba_refreshing[v]) begin
        vba_state_nxt[v] = VBA_REFRESHING;
      end else if (run_valid_nxt && (run_seq_nxt.vba == vba_t'(v))) begin
        vba_state_nxt[v] = run_seq_nxt.write ? VBA_WRITING : VBA_READING;
      end else if (next_valid_nxt && (next_seq_nxt.vba == vba_t'(v))) begin
        vba_state_nxt[v] = next_seq_nxt.write ? VBA_WRITING : VBA_READING;
      end
    end
  end

  // Banks of a VBA with a queued request, no started sequence and no column
  // work are asked closed, so that an idle open row of the column path does
  // not keep the row from being chosen.
  always_comb begin
    o_bank_need = '0;
    for (int v = 0; v < NUM_VBAS; v++) begin
      if (q_pending[v] && !started[v] && !col_busy[v] && !i_train_busy) begin
        o_bank_need[seq_bank_a(vba_t'(v))] = i_bank_open[seq_bank_a(vba_t'(v))];
        o_bank_need[seq_bank_b(vba_t'(v))] = i_bank_open[seq_bank_b(vba_t'(v))];
      end
    end
  end

  // ===========================================================================
  // State registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r     <= 1'b0;
      next_entry_r     <= '0;
      next_act_a_r     <= 1'b0;
      next_act_b_r     <= 1'b0;
      next_wait_r      <= '0;
      run_valid_r      <= 1'b0;
      run_entry_r      <= '0;
      run_idx_r        <= '0;
      run_started_r    <= 1'b0;
      run_wait_r       <= '0;
      act_offer_r      <= '0;
      act_offer_b_r    <= 1'b0;
      col_offer_r      <= '0;
      col_first_r      <= 1'b0;
      space_wait_r     <= '0;
      vba_state_r      <= {NUM_VBAS{VBA_IDLE}};
      retire_valid_r   <= 1'b0;
      retire_write_r   <= 1'b0;
      col_adm_r        <= '0;
      rd_start_valid_r <= 1'b0;
    end else begin
      next_valid_r     <= next_valid_nxt;
      next_entry_r     <= next_entry_nxt;
      next_act_a_r     <= next_act_a_nxt;
      next_act_b_r     <= next_act_b_nxt;
      next_wait_r      <= next_wait_nxt;
      run_valid_r      <= run_valid_nxt;
      run_entry_r      <= run_entry_nxt;
      run_idx_r        <= run_idx_nxt;
      run_started_r    <= run_started_nxt;
      run_wait_r       <= run_wait_nxt;
      act_offer_r      <= act_offer_nxt;
      act_offer_b_r    <= act_offer_b_nxt;
      col_offer_r      <= col_offer_nxt;
      col_first_r      <= col_first_nxt;
      space_wait_r     <= space_wait_nxt;
      vba_state_r      <= vba_state_nxt;
      retire_valid_r   <= run_end;
      retire_write_r   <= run_seq_r.write;
      col_adm_r        <= col_adm_vba;
      rd_start_valid_r <= act_a_granted && next_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    next_seq_r <= next_seq_nxt;
    run_seq_r <= run_seq_nxt;
    rd_start_port_r <= port_t'(next_seq_r.src);
    rd_start_burst_r <= next_burst_r;
  end

  // Queued rows that can start as far as return space goes. A client row read
  // whose port cannot reserve for it may wait without bound while its master
  // stalls R, so it is not work that must make progress.
  logic [NUM_ENTRIES-1:0] work_entry;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      work_entry[e] = (e >= ROW_ENTRIES) || (q_src[e] == req_id_t'(MAINT_REQ))
                   || i_rsv_ok[q_src[e][REQ_W-2:0]];
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_row_retire_valid = retire_valid_r;
  assign o_row_retire_write = retire_write_r;
  assign o_row_pending      = q_pending;
  assign o_row_work         = |(q_valid & work_entry);
  assign o_vba_state        = vba_state_r;
  assign o_act_cmd          = adm_clash ? '0 : act_offer_r;
  assign o_rd_start_valid   = rd_start_valid_r;
  assign o_rd_start_port    = rd_start_port_r;
  assign o_rd_start_burst   = rd_start_burst_r;
  assign o_col_cmd          = col_offer_r;
  assign o_col_first        = col_first_r;
  assign o_seq_active       = run_started_r;

  // The first column is timed from the activates themselves and the arbiter
  // re-checks every column, so the column ready vectors are not used. The
  // other intervals belong to the tracker.
  logic unused_inputs;
  assign unused_inputs = ^{
    i_ready_rd,
    i_ready_wr,
    i_issued[0],
    i_timing.t_rrdl,
    i_timing.t_ccdl,
    i_timing.t_rc,
    i_timing.t_ras,
    i_timing.t_rp,
    i_timing.t_rtp,
    i_timing.t_wr,
    i_timing.t_rfcpb,
    i_timing.t_rrefd,
    i_timing.t_faw,
    i_timing.t_rtw,
    i_timing.t_wtr,
    i_timing.t_refipb,
    i_timing.rl,
    i_timing.wl,
    i_timing.rd_lat
  };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Handshakes
  a_act_grant_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_act_grant |-> o_act_cmd.valid);
  a_col_grant_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_col_grant |-> o_col_cmd.valid);
  a_act_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_act_cmd.valid |-> (o_act_cmd.kind == CMD_ACT));
  a_col_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_col_cmd.valid |-> is_col_kind(
      o_col_cmd.kind
  ));
  a_act_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_act_cmd.valid && !i_act_grant && !next_drop) |=> ((o_act_cmd == $past(
      o_act_cmd
  )) || adm_clash));
  a_col_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_col_cmd.valid && !i_col_grant) |=> (o_col_cmd == $past(
      o_col_cmd
  )));

  // Refresh: no ACT A to a VBA blocked in the previous cycle
  logic [NUM_VBAS-1:0] blocked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r <= '0;
    end else begin
      blocked_r <= i_ref_block | i_vba_refreshing;
    end
  end

  a_ref_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_act_cmd.valid && !act_offer_b_r) |-> !blocked_r[bank_vba(
      o_act_cmd.bank
  )]);

  // Spacing: the first column after both activates and their tRCD, ACT A
  // after the VBA spacing
  a_first_after_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_first |-> (run_valid_r && !run_started_r && (run_idx_r == '0)));
  a_first_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (col_granted && o_col_first) |-> (run_wait_r <= wait_t'(col_late_phase)));
  a_space_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    act_a_granted |-> (space_wait_r[next_seq_r.vba] <= wait_t'(act_phase)));
  a_act_b_after_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_act_cmd.valid && act_offer_b_r) |-> (next_valid_r && next_act_a_r));

  // Sequence shape, counted from the grants alone
  int unsigned shape_count_r;
  bank_t       shape_bank_a_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shape_count_r  <= 0;
      shape_bank_a_r <= '0;
    end else if (col_granted) begin
      if (o_col_first) begin
        shape_count_r  <= 1;
        shape_bank_a_r <= o_col_cmd.bank;
      end else begin
        shape_count_r <= (shape_count_r == SEQ_COLS - 1) ? 0 : shape_count_r + 1;
      end
    end
  end

  a_shape_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (col_granted && (shape_count_r == 0)) |-> o_col_first);
  a_shape_not_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (col_granted && (shape_count_r != 0)) |-> !o_col_first);
  a_shape_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (col_granted && (shape_count_r != 0)) |->
      (o_col_cmd.bank == (shape_count_r[0] ? (shape_bank_a_r | bank_t'(GROUP_STRIDE))
                                           : shape_bank_a_r)));
  a_shape_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (col_granted && (shape_count_r != 0)) |-> (o_col_cmd.col == col_t'(shape_count_r >> 1)));
  a_shape_auto_pre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    col_granted |-> ((o_col_cmd.kind inside {CMD_RDA, CMD_WRA})
                     == ((shape_count_r >= SEQ_COLS - 2) && !o_col_first)));
  a_shape_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_end |-> (shape_count_r == SEQ_COLS - 1))
  else $error("pseudo-channel %0d: sequence ended after %0d columns", PC, shape_count_r + 1);

  // A started sequence keeps its column on offer until its last grant
  a_not_interrupted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_seq_active && !run_end) |=> (o_col_cmd.valid && !o_col_first));
  a_active_on_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (col_granted && o_col_first && !run_end) |=> o_seq_active);

  // Retire follows the last column
  a_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row_retire_valid == $past(run_end));

  // Pipeline slots hold different VBAs
  a_slots_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (run_valid_r && next_valid_r) |-> (run_seq_r.vba != next_seq_r.vba));

  // Training: no choice while it runs
  a_no_choice_in_training :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_train_busy |-> !pick_valid);
`endif

endmodule
