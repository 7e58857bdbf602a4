.. ============================================================================
.. ordering_model.rst : Murphi models of admission and column scheduling
.. ============================================================================

###############
Ordering models
###############

.. sectnum::


Admission, return-space reservation and VBA ownership, and the column
scheduler pipeline, are checked with two Murphi models. The models are run
with Rumur. ``admission.m`` works at message level and covers the admission
of reads from two AXI ports on both pseudo-channels, the reservation of
return space, the ownership of a VBA by the row path, the aged-row token, a
stalled R channel, the training drain and the R order of each port.
``col_sched.m`` works cycle by cycle and covers the column scheduler of one
pseudo-channel with its two selection stages, the command arbiter re-check
and the bank-state tracker. Both sit in ``dv/murphi`` and are run by
``dv/murphi/run.sh``, which ``make model`` calls. They are not part of CI.


Admission model
===============

Contents
--------

Two client ports send reads only, each port on one AXI ID, to two
pseudo-channels of two VBAs each. Every request of a run is queued at its
port from the start, in one of five fixed scenarios, and the model explores
every order of admission, choice, data return and R transfer. The elements
of the model are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Element
     - Modeled as
   * - Client ports 0 and 1
     - Four reads each, on one ID. A read is a RD_row or a 64-byte column
       read of one or two pieces of one burst.
   * - Admission order
     - The reads of one ID are admitted in AR order across both
       pseudo-channels. Any admissible head may be admitted in any step,
       which includes every order that DWRR and the age cap can give.
   * - Return space
     - Four slots per port and pseudo-channel (two RD_row). A column piece
       reserves one slot at admission. A RD_row reserves two when its
       sequence is chosen. Reservations follow each port's request order on
       each pseudo-channel, so a column piece is not admitted while its
       port has an admitted row on that pseudo-channel that has not
       reserved. Slots are freed as R beats are sent.
   * - Column path
     - Two entries per pseudo-channel. A piece is admitted only while no
       sequence is chosen or running on its VBA and the aged-row token is
       not on its VBA, and issues at any later step.
   * - Row path
     - Two entries per pseudo-channel, one per port as in the design's four
       entries for four ports, at most two pending rows per VBA and at most
       two chosen sequences per pseudo-channel. A row is chosen when it is
       the oldest row of its VBA, not counting an older row of the other
       port that cannot reserve, its port can
       reserve for it in request order and no column request to its VBA is
       pending or waiting at the head of its port. A port whose return
       space is full holds at most one admitted row that cannot reserve on
       each pseudo-channel, because a row head is admitted only while the
       port's free slots cover every admitted row of the port that has not
       reserved. A head that could not reserve is admitted only to a VBA
       without rows and only while both entries are free. A chosen sequence
       runs to its last column as one step.
   * - Aged-row token
     - One per pseudo-channel. Time is not modeled, so the token may be
       taken at any step, by the oldest row of the pseudo-channel whose port
       can reserve for it, and only while no column head of its VBA waits
       at admission. It is released when its row is chosen.
   * - R channel
     - The oldest unfinished read of the port sends its next beat when the
       beat's data is back. A column burst starts only once every piece is
       admitted. A RD_row's beats are sent in one step.
   * - Stalled R channel
     - Port 1 may hold RREADY low from any step to the end of the run.
   * - Training
     - In scenario 2, one train_start at any step after port 1 has stalled.
       Client
       admission stops, the drain waits for started work only (column
       pieces admitted and not issued, and chosen sequences), and one
       maintenance column request then goes to VBA 1 of PC0 under the
       client column rules.

The scenarios are listed below. Each names the reads of a port in AR order
as kind, pseudo-channel and VBA, with the pieces of a column read.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - No.
     - Port 0
     - Port 1
   * - 0
     - RD PC1 VBA 1 (X), RD_row PC0 VBA 1 (D1, D2), RD_row PC0 VBA 0 (Z)
     - RD PC0 VBA 0 (Y), RD_row PC1 VBA 0 (E1, E2), RD_row PC1 VBA 1 (Qr)
   * - 1
     - RD_row PC0 VBA 0, RD PC0 VBA 0, RD_row PC0 VBA 0, RD of two pieces
       PC0 VBA 0
     - RD_row PC0 VBA 0, RD_row PC0 VBA 1, RD PC0 VBA 0, RD_row PC1 VBA 0
   * - 2
     - RD PC0 VBA 1, RD_row PC1 VBA 0, RD PC0 VBA 0, RD_row PC0 VBA 0
     - RD_row PC0 VBA 1 (two), RD_row PC0 VBA 0, RD PC1 VBA 1
   * - 3
     - RD_row PC0 VBA 0 (two), RD_row PC0 VBA 1, RD PC0 VBA 0
     - RD PC0 VBA 0, RD_row PC0 VBA 0 (two), RD of two pieces PC0 VBA 0
   * - 4
     - RD_row PC0 VBA 0, RD_row PC0 VBA 1, RD_row PC0 VBA 0, RD PC1 VBA 1
     - RD_row PC0 VBA 1, RD_row PC0 VBA 0, RD_row PC0 VBA 1, RD PC1 VBA 0

