// =============================================================================
// fv_col_sched.sv : one admitted request issued once and never lost
// =============================================================================

module fv_col_sched
  import cou_pkg::*;
(
  input logic i_clk,

  // Configuration and watched tag, held by assumption
  input sched_cfg_t i_cfg,
  input req_id_t    i_watch_src,
  input logic       i_watch_write,
  input wb_slot_t   i_watch_slot,

  // Admission, tracker and arbiter, free each cycle
  input logic                                     i_adm_valid,
  input adm_t                                     i_adm,
  input logic     [ NUM_BANKS-1:0]                i_bank_need,
  input logic     [ NUM_BANKS-1:0]                i_bank_block,
  input logic     [ NUM_BANKS-1:0]                i_bank_open,
  input row_t     [ NUM_BANKS-1:0]                i_bank_row,
  input logic     [NUM_PHASES-1:0][NUM_BANKS-1:0] i_ready_act,
  input logic     [NUM_PHASES-1:0][NUM_BANKS-1:0] i_ready_pre,
  input logic     [NUM_PHASES-1:0][NUM_BANKS-1:0] i_ready_rd,
  input logic     [NUM_PHASES-1:0][NUM_BANKS-1:0] i_ready_wr,
  input logic                                     i_col_grant,
  input logic                                     i_row_grant,
  input logic                                     i_rmw_done_valid,
  input rmw_idx_t                                 i_rmw_done_idx
);

  localparam int RD_CNT_W = RD_ENTRY_W + 1;
  localparam int WR_CNT_W = WR_ENTRY_W + 1;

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
  // Constants
  // ===========================================================================
  sched_cfg_t cfg_r;
  req_id_t    watch_src_r;
  logic       watch_write_r;
  wb_slot_t   watch_slot_r;

  always_ff @(posedge i_clk) begin
    cfg_r         <= i_cfg;
    watch_src_r   <= i_watch_src;
    watch_write_r <= i_watch_write;
    watch_slot_r  <= i_watch_slot;
  end

  always_comb begin
    if (started_r) begin
      assume (i_cfg == cfg_r);
      assume (i_watch_src == watch_src_r);
      assume (i_watch_write == watch_write_r);
      assume (i_watch_slot == watch_slot_r);
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                     rd_retire_valid;
  req_id_t                  rd_retire_src;
  logic                     wr_retire_valid;
  req_id_t                  wr_retire_src;
  logic     [NUM_BANKS-1:0] bank_pending;
  col_cmd_t                 col_cmd;
  row_cmd_t                 row_cmd;

  cou_col_sched u_sched (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_cfg            (i_cfg),
      .i_adm_valid      (i_adm_valid),
      .i_adm            (i_adm),
      .o_rd_retire_valid(rd_retire_valid),
      .o_rd_retire_src  (rd_retire_src),
      .o_wr_retire_valid(wr_retire_valid),
      .o_wr_retire_src  (wr_retire_src),
      .o_bank_pending   (bank_pending),
      .i_bank_need      (i_bank_need),
      .i_bank_block     (i_bank_block),
      .i_bank_open      (i_bank_open),
      .i_bank_row       (i_bank_row),
      .i_ready_act      (i_ready_act),
      .i_ready_pre      (i_ready_pre),
      .i_ready_rd       (i_ready_rd),
      .i_ready_wr       (i_ready_wr),
      .o_col_cmd        (col_cmd),
      .i_col_grant      (i_col_grant),
      .o_row_cmd        (row_cmd),
      .i_row_grant      (i_row_grant),
      .i_rmw_done_valid (i_rmw_done_valid),
      .i_rmw_done_idx   (i_rmw_done_idx)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Credits as the arbiter counts them
  logic [RD_CNT_W-1:0] rd_used_r;
  logic [WR_CNT_W-1:0] wr_used_r;
  logic                adm_col;
  logic                adm_rd;
  logic                adm_wr;

  // Row requests are shown as well and must be ignored
  assign adm_col = i_adm_valid && !i_adm.req.row;
  assign adm_rd  = adm_col && !i_adm.req.write;
  assign adm_wr  = adm_col && i_adm.req.write;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      rd_used_r <= '0;
      wr_used_r <= '0;
    end else begin
      rd_used_r <= rd_used_r + RD_CNT_W'(adm_rd) - RD_CNT_W'(rd_retire_valid);
      wr_used_r <= wr_used_r + WR_CNT_W'(adm_wr) - WR_CNT_W'(wr_retire_valid);
    end
  end

  // Column requests within the credits, grants for offers only, and merges
  // only for an index whose read was issued
  always_comb begin
    assume (!adm_rd || (32'(rd_used_r) < RD_ENTRIES));
    assume (!adm_wr || (32'(wr_used_r) < WR_ENTRIES));
    assume (!i_col_grant || col_cmd.valid);
    assume (!i_row_grant || row_cmd.valid);
    assume (!i_rmw_done_valid || (u_sched.u_rmw.state_r[i_rmw_done_idx] == 2'd1));
  end

  // ===========================================================================
  // Watched request
  // ===========================================================================
  // The tag (source, direction, buffer slot) is admitted at most once, so
  // every grant that carries it belongs to the watched request.
  function automatic logic tag_is(req_id_t src, logic write, wb_slot_t slot);
    return (src == i_watch_src) && (write == i_watch_write)
        && (write ? (slot == i_watch_slot) : (rb_slot_t'(slot) == rb_slot_t'(i_watch_slot)));
  endfunction

  logic adm_watch;
  logic grant_watch;
  logic admitted_r;
  logic granted_r;

  assign adm_watch = adm_col && tag_is(i_adm.src, i_adm.req.write, i_adm.req.slot);

  always_comb begin
    grant_watch = 1'b0;
    if (i_col_grant && col_cmd.valid) begin
      if (!i_watch_write) begin
        grant_watch = (col_cmd.kind == CMD_RD) && (col_cmd.rtag.kind != RTAG_RMW)
                   && (col_cmd.rtag.src == i_watch_src)
                   && (col_cmd.rtag.slot == rb_slot_t'(i_watch_slot));
      end else begin
        grant_watch = (col_cmd.kind == CMD_WR) && (col_cmd.wtag.src == i_watch_src)
                   && (col_cmd.wtag.slot == i_watch_slot);
      end
    end
  end

  always_comb begin
    assume (!(adm_watch && admitted_r));
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      admitted_r <= 1'b0;
      granted_r  <= 1'b0;
    end else begin
      admitted_r <= admitted_r || adm_watch;
      granted_r  <= granted_r || grant_watch;
    end
  end

  // Entries that hold the tag, and the staged admission
  logic [RD_ENTRIES-1:0] rd_holds;
  logic [WR_ENTRIES-1:0] wr_holds;
  logic                  staged;

  always_comb begin
    for (int e = 0; e < RD_ENTRIES; e++) begin
      rd_holds[e] = u_sched.rd_valid[e] && !i_watch_write
                 && (u_sched.rd_src[e] == i_watch_src)
                 && (u_sched.rd_slot[e] == rb_slot_t'(i_watch_slot));
    end
    for (int j = 0; j < WR_ENTRIES; j++) begin
      wr_holds[j] = u_sched.wr_valid[j] && i_watch_write
                 && (u_sched.wr_src[j] == i_watch_src)
                 && (u_sched.wr_slot[j] == i_watch_slot);
    end
  end

  assign staged = u_sched.adm_valid_r && tag_is(
      u_sched.adm_r.src, u_sched.adm_r.req.write, u_sched.adm_r.req.slot
  );

  // Places that hold the tag
  localparam int PLACES = 1 + RD_ENTRIES + WR_ENTRIES;

  logic [PLACES-1:0] places;
  logic              none_held;
  logic              one_held;

  assign places    = {staged, rd_holds, wr_holds};
  assign none_held = (places == '0);
  assign one_held  = !none_held && ((places & (places - PLACES'(1))) == '0);

  // ===========================================================================
  // Invariants
  // ===========================================================================
  // The credits count every entry, staged admission and retire in flight,
  // and a held offer carries the tag of the one valid entry it names.
  logic [RD_CNT_W-1:0] rd_held;
  logic [WR_CNT_W-1:0] wr_held;
  logic                off_read;
  logic                off_write;
  logic                rd_offer_ok;
  logic                wr_offer_ok;

  always_comb begin
    rd_held = RD_CNT_W'(u_sched.adm_valid_r && !u_sched.adm_r.req.write)
            + RD_CNT_W'(u_sched.rd_retire_r);
    wr_held = WR_CNT_W'(u_sched.adm_valid_r && u_sched.adm_r.req.write)
            + WR_CNT_W'(u_sched.wr_retire_r);
    for (int e = 0; e < RD_ENTRIES; e++) begin
      rd_held = rd_held + RD_CNT_W'(u_sched.rd_valid[e]);
    end
    for (int j = 0; j < WR_ENTRIES; j++) begin
      wr_held = wr_held + WR_CNT_W'(u_sched.wr_valid[j]);
    end
  end

  assign off_read  = col_cmd.valid && !u_sched.off_write_r;
  assign off_write = col_cmd.valid && u_sched.off_write_r && !u_sched.off_rmw_r;

  always_comb begin
    rd_offer_ok = 1'b0;
    wr_offer_ok = 1'b0;
    for (int e = 0; e < RD_ENTRIES; e++) begin
      if (u_sched.off_rd_oh_r[e] && u_sched.rd_valid[e]
          && (u_sched.rd_src[e] == col_cmd.rtag.src)
          && (u_sched.rd_slot[e] == col_cmd.rtag.slot)) begin
        rd_offer_ok = 1'b1;
      end
    end
    for (int j = 0; j < WR_ENTRIES; j++) begin
      if (u_sched.off_wr_oh_r[j] && u_sched.wr_valid[j]
          && (u_sched.wr_src[j] == col_cmd.wtag.src)
          && (u_sched.wr_slot[j] == col_cmd.wtag.slot)) begin
        wr_offer_ok = 1'b1;
      end
    end
  end

  always @(posedge i_clk) begin
    if (rst_n) begin
      assert (rd_held == rd_used_r);
      assert (wr_held == wr_used_r);
      if (off_read) begin
        assert (rd_offer_ok && (col_cmd.kind == CMD_RD) && (col_cmd.rtag.kind != RTAG_RMW));
        assert ((u_sched.off_rd_oh_r & (u_sched.off_rd_oh_r - 1'b1)) == '0);
      end
      if (off_write) begin
        assert (wr_offer_ok && (col_cmd.kind == CMD_WR));
        assert ((u_sched.off_wr_oh_r & (u_sched.off_wr_oh_r - 1'b1)) == '0);
      end
      if (col_cmd.valid && u_sched.off_rmw_r) begin
        assert (col_cmd.rtag.kind == RTAG_RMW);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always @(posedge i_clk) begin
    if (rst_n) begin
      // Issued only after admission, and at most once
      assert (!grant_watch || admitted_r);
      assert (!grant_watch || !granted_r);

      // Held in exactly one place from admission until its grant
      if (admitted_r && !granted_r) begin
        assert (one_held);
      end
      if (granted_r || !admitted_r) begin
        assert (none_held);
      end
    end
  end

endmodule
