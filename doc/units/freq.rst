Operating-point switch
======================

``bsl_freq`` moves the controller from one operating point to another. One
instance serves every channel. It pays refresh down, drains and precharges
the channels, optionally puts every rank into self-refresh, has the clock
generator change the controller clock and the PHY relock, swaps the timing
bank, plays the target point's MRW table and releases traffic. After every
controller reset it also takes the clock generator and the PHY to point 0
before any DRAM command is sent.

Operating point ``p`` runs the controller clock at ``320 / 2 ** p`` MHz, so
point 0 is 320 MHz and point 3 is 40 MHz. After reset the point in force is
0.

Switch sequence
---------------

Firmware writes the target point and starts the switch, which reaches the
unit as a one-cycle ``i_start`` with ``i_target``. The unit then runs the
steps below, one after another. Each step is a single-cycle transition from
registered inputs, and every output is registered. ``o_status.step`` shows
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
     - ``o_hold_admit`` and ``o_hold_best_effort`` as well
     - every channel has an empty queue, no read in flight and an empty
       write data buffer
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

Steps 1 to 3 run while traffic still runs or drains, so refresh is paid at
class ``MPRI_DRAIN`` before any hold. ``o_pay_refresh`` stays set through the
drain and the precharge, so debt that grows meanwhile is paid too.

The refresh unit pays far enough that the longest blackout (4 us) without
self-refresh, at the multiplier in force, leaves every rank its limit lead
(Refresh unit, Switch and PHY windows). ``o_pay_self_refresh`` tells it
that the target's entry asks for self-refresh, so that it does not pay for
the blackout. A channel with a rank at 4x reports ``i_refresh_sr``, and the
switch then enters self-refresh at the end of ``PRECHARGE`` whatever the
entry says, and runs the exit step after the relock as for any switch
through self-refresh. The multiplier cannot change after the drain, so the
choice is made once. It pays a switch with REFAB, eight
units per ``rfcab``, and the specification bounds the payment, the drain
and the blackout together. No MR4 poll is decided from the request to the
release, and the refresh unit keeps ``i_refresh_ready`` low while a poll
decided before the request waits for its readout, so ``PAY`` ends only
after that readout. The check of ``i_refresh_ready`` at the end of
``PRECHARGE`` catches debt that grew during the drain. The switch then
goes back to ``PAY`` rather than waiting, because audio held at its port
keeps a payment refresh off its rank while admission is held. A payment refresh below the limit
class is kept off the bank or rank of every audio request from its address
handshake on. At 40 MHz the audio stream can keep one bank busy for good, so
the payment could wait for ever behind new audio.

Each channel therefore reports ``i_pay_blocked`` while its payment refresh
waits on audio. The report is set once the refresh request (class
``MPRI_DRAIN``, while ``i_pay_switch`` is set) has named a bank, or for a
REFAB a rank, that the real-time port marks in ``o_audio_banks`` for two
cycles in a row. It stays set until a refresh at ``MPRI_DRAIN`` is decided,
the request is withdrawn or falls below ``MPRI_DRAIN``, or the payment ends.
A limit-class REFPB that overtakes the blocked refresh does not end the
report, because the blocked refresh is built again right after it. Near the
limit at 40 MHz a unit falls due faster than the held audio drains, so a
report that ended on each such REFPB would leave the payment without
progress. A match of one cycle is ignored, because the refresh unit moves a
drain REFPB to a free bank of its round in the next cycle.
``o_hold_accept`` is set in the cycle after any channel reports, and the top
level stops the real-time port accepting addresses while it is set.
The audio that the port already holds reaches the queue and issues, the
refresh is decided on the freed bank, and the port accepts again two cycles
later. Holding the port until the decision, not only until the bank is
free, is needed because a new audio address on that bank would otherwise
block the refresh again before its precharge and tRP have passed.

