.. ============================================================================
.. architecture.rst : Courante-HBMC microarchitecture
.. ============================================================================

##################################
Courante-HBMC microarchitecture
##################################

.. sectnum::

.. contents::
   :local:
   :depth: 1

Block structure
===============

Courante-HBMC is built from a front end shared by the channel and one back end
per pseudo-channel. The front end holds the four AXI ports, each with its
address mapper and firewall and its return buffer, and the APB bridge with the
register file. Each back end holds a QoS arbiter, a column scheduler, a row
command generator, a refresh engine, a timing and bank-state tracker, a
command arbiter, the PHY interface, a write buffer and a read path. Admission
sends a column request to the column scheduler and a row request to the row
command generator, and both paths offer their commands to the one command
arbiter of the pseudo-channel. The training engine and drift tracker attach
to the back end through the arbiter's maintenance requester and the command
arbiter's MRS offer.

.. code-block:: text

   AXI0..3 --> cou_axi_port x4 ------------------+   per pseudo-channel (x2)
     ^         (cou_addr_map, return buffer)     |
     |                                           v
     |                     cou_qos_arb --+--> cou_col_sched --+
     |                          ^        |                    +--> cou_cmd_arb --> cou_phy_if --> PHY
     |                          |        +--> cou_row_gen ----+      ^   ^  |            |
     |                          |  pending, exclusion, blocks        |   |  | check      |
     |                          +------- cou_refresh ----------------+   |  v            |
     |                                   ready, bank state <----- cou_timing             |
     |                                                                                   |
     +---- return buffer <-- cou_rdpath (capture, SECDED) <-------------------------------+
                             cou_wbuf (write buffer, merge, launch) --> cou_phy_if

   APB --> cou_apb_cdc --> cou_regs (timing table, QoS, partitions, log, counters)

Every unit is in its own file with the prefix cou\_. Shared types, sizes and
encodings are in the package cou_pkg, and the tracker's counter types are in
cou_timing_pkg. RAMs sit behind cou_ram_1r1w and synchronizers behind
cou_sync_2ff.

Request path
============

AXI port
--------

Each cou_axi_port accepts AR and AW bursts, checks them with cou_addr_map,
and keeps a table of up to 32 outstanding read bursts and 32 outstanding
write bursts in acceptance order. A read burst is accepted only when its
pieces fit in the return-buffer bank of its pseudo-channel, and a write burst
only when its pieces fit in the port's own region of the write buffer. Both
are allocated as rings in acceptance order.

A splitter walks each accepted read burst one piece per cycle and pushes the
pieces into the request queue of the burst's pseudo-channel. Write beats are
merged per piece in the port and written to the write buffer once per piece,
and the piece then enters the queue. The queue head of each pseudo-channel is
offered to that pseudo-channel's arbiter, which pops it on admission.

R beats are sent from the return buffer in ID order: a burst is eligible when
no older burst of the same ID is outstanding and the slot of its next beat is
filled, and a started burst keeps the R channel until RLAST. B is sent for
the oldest complete burst of an ID once WLAST has arrived and every piece has
been admitted.

Address mapper and firewall
---------------------------

cou_addr_map is combinational. It decodes the pseudo-channel, classifies the
burst as row or column, computes its number of pieces, and checks the
partition, the maintenance region and the illegal-burst rules of the
interface specification.

QoS arbiter
-----------

cou_qos_arb admits at most one request per cycle per pseudo-channel from the
four port queues and the maintenance requester by deficit-weighted round
robin. It keeps the column and row queue credits per requester from its own
admissions and the back end's retire reports, and applies bank exclusion with
claims against the pending-work vectors of the two paths. The admission
output is registered, so the scheduler receives a request in the cycle after
its grant, and the arbiter folds its admission of the previous cycle into the
pending vectors until the scheduler shows it. Retire reports and the QoS
configuration are registered at its inputs, so an entry returns its credit a
cycle after the report and a configuration write applies a cycle later.

