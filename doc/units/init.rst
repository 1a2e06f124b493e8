Initialization and PHY windows
==============================

``bsl_init`` powers up the DRAM after every controller reset, runs the PHY
training steps, and grants the windows in which the PHY owns a channel: PHY
update, controller update and PHY master. One instance serves every channel.
The power-up sequence runs on all channels in step, and each channel has its
own window logic (``bsl_init_window``). Step codes, window kinds and the drain
constants are in ``bsl_init_pkg``.

The unit never issues a DRAM command itself. Mode-register writes, ZQ
commands and precharges go to the scheduler as maintenance requests, CKE is
raised by the power units, and the clock generator and PHY are brought to the
boot point by the switch unit. The MRW table is sent as firmware wrote it and
is never interpreted.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_cfg``, ``i_mrw_table``
     - in
     - settings (``init_cfg_t``) and the initialization MRW table
   * - ``i_start``
     - in
     - pulse from INIT_CTRL.START
   * - ``i_ref_ticks``
     - in
     - reference ticks elapsed in this cycle
   * - ``o_ready``
     - out
     - initialization is complete
   * - ``o_pause``
     - out
     - per channel, a PHY window holds the channel from its drain to its end
   * - ``o_fail``
     - out
     - a failure was seen, so the ports answer every new request with SLVERR
   * - ``o_status``
     - out
     - busy, done, failed, step and training step (``init_status_t``)
   * - ``o_err_timeout``, ``o_err_train``, ``o_err_phy``, ``o_err_window``
     - out
     - error events, one cycle each
   * - ``o_boot_req``, ``i_boot_done``
     - both
     - boot-point handshake with the switch unit
   * - ``o_cke_req``, ``i_cke_done``
     - both
     - CKE handshake with the power unit of each channel
   * - ``o_dram_reset_n``
     - out
     - DRAM reset, per channel, low from controller reset
   * - ``o_phy_init_start``, ``i_phy_init_complete``
     - both
     - PHY initialization handshake, per channel
   * - ``o_phy_train_req``, ``o_phy_train_step``, ``i_phy_train_done``,
       ``i_phy_train_fail``
     - both
     - training handshake, per channel
   * - ``i_phyupd_req``, ``o_phyupd_ack``, ``o_ctrlupd_req``, ``i_ctrlupd_ack``,
       ``i_phymstr_req``, ``o_phymstr_ack``
     - both
     - PHY window handshakes, per channel
   * - ``i_phy_error``
     - in
     - PHY error level, per channel
   * - ``i_chan_status``
     - in
     - audio queued, reads in flight, write data in flight and open banks of
       each channel
   * - ``o_hold_queue``
     - out
     - stop queue commands on the channel, maintenance commands go on
   * - ``o_pay_refresh``, ``i_refresh_ready``
     - both
     - pay the refresh debt down to the window threshold before a window
   * - ``o_window_late``
     - out
     - per channel, the PHY request that the window serves has waited
       ``response`` cycles without its grant
   * - ``o_req``, ``i_ack``, ``o_wake``
     - both
     - maintenance requests of the channel and the ranks they need awake
   * - ``i_switch_busy``, ``i_switch_quiet``, ``o_window_busy``
     - both
     - coordination with the operating-point switch

Power-up sequence
-----------------

The sequence below starts at every controller reset. Each step is shown in
INIT_STATUS.STEP with the code in the first column. The waits in reference
ticks are counted from the first cycle of their step and end on the first
cycle in which the count reaches the programmed value.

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
the training step being run, or the last one run. A start written while
initialization runs or after it has ended has no effect (the register file
refuses it).

With the reset values, the waits are tINIT1 (200 us), tINIT3 (2 ms) and tINIT5
(2 us) at 24.576 MHz, and power-up takes about 2.2 ms. You can shorten them
in simulation.

Until ``o_ready`` rises, the top holds admission, so the ports accept
requests into their buffers and keep them. Nothing is lost, and the requests
run once initialization is complete.

Failures
--------

Every handshake that the sequence waits for (boot, CKE, PHY start, each MRW
and ZQ acknowledge, each training step) must complete within ``timeout``
reference ticks, counted from the start of that handshake. A timeout of 0
turns the check off.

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

When several channels report in the same cycle, the event names the lowest
one. Each of these failures except the window error is fatal: every port
then ends each burst that it holds with SLVERR, without waiting for the
channel, and answers every later request with SLVERR, as the interface
specification gives under Fatal errors. A PHY error after initialization
leaves ``o_ready`` high, so pieces already in a channel queue can still
reach the DRAM, although their bursts end with SLVERR.

The unit does not look at ``i_phy_error`` in the last reset cycle, because
the edge that ends the reset loads the next state of that cycle. A PHY error
held through a reset is therefore detected in the first cycle after it, and
``o_fail`` rises one cycle later, as for any other rise.

To recover from a failure:

#. Read the error registers to find the cause.
#. Reset the controller domain. This drops every outstanding AXI transaction
   and brings the PHY back to the boot point.
#. Reload the tables and settings that the reset cleared.
#. Write INIT_CTRL.START again and wait for INIT_STATUS.DONE or FAILED.

The DRAM is reset again as part of the sequence, so its contents are lost.

PHY windows
-----------

Windows are served only after initialization is complete. Each channel runs
one window at a time, in this order of preference: PHY update, a PHY master
request whose deferral has ended, and a controller update that has fallen
due. A window outside a switch goes through these phases.

