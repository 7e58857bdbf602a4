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

Every unit is in its own file with the prefix cou\_. The top level cou_hbmc
holds the AXI ports, admission (cou_qos, which contains the QoS arbiter of
each pseudo-channel and the deficits they share), the maintenance requester,
the APB bridge and the registers. It instantiates one cou_hbmc_pc per
pseudo-channel, which holds the column scheduler, row command generator,
refresh engine, timing tracker, command arbiter, PHY interface, write buffer
and read path of that pseudo-channel. Shared types, sizes and encodings are
in the package cou_pkg, and the tracker's counter types are in
cou_timing_pkg. RAMs sit behind cou_ram_1r1w and synchronizers behind
cou_sync_2ff.

Request path
============

AXI port
--------

Each cou_axi_port accepts AR and AW bursts, checks them with cou_addr_map,
and keeps a table of up to 32 outstanding read bursts and 32 outstanding
write bursts in acceptance order. A read burst is accepted whenever a table
entry is free, because its return space is reserved only when each of its
reads starts. A write burst is accepted only when its pieces fit in the
port's own region of the write buffer, allocated as a ring in acceptance
order.

AR and AW are first taken into a two-entry skid buffer each, together with
their decode, so ARREADY and AWREADY come from flops and never depend on the
request. The firewall judges a burst with the partition in force at its
handshake. The table entry, and for writes the slot check and the ring
allocation, work on the buffer head one cycle later, which adds one cycle
between the handshake and the request queue. A port still accepts one
address per cycle, and a read's latency is counted from its handshake.

A splitter (cou_axi_port_split) walks each accepted read burst one piece per
cycle and pushes the pieces into the request queue of the burst's
pseudo-channel. A row read leaves the splitter as one RD_row request. Write
beats are merged per piece in the port and written to the write buffer once
per piece, and the piece then enters the queue. A row write is held in the row
store (cou_axi_port_row) until its 64 beats are in the write buffer and then
leaves as one WR_row request, or as 64 column requests if any word was
partially strobed. The queue head of each pseudo-channel is offered to that
pseudo-channel's arbiter, which pops it on admission. A row request counts for
all 64 pieces of its burst when B waits for admission.

Return space is kept by cou_axi_port_rsv, one per pseudo-channel, as a ring of
positions in the port's request order. The read at a queue head takes the next
position (64 for a RD_row) when it is admitted, which names its slots, and it
starts on the device once its last position lies within 128 of the oldest slot
not yet sent on R. A column read starts at admission, so a column head is held
until its slot fits, and also while an admitted RD_row of the port on that
pseudo-channel has not started, unless no older read of its ID is unstarted. A
passing column read lies behind the 64 positions of every row it passes, so
the space left always covers them. The row generator chooses a RD_row only
when it is the port's oldest unstarted RD_row there and the port's registered
rsv_ok flag says that row fits. The RD_row starts at the grant of its ACT A,
after which the choice can no longer be returned, and the row generator
reports the start in the next cycle. Until then the port keeps the row
unstarted, so rsv_ok still describes it and the column reads of its ID stay
held. Its room can only grow meanwhile, because its positions were fixed at
admission. A RD_row head
is held while the youngest admitted row of the port there does not fit, so at
most one admitted row per port and pseudo-channel cannot start. Each port
shows such a parked row on its parked flag, and a RD_row head that would not
fit once admitted is also held while two other ports are parked there, so at
most two of the four RD_row entries hold parked rows. A column read at either
queue head whose ID has an older RD_row that has not started raises the port's
promote flag on the pseudo-channel of the oldest such row, and the row
generator then promotes the port's oldest unstarted RD_row there, which takes
the rows ahead of it along. A read head of either kind is held while an older
burst of its ID still has a piece to admit on either pseudo-channel. A held
head is offered to the arbiter with its valid low, so it does not keep its
turn.

The table below lists the signals that a port exchanges, per pseudo-channel,
with the row generator and with the other ports.

=================  =========  ==================================================
Signal             Direction  Meaning
=================  =========  ==================================================
rd_start_valid     in         ACT A of a client RD_row was granted in the last cycle
rd_start_port      in         Port of that RD_row
rd_start_burst     in         Burst-table index the RD_row was admitted with
rsv_ok             out        The port's oldest unstarted RD_row fits, low on a start
promote            out        A column read waits for an unstarted RD_row of its ID
parked             out        The port holds an admitted RD_row that cannot start
parked (others)    in         The parked flags of the other ports
=================  =========  ==================================================

R beats are sent from the return buffer in ID order: a burst is eligible when
no older burst of the same ID is outstanding, every piece of it has been
admitted and the slot of its next beat is filled, and a started burst keeps
the R channel until RLAST. The slots of a RD_row may still hold older data
before the row starts, so its data is looked for only after the start. A slot
is free again once its beat has been sent on R, and freed slots return to the
ring in ring order. B is sent for the oldest complete burst of an ID once
WLAST has arrived and every piece has been admitted.

The read side is split in two. cou_axi_port_rd keeps the burst table, the ID
order, the reservation of each pseudo-channel and the choice of the next
burst for R. cou_axi_port_rout holds the return-buffer RAMs with their fill
and error flags, the beat context of the burst on R, the RAM read stage and
the three-entry output queue that counts each burst's latency. The burst
table hands a chosen burst's fields to the context when the context is
free, and the context reports its burst and its last beat back.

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
retire reports, and gives each head one class of the specification's class
table (cou_qos_excl) from the VBA states, the aged-row token, the queued row
entries and the VBAs closed by refresh. Every head and the grant are registered, and the admitted request
is selected from those registers, so the scheduler receives a request in the
cycle after its grant. The exclusion registers the pending
vectors at its input and folds in the arbiter's admissions of the last two
cycles, which the registered vectors do not show yet. Work that ends is
seen a cycle late, which can hold a head of the other path for one more
cycle.
Retire reports and the QoS configuration are registered at its inputs, so an
entry returns its credit a cycle after the report and a configuration write
applies a cycle later.

A client row read head is held in the class Row entry kept while the free
row read entries are no more than the ports ranking ahead of it in the row
round that have a row read head but no row waiting in the queue. The row
command generator reports its round credits and a registered flag per port
for a row read admitted and not chosen. The arbiter registers the rank of
every pair of ports and the ports that need an entry, masks the latter with
its own row read admissions that the queue does not show yet, and compares
the count with the free entries of its row count, so the class is decided
from flops alone and stays off the grant path. A counter per requester
counts the cycles in which its head is kept and is cleared on the way out
like the head age, and a head whose count has reached ROW_KEEP_LIMIT or
whose age flag is set is not kept. A kept head is reported to the deficit
unit as wanting, and as able when covered, but it never becomes the turn
holder.

Each column queue's credits are kept by cou_qos_credit, which applies the
reservation rule of the interface specification (section Quality of
service). It counts the entries of each requester and in total, and flags a
requester that may take an entry by its own right when it holds fewer
entries than its reservation, or than one where the reservation is 0. The
sum of the other requesters' unused reservations, which decides every other
admission, counts only the reservations themselves. A requester without a
reservation therefore takes its first entry past the others' reservations,
and no reservation setting locks it out. The flags of the next cycle are
prepared for every admission outcome and selected by the registered
admission.

The deficit unit keeps one deficit per requester for the whole channel. Both
arbiters read the same cover flags (deficit at least 1, and at least 64),
which follow every grant up to the previous cycle, so a requester admitted on
both pseudo-channels at once on one cover goes below zero by at most two
costs. The balance of every charge and refill outcome is prepared from the
deficit and the head kinds and registered, and the grants and the refill,
registered beside them, select the deficit and its cover flags in the next
cycle (section Admission grant).

The arbiter interleaves the ports in visits of as many admissions as their
weight (8, 4, 2 and 2 at the share target). A heavy port is then admitted at
a steady rate rather than in runs of hundreds of requests, so its return
buffer drains evenly, and the column queue holds work of every streaming
port rather than of one VBA. An uncovered weighted head with queue space is
admitted when no covered one can be, so admission does not stop while the
other pseudo-channel still spends deficit. The debt is carried below zero
and repaid from later refills, so a refill is never held back for an
admission.

The requester that holds the turn for the purposes below is the first
covered weighted requester counting from the turn. A turn that lands on a
requester with no head therefore passes on at once, rather than to whichever
head happens to be ready when an entry frees. The holder keeps the turn
only while its head lacks queue space and entries of that queue are in use,
because that space frees by itself. Others are then admitted only into
another queue or into entries that they may take by their own right. A head
held by the row path's ownership of its VBA, by block order or by the
aged-row token does not keep the turn.

A background head is picked when no weighted head is eligible, under the
same limit while the holder waits for space. Weighted heads that wait for
space do not count, because a row head among them can wait for an entry
held by rows of the VBA that a background head keeps from being chosen.
The arbiter registers the VBAs of column heads that wait on the row path's
ownership (o_col_held) for the row choice. A head held by block order is
left out, since it waits for a queued row of its own VBA.

A weighted head that is eligible or short of queue space counts as wanting
admission for the refill (o_want). A head held by the row path, block order,
the aged-row token or a refresh block does not.

A row admission holds the refill back for the next 4 cycles while the
admitted requester's deficit still covers another row (64). Each row
admission restarts the hold, which is kept per requester by a 3-bit counter
in cou_qos_deficit. A port whose RD_row alternate between the
pseudo-channels under one ID shows its next row head only after the other
pseudo-channel has admitted the row ahead of it, a gap of a few cycles after
each admission. Without the hold a refill fell in that gap as soon as the
lighter ports had spent their deficits. The weight-8 port's deficit was then
clipped at the cap while the others gained their full amounts, and since a
row admission ends a visit, ports 0 and 1 were admitted rows one for one.
Admission itself is never held, because an uncovered head is admitted when
no covered one can be.

A monitor bound to cou_qos_deficit, cou_qos_arb, cou_row_gen_queue and the
ports' return-space units, on a build that took the hold length from a
plusarg, gave the figures below for shares_8422_rows_one_id (seed 413) over
the test's window of 100,000 cycles, with hold lengths of 0 and 4. The
monitor and the plusarg are not part of the repository.

.. table:: Row admission of shares_8422_rows_one_id with and without the hold

   ============================================ ===== ===== ===== =====
   Figure                                       Port0 Port1 Port2 Port3
   ============================================ ===== ===== ===== =====
   Row admissions on PC0, without the hold      519   520   260   261
   Row admissions on PC0, with the hold         772   393   197   197
   Mean deficit, without the hold               917   130   43    64
   Mean deficit, with the hold                  848   100   34    51
   Mean RD_row entries of PC0, without the hold 0.69  0.98  1.05  1.23
   Mean RD_row entries of PC0, with the hold    1.15  0.85  0.87  1.09
   Share of R beats, without the hold           0.333 0.333 0.167 0.167
   Share of R beats, with the hold              0.496 0.253 0.126 0.126
   ============================================ ===== ===== ===== =====

Without the hold 260 refills fell in the window and with it 197. Without
the hold every port had a row head at the PC0 arbiter in 97% to 99% of the
cycles, and 96% to 98% of them waited for one of the four RD_row entries,
so the entries went to the ports in turn and the deficits alone set the
shares.

The VBA rule and the row hold weaken the service bound of a weighted column
head. Below a deficit cap of 64 no row head is ever covered and no deficit
covers a row, so neither rule applies,
and the wait of a requester in debt grows only by one refill period of
4D + 1 cycles for each refill that its debt needs. From a cap of 64 a
holder that waits for its VBA keeps both the refill and the turn, while
others are admitted past it from other queues. The bound then gains every
cycle of such a hold and up to 4 cycles after every covered row admission,
and the wait after the head is covered is limited by
the others' deficits (4D) rather than by their weights. One holder waits
only until its VBA frees, but the arbiter rules set no limit on the number
of such holds in one wait, so at the reset cap of 1024 the bound is known
only with the holds counted. The formulas and their derivation are given in
the formal proofs document, section "Weighted service bound".

The VBA rule matters when every port streams RD_row. The streams walk the
VBAs in the same order, so a port's next row usually targets a VBA that
already holds two rows of other ports. Before the rule, such a head lost the
turn and the refill came early, and admission fell to one row per port in
turn. A monitor bound to cou_qos_arb and cou_row_gen_queue for one run of
shares_8422_rows (seed 212), not part of the repository's tests, gave the
figures below over the first 200,000 cycles, with the round credit of the
row queue already in place and before the VBA rule.

.. table:: Row admission of shares_8422_rows without the VBA rule, pseudo-channel 0

   ====================================== ======= ======= ======= =======
   Figure                                 Port 0  Port 1  Port 2  Port 3
   ====================================== ======= ======= ======= =======
   Row admissions                         783     783     777     776
   Cycles with the head held by its VBA   120,679 85,946  160     1,040
   Mean row-queue entries held            0.62    0.86    1.10    1.36
   ====================================== ======= ======= ======= =======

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

