.. ============================================================================
.. test_plan.rst : Courante-HBMC test plan and coverage
.. ============================================================================

#########################
Courante-HBMC test plan
#########################

.. sectnum::

Verification environment
========================

Courante-HBMC is verified at two levels in Verilator. Each of the nine
hardest units has a testbench of its own under dv/unit, which drives the
unit's ports and checks them against a model written from the interface
specification. The top-level testbench drives the four AXI ports and the APB
port through bus-functional tasks against a PHY and device model that holds
memory contents and checks every programmed interval. A scoreboard compares
every R beat and B response with the transaction-level reference model. The
top-level tests are listed in dv/tests/top_tests.txt and the unit tests in
each unit's tests.txt, every line naming a test and its seed.

Cover points are written as SystemVerilog cover properties and one
covergroup in modules under dv/cov, bound into the RTL with bind so that the
RTL itself is not edited. They are compiled into the top-level testbench
only, from the file list dv/cov/cou_cov.f. A cover point counts as reached
when its count in the merged coverage data of the top-level suite is not
zero. A cover point that is not reached is listed as a gap with its reason
in dv/cov/gaps.txt.

Features and tests
==================

The table below maps each feature and each corner case of the requirements
to the tests that exercise it and the cover points that show it was reached.
Unit tests are named unit/test, and top-level tests by their name alone.

