.. ============================================================================
.. formal.rst : SymbiYosys proofs of Courante-HBMC
.. ============================================================================

######################
Formal proofs
######################

.. sectnum::


Four properties of Courante-HBMC are checked with SymbiYosys on single units
at small sizes: every command issued to the DRAM meets every programmed
interval, the firewall keeps client requests inside their partitions, a
weighted requester is admitted within a stated bound, and every admitted
column request is issued once and is not lost. The timing property fails on
a design fault for some timing settings (section `Command timing`_) and
holds for the others. Each proof is a harness module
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
     - Fails: induction counterexample at depth 16, a design fault
     - 271 s
   * - fv_timing_rtp
     - cou_timing, cou_cmd_arb
     - As fv_timing, with tWTR + tRTP >= tWR
     - smtbmc bitwuzla
     - Pass, k-induction depth 16
     - 202 s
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
     - Pass, BMC depth 22
     - 8 s
   * - fv_col_sched
     - cou_col_sched
     - An admitted request is issued at most once and is held until then
     - abc bmc3
     - Pass, BMC depth 10
     - 174 s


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
  PREA with the precharge conditions of every open bank, MRS with every bank
  idle,
* ACT to ACT in the bank group (tRRDL) and on any other bank (tRRDS), four
  ACTs within tFAW,
* column to column in the bank group (tCCDL) and in the pseudo-channel
  (tCCDS), RD to WR (tRTW), WR to RD (WL + 2 + tWTR), REFPB to REFPB
  (tRREFD),
* the data bus, as a map of busy tCK slots, with a read burst at
  [ts + RL, ts + RL + 2) and a write burst at [ts + WL, ts + WL + 2),
* at most one column and one row-class command per cycle, never to the same
  bank, and no PREA or MRS beside a column command.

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
     - Free every cycle, any kind, bank, row and column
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
the watched bank is open, which the induction needs because a bank can stay
open indefinitely.

Result
------

``fv_timing`` fails. The induction step finds a write, an RDA and then an
ACT or REFPB to one bank, where the second command comes before the write
recovery of the write has run. The same sequence was driven from reset in a
directed Verilator run of ``cou_timing`` and ``cou_cmd_arb``, and
``a_ref_act`` fired. The timings and commands of that run are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Timing registers
     - WL 7, tWR 4, tWTR 1, tRTP 2, tRP 4, tRCDWR 4, tRFCpb 7, RL 2, the
       others 1 or 2
   * - Commands (tCK)
     - WR bank 6 at 654, RDA bank 6 at 664, ACT bank 6 at 670
   * - Required
     - ACT at or after 671: the implied precharge is at the write recovery
       654 + 7 + 2 + 4 = 667, and tRP follows
   * - Seen
     - ACT granted at 670, which is RDA + tRTP + tRP

The RDA load of the bank's ACT counter in ``cou_timing`` is tRTP + tRP and
does not include a write recovery still running on the bank. WR to RD
spacing hides the gap unless tWTR + tRTP < tWR. The reset values (8 + 8 and
16) sit exactly at that limit, so the default configuration is not affected.
The failing proof stays in the suite as a known issue until the RTL is
fixed.

``fv_timing_rtp`` assumes tWTR + tRTP >= tWR and proves every rule of the
list by k-induction at depth 16, in 202 s.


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

A weighted requester whose head stays valid is admitted within N cycles,
where

   N = 8 x D + 1 + 4 x (D + 1) x H

D is the deficit cap (QOS_DEFICIT_CAP) and H is the refill hold of
``cou_qos_arb`` (parameter REFILL_HOLD, 64 in the block). The bound follows
from the deficit rules of the Courante-HBMC interface specification, section
"Quality of service", and from the refill rule of the arbiter. While the
watched requester R waits, every cycle admits a request, refills, or is held
back from refilling by another weighted requester whose queue ran empty less
than H cycles ago with its deficit still covering its last head. A refill
gives R at least one column of credit, because its weight and the quantum
are nonzero and D is at least 1, and no second refill can happen until R is
admitted. Each of the four other requesters holds at most D of deficit
before the refill and gains at most D from it, and a column admission costs
1, so the others take at most 8 x D admissions before R. A queue head stays
until it is admitted, so each other requester runs empty at most D + 1 times
before the refill, for at most H cycles each. One more cycle is the refill.
The weights and the quantum only decide how the admissions are shared.

The hold term dominates at the block's values. At D = 1024 and H = 64 the
bound is 270,593 cycles, against 8,193 without the hold. By the same rule, a
port that sends one request every 60 cycles while its deficit is at the cap
holds back the refill for about 61,000 cycles, and a weighted port that has
spent its deficit waits that long. With the age cap on (1024 cycles at
reset) the waiting port is admitted as aged after the age cap instead. That
is longer than the 600-cycle wait that the same section targets for a
64-byte read, and whether this pattern can meet that target's case was not
checked.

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
       quantum 1 to 2, deficit cap 1. The age cap is tied to 0 and
       REFILL_HOLD is set to 1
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

