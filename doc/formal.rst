.. ============================================================================
.. formal.rst : SymbiYosys proofs of Courante-HBMC
.. ============================================================================

######################
Formal proofs
######################

.. sectnum::


Five properties of Courante-HBMC are checked with SymbiYosys on single units
at small sizes: every command issued to the DRAM meets every programmed
interval, the firewall keeps client requests inside their partitions, a
weighted requester is admitted within a stated bound, every admitted column
request is issued once and is not lost, and every accepted read returns its
data once and in AXI ID order at the port. Each proof is a harness module
``dv/formal/fv_<name>.sv`` with a script ``dv/formal/fv_<name>.sby``. The
harness drives the unit's inputs freely within the assumptions listed for
it, and checks the property with immediate assertions in always blocks,
because that is the form Yosys reads in full. The same property is written
as concurrent SVA for Verilator (section `Concurrent assertions`_).

All proofs are run by ``dv/formal/run.sh BUILD``, which prints one line per
proof and fails when any proof fails, errors or ends undecided. The proofs
are not part of CI.


Results
=======

The proofs and their results are listed below. A bounded proof (BMC) holds
for every trace of its depth from reset, counted in controller cycles. A
k-induction proof holds for every reachable state. The times are the wall-clock
times reported by ``dv/formal/run.sh`` on a shared, heavily loaded machine,
and vary by a factor of two or more between runs.

.. list-table::
   :header-rows: 1
   :widths: 16 18 30 14 12 10

   * - Proof
     - Unit
     - Property
     - Engine
     - Result
     - Time
   * - fv_timing
     - cou_timing, cou_cmd_arb
     - No command violates a programmed interval
     - smtbmc bitwuzla
     - Pass, k-induction depth 16
     - 1108 s
   * - fv_timing_rtp
     - cou_timing, cou_cmd_arb
     - As fv_timing, with tWTR + tRTP >= tWR
     - smtbmc bitwuzla
     - Pass, k-induction depth 16
     - 1096 s
   * - fv_addr_map
     - cou_addr_map
     - Every beat of an accepted burst is inside the partition
     - smtbmc yices
     - Pass, k-induction depth 20
     - 2 s
   * - fv_firewall
     - cou_axi_port
     - No queued request is outside the partition or in the maintenance
       region
     - abc bmc3
     - Pass, BMC depth 10
     - 49 s
   * - fv_qos
     - cou_qos_arb
     - A weighted head is admitted within the bound N of section
       `Weighted service bound`_
     - abc bmc3
     - Pass, BMC depth 20
     - 41 s
   * - fv_col_sched
     - cou_col_sched
     - An admitted request is issued at most once and is held until then
     - abc bmc3
     - Pass, BMC depth 10
     - 1179 s
   * - fv_axi_rd_order
     - cou_axi_port
     - Every accepted read returns its data once, in AXI ID order
     - abc bmc3
     - Pass, BMC depth 14
     - 182 s


Command timing
==============

Property
--------

Every command granted by the command arbiter meets the rules of the
Courante-HBMC interface specification, section "Command timing", against all
commands granted before it. A reference checker in the harness keeps, for
one watched bank, one watched bank group and the pseudo-channel, the distance
in tCK from the last command of each kind, and checks each granted command
in phase order:

* ACT to RD (tRCDRD) and to WR (tRCDWR), ACT to PRE (tRAS), PRE to ACT (tRP),
  ACT to ACT on the bank (tRC), RD to PRE (tRTP), WR to PRE (WL + 2 + tWR),
  REFPB to any command on the bank (tRFCpb),
* the implied precharge of RDA and WRA, so that the next ACT waits tRP after
  the latest of the auto-precharge, ACT + tRAS and the write recovery of
  earlier writes,
* bank state: ACT and REFPB to a closed bank, RD, WR and PRE to an open one,
  PREA with the precharge conditions of every open bank and of every bank
  closed by RDA or WRA whose implied precharge is still to come, MRS with
  every bank idle,
* ACT to ACT in the bank group (tRRDL) and on any other bank (tRRDS), four
  ACTs within tFAW,
* column to column in the bank group (tCCDL) and in the pseudo-channel
  (tCCDS), RD to WR (tRTW), WR to RD (WL + 2 + tWTR), REFPB to REFPB
  (tRREFD),
* the data bus, as a map of busy tCK slots, with a read burst at
  [ts + RL, ts + RL + 2) and a write burst at [ts + WL, ts + WL + 2),