The real-time port is therefore held only in pulses, one for each payment
refresh that audio actually blocks. A pulse lasts no longer than the audio
accepted before it takes to reach its column commands, which the audio
latency bound (150 cycles) covers, plus the precharge of the bank and the
refresh decision, and three cycles of report and hold registers. Pulses
can follow one another, at most one for each refresh of the payment, with
at least two accepting cycles between them, because a new report needs a
two-cycle match and the report and hold registers. In all-bank mode under
unbroken audio at 40 MHz every payment REFAB can take a pulse. Every pulse ends with a
refresh decided, so the payment finishes under unbroken
audio. The top-level testbench prints the number of pulses and the longest
one at the end of each test.

Once ``PAY`` has lasted ``i_pay_wait`` reference ticks (the refresh setting
``escalate_wait``, 83 us by default), the unit sets ``o_hold_best_effort``,
which stops admission from the best-effort ports only. Saturating
best-effort work then can no longer keep the payment off its banks, while
the real-time port keeps to the rule above. From ``DRAIN`` on,
``o_hold_admit`` stops admission from every port, and ``o_hold_best_effort``
stays set with it. The audio latency bound does not hold across a switch,
and these holds lengthen only the time before the blackout.

The states that the drain and the precharge test come from registers, so each of
these steps lasts at least three cycles (``SETTLE_CYCLES``) before it reads
them.

A PHY update or controller update window that initialization granted just
before the switch started can still be open in the first steps. The drain
simply waits for it, because initialization holds the queue. The unit
requests no PREA and asks for no self-refresh entry while ``i_window_busy``
is set, so none of its commands can reach the DRAM inside that window.

``o_quiet`` tells initialization that the channel may be handed to a PHY
master. It rises only once refresh and power have been paused long enough
for their last command to have left the DFI registers. A request that was
pending when ``o_pause`` rose can still be decided in that cycle, and its
command reaches the DFI two cycles later, so the lead is three cycles
(``PAUSE_CYCLES``). A switch without self-refresh waits eight cycles more
(``EXIT_PAUSE_CYCLES`` is 11), because power holds a power-down or
self-refresh exit that it asked for before the pause until the scheduler
decides it, and tCKE or tSR at their largest encoding (31 tCK) can delay
that by eight cycles. In a switch with self-refresh every rank is already in
self-refresh with no exit pending when the pause starts.

The switch reads the target's ``self_refresh`` and ``mrw_count`` when it
starts, and each MRW table entry when it sends it. A ``mrw_count`` above 8
plays all eight entries. Entry ``k + 1`` is requested no earlier than
``wait_cycles + 1`` cycles after the cycle in which entry ``k`` was
acknowledged on the last channel. The wait after the last entry delays the
release in the same way.

The release drops ``o_hold_queue`` in the cycle after the last entry is
acknowledged on the last channel, or ``wait_cycles`` cycles later when that
entry has a wait. A queued command can then be decided in the first cycle
after the last MRW, which is its first legal cycle when tMRD is 4 tCK. With
an empty table the release follows the end of ``RELOCK`` or ``EXIT`` by one
cycle.

Admission opens earlier than the release, while the queues stay held,
because a piece taken in cycle ``t`` is a queue entry only from cycle
``t + 2`` and an MRW can be decided in the first cycle of its request.
``o_hold_admit`` and ``o_hold_best_effort`` fall in the first cycle of the
request of the second-to-last entry, so the last entry is decided at least one cycle after
admission opens. With a table of one entry, ``o_hold_admit`` falls in the
cycle in which the request would have been raised, and the request follows
one cycle later. Only a one-entry table lengthens the switch, by that cycle.
Admission does not open as early as the swap, because queues filled during
the PHY relock hold up the audio requests that arrive at the release. Run
that way, ``top_sw_stretch_small`` saw audio reads of 178 cycles after a
switch, over the 150-cycle bound.

The clock generator handshake has four phases: the request rises with the
point, the acknowledge rises, the request falls and the acknowledge falls.
The unit swaps the timing bank in the cycle after it sees the acknowledge,
because the clock already runs at the new rate then, so the counters count
real time correctly during the PHY relock. The PHY handshake starts in the
same cycle. ``o_phy_freq`` changes together with the rise of
``o_phy_init_start``, never alone. The unit holds ``o_phy_init_start`` of a
channel until it has seen that channel's ``i_phy_init_complete`` fall and
rise again, and then drops it.

``o_timing_shift`` is the old point minus the new point, which is the
base-2 logarithm of the old tCK over the new tCK.

