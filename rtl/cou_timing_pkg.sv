// =============================================================================
// cou_timing_pkg.sv : tracker counter types and load helpers
// =============================================================================

package cou_timing_pkg;
  import cou_pkg::*;

  // Every wait counter holds the tCK still to run from phase 0 of the current
  // grant cycle. A command in phase p passes a counter when it is at most p,
  // and the same counter at most p + 2 means phase p of the next cycle.
  localparam int CYCLE_TCK = NUM_PHASES;
  localparam int NUM_SLACK = 2 * NUM_PHASES;
  localparam int FAW_ACTS = 4;
  localparam int WAIT_W = SHORT_T_W + 2;
  localparam int SUM_W = TIMING_W + 1;
  localparam int SHORT_MAX = (1 << SHORT_T_W) - 1;
  localparam int WAIT_MAX = 3 * SHORT_MAX + 1;
  localparam int BUS_MAX = SHORT_MAX + 1;

  // Write slots blocked by earlier read bursts, in tCK from phase 0 of the
  // next cycle. 128 covers RL - WL for every RL that RD_LAT can cover, and a
  // read whose window lies beyond it blocks writes until its burst ends.
  localparam int BUS_WINDOW = 128;

  typedef logic [SHORT_T_W-1:0] short_wait_t;
  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [BUS_WINDOW-1:0] bus_window_t;
  typedef logic [NUM_SLACK-1:0] slack_done_t;

  typedef enum logic [1:0] {
    BANK_CLOSED  = 2'd0,
    BANK_OPEN    = 2'd1,
    BANK_REFRESH = 2'd2
  } bank_state_e;

  // Counter loads for a command in one phase, each already reduced by the
  // cycle that passes before the counter is next read
  typedef struct packed {
    wait_t       act_act;
    wait_t       pre_act;
    short_wait_t act_pre;
    short_wait_t act_rd;
    short_wait_t act_wr;
    short_wait_t rrd_other;
    short_wait_t rrd_group;
    short_wait_t faw;
    short_wait_t ref_ref;
    tck_t        ref_bank;
  } row_load_t;

  typedef struct packed {
    wait_t       rda_act;
    wait_t       wra_act;
    wait_t       rd_pre;
    wait_t       wr_pre;
    short_wait_t ccd_other;
    short_wait_t ccd_group;
    short_wait_t rd_wr;
    wait_t       wr_rd;
    wait_t       rd_bus_wr;
    wait_t       wr_bus_rd;
    wait_t       same_bus;
  } col_load_t;

  // Slacks that each load exceeds, for a command not yet in its counter
  typedef struct packed {
    slack_done_t act_act;
    slack_done_t pre_act;
    slack_done_t act_pre;
    slack_done_t act_rd;
    slack_done_t act_wr;
    slack_done_t rrd_other;
    slack_done_t rrd_group;
    slack_done_t ref_ref;
    slack_done_t ref_bank;
  } row_over_t;

  typedef struct packed {
    slack_done_t rda_act;
    slack_done_t wra_act;
    slack_done_t rd_pre;
    slack_done_t wr_pre;
    slack_done_t ccd_other;
    slack_done_t ccd_group;
    slack_done_t rd_wr;
    slack_done_t wr_rd;
    slack_done_t rd_bus_wr;
    slack_done_t wr_bus_rd;
    slack_done_t same_bus;
  } col_over_t;

  // Legality of each command per phase of the current cycle, and per bank
  // where the command names one
  typedef struct packed {
    logic [NUM_PHASES-1:0][NUM_BANKS-1:0] act;
    logic [NUM_PHASES-1:0][NUM_BANKS-1:0] pre;
    logic [NUM_PHASES-1:0][NUM_BANKS-1:0] rd;
    logic [NUM_PHASES-1:0][NUM_BANKS-1:0] wr;
    logic [NUM_PHASES-1:0][NUM_BANKS-1:0] refpb;
    logic [NUM_PHASES-1:0]                prea;
    logic [NUM_PHASES-1:0]                mrs;
  } legal_t;

  function automatic sum_t larger(sum_t first, sum_t second);
    return (first > second) ? first : second;
  endfunction

  // Load for an interval starting in the given phase: interval + phase - 2,
  // saturating at zero
  function automatic sum_t phase_load(sum_t interval, logic phase);
    sum_t offset;
    offset = interval + sum_t'(phase);
    return (offset > sum_t'(CYCLE_TCK)) ? offset - sum_t'(CYCLE_TCK) : '0;
  endfunction

  // Load for the data-bus gap between bursts of different latency,
  // first_lat + 2 - second_lat + phase - 2, saturating at zero
  function automatic sum_t bus_load(short_tck_t first_lat, short_tck_t second_lat, logic phase);
    sum_t ahead;
    ahead = sum_t'(first_lat) + sum_t'(phase);
    return (ahead > sum_t'(second_lat)) ? ahead - sum_t'(second_lat) : '0;
  endfunction

  // One cycle of draining, saturating at zero
  function automatic tck_t cycle_less(tck_t value);
    return (value > tck_t'(CYCLE_TCK)) ? value - tck_t'(CYCLE_TCK) : '0;
  endfunction

  // One cycle of draining, then the larger of that and a new load
  function automatic tck_t wait_next(tck_t value, logic load, tck_t interval);
    tck_t drained;
    drained = cycle_less(value);
    return (load && (interval > drained)) ? interval : drained;
  endfunction

  function automatic slack_done_t slack_over(tck_t interval);
    slack_done_t over;
    for (int s = 0; s < NUM_SLACK; s++) begin
      over[s] = interval > tck_t'(s);
    end
    return over;
  endfunction

  // Slacks that a load of the previous cycle still holds, before it reaches
  // its counter
  function automatic slack_done_t load_held(logic load, slack_done_t over);
    return {NUM_SLACK{load}} & over;
  endfunction

  function automatic logic wait_done(tck_t value, logic [1:0] slack);
    return value <= tck_t'(slack);
  endfunction

  // wait_done of wait_next for every slack, without the wide compare on the
  // next value. The drained value is at most s exactly when the current one
  // is at most s + CYCLE_TCK, and a load only matters when it exceeds s.
  function automatic slack_done_t done_next(tck_t value, logic load, tck_t interval);
    slack_done_t done;
    for (int s = 0; s < NUM_SLACK; s++) begin
      done[s] = (value <= tck_t'(s + CYCLE_TCK)) && !(load && (interval > tck_t'(s)));
    end
    return done;
  endfunction

endpackage
