Operating-point switch
======================

``bsl_freq`` moves the controller from one operating point to another, and
one instance serves every channel. It pays refresh down, drains and
precharges the channels, optionally puts every rank into self-refresh, has
the clock generator change the controller clock and the PHY relock, swaps
the timing bank, plays the target point's MRW table and releases traffic.
After every controller reset it also takes the clock generator and the PHY
to point 0 before any DRAM command is sent.

Point ``p`` runs the controller clock at ``320 / 2 ** p`` MHz, so point 0 is
320 MHz and point 3 is 40 MHz. After reset the point in force is 0.

Switch sequence
---------------

Firmware writes the target point and starts the switch, which reaches the
unit as a one-cycle ``i_start`` with ``i_target``. The unit then runs the
steps below in order. Each step is a single-cycle transition from
registered inputs, every output is registered, and ``o_status.step`` shows
the step code.

.. list-table::
   :header-rows: 1

   * - code
     - step
     - the unit drives
     - the step ends when
   * - 1
     - ``PAY``
     - ``o_pay_refresh``, ``o_hold_accept`` while a channel reports
       ``i_pay_blocked``, and ``o_hold_best_effort`` once the step has
       lasted ``i_pay_wait`` reference ticks
     - every channel reports ``i_refresh_ready``
   * - 2
     - ``DRAIN``
     - ``o_hold_admit`` and ``o_hold_best_effort`` as well, and
       ``o_hold_accept`` in place of ``o_hold_admit`` while a channel
       reports ``i_pay_blocked``. ``o_hold_accept`` then stays set until
       the step ends.
     - every channel has an empty queue, no read in flight and an empty
       write data buffer, no channel reports ``i_pay_blocked``, and
       admission has been held for three cycles
   * - 3
     - ``PRECHARGE``
     - ``o_hold_queue`` as well, and a PREA at class ``MPRI_HOLD`` for each
       rank that has an open bank, lowest rank first, requested only while
       ``i_window_busy`` is low
     - every rank of every channel has its banks closed, no PREA is
       pending and every channel reports ``i_refresh_ready``, and for a
       switch with self-refresh ``i_window_busy`` is low. A channel that is
       not ready sends the switch back to ``PAY`` with the admission and
       queue holds dropped.
   * - 4
     - ``SELF_REFRESH`` (only when the target's ``self_refresh`` is set or
       a channel reports ``i_refresh_sr``)
     - ``o_sr_enter`` as well
     - every channel reports ``i_all_sr``
   * - 5
     - ``QUIET``
     - ``o_pause`` as well and ``o_pay_refresh`` dropped, then ``o_quiet``
       after the pause lead (3 cycles after ``SELF_REFRESH``, 11 cycles
       otherwise)
     - ``o_quiet`` has been set for three cycles and ``i_window_busy`` is
       low
   * - 6
     - ``FREEZE``
     - ``o_timing_freeze`` as well, ``o_quiet`` dropped, and a one-cycle
       ``o_timing_load`` of the target's live timing set
     - three cycles have passed and ``i_window_busy`` is low
   * - 7
     - ``CLOCK``
     - ``o_clkgen_req`` with ``o_clkgen_point`` set to the target
     - ``i_clkgen_ack`` rises
   * - 8
     - ``RELOCK``
     - in its first cycle ``o_timing_swap`` with ``o_timing_shift``, the new
       ``o_point`` and ``o_phy_freq``, ``o_phy_init_start`` on every
       channel, and ``o_clkgen_req`` dropped. ``o_timing_freeze`` falls
       after that cycle.
     - ``i_clkgen_ack`` is low and every PHY has dropped and raised
       ``i_phy_init_complete``
   * - 9
     - ``EXIT`` (only after ``SELF_REFRESH``)
     - ``o_sr_exit`` instead of ``o_sr_enter``
     - no channel reports ``i_all_sr``
   * - 10, 11
     - ``MRW``, ``MRW_WAIT``
     - one MRW request per channel at class ``MPRI_HOLD`` for each table
       entry, to every rank at once, then the entry's ``wait_cycles``, and
       both admission holds dropped ahead of the last entry
     - the last entry has been acknowledged on every channel and its wait
       has passed
   * -
     - release
     - ``o_hold_queue`` and ``o_pause`` dropped, and both admission holds
       if the table is empty
     -