.. table:: Features, tests and cover points

   ================================ ========================================= ===================================
   Feature or case                  Tests                                     Cover points
   ================================ ========================================= ===================================
   AXI bursts, narrow, WRAP, FIXED  smoke, narrow_wrap_fixed,                 c_fifo_full, c_fifo_drained
                                    column_random, axi_port/narrow,
                                    axi_port/wrap_fixed, axi_port/rand_mix
   R in ID order, return buffer     backpressure, axi_port/same_id,           c_fifo_full_push_blocked
                                    axi_port/many_ids, axi_port/r_stream,
                                    axi_port/slots_full
   Firewall and illegal bursts      firewall, row_random,                     c_slverr_read_illegal_burst,
                                    axi_port/firewall,                        c_slverr_read_maint_region,
                                    axi_port/firewall_pc,                     c_slverr_read_pc_mask,
                                    axi_port/firewall_maint                   c_slverr_read_bank_range and the
                                                                              four c_slverr_write_* points,
                                                                              c_slverr_r_beat, c_slverr_b
   Row requests and demotion        row_hint, row_ar_example,                 c_row_queue_all_entries,
                                    row_aw_example, row_col_mix,              c_row_queue_vba_three_rows,
                                    row_random, row_queue_full,               c_row_queue_drained
                                    axi_port/row_forms,
                                    row_gen/pipeline_rd,
                                    row_gen/pipeline_wr, row_gen/same_vba,
                                    row_gen/clash_return,
                                    row_gen/refresh_return
   Weighted admission and shares    shares_8422, shares_8422_rows,            c_credit_queue_full_head_held,
                                    shares_8422_mix, qos_arb/shares,          c_credit_reserved_entry_used
                                    shares_8422_rows_random,
                                    shares_8422_rows_one_id,
                                    shares_8422_mix_random,
                                    shares_8422_rows_spread,
                                    shares_8422_mix_spread,
                                    shares_8422_col_spread,
                                    shares_8422_mix_drawn,
                                    qos_arb/channel_shares,
                                    qos_arb/reserve, qos_arb/age_charge,
                                    qos_arb/reserve_lone,
                                    qos_arb/reserve_even,
                                    qos_arb/row_gap_shares,
                                    qos_arb/row_keep,
                                    qos_arb/row_keep_limit,
                                    row_gen/choice_cycle
   Background requester behind      qos_arb/background,                       (none)
   rows and weighted heads short    qos_arb/background_rows
   of space
   Stalled R channel, training      rready_stall_rows, row_adm_stall_vba,     (none)
   drain beside row streams         row_adm_stall_token, row_adm_crossed
   Maintenance requester short of   train_short_of_entries                    c_space_during_training
   a queue entry in training
   Weight rewrite, requests queued  weight_rewrite, weight_rewrite_rows,      c_weight_rewrite_queued,
                                    weight_rewrite_rows_mixed_id,             c_weight_rewrite_to_zero_queued
                                    weight_rewrite_zero, qos_arb/reweight,
                                    row_gen/weight_lower, weight_lower_rows
   VBA ownership and block order    row_starve_mirror, row_one_vba_stream,    c_excl_col_head_owned,
                                    row_overdue_claims, row_claims_four_deep, c_excl_maint_head_owned,
                                    train_claim_vba7, train_claim_drift,      c_excl_two_heads_same_cycle,
                                    qos_arb/excl_col_head,                    c_excl_owned_then_granted,
                                    qos_arb/excl_row_head,                    c_excl_held_head_pending,
                                    qos_arb/train_stop,                       c_block_col_read,
                                    qos_arb/block_order, row_gen/col_work     c_block_col_write
   VBA closed by refresh at cap     refresh_cap_hits,                         c_excl_refresh_cap_col_head,
                                    row_read_latency_forced,                  c_excl_refresh_cap_row_head,
                                    qos_arb/vba_block
                                                                              c_refresh_cap_vba_closed
   Aged-row token                   row_aged_pattern                          c_token_held, c_token_blocks_col,
                                                                              c_token_holder_chosen,
                                                                              c_token_follower_chosen,
                                                                              c_token_beside_held_head
                                                                              (c_token_lost_reserve a gap)
   Queues, drain, urgent writes     full_queues, write_read_load,             c_col_read_queue_full,
                                    read_behind_write_stream,                 c_col_read_queue_drained,
                                    col_sched/full_queues,                    c_col_write_queue_full,
                                    col_sched/write_age,                      c_col_write_queue_drained,
                                    col_sched/wr_stream_read                  c_col_rmw_pool_full,
                                                                              c_col_write_drain_watermark,
                                                                              c_col_write_urgent,
                                                                              c_col_write_urgent_in_read_mode,
                                                                              c_col_read_urgent_in_write_mode
   Hit-run cap                      hot_page, col_sched/hot_page,             (line and branch coverage)
                                    col_sched/hot_page_write
   Row read then column write       row_col_mix, row_random                   c_row_read_then_col_write
                                   
   Refresh paths                    row_stream_refresh, refresh_cap_hits,     c_refresh_on_time,
                                    row_read_latency_forced,                  c_refresh_postponed,
                                    train_drift, refresh/cap_hits,            c_refresh_forced,
                                    refresh/busy, refresh/rate                c_refresh_shadow_maint_admit
   WR_row, partner refresh due      row_wr_refresh_batch,                     c_wr_row_refresh_due,
                                    row_wr_refresh_due,                       c_wr_row_then_refresh_same_vba,
                                    row_gen/rand_refresh                      c_wr_row_held_in_batch
   Row start and 64-byte read       every top-level test (cou_bound_mon),     (checks of cou_bound_mon)
   bounds                           row_one_vba_stream, row_then_col_read,
                                    rready_stall_others
   Lone 64-byte read on an idle     lone_read_latency                         (checks of the test)
   controller
   ECC outcomes                     ecc_inject, poison,                       c_ecc_clean, c_ecc_corrected,
                                    partial_write_ecc_off,                    c_ecc_uncorrected,
                                    datapath/ecc_errors,                      c_ecc_uncorrected_r_slverr,
                                    datapath/poison, datapath/rmw             c_slverr_read_ecc_uncorrected,
                                                                              c_ecc_poison_written,
                                                                              c_ecc_poison_read
   Read release and gate error      datapath/release_edge,                    (checks of the test)
   times at c + RD_LAT and          datapath/gate_edge, datapath/gate
   c + RD_LAT + 8
   Lone 64-byte read latency on an  read_latency_idle                         (checks of the test)
   idle controller
   PHY commands in both phases      every top-level test, row_odd_ccds,       c_phy_<kind>_phase0 and
                                    timing/arb_random                         c_phy_<kind>_phase1 for ACT,
                                                                              PRE, PREA, RD, RDA, WR, WRA,
                                                                              REFPB and MRS, and the cross
                                                                              x_kind_phase of cg_phy_cmd
                                                                              (PREA in phase 1 a gap)
   Drift update beside read data    train_drift_collide, train_drift,         c_drift_update_behind_read_data,
                                    maint/drift_busy                          c_drift_update_read_main,
                                                                              c_drift_update_write_main
   Drift rounds after DRIFT_PERIOD  maint/drift_start                         (checks of the test)
   is written from 0
   Read-back result returned        maint/drift_readback_gap                  (checks of the test)
   before the next read-back is
   granted
   Drift round cost under column    train_budget_column_stream,               (checks of the test)
   read streams                     train_budget_column_random,
                                    train_drift_vba7_stream
   Drift round commands beside a    train_drift_vba7_stream                   (checks of the test)
   read stream on VBA 7: turns,
   write run, maintenance row
   activates
   Drift round cost and commands    train_drift_write_loss                    (checks of the test)
   under client write streams
   Drift groups admitted within     maint/drift_group,                        (checks of the test)
   the maintenance reservation,     col_sched/maint_round (listed failure)
   maintenance row left open
   Timing writes under traffic      timing/rand_live_write                    (assertions of cou_timing_bus
                                                                              and cou_timing_bank)
   Reset under traffic, retraining  core_reset_traffic, reset_recovery,       c_reset_under_traffic,
                                    reset_mid_row_stream,
                                    train_reset_traffic,                      c_reset_traffic_retrained,
                                    train_reset_drift,                        c_access_first_cycle_after_reset,
                                    refresh_core_reset                        c_refresh_sweep_after_reset
   APB and register file            regs_reset_values, apb_reset_traffic,     c_apb_slverr_core_reset
                                    apb_core_reset_read,
                                    apb_core_reset_write,
                                    regs/bridge, regs/apb_reset,
                                    regs/core_reset,
                                    regs/apb_reset_payload,
                                    regs/core_reset_ack
   Timing writes under traffic      timing_rewrite_live                       (design assertions of the timing
                                                                              tracker)
   First drift rounds after         train_drift_first                         (none)
   DRIFT_PERIOD is set
   Training                         train_center, train_error,                (line and branch coverage)
                                    maint/train, maint/train_fail
   Data cycles of a drift round     train_drift_read_loss,                    (checks of the test)
   under a column read stream,      train_drift_read_loss_random,
   probe banks of a round           maint/drift
   ================================ ========================================= ===================================

