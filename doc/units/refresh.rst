Refresh unit
============

``bsl_refresh`` keeps the refresh debt of every rank of one channel in
reference time and asks the scheduler for the refreshes that pay it. It also
polls the temperature of each rank by MRR of MR4 and runs the periodic ZQ
calibration. It issues nothing itself: every command goes through the
channel's maintenance request interface as ``o_req``, held until ``i_ack``,
and the timing unit enforces every spacing, including ``rfcpb``,
``pbr2pbr``, ``rfcab``, ``mrr``, ``zqcal`` and ``zqlat``.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bsl_refresh``
     - one ``bsl_refresh_rank`` per rank, the ZQ sequence, the temperature
       readout and table, the choice among requests and the request register
   * - ``bsl_refresh_rank``
     - the debt accumulator, the debt, the multiplier, the per-bank round,
       the self-refresh round, the temperature poll timer and the refresh
       request of one rank

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_cfg``, ``i_temp_table``
     - in
     - settings and the temperature table, from the register file
   * - ``i_ref_ticks``
     - in
     - reference ticks that elapsed in this cycle
   * - ``i_enable``
     - in
     - initialization complete and no switch blackout. While it is low no
       request is made and a held request is withdrawn.
   * - ``i_timing``, ``i_point``
     - in
     - the timing set and the operating point in force, for the limit lead
   * - ``i_pay_switch``, ``i_pay_window``
     - in
     - pay the debt down before a switch or a PHY window, and for a switch
       also the round owed since the last self-refresh exit
   * - ``i_window_late``
     - in
     - the PHY window has waited its programmed response time, so its
       payment takes the limit class
   * - ``o_switch_ready``, ``o_window_ready``
     - out
     - every rank is ready for the switch or the window (registered, below)
   * - ``i_pay_self_refresh``
     - in
     - the switch's table entry asks for self-refresh
   * - ``o_switch_sr``
     - out
     - a rank is at 4x, so the switch must use self-refresh (registered)
   * - ``i_bank_queued[r][b]``
     - in
     - the queue holds work for the bank
   * - ``i_bank_ready[r][b]``
     - in
     - the bank is closed, or a PRE to it is legal in this cycle
   * - ``i_audio_pending``
     - in
     - the real-time port has accepted audio pieces for this channel that
       the arbiter has not yet taken, or holds an audio write whose pieces
       are not yet formed
   * - ``i_audio_wake``
     - in
     - the real-time port's address valid for this channel
   * - ``i_audio_banks[r][b]``
     - in
     - the real-time port holds accepted audio for the bank that the queue
       has not yet taken
   * - ``i_rank_sr[r]``, ``i_srx[r]``, ``i_sr_want[r]``
     - in
     - rank in self-refresh, self-refresh exit decided, the power unit wants
       self-refresh
   * - ``o_round_done[r]``
     - out
     - self-refresh entry allowed: the refresh round owed since the last
       self-refresh exit has issued and the rank has the lead plus ``xsr``
       left, or refresh is off
   * - ``o_wake[r]``
     - out
     - the rank must leave power-down for a command that is due
   * - ``o_req``, ``i_ack``
     - out, in
     - the request (registered, with an MRR masked while ``i_pay_switch`` is
       set or ``i_enable`` is low) and its acknowledge in the decision cycle
   * - ``o_limit_banks[r][b]``
     - out
     - targets of ranks at the limit class that wait behind the held
       request, kept free of best-effort work by the scheduler (registered)
   * - ``i_mrr``
     - in
     - MRR readout from the datapath
   * - ``o_status``
     - out
     - debt, multiplier shift and last readout per rank
   * - ``o_err_range``, ``o_err_miss``
     - out
     - one-cycle error events of the temperature table
   * - ``o_err_refresh_miss``
     - out
     - one-cycle event when a rank starts to have no refresh mode that
       keeps pace

Debt
----

Debt is counted per rank in per-bank units. It starts at zero on the first
rise of ``i_enable`` after reset and then grows with reference time, also
while ``i_enable`` is low. It holds while the rank is in self-refresh
(``i_rank_sr``). An acknowledged REFPB pays one unit and a REFAB pays eight.
Clearing ``enable`` in the settings clears the debt and its remainder.

A unit falls due every ``refi_unit`` sixteenths of a reference tick at the
normal rate, and every ``refi_unit * 2 ** -shift`` sixteenths at the
multiplier in force. The accumulator avoids both the fraction and a divider
by scaling the time instead of the unit: each reference tick adds ``16 * 2
** shift`` and a unit costs ``refi_unit``.

