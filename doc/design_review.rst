.. ============================================================================
.. design_review.rst : review findings and the tests that cover them
.. ============================================================================

##############################
Courante-HBMC design review
##############################

.. sectnum::

Method
======

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it: operations that meet on the same
state, full queues, errors and resets in mid-operation, and the performance
budgets. A second review of the plan against the requirements followed. Every
fault that could be shown with a failing case is listed below with its
severity, the fix that was made in the plan or the reason for none, and the
test or run that covers it.

A test named in the last column is in the project. Test names refer to
dv/tests/top_tests.txt (top level), to a unit testbench (unit/test) or to a
proof of dv/formal (make formal). A test that is listed as a known failure in
the README says so here.

First review
============

The first review produced the findings below.

.. table:: First review findings

   === ================================ ======== ================================= ===================================
   #   Failing case                     Severity Fix                               Test or run
   === ================================ ======== ================================= ===================================
   1   A column read to a VBA that one  high     A held head gives up its DWRR     qos_arb/excl_col_head,
       port streams RD_row down waits            turn. Claims were later replaced: qos_arb/excl_row_head (unit),
       forever, because each freed row           a column head held by row         row_read_latency,
       entry admits the next RD_row.             ownership counts as pending, so   row_starve_mirror,
       The mirror case starves a row             no further row on its VBA is      train_claim_vba7,
       request, and drift probes starve          chosen, and the aged-row token    row_one_vba_stream (top level),
       behind a VBA-7 stream.                    bounds a row's wait               fv_qos
   2   Crossed WR_row pattern on two    high     Write-buffer space is allocated   crossed_wr_row (top level)
       ports fills both write buffers            at AW acceptance in AW order, W
       with writes whose data waits              data enters before admission, a
       behind the other port. B could            piece is offered only with its
       precede WLAST.                            data, B waits for WLAST and
                                                 admission
   3   Write then read of one address:  high     A read or RMW held by a hazard,   write_then_read,
       the read waits on the hazard and          a bank wanted by the row path or  write_read_load (top level),
                                                                                   col_sched/wr_then_rd (unit)
       the write waits for a watermark.          refresh, and the write age cap
                                                 force the write out
   4   Refresh at its cap while hits    high     At the cap the VBA is closed to   col_sched/bank_block,
       keep a bank open deadlocks.               admission, the column path        refresh/cap_rows (unit),
                                                 precharges whatever hits are      refresh_cap_hits (top level),
                                                 queued, and the batch issues      fv_refresh
                                                 within a stated bound
   5   Row-hinted write with a          high     WR_row is offered only with all   row_hint (top level)
       partially strobed word loses              64 beats, and is demoted to 64
       bytes or its check bits.                  column writes if any word is
                                                 partially strobed
   6   RMW read with a double-bit error high     The merged word is written with   poison (top level),
       is rewritten with fresh check             poisoned check bits, logged, and  datapath/poison (unit)
       bits, so bad data reads as good.          raises the interrupt
   7   Core reset during traffic        high     After a core reset: discard read  core_reset_traffic,
       shifts read tags, leaves banks            data for the maximum latency,     core_reset_after_b,
                                                                                   reset_recovery (top level),
                                                                                   timing/arb_recovery (unit),
       open inside tRAS and forgets              wait out tRAS, tRC and tWR, PREA, refresh_core_reset,
       owed refresh.                             refresh every VBA, then train     train_reset_traffic (top level)
   8   Write eye drifts 2.48 taps while high     Write eyes are probed directly    train_drift_write (top level):
       only read edges are probed.               with probe writes and read-backs  worst 1.60 taps, 0 errors, 0.641%
                                                 at both edges every 6 us at most  with turnarounds and commits;
                                                                                   maint unit testbench
   9   The 600-cycle latency budget     high     At most two pending row requests  row_read_latency (worst 376),
       missed four row sequences and a           per VBA. The bound is an explicit row_read_latency_forced (worst
       forced batch.                             sum (575 cycles)                  478), row_read_latency_passes
                                                                                   (worst 476), see finding 21 of
                                                                                   the verification findings
   10  Odd tRRDS or tRREFD with a held  medium   Offsets derive from programmed    timing/rand_tracker (unit).
       phase breaks fixed column                 values and actual activate times  row_gen/pipeline_rd (unit),
       offsets.                                                                    row_stream_odd (top level)
   11  A hot page reread by two ports   medium   The run of hits on a bank while   col_sched/hot_page (unit),
       starves a miss to that bank.              an older miss waits is capped     hot_page (top level)
   12  Uncharged aged admissions        medium   Aged admissions are charged and   qos_arb/age_charge (unit)
       distort shares.                           the deficit may go negative
   13  Moving main taps to the eye      medium   Probe-tap sets selected per burst train_drift_collide (top level):
       edges disturbs nearby client              by its probe-set number; main     0 commits on a data window,
       bursts.                                   taps move one tap at most, at a   0.895%; fv_drift
                                                 commit in an idle data cycle
   14  The share argument used the      medium   The specification bounds each     shares_8422 (top level),
       whole back-end backlog against            port's backlog through its        qos_arb/shares (unit)
       a weight-2 port's margin.                 reservations and DWRR order
   === ================================ ======== ================================= ===================================

