// =============================================================================
// cou_axi_port_rsv.sv : return-space reservation of one pseudo-channel
// =============================================================================

module cou_axi_port_rsv
  import cou_pkg::*;
#(
    parameter int POS_W = RB_SLOT_W + 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read piece at the head of the request queue
    input logic    i_head_read,
    input logic    i_head_row,
    input axi_id_t i_head_id,
    input burst_t  i_head_burst,
    input logic    i_head_id_wait,
    input logic    i_head_id_unstarted,
    input logic    i_head_grant,

    // Head admission
    output rb_slot_t o_head_slot,
    output logic     o_hold,

    // RD_row of this port started, at the grant of its ACT A
    input logic   i_start,
    input burst_t i_start_burst,

    // Slot whose beat has been sent on R, and the ring advancing over it
    input  logic     i_release,
    input  rb_slot_t i_release_slot,
    output logic     o_advance,
    output rb_slot_t o_free_slot,

    // Toward the row generator
    output logic o_rsv_ok,

    // Admitted rows not yet started, oldest first, and a start this cycle
    output logic    [ROW_ENTRIES-1:0] o_row_waiting,
    output burst_t  [ROW_ENTRIES-1:0] o_row_burst,
    output axi_id_t [ROW_ENTRIES-1:0] o_row_id,
    output logic                      o_row_pop,

    // This port holds a parked RD_row here, and two or more other ports do
    output logic o_parked,
    input  logic i_park_full
);

  // Every read of the port on this pseudo-channel takes its slots at the ring
  // position that follows the read admitted before it, so positions follow
  // the request order. A column read starts at admission and a RD_row at
  // the grant of its ACT A, and a read may start once its last position is
  // within RB_SLOTS of the oldest slot not yet sent on R. Positions carry
  // three bits above the slot index, because admitted rows that have not
  // started and the reads behind them reach past the ring.

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int ROW_DEPTH = ROW_ENTRIES;
  localparam int ROW_CNT_W = $clog2(ROW_DEPTH + 1);

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [ROW_CNT_W-1:0] row_cnt_t;

  function automatic logic fits(pos_t last_end, pos_t oldest);
    pos_t span;
    span = last_end - oldest;
    return span <= pos_t'(RB_SLOTS);
  endfunction

  // ===========================================================================
  // Ring positions
  // ===========================================================================
  pos_t                adm_pos_r;
  pos_t                adm_pos_nxt;
  pos_t                adm_pos_col;
  pos_t                adm_pos_row;
  pos_t                free_r;
  logic [RB_SLOTS-1:0] released_r;

  assign adm_pos_col = adm_pos_r + pos_t'(1);
  assign adm_pos_row = adm_pos_r + pos_t'(ROW_BEATS);
  assign adm_pos_nxt = i_head_grant ? (i_head_row ? adm_pos_row : adm_pos_col) : adm_pos_r;

  assign o_head_slot = rb_slot_t'(adm_pos_r);
  assign o_free_slot = rb_slot_t'(free_r);
  assign o_advance   = (free_r != adm_pos_r) && released_r[o_free_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_pos_r  <= '0;
      free_r     <= '0;
      released_r <= '0;
    end else begin
      adm_pos_r <= adm_pos_nxt;
      if (o_advance) begin
        free_r                  <= free_r + pos_t'(1);
        released_r[o_free_slot] <= 1'b0;
      end
      if (i_release) begin
        released_r[i_release_slot] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Admitted rows not yet started, oldest first
  // ===========================================================================
  pos_t     row_pos_r      [ROW_DEPTH];
  axi_id_t  row_id_r       [ROW_DEPTH];
  burst_t   row_burst_r    [ROW_DEPTH];
  row_cnt_t row_count_r;
  row_cnt_t row_count_nxt;
  row_cnt_t row_count_kept;
  row_cnt_t row_count_push;
  pos_t     row_tail_end_r;
  logic     row_push;
  logic     row_pop;
  logic     rows_waiting;
  logic     row_full;

  assign row_push       = i_head_grant && i_head_row;
  assign row_pop        = i_start && rows_waiting;
  assign rows_waiting   = (row_count_r != '0);
  assign row_full       = (row_count_r == row_cnt_t'(ROW_DEPTH));

  assign row_count_kept = row_count_r - row_cnt_t'(row_pop);
  assign row_count_push = row_count_r + row_cnt_t'(1) - row_cnt_t'(row_pop);
  assign row_count_nxt  = row_push ? row_count_push : row_count_kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_count_r <= '0;
    end else begin
      row_count_r <= row_count_nxt;
    end
  end

  // The admitted row is written a cycle after its grant, from registers
  // loaded in every cycle, so the grant only reaches the count. Until then
  // the entries are read through the *_now signals, which show the write.
  logic     push_r;
  row_cnt_t push_idx_r;
  pos_t     push_pos_r;
  axi_id_t  push_id_r;
  burst_t   push_burst_r;
  pos_t     push_tail_r;
  pos_t     row_pos_now      [ROW_DEPTH];
  axi_id_t  row_id_now       [ROW_DEPTH];
  burst_t   row_burst_now    [ROW_DEPTH];
  pos_t     row_tail_end_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r <= 1'b0;
    end else begin
      push_r <= row_push;
    end
  end

  always_ff @(posedge i_clk) begin
    push_idx_r   <= row_count_r - row_cnt_t'(row_pop);
    push_pos_r   <= adm_pos_r;
    push_id_r    <= i_head_id;
    push_burst_r <= i_head_burst;
    push_tail_r  <= adm_pos_r + pos_t'(ROW_BEATS);
  end

  always_comb begin
    for (int k = 0; k < ROW_DEPTH; k++) begin
      row_pos_now[k]   = row_pos_r[k];
      row_id_now[k]    = row_id_r[k];
      row_burst_now[k] = row_burst_r[k];
      if (push_r && (push_idx_r == row_cnt_t'(k))) begin
        row_pos_now[k]   = push_pos_r;
        row_id_now[k]    = push_id_r;
        row_burst_now[k] = push_burst_r;
      end
    end
  end

  assign row_tail_end_now = push_r ? push_tail_r : row_tail_end_r;

  // Shift on a start
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < ROW_DEPTH; k++) begin
      if (row_pop && (k < ROW_DEPTH - 1)) begin
        row_pos_r[k]   <= row_pos_now[k+1];
        row_id_r[k]    <= row_id_now[k+1];
        row_burst_r[k] <= row_burst_now[k+1];
      end else begin
        row_pos_r[k]   <= row_pos_now[k];
        row_id_r[k]    <= row_id_now[k];
        row_burst_r[k] <= row_burst_now[k];
      end
    end
    row_tail_end_r <= row_tail_end_now;
  end

  // ===========================================================================
  // Space flags, registered
  // ===========================================================================
  // Each flag is prepared from the positions after this cycle's admission
  // and start, and from the oldest slot as it is now, which can only move
  // on. A read admitted after a row, before or after the row's choice,
  // takes a later position than the row, so it never takes the row's room.
  //
  // The admission grant arrives late in the cycle. Every flag is therefore
  // prepared for each outcome (no grant, column grant, row grant) from
  // registered state, and the grant only selects one ahead of the flop.
  logic col_fits_r;
  logic row_fits_r;
  logic park_ok_r;
  pos_t first_row_nxt;
  logic first_row_fits;
  logic rsv_ok_r;

  always_comb begin
    if (row_pop) begin
      first_row_nxt = (row_count_r > row_cnt_t'(1)) ? row_pos_now[1] : adm_pos_r;
    end else begin
      first_row_nxt = rows_waiting ? row_pos_now[0] : adm_pos_r;
    end
  end

  assign first_row_fits = fits(first_row_nxt + pos_t'(ROW_BEATS), free_r);

  // Outcomes without a grant
  logic col_fits_idle;
  logic row_fits_idle;
  logic park_ok_idle;
  logic rsv_ok_idle;

  assign col_fits_idle = fits(adm_pos_r + pos_t'(1), free_r);
  assign row_fits_idle = fits(adm_pos_r + pos_t'(ROW_BEATS), free_r);
  assign park_ok_idle  = (row_count_kept == '0) || fits(row_tail_end_now, free_r);
  assign rsv_ok_idle   = (row_count_kept != '0) && first_row_fits;

  // Outcomes of a column grant
  logic col_fits_col;
  logic row_fits_col;

  assign col_fits_col = fits(adm_pos_col + pos_t'(1), free_r);
  assign row_fits_col = fits(adm_pos_col + pos_t'(ROW_BEATS), free_r);

  // Outcomes of a row grant
  logic col_fits_row;
  logic row_fits_row;
  logic park_ok_row;
  logic rsv_ok_row;

  assign col_fits_row = fits(adm_pos_row + pos_t'(1), free_r);
  assign row_fits_row = fits(adm_pos_row + pos_t'(ROW_BEATS), free_r);
  assign park_ok_row  = (row_count_push == '0) || row_fits_idle;
  assign rsv_ok_row   = (row_count_push != '0) && first_row_fits;

  // Outcome of the granted head
  logic col_fits_grant;
  logic row_fits_grant;
  logic park_ok_grant;
  logic rsv_ok_grant;

  assign col_fits_grant = i_head_row ? col_fits_row : col_fits_col;
  assign row_fits_grant = i_head_row ? row_fits_row : row_fits_col;
  assign park_ok_grant  = i_head_row ? park_ok_row : park_ok_idle;
  assign rsv_ok_grant   = i_head_row ? rsv_ok_row : rsv_ok_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_fits_r <= 1'b0;
      row_fits_r <= 1'b0;
      park_ok_r  <= 1'b1;
      rsv_ok_r   <= 1'b0;
    end else begin
      col_fits_r <= i_head_grant ? col_fits_grant : col_fits_idle;
      row_fits_r <= i_head_grant ? row_fits_grant : row_fits_idle;
      park_ok_r  <= i_head_grant ? park_ok_grant : park_ok_idle;
      rsv_ok_r   <= i_head_grant ? rsv_ok_grant : rsv_ok_idle;
    end
  end

  // A row's start arrives while the registered flag still describes that
  // row, so the flag is withheld in that cycle.
  assign o_rsv_ok = rsv_ok_r && !i_start;
  assign o_parked = !park_ok_r;

  // ===========================================================================
  // Head admission
  // ===========================================================================
  // A column read waits for its slot and for the rows ahead of it, unless
  // its ID has no older read that has not started; its slot then lies past
  // the 64 positions of every row it passes. A RD_row waits while an
  // admitted row of the port here cannot start, and a RD_row that could not
  // start once admitted also waits while two other ports hold such a row,
  // which leaves two row entries to rows that can start.
  logic col_hold;
  logic row_hold;

  assign col_hold = i_head_id_wait || !col_fits_r || (rows_waiting && i_head_id_unstarted);
  assign row_hold = i_head_id_wait || !park_ok_r || row_full || (!row_fits_r && i_park_full);
  assign o_hold   = i_head_read && (i_head_row ? row_hold : col_hold);

  always_comb begin
    for (int k = 0; k < ROW_DEPTH; k++) begin
      o_row_waiting[k] = (row_cnt_t'(k) < row_count_r);
      o_row_burst[k]   = row_burst_now[k];
      o_row_id[k]      = row_id_now[k];
    end
  end

  assign o_row_pop = row_pop;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  pos_t span_now;

  assign span_now = adm_pos_r - free_r;

  a_grant_free   : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_head_grant |-> (i_head_read && !o_hold));
  a_start_queued : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (rows_waiting && (row_burst_now[0] == i_start_burst)));
  a_start_room   : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> fits(row_pos_now[0] + pos_t'(ROW_BEATS), free_r));
  a_row_room     : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_push |-> (!row_full || row_pop));
  a_span         : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    span_now <= pos_t'(RB_SLOTS + ROW_BEATS));
  a_free_behind  : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_advance |-> (span_now != '0));
`endif
// verilog_format: on

endmodule
