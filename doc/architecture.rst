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

The admission order of each queue is kept as one bit per pair of entries,
which gives the full order that stage 2 uses. The same-bank order of stage 1
is the full order masked by a compare of the two entries' bank fields, so it
holds no state of its own. The hit flag of an entry changes only when its bank
opens or closes. The row of the bank that opened is compared with every
entry's row, which relies on at most one ACT per cycle. The command arbiter
places one row-class command per cycle, and an assertion checks it.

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

A bank that the row path or refresh needs (i_bank_need) keeps serving its
live hits. It is precharged when none is left or when its hit run reaches the
hit cap, and it is not opened again while the need lasts. A blocked bank
(i_bank_block, refresh at its cap) takes no ACT, RD or WR and is precharged
whatever hits are queued. An offer shown when the block rises can still be
granted in that cycle and the next. The PRE follows within 24 cycles at the
default timings: four cycles to register the block, stage 1 and the row
offer, the longer of tRAS and the write recovery (WL + 2 + tWR) in controller
cycles, and three cycles for offers already in the pipeline.
Row requests shown at admission belong to the row command generator and are
ignored.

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

Synthesis results
=================

The block is synthesized with Yosys onto the ASAP7 standard cells through the
OpenROAD flow, keeping the module hierarchy, and timed with OpenSTA at the slow
corner (WC) against a 1.876 ns clock (533 MHz). Timing is taken before
placement, so it includes no wires and an ideal clock. The return-buffer and
write-buffer RAMs are the platform's register-file macros. The constraint file
gives every block port half the period as input or output delay. Figures come
from ``make synth``, which runs syn/synth.sh for each top. Each top below was
run on its own as ``syn/synth.sh BUILD TOP``, the step that ``make synth``
runs for it.

Whole design
------------

The table below gives cou_hbmc per unit (``make synth``, top cou_hbmc). It was
measured before the pair order, the hit-flag update and the bank block of the
column scheduler were added, so its cou_col_sched row is the earlier version
(the next table gives both). Units that the flow flattened into the top
(cou_cmd_arb, cou_phy_if, cou_apb_cdc and the glue of cou_axi_port) are
counted in the top-level row.

.. table:: cou_hbmc cells, flops and area per unit

   ============================ ====== ========= ======= ====== ========= =========
   Unit                         Count  Cells     Flops   Macros Cell um2  Macro um2
   ============================ ====== ========= ======= ====== ========= =========
   cou_axi_port                 4      75,813    12,542  16     10,354.1  4,403.0
   cou_col_sched                2      182,366   21,292  0      23,576.1  0.0
   cou_wbuf                     2      24,366    3,919   27     3,358.9   7,430.1
   cou_timing                   2      21,288    2,110   0      2,636.5   0.0
   cou_rdpath                   2      20,549    4,989   10     3,341.9   2,339.1
   cou_qos_arb                  2      14,448    709     0      1,719.0   0.0
   cou_regs                     1      9,516     1,242   0      1,259.6   0.0
   Top level                    1      14,686    3,319   0      2,178.0   0.0
   cou_hbmc                     1      853,487   120,767 138    114,119.0 37,150.4
   ============================ ====== ========= ======= ====== ========= =========

Unit rows give one instance, and the cou_hbmc row the whole block. The two
column schedulers hold 43% of the cells and 41% of the standard-cell area.

The timing of the whole design is summarized below by path class. Between
units, a path now has the full period.

.. table:: cou_hbmc setup timing

   ============ ========= ========= =============================================
   Class        Slack ps  Failing   Worst path
   ============ ========= ========= =============================================
   reg_to_reg   -46.5     394       cou_timing pre_wait_r through cou_cmd_arb to
                                    cou_timing act_wait_r (pseudo-channel 1)
   in_to_reg    +2.8      0         i_axi_arlen to cou_axi_port_rd ready_r
   reg_to_out   +234.0    0         cou_axi_port_accept avail_r to o_axi_arready
   in_to_out    -658.9    9         i_axi_arlen to o_axi_arready through
                                    cou_axi_port_accept
   ============ ========= ========= =============================================