Cover points
============

The cover modules below are bound into the RTL. Each cover point is named in
the coverage data by its instance path and label, so a point bound into a
module with several instances is counted per instance and is reached when
any instance reaches it.

.. table:: Cover modules

   ==================== =================== ==================================================
   Module               Bound into          Cover points
   ==================== =================== ==================================================
   cou_cov_hbmc         cou_hbmc            reset and retraining, first access after reset,
                                            APB error in core reset, weight rewrite, heads at a
                                            VBA closed by refresh, WR_row head held between the
                                            two REFPB of its VBA, drift updates
   cou_cov_pc           cou_hbmc_pc         PHY command kinds and phases, WR_row with refresh
                                            due and the REFPB of its VBA that follows, row read
                                            then column write, refresh paths, ECC outcomes
   cou_cov_port         cou_axi_port        SLVERR causes of reads and writes
   cou_cov_fifo         cou_axi_port_fifo   full and drained of every port FIFO
   cou_cov_credit       cou_qos_credit      column queue credits and reservations
   cou_cov_excl         cou_qos_excl        heads held by the row path, block order, token, space
   cou_cov_col_queues   cou_col_sched       read and write queues, merge pool, drain, urgency
   cou_cov_row_queue    cou_row_gen_queue   row queue full, two rows on a VBA, drained
   cou_cov_token        cou_row_gen_queue   aged-row token held, its holder and followers
                                            chosen, holder beside a held column head, holder
                                            without return space (a gap)
   ==================== =================== ==================================================

The SLVERR causes are decoded in cou_cov_port from the address map and the
partition, independently of the firewall logic. A cause is counted when a
burst with that cause and no earlier one in the order illegal, maintenance
region, pseudo-channel mask and bank range completes its address handshake.

Cover points that cannot be reached
-----------------------------------

The cover points below are listed as gaps in dv/cov/gaps.txt. Each is
unreachable in the built design, so no test reaches it.