Refresh payment
---------------

The first three steps run while traffic still runs or drains, so refresh is
paid at ``MPRI_DRAIN`` before any hold. ``o_pay_refresh`` stays set through
the drain and the precharge, so debt that grows meanwhile is paid too. The
specification (Maintenance, Switch and initialization) gives the payment's
rules and bound, and the refresh unit's page (Switch and PHY windows) its
target. ``o_pay_self_refresh`` tells the refresh units that the target's
entry asks for self-refresh, so that they do not pay for the blackout. A
channel with a rank at 4x reports ``i_refresh_sr``, and the switch then
enters self-refresh at the end of ``PRECHARGE`` whatever the entry says. The
multiplier cannot change after the drain, so the choice is made once.

A payment refresh for the debt that grows during the drain is paid in the
drain where it can be. Audio held at the real-time port keeps such a
refresh off its rank, and the admission hold would keep that audio at the
port until the precharge sent the switch back to ``PAY``, where best-effort
traffic runs again and the switch drains a second time (about 2 us at
40 MHz). While a channel reports ``i_pay_blocked`` in the drain, the unit
therefore drops ``o_hold_admit`` and sets ``o_hold_accept``, so that the
real-time port alone is admitted and takes no new address, and the drain
does not end. The held audio reaches the queue and issues, the refresh is
decided and the report ends. Admission is then held again, and the drain
reads the queue status only three cycles later, because a piece admitted in
the last cycle of the hold reaches the status that late. The drain does not
wait for ``i_refresh_ready``. In all-bank mode a rank can be above the
threshold without a REFAB's worth of debt, and a wait for it after the last
traffic command would lengthen the blackout.

``o_hold_accept`` stays set from the first report of the drain until the
drain ends, so that only audio that the port already holds can block a
later refresh of the drain. Audio taken after each pulse would otherwise
block the next refresh of the drain. Where that refresh falls due before
the admitted audio has drained (a REFAB's eight units last about 40 cycles
at 4x and 40 MHz), a steady audio stream would then keep the drain going
pulse after pulse, and the switch would never end. The longer hold delays no audio, because admission
stays held from the drain until the MRW table in any case.

``i_refresh_ready`` is checked again at the end of ``PRECHARGE``. A channel
that is not ready then, because debt grew in the drain or a poll's readout
raised the multiplier, sends the switch back to ``PAY`` rather than making
it wait, because audio held at its port would keep a payment refresh off its
rank while admission is held.

A channel reports ``i_pay_blocked`` once its payment refresh request has
named, for two cycles in a row, a bank (or for a REFAB a rank) that the
real-time port marks in ``o_audio_banks``. A match of one cycle is ignored,
because the refresh unit moves a drain REFPB to a free bank of its round in
the next cycle. The report stays set until a refresh at ``MPRI_DRAIN`` is
decided, or a REFAB of the reported rank at the limit class once the
channel holds no audio, the request is withdrawn or falls below
``MPRI_DRAIN``, or the payment ends. A limit-class refresh that overtakes
the blocked refresh while held audio is still to issue does not end it,
because near the limit at 40 MHz a unit falls due faster than the held
audio drains, and a report that ended on each such refresh would let new
audio in and leave the payment without progress. Once the held audio has
issued, a REFAB raised to the limit class pays what the blocked one would. ``o_hold_accept`` is set in the
cycle after any channel reports, in ``PAY`` and in ``DRAIN``, and the
real-time port accepts no address while it is set. A pulse is a run of
cycles in which the port is held and admitted, which in ``PAY`` is the
whole hold. The port is held until
the decision and not only until the bank is free, because a new audio
address on that bank would otherwise block the refresh again before its
precharge and ``rppb`` have passed. The port accepts nothing during a
pulse, so the audio that it holds was accepted before the pulse began. The
specification bounds the part of each pulse after that audio has issued by
the close of a bank, the longest of ``rfcab``, ``rfcpb`` and ``pbr2pbr`` for
a refresh of the rank that goes first at the limit class, the decision and
the ``ACCEPT_HOLD_REGS`` register cycles. The audio's own part depends on
the bursts and the master, and is not bounded. The top level forms
``i_audio_held`` from the real-time port's ``o_audio_banks`` and the queue's
``audio_queued``, so it covers the audio from its address handshake to its
last column command.

