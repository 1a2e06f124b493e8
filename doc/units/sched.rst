Command scheduler
=================

The command scheduler (``bsl_sched``) decides, once per controller cycle, which
DRAM commands a channel sends and in which DFI phase each one starts. It owns
the bank state of every rank, the page policy and the read/write grouping. It
turns the queue entries and the maintenance requests into candidates, picks the
highest-priority candidate that is legal, places it in its first legal phase,
and adds a second command in the phases that remain when one fits. The timing
unit supplies the legality masks and learns of the decisions in the same cycle.

There is one scheduler per channel. Its submodules are listed below.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bsl_sched``
     - grouping register, CA spill register, decision outputs, DFI pipeline,
       status, assertions
   * - ``bsl_sched_cand``
     - one candidate per queue entry, per maintenance source and per rank (page
       close)
   * - ``bsl_sched_pick``
     - priority order, first pick, second pick for every possible first,
       placement on the CA bus
   * - ``bsl_sched_entry``
     - per-entry row-hit flags, write progress, age, dependency chains, and
       the one-hot rank and bank of each entry and the pairs of entries on
       one bank, both kept from the admission
   * - ``bsl_sched_bank``
     - open row per bank, rank sleep state, page predictors and idle timers
   * - ``bsl_sched_land``
     - write data landing records and per-entry read holds
   * - ``bsl_sched_pkg``
     - candidate type and priority classes

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_cfg``
     - in
     - ``wr_high_wm``, ``wr_low_wm``, ``page_idle`` and ``age_limit`` are used
   * - ``i_q_valid``, ``i_q_entry``, ``i_q_dep``, ``i_q_older``
     - in
     - queue entries, dependency bits and age order, all registered in the queue
   * - ``i_new_valid``, ``i_new_idx``, ``i_new_entry``
     - in
     - entry admitted in this cycle, visible in ``i_q_valid`` from the next
   * - ``o_retire_valid``, ``o_retire_idx``
     - out
     - last column operation of an entry, in its decision cycle
   * - ``i_legal``
     - in
     - registered phase masks of the timing unit
   * - ``o_issue``
     - out
     - up to two DRAM commands decided in this cycle, with their phases
   * - ``o_issue_decode``
     - out
     - the same two commands decoded for the timing unit, chip selects clear
       in an empty slot
   * - ``i_wslot_ready``, ``i_inflight_full``, ``i_fwd_ready``
     - in
     - datapath readiness for WR and MWR, RD and MRR, and FWD
   * - ``o_dp_cmd``
     - out
     - the column operation of this cycle, if any
   * - ``i_hold_queue``
     - in
     - stops every queue command and page close
   * - ``i_audio_banks``
     - in
     - banks of audio that the real-time port has accepted and the queue
       not yet taken
   * - ``i_rank_awake``
     - in
     - ranks that take commands other than power-down and self-refresh exit
   * - ``i_maint_req``, ``o_maint_ack``
     - in, out
     - one request per maintenance source, acknowledged in its decision cycle
   * - ``o_status``
     - out
     - ``queue_empty``, ``audio_queued`` and ``banks_closed``, registered
   * - ``o_bank_ready``
     - out
     - per rank and bank, the bank is closed or a PRE to it is legal in this
       cycle, for the refresh unit's choice of target
   * - ``o_dfi_cmd``
     - out
     - decided commands in their phases, ``DECISION_TO_DFI`` cycles later

Bank state
----------

Each bank of each rank holds an open flag and the open row. Both are written at
the end of the cycle in which an ACT, PRE or PREA is decided, so the next cycle
sees them, and ``o_status.banks_closed`` shows them one cycle later. A rank is
marked asleep when PDE or SRE is decided and awake again when PDX or SRX is
decided. A rank takes queue and maintenance commands only while
``i_rank_awake`` is set and the rank is not marked asleep. The mark covers the
cycle between an entry command and the power unit's reaction.

Each candidate's effect on the bank state (the bank it opens, closes or
accesses, and the rank it closes or puts to sleep) is decoded before the
pick. Two commands that touch one bank, or one rank for PREA and the power
commands, are never decided in one cycle, so the decided candidates' effects
are ORed per bank and the row of each rank's ACT is a select by the pick.

