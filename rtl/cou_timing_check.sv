// =============================================================================
// cou_timing_check.sv : exact check of command candidates
// =============================================================================

module cou_timing_check
  import cou_pkg::*;
  import cou_timing_pkg::*;
#(
    parameter int NUM_COL_CHK = 2,
    parameter int NUM_ROW_CHK = 4
) (
    // Registered legality of the tracker and the owning path of open banks
    input legal_t                 i_legal,
    input logic   [NUM_BANKS-1:0] i_bank_row_path,

    // Candidates and their results per phase
    input  cmd_e  [NUM_COL_CHK-1:0]                 i_chk_col_kind,
    input  bank_t [NUM_COL_CHK-1:0]                 i_chk_col_bank,
    input  logic  [NUM_COL_CHK-1:0]                 i_chk_col_row_path,
    input  cmd_e  [NUM_ROW_CHK-1:0]                 i_chk_row_kind,
    input  bank_t [NUM_ROW_CHK-1:0]                 i_chk_row_bank,
    input  logic  [NUM_ROW_CHK-1:0]                 i_chk_row_row_path,
    output logic  [NUM_COL_CHK-1:0][NUM_PHASES-1:0] o_chk_col_ok,
    output logic  [NUM_ROW_CHK-1:0][NUM_PHASES-1:0] o_chk_row_ok
);

  // A column command or PRE passes only from the path that opened the bank.
  // Both need the bank open, so the open bank's owner alone decides.
  always_comb begin
    for (int c = 0; c < NUM_COL_CHK; c++) begin
      logic owner_ok;
      owner_ok = (i_bank_row_path[i_chk_col_bank[c]] == i_chk_col_row_path[c]);
      for (int p = 0; p < NUM_PHASES; p++) begin
        unique case (i_chk_col_kind[c])
          CMD_RD, CMD_RDA: o_chk_col_ok[c][p] = i_legal.rd[p][i_chk_col_bank[c]] && owner_ok;
          CMD_WR, CMD_WRA: o_chk_col_ok[c][p] = i_legal.wr[p][i_chk_col_bank[c]] && owner_ok;
          default:         o_chk_col_ok[c][p] = 1'b0;
        endcase
      end
    end

    for (int c = 0; c < NUM_ROW_CHK; c++) begin
      logic owner_ok;
      owner_ok = (i_bank_row_path[i_chk_row_bank[c]] == i_chk_row_row_path[c]);
      for (int p = 0; p < NUM_PHASES; p++) begin
        unique case (i_chk_row_kind[c])
          CMD_ACT:   o_chk_row_ok[c][p] = i_legal.act[p][i_chk_row_bank[c]];
          CMD_PRE:   o_chk_row_ok[c][p] = i_legal.pre[p][i_chk_row_bank[c]] && owner_ok;
          CMD_PREA:  o_chk_row_ok[c][p] = i_legal.prea[p];
          CMD_REFPB: o_chk_row_ok[c][p] = i_legal.refpb[p][i_chk_row_bank[c]];
          CMD_MRS:   o_chk_row_ok[c][p] = i_legal.mrs[p];
          default:   o_chk_row_ok[c][p] = 1'b0;
        endcase
      end
    end
  end

endmodule