The admission figures of this design, with the input of every share test,
are given in the measured results document (Courante-HBMC measured results,
section Share measurements). shares_8422 meets every share in all 11
windows since the column scheduler opens a bank that refresh needs for the
requests queued to it. Before that fix both pseudo-channels stopped for
about 16,000 cycles at a time in this test.

With every port streaming RD_row over consecutive blocks the shares meet
the target (shares_8422_rows), because return space is reserved when a read
starts and rows of one VBA are chosen by weight. Before those two rules the
weight-8 port had no head in 43% of the cycles on PC0, its return buffer
full of rows that waited behind lighter ports' rows on their VBA, and the
shares came out near 0.25 each. With rows to random blocks the weight-8 port
was chosen whenever it had a row that could start, but the four RD_row
entries of a pseudo-channel were mostly taken by the waiting rows of lighter
ports, so its next row waited at admission. The row entry class of the QoS
arbiter keeps free entries for the ports ahead in the row round, and the
row-only random inputs and the half-row input shares_8422_mix now meet the
target, except seed 421 of the whole-row-space input. With one RD_row per
eight 8-beat reads to random blocks the shares still miss (measured
results, section Known issues): the weight-8 port's heads are held for the
per-ID order, return order and return space, and most of its bursts wait
behind an older burst of their ID.

The testbench monitor cou_row_wait_mon (dv/tb) splits the row-stream misses
by cause. With +ROW_WAIT_MON=<cycle> it puts every cycle from then on, for
each pseudo-channel, in the first class that applies to port 0's reads:
its data on the bus, its sequence chosen, its entry in the row queue (fresh,
behind another port's row or its own on its VBA, VBA not ready, waiting for
a choice, or passed by another port's row), its head at the arbiter (with
the arbiter's reason), its return space unable to take a 4 KB read, and
nothing to admit. It prints the table after +ROW_WAIT_SPAN cycles.

read_stream_bw rose from 1.587 to 1.755 beats per cycle with the same fix.
Before it, on PC1 the weight-1 port 2 held 31 of the read entries on average
and was granted 5,741 requests in 30,000 cycles, while port 3 held 13 and
was granted 18,120, so the scheduler served VBA 3 about three times as fast
as VBA 2 and port 2's entries filled the queue. These figures are from the
same monitor (seed 13) and were not measured again after the fix.

The idle data-bus cycles of read_stream_bw are counted by cause with the
idle-cycle monitor of the testbench (cou_idle_mon, bound into each
cou_hbmc_pc). In a cycle without a column command it takes every bank with
queued work, finds the earliest time a column command could reach it from
its own command history in tCK, and charges the cycle to the rule that sets
the earliest of these times. A bank that could have taken a column command
in that cycle is charged to the scheduler instead. The table below gives the
counts over the test's 20,000-cycle window (seed 13, ``make sim-top
TESTS=ext``), as printed at the end of the test, for the scheduler in plain
age order (before) and with the lead VBA of stage 2 (after, section Column
scheduler).

.. table:: Idle data-bus cycles of read_stream_bw by cause

   ==================================== ============== ============== ============ ============
   Cause                                PC0 before     PC1 before     PC0 after    PC1 after
   ==================================== ============== ============== ============ ============
   Hit waits for tRCDRD after its ACT   816 (4.08%)    813 (4.07%)    28 (0.14%)   18 (0.09%)
   Miss, ACT waits for tRP              803 (4.01%)    807 (4.04%)    24 (0.12%)   12 (0.06%)
   Hit legal, no column offer           274 (1.37%)    275 (1.38%)    300 (1.50%)  304 (1.52%)
   ACT legal but not issued             270 (1.35%)    270 (1.35%)    8 (0.04%)    5 (0.03%)
   Miss, PRE legal but not issued       264 (1.32%)    268 (1.34%)    8 (0.04%)    4 (0.02%)
   Miss, PRE waits for tRAS or tRTP     8 (0.04%)      4 (0.02%)      8 (0.04%)    3 (0.01%)
   Hit waits for tCCDL                  3 (0.01%)      2 (0.01%)      2 (0.01%)    2 (0.01%)
   All idle cycles                      2,438 (12.19%) 2,439 (12.20%) 378 (1.89%)  348 (1.74%)
   ==================================== ============== ============== ============ ============

No idle cycle was charged to an empty queue, to return space, to refresh, to
the row path's column window, or to tRRD, tRC or tFAW. Each port kept about
21 requests queued and always had an AR waiting for return space, so the
queue was never short of work. There was one ACT per 31.8 bursts, so only
one access in 32 opens a row and the address pattern is not the cause. The
loss before was the precharge and activate of the row ends: in 1,345 of the
2,438 idle cycles of PC0 no queued request hit an open row. The two streams
of a pseudo-channel are admitted in turn and were served oldest first, so
both VBAs reached their row ends in the same cycles, and all four banks
closed and opened together (about 17.7 idle cycles per row end of the pair)
while no other bank had a hit to fill the bus. The scheduler terms (offers
and activates one or two cycles after they became legal) added about 4% of
the cycles on top, and they fell in the same row ends.

With the lead, the VBA whose next row is queued first runs to its row end
while the other waits, and the other VBA then fills the bus during the
precharge and activate (48 and 13 idle cycles on PC0 and PC1 with no queued
row hit, against 1,345 on PC0 before). Serving first every bank with a
queued miss was tried and left the figure at 1.755 beats per cycle, because
the next rows of the two streams enter the queue within a cycle of each
other, so both VBAs went ahead together and age order kept them in step. The
test gives 1.964 beats per cycle (0.490 to 0.492 per port) against 1.755
before, and the bursts wait about 413 cycles from AR to the first beat
against 460. The remaining idle cycles are mostly hits that were legal one cycle before
the scheduler offered them.

Note that the reserved column-queue entries limit one port to 64 minus the
other requesters' unused reservations on one pseudo-channel, or to its own
reservation and at least one entry where that is more (36 read entries and 16 write
entries at the reset reservations), so a port whose
requests all fall on one pseudo-channel for a while cannot take more than
that share of it.

Admission rules by unit
-----------------------

The admission rules of the interface specification are placed as follows.

* cou_axi_port keeps, per pseudo-channel, the count W of its admitted row
  reads that have not started and its free slots F. It offers a column read
  past an unstarted row read only when the read's ID has no older unstarted
  read and 64 x W is at most F - 1, and it raises a promotion flag for the
  oldest unstarted row read of a column head's own ID and for the unstarted
  row reads ahead of that one on its pseudo-channel. It flags a row read
  head that would be parked.
* cou_qos_arb gives each head exactly one class of the specification's
  class table. The parked-row limit reads one registered count per
  pseudo-channel of row read entries that hold parked rows.
* The block order of a 4 KB block compares the head's block with the
  queued WR_row blocks and with the queued row read blocks of the head's own
  port, and with the block of a row read that holds the aged-row token.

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

Among the banks that the group rule leaves, stage 2 serves first the banks
of the lead VBA and every bank that holds an urgent entry or an entry that
has waited 128 cycles (PASS_AGE). Age order applies among these banks, and
then among the others. The lead is held by one VBA with a queued miss of
either direction until none of its queued requests misses, and a free lead
goes to the lowest VBA with a queued miss. Column streams that are admitted
in turn otherwise reach their row ends together, and all their banks
precharge and open at once while no bank has a hit to fill the data bus.
With the lead, one stream finishes its row first, its precharge and
activate overlap the hits of the other streams, and the lead then passes to
the next stream. The lead delays an entry by at most PASS_AGE cycles. An
urgent entry is never passed, so the hit run and the close of an urgent
write's bank keep the order that the urgent-write bound assumes.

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
queued requests. It is precharged when no live hit is left, and it is opened
again only for a request still queued to it. The need does not cap the hit
run. An owed refresh batch waits until no column request is queued for its
VBA, so a need that held queued requests off a closed bank would stall that
work and the batch together until the postponement cap. A blocked bank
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
phase to both schedulers, and a registered legality table of every command
kind per phase and bank, against which the command arbiter checks each of
its candidates exactly. The row path issues the
same command kinds as the column path (ACT and RD, RDA, WR or WRA), so its
commands are checked and counted by the same logic.

The bank state, its row and its owner follow a grant in the same cycle. The
counters take a granted command one cycle later, from its registered decode
and per-bank hits, with loads one cycle shorter. In that cycle the done
flags are cleared for every slack that the command's full load exceeds, so
the legality terms see every command granted up to the previous cycle, as
before. The slacks each load exceeds are registered
beside the loads, and those of the granted command are picked by phase
before its register, so that neither a compare nor the phase select
follows the decode. This keeps the grant of cou_cmd_arb off the wide
counter updates.

The legality table is formed from the values that the bank state and the
done flags take at the next clock edge and is registered, so the exact check
in cou_cmd_arb starts from registers of the tracker. The grants of the
current cycle reach only the last terms of the table. An assertion checks
in simulation that the registered table equals the legality of the current
state in every cycle.

The tracker also keeps the owning path of each open bank, taken from the
path that issued its ACT. A column command or PRE passes the check only from
the owning path, and an assertion reports any offer of the other path to an
open bank, because admission keeps the two paths off each other's banks. The
unit is split into three modules, listed below.

.. table:: Timing unit modules

   ================= ======================================================
   Module            Function
   ================= ======================================================
   cou_timing        Bank state, owner, counters, legality table, ready
                     vectors
   cou_timing_load   Counter loads per phase, the same one cycle shorter and
                     the slacks each exceeds, registered from the timing table
   cou_timing_check  Exact check of the arbiter's candidates against the
                     legality table, instanced in cou_cmd_arb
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
  row-class offer, an ACT of the column path granted in the last 16 cycles,
  whose column is still to come, or a queued request that stage 1 finds
  issuable (o_work of cou_col_sched). The last term is needed because the
  scheduler offers only ready commands. A write behind a row read stream is
  not ready until the stream pauses for tRTW and the data bus, so without it
  the window would close at once and the write would wait until the row
  path ran dry.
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

The spacing and tRFCpb counters take a grant one cycle after it, from the
registered grant and phase, with a load one cycle smaller. In that cycle a
hold flag per counter keeps the offer back and the VBA refreshing wherever
the load would have been nonzero. The flags are picked by the phase of the
grant before their registers, so the grant of cou_cmd_arb reaches only a
two-input select and no adder. The offer spacing and the refreshing window
are the same as with loads in the grant cycle. The assertions a_spacing_exact
and a_rfc_window check both against the tCK of the grants in simulation, and
fv_refresh proves them for tRREFD of 1 to 3 and tRFCpb of 1 to 7 tCK.

Every output of the engine leaves a register or logic on registers only.
CTRL.refresh_en is registered on entry, so the interval timer, the owed count
and the forced state follow the enable one cycle after the configuration
register, and the two counter events are registered before they leave, one
cycle after the tick or grant that raises them. Without these registers
i_refresh_en reached o_bank_need, o_bank_block, o_vba_block and the forced
flag of the offer, and the REFPB grant reached o_forced_inc and
o_postpone_inc, in the cycle they changed. The enable is a static
configuration bit and the counters are read through the APB bridge, so the
cycle is not visible at the block ports.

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

Row back end
============

Row command generator
---------------------

cou_row_gen expands each admitted RD_row or WR_row into its virtual-bank
sequence: ACT A, ACT B, then 64 column commands alternating between bank A
and bank B, with RDA or WRA on the last column to each bank. There is one
instance per pseudo-channel. The entries sit in cou_row_gen_queue and the
sequence pipeline in cou_row_gen.

The queue holds four RD_row and four WR_row entries in flops. Each entry keeps
the VBA, row, first buffer slot, requester and probe flag of its admission,
and an age matrix orders the entries. Rows of one VBA pass each other like
rows of different VBAs, except within a 4 KB block that holds a WR_row: a
row read follows every queued WR_row of its block, and a WR_row the older
WR_rows of its block (block order). The entry count per direction is kept by
admission, which the assertion a_adm_space checks, and the row generator
never refuses an admission.

Sequences pass through two slots. The next slot holds the chosen sequence
while its activates are issued, and the run slot holds the sequence whose
columns are on offer. A sequence moves from the next slot to the run slot once
its ACT B has been granted and the run slot frees, which happens in the cycle
in which the last column of the running sequence is granted. The column offer
of the following cycle is then the first column of the new sequence, so two
sequences stream without a gap when their timing allows. At most two
sequences are activated and unfinished at a time, and they are on different
VBAs.

