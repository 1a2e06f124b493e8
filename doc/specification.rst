Bislig-LPDDR specification
==========================

This is the design specification of the controller: the units, what passes
between them, the timing rules that every command obeys and the ordering
rules that every request obeys. What is seen at the top-level ports and
registers is in the interface specification, which repeats the rules that a
user or a verifier needs.

Units and clocking
------------------

Every unit runs on the controller clock, except the Gray tick counter of the
reference-time crossing, which runs on the 24.576 MHz reference clock. Each
controller cycle carries four DRAM clocks (tCK), one per DFI phase. A tCK
index counts DRAM clocks from reset, so phase ``p`` of controller cycle ``t``
is tCK index ``4t + p``.

A 64-byte access is one BL32 burst and a 32-byte access is one BL16 burst.
Inside a 64-byte block, the 128-bit beat with index ``b`` holds bytes
``16b`` to ``16b + 15``, so a 32-byte piece at an odd 32-byte address uses
beats 2 and 3.

Request path
------------

Port to arbiter
~~~~~~~~~~~~~~~

Each port presents one head piece per channel (``o_piece_valid``,
``o_piece``), driven from registers. The channel's arbiter takes a head with
``i_piece_take`` in the same cycle, and the port presents its next piece, if
any, from the following cycle.

* ``addr`` is the byte address of the piece divided by 32. A 64-byte piece
  (``len64``) is 64-byte aligned.
* ``rslot`` is the slot of the port's read buffer for that channel that the
  piece's data returns to. The port allocates it when it makes the piece.
* ``half_full`` (writes only) has bit ``h`` set when every strobe of the
  32-byte half ``h`` of the 64-byte block is set. A half that the piece does
  not cover reads 0.
* ``audio`` is set on pieces of the real-time port only.

A write piece is presented only when all of its data is in the port's write
buffer. After a write is taken in cycle ``t``, the port drives its beats on
``o_wbeat`` in cycles ``t+1`` to ``t+N``, back to back, in address order,
where ``N`` is 4 for a 64-byte piece and 2 for a 32-byte piece (the two beats
of its half). A port streams one write at a time, so it presents a write head
on at most one channel at once. It may present the next write head in the
cycle of the previous stream's last beat.

Arbiter
~~~~~~~

The arbiter of a channel takes at most one piece per cycle and admits it to
the queue in the next cycle (``o_admit_valid``). It keeps these rules:

* A best-effort piece is taken only while the queue has more free entries
  than ``rt_reserved``, counting the admission in flight. An audio piece
  needs one free entry.
* While ``i_audio_pending`` is set (the real-time port has accepted audio
  pieces for this channel that are not yet taken), no best-effort piece is
  taken.
* A write is taken only while the write data buffer offers a free slot
  (``i_wdb_free_valid``) and no write stream is in progress on the channel.
  ``o_wdb_alloc`` pulses in the take cycle and the slot travels in
  ``o_admit.wslot``. Each beat is written to the buffer through
  ``o_wdb_write`` at most one cycle after the port drives it.
* ``o_rt_space`` is the number of free queue entries less the admission in
  flight, registered. The real-time port subtracts the pieces that it has
  accepted and not yet presented.
* Nothing is taken while ``i_hold_admit`` is set, and no best-effort head
  while ``i_hold_best_effort`` is set.

Queue
~~~~~

An admission in cycle ``t`` is decoded, compared with the valid entries and
reported on ``o_new_*`` in the same cycle. The entry is visible on
``o_valid`` and ``o_entry`` from cycle ``t+1``. ``o_free_count`` and
``o_audio_count`` are registered and do not include the admission of the
current cycle.

``o_older[i][j]`` is set when entry ``j`` is older than entry ``i``.
``o_dep[i][j]`` is set when entry ``i`` must not issue a column command until
entry ``j`` has retired. A new entry depends on every valid older entry that
overlaps it in at least one 32-byte half, except a read on an older read.
A read takes no dependency and is marked ``fwd`` when the newest older entry
that overlaps each of its halves is one write entry that covers all of its
halves with ``half_full`` set. It then carries that write's ``wslot``.

``i_retire_valid`` marks the last column command of an entry (or its FWD).
The entry is freed, and every dependency bit on it is cleared, at the end of
that cycle. An admission in the same cycle records no dependency on the
retiring entry.

These rules were model-checked before the RTL was written, and the models
fixed the following points. The retiring entry is left out of the whole
admission compare, for forwarding as well as for dependencies. A new entry
takes the lowest entry that is free at the start of the cycle, so the
retiring entry is not reused in its own cycle. A read whose newest
overlapping entry is a read is not forwarded. A forwarded read may be
decided after its write has retired, so ``i_wslot_ready`` stays set until
the slot is freed. Dependencies clear at the decision of a column command,
which is safe only because commands reach the DRAM in decision order.

Write data reaches the DRAM ``wrdata`` tCK after its command and takes the
length of its burst, and ``wtr`` may be shorter than that. A RD that
overlaps a write whose last column command has been decided is therefore
held until that write's data has landed. For a write whose last column
command is decided in cycle ``t`` at phase ``p``, such a RD is decided no
earlier than cycle
``t + 1 + floor((p + wrdata + N - 1) / 4)``, where ``N`` is 8 for BL16 and
16 for BL32, so it reaches the DFI in a later cycle than the last write
data phase. The hold applies to reads that depended on the write and to
reads admitted in its retire cycle or after it. It is not a constraint of
the timing unit and does not delay reads of other addresses. A read of either half of
a 64-byte write sent as two BL16 commands is counted from the second
command.

Address decode
~~~~~~~~~~~~~~

The column bits above the 32-byte offset are ``col[9:4]``. The lowest
``col_low_bits`` of them sit at byte-address bit 5 upward and the rest at
``col_high_pos`` upward. Channel (one bit, two-channel build), bank (three
bits), rank (one bit, two-rank build) and row (15, 16 or 17 bits for 4, 8 and
16 Gb) sit at their programmed positions. With ``bank_hash`` set, the bank is
the bank field XOR the row's three low bits. The capacity is
``2 ** (5 + 6 + 3 + row bits + rank bits + channel bits)`` bytes, and any
byte at or above it is outside the map. Every position is a byte-address bit
number. ``col_low_bits`` must be at least 1, so that both halves of a 64-byte
piece sit in one BL32 burst.

The address map is a setting that changes only while the queue is empty.
The queue therefore decodes through registered forms of it (one bit select
per field bit), which follow the map register one cycle later and cost no
behaviour. The channel decodes rank, bank and row of each piece a second
time in the cycle in which the arbiter takes it, and the scheduler takes
these registered copies in the admission cycle, so that no decode lies
before the pick. The map must therefore not change in the two cycles before
an admission, or the piece would be decoded with the old map.

Command issue
-------------

Timing constraints
~~~~~~~~~~~~~~~~~~

Every constraint is a minimum distance in tCK between the start of one
command and the start of a later one. A value marked (+BL) is programmed for
a BL16 first command, and 8 tCK are added when the first command is BL32
(a MRR counts as BL16). Every field is encodable from 4 to its largest value.

.. list-table::
   :header-rows: 1

   * - field
     - from
     - to
     - scope
   * - ``rcd``
     - ACT
     - RD, WR, MWR
     - same bank
   * - ``ras``
     - ACT
     - PRE, PREA
     - same bank
   * - ``rc``
     - ACT
     - ACT
     - same bank
   * - ``rppb``
     - PRE
     - ACT, REFPB, REFAB, SRE, PDE
     - same bank (REFAB, SRE, PDE: any bank of the rank)
   * - ``rpab``
     - PREA
     - ACT, REFPB, REFAB, SRE, PDE
     - rank
   * - ``rtp`` (+BL)
     - RD
     - PRE, PREA
     - same bank
   * - ``wr`` (+BL)
     - WR, MWR
     - PRE, PREA
     - same bank
   * - ``ccdmw`` (+BL)
     - WR, MWR
     - MWR
     - same bank
   * - ``rrd``
     - ACT, REFPB
     - ACT, REFPB
     - other bank of the rank
   * - ``faw``
     - fourth-last ACT or REFPB
     - ACT, REFPB
     - rank (REFPB counts as an ACT)
   * - ``ppd``
     - PRE, PREA
     - PRE, PREA
     - rank
   * - ``rfcpb``
     - REFPB
     - ACT, REFPB
     - same bank
   * - ``pbr2pbr``
     - REFPB
     - REFPB of another bank
     - rank
   * - ``rfcab``
     - REFAB
     - any command
     - rank
   * - ``ccd`` (+BL)
     - RD, MRR
     - RD, MRR
     - same rank
   * - ``ccd`` (+BL)
     - WR, MWR
     - WR, MWR
     - same rank
   * - ``rtw`` (+BL)
     - RD, MRR
     - WR, MWR
     - same rank
   * - ``wtr`` (+BL)
     - WR, MWR
     - RD, MRR
     - same rank
   * - ``rd_rd_rank`` (+BL)
     - RD, MRR
     - RD, MRR
     - other rank
   * - ``wr_wr_rank`` (+BL)
     - WR, MWR
     - WR, MWR
     - other rank
   * - ``rd_wr_rank`` (+BL)
     - RD, MRR
     - WR, MWR
     - other rank
   * - ``wr_rd_rank`` (+BL)
     - WR, MWR
     - RD, MRR
     - other rank
   * - ``xp``
     - PDX
     - any command
     - rank
   * - ``cke``
     - PDE
     - PDX
     - rank
   * - ``sr``
     - SRE
     - SRX
     - rank
   * - ``xsr``
     - SRX
     - any command
     - rank
   * - ``mrw``
     - MRW
     - MRW
     - rank
   * - ``mrd``
     - MRW
     - any command but MRW
     - rank
   * - ``mrr``
     - MRR
     - any command but RD, MRR
     - rank
   * - ``zqcal``
     - ZQSTART
     - ZQLATCH
     - rank
   * - ``zqlat``
     - ZQLATCH
     - any command
     - rank

