Refresh unit
============

``bsl_refresh`` keeps the refresh debt of every rank of one channel in
reference time and asks the scheduler for the refreshes that pay it. It also
polls MR4 of each rank for the temperature and runs the periodic ZQ
calibration. It issues nothing itself. Every command goes through the
channel's maintenance request interface as ``o_req``, held until ``i_ack``,
and the timing unit enforces every spacing (``rfcpb``, ``pbr2pbr``,
``rfcab``, ``mrr``, ``zqcal``, ``zqlat``).

The unit contains one ``bsl_refresh_rank`` per rank, which holds the debt,
its accumulator, the multiplier, the per-bank round, the self-refresh round,
the poll timer and the refresh candidate of the rank. ``bsl_refresh`` adds
the ZQ sequence, the temperature table, the choice among candidates and the
request register.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_cfg``, ``i_temp_table``, ``i_timing``, ``i_point``
     - in
     - settings, temperature table, and the timing set and operating point
       in force
   * - ``i_ref_ticks``
     - in
     - reference ticks of this cycle
   * - ``i_enable``
     - in
     - initialization complete and no pause. While it is low no request is
       made and a held one is withdrawn.
   * - ``i_pay_switch``, ``i_pay_window``, ``i_window_late``,
       ``i_pay_self_refresh``
     - in
     - pay the debt down for a switch or a PHY window, the window has waited
       its response time, the switch will use self-refresh
   * - ``i_switch_point``, ``i_switch_xsr``
     - in
     - target point of the switch and ``xsr`` of its timing set
   * - ``o_switch_ready``, ``o_window_ready``, ``o_switch_sr``
     - out
     - every rank is ready for the switch or the window, a rank is at 4x
       (registered)
   * - ``i_bank_queued``, ``i_bank_ready``
     - in
     - per rank and bank, the queue holds work for it, and it is closed or
       its PRE is legal in this cycle
   * - ``i_audio_pending``, ``i_audio_wake``, ``i_audio_banks``
     - in
     - the real-time port holds audio not yet taken (or an audio write not
       yet split), its address valid, and the banks of its accepted audio,
       all three held low by the channel while a switch holds the queues
   * - ``i_rank_sr``, ``i_srx``, ``i_sr_want``, ``o_round_done``
     - in, out
     - per rank, in self-refresh, SRX decided, self-refresh wanted, and
       self-refresh entry allowed (see Self-refresh round)
   * - ``o_wake``
     - out
     - per rank, leave power-down for a due command
   * - ``o_req``, ``i_ack``
     - out, in
     - the registered request and its acknowledge in the decision cycle
   * - ``o_limit_banks``
     - out
     - targets of limit-class ranks that wait behind the held request
   * - ``i_mrr``, ``o_status``
     - in, out
     - MRR readout, and per rank the debt, shift and last readout
   * - ``o_err_range``, ``o_err_miss``, ``o_err_refresh_miss``
     - out
     - one-cycle error events

Debt
----

Debt is counted per rank in per-bank units. It starts at zero on the first
rise of ``i_enable`` after reset and then grows with reference time, also
while ``i_enable`` is low, except while the rank is in self-refresh
(``i_rank_sr``). An acknowledged REFPB pays one unit and a REFAB pays eight.
Clearing ``enable`` in the settings clears the debt, its remainder and the
carry of split periods (see Split periods).

A unit falls due every ``refi_unit / 2 ** shift`` sixteenths of a reference
tick, where ``shift`` runs from -2 (0.25x) to +2 (4x). To avoid a divider
the accumulator scales the time instead of the unit. Each tick adds ``16 *
2 ** shift`` (4 to 64), and when the sum reaches ``refi_unit`` one unit is
added to the debt and ``refi_unit`` is subtracted. At most one unit comes out
per cycle, and what a long cycle adds beyond that comes out one per cycle
after it. A new multiplier applies from the next tick and keeps the
remainder.

The reset value of ``refi_unit`` (191) gives one unit every 11.94 ticks, a
tREFI of 3.886 us against the nominal 3.904 us. The smallest legal value
is 64, at which a unit costs exactly one tick at 4x. Because the controller
clock is at least 40 MHz, a cycle carries at most 0.61 ticks on average and
the output always catches up. The accumulator is 18 bits wide and
saturates, so a smaller value cannot wrap it but makes the debt lag
reference time. ``a_refi_unit_range`` checks the range.

