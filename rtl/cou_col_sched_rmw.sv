// =============================================================================
// cou_col_sched_rmw.sv : read-modify-write merge index pool
// =============================================================================

module cou_col_sched_rmw
  import cou_pkg::*;
#(
    parameter int HOLD_CYCLES = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // RMW read granted
    input logic      i_alloc_valid,
    input rmw_idx_t  i_alloc_idx,
    input wr_entry_t i_alloc_entry,

    // Read data merged by the read path
    input logic     i_done_valid,
    input rmw_idx_t i_done_idx,

    // Merged write granted
    input logic     i_release_valid,
    input rmw_idx_t i_release_idx,

    // Index carried by the column offer in flight
    input logic     i_reserve_valid,
    input rmw_idx_t i_reserve_idx,

    // Next index to offer
    output logic     o_free_any,
    output rmw_idx_t o_free_idx,

    // Write entry whose merge data is ready
    output logic      o_done_valid,
    output wr_entry_t o_done_entry
);

  localparam int HOLD_W = $clog2(HOLD_CYCLES);

  typedef enum logic [1:0] {
    IDX_FREE   = 2'd0,
    IDX_READ   = 2'd1,
    IDX_MERGED = 2'd2,
    IDX_DRAIN  = 2'd3
  } idx_state_e;

  idx_state_e [RMW_SLOTS-1:0]             state_r;
  idx_state_e [RMW_SLOTS-1:0]             state_nxt;
  wr_entry_t  [RMW_SLOTS-1:0]             entry_r;
  logic       [RMW_SLOTS-1:0][HOLD_W-1:0] hold_r;
  logic       [RMW_SLOTS-1:0][HOLD_W-1:0] hold_nxt;

  // ---------------------------------------------------------------------------
  // Index state
  // ---------------------------------------------------------------------------
  // A released index stays out of use for HOLD_CYCLES after the write grant,
  // because the write buffer reads the merge data at the write's data launch.
  always_comb begin
    state_nxt = state_r;
    hold_nxt  = hold_r;
    for (int k = 0; k < RMW_SLOTS; k++) begin
      unique case (state_r[k])
        IDX_FREE: begin
          if (i_alloc_valid && (32'(i_alloc_idx) == k)) begin
            state_nxt[k] = IDX_READ;
          end
        end
        IDX_READ: begin
          if (i_done_valid && (32'(i_done_idx) == k)) begin
            state_nxt[k] = IDX_MERGED;
          end
        end
        IDX_MERGED: begin
          if (i_release_valid && (32'(i_release_idx) == k)) begin
            state_nxt[k] = IDX_DRAIN;
            hold_nxt[k]  = HOLD_W'(HOLD_CYCLES - 1);
          end
        end
        IDX_DRAIN: begin
          if (hold_r[k] == HOLD_W'(1)) begin
            state_nxt[k] = IDX_FREE;
          end
          hold_nxt[k] = hold_r[k] - HOLD_W'(1);
        end
        default: state_nxt[k] = IDX_FREE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {RMW_SLOTS{IDX_FREE}};
      hold_r  <= '0;
    end else begin
      state_r <= state_nxt;
      hold_r  <= hold_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < RMW_SLOTS; k++) begin
      if (i_alloc_valid && (32'(i_alloc_idx) == k)) begin
        entry_r[k] <= i_alloc_entry;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Free index, lowest first
  // ---------------------------------------------------------------------------
  always_comb begin
    o_free_any = 1'b0;
    o_free_idx = '0;
    for (int k = RMW_SLOTS - 1; k >= 0; k--) begin
      if ((state_r[k] == IDX_FREE) && !(i_reserve_valid && (32'(i_reserve_idx) == k))) begin
        o_free_any = 1'b1;
        o_free_idx = rmw_idx_t'(k);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Merge done
  // ---------------------------------------------------------------------------
  assign o_done_valid = i_done_valid;
  assign o_done_entry = entry_r[i_done_idx];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> (state_r[i_alloc_idx] == IDX_FREE));
  a_done_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid |-> (state_r[i_done_idx] == IDX_READ));
  a_release_merged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid |-> (state_r[i_release_idx] == IDX_MERGED));
`endif

endmodule