Once the ``PAY`` steps of a switch have lasted ``i_pay_wait`` reference
ticks in sum (the refresh setting ``escalate_wait``, 83 us by default), the
payment is escalated and ``o_hold_best_effort`` stops admission from the
best-effort ports, so saturating best-effort work can no longer keep the
payment off its banks. ``AUDIO_WAIT_TICKS`` (2,048) ticks later
``o_hold_accept`` is set and stays set until ``PRECHARGE`` ends, through
any return to ``PAY``, so a steady audio stream cannot either. Each pulse
pays one refresh, and where the audio taken after it needs as long to issue
as that refresh pays, the debt would not fall without this hold. Audio
taken in ``DRAIN`` or ``PRECHARGE`` would have to issue again after a
return, so the port stays held there too, which delays no audio because
admission is held. The audio waits longer than the best-effort ports so
that an ``escalate_wait`` set short for pull-in does not stop audio in
every switch. The wait is counted in ``timeout_r``, which only ``PAY``
advances (up to the audio's point) and which the drain leaves as it is, so
a return from ``PRECHARGE`` to an escalated payment sets the holds again at
once. The clock handshake reuses the count after the last ``PAY``. From
``DRAIN`` on, ``o_hold_admit`` stops every port and ``o_hold_best_effort``
stays set with it. The audio latency bound does not hold across a switch.

Drain, precharge and pause
--------------------------

The drain and the precharge test states that come from registers, so each
lasts at least three cycles (``SETTLE_CYCLES``) before it reads them.

A PHY update or controller update window granted just before the switch
started can still be open in the first steps. The drain waits for it,
because initialization holds the queue, and the unit requests no PREA and
no self-refresh entry while ``i_window_busy`` is set.

``o_quiet`` tells initialization that a PHY master may take the channel. It
rises only once the last command of refresh and power can have left the DFI
registers. A request pending when ``o_pause`` rose can still be decided in
that cycle and reaches the DFI two cycles later, so the lead is three cycles
(``PAUSE_CYCLES``). A switch without self-refresh waits eight cycles more
(``EXIT_PAUSE_CYCLES`` is 11), because power holds a power-down or
self-refresh exit that it asked for before the pause until it is decided,
and ``cke`` or ``sr`` at their largest encoding (31 tCK) can delay that by
eight cycles.

Clock, relock and MRW table
---------------------------

The clock generator handshake has four phases: the request rises with the
point, the acknowledge rises, the request falls and the acknowledge falls.
The unit swaps the timing bank in the cycle after it sees the acknowledge,
because the clock already runs at the new rate then and the counters must
count real time during the relock. The PHY handshake starts in the same
cycle, and ``o_phy_freq`` changes only together with the rise of
``o_phy_init_start``. The unit holds ``o_phy_init_start`` of a channel until
it has seen that channel's ``i_phy_init_complete`` fall and rise again.
``o_timing_shift`` is the old point minus the new point.

The switch reads the target's ``self_refresh`` and ``mrw_count`` when it
starts, and each MRW entry when it sends it. A ``mrw_count`` above 8 plays
all eight entries. Entry ``k + 1`` is requested no earlier than
``wait_cycles + 1`` cycles after the cycle in which entry ``k`` was
acknowledged on the last channel.

Admission opens while the queues stay held, because a piece taken in cycle
``t`` is a queue entry only from cycle ``t + 2`` and an MRW can be decided in
the first cycle of its request. ``o_hold_admit`` and ``o_hold_best_effort``
fall in the first cycle of the request of the second-to-last entry. With a
table of one entry, they fall in the cycle in which the request would have
been raised, and the request follows one cycle later, which is the only
case in which the table lengthens the switch. Admission does not open as
early as the swap, because queues filled during the relock would hold up the
audio requests that arrive at the release.

The release drops ``o_hold_queue`` in the cycle after the last entry is
acknowledged on the last channel, or ``wait_cycles`` cycles later when that
entry has a wait. A queued command can then be decided in the first cycle
after the last MRW, which is its first legal cycle when ``mrd`` is 4 tCK.
With an empty table the release follows the end of ``RELOCK`` or ``EXIT`` by
one cycle.

Requests that do not start a switch
-----------------------------------

* A request for the point in force only updates ``o_status.target``.
* A request that arrives while the unit is busy (a switch, the boot sequence
  or the failed state), or in the cycle in which the boot sequence starts,
  is ignored. Poll ``o_status.busy`` before you start another switch.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_cfg``, ``i_mrw_table``, ``i_timing_set``
     - in
     - switch settings and MRW table of each point, and the live timing sets
   * - ``i_ref_ticks``, ``i_pay_wait``
     - in
     - reference ticks of this cycle, and the ticks of payment before every
       port is held
   * - ``i_start``, ``i_target``
     - in
     - one-cycle switch request and its point
   * - ``i_boot_req``, ``o_boot_done``
     - in, out
     - boot sequence after a controller reset
   * - ``o_point``, ``o_status``, ``o_err``
     - out
     - point in force, status and the handshake error event
   * - ``o_clkgen_req``, ``o_clkgen_point``, ``i_clkgen_ack``
     - out, in
     - clock-generator handshake
   * - ``o_phy_init_start``, ``o_phy_freq``, ``i_phy_init_complete``
     - out, in
     - PHY relock handshake, per channel
   * - ``o_timing_load``, ``o_timing_next``, ``o_timing_freeze``,
       ``o_timing_swap``, ``o_timing_shift``
     - out
     - timing banks of every channel
   * - ``o_pay_refresh``, ``o_pay_self_refresh``, ``i_refresh_ready``,
       ``i_refresh_sr``, ``i_pay_blocked``
     - out, in
     - per channel, refresh payment for the switch, its readiness, a rank at
       4x and a payment refresh waiting on audio
   * - ``o_hold_admit``, ``o_hold_best_effort``, ``o_hold_accept``
     - out
     - admission held for every port or for the best-effort ports, and the
       real-time port's address acceptance held
   * - ``o_hold_queue``, ``o_pause``
     - out
     - queue commands held, refresh and power paused
   * - ``i_chan_status``
     - in
     - queue, in-flight reads, write data and open banks, per channel
   * - ``i_audio_held``
     - in
     - per channel, audio accepted by the real-time port whose last column
       command has not been decided, for the hold assertion only
   * - ``o_sr_enter``, ``o_sr_exit``, ``i_all_sr``
     - out, in
     - self-refresh of every rank through the power units
   * - ``o_req``, ``i_ack``
     - out, in
     - PREA and MRW requests to each channel's scheduler
   * - ``o_quiet``, ``i_window_busy``
     - out, in
     - PHY master window inside a switch, and a window open

Commands across the switch
--------------------------

The timing unit refuses every decision while ``o_timing_freeze`` is set. The
freeze starts three cycles before the clock request, which covers the two
registers between a decision and the DFI, and lasts until the swap cycle, so
the stretched cycle and the first cycle at the new rate carry no command.
The counters of a command issued just before the freeze stop from the
freeze to the swap and are rescaled in the swap cycle, so its constraints
hold in real time after the switch.

``o_timing_load`` sends the live copy of the target's set
(``i_timing_set[target]``) as it stood in the cycle before ``FREEZE``, and
the swap puts it into force. A commit of the set in force therefore changes
nothing until the next switch into that point. To run a newly committed set
for the point in force, switch to another point and back.

Neighbours
----------

The sequence relies on the other units as follows.

* Refresh and power make no new request from the first cycle after
  ``o_pause`` rises, except the self-refresh exit that ``o_sr_exit`` asks
  for and the exit of a rank that a switch request names. Power keeps an
  exit that it requested before the pause until it is decided, which the
  pause lead covers.
* While paused, power takes a rank out of power-down only for a request that
  names it. A rank in power-down when a switch without self-refresh starts
  stays there through the clock change, and the first MRW, which names every
  rank, wakes it with a PDX. With an empty table it wakes on its next work
  after the release. The PREA step skips such a rank, because power enters
  power-down only with every bank closed.
* Power keeps every rank in self-refresh while ``o_sr_enter`` is set, even if
  audio arrives. It sends one SRX to every rank at once while ``o_sr_exit``
  is set, and drops ``o_all_sr`` in the cycle after it.
* Initialization grants a pending PHY master window only while ``o_quiet``
  is set, and raises ``i_window_busy`` at most one cycle after the grant. The
  unit waits three cycles after ``o_quiet`` falls, so a grant that raced its
  fall is still seen before the clock request.
* Initialization starts no PHY update or controller update window while the
  switch is busy, and keeps ``i_window_busy`` set while a window granted
  before the switch is open.
* The scheduler reports ``banks_closed`` and ``queue_empty`` from registers
  that follow the decision by at most one cycle.

Boot
----

``i_boot_req`` from initialization starts the boot sequence: ``FREEZE`` with
a load of point 0's set, ``CLOCK`` with point 0 and ``RELOCK`` with
``o_phy_freq`` 0. It holds no traffic and sends no DRAM command.
``o_boot_done`` then rises and stays set until the next controller reset.

Errors
------

The ``CLOCK`` and ``RELOCK`` steps count reference ticks. When one of them
has not ended after ``i_cfg.timeout`` ticks, the unit raises ``o_err`` for one
cycle and goes to its failed state. A timeout of 0 turns the check off.

.. list-table::
   :header-rows: 1

   * - field of ``o_err``
     - value
   * - ``port``
     - the lowest channel whose PHY has not relocked, or 0 for the clock
       generator
   * - ``addr``
     - 0
   * - ``info[3:0]``
     - the step that timed out (7 or 8)
   * - ``info[5:4]``
     - the target point
   * - ``info[6]``
     - set when the boot sequence timed out

In the failed state (step code 15) every output keeps the value that it had
when the timeout fired, and the unit stays there until a controller reset.
After a switch timeout the DRAM sees no further command, and after a boot
timeout ``o_boot_done`` stays low. A timeout in ``CLOCK`` keeps the timing
counters frozen and the clock request raised. A timeout in ``RELOCK`` comes
after the swap, so ``o_point`` already names the target. You recover with a
controller reset, which runs the boot sequence and the whole initialization
again.

Blackout budget
---------------

The blackout runs from the last traffic command before the switch to the
first after it. The figures below are for a switch with self-refresh, an
eight-entry table with waits of 0, two ranks, a clock stretch of 0.25 us, a
relock of 2 us and nominal 8 Gb timing (tRPab 21 ns, tXSR 287.5 ns, tMRW
10 tCK).

.. list-table::
   :header-rows: 1

   * - part
     - 320 to 40 MHz
     - 40 to 320 MHz
   * - read data tail, PREA, tRPab, SRE of each rank, and the unit's settle,
       pause, quiet and freeze cycles (about 38 cycles at the old clock)
     - 0.12 us
     - 0.95 us
   * - clock stretch
     - 0.25 us
     - 0.25 us
   * - relock and the handshake cycles around it (4 cycles at the new
       clock)
     - 2.10 us
     - 2.01 us
   * - SRX and tXSR
     - 0.35 us
     - 0.30 us
   * - eight MRW entries at tMRW
     - 0.50 us
     - 0.11 us
   * - release, tMRD, admission and DFI registers of the first command
     - 0.13 us
     - 0.03 us
   * - total
     - 3.45 us
     - 3.65 us

A switch without self-refresh saves the SRE, SRX and tXSR (at least 0.3
us) and adds the eight cycles of its longer pause lead at the old clock
(0.03 us at 320 MHz, 0.2 us at 40 MHz), plus a PDX and tXP before the first
MRW when a rank is in power-down. Each MRW wait adds its cycles at the new
clock (25 ns each at 40 MHz). A PHY master window inside the switch adds its
acknowledge, at most ``ceil(MAX / d) + 1`` cycles of the old clock with
divider ``d``, because its length counts in 320 MHz cycles up to
PHY_MASTER.MAX. With the reset MAX of 96 that is at most 0.33 us from any
point. Keep the waits and the window together within the 0.35 us that is
left of the 4 us limit.

A PHY update or controller update window that is already granted when the
switch is requested is not part of the switch. When no queued command
follows it, what is left of it adds to the blackout, up to UPDATE_MAX + 1
cycles of the old clock (0.53 us at 40 MHz with the reset value).

Status
------

.. list-table::
   :header-rows: 1

   * - field of ``o_status``
     - meaning
   * - ``busy``
     - a switch, the boot sequence or the failed state
   * - ``point``
     - the point in force, the same as ``o_point``
   * - ``target``
     - the point of the last request
   * - ``step``
     - the step code from the sequence table, 0 when idle and 15 when failed

Assertions
----------

Every assertion is disabled during reset.

.. list-table::
   :header-rows: 1

   * - assertion
     - checks
   * - ``a_stretch_frozen``
     - the timing counters are frozen while the clock request or its
       acknowledge is raised, until the relock step
   * - ``a_freeze_lead``
     - the clock request rises only after two frozen cycles
   * - ``a_stretch_no_request``
     - no request of the unit is pending while frozen or during the clock
       handshake
   * - ``a_stretch_held``
     - a switch raises the clock request only with admission and the queue
       held and refresh and power paused
   * - ``a_stretch_no_window``
     - no PHY master window is open during the clock handshake
   * - ``a_quiet_paused``, ``a_quiet_in_step``
     - ``o_quiet`` is set only in the quiet step, with the queue held, no
       request and no freeze, and with ``o_pause`` set for at least three
       cycles
   * - ``a_req_no_window``, ``a_sr_enter_no_window``
     - a request and the self-refresh entry start only in the cycle after
       one with ``i_window_busy`` low
   * - ``a_clkgen_held``, ``a_clkgen_ack_expected``
     - the clock request and its point hold until the acknowledge, and the
       acknowledge rises only with a request
   * - ``a_phy_held``
     - a PHY init start holds until that PHY has completed
   * - ``a_req_held``, ``a_ack_expected``
     - a request holds until its acknowledge, and an acknowledge comes only
       with a request
   * - ``a_mrw_all_ranks``
     - every MRW names every rank
   * - ``a_load_in_switch``, ``a_swap_frozen``, ``a_shift_range``
     - a timing set is loaded only in the freeze step, and swapped only in
       the frozen swap cycle with a shift of -3 to 3
   * - ``a_hold_nested``, ``a_admit_lead``
     - the queue is held without admission held only in the MRW steps, and
       admission opens only in the payment, in a drain hold of the
       real-time port, with the second-to-last entry's request, ahead of a
       one-entry table's request, or at the release
   * - ``a_accept_in_payment``, ``a_drain_admit``,
       ``a_accept_drain_kept``
     - the real-time port is held only in ``PAY`` or ``DRAIN`` after a
       channel's report or from the audio's escalation in ``PAY`` to the
       end of ``PRECHARGE``, in ``DRAIN`` admission
       is open only for that port while it is held, and a hold in ``DRAIN``
       lasts until the step ends
   * - ``a_accept_escalated``, ``a_escalation_kept``
     - once ``PAY`` has escalated, ``o_hold_best_effort`` is set in every
       later cycle of the step, and 2,048 ticks later ``o_hold_accept`` in
       every later cycle of ``PAY``, ``DRAIN`` and ``PRECHARGE``
   * - ``a_accept_hold_bound``
     - per channel, every pulse that the channel's report keeps ends within
       the bound above once ``i_audio_held`` of the channel is low, from the
       timing set in force
   * - ``a_sr_exclusive``
     - self-refresh entry and exit are never requested together

Together with the timing unit's ``a_freeze_idle``, the first three mean that
no command is issued while the clock is stretched.
