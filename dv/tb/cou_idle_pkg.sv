// =============================================================================
// cou_idle_pkg.sv : idle data-bus cycle counts and their report
// =============================================================================

package cou_idle_pkg;
  import cou_pkg::*;

  // ===========================================================================
  // Causes
  // ===========================================================================
  typedef enum int {
    IDLE_ROW_PATH,
    IDLE_REFRESH,
    IDLE_RETURN_FULL,
    IDLE_QUEUE_EMPTY,
    IDLE_MISS_PRE_WAIT,
    IDLE_MISS_PRE_LATE,
    IDLE_MISS_TRP,
    IDLE_ACT_TRRD,
    IDLE_ACT_TRC,
    IDLE_ACT_TFAW,
    IDLE_ACT_LATE,
    IDLE_TRCD,
    IDLE_TCCDL,
    IDLE_TCCDS,
    IDLE_TURN,
    IDLE_NO_OFFER,
    IDLE_OFFER_HELD,
    IDLE_REFUSED,
    NUM_IDLE
  } idle_e;

  // Text of each cause and the group it is reported under
  function automatic string idle_name(idle_e cause);
    case (cause)
      IDLE_ROW_PATH:      return "column slot held by the row path";
      IDLE_REFRESH:       return "bank blocked or refreshing";
      IDLE_RETURN_FULL:   return "queue empty, AR waits for return space";
      IDLE_QUEUE_EMPTY:   return "queue empty";
      IDLE_MISS_PRE_WAIT: return "miss, PRE waits for tRAS or tRTP";
      IDLE_MISS_PRE_LATE: return "miss, PRE legal but not issued";
      IDLE_MISS_TRP:      return "miss, ACT waits for tRP";
      IDLE_ACT_TRRD:      return "ACT waits for tRRDS or tRRDL";
      IDLE_ACT_TRC:       return "ACT waits for tRC";
      IDLE_ACT_TFAW:      return "ACT waits for tFAW";
      IDLE_ACT_LATE:      return "ACT legal but not issued";
      IDLE_TRCD:          return "hit waits for tRCDRD";
      IDLE_TCCDL:         return "hit waits for tCCDL";
      IDLE_TCCDS:         return "hit waits for tCCDS";
      IDLE_TURN:          return "hit waits for a bus turnaround";
      IDLE_NO_OFFER:      return "hit legal, no column offer";
      IDLE_OFFER_HELD:    return "hit legal, offer held on another bank";
      IDLE_REFUSED:       return "hit legal, offer not granted";
      default:            return "unknown";
    endcase
  endfunction

  function automatic string idle_group(idle_e cause);
    case (cause)
      IDLE_ROW_PATH:                           return "row window";
      IDLE_REFRESH:                            return "refresh";
      IDLE_RETURN_FULL:                        return "return space";
      IDLE_QUEUE_EMPTY:                        return "queue empty";
      IDLE_MISS_PRE_WAIT, IDLE_MISS_TRP:       return "page miss";
      IDLE_ACT_TRRD, IDLE_TRCD:                return "act not ready";
      IDLE_ACT_TRC:                            return "tRC";
      IDLE_ACT_TFAW:                           return "tFAW";
      IDLE_TCCDL, IDLE_TCCDS, IDLE_TURN:       return "column spacing";
      default:                                 return "other";
    endcase
  endfunction

  // ===========================================================================
  // Counts
  // ===========================================================================
  // The monitors count only while enabled. A column command is one burst
  // on the data bus, RL later, so a cycle without one is an idle bus cycle.
  bit     enabled;
  longint cycles        [NUM_PC];
  longint bursts        [NUM_PC];
  longint acts          [NUM_PC];
  longint idle          [NUM_PC][NUM_IDLE];
  longint idle_no_hit   [NUM_PC];
  longint idle_starved  [NUM_PC];
  longint queued_sum    [NUM_PC][NUM_REQS];
  longint space_cycles  [NUM_PC][NUM_PORTS];

  // AR of a port waiting for return space on a pseudo-channel, written by
  // the port monitors on the falling edge and read on the next rising edge
  bit     space_wait    [NUM_PORTS][NUM_PC];

  function automatic void clear();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      cycles[pc]       = 0;
      bursts[pc]       = 0;
      acts[pc]         = 0;
      idle_no_hit[pc]  = 0;
      idle_starved[pc] = 0;
      for (int k = 0; k < NUM_IDLE; k++) idle[pc][k] = 0;
      for (int r = 0; r < NUM_REQS; r++) queued_sum[pc][r] = 0;
      for (int p = 0; p < NUM_PORTS; p++) space_cycles[pc][p] = 0;
    end
  endfunction

  // ===========================================================================
  // Report
  // ===========================================================================
  function automatic real percent(longint part, longint whole);
    return (whole == 0) ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  function automatic void report(string tag);
    longint total_idle[NUM_PC];
    for (int pc = 0; pc < NUM_PC; pc++) begin
      total_idle[pc] = cycles[pc] - bursts[pc];
    end
    $display("%s idle data-bus cycles by cause (share of all cycles of the pseudo-channel)", tag);
    $display("  %-42s %-15s %14s %14s", "cause", "group", "PC0", "PC1");
    for (int k = 0; k < NUM_IDLE; k++) begin
      if (idle[0][k] + idle[1][k] == 0) continue;
      $display("  %-42s %-15s %6d %6.2f%% %6d %6.2f%%", idle_name(idle_e'(k)),
               idle_group(idle_e'(k)), idle[0][k], percent(idle[0][k], cycles[0]), idle[1][k],
               percent(idle[1][k], cycles[1]));
    end
    $display("  %-42s %-15s %6d %6.2f%% %6d %6.2f%%", "all idle cycles", "", total_idle[0],
             percent(total_idle[0], cycles[0]), total_idle[1], percent(total_idle[1], cycles[1]));
    for (int pc = 0; pc < NUM_PC; pc++) begin
      $display("%s PC%0d: %0d cycles, %0d bursts, %0d ACT (%.1f bursts per ACT), %0d idle cycles with no queued row hit, %0d with a port that had nothing queued",
               tag, pc, cycles[pc], bursts[pc], acts[pc],
               (acts[pc] == 0) ? 0.0 : real'(bursts[pc]) / real'(acts[pc]), idle_no_hit[pc],
               idle_starved[pc]);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (queued_sum[pc][p] == 0 && space_cycles[pc][p] == 0) continue;
        $display("%s PC%0d port %0d: %.1f requests queued on average, AR waiting for return space in %.1f%% of cycles",
                 tag, pc, p, (cycles[pc] == 0) ? 0.0 : real'(queued_sum[pc][p]) / real'(cycles[pc]),
                 percent(space_cycles[pc][p], cycles[pc]));
      end
    end
  endfunction

endpackage