Scenario 0 is the crossed case of the admission review: X, D1, D2 and Z
against Y, E1, E2 and Qr, with Z on the VBA of Y and Qr on the VBA of X.
Scenario 1 has port 0 alternate RD_row and 64-byte reads of one ID on one
VBA. Scenario 2 lets port 1 fill its PC0 return space with two rows and
queue a third on the VBA that port 0 reads later. Scenario 3 queues rows of
both ports on the VBA of waiting 64-byte reads. Scenario 4 lets both ports
fill their PC0 return space with two rows and queue a third there that
cannot reserve.

Checks
------

The checks below are made in every reachable state.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Form
   * - Deadlock
     - A state with no enabled step in which some port with RREADY high has
       unfinished reads, or training has not ended, is an error (Rumur stuck
       detection).
   * - Progress
     - From every state, a state in which every port with RREADY high has
       finished and training has ended must be reachable (liveness).
   * - One path per VBA
     - No VBA has a pending column piece and a chosen sequence at once. The
       row choice and column issue steps also assert it.
   * - Return space
     - Reservations never exceed the four slots of a port, and every
       returned beat has a reserved slot, so returning data never waits.
   * - Stuck rows
     - A port holds at most one admitted row that cannot reserve per
       pseudo-channel.
   * - Row entry left
     - A pseudo-channel whose row entries are all taken and that has no
       chosen sequence holds a row whose port can reserve for it.
   * - Token
     - The token holder is an admitted, unchosen row of its
       pseudo-channel.
   * - Read wait
     - While a column head waits only on the row path (its port has space
       and no older row of its port is waiting to reserve), at most
       READ_ROW_WAITS (2) sequences are chosen on its VBA.
   * - R order
     - Every R beat belongs to the oldest unfinished read of its ID.
   * - Bookkeeping
     - The counts kept beside the requests (reserved slots, waiting,
       chosen and column requests per VBA) agree with the requests.

The model has nine cover points (both ports full with a row that cannot
reserve, a row admitted that cannot reserve, the token stopping a column
head, the row queue full beside a row that cannot reserve, a column head
waiting for a chosen row, a column admitted over an
unchosen row of its VBA, a burst with one piece admitted, training ended
while port 1 stalls, and two chosen sequences on a pseudo-channel). Each
must be reached for the run to pass.


Column scheduler model
======================

Contents
--------

The model is one pseudo-channel with three read entries, two write entries,
two banks and two rows. Requests go to three targets (bank 0 row 0, bank 0
row 1, bank 1 row 0), and each target is one 64-byte address. In every cycle
at most one request is admitted, to any target, while its queue has a free
entry, up to four requests per run. One rule is one controller cycle. The
constants of the model are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Constant
     - Value
     - Meaning
   * - READ_ENTRIES, WRITE_ENTRIES
     - 3, 2
     - Queue entries
   * - REQUESTS
     - 4
     - Requests admitted per run
   * - T_RCD, T_RP, T_CCD
     - 2, 2, 2
     - Intervals in cycles
   * - HIT_CAP
     - 2
     - Hits served on a bank while an older miss waits
   * - WRITE_HIGH, WRITE_LOW
     - 2, 1
     - Write-drain watermarks
   * - WRITE_AGE_CAP
     - 24
     - Age at which a write is forced out
   * - MISS_CYCLES
     - 12
     - Admission to column command of a miss on a bank open at another row
   * - AGE_BOUND
     - 84
     - MISS_CYCLES x (2 x REQUESTS - 1)

Each cycle runs the steps below on the registers at the start of the cycle.

#. Stage 1 picks one candidate per bank from the tracker state one cycle old.
   The candidate is the oldest eligible row hit, otherwise the oldest
   eligible entry, with ACT when the bank is closed, PRE when it is open at
   another row and the close rule allows it, and RD or WR on a hit.
