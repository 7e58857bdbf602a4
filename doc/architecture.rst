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
released once read.

Read path
---------

cou_rdpath keeps the tags of granted reads in an in-order FIFO and captures
each lane of the PHY read data in a small per-lane FIFO when it arrives. The
oldest read's burst is released when all nine lanes are present and RD_LAT
cycles have passed since its command. SECDED decoding is pipelined, and the
corrected data goes to the owning port's return-buffer bank, to the write
buffer's merge slots (read-modify-write) or to maintenance.

Registers
=========

Register file
-------------

cou_regs decodes one access per request from the bridge and answers exactly
one cycle later. It holds the register map in cou_regs_pkg and is split by
function: cou_regs_cfg keeps the configuration registers (control, timing
table, QoS, partitions, scheduler, refresh and drift settings, PHY_CTL)
with their read-back, cou_regs_status keeps status, the interrupt
registers, the ECC log and the saturating event counters, and one
cou_regs_port_stats per port counts bandwidth and latency. Each block drives
zero read data outside its own addresses, and the top ORs them. A
TRAIN_RESULT read sends the word address to the training engine, whose
answer arrives in the acknowledge cycle and bypasses the read data flop.

APB bridge
----------

cou_apb_cdc carries one transfer at a time between the clocks with a
four-phase request and acknowledge through cou_sync_2ff. The transfer fields
stay in APB-side flops and are sampled by the core only while the request is
up, and the read data and an error flag stay in core-side flops while the
acknowledge is up. No part of the bridge counts cycles of the other clock,
so it works at any ratio. Two handshakes keep a stale acknowledge from
answering a later transfer:

* after an APB reset the APB side raises a flush request and waits for its
  acknowledge to rise and fall before the first transfer, and the core side
  drops its acknowledge and discards the access in progress on the flush,
* after a core reset the core side waits two cycles for its request
  synchronizer and answers a request that is still high with the error flag
  and no access, because it may have been raised before the reset.

The APB side also refuses a new transfer at once, with PSLVERR, while the
core is seen in reset.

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