.. table:: Gaps

   =============================== ==========================================================
   Cover point                     Reason
   =============================== ==========================================================
   c_phy_prea_phase1 and the       PREA is issued only by the command arbiter, as the first
   PREA bins of phase 1 in         command after the recovery time of a core reset. The
   x_kind_phase                    timing tracker is reset with every interval done, so the
                                   PREA passes its check in phase 0 of the first cycle in
                                   which it is offered. The requirement of every command kind
                                   in both phases is therefore not met for PREA.
   c_token_lost_reserve            Only a client row read needs return space, and a parked
                                   row read neither takes nor keeps the token (interface
                                   specification, Quality of service). A row read that is
                                   not parked stays so until it starts, because a column
                                   read reserves ahead of it only while its 64 slots stay
                                   covered (section Outstanding bursts and flow control).
                                   A holder therefore never loses its return space while it
                                   waits. The RTL agrees: the token is taken and kept only
                                   by the port's oldest unstarted row read while its port's
                                   registered space flag is set, and that flag, prepared
                                   from the row's fixed ring position and the oldest unsent
                                   slot, is withheld only in the cycle after the row's own
                                   choice, when the token has already been dropped.
   =============================== ==========================================================

No other test puts a column command into phase 1, because all of them run
at the reset timings. Every interval between two column commands is then an
even number of tCK, and the schedulers' offers are registered, so an offer
that becomes legal in phase 1 of one cycle is granted in phase 0 of the
next. row_odd_ccds programs T_CCDS to 3 tCK before any traffic, which puts
RD, RDA, WR and WRA of both paths into phase 1.

Directed cover-point tests
--------------------------

The five tests below were written for cover points that the rest of the
suite does not reach. Each checks a rule of the interface specification as
well as reaching its point.

.. table:: Directed cover-point tests

   ==================== ============================== ==========================================
   Test                 Cover points                   Checks
   ==================== ============================== ==========================================
   row_odd_ccds         c_phy_rd_phase1,               At T_CCDS of 3 tCK, the 64 columns of a
                        c_phy_rda_phase1,              RD_row and a WR_row alone on each
                        c_phy_wr_phase1,               pseudo-channel are exactly tCCDS apart
                        c_phy_wra_phase1 and their     (63 x tCCDS from A0 to B31, B31 in the
                        x_kind_phase bins              other phase), the written row is in the
                                                       device, and 8-beat column reads and writes
                                                       put column-path RD and WR into phase 1.
                                                       The device model checks every interval
                                                       and the write-data phase
   row_queue_full       c_row_queue_all_entries        Four WR_row and four RD_row of the same
                                                       4 KB blocks, two per VBA on VBAs 0 to 3 of
                                                       PC0. The two sequences of each VBA run in
                                                       admission order, and each read returns
                                                       the preloaded or the written data by that
                                                       order. The test counts the requests held
                                                       from admission to the last column and
                                                       fails unless all eight are held at once
   weight_rewrite_zero  c_weight_rewrite_to_zero\_     QOS_WEIGHT2 written to 0 while port 2 has
                        queued                         requests queued under a four-port read
                                                       load. Port 2's share falls below its share
                                                       at weight 1, it is served once the other
                                                       ports stop, and every burst completes
   train_claim_drift    c_excl_maint_head_owned        A second training is started while a
                                                       drift probe of PC0 is held by row
                                                       ownership behind RD_row traffic on VBA 7.
                                                       The hold must still be seen with training
                                                       active, and training must finish with
                                                       every bit at its true centre
   train_short_of\_     c_space_during_training        The ports reserve 16, 16, 16 and 15 read
   entries                                             entries and the maintenance requester
                                                       none, so a maintenance read is admitted
                                                       only into an empty read queue and the
                                                       second read of every sweep point waits
                                                       for space. Training must finish within
                                                       160,000 cycles with the PHY settings and
                                                       TRAIN_RESULT that the specification's
                                                       rules give on the model's eyes
   ==================== ============================== ==========================================

Corner cases of the requirements
--------------------------------

Each corner case that the requirements name is reached on purpose by the
test below, which also checks its outcome. The figure is the count of each
cover point in the coverage data of the run named, from a COVERAGE=1 build
of the test's group (make sim-top TESTS=<group> COVERAGE=1) counted by
dv/coverage.sh, followed where the test takes one by the test's own count of
the case at the ports and the PHY.