A stretched cycle can carry up to 15 ticks, which is 15 units at 4x and
``refi_unit`` 64. They come out over the next 15 cycles (0.4 us at 40 MHz).
Such a cycle only comes in a switch, after the payment, and the limit class
counts the accumulator as well as the debt, so it sees them at once.

The debt is a signed 8-bit count (``DEBT_W``) that saturates at +127. It
never falls below ``-pullin_limit``, because a refresh is requested only
where paying it keeps the debt above that. A write that lowers
``pullin_limit`` or ``postpone_limit`` can leave the debt outside the new
limit. The debt then returns by time or by limit-class refresh, and no
refresh is decided that would take it further out, except one presented in
the first cycle after the write, which was built under the old limit.

Split periods
~~~~~~~~~~~~~

The device starts, pauses and resumes its accounting at an instant, while
the unit counts whole reference ticks. The period that holds the start, an
SRE or an SRX is therefore split, and each rank carries the part that the
count has not taken.

Each rank times the part of the current reference period that falls in
normal mode, in 1/48 of a 320 MHz cycle. In these units a tick of
24.576 MHz is exactly 625 and a cycle at point ``p`` is ``48 * 2 ** p``,
so the timing needs no divide, and a part timed before a switch through
self-refresh adds to one timed after it as it is. A reference edge is seen
at the start of the cycle that holds it, up to a cycle late, so the rank
takes half a cycle off where accrual stops and adds half a cycle where it
starts, which leaves the sampling without bias.

Every tick has a worth. The first tick after the start, an SRE or an SRX is
worth the timed part, any other tick in normal mode a whole tick (625), and
a later tick in self-refresh nothing. The rank keeps a signed carry of
normal-mode time less counted time and adds the worth of every tick to it.
A single tick is counted only where the carry plus its worth is above zero,
and a counted tick takes 625 off the carry. The count thus only ever skips
a tick, and the carry stays above minus one tick. A carry above zero, which
only the sampling can leave, is taken by the next tick in self-refresh,
where counting does not move the device's time. A self-refresh shorter than
one reference period books the parts of its SRE and SRX at the same tick.

.. list-table::
   :header-rows: 1

   * - register
     - meaning
   * - ``part_r``
     - normal-mode time since the last tick, 11 bits, saturating at 2047
   * - ``carry_r``
     - normal-mode time less counted time, signed, 13 bits, saturating at
       +-4095
   * - ``resumed_r``
     - the next tick closes a period split by the start or an SRX
   * - ``whole_r``
     - the next single tick counts

``whole_r`` is decided a cycle ahead from the next values of the carry, the
part and the self-refresh delay, so the count takes only the tick input's
compare with one and this register. The adders of the carry and the part
stay off the request and limit compare paths. Several ticks in one cycle
come only from a stretched cycle, and they are always counted in normal
mode and never in self-refresh. No switch stretches a cycle in the first
reference period after the start or an SRX, so several ticks never close a
split period in normal mode.

The ratio of the clocks is taken from the fixed frequencies (320 MHz
divided by ``2 ** p``, and 24.576 MHz) and not from the fallback count's
cycles per tick (``REF_FALLBACK``). That value is rounded down by design
(by 0.16% with the reset values), and timing the parts with it would bias
every self-refresh by that fraction of its parts, so the count would drift
over many of them.

Requests and priorities
-----------------------

A refresh of a rank that is not in self-refresh is requested only where the
debt stays one unit inside the pull-in limit after it (``debt - pay >= 1 -
pullin_limit``, with ``pay`` 1 or 8). The spare unit covers the tick that
the reference crossing may still hold. A plain pull-in, made at a debt of 0
or below and not for the self-refresh round, stops eight units inside the
limit (``debt - pay >= 8 - pullin_limit``). This leaves room for the round
owed after a self-refresh exit, whose first seven refreshes then go back to
back, and it absorbs the extra time that the fallback count adds while the
reference domain is in reset. With ``pullin_limit`` of 8 or less there is no
plain pull-in.

The class of the request follows the first condition that holds:

.. list-table::
   :header-rows: 1

   * - condition
     - class
   * - debt of 1 or more and time left below the lead (see Limit lead, and
       Late lead while a late item holds the late window), or
       ``i_pay_window``, ``i_window_late`` and debt above
       ``window_threshold``
     - ``MPRI_LIMIT``
   * - ``i_pay_switch`` and debt above ``switch_threshold``, or short of the
       blackout, or the round after the last exit not done, or
       ``i_pay_window`` and debt above ``window_threshold``
     - ``MPRI_DRAIN``
   * - debt above 0, and a cold target or a debt of at least half
       ``postpone_limit``
     - ``MPRI_POSTPONED``
   * - no queued work on the rank for 8 ticks and a cold target, or
       ``i_sr_want`` with the round after the last exit not done
     - ``MPRI_BACKGROUND`` (pull-in)

A bank is warm while it has queued work and for 8 to 16 ticks after, and
cold otherwise. In per-bank mode a cold target is a cold bank not yet
refreshed in the round, and in all-bank mode it is a rank with no warm bank.
A small debt waits for a cold target because a bank that was just used is
likely to be used again. Pull-in waits for 8 ticks (0.33 us) of idle rank so
that the gap between two bursts is not taken for idle time, and the first
refresh therefore comes at least 8 ticks after initialization.

The specification (Maintenance, Requests and classes) gives the rules that
keep refresh below ``MPRI_LIMIT``, MRR and ZQ off the bank or rank of a
waiting audio request, and the scheduler also sends no PRE or PREA that
would close that bank or rank for such a request. Inside the unit the rules
work as follows:

* The banks in ``i_audio_banks`` count as queued work, so the bank choice
  avoids them.
* While ``i_audio_pending`` or ``i_audio_wake`` is set, and for two cycles
  after, no refresh below ``MPRI_DRAIN`` and no MRR or ZQ step below
  ``MPRI_LIMIT`` is requested, and a held one is withdrawn. The address valid
  counts because the port raises pending only in the cycle after the
  handshake.
* A PHY window's payment at ``MPRI_DRAIN`` yields in the same way as a
  postponed refresh until ``i_window_late`` rises.
* Other drain refresh (a switch payment, or a pull-in escalated past its
  wait) is not withdrawn, but only kept off the banks of that audio. At
  40 MHz the audio port stays busy for long stretches, and a switch payment
  that yielded on every bank would never end.
* A held drain REFPB whose bank takes queued work or waiting audio is built
  again in that cycle, so it moves to a free bank of the round if there is
  one.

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
     - ``max(ras, rcd + wr + 8, rcd + rtp + 8) + rppb``
     - ``max(ras, rcd + wr + 8, rcd + rtp + 8) + max(rppb, rpab)``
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
It compares for ``k`` up to 32 (``LEAD_STEPS``). For a larger ``k`` it
takes the compare of ``k`` = 32, so a lead longer than 32 units raises every
refresh with a debt of 1 or more to the limit class, early rather than
late.

The compare for the next cycle is made at the multiplier of the next cycle,
which a readout can change in the cycle in which it is looked up. To keep
the table lookup off the adders, the unit subtracts ``acc`` from every
multiple first, and the new multiplier only selects the scaled lead that the
differences are compared with. The class therefore follows a new multiplier
from the cycle after the load, as the count of time does.

A refresh, MRR or ZQ step that reaches the DFI on the bank or rank of an
audio entry in the queue while the time left exceeds ``lead_ns`` is
therefore an error, unless the lead is longer than 32 units. The same holds
for an audio request that the port has accepted and the queue has not yet
taken. The unit counts ticks up to one tick and four cycles
after their reference edges, so the time left in real time is never longer
than the unit's. This does not hold while the reference domain is in reset,
nor after it for as long as the fallback count has run ahead of real time.
A check against the device model holds only when the model's tREFI is
exactly ``refi_unit / 2`` reference ticks (3.886 us for 191), the tREFI
that the unit counts. With a longer tREFI in the model, its debt falls
behind the unit's over a long run.

The debt holds in self-refresh, as the device's accounting does
(Maintenance, Reference time, in the specification). The unit delays
``i_rank_sr`` by five cycles and its start by four, so that they fall on
the ticks whose edges lie in the cycle of the SRE or SRX on the DFI, and it
carries the parts of the reference periods that the start, each SRE and
each SRX split (see Split periods). The count therefore stays within a
fixed bound of the device's normal-mode time over any number of
self-refreshes and switches. The specification gives the bound, which a
check against the device model must allow on top of the lead.

The terms cover the worst case, which is a large-build channel in which both
ranks reach the lead in the same cycle:

* ``close`` is the time to close the target bank (REFPB) or rank (REFAB)
  that took an ACT, a WR of BL32 or a RD of BL32 in the cycle before the
  request was visible. After an ACT the scheduler still lets the first
  column operation of that row through, ``rcd`` later (specification,
  Requests and classes), and from then on it sends no other command to the
  bank.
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
  one refresh of the other rank. A late MR4 poll or ZQ step, the poll of a
  rank in refresh miss included, is one request more, which only the late
  lead counts (see Late lead).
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

Late lead
~~~~~~~~~

A late MR4 poll or ZQ step (see Escalation), the poll of a rank in refresh
miss included, is one more limit-class request, and it takes its rank's
place in the turn. Its MRR may also wait for an in-flight read slot, which
the lead does not count. While a late item holds the late
window the limit compare takes the late lead instead of the lead, for each
mode::

   late_path = (R + 1) * (wait + 16) + 32 + 4 * F
   F = 17 + ceil(rddata / 4)

which is the path plus one more request of the same wait and the longest
wait of an MRR for an in-flight read slot. It is scaled to sixteenths like
the path, with one tick added. The unit derives it from the registered
``wait`` terms into a register, selects it or the lead into a second
register by the registered holder of the window, and compares the time
left with it alongside the lead. The limit class therefore takes the late
lead three cycles after the window is handed out and drops it three cycles
after the window is released. Only the limit class uses it. The switch compare
(short of the blackout) and the self-refresh entry hold keep the lead, and
the late window is released as ``i_pay_switch`` rises.

With the reset-default timing set at 320 MHz the late lead is 293
sixteenths (0.75 us) in the large build and 215 in the small build in
per-bank mode, and 412 and 295 in all-bank mode. The specification
(Maintenance, Late maintenance) explains why one late term covers a late
item and gives the bounds.

The late window goes to one item of the channel at a time:

* An item asks for it while it is open and its count has come within 1,024
  ticks of its late threshold. The count of the poll of a rank in refresh
  miss is set there in the cycle after the poll falls due, so that poll
  asks at once.
* The holder keeps it until it closes, or until the cycle after its
  acknowledge, when its count restarts. The window then goes to the first
  item that asks in the order poll of rank 0, poll of rank 1, ZQ step,
  starting after the last holder.
* An item that asks without the window holds its count. An item that closes
  after it has asked sets its count back to the start of the window.
* An item is late only while it holds the window.

A late item is therefore late only after the late lead has been in force for
1,024 of its open ticks, which is longer than the longest late lead of the
field ranges (4,539 sixteenths, 284 ticks).

Refresh mode
------------

``per_bank`` selects per-bank refresh. At every change of its multiplier or
of the timing set, each rank checks whether per-bank refresh keeps pace
(see the specification, Maintenance, Refresh mode and pace). The spacings
``pbr2pbr``, ``rfcpb`` and ``rfcab`` are taken to sixteenths of a tick like
the lead, registered, and compared four times over with the unit at each of
the five multipliers. The results are registered, and the rank's next
multiplier selects among them. A change of ``refi_unit`` or of the timing
set therefore reaches the pace one cycle after it reaches the multiples of
``refi_unit`` that the limit compare uses. Like the lead, the pace follows
the timing set within a few cycles of the swap, while refresh is paused for
the PHY relock. A rank that cannot keep pace per-bank requests REFAB
at the limit class, for every payment and for its self-refresh round, and
takes the all-bank lead. Its other postponed and pull-in refreshes stay
per-bank.

The unit also takes the turn, ``NUM_RANKS`` times the per-bank wait plus
16 tCK rounded up to whole cycles, to sixteenths. A rank whose turn is not
below a unit pays a late PHY window with REFAB. Every REFAB of this section
is used only where the pull-in limit leaves room for eight units. A rank for
which ``rfcab`` reaches eight units raises ``o_err_refresh_miss`` once.

A rank in refresh miss rests after each of its REFABs, so that queue work
reaches the rank between them (specification, Refresh mode and pace). The
unit registers ``2 * ceil(rfcab / 4) - 1`` from the timing set, and the
rank loads it into its rest count when a REFAB of the rank is acknowledged
while it is in refresh miss. The count steps down every cycle. The view
after payment rests in the acknowledge cycle and the current view while
the count is not zero, so the rank presents no refresh above
``MPRI_POSTPONED`` for ``2 * ceil(rfcab / 4)`` cycles after the decision.
Both views take the rest from registers, so it adds one gate to the class
of the candidate and nothing to the limit compare.