Second review
=============

The second review worked six cases through the plan. Each is entered here
with the outcome on the design as it stands.

.. table:: Second review findings

   === ================================ ======== ================================= ===================================
   #   Failing case                     Severity Fix or reason                     Test or run
   === ================================ ======== ================================= ===================================
   1   Training starts while a client   high     Client heads are stopped while    qos_arb/train_stop (unit), ordering
       row head holds a claim on VBA 7.          training runs. Claims are gone,   model (make model),
       The claim outlives the stopped            and no row holds the aged-row     train_claim_vba7 and
       client and blocks the                     token during training             train_token_drop (top level)
       maintenance writes of training
       in the same VBA, so training
       never ends.
   2   A port that withholds W data     high     Each port owns write-buffer space withheld_w (top level)
       after many AWs fills the shared           in each pseudo-channel, enough
       write buffer, so other ports'             for its largest burst. AW waits
       AWs wait on its data.                     only on the port's own space
   3   With ECC disabled a partially    high     Every partially strobed word is   partial_write_ecc_off (top level)
       strobed word is written whole             written by read-modify-write,
       with the unstrobed bytes of               with or without ECC
       WDATA.
   4   A fixed poison pattern gives a   high     Poison inverts two bits of the    datapath/poison, datapath/codec
       data-dependent syndrome, so               correct check byte, so every      (unit), poison (top level)
       about 29% of poisoned words read          value reads as a double error
       as good or are miscorrected.
   5   A core reset right after a REFPB high     Recovery waits a fixed worst case timing/arb_recovery (unit),
       lets PREA and a new REFPB reach           that covers tRFCpb before PREA    core_reset_traffic,
                                                                                   refresh_core_reset (top level)
       a bank that is still refreshing.
   6   The weight-8 port cannot reach   medium   Return space is reserved when a   row_gen/weighted,
       its share when every port                 row read starts, and rows of one  row_gen/weighted_rounds,
       streams row reads, because its            VBA are chosen by the weighted    row_gen/vba_weighted (unit),
       two rows of return space wait             order                             shares_8422_rows (top level): port
       behind the row queue.                                                       0 gets 0.486 to 0.491
   === ================================ ======== ================================= ===================================

Verification findings
=====================

Verification of the RTL against the specification, and a review of the RTL,
found the faults below.