Column back end
===============

Column scheduler
----------------

cou_col_sched holds 64 read and 32 write entries in flops. Stage 1 picks one
candidate per bank (the oldest row hit, otherwise the oldest request) on the
registered entry state, and stage 2 picks across banks among candidates whose
command is ready and registers the column offer and the row-class offer
(ACT or PRE) for the command arbiter. The entry on offer is excluded from the
next selection until its grant is known. Stage 2 prefers banks outside the bank
group of the command on offer, because the ready vectors do not yet reflect
its grant and a candidate in that group would be refused for tCCDL. That
group is offered only when no other group has a ready candidate.

Writes are served in batches between the high and low watermarks, or when no
read can issue. A write is urgent when a read waits on it by a hazard, when
its bank is wanted by another user, or when it is older than the write age
cap. A read older than the write age cap is urgent too, and turns the
scheduler back to reads after the current batch, ahead of the watermarks.
When both directions are urgent the batches alternate, and a preference ends
a batch only after the batch has issued at least one command. Urgency counts
only in banks where its direction has a hit or a row command to serve, so a
blocked aged entry cannot pin the direction. Hazards between entries on one 64-byte block are recorded at admission
as dependency bits, so no search is made at issue. A partially strobed write
first issues a read tagged as read-modify-write, and its write issues once
the merged data is ready in the write buffer.

Three rules keep the pipeline from locking up, and each came from a
counterexample of the cycle-level ordering model (Courante-HBMC ordering
models, column scheduler counterexamples):

* An open bank is precharged for a miss only when no queued row hit of
  either direction is live. A read hit is live when it has no hazard, and a
  write hit when its write or read-modify-write read can issue or it waits
  for merge data. A read hit therefore holds its bank during a write drain,
  and write mode is left as soon as no write can issue, which resolves the
  model's counterexample in another way than the model's own rule.
* In write mode, a read that a younger write waits on by hazard is forced
  out, as an urgent write is in read mode.
* An offer that the current bank state has already passed (ACT to an open
  bank, PRE to a closed bank, a column command to a closed bank or another
  row) is withdrawn and its entry returns to selection. An offer that fails
  only an interval is held.

Timing and bank-state tracker
-----------------------------

cou_timing keeps per-bank state and down-counters in tCK for every interval
of the interface specification, updated from the commands granted each cycle
with their phases. It exports registered ready vectors per command type and
phase to both schedulers, and an exact check of each of the command
arbiter's candidates against the current counters. The row path issues the
same command kinds as the column path (ACT and RD, RDA, WR or WRA), so its
commands are checked and counted by the same logic.

The tracker also keeps the owning path of each open bank, taken from the
path that issued its ACT. A column command or PRE passes the check only from
the owning path, and an assertion reports any offer of the other path to an
open bank, because admission keeps the two paths off each other's banks. The
unit is split into three modules, listed below.

.. table:: Timing unit modules

   ================= ======================================================
   Module            Function
   ================= ======================================================
   cou_timing        Bank state, owner, counters, exact check, ready vectors
   cou_timing_load   Counter loads per phase, registered from the timing table
   cou_timing_ref    Reference interval checker in absolute tCK (simulation)
   ================= ======================================================

Command arbiter and PHY interface
---------------------------------

cou_cmd_arb places at most one column command and one row-class command in
the two phases of each cycle, never two commands to one bank, and never a
PREA or MRS beside a column command. Every candidate is checked against the
tracker in both phases, and a command takes the earliest phase it passes.
The arbiter forwards the tags of granted reads and writes to the data path
and marks the commands of the row path for the tracker.

The column slot is shared between the two paths as follows.

* A started row sequence owns the slot from the grant of its first column to
  the grant of its last. The column path is not granted in that time.
* When a sequence ends and the column path has work, the column path holds
  the slot for a window of up to 64 cycles. The window closes early in the
  first cycle in which the column path has no work. Work is a column or
  row-class offer, or an ACT of the column path granted in the last 16
  cycles, whose column is still to come.