* at most one column and one row-class command per cycle, never to the same
  bank, and no PREA or MRS beside a column command,
* the owning path: the row path issues only ACT and column commands, a
  column command to the watched bank comes from the path that issued its
  ACT, and only the column path precharges, its own banks only,
* no column command of the column path while a row sequence runs.

The row path's commands are the same kinds as the column path's and go
through the same check, so the harness offers ACT and columns of the row
generator, REFPB of the refresh engine and MRS freely beside the column
path's offers, with any sequence and first-column flags.

The watched bank and group are free constants, so the proof covers every
bank. tRRDL and tRRDS are checked between different banks only, because two
ACTs to one bank are spaced by tRC.

Harness and assumptions
-----------------------

The harness ``fv_timing`` instantiates ``cou_timing`` and ``cou_cmd_arb`` as
they are connected in ``cou_hbmc``. The assumptions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only
   * - Column and row offers
     - Free every cycle, any kind, bank, row and column, for the column
       path, the row generator, the refresh engine and MRS
   * - Sequence flags and sweep
     - Free every cycle
   * - Timing registers
     - Constant. Every interval from 1 to 8 tCK, tRFCpb from 1 to 16, WL
       from 6 to 10 and RL from 2 to 14
   * - Watched bank and group
     - Free constants
   * - tWTR + tRTP
     - At least tWR, in ``fv_timing_rtp`` only

The ranges are smaller than the reset values so that every interval ends
within the induction depth of 16 cycles (32 tCK). The reference distances
saturate at 63 tCK, above the longest rule (WL + 2 + tWR + tRP = 28 tCK).
The harness also asserts that the tracker and the reference agree on whether
the watched bank is open and, while it is open, on its owning path, which the
induction needs because a bank can stay open indefinitely.

Result
------

Both proofs pass by k-induction at depth 16. ``cou_timing`` holds every
ACT, REFPB and MRS to a bank until tRP after the bank's latest RD or WR
precharge condition, which covers the implied precharge of RDA and WRA. An
earlier version timed the implied precharge of an RDA from the RDA alone,
and the induction step of ``fv_timing`` found a WR, an RDA and then an ACT
to one bank before the write recovery of the WR had run (WL 7, tWR 4, tWTR
1, tRTP 2, tRP 4: WR at tCK 654, RDA at 664, ACT granted at 670 where 671
was required). WR to RD spacing hides the case unless tWTR + tRTP < tWR, so
``fv_timing_rtp`` assumes tWTR + tRTP >= tWR and passed on that version too.
The unit test ``timing/rda_after_wr`` drives the same case in simulation.


Firewall
========

Property
--------

No request leaves a client port's request queue (``o_req_valid``) for a
pseudo-channel outside the port's mask or a bank outside its range, and no
request for the maintenance region leaves a client port. A row request must
have both banks of its VBA in range. The property is proved in two parts.

* ``fv_addr_map`` takes any burst and any beat of it, computes the beat's
  address as AXI4 defines it, independently of the RTL, and proves that when
  ``cou_addr_map`` accepts the burst the beat lies in the burst's 4 KB block,
  in the mask, in the bank range and outside the maintenance region. This
  holds for every burst, so the proof is complete for the decision.
* ``fv_firewall`` runs the whole port (``cou_axi_port`` with its read and
  write sides, splitters and queues) and checks the property at the queue
  outputs.

Harness and assumptions
-----------------------

``fv_firewall`` connects every port input freely, with the assumptions
below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only
   * - Partition
     - Free constant
   * - AR and AW
     - Free, held with their payload while valid and not ready
   * - W, R ready, B ready
     - Free
   * - Queue grants
     - Only for a valid head
   * - Return-buffer writes
     - Only for a read piece that has left the queue and has not yet
       returned
   * - Write-buffer ready and slot release
     - Free

Result
------

``fv_addr_map`` is proved by k-induction in 2 s. It has no state, so it
holds for every burst and partition. ``fv_firewall`` holds to a BMC depth
of 10 cycles, in 49 s. A read burst accepted in cycle 1 reaches the queue
output in cycle 4, so the depth covers the first pieces of read and write
bursts but not the later pieces of long ones. Deeper runs did not finish in
10 minutes.


Weighted service bound
======================

Property and bound
------------------

A weighted requester whose column head stays valid is admitted within N
cycles, where

   N = 8 x D + 1 + B

