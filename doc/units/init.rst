Initialization and PHY windows
==============================

``bsl_init`` powers up the DRAM after every controller reset, runs the PHY
training steps, and grants the windows in which the PHY owns a channel (PHY
update, controller update and PHY master). One instance serves every
channel. The power-up sequence runs on all channels in step, and each
channel has its own window logic (``bsl_init_window``). Step codes, window
kinds and the drain constants are in ``bsl_init_pkg``.

The unit issues no DRAM command itself. MRW, ZQ and PREA go to the scheduler
as maintenance requests, CKE is raised by the power units, and the switch
unit brings the clock generator and the PHY to the boot point. The MRW table
is sent as firmware wrote it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_cfg``, ``i_mrw_table``, ``i_start``, ``i_ref_ticks``
     - in
     - settings (``init_cfg_t``), initialization MRW table, INIT_CTRL.START
       pulse and reference ticks of this cycle
   * - ``o_ready``, ``o_fail``, ``o_status``
     - out
     - initialization complete, a fatal failure, and the status
       (``init_status_t``)
   * - ``o_err_timeout``, ``o_err_train``, ``o_err_phy``, ``o_err_window``
     - out
     - one-cycle error events
   * - ``o_boot_req``, ``i_boot_done``, ``i_switch_busy``,
       ``i_switch_quiet``, ``o_window_busy``
     - out, in
     - boot handshake and coordination with the switch unit
   * - ``i_point``
     - in
     - operating point in force, which sets the count of a PHY master
       window inside a switch
   * - ``o_cke_req``, ``i_cke_done``
     - out, in
     - CKE handshake with the power unit of each channel
   * - ``o_dram_reset_n``, ``o_phy_init_start``, ``i_phy_init_complete``,
       ``i_phy_error``
     - out, in
     - per channel, DRAM reset (low from controller reset), PHY
       initialization handshake and PHY error level
   * - ``o_phy_train_req``, ``o_phy_train_step``, ``i_phy_train_done``,
       ``i_phy_train_fail``
     - out, in
     - training handshake, per channel
   * - ``i_phyupd_req``, ``o_phyupd_ack``, ``o_ctrlupd_req``,
       ``i_ctrlupd_ack``, ``i_phymstr_req``, ``o_phymstr_ack``
     - in, out
     - PHY window handshakes, per channel
   * - ``i_chan_status``
     - in
     - audio queued, data in flight and open banks of each channel
   * - ``o_hold_queue``, ``o_pause``
     - out
     - per channel, queue commands stopped, and the channel held by a window
       from its drain to its end
   * - ``o_pay_refresh``, ``i_refresh_ready``, ``o_window_late``
     - out, in
     - per channel, pay the debt down to the window threshold, its
       readiness, and the PHY request has waited ``response`` cycles
   * - ``o_req``, ``i_ack``, ``o_wake``
     - out, in
     - maintenance requests of each channel and the ranks they need awake

Power-up sequence
-----------------

The sequence starts at every controller reset, and INIT_STATUS.STEP shows
its step code. A wait in reference ticks counts from the first cycle of its
step and ends in the first cycle in which the count reaches the programmed
value.

.. list-table::
   :header-rows: 1

   * - code
     - step
     - what happens
     - ends when
   * - 0
     - boot
     - ``o_boot_req`` is high, so the switch unit takes the clock generator and
       the PHY to point 0 by their handshakes, from whatever point they were
       left at
     - ``i_boot_done``
   * - 1
     - wait for start
     - the DRAM stays in reset
     - INIT_CTRL.START has been written, here or during boot
   * - 2
     - DRAM reset
     - ``o_dram_reset_n`` low on every channel
     - ``reset_ticks`` ticks, then the reset is released
   * - 3
     - CKE wait
     - the DRAM is out of reset with CKE low
     - ``cke_ticks`` ticks
   * - 4
     - CKE
     - ``o_cke_req`` high, so each power unit sends one PDX to all its ranks
     - ``i_cke_done`` on every channel
   * - 5
     - first command wait
     - nothing is sent
     - ``first_cmd_ticks`` ticks
   * - 6
     - PHY start
     - ``o_phy_init_start`` high on every channel
     - each channel's ``i_phy_init_complete`` has been seen low and then high
   * - 7
     - MRW table
     - entries 0 to ``mrw_count - 1`` go out in order as MRW requests to all
       ranks of every channel at once, at HOLD class. After each entry has been
       acknowledged on every channel the unit waits ``wait_cycles`` controller
       cycles before it requests the next, so two entries are at least
       ``wait_cycles + 1`` cycles apart
     - the last entry has been acknowledged and waited for, skipped when
       ``mrw_count`` is 0
   * - 8
     - ZQ calibration
     - ZQ start then ZQ latch to rank 0, then to rank 1. The timing unit spaces
       them by tZQCAL and tZQLAT
     - the last latch has been acknowledged
   * - 9
     - training
     - after a four-cycle pause that lets the last command leave the DFI
       pipeline, each step ``s`` with ``train_enable[s]`` set is requested on
       every channel (``o_phy_train_req`` high, ``o_phy_train_step`` = ``s``).
       A channel's request drops when its ``i_phy_train_done`` rises, and the
       next step starts once every channel's done has fallen again
     - all enabled steps have passed
   * - 10
     - done
     - ``o_ready`` rises, refresh and power start, and the ports admit the
       requests that they have held
     -
   * - 11
     - failed
     - every request of the sequence is withdrawn and the DRAM reset is left
       as it was
     - a controller reset