Choice of the next sequence
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The next sequence is chosen when the next slot is empty and either no
sequence runs or the running sequence has started and has at most LEAD
columns left to issue. The late choice lets a request of a heavier requester
that arrives during a stream still go next. LEAD is
(tRRDS + max(tRCDRD, tRCDWR)) / 2 + 8 cycles, rounded down and capped at 63,
which is 17 cycles at the reset timings. The 8 cycles cover the choice and
offer registers and an activate held for a few cycles behind other row-class
commands.

An entry is a candidate when all of the conditions below hold.

.. table:: Conditions for a candidate

   =================================================== ============================
   Condition                                           Source
   =================================================== ============================
   Valid, not chosen, admitted at least two cycles     entry state
   earlier
   Its port can reserve for it: a started entry, a     cou_axi_port_rsv (i_rsv_ok)
   write or maintenance row, or a client row read
   that is its port's oldest unstarted row read while
   the port has 64 free slots
   No WR_row of its block that it must follow          block match beside the age
                                                       matrix
   VBA ready: refresh clear, tR2RS or tW2WS since the  refresh engine, timing
   last ACT A, both banks closed, ACT ready for bank A tracker
   No other entry of its VBA chosen                    entry state
   No column request to its VBA pending in the column  column scheduler and
   scheduler or admitted in this or the last cycle     admission
   (i_col_busy)
   No column head waiting on the row path's ownership  cou_qos_arb (i_col_held)
   of its VBA, unless the entry is on the token path
   =================================================== ============================

The token path is the holder of the aged-row token and the rows of its block
that it must follow. When a candidate is on the token path, only those
candidates are considered. Among the candidates the pick is the one that no
other ranks ahead of, by one total order: a promoted row read (with the rows
it must follow), then a requester with round credit left, then the heavier
requester, then the older entry. Promoted rows rank among themselves by age
alone. Every part of the key is a function of one entry and age is strict,
so the order is total and a pick is made whenever a candidate exists, which
the assertion a_pick_live checks. The rank is registered a cycle ahead of
its use, and the token path is applied in front of it unregistered.

The weighted round gives each requester as many sequences per round as its
weight (QOS_WEIGHT) on that pseudo-channel, counted by a credit per
requester. The heavier requester goes first because a port has return space
for two row reads per pseudo-channel, and it reaches its share only if its
rows do not wait behind lighter ones. A round ends with a pick while no
candidate has credit left, and every requester then gains its weight again,
keeping at most one round unused (a credit of twice the weight). A requester
without credit is picked free and the round goes on. A weight of 0 never has
credit. A lowered weight clamps the credit at once.

A row read is promoted while a column read of its port and ID waits behind
it at the head of the port's queue (i_promote), together with the rows of
its port ahead of it on the pseudo-channel. A light requester's row is never
held back for good, because it takes the aged-row token once it has waited
ROW_AGE cycles while its port could reserve for it and no older row has
aged, and the token holder goes ahead of every other candidate. The start
bound of the interface specification (section Latency bounds, Row start)
counts only the token.

The aged-row token is a one-hot vector over the entries. A free token goes to
the oldest aged entry unless a column head waits for its VBA, and the holder
keeps it until it is chosen or, for a row read, until its port can no longer
reserve for it. While training runs it is cleared from the cycle after
i_train_busy rises and no entry takes it, and the waits of the entries go on
counting, so when training ends the oldest aged entry takes the token at
once by the usual rule, unless a column head waits for its VBA. The arbiter
also ignores the token while training runs, which covers the first cycle of
training.

The VBA is owned from the choice to the last column grant, as the
four-state VBA model shows, or to the return of the choice.

Activates and the first column
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

ACT A of a chosen sequence is offered from the cycle after the choice and ACT
B from the cycle after the grant of ACT A. The command arbiter's exact check
spaces ACT B by tRRDS in whichever phase is free, so an odd tRRDS rounds up to
the next usable phase. The row generator then times the first column from the
phases at which the two activates were actually granted.

Waits are kept as the tracker keeps them: in tCK still to run from phase 0 of
the current cycle, reduced by 2 every cycle. A command may go in phase q of a
cycle when its wait is at most q. The grants load the waits listed below.

.. table:: Waits loaded by an activate granted in phase p

   ========== ================================ ================================
   Grant      Wait                             Value loaded (tCK)
   ========== ================================ ================================
   ACT A      first column of the sequence     tRCDRD + p (tRCDWR for writes),
                                               if larger than the running wait
   ACT B      first column of the sequence     tRCDRD - tCCDS + p (tRCDWR for
                                               writes), if larger
   ACT A      next ACT A on the same VBA       tR2RS + p after a read,
                                               tW2WS + p after a write
   ========== ================================ ================================

The offers carry no phase, and the arbiter places a column in its earliest
legal phase. The first column is therefore offered only in a cycle in which
phase 0 already satisfies its wait, or in which a column granted in phase 1 of
the previous cycle keeps the new one out of phase 0 (tCCDS of 2 tCK or more).
ACT A is likewise offered only once the VBA spacing is satisfied at phase 0.
Either rule can place a command one tCK later than the earliest legal phase,
and never earlier.

Offers and outputs
^^^^^^^^^^^^^^^^^^

The ACT offer, the column offer, o_col_first and o_seq_active come from
registers. Once a column is granted, the next column of the sequence is
offered in the following cycle, selected by the grant from values prepared in
the previous cycle. A started sequence keeps its column on offer every cycle
until its last grant, and the arbiter's check alone can hold one of its
columns. The other outputs are listed below.

.. table:: State outputs

   ================== ==========================================================
   Output             Meaning
   ================== ==========================================================
   o_row_pending[v]   A row request to VBA v is queued or running, from the
                      cycle after its admission to the cycle after the grant of
                      its last column
   o_row_retire_*     Registered pulse in the cycle after a last column grant,
                      with the direction of the freed entry
   o_vba_state[v]     Registered. REFRESHING the cycle after
                      i_vba_refreshing[v], otherwise READING or WRITING from
                      the cycle after ACT A of a sequence on v to the cycle
                      after its last column, otherwise IDLE
   o_bank_need[b]     Bank b is open and its VBA has a row request but no
                      sequence whose ACT A has been granted, while training
                      is not running
   ================== ==========================================================

Admission keeps column requests off a VBA with row requests, so o_bank_need
only ever closes an idle open row that the column path left behind.

Refresh
^^^^^^^

A VBA with i_ref_block or i_vba_refreshing set is not ready, so no new
sequence is chosen for it. A chosen sequence whose ACT A has not been granted
returns to the queue when its VBA is blocked, keeping its age. It also returns
when a column request to its VBA arrives from admission in the cycle after
the choice, because the arbiter admitted it before it saw the ownership, and
its ACT A is withheld in that cycle. A returned entry is unstarted and is
chosen again by the same rules, so the start of a RD_row is reported to its
port only from the grant of ACT A, and the entry counts as started in the
queue from then on. Once ACT A has
been granted, the sequence runs to its end, because its bank would otherwise
stay open and the refresh could never issue. An ACT A granted in the same
cycle as i_ref_block rises therefore completes, and the refresh engine sees
the VBA as READING or WRITING from the next cycle.

Measured results
^^^^^^^^^^^^^^^^

The unit testbench (dv/unit/row_gen, run by make test-unit) measured the
column streams below, with no held commands and the queue kept full over
rotating VBAs, 48 sequences per run.

.. table:: Row streaming in the unit testbench

   ============================== ================= =========================
   Run                            Column commands   Sequence boundaries with
                                  per cycle         a gap
   ============================== ================= =========================
   Reads, reset timings           1.000             0 of 47
   Reads, tRRDS 4, tRCDRD 16      1.000             0 of 47
   Reads, tRRDS 5, tRCDRD 17      1.000             0 of 47
   Reads, tRRDS 2, tRCDRD 14      1.000             0 of 47
   Writes, reset timings          1.000             0 of 47
   Writes, tRRDS 5, tRCDWR 12     1.000             0 of 47
   Reads and writes mixed         0.947             28 of 47 (turnarounds)
   ============================== ================= =========================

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
each lane of the PHY read data in a small per-lane FIFO. The oldest read's
burst is released when all nine lanes are present and RD_LAT cycles have
passed since its command. The release is decided from i_phy_rdata_valid as
it arrives, while the data itself is taken into an input register
(lane_in_r) that is the only source of the lane RAMs' write data. A lane
queue keeps its older entries in the lane RAM and its newest in that
register, so a lane that is not released in its arrival cycle is written to
the RAM in the next one. A released lane comes from the RAM, from a copy of
the input register taken in the release cycle (when the lane arrived the
cycle before), or from the input register itself (when it arrived in the
release cycle). The
lane RAMs and the tag RAM take every input from flops of the unit, and read
their queue heads whenever the queue holds data, so no port reaches a RAM
pin. SECDED decoding is pipelined, and the corrected data goes to the owning
port's return-buffer bank, to the write buffer's merge slots
(read-modify-write) or to maintenance. The columns of a RD_row carry
return-buffer slots base + i modulo 128 from the row generator, so the burst
fills the slots allocated when the port split it.

Both units report whether a burst is in flight, which the training engine
uses to find the back end idle. The signals are listed below.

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
and one cou_maint_port per pseudo-channel. The training engine hands a port
one operation at a time and waits for it: one or two reads of a maintenance
column, a write of the pattern P, or a write followed by a read of the same
column. The drift tracker streams its operations instead. A streamed
operation is one burst, and the port is ready for the next one as soon as
the arbiter grants it, so a round's accesses reach the arbiter back to back.
The port keeps P written ahead in the next four slots of the maintenance
region of the write buffer. It fills one slot per write-port grant, and a
slot can be used two cycles after its RAM write, so the four probe writes
of a round find their data in place and are offered in consecutive cycles.
Every request goes to the arbiter as requester 4 and is held until it is
granted. Returned bursts arrive raw from cou_rdpath, registered and
compared with the expected burst (the read-pattern burst or P with its check
bytes, both package constants). For a waited operation the per-bit pass and
inverted vectors are ANDed over its reads. A streamed read carries its result
number in the request's slot field, which the column scheduler keeps in the
read tag and cou_rdpath returns beside the data, so each result goes back to
the round with its number whatever order the reads were issued in.

The PHY control port is muxed in cou_maint and registered after the mux:
the drift tracker while a round finishes its shadow writes and commit,
training while it runs, the drift tracker while it is enabled, and the
PHY_CTL register otherwise. A register write that arrives while an engine
owns the port is dropped and flagged in TRAIN_INFO. Training waits for the
tracker to be idle before its first update, so the two never collide. The
training engine follows each write of all the main taps with a COMMIT in
the first cycle of the mode register write that comes after it.
Training also asks the column scheduler to close every bank of its
pseudo-channel while its MRS waits, through the bank-need input, because an
open page of the maintenance row would keep the MRS from issuing.

Training engine
---------------

cou_train is one sequencer for the channel. It holds client admission on
both pseudo-channels (i_train_active of each arbiter), waits 16 cycles with
no VBA owned by a chosen or running row sequence, no column request pending,
no burst in flight and both maintenance ports idle, and then trains PC0 and
PC1 in turn. The row generators choose no row while training runs, and a
queued row asks no bank closed then, so rows that were admitted but not
chosen stay queued through training and never hold it. Every sweep point
writes the probe taps of all 72 bits, one PHY control update per cycle, and
then issues its operation. The window of each bit is tracked by
cou_train_window as the sweep goes: the current run of passing taps and the
longest run so far, with a second copy that keeps the windows of the best
Vref. Centres, edge distances and eye widths are computed for one bit per
cycle while the main taps are written, and the worst-bit width of a Vref
code is found by the same one-bit-per-cycle scan.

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

cou_drift keeps one phase counter, the due flags and the burst credits, and
runs one cou_drift_round per pseudo-channel. PC0 is due when the counter
wraps and PC1 half a period later. Each due reloads that pseudo-channel's
credit from DRIFT_BUDGET and sets its pending flag, which is cleared when a
round starts, so a due that arrives during a long round starts the next one
at once. The due flags are registered. Each is compared on the phase that the
counter takes in the next cycle, so the DRIFT_PERIOD compare ends at a flop
and the flags keep the cycle of the phase they name.

A round runs in four phases. In the first, a set pointer walks eight edges,
named by three bits (outer, high, write), and writes the 72 probe taps of
each into the probe-tap set {outer, high} + 1 of its direction, one per step
cycle, so the sets go out in order with reads first. The probe tap is the
last passing tap of the edge, or one tap outside it for an outer edge.