.. list-table::
   :header-rows: 1

   * - phase
     - outputs
     - ends when
   * - pay
     - ``o_pay_refresh``. Queue traffic, audio included, keeps issuing, and
       ``o_window_late`` once the request has waited ``response`` cycles
     - ``i_refresh_ready``, the debt is at or below the window threshold
   * - drain
     - ``o_hold_queue``, ``o_pause``
     - 12 cycles have passed, and neither read nor write data is in flight
       (``inflight_empty`` and ``wdata_empty``)
   * - close (PHY master only)
     - PREA requests at WINDOW class, one rank at a time, ``o_wake`` for all
       ranks
     - every bank of the channel is closed
   * - quiet (PHY master only)
     - as in drain
     - 4 cycles have passed and no read is in flight
   * - grant
     - ``o_phyupd_ack``, ``o_phymstr_ack`` or ``o_ctrlupd_req``, and
       ``o_window_busy``
     - the PHY drops its request, the window reaches its limit with the
       request still high, or after ``update_max`` cycles for a controller
       update
   * - end
     - the acknowledge is low
     - for a controller update, ``i_ctrlupd_ack`` is low

Until the grant, only queue traffic is held, so the refresh that the pay phase
waits for always runs. That refresh yields to audio until the window is late,
and then takes the limit class in the refresh unit, so audio on every bank of
a rank cannot hold a PHY window off for longer than the grant bound of the
specification. Refresh that has been paid is then paused with the
queue. The top uses ``o_pause`` of a channel both to hold its admission and to
pause its refresh and power requests, from the drain to the end of the
window. Admission resumes in the cycle after the window ends. The other
channel of the large build runs on.

The drain must let out everything that was decided before the hold. The
channel status shows it: ``inflight_empty`` covers RD and MRR data, and
``wdata_empty`` rises in the cycle that carries the last write data phase of
every WR and MWR decided. The status comes from registers that already count
a decision of the cycle before the hold, so a drain that sees both set has
nothing left in flight after that cycle, and the grant follows in the next
one. Writes still in the queue are held with it and do not delay the
window. The drain still lasts at least 12 cycles, which cover a power-state
exit that was requested before the pause. Such an exit waits at most tCKE or
tSR at their largest encoding (31 tCK, eight cycles) and is on the DFI bus
two cycles after its decision. A switch that starts during the pay or
drain phase, or during close or quiet while no precharge is pending, takes
the channel first: the window releases the queue and starts again after the
switch.

**Window length.** A window counts from the first cycle of its grant. Its
limit is ``update_max`` for PHY updates, ``master_max`` for a PHY master
inside a switch, and the smaller of ``update_max`` and ``master_max`` for a
PHY master alone, which is the update window of the audio budget. When the
PHY still holds its request in cycle ``limit`` of the window (counting from
0), the window overruns. The unit raises one ``o_err_window`` event and takes
the channel back: the acknowledge falls in the next cycle, the window ends as
it does when the PHY drops its request, and the queue runs again one cycle
later. The unit then ignores that request, kind by kind, until it has seen it
low, so a request held high forever costs one window and one error. A request
that rises again after it has fallen starts a new window. A PHY master window
inside a switch that is taken back drops ``o_window_busy``, and the switch
goes on. The PHY must leave the DRAM bus when the acknowledge falls.

**Late windows.** Each channel counts, per kind, the cycles that a PHY update
and a PHY master request have been high and not ignored, saturating at the
counter's width, and clears the count when the request falls. The count runs
through a switch, the PHY master's deferral and a window given up, because
the PHY waits through all of them. ``o_window_late`` is registered and is
set in the cycles in which the window is in its pay, drain, close or quiet
phase for that kind and the count has reached ``response``. It is never set
for a controller update, which the controller starts itself and can give up,
nor for a PHY master inside a switch, whose switch pays the refresh. A
``response`` above the time that a payment takes leaves the flag low.

**Controller updates.** With ``ctrlupd_enable`` set, an update falls due
``ctrlupd_interval`` reference ticks after initialization completes, and again
that many ticks after each request (the first cycle of ``o_ctrlupd_req``). The
count restarts at each request and keeps running through windows and switches,
so two requests are at least ``ctrlupd_interval`` ticks apart. On a channel
that nothing else holds, the request follows the due point within one
reference tick, the pay phase, the drain and two cycles. An update starts only
while the channel has no audio entry queued, and gives up before the drain if
one arrives during the pay phase. ``o_ctrlupd_req`` stays high for exactly
``update_max`` cycles whether or not the PHY acknowledges. If
``i_ctrlupd_ack`` is still high ``timeout`` ticks after the request falls, the
unit reports an overrun and releases the channel.

**PHY master.** A PHY master request outside a switch waits up to
``master_defer`` reference ticks for one, then runs alone through the phases
above. If a switch is running, or starts while the request waits, the window
waits for ``i_switch_quiet`` (the switch has drained, precharged and paused
refresh and power). It raises ``o_window_busy`` in the first cycle of
``i_switch_quiet``, is granted in the next, and holds ``o_window_busy`` until
the PHY releases it. The switch waits while ``o_window_busy`` is high, so the
window counts in the blackout. If the switch passes its quiet step without the
window, the request goes back to its deferral.

PHY update and controller update requests that arrive during a switch wait
until it ends. A window granted before a switch starts keeps
``o_window_busy`` high until it ends, and the switch must send no command of
its own (the precharge and self-refresh entry of its drain) while
``o_window_busy`` is high.

Resets
------

A controller reset clears the sequence, every window and every error flag,
drops every request and acknowledge, and puts the DRAM into reset at once.
The sequence starts again with the boot step, so a reset during a switch or
while another point is in force is taken back to point 0 before any DRAM
command.