Every entry has a registered row-match flag (its row equals the row stored for
its bank) and a registered hit flag (row match and bank open). An ACT decided
in a cycle sets both flags of every entry on that bank from a row comparison
made before the pick, and a PRE or PREA clears the hit flags. An entry admitted
in the same cycle gets its flags from the bank state as this cycle's decisions
leave it: its row is compared with every candidate's row and with the stored
row in parallel with the pick, and the decision only selects among those
results.

Candidates
----------

Each queue entry offers exactly one command, chosen from its bank state:

* ACT when its bank is closed.
* PRE when another row is open. A best-effort entry does this only when no
  older entry has a pending hit on the bank. A ``fwd`` entry has none, even
  on the open row, because it needs no bank. Audio entries and the entries
  an audio entry waits for ignore older hits.
* Its column operation when its row is open and it has no dependency bit set:
  RD of BL32 or BL16, WR of BL32 for a fully strobed 64-byte write, or per half
  a WR of BL16 or a MWR for other writes (half 0 first, with column bit 4 set
  for half 1). A ``fwd`` entry offers FWD, which needs no bank and no CA time.
  It carries the burst length and half of its read on ``o_dp_cmd``, because
  the datapath returns two or four beats from them.

A RD needs ``i_inflight_full`` low, a WR, MWR or FWD needs its write slot
ready, and a FWD also needs ``i_fwd_ready``. A RD or MRR also waits while a
FWD holds the return path, as described under forward return cycles.

Each maintenance source offers its request, or the precharge that the request
needs first. REFPB needs its bank closed, and REFAB, SRE, PDE, MRW, MRR,
ZQSTART and ZQLATCH need their ranks closed, so a PRE or a PREA is offered in
their place at the request's priority. ``o_maint_ack`` pulses only for the
request's own command. PDX and SRX are the only commands a sleeping rank takes.
A multi-rank MRW or SRX is legal only in phases that are legal for every
selected rank.

Each rank offers one page-close PRE, for the lowest bank that the page policy
wants closed.

Priority
--------

Candidates are ordered by class, then by age (queue entries, using
``i_q_older``), then by position (maintenance source index, then rank). The
classes, highest first:

.. list-table::
   :header-rows: 1

   * - class
     - candidates
   * - hold
     - ``MPRI_HOLD`` requests
   * - window
     - ``MPRI_WINDOW`` requests
   * - limit
     - ``MPRI_LIMIT`` requests
   * - audio
     - audio entries and every entry that an audio entry waits for, in either
       group
   * - exit
     - ``MPRI_EXIT`` requests
   * - drain
     - ``MPRI_DRAIN`` requests
   * - aged
     - best-effort entries older than ``age_limit`` cycles, and entries marked
       ``urgent`` by the arbiter from their admission, in either group
   * - hit
     - column operations of best-effort entries in the current group
   * - other
     - ACT of any best-effort entry, PRE of best-effort entries in the current
       group, page-close PRE
   * - postponed
     - ``MPRI_POSTPONED`` requests
   * - background
     - ``MPRI_BACKGROUND`` requests
   * - entry
     - ``MPRI_ENTRY`` requests

Selection within a class is first-ready, first-come: a candidate that is not
legal in this cycle never blocks a younger one that is.

A maintenance request above the aged class that needs a bank closed stops
best-effort commands to that bank, and one above the audio class stops audio
commands there too. Without this, column commands could keep pushing the
precharge out and a refresh at its limit would wait forever. A hit on a row
that the queue opened and that no column operation has used yet is stopped
only by a request above the limit class (``o_fresh`` of ``bsl_sched_bank``
marks such rows). A refresh may have been raised just after the ACT, and
where the debt crosses a threshold or the limit lead within each tRFCab it
would otherwise close the same rows unused every time, so that the queued
work never issued. Only one column operation per ACT gets past the request,
and the refresh unit's limit lead counts ``rcd`` for it. A request below
the other class offers its precharge only when no queued entry uses the bank
or rank, and a request below the audio class never closes a bank or rank that
holds a queued audio entry. Both waits are dropped while ``i_hold_queue`` is
set, because the queued work cannot drain then.

An aged best-effort entry whose row is not the open one stops the column
operations of younger best-effort entries to its bank until its PRE is
decided. Every hit's RD or WR pushes ``rtp`` or ``wr`` out again, and with
the reset-default set the next BL32 RD is legal 2 tCK before the PRE, so the
aged class alone never gets the PRE out while younger hits keep arriving.
Older hits, FWDs and audio entries are not stopped, so the bank drains and
the PRE becomes legal. The stop is built from the registered aged, hit and
open flags only, and an urgent entry sets it from its admission.