.. list-table::
   :header-rows: 1

   * - shift
     - multiplier
     - added per tick
   * - -2
     - 0.25x
     - 4
   * - -1
     - 0.5x
     - 8
   * - 0
     - 1x
     - 16
   * - +1
     - 2x
     - 32
   * - +2
     - 4x
     - 64

Each cycle the accumulator adds ``i_ref_ticks`` times this value. When the
sum reaches ``refi_unit``, one unit is added to the debt and ``refi_unit``
is subtracted, so the remainder is kept exactly. At most one unit comes out
per cycle. What a long cycle adds beyond that stays in the accumulator and
comes out one unit per cycle in the cycles that follow. A change of
multiplier applies from the next tick on and keeps the remainder, which is
the fraction of a unit that has already elapsed.

The default ``refi_unit`` of 191 gives one unit every 11.94 ticks
(0.486 us, a tREFI of 3.886 us over eight, just under the nominal 3.904 us),
and about three ticks per unit at 4x. The smallest
legal value is 64, at which a unit costs exactly one tick at 4x, so the debt
never grows faster than one unit per tick. That is the limit of the
arithmetic. Whether the device keeps up at such a rate depends on tREFI
against ``pbr2pbr``. Because the controller clock is at least 40 MHz, a
cycle carries at most 0.61 ticks on average, and the one-unit-per-cycle
output always catches up. The accumulator is 18 bits wide and saturates, so
a value below 64 cannot wrap it, but the counted debt then lags reference
time. An assertion checks the range.

A stretched cycle can carry up to 15 ticks, which at 4x and ``refi_unit`` 64
is 15 units. They come out over the next 15 cycles (0.4 us at 40 MHz), while
the remainder carries on. Such a cycle only comes in a switch, after the
debt was paid down to ``switch_threshold``. The limit class (below) counts
the accumulator as well as the debt, so it sees these units as soon as the
ticks arrive, before they come out.

The debt is a signed 8-bit count (``DEBT_W``). It saturates at +127, and it
never falls below ``-pullin_limit`` because a refresh is only requested when
paying it keeps the debt above that (below).

Requests and priorities
-----------------------

The refresh request of a rank is made when paying it keeps the debt one unit
inside the pull-in limit (``debt - pay >= 1 - pullin_limit``, with ``pay`` 1
or 8) and the rank is not in self-refresh. The spare unit covers the
tick that the reference crossing can still hold when the device is paid.

A plain pull-in, made while the debt is 0 or below and not for the round
owed since the last self-refresh exit (below), stops eight units inside the
limit, the spare unit included: ``debt - pay >= 8 - pullin_limit``. The
debt holds in self-refresh, and an idle rank would otherwise have pulled in
to the limit before it entered, so that the round owed after the exit could
only follow reference time. From the plain pull-in floor seven refreshes of
the round go back to back, and the eighth (or a REFAB) waits for one more
unit. With ``pullin_limit`` of 8 or less there is no plain pull-in. The
same units also absorb the time that the fallback count adds while the
reference domain is in reset, since it rounds toward more refresh.

The class of the request follows the first condition that holds:

.. list-table::
   :header-rows: 1

   * - condition
     - class
   * - debt of 1 or more and time left below the lead (below), or
       ``i_pay_window``, ``i_window_late`` and debt above
       ``window_threshold``
     - ``MPRI_LIMIT``, above audio
   * - ``i_pay_switch`` and debt above ``switch_threshold``,
       ``i_pay_switch`` and the round after the last exit not done, or
       ``i_pay_window`` and debt above ``window_threshold``
     - ``MPRI_DRAIN``, above best-effort work, below audio
   * - debt above 0, and a cold target (below) or a debt of at least half
       ``postpone_limit``
     - ``MPRI_POSTPONED``, below queued best-effort work
   * - the rank has had no queued work for 8 ticks and has a cold target,
       or the power unit wants self-refresh and the round after the last
       exit is not done
     - ``MPRI_BACKGROUND`` (pull-in)

A bank is warm while it has queued work and for 8 to 16 ticks after, and
cold otherwise. In per-bank mode a cold target is a cold bank not yet
refreshed in the round, and in all-bank mode it is a rank with no warm bank.
A bank that has just been used is likely to be used again, so refreshing it
would hold the next access for ``rfcpb``. A small debt therefore waits for a
cold bank, and pull-in waits for 8 ticks (0.33 us) of an idle rank, so that
the short gap between two bursts is not taken for idle time. The idle time
counts from the start of the debt, so the first refresh comes at least 8
ticks after initialization. From half the postponement limit on, a postponed
refresh goes to a warm bank with no queued work as well.