A command also needs the CA bus: it starts only after the previous command's
CA occupancy (2 tCK for PRE, PREA, REFAB, REFPB, SRE, SRX, PDE and PDX, 4 tCK
for the others) has ended. A command sent to several ranks at once (MRW,
SRX and the PDX of power-up with more than one chip select) is checked
against each of them.

Two column commands in the same direction are also held a whole burst apart
on the data bus: 8 tCK after a BL16 command and 16 after a BL32 command. A
``ccd``, ``rd_rd_rank`` or ``wr_wr_rank`` value below 8 therefore acts as 8.

``wrdata`` and ``rddata`` are not constraints but PHY latencies. Write data
starts ``wrdata`` tCK after its WR or MWR, and read data arrives ``rddata``
tCK after its RD or MRR.

Legality
~~~~~~~~

The timing unit keeps one counter per constraint and scope, in tCK remaining
until the dependent command is legal. At each cycle a counter falls by 4, and
a command issued at phase ``p`` with constraint ``T`` loads it with
``max(remaining - 4, p + T - 4)``. ``o_legal`` is registered: bit ``q`` of a
mask is set when every counter that applies to that command and scope is at
most ``q`` in the current cycle. It covers the constraint table and nothing
else. Bank state, CA occupancy and power state are the scheduler's.

``i_issue`` carries the commands decided in the current cycle, at most two,
with their phases. Their effect is in ``o_legal`` from the next cycle.
Because every constraint is at least 4 tCK, a command never becomes legal in
the cycle of the command it depends on, and the second command of a cycle is
never one that the first constrains.

Scheduler to datapath
~~~~~~~~~~~~~~~~~~~~~

A command decided in cycle ``t`` at phase ``p`` appears on the DFI command
outputs in cycle ``t + DECISION_TO_DFI``, phase ``p``. At most one column
operation (RD, WR, MWR, MRR or FWD) is decided per cycle and handed to the
datapath on ``o_dp_cmd`` in the decision cycle. A 64-byte write with every
strobe set goes out as one WR of BL32. Otherwise each half that the entry
covers goes out as a WR of BL16 if ``half_full`` is set for it and as a MWR
if not. ``col`` of a BL16 command on half ``h`` of a 64-byte entry is the
entry's column plus ``16h``.

A RD or MRR is decided only while ``i_inflight_full`` is low. A WR, MWR or
FWD is decided only when its ``wslot`` is ready (``i_wslot_ready``). A FWD is
decided only while ``i_fwd_ready`` is set.

A best-effort entry is aged once it has waited AGE_LIMIT cycles, or from its
admission when the arbiter marks it urgent. An aged entry ranks above
best-effort row hits in either read/write group. While an aged best-effort
entry needs its bank closed, no column operation of a younger best-effort
entry is decided on that bank, so the older hits drain and its PRE becomes
legal. Audio entries keep their own order.

Read beats go ahead of FWD beats on ``o_rret``, so the scheduler keeps
return cycles free for every FWD. A FWD of ``N`` beats (2 for BL16, 4 for
BL32) holds every RD and MRR decision for ``N`` cycles after the last cycle
in which earlier RD or MRR data holds the data bus (in decision time, phase
``p`` plus 8 tCK for BL16 or 16 tCK for BL32), or after the hold of an
earlier FWD, whichever ends later. The data of the next read then starts at
least ``4N`` tCK after the end of the read data before it. While the write data
buffer's read port is free, the last beat of a FWD leaves on ``o_rret``
within ``16 + ceil(rddata / 4)`` cycles of its decision. FWD decisions keep
their priority.

The hold never exceeds 27 cycles, and a waiting RD or MRR keeps it from
being renewed without bound. Once a RD is ready in every respect but the
hold, at most one more best-effort FWD is decided before it, so the hold
keeps it back for at most 28 cycles, unless audio FWDs are decided
meanwhile. An MRR that is ready in every respect but the hold stops every
FWD of a lower class at once (every FWD for a limit-class MRR, the
best-effort ones for a drain-class MRR), so the hold keeps it back for at
most 27 cycles. Both commands still take their place in the pick by class.

Datapath
~~~~~~~~

The write data buffer holds sixteen 64-byte slots with byte strobes. The
datapath frees a slot once its last column command's data has gone to the
DFI and every FWD from it has completed. It counts the FWD reads that refer
to a slot as they are admitted (``i_new_entry.fwd``).

Read data is captured by ``i_dfi_rddata_valid`` in the order of the RD and
MRR commands, realigned to 128-bit beats and returned on ``o_rret``, one beat
per cycle. FWD beats use the same return path. MRR data goes to ``o_mrr``.

The datapath reports what is in flight, from registers:

* ``o_inflight_empty``, no RD or MRR is waiting for its data and no FWD beat
  is reserved,
* ``o_wdata_empty``, no write data phase is due after the current cycle,
  because every WR and MWR decided has its last data phase on the DFI
  outputs in this cycle or an earlier one,
* ``o_rank_busy``, per rank, a RD or MRR to the rank is waiting for its data
  or a WR or MWR to it has data left to send. A FWD counts for no rank.

The channel passes the first two with ``o_wdb_empty`` in its status
(``chan_status_t``) and gives ``o_rank_busy`` to its power unit.

Maintenance
-----------

Four units keep the DRAM alive and change its state: ``bsl_refresh`` and
``bsl_power`` in every channel, and ``bsl_freq`` and ``bsl_init`` once for
the controller. Their own pages in ``doc/units`` give their internals. This
section gives what passes between them and the rest of the channel.

Requests and classes
~~~~~~~~~~~~~~~~~~~~

Each unit requests commands through ``i_maint_req`` of the scheduler, one
request per source and channel (``MAINT_REFRESH``, ``MAINT_POWER``,
``MAINT_FREQ`` and ``MAINT_INIT``). A request is held until ``o_maint_ack``
pulses in its decision cycle. A source may replace a request that has not
been acknowledged by one of a higher class. The scheduler first closes what
the request needs (the bank for REFPB, the rank for REFAB, SRE, PDE, MRW,
MRR and ZQ) and acknowledges only the requested command, never the closing
PRE or PREA. MRW and SRX with several chip selects go to all of those ranks
at once, and every other command goes to the lowest rank named.

The class of a request (``maint_prio_e``) places it among the queue's
candidates. From the lowest:

.. list-table::
   :header-rows: 1

   * - class
     - used for
     - rule
   * - ``MPRI_ENTRY``
     - power-down and self-refresh entry
     - below every queue entry
   * - ``MPRI_BACKGROUND``
     - ZQ, temperature MRR, refresh pulled in
     - below best-effort work, closes no bank with queued work
   * - ``MPRI_POSTPONED``
     - refresh owed but not at its limit
     - below best-effort work
   * - ``MPRI_DRAIN``
     - refresh paid before a switch or a PHY window, and ZQ, MRR or pull-in
       past their programmed wait
     - above best-effort work, below audio, may close a bank with queued
       hits
   * - ``MPRI_EXIT``
     - power-down and self-refresh exit
     - above best-effort work, below audio
   * - ``MPRI_LIMIT``
     - refresh whose time left before its postponement limit is below the
       lead of the refresh unit's page (or below the late lead, see Late
       maintenance), the payment of a PHY window that is
       late (see PHY windows), and an MR4 poll or ZQ step that is late
       (see Late maintenance), the poll of a rank in refresh miss included
     - above audio
   * - ``MPRI_WINDOW``, ``MPRI_HOLD``
     - initialization, switch and PHY window commands
     - above everything, issued while the queue is held

