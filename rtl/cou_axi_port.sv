// =============================================================================
// cou_axi_port.sv : AXI4 slave port, splitter and return buffer
// =============================================================================

module cou_axi_port
  import cou_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI write address
    input  logic                       i_awvalid,
    output logic                       o_awready,
    input  axi_id_t                    i_awid,
    input  axi_addr_t                  i_awaddr,
    input  logic      [           7:0] i_awlen,
    input  logic      [           2:0] i_awsize,
    input  logic      [           1:0] i_awburst,
    input  logic      [AXI_USER_W-1:0] i_awuser,

    // AXI write data
    input  logic      i_wvalid,
    output logic      o_wready,
    input  axi_data_t i_wdata,
    input  axi_strb_t i_wstrb,
    input  logic      i_wlast,

    // AXI write response
    output logic          o_bvalid,
    input  logic          i_bready,
    output axi_id_t       o_bid,
    output logic    [1:0] o_bresp,

    // AXI read address
    input  logic                       i_arvalid,
    output logic                       o_arready,
    input  axi_id_t                    i_arid,
    input  axi_addr_t                  i_araddr,
    input  logic      [           7:0] i_arlen,
    input  logic      [           2:0] i_arsize,
    input  logic      [           1:0] i_arburst,
    input  logic      [AXI_USER_W-1:0] i_aruser,

    // AXI read data
    output logic            o_rvalid,
    input  logic            i_rready,
    output axi_id_t         o_rid,
    output axi_data_t       o_rdata,
    output logic      [1:0] o_rresp,
    output logic            o_rlast,

    // Configuration
    input partition_t i_partition,

    // Request queue heads, one per pseudo-channel
    output logic [NUM_PC-1:0] o_req_valid,
    output req_t [NUM_PC-1:0] o_req,
    input  logic [NUM_PC-1:0] i_req_grant,

    // RD_row sequences chosen by the row generators, and this port's
    // reservation and promotion flags toward them
    input  logic   [NUM_PC-1:0] i_rd_start_valid,
    input  port_t  [NUM_PC-1:0] i_rd_start_port,
    input  burst_t [NUM_PC-1:0] i_rd_start_burst,
    output logic   [NUM_PC-1:0] o_rsv_ok,
    output logic   [NUM_PC-1:0] o_promote,

    // Parked RD_rows of every port, and whether this port holds one
    input  logic [NUM_PC-1:0][NUM_PORTS-1:0] i_parked,
    output logic [NUM_PC-1:0]                o_parked,

    // Write-buffer writes
    output logic      [NUM_PC-1:0] o_wb_valid,
    output wb_slot_t  [NUM_PC-1:0] o_wb_slot,
    output axi_data_t [NUM_PC-1:0] o_wb_data,
    output axi_strb_t [NUM_PC-1:0] o_wb_strb,
    input  logic      [NUM_PC-1:0] i_wb_ready,

    // Write-buffer slot release
    input logic     [NUM_PC-1:0] i_wb_free_valid,
    input wb_slot_t [NUM_PC-1:0] i_wb_free_slot,

    // Return-buffer writes
    input logic      [NUM_PC-1:0] i_rb_valid,
    input rb_slot_t  [NUM_PC-1:0] i_rb_slot,
    input axi_data_t [NUM_PC-1:0] i_rb_data,
    input logic      [NUM_PC-1:0] i_rb_err,

    // Read latency of each burst, at its first R beat
    output logic             o_stat_rd_first,
    output logic [LAT_W-1:0] o_stat_rd_lat
);

  localparam int REQ_DEPTH = 4;

  // Request queue entry, with the first and last read piece of a burst marked
  typedef struct packed {
    req_t req;
    logic first;
    logic last;
  } queue_entry_t;

  // Address held in a skid buffer with its decode
  typedef struct packed {
    axi_id_t    id;
    axi_addr_t  addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       pc;
    logic       row;
    logic       error;
    logic [6:0] pieces;
  } addr_entry_t;

  // ===========================================================================
  // Burst decode
  // ===========================================================================
  logic       ar_pc;
  logic       ar_row;
  logic       ar_error;
  logic [6:0] ar_pieces;
  logic       aw_pc;
  logic       aw_row;
  logic       aw_error;
  logic [6:0] aw_pieces;

  cou_addr_map u_ar_map (
      .i_addr     (i_araddr),
      .i_len      (i_arlen),
      .i_size     (i_arsize),
      .i_burst    (i_arburst),
      .i_user     (i_aruser),
      .i_partition(i_partition),
      .o_pc       (ar_pc),
      .o_row      (ar_row),
      .o_error    (ar_error),
      .o_pieces   (ar_pieces)
  );

  cou_addr_map u_aw_map (
      .i_addr     (i_awaddr),
      .i_len      (i_awlen),
      .i_size     (i_awsize),
      .i_burst    (i_awburst),
      .i_user     (i_awuser),
      .i_partition(i_partition),
      .o_pc       (aw_pc),
      .o_row      (aw_row),
      .o_error    (aw_error),
      .o_pieces   (aw_pieces)
  );

  // ===========================================================================
  // AR and AW skid buffers
  // ===========================================================================
  // An address is taken into a two-entry buffer whenever the buffer has room,
  // so ARREADY and AWREADY come from flops and never from the request. The
  // burst is decoded, and so judged by the firewall, at the port handshake.
  // The slot check and allocation work on the buffer head one cycle later.
  localparam int SKID_DEPTH = 2;
  localparam int SKID_W = $clog2(SKID_DEPTH + 1);

  addr_entry_t ar_push_entry;
  addr_entry_t ar_head;
  logic        ar_skid_empty;
  logic        ar_skid_full;
  logic        ar_head_ready;
  logic        ar_take;
  addr_entry_t aw_push_entry;
  addr_entry_t aw_head;
  logic        aw_skid_empty;
  logic        aw_skid_full;
  logic        aw_head_ready;
  logic        aw_take;

  always_comb begin
    ar_push_entry        = '0;
    ar_push_entry.id     = i_arid;
    ar_push_entry.addr   = i_araddr;
    ar_push_entry.len    = i_arlen;
    ar_push_entry.size   = i_arsize;
    ar_push_entry.burst  = i_arburst;
    ar_push_entry.pc     = ar_pc;
    ar_push_entry.row    = ar_row;
    ar_push_entry.error  = ar_error;
    ar_push_entry.pieces = ar_pieces;
  end

  always_comb begin
    aw_push_entry        = '0;
    aw_push_entry.id     = i_awid;
    aw_push_entry.addr   = i_awaddr;
    aw_push_entry.len    = i_awlen;
    aw_push_entry.size   = i_awsize;
    aw_push_entry.burst  = i_awburst;
    aw_push_entry.pc     = aw_pc;
    aw_push_entry.row    = aw_row;
    aw_push_entry.error  = aw_error;
    aw_push_entry.pieces = aw_pieces;
  end

  assign o_arready = i_rst_n && !ar_skid_full;
  assign o_awready = i_rst_n && !aw_skid_full;
  assign ar_take   = !ar_skid_empty && ar_head_ready;
  assign aw_take   = !aw_skid_empty && aw_head_ready;

  addr_entry_t [1:0] unused_ar_look;

  cou_axi_port_fifo #(
      .DEPTH(SKID_DEPTH),
      .T    (addr_entry_t)
  ) u_ar_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_arvalid && o_arready),
      .i_data (ar_push_entry),
      .i_pop  (ar_take),
      .o_head (ar_head),
      .o_kept (unused_ar_look[0]),
      .o_next (unused_ar_look[1]),
      .o_empty(ar_skid_empty),
      .o_full (ar_skid_full)
  );

  // Handshake time of each buffered AR, head first, for the latency count.
  // An AR can wait here past the largest latency that can be counted, so each
  // entry keeps a flag that saturates its count.
  logic [ LAT_W-1:0] now;
  logic [ LAT_W-1:0] now_next;
  logic [ LAT_W-1:0] ar_stamp_r  [SKID_DEPTH];
  logic              ar_late_r   [SKID_DEPTH];
  logic              ar_late_seen[SKID_DEPTH];
  logic [SKID_W-1:0] ar_kept;

  assign now_next = now + LAT_W'(1);
  assign ar_kept  = SKID_W'(!ar_skid_empty) + SKID_W'(ar_skid_full) - SKID_W'(ar_take);

  always_comb begin
    for (int k = 0; k < SKID_DEPTH; k++) begin
      ar_late_seen[k] = ar_late_r[k] || (now_next == ar_stamp_r[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SKID_DEPTH; k++) begin
      if (i_arvalid && o_arready && (ar_kept == SKID_W'(k))) begin
        ar_stamp_r[k] <= now;
        ar_late_r[k]  <= 1'b0;
      end else if (ar_take && (k < SKID_DEPTH - 1)) begin
        ar_stamp_r[k] <= ar_stamp_r[k+1];
        ar_late_r[k]  <= ar_late_seen[k+1];
      end else begin
        ar_late_r[k] <= ar_late_seen[k];
      end
    end
  end

  addr_entry_t [1:0] unused_aw_look;

  cou_axi_port_fifo #(
      .DEPTH(SKID_DEPTH),
      .T    (addr_entry_t)
  ) u_aw_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_awvalid && o_awready),
      .i_data (aw_push_entry),
      .i_pop  (aw_take),
      .o_head (aw_head),
      .o_kept (unused_aw_look[0]),
      .o_next (unused_aw_look[1]),
      .o_empty(aw_skid_empty),
      .o_full (aw_skid_full)
  );

  // ===========================================================================
  // Read and write sides
  // ===========================================================================
  logic     [NUM_PC-1:0] rd_piece_valid;
  req_t     [NUM_PC-1:0] rd_piece;
  logic     [NUM_PC-1:0] rd_piece_first;
  logic     [NUM_PC-1:0] rd_piece_last;
  logic     [NUM_PC-1:0] rd_piece_take;
  logic     [NUM_PC-1:0] head_read;
  logic     [NUM_PC-1:0] head_row;
  burst_t   [NUM_PC-1:0] head_burst;
  logic     [NUM_PC-1:0] head_first;
  logic     [NUM_PC-1:0] head_last;
  logic     [NUM_PC-1:0] head_grant;
  rb_slot_t [NUM_PC-1:0] head_slot;
  logic     [NUM_PC-1:0] head_hold;
  burst_t   [NUM_PC-1:0] kept_burst;
  burst_t   [NUM_PC-1:0] next_burst;
  logic     [NUM_PC-1:0] rd_start;
  logic     [NUM_PC-1:0] park_full;
  logic     [NUM_PC-1:0] wr_piece_valid;
  req_t     [NUM_PC-1:0] wr_piece;
  logic     [NUM_PC-1:0] wr_piece_take;
  logic     [NUM_PC-1:0] wr_grant_valid;
  logic     [NUM_PC-1:0] wr_grant_row;
  burst_t   [NUM_PC-1:0] wr_grant_burst;

  cou_axi_port_rd u_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_now          (now),
      .i_arvalid      (!ar_skid_empty),
      .o_arready      (ar_head_ready),
      .i_arid         (ar_head.id),
      .i_araddr       (ar_head.addr),
      .i_arlen        (ar_head.len),
      .i_arsize       (ar_head.size),
      .i_arburst      (ar_head.burst),
      .i_ar_pc        (ar_head.pc),
      .i_ar_row       (ar_head.row),
      .i_ar_error     (ar_head.error),
      .i_ar_pieces    (ar_head.pieces),
      .i_ar_stamp     (ar_stamp_r[0]),
      .i_ar_late      (ar_late_r[0]),
      .o_rvalid       (o_rvalid),
      .i_rready       (i_rready),
      .o_rid          (o_rid),
      .o_rdata        (o_rdata),
      .o_rresp        (o_rresp),
      .o_rlast        (o_rlast),
      .o_piece_valid  (rd_piece_valid),
      .o_piece        (rd_piece),
      .o_piece_first  (rd_piece_first),
      .o_piece_last   (rd_piece_last),
      .i_piece_take   (rd_piece_take),
      .i_head_read    (head_read),
      .i_head_row     (head_row),
      .i_head_burst   (head_burst),
      .i_head_first   (head_first),
      .i_head_last    (head_last),
      .i_head_grant   (head_grant),
      .o_head_slot    (head_slot),
      .o_head_hold    (head_hold),
      .i_head_pop     (i_req_grant),
      .i_kept_burst   (kept_burst),
      .i_next_burst   (next_burst),
      .i_start        (rd_start),
      .i_start_burst  (i_rd_start_burst),
      .o_rsv_ok       (o_rsv_ok),
      .o_promote      (o_promote),
      .o_parked       (o_parked),
      .i_park_full    (park_full),
      .i_rb_valid     (i_rb_valid),
      .i_rb_slot      (i_rb_slot),
      .i_rb_data      (i_rb_data),
      .i_rb_err       (i_rb_err),
      .o_stat_rd_first(o_stat_rd_first),
      .o_stat_rd_lat  (o_stat_rd_lat)
  );

  cou_axi_port_wr #(
      .PORT(PORT)
  ) u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_awvalid      (!aw_skid_empty),
      .o_awready      (aw_head_ready),
      .i_awid         (aw_head.id),
      .i_awaddr       (aw_head.addr),
      .i_awlen        (aw_head.len),
      .i_awsize       (aw_head.size),
      .i_awburst      (aw_head.burst),
      .i_aw_pc        (aw_head.pc),
      .i_aw_row       (aw_head.row),
      .i_aw_error     (aw_head.error),
      .i_aw_pieces    (aw_head.pieces),
      .i_wvalid       (i_wvalid),
      .o_wready       (o_wready),
      .i_wdata        (i_wdata),
      .i_wstrb        (i_wstrb),
      .i_wlast        (i_wlast),
      .o_bvalid       (o_bvalid),
      .i_bready       (i_bready),
      .o_bid          (o_bid),
      .o_bresp        (o_bresp),
      .o_piece_valid  (wr_piece_valid),
      .o_piece        (wr_piece),
      .i_piece_take   (wr_piece_take),
      .i_grant_valid  (wr_grant_valid),
      .i_grant_row    (wr_grant_row),
      .i_grant_burst  (wr_grant_burst),
      .o_wb_valid     (o_wb_valid),
      .o_wb_slot      (o_wb_slot),
      .o_wb_data      (o_wb_data),
      .o_wb_strb      (o_wb_strb),
      .i_wb_ready     (i_wb_ready),
      .i_wb_free_valid(i_wb_free_valid),
      .i_wb_free_slot (i_wb_free_slot)
  );

  // ===========================================================================
  // Request queues, one per pseudo-channel
  // ===========================================================================
  // A read head that may not be admitted yet is shown to the arbiter with its
  // valid low, so it does not keep its turn. Its slot is given at the head,
  // in admission order.
  logic         [NUM_PC-1:0] queue_push;
  req_t         [NUM_PC-1:0] queue_push_req;
  logic         [NUM_PC-1:0] queue_empty;
  queue_entry_t [NUM_PC-1:0] queue_push_entry;
  queue_entry_t [NUM_PC-1:0] queue_head;
  queue_entry_t [NUM_PC-1:0] queue_kept;
  queue_entry_t [NUM_PC-1:0] queue_next;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_queue
    logic queue_full;
    logic push_write;
    logic prefer_read_r;

    // Alternate between the read and write sides when both have a piece
    assign push_write         = wr_piece_valid[pc] && !(rd_piece_valid[pc] && prefer_read_r);
    assign wr_piece_take[pc]  = !queue_full && push_write;
    assign rd_piece_take[pc]  = !queue_full && rd_piece_valid[pc] && !push_write;
    assign queue_push[pc]     = wr_piece_take[pc] || rd_piece_take[pc];
    assign queue_push_req[pc] = push_write ? wr_piece[pc] : rd_piece[pc];

    always_comb begin
      queue_push_entry[pc]       = '0;
      queue_push_entry[pc].req   = queue_push_req[pc];
      queue_push_entry[pc].first = !push_write && rd_piece_first[pc];
      queue_push_entry[pc].last  = !push_write && rd_piece_last[pc];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        prefer_read_r <= 1'b0;
      end else if (wr_piece_take[pc]) begin
        prefer_read_r <= 1'b1;
      end else if (rd_piece_take[pc]) begin
        prefer_read_r <= 1'b0;
      end
    end

    cou_axi_port_fifo #(
        .DEPTH   (REQ_DEPTH),
        .T       (queue_entry_t),
        .HEAD_REG(1'b1)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (queue_push[pc]),
        .i_data (queue_push_entry[pc]),
        .i_pop  (i_req_grant[pc]),
        .o_head (queue_head[pc]),
        .o_kept (queue_kept[pc]),
        .o_next (queue_next[pc]),
        .o_empty(queue_empty[pc]),
        .o_full (queue_full)
    );

    // Read head toward the reservation
    assign head_read[pc]  = !queue_empty[pc] && !queue_head[pc].req.write;
    assign head_row[pc]   = queue_head[pc].req.row;
    assign head_burst[pc] = queue_head[pc].req.burst;
    assign head_first[pc] = queue_head[pc].first;
    assign head_last[pc]  = queue_head[pc].last;
    assign head_grant[pc] = i_req_grant[pc] && !queue_head[pc].req.write;
    assign kept_burst[pc] = queue_kept[pc].req.burst;
    assign next_burst[pc] = queue_next[pc].req.burst;
    assign rd_start[pc]   = i_rd_start_valid[pc] && (i_rd_start_port[pc] == port_t'(PORT));

    // Two or more other ports hold a parked RD_row here
    always_comb begin
      logic [NUM_PORTS-1:0] others;
      logic [          2:0] count;
      others = i_parked[pc] & ~(NUM_PORTS'(1) << PORT);
      count  = '0;
      for (int q = 0; q < NUM_PORTS; q++) begin
        count = count + 3'(others[q]);
      end
      park_full[pc] = (count >= 3'd2);
    end

    always_comb begin
      o_req[pc] = queue_head[pc].req;
      if (!queue_head[pc].req.write) begin
        o_req[pc].slot = wb_slot_t'(head_slot[pc]);
      end
    end

    assign o_req_valid[pc]    = !queue_empty[pc] && !(head_read[pc] && head_hold[pc]);
    assign wr_grant_valid[pc] = i_req_grant[pc] && o_req[pc].write;
    assign wr_grant_row[pc]   = o_req[pc].row;
    assign wr_grant_burst[pc] = o_req[pc].burst;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_check
    a_grant_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_grant[pc] |-> o_req_valid[pc]);
    a_req_held    : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!queue_empty[pc] && !i_req_grant[pc]) |=> (!queue_empty[pc] && $stable(o_req[pc])));
    a_write_free  : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!queue_empty[pc] && o_req[pc].write) |-> o_req_valid[pc]);
  end

  // Ready and valid are low from the first cycle of reset
  a_reset_quiet : assert property (@(posedge i_clk)
    !i_rst_n |-> !(o_awready || o_wready || o_arready || o_bvalid || o_rvalid));

  // Firewall: a request placed in a request queue, and so every queue head,
  // is inside the port's partition and never in the maintenance region. A
  // burst is judged at its handshake, so after a partition write the
  // partition checks wait until every burst accepted before it has completed.
  localparam int FW_OUT_W = BURST_W + 2;

  logic       [FW_OUT_W-1:0] fw_outstanding_r;
  partition_t                fw_partition_r;
  logic                      fw_stale_r;
  logic                      fw_changed;

  function automatic logic fw_bank_inside(bank_t bank, bank_t lo, bank_t hi);
    return (bank >= lo) && (bank <= hi);
  endfunction

  // Inside the bank range, both banks of the VBA for a row request
  function automatic logic fw_inside(logic row, bank_t bank, bank_t lo, bank_t hi);
    if (row) begin
      return fw_bank_inside(vba_bank_a(bank_vba(bank)), lo, hi)
          && fw_bank_inside(vba_bank_a(bank_vba(bank)) + bank_t'(4), lo, hi);
    end
    return fw_bank_inside(bank, lo, hi);
  endfunction

  function automatic logic fw_maint(row_t row_addr, bank_t bank);
    return (row_addr == '1) && (bank_vba(bank) == vba_t'(NUM_VBAS - 1));
  endfunction

  assign fw_changed = (i_partition != fw_partition_r);

  always_ff @(posedge i_clk) begin
    fw_partition_r <= i_partition;
    if (!i_rst_n) begin
      fw_outstanding_r <= '0;
      fw_stale_r       <= 1'b0;
    end else begin
      fw_outstanding_r <= fw_outstanding_r
                        + FW_OUT_W'(i_arvalid && o_arready)
                        + FW_OUT_W'(i_awvalid && o_awready)
                        - FW_OUT_W'(o_rvalid && i_rready && o_rlast)
                        - FW_OUT_W'(o_bvalid && i_bready);
      if (fw_changed) begin
        fw_stale_r <= 1'b1;
      end else if (fw_outstanding_r == '0) begin
        fw_stale_r <= 1'b0;
      end
    end
  end

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_fw_check
    a_fw_pc         : assert property (@(posedge i_clk)
      disable iff (!i_rst_n || fw_stale_r || fw_changed)
      queue_push[pc] |-> i_partition.pc_mask[pc]);
    a_fw_bank       : assert property (@(posedge i_clk)
      disable iff (!i_rst_n || fw_stale_r || fw_changed)
      queue_push[pc] |-> fw_inside(queue_push_req[pc].row, queue_push_req[pc].bank,
                                  i_partition.bank_lo, i_partition.bank_hi));
    a_fw_maint      : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push[pc] |-> !fw_maint(queue_push_req[pc].row_addr, queue_push_req[pc].bank));
    a_fw_head_pc    : assert property (@(posedge i_clk)
      disable iff (!i_rst_n || fw_stale_r || fw_changed)
      o_req_valid[pc] |-> i_partition.pc_mask[pc]);
    a_fw_head_bank  : assert property (@(posedge i_clk)
      disable iff (!i_rst_n || fw_stale_r || fw_changed)
      o_req_valid[pc] |-> fw_inside(o_req[pc].row, o_req[pc].bank,
                                   i_partition.bank_lo, i_partition.bank_hi));
    a_fw_head_maint : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid[pc] |-> !fw_maint(o_req[pc].row_addr, o_req[pc].bank));
  end
`endif
// verilog_format: on

endmodule