Audio rule
----------

These rules hold while an audio entry is in the queue:

* No best-effort column operation issues for an entry younger than the audio
  entry. Entries the audio entry waits for are older than it, so they are not
  held.
* The oldest audio entry on a bank owns it. Only the owner and the entries it
  waits for, directly or through a chain, issue commands to that bank. Page
  closes and maintenance precharges below the audio class leave it alone.
* No REFPB below ``MPRI_LIMIT`` is started on the audio entry's bank, and no
  REFAB, MRR, ZQSTART or ZQLATCH below ``MPRI_LIMIT`` on its rank.

The last rule also holds for every bank set in ``i_audio_banks``, and for
the rank of such a bank, so that it covers an audio request from its address
handshake on. A maintenance request that such a bank holds off closes no
bank and blocks no queue entry. While a switch holds admission, the audio in
the port cannot move, and a blocked payment refresh would otherwise keep
best-effort entries on its bank from draining.

Note that when two audio entries need different rows of one bank, the younger
waits for the older. Without the ownership rule the two could hold each other
up, because each would refuse the other's precharge.

Dependency chains are followed one step per cycle in a registered matrix. A
chain grows by at most one entry per admission, so a dependee is promoted at
most one cycle after the entry that needs it becomes visible.

Read/write grouping
-------------------

The channel is in a read group or a write group, and best-effort column
operations and precharges issue only in their own group. The group register
changes at the end of a cycle:

* In a read group it switches to writes when a write can issue and either the
  count of writes reaches ``wr_high_wm`` or no read can issue.
* In a write group it switches to reads when an audio read can issue, or when a
  read can issue and either the count of writes is at most ``wr_low_wm`` or no
  write can issue.

The write count covers only writes with no dependency bit set. An entry can
issue when its next command is not held by a dependency, the audio rule, a
maintenance request or a missing datapath resource. Timing is not part of
this, so a group is not ended by an entry waiting for a counter. FWD entries
belong to neither group.

Aged and urgent entries issue in either group, but a stream of in-group
column commands keeps renewing the turnaround that such an entry of the
other direction waits for. So when an aged or urgent entry of one direction
can issue and none of the other direction can, the group switches to its
direction at the end of the cycle (in a read group, only if a write can
issue at all). From the next cycle until that condition drops, the other
best-effort entries of the current group stand aside as if they were out
of group. This holds through an audio read that ends a write group, so audio
reads still issue in either group while the aged or urgent entry waits only
for them.

Forward return cycles
---------------------

The datapath sends a read beat on ``o_rret`` ahead of a FWD beat, so the
scheduler leaves a gap in the read data for every FWD. Two registers hold
this state:

.. list-table::
   :header-rows: 1

   * - register
     - meaning
   * - ``read_busy_r``
     - cycles after the current one in which the last RD or MRR still holds
       the data bus, in decision time (0 to 4)
   * - ``fwd_hold_r``
     - cycles, starting with the current one, in which no RD or MRR is decided

A RD or MRR decided at phase ``p`` sets ``read_busy_r`` to
``ceil((p + L - 4) / 4)``, where ``L`` is 8 tCK for BL16 (and MRR) and 16 tCK
for BL32. A FWD of ``N`` beats (2 for BL16, 4 for BL32) sets ``fwd_hold_r`` to
``N`` plus the larger of the cycles left in ``read_busy_r`` and in
``fwd_hold_r``. Both count down by one every cycle.

The next read's data therefore starts at least ``4N`` tCK after the end of
the read data before it, which leaves at least ``N`` cycles without a read
beat on ``o_rret``. These cycles come at least five cycles after the FWD is
decided, when its beats are already buffered. With the write data buffer's
read port free, the last beat of a FWD leaves within ``16 + ceil(rddata / 4)``
cycles of its decision, including the wait behind an earlier FWD.

A held read still counts as able to issue for read/write grouping, so a hold
never ends a read group. FWD candidates keep their class, so an audio FWD is
decided as before. An audio RD can wait behind the hold of an older FWD,
because only FWDs older than the audio entry are decided while it is queued.

Best-effort FWDs and reads take turns while both wait. A FWD decided while a
read is ready in every respect but the hold sets ``fwd_block_r``, and from
the next cycle no best-effort FWD is decided until a RD is decided or no
such read remains. A waiting read therefore waits for the return cycles of
FWDs already decided (at most ``fwd_hold_r`` cycles) and then gets its own.
FWDs of the audio class are not blocked. Because ``fwd_hold_r`` never
exceeds 27, the hold keeps such a read back for at most 28 cycles, unless
audio FWDs are decided meanwhile.

