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
register file. Each back end holds a QoS arbiter, a column scheduler, a timing
and bank-state tracker, a command arbiter, the PHY interface, a write buffer
and a read path. The row command generator, refresh engine, training engine
and drift tracker are planned units that attach to the back end through the
arbiter and the command arbiter.

.. code-block:: text

   AXI0..3 --> cou_axi_port x4 -----------------+   per pseudo-channel (x2)
     ^         (cou_addr_map, return buffer)    |
     |                                          v
     |                       cou_qos_arb --> cou_col_sched --> cou_cmd_arb --> cou_phy_if --> PHY
     |                            ^  credits, pending  ^  ready      |   ^ check      |
     |                            +--------------------+-------- cou_timing           |
     |                                                               |                |
     +---- return buffer <-- cou_rdpath (capture, SECDED) <----------+----------------+
                             cou_wbuf (write buffer, merge, launch) --> cou_phy_if

   APB --> cou_apb_cdc --> cou_regs (timing table, QoS, partitions, log, counters)

Every unit is in its own file with the prefix cou\_. Shared types, sizes and
encodings are in the package cou_pkg. RAMs sit behind cou_ram_1r1w and
synchronizers behind cou_sync_2ff.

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

A splitter (cou_axi_port_split) walks each accepted read burst one piece per
cycle and pushes the pieces into the request queue of the burst's
pseudo-channel. A row read leaves the splitter as one RD_row request that
names the first of its 64 return-buffer slots. Write beats are merged per
piece in the port and written to the write buffer once per piece, and the
piece then enters the queue. A row write is held in the row store
(cou_axi_port_row) until its 64 beats are in the write buffer and then leaves
as one WR_row request, or as 64 column requests if any word was partially
strobed. The queue head of each pseudo-channel is offered to that
pseudo-channel's arbiter, which pops it on admission. A row request counts
for all 64 pieces of its burst when B waits for admission.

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

Admission is built from one cou_qos block for the channel. It holds a
deficit unit (cou_qos_deficit) and one arbiter (cou_qos_arb) per
pseudo-channel. Each arbiter admits at most one request per cycle from the
four port queues and the maintenance requester. It keeps the column and row
queue credits per requester from its own admissions and the back end's
retire reports, and applies bank exclusion with claims (cou_qos_excl)
against the pending-work vectors of the two paths and the VBAs closed by
refresh. The admission output is registered, so the scheduler receives a
request in the cycle after its grant, and the arbiter folds its admission of
the previous cycle into the pending vectors until the scheduler shows it.
Retire reports and the QoS configuration are registered at its inputs, so an
entry returns its credit a cycle after the report and a configuration write
applies a cycle later.

The deficit unit keeps one deficit per requester for the whole channel. Both
arbiters read the same registered cover flags (deficit at least 1, and at
least 64), and the unit charges the grants of both in the cycle they are
made, so a requester admitted on both pseudo-channels at once on one cover
goes below zero by at most two costs. Every charge and refill outcome is
prepared from the registered deficit and the head kinds, and the grants only
select one.

The arbiter interleaves the ports in visits of as many admissions as their
weight (8, 4, 2 and 2 at the share target). A heavy port is then admitted at
a steady rate rather than in runs of hundreds of requests, so its return
buffer drains evenly, and the column queue holds work of every streaming
port rather than of one VBA. An uncovered weighted head with queue space is
admitted when no covered one can be, so admission does not stop while the
other pseudo-channel still spends deficit. The debt is carried below zero
and repaid from later refills, so no refill is ever held back.

The latency of the weight-8 port in shares_8422 was split by stage with a
monitor bound to cou_hbmc for one run of the test (seed 1). The monitor is not
part of the repository's tests. The table below gives the mean over the port's
R beats after the first 5,000 cycles, in cycles, for the arbiter with the
refill hold and for the arbiter described here.

