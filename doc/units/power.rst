Power states
============

``bsl_power`` owns the power state of every rank of one channel. It is the
only unit that requests power-down entry and exit (PDE, PDX) and self-refresh
entry and exit (SRE, SRX). Each rank has an idle timer in controller cycles
that leads to power-down and an idle timer in reference ticks that leads to
self-refresh. Any work for a rank wakes it, and the audio port wakes every
rank of its channel as soon as it sees an audio address, before the piece
reaches the queue. The unit also raises CKE at power-up and puts every rank
into self-refresh for an operating-point switch.

The unit requests commands through its maintenance request to the
scheduler, which closes the rank's banks before SRE and PDE. The timing unit
enforces tXP, tCKE, tSR and tXSR, so the power unit keeps no timing counter
of its own. Because the request is held until the scheduler decides it, an
exit always issues in its first legal cycle unless a command of a higher
class takes the CA bus.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_cfg``
     - in
     - ``power_cfg_t`` settings (below)
   * - ``i_ref_ticks``
     - in
     - reference ticks elapsed in this cycle
   * - ``i_enable``
     - in
     - idle entry and wake by traffic allowed (initialization complete and
       no switch pause)
   * - ``i_cke_req``, ``o_cke_done``
     - in, out
     - power-up: raise CKE of every rank, and CKE is up (held until reset)
   * - ``i_bank_queued``
     - in
     - queued work per rank and bank
   * - ``i_rank_busy``
     - in
     - per rank, a RD or MRR to the rank waits for its data, or a WR or MWR
       to it has data left to send (the datapath's ``o_rank_busy``)
   * - ``i_audio_wake``
     - in
     - an audio address for this channel is valid at the audio port
   * - ``i_wake``
     - in
     - per rank, a refresh is due or a maintenance request names the rank
   * - ``i_sr_enter``, ``i_sr_exit``, ``o_all_sr``
     - in, in, out
     - self-refresh for a switch, and every rank is in it
   * - ``i_round_done``, ``o_sr_want``
     - in, out
     - per rank, the refresh unit allows self-refresh entry, and a request
       for the refresh that it waits for
   * - ``o_rank_sr``, ``o_srx``
     - out
     - per rank, in self-refresh (refresh debt holds), and a pulse in the
       cycle in which its SRX is decided
   * - ``o_rank_awake``
     - out
     - per rank, takes queue and maintenance commands
   * - ``o_req``, ``i_ack``
     - out, in
     - maintenance request to the scheduler, registered, and its acknowledge
       in the decision cycle
   * - ``o_status``
     - out
     - ranks in power-down (CKE low) and in self-refresh

Rank states
-----------

.. list-table::
   :header-rows: 1

   * - state
     - entered when
     - ``o_rank_awake``
     - ``o_rank_sr``
   * - off
     - reset
     - 0
     - 0
   * - awake
     - PDX or SRX decided
     - 1
     - 0
   * - power-down
     - PDE decided
     - 0
     - 0
   * - self-refresh
     - SRE decided
     - 0
     - 1

A state changes at the end of the cycle in which the scheduler decides the
command, so ``o_rank_awake`` falls in the cycle after the entry decision and
rises in the cycle after the exit decision. The scheduler marks the rank
asleep on the decision itself, which covers the decision cycle.

Idle entry
----------

A rank is quiet in a cycle when it has no queued work, ``i_rank_busy`` is
low for it, the audio port shows no address for the channel and ``i_wake``
is low for the rank. Only the rank's own queue entries and data count, so a
rank times its idleness and enters power-down or self-refresh while the
other rank of the channel has traffic. A FWD counts for no rank. Idle entry
needs ``i_enable`` and no switch in progress.

The power-down timer counts consecutive quiet cycles while the rank is awake
and restarts on any cycle that is not quiet. PDE is requested in the cycle
after the timer reaches ``pd_idle``, which is ``pd_idle + 1`` cycles after the
first quiet cycle.

The self-refresh timer adds ``i_ref_ticks`` in every cycle without traffic
for the rank (its queued work, ``i_rank_busy`` or audio) while the rank is
awake or in power-down. A refresh wake does not restart it, so a rank that
leaves power-down for a refresh keeps its progress toward self-refresh. Once the timer reaches
``sr_idle``:

* a rank in power-down is taken out with PDX at entry priority, because SRE
  needs CKE high,
* an awake rank gets SRE when ``i_round_done`` is set for it,
* otherwise ``o_sr_want`` is raised and the rank waits awake, with no
  power-down, until refresh completes the round.

When both timers have expired, self-refresh takes precedence. One request is
made at a time, so with two ranks the second entry follows the first
acknowledge by one cycle, or later if a reference tick falls in between. An
entry request is formed again in every cycle and is withdrawn as soon as its
rank is no longer quiet or ``i_enable`` falls.

Wake and exit
-------------

A rank in power-down or self-refresh leaves it when it has queued work, or
when ``i_wake`` or ``i_audio_wake`` is set. The exit request is raised in the
cycle after the wake is seen and is held until it is decided.

While ``i_enable`` is low, only ``i_wake`` takes a rank out. A sleeping rank
stays asleep through a switch that does not use self-refresh, which LPDDR4
allows for a clock change with CKE low, and leaves when the switch's MRW
names it. This keeps an exit for queued work or audio from being decided
while the clock is stretched, because the queue is held during the pause in
any case.

A wake that arrives in the same cycle in which the scheduler decides an
entry cannot withdraw it. The entry completes, and the exit is requested in
the next cycle, so the SRX (or PDX) is decided in the first cycle that tSR
(or tCKE) allows. This is the case of an audio request that arrives in the
cycle of self-refresh entry.

The latency that such a wake adds to an audio request is the rest of tSR,
plus tXSR, plus the normal path. From the cycle in which the audio address is
valid, SRX is decided no later than ``max(1, ceil(tSR / 4))`` cycles later
unless a command of a higher class takes the CA bus. The rank takes its first
command ``ceil(tXSR / 4)`` cycles after the SRX, and the request then follows
its normal path from the ACT. With the default timing set at 320 MHz (tSR 20
tCK, tXSR 369 tCK) this is 5 plus 93 cycles before the ACT. A wake from
power-down adds the rest of tCKE plus tXP (3 plus 3 cycles at the default
set). The audio latency budget of the specification does not include a
self-refresh exit, so you should keep self-refresh off while audio runs.

Refresh rounds
--------------

The device can lose a refresh at a self-refresh exit, so a rank that left
self-refresh must have one all-bank refresh, or eight per-bank refreshes that
cover every bank, before it enters self-refresh again. The refresh unit drops
``i_round_done`` for the rank on ``o_srx`` and raises it when the round is
complete. The power unit raises ``o_sr_want`` while it waits for the round,
and the refresh unit then schedules the round at background priority or
above. The rule also holds for a switch.

The refresh unit also keeps ``i_round_done`` low while a rank has less
reference time left before its postponement limit than the limit lead plus
tXSR, because a refresh could not reach the rank in time after its exit.
The same ``o_sr_want`` then has the debt paid down first.

This second condition can drop ``i_round_done`` in the cycle after a
reference tick, when a unit of debt falls due. The request register is loaded
one cycle before the scheduler can decide it, so an SRE formed in a tick
cycle could be decided after the drop, and the refresh wake that follows the
drop would then take the rank straight out again. To avoid this, an SRE is
formed only in a cycle in which ``i_ref_ticks`` is zero, and it is formed
again in every cycle, for a switch too. An SRE is therefore never up while
``i_round_done`` is low for its rank.

This relies on the refresh unit changing a rank's time left only after a
reference tick or a refresh. The units of a stretched cycle, which can carry
up to 15 ticks, come due over the next 15 cycles without a tick, and an SRE
formed in one of those cycles is not covered. Such a cycle comes only in a
switch that does not use self-refresh, while idle entry is off, so an idle
SRE can meet these units only if ``sr_idle`` is a tick or two.

While ``o_rank_sr`` is set, the refresh unit holds the rank's debt.

Switch
------

``i_sr_enter`` puts every rank into self-refresh. A rank in power-down is
taken out first, a rank still waiting for its refresh round raises
``o_sr_want``, and each rank then gets SRE. These requests carry
``MPRI_HOLD``, and the SRE follows the tick rule of idle entry. From the first cycle of ``i_sr_enter`` until the switch's SRX
is decided, no wake takes a rank out of self-refresh, and a pending wake exit
from self-refresh is withdrawn. ``o_all_sr`` is set while every rank is in
self-refresh and no SRX is pending.

``i_sr_exit`` (a pulse or a level) requests one SRX with the chip select of
every rank in self-refresh, at ``MPRI_HOLD``. The switch is over when that
SRX is decided. Every rank then needs a refresh round before its next
self-refresh entry.

Power-up
--------

After reset every rank is off, with CKE low, and the unit requests nothing.
``i_cke_req`` from initialization makes one PDX with the chip select of
every rank, at ``MPRI_EXIT``, and the scheduler sends it as one command. When
it is decided, every rank is awake and ``o_cke_done`` rises and stays set
until the next reset. No other command reaches a rank before this PDX,
because ``o_rank_awake`` is low for every rank until then.

Requests
--------

.. list-table::
   :header-rows: 1

   * - command
     - chip select
     - class
     - when
   * - PDX
     - every rank
     - ``MPRI_EXIT``
     - power-up, on ``i_cke_req``
   * - SRX
     - every rank in self-refresh
     - ``MPRI_HOLD``
     - switch exit, on ``i_sr_exit``
   * - PDX, SRX
     - one rank
     - ``MPRI_EXIT``
     - wake
   * - PDX, SRE
     - one rank
     - ``MPRI_HOLD``
     - switch entry
   * - PDX, SRE
     - one rank
     - ``MPRI_ENTRY``
     - idle self-refresh
   * - PDE
     - one rank
     - ``MPRI_ENTRY``
     - idle power-down

Requests of class ``MPRI_EXIT`` and above are held until they are decided,
except the switch's SRE, which is formed again in every cycle.
The unit picks the highest class, then the lowest rank. After each
acknowledge the request register is empty for one cycle, except for the exit
that follows a late wake.

Settings
--------

.. list-table::
   :header-rows: 1

   * - field
     - unit
     - default
     - meaning
   * - ``pd_enable``
     -
     - 0
     - idle power-down on
   * - ``pd_idle``
     - controller cycles
     - 64
     - quiet time before PDE
   * - ``sr_enable``
     -
     - 0
     - idle self-refresh on
   * - ``sr_idle``
     - reference ticks
     - 2458 (100 us)
     - time without traffic before SRE

With the defaults both are off, and a rank leaves power-up awake and stays
awake. If you turn an enable off, a sleeping rank is not woken until its next
work. Self-refresh needs refresh enabled, because a rank that has left
self-refresh enters it again only after its refresh round.

Reset
-----

A reset of the controller domain puts every rank in the off state, clears
the request, both timers, the switch hold and ``o_cke_done``. Initialization
then runs the power-up again. The reference domain's reset does not affect
the unit, because ``i_ref_ticks`` keeps counting from the fallback.

Assertions
----------

The assertions sit at the end of ``bsl_power`` inside ``ifndef SYNTHESIS``.

.. list-table::
   :header-rows: 1

   * - assertion
     - property
   * - ``a_ack_has_request``
     - an acknowledge only for a valid request
   * - ``a_exit_held``
     - an exit or a switch PDX or SRX stays unchanged until its
       acknowledge, except a wake exit from self-refresh that a switch
       withdraws
   * - ``a_request_ranks``
     - a request names at least one rank and no rank above the build's count
   * - ``a_entry_one_rank``, ``a_entry_awake``
     - PDE and SRE name exactly one rank, and it is awake
   * - ``a_srx_in_sr``, ``a_pdx_asleep``
     - SRX only to ranks in self-refresh, PDX only to ranks in power-down or
       off
   * - ``a_sre_round_done``
     - no SRE before the rank's refresh round
   * - ``a_power_up_first``, ``a_awake_after_power_up``
     - nothing but the power-up PDX to every rank before ``o_cke_done``, and
       no rank awake before it
   * - ``a_switch_stays_asleep``
     - during a switch only the switch's own SRX is requested
   * - ``a_all_sr``
     - ``o_all_sr`` only with every rank in self-refresh
