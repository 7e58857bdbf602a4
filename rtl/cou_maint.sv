// =============================================================================
// cou_maint.sv : maintenance requester, training and drift tracking
// =============================================================================

module cou_maint
  import cou_pkg::*;
  import cou_maint_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic                            i_train_start,
    input logic                            i_ready,
    input logic       [DRIFT_PERIOD_W-1:0] i_drift_period,
    input logic       [DRIFT_BUDGET_W-1:0] i_drift_budget,
    input short_tck_t                      i_rl,
    input short_tck_t                      i_wl,
    input short_tck_t                      i_rtw,
    input short_tck_t                      i_wtr,

    // Back-end state per pseudo-channel
    input logic [NUM_PC-1:0][NUM_BANKS-1:0] i_col_pending,
    input logic [NUM_PC-1:0][ NUM_VBAS-1:0] i_row_owned,
    input logic [NUM_PC-1:0]                i_rd_inflight,
    input logic [NUM_PC-1:0]                i_wr_inflight,
    input logic [NUM_PC-1:0]                i_shadow,

    // Maintenance requester of each arbiter
    output logic [NUM_PC-1:0] o_req_valid,
    output req_t [NUM_PC-1:0] o_req,
    input  logic [NUM_PC-1:0] i_req_grant,
    output logic [NUM_PC-1:0] o_train_active,

    // Maintenance region of each write buffer
    output logic      [NUM_PC-1:0] o_wb_valid,
    output wb_slot_t  [NUM_PC-1:0] o_wb_slot,
    output axi_data_t [NUM_PC-1:0] o_wb_data,
    output axi_strb_t [NUM_PC-1:0] o_wb_strb,
    input  logic      [NUM_PC-1:0] i_wb_ready,
    input  logic      [NUM_PC-1:0] i_wb_free_valid,
    input  wb_slot_t  [NUM_PC-1:0] i_wb_free_slot,

    // Raw maintenance read data, with the slot each read was requested with
    input logic      [NUM_PC-1:0] i_maint_valid,
    input phy_data_t [NUM_PC-1:0] i_maint_data,
    input rb_slot_t  [NUM_PC-1:0] i_maint_slot,

    // Commands at the PHY port, for the direction of each data bus
    input logic [NUM_PC-1:0][NUM_PHASES-1:0] i_cmd_valid,
    input cmd_e [NUM_PC-1:0][NUM_PHASES-1:0] i_cmd_kind,

    // Column commands held for the data cycle of a PHY commit, next cycle
    output logic [NUM_PC-1:0][NUM_PHASES-1:0] o_hold_rd_next,
    output logic [NUM_PC-1:0][NUM_PHASES-1:0] o_hold_wr_next,

    // Mode register writes, with every bank closed ahead of them
    output row_cmd_t [NUM_PC-1:0]                o_mrs_cmd,
    input  logic     [NUM_PC-1:0]                i_mrs_grant,
    output logic     [NUM_PC-1:0][NUM_BANKS-1:0] o_bank_close,

    // PHY control from the PHY_CTL register
    input logic                             i_sw_phyctl_valid,
    input logic                             i_sw_phyctl_pc,
    input phyctl_sel_e                      i_sw_phyctl_sel,
    input logic        [PHYCTL_INDEX_W-1:0] i_sw_phyctl_index,
    input logic        [PHYCTL_VALUE_W-1:0] i_sw_phyctl_value,

    // PHY control port
    output logic                             o_phyctl_valid,
    output logic                             o_phyctl_pc,
    output phyctl_sel_e                      o_phyctl_sel,
    output logic        [PHYCTL_INDEX_W-1:0] o_phyctl_index,
    output logic        [PHYCTL_VALUE_W-1:0] o_phyctl_value,

    // Status and results
    output logic                  o_init_done,
    output logic                  o_train_busy,
    output logic                  o_train_error,
    output logic [          31:0] o_train_info,
    input  logic                  i_res_req,
    input  logic [RES_ADDR_W-1:0] i_res_addr,
    output logic [          31:0] o_res_data,
    output logic                  o_drift_update_inc,
    output logic                  o_drift_probe_inc
);

  // ===========================================================================
  // Per pseudo-channel access ports
  // ===========================================================================
  logic      [NUM_PC-1:0] op_valid;
  maint_op_t [NUM_PC-1:0] op;
  logic      [NUM_PC-1:0] port_idle;
  logic      [NUM_PC-1:0] port_streaming;
  logic      [NUM_PC-1:0] op_done;
  dq_mask_t  [NUM_PC-1:0] op_pass;
  dq_mask_t  [NUM_PC-1:0] op_inverted;
  logic      [NUM_PC-1:0] op_burst;
  logic      [NUM_PC-1:0] port_quiet;
  logic      [NUM_PC-1:0] ret_valid;
  result_t   [NUM_PC-1:0] ret_result;
  dq_mask_t  [NUM_PC-1:0] ret_pass;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_port
    cou_maint_port u_port (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_op_valid     (op_valid[pc]),
        .i_op           (op[pc]),
        .o_idle         (port_idle[pc]),
        .o_streaming    (port_streaming[pc]),
        .o_done         (op_done[pc]),
        .o_pass         (op_pass[pc]),
        .o_inverted     (op_inverted[pc]),
        .o_burst        (op_burst[pc]),
        .o_quiet        (port_quiet[pc]),
        .o_ret_valid    (ret_valid[pc]),
        .o_ret_result   (ret_result[pc]),
        .o_ret_pass     (ret_pass[pc]),
        .o_req_valid    (o_req_valid[pc]),
        .o_req          (o_req[pc]),
        .i_req_grant    (i_req_grant[pc]),
        .o_wb_valid     (o_wb_valid[pc]),
        .o_wb_slot      (o_wb_slot[pc]),
        .o_wb_data      (o_wb_data[pc]),
        .o_wb_strb      (o_wb_strb[pc]),
        .i_wb_ready     (i_wb_ready[pc]),
        .i_wb_free_valid(i_wb_free_valid[pc]),
        .i_wb_free_slot (i_wb_free_slot[pc]),
        .i_maint_valid  (i_maint_valid[pc]),
        .i_maint_data   (i_maint_data[pc]),
        .i_maint_slot   (i_maint_slot[pc])
    );
  end

  // ===========================================================================
  // Training engine
  // ===========================================================================
  logic                     train_busy;
  logic                     train_finished;
  logic                     train_op_valid;
  logic                     train_op_pc;
  maint_op_t                train_op;
  logic                     train_mrs_valid;
  logic                     train_mrs_pc;
  row_t                     train_mrs_opcode;
  phyctl_t                  train_phyctl;
  train_step_e              fail_step;
  logic                     fail_pc;
  dq_t                      fail_index;
  logic                     idle;
  logic                     drift_busy;

  logic                     store_clear;
  logic                     gate_we;
  logic        [LANE_W-1:0] gate_lane;
  gate_t                    gate_value;
  logic                     vref_we;
  vref_t                    vref_value;
  eye_t                     vref_width;
  logic                     wr_width_we;
  eye_t                     wr_width;
  logic                     bit_we;
  logic                     bit_dir;
  dq_t                      bit_index;
  tap_t                     bit_tap;
  tap_t                     bit_low;
  tap_t                     bit_high;
  dq_t                      train_look_index;

  logic                     look_pc;
  logic                     look_dir;
  dq_t                      look_index;
  tap_t                     look_tap;
  tap_t                     look_low;
  tap_t                     look_high;

  // The engine takes a port as ready when it is idle. A port is also ready
  // in the grant of a streamed operation, but only the drift tracker
  // streams, it is busy while it does, and training hands out its
  // operations after its drain, when the tracker is stopped. The grant
  // therefore stays out of the drain count and the operation handshake.
  always_comb begin
    idle = 1'b1;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      idle = idle && (i_col_pending[pc] == '0) && (i_row_owned[pc] == '0)
          && !i_rd_inflight[pc] && !i_wr_inflight[pc] && port_idle[pc] && !drift_busy;
    end
  end

  cou_train u_train (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_train_start),
      .i_ready      (i_ready),
      .i_idle       (idle),
      .o_busy       (train_busy),
      .o_init_done  (o_init_done),
      .o_error      (o_train_error),
      .o_finished   (train_finished),
      .o_fail_step  (fail_step),
      .o_fail_pc    (fail_pc),
      .o_fail_index (fail_index),
      .o_op_valid   (train_op_valid),
      .o_op_pc      (train_op_pc),
      .o_op         (train_op),
      .i_op_ready   (port_idle[train_op_pc]),
      .i_op_done    (op_done[train_op_pc]),
      .i_pass       (op_pass[train_op_pc]),
      .i_inverted   (op_inverted[train_op_pc]),
      .o_mrs_valid  (train_mrs_valid),
      .o_mrs_pc     (train_mrs_pc),
      .o_mrs_opcode (train_mrs_opcode),
      .i_mrs_grant  (i_mrs_grant[train_mrs_pc]),
      .o_phyctl     (train_phyctl),
      .o_store_clear(store_clear),
      .o_gate_we    (gate_we),
      .o_gate_lane  (gate_lane),
      .o_gate_value (gate_value),
      .o_vref_we    (vref_we),
      .o_vref_value (vref_value),
      .o_vref_width (vref_width),
      .o_wr_width_we(wr_width_we),
      .o_wr_width   (wr_width),
      .o_bit_we     (bit_we),
      .o_bit_dir    (bit_dir),
      .o_bit_index  (bit_index),
      .o_bit_tap    (bit_tap),
      .o_bit_low    (bit_low),
      .o_bit_high   (bit_high),
      .o_look_index (train_look_index),
      .i_look_tap   (look_tap)
  );

  assign o_train_busy = train_busy;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_mrs
    always_comb begin
      o_mrs_cmd[pc]       = '0;
      o_mrs_cmd[pc].valid = train_mrs_valid && (train_mrs_pc == pc);
      o_mrs_cmd[pc].kind  = CMD_MRS;
      o_mrs_cmd[pc].bank  = MR_PATTERN;
      o_mrs_cmd[pc].row   = train_mrs_opcode;
    end

    // Open pages of the maintenance row would otherwise keep MRS waiting
    assign o_bank_close[pc] = {NUM_BANKS{o_mrs_cmd[pc].valid}};
  end

  // ===========================================================================
  // Drift tracker
  // ===========================================================================
  logic                   drift_enable;
  logic      [NUM_PC-1:0] drift_op_valid;
  maint_op_t [NUM_PC-1:0] drift_op;
  phyctl_t                drift_phyctl;
  logic                   drift_look_pc;
  logic                   drift_look_dir;
  dq_t                    drift_look_index;
  logic                   drift_finishing;
  logic      [NUM_PC-1:0] last_write_r;
  logic                   tap_we;
  logic                   tap_pc;
  logic                   tap_dir;
  dq_t                    tap_index;
  tap_t                   tap_value;
  tap_t                   tap_low;
  tap_t                   tap_high;

  assign drift_enable = o_init_done && !train_busy && (i_drift_period != '0);

  // Direction of the last column command on each data bus
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_write_r <= '0;
    end else begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        for (int p = 0; p < NUM_PHASES; p++) begin
          if (i_cmd_valid[pc][p] && is_col_kind(i_cmd_kind[pc][p])) begin
            last_write_r[pc] <= (i_cmd_kind[pc][p] == CMD_WR) || (i_cmd_kind[pc][p] == CMD_WRA);
          end
        end
      end
    end
  end

  cou_drift u_drift (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (drift_enable),
      .i_period    (i_drift_period),
      .i_budget    (i_drift_budget),
      .i_rl        (i_rl),
      .i_wl        (i_wl),
      .i_rtw       (i_rtw),
      .i_wtr       (i_wtr),
      .i_shadow    (i_shadow),
      .i_last_write(last_write_r),
      .o_op_valid  (drift_op_valid),
      .o_op        (drift_op),
      .i_port_idle (port_idle),
      .i_streaming (port_streaming),
      .i_req_grant (i_req_grant),
      .i_port_quiet(port_quiet),
      .i_ret_valid (ret_valid),
      .i_ret_result(ret_result),
      .i_ret_pass  (ret_pass),
      .o_phyctl    (drift_phyctl),
      .o_hold_rd_next(o_hold_rd_next),
      .o_hold_wr_next(o_hold_wr_next),
      .o_look_pc   (drift_look_pc),
      .o_look_dir  (drift_look_dir),
      .o_look_index(drift_look_index),
      .i_look_tap  (look_tap),
      .i_look_low  (look_low),
      .i_look_high (look_high),
      .o_tap_we    (tap_we),
      .o_tap_pc    (tap_pc),
      .o_tap_dir   (tap_dir),
      .o_tap_index (tap_index),
      .o_tap_value (tap_value),
      .o_tap_low   (tap_low),
      .o_tap_high  (tap_high),
      .o_busy      (drift_busy),
      .o_finishing (drift_finishing),
      .o_update_inc(o_drift_update_inc)
  );

  assign o_drift_probe_inc = !train_busy && (op_burst != '0);

  // ===========================================================================
  // Operation and lookup muxes
  // ===========================================================================
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_op
    assign op[pc] = train_busy ? train_op : drift_op[pc];
    assign op_valid[pc] = train_busy ? (train_op_valid && train_op_pc == pc) : drift_op_valid[pc];
    assign o_train_active[pc] = train_busy;
  end

  assign look_pc    = train_busy ? train_op_pc : drift_look_pc;
  assign look_dir   = train_busy ? 1'b1 : drift_look_dir;
  assign look_index = train_busy ? train_look_index : drift_look_index;

  // ===========================================================================
  // Result store
  // ===========================================================================
  cou_train_store u_store (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (store_clear),
      .i_gate_we    (gate_we),
      .i_gate_pc    (train_op_pc),
      .i_gate_lane  (gate_lane),
      .i_gate_value (gate_value),
      .i_vref_we    (vref_we),
      .i_vref_pc    (train_op_pc),
      .i_vref_value (vref_value),
      .i_vref_width (vref_width),
      .i_wr_width_we(wr_width_we),
      .i_wr_width   (wr_width),
      .i_bit_we     (bit_we),
      .i_bit_pc     (train_op_pc),
      .i_bit_dir    (bit_dir),
      .i_bit_index  (bit_index),
      .i_bit_tap    (bit_tap),
      .i_bit_low    (bit_low),
      .i_bit_high   (bit_high),
      .i_tap_we     (tap_we),
      .i_tap_pc     (tap_pc),
      .i_tap_dir    (tap_dir),
      .i_tap_index  (tap_index),
      .i_tap_value  (tap_value),
      .i_tap_low    (tap_low),
      .i_tap_high   (tap_high),
      .i_look_pc    (look_pc),
      .i_look_dir   (look_dir),
      .i_look_index (look_index),
      .o_look_tap   (look_tap),
      .o_look_low   (look_low),
      .o_look_high  (look_high),
      .i_res_req    (i_res_req),
      .i_res_addr   (i_res_addr),
      .o_res_data   (o_res_data)
  );

  // ===========================================================================
  // PHY control ownership
  // ===========================================================================
  // A drift round that has written a shadow keeps the port until its commit,
  // and training waits for it, so it goes ahead of training here.
  logic    engine_owns;
  logic    drift_owns;
  logic    dropped_r;
  phyctl_t phyctl_nxt;
  phyctl_t phyctl_r;

  assign drift_owns  = drift_finishing || (drift_enable && !train_busy);
  assign engine_owns = train_busy || drift_enable || drift_finishing;

  always_comb begin
    if (drift_owns) begin
      phyctl_nxt = drift_phyctl;
    end else if (train_busy) begin
      phyctl_nxt = train_phyctl;
    end else begin
      phyctl_nxt.valid = i_sw_phyctl_valid;
      phyctl_nxt.pc    = i_sw_phyctl_pc;
      phyctl_nxt.sel   = i_sw_phyctl_sel;
      phyctl_nxt.index = i_sw_phyctl_index;
      phyctl_nxt.value = i_sw_phyctl_value;
    end
  end

  // Registered port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phyctl_r <= '0;
    end else begin
      phyctl_r <= phyctl_nxt;
    end
  end

  assign o_phyctl_valid = phyctl_r.valid;
  assign o_phyctl_pc    = phyctl_r.pc;
  assign o_phyctl_sel   = phyctl_r.sel;
  assign o_phyctl_index = phyctl_r.index;
  assign o_phyctl_value = phyctl_r.value;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || store_clear) begin
      dropped_r <= 1'b0;
    end else if (i_sw_phyctl_valid && engine_owns) begin
      dropped_r <= 1'b1;
    end
  end

  always_comb begin
    o_train_info                       = '0;
    o_train_info[INFO_STEP_LSB+:3]     = fail_step;
    o_train_info[INFO_PC_BIT]          = o_train_error && fail_pc;
    o_train_info[INFO_INDEX_LSB+:DQ_W] = fail_index;
    o_train_info[INFO_ERROR_BIT]       = o_train_error;
    o_train_info[INFO_DROPPED_BIT]     = dropped_r;
    o_train_info[INFO_DONE_BIT]        = train_finished;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // The drift tracker commits only on its own choice of data cycle
  a_drift_commit_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drift_owns && phyctl_nxt.valid && (phyctl_nxt.sel == PHYCTL_COMMIT)
      |-> drift_phyctl.valid);

  a_one_engine_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) train_busy |-> $onehot0(op_valid));

  // Only the drift tracker streams, and never while training hands out
  // operations
  a_stream_drift_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (port_streaming != '0) |-> drift_busy);

  a_train_no_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    train_op_valid |-> !port_streaming[train_op_pc]);

  a_drift_quiet_in_training :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    train_busy && !drift_finishing |-> !drift_phyctl.valid && !tap_we);

  a_train_waits_for_drift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drift_finishing |-> !train_phyctl.valid);

  a_mrs_in_training :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mrs_cmd[0].valid || o_mrs_cmd[1].valid) |-> train_busy);
`endif

endmodule
