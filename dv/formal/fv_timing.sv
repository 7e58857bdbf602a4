// =============================================================================
// fv_timing.sv : command legality harness for tracker and arbiter
// =============================================================================

module fv_timing
  import cou_pkg::*;
#(
  parameter int T_MAX   = 8,
  parameter int RFC_MAX = 16,
  parameter int WL_MAX  = 10,
  parameter int RL_MAX  = 14,

  // Restrict the timings to tWTR + tRTP >= tWR, as the reset values are
  parameter bit RTP_COVERS_WR = 1'b0
) (
  input logic     i_clk,

  // Free offers of every path each cycle, timing and watched bank held by
  // assumption
  input col_cmd_t i_col_cmd,
  input row_cmd_t i_row_cmd,
  input row_cmd_t i_rg_act_cmd,
  input col_cmd_t i_rg_col_cmd,
  input logic     i_rg_col_first,
  input logic     i_rg_seq_active,
  input logic     i_col_work,
  input ref_cmd_t i_ref_cmd,
  input row_cmd_t i_mrs_cmd,
  input logic     i_swept,
  input timing_t  i_timing,
  input bank_t    i_watch_bank,
  input group_t   i_watch_group
);

  // ===========================================================================
  // Ranges and widths
  // ===========================================================================
  localparam int DIST_W    = 6;
  localparam int DIST_MAX  = (1 << DIST_W) - 1;
  localparam int T_MIN     = 1;
  localparam int WL_MIN    = 6;
  localparam int RL_MIN    = 2;
  localparam int LAT_MAX   = (RL_MAX > WL_MAX) ? RL_MAX : WL_MAX;
  localparam int BUS_SLOTS = LAT_MAX + NUM_PHASES + 4;

  typedef logic [DIST_W-1:0]   dist_t;
  typedef logic [DIST_W+1:0]   need_t;
  typedef logic [BUS_SLOTS-1:0] bus_t;

  // ===========================================================================
  // Reset and constants
  // ===========================================================================
  // Reset in the first cycle only
  logic rst_n;
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r;

  // Constants
  timing_t timing;
  bank_t   watch_bank;
  group_t  watch_group;
  timing_t timing_r;
  bank_t   watch_bank_r;
  group_t  watch_group_r;

  always_ff @(posedge i_clk) begin
    timing_r      <= i_timing;
    watch_bank_r  <= i_watch_bank;
    watch_group_r <= i_watch_group;
  end

  assign timing      = i_timing;
  assign watch_bank  = i_watch_bank;
  assign watch_group = i_watch_group;

  always_comb begin
    if (started_r) begin
      assume (i_timing == timing_r);
      assume (i_watch_bank == watch_bank_r);
      assume (i_watch_group == watch_group_r);
    end
  end

  // Programmed intervals in a small range
  function automatic logic in_range(short_tck_t value, int low, int high);
    return (32'(value) >= low) && (32'(value) <= high);
  endfunction

  always_comb begin
    assume (in_range(timing.t_rrds, T_MIN, T_MAX));
    assume (in_range(timing.t_rrdl, T_MIN, T_MAX));
    assume (in_range(timing.t_ccds, T_MIN, T_MAX));
    assume (in_range(timing.t_ccdl, T_MIN, T_MAX));
    assume (in_range(timing.t_rc, T_MIN, T_MAX));
    assume (in_range(timing.t_rcdrd, T_MIN, T_MAX));
    assume (in_range(timing.t_rcdwr, T_MIN, T_MAX));
    assume (in_range(timing.t_ras, T_MIN, T_MAX));
    assume (in_range(timing.t_rp, T_MIN, T_MAX));
    assume (in_range(timing.t_rtp, T_MIN, T_MAX));
    assume (in_range(timing.t_wr, T_MIN, T_MAX));
    assume ((32'(timing.t_rfcpb) >= T_MIN) && (32'(timing.t_rfcpb) <= RFC_MAX));
    assume (in_range(timing.t_rrefd, T_MIN, T_MAX));
    assume (in_range(timing.t_faw, T_MIN, T_MAX));
    assume (in_range(timing.t_rtw, T_MIN, T_MAX));
    assume (in_range(timing.t_wtr, T_MIN, T_MAX));
    assume (in_range(timing.wl, WL_MIN, WL_MAX));
    assume (in_range(timing.rl, RL_MIN, RL_MAX));
    if (RTP_COVERS_WR) begin
      assume ((32'(timing.t_wtr) + 32'(timing.t_rtp)) >= 32'(timing.t_wr));
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  issued_cmd_t [NUM_PHASES-1:0] issued;
  logic        [NUM_PHASES-1:0] issued_row_path;
  cou_timing_pkg::legal_t       legality;
  logic                         col_grant;
  logic                         row_grant;
  logic                         rg_act_grant;
  logic                         rg_col_grant;
  logic                         ref_grant;
  logic                         mrs_grant;
  logic                         arb_recovered;
  logic                         rd_issue_valid;
  rtag_t                        rd_issue_tag;
  logic                         wr_issue_valid;
  logic                         wr_issue_phase;
  wtag_t                        wr_issue_tag;
  logic                         arb_ready;

  logic        [ NUM_BANKS-1:0]                bank_open;
  logic        [ NUM_BANKS-1:0]                bank_row_path;
  row_t        [ NUM_BANKS-1:0]                bank_row;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_act;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_pre;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_rd;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_wr;

  cou_timing u_timing (
    .i_clk              (i_clk),
    .i_rst_n            (rst_n),
    .i_timing           (timing),
    .i_issued           (issued),
    .i_issued_row_path  (issued_row_path),
    .o_bank_open        (bank_open),
    .o_bank_row_path    (bank_row_path),
    .o_bank_row         (bank_row),
    .o_ready_act        (ready_act),
    .o_ready_pre        (ready_pre),
    .o_ready_rd         (ready_rd),
    .o_ready_wr         (ready_wr),
    .o_legal            (legality)
  );

  cou_cmd_arb u_cmd_arb (
    .i_clk              (i_clk),
    .i_rst_n            (rst_n),
    .i_col_cmd          (i_col_cmd),
    .i_col_work         (i_col_work),
    .o_col_grant        (col_grant),
    .i_row_cmd          (i_row_cmd),
    .o_row_grant        (row_grant),
    .i_rg_act_cmd       (i_rg_act_cmd),
    .o_rg_act_grant     (rg_act_grant),
    .i_rg_col_cmd       (i_rg_col_cmd),
    .o_rg_col_grant     (rg_col_grant),
    .i_rg_col_first     (i_rg_col_first),
    .i_rg_seq_active    (i_rg_seq_active),
    .i_ref_cmd          (i_ref_cmd),
    .o_ref_grant        (ref_grant),
    .i_mrs_cmd          (i_mrs_cmd),
    .o_mrs_grant        (mrs_grant),
    .i_legal            (legality),
    .i_bank_open        (bank_open),
    .i_bank_row_path    (bank_row_path),
    .o_issued           (issued),
    .o_issued_row_path  (issued_row_path),
    .o_rd_issue_valid   (rd_issue_valid),
    .o_rd_issue_tag     (rd_issue_tag),
    .o_wr_issue_valid   (wr_issue_valid),
    .o_wr_issue_phase   (wr_issue_phase),
    .o_wr_issue_tag     (wr_issue_tag),
    .o_recovered        (arb_recovered),
    .i_swept            (i_swept),
    .o_ready            (arb_ready)
  );

  // ===========================================================================
  // Reference history
  // ===========================================================================
  // Every distance is in tCK from the event to phase 0 of the current cycle
  // and saturates far above any interval, so a saturated value means the
  // event is too old to matter.
  dist_t                 bank_act_r;
  dist_t                 bank_pre_r;
  dist_t                 bank_rd_r;
  dist_t                 bank_wr_r;
  dist_t                 bank_ref_r;
  logic                  bank_open_r;
  logic                  bank_auto_r;
  logic                  bank_owner_r;
  dist_t                 group_act_r;
  bank_t                 group_act_bank_r;
  dist_t                 group_col_r;
  dist_t                 last_act_r;
  bank_t                 last_act_bank_r;
  dist_t [3:0]           faw_r;
  dist_t                 last_col_r;
  dist_t                 last_rd_r;
  dist_t                 last_wr_r;
  dist_t                 last_ref_r;
  bus_t                  bus_r;

  dist_t                 bank_act_nxt;
  dist_t                 bank_pre_nxt;
  dist_t                 bank_rd_nxt;
  dist_t                 bank_wr_nxt;
  dist_t                 bank_ref_nxt;
  logic                  bank_open_nxt;
  logic                  bank_auto_nxt;
  logic                  bank_owner_nxt;
  dist_t                 group_act_nxt;
  bank_t                 group_act_bank_nxt;
  dist_t                 group_col_nxt;
  dist_t                 last_act_nxt;
  bank_t                 last_act_bank_nxt;
  dist_t [3:0]           faw_nxt;
  dist_t                 last_col_nxt;
  dist_t                 last_rd_nxt;
  dist_t                 last_wr_nxt;
  dist_t                 last_ref_nxt;
  bus_t                  bus_nxt;

  logic  [NUM_PHASES-1:0] legal;

  function automatic dist_t age(dist_t value, int step);
    return (32'(value) + step > DIST_MAX) ? dist_t'(DIST_MAX) : dist_t'(32'(value) + step);
  endfunction

  function automatic logic at_least(dist_t value, need_t need);
    return need_t'(value) >= need;
  endfunction

  function automatic logic is_col(cmd_e kind);
    return kind inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA};
  endfunction

  function automatic logic is_row(cmd_e kind);
    return kind inside {CMD_ACT, CMD_PRE, CMD_PREA, CMD_REFPB, CMD_MRS};
  endfunction

  // ===========================================================================
  // Legality of each phase, in time order
  // ===========================================================================
  always_comb begin
    need_t write_recovery;
    need_t write_to_read;
    need_t precharge_ok;
    logic  precharged;
    logic  bank_idle;
    logic  hit;
    logic  read;
    int    start;

    write_recovery = need_t'(timing.wl) + need_t'(2) + need_t'(timing.t_wr);
    write_to_read  = need_t'(timing.wl) + need_t'(2) + need_t'(timing.t_wtr);

    bank_act_nxt      = bank_act_r;
    bank_pre_nxt      = bank_pre_r;
    bank_rd_nxt       = bank_rd_r;
    bank_wr_nxt       = bank_wr_r;
    bank_ref_nxt      = bank_ref_r;
    bank_open_nxt     = bank_open_r;
    bank_auto_nxt     = bank_auto_r;
    bank_owner_nxt    = bank_owner_r;
    group_act_nxt     = group_act_r;
    group_act_bank_nxt = group_act_bank_r;
    group_col_nxt     = group_col_r;
    last_act_nxt      = last_act_r;
    last_act_bank_nxt = last_act_bank_r;
    faw_nxt           = faw_r;
    last_col_nxt      = last_col_r;
    last_rd_nxt       = last_rd_r;
    last_wr_nxt       = last_wr_r;
    last_ref_nxt      = last_ref_r;
    bus_nxt           = bus_r;
    legal             = '1;

    for (int p = 0; p < NUM_PHASES; p++) begin
      // Precharge conditions of the watched bank as seen now
      precharged = at_least(bank_act_nxt, need_t'(timing.t_ras))
                && at_least(bank_rd_nxt, need_t'(timing.t_rtp))
                && at_least(bank_wr_nxt, write_recovery);

      // Closed and idle, with the implied precharge of RDA or WRA
      bank_idle = !bank_open_nxt
               && at_least(bank_pre_nxt, need_t'(timing.t_rp))
               && at_least(bank_act_nxt, need_t'(timing.t_rc))
               && at_least(bank_ref_nxt, need_t'(timing.t_rfcpb))
               && (!bank_auto_nxt
                   || (at_least(bank_act_nxt, need_t'(timing.t_ras) + need_t'(timing.t_rp))
                       && at_least(bank_rd_nxt, need_t'(timing.t_rtp) + need_t'(timing.t_rp))
                       && at_least(bank_wr_nxt, write_recovery + need_t'(timing.t_rp))));

      if (issued[p].valid) begin
        hit  = (issued[p].bank == watch_bank);
        read = issued[p].kind inside {CMD_RD, CMD_RDA};

        // Known kind, and the row path issues only ACT and column commands
        if (!is_col(issued[p].kind) && !is_row(issued[p].kind)) begin
          legal[p] = 1'b0;
        end
        if (issued_row_path[p] && !(issued[p].kind inside {CMD_ACT, CMD_RD, CMD_RDA,
                                                            CMD_WR, CMD_WRA})) begin
          legal[p] = 1'b0;
        end

        // Refresh of the watched bank blocks every command to it
        if ((hit || (issued[p].kind inside {CMD_PREA, CMD_MRS}))
            && !at_least(bank_ref_nxt, need_t'(timing.t_rfcpb))) begin
          legal[p] = 1'b0;
        end

        unique case (issued[p].kind)
          CMD_ACT: begin
            if (hit && !bank_idle) begin
              legal[p] = 1'b0;
            end
            if ((bank_group(issued[p].bank) == watch_group)
                && (group_act_bank_nxt != issued[p].bank)
                && !at_least(group_act_nxt, need_t'(timing.t_rrdl))) begin
              legal[p] = 1'b0;
            end
            if ((last_act_bank_nxt != issued[p].bank)
                && !at_least(last_act_nxt, need_t'(timing.t_rrds))) begin
              legal[p] = 1'b0;
            end
            if (!at_least(faw_nxt[3], need_t'(timing.t_faw))) begin
              legal[p] = 1'b0;
            end
          end
          CMD_PRE: begin
            if (hit && !(bank_open_nxt && precharged)) begin
              legal[p] = 1'b0;
            end
            // Only the column path precharges, and only its own banks
            if (issued_row_path[p] || (hit && bank_owner_nxt)) begin
              legal[p] = 1'b0;
            end
          end
          CMD_PREA: begin
            // A bank closed by RDA or WRA counts until its implied precharge
            if ((bank_open_nxt || bank_auto_nxt) && !precharged) begin
              legal[p] = 1'b0;
            end
          end
          CMD_REFPB: begin
            if (hit && !bank_idle) begin
              legal[p] = 1'b0;
            end
            if (!at_least(last_ref_nxt, need_t'(timing.t_rrefd))) begin
              legal[p] = 1'b0;
            end
          end
          CMD_MRS: begin
            if (!bank_idle) begin
              legal[p] = 1'b0;
            end
          end
          CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
            if (hit && !bank_open_nxt) begin
              legal[p] = 1'b0;
            end
            // A column command comes from the path that opened the bank
            if (hit && (bank_owner_nxt != issued_row_path[p])) begin
              legal[p] = 1'b0;
            end
            if (hit && !at_least(bank_act_nxt,
                                 need_t'(read ? timing.t_rcdrd : timing.t_rcdwr))) begin
              legal[p] = 1'b0;
            end
            if ((bank_group(issued[p].bank) == watch_group)
                && !at_least(group_col_nxt, need_t'(timing.t_ccdl))) begin
              legal[p] = 1'b0;
            end
            if (!at_least(last_col_nxt, need_t'(timing.t_ccds))) begin
              legal[p] = 1'b0;
            end
            if (read && !at_least(last_wr_nxt, write_to_read)) begin
              legal[p] = 1'b0;
            end
            if (!read && !at_least(last_rd_nxt, need_t'(timing.t_rtw))) begin
              legal[p] = 1'b0;
            end

            // Data bus slots [ts + lat, ts + lat + 2)
            start = p + int'(read ? timing.rl : timing.wl);
            if (bus_nxt[start] || bus_nxt[start+1]) begin
              legal[p] = 1'b0;
            end
            bus_nxt[start]   = 1'b1;
            bus_nxt[start+1] = 1'b1;
          end
          default: begin
          end
        endcase

        // History update
        unique case (issued[p].kind)
          CMD_ACT: begin
            if (hit) begin
              bank_act_nxt   = '0;
              bank_open_nxt  = 1'b1;
              bank_auto_nxt  = 1'b0;
              bank_owner_nxt = issued_row_path[p];
            end
            if (bank_group(issued[p].bank) == watch_group) begin
              group_act_nxt      = '0;
              group_act_bank_nxt = issued[p].bank;
            end
            last_act_nxt      = '0;
            last_act_bank_nxt = issued[p].bank;
            faw_nxt           = {faw_nxt[2:0], dist_t'(0)};
          end
          CMD_PRE: begin
            if (hit && bank_open_nxt) begin
              bank_pre_nxt  = '0;
              bank_open_nxt = 1'b0;
            end
          end
          CMD_PREA: begin
            if (bank_open_nxt) begin
              bank_pre_nxt  = '0;
              bank_open_nxt = 1'b0;
            end
          end
          CMD_REFPB: begin
            if (hit) begin
              bank_ref_nxt = '0;
            end
            last_ref_nxt = '0;
          end
          CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
            if (hit && read) begin
              bank_rd_nxt = '0;
            end
            if (hit && !read) begin
              bank_wr_nxt = '0;
            end
            if (hit && (issued[p].kind inside {CMD_RDA, CMD_WRA})) begin
              bank_open_nxt = 1'b0;
              bank_auto_nxt = 1'b1;
            end
            if (bank_group(issued[p].bank) == watch_group) begin
              group_col_nxt = '0;
            end
            last_col_nxt = '0;
            if (read) begin
              last_rd_nxt = '0;
            end else begin
              last_wr_nxt = '0;
            end
          end
          default: begin
          end
        endcase
      end

      // One tCK passes
      bank_act_nxt  = age(bank_act_nxt, 1);
      bank_pre_nxt  = age(bank_pre_nxt, 1);
      bank_rd_nxt   = age(bank_rd_nxt, 1);
      bank_wr_nxt   = age(bank_wr_nxt, 1);
      bank_ref_nxt  = age(bank_ref_nxt, 1);
      group_act_nxt = age(group_act_nxt, 1);
      group_col_nxt = age(group_col_nxt, 1);
      last_act_nxt  = age(last_act_nxt, 1);
      last_col_nxt  = age(last_col_nxt, 1);
      last_rd_nxt   = age(last_rd_nxt, 1);
      last_wr_nxt   = age(last_wr_nxt, 1);
      last_ref_nxt  = age(last_ref_nxt, 1);
      for (int i = 0; i < 4; i++) begin
        faw_nxt[i] = age(faw_nxt[i], 1);
      end
    end

    // The bus window moves by one cycle
    bus_nxt = bus_nxt >> NUM_PHASES;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      bank_act_r      <= dist_t'(DIST_MAX);
      bank_pre_r      <= dist_t'(DIST_MAX);
      bank_rd_r       <= dist_t'(DIST_MAX);
      bank_wr_r       <= dist_t'(DIST_MAX);
      bank_ref_r      <= dist_t'(DIST_MAX);
      bank_open_r     <= 1'b0;
      bank_auto_r     <= 1'b0;
      bank_owner_r    <= 1'b0;
      group_act_r     <= dist_t'(DIST_MAX);
      group_act_bank_r <= '0;
      group_col_r     <= dist_t'(DIST_MAX);
      last_act_r      <= dist_t'(DIST_MAX);
      last_act_bank_r <= '0;
      faw_r           <= {4{dist_t'(DIST_MAX)}};
      last_col_r      <= dist_t'(DIST_MAX);
      last_rd_r       <= dist_t'(DIST_MAX);
      last_wr_r       <= dist_t'(DIST_MAX);
      last_ref_r      <= dist_t'(DIST_MAX);
      bus_r           <= '0;
    end else begin
      bank_act_r      <= bank_act_nxt;
      bank_pre_r      <= bank_pre_nxt;
      bank_rd_r       <= bank_rd_nxt;
      bank_wr_r       <= bank_wr_nxt;
      bank_ref_r      <= bank_ref_nxt;
      bank_open_r     <= bank_open_nxt;
      bank_auto_r     <= bank_auto_nxt;
      bank_owner_r    <= bank_owner_nxt;
      group_act_r     <= group_act_nxt;
      group_act_bank_r <= group_act_bank_nxt;
      group_col_r     <= group_col_nxt;
      last_act_r      <= last_act_nxt;
      last_act_bank_r <= last_act_bank_nxt;
      faw_r           <= faw_nxt;
      last_col_r      <= last_col_nxt;
      last_rd_r       <= last_rd_nxt;
      last_wr_r       <= last_wr_nxt;
      last_ref_r      <= last_ref_nxt;
      bus_r           <= bus_nxt;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic [NUM_PHASES-1:0] issued_row;
  logic [NUM_PHASES-1:0] issued_col;

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      issued_row[p] = issued[p].valid && is_row(issued[p].kind);
      issued_col[p] = issued[p].valid && is_col(issued[p].kind);
    end
  end

  always @(posedge i_clk) begin
    if (rst_n) begin
      // Every interval of the watched bank, its group and the channel
      assert (legal[0]);
      assert (legal[1]);

      // One command per class per cycle, no same-bank pair, no PREA or MRS
      // beside a column command
      assert (!(&issued_row));
      assert (!(&issued_col));
      assert (!((|issued_row) && (|issued_col) && (issued[0].bank == issued[1].bank)));
      assert (!((|issued_col) && ((issued[0].kind inside {CMD_PREA, CMD_MRS})
                                  || (issued[1].kind inside {CMD_PREA, CMD_MRS}))));

      // The tracker and the reference agree on the watched bank and, while
      // it is open, on its owning path
      assert (bank_open[watch_bank] == bank_open_r);
      assert (!bank_open_r || (u_timing.owner_row_r[watch_bank] == bank_owner_r));

      // A running row sequence owns the column slot
      assert (!(i_rg_seq_active && col_grant));

      // No path marked on an idle phase
      assert (!(issued_row_path[0] && !issued[0].valid));
      assert (!(issued_row_path[1] && !issued[1].valid));
    end
  end

endmodule