Per-bank rounds
---------------

A round refreshes each of the eight banks once, in any order, and the unit
keeps the banks of the current round in a mask. The bank is chosen when the
request is made, in this order of preference among the banks not yet in the
round, the lowest first:

#. a cold bank,
#. a bank with no queued work that is ready (``i_bank_ready``),
#. a bank with no queued work,
#. any bank.

A bank that has just taken a write has no queued work but would hold the
refresh for ``wr``, which is why a ready bank goes first. A REFAB ends the
round, and so does a self-refresh exit.

Self-refresh round
------------------

A self-refresh exit (``i_srx[r]``) drops ``o_round_done[r]`` and starts a new
round. ``o_round_done[r]`` rises again when eight REFPBs have covered every
bank or one REFAB has issued on the rank. The power unit does not enter
self-refresh while it is low. While ``enable`` is clear no round is owed,
``o_round_done[r]`` stays set through an exit, and a round owed when refresh
is turned off is dropped.

``o_round_done[r]`` is also low while the rank, awake, has less time left
than the lead plus ``xsr`` (``lead_exit``), so that a refresh that falls due
just after the exit still reaches it in time. ``xsr`` is scaled like the lead
(``ceil(5 * xsr * 2 ** p / 16)`` sixteenths). While ``i_pay_switch`` is set
the unit takes the longer of that and ``i_switch_xsr`` scaled at
``i_switch_point``, because a switch leaves self-refresh at its target. The
sum is compared in the same way as the lead,
with the same 32-unit cap. A rank that its refresh can no longer pay down
is never held, so entry cannot wait for good. That is a rank whose next
REFPB would pass the pull-in limit where per-bank refresh keeps pace, and
otherwise a rank for which a REFAB no longer fits in the pull-in limit,
because REFPBs that cannot keep pace never reach a lower debt.

While ``i_sr_want[r]`` or ``i_pay_switch`` is set and the round is not done,
or ``i_sr_want[r]`` is set and the rank is short of ``lead_exit``, the rank
requests refresh back to back, down to one unit inside the pull-in limit. The
class is ``MPRI_BACKGROUND`` (or the class that the debt gives) for
``i_sr_want[r]`` alone, and at least ``MPRI_DRAIN`` for ``i_pay_switch``, so
that a switch pays the round while traffic still runs. The round is paid
with REFAB, where the pull-in limit leaves room for eight units, while
``i_pay_switch`` is set and the request is below the limit class, and by a
rank whose per-bank refresh cannot keep pace.

Choice among requests
---------------------

The unit has one request register. Each cycle it takes the candidate of the
highest class, the first in this order on a tie: the refresh of each rank,
starting with the rank after the one refreshed last, then the MRR of rank 0,
the MRR of rank 1 and the ZQ sequence.

A late poll, the poll of a rank in refresh miss included, or a late ZQ step
(see Escalation) takes the place of its rank's refresh in this order, so it
wins the tie with that refresh and the ranks still take turns. A late item
needs the late window, which one item holds at a time, so no two late items
compete for a place.

A request is held until it is acknowledged. In the acknowledge cycle the
next request is chosen from the sources as they will be after the
acknowledge, and it is presented in the next cycle, so back-to-back
refreshes of one rank can meet ``pbr2pbr`` or ``rfcab`` at their smallest
value. After a refresh at the drain or limit class, or the late poll of a
rank in refresh miss, the order starts with the rank after the acknowledged one, so
two ranks at the same class take turns. After a late poll or ZQ step the
order is kept, so the rank's own refresh follows the late item, which is
what the late lead counts. After any other acknowledge one rank can pay
several refreshes back to back.

A held request is replaced when a candidate of a higher class appears. It is
withdrawn, and replaced by the best remaining candidate, in these cases:

* ``i_enable`` falls (then with nothing),
* its rank enters self-refresh,
* its enable bit in the settings is cleared,
* it is a refresh below ``MPRI_DRAIN``, a yielding window payment, or an MRR
  or ZQ step below ``MPRI_LIMIT``, and an audio request is on its way,