#. Stage 2 picks the oldest column command (RD, WR) and the oldest row command
   (ACT, PRE) among the candidates that are ready by the same one-cycle-old
   state. Each goes into its offer register if that register is free at the
   end of the cycle. Otherwise the pick is discarded and made again.
#. The command arbiter re-checks each offer against the current tracker
   state. A command that passes issues. A command that fails an interval is
   held. A command that the bank state has passed is withdrawn (section
   5.2). A PRE is also held in the cycle in which a column command issues to
   its bank.
#. The tracker, the device model and the one-cycle-old copy of the tracker are
   updated, the issued entry is freed and the new request is written.

An entry in either offer register is not eligible in either stage. An entry
is eligible when it is not blocked by a hazard (an older entry to its address
that is a write, or any older entry if it is itself a write) and the mode
allows it. Write mode holds while the write count is between the watermarks
after crossing the high one, or while no read is issuable. Reads are issued
in read mode, writes in write mode, and urgent entries in either (section
5.2). A bank serves the direction that alone has an eligible entry there,
and when both have one the directions take turns, the turn passing at each
column command of the served direction. The run of hits on a bank is
counted while the served direction's oldest eligible entry misses, and at
HIT_CAP that entry is picked and may close the bank over queued hits. ACT
opens the row of that direction's oldest eligible entry.

Checks
------

The checks below are made in every reachable state.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Form
   * - Intervals
     - A device model with its own counters checks every command: RD and WR
       to an open bank at the entry's row after tRCD and tCCD, ACT to a
       closed bank after tRP, and PRE to an open bank.
   * - Read data
     - Every read returns the value of the last write to its address
       admitted before it.
   * - Issued once
     - Every pipeline register carries the entry's slot and allocation epoch,
       and an offer or candidate that names a freed or reallocated entry is an
       error. Admitted requests minus issued requests always equals the
       number of valid entries.
   * - Tracker
     - The tracker always agrees with the device model.
   * - Deadlock and livelock
     - An entry older than AGE_BOUND cycles is an error. Admissions are
       finite, so an entry that is never issued always reaches the bound.

The model has twelve cover points (the hit cap closing a bank over queued
hits, drain by watermark, forced writes in read mode, forced reads in write
mode, withdrawn column and row offers, a column offer held on an interval, a
PRE held behind a column command to its bank, requests admitted behind a
write or read of their address, and full read and write queues). Each must be
reached for the run to pass.


Decisions
=========

Admission model
---------------

The points below were decided in writing the model.

#. Reads only. Writes, WR_row and the write buffer are left out, because
   the reservation, ownership and token rules act on reads and the run must
   stay under five minutes. Data values are therefore not checked, and the
   R order check stands in for data order.
#. One ID per port. With one ID, AR order and ID order are the same, so
   the rule that a column burst starts only once every piece is admitted
   cannot change an outcome here. The rule is kept in the model, and a
   variant without it is not run.
#. Time is not modeled. A row may take the token at any step, which covers
   every age setting. The model therefore shows that the rules are free of
   deadlock and that a read waits for a bounded number of sequences, not
   that the cycle bounds of the specification hold.
#. The read wait is counted from the step at which the read is at the head
   of its port with return space and no older row of its port waiting to
   reserve. Before that, the read waits on its own port (its R channel or
   its older reads), which no rule of the arbiter can shorten. The
   sequences chosen or running on its VBA at that step are not counted,
   because they were chosen before the read could be admitted.
#. A row is not chosen while a column head of its VBA waits only on the
   row path, unless the row holds the token, and the token is not taken
   while such a head waits. Without these two rules a column head could
   be passed by every row of its VBA in turn. The model at its size does
   not need them (section 5.3), and both are kept because the bound of the
   specification relies on them.
#. The token goes to the oldest row whose port can reserve for it. A row
   that cannot reserve does not hold back a younger row of another port on
   its VBA. Both are counterexamples of section 5.1.
#. A chosen sequence is one step, and a RD_row's R beats are one step.
   Column slots held by a running sequence, tR2RS and the pipelining of
   activates only delay steps and are not modeled.
#. train_start comes only in scenario 2 while port 1 stalls, where port 1
   holds a row that cannot reserve, to keep the run under five minutes. Training drains started work only, so admitted rows that
   cannot start stay queued through training.

Column scheduler model
----------------------

The architecture leaves the points below open. Each was decided as stated.

#. Only the tracker state is one cycle old. Queue entries, hit counters, the
   drain flag and the offer registers are read as they are at the start of
   the cycle. Stage 2 uses the same one-cycle-old tracker state as stage 1.