.. table:: Corner cases

   =============================== ====================== ================================ ========================================
   Corner case                     Test                   Cover points                     Figure reached
   =============================== ====================== ================================ ========================================
   WR_row to a bank pair whose     row_wr_refresh_batch   c_wr_row_refresh_due,            Seed 261: 46, 1 and 5 cycles. At the
   partner bank has a per-bank                            c_wr_row_then_refresh_same_vba,  ports and the PHY, 46 WR_row admitted
   refresh due                                            c_wr_row_held_in_batch           while the batch of VBA 1 was owed and
                                                                                           not forced (44 ran before it, 2 after
                                                                                           it), and 1 port's WR_row head held
                                                                                           between REFPB A and REFPB B
   Drift update colliding with     train_drift_collide    c_drift_update_behind_read\_     Seed 1: 426, as many as the read
   read data returning on that                            data                             main-tap updates of PC0, where four
   byte                                                                                    ports stream reads; the test counts
                                                                                           12 of 12 PC0 commits between client
                                                                                           bursts
   Weight rewrite while the port   weight_rewrite,        c_weight_rewrite_queued,         Seed 2 of each: 1 in weight_rewrite
   has requests queued             weight_rewrite_zero    c_weight_rewrite_to_zero\_       (QOS_WEIGHT2 from 1 to 8 with 33
                                                          queued                           bursts of port 2 outstanding), 1 and 1
                                                                                           in weight_rewrite_zero
   Row read followed by a column   row_col_mix            c_row_read_then_col_write        Seeds 203 and 204: 4 each
   write on the same pseudo-
   channel
   Reset under traffic followed    train_reset_traffic    c_reset_under_traffic,           Seed 1: 1 and 1
   by retraining                                          c_reset_traffic_retrained
   =============================== ====================== ================================ ========================================

Refresh owes, blocks and issues whole VBAs, and the interface specification
(section Refresh) closes a VBA to admission from the offer of its batch to
the second REFPB. The partner-refresh case therefore takes two forms. A
WR_row admitted while its VBA's batch is owed and not yet offered runs
ahead of the batch, which c_wr_row_refresh_due counts at admission and
c_wr_row_then_refresh_same_vba at the first REFPB of that WR_row's VBA that
follows. A WR_row presented while bank A of its VBA refreshes and bank B is
still due is held at admission, which c_wr_row_held_in_batch counts as a
valid WR_row head at the arbiter whose VBA has had its REFPB A and not yet
its REFPB B on the PHY command outputs.

row_wr_refresh_batch keeps WR_row of all four ports queued to one VBA of
PC0 with REF_CTRL at a cap of 1. The VBA is never idle, so its batch is owed
from one interval tick, runs behind the WR_row admitted meanwhile, and is
forced at the next tick. The test takes both cases from the ports and the
PHY alone. The ticks follow from the last REFPB of the sweep after reset and
T_REFIPB. A WR_row is admitted after its WLAST and before its B, and the test
takes its B as the cycle of its admission, as row_wr_refresh_due does. It fails unless a WR_row admitted while the batch was owed
and not forced ran before REFPB A, and unless some port's oldest WR_row not
yet admitted at REFPB B had its data in before REFPB A. It also checks that
the batch was forced and both REFPB were issued within the forced-batch
bound, that no WR_row was admitted while the forced batch closed the VBA,
that no sequence of the VBA overlaps the batch, that a WR_row whose ACT A
came before the batch was forced ran before it, and that every row reads
back. In seed 261 the batch was forced at cycle 12,885 and REFPB A and B
came 72 and 77 cycles later, against the bound of 179. Two WR_row admitted
while the batch was owed had not started when it was forced, and ran after
it. The specification's sentence that such a WR_row runs first holds only
while the batch is not forced, which its rules for a forced batch imply
but do not state.

The earlier c_wr_row_then_refresh_same_vba compared the refreshed VBA with
the VBA admitted in the cycle before the REFPB grant, not with the VBA of
the WR_row, so it could hit only by coincidence. It now keeps the WR_row's
VBA in a register of the cover module until the first REFPB to that VBA.