* it is an MRR and ``i_pay_switch`` is set,
* it is a drain REFPB whose bank has taken queued work or waiting audio,
* it is a refresh of a rank in refresh miss, and a rank that keeps pace has
  a limit-class refresh candidate (the rank in miss is then also left out of
  the choice, see Refresh modes in the specification),
* it is a refresh that would no longer keep its rank one unit inside the
  pull-in limit in force (``debt - pay >= 1 - pullin_limit``), which a
  REF_LIMITS write can cause.

A poll held when ``i_enable`` falls is also masked on ``o_req`` in that
cycle, so that no MRR is decided in the first cycle of a PHY window's hold.
A refresh held then can still be decided in that cycle.

Escalation
----------

ZQ, MRR and pull-in refresh are ``MPRI_BACKGROUND`` and can wait forever
under unbroken traffic. After ``escalate_wait`` ticks (2,048 by default,
83 us) each is raised to ``MPRI_DRAIN``, which is still below audio. An
MRR counts from the time its poll fell due, a ZQ start from the time its
sequence fell due, and a ZQ latch from the acknowledge of its start. An
escalated MRR or ZQ step replaces any held request of a lower class. A held
pull-in or self-refresh round refresh counts the ticks it has been held and
is raised in place. A postponed refresh does not escalate by time, because
time takes it to the limit class.

An MR4 poll or a ZQ step is late once it has been open for
``escalate_wait + 2048`` ticks (65,535 when that is larger, where the count
saturates), the last 1,024 of them in the late window (see Late lead). A
poll is open while it is due, the unit is enabled, no switch is paying, the
rank is awake and no readout of the rank is awaited. A ZQ step is open while
it is due, the unit is enabled, no switch is paying and its rank is awake.
A long self-refresh therefore does not make the next item late at the wake.
A ZQSTART counts from the start of its sequence or the acknowledge of the
latch before it, and a ZQLATCH from the acknowledge of its start. A late
item is requested at ``MPRI_LIMIT`` and is not held back by audio, so that
audio with no gap of three cycles can keep neither the temperature unread
nor the calibration back. It waits for the request held when it is late and
for one request of each other rank. ``a_poll_late_first`` and
``a_zq_late_first`` check that a late open item takes its rank's place,
``a_poll_in_turn`` and ``a_zq_in_turn`` that no more than one request of
each rank goes ahead of it, and ``a_late_one_window`` that one item at a
time holds the late window. The specification (Maintenance, Late
maintenance) gives the bounds and what a late item costs the audio
latency.

The MR4 poll of a rank that no refresh mode keeps pace with (refresh miss)
must go ahead of the rank's limit-class REFABs, because only a readout that
lowers the multiplier ends the miss. Its count
is set to the start of the late window as soon as it falls due, so it is
late once it has held the window for 1,024 open ticks. Before that it is
requested like any other poll. The specification (Maintenance, Poll in
refresh miss) gives its bound.

Temperature polling
-------------------

Every ``temp_interval`` ticks (4 ms by default) from the first rise of
``i_enable``, each rank owes an MRR of MR4 at ``MPRI_BACKGROUND``. The timer
restarts when the poll falls due, so a late poll does not move the next one.
A rank in self-refresh is not polled until it leaves. No poll is requested
while ``i_pay_switch`` is set, and one held when it rises is masked and
withdrawn.

The first readout of the rank on ``i_mrr`` after the acknowledge is looked up
in the table in the cycle it arrives. The first valid entry for which
``(data & mask) == (match & mask)`` gives the new shift, which applies from
the next cycle (see the specification, Maintenance, Temperature multiplier).
An entry marked ``out_of_range`` still gives its shift and also raises
``o_err_range``. A readout with no match raises ``o_err_miss`` and keeps the
shift, so with the reset table, which has no valid entry, every readout
raises it. Both events carry the readout in ``info``, the rank in ``port``
and 0 in ``addr``. The last readout of each rank is kept for ``o_status``.

ZQ calibration
--------------

The ranks of a channel share one calibration resistor, so they are
calibrated one at a time. Every ``zq_interval`` ticks (100 ms by default),
counted from the start of the last sequence, one sequence runs:

#. ZQ start to rank 0.
#. ZQ latch to rank 0, requested when the start is acknowledged. The timing
   unit holds it for ``zqcal``.
#. ZQ start to rank 1, after the latch of rank 0 is acknowledged.
#. ZQ latch to rank 1.

