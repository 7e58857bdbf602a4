// =============================================================================
// cou_apb_cdc.sv : APB slave and request/acknowledge bridge to the core
// =============================================================================

module cou_apb_cdc
  import cou_pkg::*;
(
    // APB domain
    input  logic                  i_pclk,
    input  logic                  i_prst_n,
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Core domain
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic                  o_reg_req,
    output logic                  o_reg_write,
    output logic [APB_ADDR_W-1:0] o_reg_addr,
    output logic [APB_DATA_W-1:0] o_reg_wdata,
    input  logic                  i_reg_ack,
    input  logic [APB_DATA_W-1:0] i_reg_rdata
);

  // Bridge protocol
  //
  // A four-phase handshake carries one transfer at a time: the APB side
  // raises req_r with the transfer held in write_r, addr_r and wdata_r, the
  // core side makes the access and raises ack_r with rdata_r and error_r, the
  // APB side takes the response and drops req_r, and the core side drops
  // ack_r. The transfer completes on APB only once ack_r is seen low again.
  // Nothing in the bridge counts cycles of the other clock, so its logic
  // works at any ratio of i_pclk to i_clk.
  //
  // After an APB reset the APB side runs a flush handshake (flush_r, then
  // flush_ack_r) before its first transfer. The core side drops ack_r and
  // discards any access in progress when it sees flush_r, so no acknowledge
  // of an abandoned transfer can answer a later one.
  //
  // A core reset leaves ack_r, rdata_r and error_r as they are. An
  // acknowledge already on its way to the APB side keeps its response and
  // falls only after the reset, and a transfer not yet acknowledged is
  // answered after it, so a transfer in flight completes after the reset.
  // After the reset the core side waits for its request synchronizer to
  // settle and refuses a request that is still high with error_r set and no
  // access, because that request may straddle the reset.

  // ===========================================================================
  // States
  // ===========================================================================
  localparam int SETTLE_CYCLES = 2;
  localparam int SETTLE_W = 2;

  typedef enum logic [2:0] {
    APB_FLUSH     = 3'd0,
    APB_FLUSH_END = 3'd1,
    APB_IDLE      = 3'd2,
    APB_WAIT      = 3'd3,
    APB_ACK_LOW   = 3'd4,
    APB_RESP      = 3'd5
  } apb_state_e;

  typedef enum logic [2:0] {
    CORE_STALE  = 3'd0,
    CORE_IDLE   = 3'd1,
    CORE_ACCESS = 3'd2,
    CORE_DONE   = 3'd3,
    CORE_FLUSH  = 3'd4
  } core_state_e;

  // ===========================================================================
  // Signals
  // ===========================================================================
  // APB side
  apb_state_e                   apb_state_r;
  apb_state_e                   apb_state_nxt;
  logic                         req_r;
  logic                         req_nxt;
  logic                         flush_r;
  logic                         flush_nxt;
  logic        [APB_ADDR_W-1:0] addr_r;
  logic        [APB_ADDR_W-1:0] addr_nxt;
  logic                         write_r;
  logic                         write_nxt;
  logic        [APB_DATA_W-1:0] wdata_r;
  logic        [APB_DATA_W-1:0] wdata_nxt;
  logic        [APB_DATA_W-1:0] prdata_r;
  logic        [APB_DATA_W-1:0] prdata_nxt;
  logic                         pslverr_r;
  logic                         pslverr_nxt;
  logic                         ack_sync;
  logic                         flush_ack_sync;
  logic                         core_run_sync;
  logic                         apb_access;

  // Core side
  core_state_e                  core_state_r;
  core_state_e                  core_state_nxt;
  logic                         ack_r;
  logic                         ack_nxt;
  logic                         error_r;
  logic                         error_nxt;
  logic                         flush_ack_r;
  logic                         core_run_r;
  logic                         core_run_nxt;
  logic        [  SETTLE_W-1:0] settle_r;
  logic        [  SETTLE_W-1:0] settle_nxt;
  logic        [APB_DATA_W-1:0] rdata_r;
  logic        [APB_DATA_W-1:0] rdata_nxt;
  logic                         req_sync;
  logic                         flush_sync;
  logic                         settled;

  // ===========================================================================
  // Synchronizers
  // ===========================================================================
  // The acknowledge resets to 1 on the APB side, so that it must be seen low
  // before the first request.
  cou_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync_ack (
      .i_clk  (i_pclk),
      .i_rst_n(i_prst_n),
      .i_d    (ack_r),
      .o_q    (ack_sync)
  );

  cou_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_flush_ack (
      .i_clk  (i_pclk),
      .i_rst_n(i_prst_n),
      .i_d    (flush_ack_r),
      .o_q    (flush_ack_sync)
  );

  cou_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_core_run (
      .i_clk  (i_pclk),
      .i_rst_n(i_prst_n),
      .i_d    (core_run_r),
      .o_q    (core_run_sync)
  );

  cou_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (req_r),
      .o_q    (req_sync)
  );

  cou_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_flush (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (flush_r),
      .o_q    (flush_sync)
  );

  // ===========================================================================
  // APB side
  // ===========================================================================
  assign apb_access = i_psel && i_penable;

  always_comb begin
    apb_state_nxt = apb_state_r;
    req_nxt       = req_r;
    flush_nxt     = flush_r;
    write_nxt     = write_r;
    addr_nxt      = addr_r;
    wdata_nxt     = wdata_r;
    prdata_nxt    = prdata_r;
    pslverr_nxt   = pslverr_r;

    unique case (apb_state_r)
      APB_FLUSH: begin
        if (flush_ack_sync) begin
          flush_nxt     = 1'b0;
          apb_state_nxt = APB_FLUSH_END;
        end
      end

      APB_FLUSH_END: begin
        if (!flush_ack_sync) begin
          apb_state_nxt = APB_IDLE;
        end
      end

      // The fields change only while ack_r is seen low, when the core no
      // longer sees the previous request. A transfer is refused at once only
      // in its setup phase. One that waits into its access phase has begun
      // before the core reset was seen, so it waits for the reset to end.
      APB_IDLE: begin
        if (i_psel && !i_penable && !core_run_sync) begin
          prdata_nxt    = '0;
          pslverr_nxt   = 1'b1;
          apb_state_nxt = APB_RESP;
        end else if (i_psel && core_run_sync && !ack_sync) begin
          write_nxt     = i_pwrite;
          addr_nxt      = i_paddr;
          wdata_nxt     = i_pwdata;
          req_nxt       = 1'b1;
          apb_state_nxt = APB_WAIT;
        end
      end

      APB_WAIT: begin
        if (ack_sync) begin
          req_nxt       = 1'b0;
          prdata_nxt    = (write_r || error_r) ? '0 : rdata_r;
          pslverr_nxt   = error_r;
          apb_state_nxt = APB_ACK_LOW;
        end
      end

      APB_ACK_LOW: begin
        if (!ack_sync) begin
          apb_state_nxt = APB_RESP;
        end
      end

      APB_RESP: begin
        if (apb_access) begin
          apb_state_nxt = APB_IDLE;
        end
      end

      default: begin
        apb_state_nxt = APB_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_pclk) begin
    if (!i_prst_n) begin
      apb_state_r <= APB_FLUSH;
      req_r       <= 1'b0;
      flush_r     <= 1'b1;
      prdata_r    <= '0;
      pslverr_r   <= 1'b0;
    end else begin
      apb_state_r <= apb_state_nxt;
      req_r       <= req_nxt;
      flush_r     <= flush_nxt;
      prdata_r    <= prdata_nxt;
      pslverr_r   <= pslverr_nxt;
    end
  end

  // The transfer fields are data, not control state. They hold through an
  // APB reset, so the core still sees the request as presented until req_r
  // low reaches it.
  always_ff @(posedge i_pclk) begin
    if (i_prst_n) begin
      write_r <= write_nxt;
      addr_r  <= addr_nxt;
      wdata_r <= wdata_nxt;
    end
  end

  // PREADY comes from the state alone, without PSEL or PENABLE. RESP is only
  // entered after a setup phase, so the master is in its access phase there.
  // It is gated by the reset input so that it is low from the first cycle of
  // an APB reset, whatever the state flops hold.
  assign o_pready  = i_prst_n && (apb_state_r == APB_RESP);
  assign o_prdata  = (apb_state_r == APB_RESP) ? prdata_r : '0;
  assign o_pslverr = (apb_state_r == APB_RESP) && pslverr_r;

  // ===========================================================================
  // Core side
  // ===========================================================================
  assign settled   = (settle_r == SETTLE_W'(SETTLE_CYCLES));

  always_comb begin
    core_state_nxt = core_state_r;
    ack_nxt        = ack_r;
    error_nxt      = error_r;
    rdata_nxt      = rdata_r;
    settle_nxt     = settled ? settle_r : settle_r + 1'b1;

    unique case (core_state_r)
      // A request seen high once the synchronizer has settled keeps an
      // acknowledge held through the reset, or else is refused.
      CORE_STALE: begin
        if (settled) begin
          if (req_sync) begin
            if (!ack_r) begin
              ack_nxt   = 1'b1;
              error_nxt = 1'b1;
            end
            core_state_nxt = CORE_DONE;
          end else begin
            ack_nxt        = 1'b0;
            core_state_nxt = CORE_IDLE;
          end
        end
      end

      CORE_IDLE: begin
        if (req_sync) begin
          core_state_nxt = CORE_ACCESS;
        end
      end

      // A request withdrawn by an APB reset while the access was made is
      // not acknowledged.
      CORE_ACCESS: begin
        if (i_reg_ack) begin
          rdata_nxt = i_reg_rdata;
          error_nxt = 1'b0;
          if (req_sync) begin
            ack_nxt        = 1'b1;
            core_state_nxt = CORE_DONE;
          end else begin
            core_state_nxt = CORE_IDLE;
          end
        end
      end

      CORE_DONE: begin
        if (!req_sync) begin
          ack_nxt        = 1'b0;
          core_state_nxt = CORE_IDLE;
        end
      end

      // The APB side holds its request low from its reset to the end of the
      // flush, so the core returns straight to idle.
      CORE_FLUSH: begin
        if (!flush_sync) begin
          core_state_nxt = CORE_IDLE;
        end
      end

      default: begin
        core_state_nxt = CORE_STALE;
      end
    endcase

    // A flush discards the transfer in progress and its acknowledge
    if (flush_sync) begin
      ack_nxt        = 1'b0;
      core_state_nxt = CORE_FLUSH;
    end

    core_run_nxt = (core_state_nxt != CORE_STALE);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_state_r <= CORE_STALE;
      flush_ack_r  <= 1'b0;
      core_run_r   <= 1'b0;
      settle_r     <= '0;
    end else begin
      core_state_r <= core_state_nxt;
      flush_ack_r  <= (core_state_nxt == CORE_FLUSH);
      core_run_r   <= core_run_nxt;
      settle_r     <= settle_nxt;
    end
  end

  // The acknowledge and its response hold through a core reset, because the
  // APB side may be sampling them. An acknowledge left high from power-up
  // falls in the flush that follows the first APB reset.
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      ack_r   <= ack_nxt;
      error_r <= error_nxt;
      rdata_r <= rdata_nxt;
    end
  end

  // The transfer fields come straight from the APB-side flops. They are
  // stable from before req_r rises until ack_r is seen low, which is after
  // the core has seen req_r low, so the core samples them inside that window.
  // The request is not gated by i_rst_n. In the first cycle of a core reset
  // the register file drops it, because it registers the request with a
  // reset.
  assign o_reg_req   = (core_state_r == CORE_IDLE) && req_sync && !flush_sync;
  assign o_reg_write = write_r;
  assign o_reg_addr  = addr_r;
  assign o_reg_wdata = wdata_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Transfer fields held while the request is up
  a_req_stable :
  assert property (@(posedge i_pclk) disable iff (!i_prst_n) req_r && $past(
      req_r
  ) |-> $stable(
      addr_r
  ) && $stable(
      wdata_r
  ) && $stable(
      write_r
  ));

  // A response is only given in the access phase
  a_pready_access :
  assert property (@(posedge i_pclk) disable iff (!i_prst_n) o_pready |-> i_psel && i_penable);

  // No request raised while the acknowledge is still up, or during a flush
  a_req_after_ack_low :
  assert property (@(posedge i_pclk) disable iff (!i_prst_n) $rose(req_r) |-> !$past(ack_sync));
  a_no_req_in_flush :
  assert property (@(posedge i_pclk) disable iff (!i_prst_n) flush_r |-> !req_r);

  // Transfer fields held while the core sees the request
  a_fields_stable_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_sync && $past(
      req_sync
  ) && (core_state_r inside {CORE_IDLE, CORE_ACCESS}) |-> $stable(
      addr_r
  ) && $stable(
      wdata_r
  ) && $stable(
      write_r
  ));

  // Register file answers two or three cycles after each request
  a_reg_ack_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_req |-> ##[2:3] i_reg_ack);

  a_reg_ack_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg_ack |-> $past(
      o_reg_req, 2
  ) || $past(
      o_reg_req, 3
  ));

  // Acknowledge only while the core is running or holding the reset's
  // acknowledge, and never during a flush
  a_ack_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ack_r |-> core_run_r || (core_state_r == CORE_STALE));
  a_ack_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_ack_r |-> !ack_r);

  // The error flag holds while acknowledged
  a_error_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r && $past(
      ack_r
  ) |-> $stable(
      error_r
  ) && $stable(
      rdata_r
  ));
`endif

endmodule
