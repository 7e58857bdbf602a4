// =============================================================================
// cou_axi_port_accept.sv : AR or AW acceptance and the buffer rings behind it
// =============================================================================

// Shared by the read side (return buffer) and the write side (this port's
// write-buffer region). A burst is accepted into a free burst-table entry when
// its slots fit. Its decode is registered, and in the next cycle the burst
// takes its slots, one ring per pseudo-channel, in acceptance order. Slots
// are released in any order and come back to the ring in ring order.

module cou_axi_port_accept
  import cou_pkg::*;
#(
    parameter int SLOTS  = RB_SLOTS,
    parameter int SLOT_W = $clog2(SLOTS),
    parameter int PTR_W  = SLOT_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Burst on offer, with its decode
    input  logic       i_valid,
    output logic       o_ready,
    input  logic [7:0] i_len,
    input  logic       i_pc,
    input  logic       i_error,
    input  logic [6:0] i_pieces,

    // Burst table occupancy, and the entry an offered burst goes to
    input  logic   [MAX_BURSTS-1:0] i_busy,
    output logic                    o_table_free,
    output burst_t                  o_idx,

    // Burst accepted in the previous cycle, with its decode and first slot
    output logic                o_acc_valid,
    output burst_t              o_acc_idx,
    output logic                o_acc_pc,
    output logic                o_acc_error,
    output logic   [       6:0] o_acc_pieces,
    output logic   [SLOT_W-1:0] o_acc_slot,

    // Slot release, and the ring advancing over a released slot
    input  logic [NUM_PC-1:0]             i_release,
    input  logic [NUM_PC-1:0][SLOT_W-1:0] i_release_slot,
    output logic [NUM_PC-1:0]             o_advance,
    output logic [NUM_PC-1:0][SLOT_W-1:0] o_free_slot,

    // Ring occupancy, for the caller's checks
    output logic [NUM_PC-1:0][PTR_W-1:0] o_used
);

  typedef logic [PTR_W-1:0] ptr_t;

  // ===========================================================================
  // Free table entry
  // ===========================================================================
  always_comb begin
    o_table_free = 1'b0;
    o_idx        = '0;
    for (int e = MAX_BURSTS - 1; e >= 0; e--) begin
      if (!i_busy[e]) begin
        o_table_free = 1'b1;
        o_idx        = burst_t'(e);
      end
    end
  end

  // ===========================================================================
  // Acceptance
  // ===========================================================================
  // avail_r counts the slots of each ring that a new burst may take. A burst
  // is charged its beat count when it is accepted, or its piece count when it
  // was accepted on its registered decode, and the excess over its pieces
  // comes back in the next cycle, so the ready path starts from avail_r.
  //
  // A burst never has more pieces than beats, so a first offer is taken when
  // its beats fit, which keeps the burst decode off the ready path. A burst
  // that fits only by its piece count waits one cycle for the registered
  // decode, valid because the payload is held while the valid waits.
  ptr_t              avail_r       [NUM_PC];
  logic              wait_r;
  logic              dec_pc_r;
  logic              dec_error_r;
  logic [       6:0] dec_pieces_r;
  ptr_t              charge_r;
  logic [NUM_PC-1:0] fits_beats_pc;
  logic              fits_beats;
  logic              fits_pieces;
  logic              fire;
  ptr_t              beats;
  ptr_t              wait_charge;
  ptr_t              charge;
  ptr_t              refund;

  // The beat check is made for both rings and picked by the address bit
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_fits
    assign fits_beats_pc[pc] = ({1'b0, i_len} < 9'(avail_r[pc]));
  end

  assign fits_beats  = fits_beats_pc[i_pc];
  assign fits_pieces = wait_r && (dec_error_r || (ptr_t'(dec_pieces_r) <= avail_r[dec_pc_r]));
  assign o_ready     = i_rst_n && o_table_free && (fits_beats || fits_pieces);
  assign fire        = i_valid && o_ready;

  // Charge of an accepted burst
  assign beats       = ptr_t'(i_len) + ptr_t'(1);
  assign wait_charge = dec_error_r ? '0 : ptr_t'(dec_pieces_r);
  assign charge      = fits_beats ? beats : wait_charge;
  assign refund      = charge_r - (o_acc_error ? '0 : ptr_t'(o_acc_pieces));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r      <= 1'b0;
      o_acc_valid <= 1'b0;
    end else begin
      wait_r      <= i_valid && !o_ready;
      o_acc_valid <= fire;
    end
  end

  // Decode of the burst offered in the previous cycle
  always_ff @(posedge i_clk) begin
    dec_pc_r     <= i_pc;
    dec_error_r  <= i_error;
    dec_pieces_r <= i_pieces;
    charge_r     <= charge;
    o_acc_idx    <= o_idx;
  end

  assign o_acc_pc     = dec_pc_r;
  assign o_acc_error  = dec_error_r;
  assign o_acc_pieces = dec_pieces_r;

  // ===========================================================================
  // Rings
  // ===========================================================================
  ptr_t alloc_ptr_r[NUM_PC];

  assign o_acc_slot = alloc_ptr_r[dec_pc_r][SLOT_W-1:0];

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_ring
    ptr_t             free_ptr_r;
    logic [SLOTS-1:0] released_r;
    logic             take;
    ptr_t             avail_kept;
    ptr_t             avail_beats;
    ptr_t             avail_waited;

    // Next free count without a new burst, and with one charged its beats
    // or its decoded pieces. The handshake only picks among them.
    assign avail_kept   = avail_r[pc] + ((o_acc_valid && (o_acc_pc == 1'(pc))) ? refund : '0)
                        + ptr_t'(o_advance[pc]);
    assign avail_beats = avail_kept - beats;
    assign avail_waited = avail_kept - wait_charge;

    assign take = o_acc_valid && !o_acc_error && (o_acc_pc == 1'(pc));
    assign o_free_slot[pc] = free_ptr_r[SLOT_W-1:0];
    assign o_advance[pc] = (alloc_ptr_r[pc] != free_ptr_r) && released_r[o_free_slot[pc]];
    assign o_used[pc] = alloc_ptr_r[pc] - free_ptr_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        avail_r[pc]     <= ptr_t'(SLOTS);
        alloc_ptr_r[pc] <= '0;
        free_ptr_r      <= '0;
        released_r      <= '0;
      end else begin
        if (!(fire && (i_pc == 1'(pc)))) begin
          avail_r[pc] <= avail_kept;
        end else if (fits_beats_pc[pc]) begin
          avail_r[pc] <= avail_beats;
        end else begin
          avail_r[pc] <= avail_waited;
        end
        if (take) begin
          alloc_ptr_r[pc] <= alloc_ptr_r[pc] + ptr_t'(o_acc_pieces);
        end
        if (o_advance[pc]) begin
          free_ptr_r                  <= free_ptr_r + ptr_t'(1);
          released_r[o_free_slot[pc]] <= 1'b0;
        end
        if (i_release[pc]) begin
          released_r[i_release_slot[pc]] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_check
    ptr_t offset;
    ptr_t reserved;

    assign offset   = {1'b0, i_release_slot[pc]} - {1'b0, o_free_slot[pc]};
    assign reserved = (o_acc_valid && (o_acc_pc == 1'(pc))) ? charge_r : '0;

    a_ring_bound        : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_used[pc] <= ptr_t'(SLOTS));
    a_avail_exact       : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      avail_r[pc] == ptr_t'(SLOTS) - o_used[pc] - reserved);
    a_release_allocated : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release[pc]
      |-> (((offset & ptr_t'(SLOTS - 1)) < o_used[pc])
           && !g_ring[pc].released_r[i_release_slot[pc]]));
  end

  a_charge_fits : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire |-> (charge <= avail_r[i_pc]));
  a_refund      : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_acc_valid |-> (o_acc_error || (ptr_t'(o_acc_pieces) <= charge_r)));
`endif
// verilog_format: on

endmodule