The one-rank build runs the first two steps. A rank in self-refresh is
skipped, and a latch is dropped if its rank enters self-refresh after the
start, because the device discards the calibration there. Each step is
requested at ``MPRI_BACKGROUND``, at ``MPRI_DRAIN`` after ``escalate_wait``,
and at ``MPRI_LIMIT`` once it is late (see Escalation). A held late step
stays at ``MPRI_LIMIT`` while a switch pays, until it is decided.

Wake and power-down
-------------------

``o_wake[r]`` is set for MRR and ZQ requests, for refresh requests at
``MPRI_DRAIN`` and above, while a switch or window payment needs the rank,
and while the self-refresh round is wanted. It is also set from the time the
rank's refresh reaches the limit class until its debt falls to 0, so a
sleeping rank wakes once per ``postpone_limit`` units rather than for every
unit. It is never set for a rank in self-refresh or while ``i_enable`` is
low, so no power-down exit lands in a switch or a PHY window.

Switch and PHY windows
----------------------

``o_switch_ready`` is set when every rank has completed the round owed since
its last self-refresh exit and has a debt at or below ``switch_threshold``
that also covers the blackout (below). ``o_window_ready`` is set when every
rank's debt is at or below ``window_threshold``. A rank in self-refresh
counts as ready for both. Both are registered one cycle after the debt, and
``o_switch_ready`` is also low while any rank's MR4 poll waits for its
readout. A switch is paid with REFAB also in per-bank mode, where the pull-in
limit leaves room for eight units, except for a refresh that has reached the
limit class.

A switch counts as one through self-refresh while ``i_pay_self_refresh`` is
set or any rank of the channel is at 4x. The unit shows the second on
``o_switch_sr`` and then pays nothing for the blackout, because the debt
holds in self-refresh. At 4x the payment target is raised to
``postpone_limit - 19`` where ``switch_threshold`` is lower.

Any other switch pauses refresh for up to 4 us while the debt keeps
growing. The unit finds the units of 4 us at 1x (1573 sixteenths of a tick)
by comparing 1573 with the first 17 multiples of ``refi_unit``, which gives
``B = ceil(1573 / refi_unit)``, and scales ``B`` by the multiplier with
shifts, rounding up. One spare unit covers the cycles between the last
payment and the pause::

   blackout = ceil(B * 2 ** shift) + 1

A rank is short of the blackout when the limit compare, made for a debt of
``debt + blackout``, finds the time left below the lead or the debt past
``postpone_limit``. The unit registers ``postpone_limit + 1 - blackout`` at
the multiplier of the next cycle and compares the debt alone with it, so
that the compare needs no add. A change of ``postpone_limit`` reaches it
after one cycle, as it reaches the limit compare, and a change of
``refi_unit`` after three. While ``i_pay_switch`` is set, a
short rank requests at ``MPRI_DRAIN``, also at a debt of 0 or below, down to
one unit inside the pull-in limit. With the reset settings, the reset-default timing set and
320 MHz the targets are:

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