Only ``MPRI_LIMIT`` refresh may start on the bank or rank of a waiting
audio request. Every refresh below it, and every MRR and ZQ step, whether
escalated or not, is kept off that bank or rank in these ways:

* From the cycle in which its entry is in the queue (or is being admitted),
  the scheduler decides no such REFPB on the audio entry's bank and no such
  REFAB, MRR or ZQ step on its rank, nor the PRE or PREA that would close
  them, until the entry's last column command has been decided.
* Before that, from the cycle after the address handshake, the real-time
  port marks the banks of the request in ``i_audio_banks``, which the
  scheduler treats in the same way. The unit counts these banks as having
  queued work, so a refresh picks another bank and a held drain REFPB on
  one of them is built again.
* While ``i_audio_pending`` or ``i_audio_wake`` is set, and for two cycles
  after, no refresh below ``MPRI_DRAIN`` and no MRR or ZQ step below
  ``MPRI_LIMIT`` is requested, and a held one is withdrawn. In those cycles
  an audio request is on its way to the queue, where the scheduler cannot
  yet see its bank. The address valid counts because the port raises
  pending only in the cycle after the handshake, and a request held at the
  handshake would otherwise be decided in that cycle.

A PHY window's payment at ``MPRI_DRAIN`` (``i_window_late`` low) yields to
audio like a postponable refresh: it is withdrawn while audio is on its way,
as the rows above say. Other drain refresh, which pays for a switch or is a
pull-in escalated past its wait, is not withdrawn while audio is on its way. It is
kept off the banks of that audio only. The audio port stays busy for long
stretches at 40 MHz, and a payment held back on every bank kept the debt
above ``switch_threshold`` for good, so the switch never started. A held
drain REFPB whose bank takes queued work or waiting audio is built again in
every such cycle, so it moves to another bank of the round that is free, if
there is one.

Limit lead
~~~~~~~~~~

The unit raises a refresh to ``MPRI_LIMIT`` only when the reference time
left before its rank's debt would pass ``postpone_limit`` is shorter than
the lead, the longest time that such a refresh can take to reach the
device. Until then a refresh can be postponed, so audio never waits for it.

The time left counts the debt and the fraction of the next unit that is in
the accumulator. With ``k = postpone_limit + 1 - debt``, a multiplier shift
``s`` and the accumulator ``acc``, it is ``(k * refi_unit - acc) / (16 * 2
** s)`` reference ticks. The device is over the limit when it reaches 0.

The lead is derived from the timing set in force, in tCK of the operating
point in force, and from the settings:

.. list-table::
   :header-rows: 1

   * - term
     - per-bank mode (tCK)
     - all-bank mode (tCK)
   * - ``close``
     - ``max(ras, wr + 8, rtp + 8) + rppb``
     - ``max(ras, wr + 8, rtp + 8) + max(rppb, rpab)``
   * - ``wait``
     - ``max(close, rfcpb, pbr2pbr, cke + xp, zqlat, mrd, mrr) + faw``
     - ``max(close, rfcab, cke + xp, zqlat, mrd, mrr)``
   * - ``path``
     - ``R * (wait + 16) + 32``
     - ``R * (wait + 16) + 32``

``R`` is the number of ranks of the channel (1 in the small build, 2 in the
large one). The lead, in sixteenths of a reference tick at operating point
``p`` (controller clock ``320 / 2 ** p`` MHz), is::

   lead16 = ceil(5 * path * 2 ** p / 16) + 16
   lead_ns = lead16 * 2.5431

A tCK at point ``p`` is ``0.3072 * 2 ** p`` sixteenths of a tick, which the
unit rounds up to ``5/16 * 2 ** p`` so that it needs only shifts and adds.
It derives the lead over two cycles, and the timing set and the point only
change in a switch, while refresh is paused.
The unit raises the class when ``4 * (k * refi_unit - acc)`` is below
``lead16 * 2 ** (s + 2)``, and always once the debt has passed
``postpone_limit``. It never raises a refresh with a debt of 0 or less.
It compares for ``k`` up to 16. For a larger ``k`` it takes the compare of
``k`` = 16, so a lead longer than 16 units raises every refresh with a debt
of 1 or more to the limit class, early rather than late.

