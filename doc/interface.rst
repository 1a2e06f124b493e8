Bislig-LPDDR interface specification
====================================

The controller connects AXI4 masters to one or two LPDDR4 x16 channels
through a 1:4 DFI-style PHY. This page gives what you see at its ports: the
signals, the AXI behaviour, the DFI-style command and data timing, resets,
and the outcome wherever two requests meet on one address or resource. The
registers are in the register reference, and the internal units in the
design specification.

Builds
------

.. list-table::
   :header-rows: 1

   * - parameter
     - small build
     - large build
   * - ``NUM_CHANNELS``
     - 1
     - 2
   * - ``NUM_RANKS`` (per channel)
     - 1
     - 2
   * - ``NUM_PORTS`` (port 0 is the real-time port)
     - 2
     - 4

Ports
-----

Every signal except ``i_ref_clk`` and ``i_ref_rst_n`` belongs to the
``i_clk`` domain, and the controller samples these inputs on the rising edge
of ``i_clk``. Per-port signals are
packed arrays indexed by port, per-channel signals are indexed by channel,
and the DFI buses add the phase (``o_dfi_cmd[channel][phase]``). The reset
column gives the value that an output holds while the controller reset is
applied, as described in Resets. Inputs have no reset value.

Clocks and resets
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - width
     - clock
     - reset
     - meaning
   * - ``i_clk``
     - in
     - 1
     -
     -
     - controller clock, 320, 160, 80 or 40 MHz, held high by the clock
       generator during a divider change
   * - ``i_rst_n``
     - in
     - 1
     - ``i_clk``
     -
     - controller reset, synchronous, active low. It also resets the APB
       port and every register
   * - ``i_ref_clk``
     - in
     - 1
     -
     -
     - 24.576 MHz always-on reference clock
   * - ``i_ref_rst_n``
     - in
     - 1
     - ``i_ref_clk``
     -
     - reference-domain reset, synchronous, active low

AXI ports
~~~~~~~~~

Port 0 is the real-time port. The structures are given under AXI channel
structures below.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - width
     - clock
     - reset
     - meaning
   * - ``i_axi_aw_valid``, ``o_axi_aw_ready``
     - in, out
     - 1 per port
     - ``i_clk``
     - ready 0
     - write address handshake
   * - ``i_axi_aw``
     - in
     - ``axi_ax_t`` (64) per port
     - ``i_clk``
     -
     - write address
   * - ``i_axi_w_valid``, ``o_axi_w_ready``
     - in, out
     - 1 per port
     - ``i_clk``
     - ready 0
     - write data handshake
   * - ``i_axi_w``
     - in
     - ``axi_w_t`` (145) per port
     - ``i_clk``
     -
     - write data, strobes and WLAST
   * - ``o_axi_b_valid``, ``i_axi_b_ready``
     - out, in
     - 1 per port
     - ``i_clk``
     - valid 0
     - write response handshake
   * - ``o_axi_b``
     - out
     - ``axi_b_t`` (8) per port
     - ``i_clk``
     - not defined
     - write response, meaningful only while ``o_axi_b_valid`` is 1
   * - ``i_axi_ar_valid``, ``o_axi_ar_ready``
     - in, out
     - 1 per port
     - ``i_clk``
     - ready 0
     - read address handshake
   * - ``i_axi_ar``
     - in
     - ``axi_ax_t`` (64) per port
     - ``i_clk``
     -
     - read address
   * - ``o_axi_r_valid``, ``i_axi_r_ready``
     - out, in
     - 1 per port
     - ``i_clk``
     - valid 0
     - read data handshake
   * - ``o_axi_r``
     - out
     - ``axi_r_t`` (137) per port
     - ``i_clk``
     - not defined
     - read data, response and RLAST, meaningful only while
       ``o_axi_r_valid`` is 1

APB port
~~~~~~~~

The APB port has no clock or reset of its own. It runs on ``i_clk`` and is
reset by ``i_rst_n``.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - width
     - clock
     - reset
     - meaning
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - in
     - 1 each
     - ``i_clk``
     -
     - select, enable and direction
   * - ``i_apb_paddr``
     - in
     - 12
     - ``i_clk``
     -
     - byte address, bits 1:0 ignored
   * - ``i_apb_pwdata``, ``i_apb_pstrb``
     - in
     - 32, 4
     - ``i_clk``
     -
     - write data and byte strobes
   * - ``i_apb_pprot``
     - in
     - 3
     - ``i_clk``
     -
     - ignored
   * - ``o_apb_pready``, ``o_apb_prdata``, ``o_apb_pslverr``
     - out
     - 1, 32, 1
     - ``i_clk``
     - 0, 0, 0
     - response (see the register reference for wait states and PSLVERR)

