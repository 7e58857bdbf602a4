// =============================================================================
// cou_train_window.sv : per-bit passing window of a tap sweep
// =============================================================================

module cou_train_window
  import cou_pkg::*;
  import cou_maint_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sweep points in increasing tap order
    input logic     i_clear,
    input logic     i_valid,
    input tap_t     i_tap,
    input dq_mask_t i_pass,

    // Copy the current windows over the kept ones
    input logic i_keep,

    // Current windows
    output dq_mask_t               o_found,
    output tap_t     [DQ_BITS-1:0] o_lo,
    output tap_t     [DQ_BITS-1:0] o_hi,

    // Kept windows
    output tap_t [DQ_BITS-1:0] o_kept_lo,
    output tap_t [DQ_BITS-1:0] o_kept_hi
);

  // ===========================================================================
  // Longest run of passing taps
  // ===========================================================================
  dq_mask_t               in_run_r;
  tap_t     [DQ_BITS-1:0] run_lo_r;
  dq_mask_t               found_r;
  tap_t     [DQ_BITS-1:0] lo_r;
  tap_t     [DQ_BITS-1:0] hi_r;

  for (genvar d = 0; d < DQ_BITS; d++) begin : g_bit
    tap_t start;
    logic longer;

    // A run ties an earlier one only at equal length, and the earlier is kept
    assign start  = in_run_r[d] ? run_lo_r[d] : i_tap;
    assign longer = !found_r[d] || ((i_tap - start) > (hi_r[d] - lo_r[d]));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        in_run_r[d] <= 1'b0;
        run_lo_r[d] <= '0;
        found_r[d]  <= 1'b0;
        lo_r[d]     <= '0;
        hi_r[d]     <= '0;
      end else if (i_valid) begin
        in_run_r[d] <= i_pass[d];
        if (i_pass[d]) begin
          run_lo_r[d] <= start;
          if (longer) begin
            found_r[d] <= 1'b1;
            lo_r[d]    <= start;
            hi_r[d]    <= i_tap;
          end
        end
      end
    end
  end

  assign o_found = found_r;
  assign o_lo    = lo_r;
  assign o_hi    = hi_r;

  // ===========================================================================
  // Kept windows
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_kept_lo <= '0;
      o_kept_hi <= '0;
    end else if (i_keep) begin
      o_kept_lo <= lo_r;
      o_kept_hi <= hi_r;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar d = 0; d < DQ_BITS; d++) begin : g_check
    a_window_ordered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) found_r[d] |-> lo_r[d] <= hi_r[d]);
  end
`endif

endmodule