In the second phase an access pointer hands the port twelve streamed
operations in three groups of four, one per set: probe writes of P to
columns 16 to 19 (W), probe reads of column 0 (R) and reads of columns 16 to
19 with the main taps (B). The low bit of the set picks the bank of every
access (bank A of VBA 7 for sets 1 and 3, bank B for sets 2 and 4), and
cou_maint_port turns it into the request's bank, so the four accesses of a
group reach the column scheduler on alternate bank groups and can go out at
tCCDS. The direction of the last column command on the PHY port of the
pseudo-channel is registered in cou_maint. The round hands over W B R when
it was a write and W R B when it was a read, and in the second order B waits
until the four R results are in. Among client reads the column scheduler
issues the queued writes only when a read-back depends on them, so R issues
first and opens the maintenance row in both banks, and the write group then
issues between two bus turns. When no read is issuable as the round starts,
the scheduler turns to the writes first. A client miss can also close the
row before B is requested. In both cases the writes open the row, and the
second bank's activate leaves a one-cycle gap in the group. The charge of the
round is taken when its first operation is handed over. Each returned
result is stored under its number, four for the read probes and four for
the read-backs, and the round goes on when all eight are in, without
counting returns in order.

The third phase walks the 144 entries one per step cycle. For each entry
it reads the main tap and the two edge distances from cou_train_store,
moves each window edge by at most one tap from the four pass bits, and
steps the main tap one tap towards the centre of the new window. The
window always contains the main tap, so the distances written back are never
negative. The step is computed on the distances rather than on tap
positions. With d the high distance minus the low distance of the new
window, the centre lies above the main tap when d is 2 or more and below it
when d is negative, so the step needs one eight-bit subtraction after the
edge moves. This form equals the position form for every window inside the
tap range, which a_window_in_range checks on every step of the walk. A
moved main tap is written to its PHY shadow in its step cycle whatever the
bus is doing, and the entry is written back to the store at the same time.

In the fourth phase, entered only when some main tap moved, the round asks
cou_drift for a commit. cou_drift makes one commit at a time. It loads a
counter with 64 in the cycle of the choice and counts it down to the cycle
in which the COMMIT is handed to the port register, so the COMMIT is on the
port 65 cycles after the choice. While the counter runs, cou_drift registers per phase a hold for
reads and a hold for writes of that pseudo-channel's command arbiter. A
column command granted with D cycles left reaches the port a cycle later, so
its data starts 2D - 2 + phase + latency tCK before the end of the commit's
data cycle, and it is held when phase plus RL (reads) or WL (writes) lies
in 2D - 3 to 2D - 1. cou_cmd_arb masks the interval checks of its column
candidates with these holds, so the command waits a cycle and the data cycle
stays empty. Because 64 cycles exceed the largest read latency that RD_LAT
allows, every command that could reach the data cycle is granted under the
hold. No lookup is granted in the cycle before the COMMIT, so the COMMIT
never meets a step's update at the port. Once the COMMIT is on its way the
round ends, and the next round of that pseudo-channel can start.

A round that is stopped (DRIFT_PERIOD = 0 or training) before its third
phase writes no more probe taps and hands over no more operations, and it
waits for the port to be quiet, with nothing held and no read outstanding,
before it goes idle. A round in its third or fourth phase ignores the stop
and finishes, and cou_maint keeps the port for the tracker until then.

Tracking the edges removes the error of a fixed pair of probes. With probes
fixed at the trained edge distances, the main tap moves only once an edge
has crossed a probe, and the dead band between the two crossings is up to
two taps wide when the eye width is not a whole number of taps, which lets
the tap lag the centre by up to 1.5 taps before drift is added. With both
edges tracked, the tap stays within the rounding of the centre (one tap)
plus the drift since the last round.

The two rounds share the store lookup, the store write and the PHY control
port through a slot of two stages. A round asks for the slot while it writes
probe taps or walks its updates. The grant is made from registered round
state only, and the rounds alternate when both ask. In the lookup cycle the
granted round's entry is selected in cou_train_store, and its main tap, edge
distances, direction and index are registered in cou_drift. In the step
cycle that round steps the entry from the registered values, writes it back
and makes its PHY control update. No path runs from the store lookup to the
store write or to the PHY control port in one cycle.

A round that is stepping an entry looks up the entry after it in the same
cycle, so a round alone still handles one entry per cycle. The step goes
ahead only when the registered direction and index name the round's entry
in hand. When a step does not advance, because the other round had the slot
or a probe set ends, the lookup made beside it names the next entry, so the
following step cycle does nothing and the entry in hand is looked up again.
A lookup never names the entry being written in the same cycle, because the
round looks up the entry after the one it writes and the other round's
entries belong to the other pseudo-channel (a_no_stale_look).

The table below lists the flops of the slot.

.. table:: Lookup slot registers in cou_drift

   ============== ======= =================================================
   Register       Width   Content
   ============== ======= =================================================
   due_r          2       due flags, one per pseudo-channel
   turn_r         1       round that wins the next contested lookup
   step_r         2       round granted a lookup in the previous cycle
   look_dir_r     1       direction of the registered lookup
   look_index_r   7       bit index of the registered lookup
   look_tap_r     6       main tap of the registered lookup
   look_low_r     6       low edge distance of the registered lookup
   look_high_r    6       high edge distance of the registered lookup
   ============== ======= =================================================

A round issues twelve bursts and holds one data cycle for its commit. Its
figures under traffic are given in the review table of the design review
with the tests that measured them.

Registers
=========

Register file
-------------

cou_regs registers each request from the bridge, decodes it in the next
cycle and answers two cycles after the request. It holds the register map in cou_regs_pkg and is split by
function: cou_regs_cfg keeps the configuration registers (control, timing
table, QoS, partitions, scheduler, refresh and drift settings, PHY_CTL)
with their read-back, cou_regs_status keeps status, the interrupt
registers, the ECC log and the saturating event counters, which take their
increments and clears one cycle late from a register, and one
cou_regs_port_stats per port counts bandwidth and latency. Each block drives
zero read data outside its own addresses, and the top ORs them. A
TRAIN_RESULT read is recognized before the request register and sends the
word address to the training engine from that register. The engine answers in
the next cycle, and the word is taken into the read data flop, so a
TRAIN_RESULT read is answered three cycles after the request. The bridge
waits for the acknowledge, so only the number of core cycles inside PREADY
low changes.

APB bridge
----------

cou_apb_cdc carries one transfer at a time between the clocks with a
four-phase request and acknowledge through cou_sync_2ff. The APB side takes
the response when it sees the acknowledge rise and completes the transfer
when it sees it fall. The transfer fields stay in APB-side flops and the read
data and an error flag in core-side flops. None of these fields has a reset,
and each changes only while the other side cannot sample it. The transfer
fields therefore hold through an APB reset until the core has seen the
request fall, and the acknowledge and its response hold through a core
reset. No part of the bridge counts cycles of the other clock. The fields
cross beside the synchronizers, so they must settle within one period of
the receiving clock, which the synthesis constraints check. Two handshakes keep a
stale acknowledge from answering a later transfer:

* after an APB reset the APB side raises a flush request and waits for its
  acknowledge to rise and fall before the first transfer, and the core side
  drops its acknowledge and discards the access in progress on the flush,
* after a core reset the core side waits two cycles for its request
  synchronizer and answers a request that is still high with the error flag
  and no access, because it may have been raised before the reset. An
  acknowledge that was up when the reset began stays up and falls only after
  this wait, so the transfer completes after the reset with its response.

The core-side request o_reg_req is not gated by the core reset. In the core
state machine only CORE_IDLE raises it, and the reset puts the machine in
CORE_STALE, so the request can be high only in the first cycle of a core
reset. The request register of cou_regs is reset in that cycle and drops it.

The APB side also refuses a transfer with PSLVERR in its setup phase while
the core is seen in reset. A transfer that is already in its access phase
waits instead, so a transfer that began before the reset was seen completes
after it. PREADY is decoded from the APB-side state alone. The response
state is only entered after a setup phase, so PSEL and PENABLE are not
needed to qualify it.

Bounds
======

Read latency while another port streams rows
--------------------------------------------

The interface specification gives the bound on a 64-byte read while other
ports stream rows as an explicit sum (section Latency bounds, 64-byte read).
A queued row that has not been chosen holds no VBA, so the read waits only
for the sequences chosen or running on its VBA when it reaches the head of
its port's queue, for the row holding the aged-row token of that VBA and for
one refresh batch. A column head that waits on the row path's ownership of
its VBA is registered by the arbiter (o_col_held) and keeps further rows of
that VBA from being chosen, except the token path, so the rows do not pile
up ahead of it. The testbench's bound monitor checks every read of every
top-level test against the sum, and doc/results.rst gives the measured
waits.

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

Command progress
----------------

While requests are queued in either path of a pseudo-channel, some command
issues on it at least once in every quiet_limit cycles. The assertion
a_pc_progress at the end of cou_hbmc_pc checks this in every top-level
simulation, with the limit computed from the programmed timing. The longest
legal gap is a VBA that holds all the queued work being closed and
refreshed, and the limit adds up the waits that such a gap can contain, as
listed below at the default timings.

.. table:: Command progress limit

   ========================================================== =======
   Term                                                       Cycles
   ========================================================== =======
   tRFCpb of the batch (299 tCK)                              150
   tRC (48 tCK)                                               24
   Write recovery and precharge, WL + 2 + tWR + tRP (43 tCK)  21
   Registered offers and column window, with margin           64
   Total                                                      259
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

The table below gives cou_hbmc per unit (``make synth``, top cou_hbmc). This
run has the done flags of cou_timing, the AR and AW skid buffers of
cou_axi_port, PREADY decoded from the bridge state and the smaller column
scheduler. Logic that the flow flattened into the top (cou_phy_if,
cou_apb_cdc and the glue of cou_maint, cou_qos and cou_axi_port) is counted in
the top-level row. Unit rows give one instance, and the cou_hbmc row the whole
block.

.. table:: cou_hbmc cells, flops and area per unit

   ============================ ====== ========= ======= ====== ========= =========
   Unit                         Count  Cells     Flops   Macros Cell um2  Macro um2
   ============================ ====== ========= ======= ====== ========= =========
   cou_axi_port                 4      80,193    13,327  16     10,975.8  4,403.0
   cou_col_sched                2      140,053   13,596  0      18,200.1  0.0
   cou_train_store              1      49,003    5,597   0      5,932.7   0.0
   cou_timing                   2      25,352    2,612   0      3,179.1   0.0
   cou_wbuf                     2      24,354    3,919   27     3,354.7   7,430.1
   cou_train                    1      21,323    2,410   0      2,716.6   0.0
   cou_rdpath                   2      20,453    4,989   10     3,343.0   2,339.1
   cou_qos_deficit              1      11,199    244     0      1,266.7   0.0
   cou_regs                     1      10,578    1,371   0      1,398.0   0.0
   cou_row_gen                  2      6,921     879     0      930.8     0.0
   cou_qos_arb                  2      6,474     466     0      808.3     0.0
   cou_drift                    1      4,116     656     0      548.9     0.0
   cou_maint_port               2      4,070     820     0      572.7     0.0
   cou_refresh                  2      1,195     175     0      167.2     0.0
   cou_cmd_arb                  2      720       29      0      76.0      0.0
   Top level                    1      4,221     1,433   0      763.7     0.0
   cou_hbmc                     1      881,714   119,989 138    117,874.5 37,150.4
   ============================ ====== ========= ======= ====== ========= =========

The two column schedulers hold 32% of the cells and 31% of the standard-cell
area. Instances of one unit differ by at most 3% in cells, and the table
gives the first of each.

This run synthesized the RTL before the latest changes to the column
scheduler's refresh need and work flag, to admission and the row choice,
and to the drift rounds, so those changes have not been timed. Yosys took
1 hour 50 minutes under a load of 20 to 40. The OpenSTA step of
``make synth`` was stopped before it wrote its summary, and OpenSTA was run
again alone on the same netlist with syn/report_timing.tcl. Its result is
summarized below by path class.

.. table:: cou_hbmc setup timing, second run

   ============ ========= ========= =============================================
   Class        Slack ps  Failing   Worst path
   ============ ========= ========= =============================================
   reg_to_reg   -125.0    2,962     cou_col_sched read-queue bank through the
                                    exclusion and grant of cou_qos_arb to the
                                    burst counter of cou_axi_port_wr
   in_to_reg    +150.2    0         i_axi_wvalid to the W border counter
   reg_to_out   -478.8    9         cou_drift o_tap_dir through the PHY control
                                    mux to o_phyctl_value
   in_to_out    no path   0         removed by the skid buffers and PREADY
   ============ ========= ========= =============================================

The failing register-to-register endpoints fall into four groups, given
below by the unit that starts the path and the unit that ends it. Half of
them miss by more than 50 ps.

.. table:: cou_hbmc failing endpoints, second run

   ================================ =========
   From unit to unit                Endpoints
   ================================ =========
   cou_row_gen to cou_timing        1,369
   cou_timing to cou_timing         1,240
   cou_col_sched to cou_axi_port    321
   cou_col_sched to cou_regs        32
   ================================ =========