.. table:: Verification findings

   === ================================ ======== ================================= ===================================
   #   Failing case                     Severity Fix or reason                     Test or run
   === ================================ ======== ================================= ===================================
   1   Port 0 writes eight blocks under medium   B is sent at admission, as the    core_reset_after_b,
       read load and gets every B. A             architecture requires, so the     core_reset_traffic (top level)
       core reset two cycles later               specification now states that a
       drops the writes still queued,            core reset loses writes that have
       although the plan promised that           not reached the DRAM, B or not,
       answered writes survive.                  and that writes with a B survive
                                                 once traffic has stopped for the
                                                 drain time
   2   A core reset falls between a WR  medium   The write-data launch queue is    core_reset_traffic (top level),
       command and its write data. The           reset with the core, so the       with the device model storing
       DRAM stores whatever the PHY              burst is never sent. The          random bits for a cut write
       drives, and the block can read            specification now states that
       back as wrong data.                       such a block is undefined
   3   At 8/4/2/2 with all ports        high     A requester whose queue emptied   shares_8422 (top level),
       saturated, the shares were                less than 128 cycles ago and      qos_arb/shares_loop (unit)
       0.34/0.33/0.17/0.17. A refill             still has credit holds back the
       fired while the weight-8 port's           refill
       queue was briefly empty and
       clipped its unspent deficit at
       the cap.
   4   Three sources stream row-hit     high     A read older than the write age   col_sched/wr_stream_read (unit)
       writes and hold the write count           cap is urgent and turns the
       near the high watermark. A read           scheduler back to reads after
       to another bank waits 3,600               the current batch
       cycles, until the stream ends.
   5   A write miss to a bank held open medium   Each bank serves the two          col_sched/hot_page_write (unit),
       by a stream of read hits waits            directions in turn once both have hot_page (top level), Murphi
       until the hits stop, past the             an eligible request, and the hit  column-scheduler model
       write age cap.                            cap applies to a waiting miss of
                                                 either direction
   6   WR then RDA to one bank with     medium   cou_timing holds ACT, REFPB and   fv_timing (make formal), passing;
       tWTR + tRTP < tWR: the next ACT           MRS until tRP after the bank's    timing/rda_after_wr (unit)
       comes before the write recovery           latest RD or WR precharge
       of the WR has passed.                     condition
   7   Four ports stream 4 KB column    medium   Stage 2 of the scheduler prefers  read_stream_bw (top level): 1.964
       reads, two per pseudo-channel.            a bank group other than the one   beats per cycle with the column
       Each bank gets one RD in three            on offer, because the ready       scheduler's lead VBA
       cycles, and the total is 1.30 R           vectors do not yet show its
       beats per cycle against a target          grant. The rest of the gap is
       of 1.8.                                   admission filling the queue with
                                                 one port at a time
   8   At 8/4/2/2 with the refill hold  high     The refill hold was later         shares_8422 (top level),
       budgeted to 128 cycles between            removed: a refill happens         qos_arb/work_conserve,
       refills, the weight-8 port gets           whenever no eligible weighted     qos_arb/shares (unit)
       a share of 0.34, because it               head is covered, and admission is
       empties its queue many times              never idle while one could be
       between refills.                          admitted
   9   The shares at 8/4/2/2 held only  high     One deficit per requester for the shares_8422 (top level),
       through the refill hold, which            channel, charged on either        qos_arb/channel_shares,
       idled the data bus (1.54 of 2             pseudo-channel, weighted visits,  qos_arb/work_conserve (unit),
       beats per cycle) and raised the           and an uncovered head admitted    fv_qos
       latency sum to 1,488 cycles.              rather than admission left idle.
                                                 The refill hold is gone and the
                                                 sum is 464 cycles
   10  Four ports each send a RD_row to high     The row generator flags every VBA row_stream_util, row_random
       one VBA in the same cycles, and           that holds two row requests, and  (top level), qos_arb model
       admission lets three or four be           the arbiter holds a row head for
       pending there against the limit           such a VBA, and for one cycle
       of two.                                   after its own row admission to it
   11  Random row and column traffic:   medium   Close and block requests reach    row_random seeds 223 and 227
       the column scheduler offers PRE           the column scheduler only for     (top level)
       to a bank that the row path               banks the row path does not hold
       holds open, because the row               open
       generator or refresh asks for
       the bank to be closed.
   12  A batch is owed on a VBA with    high     A refresh need closes an open     col_sched/bank_need (unit),
       queued column reads. The column           bank once no hit is queued and no read_behind_write_stream (top
       scheduler keeps the closed bank           longer holds queued work off a    level); the row offer still held
       shut while the need lasts, and            closed bank, so the batch waits   the ACT back, see finding 14
       the batch waits for those reads,          for the reads, up to its cap
       so a read waits until the cap.
   13  A drift update is presented in   medium   Main taps change only at a        train_drift, train_drift_write
       the data-launch cycle of a                commit whose data cycle the       (top level): 0 step violations,
       client write, and applies the             command arbiter keeps free of     0 commits on a data window
       cycle after, while a phase-1              bursts (finding 19 of the review
       burst still runs.                         of the admission and drift
                                                 changes)
   14  Three ports stream writes to the high     Only a refresh block keeps an ACT col_sched/bank_need (unit),
       VBAs of PC0. An owed batch waits          off a bank. A need no longer caps read_behind_write_stream,
       for the column queue of its VBA,          the hit run, and a needed bank    shares_8422 (top level), and the
       while the column row offer keeps          opens again for requests queued   command-progress assertion of
       every ACT off the needed banks,           to it                             cou_hbmc_pc in every top-level test
       so neither moves until the cap
       and PC0 issues no command for
       about 16,000 cycles.
   15  A 64-byte write waits behind a   high     The column scheduler reports      write_read_load (top level)
       row read stream. It shows no              queued work that can issue
       offer until the stream pauses,            (o_work), and the command
       so the command arbiter closes             arbiter keeps the column window
       the column window at once, and            open for it
       a read behind the write waits
       2,148 cycles against 600.
   16  Reads and writes both past the   medium   A batch is counted from its first full_queues (top level)
       age cap alternate batches, and a          command
       write batch that first had to
       precharge and activate ends
       after one write.
   17  Under client traffic each eye is high     Each pseudo-channel runs its own  maint unit testbench, train_drift,
       probed every 32 to 62 us against          rounds, a round that falls due    train_drift_write,
       6 us. One engine served both              during another is kept, and a     train_reset_drift (top level), all
       pseudo-channels in turn, a round          round tracks both edges of every  passing
       that fell due during another was          eye and steps the main tap
       lost, and the fixed pair of               towards the centre of the tracked
       probes left a dead band of up to          window
       1.5 taps.
   18  A requester whose row and column high     The service bound gains a term    fv_qos BMC 30 (make formal), passes
       admissions on both pseudo-                for the waiter's own debt B: N +  with the debt term and fails
       channels leave its deficit at             (4D + 1) x ceil(B / A), A the     without it; fv_qos_any proves it by
       -65 waits 23 cycles for a head            refill of one turn. Derived for   k-induction at reduced widths
       whose stated bound is 22.                 deficit caps below 64 only
   19  Every port streams RD_row at     medium   Superseded by the row choice      row_gen/weighted_rounds,
       8/4/2/2. The weight-8 port's              change: the per-VBA limit is gone row_gen/vba_weighted (unit),
       head is held by the two-per-VBA           and rows of one VBA are chosen by shares_8422_rows (top level),
       limit in 60% of cycles and loses          the weighted order                passing
       its turn each time.
   20  The timing tracker's zero tests  medium   Each wait counter has registered  timing unit tests, fv_timing,
       on wide counters, the command             flags per slack, set from the     make synth (top cou_hbmc)
       arbiter's grant and the counter           counter's next value, and
       load form one path of 1.92 ns             legality reads only the flags
       against 1.876 ns.
   21  A 64-byte read on a weight-1     high     Claims were later replaced by the row_read_latency_passes,
       port meets a forced batch of its          aged-row token and VBA ownership  row_read_latency_forced (top
       own VBA beside a row stream and           from the choice, so a read waits  level), each under 600 cycles;
       waits 518 cycles, more than the           for at most the sequences chosen  row_gen/token_age,
       bound sum of 465, because the             or running on its VBA and the     row_gen/token_wait, row_gen/promote
       claimed VBA's rows can be passed          token holder                      (unit); fv_row_gen choice rules
       by other weights' rows and a
       sequence on another VBA runs
       between rows on one VBA.
   22  A port's RD_row is chosen and    high     A row read starts at the grant of row_gen/clash_return,
       its start reported, and the               its ACT A, after which the choice row_gen/refresh_return (unit),
       choice then returns to the                cannot return. The start is       fv_row_gen start report; admission
       queue, because a column request           reported then, and until then the model scenario 9 and variants
       to its VBA was admitted in the            row queue keeps the read          admission_start_at_choice_clash and
       cycle of the choice or refresh            unstarted, so a returned read     admission_start_at_choice_refresh
       blocks the VBA before ACT A. The          needs its port's space again and  (make model);
       port counts the row started, so           the port's younger rows wait for  row_choice_return (top level)
       a younger 64-byte read of its ID          it
       is admitted and served first and
       returns older data than the row.
   23  QOS_WEIGHT of a requester is     medium   The clamp takes the weight that   row_gen/weight_lower (unit),
       lowered while its rows are                the register holds from the next  weight_lower_rows (top level)
       queued, and a_credit_limit                cycle
       fires, because the round credit
       was clamped to twice the old
       weight in the cycle in which the
       weight register takes the new
       one.
   24  Port 3 has weight 0 and its      high     A weighted head short of queue    background_stop,
       column head waits on VBA 0 while          space is not eligible, so a       background_stop_quiet (top level);
       the RD_row entries hold rows of           background head is admitted past  qos_arb/background_rows (unit)
       VBA 0 and the weighted heads              it, under the same limit as a
       wait for row entries. The                 weighted head while the turn
       background head is not admitted           holder waits. A head held by
       because a weighted head is                block order no longer counts as
       standing, it keeps the VBA's              pending work of its VBA
       rows from being chosen, and the
       pseudo-channel stops (for good
       at QOS_AGE_CAP 0 with refresh
       off).
   25  The reservations of the other    high     A requester may also take a free  reserve_full_queue,
       requesters add up to a whole              entry while it holds no entry of  reserve_full_train (top level);
       queue. A requester with none is           that queue. The specification     qos_arb/reserve_lone,
       never admitted, even into an              states when the reservations are  qos_arb/reserve_even (unit)
       idle queue, and training never            met in full
       finishes when the maintenance
       requester has none.
   26  An APB reset clears the bridge's high     The transfer fields have no reset regs/apb_reset_payload (unit),
       address, data and write flag in           and hold until the core has seen  apb_reset_traffic (top level)
       the edge that drops the request,          the request fall
       while the core side may still
       act on the request it has
       synchronized, so a write can
       land on another register with
       mixed bits.
   27  A core reset clears the bridge's medium   The acknowledge and response hold regs/core_reset_ack (unit),
       acknowledge and response while            through a core reset, and the APB apb_core_reset_read,
       the acknowledge is in the APB-            side completes only once it sees  apb_core_reset_write (top level)
       side synchronizer, so a transfer          the acknowledge fall. A transfer
       in flight completes inside the            the core had finished can
       reset with OKAY and zero data.            complete within four i_pclk
                                                 cycles of the reset's start, as
                                                 the specification states
   28  Timing registers rewritten under medium   The assertions compare against    timing/rand_live_write (unit),
       traffic make a_group_now,                 the loads registered at each      timing_rewrite_live (top level)
       a_channel_now and a_bank_now              command's grant. The design's
       fire, because they compare the            flags are unchanged
       done flags with the current
       values rather than the ones that
       applied when each interval
       began.
   29  DRIFT_PERIOD written from 0 to   low      PC1 is made due only while the    maint/drift_start (unit),
       2,000 after training starts               tracker is enabled                train_drift_first (top level)
       PC1's first round one cycle
       after PC0's, because PC1 is made
       due while the period is 0.
   30  The constraints time i_pclk at   medium   The specification states 533 MHz  make synth (top cou_apb_cdc), port
       100 MHz only and cut every path           as the highest i_pclk. The        and crossing paths reported; layout
       between the clocks, and miss the          constraints time the APB clock at not rerun
       bridge's own port names, while            it, limit every crossing path to
       the specification allows any              one receiving period and name the
       i_pclk.                                   bridge's ports
   === ================================ ======== ================================= ===================================

