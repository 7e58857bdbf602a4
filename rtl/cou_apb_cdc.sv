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
  // The APB side raises req_r with the transfer held in write_r, addr_r and
  // wdata_r, and keeps all four stable until it has seen ack_r high. The core
  // side sees req_r through a synchronizer, sends one o_reg_req pulse to the
  // register file, which answers with o_reg_ack and the read data exactly one
  // cycle later, holds that data in rdata_r and raises ack_r. It drops ack_r
  // once req_r has fallen. The core side also exports core_run_r, low while
  // the core is in reset and until it has seen req_r low afterwards, so that
  // a request held across a core reset always ends with PSLVERR on the APB
  // side and is never carried out by the core.

  // ===========================================================================
  // Parameters and states
  // ===========================================================================
  // APB-side idle cycles with the acknowledge low before the first transfer
  // after an APB reset. This lets the acknowledge of an abandoned transfer
  // reach the APB side and fall again, for i_pclk no faster than i_clk.
  localparam int SETTLE_CYCLES = 4;
  localparam int SETTLE_W = 3;

  // A request already raised ends with PSLVERR only after the core has been
  // seen out of service for this many APB cycles. A shorter low pulse is a
  // core reset that ended before the request reached the core, which then
  // carries the request out. This holds for i_pclk no faster than i_clk.
  localparam int RESET_SEEN_CYCLES = 12;
  localparam int RESET_SEEN_W = 4;

  typedef enum logic [1:0] {
    APB_IDLE = 2'd0,
    APB_WAIT = 2'd1,
    APB_RESP = 2'd2
  } apb_state_e;

  typedef enum logic [1:0] {
    CORE_STALE  = 2'd0,
    CORE_IDLE   = 2'd1,
    CORE_ACCESS = 2'd2,
    CORE_DONE   = 2'd3
  } core_state_e;

  // ===========================================================================
  // Signals
  // ===========================================================================
  // APB side
  apb_state_e                     apb_state_r;
  apb_state_e                     apb_state_nxt;
  logic                           req_r;
  logic                           req_nxt;
  logic                           write_r;
  logic                           write_nxt;
  logic        [  APB_ADDR_W-1:0] addr_r;
  logic        [  APB_ADDR_W-1:0] addr_nxt;
  logic        [  APB_DATA_W-1:0] wdata_r;
  logic        [  APB_DATA_W-1:0] wdata_nxt;
  logic        [  APB_DATA_W-1:0] prdata_r;
  logic        [  APB_DATA_W-1:0] prdata_nxt;
  logic                           pslverr_r;
  logic                           pslverr_nxt;
  logic        [    SETTLE_W-1:0] settle_r;
  logic        [    SETTLE_W-1:0] settle_nxt;
  logic        [RESET_SEEN_W-1:0] down_r;
  logic        [RESET_SEEN_W-1:0] down_nxt;
  logic                           ack_sync;
  logic                           core_run_sync;
  logic                           apb_access;

  // Core side
  core_state_e                    core_state_r;
  core_state_e                    core_state_nxt;
  logic                           ack_r;
  logic                           ack_nxt;
  logic                           core_run_r;
  logic                           core_run_nxt;
  logic        [  APB_DATA_W-1:0] rdata_r;
  logic        [  APB_DATA_W-1:0] rdata_nxt;
  logic                           req_sync;

  // ===========================================================================
  // Synchronizers
  // ===========================================================================
  // The acknowledge resets to 1 on the APB side: after an APB reset the core
  // may still be acknowledging the abandoned transfer, so it must be seen low
  // before a new request is raised.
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
  ) u_sync_core_run (
      .i_clk  (i_pclk),
      .i_rst_n(i_prst_n),
      .i_d    (core_run_r),
      .o_q    (core_run_sync)
  );

  // The request resets to 1 on the core side, so a request still high when a
  // core reset ends is treated as stale until it has been seen low.
  cou_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (req_r),
      .o_q    (req_sync)
  );

  // ===========================================================================
  // APB side
  // ===========================================================================
  assign apb_access = i_psel && i_penable;

  always_comb begin
    apb_state_nxt = apb_state_r;
    req_nxt       = req_r;
    write_nxt     = write_r;
    addr_nxt      = addr_r;
    wdata_nxt     = wdata_r;
    prdata_nxt    = prdata_r;
    pslverr_nxt   = pslverr_r;
    settle_nxt    = settle_r;
    down_nxt      = '0;

    // Settle count after reset
    if (settle_r != SETTLE_W'(SETTLE_CYCLES)) begin
      settle_nxt = ack_sync ? '0 : settle_r + 1'b1;
    end

    unique case (apb_state_r)
      APB_IDLE: begin
        if (i_psel && !ack_sync && (settle_r == SETTLE_W'(SETTLE_CYCLES))) begin
          write_nxt = i_pwrite;
          addr_nxt  = i_paddr;
          wdata_nxt = i_pwdata;
          if (core_run_sync) begin
            req_nxt       = 1'b1;
            apb_state_nxt = APB_WAIT;
          end else begin
            prdata_nxt    = '0;
            pslverr_nxt   = 1'b1;
            apb_state_nxt = APB_RESP;
          end
        end
      end

      APB_WAIT: begin
        if (ack_sync) begin
          req_nxt       = 1'b0;
          prdata_nxt    = write_r ? '0 : rdata_r;
          pslverr_nxt   = 1'b0;
          apb_state_nxt = APB_RESP;
        end else if (!core_run_sync) begin
          down_nxt = down_r + 1'b1;
          if (down_r == RESET_SEEN_W'(RESET_SEEN_CYCLES - 1)) begin
            req_nxt       = 1'b0;
            prdata_nxt    = '0;
            pslverr_nxt   = 1'b1;
            apb_state_nxt = APB_RESP;
          end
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
      apb_state_r <= APB_IDLE;
      req_r       <= 1'b0;
      write_r     <= 1'b0;
      addr_r      <= '0;
      wdata_r     <= '0;
      prdata_r    <= '0;
      pslverr_r   <= 1'b0;
      settle_r    <= '0;
      down_r      <= '0;
    end else begin
      apb_state_r <= apb_state_nxt;
      req_r       <= req_nxt;
      write_r     <= write_nxt;
      addr_r      <= addr_nxt;
      wdata_r     <= wdata_nxt;
      prdata_r    <= prdata_nxt;
      pslverr_r   <= pslverr_nxt;
      settle_r    <= settle_nxt;
      down_r      <= down_nxt;
    end
  end

  // PREADY is gated by the reset input so that it is low from the first
  // cycle of an APB reset, whatever the state flops hold.
  assign o_pready  = i_prst_n && (apb_state_r == APB_RESP) && apb_access;
  assign o_prdata  = (apb_state_r == APB_RESP) ? prdata_r : '0;
  assign o_pslverr = (apb_state_r == APB_RESP) && pslverr_r;

  // ===========================================================================
  // Core side
  // ===========================================================================
  always_comb begin
    core_state_nxt = core_state_r;
    ack_nxt        = ack_r;
    rdata_nxt      = rdata_r;

    unique case (core_state_r)
      CORE_STALE: begin
        if (!req_sync) begin
          core_state_nxt = CORE_IDLE;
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

      default: begin
        core_state_nxt = CORE_STALE;
      end
    endcase

    core_run_nxt = (core_state_nxt != CORE_STALE);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_state_r <= CORE_STALE;
      ack_r        <= 1'b0;
      core_run_r   <= 1'b0;
      rdata_r      <= '0;
    end else begin
      core_state_r <= core_state_nxt;
      ack_r        <= ack_nxt;
      core_run_r   <= core_run_nxt;
      rdata_r      <= rdata_nxt;
    end
  end

  // The transfer fields come straight from the APB-side flops. They are
  // stable from before req_r rises until after ack_r is seen, so they are
  // only sampled by the core inside that window.
  assign o_reg_req   = i_rst_n && (core_state_r == CORE_IDLE) && req_sync;
  assign o_reg_write = write_r;
  assign o_reg_addr  = addr_r;
  assign o_reg_wdata = wdata_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Transfer fields held while the request is up
  property p_req_stable;
    @(posedge i_pclk) disable iff (!i_prst_n) req_r && $past(
        req_r
    ) |-> $stable(
        addr_r
    ) && $stable(
        wdata_r
    ) && $stable(
        write_r
    );
  endproperty
  a_req_stable :
  assert property (p_req_stable);

  // A response is only given in the access phase
  a_pready_access :
  assert property (@(posedge i_pclk) disable iff (!i_prst_n) o_pready |-> i_psel && i_penable);

  // No request raised while the acknowledge is still up
  a_req_after_ack_low :
  assert property (@(posedge i_pclk) disable iff (!i_prst_n) $rose(req_r) |-> !$past(ack_sync));

  // Register file answers one cycle after each request
  a_reg_ack_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_req |=> i_reg_ack);

  a_reg_ack_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg_ack |-> $past(o_reg_req));

  // Acknowledge only while the core is running
  a_ack_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r |-> core_run_r);
`endif

endmodule