Requests that do not start a switch
-----------------------------------

* A request for the point in force only updates ``o_status.target``. Nothing
  is held and no command is sent.
* A request that arrives while the unit is busy (a switch, the boot
  sequence or the failed state) is ignored. Poll ``o_status.busy`` before you
  start another switch.
* A request that arrives in the cycle in which the boot sequence starts is
  ignored.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_cfg``, ``i_mrw_table``, ``i_timing_set``
     - in
     - the switch settings of each point, the MRW tables and the live timing
       sets, from the register file
   * - ``i_ref_ticks``
     - in
     - reference ticks of this cycle, for the handshake timeout
   * - ``i_start``, ``i_target``
     - in
     - one-cycle switch request and its point
   * - ``i_boot_req``, ``o_boot_done``
     - both
     - boot sequence after a controller reset
   * - ``o_point``, ``o_status``, ``o_err``
     - out
     - the point in force, the status for the register file and the
       handshake error event
   * - ``o_clkgen_req``, ``o_clkgen_point``, ``i_clkgen_ack``
     - both
     - clock-generator handshake
   * - ``o_phy_init_start``, ``o_phy_freq``, ``i_phy_init_complete``
     - both
     - PHY relock handshake, per channel
   * - ``o_timing_load``, ``o_timing_next``, ``o_timing_freeze``,
       ``o_timing_swap``, ``o_timing_shift``
     - out
     - timing banks of every channel
   * - ``o_pay_refresh``, ``i_refresh_ready``
     - both
     - refresh paid down for the switch, per channel
   * - ``i_pay_wait``
     - in
     - reference ticks of payment before the best-effort ports are held
   * - ``i_pay_blocked``
     - in
     - per channel, a payment refresh waits on audio in the real-time port
   * - ``o_hold_admit``
     - out
     - admission held for every port
   * - ``o_hold_best_effort``
     - out
     - admission held for the best-effort ports
   * - ``o_hold_accept``
     - out
     - the real-time port stops accepting addresses
   * - ``o_hold_queue``, ``o_pause``
     - out
     - queue commands held, refresh and power paused
   * - ``i_chan_status``
     - in
     - queue, in-flight reads, write data and open banks, per channel
   * - ``o_sr_enter``, ``o_sr_exit``, ``i_all_sr``
     - both
     - self-refresh of every rank through the power units
   * - ``o_req``, ``i_ack``
     - both
     - PREA and MRW requests to each channel's scheduler
   * - ``o_quiet``, ``i_window_busy``
     - both
     - PHY master window inside a switch

Commands across the switch
--------------------------

No command is issued while the clock generator may stretch the clock. The
timing unit refuses every decision while ``o_timing_freeze`` is set. The
freeze starts three cycles before the clock request, which covers the two
registers between a decision and the DFI, and lasts until the swap cycle, so
the stretched cycle and the first cycle at the new rate carry no command.
After that the PHY is relocking, and the scheduler has nothing to issue
until the self-refresh exit or the first MRW.

The timing set in force changes only at a switch. ``o_timing_load`` sends
the live copy of the target's set (``i_timing_set[target]``) as it stood in
the cycle before the ``FREEZE`` step, and the swap puts it into force. A
commit of the set in force while no switch runs therefore changes nothing
until the next switch into that point. To run a newly committed set for the
point in force, switch to another point and back. A commit that lands after
the ``FREEZE`` step waits for the next switch.

The counters of a command issued just before the freeze stop counting from
the freeze to the swap and are rescaled in the swap cycle, so that command's
constraints hold in real time after the switch. Freezing before the clock
request only makes them end later, never earlier.

Neighbours
----------

The sequence relies on the other units as follows.

* Refresh and power make no new request from the first cycle after
  ``o_pause`` rises, except the self-refresh exit that ``o_sr_exit`` asks
  for and the exit of a rank that a switch request names. Power keeps an
  exit that it requested before the pause until it is decided, which the
  pause lead covers. The timing unit refuses every decision while
  ``o_timing_freeze`` is set, and its ``a_freeze_idle`` assertion checks it.