Clock generator and PHY control
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every signal below except the clock-generator handshake has one bit, or one
field, per channel. The inputs are sampled on ``i_clk`` without a
synchronizer, so the clock generator and the PHY must drive them from the
controller clock's domain, as a DFI PHY does.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - width
     - clock
     - reset
     - meaning
   * - ``o_clkgen_req``, ``o_clkgen_point``, ``i_clkgen_ack``
     - out, out, in
     - 1, 2, 1
     - ``i_clk``
     - 0, 0
     - clock-generator handshake for an operating-point switch
   * - ``o_dram_reset_n``
     - out
     - 1
     - ``i_clk``
     - 0
     - DRAM reset, active low
   * - ``o_phy_init_start``, ``o_phy_freq``, ``i_phy_init_complete``
     - out, out, in
     - 1, 2, 1
     - ``i_clk``
     - 0, 0
     - PHY initialization and frequency handshake, ``o_phy_freq`` is the
       operating point
   * - ``o_phy_train_req``, ``o_phy_train_step``, ``i_phy_train_done``,
       ``i_phy_train_fail``
     - out, out, in, in
     - 1, 3, 1, 1
     - ``i_clk``
     - 0, 0
     - training steps run by the PHY
   * - ``i_phyupd_req``, ``o_phyupd_ack``
     - in, out
     - 1, 1
     - ``i_clk``
     - 0
     - PHY-requested update window
   * - ``o_ctrlupd_req``, ``i_ctrlupd_ack``
     - out, in
     - 1, 1
     - ``i_clk``
     - 0
     - controller-requested update window
   * - ``i_phymstr_req``, ``o_phymstr_ack``
     - in, out
     - 1, 1
     - ``i_clk``
     - 0
     - PHY master window
   * - ``i_phy_error``
     - in
     - 1
     - ``i_clk``
     -
     - PHY error status, taken on its rising edge

DFI-style command and data ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - width
     - clock
     - reset
     - meaning
   * - ``o_dfi_cmd``
     - out
     - ``dfi_cmd_t`` (52) per channel and phase
     - ``i_clk``
     - ``CMD_NOP`` with every field 0, in every phase
     - decoded command starting in that phase
   * - ``o_dfi_wrdata_en``
     - out
     - 4 per channel
     - ``i_clk``
     - 0
     - write data phase enables
   * - ``o_dfi_wrdata``, ``o_dfi_wrdata_mask``
     - out
     - 128, 16 per channel
     - ``i_clk``
     - not reset
     - write data, 32 bits and 4 mask bits per phase, not defined while
       ``o_dfi_wrdata_en`` is 0
   * - ``i_dfi_rddata_valid``, ``i_dfi_rddata``
     - in
     - 4, 128 per channel
     - ``i_clk``
     -
     - read data, 32 bits per phase

Interrupt
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - width
     - clock
     - reset
     - meaning
   * - ``o_irq``
     - out
     - 1
     - ``i_clk``
     - 0
     - level interrupt (see IRQ_STATUS and IRQ_ENABLE)

AXI channel structures
~~~~~~~~~~~~~~~~~~~~~~

The AXI channels are packed structures. The fields below are listed from the
most significant bit down. Fields marked ignored have no effect, and the
response is never EXOKAY.

.. list-table::
   :header-rows: 1

   * - structure
     - fields and widths
   * - ``axi_ax_t`` (AW and AR)
     - ``id`` 6, ``addr`` 33, ``len`` 8, ``size`` 3, ``burst`` 2, ``lock`` 1,
       ``cache`` 4, ``prot`` 3, ``qos`` 4. ``lock``, ``cache``, ``prot`` and
       ``qos`` are ignored, and priority comes from the port number alone
   * - ``axi_w_t``
     - ``data`` 128, ``strb`` 16, ``last`` 1
   * - ``axi_b_t``
     - ``id`` 6, ``resp`` 2
   * - ``axi_r_t``
     - ``id`` 6, ``data`` 128, ``resp`` 2, ``last`` 1

A command slot ``dfi_cmd_t`` holds the fields below, from the most
significant bit down. The PHY must read only the fields that the command
uses, because the others can carry any value (a RD carries the row of its
entry, for example). Every field of a ``CMD_NOP`` slot is 0.

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``cmd``
     - 5
     - 0 NOP, 1 ACT, 2 RD, 3 WR, 4 MWR, 5 PRE, 6 PREA, 7 REFAB, 8 REFPB,
       9 MRW, 10 MRR, 11 SRE, 12 SRX, 13 PDE, 14 PDX, 15 ZQSTART, 16 ZQLATCH
   * - ``cs``
     - 2
     - chip-select mask, bit ``r`` for rank ``r`` (bit 1 is 0 in the small
       build)
   * - ``bank``
     - 3
     - bank
   * - ``row``
     - 17
     - row, for ACT
   * - ``col``
     - 10
     - column of the first 16-bit word, for RD, WR and MWR
   * - ``bl32``
     - 1
     - BL32 burst
   * - ``mr_addr``, ``mr_data``
     - 6, 8
     - mode register and value, for MRW and MRR