#. There are two offer registers, one for column and one for row commands,
   so a held ACT or PRE does not stop column commands to other banks. This
   matches one column and one row command per controller cycle.
#. The stages do not stall. A pick that finds its offer register occupied is
   discarded and made again in the next cycle.
#. "The entry being offered is not re-selected" applies to both stages and to
   both offer registers. An entry in a stage-1 register may be picked again.
   The epoch check shows that no command is issued twice.
#. A read is issuable when it is valid and not blocked by a hazard.
#. In write mode reads are not issued unless urgent, and in read mode writes
   are not issued unless urgent.
#. A write is urgent when a younger read of its address waits on it or when
   it is older than the write age cap. A read is urgent when a younger write
   of its address waits on it (section 5.2).
#. The hit counter counts column commands to a bank while an older entry to
   another row of that bank is queued, and is cleared when the bank is
   precharged.
#. A PRE is not issued in the cycle in which a column command issues to its
   bank. This stands in for tRTP and tWR, which are not modeled.
#. AGE_BOUND allows each of the other requests one full miss service ahead
   of an entry and one re-open of the entry's row. MISS_CYCLES is the
   admission-to-issue time of a miss at the model's intervals (11 cycles),
   plus one.
#. The write age cap uses the same age counter as the AGE_BOUND check.


Results
=======

Both models and every counterexample variant are run by the command below,
which writes the generated C, the binaries and the logs into the build folder
and prints one line per run. Each verifier is built with
``cc -O2 -mcx16 -lpthread``.

.. code-block:: sh

   dv/murphi/run.sh build/murphi

The results of the full models are given below, both measured by
``dv/murphi/run.sh`` (the ``make model`` target) on an eight-core machine
with a load average of about 30. The limit for each model is five minutes.

.. list-table::
   :header-rows: 1
   :widths: 22 14 16 16 12 20

   * - Model
     - Result
     - States
     - Rules fired
     - Time
     - Rumur deadlock mode
   * - admission.m
     - no error
     - 60,706
     - 253,347
     - 51 s
     - stuck
   * - col_sched.m
     - no error
     - 2,020,001
     - 2,447,192
     - 76 s
     - off (age bound)

Every cover point of both models is reached. The variants of section 5 are
also run, each with its rules set back to the plan as it stood, and each
must stop on its counterexample. In the same run, ``admission_plan``
stopped on its deadlock after 6,925 states in 4 s,
``admission_no_stuck_row_passed`` after 649 states,
``admission_no_token_needs_space`` after 12,341 states in 5 s and
``admission_no_park_leaves_entry`` on the row entry check after 1,589
states. ``col_sched_no_close_by_mode`` and ``col_sched_no_urgent_reads``
stopped on the age bound in 4 s and 8 s, but ``col_sched_no_withdraw_stale``
gave no result within the 300 s limit, so that run of ``make model`` failed
(602 s in all). The number of states explored before a stop differs from
run to run, because the verifier runs several threads.
``run.sh`` reports the variants as expected counterexamples and fails if
any of them passes.


Counterexamples and rules
=========================

Each counterexample below comes from a model run on the rule as the
architecture stated it. The rule it led to is the default in the model, and a
constant of the model restores the earlier rule. Each becomes a directed
top-level test with the stimulus given.

Admission
---------

The counterexamples of the admission model are listed below. The run named
in the last column sets the constants false and, where given, explores one
scenario only, with the stall or training left out when the counterexample
does not need them.