The done flags removed the OR chain from the paths that start in
cou_timing, but the grant of cou_cmd_arb still feeds the wait-counter loads
in the same cycle, now from the row generator's column offer as well. The
column scheduler's pending-bank vectors reach cou_axi_port through the
exclusion of cou_qos_arb and its grant, which updates the port's burst
counters in the same cycle. Since this run the counters of cou_timing take
a grant one cycle later (Timing tracker below), the exclusion of
cou_qos_excl reads registered pending vectors, and the event counters of
cou_regs_status take registered increments. The fourth run below includes
them.

A third run synthesized the RTL that was current before these changes, with
the column scheduler's refresh need and work flag, the admission changes and
the drift rounds per pseudo-channel. It counted 895,360 cells, 120,712 flops
and 119,559.3 um2 of standard cells with the same 138 macros. Yosys took 1
hour 18 minutes under load and OpenSTA about 30 minutes. Its timing is
summarized below by path class.

.. table:: cou_hbmc setup timing, third run

   ============ ========= ========= =============================================
   Class        Slack ps  Failing   Worst path
   ============ ========= ========= =============================================
   reg_to_reg   -1,160.5  7,577     DRIFT_PERIOD through both drift rounds and
                                    the training store lookup to a store entry
   in_to_reg    +187.0    0         i_axi_wvalid to the W border counter
   reg_to_out   -1,881.2  9         the same chain to o_phyctl_value
   in_to_out    no path   0
   ============ ========= ========= =============================================

The failing register-to-register endpoints of the third run are grouped
below by the unit that starts the path and the unit that ends it.

.. table:: cou_hbmc failing endpoints, third run

   ================================ ========= ========
   From unit to unit                Endpoints Worst ps
   ================================ ========= ========
   cou_regs to cou_train_store      5,184     -1,160.5
   cou_timing to the back end       1,259     -74.5
   cou_col_sched to cou_axi_port    899       -426.0
   cou_col_sched to cou_qos         137       -191.3
   cou_regs to cou_drift            34        -882.0
   cou_regs to cou_regs             32        -1,119.2
   cou_col_sched to cou_regs        32        -394.9
   ================================ ========= ========

In the RTL of the third run the drift rounds of the two pseudo-channels shared
one lookup slot into cou_train_store. The round schedule started a round from
a compare with DRIFT_PERIOD, the granted round's index selected a bit of the
store, the looked-up taps fed the round's tap step, and the result was written
back to the store and to the PHY control mux in the same cycle. When both
rounds wanted the slot, the grant of one depended on the other's request, so
the chain passed through both rounds. The worst paths of the two cou_regs
groups started at DRIFT_PERIOD as well and passed through the same chain.
This release registers the due flags and the store lookup and grants the slot
from registered round state (Drift tracker above, and the unit run under Drift
lookup below). The PHY control outputs stay driven from the ownership mux:
registering them was tried and taken out again, because the update a cycle
later moved the drift probes among client bursts and raised the tracking share
with turnarounds of train_drift on PC0 from 0.888% to 1.078%. The other groups
are the ones that the other changes of this release target, as described
above.

A fourth run synthesized this release's RTL except the last change of
cou_refresh, which loads its counters a cycle after the grant. It counted 900,765 cells, 122,216
flops and 120,371.2 um2 of standard cells with the same 138 macros
(37,150.4 um2). Yosys took 1 hour 14 minutes and OpenSTA about 25 minutes,
under load. Its timing is summarized below by path class.

.. table:: cou_hbmc setup timing, fourth run

   ============ ========= ========= =============================================
   Class        Slack ps  Failing   Worst path
   ============ ========= ========= =============================================
   reg_to_reg   -255.2    906       a flop of cou_axi_port (port 0) through the
                                    exclusion and grant of cou_qos_arb
                                    (pseudo-channel 1) to the write burst
                                    counters of cou_axi_port_wr
   in_to_reg    +214.3    0         i_axi_wvalid to the W border counter
   reg_to_out   -712.4    9         drift round index through the PHY control
                                    mux to o_phyctl_value
   in_to_out    no path   0
   reset        -801.3    26,719    i_rst_n before buffering, not judged
   ============ ========= ========= =============================================

All 906 failing register-to-register endpoints start at the same flop of
cou_axi_port. 893 end at the write burst counters (remaining_r) of
cou_axi_port_wr and 13 at the deficits of cou_qos_deficit (worst -73.7 ps).
The worst endpoint of every other unit has a positive slack, the smallest
being cou_refresh at +64.1 ps and cou_timing at +83.3 ps. The drift lookup
chain of the third run is gone, and the tracker's worst register-to-register
endpoint inside cou_maint has +139.1 ps. The register-to-output miss remains
because the PHY control outputs are not registered. The burst counters and
the deficits now take a registered grant (section Admission grant), which no
whole-design run has timed.

A fifth run synthesized the RTL with the admission and row choice rules,
return space reserved at read start, the grouped drift rounds and the
registered PHY control port, before the admission grant was registered. It
counted 1,024,460 cells, 128,605 flops and 134,028.4 um2 of standard cells
with the same 138 macros (37,150.4 um2). The growth over the fourth run is
mostly in the ports (about 107,000 cells each, of which cou_axi_port_rd about
68,000). Yosys took 32 minutes and OpenSTA about 20 minutes on a machine
running four other jobs. Its timing is summarized below by path class.

.. table:: cou_hbmc setup timing, fifth run

   ============ ========= ========= =============================================
   Class        Slack ps  Failing   Worst path
   ============ ========= ========= =============================================
   reg_to_reg   -633.2    3,915     a flop of cou_axi_port (port 1) through the
                                    port's gated request valid, the exclusion
                                    and grant of cou_qos_arb (pseudo-channel 1)
                                    to the return reservation of port 2
   in_to_reg    +184.4    0         i_axi_wvalid to the W border counter
   reg_to_out   +571.7    0         the R data register of cou_axi_port_rd to
                                    o_axi_rdata
   in_to_out    no path   0
   reset        -927.5    60,603    i_rst_n before buffering, not judged
   ============ ========= ========= =============================================

The registered PHY control port removed the register-to-output miss. The
worst register path takes 1,068 ps from the port flop to the request valid
that leaves cou_axi_port, because the return-space and read-head holds of a
head are now computed in that cycle, then 745 ps through the arbiter to its
grant, and the rest in the grant's consumers. The failing endpoints are
grouped below by the register they end at.

.. table:: cou_hbmc failing endpoints, fifth run

   ===================================================== ========= ========
   Endpoint                                              Endpoints Worst ps
   ===================================================== ========= ========
   cou_axi_port_rsv reservation registers                888       -633.2
   cou_axi_port_wr burst counters (remaining_r)          896       -568.3
   cou_axi_port_rd slot table (tbl_slot_r)               896       -382.3
   cou_axi_port_rd started, slot set and admitted flags  384       -337.6
   cou_maint_port pass, inverted, operation and state    330       -291.9
   cou_qos_deficit balances                              90        -374.5
   cou_row_gen_queue credit, from cou_refresh rfc_left_r 76        -153.6
   cou_qos_arb admission output and head ages            147       -44.0
   cou_axi_port queue FIFO count and read pointer        40        -147.6
   cou_drift credit and round access registers           40        -569.7
   cou_regs_status event increments                      1         -79.3
   ===================================================== ========= ========

Every family but the refresh one starts at the port's request valid and
ends at a consumer of the grant. The worst endpoint of every other unit is
positive (cou_col_sched +9.6 ps, cou_timing +118.9 ps, cou_wbuf +219.6 ps,
cou_rdpath +353.5 ps, cou_refresh +430.4 ps, cou_phy_if +514.0 ps,
cou_cmd_arb +716.6 ps).

The timing tables below are from the earlier whole-design run, which had
none of these changes and counted 853,487 cells, 120,767 flops and
114,119.0 um2 of standard cells.

The timing of the earlier run is summarized below by path class. Between
units, a path has the full period.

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

Both in_to_out paths were removed after this run by the AR and AW skid
buffers and by decoding PREADY from the bridge state, and the second run
has no in_to_out path. The table below gives the in_to_out class of
cou_axi_port synthesized alone (``syn/synth.sh``, top cou_axi_port) before
and after the skid buffers. The remaining path ends at the latency strobe
for cou_regs, not at an AXI port, and its logic did not change. Synthesized
alone in the same way, cou_apb_cdc had i_psel to o_pready at -84.8 ps before
the change and has no in_to_out path after it.

.. table:: cou_axi_port in_to_out paths, unit synthesis

   ================================== ========= =========
   Path                               Before ps After ps
   ================================== ========= =========
   i_arlen to o_arready               -582.2    No path
   i_awlen to o_awready               -566.2    No path
   i_rready to o_stat_rd_first        -91.1     -139.3
   ================================== ========= =========

Drift lookup
------------

The table below gives cou_maint synthesized alone (``make synth`` step, run as
``syn/synth.sh BUILD cou_maint``) on the RTL before and after the drift
lookup was registered. cou_maint is not in the default list of tops, and
syn/config.mk takes it as a flat design (DESIGN_NAME=cou_maint). Its ports
carry half the period as input or output delay, so DRIFT_PERIOD arrives at
938 ps, where in the whole design it comes from a flop of cou_regs_cfg.
Both runs had the PHY control outputs registered in cou_maint, which this
release does not (Maintenance requester above). The same step on the RTL of
this release was stopped by its 40-minute limit before Yosys finished, so
cou_maint with the registered lookup and the PHY control port driven from
the ownership mux has not been timed.

.. table:: cou_maint setup timing, unit run, before and after the registered lookup

   ============ ========= ======== ========= ======== ==========================================
   Class        Before ps Failing  After ps  Failing  Worst path after
   ============ ========= ======== ========= ======== ==========================================
   reg_to_reg   -648.6    5,238    +497.8    0        round index_r through the pass bits and
                                                      the tap step to a store entry
   in_to_reg    -1,496.0  5,285    -282.7    77       i_drift_period through the enable and the
                                                      lookup grant to look_high_r
   reg_to_out   -1,168.8  1        -240.3    1        round index_r through the tap step to
                                                      o_drift_update_inc
   in_to_out    -2,009.8  2        -576.7    2        i_drift_period to o_drift_update_inc
                                                      (not judged)
   ============ ========= ======== ========= ======== ==========================================

Before the change the worst register path ran from a round's access counter
through the slot grant, the store lookup and the other round's tap step into
a store entry, and every one of the 5,184 entry flops missed. After it the
worst register path starts at the round's bit index, selects the four pass
bits of the bit and goes through the tap step and the store write decode. The
unit has 92,755 cells, 10,975 flops (28 more) and 11,450.8 um2 of cells after
the change, against 92,835 cells and 11,504.5 um2 before.

The unit run still misses on two judged classes. Of the 77 failing input
endpoints, 50 are reached from DRIFT_PERIOD, which enables the tracker: the
phase counter and due flags (26), the registered lookup (18) and the PHY
control register (6). The other 27 are the result window register, reached
from the result address, which missed by up to 45.5 ps before the change as
well. The output miss is the DRIFT_UPDATES increment, which leaves
cou_drift from the tap step without a register. In the whole design both
paths start at a flop, so they have the half period of the port budget in
hand, but they have not been timed there. Without the PHY control register,
the main-tap update of the step cycle also leaves cou_maint through the
ownership mux to o_phyctl_value. It starts at the registered lookup and
round index, as the DRIFT_UPDATES increment does, and passes the same tap
step.

Timing tracker
--------------

The failing paths of the whole-design run above started at a wait counter of
cou_timing, passed about ten levels of OR gates that compare the counter with
a slack of 0 to 3 tCK, and went on through the exact check and the grant of
cou_cmd_arb back into the counter loads. Each counter now keeps a registered
flag per slack beside it. The flag is loaded with the compare of the
counter's next value, which is formed from the current value compared with
slack + 2 and from whether a load larger than the slack arrives, so that no
wide compare follows the grant. The legality terms and the exact check read
the flags only. An assertion checks every flag against its counter in
simulation, and the proofs fv_timing and fv_timing_rtp pass by k-induction at
depth 16 on the flagged tracker.

The table below gives cou_timing synthesized alone (``make synth``, top
cou_timing, run as ``syn/synth.sh BUILD cou_timing``) with the flags. Its
ports carry half the period as input or output delay, so the paths through
cou_cmd_arb are not part of this run. The in_to_out class (the bank select of
a candidate to its check result) is combinational inside the unit and is
judged only in the whole design.

.. table:: cou_timing setup timing, unit run

   ============ ========= ======= =============================================
   Class        Slack ps  Failing Worst path
   ============ ========= ======= =============================================
   reg_to_reg   +974.0    0       ref_wait_r to ref_wait_r
   in_to_reg    +82.3     0       i_issued to rrd_wait_r
   reg_to_out   +348.7    0       state_r to o_chk_row_ok
   in_to_out    -460.3    12      i_chk_row_bank to o_chk_row_ok (not judged)
   ============ ========= ======= =============================================