A refresh, MRR or ZQ step that reaches the DFI on the bank or rank of an
audio entry in the queue while the time left exceeds ``lead_ns`` is
therefore an error, unless the lead is longer than 16 units. The same holds
for an audio request that the port has accepted and the queue has not yet
taken. The unit counts ticks up to one tick and four cycles
after their reference edges, so the time left in real time is never longer
than the unit's. This does not hold while the reference domain is in reset,
nor after it for as long as the fallback count has run ahead of real time.
A check against the device model holds only when the model's tREFI is
exactly ``refi_unit / 2`` reference ticks (3.886 us for 191), the tREFI
that the unit counts. With a longer tREFI in the model, its debt falls
behind the unit's over a long run.

The debt holds for the ticks whose edges fall from the cycle of the SRE on
the DFI up to the cycle of the SRX on the DFI, as the device's accounting
does (Maintenance, Reference time, in the specification). The unit delays
``i_rank_sr`` by five cycles and its start by four to place them. The
reference period that contains each SRE and each SRX is still split
between the two counts. An SRX can leave the unit's time left shorter than
the device's by up to one tick and one cycle of the point in force (44 ns at
320 MHz, 66 ns at 40 MHz), and an SRE can leave it longer by as much. The
start can leave it shorter by up to one tick. These differences add up over
successive self-refreshes, so a check against the device model must allow
the lead plus one tick and one cycle for each SRX since the start, and one
tick for the start.

The terms cover the worst case, which is a large-build channel in which both
ranks reach the lead in the same cycle:

* ``close`` is the time to close the target bank (REFPB) or rank (REFAB)
  that took an ACT, a WR of BL32 or a RD of BL32 in the cycle before the
  request was visible. From then on the scheduler sends no other command to
  it.
* ``wait`` is the longest spacing that the refresh can still meet: the
  close, the same bank's or another bank's refresh (``rfcpb``,
  ``pbr2pbr``, ``rfcab``), a power-down exit (``cke``, then ``xp``), a ZQ
  latch, MRW or MRR on the rank, and for REFPB the four-activate window of
  ACTs sent to other banks meanwhile. These run alongside each other.
* 16 tCK per rank are four cycles: the request register, the wake of a rank
  in power-down, and the rounding of the spacings to whole cycles and to
  the CA bus.
* ``R`` rank terms, because the unit has one request register. When both
  ranks reach the lead together, the second rank's request is presented
  only after the first is decided, and its bank may take new commands until
  then. The choice after a limit refresh starts with the other rank (see
  Choice among requests), so a rank at the limit class waits behind at most
  one refresh of the other rank.
* 32 tCK are eight cycles: four of the reference crossing, one of the
  accumulator, one because the class is raised in the first cycle in which
  the time left is below the lead, and the two from decision to DFI.
* 16 sixteenths are one tick, the most that the tick count can lag the
  reference edges.

With the reset-default timing set at 320 MHz and 1x, the lead is 181
sixteenths (0.46 us, 0.95 units) in the large build and 104 sixteenths
(0.26 us, 0.54 units) in the small build, in per-bank mode. In all-bank mode
it is 261 and 144 sixteenths. At 40 MHz, a set with ``close`` of 27 and
``wait`` of 34 tCK gives 346 sixteenths in the large build (0.88 us, 7.2
units of 122 ns at 4x).

The lead covers one refresh per rank. At a high multiplier and a slow point
the debt of a busy rank can stay inside the lead for long stretches, and
every unit is then paid at the limit class as it falls due. The limit holds
in that state only while each rank is refreshed at least once per unit on
average. The two ranks of a channel take turns, and a rank's refreshes at
the limit class are spaced by ``pbr2pbr`` (or ``rfcab``), plus the close of
the next target when it took a command just before it was chosen.

With the nominal timing set at 40 MHz and 4x, a unit is 19.4 tCK, and
``pbr2pbr`` of 15 tCK spaces a rank's refreshes by four cycles (16 tCK).
A target that took a WR needs ``max(ras, wr + 8, rtp + 8) + rppb`` = 18 tCK
to close. If the target of the rank that waits behind the other rank's
refresh could take a WR until its own request is presented, the closes of
the two ranks would run one after the other, 68 tCK for a pair against
38.8 tCK for two units. The unit therefore names, on ``o_limit_banks``, the
target of every rank at the limit class other than the one whose request
it presents, and the scheduler issues no best-effort command to those
banks (REFPB) or ranks (REFAB). Audio is not held back by it. The closes
then run side by side, and a pair takes at most ``18 + 2 * 16`` = 50 tCK.
The bank choice also avoids closes where it can: it takes a cold bank,
then a bank with no queued work that is ready (closed, or with its PRE
legal), and only then a bank that still has to close.