* Outside a window, the first column of the next sequence goes as soon as it
  passes its check. While it does not pass, the column path may fill the
  slot for 16 cycles, and is then held until the first column goes, so a
  stream of column commands cannot hold it back for ever by tCCDL or a bus
  turnaround.

A column command of the column path that is ready therefore waits for a slot
at most for the remainder of one sequence (64 cycles) and, outside a window,
for the first column of the next sequence to pass, which is at most tRCDRD
after the later of its two activates. Under load from both paths the column
path gets at least 64 slots in every 128 plus that hold, and the row path
gets one sequence per window. The backlog of either path is bounded by its
credits at admission (four row entries per direction, 64 read and 32 write
entries), so over a share window the service of each port follows the order
and weights of admission. The slot rule does not reorder requests within a
path.

Row-class commands are taken in the priority order below. A candidate that
fails its check lets the next one go, so a row-path ACT waiting for its bank
to close never holds back the column path's PRE of that bank.

.. table:: Row-class priority

   ======== ============================================ ===================
   Priority Command                                      Source
   ======== ============================================ ===================
   1        REFPB of a batch at its postponement cap     cou_refresh
   2        ACT A or ACT B of the next row sequence      cou_row_gen
   3        ACT or PRE of the column path                cou_col_sched
   4        REFPB of a batch not yet at its cap          cou_refresh
   5        MRS, with every bank idle                    training engine
   ======== ============================================ ===================

After a core reset the arbiter holds every command for the recovery time
(RECOVERY_CYCLES), then issues PREA and raises o_recovered. The refresh
engine then refreshes every VBA once and raises its swept flag, and the
arbiter's o_ready, which opens admission, is the AND of the two. cou_phy_if
registers the granted commands and the write data onto the PHY ports.

Refresh engine
--------------

cou_refresh, one per pseudo-channel, counts T_REFIPB controller cycles
between ticks and adds one owed batch at each tick. A pointer names the VBA
of the next batch. A three-state sequencer (idle, first REFPB, second REFPB)
offers the batch to cou_cmd_arb as a registered ref_cmd_t and keeps the
offer and its bank until the grant. After each grant a small counter holds
the next offer for tRREFD, taking the phase of the grant from the issued
commands, and a per-VBA counter keeps the VBA in the refreshing state until
tRFCpb after its second REFPB. The cap is clamped to 7 and registered, and
the batch at the head is forced while the owed count exceeds it. A sweep
counter runs the eight batches after the recovery PREA and then raises
o_swept, which the command arbiter uses to open admission.

The engine's outputs reach the other units of its pseudo-channel as listed
below.

.. table:: Refresh engine outputs

   ================== ================================= =========================================
   Output             Destination                       Meaning
   ================== ================================= =========================================
   o_ref_cmd          cou_cmd_arb i_ref_cmd             REFPB offer, forced at the cap
   o_bank_need        cou_col_sched i_bank_need (OR)    close the head VBA's banks when no hit
   o_bank_block       cou_col_sched i_bank_block        no ACT, RD or WR, precharge if open
   o_vba_block        cou_qos_arb, cou_row_gen          no admission, no new sequence
   o_vba_refreshing   cou_row_gen i_vba_refreshing      refreshing state of the VBA model
   o_shadow           drift tracker                     some VBA is inside its tRFCpb
   o_swept            cou_cmd_arb i_swept               sweep after reset finished
   o_postpone_inc     cou_regs REF_POSTPONED            one postponement this cycle
   o_forced_inc       cou_regs REF_FORCED               one forced batch this cycle
   ================== ================================= =========================================

o_vba_block and o_bank_block cover the VBA of a forced batch and the VBA of a
batch from its first offer to its second grant. The pending vectors lag
admission by a cycle or two, so a request admitted just before the VBA
closes can still arrive after a batch has started. It then waits behind the
batch, which needs only idle banks, and the block keeps them idle.