The unit has 24,294 cells, 2,612 flops and 3,076.1 um2 of cells. The check of
a row candidate now leaves the unit 589.3 ps after the clock, where the
whole-design run above reached the same point at 825.3 ps through the OR
chain. The flags add 488 flops per instance.

The grant still reached the counter loads through the command decode and
the wide load compare in the same cycle. In the run of the command path
(``make synth``, top cou_hbmc_cmd, run as ``syn/synth.sh BUILD cou_hbmc_cmd``)
on the RTL before the change below, 1,152 endpoints from the row generator's
column offer through cou_cmd_arb into the wait counters of cou_timing miss,
the worst by 157.5 ps.

The counters now take a command one cycle after its grant, and the done
flags of that cycle are held by the slacks its loads exceed, which are
registered beside the loads and picked by phase and kind before the
command's register. The table below compares the unit run before and after.

.. table:: cou_timing setup timing, unit run, before and after the late counter loads

   ============ ========= ========= =============================================
   Class        Before ps After ps  Worst path after
   ============ ========= ========= =============================================
   reg_to_reg   +974.0    +1,009.9  ref_wait_r to ref_wait_r
   in_to_reg    +82.3     +160.7    i_timing to the load table
   reg_to_out   +348.7    +202.5    col_bank_r to o_chk_col_ok
   in_to_out    -460.3    -438.9    i_chk_row_bank to o_chk_row_ok (not judged)
   ============ ========= ========= =============================================

The unit has 26,535 cells, 2,978 flops (366 more) and 3,367.8 um2 of cells
after the change. No path from i_issued is the worst input path any more,
so every one has at least 160.7 ps. The check now leaves the unit 735.5 ps
after the clock, 146 ps later than before, because the held slacks of the
previous cycle's command are combined with the done flags in front of the
check. The run of cou_hbmc_cmd on the new tracker is given under Command
path below.

After the tracker was split into cou_timing, cou_timing_bank and
cou_timing_bus, the same unit run gave 26,901 cells and 3,394.4 um2, with
register to register +942.1 ps, input to register +140.0 ps (i_timing to
the load table), register to output +179.2 ps (col_bank_r to
o_chk_col_ok) and input to output -460.6 ps on 12 endpoints
(i_chk_row_bank to o_chk_row_ok, not judged). The exact check is the only
path from an input of the unit to an output. It is combinational by design,
because cou_cmd_arb checks its candidates against the counters in the cycle
it grants.

The tracker now registers its legality table from the next state, and the
check has moved into cou_cmd_arb (cou_timing_check), so cou_timing has no
path from an input to an output. The table below gives the unit run of
cou_timing (``syn/synth.sh BUILD cou_timing``) before and after.

.. table:: cou_timing setup timing, unit run, registered legality table

   ============ ========= ========= =============================================
   Class        Before ps After ps  Worst path after
   ============ ========= ========= =============================================
   reg_to_reg   +963.6    +953.7    row_phase_r to the legality table
   in_to_reg    +140.9    +83.9     i_timing to the load table
   reg_to_out   +178.7    +769.0    state_r to o_bank_row_path
   in_to_out    -435.5    none      no path from an input to an output
   ============ ========= ========= =============================================

The unit has 25,473 cells, 2,860 flops and 3,243.7 um2 of cells after the
change. In the port report, i_issued reaches its registers 669.8 ps after
the clock (480.5 ps before), within the 798.0 ps output budget of o_issued
in cou_cmd_arb, and o_legal leaves the unit 107.4 ps after the clock.

Command path
------------

In an earlier run of cou_hbmc_cmd the worst register-to-register path
(-82.6 ps) ended at rfc_left_r of cou_refresh, which was loaded from the
REFPB grant in the same cycle. The refresh engine now loads its spacing and
tRFCpb counters one cycle after the grant (Refresh engine above). The run
below is of this release's RTL with the late loads in both cou_timing and
cou_refresh (``make synth``, top cou_hbmc_cmd, run as
``NUM_CORES=2 SYNTH_TIME_LIMIT=5400 syn/synth.sh BUILD cou_hbmc_cmd``).
The RTL before the refresh change was not run again, so the table gives
no before column.

.. table:: cou_hbmc_cmd setup timing, late refresh counter loads

   ============ ========= ======= =============================================
   Class        Slack ps  Failing Worst path
   ============ ========= ======= =============================================
   reg_to_reg   +301.6    0       drift round index_r to a training store
                                  entry
   in_to_reg    +4,688.4  0       i_apb_psel to the APB read data register
   reg_to_out   -595.8    9       drift round index_r to o_phyctl_value
   in_to_out    none      0       no constrained path
   ============ ========= ======= =============================================

The register-to-output misses are the PHY control port, which is not
registered in this release. The reset net (i_prst_n to o_apb_pready,
-160.1 ps) is not judged before buffering. The worst register-to-register
endpoint of each unit on the command path is given below.

.. table:: cou_hbmc_cmd worst endpoint per unit

   ============ ========= ====================================================
   Unit         Slack ps  Worst path
   ============ ========= ====================================================
   cou_row_gen  +315.8    rfc_left_r of cou_refresh through o_vba_refreshing
                          to the queue credit
   cou_timing   +338.8    row generator column offer to o_bank_row
   cou_refresh  +472.0    row_cmd_over_r of cou_timing through the grant of
                          cou_cmd_arb to rfc_hold_r
   cou_phy_if   +538.0    row generator column offer to the PHY bank register
   cou_cmd_arb  +837.0    row_cmd_over_r of cou_timing to grace_r
   ============ ========= ====================================================

Every endpoint in cou_refresh has at least 472.0 ps, so the paths into
rfc_left_r and spacing_r are no longer the worst of the unit. The run counted 170,323 cells
and 21,440.2 um2 with the six large units as black boxes. Yosys took 1 hour
29 minutes under a load of 17 to 30 and OpenSTA about 9 minutes.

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
the block. That figure is from the earlier RTL. The lead VBA adds gates to
stage 2 behind the ready vectors (the choice of the banks ahead), and the
two tables above do not include it, because it has not been synthesized.

Admission grant
---------------

The fourth whole-design run failed on one path family: from a flop of
cou_axi_port through the exclusion and grant of cou_qos_arb back into the
write burst counters of cou_axi_port_wr (893 endpoints) and the deficits of
cou_qos_deficit (13). The grant still pops a port's queue head in its own
cycle, so the next head is shown in the following cycle and a head is never
offered twice. Every other unit that counts a grant takes it from a register
and prepares its update for each outcome ahead of the grant, as listed
below.

.. table:: Grant consumers with a registered grant

   ====================== =====================================================
   Unit                   Use of the grant
   ====================== =====================================================
   cou_axi_port_wr        The grant, its burst and its kind are registered.
                          The burst counters subtract them in the next cycle,
                          and the B pick reads the count less the registered
                          grant, so B still loads in the cycle after the last
                          piece is admitted.
   cou_qos_deficit        The balance after each of the four charge outcomes,
                          with and without the refill, is prepared from the
                          deficit and the head kinds and registered (eight
                          balances per requester). The registered grants and
                          refill select the deficit and its cover flags in
                          the next cycle.
   cou_qos_credit         The entry flags of each admission outcome are
                          registered, and the registered admission selects
                          them.
   cou_qos_arb            Every head and the grant are registered, and o_adm
                          is selected after the register. The head ages are
                          cleared by the registered grant, and the turn mask
                          is derived from the turn register.
   ====================== =====================================================

The request queue of each pseudo-channel keeps its head in a register of its
own (HEAD_REG of cou_axi_port_fifo), so o_req leaves a flop rather than the
read select of the queue. The register is loaded with the entry that will
be at the head in the next cycle. Both candidates are prepared ahead of the
pop: the current head, or the entry pushed into an empty queue, and the
second entry, or the entry pushed behind a single one. The grant only
selects between them.

The return-space reservation of each pseudo-channel (cou_axi_port_rsv)
prepares its admission position, its count of admitted rows and its four
space flags (col_fits_r, row_fits_r, park_ok_r and rsv_ok_r) for each
outcome of the grant: no grant, a column grant and a row grant. Every
outcome is computed from registered state and the kind of the queue head,
and the grant selects one of them just ahead of each flop.

Admission is unchanged cycle for cycle. The cover flags, queue flags and
ages that an arbiter reads in a cycle include every grant up to the
previous cycle, as before, and the qos_arb testbench checks each grant
against its reference model. Nothing changes at the ports of the block. The
grant reaches every register of cou_axi_port, the deficits and the credits
through a few gates at most: a select, the one-step count of a request
queue, or the decoded write enable of a table entry (the admitted rows of
the reservation and the slot table and burst flags of cou_axi_port_rd). It
goes through more logic only into the turn, visit, row-queue and VBA wait
registers of cou_qos_arb, where the grant is made, and into the maintenance
sequence (section Port request and grant timing).

The segments of the admission path are measured in unit runs. The netlist
is that of the Yosys step of ``syn/synth.sh BUILD TOP``, which ``make
synth`` runs for each top, and the segments are reported by
``syn/segments.tcl`` through OpenSTA with the same library and constraint
files. The port-delay step of syn/synth.sh times each port bit of
cou_axi_port on its own and does not finish within its limit, so the timing
step of syn/synth.sh is not used for this unit. Every port carries half the
period, so a segment that ends at a port is the budget less the slack, and
a segment that ends at a register includes setup. The slot field of o_req
is payload and has no path to the grant, so it is listed apart. The first
column is the reservation that added the grant's cost to the position in
the grant cycle, the second the prepared outcomes. cou_qos is the same in
both.

.. table:: Admission path segments, unit runs

   ============================================ ========= ========= ============
   Segment                                      Before ps This ps   Run
   ============================================ ========= ========= ============
   Clock to o_req of cou_axi_port, slot field   299.8     351.3     cou_axi_port
   Clock to o_req of cou_axi_port, other fields 151.5     150.4     cou_axi_port
   Clock to o_req_valid of cou_axi_port         569.8     549.0     cou_axi_port
   i_req to o_req_grant of cou_qos              1,104.8   1,104.8   cou_qos
   i_req_valid to o_req_grant of cou_qos        835.7     835.7     cou_qos
   i_req to a flop of cou_qos, with setup       1,285.3   1,285.3   cou_qos
   i_req_valid to a flop of cou_qos, with setup 1,025.6   1,025.6   cou_qos
   i_req_grant to a flop, with setup            789.3     371.0     cou_axi_port
   i_req_grant to the return-space flags        789.3     282.1     cou_axi_port
   i_req_grant to the admission position        396.3     278.6     cou_axi_port
   i_req_grant to the admitted rows             469.0     350.3     cou_axi_port
   i_req_grant to the burst table of the reads  359.8     371.0     cou_axi_port
   i_req_grant to the queue head                350.7     319.5     cou_axi_port
   i_req_grant to the write grant register      157.7     157.1     cou_axi_port
   ============================================ ========= ========= ============

The path from the port through the arbiter and back into the port now sums
to 1,755.7 ps through o_req_valid and 1,626.2 ps through o_req, against the
period of 1,876 ps, about 120 ps of margin. Before, the same sums were
2,194.8 ps and 2,045.6 ps, ending at col_fits_r. The worst endpoint of the
grant in the port is now the slot table of cou_axi_port_rd, which takes the
grant through the decoded enable of its entry. From o_req_valid to the
registers of cou_qos the path takes 1,574.6 ps. The slot field of o_req
leaves later than before, because adm_pos_r now drives three prepared
positions, but it only reaches the head registers of cou_qos.

Outside the port the latest consumer of the grant is state_r of cou_train,
which the grant reaches through the ready of the maintenance port (section
Port request and grant timing). A unit run of cou_maint on this RTL by the
same two steps gives 429.3 ps from i_req_grant to that register (421.5 ps
in the earlier run listed there), so the path sums to 1,814.0 ps through
o_req_valid, about 62 ps of margin, and is now the latest path of the
grant. No whole-design run has timed this RTL.

The ninth whole-design run showed the head of the request queue reaching
o_req_valid later than the unit runs, through the ID wait flags of the
head's burst, which were read from a 32-entry select on the burst index.
Three changes of cou_axi_port keep the port cycle for cycle:

* cou_axi_port_rd takes the grant, the head's burst, slot and flags into
  registers and writes the slot table and the slot-set, admitted and
  started flags a cycle later. Readers see the pending write through a
  bypass.
* cou_axi_port_rsv writes an admitted row a cycle after its grant in the
  same way, so the grant only reaches the row count, the position and the
  space flags.
* The request queue shows its head of the next cycle with and without a
  pop, and cou_axi_port_rd registers the ID wait flags of both outcomes,
  selected by the grant. An assertion checks that the registered flags
  equal the old lookup in every cycle.

