// =============================================================================
// cou_qos_excl.sv : bank exclusion and claims of one QoS arbiter
// =============================================================================

module cou_qos_excl
  import cou_pkg::*;
#(
    // Cycles after a grant in which the pending vectors may not show it
    parameter int PENDING_LAG = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_train_active,

    // Heads
    input logic  [NUM_REQS-1:0] i_req_valid,
    input logic  [NUM_REQS-1:0] i_stopped,
    input logic  [NUM_REQS-1:0] i_head_row,
    input bank_t [NUM_REQS-1:0] i_head_bank,
    input logic  [NUM_REQS-1:0] i_grant,

    // Pending work per path
    input logic [NUM_BANKS-1:0] i_col_pending,
    input logic [ NUM_VBAS-1:0] i_row_pending,

    // Hold of each head
    output logic [NUM_REQS-1:0] o_excluded,
    output logic [NUM_REQS-1:0] o_claim_held,

    // Work and claims per VBA, for the assertions of the arbiter
    output logic [NUM_VBAS-1:0] o_col_busy,
    output logic [NUM_VBAS-1:0] o_row_busy,
    output logic [NUM_VBAS-1:0] o_col_claim,
    output logic [NUM_VBAS-1:0] o_row_claim
);

  // The pending vectors are registered here, so own admissions are covered
  // for one cycle more than the lag of the scheduler.
  localparam int SHADOW_W = PENDING_LAG + 1;

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic  [ NUM_REQS-1:0]               client;
  vba_t  [ NUM_REQS-1:0]               head_vba;
  logic  [ NUM_REQS-1:0][NUM_VBAS-1:0] head_col_mark;
  logic  [ NUM_REQS-1:0][NUM_VBAS-1:0] head_row_mark;
  logic  [ NUM_REQS-1:0]               claim_client;
  logic  [ NUM_REQS-1:0]               claim_maint;

  logic  [ SHADOW_W-1:0][NUM_VBAS-1:0] col_shadow_r;
  logic  [ SHADOW_W-1:0][NUM_VBAS-1:0] row_shadow_r;
  logic  [ NUM_VBAS-1:0]               col_shadow_nxt;
  logic  [NUM_BANKS-1:0]               col_pending_r;
  logic  [ NUM_VBAS-1:0]               row_pending_r;
  logic  [ NUM_VBAS-1:0]               row_shadow_nxt;
  logic  [ NUM_VBAS-1:0]               col_busy;
  logic  [ NUM_VBAS-1:0]               row_busy;

  logic  [ NUM_REQS-1:0]               claim_valid_r;
  logic  [ NUM_REQS-1:0]               claim_valid_nxt;
  logic  [ NUM_REQS-1:0]               claim_row_r;
  logic  [ NUM_REQS-1:0]               claim_row_nxt;
  bank_t [ NUM_REQS-1:0]               claim_bank_r;
  bank_t [ NUM_REQS-1:0]               claim_bank_nxt;
  logic  [ NUM_REQS-1:0]               claim_place;
  logic  [ NUM_REQS-1:0]               claim_new;
  logic  [ NUM_REQS-1:0]               claim_keep;
  logic  [ NUM_REQS-1:0][NUM_VBAS-1:0] claim_col_mark;
  logic  [ NUM_REQS-1:0][NUM_VBAS-1:0] claim_row_mark;
  logic  [ NUM_VBAS-1:0]               col_claim_client_r;
  logic  [ NUM_VBAS-1:0]               col_claim_client_nxt;
  logic  [ NUM_VBAS-1:0]               col_claim_maint_r;
  logic  [ NUM_VBAS-1:0]               col_claim_maint_nxt;
  logic  [ NUM_VBAS-1:0]               row_claim_client_r;
  logic  [ NUM_VBAS-1:0]               row_claim_client_nxt;
  logic  [ NUM_VBAS-1:0]               row_claim_maint_r;
  logic  [ NUM_VBAS-1:0]               row_claim_maint_nxt;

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

  function automatic logic [NUM_VBAS-1:0] vba_mark(vba_t vba);
    logic [NUM_VBAS-1:0] mark;
    mark      = '0;
    mark[vba] = 1'b1;
    return mark;
  endfunction

  function automatic bank_t vba_bank_b(vba_t vba);
    return vba_bank_a(vba) | bank_t'(4);
  endfunction

  // ===========================================================================
  // Work seen this cycle
  // ===========================================================================
  // Column work and column claims are kept per VBA, because only row heads
  // look at them, and a row head covers both banks of its VBA. The arbiter's
  // own admissions are folded in until the registered pending vectors show
  // them. Work that ends is seen one cycle late, which only holds a head
  // for that cycle.
  always_comb begin
    for (int v = 0; v < NUM_VBAS; v++) begin
      col_busy[v] = col_pending_r[vba_bank_a(vba_t'(v))] || col_pending_r[vba_bank_b(vba_t'(v))];
    end
    row_busy = row_pending_r;
    for (int s = 0; s < SHADOW_W; s++) begin
      col_busy = col_busy | col_shadow_r[s];
      row_busy = row_busy | row_shadow_r[s];
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      client[r]        = (r != MAINT_REQ);
      head_vba[r]      = bank_vba(i_head_bank[r]);
      head_col_mark[r] = i_head_row[r] ? '0 : vba_mark(head_vba[r]);
      head_row_mark[r] = i_head_row[r] ? vba_mark(head_vba[r]) : '0;

      // Bank exclusion and claims of the other path
      if (i_head_row[r]) begin
        o_excluded[r]   = col_busy[head_vba[r]];
        claim_client[r] = col_claim_client_r[head_vba[r]];
        claim_maint[r]  = col_claim_maint_r[head_vba[r]];
      end else begin
        o_excluded[r]   = row_busy[head_vba[r]];
        claim_client[r] = row_claim_client_r[head_vba[r]];
        claim_maint[r]  = row_claim_maint_r[head_vba[r]];
      end
      o_claim_held[r] = claim_maint[r] || (claim_client[r] && !i_train_active);
    end
  end

  // Own admission, before the pending vectors show it
  always_comb begin
    for (int v = 0; v < NUM_VBAS; v++) begin
      logic [NUM_REQS-1:0] col_column;
      logic [NUM_REQS-1:0] row_column;
      for (int r = 0; r < NUM_REQS; r++) begin
        col_column[r] = head_col_mark[r][v];
        row_column[r] = head_row_mark[r][v];
      end
      col_shadow_nxt[v] = |(i_grant & col_column);
      row_shadow_nxt[v] = |(i_grant & row_column);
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
      claim_place[r] = i_req_valid[r] && !i_stopped[r] && o_excluded[r] && !o_claim_held[r]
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
      claim_keep[r] = claim_valid_r[r] && !i_grant[r] && i_req_valid[r]
                   && !(i_train_active && client[r]);
      claim_col_mark[r] = claim_row_r[r] ? '0 : vba_mark(bank_vba(claim_bank_r[r]));
      claim_row_mark[r] = claim_row_r[r] ? vba_mark(bank_vba(claim_bank_r[r])) : '0;
      if (claim_new[r]) begin
        claim_row_nxt[r]  = i_head_row[r];
        claim_bank_nxt[r] = i_head_bank[r];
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
      col_shadow_r       <= '0;
      row_shadow_r       <= '0;
      col_pending_r      <= '0;
      row_pending_r      <= '0;
      claim_valid_r      <= '0;
      claim_row_r        <= '0;
      claim_bank_r       <= '0;
      col_claim_client_r <= '0;
      col_claim_maint_r  <= '0;
      row_claim_client_r <= '0;
      row_claim_maint_r  <= '0;
    end else begin
      claim_valid_r      <= claim_valid_nxt;
      claim_row_r        <= claim_row_nxt;
      claim_bank_r       <= claim_bank_nxt;
      col_claim_client_r <= col_claim_client_nxt;
      col_claim_maint_r  <= col_claim_maint_nxt;
      row_claim_client_r <= row_claim_client_nxt;
      row_claim_maint_r  <= row_claim_maint_nxt;
      col_pending_r      <= i_col_pending;
      row_pending_r      <= i_row_pending;

      for (int s = SHADOW_W - 1; s > 0; s--) begin
        col_shadow_r[s] <= col_shadow_r[s-1];
        row_shadow_r[s] <= row_shadow_r[s-1];
      end
      col_shadow_r[0] <= col_shadow_nxt;
      row_shadow_r[0] <= row_shadow_nxt;
    end
  end

  assign o_col_busy  = col_busy;
  assign o_row_busy  = row_busy;
  assign o_col_claim = col_claim_maint_r | (i_train_active ? '0 : col_claim_client_r);
  assign o_row_claim = row_claim_maint_r | (i_train_active ? '0 : row_claim_client_r);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Opposite claims never coexist on one VBA
  a_claims_disjoint :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    ((row_claim_client_r | row_claim_maint_r) & (col_claim_client_r | col_claim_maint_r)) == '0);
`endif

endmodule
