// =============================================================================
// cou_timing_ref.sv : reference interval checker in absolute tCK
// =============================================================================

module cou_timing_ref
  import cou_pkg::*;
  import cou_timing_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input timing_t                      i_timing,
    input issued_cmd_t [NUM_PHASES-1:0] i_issued,
    input logic        [NUM_PHASES-1:0] i_issued_row_path,
    input logic        [ NUM_BANKS-1:0] i_bank_open
);

  // An independent check of every interval in absolute tCK. Each command
  // stores the earliest time of the commands it delays. A deadline takes the
  // smaller of this and last cycle's register, so a timing write is accepted
  // either way in the cycle it lands. The bank owner follows the path that
  // issued the ACT, and only that path may use or precharge the bank.
  localparam int REF_TIME_W = 40;
  localparam int REF_START = 1 << 20;
  localparam int BUS_SPAN = 2 * SHORT_MAX + 8;

  typedef logic [REF_TIME_W-1:0] ref_time_t;

  function automatic ref_time_t ref_max(ref_time_t first, ref_time_t second);
    return (first > second) ? first : second;
  endfunction

  function automatic ref_time_t ref_min(ref_time_t first, ref_time_t second);
    return (first < second) ? first : second;
  endfunction

  timing_t                    ref_timing_r;
  ref_time_t                  ref_cycle_r;
  logic      [ NUM_BANKS-1:0] ref_open_r;
  ref_time_t [ NUM_BANKS-1:0] ref_act_at_r;
  ref_time_t [ NUM_BANKS-1:0] ref_rd_at_r;
  ref_time_t [ NUM_BANKS-1:0] ref_wr_at_r;
  ref_time_t [ NUM_BANKS-1:0] ref_pre_at_r;
  ref_time_t [ NUM_BANKS-1:0] ref_any_at_r;
  ref_time_t [NUM_GROUPS-1:0] ref_group_act_at_r;
  bank_t     [NUM_GROUPS-1:0] ref_group_act_bank_r;
  ref_time_t [NUM_GROUPS-1:0] ref_group_col_at_r;
  ref_time_t                  ref_act_any_at_r;
  bank_t                      ref_act_bank_r;
  ref_time_t [  FAW_ACTS-1:0] ref_faw_at_r;
  ref_time_t                  ref_col_at_r;
  ref_time_t                  ref_rtw_at_r;
  ref_time_t                  ref_wtr_at_r;
  ref_time_t                  ref_rrefd_at_r;
  logic      [  BUS_SPAN-1:0] ref_bus_r;

  logic      [ NUM_BANKS-1:0] ref_owner_r;
  logic      [ NUM_BANKS-1:0] ref_owner_nxt;
  logic      [ NUM_BANKS-1:0] ref_open_nxt;
  ref_time_t [ NUM_BANKS-1:0] ref_act_at_nxt;
  ref_time_t [ NUM_BANKS-1:0] ref_rd_at_nxt;
  ref_time_t [ NUM_BANKS-1:0] ref_wr_at_nxt;
  ref_time_t [ NUM_BANKS-1:0] ref_pre_at_nxt;
  ref_time_t [ NUM_BANKS-1:0] ref_any_at_nxt;
  ref_time_t [NUM_GROUPS-1:0] ref_group_act_at_nxt;
  bank_t     [NUM_GROUPS-1:0] ref_group_act_bank_nxt;
  ref_time_t [NUM_GROUPS-1:0] ref_group_col_at_nxt;
  ref_time_t                  ref_act_any_at_nxt;
  bank_t                      ref_act_bank_nxt;
  ref_time_t [  FAW_ACTS-1:0] ref_faw_at_nxt;
  ref_time_t                  ref_col_at_nxt;
  ref_time_t                  ref_rtw_at_nxt;
  ref_time_t                  ref_wtr_at_nxt;
  ref_time_t                  ref_rrefd_at_nxt;
  logic      [  BUS_SPAN-1:0] ref_bus_nxt;

  // Violations per phase
  logic      [NUM_PHASES-1:0] bad_state;
  logic      [NUM_PHASES-1:0] bad_rcd;
  logic      [NUM_PHASES-1:0] bad_pre;
  logic      [NUM_PHASES-1:0] bad_act;
  logic      [NUM_PHASES-1:0] bad_rfc;
  logic      [NUM_PHASES-1:0] bad_rrd;
  logic      [NUM_PHASES-1:0] bad_faw;
  logic      [NUM_PHASES-1:0] bad_ccd;
  logic      [NUM_PHASES-1:0] bad_rtw;
  logic      [NUM_PHASES-1:0] bad_wtr;
  logic      [NUM_PHASES-1:0] bad_rrefd;
  logic      [NUM_PHASES-1:0] bad_bus;
  logic      [NUM_PHASES-1:0] bad_owner;

  always_comb begin
    ref_time_t ts;
    ref_time_t t_rrds;
    ref_time_t t_rrdl;
    ref_time_t t_ccds;
    ref_time_t t_ccdl;
    ref_time_t t_rc;
    ref_time_t t_rcdrd;
    ref_time_t t_rcdwr;
    ref_time_t t_ras;
    ref_time_t t_rp;
    ref_time_t t_rtp;
    ref_time_t t_write_rec;
    ref_time_t t_write_rd;
    ref_time_t t_rfcpb;
    ref_time_t t_rrefd;
    ref_time_t t_faw;
    ref_time_t t_rtw;
    bank_t     bank;
    group_t    group;
    logic      read;
    int        start;

    t_rrds = ref_min(ref_time_t'(i_timing.t_rrds), ref_time_t'(ref_timing_r.t_rrds));
    t_rrdl = ref_min(ref_time_t'(i_timing.t_rrdl), ref_time_t'(ref_timing_r.t_rrdl));
    t_ccds = ref_min(ref_time_t'(i_timing.t_ccds), ref_time_t'(ref_timing_r.t_ccds));
    t_ccdl = ref_min(ref_time_t'(i_timing.t_ccdl), ref_time_t'(ref_timing_r.t_ccdl));
    t_rc = ref_min(ref_time_t'(i_timing.t_rc), ref_time_t'(ref_timing_r.t_rc));
    t_rcdrd = ref_min(ref_time_t'(i_timing.t_rcdrd), ref_time_t'(ref_timing_r.t_rcdrd));
    t_rcdwr = ref_min(ref_time_t'(i_timing.t_rcdwr), ref_time_t'(ref_timing_r.t_rcdwr));
    t_ras = ref_min(ref_time_t'(i_timing.t_ras), ref_time_t'(ref_timing_r.t_ras));
    t_rp = ref_min(ref_time_t'(i_timing.t_rp), ref_time_t'(ref_timing_r.t_rp));
    t_rtp = ref_min(ref_time_t'(i_timing.t_rtp), ref_time_t'(ref_timing_r.t_rtp));
    t_write_rec = ref_min(
      ref_time_t'(i_timing.wl) + ref_time_t'(i_timing.t_wr),
      ref_time_t'(ref_timing_r.wl) + ref_time_t'(ref_timing_r.t_wr)
    ) + ref_time_t'(2);
    t_write_rd = ref_min(
      ref_time_t'(i_timing.wl) + ref_time_t'(i_timing.t_wtr),
      ref_time_t'(ref_timing_r.wl) + ref_time_t'(ref_timing_r.t_wtr)
    ) + ref_time_t'(2);
    t_rfcpb = ref_min(ref_time_t'(i_timing.t_rfcpb), ref_time_t'(ref_timing_r.t_rfcpb));
    t_rrefd = ref_min(ref_time_t'(i_timing.t_rrefd), ref_time_t'(ref_timing_r.t_rrefd));
    t_faw = ref_min(ref_time_t'(i_timing.t_faw), ref_time_t'(ref_timing_r.t_faw));
    t_rtw = ref_min(ref_time_t'(i_timing.t_rtw), ref_time_t'(ref_timing_r.t_rtw));

    ref_open_nxt = ref_open_r;
    ref_owner_nxt = ref_owner_r;
    ref_act_at_nxt = ref_act_at_r;
    ref_rd_at_nxt = ref_rd_at_r;
    ref_wr_at_nxt = ref_wr_at_r;
    ref_pre_at_nxt = ref_pre_at_r;
    ref_any_at_nxt = ref_any_at_r;
    ref_group_act_at_nxt = ref_group_act_at_r;
    ref_group_act_bank_nxt = ref_group_act_bank_r;
    ref_group_col_at_nxt = ref_group_col_at_r;
    ref_act_any_at_nxt = ref_act_any_at_r;
    ref_act_bank_nxt = ref_act_bank_r;
    ref_faw_at_nxt = ref_faw_at_r;
    ref_col_at_nxt = ref_col_at_r;
    ref_rtw_at_nxt = ref_rtw_at_r;
    ref_wtr_at_nxt = ref_wtr_at_r;
    ref_rrefd_at_nxt = ref_rrefd_at_r;
    ref_bus_nxt = ref_bus_r;
    start = 0;
    bad_state = '0;
    bad_rcd = '0;
    bad_pre = '0;
    bad_act = '0;
    bad_rfc = '0;
    bad_rrd = '0;
    bad_faw = '0;
    bad_ccd = '0;
    bad_rtw = '0;
    bad_wtr = '0;
    bad_rrefd = '0;
    bad_bus = '0;
    bad_owner = '0;

    // Phases in time order, so phase 1 sees the command of phase 0
    for (int p = 0; p < NUM_PHASES; p++) begin
      ts    = (ref_cycle_r << 1) + ref_time_t'(p);
      bank  = i_issued[p].bank;
      group = bank_group(bank);
      read  = (i_issued[p].kind == CMD_RD) || (i_issued[p].kind == CMD_RDA);

      if (i_issued[p].valid) begin
        unique case (i_issued[p].kind)
          CMD_ACT: begin
            bad_state[p] = ref_open_nxt[bank];
            bad_act[p] = ts < ref_act_at_nxt[bank];
            bad_rfc[p] = ts < ref_any_at_nxt[bank];
            bad_rrd[p]   = ((ref_group_act_bank_nxt[group] != bank)
                            && (ts < ref_group_act_at_nxt[group]))
                        || ((ref_act_bank_nxt != bank) && (ts < ref_act_any_at_nxt));
            bad_faw[p] = ts < ref_faw_at_nxt[FAW_ACTS-1];

            ref_open_nxt[bank] = 1'b1;
            ref_owner_nxt[bank] = i_issued_row_path[p];
            ref_rd_at_nxt[bank] = ts + t_rcdrd;
            ref_wr_at_nxt[bank] = ts + t_rcdwr;
            ref_pre_at_nxt[bank] = ts + t_ras;
            ref_act_at_nxt[bank] = ref_max(ref_act_at_nxt[bank], ts + t_rc);
            ref_group_act_at_nxt[group] = ts + t_rrdl;
            ref_group_act_bank_nxt[group] = bank;
            ref_act_any_at_nxt = ts + t_rrds;
            ref_act_bank_nxt = bank;
            ref_faw_at_nxt = {ref_faw_at_nxt[FAW_ACTS-2:0], ts + t_faw};
          end
          CMD_PRE: begin
            bad_state[p] = !ref_open_nxt[bank];
            bad_owner[p] = ref_owner_nxt[bank] || i_issued_row_path[p];
            bad_pre[p] = ts < ref_pre_at_nxt[bank];
            bad_rfc[p] = ts < ref_any_at_nxt[bank];

            ref_open_nxt[bank] = 1'b0;
            ref_act_at_nxt[bank] = ref_max(ref_act_at_nxt[bank], ts + t_rp);
          end
          CMD_PREA: begin
            // A bank closed by RDA or WRA counts until its implied precharge
            for (int b = 0; b < NUM_BANKS; b++) begin
              bad_rfc[p] = bad_rfc[p] || (ts < ref_any_at_nxt[b]);
              bad_pre[p] = bad_pre[p] || (ts < ref_pre_at_nxt[b]);
              if (ref_open_nxt[b]) begin
                ref_open_nxt[b]   = 1'b0;
                ref_act_at_nxt[b] = ref_max(ref_act_at_nxt[b], ts + t_rp);
              end
            end
          end
          CMD_REFPB: begin
            bad_state[p]         = ref_open_nxt[bank];
            bad_act[p]           = ts < ref_act_at_nxt[bank];
            bad_rfc[p]           = ts < ref_any_at_nxt[bank];
            bad_rrefd[p]         = ts < ref_rrefd_at_nxt;

            ref_any_at_nxt[bank] = ts + t_rfcpb;
            ref_rrefd_at_nxt     = ts + t_rrefd;
          end
          CMD_MRS: begin
            for (int b = 0; b < NUM_BANKS; b++) begin
              bad_state[p] = bad_state[p] || ref_open_nxt[b];
              bad_act[p]   = bad_act[p] || (ts < ref_act_at_nxt[b]);
              bad_rfc[p]   = bad_rfc[p] || (ts < ref_any_at_nxt[b]);
            end
          end
          CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
            bad_state[p] = !ref_open_nxt[bank];
            bad_owner[p] = ref_owner_nxt[bank] != i_issued_row_path[p];
            bad_rcd[p] = ts < (read ? ref_rd_at_nxt[bank] : ref_wr_at_nxt[bank]);
            bad_rfc[p] = ts < ref_any_at_nxt[bank];
            bad_ccd[p] = (ts < ref_group_col_at_nxt[group]) || (ts < ref_col_at_nxt);
            bad_wtr[p] = read && (ts < ref_wtr_at_nxt);
            bad_rtw[p] = !read && (ts < ref_rtw_at_nxt);

            // Data bus slots [ts + latency, ts + latency + 2)
            start = p + int'(read ? 32'(i_timing.rl) : 32'(i_timing.wl));
            bad_bus[p] = ref_bus_nxt[start] || ref_bus_nxt[start+1];
            ref_bus_nxt[start] = 1'b1;
            ref_bus_nxt[start+1] = 1'b1;

            ref_group_col_at_nxt[group] = ts + t_ccdl;
            ref_col_at_nxt = ts + t_ccds;
            if (read) begin
              ref_pre_at_nxt[bank] = ref_max(ref_pre_at_nxt[bank], ts + t_rtp);
              ref_rtw_at_nxt       = ref_max(ref_rtw_at_nxt, ts + t_rtw);
            end else begin
              ref_pre_at_nxt[bank] = ref_max(ref_pre_at_nxt[bank], ts + t_write_rec);
              ref_wtr_at_nxt       = ref_max(ref_wtr_at_nxt, ts + t_write_rd);
            end

            // Auto-precharge at the earliest legal precharge time
            if ((i_issued[p].kind == CMD_RDA) || (i_issued[p].kind == CMD_WRA)) begin
              ref_open_nxt[bank]   = 1'b0;
              ref_act_at_nxt[bank] = ref_max(ref_act_at_nxt[bank], ref_pre_at_nxt[bank] + t_rp);
            end
          end
          default: begin
            bad_state[p] = 1'b1;
          end
        endcase
      end
    end

    ref_bus_nxt = ref_bus_nxt >> NUM_PHASES;
  end

  logic unused_ref_timing;
  assign unused_ref_timing = ^{
    ref_timing_r.t_r2rs, ref_timing_r.t_w2ws, ref_timing_r.t_refipb, ref_timing_r.rl, ref_timing_r.rd_lat
  };

  always_ff @(posedge i_clk) begin
    ref_timing_r <= i_timing;
    if (!i_rst_n) begin
      ref_cycle_r          <= ref_time_t'(REF_START);
      ref_open_r           <= '0;
      ref_owner_r          <= '0;
      ref_act_at_r         <= '0;
      ref_rd_at_r          <= '0;
      ref_wr_at_r          <= '0;
      ref_pre_at_r         <= '0;
      ref_any_at_r         <= '0;
      ref_group_act_at_r   <= '0;
      ref_group_act_bank_r <= '0;
      ref_group_col_at_r   <= '0;
      ref_act_any_at_r     <= '0;
      ref_act_bank_r       <= '0;
      ref_faw_at_r         <= '0;
      ref_col_at_r         <= '0;
      ref_rtw_at_r         <= '0;
      ref_wtr_at_r         <= '0;
      ref_rrefd_at_r       <= '0;
      ref_bus_r            <= '0;
    end else begin
      ref_cycle_r          <= ref_cycle_r + ref_time_t'(1);
      ref_open_r           <= ref_open_nxt;
      ref_owner_r          <= ref_owner_nxt;
      ref_act_at_r         <= ref_act_at_nxt;
      ref_rd_at_r          <= ref_rd_at_nxt;
      ref_wr_at_r          <= ref_wr_at_nxt;
      ref_pre_at_r         <= ref_pre_at_nxt;
      ref_any_at_r         <= ref_any_at_nxt;
      ref_group_act_at_r   <= ref_group_act_at_nxt;
      ref_group_act_bank_r <= ref_group_act_bank_nxt;
      ref_group_col_at_r   <= ref_group_col_at_nxt;
      ref_act_any_at_r     <= ref_act_any_at_nxt;
      ref_act_bank_r       <= ref_act_bank_nxt;
      ref_faw_at_r         <= ref_faw_at_nxt;
      ref_col_at_r         <= ref_col_at_nxt;
      ref_rtw_at_r         <= ref_rtw_at_nxt;
      ref_wtr_at_r         <= ref_wtr_at_nxt;
      ref_rrefd_at_r       <= ref_rrefd_at_nxt;
      ref_bus_r            <= ref_bus_nxt;
    end
  end

  // Every issued command meets every interval
  a_ref_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_state == '0);
  a_ref_rcd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_rcd == '0);
  a_ref_pre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_pre == '0);
  a_ref_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_act == '0);
  a_ref_rfc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_rfc == '0);
  a_ref_rrd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_rrd == '0);
  a_ref_faw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_faw == '0);
  a_ref_ccd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_ccd == '0);
  a_ref_rtw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_rtw == '0);
  a_ref_wtr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_wtr == '0);
  a_ref_rrefd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_rrefd == '0);
  a_ref_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_bus == '0);
  a_ref_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_owner == '0);
  a_ref_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_open_r == i_bank_open);

endmodule