Handshakes
----------

Every handshake below is level-based: a request stays high until its
acknowledge rises, falls after it, and the acknowledge then falls. Outside a
controller reset, and a fatal error that stops initialization and withdraws
every request of the power-up sequence (``o_phy_train_req`` included), a
request is never withdrawn before its acknowledge. A controller reset drops
every request at once (see Resets).

.. list-table::
   :header-rows: 1

   * - handshake
     - sequence
   * - clock generator
     - ``o_clkgen_req`` rises with ``o_clkgen_point`` set to the target
       point. The generator holds ``i_clk`` high across its divider change
       and raises ``i_clkgen_ack``. The controller drops the request in the
       cycle after it samples the acknowledge, and in the same cycle raises
       ``o_phy_init_start`` with ``o_phy_freq`` set to the target point on
       every channel. The generator drops the acknowledge. The switch goes
       on only when the acknowledge is low and every PHY has relocked. No
       command is driven on ``o_dfi_cmd`` in the cycle after a cycle with
       the request or the acknowledge high.
   * - PHY frequency and initialization
     - ``o_phy_freq`` changes only together with the rise of
       ``o_phy_init_start``. The PHY drops ``i_phy_init_complete`` while it
       relocks and raises it again. The controller holds
       ``o_phy_init_start`` until it has seen ``i_phy_init_complete`` fall
       and rise, and sends no command meanwhile.
   * - training
     - ``o_phy_train_req`` rises with ``o_phy_train_step``. The PHY raises
       ``i_phy_train_done``, with ``i_phy_train_fail`` if the step failed.
       The controller drops the request and the PHY drops both. The steps
       whose INIT_STEPS.TRAIN_ENABLE bit is set run in ascending order, on
       every channel at once, with ``o_phy_train_step`` giving the step
       number. The next step starts only when every channel has dropped
       ``i_phy_train_done``.
   * - PHY update and PHY master
     - The PHY raises ``i_phyupd_req`` or ``i_phymstr_req`` and holds it for
       the whole window. The controller acknowledges once no data is in
       flight (and, for a PHY master, every bank is closed) and holds the
       acknowledge until the request falls or the window's maximum has
       passed (see PHY windows below).
   * - controller update
     - The controller raises ``o_ctrlupd_req`` once no data is in flight,
       holds it for the programmed window length, and drops it. The PHY
       acknowledges while it uses the window.

After every controller reset, the controller first takes the clock
generator and the PHY to operating point 0 by these handshakes, whatever
point they were left at, and sends no DRAM command before that. It holds
``o_dram_reset_n`` low until firmware starts initialization (INIT_CTRL),
and then runs the power-up sequence:

#. ``o_dram_reset_n`` stays low for INIT_TIMES0.RESET_TICKS and then rises.
#. CKE rises INIT_TIMES0.CKE_TICKS later, signalled by one PDX with the chip
   select of every rank.
#. The first command follows INIT_TIMES1.FIRST_CMD_TICKS after that.
#. The PHY initialization handshake runs.
#. The initialization MRW table goes to every rank at once.
#. ZQ start and latch run on each rank in turn.
#. Each training step enabled in INIT_STEPS runs.

The ports accept requests meanwhile and hold them until initialization
completes. A failed training step, a handshake that outlasts the programmed
timeout or a rising ``i_phy_error`` stops initialization, sets the error
status and the interrupt, and is a fatal error (see Fatal errors below).
Firmware recovers with a controller reset and a new initialization.

Switches, PHY windows and power states
--------------------------------------

Operating-point switch
~~~~~~~~~~~~~~~~~~~~~~

A switch pays refresh while traffic runs. When a payment refresh waits on a
bank that audio accepted by the real-time port still needs, that port holds
AWREADY and ARREADY low until the refresh has been decided, so that the
audio it has accepted can issue and free the bank. Each hold ends with a
refresh paid. Because the port accepts nothing while it is held, the hold
lasts until the audio that the port had accepted for the channel when the
hold began has issued its last column command, and then at most

``ceil((close + max(RFCAB, RFCPB, PBR2PBR)) / 4) + 4`` controller cycles,