* While paused, power takes a rank out of power-down only for a request that
  names it. A rank that is in power-down when a switch without self-refresh
  starts stays there, with CKE low, through the clock change, and the first
  MRW of the table, which names every rank, wakes it with a PDX after the
  swap. With an empty table the rank wakes on its next work after the
  release. The PREA step skips such a rank, because power enters power-down
  only with every bank closed.
* Power keeps every rank in self-refresh while ``o_sr_enter`` is set, even if
  an audio request arrives. It sends one SRX to every rank at once while
  ``o_sr_exit`` is set, and drops ``o_all_sr`` in the cycle after it.
* Initialization grants a pending PHY master window only while ``o_quiet``
  is set, and raises ``i_window_busy`` at most one cycle after the grant.
  The unit drops ``o_quiet`` and then waits three more cycles, so a grant that
  raced the fall of ``o_quiet`` is still seen before the clock request. A
  PHY master request that arrives after ``o_quiet`` has fallen waits for the
  next switch or runs alone after this one.
* Initialization starts no PHY update or controller update window while
  the switch is busy, and ``i_window_busy`` stays set while a window
  granted before the switch is open.
* The scheduler reports ``banks_closed`` and ``queue_empty`` from registers
  that follow the decision by at most one cycle.

Boot
----

``i_boot_req`` from initialization after a controller reset starts the boot
sequence: the ``FREEZE`` step with a load of point 0's set, the ``CLOCK`` step
with point 0 and the ``RELOCK`` step with ``o_phy_freq`` 0. It holds no
traffic and sends no DRAM command. ``o_boot_done`` then rises and stays set
until the next controller reset. The clock generator and the PHY may run at
any point when the boot sequence starts, and they run at point 0 when it
ends.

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
After a switch timeout, admission and the queue stay held, refresh and power
stay paused, and every rank stays precharged or in self-refresh, so the DRAM
sees no further command. After a boot timeout ``o_boot_done`` stays low, so
initialization sends no command. A timeout in the ``CLOCK`` step keeps the
timing counters frozen and the clock request raised. A timeout in the
``RELOCK`` step happens after the swap, so ``o_point`` already names the
target. You recover with a controller reset, which runs the boot sequence
and the whole initialization again.

Blackout budget
---------------

The blackout is measured from the last traffic command before the switch to
the first traffic command after it, in reference time. The figures below
are for a switch with self-refresh and an eight-entry table with waits of 0,
two ranks, a clock stretch of 0.25 us, a PHY relock of 2 us and nominal 8 Gb
timing (tRPab 21 ns, tXSR 287.5 ns, tMRW 10 tCK). Each step of the unit is a
single-cycle transition, and refresh is paid before the drain, so the only
waits are the device's constraints, the clock generator and the PHY.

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
clock (25 ns each at 40 MHz), and a PHY master window inside the switch adds
its length. Keep both within the 0.35 us that is left of the 4 us limit.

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
       admission opens only with the second-to-last entry's request, ahead
       of a one-entry table's request, or at the release
   * - ``a_sr_exclusive``
     - self-refresh entry and exit are never requested together

Together with the timing unit's ``a_freeze_idle``, the first three mean that
no command is issued while the clock is stretched.

Verification
------------

The unit testbench (``dv/unit/freq``) runs the unit with the clock-generator
model from ``dv/models``, which stretches the real clock, a simple PHY per
channel and a stand-in per channel for the queue, the scheduler, refresh and
power. The stand-in admits and issues random traffic with the same status
delay as the channel, acknowledges requests after a random wait, pays
refresh while asked, stops refresh one cycle after ``o_pause`` and enters and
leaves self-refresh. Where a test asks for it, the stand-in also puts idle
ranks into power-down and holds each wake until an exit that a random tCKE
of up to eight cycles allows, as power does, and wakes a rank while paused
only for a switch request that names it. A PHY master stand-in grants
windows while ``o_quiet`` is set, some of them in its last cycle, and a PHY
update stand-in keeps ``i_window_busy`` set from the start of a switch for
a random time. Timing sets are committed at random times throughout.