A request below ``MPRI_WINDOW`` that must close a bank does not stop the
first column operation on a row that the queue opened and has not used yet,
one per ACT. A request can be raised just after the ACT, and where the debt
crosses a threshold or the limit lead within each ``rfcab``, every such
raise would otherwise close the same rows unused, so that the queued work
never issued and a switch never left its payment or its drain. The limit
lead counts ``rcd`` before the write or read recovery for this (refresh
unit's page, Limit lead).

A REFPB below ``MPRI_LIMIT`` is never decided on the bank of a waiting
audio request, and a REFAB, MRR, ZQSTART or ZQLATCH below ``MPRI_LIMIT``
never on its rank. An audio request waits from the cycle after its address
handshake until its last column command. Until its entry is in the queue,
the real-time port shows its banks to the scheduler in ``o_audio_banks``
(one bit per rank and bank of each channel), and from then on the scheduler
sees the entry itself. This covers every class below the limit, drain
refresh for a switch or a PHY window and escalated pull-in, MRR and ZQ
included. The refresh unit also withdraws requests below ``MPRI_DRAIN``
while an audio piece is on its way to the queue, and counts the banks in
``o_audio_banks`` as busy, so a drain REFPB moves to another bank of its
round. The port counts its banks from registers, so a bank can stay marked
for up to two cycles after the last of its audio has reached the queue, but
a mark never clears early.

While a switch holds the queues, from its precharge step to the release,
audio that the real-time port holds cannot reach the queue. The scheduler
and the refresh unit then ignore ``o_audio_banks`` and the port's pending
audio, so that a refresh that the switch waits for, or its self-refresh
entry, does not wait for audio that itself waits for the switch. Audio
already in the queue still keeps refresh below ``MPRI_LIMIT`` off its bank
or rank.

Among the banks of a round that have no queued work, the refresh unit
takes a bank that is closed, or whose PRE is legal, before one that would
still have to wait for ``ras``, ``wr`` or ``rtp``. The scheduler reports
these banks in ``o_bank_ready``.

``i_hold_queue`` stops every queue command and leaves maintenance requests
running. The arbiter stops admission while the switch holds it and until
initialization completes, and the ports keep accepting requests into their
buffers meanwhile.

Reference time
~~~~~~~~~~~~~~

Every timer of these units counts reference ticks, the number of 24.576 MHz
ticks that ``bsl_reftime`` reports for each controller cycle, except the
power-down idle timer, the switch's MRW waits and the PHY window lengths,
which count controller cycles. Reference ticks keep coming from the fallback
count while the reference domain is in reset, so no interval stops.

During a reference fault the fallback count is as accurate as REF_FALLBACK.
Rounded down, as the reset values are, it runs fast by the rounding (0.16%
at every point with the reset values, 1.6 us of reference time for each
millisecond of fault), so refresh is paid early by that much and never late.
The REF_FAULT interrupt tells firmware that a fault has started. At the
recovery the unit rounds the fallback time to the nearest tick, and a switch
during a fault counts its clock stretch at the length that ``bsl_reftime``
is built for (250 ns by default), so the count keeps no error from the fault
beyond the rate and one tick at 40 MHz. Repeated faults therefore add up
only the rate's surplus. The reference-time page in ``doc/units`` gives the
bounds.

Temperature multiplier
~~~~~~~~~~~~~~~~~~~~~~

The refresh unit polls MR4 of each rank with an MRR and looks the readout
up in the temperature table. A matching entry gives the rank a new
multiplier, and that multiplier is in force from the readout. The unit
applies it to the reference ticks that it counts from the cycle after it
loads the value. Nothing is made up or taken back for the time between the
MRR and the readout, because the multiplier is the table's answer to a
readout and does not exist before it. A readout with no match, or one
outside a poll, leaves the multiplier as it is.

Cycle numbers below count controller cycles, and cycle ``n`` runs from one
rising edge of the controller clock to the next. Two depths fix when the new
multiplier starts in real time:

.. list-table::
   :header-rows: 1

   * - path
     - from
     - to
     - depth
   * - readout
     - cycle ``d``, in which ``dfi_rddata_valid`` is set on the fourth
       valid phase of the MRR's read data at the PHY interface
     - cycle ``L``, in which the refresh unit loads the multiplier
     - ``L = d + 2``
   * - reference crossing
     - a rising edge of the reference clock in cycle ``n``, that is at or
       after the controller edge that starts cycle ``n`` and before the one
       that ends it
     - the cycle in which the refresh unit counts that tick
     - ``n + 4``

The fourth valid phase is the end of the first 128-bit beat of the burst.
When the MRR's data starts at phase 0, ``d`` is the first cycle of its data,
and otherwise the second. The readout depth is the same at every operating
point. The crossing depth is the two synchronizer stages, the Gray-to-binary
register and the tick register, and it holds in every cycle, a stretched one
included, while the reference is valid. A reference edge at the same instant
as a controller edge is taken by the next controller edge.

The first tick at the new multiplier is therefore the tick of the first
reference edge at or after the controller edge that starts cycle
``L - 3 = d - 1``. Every later tick of the rank is counted at the new
multiplier, and every earlier one at the old multiplier. A tick stands for
the reference period that ends at its edge. A device model that sees the
DFI and the reference clock finds that edge from ``d`` alone, and switches
its accounting there. Its limit check then needs only the grace that the
crossing already needs, one tick and four cycles. While the reference is
invalid the unit counts fallback ticks, and this rule does not place them.

The refresh unit counts a tick of a rank only when its reference edge falls
in a cycle in which the device accrues refresh for that rank, apart from
the ticks that the carry of split periods skips or takes (below). It counts
from the edges of the cycle after the first rise of ``i_enable``. An SRE or
SRX decided in cycle ``D`` reaches the DFI in cycle ``D + 2``, and the unit
stops or resumes counting with the edges of that cycle. It therefore delays
the start by the crossing depth (4 cycles), and the rank's self-refresh
state, which changes in cycle ``D + 1``, by the crossing depth plus the two
cycles from decision to DFI, less the one cycle it already lags (5 cycles).
Both delays are registers.

A tick stands for a whole reference period, while the device starts, pauses
and resumes its accounting at an instant. The unit takes each instant as
the start of its cycle: the cycle after the first rise of ``i_enable``, and
the DFI cycle of each SRE and SRX. The period that contains an instant is
split, and the unit times its normal-mode part in controller cycles and
carries what its count has not taken (refresh unit's page, Split periods),
so these parts do not add up over successive self-refreshes.

Let ``E`` be the device's normal-mode time since the start (the time
outside self-refresh) less the time that a rank's debt and accumulator
hold, at the start of a cycle. For every rank, at every operating point,
and across switches through self-refresh:

.. list-table::
   :header-rows: 1

   * - bound
     - 320 MHz
     - 40 MHz
   * - ``E`` above minus one tick (the count runs ahead)
     - 40.7 ns
     - 40.7 ns
   * - ``E`` at most one tick and six cycles (the count lags)
     - 59.4 ns
     - 190.7 ns

plus the sampling term ``S`` below, and the cycles are those of the point in
force. The lag is the period in progress, the five cycles from an edge to
the registers, and one cycle of carry that the sampling can leave above
zero. The count runs ahead by less than a tick because a split period is
counted whole where its part, with the carry, is above zero.

``S`` is the part that the unit cannot carry, and it is not bounded by a
fixed figure:

* Sampling. An edge is seen at the start of its controller cycle, so each
  SRE and each SRX adds an error of up to half a cycle of the point in
  force at that moment, less than one cycle per self-refresh (3.1 ns at
  320 MHz, 25 ns at 40 MHz). Its mean is zero where the SRE and SRX fall at
  any phase of the reference edges within the controller cycle, and its
  standard deviation is 0.41 cycles per self-refresh, so after ``N``
  self-refreshes it is typically within ``0.41 * sqrt(N)`` cycles (102 ns
  after 100 self-refreshes at 40 MHz). Where the instants keep a fixed
  phase to the reference edges it can reach ``N`` cycles.
* Command phase. A command at phase ``p`` of its DFI cycle moves the
  device's instant ``p`` tCK past the start of the cycle, which the unit
  does not see. Each self-refresh adds ``p_SRE - p_SRX`` tCK, which is zero
  when the SRE and SRX take the same phase and at most three tCK (0.75
  cycles) either way.

While the reference is invalid the count takes fallback ticks, whose own
error (the reference time unit's page, Fallback) adds to ``E``.

Refresh mode and pace
~~~~~~~~~~~~~~~~~~~~~

Every payment ends for every setting within the field ranges. A unit of
debt falls due every ``refi_unit / 2 ** shift`` sixteenths of a reference
tick. Per-bank refreshes of one rank come at most one per ``pbr2pbr``, and
each bank takes one per round of eight, so per-bank refresh keeps pace while
both of these hold at the multiplier in force:

* ``pbr2pbr`` is below one unit,
* ``rfcpb`` is below eight units.

The refresh unit takes each spacing in tCK of the operating point in force
to sixteenths of a tick, rounded up as ``ceil(5 * tck * 2 ** p / 16)`` at
point ``p``, and compares it with the unit at the rank's multiplier. A rank
in per-bank mode whose per-bank refresh cannot keep pace is paid with REFAB
for the limit class and for every payment (switch and PHY window), and its
limit lead is then the all-bank lead. It also pays with REFAB the round
that it owes before a self-refresh entry. Its other refreshes stay
per-bank. A REFAB is used only where the pull-in limit leaves room for eight
units, and otherwise the rank stays per-bank. Such a rank therefore counts
as paid down as far as it can go once a REFAB no longer fits in the pull-in
limit, for switch readiness, the blackout check of a switch payment and the
self-refresh entry hold, because the REFPBs that could still follow fall
behind its debt. A rank whose per-bank refresh keeps pace counts as paid
down once its next REFPB would pass the pull-in limit.

Where no mode keeps pace, that is ``rfcab`` at or above eight units at the
multiplier in force, the refresh-miss error is raised in the cycle after
the rank starts to lack a mode (error source ``REF_MISS``, its rank in
``port`` and its multiplier shift in ``info``, rank 0 when both ranks start
in the same cycle). The rank is then in refresh miss until a readout gives
it a mode again, and it counts as ready for a switch, for a PHY window and
for self-refresh entry, so that nothing waits for a payment that cannot end.
Only a readout that lowers the multiplier ends the miss, so the rank's MR4
poll goes ahead of its REFABs (see Poll in refresh miss).

A rank in refresh miss has passed its limit already, so its refresh is best
effort and shares the rank with queue work. After each REFAB of the rank it
rests for ``2 * ceil(rfcab / 4)`` controller cycles, counted from the cycle
after the decision. In the rest its refresh is requested at
``MPRI_POSTPONED`` at most, below best-effort work, and after it at the
class that the debt gives, which is ``MPRI_LIMIT`` again. Every REFAB of the
rank starts a new rest, a postponed one included. The rest does not hold
back the poll in refresh miss, and a REFAB in the rest still yields to audio
like any postponed refresh.

The first half of the rest is the REFAB's own ``rfcab``, so queue work has
the rank for at least the second half, ``ceil(rfcab / 4)`` cycles after
every REFAB. A postponed REFAB takes part of that time only in cycles in
which the scheduler has no queue command for the rank. The rank in turn
gets at least one REFAB per ``2 * ceil(rfcab / 4) + c`` cycles, where ``c``
is the decision time of a limit-class request (see Poll in refresh miss),
apart from the requests that go ahead of it: its own poll and the
limit-class refreshes of a rank that keeps pace. With the reset timing set
at 40 MHz (``rfcab`` of 359 tCK) the rest is 180 cycles (4.5 us), so queue
work has the rank for about half the time, and the rank gets about 8 units
per 4.5 us against the 8 units per 2.24 us that back-to-back REFABs would
give.

The refreshes of a rank in refresh miss give way to a limit-class refresh
of a rank of the channel that keeps pace. While such a refresh is a
candidate, the refresh of the rank in miss is not chosen, and a held one is
withdrawn. Otherwise a REFAB of the rank in miss would hold the request
register through its own ``rfcab``, the other rank would get one refresh
per REFAB, and with ``rfcab`` near its largest value at 40 MHz it would fall
far behind its pace. The rank in miss has already passed its limit, so
nothing is lost by letting it wait, and the other rank keeps its limit
lead. The poll of the rank in miss keeps its place (see Poll in refresh
miss).

The late payment of a PHY window is paid with REFAB also where per-bank
refresh keeps pace for one rank, if the ranks of the channel taking turns
would not gain a unit per turn (see PHY windows).

With the nominal 8 Gb set at 4x a unit is 122 ns, ``pbr2pbr`` 90 ns and
``rfcpb`` 140 ns, so every rank stays per-bank at every point. The worst
case that still keeps pace per-bank is ``pbr2pbr`` just below one unit,
where a rank gains almost nothing per refresh, and its payments then rely
on REFAB, which pays eight units per ``rfcab``.

Poll in refresh miss
~~~~~~~~~~~~~~~~~~~~

Only a readout that lowers the multiplier ends a refresh miss, and the
REFABs of the rank, with audio, could keep an ordinary poll out for good. The
MR4 poll of a rank in refresh miss is therefore a late item (see Late
maintenance) whose count starts at the late window. As soon as the poll
falls due it asks for the window, and it is late once it has held the window
for 1,024 open ticks. It is then requested at ``MPRI_LIMIT``, is neither
held back nor withdrawn for audio, and takes the place of its rank's
refresh in the turn of the ranks. The scheduler closes the rank for it and
places it above audio, like a limit-class REFAB. The turn passes to the
other rank once the poll is decided, so a limit-class refresh of the other
rank waits behind the poll instead of behind a refresh of the rank in miss.
Until it is late the poll is requested like any other poll. A rank that
leaves refresh miss before its poll is decided keeps the count.

The poll waits for the window, rather than going to the limit class as soon
as it falls due, because its MRR may wait for an in-flight read slot, which
the limit lead does not count. While the poll holds the window the limit
class takes the late lead, which counts that wait and the poll as one more
request, so a limit-class refresh of the other rank still reaches the DRAM
within its lead. Because the MRR of a rank in refresh miss can also
wait out the ``rfcab`` of that rank's last REFAB, the late lead is then the
all-bank late lead for every rank of the channel, as long as a rank of the
channel is in refresh miss and an item holds the window. A poll in refresh miss and a late item of the other rank
pending at once would each add a request ahead of such a refresh, which one
late term does not cover, and the window serves them one at a time. The
poll asks for the window when it falls due and not ahead of it, so that the
poll timer of the rank needs no look-ahead. The 1,024 ticks (42 us) are
about 1% of the reset poll interval.

Let ``t0`` be the first cycle in which the poll of a rank in refresh miss
is late and open, that is due while ``i_enable`` is set, ``i_pay_switch``
is low, the rank is out of self-refresh and no earlier readout of the rank
is awaited. Its MRR is on the DFI command outputs no later than cycle::

   t0 + (R + 1) * (c + F) + DECISION_TO_DFI
   c = ceil((w + 16) / 4)
   F = 17 + ceil(rddata / 4)

under any traffic. ``R`` is the number of ranks of the channel and ``w``
the larger of the per-bank and all-bank wait terms of the limit lead in tCK
of the timing set in force (refresh unit page, Limit lead). A request at
the limit class is decided within ``c`` cycles of its presentation. An MRR
also needs a free in-flight slot, and ``F``, the read term of the drain
``D`` (PHY windows), is the longest wait for one. The ``R + 1`` requests are
the one held at ``t0``, one of each other rank in its turn, and the poll.
With the reset ``refi_unit`` and ``rfcab`` at its largest value (511 tCK)
at 40 MHz, a rank is in refresh miss at 2x and 4x. With ``w`` of 511 tCK
and ``rddata`` of 5 tCK, ``c`` is 132 and ``F`` is 19, so the bound is 455
cycles (11.4 us) in the large build and 304 cycles in the small build.

From the cycle in which the poll falls due, its whole wait is the sum that
Late maintenance gives for a late item, with 1,024 open ticks in place of
``escalate_wait + 2048``. In that setting the poll is decided within 1,024
open ticks and 455 cycles of falling due (53 us) when no other item holds
the window, and within about 3,100 open ticks and three times 455 cycles
(160 us) when both other items of the channel hold it first.

A FWD holds every RD and MRR decision (Scheduler to datapath), and the
bound does not count that hold. Under a chain of forwarded reads the poll
can therefore wait up to 27 cycles more, from the cycle in which it waits
for nothing but the hold. From that cycle it stops every FWD, so the hold
is not renewed.

Four conditions close the poll, as they close every late item. The poll
then gives up the window, asks for it again when it reopens, and counts its
1,024 ticks again:

* A switch, from the request to the release (Switch and initialization).
  It ends within the switch's own bounds, and a rank in refresh miss counts
  as ready for its payment, so the miss does not lengthen it.
* A PHY window's hold or initialization, while ``i_enable`` is low. A hold
  ends within the window's maximum length (PHY windows), so the PHY must
  space its windows by more than the bound.
* Self-refresh of the rank. The device refreshes itself and the debt holds
  there, so the miss costs nothing until the exit.
* A readout of the rank still awaited. It arrives at the fixed read latency
  of its MRR (Temperature multiplier).

The audio latency bound does not cover a channel with a rank in refresh
miss.

Late maintenance
~~~~~~~~~~~~~~~~

The MR4 poll of a rank that keeps pace and each step of ZQ calibration (a
ZQSTART or a ZQLATCH) start at ``MPRI_BACKGROUND`` and are raised to
``MPRI_DRAIN`` once they have waited ``escalate_wait`` ticks. Below
``MPRI_LIMIT`` they are withdrawn while audio is on its way to the queue,
and audio with no gap of three cycles would keep them back for good, so a
temperature rise would go unseen and the calibration would drift. The
refresh unit therefore counts the ticks in which each of these late items
is open:

* a poll while it is due, ``i_enable`` is set, ``i_pay_switch`` is low, the
  rank is out of self-refresh and no earlier readout of the rank is awaited,
* a ZQ step while it is due, ``i_enable`` is set, ``i_pay_switch`` is low and
  its rank is out of self-refresh.

A poll counts from the cycle in which it falls due. The first ZQSTART of a
sequence counts from the start of the sequence, and every later step from
the acknowledge of the step before it. An item is late from the cycle after
the one in which its count reaches ``escalate_wait + 2048`` (65,535 ticks
when that is larger). The poll of a rank in refresh miss is a late item
too, whose count is set to the start of the late window once it falls due
(see Poll in refresh miss). A late item is requested at ``MPRI_LIMIT``, is neither
held back nor withdrawn for audio, and takes the place of its rank's
refresh in the turn of the ranks. The scheduler closes the rank for the
item and places it above audio.

A late item is one more request at ``MPRI_LIMIT``, which the limit lead of
the refresh unit's page does not count. The unit therefore raises refresh
at a longer lead while a late item is near, in place of the limit lead::

   late_path = path + (wait + 16) + 4 * F

that is the path of the limit lead, one more limit-class request and the
longest wait of an MRR for an in-flight read slot (``F`` as in Poll in
refresh miss), scaled to sixteenths of a tick like the path. This late lead
is used only by the limit class. Switch readiness, window readiness, the
blackout check of a switch payment and the self-refresh entry hold keep the
limit lead.

The late items of a channel hold the late lead one at a time, in a late
window. An item asks for the window once its count has come within 1,024
ticks of its late threshold, and the window goes to the items that ask in
turn (the poll of rank 0, the poll of rank 1, the ZQ step), starting after
the last holder. The holder keeps it until it is acknowledged or closes.
An item counts its last 1,024 ticks only while it holds the window, and an
item that closes after it has asked falls back to the start of the window
and asks again when it reopens. A late item therefore always holds the
window, and the late lead has been in force for 1,024 open ticks when it
becomes late. This is longer than the longest late lead that the field
ranges give (284 ticks), so every refresh raised at the limit lead before
the window, or at the late lead for an earlier holder, has reached the DRAM
before the item is late. Once the late item is decided its rank keeps the
turn for its own refresh, and the turn passes on after that refresh. After
the poll of a rank in refresh miss the turn passes on at once. A
limit-class refresh therefore waits for at most one late item and one
request more than the limit lead counts, and the late term covers both.

The items are served one at a time rather than each adding a late term
while it is near, because a late poll and a late ZQ step of the same rank
would each let a refresh of the other rank in once more, which one late
term per item does not cover. A late item and the poll of the other rank
in refresh miss would likewise both go ahead of a refresh of the first
rank. With the reset-default timing set at 320 MHz the late lead is 293
sixteenths of a tick (0.75 us, 1.53 units at 1x) in the large build and 215
in the small build, against 181 and 104, in per-bank mode, and 412 and 295
in all-bank mode. With the nominal set at 40 MHz (``rddata`` of 5 tCK) it is
631 and 516 sixteenths in per-bank mode.

Let ``t1`` be the first cycle in which an item is late and open. Its command
is on the DFI command outputs no later than cycle::

   t1 + (R + 1) * (c + F) + DECISION_TO_DFI

under any traffic, with ``R``, ``c`` and ``F`` as in Poll in refresh miss.
With the reset-default timing set at 320 MHz, ``c`` is 94 cycles and ``F``
27, so the bound is 365 cycles (1.14 us) in the large build and 244 cycles
in the small build. With the nominal set at 40 MHz, ``c`` is 16 cycles and
``F`` 19, so the bound is 107 cycles (2.7 us) and 72 cycles (1.8 us). The
conditions that close an item keep it back as they keep back a poll in
refresh miss, and the bound then counts again from the cycle in which the
item is late and open again.

From the cycle in which an item falls due, its whole wait is at most the
sum of:

* ``escalate_wait + 2048`` open ticks (1,024 for the poll of a rank in
  refresh miss),
* the time in which it asks for the window while other items hold it. Each
  of the at most two other items of the channel holds it once, for at most
  1,024 ticks and its own bound,
* 1,024 open ticks for each close after it has asked, and the time in which
  it is closed,
* up to five cycles for the reference crossing and the age register, and
  the bound above.

With the reset ``escalate_wait`` at 320 MHz an item alone is decided within
4,096 open ticks (167 us) and 365 cycles of falling due, and one that waits
for both other items within about 6,200 ticks (252 us). The 2,048 ticks
(83 us, the reset ``escalate_wait``) keep late items rare where
``escalate_wait`` is set short for pull-in. An item then passes audio only
when the audio has left no gap of three cycles for 83 us beyond the
drain-class wait, at most once per poll interval and rank and four times
per ZQ sequence of two ranks. Only open ticks count, because a
self-refresh, a switch or a PHY window's hold usually ends with a wake for
audio, and a count that ran on through them would send the next item ahead
of that audio.

The audio latency bound does not cover an audio read that a late item
passes:

* The MRR of a late poll takes one slot of the command bus and then holds
  ACT for ``mrr`` (2 cycles at the reset values), and its readout uses the
  read return path like one BL16 read, ahead of the audio read's own data.
  Where the rank close for the MRR is also the audio bank's worst conflict,
  this adds 3 cycles and fits the 3 spare cycles of the budget (Audio
  budget, under PHY windows). A close that reopens the row of the chain or
  of the audio read adds the rest of ``ras``, ``rppb`` and ``rcd`` again
  (26 cycles), and an MRR that waits for an in-flight slot adds up to ``F``
  (27 cycles). One late poll can therefore take an audio read up to 56
  cycles past the 147 of the budget, to 203 cycles.
* A late ZQSTART takes one slot of the command bus and holds nothing after
  it, so it adds 1 cycle where its rank close is the worst conflict, and 27
  cycles with a close that reopens the row, to 174 cycles. A late ZQLATCH
  also holds every command to its rank for ``zqlat`` (10 cycles at the
  reset values), which adds 11 cycles, and 37 cycles with the reopened row,
  to 184 cycles. Neither waits for an in-flight slot.

While a late item holds the window, limit-class refresh starts at the late
lead, so it can pass audio while up to the late lead is left before the
limit, instead of the limit lead. The budget counts such a refresh as it
counts one at the limit lead.

Refresh and power
~~~~~~~~~~~~~~~~~

``bsl_refresh`` keeps the debt of every rank and places refresh, MR4 polling
and ZQ calibration by the classes above. It takes the timing set in force
from a register of the channel, one cycle after the timing unit. The set
changes only while refresh is paused for a switch, so the later view costs
nothing. ``bsl_power`` owns the power state of every rank and is the only
source of PDE, PDX, SRE and SRX. The two exchange:

* ``o_rank_sr``, the ranks in self-refresh, whose debt holds,
* ``o_srx``, a pulse for each rank whose SRX was decided, after which the
  rank owes one REFAB, or eight REFPB that cover every bank, before it may
  enter self-refresh again (``o_round_done``, ``o_sr_want``). While refresh
  is off in its settings no round is owed and ``o_round_done`` stays set.
  Because ``o_round_done`` can fall in the cycle after a reference tick,
  ``bsl_power`` forms an SRE only in a cycle without a tick and never holds
  one, so that no SRE is requested while ``o_round_done`` is low,
* ``o_wake``, the ranks that a due command needs out of power-down.

Any maintenance request of the switch or initialization unit that names a
rank also wakes it. ``bsl_power`` tells the scheduler which ranks take
commands (``i_rank_awake``). It times each rank's idleness from that rank's
own activity: queued entries for the rank, the datapath's ``o_rank_busy``
for the rank, audio addresses at the port and wakes. Traffic on one rank
therefore does not keep the other out of power-down.

Switch and initialization
~~~~~~~~~~~~~~~~~~~~~~~~~

``bsl_freq`` asks every channel's refresh unit to pay its debt down to the
switch threshold, and to finish the refresh round that each rank owes since
its last self-refresh exit (``i_pay_switch``, class ``MPRI_DRAIN``), while
traffic still runs. The payment waits for audio, and at 40 MHz the audio
stream can keep one bank busy for good. A channel therefore reports when its
payment refresh has waited two cycles on a bank (or, for a REFAB, a rank)
that the real-time port marks in ``o_audio_banks``, and keeps the report
until a payment refresh at ``MPRI_DRAIN`` is decided, or, once the channel
holds no audio, a REFAB of the reported rank at ``MPRI_LIMIT``. A
limit-class refresh that overtakes it while held audio is still to issue
does not end the report. While any channel reports, the real-time
port stops accepting addresses (``o_hold_accept``). The audio that the port
already holds reaches the queue and issues, the refresh is decided on the
freed bank, and the port accepts again two cycles later. Each such pulse
ends with a payment refresh decided, so the payment finishes under unbroken
audio. A pulse lasts until the audio that the port held for the channel
when it began has issued its last column command, and then at most
``ceil((close + max(rfcab, rfcpb, pbr2pbr)) / 4) + 4`` cycles, where
``close`` is ``max(ras, rcd + wr + 8, rcd + rtp + 8) + max(rpab, rppb)`` of
the set in force (120 cycles with the reset set). This covers the close of the bank,
one refresh of the rank at ``MPRI_LIMIT`` that may go first, the decision
and three register cycles. The audio's own part has no bound in cycles,
because the audio latency bound does not hold in a switch, and bursts
larger than ``rt_reserved``, all-bank refresh at its limit and a slow
master lengthen it. Pulses can follow one another, at most one for each
refresh of the payment, and until the escalation below the port accepts for
at least two cycles between two of them in the payment step. Audio
that arrives during a pulse waits at the port, and the latency bound does
not cover that wait.

A pulse gains on the debt only while it lasts less than the time in which
its refresh's units fall due. With a set far above the nominal nanoseconds
at 40 MHz, the audio taken between two pulses can take that long to issue,
and pulses alone would never end the payment. The payment therefore
escalates in two stages, counted over the payment steps of the switch in
sum. Once they have lasted ``escalate_wait``, the best-effort ports are
held from admission (``o_hold_best_effort``) until the payment step ends,
so that saturating best-effort work can no longer keep the payment off its
banks. Once they have lasted ``escalate_wait + 2048`` ticks, the real-time
port accepts no address (``o_hold_accept``) until the precharge step ends,
up to the self-refresh entry or the pause, so that a steady audio stream
can no longer keep the payment off its banks either, and a return from the
precharge finds no audio taken since then. The audio waits 2,048 ticks
longer for the same reason as a late temperature poll, so that an
``escalate_wait`` set short for pull-in does not stop audio, and lengthen
the blackout, in every switch. The count is not restarted by the drain, so
a payment that the precharge sends back holds the ports from its first
cycle. Once the real-time port is held, the payment ends when the audio
that the port already holds has issued and ``ceil(U / n)`` more payment
steps have passed, with ``U`` the debt at that moment less the payment
target (at most ``postpone_limit`` less the target) and the step ``s`` and
``n`` as in the switch-time table below. This holds for every setting in
which a step is shorter than eight units. Where a step is eight units or
more but ``rfcab`` is still below eight units, so that the rank is not in
refresh miss, the payment also ends: once the held audio has issued, the
rank's REFABs follow one another at ``rfcab`` apart, and each gains ``8 - rfcab / unit`` units,
which is above zero because the refresh unit rounds ``rfcab`` up for the
miss check. The payment then ends after at most ``ceil(U / m)`` REFABs with
``m = 8 - rfcab / unit``. With ``rfcab`` of 511 tCK at 40 MHz and
``refi_unit`` 160, for example, ``m`` is 0.15 and a payment of 16 units
takes about 107 REFABs (340 us). With the reset set left at
40 MHz a step is 2.4 us and ``n`` is 3, so the payment ends at most eight
steps (19 us) after the held audio has issued, and a switch under a steady
audio stream ends about 170 us plus the held audio after its request. With
sets of at most the nominal nanoseconds the payment ends long before either
stage, so the switch figures below are unchanged.
A refresh still owed when the payment ends is kept off waiting audio as
usual, because the steps that follow do not wait for it. The unit then
holds admission and waits until every queue, write data buffer and
in-flight read is empty. While a channel reports a payment refresh waiting
on audio that the real-time port holds, the port stops accepting and is the
only port admitted, and the drain does not end, until the refresh is
decided. The admission hold would otherwise keep that audio, and the
refresh behind it, waiting until the precharge sent the switch back to its
payment. From the first such report to the end of the drain the port
accepts no address, so that only audio that it already holds can block a
later refresh of the drain, and the drain ends once that audio has issued.
Audio taken after each pulse would otherwise block the next refresh of the
drain, and where that refresh falls due before the admitted audio has
drained, a steady audio stream would hold the drain forever. The hold
delays no audio, because admission stays held until the MRW table. The unit
then holds the queues, precharges every rank and, if the target point's
table entry says so, puts every rank into self-refresh through
``bsl_power``. From then until
traffic resumes, refresh and power requests are paused (``i_maint_enable``
low), and debt keeps growing for ranks that are not in self-refresh. The
unit then runs the clock-generator and PHY
handshakes, swaps the timing bank, exits self-refresh on every rank at once
and plays the target point's MRW table. It opens admission again with the
request of the second-to-last MRW entry (a table of one entry holds its
request back one cycle for this), so that requests held at the ports reach
the queues before the release. It releases the queues in the cycle after
the last MRW is decided (or after its wait), so a queued command can issue
exactly tMRD after it. A PHY master window that arrives during a switch is
granted between the drain and the clock request (``o_quiet``,
``i_window_busy``), so it counts in the blackout. Its length is therefore
counted in 320 MHz cycles at every point, and PHY_MASTER.MAX bounds it in
real time (switch unit page, Blackout budget).

No MR4 poll is issued from a switch request to the release. The refresh
unit requests no MRR of MR4 while ``i_pay_switch`` is set or while it is
paused, and a poll that it holds when ``i_pay_switch`` rises is withdrawn
before the scheduler can decide it. ``i_pay_switch`` rises in the cycle
after ``i_start``, so the last poll before a switch is decided no later than
the cycle of the request. A poll that falls due meanwhile goes out after the
release. The readout of a poll decided before the request lands during the
payment or the drain, because the drain waits for every read in flight, MRR
included. Its multiplier is in force from the readout as usual, so a rise
can leave the debt above the switch threshold, or short of the blackout,
after the payment has ended. ``o_switch_ready`` is therefore low while any
rank's poll waits for its readout, so the payment step does not end before
the readout, and the switch unit checks ``i_refresh_ready`` again at the end
of the precharge, before the self-refresh entry and the pause. If a channel
is not ready then, because of a readout or of debt that grew during the
drain, the switch goes back to the payment step, drops the admission and
queue holds so that traffic runs again, and then drains and precharges
again. It does not wait in the precharge step, because audio held at its
port would keep the payment off its rank there. The clock handshake
therefore never starts with a debt that the threshold check has not seen.

A switch is paid with REFAB, also in per-bank mode, because one REFAB pays
eight units in one ``rfcab``. The round that a rank owes before the
self-refresh entry of a switch is paid in the same way. A refresh of the
payment that has reached the limit class stays per-bank, because it passes
waiting audio. The two ranks of a channel take turns, so their REFABs
overlap and the payment of a channel lasts as long as that of its busier
rank.

A switch goes through self-refresh when the target point's table entry says
so, and also when any rank of any channel is at 4x at the end of the
precharge (``o_switch_sr`` of the refresh units). Without self-refresh at 4x
the debt would grow by 37 units over the blackout, and a payment that covers
them takes the switch past the audio FIFO from or to 80 MHz and 40 MHz. The
refresh unit pays for the blackout only where the switch will not use
self-refresh (``i_pay_self_refresh`` low and no rank of the channel at 4x),
because the debt holds in self-refresh. The self-refresh entry of a switch waits, like
any entry, until every rank has the lead plus ``xsr`` left before its
limit, with the longer ``xsr`` of the point in force and of the target
point, because the exit comes at the target point. The round that it owes
is paid with REFAB meanwhile, and audio held at the real-time port does not
hold that refresh back (see Requests and classes). At 4x the payment also stops 19
units inside the postponement limit, where ``switch_threshold`` is lower.

The time from the switch request to the first audio data after the release
is the sum of five terms:

.. list-table::
   :header-rows: 1

   * - term
     - bound
   * - payment
     - ``ceil(U / n)`` steps of ``s = rfcab + 60 ns + 4`` cycles, where ``U``
       is the debt at the request less the payment target and ``n = 8 - s /
       unit`` the units that a step gains
   * - acceptance pulses
     - one pulse for each payment REFAB that audio blocks, in the payment
       or the drain, at most one per step of a rank that carries audio, each
       as long as the audio that the real-time port holds takes to issue
       (see above), and none once the payment has lasted
       ``escalate_wait + 2048`` ticks
   * - drain
     - 16 tCK of data for each of the eight queue entries and one step
       ``s`` for each REFAB of the debt that grows during the drain, one
       below 4x and two at 4x and 40 MHz: 0.45 us at
       320 MHz, 0.79 us at 80 MHz and 1.24 us at 40 MHz (1.68 us at 4x)
   * - blackout
     - 4 us, the limit of the requirements
   * - one audio read
     - 112 cycles of the target point

The 60 ns are the close of a rank that took an ACT just before its REFAB
(``ras`` and ``rp``). The payment target is the switch threshold, lowered
to the debt that still leaves the limit lead after the blackout for a
switch without self-refresh, and raised to ``postpone_limit - 19`` at 4x.
You must keep ``switch_threshold`` at or above ``postpone_limit - 24``,
which the reset values (32 and 8) meet, so that ``U`` is at most 24 below 4x
and at most 19 at 4x. With the nominal set a step is 0.35 us at 320 MHz,
0.39 us at 80 MHz and 0.44 us at 40 MHz. The payment term also needs every
rank above its target to be able to pay a REFAB at once, which in all-bank
mode takes ``switch_threshold + pullin_limit`` of 8 or more. Below that, a
rank whose debt is above the threshold but too small for a REFAB within the
pull-in limit makes no request until its debt has grown enough, which takes
up to seven units (3.4 us at 1x, four times as long at 0.25x).

The drain term runs to the last traffic command, so the return of the last
read lies in the blackout. A return from the precharge to the payment, where
a refresh of the debt that grew during the drain is still owed at the end of
the precharge or a readout has raised the multiplier, adds a payment step
and a second drain, which the sum does not count. A payment refresh that
audio held at the real-time port blocks in the drain does not cause one,
because the drain admits that audio and waits until the refresh is decided.
A readout that raises the multiplier during the payment or the drain lowers
the target and can add a REFAB for every eight units. The audio read term is
the audio latency bound of 150 cycles less two of its terms that the first
audio read after the release cannot meet. That read waited at the real-time
port, whose pieces enter the queue before any best-effort piece, and every
bank is closed at the release. It therefore depends on no best-effort entry
(18 cycles) and finds no row just opened on its bank (the rest of ``ras``
and ``rp``, 20 cycles with the reset-default set).

A rank whose debt is already inside its limit lead at the request pays
REFPB at ``MPRI_LIMIT`` first, one unit each, and its REFAB waits for a
pulse. Near the limit the rank gains little until that pulse ends, and this
wait is part of the pulse term. With two ranks at 40 MHz and the nominal
set the lead is 1.7 units at 1x, so a debt of ``postpone_limit - 2``
reaches it within a unit of the request.

Without pulses the sum is 9.2 us for a switch from 80 MHz to 40 MHz with
``U`` of 24 (1.56 us of payment, 0.79 us of drain and 2.8 us for the audio
read at 40 MHz), the worst pair below 4x, and 8.4 us for a switch from
40 MHz to 80 MHz, the worst from 40 MHz. At 4x, where ``U`` is at most 19
but a unit lasts 121 ns, the payment from 40 MHz takes five steps (2.2 us)
and its drain two REFABs, and the switch from 40 MHz to 80 MHz reaches
9.3 us. With the blackout budget of the switch unit instead of the 4 us
limit (3.45 us into 40 MHz, 3.65 us out of it) the three sums are 8.6 us,
8.1 us and 8.9 us. Without pulses and without a return from the
precharge, the sum therefore stays below the audio FIFO's 10 us for every
legal switch threshold. With pulses it does so only while they add at most
0.8 us to a switch from 80 MHz to 40 MHz and 0.7 us to a switch from 40 MHz
(1.6 us below 4x). A pulse lasts as long as the audio that the port held
takes to issue, plus the time given above, so the sum does not show the
10 us for a payment that audio blocks, and the switch tests check the FIFO
directly.

``bsl_init`` runs after every controller reset. It asks ``bsl_freq`` to take
the clock generator and the PHY to the boot point (``o_boot_req``), waits
for firmware's start, and then runs the power-up sequence, the MRW table,
ZQ calibration and the training steps. CKE rises with one PDX to every rank
of a channel, which ``bsl_power`` issues at its request. Refresh and power
start when initialization completes. For a PHY update window it first asks
refresh to pay the debt above the window threshold (``i_pay_window``, class
``MPRI_DRAIN``), so audio entries keep issuing, and holds the queue only
after that. Until the window has waited its programmed response time
(``i_window_late`` low), the window's payment yields to audio like a
postponable refresh: it is withdrawn while audio is on its way to the queue
and never decided on the bank or rank of waiting audio. Once
``i_window_late`` is high, the payment takes class ``MPRI_LIMIT``, because
the PHY handshake cannot wait longer. It grants the window once at least 12
cycles have passed and the channel status shows no read and no write data in
flight (``inflight_empty``, ``wdata_empty``). The PHY windows section below
gives the bounds.

The rules that these units keep are:

* Refreshes paid for a switch or a PHY window rank above every best-effort
  entry and below audio, except a late PHY window's payment, which takes the
  limit class (see PHY windows). They may close a bank that has queued hits,
  so a stream of row hits cannot hold a switch off.
* A PHY master window is granted for at most a programmed length. Inside a
  switch it is placed after the drain, counted in the blackout, and its
  length is counted in 320 MHz cycles. Outside a switch it is deferred for
  up to a programmed time, waiting for a switch, and then runs alone.
* A PHY update or PHY master window whose request is still high at its
  maximum raises an error and is taken back. The request is then ignored
  until the PHY drops it, so no PHY can hold a channel, or a switch, for
  longer than the maximum.
* After every controller reset, initialization takes the clock generator and
  the PHY to the boot point by their handshakes before it sends any DRAM
  command, because they may still run at the point in force before the
  reset.
* Self-refresh entry of a rank, for power saving or for a switch, waits until
  one all-bank refresh, or eight per-bank refreshes that cover every bank,
  have issued since the rank's last self-refresh exit. This covers the
  refresh that the device may lose at the exit. While refresh is off it
  does not wait.
* No command is issued while the controller clock is stretched, from the
  clock-generator request to its acknowledge.
* A fatal error (initialization timeout, training failure, PHY error or
  switch handshake timeout) puts every port into a failed state until the
  next controller reset. The top drives each port's ``i_fail`` from the
  initialization unit's failure flag and the switch unit's timeout event.
  A failed port answers every burst that it holds or later accepts with
  SLVERR and never waits for its channel, because a channel's queue may
  never drain after such an error.

PHY windows
~~~~~~~~~~~

A PHY update, or a PHY master request run outside a switch, holds its
channel from the drain to the end of the window, and refresh is paused for
that whole hold. The refresh unit therefore pays the debt of every rank of
the channel down to ``window_threshold`` (REF_LIMITS.WINDOW_THRESHOLD)
before the drain starts, so that the debt that accrues over the hold never
brings a rank inside its limit lead. A controller update is paid for in the
same way.

**Window threshold.** You must program a threshold that leaves every rank
its lead after the longest hold, at the slowest point and the highest
multiplier in use::

   window_threshold <= postpone_limit - 1 - ceil((lead16 + hold16) * 2 ** s / refi_unit)
   hold16 = ceil(5 * H * 2 ** p / 4)

``lead16`` is the limit lead of the refresh unit's page in sixteenths of a
reference tick, ``s`` the multiplier shift (-2 for 0.25x to +2 for 4x),
``p`` the operating point (controller clock ``320 / 2 ** p`` MHz) and ``H``
the longest hold in controller cycles. The spare unit covers the debt that
can accrue between the readiness of the refresh unit and the start of the
drain. A threshold at the largest value that the rule allows makes a window
pay only what its own hold accrues, at those conditions, and a few units
more at a faster point or a lower multiplier.

The threshold is a setting and is not derived in hardware, because the
payment then has one target that does not move with each temperature
readout. A target derived from the multiplier in force would drop by
several units at each MR4 readout that raises it, so the time to the grant
would depend on when the last readout came, which the PHY cannot see. You
choose the threshold once, together with ``postpone_limit``, for the
conditions in use.

The longest hold is::

   H = D + L + 2                                   (PHY update, controller update)
   H = D + R * (ceil(close / 4) + 3) + 5 + L + 2   (PHY master alone)
   D = max(12, 17 + ceil(rddata / 4), 3 + ceil((wrdata + 16) / 4))

``D`` is the longest drain, ``L`` the window's maximum (``update_max``, or
the smaller of ``update_max`` and ``master_max`` for a PHY master alone),
``R`` the number of ranks of the channel and ``close`` the close term of the
limit lead in tCK. ``rddata`` and ``wrdata`` are in tCK of the timing set
in force.

.. list-table:: Largest window threshold with the reset settings (``update_max`` 20, ``H`` 49 cycles, ``postpone_limit`` 32, ``refi_unit`` 191)
   :header-rows: 1

   * - point, multiplier and refresh mode
     - ``lead16``, large build
     - threshold, large build
     - threshold, small build
   * - 320 MHz, 1x, per-bank
     - 181
     - 29
     - 30
   * - 320 MHz, 4x, per-bank
     - 181
     - 25
     - 27
   * - 40 MHz, 4x, per-bank, the refresh unit's example set
     - 346
     - 13
     - 16
   * - 40 MHz, 4x, all-bank, the refresh unit's example set
     - 401
     - 12
     - 15

The reset value of ``window_threshold`` (12) meets the rule in both builds
at every point and multiplier in these conditions, in either refresh mode.

**Payment and its class.** The window's payment is a refresh at
``MPRI_DRAIN``. Below its response time it yields to audio exactly like a
postponable refresh: it is never decided on the bank (REFPB) or rank (REFAB)
of a waiting audio request, and audio entries keep issuing around it. Audio
that keeps every bank of a rank busy can therefore hold the payment off. A
PHY update or PHY master window becomes late once its request has been high
for ``response`` controller cycles (WINDOW_RESPONSE.CYCLES) without its
grant, and a controller update once its forced request (see Controller
update deferral below) has waited as long. ``bsl_init`` shows this per
channel on ``o_window_late``, and the channel's refresh unit takes it on
``i_window_late``:

* ``o_window_late`` is set in cycle ``t0 + response`` and later, where
  ``t0`` is the first cycle of the request, or of the forced request of a
  controller update, while the window is in its pay, drain, close or quiet
  phase. It is low from the grant on, and whenever the window is idle,
  given up, or a controller update that has not been forced.
* While ``i_pay_window`` and ``i_window_late`` are both set, every refresh
  that the window's payment asks for is at ``MPRI_LIMIT``, so it is placed
  ahead of audio, and a request already held at ``MPRI_DRAIN`` is replaced
  by the same refresh at ``MPRI_LIMIT``. The payment cannot be postponed
  further without breaking the PHY's handshake.
* A PHY master request counts from its own first cycle, so one that has
  waited out its deferral is usually late at once. A PHY master window
  stands outside the audio latency bound.

Set ``response`` to the PHY's response time less the late part of the bound
below. A ``response`` of 0 makes every window payment late.

**Bound from request to grant.** A late payment pays per-bank while the
ranks of the channel, taking turns, gain on the debt, that is while ``R *
c`` is below ``u`` (below). Otherwise a rank pays its late refreshes with
REFAB, eight units each, where the pull-in limit leaves room for them. A PHY
update request raised while the channel runs no other window and no switch
is granted within::

   t_grant = response + N * c + D + 5   controller cycles
   N       = ceil(R * E * u8 / (u8 - R * c))
   c       = ceil((wait + 16) / 4)

under any traffic. ``u`` is a unit in controller cycles at the multiplier
in force, ``0.8138 * refi_unit / 2 ** (p + s)``. In per-bank payment
``wait`` is the per-bank wait term of the limit lead in tCK, ``u8`` is
``u`` and ``E`` is ``postpone_limit + 1 - window_threshold``, the
refreshes of one rank that the debt allows above the threshold. In all-bank
payment ``wait`` is the all-bank wait term, ``u8`` is ``8 * u`` and ``E``
is the same count divided by 8 and rounded up. Every late payment refresh
is decided within ``c`` cycles of the one before, with the ranks taking
turns, and ``N`` counts the refreshes that fall due meanwhile. The refresh
unit compares ``R * 4 * c`` tCK with a unit, both taken to sixteenths of a
tick, in the same way as the pace of per-bank refresh. All-bank payment
gains while ``R * c`` is below ``8 * u``, and you must keep it there at the
slowest point and highest multiplier in use, as the nominal sets do (32
against 38.9 cycles at 40 MHz and 4x in the large build). A request that
arrives during another window of the channel or during a switch counts the
bound from the end of that window or switch, and a PHY master alone counts
it from the end of its deferral and adds ``R * (ceil(close / 4) + 3) + 5``
cycles for its close and quiet phases.

With the reset-default timing set at 320 MHz, ``c`` is 62 cycles per-bank
and 94 all-bank, and ``u`` is 155.4, 77.7 and 38.9 cycles at 1x, 2x and
4x. The large build pays per-bank at 1x and below, and with
``window_threshold`` at 29 (``E`` of 4, ``N`` of 40) grants within
``response + 2,512`` cycles. At 2x and 4x it pays all-bank, and with the
reset ``window_threshold`` of 12 (``E`` of 3) grants within ``response +
878`` and ``response + 1,536`` cycles (``N`` of 9 and 16). The small build
pays per-bank up to 2x and all-bank at 4x, and at 1x with ``E`` of 3
grants within ``response + 342`` cycles. All are worst cases in which every
refresh target must first be closed and waits for the four-activate window.

**Controller update deferral.** A controller update falls due once
CTRLUPD_INTERVAL.TICKS reference ticks have been counted since
initialization completed, or since the first cycle of its last request
(``o_ctrlupd_req``). While an audio entry is queued on the channel it is not
started, and one whose payment ends while an audio entry is queued gives up
before the drain and is tried again. An update that is still put off, for
any reason, once TICKS further ticks have been counted since it fell due is
forced. Its forced request is the cycle after the one that counts the last
of those ticks. From that cycle the update starts whatever audio is queued,
no longer gives up for audio, and is treated like a PHY update request
raised in that cycle. It goes late ``response`` cycles later, and its
payment then takes ``MPRI_LIMIT``.

An update, forced or not, starts only after a gap of ``G`` cycles (150, the
audio latency bound) in which no window of the channel has held it. The gap
counts from the last cycle of the hold of the channel's latest window (PHY
update, PHY master or controller update, also one given up in its drain).
Its end is cycle ``G + 1`` after that last cycle, and an update that waits
for it is treated as a request raised in that cycle. An audio read accepted
before the hold ended has returned its last data within the bound of its
acceptance, so before the end of the gap, and no audio read waits through
the hold of a controller update and of the window before it. A forced
update no longer waits for a gap in the audio, and without this gap it
could start right after a PHY window and hold such a read a second time.
The gap moves neither the forced request nor the late point, so a forced
update that waits out the gap for longer than ``response`` cycles pays late
from its first cycle.

