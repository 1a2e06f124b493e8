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
for the others) has ended. A command sent to several ranks at once (MRW and
SRX with more than one chip select) is checked against each of them.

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
     - above best-effort work, below audio, may close a bank with queued hits
   * - ``MPRI_EXIT``
     - power-down and self-refresh exit
     - above best-effort work, below audio
   * - ``MPRI_LIMIT``
     - refresh whose time left before its postponement limit is below the
       lead of the refresh unit's page
     - above audio
   * - ``MPRI_WINDOW``, ``MPRI_HOLD``
     - initialization, switch and PHY window commands
     - above everything, issued while the queue is held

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

Among the banks of a round that have no queued work, the refresh unit
takes a bank that is closed, or whose PRE is legal, before one that would
still have to wait for ``ras``, ``wr`` or ``rtp``. The scheduler reports
these banks in ``o_bank_ready``.

A readout of MR4 that changes a rank's multiplier corrects the debt for
the time since the MRR, in which the device already counted at the new
rate. A rise adds that time again at the difference of the two rates, and
a fall takes it back. The Readout window section of the refresh unit gives
the ticks that each correction counts, which leave the unit ahead of the
device rather than behind.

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
  is off in its settings no round is owed and ``o_round_done`` stays set,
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
until that refresh is decided. While any channel reports, the real-time
port stops accepting addresses (``o_hold_accept``). The audio that the port
already holds reaches the queue and issues, the refresh is decided on the
freed bank, and the port accepts again two cycles later. Each such pulse
ends with a payment refresh decided, so the payment finishes under unbroken
audio. A pulse lasts no longer than the audio latency bound (150 cycles)
plus the bank's precharge, the refresh decision and three register cycles.
Pulses can follow one another, at most one for each refresh of the payment,
and the port accepts for at least two cycles between two of them. Audio
that arrives during a pulse waits at the port, and the latency bound does
not cover that wait. Once the payment has lasted ``escalate_wait``,
the best-effort ports are held (``o_hold_best_effort``), so that saturating
best-effort work can no longer keep the payment off its banks.
A refresh still owed when the payment ends is kept off waiting audio as
usual, because the steps that follow do not wait for it. The unit then
holds admission, waits until every queue, write data buffer and
in-flight read is empty, holds the queues, precharges every rank and, if the
target point's table entry says so, puts every rank into self-refresh through
``bsl_power``. From then until traffic resumes, refresh and power requests
are paused (``i_maint_enable`` low), and debt keeps growing for ranks that
are not in self-refresh. The unit then runs the clock-generator and PHY
handshakes, swaps the timing bank, exits self-refresh on every rank at once
and plays the target point's MRW table. It opens admission again with the
request of the second-to-last MRW entry (a table of one entry holds its
request back one cycle for this), so that requests held at the ports reach
the queues before the release. It releases the queues in the cycle after
the last MRW is decided (or after its wait), so a queued command can issue
exactly tMRD after it. A PHY master window that arrives during a switch is
granted between the drain and the clock request (``o_quiet``,
``i_window_busy``), so it counts in the blackout.

The two ranks of a channel take turns in the payment. After a refresh at
``MPRI_DRAIN`` or ``MPRI_LIMIT`` the refresh unit offers the other rank's
refresh first, and the same rank goes again only when the other rank has no
refresh of that class. A rank takes at most one REFPB per ``pbr2pbr`` (one
REFAB per ``rfcab``), so the payment gains on the debt only by the
difference between that spacing and a unit at the multiplier in force. You
must therefore keep ``pbr2pbr`` shorter than a unit at the highest
multiplier in use, or the payment of a switch in per-bank mode never ends.
At 40 MHz and 4x with the nominal set, ``pbr2pbr`` is 15 tCK against a unit
of 19.4 tCK, so the payment nets at best one unit per 0.41 us on each rank.

``bsl_init`` runs after every controller reset. It asks ``bsl_freq`` to take
the clock generator and the PHY to the boot point (``o_boot_req``), waits
for firmware's start, and then runs the power-up sequence, the MRW table,
ZQ calibration and the training steps. CKE rises with one PDX to every rank
of a channel, which ``bsl_power`` issues at its request. Refresh and power
start when initialization completes. For a PHY update window it first asks
refresh to pay the debt above the window threshold (``i_pay_window``, class
``MPRI_DRAIN``), so audio entries keep issuing, and holds the queue only
after that. It grants the window once at least 12 cycles have passed and the
channel status shows no read and no write data in flight
(``inflight_empty``, ``wdata_empty``).

The rules that these units keep are:

* Refreshes paid for a switch or a PHY window rank above every best-effort
  entry and below audio, and they may close a bank that has queued hits, so
  a stream of row hits cannot hold a switch off.
* A PHY master window is granted for at most a programmed length. Inside a
  switch it is placed after the drain and counted in the blackout. Outside a
  switch it is deferred for up to a programmed time, waiting for a switch,
  and then runs alone.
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