c_wr_row_refresh_due and c_wr_row_then_refresh_same_vba were reached in
the run over both suites of section `Coverage results`_ and were not reached
in the first run after the registered refresh enable was merged. Neither
cover point nor the stimulus of row_wr_refresh_due changed in between. Two
earlier trees were built with coverage and their row groups run: the tree
just before the registered enable, whose RTL differs from that of the later
run only in cou_refresh (the registered enable, which moves every interval
tick by one cycle) and cou_row_gen_queue (rows that pass a row read that
cannot reserve, and the fallback order of the row choice), and the tree on
which this test plan was first written, before the timing tracker split.
Neither reaches either point in any run of its row group. The earlier hit
therefore came from a test of another group or from the drift tracker build
that the run's tree held. The other groups of those trees were not run, so
the change that lost the points was not found. In this release's row group,
c_wr_row_refresh_due is also reached by chance in row_random seeds 221 and
243, and not in row_wr_refresh_due.

Column queues full
------------------

The reservations of the maintenance requester (QOS_RESERVE4, 2 read and 2
write entries at reset) are entries that no client may take. A client that
holds entries takes a free entry only under its own reservation or while the
free entries exceed the other requesters' unused reservations, so with the
maintenance requester idle at least 2 entries of each queue stay free. full_queues therefore fills
the queues twice on both pseudo-channels, with every port sending one-beat
reads, then writes, each to its own row of one bank. At the reset
reservations it checks that the peak is exactly 62 reads and 30 writes. With
QOS_RESERVE4 at 0 it checks, from the queue-full inputs of
cou_cov_col_queues, that the read and write queues of both pseudo-channels
were full. In seed 5 the peaks at reset are 62 and 30 on both
pseudo-channels, and with QOS_RESERVE4 at 0 the read queues are full for
604 cycles and the write queues for 374 cycles on each pseudo-channel.

The earlier flood of full_queues sent every read and write to PC0 at the
reset reservations, so by the reservation rule it could not fill either
queue. That flood and the cover points did not change between the run that
reached the full queues and the run that did not, and the history of the
tests and of dv/cov does not show which test reached them in the earlier
run or which change of the design stopped it.

Latency bound monitor
---------------------

cou_bound_mon is instantiated in tb_top and runs in every top-level test.
It checks every row request against the row start bound S and every 64-byte
read against the 600-cycle target (interface specification, Latency bounds),
and a test in which it reports an error fails. It sees only the AXI ports,
the PHY command stream and the APB bus.

A row request is a burst that qualifies as a row at its AR or AW handshake.
Its start is the ACT A of the row sequence recognised on the PHY command
stream for its pseudo-channel, VBA, row and direction (ACT A, ACT B, then 64
columns A0 to B31 with nothing between them). The clock starts at the later
of the AR handshake of a row read or the WLAST handshake of a row write, and
for a row read the first cycle in which the R beats owed by its port's older
reads to its pseudo-channel number at most 64, and the ACT A of each older
row read of its port to that pseudo-channel. The handshakes are not after
admission, so the measured wait is at least the wait the bound covers, except
that the ACT A of an older row comes a few cycles after its choice. S is
ROW_AGE plus 8 token periods of 2,577 cycles (21,128 at the reset ROW_AGE).
Row writes demoted for a partial word, bursts refused by the firewall and
rows whose wait overlaps the recovery after a core reset, training or a
timing, QoS or column scheduler register off its reset value are left out
and counted. The recovery runs from the reset to the last of the 16 REFPB
of the sweep on the row's pseudo-channel.

A 64-byte read is a read burst of one 64-byte piece. It is timed from the
first cycle of its ARVALID to its first R beat and checked against 600
cycles, and the count above the specification's 507 is reported. A read is
left out, under the first rule that applies, when in some cycle of its wait
its pseudo-channel was in the recovery after a core reset, RREADY of its
port was low, another port had a burst outstanding to its
pseudo-channel that is not a row request, the maintenance requester had a
column command on its pseudo-channel (probe flag, or the maintenance row of
VBA 7), training ran or an MRS was issued there, two refresh batches of its
VBA started, its port's weight was 0, or a timing, QoS or column scheduler
register was off its reset value, and when an older row read of its port
to its pseudo-channel was outstanding at its AR handshake. Training runs
from the APB write of CTRL.train_start to the first later STATUS read with
train_busy clear and init_done or train_error set. Each test prints the
counts checked and left out under each rule (lines BOUND_MON).