D is the deficit cap (QOS_DEFICIT_CAP) and B is the refill hold budget of
``cou_qos_arb`` (parameter REFILL_BUDGET, 1024 in the block). The bound
follows from the deficit rules of the Courante-HBMC interface specification,
section "Quality of service". While the watched requester R waits, every
cycle admits a request, refills, or is held back from refilling by a
requester whose queue ran empty less than 128 cycles ago with its deficit
still covering its last head. Holding delays a refill by at most B cycles in
all since the previous refill. A refill gives R at least one column of
credit, because its weight and the quantum are nonzero and D is at least 1,
and no second refill can happen until R is admitted. Each of the four other
requesters holds at most D of deficit before the refill and gains at most D
from it, and a column admission costs 1, so the others take at most 8 x D
admissions before R. One more cycle is the refill. At D = 1024 and
B = 1024 the bound is 9,217 cycles. With the age cap on (1024 cycles at
reset) a waiting head is admitted as aged after the age cap instead.

Harness and assumptions
-----------------------

The harness ``fv_qos`` drives ``cou_qos_arb`` with free requester heads,
credits and pending vectors. A free input arms the watched requester. The
assumptions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Configuration
     - Constant. Weights 0 to 3, the watched requester's weight 1 to 3,
       quantum 1 to 2, deficit cap 1. The age cap is tied to 0, and
       REFILL_HOLD and REFILL_BUDGET are set to 4
   * - Admission enable, training
     - Admission enabled, training inactive
   * - Every head
     - Stays valid and unchanged until granted, as a queue head does
   * - Watched head
     - From arming on, a column request that is not held by bank exclusion
       or a claim
   * - Queue space
     - From arming on, every head has queue space
   * - Row retires
     - Only for row entries in use

Because queue space is assumed for every head, the credit signals
``space_ok``, ``in_use`` and ``resv_ok`` are cut into free inputs before the
proof (Yosys ``expose -cut``), which removes the credit counters from it.
Other heads are otherwise free, so they may be rows, held by exclusion or
claims, or of weight 0.

Result
------

The bound holds to a BMC depth of 20 cycles with the deficit cap at 1 and
the hold and budget at 4, where N is 13, in 41 s. The depth exceeds N plus
the cycles of reset and arming, so every wait that can reach the bound
within the depth is checked. A copy with the charge dropped for column heads
is caught at cycle 17 (fault F4). A copy with the earlier, unbudgeted hold
was not shown to fail: its BMC run was stopped at frame 19 after 30
minutes, and an ``abc pdr`` run of the proof was stopped undecided after 20
minutes.


Column scheduler issue
======================

Property
--------

An admitted request is issued at most once, is issued only after it was
admitted, and is held in exactly one place (the admission stage or one read
or write entry) from its admission until it is issued. The harness watches
the request that carries a free tag (source, direction and buffer slot). A
read is issued by a granted RD offer that carries the tag and is not the
read of a read-modify-write. A write is issued by a granted WR that carries
it.

The harness also checks three invariants that tie its view to the scheduler:
the admitted-minus-retired counts equal the entries, staged admissions and
retires in flight, and a held offer names one valid entry whose tag it
carries.

Harness and assumptions
-----------------------

``fv_col_sched`` runs ``cou_col_sched`` at full size (64 read and 32 write
entries), because the entry counts are package constants. The assumptions
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only
   * - Admission
     - Free column requests, within the read and write credits as the QoS
       arbiter counts them. The watched tag is admitted at most once
   * - Bank state, ready vectors, bank need
     - Free every cycle
   * - Grants
     - Free, only for a valid offer
   * - Merge done
     - Only for a merge index whose read was issued
   * - Configuration
     - Constant

Result
------

The property holds to a BMC depth of 10 cycles, in 1179 s. A request admitted
in cycle 1 is in its entry in cycle 3 and can be issued from cycle 5, so the
depth covers admission, the first issue and the cycles after it. An
induction at depth 2 failed on a state that cannot be reached from reset, in
which the oldest-entry pick of the write queue selected no entry while the
offer was valid. Excluding it needs a consistency invariant over the age
matrices, which was not written.


Read data order
===============

Property
--------

