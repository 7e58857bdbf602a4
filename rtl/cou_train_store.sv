// =============================================================================
// cou_train_store.sv : training results, drift taps and result window
// =============================================================================

module cou_train_store
  import cou_pkg::*;
  import cou_maint_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Gate offset of one lane
    input logic               i_gate_we,
    input logic               i_gate_pc,
    input logic  [LANE_W-1:0] i_gate_lane,
    input gate_t              i_gate_value,

    // Chosen Vref and worst-bit widths
    input logic  i_vref_we,
    input logic  i_vref_pc,
    input vref_t i_vref_value,
    input eye_t  i_vref_width,
    input logic  i_wr_width_we,  // pseudo-channel from i_vref_pc
    input eye_t  i_wr_width,

    // Trained window of one bit (dir 1 = write)
    input logic i_bit_we,
    input logic i_bit_pc,
    input logic i_bit_dir,
    input dq_t  i_bit_index,
    input tap_t i_bit_tap,
    input tap_t i_bit_low,
    input tap_t i_bit_high,

    // Main tap and window tracked by the drift tracker
    input logic i_tap_we,
    input logic i_tap_pc,
    input logic i_tap_dir,
    input dq_t  i_tap_index,
    input tap_t i_tap_value,
    input tap_t i_tap_low,
    input tap_t i_tap_high,

    // Lookup of one bit
    input  logic i_look_pc,
    input  logic i_look_dir,
    input  dq_t  i_look_index,
    output tap_t o_look_tap,
    output tap_t o_look_low,
    output tap_t o_look_high,

    // Result window
    input  logic                  i_res_req,
    input  logic [RES_ADDR_W-1:0] i_res_addr,
    output logic [          31:0] o_res_data
);

  localparam int NUM_DIRS = 2;

  // Main tap and the distances to the last passing tap at each edge
  typedef struct packed {
    logic trained;
    tap_t tap;
    tap_t low;
    tap_t high;
  } bit_entry_t;

  localparam bit_entry_t ENTRY_RESET = '{
      trained: 1'b0,
      tap: tap_t'(TAP_DEFAULT),
      low: '0,
      high: '0
  };

  // ===========================================================================
  // Storage
  // ===========================================================================
  bit_entry_t [NUM_PC-1:0][ NUM_DIRS-1:0][DQ_BITS-1:0] entry_r;
  gate_t      [NUM_PC-1:0][NUM_LANES-1:0]              gate_r;
  vref_t      [NUM_PC-1:0]                             vref_r;
  eye_t       [NUM_PC-1:0]                             rd_width_r;
  eye_t       [NUM_PC-1:0]                             wr_width_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        for (int dir = 0; dir < NUM_DIRS; dir++) begin
          for (int d = 0; d < DQ_BITS; d++) begin
            entry_r[pc][dir][d] <= ENTRY_RESET;
          end
        end
      end
      gate_r     <= '0;
      vref_r     <= {NUM_PC{vref_t'(VREF_DEFAULT)}};
      rd_width_r <= '0;
      wr_width_r <= '0;
    end else begin
      if (i_gate_we) begin
        gate_r[i_gate_pc][i_gate_lane] <= i_gate_value;
      end
      if (i_vref_we) begin
        vref_r[i_vref_pc]     <= i_vref_value;
        rd_width_r[i_vref_pc] <= i_vref_width;
      end
      if (i_wr_width_we) begin
        wr_width_r[i_vref_pc] <= i_wr_width;
      end
      if (i_bit_we) begin
        entry_r[i_bit_pc][i_bit_dir][i_bit_index] <= '{
            trained: 1'b1,
            tap: i_bit_tap,
            low: i_bit_low,
            high: i_bit_high
        };
      end
      if (i_tap_we) begin
        entry_r[i_tap_pc][i_tap_dir][i_tap_index].tap  <= i_tap_value;
        entry_r[i_tap_pc][i_tap_dir][i_tap_index].low  <= i_tap_low;
        entry_r[i_tap_pc][i_tap_dir][i_tap_index].high <= i_tap_high;
      end
    end
  end

  // ===========================================================================
  // Lookup
  // ===========================================================================
  assign o_look_tap  = entry_r[i_look_pc][i_look_dir][i_look_index].tap;
  assign o_look_low  = entry_r[i_look_pc][i_look_dir][i_look_index].low;
  assign o_look_high = entry_r[i_look_pc][i_look_dir][i_look_index].high;

  // ===========================================================================
  // Result window
  // ===========================================================================
  logic                        res_pc;
  logic       [RES_ADDR_W-2:0] res_entry;
  dq_t                         res_bit;
  bit_entry_t                  res_rd;
  bit_entry_t                  res_wr;
  logic       [          31:0] res_data;

  assign res_pc    = i_res_addr[RES_ADDR_W-1];
  assign res_entry = i_res_addr[RES_ADDR_W-2:0];
  assign res_bit   = dq_t'(res_entry - (RES_ADDR_W - 1)'(RES_BIT_BASE));
  assign res_rd    = entry_r[res_pc][0][res_bit];
  assign res_wr    = entry_r[res_pc][1][res_bit];

  function automatic eye_t eye_width(tap_t low, tap_t high);
    return eye_t'(low) + eye_t'(high) + eye_t'(1);
  endfunction

  always_comb begin
    res_data = '0;
    if (res_entry == (RES_ADDR_W - 1)'(RES_GATE)) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        res_data[GATE_W*l+:GATE_W] = gate_r[res_pc][l];
      end
    end else if (res_entry == (RES_ADDR_W - 1)'(RES_SUMMARY)) begin
      res_data[5:0]   = vref_r[res_pc];
      res_data[14:8]  = rd_width_r[res_pc];
      res_data[22:16] = wr_width_r[res_pc];
    end else if (res_entry >= (RES_ADDR_W - 1)'(RES_BIT_BASE)
                 && res_entry < (RES_ADDR_W - 1)'(RES_BIT_BASE + DQ_BITS)) begin
      res_data[5:0]   = res_rd.tap;
      res_data[13:8]  = res_wr.tap;
      res_data[22:16] = res_rd.trained ? eye_width(res_rd.low, res_rd.high) : '0;
      res_data[30:24] = res_wr.trained ? eye_width(res_wr.low, res_wr.high) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_res_data <= '0;
    end else if (i_res_req) begin
      o_res_data <= res_data;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_tap_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_bit_we && i_tap_we));

  a_lane_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_gate_we |-> i_gate_lane < LANE_W'(NUM_LANES));
`endif

endmodule
