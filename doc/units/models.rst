Device models
=============

The testbench connects each channel of the controller to a PHY model, and
each PHY model contains one LPDDR4 device model. A clock-generator model
gives the controller clock and stretches it at an operating-point switch.
The models are testbench code in ``dv/models``. Their file list,
``dv/models/models.f``, comes after the packages in a test's file list.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``bsl_lpddr4_model``
     - one channel of LPDDR4 x16 at the decoded-command level: bank and rank
       state, the constraint checker, the data store, mode registers and
       refresh accounting
   * - ``bsl_phy_model``
     - counts tCK, hands commands and write data to its device model
       (``u_dev``), returns read data at the programmed latency and runs
       the initialization, training and update handshakes
   * - ``bsl_clkgen_model``
     - the controller clock at 320, 160, 80 or 40 MHz, held high across a
       divider change

LPDDR4 device model
-------------------

The device model has no ports. It holds the open row of every bank, the
power state of every rank, 64 mode registers per rank and a sparse data
store, and a test reaches it through the hierarchy (``u_phy.u_dev``). The
PHY model calls ``command(cmd, tck, at_ns, tck_ns, rdata)`` for every
command, with its tCK index, start time and tCK period, and takes a RD or
MRR burst from ``rdata``. It calls ``write_data(data, mask)`` when the last
data phase of the oldest WR or MWR has arrived. You can drive the device
model through these two tasks alone.

Timing
~~~~~~

Every command is checked against every rule of the specification's
constraint table at its exact tCK distance, with the value in force when the
first command was issued (``set_timing`` applies to later commands). The
model also counts, per rule, every command that lands exactly on its
minimum spacing. A constraint that spans a change of the tCK period is
checked in real time instead, so the second command must start no earlier
than the first one's start plus the constraint times the first one's tCK.

.. list-table::
   :header-rows: 1

   * - rule
     - what is reported
   * - ``rcd`` to ``zqlat``
     - a spacing of the constraint table, named by its field. ``ccd`` is
       split into ``ccd_rd`` (RD, MRR to RD, MRR) and ``ccd_wr`` (WR, MWR
       to WR, MWR)
   * - ``ca``
     - a command that starts before the previous command's CA occupancy
       (2 or 4 tCK) has ended, on any rank
   * - ``bank``
     - ACT to an open bank, RD, WR or MWR to a closed bank or to a row other
       than the open one, REFPB to an open bank, REFAB or SRE with a bank
       open, ZQLATCH without a ZQSTART
   * - ``power``
     - any command but PDX in power-down, any command but SRX in
       self-refresh, PDX or SRX to a rank that is not in that state
   * - ``cs``
     - no chip select, a select of a rank that is not built, more than one
       rank for a command other than MRW, SRX and the PDX of power-up, an
       unknown command code
   * - ``burst``
     - a BL32 MWR, or a RD, WR or MWR whose column is not on its burst
       boundary (16 columns for BL16, 32 for BL32)
   * - ``refresh``
     - refresh debt over the postponement limit or ahead beyond the
       pull-in limit, and an SRE before a full round of refresh since the
       rank's last SRX
   * - ``reset``
     - a break of the power-up sequence (see Power-up below): a command in
       DRAM reset or before the first reset, a reset pulse shorter than
       tINIT1, CKE early or not on every rank, a command too soon after CKE,
       or an access before the MRW commands and ZQ calibration
   * - ``phy``
     - a fault found by the PHY model (see below)

The rules are numbered in this order, which ``rule_violations[i]`` and
``rule_min_hits[i]`` follow and which stays fixed: ``rcd``, ``ras``, ``rc``,
``rppb``, ``rpab``, ``rtp``, ``wr``, ``ccdmw``, ``rrd``, ``faw``, ``ppd``,
``rfcpb``, ``pbr2pbr``, ``rfcab``, ``ccd_rd``, ``ccd_wr``, ``rtw``, ``wtr``,
``rd_rd_rank``, ``wr_wr_rank``, ``rd_wr_rank``, ``wr_rd_rank``, ``xp``,
``cke``, ``sr``, ``xsr``, ``mrw``, ``mrd``, ``mrr``, ``zqcal``, ``zqlat``,
``ca``, ``bank``, ``power``, ``cs``, ``burst``, ``refresh``, ``reset``,
``phy``.