The worst endpoint of each unit is listed below. The 18 flops that the flow
left in the top level with generated names are grouped with the block's output
ports in this list. Timed alone with OpenSTA on the same netlist, their worst
endpoint has +247.3 ps (from the reset). Every failing register-to-register
endpoint is therefore in cou_timing. A second OpenSTA run on the same netlist
with the current syn/report_timing.tcl, which writes every failing endpoint to
a file, lists the 394 endpoints. They start at pre_wait_r of pseudo-channel 1
or ref_wait_r of pseudo-channel 0 and end at the act, pre, rd, rrd and wr
wait registers of cou_timing, and 317 of them miss by less than 20 ps.

.. table:: cou_hbmc worst endpoint per unit

   ============= ========= ===================================================
   Unit          Slack ps  Worst path
   ============= ========= ===================================================
   cou_timing    -46.5     pre_wait_r through cou_cmd_arb to act_wait_r
   cou_axi_port  +2.8      i_axi_arlen to cou_axi_port_rd ready_r
   cou_wbuf      +112.0    internal register to o_free_slot
   cou_col_sched +164.7    held column offer to column offer
   cou_qos_arb   +228.2    cou_col_sched read queue bank to the credit flags
   cou_regs      +231.2    i_axi_rready to the port statistics
   cou_rdpath    +357.2    i_phy_rdata_valid to release_ram_r
   cou_phy_if    +761.7    cou_timing pre_wait_r to o_phy_cmd_row
   cou_cmd_arb   +820.8    cou_timing pre_wait_r to state_r
   cou_apb_cdc   +4,643.9  i_apb_psel to pslverr_r (APB clock)
   ============= ========= ===================================================

The two unit misses on input paths (cou_qos_arb and cou_col_sched, measured
with a half-period input budget) are met in the whole design, where those
inputs come from registers of the neighbouring unit. The in_to_out paths are combinational paths between
block ports (AXI AR length to AR ready, and APB PSEL to PREADY at -96.9 ps),
which have no budget left after the two half-period port delays. The reset
fans out unbuffered before placement and is not judged (-709.5 ps).

Column scheduler
----------------

The table below compares one cou_col_sched before and after the pair order,
the derived same-bank order and the hit-flag update (``make synth``, top
cou_col_sched). The order matrices of the read and write queues fall from
10,240 to 2,512 flops, and the hit flags no longer select a bank row per
entry.

.. table:: cou_col_sched cells, flops and area

   ================================ ========= ======= ========= ========= ======= =========
   Instance                         Cells     Flops   Cell um2  Cells     Flops   Cell um2
                                    before    before  before    after     after   after
   ================================ ========= ======= ========= ========= ======= =========
   cou_col_sched                    181,472   21,292  23,503.8  140,504   13,596  18,233.6
   u_rdq (read queue)               91,277    13,312  12,416.1  63,928    7,136   8,716.9
   u_rdq.u_slots.u_age (order)      25,785    8,192   4,574.4   23,018    2,016   3,173.7
   u_wrq (write queue)              52,192    7,174   6,882.8   37,806    5,622   5,229.1
   u_wrq.u_slots.u_age (order)      7,435     2,048   1,239.1   5,664     496     782.3
   u_bank (bank state, stage 1)     20,788    452     2,192.8   21,254    468     2,252.8
   u_offer (stage 2)                11,761    0       1,344.9   11,769    0       1,345.7
   u_row (row offer)                3,880     25      434.8     3,952     25      429.3
   ================================ ========= ======= ========= ========= ======= =========

The unit timing of cou_col_sched, with half the period on its ports, is given
below. The bank block adds 16 flops to u_bank.

.. table:: cou_col_sched setup timing, unit run

   ============ ================= ================= ==========================================
   Class        Slack ps before   Slack ps after    Worst path
   ============ ================= ================= ==========================================
   reg_to_reg   +143.7            +140.3            held column offer to column offer
   in_to_reg    -285.7 (192)      -288.0 (192)      i_ready_rd through stage 2 to the offer
   reg_to_out   +310.2            +387.7            read queue bank to o_bank_pending
   ============ ================= ================= ==========================================

The in_to_reg miss comes from the half-period input budget. In the whole
design the ready vectors leave registers of cou_timing, and the worst
cou_col_sched endpoint there has +164.7 ps, so the miss is not carried into
the block. That figure is from the earlier RTL; stage 2 was not changed since.