The lead does not cover time in which the unit may not refresh at all. A
switch pays for its blackout (see Switch and PHY windows). A PHY window is
preceded by payment down to ``window_threshold``, and you must keep
``window_threshold``, plus the units that accrue over the window, plus the
lead in units, at or below ``postpone_limit``. The debt holds in
self-refresh, so the exit (``xsr``) is not part of the lead. Instead the
entry waits until the rank has the lead plus ``xsr`` left (see Self-refresh
round).

In per-bank mode (``per_bank`` set) a REFPB pays one unit. In all-bank mode
a REFAB pays eight, so a REFAB is only requested while the debt is at least
``9 - pullin_limit``. You must program ``postpone_limit + pullin_limit`` of
at least 8 plus the lead in units, rounded up, in all-bank mode, or a REFAB
at the limit class would break the pull-in limit and is not requested.

Refresh mode
------------

``per_bank`` selects per-bank refresh. Each rank checks at every change of
its multiplier, and of the timing set, whether per-bank refresh keeps pace
(Maintenance, Refresh mode and pace, in the specification). The spacings
``pbr2pbr``, ``rfcpb`` and ``rfcab`` are taken to sixteenths of a tick like
the lead, registered, and compared four times over with the unit at the
rank's next multiplier. A rank that cannot keep pace per-bank requests
REFAB at the limit class and for every payment, and takes the all-bank
lead, while its postponed and pull-in refreshes stay per-bank. The unit
also takes ``NUM_RANKS`` times the per-bank wait plus 16 tCK, rounded up to
whole cycles, to sixteenths (the turn), and a rank for which the turn is
not below a unit pays a late PHY window with REFAB, where the pull-in limit
leaves room for eight units. A rank for
which ``rfcab`` reaches eight units raises ``o_err_refresh_miss`` once, with
its rank in ``port`` and its shift in ``info``, and counts as ready for a
switch, a PHY window and self-refresh entry from then on.

Per-bank rounds
---------------

Per-bank refreshes go in rounds. A round refreshes each of the eight banks
once, in any order, and no bank is refreshed twice in one round. The unit
keeps the banks of the current round in a mask. The next bank is the lowest
bank not yet in the round that is cold, else the lowest that has no queued
work and is ready (``i_bank_ready``), else the lowest that has no queued
work, else the lowest not yet in the round. A bank that has just taken a
write has no queued work but would hold the refresh for ``wr``, which is
why a ready bank goes first. The bank is chosen when the request is made.
A per-bank refresh that would fall on a bank with queued
work, such as the bank of an audio entry, therefore goes to another bank of
the round while there is one.

A REFAB ends the round, and so does a self-refresh exit, since the device
refreshes every bank in self-refresh.

Self-refresh round
------------------

A self-refresh exit (``i_srx[r]``) drops ``o_round_done[r]`` and starts a
new round. While ``enable`` is clear in the settings no round is owed:
``o_round_done[r]`` stays set through an exit, and a round that was owed
when refresh was turned off is dropped, so self-refresh entry and a switch
through self-refresh never wait for it. Turning refresh on again starts
with no round owed. ``o_round_done[r]`` rises again when that round completes (eight
REFPBs, one per bank) or when one REFAB issues on the rank. The power unit
does not enter self-refresh while it is low.

``o_round_done[r]`` is also low while the rank, awake, has less time left
than the lead plus ``xsr`` (``lead_exit``), so that a refresh that falls due
just after the exit can still reach it in time. ``xsr`` is taken in tCK of
the point in force and scaled like the lead, ``ceil(5 * xsr * 2 ** p / 16)``
sixteenths, and the compare is the limit compare with ``lead_exit`` in place
of the lead, with the same 16-unit cap. While ``i_sr_want[r]`` is set and
the rank is short of ``lead_exit``, it requests refresh as for the round
below, until enough is paid. A rank whose next refresh would pass the
pull-in limit is never held, so entry cannot wait for good.

While ``i_sr_want[r]`` or ``i_pay_switch`` is set and the round is not done,
the rank requests the rest of the round back to back, down to one unit
inside the pull-in limit rather than to the floor of a plain pull-in. For
``i_sr_want[r]`` alone the class is ``MPRI_BACKGROUND`` or the class its
debt gives. For ``i_pay_switch`` it is at least ``MPRI_DRAIN``, so the round
is paid while traffic still runs and the switch's self-refresh entry after
the drain does not wait for it. Plain pull-in leaves room for most of the
round (above), so the round waits for reference time only for its last unit,
or when an earlier round already used that room.

Choice among requests
---------------------