Data path
=========

Write buffer
------------

cou_wbuf holds 320 slots of 512 data and 64 strobe bits in one
cou_ram_1r1w per pseudo-channel: 64 slots per port and 64 for maintenance. A
round-robin arbiter takes one piece per cycle from the ports. For each
granted write the launch time is computed from WL and the command's phase,
the slot is read ahead of it, partially strobed words are merged with the
read-modify-write data, the check bytes are encoded (poisoned where the read
was uncorrectable) and the burst is handed to the PHY interface. The slot is
released once read. A WR_row needs nothing of its own here. The row
generator tags each of its 64 columns with the slot base + i of the request's
region, with merge clear, and each column launches at WL after it in its
phase like any column write. Words without strobes are masked from the
stored strobes.

Read path
---------

cou_rdpath keeps the tags of granted reads in an in-order FIFO and captures
each lane of the PHY read data in a small per-lane FIFO when it arrives. The
oldest read's burst is released when all nine lanes are present and RD_LAT
cycles have passed since its command. SECDED decoding is pipelined, and the
corrected data goes to the owning port's return-buffer bank, to the write
buffer's merge slots (read-modify-write) or to maintenance. The columns of a
RD_row carry return-buffer slots base + i modulo 128 from the row generator,
so the burst fills the slots allocated when the port split it.

Both units report whether a burst is in flight, which the drift tracker uses
to place tap updates between bursts. The signals are listed below.

.. table:: In-flight outputs

   ============== ========== ==================================================
   Signal         Unit       Set
   ============== ========== ==================================================
   o_wr_inflight  cou_wbuf   From the cycle after a WR grant to the data launch
   o_rd_inflight  cou_rdpath From the RD command cycle to the burst's release
   ============== ========== ==================================================

Training and drift tracking
===========================

Maintenance requester
---------------------

cou_maint holds the training engine, the drift tracker, their result store
and one cou_maint_port per pseudo-channel. An engine hands a port one
operation at a time: one or two reads of a maintenance column, a write of
the pattern P, or a write followed by a read of the same column. The port
writes P into the next free slot of the maintenance region of the write
buffer, waits two cycles for the RAM write, and then offers the write and
its read to the arbiter as requester 4, holding each request until it is
granted. Returned bursts arrive raw from cou_rdpath in issue order. Each is
registered and compared with the expected burst (the read-pattern burst or P
with its check bytes, both package constants), and the per-bit pass and
inverted vectors are ANDed over the reads of the operation. Because an
engine never has reads of two operations in flight, the port only counts
returns and needs no tags.

The PHY control port is muxed in cou_maint: training while it runs, the
drift tracker while it is enabled, and the PHY_CTL register otherwise. A
register write that arrives while an engine owns the port is dropped and
flagged in TRAIN_INFO. The output is combinational from the engines, so a
main-tap update can be gated by the in-flight signals of the same cycle.
Training also asks the column scheduler to close every bank of its
pseudo-channel while its MRS waits, through the bank-need input, because an
open page of the maintenance row would keep the MRS from issuing.

Training engine
---------------

cou_train is one sequencer for the channel. It holds client admission on
both pseudo-channels (i_train_active of each arbiter), waits until both
back ends and both ports have been idle for 16 cycles, and then trains PC0
and PC1 in turn. Every sweep point writes the probe taps of all 72 bits, one
PHY control update per cycle, and then issues its operation. The window of
each bit is tracked by cou_train_window as the sweep goes: the current run
of passing taps and the longest run so far, with a second copy that keeps
the windows of the best Vref. Centres, edge distances and eye widths are
computed for one bit per cycle while the main taps are written, and the
worst-bit width of a Vref code is found by the same one-bit-per-cycle scan.

The sweeps dominate the training time. A point costs 72 control updates and
one maintenance round trip, and each pseudo-channel has ten sweeps of 64
points (read deskew, write deskew and eight Vref codes), so training takes
about 1,300 points of roughly 110 cycles. The unit testbench measures
144,700 cycles with a round trip of about 30 cycles (make test-unit
UNITS=maint), within the specification's 160,000.

