// =============================================================================
// cou_cov_hbmc.sv : cover points of the channel controller top
// =============================================================================

module cou_cov_hbmc
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI handshakes
    input logic [NUM_PORTS-1:0] i_axi_awvalid,
    input logic [NUM_PORTS-1:0] i_axi_wvalid,
    input logic [NUM_PORTS-1:0] i_axi_arvalid,
    input logic [NUM_PORTS-1:0] i_axi_rready,
    input logic [NUM_PORTS-1:0] i_axi_bready,
    input logic [NUM_PORTS-1:0] i_axi_rvalid,
    input logic [NUM_PORTS-1:0] i_axi_bvalid,

    // APB response
    input logic i_apb_pready,
    input logic i_apb_pslverr,

    // Queued work
    input logic [NUM_PC-1:0][NUM_BANKS-1:0] i_col_pending,
    input logic [NUM_PC-1:0][ NUM_VBAS-1:0] i_row_pending,

    // QoS configuration and requests at the arbiter
    input qos_cfg_t                               i_qos_cfg,
    input logic     [NUM_PC-1:0][ NUM_REQS-1:0]   i_arb_req_valid,
    input req_t     [NUM_PC-1:0][ NUM_REQS-1:0]   i_arb_req,
    input logic     [NUM_PC-1:0][ NUM_VBAS-1:0]   i_vba_block,

    // PHY commands
    input logic  [NUM_PC-1:0][NUM_PHASES-1:0] i_phy_cmd_valid,
    input cmd_e  [NUM_PC-1:0][NUM_PHASES-1:0] i_phy_cmd_kind,
    input bank_t [NUM_PC-1:0][NUM_PHASES-1:0] i_phy_cmd_bank,

    // Training and drift tracking
    input logic                i_train_busy,
    input logic                i_init_done,
    input logic [NUM_PC-1:0]   i_rd_inflight,
    input logic                i_sw_phyctl_valid,
    input logic                i_phyctl_valid,
    input logic                i_phyctl_pc,
    input phyctl_sel_e         i_phyctl_sel
);

  // ===========================================================================
  // Reset under traffic followed by retraining
  // ===========================================================================
  // These flags are not cleared by the core reset, because they record what
  // was in flight across it. They start from zero instead, so that the
  // testbench reset at power-up does not count as a reset under traffic.
  logic traffic;
  logic traffic_r;
  logic reset_r;
  logic reset_hit_traffic_r;
  logic retrain_seen_r;

  assign traffic = i_rst_n && ((|i_axi_awvalid) || (|i_axi_wvalid) || (|i_axi_arvalid)
                || (|i_axi_rvalid) || (|i_axi_bvalid)
                || (|i_col_pending) || (|i_row_pending));

  initial begin
    traffic_r           = 1'b0;
    reset_r             = 1'b1;
    reset_hit_traffic_r = 1'b0;
    retrain_seen_r      = 1'b0;
  end

  always @(posedge i_clk) begin
    traffic_r <= traffic;
    reset_r   <= !i_rst_n;
    if (!i_rst_n && !reset_r) begin
      reset_hit_traffic_r <= traffic_r;
      retrain_seen_r      <= 1'b0;
    end else if (i_rst_n && i_train_busy) begin
      retrain_seen_r <= 1'b1;
    end
  end

  c_reset_under_traffic :
  cover property (@(posedge i_clk) !i_rst_n && !reset_r && traffic_r);
  c_reset_traffic_retrained :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    reset_hit_traffic_r && retrain_seen_r && $rose(i_init_done));
  c_access_first_cycle_after_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    reset_r && ((|i_axi_awvalid) || (|i_axi_arvalid)));
  c_apb_slverr_core_reset :
  cover property (@(posedge i_clk) !i_rst_n && i_apb_pready && i_apb_pslverr);

  // ===========================================================================
  // Weight rewrite with requests queued
  // ===========================================================================
  logic [NUM_REQS-1:0][WEIGHT_W-1:0] weight_r;
  logic [NUM_REQS-1:0]               rewrite_queued;

  always_ff @(posedge i_clk) begin
    weight_r <= i_qos_cfg.weight;
  end

  always_comb begin
    for (int r = 0; r < NUM_PORTS; r++) begin
      rewrite_queued[r] = (i_qos_cfg.weight[r] != weight_r[r])
                       && (i_arb_req_valid[0][r] || i_arb_req_valid[1][r]);
    end
    rewrite_queued[MAINT_REQ] = 1'b0;
  end

  c_weight_rewrite_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |rewrite_queued);
  c_weight_rewrite_to_zero_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |(rewrite_queued & {i_qos_cfg.weight[4] == '0, i_qos_cfg.weight[3] == '0,
                        i_qos_cfg.weight[2] == '0, i_qos_cfg.weight[1] == '0,
                        i_qos_cfg.weight[0] == '0}));

  // ===========================================================================
  // Heads held at a VBA closed by refresh at its cap
  // ===========================================================================
  logic [NUM_PC-1:0][NUM_REQS-1:0] held_col;
  logic [NUM_PC-1:0][NUM_REQS-1:0] held_row;

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      for (int r = 0; r < NUM_REQS; r++) begin
        held_col[pc][r] = i_arb_req_valid[pc][r] && !i_arb_req[pc][r].row
                       && i_vba_block[pc][bank_vba(i_arb_req[pc][r].bank)];
        held_row[pc][r] = i_arb_req_valid[pc][r] && i_arb_req[pc][r].row
                       && i_vba_block[pc][bank_vba(i_arb_req[pc][r].bank)];
      end
    end
  end

  c_excl_refresh_cap_col_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |held_col);
  c_excl_refresh_cap_row_head :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |held_row);

  // A WR_row head held at admission between the two REFPB of its VBA's
  // batch, seen on the PHY commands. Refresh owes and issues whole VBAs and
  // closes the VBA from the batch's offer to its second REFPB, so this is
  // the case of a WR_row that meets bank A refreshing and bank B still due.
  logic [NUM_PC-1:0][ NUM_VBAS-1:0] batch_half_r;
  logic [NUM_PC-1:0][ NUM_VBAS-1:0] batch_half_nxt;
  logic [NUM_PC-1:0][NUM_REQS-1:0] held_wr_row;

  always_comb begin
    batch_half_nxt = batch_half_r;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      for (int ph = 0; ph < NUM_PHASES; ph++) begin
        if (i_phy_cmd_valid[pc][ph] && (i_phy_cmd_kind[pc][ph] == CMD_REFPB)) begin
          batch_half_nxt[pc][bank_vba(i_phy_cmd_bank[pc][ph])] = !i_phy_cmd_bank[pc][ph][2];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      batch_half_r <= '0;
    end else begin
      batch_half_r <= batch_half_nxt;
    end
  end

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      for (int r = 0; r < NUM_REQS; r++) begin
        held_wr_row[pc][r] = i_arb_req_valid[pc][r] && i_arb_req[pc][r].row && i_arb_req[pc][r].write
                          && batch_half_r[pc][bank_vba(i_arb_req[pc][r].bank)];
      end
    end
  end

  c_wr_row_held_in_batch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |held_wr_row);

  // ===========================================================================
  // Drift update beside returning read data
  // ===========================================================================
  // A main-tap update from the drift tracker that lands within four cycles
  // of read data on its pseudo-channel, so it was held back by that burst.
  logic                    drift_main;
  logic [3:0][NUM_PC-1:0]  rd_seen_r;
  logic [NUM_PC-1:0]       rd_recent;

  assign drift_main = i_phyctl_valid && !i_sw_phyctl_valid && i_init_done && !i_train_busy
                   && (i_phyctl_sel inside {PHYCTL_RD_MAIN, PHYCTL_WR_MAIN});

  always_ff @(posedge i_clk) begin
    rd_seen_r <= {rd_seen_r[2:0], i_rd_inflight};
  end

  assign rd_recent = rd_seen_r[0] | rd_seen_r[1] | rd_seen_r[2] | rd_seen_r[3];

  c_drift_update_behind_read_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drift_main && rd_recent[i_phyctl_pc]);
  c_drift_update_read_main :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    drift_main && (i_phyctl_sel == PHYCTL_RD_MAIN));
  c_drift_update_write_main :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    drift_main && (i_phyctl_sel == PHYCTL_WR_MAIN));

endmodule