An MRR that is ready in every respect but the hold stops every FWD of a lower
class from the same cycle on. A limit-class MRR stops every FWD, and a
drain-class MRR stops the best-effort ones. The hold is then no longer
renewed, and it keeps the MRR back for at most the ``fwd_hold_r`` in force
when the MRR became ready (27 cycles).

From the cycle after a limit-class MRR is offered to its closed rank and not
decided, no RD, WR, MWR or FWD of a queue entry is decided until the MRR is,
so that the read slot, the return path and the read spacing of the other
rank come free for it (``mrr_wait_r``).

Write data landing
------------------

A RD must not reach the DRAM before the data of an earlier write to the same
bytes, and ``wtr`` may be shorter than ``wrdata`` plus the burst. When a
write retires at phase ``p``, ``bsl_sched_land`` counts
``floor((p + wrdata + N - 1) / 4)`` cycles (``N`` is 8 tCK for BL16 and 16 for
BL32, at most 20 cycles) in which no overlapping RD is decided. Reads that
had a dependency on the write take the count at once. A 64-byte write sent as
two BL16 commands is counted from the second, and the count covers both
halves, so a read of the first half also waits for the second half's data.
Such a read cannot be decided before the second command in any case, because
its dependency clears only there. The write's address is also kept in one of
ten records, and a read admitted in the retire cycle or during the count
takes what is left of it. Ten records are enough because two write column
commands are at least 8 tCK apart. A read held here counts as unable to
issue for grouping, as a read with a dependency does.

Only a one-bit mark per read follows the decision. In the retire cycle each
read that waits for the write is marked, and the count and the record are
written in the next cycle from the registered count, one less than above.
The mark holds the read in that cycle, and every count is at least one
cycle, so the reads are held in exactly the same cycles as if the count had
been written at once. A read admitted in the cycle after the retire
compares its address with the registered write as well as with the
records.

Page policy
-----------

Each bank has a two-bit predictor, reset to weakly open. It moves toward open
on a column operation to a row that already had one since its ACT, and on an
ACT that reopens the row the page policy closed last. It moves toward closed
on a precharge made for a queue entry that needs another row. A precharge
that a maintenance request sends ahead of its own command is not a conflict
and leaves the predictor alone, as does a page close. The events are
registered per bank in their decision cycle, and the predictor moves in the
next cycle, one cycle later than the bank state. After a column operation,
once no queued entry uses the bank, the bank is closed at once if the
predictor says closed, or after ``page_idle`` cycles without a column
operation if it says open. There is no auto-precharge.

Placement
---------

A candidate is ready when it is valid and at least one phase of its legality
mask is at or after the CA spill of the previous cycle. The first command is
the ready candidate that no other ready candidate beats, and it starts in its
first such phase.

A second command is picked in parallel for every candidate as if that
candidate were first. It must be legal in a phase whose CA slot is free, either
ending at or before the first command's start or starting at or after its end,
and it must not be linked to the first. Two commands are linked when both are
column operations, or when they share a rank and either share a bank, either
is a rank-wide command, both are ACT or REFPB, or both are PRE or PREA. Every
other pair has no constraint between them in either order, which is why the
legality masks of the start of the cycle hold for both.

A command occupies the CA bus for 2 tCK (PRE, PREA, REFAB, REFPB, SRE, SRX,
PDE, PDX) or 4 tCK (the others). The tCK that run past phase 3 are kept in a
two-bit spill register and block the first phases of the next cycle.

A command therefore starts in the first phase in which it is legal and the CA
bus is free, and a candidate that is legal and unblocked is decided in that
cycle.

Pipeline
--------

The decision loop closes in one cycle. Its path is:

1. Registered state (queue outputs, legality masks, bank state, entry flags,
   group, spill) builds the candidates, their classes and their ready bits.
2. The priority order is a pairwise matrix of class and age comparisons, made
   from registered values in parallel with step 1.
3. The first pick is a priority encoder over the 14 candidates
   (``QUEUE_DEPTH + NUM_MAINT + MAX_RANKS``).
4. The second pick for each possible first runs in parallel with the first
   pick, and the first pick only selects among them.