The bound holds to a BMC depth of 22 cycles with the deficit cap at 1 and
the hold at 1, where N is 17, in 8 s. The depth exceeds N plus the cycles
of reset and arming, so every wait that can reach the bound within the depth
is checked. An earlier bound without the hold term (8 x D + 1) fails on the
arbiter with the refill hold: requester 4 empties its queue with its
deficit covered, the refill is held back for three cycles, and the watched
requester waits 10 cycles against a bound of 9. An unbounded run with
``abc pdr`` (before the hold was added, deficit caps up to 4) was stopped
undecided after 11 minutes.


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

The property holds to a BMC depth of 10 cycles, in 174 s. A request admitted
in cycle 1 is in its entry in cycle 3 and can be issued from cycle 5, so the
depth covers admission, the first issue and the cycles after it. An
induction at depth 2 failed on a state that cannot be reached from reset, in
which the oldest-entry pick of the write queue selected no entry while the
offer was valid. Excluding it needs a consistency invariant over the age
matrices, which was not written.


Concurrent assertions
=====================

Each property is also written as concurrent SVA for Verilator. The
assertions are listed below. The checker modules in ``dv/formal`` carry a
``bind`` to their unit.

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
     - ``dv/formal/cou_axi_port_sva.sv``
     - ``a_fw_pc``, ``a_fw_bank``, ``a_fw_maint``
   * - Service bound
     - ``dv/formal/cou_qos_arb_sva.sv``
     - ``a_served_in_bound``
   * - Issue once
     - ``dv/formal/cou_col_sched_sva.sv``
     - ``a_rd_alloc_one``, ``a_rd_alloc_none``, ``a_wr_alloc_one``,
       ``a_wr_alloc_none``, ``a_rd_issue_valid``, ``a_wr_issue_valid``,
       ``a_rd_kept``, ``a_rd_freed``, ``a_wr_kept``, ``a_wr_freed``

The interval reference in ``cou_timing`` stores deadlines when each command
is issued, because a new timing value applies only to intervals that start
after the write. In the cycle a timing register changes it takes the smaller
of the old and new value. The firewall checker judges a request against the
partition in force, and after a partition write it waits until every burst
accepted before the write has completed, because a burst is judged at its
handshake. The service-bound checker counts only cycles with the age cap at
0, space for every head, an unchanged configuration and the head eligible,
and restarts the count when any of these lapses.

The checkers were run with the unit testbenches of ``qos_arb``,
``col_sched`` and ``axi_port``, and the ``cou_timing`` and ``cou_cmd_arb``
assertions with ``timing``. None of these assertions fired. The
``col_sched`` test ``hot_page_write`` failed on its own write-latency check
in that run, which is not one of these assertions. None of the unit tests
programs tWTR + tRTP below tWR, so ``a_ref_act`` has not seen the case of
section `Command timing`_ in a test. It fired on the directed run of that
section. The checkers have not been run with the top-level tests.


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
     - fv_qos (bmc3, depth 24)
     - Caught, counterexample at cycle 21
   * - F5
     - cou_col_sched.sv
     - A granted column offer is not cleared
     - fv_col_sched (bmc3, depth 8)
     - Caught, counterexample at cycle 7

The timing fault needs a trace past the 320-cycle recovery after reset, so
its run is a BMC of that depth rather than the induction of the proof. It is
run against ``fv_timing_rtp``, because ``fv_timing`` already fails on the
design fault of section `Command timing`_. A fault counts as caught when the
engine returns a counterexample, whether or not its trace has been written
within the run's 15 minutes.


Not proved
==========

The following are not proved, or are proved with limits.

* The row command generator, the refresh engine and the drift tracker are
  not in this release, so the proofs that refresh is never postponed past
  its cap and that no delay update lands on a byte with a burst in flight are
  not written.
* Read data returning once and in AXI ID order at ``cou_axi_port`` is not
  proved. The port's assertions ``a_finish_in_order`` and ``a_rb_once`` cover
  part of it in simulation.
* The timing proof passes only with tWTR + tRTP >= tWR, because of the
  design fault of section `Command timing`_. It uses intervals of at most
  8 tCK, tRFCpb of at most 16, WL of at most 10 and RL of at most 14, and
  timing registers that stay constant. Timing writes under traffic are
  covered only by the concurrent reference in ``cou_timing``.
* The firewall proof of the whole port is bounded at 10 cycles, which covers
  the first pieces of a burst. The per-beat decision is proved for every
  burst by ``fv_addr_map``, and the splitter draws every piece from the
  accepted address, but later pieces of long bursts are not reached.
* The service bound is proved with the age cap off, a deficit cap of 1, a
  refill hold of 1 and space for every head. It is bounded, so it holds for
  waits that start within the depth. The formula for larger caps and holds
  rests on the argument of section `Weighted service bound`_ and on the
  concurrent checker, not on a proof. Aged admissions and queue-full turns
  are not covered.
* The column scheduler proof is bounded at 10 cycles and has no progress
  part. A fair arbiter and a ready tracker are not modelled, so no bound on
  the time to issue is proved, only that a request is never issued twice and
  never lost within the depth.