Review of the admission and drift changes
=========================================

The change to reserve return space when a read starts, to bound the wait of
a queued row and to group drift rounds was reviewed against the
requirements and the whole plan by a reviewer who had no part in it. Its
findings are fixed in the plan, written into the specification, checked in
the Murphi admission model and built in the RTL. Each has the tests named in
the table below.

.. table:: Findings of the review of the admission and drift changes

   === ================================ ======== ================================= ===================================
   #   Failing case                     Severity Fix or reason                     Test or run
   === ================================ ======== ================================= ===================================
   15  Two ports of one AXI ID each     critical Reads of one ID are admitted in   Admission model, scenario 0, no
       queue a 64-byte read on one               request order across both pseudo- deadlock; the model with the
       pseudo-channel and RD_rows on             channels, an R burst starts only  earlier rules (admission_plan)
       the other, crossed. Started rows          once every beat is admitted, and  stops on this deadlock (make
       fill both return banks, their             a queued row that has not been    model); row_adm_crossed (top level)
       data waits in ID order for the            chosen holds no VBA
       64-byte reads, and those wait on
       exclusion by rows that cannot
       reserve. Nothing moves.
   16  A master holds RREADY low. Its   high     A port whose return space is full Admission model with a stalled R
       port's RD_rows are still                  holds at most one admitted RD_row channel and training, no deadlock;
       admitted until they hold every            that cannot start per pseudo-     variant
       RD_row entry of a pseudo-                 channel, and training drains only admission_no_stuck_row_passed stops
       channel, and a training drain             started work                      on the deadlock (make model);
       never ends.                                                                 row_adm_stall_vba,
                                                                                   row_adm_stall_token (top level)
   17  A weight-2 port queues four      high     Column requests to a VBA are      row_claims_four_deep (top level),
       64-byte reads to four VBAs that           admitted and served ahead of its  worst 272 cycles;
       each hold two queued rows. Each           queued rows, except where a write row_overdue_claims (top level), a
       read claims its VBA only at the           overlaps, so depth does not add   known failure at up to 1,201
       head of its port's queue, so the                                            cycles; the specification's own sum
       fourth waits about 770 cycles.                                              for reads three and four deep is
                                                                                   above 600 with a refresh batch
   18  Reads every 70 cycles to the VBA high     One aged-row token per pseudo-    Admission model, token cover points
       of the youngest queued row bring          channel stops new column          and variant
       six or seven rows to their pass           admissions to its VBA until its   admission_no_token_needs_space
       limit together, and the next              row is chosen                     (make model); row_aged_pattern (top
       read waits for all of them                                                  level), worst 240 cycles
       (about 655 cycles).
   19  Under a continuous row stream    medium   Main taps go into shadow          train_drift_read_stream,
       the only idle data cycles are in          registers and are committed in    train_drift_turn_stream,
       a round's own turnarounds, so             one data cycle that the round     train_drift_collide (top level):
       main-tap updates wait up to               keeps idle by holding column      every commit outside the data
       12 us, a lag of 1.2 taps.                 issue                             windows, lag from the last probe
                                                                                   result at most 233 cycles;
                                                                                   train_drift_write_stream; read,
                                                                                   turning and write streams at
                                                                                   0.937%, 0.549% and 0.934%;
                                                                                   fv_drift
   === ================================ ======== ================================= ===================================