where ``close`` is ``max(RAS, RCD + WR + 8, RCD + RTP + 8) + max(RPAB,
RPPB)``, from the timing fields of the point in force, in tCK. This covers
the close of the bank, one refresh of the rank that may go first at its
postponement limit, the decision and the register stages, and comes to 120
cycles with the reset timing set. The time that the held audio takes depends on that audio, and no
bound on it is given inside a switch. It grows with bursts larger than the
queue reserve, with an all-bank refresh at its limit ahead of the audio, and
while the master holds RREADY low or sends write data late. A hold that
starts once admission has stopped for the drain lasts until the
drain ends. Once the payment steps of a switch have lasted
``escalate_wait`` (REF_ESCALATE) in sum, the best-effort ports are held too,
and once they have lasted 2,048 ticks more, the real-time port accepts no
address until the precharge of the switch ends,
whatever the audio. The specification (Switch and initialization) gives
the time in which the payment then ends. A switch stops
admission once refresh has been paid, drains every queue and
holds the queues until the target point's MRW table has been sent. Admission
opens again in the cycle in which the second-to-last MRW of the table is
requested, and the only MRW of a one-entry table is requested one cycle after
admission opens. The requests that the ports accepted during the switch
therefore start to enter the queues at least one cycle before the last MRW
can be decided. The queues are released in the cycle after the decision of
the last MRW, or after that entry's wait when it has one, so a queued
command can start exactly tMRD after the last MRW, 4 tCK at the smallest
value. With an empty table, admission and the queues are released together,
in the cycle after the PHY relock ends, or after the self-refresh exit has
been decided when the point uses self-refresh.

Apart from that hold, the ports keep accepting requests during a switch, up
to their own limits, and hold them until admission opens. A write and a read
to one address that meet across a switch keep the outcome given in Requests
that meet, because the queues hold their entries through the switch. The APB
port keeps working during a switch, except that no transfer advances while
the clock generator holds ``i_clk`` high, and a second switch start is
refused (see the register reference).

The blackout and audio FIFO figures of a switch in the design specification
(Switch and initialization) hold when every point's timing set gives each
constraint at most its nanoseconds in the nominal 8 Gb set (the reset values
at 320 MHz).

PHY windows
~~~~~~~~~~~

A PHY update, a PHY master window run outside a switch and a controller
update each take one channel. The controller first pays the channel's
refresh down to the window threshold while traffic runs. It then holds the
channel's queue and admission, and pauses its refresh and power requests,
which starts the drain. The drain lasts at least 12 cycles, counting its
first cycle as cycle 0, and ends in the first cycle from cycle 11 on in which
the channel status shows no read and no write data in flight
(``inflight_empty`` and ``wdata_empty`` both set). For a PHY master, every
rank with an open bank then gets a PREA, and the controller waits at least 4
more cycles, until no read is in flight. The controller raises
``o_phyupd_ack``, ``o_phymstr_ack`` or ``o_ctrlupd_req`` in the cycle after
the drain (or that wait) ends. When write data is the last to leave, the acknowledge therefore
rises in the cycle after the one that carries the last phase with
``o_dfi_wrdata_en`` set. Queued writes whose commands have not been decided
do not delay the window. They stay queued, and the ports keep accepting
requests for the channel and hold them until the window ends.

.. list-table::
   :header-rows: 1

   * - channel status
     - set when
   * - ``inflight_empty``
     - every RD and MRR decided has returned all its data, and no forwarded
       read is waiting to return
   * - ``wdata_empty``
     - no write data phase is due after the current cycle, because every WR
       and MWR decided has its last data phase on ``o_dfi_wrdata_en`` in this
       cycle or an earlier one
   * - ``wdb_empty``
     - no slot of the write data buffer is allocated

The status is also readable in the STATUS register (``CHn_INFLIGHT_EMPTY``,
``CHn_WDATA_EMPTY``, ``CHn_WDB_EMPTY``).

A window counts from its first granted cycle, cycle 0. A PHY update and a
PHY master alone count controller cycles, so the count in cycle ``n`` is
``n``. Their maximum is PHY_UPDATE.UPDATE_MAX for a PHY update and the
smaller of UPDATE_MAX and PHY_MASTER.MAX for a PHY master alone. A PHY
master window inside a switch lies in the blackout, which is bounded in
real time, so it counts 320 MHz cycles (3.125 ns) instead. Each of its
cycles adds the clock divider ``d`` of the point in force (1, 2, 4 or 8 at
320, 160, 80 or 40 MHz), the count in cycle ``n`` is ``n * d``, and its
maximum is PHY_MASTER.MAX. If the PHY still holds its request in the first
cycle whose count reaches the maximum, the controller raises the WINDOW
error once and takes the channel back. The acknowledge falls in the next
cycle, and the queue, admission, refresh and power run again one cycle after
that, as after a window that ends normally. A PHY master window inside a
switch is therefore acknowledged for at most ``ceil(MAX / d) + 1`` cycles,
less than ``(MAX + 2 * d) * 3.125`` ns. With the reset MAX of 96 that is 97
cycles (0.30 us) at 320 MHz and 13 cycles (0.33 us) at 40 MHz.
The controller then ignores that request until the PHY has dropped it for at
least one cycle, and a request that rises after that starts a new window. The
PHY must stop driving the DRAM bus when the acknowledge falls. A PHY master
window inside a switch that is taken back lets the switch go on.

