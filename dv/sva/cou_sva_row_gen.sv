// =============================================================================
// cou_sva_row_gen.sv : row requests issued and retired exactly once
// =============================================================================

module cou_sva_row_gen
  import cou_pkg::*;
#(
    parameter int PC = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_adm_valid,
    input adm_t                i_adm,
    input logic                i_row_retire_valid,
    input logic                i_row_retire_write,
    input logic [NUM_VBAS-1:0] i_row_pending,
    input row_cmd_t            i_act_cmd,
    input logic                i_act_grant,
    input col_cmd_t            i_col_cmd,
    input logic                i_col_grant,
    input logic                i_col_first
);

  localparam int SEQ_COLS = ROW_BEATS;
  localparam int IDX_W = $clog2(SEQ_COLS);
  localparam int COUNT_W = $clog2(ROW_ENTRIES + 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [IDX_W-1:0] idx_t;

  // ===========================================================================
  // Reference of the row path
  // ===========================================================================
  // Per VBA: row reads and row writes admitted and not yet finished. Rows of
  // one VBA may run in any order, so only the counts are kept.
  count_t [NUM_VBAS-1:0] rd_count_r;
  count_t [NUM_VBAS-1:0] wr_count_r;

  // Column stream of the running sequence
  logic                  stream_r;
  vba_t                  stream_vba_r;
  idx_t                  stream_idx_r;
  logic                  stream_write_r;

  // Retire owed for the sequence finished in the previous cycle
  logic                  retire_r;
  logic                  retire_write_r;

  logic                  adm_row;
  vba_t                  adm_vba;
  logic                  act_granted;
  logic                  col_granted;
  logic                  col_write;
  vba_t                  seq_vba;
  idx_t                  seq_idx;
  logic                  seq_write;
  logic                  seq_last;

  assign adm_row     = i_adm_valid && i_adm.req.row;
  assign adm_vba     = bank_vba(i_adm.req.bank);
  assign act_granted = i_act_grant && i_act_cmd.valid;
  assign col_granted = i_col_grant && i_col_cmd.valid;
  assign col_write   = i_col_cmd.kind inside {CMD_WR, CMD_WRA};
  assign seq_vba     = stream_r ? stream_vba_r : bank_vba(i_col_cmd.bank);
  assign seq_idx     = stream_r ? stream_idx_r : '0;
  assign seq_write   = stream_r ? stream_write_r : col_write;
  assign seq_last    = col_granted && (seq_idx == idx_t'(SEQ_COLS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_count_r     <= '0;
      wr_count_r     <= '0;
      stream_r       <= 1'b0;
      stream_vba_r   <= '0;
      stream_idx_r   <= '0;
      stream_write_r <= 1'b0;
      retire_r       <= 1'b0;
      retire_write_r <= 1'b0;
    end else begin
      for (int v = 0; v < NUM_VBAS; v++) begin
        logic done;
        logic push;
        done = seq_last && (seq_vba == vba_t'(v));
        push = adm_row && (adm_vba == vba_t'(v));
        rd_count_r[v] <= rd_count_r[v] - count_t'(done && !seq_write)
                       + count_t'(push && !i_adm.req.write);
        wr_count_r[v] <= wr_count_r[v] - count_t'(done && seq_write)
                       + count_t'(push && i_adm.req.write);
      end

      if (col_granted) begin
        stream_r       <= !seq_last;
        stream_vba_r   <= seq_vba;
        stream_idx_r   <= seq_idx + 1'b1;
        stream_write_r <= seq_write;
      end

      retire_r       <= seq_last;
      retire_write_r <= seq_write;
    end
  end

  logic [NUM_VBAS-1:0] pending_expect;

  always_comb begin
    for (int v = 0; v < NUM_VBAS; v++) begin
      pending_expect[v] = (rd_count_r[v] != '0) || (wr_count_r[v] != '0);
    end
  end

  function automatic int unsigned total(input count_t [NUM_VBAS-1:0] count);
    int unsigned sum;
    sum = 0;
    for (int v = 0; v < NUM_VBAS; v++) sum += count[v];
    return sum;
  endfunction

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // At most four row requests of each direction are queued
  a_once_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (total(rd_count_r) <= ROW_ENTRIES) && (total(wr_count_r) <= ROW_ENTRIES))
  else $error("pseudo-channel %0d: more row requests queued than entries", PC);

  // Activates and sequences only for admitted, unfinished requests
  a_once_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    act_granted |-> pending_expect[bank_vba(i_act_cmd.bank)])
  else $error("pseudo-channel %0d: ACT for VBA %0d without a queued row", PC,
              bank_vba(i_act_cmd.bank));
  a_once_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (col_granted && !stream_r) |->
      (i_col_first && ((col_write ? wr_count_r[seq_vba] : rd_count_r[seq_vba]) != '0)))
  else $error("pseudo-channel %0d: sequence on VBA %0d without a queued row of its direction",
              PC, seq_vba);
  a_once_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (col_granted && stream_r) |-> !i_col_first);

  // A sequence keeps its VBA and its direction
  a_once_vba :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    col_granted |-> (bank_vba(i_col_cmd.bank) == seq_vba));
  a_once_dir :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    col_granted |-> (col_write == seq_write))
  else $error("pseudo-channel %0d: sequence on VBA %0d changed direction", PC, seq_vba);

  // Retired once, the cycle after the last column, with its direction
  a_once_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row_retire_valid == retire_r)
  else $error("pseudo-channel %0d: retire pulse %0b, expected %0b", PC, i_row_retire_valid,
              retire_r);
  a_once_retire_dir :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire_r |-> (i_row_retire_write == retire_write_r));

  // Never dropped: a VBA shows pending while it holds an unfinished request
  a_once_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_pending == pending_expect)
  else $error("pseudo-channel %0d: pending %b, expected %b", PC, i_row_pending, pending_expect);
`endif

endmodule