The results sit in cou_train_store in flops: per pseudo-channel the nine
gate offsets, the chosen Vref and worst widths, and for each bit and
direction the main tap and its distances to the two window edges. The
register file reads the window one cycle after its request. The drift
tracker reads the same entries and writes back moved main taps.

Drift tracker
-------------

cou_drift keeps one phase counter. PC0 is due when it wraps and PC1 half a
period later, and each due reloads that pseudo-channel's burst credit from
DRIFT_BUDGET. A round runs the four edges in turn, each with 72 probe-tap
updates followed by one operation, and keeps the 72 pass bits of each edge.
From them it forms the up and down vectors of reads and writes, and walks
the 144 entries one per cycle. An entry with a legal move is presented only
in a cycle in which neither o_rd_inflight nor o_wr_inflight of its
pseudo-channel is set. After 64 cycles of waiting the tracker raises
i_train_active of that pseudo-channel, which stops client admission there,
so a client stream cannot hold the updates off for long.

A round issues six bursts. At the reset values both pseudo-channels are
probed every 2665 cycles, and the maintenance share of the data bus is
0.23% per pseudo-channel in the unit testbench.

Bounds
======

Read latency while another port streams rows
--------------------------------------------

The bound on the wait of a 64-byte read on a port of nonzero weight, while
another port streams rows on the same VBA, is the sum below in controller
cycles at the default timings. It applies once the row command generator and
refresh engine are present.

.. table:: Read latency bound

   ========================================================== =======
   Term                                                       Cycles
   ========================================================== =======
   AR acceptance, map and split to the queue head             4
   Two row sequences pending on the claimed VBA (2 x 64)      128
   Re-open between them (tRP + tRCDRD = 30 tCK)               15
   Remainder of tR2RS not hidden by streaming                 28
   One forced refresh batch (tRREFD + tRFCpb = 308 tCK)       154
   Admission turn of a port waiting for row-queue space       64
   Wait for a sequence boundary, not overlapped with the turn 32
   Refills held for requesters whose queues ran empty         1024
   PRE and ACT of the read's bank (tRP + tRCDRD)              16
   Read latency to release (RD_LAT + 1)                       17
   SECDED, return buffer and R output                         6
   Total                                                      1488
   ========================================================== =======

The total is above the 600-cycle target. The refill hold term is the
arbiter's budget of held cycles between two refills. A budget of 128 cycles
would bring the total to 592, but then the weight-8 port at 8/4/2/2 reaches
a share of only about 0.34, because it empties its queue many times between
refills and each refill clips its unspent deficit. The 1024-cycle budget
keeps the shares within 5% and leaves this bound unmet, which is listed as a
known issue until the row generator is built and the case is measured.

Refresh at the postponement cap
-------------------------------

When more batches are owed than the cap allows, the head VBA is closed to
admission and to new row sequences, a row sequence whose activates were
issued completes, and the column path precharges the VBA's banks whatever
hits are queued. Both REFPB of the batch are then issued within the bound
below, counted from the first cycle in which the batch is forced. The
interface specification gives the same bound as a formula of the timing
registers.

.. table:: Refresh-at-cap bound

   ============================================================= =======
   Term                                                          Cycles
   ============================================================= =======
   Row sequence on another VBA holding the column slots          64
   Sequence on the forced VBA whose activates were issued        64
   tRRDS + tRCDRD, WL + 2 + tWR, tRP and tRREFD (70 tCK)         35
   Registered offers of refresh, schedulers and command arbiter  16
   Total                                                         179
   ============================================================= =======

A bank opened by the column path is closed faster than this: its PRE waits
at most max(tRAS, tRCDWR + WL + 2 + tWR) + tRP = 54 tCK from its ACT. The
bound is far below T_REFIPB (4157 cycles), so the owed count never passes
cap + 1.