A rank that its refresh can no longer pay down (see Self-refresh round)
counts as covering the blackout, but its debt must still be at or below
``switch_threshold``.
To keep the postponement limit through the blackout you must therefore
program ``postpone_limit + pullin_limit`` of at least ``blackout`` plus the
lead in units plus 1 at the highest multiplier in use (plus 7 in all-bank
mode, where a rank that cannot pay a REFAB can enter the blackout up to
seven units short), and a ``refi_unit`` of 93 or more. In all-bank mode you
must also program ``switch_threshold + pullin_limit`` of 8 or more, or a
rank above the threshold but short of a whole REFAB waits for its debt to
grow before it can pay (specification, Switch and initialization). Below 93 the unit takes ``B`` as 31, which no payment covers. The
specification (Maintenance, Switch and initialization) bounds the payment,
and its PHY windows section gives the window threshold and the grant bound.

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
     - 64 or more (93 or more for a switch without self-refresh)
   * - ``postpone_limit``, ``pullin_limit``
     - debt limits in units
     - sum at least 8 plus the lead in units, rounded up, in all-bank mode
       (16 at 40 MHz and 4x with the refresh unit's example set)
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
     - see the specification, PHY windows

Assertions
----------

Every assertion is disabled during reset. The first eleven are in
``bsl_refresh`` and the rest in ``bsl_refresh_rank``.

.. list-table::
   :header-rows: 1

   * - assertion
     - checks
   * - ``a_ack_needs_request``
     - an acknowledge comes only for a valid request on ``o_req``
   * - ``a_no_poll_in_switch``
     - no MRR on ``o_req`` while ``i_pay_switch`` is set or the unit is
       paused
   * - ``a_request_held``
     - a request that is not acknowledged or withdrawn stays valid and its
       class does not fall, while the settings are stable
   * - ``a_one_rank``
     - a request names exactly one rank of the build
   * - ``a_quiet_disabled``
     - no request in the cycle after ``i_enable`` is low
   * - ``a_refi_unit_range``
     - ``refi_unit`` is at least 64 while refresh is on
   * - ``a_poll_in_turn``
     - no more than ``NUM_RANKS`` requests are acknowledged while a late
       poll waits
   * - ``a_poll_late_first``
     - a late open poll takes its rank's place at the limit class
   * - ``a_zq_late_first``
     - a late open ZQ step takes its rank's place at the limit class, and no
       poll takes a place at the same time
   * - ``a_zq_in_turn``
     - no more than ``NUM_RANKS`` requests are acknowledged while a late ZQ
       step holds its rank's place
   * - ``a_late_one_window``
     - at most one item holds the late window, and only an open one
   * - ``a_pullin_limit``
     - a decided refresh leaves the debt at or above ``-pullin_limit``, or
       in the first cycle after a write, the lower of the old and new
       ``-pullin_limit``
   * - ``a_pullin_floor``
     - a debt that falls ends at or above that same bound
   * - ``a_postpone_limit``
     - a rank that is not in self-refresh and whose debt is above the
       postponement limit it has taken in (a cycle after the setting) asks
       at the limit class, in all-bank mode where the pull-in limit leaves
       room for a REFAB
   * - ``a_round_never_full``
     - the round mask is cleared when the eighth bank is refreshed
   * - ``a_no_round_off``
     - no round is owed in the cycle after refresh is off
   * - ``a_switch_pays_all``
     - a switch payment below the limit class is a REFPB only where the
       pull-in limit leaves no room for a REFAB
   * - ``a_shift_range``
     - a shift from the table is within -2 to +2
   * - ``a_carry_floor``
     - a single tick keeps the carry above minus one tick
   * - ``a_whole_in_time``
     - the decision made a cycle ahead matches the carry and the worth of
       the cycle
   * - ``a_miss_rest``
     - a rank in refresh miss presents no refresh above ``MPRI_POSTPONED``
       in its rest

Limitations
-----------

* The port marks every bank between the first and the last byte of an audio
  burst, and every bank of the rank when the burst crosses the bank field's
  group or, with bank hashing, changes the hashed row bits. A long burst can
  therefore keep refresh off a bank that none of its pieces uses until it
  has been split.
* The switch payment covers the blackout with the lead of the point in
  force. After a switch into a slower point the lead is longer, and the
  debt after the blackout can be closer to the limit than the new lead.
* A held ``MPRI_POSTPONED`` REFPB keeps its bank if work for that bank is
  queued after the request was made. It then waits for the bank to drain or
  for the limit class, and holds back the other refresh, MRR and ZQ requests
  of the channel at its class or below.
* A channel whose ranks are below 4x pays for the blackout even when a rank
  of another channel sends the switch through self-refresh.
* A late PHY window payment by REFAB holds audio on its rank for ``rfcab``,
  which the audio latency bound does not cover.
* The poll of a rank in refresh miss waits 1,024 open ticks in the late
  window after it falls due, and longer while other late items hold the
  window, so the miss lasts that much longer.
* An MR4 poll or ZQ step below the limit class is withdrawn while audio is
  on its way, so an audio stream with no gap of three cycles keeps it back
  until it is late. A late item then passes audio, which the audio latency
  bound does not count.
* While a late item holds the late window, limit-class refresh starts at the
  late lead, so more refreshes pass audio in those 1,024 ticks.
* The split parts are timed in whole controller cycles, and the SRE and SRX
  are taken at the start of their DFI cycle. Each self-refresh therefore
  leaves a sampling error of less than one cycle, and the phase of the SRE
  and SRX in their cycles, uncarried. The sampling error has no bias where
  the SRE and SRX fall at any phase of the reference edges, but it adds up
  like a random walk, so at 40 MHz many self-refreshes can leave the count
  several ticks off the device (specification, Maintenance, Reference time).
