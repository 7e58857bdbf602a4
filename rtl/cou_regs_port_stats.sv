// =============================================================================
// cou_regs_port_stats.sv : saturating bandwidth and latency counters of a port
// =============================================================================

module cou_regs_port_stats
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Events
    input logic             i_rd_beat,
    input logic             i_wr_beat,
    input logic             i_rd_first,
    input logic [LAT_W-1:0] i_rd_lat,

    // Clears, one per counter, from register writes
    input logic i_clr_rd_beats,
    input logic i_clr_wr_beats,
    input logic i_clr_rd_bursts,
    input logic i_clr_lat_sum,
    input logic i_clr_lat_max,

    // Counters
    output logic [COUNT_W-1:0] o_rd_beats,
    output logic [COUNT_W-1:0] o_wr_beats,
    output logic [COUNT_W-1:0] o_rd_bursts,
    output logic [COUNT_W-1:0] o_lat_sum,
    output logic [COUNT_W-1:0] o_lat_max
);

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic [COUNT_W-1:0] rd_beats_r;
  logic [COUNT_W-1:0] rd_beats_nxt;
  logic [COUNT_W-1:0] wr_beats_r;
  logic [COUNT_W-1:0] wr_beats_nxt;
  logic [COUNT_W-1:0] rd_bursts_r;
  logic [COUNT_W-1:0] rd_bursts_nxt;
  logic [COUNT_W-1:0] lat_sum_r;
  logic [COUNT_W-1:0] lat_sum_nxt;
  logic [COUNT_W-1:0] lat_max_r;
  logic [COUNT_W-1:0] lat_max_nxt;
  logic [COUNT_W-1:0] lat_ext;

  // ===========================================================================
  // Saturating add
  // ===========================================================================
  function automatic logic [COUNT_W-1:0] sat_add(logic [COUNT_W-1:0] base, logic [COUNT_W-1:0] inc);
    logic [COUNT_W:0] sum;
    sum = {1'b0, base} + {1'b0, inc};
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // ===========================================================================
  // Counters
  // ===========================================================================
  // A clear and an event in the same cycle leave the event counted.
  assign lat_ext = COUNT_W'(i_rd_lat);

  always_comb begin
    rd_beats_nxt  = sat_add(i_clr_rd_beats ? '0 : rd_beats_r, COUNT_W'(i_rd_beat));
    wr_beats_nxt  = sat_add(i_clr_wr_beats ? '0 : wr_beats_r, COUNT_W'(i_wr_beat));
    rd_bursts_nxt = sat_add(i_clr_rd_bursts ? '0 : rd_bursts_r, COUNT_W'(i_rd_first));
    lat_sum_nxt   = sat_add(i_clr_lat_sum ? '0 : lat_sum_r, i_rd_first ? lat_ext : '0);
    lat_max_nxt   = i_clr_lat_max ? '0 : lat_max_r;
    if (i_rd_first && (lat_ext > lat_max_nxt)) begin
      lat_max_nxt = lat_ext;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_beats_r  <= '0;
      wr_beats_r  <= '0;
      rd_bursts_r <= '0;
      lat_sum_r   <= '0;
      lat_max_r   <= '0;
    end else begin
      rd_beats_r  <= rd_beats_nxt;
      wr_beats_r  <= wr_beats_nxt;
      rd_bursts_r <= rd_bursts_nxt;
      lat_sum_r   <= lat_sum_nxt;
      lat_max_r   <= lat_max_nxt;
    end
  end

  assign o_rd_beats  = rd_beats_r;
  assign o_wr_beats  = wr_beats_r;
  assign o_rd_bursts = rd_bursts_r;
  assign o_lat_sum   = lat_sum_r;
  assign o_lat_max   = lat_max_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Counters never wrap
  a_rd_beats_sat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      rd_beats_r
  ) == '1) && !$past(
      i_clr_rd_beats
  ) |-> rd_beats_r == '1);

  a_lat_sum_sat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      lat_sum_r
  ) == '1) && !$past(
      i_clr_lat_sum
  ) |-> lat_sum_r == '1);

  a_lat_max_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lat_max_r <= COUNT_W'({LAT_W{1'b1}}));
`endif

endmodule