The unit has one request register. Each cycle it takes the candidate of the
highest class from these sources, the first in this order on a tie: the
refresh of each rank, starting with the rank after the one that was
refreshed last, then the MRR of rank 0, the MRR of rank 1, and the ZQ
sequence. Two ranks at the drain or limit class therefore take turns.

A request is held until it is acknowledged. In the acknowledge cycle the
next request is chosen from the sources as they will be after the
acknowledge. The refresh of the acknowledged rank is rebuilt from its debt
less the payment and its round with the bank added, and an acknowledged MRR
or ZQ step is left out. After a refresh at the drain or limit class, the
refresh sources are taken in order from the rank after the acknowledged one,
so a rank does not follow its own refresh while the other rank waits at the
same class. It would then wait out ``pbr2pbr`` with the register, and the
other rank would lose a refresh meanwhile. After any other acknowledge the
order is the one of the cycle, and one rank can pay several refreshes back
to back. The next request is presented in the cycle after the decision, so
back-to-back refreshes of one rank can meet ``pbr2pbr`` or ``rfcab`` at
their smallest value.

A held request is replaced when a candidate of a higher class appears, which
may name another rank, bank or command. It is withdrawn, and replaced by the
best remaining candidate, when ``i_enable`` falls (then with nothing), when
its rank enters self-refresh (the scheduler cannot acknowledge it then),
when its enable bit in the settings is cleared, when it is a refresh below
``MPRI_DRAIN`` or an MRR or ZQ step below ``MPRI_LIMIT`` and an audio
request is on its way to the queue, or when it is a drain REFPB whose bank
has taken queued work or waiting audio (then with the rank's new
candidate). A poll held when ``i_enable`` falls is also masked on ``o_req``
in that cycle, so that no MRR is decided in the first cycle of a PHY
window's hold. A refresh held then can still be decided in that cycle.

Escalation
----------

ZQ, MRR and pull-in refresh are ``MPRI_BACKGROUND`` and can wait forever
under unbroken traffic or behind other refreshes. After ``escalate_wait``
ticks each of them is raised to ``MPRI_DRAIN``, above best-effort work and
below audio, so that none of them passes audio. An MRR counts the reference
ticks since its poll fell due, and a ZQ start the ticks since the sequence
fell due, so that the second rank keeps its interval too. A ZQ latch counts
from the acknowledge of its start instead, because an escalated latch closes
the rank to best-effort work while it waits for ``zqcal``. An escalated MRR
or ZQ step replaces any held request of a lower class. The MR4 poll of a
rank that no refresh mode keeps pace with (``o_err_refresh_miss`` above) is
escalated as soon as it falls due, because only a readout that lowers the
multiplier ends the miss. With two ranks at 4x, postponed refresh and
pull-in otherwise kept such a poll off the DFI for over 40 us. A held
``MPRI_BACKGROUND`` refresh (pull-in or the self-refresh round) counts the
ticks it has been held and is raised in place. A postponed refresh does not
escalate by time, because time takes it to the limit class. The default
of 2,048 ticks is 83 us, against 4 ms for temperature polling and 100 ms for
ZQ calibration.

Temperature polling
-------------------

Each rank has an interval timer on reference time. Every ``temp_interval``
ticks (4 ms by default), from the first rise of ``i_enable``, the rank owes
an MRR of MR4. The timer restarts when the poll falls due, so a late poll
does not move the next one. The request is ``MPRI_BACKGROUND``, with chip
select of the rank and ``mr_addr`` 4.

No poll is requested while ``i_pay_switch`` is set, and a poll held when
it rises is masked on ``o_req`` and withdrawn, so no MR4 poll is decided from
a switch request to the release. A poll that falls due meanwhile goes out
after the release.

The first readout for that rank on ``i_mrr`` after the acknowledge is looked
up in the table in the cycle it arrives. The first valid entry for which
``(data & mask) == (match & mask)`` gives the new shift, which applies to
the ticks counted from the next cycle on. Nothing is made up or taken back
for the time between the MRR and the readout, and the accumulator keeps its
remainder. The specification (Maintenance, Temperature multiplier) gives
the depths that place the first tick at the new multiplier in real time. An entry marked ``out_of_range`` still
gives its shift and also raises ``o_err_range``. No matching entry raises
``o_err_miss`` and keeps the shift. Both events carry the readout in
``info``, the rank in ``port`` and 0 in ``addr``. The last readout of each
rank is kept for ``o_status`` whatever the table gives. The controller does
not interpret the value in any other way.

A rank in self-refresh is not polled until it leaves. With the reset table,
which has no valid entry, every readout raises ``o_err_miss``.

