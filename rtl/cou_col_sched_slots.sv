// =============================================================================
// cou_col_sched_slots.sv : entry allocation and order of one queue
// =============================================================================

module cou_col_sched_slots
  import cou_pkg::*;
#(
    parameter int ENTRIES = 64,
    parameter int INDEX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entry state
    input logic  [ENTRIES-1:0] i_valid,
    input bank_t [ENTRIES-1:0] i_bank,
    input row_t  [ENTRIES-1:0] i_row,
    input col_t  [ENTRIES-1:0] i_col,

    // Admission
    input  logic                i_alloc_valid,
    input  bank_t               i_adm_bank,
    input  row_t                i_adm_row,
    input  col_t                i_adm_col,
    output logic                o_full,
    output logic  [ENTRIES-1:0] o_alloc,
    output logic  [ENTRIES-1:0] o_match,

    // Oldest per bank of two entry sets
    input  logic [ENTRIES-1:0] i_hit_set,
    input  logic [ENTRIES-1:0] i_set,
    output logic [ENTRIES-1:0] o_first_hit,
    output logic [ENTRIES-1:0] o_first,

    // Admission order and occupied banks
    output logic [  ENTRIES-1:0][ENTRIES-1:0] o_older,
    output logic [NUM_BANKS-1:0]              o_bank_valid
);

  logic [  INDEX_W-1:0]              alloc_idx;
  logic [  ENTRIES-1:0]              free_prefix;
  logic [  ENTRIES-1:0]              free_oh;
  logic [  ENTRIES-1:0]              same_bank;
  logic [  ENTRIES-1:0][ENTRIES-1:0] same_bank_older;
  logic [NUM_BANKS-1:0][ENTRIES-1:0] in_bank;

  // ---------------------------------------------------------------------------
  // Free entry, lowest first
  // ---------------------------------------------------------------------------
  // A prefix OR over the free vector isolates its lowest bit in log steps
  always_comb begin
    free_prefix = ~i_valid;
    for (int s = 1; s < ENTRIES; s = s * 2) begin
      free_prefix = free_prefix | (free_prefix << s);
    end
    free_oh   = ~i_valid & ~(free_prefix << 1);
    alloc_idx = '0;
    for (int k = 0; k < INDEX_W; k++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (e[k]) begin
          alloc_idx[k] = alloc_idx[k] | free_oh[e];
        end
      end
    end
  end

  assign o_full  = &i_valid;
  assign o_alloc = i_alloc_valid ? free_oh : '0;

  // ---------------------------------------------------------------------------
  // Block compare against the admitted request
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      same_bank[e] = (i_bank[e] == i_adm_bank);
      o_match[e] = i_valid[e] && same_bank[e] && (i_row[e] == i_adm_row) && (i_col[e] == i_adm_col);
    end
  end

  // ---------------------------------------------------------------------------
  // Admission order and per-bank oldest
  // ---------------------------------------------------------------------------
  cou_col_sched_age #(
      .ENTRIES(ENTRIES),
      .INDEX_W(INDEX_W)
  ) u_age (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc_idx  (alloc_idx),
      .i_bank       (i_bank),
      .o_older      (o_older),
      .o_bank_older (same_bank_older)
  );

  cou_col_sched_oldest #(
      .ENTRIES(ENTRIES)
  ) u_first_hit (
      .i_mask (i_hit_set),
      .i_older(same_bank_older),
      .o_first(o_first_hit)
  );

  cou_col_sched_oldest #(
      .ENTRIES(ENTRIES)
  ) u_first (
      .i_mask (i_set),
      .i_older(same_bank_older),
      .o_first(o_first)
  );

  // ---------------------------------------------------------------------------
  // Occupied banks
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        in_bank[b][e] = (i_bank[e] == bank_t'(b));
      end
      o_bank_valid[b] = |(i_valid & in_bank[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_alloc_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !o_full);
  a_alloc_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_alloc));
`endif

endmodule
