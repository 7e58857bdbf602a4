.. ============================================================================
.. ordering_model.rst : Murphi models of admission and column scheduling
.. ============================================================================

###############
Ordering models
###############

.. sectnum::


Admission, return-space reservation, the row choice and the block order,
and the column scheduler pipeline, are checked with two Murphi models. The
models are run with Rumur. ``admission.m`` works at message level and covers
the admission of reads and writes from two AXI ports on both
pseudo-channels, the reservation of return space with the column-read
bypass and promotion, parked rows, the ownership of a VBA by the row path,
the order of the row choice, the block order of a 4 KB block, the aged-row
token, a stalled R channel, the training drain and the R order of each
port.
``col_sched.m`` works cycle by cycle and covers the column scheduler of one
pseudo-channel with its two selection stages, the command arbiter re-check
and the bank-state tracker. Both sit in ``dv/murphi`` and are run by
``dv/murphi/run.sh``, which ``make model`` calls. They are not part of CI.


Admission model
===============

Contents
--------

Two client ports send reads and writes to two pseudo-channels of two VBAs
each, two 4 KB blocks per VBA. Every request of a run is queued at its port
from the start, in one of ten fixed scenarios, and the model explores
every order of admission, choice, return of a choice, start, column issue,
data return and R transfer.
The elements of the model are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Element
     - Modeled as
   * - Client ports 0 and 1
     - Four requests each. A request is a RD_row, a 64-byte column read of
       one or two pieces of one burst, a 64-byte column write or a WR_row,
       with an AXI ID (0 or 1) and a block.
   * - Admission order
     - The reads of a port are queued per pseudo-channel in AR order and
       its writes in AW order, and the reads of one ID are admitted in AR
       order across both pseudo-channels. Any admissible head may be
       admitted in any step, which includes every order that DWRR and the
       age cap can give.
   * - Return space
     - Four slots per port and pseudo-channel (two RD_row). A column piece
       reserves one slot at admission and a RD_row two at its start, in
       each port's request order on each pseudo-channel. A column read
       whose ID has no older unstarted read may reserve ahead of its
       port's unstarted RD_rows while two slots stay for each of them.
       Slots are freed as R beats are sent.
   * - Column path
     - Two entries per pseudo-channel, shared by reads and writes. A column
       request is admitted only while no sequence is chosen or running on
       its VBA, the token is not on its VBA and the block order allows it.
       It issues at any later step, after the writes placed before it on
       its block and, for a write, after the reads placed before it (the
       column scheduler's hazard rules).
   * - Row path
     - Two RD_row and two WR_row entries per pseudo-channel and at most two
       chosen sequences per pseudo-channel, with no limit per VBA. A RD_row
       head is admitted while the port's free slots cover its unstarted
       rows, and one that would be parked only while no RD_row entry holds
       a parked row (the design's two of four entries, halved). A row can
       start when its port can reserve for it, no column request to its VBA
       is pending or waits at the head of its port on the row path, and the
       rows that it must follow in block order have started. The choice
       takes the token holder and the rows it must follow first, then the
       promoted rows and the rows they must follow, and otherwise any row
       that can start, which includes every order of the weighted round.
       A chosen row starts (ACT A) at a later step, and its choice may be
       returned before that, by refresh or by a column head of its VBA that
       is admitted as the arbiter saw the VBA before the choice. A returned
       row keeps its age and has not started. While a choice waits for its
       start no other row of its pseudo-channel is chosen, as the design's
       next-sequence slot holds one choice until its activates are granted.
       A started sequence runs to its last column as one step.
   * - Promotion
     - A column read that has reached the head of its port's queue while
       its ID has an older unstarted RD_row promotes the oldest such row and
       the unstarted rows of its port ahead of it on that pseudo-channel.
   * - Aged-row token
     - One per pseudo-channel. Time is not modeled, so the token may be
       taken at any step by the earliest admitted row that is not parked,
       and it stays free while a column head waits on that row's VBA. It is
       released when its row is chosen and dropped at train_start. It stops
       column admissions to its VBA, and writes to its block while a RD_row
       holds it.
   * - Block order
     - A write of a port to the block of its own queued RD_row, and a column
       request to the block of a queued WR_row, wait at admission. WR_rows
       of one block start in admission order, and a RD_row starts after
       every queued WR_row of its block.
   * - Data order
     - Each write takes its place among the writes of its block at
       admission. A 64-byte read is placed at admission and a RD_row at its
       last choice. A row sequence is done at its start, because the row
       path owns its VBA from the choice on and a column admission that
       meets the choice returns it.
   * - R channel
     - The oldest unfinished read of an ID sends its next beat when the
       beat's data is back. A column burst starts only once every piece is
       admitted, and a started burst keeps the channel to its end. A
       RD_row's beats are sent in one step.
   * - Stalled R channel
     - Port 1 may hold RREADY low from any step to the end of the run.
   * - Training
     - In scenario 2, one train_start at any step after port 1 has stalled.
       Client admission stops, no row is chosen, the token is dropped, the
       drain waits for started work only (column requests admitted and not
       issued, and chosen sequences), and one maintenance column request
       then goes to VBA 1 of PC0 under the client column rules.

The scenarios are listed below. Each names the requests of a port in
request order as kind, pseudo-channel and VBA, with the block, the ID and
the pieces of a column read where they are not 0, 0 and 1.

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
   * - 5
     - RD_row PC0 VBA 0, blocks 0, 1, 0 and 1
     - RD PC0 VBA 0 block 1, RD_row PC1 VBA 0, RD PC0 VBA 0, RD PC0 VBA 1
   * - 6
     - RD_row PC0 VBA 0, RD_row PC0 VBA 1 block 1, RD_row PC0 VBA 0 block
       1, RD_row PC0 VBA 1
     - RD_row PC0 VBA 1 (X), RD PC0 VBA 0 ID 1 (Z), RD_row PC0 VBA 1 block
       1 ID 1 (X2), RD PC0 VBA 0 block 1 ID 1 (Z2)
   * - 7
     - WR PC0 VBA 0, WR_row PC0 VBA 0, RD PC0 VBA 0, RD_row PC0 VBA 0
     - RD_row PC0 VBA 1, RD_row PC0 VBA 1 block 1, RD_row PC0 VBA 0 (X),
       RD PC1 VBA 1
   * - 8
     - RD_row PC0 VBA 0 (X), WR_row PC0 VBA 0 (W2), RD PC0 VBA 0, WR PC0
       VBA 0
     - WR_row PC0 VBA 0 (W), RD PC0 VBA 0, RD_row PC0 VBA 0, WR PC0 VBA 0
       block 1
   * - 9
     - RD_row PC0 VBA 0, RD PC0 VBA 0
     - WR PC0 VBA 0, WR_row PC0 VBA 0

Scenario 0 is the crossed case of the admission review: X, D1, D2 and Z
against Y, E1, E2 and Qr, with Z on the VBA of Y and Qr on the VBA of X.
Scenario 1 has port 0 alternate RD_row and 64-byte reads of one ID on one
VBA. Scenario 2 lets port 1 fill its PC0 return space with two rows and
queue a third on the VBA that port 0 reads later, and is the one with
training. Scenario 3 queues rows of both ports on the VBA of waiting 64-byte
reads. Scenario 4 lets both ports fill their PC0 return space with two rows
and queue a third there that cannot reserve. Scenario 5 is a one-VBA row
stream at a 64 KB stride against 64-byte reads of that VBA. Scenario 6 has
a light port send a RD_row and then 64-byte reads of another ID and of the
row's ID while the other port streams rows. Scenario 7 parks a RD_row of
port 1 on a block that port 0 then writes and reads. Scenario 8 puts both
ports' RD_rows, WR_rows and column requests on one block. Scenario 9 has
port 0 read a block by a RD_row and then a 64-byte read of the same ID
while port 1 writes the block, so a choice of the RD_row can be returned
by the other port's write or by refresh.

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
       unfinished requests, or training has not ended, is an error (Rumur
       stuck detection).
   * - Progress
     - From every state, a state in which every port with RREADY high has
       finished and training has ended must be reachable (liveness), so
       every row starts and every column request is admitted.
   * - One path per VBA
     - No VBA has a pending column request and a chosen sequence at once.
       The row choice, row start and column issue steps also assert it.
   * - Return space
     - Reservations never exceed the four slots of a port, and every
       returned beat has a reserved slot, so returning data never waits.
   * - Parked rows
     - A port holds at most one parked row per pseudo-channel.
   * - Row entry left
     - A pseudo-channel whose RD_row entries are all taken and that has no
       chosen RD_row holds a row that is not parked.
   * - Token
     - The token holder is an admitted, unchosen row of its
       pseudo-channel, and no row holds the token while training runs.
   * - Read wait
     - While a column head waits on the row path's ownership of its VBA, at
       most READ_ROW_WAITS (1) sequences are chosen on its VBA, counted from
       the last choice or token step at which it could have been admitted
       but for a full column queue.
   * - Read behind its rows
     - While a 64-byte read at the head of its port waits behind its port's
       unstarted RD_rows in the case of the read bound (behind a row of its
       ID whose port can reserve, or behind rows of other IDs with space
       for a bypass), no sequence of another port is chosen on its
       pseudo-channel other than the token holder, the promoted rows and
       the rows these must follow (BEHIND_ROW_WAITS, 0).
   * - Data order
     - Every read returns exactly the writes placed before it on its block,
       and every write is done in its place among the writes of its block.
       When a RD_row starts, no later 64-byte read of its port and ID on its
       block has been issued with fewer writes done, so a later read of an
       ID never returns older data than an earlier one.
   * - R order
     - Every R beat belongs to the oldest unfinished read of its ID, and a
       started burst is not interleaved.
   * - Bookkeeping
     - The counts kept beside the requests (reserved slots and column
       requests per VBA) agree with the requests.

The model has fifteen cover points (both ports full with a parked row,
the token stopping a column head, a column head waiting on ownership, the
token held free for such a head, a column request admitted over an
unchosen row of its VBA, the row queue full beside a parked row, a column
read reserved ahead of an unstarted row, a promoted row that can be chosen,
a row chosen beside an unchosen row of its VBA, a write done ahead of a
parked row of its block, a RD_row waiting for a WR_row of its block, a
burst with one piece admitted, training ended while port 1 stalls, two
chosen sequences on a pseudo-channel, and a 64-byte read waiting for a
chosen RD_row of its ID that has not started). Each must be reached for the
run to pass.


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

#. Writes carry no data and no write buffer. A write is offered for
   admission as if its data were buffered, and the data check counts the
   writes placed and done per block instead of comparing values. B, partial
   writes and read-modify-write are left out.
#. Two IDs only where they matter. Scenario 6 uses both IDs of port 1, and
   every other scenario uses ID 0, so AR order and ID order are the same
   there.
#. Time is not modeled. A row may take the token at any step, which covers
   every age setting. The model therefore shows that the rules are free of
   deadlock, keep the block order and bound a read's wait in sequences, not
   that the cycle bounds of the specification hold.
#. The weighted round and age are left free. After the token class and the
   promotion class any row that can start may be chosen, which includes
   every order of the round, so no result depends on the weights.
#. The read wait is counted from the last choice or token step at which the
   head could have been admitted but for a full column queue. The arbiter
   admits such a head within a few cycles, which the model's free order
   does not force, and the model's two column entries fill far sooner than
   the design's 64. Before that point the read waits on its own port (its R
   channel, its older reads or the queue), which no rule of the row path
   can shorten.
#. A column head that waits on the row path counts as pending for the
   choice of rows on its VBA and keeps the token free, and a head held by
   the ownership and the token at once counts too. Variant
   admission_no_token_yields passed until the last point was added, because
   the token holder's own choice then hid the head.
#. A started sequence is one step, and a RD_row's R beats are one step. Two
   started sequences may be on one VBA, which the design does not allow
   before the first one's banks close. Column slots held by a running
   sequence, tR2RS and the pipelining of activates only delay steps and are
   not modeled.
#. A column admission that meets a choice may return it at any step between
   the choice and the start, while the design allows it only in the cycle
   after the choice, and refresh may return a choice at any step before the
   start, so the model admits more orders than the design. With
   START_AT_ACT false the port sees a RD_row start at its choice, as the
   design did before, and variants admission_start_at_choice_clash and
   admission_start_at_choice_refresh, each with one cause of a return, stop
   on the data order check in scenario 9.
#. admission_three_entries starts a row in the step that chooses it and
   returns no choice (SPLIT_START, REFRESH_RETURNS and CLASH_RETURNS false),
   which keeps it within the five-minute limit. The steps between the
   choice and the start are covered by the two-entry run only.
#. train_start comes only in scenario 2 while port 1 stalls, where port 1
   holds a row that cannot reserve, to keep the run under five minutes.
#. Two RD_row entries per pseudo-channel, one per port as in the design's
   four entries for four ports, and one entry for parked rows, half of the
   design's two. Counterexample A9 needs a port to hold two unstarted rows
   beside the other port's row, so the model is also run with three
   entries (admission_three_entries).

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
``cc -O2 -mcx16 -lpthread``. MURPHI_THREADS sets the verifier threads (2
unless set), and a second argument (admission or col_sched) runs one model
and its variants only.

.. code-block:: sh

   dv/murphi/run.sh build/murphi

The admission rows below were measured by ``MURPHI_THREADS=2
dv/murphi/run.sh build/murphi admission`` on an eight-core machine with a
load average of 5 to 7, two verifier threads. The col_sched.m row is from
the earlier run of ``MURPHI_THREADS=1 make model``, because that model has
not changed since. The limit for each run is five minutes.

.. list-table::
   :header-rows: 1
   :widths: 24 12 16 16 12 20

   * - Model
     - Result
     - States
     - Rules fired
     - Time
     - Rumur deadlock mode
   * - admission.m
     - no error
     - 252,093
     - 1,123,256
     - 226 s
     - stuck
   * - admission.m, three RD_row entries, choice and start in one step
       (admission_three_entries)
     - no error
     - 205,796
     - 906,211
     - 197 s
     - stuck
   * - col_sched.m
     - no error
     - 2,020,001
     - 2,447,192
     - 72 s
     - off (age bound)

Both admission runs reach every cover point and prove the liveness
property. The three-entry run leaves out the cover of a 64-byte read
waiting for a chosen RD_row, which no state of it has. The admission run
uses about three quarters of its limit, and on a more loaded machine an
earlier run of the same model reached the limit. The column scheduler
model is unchanged and reaches every cover point. Each variant of section
5 removes one rule or sets it back as the plan first stated it, and must
stop on its counterexample. The admission variants all stopped as expected
in the same run, as listed below. With two verifier threads the states
explored before a stop vary from run to run.

.. list-table::
   :header-rows: 1
   :widths: 40 36 12 12

   * - Variant
     - Stopped on
     - States
     - Time
   * - admission_plan
     - deadlock
     - 20,527
     - 12 s
   * - admission_no_stuck_row_passed
     - deadlock
     - 668
     - 0 s
   * - admission_no_token_needs_space
     - deadlock
     - 29,028
     - 16 s
   * - admission_no_park_leaves_entry
     - row entry check
     - 3,287
     - 1 s
   * - admission_no_head_pending
     - read wait check
     - 406
     - 0 s
   * - admission_no_token_yields
     - read wait check
     - 1,083
     - 0 s
   * - admission_no_bypass
     - read-behind check
     - 12
     - 0 s
   * - admission_no_promotion
     - read-behind check
     - 279
     - 0 s
   * - admission_same_id_promotion_only
     - read-behind check
     - 298
     - 0 s
   * - admission_writes_wait_for_rows
     - deadlock
     - 22,339
     - 9 s
   * - admission_own_row_write_at_choice
     - deadlock
     - 288
     - 0 s
   * - admission_token_in_training
     - deadlock
     - 59
     - 1 s
   * - admission_no_row_block_order
     - data order check
     - 23
     - 0 s
   * - admission_no_column_block_order
     - deadlock
     - 1,012
     - 0 s
   * - admission_start_at_choice_clash
     - data order check
     - 158
     - 0 s
   * - admission_start_at_choice_refresh
     - data order check
     - 188
     - 0 s

The two block order variants drop the block order of the row choice and
the hold of column requests behind a queued WR_row of their block. They are not
counterexamples of a rule that the plan left open, and are run to show that
the data order check and the deadlock check catch a lost block order. In
the first, a RD_row chosen ahead of the other port's WR_row of its block
stops the run on the data order check.

``col_sched_no_close_by_mode`` and ``col_sched_no_urgent_reads`` stopped
on the age bound after 2,465,380 states in 89 s and 2,999,687 states in
98 s. ``col_sched_no_withdraw_stale`` gave no result within the 300 s limit
(10.3 million states explored, 394,000 queued), as in the run before, so
``make model`` failed (1,483 s in all). With one thread the verifier
explores breadth first, so a variant's states before its stop are the same
from run to run. ``run.sh`` reports the variants as expected
counterexamples and fails if any of them passes or gives no result.


Counterexamples and rules
=========================

Each counterexample below comes from a model run on a rule as the
architecture stated it, or with a rule left out that the architecture leaves
open. The rule it led to is the default in the model, and a constant of the
model restores the earlier rule or drops the new one. These variants are
planted rule removals, kept to show that the checks can fail, and each must
keep failing. Each counterexample becomes a directed top-level test with the
stimulus given.

Admission
---------

The counterexamples of the admission model are listed below. The run named
in the last column sets the constants false and, where given, explores one
scenario only, with the stall or training left out when the counterexample
does not need them. A2 also widens the read-behind check (BEHIND_ROW_WAITS
8), because strict admission order on a VBA otherwise stops the run on that
check first. A11 widens it too, because a RD_row that the port's own
WR_row must follow can then be chosen while a 64-byte read waits behind a
promoted row. A9 runs with three RD_row entries, and A1 runs without
returned choices.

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
     - Scenario 3, rows of one VBA in admission order. Port 1 has a 64-byte
       read and one RD_row of VBA 0 back in its PC0 space and a second
       RD_row of VBA 0 admitted. Port 0 admits a RD_row of VBA 0, and port 1
       holds RREADY low. Port 1's row can never reserve, and port 0's row
       waits behind it for good.
     - Rows of one VBA are chosen by the weighted order. Admission order
       binds only rows of one block with a WR_row among them.
     - STUCK_ROW_PASSED (admission_no_stuck_row_passed)
   * - A3
     - Scenario 2. Port 1 fills its PC0 space with two RD_row of VBA 1 and
       then admits a RD_row of VBA 0, which is parked. It takes the aged-row
       token, and port 1 holds RREADY low. Port 0's 64-byte read of VBA 0 is
       then stopped by the token for good.
     - A parked row neither takes nor keeps the token, and its age counts
       only while its port can reserve for it (finding 22).
     - TOKEN_NEEDS_SPACE (admission_no_token_needs_space)
   * - A4
     - Scenario 4. Both ports have two RD_row of PC0 chosen whose data is
       back and not yet sent, and each admits a third RD_row on PC0, which
       is parked. The two parked rows take both entries, so no row that
       could start is admitted until a port sends its data.
     - A row head that would be parked is admitted only while fewer than
       two of the four RD_row entries (one of two in the model) hold parked
       rows.
     - PARK_LEAVES_ENTRY (admission_no_park_leaves_entry), stops on the
       row entry check
   * - A5
     - Scenario 5. Port 0 streams RD_row down VBA 0 of PC0. Port 1's
       64-byte read of VBA 0 waits while the row path owns the VBA, is not
       pending, and port 0's next rows are chosen one after another as
       their data leaves, so several sequences pass it.
     - A column head that waits only on the row path's ownership of its VBA
       counts as pending (finding 20).
     - HEAD_BLOCKS_CHOICE (admission_no_head_pending), stops on the read
       wait check
   * - A6
     - Scenario 5. Port 0's next row takes the aged-row token while port
       1's read waits on the VBA, is chosen over it as the holder, and the
       row after it does the same.
     - The token is not given while a column head waits on the VBA of the
       row next in turn, and stays free until the head is admitted.
     - TOKEN_YIELDS (admission_no_token_yields), stops on the read wait
       check
   * - A7
     - Scenario 6. Z (ID 1) waits behind X (ID 0) in port 1's reservation
       order, and port 0's rows are chosen ahead of X.
     - A column read whose ID has no older unstarted read reserves ahead of
       its port's unstarted rows while 64 slots stay for each (finding 21).
     - BYPASS (admission_no_bypass), stops on the read-behind check
   * - A8
     - Scenario 6. Z2 waits behind X2 of its own ID, and port 0's rows are
       chosen ahead of X2.
     - A column read behind an unstarted row of its own ID promotes that
       row to just after the token holder (finding 21).
     - PROMOTE (admission_no_promotion), stops on the read-behind check
   * - A9
     - Scenario 6 with three RD_row entries. Z bypasses X, X2 is admitted,
       and Z2 promotes X2. X2 cannot reserve before X in port 1's request
       order, X is not promoted because it has another ID, and port 0's row
       is chosen ahead of X while Z2 waits.
     - A promotion covers the unstarted rows of the port ahead of the
       promoted row on its pseudo-channel.
     - PROMOTE_OLDER (admission_same_id_promotion_only), stops on the
       read-behind check
   * - A10
     - Scenario 7, with every write held at admission behind a queued
       RD_row of its block. Port 1 parks X on block 0 of VBA 0 and holds
       RREADY low. Port 0's column write to that block waits at admission
       for good, and its later requests with it.
     - An unchosen RD_row takes its place against other ports' requests
       when it is chosen, so their writes to its block are admitted and
       done first (finding 23).
     - OTHER_WRITES_FIRST (admission_writes_wait_for_rows)
   * - A11
     - Scenario 8, with a port's own WR_row to the block of its queued
       RD_row admitted and ordered after that row at its choice. Port 0
       admits X and then W2 on one block, and port 1 admits W. X follows W,
       another port's write, W follows the older W2, and W2 follows X.
       Nothing starts.
     - A write of a port to the block of its own queued RD_row, WR_row
       included, waits at admission until the row's last column.
     - OWN_WRITES_WAIT (admission_own_row_write_at_choice)
   * - A12
     - Scenario 2. Port 1's second RD_row of VBA 1 holds the token when
       train_start comes. No row is chosen while training runs, and the
       token stops the maintenance request to VBA 1, so training never
       ends.
     - The token is dropped at train_start and not given while training
       runs.
     - TRAIN_DROPS_TOKEN (admission_token_in_training)
   * - A13
     - Scenario 9, with the port seeing a RD_row start at its choice. Port
       0's RD_row X is chosen and its choice is returned, by a column
       admission to its VBA or by refresh. X counts as started for its
       port, so port 0's 64-byte read of X's ID is admitted and issued
       first. Port 1's write to the block is done after it, and X, chosen
       again, returns that write while the later read does not.
     - A RD_row starts at the issue of its ACT A, after which its choice is
       not returned (verification finding 22).
     - START_AT_ACT with REFRESH_RETURNS (admission_start_at_choice_clash)
       or with CLASH_RETURNS (admission_start_at_choice_refresh), stops on
       the data order check

A1 is the deadlock that the admission review found. A2, A3 and A10 need a
stalled R channel, and are ways in which a master that holds RREADY low
stops another port. A4 keeps rows that could start out of the row queue.
A5 to A9 bound the wait of a 64-byte read, and A11 and A12 are deadlocks of
rules that the architecture leaves open (the order of a port's own WR_row
against its queued RD_row, and the token during training). A13 is a data
order fault of the design, in which a returned choice of a RD_row had
already been reported to its port. The interface
specification adopts every rule of this table. The top-level tests are as
follows. Those of A1 to A3 are in the suite, and the others are planned.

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

A4 test (planned, ``row_adm_park_entries``).
  Ports 0 and 1 each fill their PC0 return space with two RD_row and hold
  RREADY low, then each issues a third RD_row to PC0. Port 2 then streams
  RD_row to PC0. Port 2's rows must start within the start bound while
  ports 0 and 1 stall.

A5 test (planned, the one-VBA row stream test of finding 20).
  Port 1 streams RD_row at a 64 KB stride, so every row lands on VBA 3 of
  PC0. Port 3 issues a 64-byte read to VBA 3 every 300 cycles, and the
  drift tracker probes VBA 7 while port 2 streams there the same way. Each
  read must have its R beat within 600 cycles of ARVALID, and each probe
  must be admitted within its bound.

A6 test (planned, ``row_token_stream_read``).
  As A5 with ROW_AGE written 0, so that each of port 1's rows can take the
  token as soon as it is admitted. Each of port 3's reads must have its R
  beat within 600 cycles of ARVALID.

A7 and A8 test (planned, the test of finding 21).
  Port 3 at weight 2 issues RD_row X and then a 64-byte read of another ID
  to PC0, and later RD_row X2 and a 64-byte read of X2's ID, while ports 0
  to 2 stream RD_row at 8/4/2. Each read must have its R beat within 600
  cycles of ARVALID, and each row must start within the start bound.

A9 test (planned, ``row_promote_order``).
  Port 3 at weight 2 issues RD_row X (ARID 0), a 64-byte read Z (ARID 1),
  RD_row X2 (ARID 1) and a 64-byte read Z2 (ARID 1), all to PC0, while
  ports 0 to 2 stream RD_row at 8/4/2. Z and Z2 must each have their R
  beat within 600 cycles of ARVALID, and the data must match the reference
  model. The specification's sum for Z2 is 621 cycles, so the test reports
  Z2's wait and is expected to fail where it exceeds 600.

A10 test (planned, the stalled-R test of finding 23).
  Port 1 fills its PC0 return space, issues RD_row X to block K and holds
  RREADY low. Port 2 then issues a 64-byte write and a WR_row to K and a
  64-byte read of K. Each must complete while port 1 stalls, and X's data,
  sent once RREADY returns, must be K's contents after both writes.

A11 test (planned, ``row_own_write_block``).
  Port 0 issues RD_row X to block K of PC0 and then WR_row W2 to K, and
  port 1 issues WR_row W to K right after W2's AW. All must complete within
  the cycle watchdog. X must return K with every write admitted before its
  choice, and K must read back as W2's data at the end.

A12 test (planned, ``train_token_vba7``).
  With ROW_AGE written 0, port 1 keeps 64-byte reads to VBA 7 of PC0 pending
  while port 0 issues a RD_row there, which takes the token, and
  train_start is written. Training must finish within its stated time, and
  the row must complete after it with its data.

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
#. The first run with promotion stopped on the read-behind check in
   scenario 8. The promoted RD_row had to follow the other port's WR_row
   of its block, and that WR_row was chosen only in the weighted round.
   The rows that a promoted row must follow now go with it, as those of the
   token holder do, and the interface specification states it. A planned
   top-level test (``row_promote_block``) issues a 64-byte read behind a
   RD_row of its ID on a weight-2 port while another port's WR_row to the
   row's block is queued and ports 0 to 2 stream rows, with the read
   against 600 cycles.
#. The rule of A9 makes a read behind two row reads of its port wait for
   both. The interface specification's sum for that case is 621 cycles,
   above the 600-cycle target, and it says so.
#. The model does not count cycles, so the four-deep sums of the
   interface specification (702 cycles for the fourth read with a refresh
   batch in the wait) are not checked here.

Limits
======

The admission model leaves out the items listed below.

* Write data, the write buffer, B, partial writes and read-modify-write, so
  the data check counts writes per block rather than comparing values.
* DWRR weights, deficits, turns, the weighted round of the row choice, the
  age cap and per-port reservations (replaced by a free choice), and every
  timing, so the cycle bounds of the specification (the 64-byte read bound
  and its four-deep and same-ID sums, the row start bound S) are checked
  only by the top-level tests.
* More than two IDs, more than four requests per port, more than two
  ports, the maintenance port outside training, and drift probes, so the
  drift-probe case of finding 20 is left to its top-level test.
* Refresh, the firewall, burst splitting beyond two pieces, more than two
  RD_row entries per pseudo-channel (three in admission_three_entries) and
  return space larger than two rows per pseudo-channel.
* Resets, and stalls of port 0.

The column scheduler model leaves out the items listed below.

* tRAS, tRC, tRTP, tWR, tRTW, tWTR, tRRD, tFAW, bank groups and command
  phases. Only tRCD, tRP and tCCD are modeled.
* The row path and refresh as users of a bank, so the close rule is only
  exercised for another column request.
* Read-modify-write, ECC, write data timing, port reservations and the
  second pseudo-channel.
* More than four requests per run, more than three targets and queue sizes
  above three reads and two writes.