5. The winners' fields go to ``o_issue``, ``o_issue_decode``, ``o_dp_cmd``,
   ``o_retire_*`` and ``o_maint_ack``, and the state updates select among
   values prepared before the pick. No comparator or adder follows the pick.

Every candidate's command is decoded for the timing unit (``issue_decode_t``:
chip selects, one-hot bank, one-hot phase and burst length, and one bit per
command) before the pick, as a first command and as the second command for
every possible first. After the pick, both decoded slots are a select by the
first pick alone, and the timing unit starts from decoded loads.

An entry's rank and bank do not change while it is queued, so the scheduler
keeps them one-hot from the admission, and keeps which pairs of entries share
a bank. A candidate then selects its legality masks, open flag and
maintenance blocks with an AND-OR of registers and compares no banks.

The first pick selects about a hundred bits, so the longest paths through
the scheduler are fan-out after the pick, which synthesis buffers only in
its repair step.

The costs in cycles are:

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - admission to first decision for the entry
     - 1 (decided in the cycle after the admission cycle)
   * - decision to the timing unit and datapath
     - 0
   * - decision to DFI command outputs
     - 2 (``DECISION_TO_DFI``)
   * - ACT to a dependent command's next legality
     - the constraint itself, since the masks are updated for the next cycle
   * - group switch after its condition arises
     - 1
   * - promotion of an audio dependee, per chain step
     - 1

Reset
-----

A reset of the controller domain closes every bank in the scheduler's view,
clears the entry flags, the group (reads), the CA spill and the sleep marks,
fills the DFI pipeline with NOP and sets ``queue_empty`` and every
``banks_closed`` bit. An entry admitted in the first cycle after the reset can
be decided in the next cycle.

Assertions
----------

The assertions sit at the end of ``bsl_sched`` and ``bsl_sched_bank`` inside
``ifndef SYNTHESIS``.

.. list-table::
   :header-rows: 1

   * - assertion
     - property
   * - ``a_one_hot_first``, ``a_one_hot_second``, ``a_second_needs_first``
     - at most one first and one different second command, and no second
       without a first
   * - ``a_awake``
     - no command but PDX and SRX to a rank that is not awake
   * - ``a_bank_state``
     - ACT and REFPB only to a closed bank, RD, WR and MWR only to an open bank,
       REFAB, SRE, PDE, MRW and MRR only to a closed rank
   * - ``a_ca_after_spill``, ``a_ca_no_overlap``
     - no command inside the spill of the previous cycle, and no two commands
       overlapping on the CA bus
   * - ``a_one_column``
     - at most one column operation per cycle
   * - ``a_retire_ok``
     - retire only of a valid entry with no dependency bits
   * - ``a_no_ghost_rank``
     - no chip select above the build's rank count
   * - ``a_audio_younger``, ``a_audio_bank``
     - the audio rule for every entry
   * - ``a_predict_one_event``
     - at most one predictor event per bank and cycle (in ``bsl_sched_bank``)
   * - ``a_fwd_return``
     - no RD or MRR while ``fwd_hold_r`` is set
   * - ``a_fwd_hold_range``
     - ``fwd_hold_r`` stays low enough that the next FWD cannot wrap it
   * - ``a_record_landed``, ``a_hold_range``, ``a_held_read_waits``
     - a landing record is reused only after its count has run out, a count
       is at most 20 cycles, and no held read retires (in ``bsl_sched_land``)
   * - ``a_fwd_block``
     - no best-effort FWD while ``fwd_block_r`` is set
   * - ``a_mrr_wait``
     - no column operation of a queue entry while ``mrr_wait_r`` is set

The top-level testbench and the formal testbench also bind the checker
``bsl_sched_first_legal`` (``dv/formal/bsl_sched_bind.sv``) into every
scheduler. It reads the candidate vector ``cand`` and the CA spill register
``spill_r`` beside ``o_issue`` and ``o_dp_cmd``, so a change that moves the
pick away from ``cand`` and ``spill_r``, or registers the candidates before
it, must move the bind with it. What the checker asserts is given in the
test plan, under Formal proofs.

Known limits
------------

* A maintenance request below the other class that needs a busy bank or rank
  waits until no queued entry uses it. Under unbroken traffic on one rank,
  power-down entry, ZQ and MRR at background priority wait for a gap.
* An MRR below the hit class stops no FWD, so it can wait through a stream
  of FWDs until it escalates. A drain-class MRR can still wait through a
  stream of audio FWDs.