.. list-table::
   :header-rows: 1
   :widths: 8 38 30 24

   * - No.
     - Failing case
     - Rule
     - Constants set false (run)
   * - A1
     - Scenario 0. Each port admits its rows ahead of its 64-byte read, and
       an admitted row holds its VBA. D1 and D2 fill port 0's PC0 space and
       E1 and E2 fill port 1's PC1 space, and their data waits in ID order
       for X and Y. Z and Qr cannot reserve, and X and Y wait at admission
       on Qr and Z. Nothing moves.
     - Reads of one ID are admitted in AR order across both
       pseudo-channels, and a row that has not been chosen holds no VBA.
     - ORDER_ACROSS_PCS, UNCHOSEN_FREE, HEAD_BLOCKS_CHOICE
       (admission_plan)
   * - A2
     - Scenario 3. Port 1 has a 64-byte read and one RD_row of VBA 0 back
       in its PC0 space, which leaves less than a row, and a second RD_row
       of VBA 0 admitted. Port 0 then admits a RD_row of VBA 0, and port 1
       holds RREADY low. Port 1's row can never reserve, and port 0's row
       waits behind it in the admission order of the VBA for good.
     - A row whose port cannot reserve for it does not hold back the rows
       of other ports on its VBA. RD_row requests carry no data hazard
       between them.
     - STUCK_ROW_PASSED (admission_no_stuck_row_passed)
   * - A3
     - Scenario 2. Port 1 fills its PC0 space with two RD_row of VBA 1 and
       then admits a RD_row of VBA 0, which cannot reserve. It takes the
       aged-row token, and port 1 holds RREADY low. Port 0's 64-byte read
       of VBA 0 is then stopped by the token for good.
     - The token goes to the oldest row whose port can reserve for it, so
       a row's wait is counted from the cycle its port has space.
     - TOKEN_NEEDS_SPACE (admission_no_token_needs_space)
   * - A4
     - Scenario 4. Both ports have two RD_row of PC0 chosen whose data is
       back and not yet sent, and each admits a third RD_row on PC0, which
       cannot reserve. The two rows take both row entries, so no row that
       could start is admitted until a port sends its data. With four
       row-streaming ports the four entries of the design fill the same
       way, and one of them can belong to a port that holds RREADY low.
     - A row head that could not reserve is admitted only while two row
       entries of its pseudo-channel are free and its VBA holds no row.
     - PARK_LEAVES_ENTRY (admission_no_park_leaves_entry), stops on the
       row entry check

A1 is the deadlock that the admission review found. A2 and A3 need a
stalled R channel. They are two ways in which a master that holds RREADY
low stops another port, which the limit on admitted rows that cannot
reserve does not prevent by itself. A4 keeps rows that could start out of
the row queue. The interface specification adopts the rules of A2, A3 and
A4. Its start condition passes a row that cannot reserve by the rows of
other ports to any 4 KB block, and such a row takes its place in the order
between ports when it starts.
The top-level tests are as follows.

A1 test (``row_adm_crossed``).
  Ports 0 and 1 each use one ARID. Port 0 issues a 64-byte read X on PC1
  VBA 1, then RD_row D1 and D2 on PC0 VBA 1 and Z on PC0 VBA 0. Port 1
  issues Y on PC0 VBA 0, then E1 and E2 on PC1 VBA 0 and Qr on PC1 VBA 1.
  Every burst must complete with its data, R in ID order, within the cycle
  watchdog.

A2 test (``row_adm_stall_vba``).
  Port 1 issues a 64-byte read and two RD_row to one VBA of PC0 and holds
  RREADY low, so the second row cannot reserve. Port 0 then issues a RD_row
  to the same VBA. Port 0's row must start within the start bound and
  complete with its data while port 1 stalls. Port 1's reads complete once
  RREADY returns.

A3 test (``row_adm_stall_token``).
  Port 1 issues two RD_row to VBA 1 of PC0 and a third to VBA 0, and holds
  RREADY low. Once the third has waited past the token age, port 0 issues a
  64-byte read of VBA 0 of PC0. The read must have its R beat within 600
  cycles of its ARVALID.

Column scheduler
----------------

The counterexamples of the column scheduler model are listed below. All
requests are 64-byte requests on PC0, from one port and one ID, on
consecutive cycles as numbered, with the write watermarks of the model (high
2, low 1). In the top-level test, the write queue is instead filled to the
programmed high watermark with the writes shown.

.. list-table::
   :header-rows: 1
   :widths: 8 34 30 28

   * - No.
     - Failing case
     - Rule
     - Constant set false
   * - C1
     - Cycle 1 RD 0x0000_0000 (bank 0, row 0), cycles 4 and 5 WR
       0x0001_0000 (bank 0, row 1). The writes start a drain, which stops
       the read. They need bank 0 closed, and the close rule waits for the
       queued read hit on row 0, so nothing issues.
     - A queued hit keeps its row open only when the current mode can issue
       it, or when it is already offered.
     - CLOSE_BY_MODE
   * - C2
     - Cycle 1 RD 0x0000_0000, cycles 4 and 5 WR 0x0000_0000. The writes
       start a drain, and both wait on the older read by hazard, which the
       drain does not issue.
     - In write mode, a read that a younger write waits on by hazard is
       forced out, as a write is in read mode.
     - URGENT_READS
   * - C3
     - Cycle 1 WR 0x0000_0000, cycle 2 RD 0x0000_0000, cycle 3 WR
       0x0001_0000, cycle 5 RD 0x0001_0000, bank 0 closed at the start. The
       ACT for row 0 issues in cycle 4. In the same cycle stage 1, seeing
       bank 0 closed, picks the row-1 write with ACT, and stage 2 offers it
       on the same old state. The ACT to an open bank fails every re-check
       and is held, so the row command slot is blocked, bank 0 is never
       closed and the row-1 requests never issue.
     - An offer that the current bank state has passed (ACT to an open bank,
       PRE to a closed bank, a column command to a closed bank or to another
       row) is withdrawn and its entry returns to selection. The request
       stays queued. An offer that fails only an interval is held.
     - WITHDRAW_STALE

