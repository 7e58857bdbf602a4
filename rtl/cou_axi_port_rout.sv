// =============================================================================
// cou_axi_port_rout.sv : return-buffer data, R beat context and R output
// =============================================================================

module cou_axi_port_rout
  import cou_pkg::*;
#(
    parameter int PAGE_W    = 12,
    parameter int OUT_DEPTH = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Time base, one cycle ahead
    input logic [LAT_W-1:0] i_now_plus_one,

    // Burst loaded into the context, with its table fields
    input logic                  i_load,
    input burst_t                i_load_idx,
    input axi_id_t               i_load_id,
    input logic                  i_load_pc,
    input logic                  i_load_error,
    input logic     [PAGE_W-1:0] i_load_addr,
    input logic     [       7:0] i_load_len,
    input logic     [       2:0] i_load_size,
    input logic     [       1:0] i_load_burst,
    input rb_slot_t              i_load_slot,
    input logic     [ LAT_W-1:0] i_load_stamp,
    input logic                  i_load_ovf,

    // Context state toward the burst table
    output logic    o_ctx_valid,
    output burst_t  o_ctx_idx,
    output axi_id_t o_ctx_id,
    output logic    o_ctx_free,
    output logic    o_issue_first,
    output logic    o_finish,

    // Return-buffer writes, and slots handed back to each ring
    input logic      [NUM_PC-1:0] i_rb_valid,
    input rb_slot_t  [NUM_PC-1:0] i_rb_slot,
    input axi_data_t [NUM_PC-1:0] i_rb_data,
    input logic      [NUM_PC-1:0] i_rb_err,
    input logic      [NUM_PC-1:0] i_advance,
    input rb_slot_t  [NUM_PC-1:0] i_free_slot,

    // Slot whose beat has been sent on R
    output logic     o_release,
    output logic     o_release_pc,
    output rb_slot_t o_release_slot,

    // AXI read data
    output logic            o_rvalid,
    input  logic            i_rready,
    output axi_id_t         o_rid,
    output axi_data_t       o_rdata,
    output logic      [1:0] o_rresp,
    output logic            o_rlast,

    // Read latency of each burst, at its first R beat
    output logic             o_stat_rd_first,
    output logic [LAT_W-1:0] o_stat_rd_lat
);

  localparam int OUT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [PAGE_W-1:0] page_addr_t;
  typedef logic [LAT_W-1:0] stamp_t;

  // ===========================================================================
  // Return-buffer slot flags
  // ===========================================================================
  logic [RB_SLOTS-1:0] filled_r  [NUM_PC];
  logic [RB_SLOTS-1:0] slot_err_r[NUM_PC];

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_flags
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        filled_r[pc] <= '0;
      end else begin
        if (i_advance[pc]) begin
          filled_r[pc][i_free_slot[pc]] <= 1'b0;
        end
        if (i_rb_valid[pc]) begin
          filled_r[pc][i_rb_slot[pc]] <= 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rb_valid[pc]) begin
        slot_err_r[pc][i_rb_slot[pc]] <= i_rb_err[pc];
      end
    end
  end

  // ===========================================================================
  // R context: the burst on the R channel, or the next one to start
  // ===========================================================================
  logic             ctx_valid_r;
  burst_t           ctx_idx_r;
  axi_id_t          ctx_id_r;
  logic             ctx_pc_r;
  logic             ctx_error_r;
  page_addr_t       ctx_addr_r;
  logic       [3:0] ctx_wrap_len_r;
  logic       [7:0] ctx_left_r;
  logic       [2:0] ctx_size_r;
  logic       [1:0] ctx_burst_r;
  rb_slot_t         ctx_slot_r;
  logic             ctx_first_r;
  stamp_t           ctx_stamp_r;
  logic             ctx_ovf_r;

  logic             out_credit;
  logic             ctx_data_ready;
  logic             issue;
  logic             issue_last;
  logic             finish;
  page_addr_t       beat_next;
  logic             beat_new_block;
  logic             release_slot;

  cou_axi_port_beat u_beat (
      .i_addr     (ctx_addr_r),
      .i_wrap_len (ctx_wrap_len_r),
      .i_size     (ctx_size_r),
      .i_burst    (ctx_burst_r),
      .o_next     (beat_next),
      .o_new_block(beat_new_block)
  );

  assign ctx_data_ready = ctx_error_r || filled_r[ctx_pc_r][ctx_slot_r];
  assign issue          = ctx_valid_r && out_credit && ctx_data_ready;
  assign issue_last     = (ctx_left_r == '0);
  assign finish         = issue && issue_last;
  assign release_slot   = issue && !ctx_error_r && (issue_last || beat_new_block);

  assign o_ctx_valid    = ctx_valid_r;
  assign o_ctx_idx      = ctx_idx_r;
  assign o_ctx_id       = ctx_id_r;
  assign o_ctx_free     = !ctx_valid_r || finish;
  assign o_issue_first  = issue && ctx_first_r;
  assign o_finish       = finish;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_valid_r <= 1'b0;
    end else if (i_load) begin
      ctx_valid_r <= 1'b1;
    end else if (finish) begin
      ctx_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      ctx_idx_r      <= i_load_idx;
      ctx_id_r       <= i_load_id;
      ctx_pc_r       <= i_load_pc;
      ctx_error_r    <= i_load_error;
      ctx_addr_r     <= i_load_addr;
      ctx_wrap_len_r <= i_load_len[3:0];
      ctx_left_r     <= i_load_len;
      ctx_size_r     <= i_load_size;
      ctx_burst_r    <= i_load_burst;
      ctx_slot_r     <= i_load_slot;
      ctx_first_r    <= 1'b1;
      ctx_stamp_r    <= i_load_stamp;
      ctx_ovf_r      <= i_load_ovf || (i_now_plus_one == i_load_stamp);
    end else begin
      if (issue) begin
        ctx_addr_r  <= beat_next;
        ctx_left_r  <= ctx_left_r - 8'd1;
        ctx_first_r <= 1'b0;
      end
      if (release_slot) begin
        ctx_slot_r <= ctx_slot_r + rb_slot_t'(1);
      end
      if (i_now_plus_one == ctx_stamp_r) begin
        ctx_ovf_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Return-buffer RAMs
  // ===========================================================================
  axi_data_t ram_rdata[NUM_PC];

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_ram
    cou_ram_1r1w #(
        .DEPTH(RB_SLOTS),
        .WIDTH(AXI_DATA_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (i_rb_valid[pc]),
        .i_waddr(i_rb_slot[pc]),
        .i_wdata(i_rb_data[pc]),
        .i_re   (issue && !ctx_error_r && (ctx_pc_r == 1'(pc))),
        .i_raddr(ctx_slot_r),
        .o_rdata(ram_rdata[pc])
    );
  end

  // ===========================================================================
  // R pipeline: RAM read stage, then a three-entry output queue
  // ===========================================================================
  logic           pipe_valid_r;
  logic           pipe_pc_r;
  logic           pipe_zero_r;
  axi_id_t        pipe_id_r;
  logic     [1:0] pipe_resp_r;
  logic           pipe_last_r;
  logic           pipe_first_r;
  stamp_t         pipe_stamp_r;
  logic           pipe_ovf_r;
  logic           pipe_rel_r;
  rb_slot_t       pipe_rel_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= 1'b0;
    end else begin
      pipe_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      pipe_pc_r <= ctx_pc_r;
      pipe_zero_r <= ctx_error_r;
      pipe_id_r <= ctx_id_r;
      pipe_resp_r <= (ctx_error_r || slot_err_r[ctx_pc_r][ctx_slot_r]) ? RESP_SLVERR : RESP_OKAY;
      pipe_last_r <= issue_last;
      pipe_first_r <= ctx_first_r;
      pipe_stamp_r <= ctx_stamp_r;
      pipe_ovf_r <= ctx_ovf_r || (i_now_plus_one == ctx_stamp_r);
      pipe_rel_r <= release_slot;
      pipe_rel_slot_r <= ctx_slot_r;
    end else if (i_now_plus_one == pipe_stamp_r) begin
      pipe_ovf_r <= 1'b1;
    end
  end

  // Output queue. Kept inline rather than in the FIFO block because each
  // entry's latency is counted in place, saturating at all ones, so the
  // latency output is read straight from a register.
  axi_data_t             out_data_r    [OUT_DEPTH];
  axi_id_t               out_id_r      [OUT_DEPTH];
  logic      [      1:0] out_resp_r    [OUT_DEPTH];
  logic                  out_last_r    [OUT_DEPTH];
  logic                  out_first_r   [OUT_DEPTH];
  stamp_t                out_lat_r     [OUT_DEPTH];
  logic                  out_rel_r     [OUT_DEPTH];
  logic                  out_rel_pc_r  [OUT_DEPTH];
  rb_slot_t              out_rel_slot_r[OUT_DEPTH];
  logic      [OUT_W-1:0] out_rd_r;
  logic      [OUT_W-1:0] out_wr_r;
  logic      [OUT_W-1:0] out_count_r;
  logic                  out_push;
  logic                  out_pop;

  function automatic logic [OUT_W-1:0] out_next(logic [OUT_W-1:0] ptr);
    return (ptr == OUT_W'(OUT_DEPTH - 1)) ? '0 : ptr + OUT_W'(1);
  endfunction

  assign out_push = pipe_valid_r;
  assign out_pop = o_rvalid && i_rready;
  assign out_credit = ({1'b0, out_count_r} + (OUT_W + 1)'(pipe_valid_r)) < (OUT_W + 1)'(OUT_DEPTH);

  // Slot of the beat sent, back to its ring
  assign o_release = out_pop && out_rel_r[out_rd_r];
  assign o_release_pc = out_rel_pc_r[out_rd_r];
  assign o_release_slot = out_rel_slot_r[out_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_rd_r    <= '0;
      out_wr_r    <= '0;
      out_count_r <= '0;
    end else begin
      if (out_push) begin
        out_wr_r <= out_next(out_wr_r);
      end
      if (out_pop) begin
        out_rd_r <= out_next(out_rd_r);
      end
      out_count_r <= out_count_r + OUT_W'(out_push) - OUT_W'(out_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < OUT_DEPTH; i++) begin
      if (out_push && (out_wr_r == OUT_W'(i))) begin
        out_data_r[i] <= pipe_zero_r ? '0 : ram_rdata[pipe_pc_r];
        out_id_r[i] <= pipe_id_r;
        out_resp_r[i] <= pipe_resp_r;
        out_last_r[i] <= pipe_last_r;
        out_first_r[i] <= pipe_first_r;
        out_rel_r[i] <= pipe_rel_r;
        out_rel_pc_r[i] <= pipe_pc_r;
        out_rel_slot_r[i] <= pipe_rel_slot_r;
        out_lat_r[i]   <= (pipe_ovf_r || (i_now_plus_one == pipe_stamp_r))
                        ? '1 : (i_now_plus_one - pipe_stamp_r);
      end else if (out_lat_r[i] != '1) begin
        out_lat_r[i] <= out_lat_r[i] + stamp_t'(1);
      end
    end
  end

  assign o_rvalid = i_rst_n && (out_count_r != '0);
  assign o_rid    = out_id_r[out_rd_r];
  assign o_rdata  = out_data_r[out_rd_r];
  assign o_rresp  = out_resp_r[out_rd_r];
  assign o_rlast  = out_last_r[out_rd_r];

  // Read latency, AR acceptance to the first beat
  assign o_stat_rd_first = out_pop && out_first_r[out_rd_r];
  assign o_stat_rd_lat   = out_lat_r[out_rd_r];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  logic    r_open_r;
  axi_id_t r_open_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_open_r <= 1'b0;
    end else if (out_pop) begin
      r_open_r    <= !o_rlast;
      r_open_id_r <= o_rid;
    end
  end

  // R handshake, and no interleaving once a burst has started
  a_r_held          : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rvalid && !i_rready) |=> (o_rvalid && $stable({o_rid, o_rdata, o_rresp, o_rlast})));
  a_r_no_interleave : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rvalid && r_open_r) |-> (o_rid == r_open_id_r));
  a_out_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_push |-> ((out_count_r < OUT_W'(OUT_DEPTH)) || out_pop));

  // A burst loads only into a free context, and a return-buffer slot is
  // written once between two uses
  a_load_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load |-> o_ctx_free);
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_ring_check
    a_rb_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rb_valid[pc] |-> !filled_r[pc][i_rb_slot[pc]]);
  end
`endif
// verilog_format: on

endmodule