Finding 19 is built with four probe-tap sets per direction, rounds grouped
by direction that start in the bus direction, results matched to their
accesses by number, and a registered PHY control port. The PHY model of the
testbench checks every commit's cycle against the data windows of its
pseudo-channel and takes a write probe's pass from its read-back. The
accesses of a group alternate between the two banks of VBA 7 (finding 33),
which brought the share under a pure write stream from above 1% to 0.934%.

Review of the row choice change
===============================

Rows of one VBA ran in admission order and a VBA took at most two queued
rows, so the weight-8 port, whose stream walks the VBAs in the same order as
the lighter ports' streams, caught up with their rows and waited behind them
(0.25 to 0.31 of the data cycles against 0.5 in shares_8422_rows). The plan
now chooses rows of one VBA by the weighted order, keeps admission order
only between rows of one 4 KB block with a WR_row among them, drops the
per-VBA limit, and lets at most two RD_row entries of a pseudo-channel hold
rows that cannot start. A reviewer who had no part in the change worked
cases through it against the requirements and the whole plan. The findings
are fixed in the plan, written into the interface specification and built
in the RTL, and each has the tests named in the table.

Checking the rules in the admission model added four rules that the plan
leaves open: the token holder and a promoted row bring the rows they must
follow in block order, a promotion covers the port's unstarted rows ahead
of the promoted one, a port's own WR_row to the block of its queued RD_row
waits at admission, and the token is dropped while training runs. They are
given in Ordering models, section Counterexamples and rules. All four are
built. The holder drops the token when training starts, no row takes it
while training runs, and train_token_drop checks at the PHY that the free
token goes to the earliest aged row after training.