Every R beat of ``cou_axi_port`` belongs to the oldest outstanding burst of
its ID, and a burst whose first beat has been sent holds the R channel until
RLAST. Each burst sends ARLEN + 1 beats with RLAST on the last only, and a
beat held for RREADY keeps its payload. The harness splits each accepted
burst into pieces by the AXI4 address rules and numbers the pieces of each
pseudo-channel in AR order, and a granted queue head must be the block of the
next piece. The back end returns the grant count as data, so each beat must
carry the data of its own piece, with SLVERR where the back end flagged an
error. A refused burst returns zero data with SLVERR. In a liveness mode
every burst is to end within K = 18 cycles of its AR handshake, the sum of
3 cycles from AR to the queue head, 3 for three more pieces, 3 in the back
end, 6 from the return buffer to R and 3 for earlier beats.

Harness and assumptions
-----------------------

``fv_axi_rd_order`` instantiates ``cou_axi_port`` with the assumptions
below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only
   * - AR
     - IDs 0 and 1, ARLEN 0 or 1, INCR, any size and address, held while
       waiting, at most two bursts outstanding
   * - AW and W
     - Idle
   * - Partition and mode
     - Free constants
   * - R ready
     - Free, high in the liveness mode
   * - Queue grants
     - Only for a valid head, at most four reads held per pseudo-channel,
       every head at once in the liveness mode
   * - Return-buffer writes
     - For any held read, in any order, from the cycle after its grant, with
       a free error flag, within three cycles in the liveness mode

Only the low eight data bits are driven and checked, so the unused
return-buffer bits are removed (Yosys ``opt_mem``).

Result
------

The property holds to a BMC depth of 14 cycles in 182 s. A cover run
reaches a refused burst at cycle 7, and a two-piece burst and a burst behind
another of its ID at cycle 12. The liveness bound K needs a depth of 20 and
was not reached. Bursts of four beats with WRAP and FIXED reached depth 10
in about three minutes, each frame taking about four times the one before,
so the proof is kept to two-beat INCR bursts.


Concurrent assertions
=====================

Each property is also written as concurrent SVA in the RTL, at the end of
the module it belongs to, and runs in every Verilator simulation. The
assertions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - Property
     - Location
     - Assertions
   * - Command timing
     - ``cou_timing``, assertions block
     - ``a_ref_state``, ``a_ref_rcd``, ``a_ref_pre``, ``a_ref_act``,
       ``a_ref_rfc``, ``a_ref_rrd``, ``a_ref_faw``, ``a_ref_ccd``,
       ``a_ref_rtw``, ``a_ref_wtr``, ``a_ref_rrefd``, ``a_ref_bus``,
       ``a_ref_open``, from an interval reference in absolute tCK
   * - Command timing
     - ``cou_cmd_arb``, assertions block
     - ``a_row_checked``, ``a_col_checked``: a command goes out only in a
       phase whose exact check it passed
   * - Firewall
     - ``cou_axi_port``, assertions block
     - ``a_fw_pc``, ``a_fw_bank``, ``a_fw_maint`` on every request placed in
       a queue, and ``a_fw_head_pc``, ``a_fw_head_bank``,
       ``a_fw_head_maint`` on the queue heads
   * - Read order
     - ``cou_axi_port_rd``, assertions block
     - ``a_rd_room``, ``a_rd_owed``, ``a_rd_order``, ``a_rd_last``,
       ``a_rd_refused``, from a table of accepted bursts numbered per ID in
       AR order
   * - Service bound
     - ``cou_qos_arb``, assertions block
     - ``a_served_in_bound``, ``a_hold_budget``
   * - Issue once
     - ``cou_col_sched``, assertions block
     - ``a_rd_alloc_one``, ``a_rd_alloc_none``, ``a_wr_alloc_one``,
       ``a_wr_alloc_none``, ``a_rd_issue_valid``, ``a_wr_issue_valid``,
       ``a_rd_kept``, ``a_rd_freed``, ``a_wr_kept``, ``a_wr_freed``

The interval reference in ``cou_timing`` stores deadlines when each command
is issued, because a new timing value applies only to intervals that start
after the write. In the cycle a timing register changes it takes the smaller
of the old and new value. The firewall assertions judge a request against
the partition in force, and after a partition write they wait until every
burst accepted before the write has completed, because a burst is judged at
its handshake. The read-order table holds 36 bursts, because a burst leaves
the port's own table when its last beat enters the R output queue, so up to
36 reads can be outstanding at the AXI port. The service-bound assertion
counts only cycles with the age cap at 0, space for every valid head, an
unchanged configuration, every weighted deficit between 0 and the deficit
cap and the column head eligible, and restarts the count when any of these
lapses, so it does not count in tests that run with the age cap on.