A forced update is granted within ``t_grant`` above, counted from the later
of its forced request and the end of the gap. A hold that ends before the
forced request ends at least one cycle before it, so the worst time from an
update falling due to its grant is::

   t_update = TICKS reference ticks + G + t_grant

Measured from the first cycle of the last request, or from the completion
of initialization, the next request comes within ``2 * TICKS + 2``
reference ticks and ``G + t_grant`` cycles, because the tick of the cycle
in which each count ends is not carried over. A forced request still waits
for a PHY update or a PHY master window that goes before it, and for a
switch, and then counts ``t_grant`` from the later of the end of the gap
after the last window and the end of the switch. A PHY update request, or
a PHY master request whose deferral has ended, that is high in any of the
``G + 1`` cycles after a hold goes first. The forced update therefore
starts at the end of the first gap after which the PHY has left ``G + 1``
cycles (151 cycles at any point) without such a request, and a PHY that
always asks again sooner keeps it out for good. You must leave at least
that much between the end of a PHY window and the next PHY request, which
the audio budget asks of the PHY as well. An update that finds a gap in the
audio before it is forced runs as before and is never late. With the reset
values (TICKS of 245,760, which is 10 ms, and ``response`` of 4,096) at
320 MHz and 1x in the large build with ``window_threshold`` at 29,
``t_update`` is 10 ms and 6,758 cycles (21.1 us). A TICKS of 0 forces every
update as soon as it falls due, and the gap then spaces them.