INIT_STATUS.BUSY is set in steps 0 and 2 to 9. INIT_STATUS.TRAIN_STEP gives
the training step being run, or the last one run. The register file refuses
a start written while initialization runs or after it has ended.

With the reset values the waits are tINIT1 (200 us), tINIT3 (2 ms) and
tINIT5 (2 us), and power-up takes about 2.2 ms. You can shorten them in
simulation. Until ``o_ready`` rises the top holds admission, and the ports
keep the requests that they accept until initialization is complete.

Failures
--------

Every handshake that the sequence waits for (boot, CKE, PHY start, each MRW
and ZQ acknowledge, each training step) must complete within ``timeout``
reference ticks from its start. A timeout of 0 turns the check off.

.. list-table::
   :header-rows: 1

   * - cause
     - event
     - ``port``
     - ``info``
     - outcome
   * - a handshake takes longer than ``timeout``
     - ``o_err_timeout``
     - 0
     - step code
     - step 11, ``o_fail``
   * - ``i_phy_train_fail`` with ``i_phy_train_done``
     - ``o_err_train``
     - channel
     - training step
     - step 11, ``o_fail``
   * - rising edge of ``i_phy_error``, or ``i_phy_error`` high in the
       first cycle after a reset
     - ``o_err_phy``
     - channel
     - step code
     - ``o_fail``, and step 11 if the sequence is still running
   * - a PHY window longer than its maximum
     - ``o_err_window``
     - channel
     - window kind: 0 PHY update, 1 controller update, 2 PHY master
     - the channel is taken back (PHY update, PHY master)

When several channels report in the same cycle, the event names the lowest.
Every failure but the window error is fatal (see the interface
specification, Fatal errors). A PHY error after initialization leaves
``o_ready`` high, so pieces already queued can still reach the DRAM,
although their bursts end with SLVERR. ``i_phy_error`` is not sampled in the
last reset cycle, so an error held through a reset is seen in the first
cycle after it and ``o_fail`` rises one cycle later.

To recover from a failure, read the error registers, reset the controller
domain, reload the tables and settings that the reset cleared, and write
INIT_CTRL.START again. The reset drops every outstanding AXI transaction and
brings the PHY back to the boot point. The DRAM is reset again by the
sequence, so its contents are lost.

PHY windows
-----------

Windows are served only after initialization. Each channel runs one window
at a time, preferring a PHY update, then a PHY master request whose deferral
has ended, then a controller update that has fallen due. A window outside a
switch goes through these phases:

.. list-table::
   :header-rows: 1

   * - phase
     - outputs
     - ends when
   * - pay
     - ``o_pay_refresh``, and ``o_window_late`` once the request has waited
       ``response`` cycles. Queue traffic, audio included, keeps issuing.
     - ``i_refresh_ready`` (debt at or below the window threshold)
   * - drain
     - ``o_hold_queue``, ``o_pause``
     - 12 cycles have passed, and ``inflight_empty`` and ``wdata_empty`` are
       set
   * - close (PHY master only)
     - PREA requests at ``MPRI_WINDOW``, one rank at a time, ``o_wake`` for
       all ranks
     - every bank of the channel is closed
   * - quiet (PHY master only)
     - as in drain
     - 4 cycles have passed and no read is in flight
   * - grant
     - ``o_phyupd_ack``, ``o_phymstr_ack`` or ``o_ctrlupd_req``, and
       ``o_window_busy``
     - the PHY drops its request, the window reaches its limit, or
       ``update_max`` cycles have passed for a controller update
   * - end
     - the acknowledge is low
     - for a controller update, ``i_ctrlupd_ack`` is low

The specification (Maintenance, PHY windows) gives the window threshold,
the late payment and the bounds. The top uses ``o_pause`` of a channel to
hold its admission and to pause its refresh and power requests from the
drain to the end of the window, and admission resumes in the cycle after the
window ends. The other channel of the large build runs on.

The channel status comes from registers that already count a decision of
the cycle before the hold, so a drain that sees ``inflight_empty`` and
``wdata_empty`` set has nothing left in flight, and the grant follows in the
next cycle. Writes still in the queue are held and do not delay the window.
The 12 cycles of the drain cover a power-state exit requested before the
pause, which waits at most ``cke`` or ``sr`` at their largest encoding
(31 tCK, eight cycles) and reaches the DFI two cycles after its decision. A
switch that starts in the pay or drain phase, or in close or quiet while no
precharge is pending, takes the channel first, and the window releases the
queue and starts again after the switch.