Each assertion was shown to fire on a deliberately broken copy of its unit,
run with the unit test that reaches the broken logic, and never in the
product. The assertions ran without firing in the unit tests of
``axi_port``, ``qos_arb``, ``col_sched`` and ``timing`` and in the
top-level suite (``make test``).


Planted faults
==============

Each proof was shown to fail on a deliberate test bug, applied to a copy of
the RTL by ``dv/formal/faults.sh BUILD`` and never to the product. The faults
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 18 36 18 22

   * - ID
     - File
     - Fault
     - Proof
     - Outcome
   * - F1
     - cou_timing.sv
     - ``phase_load`` subtracts one tCK more, so every interval is one tCK
       short
     - fv_timing_rtp (bmc3, depth 340)
     - Caught, counterexample at cycle 324
   * - F2
     - cou_addr_map.sv
     - ``a_in_range`` loses its upper bound
     - fv_addr_map
     - Caught, counterexample at cycle 1
   * - F3
     - cou_addr_map.sv
     - As F2
     - fv_firewall (bmc3, depth 8)
     - Caught, counterexample at cycle 5
   * - F4
     - cou_qos_arb.sv
     - A grant is charged only for row requests
     - fv_qos (bmc3, depth 20)
     - Caught, counterexample at cycle 17
   * - F5
     - cou_col_sched.sv
     - A granted column offer is not cleared
     - fv_col_sched (bmc3, depth 8)
     - Caught, counterexample at cycle 7
   * - F6
     - cou_axi_port.sv
     - The second of two ID 0 bursts is tracked as ID 8
     - fv_axi_rd_order (bmc3)
     - Caught, counterexample at cycle 8 (RLAST check)
   * - F7
     - cou_axi_port.sv
     - Return-buffer writes land in the neighbouring slot
     - fv_axi_rd_order (bmc3)
     - Caught, counterexample at cycle 11 (data check)
   * - F8
     - cou_axi_port.sv
     - The first beat of an ID 1 burst is taken but not shown
     - fv_axi_rd_order (bmc3)
     - Caught, counterexample at cycle 8 (held-beat check)

The timing fault needs a trace past the 320-cycle recovery after reset, so
its run is a BMC of that depth rather than the induction of the proof, run
against ``fv_timing_rtp``. F6 to F8 are not in ``faults.sh``. Each was
applied to a copy of the port that wraps the unchanged unit under its own
name, and run once with a copy of the proof script. A fault counts as caught when the
engine returns a counterexample, whether or not its trace has been written
within the run's 15 minutes.


Not proved
==========

The following are not proved, or are proved with limits.

* The row command generator, the refresh engine and the drift tracker are
  not in this release, so the proofs that refresh is never postponed past
  its cap and that no delay update lands on a byte with a burst in flight are
  not written.
* Read data order at ``cou_axi_port`` is proved to a BMC depth of 14 with
  two IDs, two outstanding INCR bursts of at most two beats and the low eight
  data bits. Longer bursts, WRAP and FIXED are not covered by the proof, and
  the bound K = 18 on the time to RLAST is not reached at that depth.
* The timing proofs use intervals of at most 8 tCK, tRFCpb of at most 16, WL
  of at most 10 and RL of at most 14, and timing registers that stay
  constant. The write data-bus map of ``cou_timing`` covers RL - WL up to 128
  tCK and falls back to waiting for the end of a read burst beyond that, and
  the fallback is reached by no proof or test. Timing writes under traffic are
  covered only by the concurrent reference in ``cou_timing``.
* The firewall proof of the whole port is bounded at 10 cycles, which covers
  the first pieces of a burst. The per-beat decision is proved for every
  burst by ``fv_addr_map``, and the splitter draws every piece from the
  accepted address, but later pieces of long bursts are not reached.
* The service bound is proved with the age cap off, a deficit cap of 1, a
  refill hold and budget of 4 and space for every head. It is bounded, so it holds for
  waits that start within the depth. The formula for larger caps and holds
  rests on the argument of section `Weighted service bound`_ and on the
  concurrent checker, not on a proof. Aged admissions and queue-full turns
  are not covered.
* The column scheduler proof is bounded at 10 cycles and has no progress
  part. A fair arbiter and a ready tracker are not modelled, so no bound on
  the time to issue is proved, only that a request is never issued twice and
  never lost within the depth.
