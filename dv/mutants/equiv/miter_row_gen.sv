// =============================================================================
// miter_row_gen.sv : row generator against a mutant copy, outputs equal
// =============================================================================

module miter_row_gen
  import cou_pkg::*;
(
    input logic i_clk,
    input timing_t i_timing,
    input logic [NUM_REQS-1:0][WEIGHT_W-1:0] i_weight,
    input logic i_adm_valid,
    input adm_t i_adm,
    input logic [NUM_VBAS-1:0] i_col_claim,
    input logic [NUM_BANKS-1:0] i_bank_open,
    input logic [NUM_PHASES-1:0][NUM_BANKS-1:0] i_ready_act,
    input logic [NUM_PHASES-1:0][NUM_BANKS-1:0] i_ready_rd,
    input logic [NUM_PHASES-1:0][NUM_BANKS-1:0] i_ready_wr,
    input issued_cmd_t [NUM_PHASES-1:0] i_issued,
    input logic [NUM_VBAS-1:0] i_ref_block,
    input logic [NUM_VBAS-1:0] i_vba_refreshing,
    input logic i_act_grant,
    input logic i_col_grant
);
  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // ===========================================================================
  // Design and mutant copy
  // ===========================================================================
  logic                       gold_retire_valid;
  logic                       gate_retire_valid;
  logic                       gold_retire_write;
  logic                       gate_retire_write;
  logic                       gold_col_first;
  logic                       gate_col_first;
  logic                       gold_seq_active;
  logic                       gate_seq_active;
  logic       [ NUM_VBAS-1:0] gold_pending;
  logic       [ NUM_VBAS-1:0] gate_pending;
  vba_state_e [ NUM_VBAS-1:0] gold_state;
  vba_state_e [ NUM_VBAS-1:0] gate_state;
  logic       [NUM_BANKS-1:0] gold_need;
  logic       [NUM_BANKS-1:0] gate_need;
  row_cmd_t                   gold_act;
  row_cmd_t                   gate_act;
  col_cmd_t                   gold_col;
  col_cmd_t                   gate_col;

  cou_row_gen gold (
      .i_clk(i_clk),
      .i_rst_n(started_r),
      .i_timing(i_timing),
      .i_weight(i_weight),
      .i_adm_valid(i_adm_valid),
      .i_adm(i_adm),
      .i_col_claim(i_col_claim),
      .o_row_retire_valid(gold_retire_valid),
      .o_row_retire_write(gold_retire_write),
      .o_row_pending(gold_pending),
      .o_vba_state(gold_state),
      .o_bank_need(gold_need),
      .i_bank_open(i_bank_open),
      .i_ready_act(i_ready_act),
      .i_ready_rd(i_ready_rd),
      .i_ready_wr(i_ready_wr),
      .i_issued(i_issued),
      .i_ref_block(i_ref_block),
      .i_vba_refreshing(i_vba_refreshing),
      .o_act_cmd(gold_act),
      .i_act_grant(i_act_grant),
      .o_col_cmd(gold_col),
      .i_col_grant(i_col_grant),
      .o_col_first(gold_col_first),
      .o_seq_active(gold_seq_active)
  );
  cou_row_gen_mutant gate (
      .i_clk(i_clk),
      .i_rst_n(started_r),
      .i_timing(i_timing),
      .i_weight(i_weight),
      .i_adm_valid(i_adm_valid),
      .i_adm(i_adm),
      .i_col_claim(i_col_claim),
      .o_row_retire_valid(gate_retire_valid),
      .o_row_retire_write(gate_retire_write),
      .o_row_pending(gate_pending),
      .o_vba_state(gate_state),
      .o_bank_need(gate_need),
      .i_bank_open(i_bank_open),
      .i_ready_act(i_ready_act),
      .i_ready_rd(i_ready_rd),
      .i_ready_wr(i_ready_wr),
      .i_issued(i_issued),
      .i_ref_block(i_ref_block),
      .i_vba_refreshing(i_vba_refreshing),
      .o_act_cmd(gate_act),
      .i_act_grant(i_act_grant),
      .o_col_cmd(gate_col),
      .i_col_grant(i_col_grant),
      .o_col_first(gate_col_first),
      .o_seq_active(gate_seq_active)
  );

  // ===========================================================================
  // Environment and properties
  // ===========================================================================
  // Admission carries a requester index below NUM_REQS
  always_comb begin
    assume (i_adm.src < req_id_t'(NUM_REQS));
  end

  always_comb begin
    if (started_r) begin
      assert ({gold_retire_valid, gold_retire_valid && gold_retire_write, gold_pending,
               gold_state, gold_need, gold_act, gold_col, gold_col_first, gold_seq_active}
           == {gate_retire_valid, gate_retire_valid && gate_retire_write, gate_pending,
               gate_state, gate_need, gate_act, gate_col, gate_col_first, gate_seq_active});
    end
  end
  // Inductive strengthening: state equal, data registers equal where used
  always_comb begin
    if (started_r) begin
      assert (gold.u_queue.valid_r == gate.u_queue.valid_r);
      assert (gold.u_queue.fresh_r == gate.u_queue.fresh_r);
      assert (gold.u_queue.chosen_r == gate.u_queue.chosen_r);
      assert (gold.u_queue.pass_r == gate.u_queue.pass_r);
      assert (gold.u_queue.older_r == gate.u_queue.older_r);
      assert (gold.u_queue.weight_r == gate.u_queue.weight_r);
      assert (gold.u_queue.credit_r == gate.u_queue.credit_r);
      for (int e = 0; e < 8; e++) begin
        if (gold.u_queue.valid_r[e]) begin
          assert (gold.u_queue.vba_r[e] == gate.u_queue.vba_r[e]);
          assert (gold.u_queue.row_r[e] == gate.u_queue.row_r[e]);
          assert (gold.u_queue.base_r[e] == gate.u_queue.base_r[e]);
          assert (gold.u_queue.src_r[e] == gate.u_queue.src_r[e]);
          assert (gold.u_queue.probe_r[e] == gate.u_queue.probe_r[e]);
          assert (gold.u_queue.src_r[e] < 3'd5);
        end
        for (int j = 0; j < 8; j++) begin
          if (gold.u_queue.valid_r[e] && gold.u_queue.valid_r[j] && !gold.u_queue.fresh_r[e]
              && !gold.u_queue.fresh_r[j]) begin
            assert (gold.u_queue.first_r[e][j] == gate.u_queue.first_r[e][j]);
          end
        end
      end
      assert (gold.load_r == gate.load_r);
      assert (gold.lead_r == gate.lead_r);
      assert (gold.ccds_two_r == gate.ccds_two_r);
      assert (gold.next_valid_r == gate.next_valid_r);
      assert (gold.next_entry_r == gate.next_entry_r);
      assert (gold.next_act_a_r == gate.next_act_a_r);
      assert (gold.next_act_b_r == gate.next_act_b_r);
      assert (gold.next_wait_r == gate.next_wait_r);
      assert (gold.run_valid_r == gate.run_valid_r);
      assert (gold.run_entry_r == gate.run_entry_r);
      assert (gold.run_started_r == gate.run_started_r);
      assert (gold.run_wait_r == gate.run_wait_r);
      assert (gold.act_offer_r == gate.act_offer_r);
      assert (gold.act_offer_b_r == gate.act_offer_b_r);
      assert (gold.col_offer_r == gate.col_offer_r);
      assert (gold.col_first_r == gate.col_first_r);
      assert (gold.space_wait_r == gate.space_wait_r);
      assert (gold.vba_state_r == gate.vba_state_r);
      assert (gold.retire_valid_r == gate.retire_valid_r);
      if (gold.retire_valid_r) assert (gold.retire_write_r == gate.retire_write_r);
      if (gold.next_valid_r) assert (gold.next_seq_r == gate.next_seq_r);
      if (gold.run_valid_r) begin
        assert (gold.run_seq_r == gate.run_seq_r);
        assert (gold.run_idx_r == gate.run_idx_r);
      end
      if (gold.col_offer_r.valid) assert (gold.run_valid_r);
    end
  end
endmodule