.. table:: Read latency of port 0 in shares_8422 by stage

   ============================================== =========== ===========
   Stage                                          Refill hold This design
   ============================================== =========== ===========
   AR acceptance to the port's request queue      92          47
   Request queue to admission                     5           6
   Admission to column issue                      32          58
   Column issue to the return buffer              21          21
   Return buffer to the R beat                    94          77
   AR acceptance to the first beat of a burst     240         205
   ============================================== =========== ===========

With the refill hold, the weight-8 port reached half of the beats only
because the hold idled the data bus (1.54 beats per cycle), and most of its
latency was spent waiting at the port for admission and in the return buffer
for its own R channel. Its 16 KB of return space limits it to 256 beats in
flight, which at one beat per cycle leaves 256 cycles for the whole trip.
Interleaving the ports by weight admits it at a steady rate, so it keeps
enough reads in flight to stream its R channel at about 0.95 beats per cycle
while the scheduler queue runs fuller.

The admission figures measured by the top-level tests of ``make test-top``
(shares_8422 seed 1 and read_stream_bw seed 13) are given below. The targets
are those of the interface specification.

.. table:: Measured admission results

   ================================ ================================ ===========================
   Test                             Result                           Target
   ================================ ================================ ===========================
   shares_8422, window 0            0.4829 0.2587 0.1294 0.1290      each within 5% of its share
   shares_8422, window 1            0.4822 0.2586 0.1295 0.1297      each within 5% of its share
   shares_8422, data bus            1.977 beats per cycle            none
   read_stream_bw, data bus         1.753 beats per cycle            at least 1.8
   ================================ ================================ ===========================

read_stream_bw remains below its target and is a listed known issue.

Note that the reserved column-queue entries limit one port to 64 minus the
other requesters' unused reservations on one pseudo-channel (38 entries at
the reset reservations), so a port whose requests all fall on one
pseudo-channel for a while cannot take more than that share of it.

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
phase to the scheduler, and an exact check of the arbiter's candidates
against the current counters.

Command arbiter and PHY interface
---------------------------------

cou_cmd_arb checks the column and row-class offers against the tracker and
places them in the two phases of the cycle, at most one of each and never two
commands to one bank. It forwards the tags of granted reads and writes to the
data path. After reset it holds every command for the recovery time and then
issues PREA. cou_phy_if registers the granted commands and the write data
onto the PHY ports.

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
released once read.

Read path
---------

cou_rdpath keeps the tags of granted reads in an in-order FIFO and captures
each lane of the PHY read data in a small per-lane FIFO when it arrives. The
oldest read's burst is released when all nine lanes are present and RD_LAT
cycles have passed since its command. SECDED decoding is pipelined, and the
corrected data goes to the owning port's return-buffer bank, to the write
buffer's merge slots (read-modify-write) or to maintenance.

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
   PRE and ACT of the read's bank (tRP + tRCDRD)              16
   Read latency to release (RD_LAT + 1)                       17
   SECDED, return buffer and R output                         6
   Total                                                      464
   ========================================================== =======

The arbiter never holds a refill back, because an uncovered head is admitted
rather than left waiting, so no refill term enters the sum. The sum has not
yet been measured against a row stream, because the row command generator is
not yet part of the top level.

Refresh at the postponement cap
-------------------------------

When the owed batches of a VBA reach the cap, the VBA is closed to admission,
a running row sequence completes, and the column path precharges the VBA's
banks. The batch then issues within the bound below, in cycles at the default
timings.

.. table:: Refresh-at-cap bound

   ========================================================== =======
   Term                                                       Cycles
   ========================================================== =======
   Completion of a running row sequence (ACT to last column)  72
   Write recovery of the last write (WL + 2 + tWR = 28 tCK)   14
   Precharge (tRP)                                            8
   REFPB to bank A, tRREFD, REFPB to bank B                   6
   Total                                                      100
   ========================================================== =======