ZQ calibration
--------------

Every rank of a channel shares one calibration resistor, so ranks are
calibrated one at a time. Every ``zq_interval`` ticks (100 ms by default)
one sequence runs in this order:

#. ZQ start to rank 0.
#. ZQ latch to rank 0, requested as soon as the start is acknowledged. The
   timing unit holds it for ``zqcal`` after the start.
#. ZQ start to rank 1, after the latch of rank 0 is acknowledged.
#. ZQ latch to rank 1.

The one-rank build runs the first two steps only. A rank in self-refresh is
skipped. If it enters self-refresh between its start and its latch, the
latch is dropped, since the device discards the calibration in self-refresh.
The interval timer restarts when the sequence begins.

Wake and power-down
-------------------

``o_wake[r]`` asks the power unit to bring the rank out of power-down. It is
set for MRR and ZQ requests, for refresh requests at ``MPRI_DRAIN`` and
above, while the switch or window payment needs the rank, and while the
self-refresh round is wanted. It is also set from the moment the rank's
refresh reaches the limit class until its debt falls to 0, so a rank that
sleeps is woken
once per ``postpone_limit`` units and then pays its debt and pulls in,
instead of waking for every unit. It is never set for a rank in
self-refresh, nor while ``i_enable`` is low, so that no power-down exit
lands in a switch or a PHY window.

Switch and PHY windows
----------------------

``o_switch_ready`` is set when every rank has completed the round owed
since its last self-refresh exit, and its debt is at or below
``switch_threshold`` and low enough to cover the blackout (below).
``o_window_ready`` is set when the debt of every rank is at or below
``window_threshold``. A rank in self-refresh counts as ready for both,
because its debt does not grow there. Both are registered, one cycle after
the debt, and ``o_switch_ready`` is also low while any rank's MR4 poll waits
for its readout, so that a switch payment does not end before a readout
that can raise the multiplier. While ``i_pay_switch`` or ``i_pay_window`` is
set, a rank that is not ready requests at ``MPRI_DRAIN``. A switch is paid
with REFAB also in per-bank mode, where the pull-in limit leaves room for
eight units, except a refresh that has reached the limit class.