**Audio budget.** The audio latency bound (150 cycles at 320 MHz) counts one
window of the channel together with its payment. With per-bank refresh at
the reset-default timing set the terms are:

.. list-table::
   :header-rows: 1

   * - part
     - cycles
   * - port, arbiter, queue admission, worst bank conflict, ``rcd``, DFI
       registers, read latency, PHY path, burst and return
     - 50
   * - one REFPB on the audio bank, started just before the audio arrived
       (``rfcpb``)
     - 45
   * - a best-effort read and masked write to the same address that the
       audio read depends on (``rtw``, ``wtr``)
     - 18
   * - the drain, ``D`` at its least
     - 12
   * - the window, ``L``
     - 20
   * - the end of the window and the queue's restart
     - 2
   * - total
     - 147

The payment adds no term of its own while it is per-bank. Below the
response time it is kept off the audio bank. After it, its refreshes at ``MPRI_LIMIT`` visit each bank of
a round once and are spaced by at least ``pbr2pbr``, so while eight
``pbr2pbr`` last longer than 150 cycles (232 cycles at the reset values),
the audio bank takes at most one refresh in the wait of one audio request,
which is the REFPB term above. A drain that reads data still in flight at
the hold lasts up to ``D`` (27 cycles at the reset values) and adds up to
``D - 12`` cycles, which the 150 cycles cover only while ``D + L`` is at
most 35. The budget holds for one window per audio request, so the PHY must
space its windows by more than the bound. All-bank refresh (``rfcab``),
a late window payment by REFAB, self-refresh exit, PHY master windows and a
late MR4 poll or ZQ step (Late maintenance) are outside it.

A controller update that is not forced holds an audio request only when the
audio arrives after the update's payment has ended, and it is then the
budget's one window. A forced update has the same hold and a payment that
goes late in the same way as a PHY update, so it is also the budget's one
window. Neither starts within ``G`` cycles of the end of another window's
hold (Controller update deferral), so no audio read waits through a window
and a controller update after it. A PHY update or PHY master request that
follows a controller update is not held back, because its grant bound
counts from the end of that window. As between its own windows, the PHY
must therefore leave more than the bound between the end of a controller
update and its next request, or an audio read that waits through both
windows is outside the bound.
