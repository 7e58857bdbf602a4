// =============================================================================
// cou_qos_excl.sv : row ownership, block order and token holds of each head
// =============================================================================

module cou_qos_excl
  import cou_pkg::*;
(
    // Heads
    input logic  [NUM_REQS-1:0] i_head_row,
    input logic  [NUM_REQS-1:0] i_head_write,
    input bank_t [NUM_REQS-1:0] i_head_bank,
    input row_t  [NUM_REQS-1:0] i_head_row_addr,

    // Row path: VBA state, aged-row token and queued rows
    input vba_state_e [   NUM_VBAS-1:0] i_vba_state,
    input logic                         i_train_active,
    input logic                         i_token_valid,
    input vba_t                         i_token_vba,
    input row_entry_t [ROW_QUEUE_N-1:0] i_entry,

    // Admission on its way to the row queue
    input logic i_adm_valid,
    input adm_t i_adm,

    // Holds of each head
    output logic [NUM_REQS-1:0] o_owned,
    output logic [NUM_REQS-1:0] o_block,
    output logic [NUM_REQS-1:0] o_token
);

  // The admission register holds a row request for one cycle before the
  // queue shows it, so it is checked as one more queued row.
  localparam int NUM_ROWS = ROW_QUEUE_N + 1;

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic    [NUM_ROWS-1:0] row_valid;
  logic    [NUM_ROWS-1:0] row_write;
  vba_t    [NUM_ROWS-1:0] row_vba;
  row_t    [NUM_ROWS-1:0] row_addr;
  req_id_t [NUM_ROWS-1:0] row_src;

  // ===========================================================================
  // Queued rows
  // ===========================================================================
  always_comb begin
    for (int e = 0; e < ROW_QUEUE_N; e++) begin
      row_valid[e] = i_entry[e].valid;
      row_write[e] = (e >= ROW_ENTRIES);
      row_vba[e]   = i_entry[e].vba;
      row_addr[e]  = i_entry[e].row;
      row_src[e]   = i_entry[e].src;
    end
    row_valid[ROW_QUEUE_N] = i_adm_valid && i_adm.req.row;
    row_write[ROW_QUEUE_N] = i_adm.req.write;
    row_vba[ROW_QUEUE_N]   = bank_vba(i_adm.req.bank);
    row_addr[ROW_QUEUE_N]  = i_adm.req.row_addr;
    row_src[ROW_QUEUE_N]   = i_adm.src;
  end

  // ===========================================================================
  // Holds
  // ===========================================================================
  // A queued row holds no bank, so a head waits for it only where admission
  // order must hold on its 4 KB block: a write, WR_row included, behind a
  // row read of its own port, and a column request behind a queued row
  // write. Another port's write goes ahead of an unchosen row read, which
  // then waits for it. The token does not hold while training runs, so that
  // a client row left queued never holds up the maintenance requester.
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      vba_t vba;
      logic own_read;
      logic row_write_seen;
      vba            = bank_vba(i_head_bank[r]);
      own_read       = 1'b0;
      row_write_seen = 1'b0;
      for (int e = 0; e < NUM_ROWS; e++) begin
        if (row_valid[e] && (row_vba[e] == vba) && (row_addr[e] == i_head_row_addr[r])) begin
          own_read       = own_read || (!row_write[e] && (row_src[e] == req_id_t'(r)));
          row_write_seen = row_write_seen || row_write[e];
        end
      end
      o_owned[r] = !i_head_row[r] && (i_vba_state[vba] inside {VBA_READING, VBA_WRITING});
      o_block[r] = (i_head_write[r] && own_read) || (!i_head_row[r] && row_write_seen);
      o_token[r] = !i_head_row[r] && i_token_valid && (i_token_vba == vba) && !i_train_active;
    end
  end

endmodule