The checks are written from the sequence above. The testbench fails on any
command decided while frozen, any command on the DFI in a cycle whose length
differs from the cycle before it, admission held before refresh is paid, the
queue held before the drain has ended, self-refresh with a bank open, a clock
request with traffic running, a bank open, the wrong self-refresh state or a
PHY master window open, a loaded set other than the live set of the target,
a load or swap outside a switch, a wrong shift, a swap before the clock has
changed, a PHY started before the swap or at the wrong frequency, an SRX or
MRW out of turn, an MRW with the wrong entry, the wrong chip selects or
before its wait, a release before every entry has been sent, and any
unexpected error. It fails when ``o_hold_admit`` is set without
``o_hold_best_effort``, when the best-effort ports are held in ``PAY``
before it has lasted ``i_pay_wait`` ticks, and when ``o_hold_accept`` is set
outside ``PAY`` or without a report from a channel in the cycle before. It also fails when admission opens in another cycle than
the first of the second-to-last entry's request (or the cycle before a
one-entry table's request), and when the queue is released in any cycle but
the one after the last entry's acknowledge and wait. It also fails on ``o_quiet`` outside
the quiet step of a switch or after fewer than three paused cycles, a PHY master grant outside
the quiet step, any command decided while quiet or on the DFI inside a PHY
master window, a PREA or SRE on the DFI inside a PHY update window, a
switch request or self-refresh entry started while a window was busy, and
a power-down entry after the first paused cycle.

.. list-table::
   :header-rows: 1

   * - test
     - what it runs
   * - ``freq_sequence``, ``freq_sequence_small``
     - every ordered pair of points, self-refresh on every third switch and
       table lengths from 0 to 9
   * - ``freq_random``, ``freq_random_small``
     - 100 and 60 random requests, some for the point in force, with random
       tables, waits, thresholds and acknowledge delays
   * - ``freq_random_4x``, ``freq_random_4x_small``
     - 60 and 40 random requests in which a third of the switches see a
       channel report a rank at 4x, and enter self-refresh whatever the
       table entry says
   * - ``freq_same_point``
     - requests for the point in force between switches
   * - ``freq_boot``
     - boot from point 2, and a reset while point 3 runs the clock
   * - ``freq_window``
     - a PHY master window of 1 to 60 cycles in every switch
   * - ``freq_clkgen_timeout``
     - a clock generator whose acknowledge never arrives, the failed state,
       then a reset, boot and switch
   * - ``freq_phy_timeout``
     - the last channel's PHY never relocks, the error names it, then a
       reset, boot and switch
   * - ``freq_reset``
     - controller resets at random points of 24 switches, each followed
       by boot and a switch
   * - ``freq_blackout``
     - switches between 320 and 40 MHz with self-refresh and eight entries,
       blackout checked against 4 us
   * - ``freq_random_state``
     - ten random requests from random register contents
   * - ``freq_window_late``
     - a PHY master request 0 to 12 cycles after each freeze starts, which
       must wait for the next switch
   * - ``freq_update_window``
     - a PHY update window of 1 to 80 cycles from the start of each of 24
       switches, with and without self-refresh
   * - ``freq_power_down``, ``freq_power_down_small``
     - 40 and 30 switches with ranks entering and leaving power-down up to
       the pause, some tables empty, and at least one exit decided in a
       pause
   * - ``freq_release``, ``freq_release_small``
     - 40 and 30 switches with tables of 1 to 8 entries, every other one
       with waits of up to 3 cycles, each release timed against the last
       MRW acknowledge
   * - ``freq_pay_wait``
     - eight switches with ``i_pay_wait`` of 200 ticks, where the stand-in
       keeps its queue full of audio and pays refresh only once the
       real-time port is held and the queue is empty, as under audio
       traffic to every bank. Every other switch hides the stand-in's
       report until the best-effort ports are held. The test fails
       without at least one real-time port hold and one escalation, and
       the switch watchdog (40 us) fails a switch that never completes.

Every test passes in the simulator. The coverage simulator was not run
again after ``freq_pay_wait`` was added. Coverage has not been measured yet. The
stand-ins have no tXSR or tMRW, so the blackouts measured here (2.5 to 3.0
us in ``freq_blackout``) are below the budget above. The blackout of the
whole controller is measured at the top level.