When several windows are wanted on one channel, a PHY update goes first,
then a PHY master request whose deferral (PHY_MASTER.DEFER) has run out, then
a controller update. A controller update is not started while the channel's
queue holds an audio entry, and one whose refresh payment ends while the
queue holds an audio entry gives up and is tried again later. An update that
is still put off one further CTRLUPD_INTERVAL after it fell due is forced.
It then starts whatever audio is queued and is raised within the bound that
the design specification gives (Maintenance, PHY windows). A controller
update, forced or not, starts only after 150 cycles in which no window has
held its channel, so that an audio read never waits through two windows.
The PHY must leave the same 150 cycles after a controller update before it
raises an update or master request. No window is
granted before initialization has completed, so a request raised earlier
waits. A window and a switch meet as
follows:

* A PHY master request that is raised while a switch runs is granted inside
  that switch, once its traffic has stopped.
* Any other window request that is raised while a switch runs waits until
  the switch has ended.
* A switch that starts while a window is paying refresh or draining takes
  the channel first. The window gives up, and it starts again from the
  refresh payment after the switch while its request is still high.
* A switch that reaches its clock step while a window is granted waits for
  the window to end.

A PHY update or PHY master request that falls before it has been granted is
dropped, and the channel runs again as after a window.

A controller update request stays high for exactly UPDATE_MAX cycles. If
``i_ctrlupd_ack`` is still high INIT_TIMES1.TIMEOUT reference ticks after the
request has fallen, the controller raises the WINDOW error and runs the channel
again.

Power-down and self-refresh
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every rank has its own idle timers (PD_IDLE in controller cycles, SR_IDLE in
reference ticks). A rank counts as idle in a cycle when the queue holds no
entry for it, no RD or MRR to it is waiting for its data, no WR or MWR to it
has data left to send, the real-time port shows no address for the channel,
and, for the power-down timer, no refresh or other maintenance command is
due on it. A refresh counts as due only once it reaches its limit, is paid
for a switch or a PHY window, or is the round that a self-refresh entry
waits for, and a refresh issued before then does not restart the idle
timers. Data in flight to the other rank of the channel does not count, so
in the large build one rank can enter power-down or self-refresh while the
other rank works. A forwarded read touches no rank and counts for none.

A request for a rank in power-down or self-refresh is accepted as usual and
wakes the rank, and its commands start once PDX and tXP, or SRX and tXSR,
have passed. An address at the real-time port wakes every rank of its
channel before its piece reaches the queue. A wake that arrives in the cycle
in which an entry is decided does not cancel the entry. The exit then
follows in the first cycle that tCKE or tSR allows, so an audio request that
arrives in the cycle of a self-refresh entry waits for the entry, tSR, the
exit and tXSR. The audio latency bound does not cover this wait, so keep
self-refresh off while audio runs. During a switch, sleeping ranks are woken
only by the switch's own sequence.

Resets
------

The controller has one reset per clock domain. ``i_rst_n`` resets the
controller domain, which includes the APB port and every register, and
``i_ref_rst_n`` resets the reference domain. There is no separate APB reset.
``o_dram_reset_n`` is an output, which the controller drives from its
power-up sequence.

Order at power-up
~~~~~~~~~~~~~~~~~

Apply both resets with both clocks running. Both are synchronous, so each
must be low across at least one rising edge of its own clock. The top-level
tests hold ``i_ref_rst_n`` for 16 cycles and ``i_rst_n`` for 20 at power-up,
and apply controller resets of 8 to 20 cycles later in a run. You can
release the two resets in either order. The reference fault is raised when the reference is still invalid
16 fallback ticks after the controller reset has ended, for example because
``i_ref_rst_n`` is still held, so release ``i_ref_rst_n`` before then to
avoid a REF_FAULT at boot. Once the controller reset has ended, the
controller takes the clock generator and the PHY to point 0 and holds
``o_dram_reset_n`` low. You then program the registers and write
INIT_CTRL.START, which starts the power-up sequence given under Handshakes.
The DRAM leaves reset only in that sequence.

Controller reset
~~~~~~~~~~~~~~~~

A controller reset clears every queue, buffer and state machine and drops
every AXI ready and ``o_apb_pready`` for as long as it lasts. The responses
of transactions that were outstanding when it started are lost, so reset the
masters with the controller or make them discard what they have
outstanding. The reset is also the only way out of the failed state that a
fatal error leaves (see Fatal errors). The reset drives ``o_dram_reset_n``
low, and power-up runs again once firmware starts initialization, so the
DRAM's contents are lost and the registers must be programmed again.