A switch through self-refresh needs no payment for its blackout, because
the debt holds there. The unit counts a switch as one through self-refresh
while ``i_pay_self_refresh`` is set (the target point's table entry) or
while any rank of the channel is at 4x, and shows the second on
``o_switch_sr``, registered with ``o_switch_ready``, so that the switch unit
enters self-refresh for it. At 4x the payment target is raised to
``postpone_limit - 19`` where ``switch_threshold`` is lower.

A switch without self-refresh pauses refresh for up to 4 us, the blackout
limit of the specification, while the debt keeps growing at the multiplier
in force. The unit counts the units of 4 us (1573 sixteenths of a tick) at
1x by comparing 1573 with the first 17 multiples of ``refi_unit``, which
gives ``B = ceil(1573 / refi_unit)``, and scales ``B`` by the multiplier
with shifts, rounding up. One spare unit covers the cycles between the last
payment and the pause::

   blackout = ceil(B * 2 ** shift) + 1

A rank is short of the blackout when the limit compare of the lead (Limit
lead), made for a debt of ``debt + blackout`` with the accumulator as it is,
finds the time left below the lead, or the debt past ``postpone_limit``.
While ``i_pay_switch`` is set, a short rank requests at ``MPRI_DRAIN``, also
with a debt of 0 or below, down to one unit inside the pull-in limit. The
payment target is therefore the lower of ``switch_threshold`` and the debt
that still leaves the lead after 4 us. With the reset settings at the
reset-default timing set and 320 MHz it is:

.. list-table::
   :header-rows: 1

   * - shift
     - ``blackout`` (units)
     - target (debt)
   * - -2, -1, 0, +1
     - 4, 6, 10, 19
     - 8 (``switch_threshold``)
   * - +2
     - 37, not paid
     - 13 (``postpone_limit - 19``), through self-refresh

A rank whose next refresh would pass the pull-in limit counts as ready,
so that the switch never waits for a payment that cannot be made. To keep
the postponement limit through the blackout, you must therefore program
``postpone_limit + pullin_limit`` of at least ``blackout`` plus the lead in
units plus 1 at the highest multiplier in use, and a ``refi_unit`` of 93 or
more. Below 93 the unit takes ``B`` as 31, which no payment covers. The
compare uses the lead of the point in force, and a switch into a slower
point has a longer lead after it.

While both ranks of a channel pay, they take turns (see Choice among
requests), so their REFABs overlap. The specification (Maintenance, Switch
and initialization) bounds the payment, the drain and the blackout.

Settings
--------

.. list-table::
   :header-rows: 1

   * - field
     - meaning
     - range
   * - ``enable``
     - refresh on. Clearing it clears the debt and the round owed.
     -
   * - ``per_bank``
     - REFPB rounds, else REFAB
     -
   * - ``refi_unit``
     - sixteenths of a tick per unit at 1x
     - 64 or more
   * - ``postpone_limit``, ``pullin_limit``
     - debt limits in units
     - sum at least 11 in all-bank mode
   * - ``temp_enable``, ``temp_interval``
     - MR4 polling and its interval in ticks
     -
   * - ``zq_enable``, ``zq_interval``
     - ZQ calibration and its interval in ticks
     -
   * - ``escalate_wait``
     - ticks before a background request escalates
     -
   * - ``switch_threshold``
     - debt to reach before a switch
     - ``postpone_limit - 24`` or more
   * - ``window_threshold``
     - debt to reach before a PHY window
     -

Assertions
----------

Every assertion is disabled during reset.

.. list-table::
   :header-rows: 1

   * - module
     - assertion
     - checks
   * - ``bsl_refresh``
     - ``a_ack_needs_request``
     - an acknowledge comes only for a valid request on ``o_req``
   * - ``bsl_refresh``
     - ``a_no_poll_in_switch``
     - no MRR on ``o_req`` while ``i_pay_switch`` is set or the unit is
       paused
   * - ``bsl_refresh``
     - ``a_request_held``
     - a request that is not acknowledged or withdrawn stays valid and its
       class does not fall (checked while the settings are stable)
   * - ``bsl_refresh``
     - ``a_one_rank``
     - a request names exactly one rank of the build
   * - ``bsl_refresh``
     - ``a_quiet_disabled``
     - no request in the cycle after ``i_enable`` is low
   * - ``bsl_refresh``
     - ``a_refi_unit_range``
     - ``refi_unit`` is at least 64 while refresh is on
   * - ``bsl_refresh_rank``
     - ``a_pullin_limit``
     - the debt stays at or above ``-pullin_limit``
   * - ``bsl_refresh_rank``
     - ``a_round_never_full``
     - the round mask is cleared when the eighth bank is refreshed
   * - ``bsl_refresh_rank``
     - ``a_no_round_off``
     - no round is owed in the cycle after refresh is off
   * - ``bsl_refresh_rank``
     - ``a_switch_pays_all``
     - a switch payment below the limit class is a REFPB only where the
       pull-in limit leaves no room for a REFAB
   * - ``bsl_refresh_rank``
     - ``a_shift_range``
     - a shift from the table is within -2 to +2

Limitations
-----------

* A refresh paid for a PHY window waits while audio holds its bank (REFPB)
  or rank (REFAB). Under unbroken audio traffic to every bank of a rank, the
  payment, and with it the window, waits until the traffic breaks or the
  PHY withdraws its request. A switch stops the real-time port accepting
  while it pays (Operating-point switch, Switch sequence), so its payment
  completes.
* The port marks every bank between the first and the last byte of a
  burst, and every bank of the rank when the burst crosses the bank field's
  group or, with bank hashing, changes the hashed row bits. A long burst
  can therefore hold a bank that none of its pieces uses until it has been
  cut into pieces.
* The switch payment covers the blackout with the lead of the point in
  force. After a switch into a slower point the lead is longer, and the
  debt after the blackout can be closer to the limit than the new lead.
* A held ``MPRI_POSTPONED`` REFPB keeps its bank if work for that bank is
  queued after the request was made. It then waits for the bank to drain or
  for the refresh to reach the limit class, and holds back the other refresh,
  MRR and ZQ requests of the channel at its class or below meanwhile.
* The first readout of a rank after its MRR is acknowledged is taken as the
  temperature. An MRR of the same rank issued just before it by another
  unit would be taken in its place.
* A channel whose ranks are below 4x pays for the blackout even when a
  rank of another channel sends the switch through self-refresh.
* A late PHY window payment by REFAB holds audio on its rank for ``rfcab``,
  which the audio latency bound does not cover.
* An MR4 poll, escalated or not, never goes ahead of a limit-class refresh.
  Where neither per-bank nor all-bank refresh keeps pace on both ranks of a
  channel, their limit-class REFABs can follow one another without a gap in
  the request register, and the poll then waits until the debt falls below
  the lead, which at the multiplier in force it does not.