Each test must complete every request with the data of the last write
admitted before it, and the device model must report no interval violation.

Other findings
--------------

The findings below are not counterexamples of a stated rule, but the
specification and the tests need them.

#. Without the write age cap in the model, a write to bank 0 row 1 waited 48
   cycles while newer reads to row 0 closed its row twice, because its row
   was not kept open in read mode. The write age cap of the architecture
   bounds this and is in the model. A directed test should send one write
   followed by a stream of reads that miss on its bank and measure the write
   latency against the cap.
#. A row command offer is never held on an interval. Stage 2 sees the
   counters one cycle old and they only count down, so an offer is either
   legal, stale or held for one cycle behind a column command to its bank.
#. Stale row offers are frequent. When two entries of one bank need a row
   command, the second is picked and offered on the state from before the
   first issued, and is then withdrawn. Stage 1 also picks an ACT again in
   the cycle after the same entry's ACT issued, because it still sees the
   bank closed, and stage 2 then filters it. Both cost row-command slots but
   not correctness.
#. A check run on a copy of the column model with the RAW and WAR blocks
   removed also passed. With one candidate per bank, one column offer,
   oldest-first picks and the urgent rules, same-address order is kept even
   without those blocks. A second copy with all hazard blocks and urgent
   rules removed failed the read-data check after 729 states, so the check
   itself can fail. The hazard logic of the RTL therefore needs its own
   directed tests.
#. The rule that a head waiting for queue space keeps its DWRR turn is not
   modeled. The specification must state that a client stopped by training
   never holds the turn, or the maintenance port could wait for a turn that
   does not pass.
#. A 64-byte read can wait for two sequences of its VBA that were neither
   chosen nor running when it reached the head of its port: an older row
   of its own port on the same VBA, which it may not pass in reservation
   order, and an older row of another port that goes first in the order of
   the VBA (scenario 1). The two-per-VBA limit keeps this at two. The
   specification's statement that a read waits only for a sequence chosen
   or running on its VBA and for the aged row needs this qualified.
#. Runs made while the model was written, with HEAD_BLOCKS_CHOICE or
   TOKEN_YIELDS set false and training off, found no read-wait violation.
   With four reads per port, no VBA has enough rows to pass a waiting read
   a third time. These runs are not part of ``run.sh``. The rules stay in
   the model because a port streaming rows has no such limit, and the
   interface specification has neither, so the top-level tests of reads
   queued beside row streams check the bound instead.


Limits
======

The admission model leaves out the items listed below.

* Writes, WR_row, the write buffer and write data, and so the data check.
* DWRR weights, deficits, turns, the age cap and per-port reservations
  (replaced by a free choice among admissible heads), and every timing, so
  the cycle bounds of the specification (600 cycles for a read, the start
  bound of a row) are checked only by the top-level tests.
* More than one ID per port, more than four reads per port, more than two
  ports, and the maintenance port outside training.
* Refresh, the firewall, burst splitting beyond two pieces, the four RD_row
  entries of a pseudo-channel (two are modeled, one per port), and return
  space larger than two rows per pseudo-channel.
* Resets, and stalls of port 0. With one port that can stall, the rule that
  a row that cannot reserve goes only to a VBA without rows is kept in the
  model but is not needed there. It is needed when two ports stall with
  rows of one VBA, which would otherwise fill the VBA for good.

The column scheduler model leaves out the items listed below.

* tRAS, tRC, tRTP, tWR, tRTW, tWTR, tRRD, tFAW, bank groups and command
  phases. Only tRCD, tRP and tCCD are modeled.
* The row path and refresh as users of a bank, so the close rule is only
  exercised for another column request.
* Read-modify-write, ECC, write data timing, port reservations and the
  second pseudo-channel.
* More than four requests per run, more than three targets and queue sizes
  above three reads and two writes.