**Window length.** A window counts from the first cycle of its grant. Its
limit is ``update_max`` for a PHY update, ``master_max`` for a PHY master
inside a switch, and the smaller of the two for a PHY master alone. The
length count adds 1 in every cycle of a window, except inside a switch,
where it adds ``1 << i_point``, the clock divider of the point in force.
``master_max`` is thus a real time of 320 MHz cycles in the blackout. The
count saturates at 65,535. When the PHY still holds its request in a cycle
whose count has reached ``limit`` (the first cycle is 0), the unit raises
one ``o_err_window`` and takes the channel back. The
acknowledge falls in the next cycle and the queue runs again one cycle
later. The unit then ignores that kind of request until it has seen it low,
so a request held high forever costs one window and one error. A PHY master
window inside a switch that is taken back drops ``o_window_busy``, and the
switch goes on. The PHY must leave the DRAM bus when the acknowledge falls.

**Late windows.** Each channel counts, per kind, the cycles that a PHY update
and a PHY master request have been high and not ignored, and that a
controller update has been forced, saturating. A count clears when its
request falls, or for a controller update after the first cycle of its
grant. The count runs through a switch, the PHY master's deferral and a
window given up, because the PHY waits through all of them.
``o_window_late`` is registered and set while the window is in its pay,
drain, close or quiet phase and the count has reached ``response``. It is
never set for a controller update that has not been forced, nor for a PHY
master inside a switch, whose switch pays the refresh.

**Controller updates.** With ``ctrlupd_enable`` set, an update falls due
``ctrlupd_interval`` reference ticks after initialization completes and
again that many ticks after each request (the first cycle of
``o_ctrlupd_req``). The count runs through windows and switches, so two
requests are at least ``ctrlupd_interval`` ticks apart. On a channel that
nothing else holds, the request follows the later of the due point and the
end of the gap below within one reference tick, the pay phase, the drain
and two cycles. Until it is forced, an update
starts only while the channel has no audio entry queued, and gives up before
the drain if one arrives in the pay phase.

The interval count restarts at the due point, and an update that is still
due once it has again reached ``ctrlupd_interval`` is forced. The count holds at that value until the
grant and marks the update as forced, so no flag of its own is kept. A
forced update is started from idle whatever audio is queued, keeps its
window when audio arrives in the pay phase, and goes late like a PHY update.
It still ranks below a PHY update and a PHY master window whose deferral has
ended. The specification (Maintenance, PHY windows) gives the worst time
from the due point to the grant. Besides the interval count, a forced
update keeps a 16-bit count of the cycles since it was forced, because
``response`` is in controller cycles while the interval count is in
reference ticks.

**Gap after a window.** A controller update, forced or not, starts from
idle only once the channel has gone 150 cycles, the audio latency bound,
without a hold. An 8-bit count restarts at 0 in every cycle of the drain,
close, quiet, grant and end phases of any window, granted or not, and
otherwise counts up to 150 and holds there. It starts at 150 after reset.
An audio read accepted before a hold ended has returned its data within
the bound, so no audio read waits through a window and a controller update
after it. The gap moves neither the interval count nor the forced update's
wait count, so a forced update that waits out a gap longer than
``response`` is late from its first pay cycle. A PHY update, or a PHY
master request whose deferral has ended, still starts during the gap, and
its hold starts the count again. A PHY that always raises its next request
within 151 cycles of a window's end therefore keeps a forced update out.
The gap holds back only controller updates. A PHY update or PHY master
request raised soon after a controller update starts at once, and the PHY
must space its requests from the end of a controller update as it does
from its own windows.

``o_ctrlupd_req`` stays high for exactly ``update_max`` cycles whether or
not the PHY acknowledges. If ``i_ctrlupd_ack`` is still high ``timeout``
ticks after the request falls, the unit reports an overrun and releases the
channel.

**PHY master.** A PHY master request outside a switch waits up to
``master_defer`` reference ticks for one, and then runs alone through the
phases above. If a switch is running or starts meanwhile, the window waits
for ``i_switch_quiet``, raises ``o_window_busy`` in its first cycle, is
granted in the next and holds ``o_window_busy`` until the PHY releases it.
The switch waits while ``o_window_busy`` is high, so the window counts in
the blackout. If the switch passes its quiet step without the window, the
request goes back to its deferral.

PHY update and controller update requests that arrive during a switch wait
until it ends. A window granted before a switch starts keeps
``o_window_busy`` high until it ends, and the switch sends no command of its
own while it is high.

Resets
------

A controller reset clears the sequence, every window and every error flag,
drops every request and acknowledge, and puts the DRAM into reset at once.
The sequence starts again with the boot step, so a reset during a switch or
at another point is taken back to point 0 before any DRAM command.