.. table:: Findings of the review of the row choice change

   === ================================ ======== ================================= ===================================
   #   Failing case                     Severity Fix or reason                     Test or run
   === ================================ ======== ================================= ===================================
   20  Port 1 streams RD_row at a 64 KB high     A column head held only by the    row_one_vba_stream (top level):
       stride, so every row lands on             row path (its ownership of the    64-byte reads against 600 cycles
       VBA 3 of PC0. Port 3's 64-byte            VBA, and possibly the token)      and drift probes within the probe
       read to VBA 3 is held by the              counts as pending, so no further  interval beside a one-VBA row
       owned VBA and so is not pending,          row on that VBA is chosen until   stream; row_claims_four_deep (top
       and each next row is chosen as            it is admitted, except the token  level) against 600; admission model
       the last one ends. The read and           holder and rows it must follow in scenario 5 and variants
       the rest of port 3's PC0 queue            block order. The token is not     admission_no_head_pending and
       never move. Drift probes to VBA           taken while such a head waits on  admission_no_token_yields (make
       7 starve the same way.                    the VBA of the row next in turn   model)

   21  Port 3 issues RD_row X and then  high     A column read whose ID has no     row_then_col_read (top level): a
       a 64-byte read Z on PC0. Z                older unstarted read may reserve  RD_row then a 64-byte read of
       reserves only after X in port             ahead of its port's unchosen      another ID and of the same ID on a
       order, and X waits its weighted           RD_rows while the space left      weight-2 port while heavier ports
       turn behind ports 0 to 2, up to           covers 64 slots for each. A       stream rows, each read against 600
       about 14 sequences or 900                 column read behind an unchosen    cycles; admission model scenario 6
       cycles. With the same ID, Z's             RD_row of its own ID promotes     and variants admission_no_bypass,
       data also follows X's.                    that row, with the port's         admission_no_promotion and
                                                 unstarted rows ahead of it and    admission_same_id_promotion_only
                                                 the rows it must follow in block  (make model)
                                                 order, to just after the token
                                                 holder. Both waits are terms of
                                                 the read bound
   22  Port 1 holds RREADY low with its high     A row's age counts only while its row_adm_stall_token and
       space full, and its one                   port can reserve for it, and a    rready_stall_others (top level): a
       unstartable RD_row is the oldest          row that cannot reserve neither   64-byte read of another port to the
       row of PC0, so it takes the               takes nor keeps the token         stalled row's VBA within 600
       aged-row token. Column                                                      cycles; admission model variant
       admissions to its VBA stop for                                              admission_no_token_needs_space
       as long as the master stalls.                                               (make model)


   23  Port 1's unstartable RD_row X    high     An unchosen RD_row takes its      rready_stall_others (top level):
       reads block K. Port 2's 64-byte           place against other ports'        another port's 64-byte write and
       write to K waits at admission             requests when it is chosen.       WR_row to the stalled row's block
       until X's last column, which              Another port's write to its block complete, and the row's data is
       never comes, and holds up port            is admitted and done first. The   checked against the new contents
       2's PC0 queue and its B. A                port's own writes to the block    after release; admission model
       WR_row of port 2 to K waits               wait at admission, WR_row         scenarios 7 and 8 with the data
       behind X too.                             included, and the token holder's  order check, and variants
                                                 block takes no new writes         admission_writes_wait_for_rows and
                                                                                   admission_own_row_write_at_choice
                                                                                   (make model)
   24  A port stalls R while holding an medium   Training drains only chosen and   rready_stall_rows and
       unstartable RD_row, and                   running sequences and the column  rready_stall_others (top level),
       train_start stops admission and           queues. Unchosen rows stay queued with training started during the
       waits for the back end to drain.          and are not chosen until training stall; train_token_drop (top
       The row never starts, so                  ends, and no row holds the token  level); train_rows (maint unit),
       training never runs.                      while training runs               train_hold and token_train (row_gen
                                                                                   unit); admission model scenario 2
                                                                                   with training, and variant
                                                                                   admission_token_in_training (make
                                                                                   model)
   31  Every port streams RD_row at     medium   A row admission holds the refill  qos_arb/row_gap_shares (unit),
       8/4/2/2 with one ID per port,             back for 4 cycles while the       shares_8422_rows_one_id,
       rows alternating between the              admitted requester still covers   shares_8422_rows_random,
       pseudo-channels. Weights 8 and 4          another row. With random blocks   shares_8422_mix_random,
       both get 0.333, because a refill          and IDs, and with rows mixed with shares_8422_mix (top level)
       lands in the few cycles before            64-byte reads, port 0 is still
       port 0 shows its next row head            held at the port by the per-ID
       and clips its unspent deficit at          order and the parked-row rule and
       the cap.                                  stays short (listed)
   32  The lane RAMs of cou_rdpath take medium   The PHY read data is registered   datapath release and gate error
       i_phy_rdata with no register, so          at the unit input and drives the  timing tests (unit),
       their write data pins miss hold           lane RAMs, whose every input      read_latency_idle (top level),
       at BC by up to 323.8 ps behind            comes from flops. The release is  make pnr (cou_rdpath)
       the clock tree and the layout             still decided from the valids at
       stops.                                    the port, so the read bounds keep
                                                 their values (507 at the head of
                                                 the queue). Hold at the unit
                                                 inputs is still missed (listed)
   33  Four ports read 4 KB blocks as   medium   A round's accesses alternate      train_drift_read_loss and
       64-byte reads through                     between banks 11 and 15 of VBA 7  train_drift_read_loss_random (top
       consecutive rows of VBAs 2 and 5          by set, and training writes P to  level), train_drift_read_stream,
       on both pseudo-channels. A                column 0 of both. After a read    train_drift_write_stream and
       round's four probe writes go to           the round requests its writes     train_drift_turn_stream (top
       bank 11 at tCCDL with one data            first and its read-backs only     level), maint/drift (unit, bank of
       cycle each, and each of its two           once the probe-read results are   every access), maint/drift_readback_gap
       bus turns comes a cycle after             in, so the write group issues in  (unit, a read-back result before
       tRTW or tWTR allows, so a round           one run. The charge counts one    the next read-back's grant),
                                                                                   train_budget_column_stream (top
                                                                                   level), fv_drift
       takes about 30 data cycles                cycle for each turn, 27 at the
       against the 25 charged.                   reset timings (0.96%). The late
                                                 turn itself is not removed. With
                                                 client streams on VBAs 7 and 1 of
                                                 PC1 and 4 and 5 of PC0 a round
                                                 still takes 33.1 (listed)
   34  Every port reads RD_row to       medium   Admitting reads of one ID in      axi_port/id_cross_pc (unit),
       random blocks with IDs 0 to 3 at          either order across the           fv_axi_rd_order (make formal),
       8/4/2/2. Port 0's read head               pseudo-channels gained nothing    admission model (make model),
       waits for an older read of its            for the row shares and let the    shares_8422_rows_random,
       ID on the other pseudo-channel            64-byte shares drift, so the      shares_8422_rows_spread (seed 421
       in 32% to 39% of the cycles, so           per-ID order stands. The          listed), shares_8422_col_spread
       the two queues of a port move in          row-entry class of the next       (top level)
       step.                                     review gives port 0 0.494 (seed
                                                 412) and 0.489 (seed 416); seed
                                                 421 of the whole-row-space input
                                                 still gives 0.477 (listed)
   === ================================ ======== ================================= ===================================

The read bound of the interface specification, restated on these rules,
meets the 600-cycle target for a read at the head of its port's queue (507
cycles) and behind a row read of its own ID (556 cycles). For 64-byte reads
queued three and four deep on one port the sum is 637 and 702 cycles when a
refresh batch falls in the wait, and 483 and 548 without one, so the plan's
statement that the target holds for reads queued several deep is not
supported by the sum in that case. The specification states the sum as it
is, and the case is open.