A command with several chip selects is checked and applied on each selected
rank. Power-down with banks open is legal and keeps the banks open. Each
violation is reported in one line with the simulation time, the tCK index,
the rule, the offending command and the command that it follows::

  7819.531 ns: bsl_models_checker_tb.u_dev ch0: violation at tCK 10009: rcd:
  RD rank 0 bank 1 row 0x5 col 0x0 BL16 at tCK 10009 is 9 tCK after ACT rank
  0 bank 1 row 0x5 at tCK 10000, needs 10

By default the line is an error and the test fails. After
``expect_violations(N)`` or with the plusarg ``+expect_violations=N``, lines
are printed as expected violations, and ``check_violations`` fails the test
unless exactly ``N`` violations were counted. The plusarg applies to every
device model on its own.

Data and mode registers
~~~~~~~~~~~~~~~~~~~~~~~

The data store holds 32-byte blocks keyed by rank, bank, row and
``col[9:4]``, and a BL32 access covers two neighbouring blocks. Byte ``i`` of a burst is byte ``i`` of its 32- or
64-byte block, the order of the DFI data phases. A write takes the bank's
open row when its WR or MWR is issued and is applied when the PHY has
delivered its last data phase. A byte whose mask bit is set keeps its old
value. A RD returns the store at the moment it is issued, so it sees every
write whose data ended in an earlier controller cycle. Bytes never written
read as the fill byte (``8'h00``).

MRW stores its value, and MRR returns it in byte 0 of a BL16 burst whose
other bytes are zero. MR4 returns the temperature code instead (``8'h03``
until ``set_temperature``). Every mode register starts at zero. The model
does not interpret any mode register.

Refresh accounting
~~~~~~~~~~~~~~~~~~

Refresh accounting is off until ``set_refresh`` turns it on. From then each
rank owes one per-bank unit every tREFI/8 of simulation time, scaled by the
rate shift (a factor of ``2 ** shift``), and rounded down to whole units.
A REFAB pays 8 units and a REFPB one. The debt, owed minus paid, must stay
at most the postponement limit and at least minus the pull-in limit. The
model checks the debt at every refresh command and polls it every tREFI/64,
so a rank that stops refreshing is reported within that time of crossing
its limit. A crossing is reported once, and again only after the debt has
come back within the limit.

A rank in self-refresh owes nothing. Because an SRX may cut a refresh in
progress, a rank that leaves self-refresh must receive one REFAB, or eight
REFPB that cover every bank, before its next SRE, or the SRE is a
``refresh`` violation.

Rate changes
~~~~~~~~~~~~

The model changes a rank's rate at the reference edge at which the
controller starts to count at the new multiplier (see the specification,
Maintenance, Temperature multiplier). For an MRR of MR4 at tCK index ``n``,
cycle ``d`` is the controller cycle that holds tCK ``n + rddata + 3``, and
the edge is the first rising edge of the reference clock at or after the
start of cycle ``d - 1``. The time from the MRR to
the edge counts at the old rate, as in the controller. The MRR returns the
code of the last ``set_temperature`` at once, and a rank takes a new rate
only when that code's shift differs from the shift of its last readout.
Give the shift that the firmware's temperature table maps the code to (0
for the nominal rate, 1 for twice the refreshes). ``set_refresh_rate``
changes every rank at once and drops the changes still waiting for their
edge.

The model finds the cycle starts from the MRR's own tCK period, because no
switch falls between an MR4 poll and its readout. It takes the reference
edges from ``REF_PERIOD_NS`` and ``REF_FIRST_EDGE_NS`` (40.69 ns and
20.345 ns, as the top-level harness drives the clock) or from
``set_reference``.