From the first rising edge of ``i_clk`` that samples ``i_rst_n`` low up to
the first cycle after the reset, every output holds the value in the reset
column of the port tables. The AXI readies are low in every cycle in which
``i_rst_n`` is low as well. ``o_dram_reset_n`` and the request outputs stay
at their reset values after the reset until power-up and the boot handshake
drive them.

The first cycle after the reset is the one that starts at the first rising
edge of ``i_clk`` that samples ``i_rst_n`` high. Every port holds its AW and
AR ready high in that cycle, so an address offered in it is accepted at its
end, and its burst waits in the port until initialization completes.
``o_apb_pready`` rises in the same cycle, so an APB access phase in it
completes. A request at a port while ``i_rst_n`` is low is not accepted,
because every ready is low. A master that keeps its valid high through the
reset has its transfer accepted in the first cycle after it.

An APB transfer that a controller reset interrupts does not complete while
the reset lasts, and a write in it changes nothing. An APB master that holds
the transfer in its access phase through the reset sees it complete in the
first cycle after the reset, as a new transfer: a write then takes effect on
the reset register values, and a read returns the register as it stands
after the reset.

Because the reset drops every request at once, a reset can end a
clock-generator, PHY, training or window handshake before its acknowledge.
The clock generator and the PHY must then finish or abandon that handshake
and drop their acknowledge. The boot handshake that follows takes an
``i_clkgen_ack`` that is still high as the answer to its own request and
then waits for it to fall. Reset the PHY with the controller if it cannot
abandon a handshake.

A controller reset alone restarts the controller's side of the reference
crossing. It follows the reference again three cycles after the reset,
without a fault, when the reference runs.

Reference reset
~~~~~~~~~~~~~~~

A reset of the reference domain alone leaves traffic, the ports and the
registers running. The controller counts reference time from its own clock
(REF_FALLBACK) while the reference is invalid, raises the reference-fault
interrupt and resynchronizes when the reference counter restarts. The jump
of the counter is never counted as elapsed time. Across the fault the counted
time is never behind real time by more than one tick, and runs ahead by at
most two ticks plus the rounding of REF_FALLBACK (at most 0.2% with the
reset values), so refresh is never owed unseen. Nothing at the ports marks the first cycle after a reference reset.

AXI behaviour
-------------

Bursts
~~~~~~

Every port accepts INCR, WRAP and FIXED bursts of 1 to 256 beats (WRAP: 2, 4,
8 or 16), every size up to 16 bytes, narrow transfers and unaligned start
addresses. Write strobes are honoured byte by byte, and a byte with its
strobe clear keeps its old value. An exclusive access is treated as a
normal access and answered OKAY. Read data of a narrow transfer is returned
as the whole 128-bit row that holds the beat's address, so the requested
bytes sit on their usual byte lanes.

An INCR read that touches both 32-byte halves of a 64-byte block reads the
whole block once. A WRAP read reads a block whole only where it covers the
whole block before or after its wrap point, and otherwise reads each half
that it touches on its own, so a half can be read twice.
A FIXED read reads its 16-byte row once and returns it on every beat. A
WRAP burst with an unaligned address is served as if its address were
aligned to its size. A port holds up to 32 read bursts outstanding, and
keeps AR ready low while 32 reads have not had their last R beat. A
best-effort port can also hold AR ready low with fewer outstanding, while
the reads it holds fill its read buffer of 16 pieces per channel. It works on
up to 16 write bursts that have not had their B, and holds up to three more
at its address stage (a two-entry AW buffer and the checked burst). It takes
no W beat of such a held write until an earlier write has had its B, and
keeps AW ready low while its AW buffer is full, so at most 19 writes are
without their B.

WREADY stays low until the AW of the burst has been accepted and the port
has started to work on it (see the limits above), so W beats are never taken
ahead of their address. The port counts the beats of a
write by its AWLEN and ignores WLAST. A burst whose WLAST is missing, set
early or set on several beats is written and answered as its AWLEN says,
with one B after the last beat that AWLEN counts. The AXI protocol still
requires WLAST on the last beat, so a protocol checker on your bus will
report such a burst even though the port takes it.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - request
     - response
     - DRAM access
   * - start address at or above the programmed capacity
     - DECERR on every R beat, or one DECERR B
     - none
   * - size above 16 bytes, WRAP burst with a length other than 2, 4, 8 or
       16, reserved burst type, or INCR burst crossing a 4 KB boundary
     - SLVERR on every R beat, or one SLVERR B
     - none
   * - a request whose address handshake comes after a fatal error
     - SLVERR
     - none
   * - every other request
     - OKAY
     - yes

A read always returns exactly ``len + 1`` R beats, and a write one B after
its last W beat has been accepted. Because the capacity is a multiple of
4 KB, a burst that starts below it and gets no SLVERR ends below it too. A
burst that meets both a DECERR and an SLVERR condition gets DECERR, unless a
fatal error has been detected (see Fatal errors). The data of an error beat
is not defined. A write refused with DECERR or SLVERR still has all its W
beats taken.