Every test of the top-level list was run once in this round, with the
monitor before the recovery rule was added. Over the 114 runs that passed
(a failing run stops before the monitor prints its counts), 1,656 reads
were checked (worst 573 cycles) and 29,096 row requests (worst 1,714
cycles, row_random seed 223). The five reads above 507 cycles waited through the recovery
after a core reset, in core_reset_after_b, refresh_core_reset and
reset_mid_row_stream. The recovery rule was then added, and refresh_core_reset
and reset_mid_row_stream were run again, leaving those reads out. The monitor
reported errors only in row_claims_four_deep and row_aged_pattern (seed 258),
on the same reads as the tests' own checks. Both are listed known failures.

Coverage results
================

Line and branch coverage counts every source line and every if, else and
case arm of the files under rtl/ that the tests reach, less the ranges
listed with their reasons in dv/cov/exclusions.txt. The target is 90% of
lines and 90% of branches over the unit and top-level suites together, and
every cover point of section `Cover points`_ reached or listed as a gap.

The figures below were measured on the unit testbenches alone. Each was
built with --coverage-line and --coverage-user, the tests of its tests.txt
were run with one data file per run, and the data was merged with
verilator_coverage and counted by the rules above, outside any make target.
The target is judged on the figures that make coverage reports over both
suites. Its one run over both suites was made on a tree that also held a
drift tracker build which is not in this release: 99.3% of lines and 97.8%
of branches, and 14 cover points never hit. Three of them are now listed
as gaps (section `Cover points that cannot be reached`_), and the directed
tests of section `Directed cover-point tests`_ were written for the others.
In this round the row group was run in full from a COVERAGE=1 build (make
sim-top TESTS=row COVERAGE=1): of its 57 runs, 52 passed and the 5 runs of
listed known failures failed as listed. With the runs of
train_drift_collide, train_reset_traffic, weight_rewrite and
weight_rewrite_zero from COVERAGE=1 builds of their groups, dv/coverage.sh
on the data of the 56 runs that wrote it gives 96.1% of lines and 92.1% of
branches of rtl/ and 15 of 120 cover points not hit. These are the SLVERR
causes, the ECC outcomes, c_excl_maint_head_owned, c_apb_slverr_core_reset
and c_drift_update_write_main, whose tests lie in the core, ext and train
groups that were not run. The unit testbenches were not run either, so make
coverage has not been run on this tree.

.. table:: Unit coverage (unit tests only)

   ========== ============= ========= ========= =========================================
   Unit       Tests run     Lines     Branches  Files
   ========== ============= ========= ========= =========================================
   axi_port   21 of 21      98.3%     97.7%     cou_axi_port*, cou_addr_map
   qos_arb    17 of 17      100.0%    99.0%     cou_qos*
   col_sched  28 of 28      100.0%    100.0%    cou_col_sched*
   row_gen    36 of 36      100.0%    95.6%     cou_row_gen*
   timing     19 of 19      98.5%     93.0%     cou_timing*, cou_cmd_arb, cou_phy_if
   refresh    14 of 14      96.8%     92.6%     cou_refresh
   datapath   27 of 27      100.0%    100.0%    cou_wbuf, cou_rdpath, cou_secded_*
   maint      15 of 15      97.5%     94.8%     cou_maint*, cou_train*, cou_drift*
   regs       25 of 25      98.8%     98.1%     cou_regs*, cou_apb_cdc
   All units  182           98.9%     96.8%     2503 of 2531 lines, 1430 of 1478 arms
   ========== ============= ========= ========= =========================================

Every unit test passed in these runs. Two ranges are excluded, both the
default arm of a state case whose states use every reachable encoding. The
exclusion list gives the reason for each.

Urgent-write bound
==================

The urgent-write bound of the Courante-HBMC interface specification (section
Quality of service) is checked in full_queues and read_behind_write_stream.
Each test records every column write admitted to PC0 and the PHY command
that serves it, and checks the time from the later of the write becoming
urgent and the issue of every write admitted before it against the bound,
with the refresh terms added when a batch meets the write. Both tests also
report the time from B until the device holds the data. In the suite the
worst was 61 cycles over 24 writes under a read flood (full_queues) and 38
cycles over 11,595 writes behind write streams (read_behind_write_stream),
against the bound of 235 cycles at the reset values (``make test-top``).

Shares over the whole row space
===============================