The segments below come from the same two steps on the RTL before and
after these changes.

.. table:: Admission path segments of cou_axi_port, burst table changes

   ============================================ ========= =========
   Segment                                      Before ps After ps
   ============================================ ========= =========
   Clock to o_req, slot field                   351.3     272.6
   Clock to o_req, other fields                 150.4     150.8
   Clock to o_req_valid                         549.0     392.1
   i_req_grant to a flop, with setup            371.0     367.7
   i_req_grant to the return-space flags        282.1     367.7
   i_req_grant to the admission position        278.6     330.3
   i_req_grant to the admitted rows             350.3     no path
   i_req_grant to the burst table of the reads  371.0     no path
   i_req_grant to the read burst flags          333.3     no path
   i_req_grant to the queue head                319.5     292.8
   ============================================ ========= =========

With the cou_qos figures above, the path from the port through the arbiter
and back into the port sums to 1,595.5 ps through o_req_valid and
1,623.3 ps through o_req, and the path into the maintenance sequence to
1,657.1 ps and 1,684.9 ps. The unit run counts 109,220 cells and 14,765
flops in cou_axi_port, with register-to-register slack +779.8 ps. The
whole-design run below has timed this RTL.

The whole-design run of this release (``make synth``, top cou_hbmc, on
commit 6386b83) has register to register -194.7 ps on 409 endpoints,
against -243.0 ps on 1,131 in the ninth run. The table below gives the
worst path by unit in both runs.

.. table:: Whole-design setup by unit, ninth run and this release

   ============== ========= ========= ===============================================
   Unit           Ninth ps  This ps   Worst path of this release
   ============== ========= ========= ===============================================
   cou_maint      -243.0    +151.8    admission grant to op_r of the maintenance port
   cou_axi_port   -91.2     -43.7     admission grant to rsv_ok_r of the reservation
   cou_col_sched  -33.5     +12.0     o_col_cmd to o_col_cmd
   cou_row_gen    -147.6    -186.6    rfc_left_r of cou_refresh to o_vba_state
   cou_timing     -119.1    -194.7    admission grant to the legality table (o_legal)
   ============== ========= ========= ===============================================

The maintenance port no longer passes the grant to the training engine, and
the port's burst table and admitted rows take it a cycle later, so those
paths now pass. The registered legality table moves the check out of the
input-to-output path of cou_timing, but the table is prepared from the next
state, which the issued commands of the cycle reach, so the admission grant
now runs through the row generator's offer, the pick of cou_cmd_arb and the
tracker's next state into the table, which is the worst path of the block
(-194.7 ps, against -119.1 ps into the bus turn state before). The row
generator's worst path starts at the refresh engine's counter and reaches
its VBA state, a path that no change of this release touched; the ninth run
reported another path of the same unit as its worst. Input to register has
+127.7 ps, register to output +577.6 ps, and paths from i_rst_n -866.4 ps
before placement. The run counted 1,076,658 cells, 132,725 flops,
140,129.5 um2 of standard cells and the same 138 macros, in 48 minutes of
Yosys and 23 minutes of OpenSTA beside the top-level suite and four layouts.

The runs above count 107,713 cells and 14,781 flops in cou_axi_port
(107,724 and 14,781 before), and its register-to-register slack is
+762.3 ps (+781.0 ps before). cou_qos counts 29,396 cells and 2,223 flops.
The other path classes were not timed in these runs. The figures below are
from the unit runs made when the grant was first registered, before the
refill hold after a row admission.

Within cou_qos the unit run gave register to register +390.5 ps (+355.8 ps
before), input to register -346.5 ps on 88 endpoints (-444.5 ps on 485),
register to output -323.7 ps on 10 (-249.0 ps) and input to output
-1,106.1 ps (-1,197.7 ps). The input-to-register endpoints are the grant's
own registers in the arbiters, and the register-to-output path runs from
the registered grant through the admitted row of the exclusion. The
prepared outcomes cost area. cou_qos had 29,556 cells, 2,208 flops and
3,756.1 um2 against 21,883 cells, 897 flops and 2,636.5 um2 before, most of
it in the eight balances per requester of the deficit unit. cou_qos_arb
alone gave 6,786 cells, 698 flops and 936.0 um2, with register to register
+299.8 ps, input to register -350.0 ps (39), register to output -339.6 ps
(5) and input to output -1,125.8 ps. cou_axi_port gave 107,296 cells and
14,781 flops (114 more than without the head registers), with register to
register +703.7 ps, input to register +125.3 ps, register to output
+387.8 ps and input to output -243.2 ps (i_parked to o_req_valid).

Port request and grant timing
-----------------------------

The admission grant of cou_qos_arb is made late in the cycle, so the units
that count it take a registered copy and add it to their count where the
next cycle's decision needs the count. The maintenance side works as
follows.

.. table:: Maintenance consumers of the admission grant

   ================= ======================= ====================================
   Unit              Registered copy         Read in the next cycle through
   ================= ======================= ====================================
   cou_maint_port    op_take_r, burst_r      the result clear of a new operation
                                             and o_burst, which feeds the drift
                                             probe counter of cou_regs_status
   cou_drift_round   op_taken_r              access_now, the access count with
                                             the registered take added
   cou_drift         charged_r               credit_now, which selects the
                                             credit prepared after the charge
   ================= ======================= ====================================

The requester's own sequence (state_r, op_r, second_r and pending_r of
cou_maint_port) still follows the grant in its cycle, because a streamed
round hands over to its next access in the cycle of the grant. The table
below gives the unit run of cou_maint (``NUM_CORES=1 syn/synth.sh BUILD
cou_maint``, half the period as input delay on i_req_grant). Delays are from
i_req_grant to the flop, with setup.

.. table:: cou_maint grant paths, unit run

   ============================================ ========== ========
   Endpoint                                     Delay ps   Slack ps
   ============================================ ========== ========
   cou_train state_r (not changed)              421.5      +516.5
   cou_maint_port op_r                          322.0      +616.0
   cou_drift charged_r                          294.8      +643.2
   cou_drift_round op_taken_r                   253.7      +684.3
   cou_drift credit_r                           no path    
   ============================================ ========== ========

The run counted 93,231 cells and 11,062 flops. Its register-to-register
slack is +403.9 ps and its register-to-output slack -244.9 ps (o_drift_update_inc).
The in_to_reg class misses by up to 305.4 ps on 69 endpoints, all from
configuration inputs (i_rtw, i_drift_period) and i_res_addr. These paths
were not changed and were not examined further. The per-port delay table of
the run was not written, because its OpenSTA step was stopped after the
summary, and the grant paths above were reported separately from the same
netlist.

The port drives no ready that carries the grant. It gives o_idle and
o_streaming from its state, and cou_drift makes the ready of its rounds
from them and the grant. The training engine and the drain count of
cou_maint take a port as ready when it is idle. Only the drift tracker
streams, and it is stopped while training drains and hands out operations
(a_stream_drift_busy, a_train_no_stream), so both see the same ready as
before in every cycle. The grant therefore no longer reaches state_r and
drain_r of cou_train, the endpoints of the worst whole-design path
(-243.0 ps), and cou_maint_port has no path from input to output (-235.3 ps
from i_req_grant to o_op_ready before, ``NUM_CORES=1 syn/synth.sh BUILD
cou_maint_port``).

Layout
======

The block holds about 1,040,000 cells, so it is laid out unit by unit with
the stock OpenROAD flow scripts on ASAP7 (``make pnr``, which runs
syn/pnr.sh). The unit list is COU_UNITS of syn/config.mk, and every unit
takes the same syn/config.mk and syn/constraint.sdc as synthesis, at 40%
core utilization and a placement density of 0.60, with the slow corner (WC)
for optimization and both corners (WC and BC) loaded. cou_phy_if takes 25%,
because at 40% its 1,298 pins do not fit the die's edges. Units run
PNR_JOBS at a time (two by default, two cores each), and units of about
20,000 cells and more run one at a time, because one of them takes up to
11 GB in detailed routing. Each unit starts from synthesis. The constraint
file gives every port half the period as maximum input or output delay, so
a unit is held to the budget it has in the whole design.

The units and what they cover are listed below. Every module instance of
cou_hbmc lies in one of them, except the glue of cou_hbmc and cou_hbmc_pc
(a few registers, gates and decodes between the units), which only a
layout of the whole block would take.

.. table:: Units of make pnr

   =============== ============================================== ==========
   Unit            Covers                                         Size
   =============== ============================================== ==========
   cou_axi_port    the port, its splitter, reservation, skid      reduced
                   buffers, return buffer and two cou_addr_map
   cou_addr_map    the mapper and firewall alone                  full
   cou_qos         both cou_qos_arb, cou_qos_deficit and glue     full
   cou_col_sched   the column scheduler and its sub-units         reduced
   cou_row_gen     the row generator and its queue                full
   cou_timing      the timing tracker and its sub-units           full
   cou_refresh     the refresh engine                             full
   cou_cmd_arb     the command arbiter and the exact check        full
   cou_phy_if      the PHY interface                              full
   cou_wbuf        the write buffer                               full
   cou_rdpath      the read path and SECDED decoders              full
   cou_maint       the maintenance units and their glue           reduced
   cou_train       the training engine                            full
   cou_train_store the training results store                     reduced
   cou_drift       the drift tracker and its rounds               full
   cou_maint_port  the maintenance port                           full
   cou_apb_cdc     the APB bridge                                 full
   cou_regs        the register file and counters                 full
   =============== ============================================== ==========

Units past 40,000 cells are laid out at reduced sizes. syn/pnr.sh writes a
copy of rtl/cou_pkg.sv for that unit with the parameters below changed, and
fails the unit if a parameter is not found. Entry counts and widths shrink,
and every structure and path kind stays. cou_axi_port also takes half the
data width, because its data path holds most of its cells; with fewer IDs
and bursts alone it kept 45,864 to 52,456 cells. The full-size units are
timed by the whole-design synthesis (Synthesis results above).

.. table:: Reduced sizes of make pnr

   =============== =================================== =============== ============== =========================
   Unit            Parameters of cou_pkg               Full            Reduced        Cells, full to reduced
   =============== =================================== =============== ============== =========================
   cou_col_sched   RD_ENTRIES, RD_ENTRY_W,             64, 6, 32, 5    16, 4, 8, 3    144,946 to 29,345
                   WR_ENTRIES, WR_ENTRY_W
   cou_axi_port    AXI_DATA_W, AXI_ID_W,               512, 6, 32, 5   256, 3, 4, 2   about 107,000 to 32,793
                   MAX_BURSTS, BURST_W
   cou_train_store NUM_LANES                           9               4              53,853 to 23,815
   cou_maint       NUM_LANES                           9               2              about 94,000 to 26,553
   =============== =================================== =============== ============== =========================

The minimum delays stand for a neighbouring unit whose registers are clocked
through a tree like the unit's own. An input, the resets included, changes
no earlier than the earliest clock arrival of the unit's tree at BC (at a
register or RAM macro) plus the clock-to-output delay of a flop at BC,
45.3 ps (a DFFHQNx1 with an INVx1 on the 3.9 fF port load, timed with
OpenSTA on the FF libraries), and an output must not change before that
time. The tree figures are read with report_clock_latency from the flow's
clock tree step before timing repair (syn/cts_tree.tcl, on the step's
snapshot) and from the routed unit, and the earlier of the two is kept. A
unit laid out for the first time takes the clock-to-output delay alone, and
its figure is added once it has been read. OpenSTA takes one port delay for
both corners, so the check at WC, where the trees are slower, is
pessimistic by the difference between the corners. The figures are listed
below.

.. table:: Earliest register clock arrival at BC (make pnr)

   =============== ======== ======= ========= ======
   Unit            Clock    Tree ps Routed ps SDC ps
   =============== ======== ======= ========= ======
   cou_apb_cdc     core_clk 41.26   38.35     38.3
   cou_apb_cdc     apb_clk  47.27   42.72     42.7
   cou_cmd_arb     core_clk 38.96   36.74     36.7
   cou_drift       core_clk         79.53     79.5
   cou_maint_port  core_clk 81.49   67.13     67.1
   cou_phy_if      core_clk 76.76   62.75     62.6
   cou_qos_deficit core_clk         83.94     83.9
   cou_rdpath      core_clk 218.46  135.41    135.4
   cou_refresh     core_clk 60.58   53.20     53.2
   cou_regs        core_clk 102.44  81.31     81.3
   cou_timing      core_clk 141.11  104.62    104.6
   cou_train_store core_clk 139.37  99.74     99.7
   cou_wbuf        core_clk 246.77            246.7
   =============== ======== ======= ========= ======

Each unit is checked against its own tree on both sides of its ports, which
holds in the block only while neighbouring units start their registers no
earlier than the unit's own tree does. Only a layout of the block can check
that. Two units take other port delays, also from syn/constraint.sdc:
cou_cmd_arb and cou_addr_map, whose paths run from input to output by
design (Command arbiter budgets and Address mapper budgets below).