The capacity is ``2 ** (5 + 6 + 3 + row bits + rank bits + channel bits)``
bytes, where the row bits are 15, 16 or 17 for the 4, 8 and 16 Gb densities
of the address map register, and a rank or channel bit counts when the map
enables it.

Order of responses
~~~~~~~~~~~~~~~~~~

Each port returns R bursts in the order in which it accepted their AR
transfers, whatever their IDs, and never interleaves the beats of two
bursts. It returns B responses in the order of the AW transfers. Both are
legal orders for every ID.

Requests that meet
~~~~~~~~~~~~~~~~~~

Each burst is cut into pieces at 64-byte boundaries: an aligned 64-byte block
that the burst covers completely is one piece, and anything smaller is one
or two 32-byte pieces. Every beat of a FIXED write is a 32-byte piece of its
own, performed in beat order. The controller performs each piece atomically,
in one order per channel, the queue order. The outcome of requests that meet
on one address is as follows.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - read after the B of a write to the same bytes (any ports)
     - the read returns the written data, even while the write is still
       queued
   * - write after the last R beat of a read of the same bytes (any ports)
     - the read returned the old data
   * - two writes from one port to the same bytes
     - the later AW wins
   * - beats of one FIXED write
     - each byte takes the last beat that strobes it, and a read outstanding
       at the same time can return the row as it stands after any one beat
   * - two reads and writes from one port, outstanding at once
     - writes are ordered among themselves and reads among themselves, in
       AW and AR order. A read and a write that are outstanding at once are
       ordered freely, piece by piece
   * - requests from different ports outstanding at once
     - the order is free, piece by piece, and each read returns for each
       piece the data of the newest write to it in queue order
   * - a write with only some strobes set
     - bytes with their strobes clear keep the value of the newest older
       write in queue order
   * - narrow or partly strobed writes to different bytes of one 16-byte
       row or 32-byte piece (any ports)
     - each byte takes the newest write to it in queue order, and no write
       changes the bytes of the other
   * - write after the B of a write to the same bytes (any ports)
     - the later write wins
   * - AR or AW handshakes on several ports in the same cycle
     - as for requests from different ports outstanding at once. The
       real-time port is admitted first

The real-time port (port 0) has strict priority. Once one of its requests
has been accepted, no best-effort request on the same channel passes it.
While an audio entry is queued, the oldest audio entry on a bank owns that
bank. Only it and the entries that it waits for send commands to the bank,
so a best-effort row hit or page close there waits. An older best-effort
entry that overlaps the audio entry's bytes (other than a read ahead of an
audio read) takes audio priority and issues first, so an audio read returns
the data of an older best-effort write to its bytes. When two audio entries
need different rows of one bank, the younger waits for the older.
From the cycle after its address handshake until its last column command, no
per-bank refresh starts on its bank, and no all-bank refresh, temperature
poll or ZQ command starts on its rank, unless that refresh has come closer
to its postponement limit than the refresh unit's lead, in which case it
goes first. This includes a refresh paid before a switch or a PHY window and
a pull-in, poll or ZQ step that has waited past REF_ESCALATE. A temperature
poll that could have been sent for REF_ESCALATE and 2,048 ticks more goes
first as well, so that unbroken audio cannot keep it out, and the read
latency bound below does not hold for an audio read that it passes. Commands of initialization, a switch or a PHY
window go ahead of audio. Its read
latency, from the AR handshake to the last R beat, is at most 150 controller
cycles at 320 MHz with the other ports saturating, outside operating-point
switch windows, with per-bank refresh, and for bursts that fit its queue
reserve (``rt_reserved`` pieces per channel), while the audio master holds
RREADY high. All-bank refresh with a same-address chain can exceed it.

Requests that meet a switch, a PHY window, a power-down or self-refresh
period, a fatal error or a reset are given in the sections on each.

Fatal errors
~~~~~~~~~~~~

The errors below are fatal. Each sets its bit in IRQ_STATUS as usual, and
each puts every port of the controller into a failed state that lasts until
the next controller reset. Other errors (a PHY window that overruns, a
temperature readout outside the table, a reference fault, a refresh miss)
are not fatal.

.. list-table::
   :header-rows: 1

   * - error
     - IRQ_STATUS bit
     - cycle ``t`` in which it is detected
   * - initialization timeout
     - INIT_TIMEOUT
     - the cycle in which a power-up handshake or training step has taken
       the programmed initialization timeout
   * - training failure
     - TRAIN_FAIL
     - the cycle in which ``i_phy_train_done`` and ``i_phy_train_fail`` are
       sampled high
   * - PHY error, during or after initialization
     - PHY
     - the first cycle in which ``i_phy_error`` is sampled high after being
       low, or the first cycle after a controller reset if it is high then.
       Every later rise sets the bit again
   * - switch handshake timeout, in a switch or in the boot sequence after
       a reset
     - HANDSHAKE
     - the cycle in which the clock-generator or PHY relock handshake has
       taken the programmed switch timeout