Review of the row entry and drift group changes
===============================================

Three changes were reviewed against the requirements and the whole plan by
a reviewer who had no part in them: the maintenance reservation of four read
and four write entries, a head class that keeps row read entries for the
ports ahead in the row round, and a splitter that lets younger bursts of
other IDs pass a burst held by the per-ID order. The splitter change was
measured on its own branch and not adopted, because it moved no share
figure to its target and made the 64-byte shares drift (port 2 up to 9%
above its share in shares_8422_col_spread). Its findings are listed for
that reason.

.. table:: Findings of the review of the row entry and drift group changes

   === ================================ ======== ================================= ===================================
   #   Failing case                     Severity Fix                               Test or run
   === ================================ ======== ================================= ===================================
   35  The last command was a write, so low      The specification promises the    maint/drift_group (unit),
       a drift round requests its                reservation only to the first     train_drift_read_loss_random (top
       read-backs first. They take the           group of each queue and states    level)
       four reserved read entries until          that the probe reads can then
       their probe writes issue, and             wait.
       the probe reads behind them wait
       for client entries to retire
       while clients fill the queue.
   36  Port 2 (weight 2) has RD_row X   high     A row read is held by the class   qos_arb/row_keep_limit (unit),
       and then a 64-byte read Z on PC0          for at most ROW_KEEP_LIMIT (128)  row_overdue_claims (top level,
       while ports 0 and 1 stream rows.          cycles and never once it has      listed)
       X is held by the row-entry class          reached the age cap. The
       for every credited choice of              latency-bound section gives the
       ports 0 and 1, 768 to 1,536               added wait. Reads behind an
       cycles, and Z waits behind X at           unadmitted row read of their port
       the port.                                 stay outside the bound, as before
                                                 (listed).
   37  Read literally, a port counts as medium   The specification names the       qos_arb/row_keep (unit),
       needing an entry only while its           classes that count (9 and 11) and shares_8422_rows_random,
       head is eligible, and a head              counts a head held by the class   shares_8422_rows_spread,
       held by the class was left out            for the refill. Only heads free   shares_8422_mix (top level)
       of the deficit refill, so a               of every other hold count, so no
       refill could clip the deficit of          wait crosses the two
       port 0 while its covered row              pseudo-channels.
       head waited.
   38  With the splitter change,        high     Not adopted. The splitter keeps   none, the change is not in the
       64-byte reads Y1 and Y2 of port           AR order.                         design
       2 pass its read Z while Z waits
       for an older read of its ID, so
       Z is third in the queue when it
       enters and its bound grows from
       572 to 702 cycles, up to about
       2,500 with 31 passers.
   39  With the splitter change, a      medium   Not adopted. The splitter keeps   none, the change is not in the
       one-ID stream of single-beat              AR order.                         design
       reads on one pseudo-channel lets
       each burst enter the queue only
       after the one before it is
       admitted, which halves the rate
       of the port.
   === ================================ ======== ================================= ===================================