Four tests check the shares of the Courante-HBMC interface specification
(section Quality of service) with reads spread over the whole row space.
QOS_WEIGHT is written 8, 4, 2 and 2, RREADY is always high and every port
keeps eight reads waiting on AR beyond those it has accepted. Each read goes
to a random pseudo-channel, VBA and row (row 16383 left out), and every
block is preloaded before its first read. The bursts of each test are
listed below.

.. table:: Share tests over the whole row space

   ======================== ===================================================
   Test                     Bursts
   ======================== ===================================================
   shares_8422_rows_spread  RD_row (4 KB aligned, ARLEN 63, ARSIZE 6, INCR,
                            ARUSER 1), IDs random in 0 to 3
   shares_8422_mix_spread   one RD_row (IDs 0 to 3) after every eight 8-beat
                            reads (ARLEN 7, ARSIZE 6, INCR, ARUSER 0, IDs 0
                            to 7) at a random 512-byte offset of a random
                            4 KB block
   shares_8422_mix_drawn    each burst an RD_row with probability 1/9 and
                            otherwise an 8-beat read as above, every ID
                            random in 0 to 7
   shares_8422_col_spread   8-beat reads as above only, IDs 0 to 7
   ======================== ===================================================

The R beats of each port are counted over one window of 100,000 cycles that
starts 5,000 cycles after the traffic. A test fails when a port's share of
the beats is more than 5% (relative) from 0.500, 0.250, 0.125 or 0.125, or
when a port had no read to present on AR in some cycle of the window. Each
run prints the four shares and the R beats per cycle. Every R beat is also
checked by the scoreboard. shares_8422_rows_spread, shares_8422_mix_drawn
and shares_8422_col_spread run on seeds 1 to 8 in the suite, beside their
other seeds.

Drift round cost
================

train_budget_column_stream and train_budget_column_random measure the cost
of a drift round from the bandwidth that client reads lose to it. After
training on eyes that hold still, each port reads whole 4 KB blocks without
the row hint through consecutive rows of one VBA, with four bursts waiting
on AR and RREADY high. Ports 0 and 2 use PC0 and ports 1 and 3 use PC1. The
stream test uses VBAs 2 and 5 on each pseudo-channel from row 1000, and the
random test two different VBAs on each pseudo-channel and a first row drawn
from the seed.

The R beats of a window with DRIFT_PERIOD 0 are compared with those of a
window with DRIFT_PERIOD 1400. Each window is twelve refresh intervals
(12 x T_REFIPB cycles) long, so both hold the same refresh work. An R beat
is one data cycle of its pseudo-channel, and the difference divided by the
rounds seen on the PHY in the second window (twelve tracking bursts each)
is the loss per round. A test fails when that loss is above the charge of a
round in the interface specification (section Bandwidth budget) or above 1%
of the 2800 data cycles of the reset DRIFT_PERIOD.

train_drift_vba7_stream runs the same measurement with ports 0 and 1 on
VBA 7 of PC0 and PC1, the VBA of the maintenance row, and ports 2 and 3 on
another VBA of each pseudo-channel. train_drift_write_loss writes whole 4 KB
blocks instead (AWLEN 63, all strobes, four bursts waiting on AW), on two
different VBAs of 0 to 6 of each pseudo-channel. Its data cycles are the
client write bursts at the PHY over six pairs of windows, and each window
with DRIFT_PERIOD 1400 starts 2800 cycles after the register write. The
limits are those of the column read tests. The loss counts only when every
port finds its AW held (AWVALID high, AWREADY low) in at least half the
cycles of each window with tracking off, so that the streams wait on the
controller.

Both tests also check every complete round in the PHY command trace. A
column command to bank 11 or 15 with row 16383 open is a round access, and
a round is twelve of them. The round must cause at most one read-to-write
and one write-to-read turn from the column command before its first access
to the one after its last. Its four probe writes must have no other column
command between them and lie within four consecutive cycles, or five when
the group activates the maintenance row itself. Row 16383 may be activated
at most once in each of banks 11 and 15 after the bank's first access of
the round, because a client miss can close the row before the write group,
which then opens it again. An activate that follows a REFPB of the bank,
with no client row opened in the bank between, is not counted. A failing round is reported with its cycles, and the first two
failing rounds of each pseudo-channel are printed command by command.

The figures of these tests depend on the VBAs and the board that a seed
draws and not on the first rows, so two seeds that draw the same VBAs and
board give the same figures. The seeds in the suite draw different ones.
