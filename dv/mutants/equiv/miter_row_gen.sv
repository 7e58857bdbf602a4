// =============================================================================
// miter_row_gen.sv : row generator against a mutant copy, outputs equal
// =============================================================================

module miter_row_gen
  import cou_pkg::*;
(
    input logic i_clk,
    input timing_t i_timing,
    input logic [NUM_REQS-1:0][WEIGHT_W-1:0] i_weight,
    input logic [AGE_W-1:0] i_row_age,
    input logic i_adm_valid,
    input adm_t i_adm,
    input logic i_train_busy,
    input logic [NUM_PORTS-1:0] i_rsv_ok,
    input logic [NUM_PORTS-1:0] i_promote,
    input logic [NUM_BANKS-1:0] i_col_pending,
    input logic [NUM_VBAS-1:0] i_col_held,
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
  logic                       gold_start;
  logic                       gate_start;
  port_t                      gold_start_port;
  port_t                      gate_start_port;
  burst_t                     gold_start_burst;
  burst_t                     gate_start_burst;
  logic                       gold_token;
  logic                       gate_token;
  vba_t                       gold_token_vba;
  vba_t                       gate_token_vba;
  row_entry_t [ROW_QUEUE_N-1:0] gold_entry;
  row_entry_t [ROW_QUEUE_N-1:0] gate_entry;

  cou_row_gen gold (
      .i_clk(i_clk),
      .i_rst_n(started_r),
      .i_timing(i_timing),
      .i_weight(i_weight),
      .i_row_age(i_row_age),
      .i_adm_valid(i_adm_valid),
      .i_adm(i_adm),
      .i_train_busy(i_train_busy),
      .i_rsv_ok(i_rsv_ok),
      .i_promote(i_promote),
      .o_rd_start_valid(gold_start),
      .o_rd_start_port(gold_start_port),
      .o_rd_start_burst(gold_start_burst),
      .i_col_pending(i_col_pending),
      .i_col_held(i_col_held),
      .o_token_valid(gold_token),
      .o_token_vba(gold_token_vba),
      .o_entry(gold_entry),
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
      .i_row_age(i_row_age),
      .i_adm_valid(i_adm_valid),
      .i_adm(i_adm),
      .i_train_busy(i_train_busy),
      .i_rsv_ok(i_rsv_ok),
      .i_promote(i_promote),
      .o_rd_start_valid(gate_start),
      .o_rd_start_port(gate_start_port),
      .o_rd_start_burst(gate_start_burst),
      .i_col_pending(i_col_pending),
      .i_col_held(i_col_held),
      .o_token_valid(gate_token),
      .o_token_vba(gate_token_vba),
      .o_entry(gate_entry),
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
               gold_state, gold_need, gold_act, gold_col, gold_col_first, gold_seq_active,
               gold_start, gold_token, gold_token_vba}
           == {gate_retire_valid, gate_retire_valid && gate_retire_write, gate_pending,
               gate_state, gate_need, gate_act, gate_col, gate_col_first, gate_seq_active,
               gate_start, gate_token, gate_token_vba});
      if (gold_start) assert ({gold_start_port, gold_start_burst} == {gate_start_port, gate_start_burst});
      for (int e = 0; e < ROW_QUEUE_N; e++) begin
        assert (gold_entry[e].valid == gate_entry[e].valid);
        if (gold_entry[e].valid) assert (gold_entry[e] == gate_entry[e]);
      end
    end
  end
  // Inductive strengthening: state equal, data registers equal where used
  always_comb begin
    if (started_r) begin
      assert (gold.u_queue.valid_r == gate.u_queue.valid_r);
      assert (gold.u_queue.fresh_r == gate.u_queue.fresh_r);
      assert (gold.u_queue.chosen_r == gate.u_queue.chosen_r);
      assert (gold.u_queue.started_r == gate.u_queue.started_r);
      assert (gold.u_queue.wait_r == gate.u_queue.wait_r);
      assert (gold.u_queue.token_r == gate.u_queue.token_r);
      assert ((gold.u_queue.token_r & ~(gold.u_queue.valid_r & ~gold.u_queue.chosen_r)) == '0);
      assert ((gold.u_queue.chosen_r & ~gold.u_queue.valid_r) == '0);
      assert ($countones(gold.u_queue.token_r) <= 1);
      for (int e = 0; e < 8; e++) begin
        if (gold.u_queue.valid_r[e]) assert (!gold.u_queue.older_r[e][e]);
        for (int j = 0; j < 8; j++) begin
          if ((e != j) && gold.u_queue.valid_r[e] && gold.u_queue.valid_r[j]) begin
            assert (gold.u_queue.older_r[e][j] != gold.u_queue.older_r[j][e]);
          end
        end
      end
      assert (gold.u_queue.chosen_r == ((gold.next_valid_r ? gold.next_entry_r : '0)
                                        | (gold.run_valid_r ? gold.run_entry_r : '0)));
      if (gold.next_valid_r) assert ($countones(gold.next_entry_r) == 1);
      if (gold.next_act_b_r) assert (gold.next_act_a_r);
      if (gold.next_act_a_r) assert (gold.next_valid_r);
      if (gold.run_valid_r) assert ($countones(gold.run_entry_r) == 1);
      if (gold.next_valid_r && gold.run_valid_r) assert (gold.next_entry_r != gold.run_entry_r);
      assert (gold.u_queue.row_age_r == gate.u_queue.row_age_r);
      assert (gold.col_adm_r == gate.col_adm_r);
      assert (gold.rd_start_valid_r == gate.rd_start_valid_r);
      if (gold.rd_start_valid_r) begin
        assert (gold.rd_start_port_r == gate.rd_start_port_r);
        assert (gold.rd_start_burst_r == gate.rd_start_burst_r);
      end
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
          assert (gold.u_queue.burst_r[e] == gate.u_queue.burst_r[e]);
          assert (gold.u_queue.src_r[e] < 3'd5);
        end
        for (int j = 0; j < 8; j++) begin
          if (gold.u_queue.valid_r[e] && gold.u_queue.valid_r[j] && !gold.u_queue.fresh_r[e]
              && !gold.u_queue.fresh_r[j]) begin
            assert (gold.u_queue.rank_r[e][j] == gate.u_queue.rank_r[e][j]);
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
      if (gold.next_valid_r) begin
        assert (gold.next_seq_r == gate.next_seq_r);
        assert (gold.next_first_r == gate.next_first_r);
        if (gold.next_first_r) assert (gold.next_burst_r == gate.next_burst_r);
      end
      if (gold.run_valid_r) begin
        assert (gold.run_seq_r == gate.run_seq_r);
        assert (gold.run_idx_r == gate.run_idx_r);
      end
      if (gold.col_offer_r.valid) assert (gold.run_valid_r);
    end
  end
endmodule