You see the following on every port, with ``t`` the cycle of detection from
the table:

* Every AR or AW handshake in cycle ``t + 1`` or later is answered with
  SLVERR and makes no DRAM access, as in the response table above. It raises
  the SLVERR error event like any refused burst.
* From cycle ``t + 2`` on, every R beat and every B that a port presents
  carries SLVERR. An R beat or a B that was already valid in cycle ``t + 1``
  and not yet accepted keeps its response and data until its handshake.
* Every burst accepted before ``t + 1`` still completes in full. A read
  returns all its ``len + 1`` beats with RLAST on the last one, so a read
  that was being returned can end with OKAY beats followed by SLVERR beats.
  A write has every W beat taken, including the beats of a write whose AW
  was accepted and none of whose data had arrived, and gets one B after its
  last W beat.
* R bursts keep AR order and B responses keep AW order, as without a
  failure. Once a port has presented an R beat or a B with SLVERR because of
  the failure, every later R beat or B of that port carries SLVERR.
* No response waits for the channel or the DRAM, whose queue may never drain
  after a fatal error. While the master holds RREADY and BREADY high and
  offers a W beat in every cycle in which one is outstanding, the last
  response of a port comes at most ``2 * N + 200`` cycles after ``t + 2``,
  where ``N`` is the number of R beats and W beats that the port has still
  to transfer, counting every burst that the master offers after ``t``.
* No read data that a channel returns after ``t + 1`` reaches an R beat. The
  data of an SLVERR beat is not defined.
* A write accepted before ``t + 1`` that is answered with SLVERR may have
  been written to the DRAM in whole, in part or not at all. A channel that
  still runs, as after a PHY error outside initialization, can perform the
  pieces already in its queue, and a port hands it no further piece.

Fatal errors that are detected in the same cycle each set their bit, and
the failed state starts from that cycle. A fatal error that is detected later
changes nothing at the ports. When several ports raise DECERR or SLVERR in
the same cycle, each of these bits is set once and the error capture holds
the lowest-numbered port (see the register reference).

A burst accepted before ``t + 1`` raises only the error event of its own
address checks, if any. The registers keep working in the failed state, so
firmware can read the cause before it resets the controller. After the
controller reset every port works normally again, and, as for any reset,
the responses of transactions outstanding at the reset are lost.

DFI-style command and data
--------------------------

Each controller cycle carries four DRAM clocks, one per phase. A command is
placed in the phase in which it starts, with ``cmd`` = ``CMD_NOP`` in every
other phase. It occupies the CA bus for 2 tCK (PRE, PREA, REFAB, REFPB, SRE,
SRX, PDE, PDX) or 4 tCK (ACT, RD, WR, MWR, MRW, MRR, ZQSTART, ZQLATCH), so a
4-tCK command started in phase 1 to 3 runs into the next cycle, and no other
command starts before it ends. ``cs`` is a chip-select mask, and only MRW,
SRX and the PDX of power-up (which raises CKE) may select more than one
rank. ``bl32`` is set on a BL32 RD or WR, and
MWR is always BL16. ``col`` is the column of the first 16-bit word of the
burst. ``mr_addr`` and ``mr_data`` are valid for MRW and MRR.

Every command meets the minimum spacings of the timing set in force, given
in tCK in the design specification's constraint table. A spacing from a
command before a switch to one after it is met in real time at the earlier
command's value and tCK.

Each phase of ``o_dfi_wrdata`` carries 32 bits (bits ``32p`` to
``32p + 31`` for phase ``p``), two 16-bit DRAM beats with the lower half
first, and ``o_dfi_wrdata_mask[4p +: 4]`` masks its bytes (1 means not
written). The burst of a WR or MWR starting at tCK index ``n`` is sent in
the 8 (BL16) or 16 (BL32) phases that start at tCK index ``n + wrdata``,
with ``o_dfi_wrdata_en`` set in each, and phase ``k`` of the burst carries
bytes ``4k`` to ``4k + 3`` of the 32- or 64-byte block. A tCK index counts
DRAM clocks, so phase ``p`` of controller cycle ``t`` has index ``4t + p``.

The PHY returns the burst of each RD and MRR in issue order, in consecutive
phases with ``i_dfi_rddata_valid`` set, starting ``rddata`` tCK after the
command, with the same byte order as write data. The controller captures by
the valid bits, and uses ``rddata`` only to plan its return path. An MRR
returns its mode-register value in byte 0 of its burst.

``wrdata`` and ``rddata`` are fields of the timing set, like the
constraints.