After the flow's final report, syn/pnr_check.tcl reads the routed database,
the extracted parasitics and the constraint file with clocks propagated,
and checks both corners. A unit passes when every signal net is routed, the
router's DRC report lists no violation, and no path has a negative setup or
hold slack at either corner. The worst path of each class is written beside
the verdict. ``make pnr`` fails when any unit fails or gives no verdict.

Routed units
------------

The table below gives the last layout of each unit, one run of syn/pnr.sh
per unit on two cores. Area counts every placed cell except fillers, taps
and end caps. The RTL column names the commit laid out: 6386b83 is the RTL
of this release, and a unit laid out on earlier RTL whose RTL has changed
since is marked as not run again. A row marked "check" is the check of a
routed database run again with the routed tree figure, after a layout made
with an earlier figure, whose hold buffers were therefore sized against
that figure.

.. table:: Routed units (make pnr)

   =============== ======= ====== ===== ======== ======= ======== ======= ==== ======== ========================
   Unit            RTL     Cells  Util  Setup WC Hold WC Setup BC Hold BC DRC  Unrouted Verdict
   =============== ======= ====== ===== ======== ======= ======== ======= ==== ======== ========================
   cou_addr_map    98782f6 398    45.0% +51.7    +66.3   +481.8   +31.5   0    0        pass
   cou_phy_if      98782f6 3,294  37.7% +633.2   +9.5    +780.3   +18.9   0    0        pass
   cou_refresh     0d90ad8 1,250  40.4% +152.3   +9.4    +579.3   +20.0   0    0        pass
   cou_maint_port  6386b83 5,143  44.4% +87.9    +13.5   +549.6   +22.4   0    0        pass
   cou_rdpath      dc8f5a7 30,187 43.9% +152.3   +0.6    +609.7   +12.9   0    0        pass (check)
   cou_apb_cdc     6386b83 719    45.6% -84.8    +46.4   -39.1    +35.5   0    0        fail
   cou_cmd_arb     6386b83 1,908  56.8% -210.8   +33.7   +116.5   +31.3   0    0        fail
   cou_regs        6386b83 10,639 42.1% +248.5   +24.6   +633.2   +23.3   0    0        pass
   cou_row_gen     6386b83 11,800 44.7% -347.2   +28.6   -160.1   +22.2   0    0        fail, no tree figure
   cou_timing      848ffcd 26,128 40.8% -481.2   +9.4    -224.6   +22.2   0    0        fail (check), not run again
   cou_train_store 98782f6 20,980 38.8% -659.0   +109.2  -351.8   +20.0   0    0        fail (check)
   cou_drift       98782f6 12,150 45.2% -567.5   +101.8  -171.2   +24.6   0    0        fail (check), not run again
   cou_qos_deficit 98782f6 16,050 40.4% -321.4   +119.9  -145.6   +49.7   0    0        fail (check), not run again
   =============== ======= ====== ===== ======== ======= ======== ======= ==== ======== ========================

cou_qos_deficit is laid out within cou_qos in make pnr, and its row is
from a run of the unit alone. The units below have no routed result:

* cou_wbuf stopped in clock tree synthesis at the flow's hold-buffer limit
  with no tree figure, and again, with the clock tree step's figure of
  246.7 ps, on congestion in global routing (total overflow 6 on M4 to M6)
  after 3,892 hold buffers, on the RTL of 98782f6. A lower utilization was
  not tried.
* cou_rdpath was laid out again with its routed tree figure and was stopped
  by the kernel for want of memory in detailed routing (10.8 GB, beside
  another layout and the simulation builds), so its row is the check of the
  earlier layout.
* cou_col_sched (reduced) was still in global placement when its run was
  stopped unfinished, and cou_axi_port (reduced), cou_qos and cou_maint
  (reduced) and cou_train were not run.
* cou_timing was laid out again on this release's RTL, and the run was
  still in detailed routing after 50 minutes when the release's runs
  closed, so it gave no result. Its row is the layout of the RTL before
  the registered legality table, whose worst path (the exact check from
  input to output, -481.2 ps) no longer exists.

Every failing unit routes with 0 DRC violations, no unrouted net and hold
met at both corners, and misses setup on paths in the RTL. They are listed
below at the slow corner.

.. table:: Failing paths of the routed units, slow corner

   =============== ========== ======== ================================================
   Unit            Class      Setup ps Path
   =============== ========== ======== ================================================
   cou_apb_cdc     in_to_out  -84.8    i_prst_n to o_pready
   cou_cmd_arb     in_to_out  -210.8   i_col_work to o_mrs_grant
   cou_row_gen     in_to_reg  -347.2   i_adm to u_queue.o_credit
   cou_row_gen     in_to_out  -343.5   i_adm to o_bank_need
   cou_timing      in_to_out  -481.2   i_chk_row_bank to o_chk_row_ok (earlier RTL)
   cou_train_store in_to_out  -659.0   i_look_pc to o_look_tap (combinational lookup)
   cou_drift       reg_to_out -567.5   g_round[1].u_round.index_r to o_tap_low
   cou_drift       in_to_out  -361.9   i_enable to o_phyctl
   cou_drift       in_to_reg  -7.7     i_rtw to charge_r
   cou_qos_deficit in_to_out  -321.4   i_able to o_refill
   =============== ========== ======== ================================================

cou_apb_cdc no longer gates its core-side request with the core reset, and
that path is gone. What remains is i_prst_n to o_pready, one gate, which the
specification needs because PREADY must be low in every cycle in which
i_prst_n is low, and under half-period port delays on both APB ports the
path has no budget. cou_cmd_arb no longer takes the drift tracker's column
hold or the exact check from an input (Timing tracker above). Its worst
path now starts at i_col_work, whose budget is the worst output figure of a
cou_col_sched unit run (550.3 ps), because the flag is an OR of two
registers of that unit that no run reports alone. cou_regs registers each
request ahead of its decode (Register file above), and cou_maint_port no
longer passes the admission grant to its ready output (Port request and
grant timing above), and both now pass. cou_row_gen, laid out for the first
time, takes the admission of cou_qos_arb into its queue credit and, through
an empty queue, into its offers in the same cycle, so it has paths from
input to output. It was laid out with the clock-to-output delay alone as
its minimum port delay, and its routed tree starts at 80.02 ps at BC. The
routed trees of the other units laid out on this release's RTL start no
earlier than their figures in the table above (cou_regs 82.95 ps,
cou_maint_port 68.49 ps, cou_cmd_arb 36.82 ps and cou_apb_cdc 43.00 ps on
the core clock). The o_refill output of cou_qos_deficit now leaves a
register, and the drift tracker's path into its hold outputs is registered
in cou_cmd_arb, but neither unit has been laid out again on this RTL.

Command arbiter budgets
-----------------------

cou_cmd_arb grants in the cycle of its offers, so the offers of its
neighbours, its pick and the issued commands form one register-to-register
path across several units. Laid out alone with half the period on each port, it has
no budget for that path. Its ports therefore take the delays that the
neighbouring units leave it, in a section of syn/constraint.sdc that applies
to this unit only. An input arrives at the latest register-to-port delay of
its driver, and an output must leave in time for the latest port-to-register
delay of its loads. The delays come from unit runs of ``make synth``
(``syn/synth.sh BUILD TOP`` for cou_row_gen, cou_refresh, cou_phy_if and
cou_timing), whose timing step now writes the delay of every core port to a
.ports report. They are slow-corner figures before placement, so they carry
no wire delay. The budgets are listed below.

.. table:: cou_cmd_arb port budgets

   ================================ ===== ========= ==========================================
   Ports                            Dir   Delay ps  Source
   ================================ ===== ========= ==========================================
   i_rg_act_cmd, i_rg_col_cmd       in    152.4,    cou_row_gen offer registers
                                          160.9
   i_rg_col_first, i_rg_seq_active  in    108.3,    cou_row_gen registers
                                          110.4
   i_col_cmd, i_row_cmd             in    160.9     cou_col_sched offer registers, taken as
                                                    those of cou_row_gen (same construct)
   i_col_work                       in    550.3     worst register-to-output delay of the
                                                    cou_col_sched unit run
   i_ref_cmd                        in    406.9     cou_refresh unit run
   i_swept                          in    112.9     cou_refresh unit run
   i_mrs_cmd                        in    406.9     taken as the refresh offer (a state
                                                    compare gated by the pseudo-channel)
   i_legal                          in    107.4     cou_timing legality table register
   i_bank_open, i_bank_row_path     in    165.7,    cou_timing bank state registers
                                          169.0
   every input (minimum)            in    82.0      own tree at BC + flop, fast corner
   every output (minimum)           out   -82.0     same figure, as a requirement
   o_issued, o_issued_row_path      out   798.0     kept from the earlier worst input-to-
                                                    register delay of cou_timing; above
                                                    its i_issued 669.8, cou_row_gen
                                                    504.9, cou_refresh 179.9 and
                                                    cou_phy_if 144.8
   o_rg_act_grant, o_rg_col_grant   out   461.9,    cou_row_gen unit run
                                          770.0
   o_ref_grant, o_recovered         out   325.1,    cou_refresh unit run
                                          211.2
   Other grants, tags and o_ready   out   938.0     half the period, no unit run of
                                                    cou_col_sched, cou_rdpath, cou_wbuf or
                                                    cou_maint gives a per-port figure
   ================================ ===== ========= ==========================================

The exact check is now made inside cou_cmd_arb (cou_timing_check), from
the legality table that cou_timing registers for the next cycle and from its
bank state, so the check no longer crosses a unit boundary (Timing tracker
above). The earlier budget of the check's outputs and results is gone with
its ports. The remaining path with no budget runs from i_col_work through
the column window and the pick to the grants and o_issued, because the work
flag is an OR of two registers of cou_col_sched that no unit run reports
alone, so it takes that unit's worst output figure. The layout of this RTL
misses on it by 210.8 ps at the slow corner (Routed units above). The run
of cou_hbmc_cmd, which times the same chain through cou_row_gen,
cou_cmd_arb and cou_timing without budgets, has register to register
+203.2 ps (``syn/synth.sh BUILD cou_hbmc_cmd`` on the RTL of the command
path changes alone, before they were merged with the others).

Address mapper budgets
----------------------

cou_addr_map is combinational, and each cou_axi_port holds two of them, one
for AR and one for AW. syn/constraint.sdc times it against a virtual core
clock at the block's period. Its burst fields come straight from the
block's AXI ports, so they keep the block's half-period input delay. The
partition leaves a register of cou_regs_cfg with no logic, and every output
is written into a skid-buffer entry of cou_axi_port through the entry's
write-enable mux. The delays come from unit runs of syn/synth.sh
(``syn/synth.sh BUILD cou_regs_cfg cou_axi_port_fifo``, the .ports report
of each top) at the slow corner before placement, and leave 852.4 ps from
a burst field to the skid buffer. The minimum delays are 45.3 ps on the
inputs and -45.3 ps on the outputs, because the virtual clock has no tree.
The budgets are listed below.

.. table:: cou_addr_map port budgets

   ======================================== ===== ======== =====================================
   Ports                                    Dir   Delay ps Source
   ======================================== ===== ======== =====================================
   i_addr, i_len, i_size, i_burst, i_user   in    938.0    half the period, the block's AXI
                                                           port budget
   i_partition                              in    111.1    partition_r of cou_regs_cfg to
                                                           o_partition
   o_pc, o_row, o_error, o_pieces           out   85.6     i_data of cou_axi_port_fifo to its
                                                           entry register
   ======================================== ===== ======== =====================================

Netlist checks
--------------

Two checks run on the routed netlist of one laid-out unit (NETLIST_UNIT,
cou_refresh by default), because the whole design is too large to simulate
at gate level. ``make netlist-reset`` writes a testbench for the unit's
ports, runs the netlist in Icarus Verilog with the platform's RVT cell
models, holds the reset for 16 cycles with every other input at zero, and
requires every output to be free of X and Z on each of the 64 cycles that
follow. ``make netlist-top`` builds the core group of the top-level
testbench in Verilator with the netlist and the cell models in place of the
unit's RTL, for both pseudo-channels, and runs the smoke test with its data
checks.

.. table:: Netlist checks

   ================== =========== ======================================================
   Check              Netlist     Result
   ================== =========== ======================================================
   make netlist-reset cou_refresh pass, 9 outputs known on every cycle of 64; the same
                                  testbench without the reset gives 448 unknown samples
   make netlist-top   cou_refresh pass, smoke seed 1 in 1,706 cycles, 16 REFPB issued by
                                  the two netlist instances, 4 R beats checked against
                                  the reference model, 0 errors
   ================== =========== ======================================================