The grace of ``set_refresh`` covers what the reference crossing leaves
between the two counts. Set it to one reference tick and four cycles of the
slowest point in use (53.2 ns at 320 MHz and 140.7 ns at 40 MHz). A postponement crossing is reported only after it has
lasted the grace, and a pull-in is judged against the debt the grace later.
The top-level testbench uses two reference ticks (81.4 ns) unless a test
sets its own.

The model does not follow the controller while the reference is invalid,
because the controller then counts ticks from its own clock.

Power-up
~~~~~~~~

With ``START_INITIALIZED`` at 0, or after ``power_off``, the device has
never seen its reset. It then checks the power-up sequence in real time,
with the waits given by ``set_power_up``:

#. The DRAM reset must stay low for at least tINIT1.
#. After its release every rank has CKE low and sits in power-down. The
   first command must be one PDX with the chip select of every rank (the
   controller's way of raising CKE), at least tINIT3 after the release.
#. Every command after it must start at least tINIT5 after the PDX.
#. Each rank must receive the given number of MRW commands and a ZQSTART
   and ZQLATCH before any ACT, RD, WR, MWR, REFAB, REFPB, SRE or PDE.

Once every rank has its MRW commands and its ZQ calibration, the sequence
is complete and ``power_up_count`` counts it. A new DRAM reset starts the
sequence again. Every bank is then idle, the mode registers are zero and
the data store keeps its contents.

Knobs
~~~~~

.. list-table::
   :header-rows: 1

   * - task or parameter
     - effect
   * - ``NUM_RANKS``, ``CHANNEL``
     - ranks built, and the channel number printed in reports
   * - ``START_INITIALIZED`` (default 1, also a parameter of the PHY model)
     - starts with every bank idle and every mode register at zero. With 0,
       every command before the first release of the DRAM reset is a
       ``reset`` violation
   * - ``set_timing(timing_t t)``
     - the timing set for commands issued from now on (default
       ``TIMING_DEFAULT``)
   * - ``expect_violations(int n)``
     - expect exactly ``n`` violations instead of failing on the first one
   * - ``set_refresh(bit on, real trefi_ns, int postpone, int pullin, real grace_ns = 0)``
     - turns refresh accounting on or off and restarts every rank at zero
       debt. Limits are in per-bank units. A crossing of the postponement
       limit is reported only after it has lasted ``grace_ns``
   * - ``set_temperature(logic [7:0] code, int shift)``
     - the MR4 code and the rate shift that the next MR4 readout brings in
   * - ``REF_PERIOD_NS``, ``REF_FIRST_EDGE_NS``, ``set_reference(real period_ns, real first_edge_ns)``
     - the reference clock that places a rate change
   * - ``set_power_up(real reset_ns, real cke_ns, real first_ns, int mrw_count)``
     - tINIT1, tINIT3 and tINIT5 of the power-up sequence, and the MRW
       commands each rank needs before its first access
   * - ``power_off()``
     - back to a device that has never seen its reset, with refresh
       accounting off
   * - ``set_refresh_rate(int shift)``
     - the rate shift on every rank at once
   * - ``set_round_check(bit on)``
     - with 0, an SRE needs no refresh round after the rank's last SRX. The
       testbench clears it while the controller's refresh is turned off
   * - ``set_check_row(bit on)``
     - with 0, the row of a RD, WR or MWR is not compared with the open row
   * - ``set_fill_byte(logic [7:0] value)``
     - the value of bytes never written
   * - ``set_verbose(bit on)``
     - prints every command
   * - ``poke(rank, bank, row, col, data, mask)``, ``peek(rank, bank, row, col)``
     - writes or reads the 32-byte block that holds ``col`` directly
   * - ``reset_state()``
     - back to initialized idle, counters cleared, refresh accounting off,
       data store kept (``clear_store`` empties it)
   * - ``force_idle()``
     - closes every bank and leaves power-down and self-refresh, keeping the
       spacing history, counters and data

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - function
     - value
   * - ``get_cmd_count(cmd_e cmd)``
     - commands of one kind, counted per command (not per rank)
   * - ``get_violations()``
     - all violations
   * - ``get_rule_violations(string rule)``
     - violations of one rule, by the names above
   * - ``get_rule_min_hits(string rule)``
     - commands that met one rule exactly at its minimum
   * - ``get_busy_tck()``
     - tCK of data bus time of RD, WR and MWR bursts (8 for BL16, 16 for
       BL32), for utilization
   * - ``get_last_tck()``
     - tCK index of the last command
   * - ``get_refresh_debt(int rank)``
     - refresh debt in per-bank units now
   * - ``get_refresh_left_ns(int rank)``
     - time until the debt passes the postponement limit, or 86,400 s while
       accounting is off or the rank is in self-refresh
   * - ``get_refresh_unit_ns(int rank)``
     - time of one per-bank unit at the rank's rate
   * - ``banks_closed(int rank)``, ``all_banks_closed()``, ``get_mode_reg(rank, mr)``
     - bank and mode register state
   * - ``mr4_first_rank``
     - rank of the first MR4 readout since the last ``set_temperature``, or
       -1 before it
   * - ``report()``
     - prints the command counts, the busy tCK and the violations per rule

Data bus utilization over a window is the change of ``get_busy_tck`` over
the change of ``get_last_tck``, or of four times the PHY's ``get_cycle``.

PHY model
---------

``bsl_phy_model`` has the controller's DFI-style ports of one channel. It
counts controller cycles on ``i_clk`` from its first rising edge, so phase
``p`` of cycle ``t`` is tCK index ``4t + p``. A cycle is the time between
two rising edges, and what the controller drives in it is sampled at the
edge that ends it. At that edge the PHY knows the cycle's length, so it
passes each command to its device model with its tCK index, its start time
and the tCK period.

Read data of a RD or MRR leaves in consecutive phases from tCK index
``n + rddata``, 16 phases for a BL32 RD and 8 otherwise, driven for the
whole cycle that holds each phase. Write data is expected in the phases
from ``n + wrdata`` with ``i_dfi_wrdata_en`` set, in the order of the WR and
MWR commands. Set ``rddata`` and ``wrdata`` to the values programmed in the
controller, by parameter or task, and again at every switch.

The outputs start with ``o_phy_init_complete`` high and no request, or low
with ``START_INITIALIZED`` at 0 or after ``power_off``. A rising
``i_phy_init_start`` is seen at the clock edge that ends its first cycle,
and ``o_phy_init_complete`` falls after that edge, so the controller sees it
high for one more cycle. The handshakes run as follows.

.. list-table::
   :header-rows: 1

   * - handshake
     - behaviour
   * - initialization
     - a rising ``i_phy_init_start`` or a change of ``i_phy_freq`` drops
       ``o_phy_init_complete`` for the relock time (2 us), then raises it
   * - training
     - ``i_phy_train_req`` starts step ``i_phy_train_step``.
       ``o_phy_train_done`` rises after the training time (1 us), with
       ``o_phy_train_fail`` if the step is set to fail, and both fall
       when the request falls
   * - PHY update
     - ``o_phyupd_req`` rises on request. After ``i_phyupd_ack`` it stays
       high for the window length and falls, and the PHY waits for the ack
       to fall. If the ack falls first (the controller's maximum window),
       the request falls with it and the window counts as cut
   * - controller update
     - ``o_ctrlupd_ack`` rises 2 cycles after ``i_ctrlupd_req`` (or never,
       if set to refuse) and falls with the request
   * - PHY master
     - like the PHY update, on ``o_phymstr_req`` and ``i_phymstr_ack``
   * - DRAM reset
     - ``i_dram_reset_n`` low holds the device in reset. Its rise starts the
       device's power-up sequence, with every bank idle, every mode
       register zero and the data kept
   * - error
     - ``o_phy_error`` follows ``set_phy_error``

The PHY reports these faults as ``phy`` violations of its device model:
an unknown command or chip select after the first 16 cycles (earlier ones
are ignored, for the time before the controller's reset takes effect), a
command while ``o_phy_init_complete`` is low, during training, or in a
granted PHY update, PHY master or controller update window,
a command in a cycle whose length differs from the previous cycle's (the
stretched cycle and the first cycle after a period change), write data
enable with no write beat due, a missing write beat, two read bursts on the
same phase, an ack with no request, any of the three windows opened with
data in flight or, for PHY master, with a bank open, a training request
withdrawn before done, and a grant that took longer than its limit.

.. list-table::
   :header-rows: 1

   * - task or parameter
     - effect
   * - ``RDDATA``, ``WRDATA``, ``set_rddata(int)``, ``set_wrdata(int)``
     - read and write latency in tCK (default 40 and 12)
   * - ``RELOCK_NS``, ``set_relock_ns(real)``
     - relock time (default 2,000 ns)
   * - ``TRAIN_NS``, ``set_train(real ns, logic [7:0] fail_mask)``
     - training time, and bit ``s`` of the mask fails step ``s``
   * - ``set_train_hang(logic [7:0] hang_mask)``
     - bit ``s`` makes step ``s`` run forever, so the controller's timeout
       ends it. Withdrawing such a step is not a fault
   * - ``power_off()``
     - drops ``o_phy_init_complete`` until the next initialization
       handshake and powers off the device model
   * - ``request_phyupd(real window_ns)``
     - one PHY update request with its window length
   * - ``set_phyupd_interval(real interval_ns, real window_ns)``
     - a PHY update request every interval, 0 turns it off
   * - ``request_phymstr(real window_ns)``
     - one PHY master request
   * - ``set_stuck_request(bit on)``
     - a granted PHY update or master request stays high past its window
       and after the controller drops the acknowledge, until this is
       cleared. A new acknowledge while it is held counts in
       ``phyupd_regrant_count`` or ``phymstr_regrant_count``
   * - ``set_max_wait(real phyupd_ns, real phymstr_ns)``
     - longest wait for a grant before a violation, 0 for none
   * - ``set_ctrlupd(int delay_cycles, bit refuse)``
     - controller update ack delay, or no ack
   * - ``set_phy_error(bit)``
     - drives ``o_phy_error``
   * - ``flush()``
     - drops the read and write data in flight without a report, for a
       controller reset in mid-traffic
   * - ``set_check_stretch(bit)``
     - with 0, commands in irregular cycles are not reported
   * - ``get_cycle``, ``get_relock_count``, ``get_train_count``,
       ``get_phyupd_count``, ``get_phymstr_count``, ``get_ctrlupd_count``,
       ``get_phyupd_wait_ns``, ``get_phymstr_wait_ns``
     - cycle count, completed handshakes and the last grant waits
   * - ``get_phyupd_ack_cycles``, ``get_phyupd_ack_longest``,
       ``get_phyupd_cut_count``, ``get_phymstr_ack_cycles``,
       ``get_phymstr_cut_count``
     - length of the last and the longest grant in controller cycles, and
       the windows whose grant the controller ended while the request was
       still high
   * - ``train_log``
     - the training steps in the order requested

Clock generator model
---------------------

``bsl_clkgen_model`` drives ``o_clk`` at the operating point
``START_POINT`` (default 0). The periods are 3.125, 6.25, 12.5 and 25 ns for
points 0 to 3. At 320 MHz the high half is 1 ps longer than the low half.
It samples ``i_req`` and ``i_point`` at each falling edge. After a request
it holds the clock high from the next rising edge for the stretch time
(``STRETCH_NS`` or ``set_stretch_ns``, default 250 ns), then runs at the new
point and raises ``o_ack`` on the falling edge that ends the stretch. It
drops ``o_ack`` at the first falling edge at which ``i_req`` is low. A
request withdrawn before its ack is an error. ``get_point`` and
``get_switch_count`` report the state. ``o_busy`` is set from the sampled
request until the acknowledge falls, and ``o_stretching`` while the clock is
held high. The harness checks that no command is on the DFI in a cycle in
which ``o_stretching`` is set. The 24.576 MHz reference clock is
left to the harness.
