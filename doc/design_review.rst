Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan, and a second reading of the plan followed.
Each finding below is a failing case that they showed, with the fix now in
the design and the test or run that covers it. The test names are those of
the test lists under ``dv/lists``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R1
     - A best-effort masked write enters the queue just after an audio read
       of the same address. The read depends on the write, while the audio
       rule blocks the write, and a pending audio read ends every write
       group, so neither issues.
     - high
     - The arbiter takes no best-effort piece on a channel from audio
       acceptance until the audio pieces are queued, so queue order is
       arrival order. Entries that an audio entry depends on inherit its
       priority and issue in either group.
     - ``top_r1_audio_masked_small``, ``top_r1_audio_masked_large``,
       ``cmd_queue_audio_masked``, ``qos_arb_audio_large``, the ordering
       models (``make model``)
   * - R2
     - Read/write grouping counts entries that cannot issue. A masked write
       and a dependent read stall in a read group below the high watermark,
       and two writes waiting on older reads hold a write group forever.
     - high
     - Watermarks count only entries with no dependency bit, and a group
       ends when none of its entries can issue.
     - ``sched_r2_read``, ``sched_r2_write``, ``top_r2_grouping_small``,
       ``top_r2_grouping_large``, each under a cycle watchdog
   * - R3
     - A read that depends only on the newest write passes an older write
       to its other half and returns stale data. A dependency cleared on
       the first half of a split masked write lets a read slip between the
       halves.
     - high
     - A new entry depends on every older overlapping entry except
       read-on-read, and a dependency clears on the older entry's last
       column command.
     - ``cmd_queue_r3``, ``cmd_queue_war``, ``cmd_queue_split_write``,
       ``top_r3_stale_half_small``, ``top_r3_stale_half_large``, the
       ordering models (``make model``)
   * - R4
     - Bank state written a cycle late lets a read follow a PRE to a closed
       bank, and makes every ACT-to-RD a cycle late at 4 tCK.
     - high
     - Bank state and row-hit flags are written at the end of the issue
       cycle, with a bypass to the entry admitted in that cycle.
     - ``sched_r4_pre``, ``sched_r4_min``, ``top_r4_pre_hit_small``,
       ``top_r4_pre_hit_large``, ``top_min_spacing_4tck_*``
   * - R5
     - The one-cycle decide, issue and update loop overruns 3.125 ns.
     - high
     - Registered per-phase legality, next-cycle bits precomputed for each
       issue phase, and the second command picked in parallel for each
       phase of the first.
     - ``make synth`` of the large build with every unit at 320 MHz, slow
       corner: met with 1 ps to spare by the synthesis estimate of the
       layout. The latest path runs from the scheduler's open-bank flags to
       the write data buffer's reference counts
   * - R6
     - With one reserved entry, an audio read waits for the entry of an
       audio write while a best-effort ACT opens another row in its bank,
       which takes about 159 cycles.
     - high
     - The reserve is 2 by default, and the audio port accepts a burst only
       when the reserve takes all of its pieces at once.
     - ``top_r6_audio_latency_small``, ``top_r6_audio_latency_large``
   * - R7
     - A reset of the reference domain alone stops refresh time, and the
       jump of its counter can be taken as elapsed time.
     - high
     - The valid flag travels inside the synchronized word and drops an
       edge before the reset clears the count, an implausible difference is
       rejected, and the controller counts time from its own clock while the
       reference is invalid.
     - ``reftime_320``, ``reftime_160``, ``reftime_40``,
       ``reftime_late_320``, ``reftime_late_40``,
       ``reftime_torn_reset_320``, ``reftime_torn_reset_40``,
       ``top_ref_reset_*``,
       ``top_maint_refresh_ref_reset_small`` and ``_large`` with the device
       model's refresh accounting
   * - R8
     - Counters run at the old scale between the clock change and the
       swap, so a self-refresh exit after a switch to 320 MHz violates tSR.
     - medium
     - Counters and four-activate entries freeze from the clock request to
       the swap and are rescaled by a shift in the swap cycle.
     - ``timing_swap``, ``timing_faw_swap``, ``timing_max``,
       ``top_sw_sr_320_*``, ``top_sw_faw_*``, ``top_sw_min_spacing_*``
   * - R9
     - A PHY window waiting for its grant holds the traffic, including the
       refresh that the grant waits for.
     - high
     - Until the grant only queue traffic is held. Update windows have a
       programmed maximum included in the audio budget.
     - ``init_phyupd_large``, ``init_phyupd_small``,
       ``init_windows_random_*``, ``top_maint_update_debt_limit_*`` and
       ``top_maint_update_windows_*``, under a cycle watchdog
   * - R10
     - One tCCD value cannot space both BL16 and BL32 bursts exactly.
     - medium
     - Burst-dependent fields hold the BL16 value and the timing unit adds
       8 tCK after a BL32 command.
     - ``timing_random_1`` to ``_3``, ``sched_r10``,
       ``top_r10_bl_pairs_small``, ``top_r10_bl_pairs_large``
   * - R11
     - An eight-entry MRW table played rank by rank at 40 MHz takes the
       blackout to 4.15 us.
     - medium
     - Each MRW entry and each self-refresh exit goes to all ranks at once
       with a chip-select mask.
     - ``top_sw_mrw_40_large``, ``top_sw_blackout_sr_large``

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - S1
     - An audio master that holds RREADY low fills the audio read buffer,
       so the rest of its burst cannot enter the queue, and the arbiter
       grants nothing best-effort on the channel meanwhile.
     - high
     - The audio read buffer holds 4 KB per channel, and an audio read is
       accepted only when buffer space for the whole burst is free. That
       space is reserved at acceptance.
     - ``unit_axi_port_rt_rstall``, ``unit_axi_port_rt_2ch_rstall``,
       ``top_audio_rready_hold_small``, ``top_audio_rready_hold_large``
   * - S2
     - Under a steady stream of row hits to one bank, postponable per-bank
       refresh never brings the debt below the switch threshold, so a
       switch never starts.
     - high
     - Refreshes asked for by the switch carry their own priority, above
       best-effort work and below audio, and may close a bank with queued
       hits.
     - ``top_sw_row_hits_small``, ``top_sw_row_hits_large``, under a cycle
       watchdog
   * - S3
     - Refresh debt paid after traffic is held for a PHY update window
       makes an audio read wait about 178 cycles.
     - high
     - The debt is paid before traffic is held, below audio, and audio
       entries issue until the grant.
     - ``init_phyupd_large``, ``top_maint_update_windows_*``,
       ``top_maint_update_debt_limit_*``
   * - S4
     - A PHY master window deferred into a switch has no length limit, so
       the blackout passes 4 us and the audio FIFO can underrun.
     - high
     - A master window has an enforced maximum. Inside a switch it is
       counted in the blackout and in 320 MHz cycles, so it is the same
       time at every point. Elsewhere it is held to the update-window
       length.
     - ``init_master_switch``, ``init_master_points_*``,
       ``init_master_alone``, ``init_overrun``, ``freq_window``
   * - S5
     - A controller reset while another point is in force restarts the
       DRAM with the boot point's timing while the clock generator and PHY
       still run faster.
     - high
     - Initialization takes the clock generator and PHY to the boot point
       by handshake before any DRAM command.
     - ``freq_boot``, ``freq_reset``, ``top_maint_power_up_switch_small``
       and ``_large``
   * - S6
     - Short self-refresh periods can each lose a refresh that the debt
       never shows.
     - medium
     - Self-refresh entry waits for a full round of refresh since the last
       exit.
     - ``power_all``, ``top_maint_refresh_power_*``,
       ``top_maint_sr_audio_entry_*``, with the device model checking the
       round after every exit

Code review of the main path
----------------------------

A later reading of the main path's code found the following faults.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - C1
     - A best-effort port that the arbiter finds urgent is admitted first,
       but its queue entries carry no urgency, so an unbroken stream of
       other work keeps them waiting in the scheduler.
     - medium
     - Entries carry the urgency of their piece and take the aged class,
       and aged or urgent entries of one direction can turn the read/write
       group.
     - ``sched_urgent``, ``qos_arb_starve_large``, ``top_mp_starve_small``,
       ``top_mp_starve_large``
   * - C2
     - An unbroken stream of forwarded best-effort reads keeps the return
       path reserved, so a waiting DRAM read never issues.
     - medium
     - Best-effort forwards and held DRAM reads take turns. Audio forwards
       keep their priority.
     - ``sched_fwd_stream``, ``top_mp_fwd_stream_small`` and ``_large``,
       under a cycle watchdog
   * - C3
     - An audio FIXED read over 64 beats needs more read-buffer slots than
       the audio buffer holds, so its last pieces wait for the audio
       master's RREADY while the arbiter holds every best-effort piece on
       the channel.
     - high
     - Every read burst fits the audio buffer: a FIXED read is one piece
       returned on every beat, and a read of both halves of a block is one
       64-byte piece.
     - ``unit_axi_port_rt_rstall``, ``unit_axi_port_rt_2ch_rstall``,
       ``top_mp_audio_rready_small`` and ``_large``, with RREADY held low
   * - C4
     - The two clocks were declared asynchronous, so the path of the
       reference word into its synchronizer had no bound, and its bits
       could arrive more than a cycle apart.
     - medium
     - The constraints bound that path to one controller period and cut
       only its hold check and the other direction.
     - ``make synth``, which reads the constraints
   * - C5
     - A read depends on an older write to its bytes until the write's last
       column command is decided, and ``wtr`` counts from that command. With
       ``wtr`` shorter than the write latency plus the burst, the read
       reaches the DRAM before the write data and returns old bytes. Found
       by a top-level spacing test with a random timing set.
     - high
     - The scheduler holds a read that overlaps a decided write, by
       address, until the write's data has reached the DRAM.
     - ``sched_timing_min`` and ``sched_timing_random`` (the testbench
       checks the landing rule), ``top_mixed_spacing_1_large``
   * - C6
     - A FWD entry counted as an older pending hit on its bank, so a
       younger best-effort entry in the current group did not offer its PRE
       while the forward waited, although a FWD needs no bank. The PRE of
       another entry then issued a cycle after the first legal one. Found
       by the scheduler testbench's check across cycles in the coverage
       simulator.
     - medium
     - The older-hit rule of a best-effort PRE leaves FWD entries out.
     - ``sched_random_audio`` in both simulators, every test of
       ``unit_sched.list``
   * - C7
     - An aged or urgent best-effort entry whose row missed the open row
       waited for its PRE while younger row hits to that bank kept issuing.
       Each BL32 RD pushed ``rtp`` out again, so the PRE never became legal
       and the entry waited as long as the hits lasted. Found by a top-level
       urgency test.
     - medium
     - While such an entry waits for its PRE, younger best-effort column
       operations to its bank are not offered. Older hits, FWDs and audio
       entries keep their rules.
     - ``top_feat_urgency_large``, every test of ``unit_sched.list``

Code review of the maintenance units
------------------------------------

A reading of the refresh, power, switch and initialization units' code
found the following faults. Each was fixed in the RTL, and the audio guard
of the top-level testbench now checks the audio rule for maintenance
commands in every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - M1
     - A refresh took the class above audio two units before its
       postponement limit at every point. At 320 MHz and 1x audio waited
       behind refreshes that could have been postponed, and at 40 MHz and
       4x, with both ranks of a channel at the limit in the same cycle, the
       second refresh landed after its limit.
     - high
     - The class is decided on the reference time left before the limit,
       against a lead derived from the timing set and point in force. The
       per-bank case of two ranks at 40 MHz and 4x, which still passed the
       limit by one unit, was fixed by the rank turn order of M11.
     - ``top_maint_limit_ranks_ab_large``, ``refresh_fast_ticks`` (both
       simulators), ``refresh_two_ranks_320``, ``refresh_long_lead``, the
       audio guard, and ``top_maint_limit_ranks_pb_large``
   * - M2
     - A refresh paid for a switch or a PHY window, an escalated pull-in, MRR
       or ZQ step, and a refresh decided in the cycle after an audio
       address handshake could start on the bank or rank of the waiting
       audio request.
     - high
     - The scheduler keeps every maintenance command below the limit class
       off a queued audio entry's bank or rank. The refresh unit holds such
       requests back from the audio port's address valid, and while an
       audio write's data is still arriving, until the entry is queued. A
       refresh paid for a switch or a PHY window, which was not held back
       while the audio request was on its way, is kept off it by the port's
       audio banks (M15) and the payment's acceptance hold (M20).
     - ``top_maint_audio_zq_*``, ``top_maint_audio_mrr_*``, the audio guard
       in every top-level test, and ``top_maint_audio_pay_switch_*``,
       ``top_maint_audio_pay_window_*`` and ``top_maint_audio_pullin_large``
   * - M3
     - With refresh off, the round owed after a self-refresh exit never
       completed, so the next self-refresh entry and a switch through
       self-refresh waited forever.
     - high
     - No round is owed while refresh is off.
     - ``top_maint_refresh_off_power_*``, ``top_maint_refresh_off_switch_*``
   * - M4
     - After an initialization or training failure or a switch handshake
       timeout, requests already accepted waited for a controller reset and
       AXI masters hung.
     - high
     - Every port ends each burst it holds, and every later one, with
       SLVERR without waiting for the channel.
     - ``top_maint_fatal_init_timeout_*``, ``top_maint_fatal_train_fail_*``,
       ``top_maint_fatal_switch_timeout_*``, the port's fatal-error unit
       tests
   * - M5
     - A PHY that never dropped its update or master request held its
       channel for good.
     - medium
     - The window is taken back at its maximum with the window error, and
       the request is ignored until the PHY drops it.
     - ``top_maint_phy_stuck_update_*``, ``top_maint_phy_stuck_master_*``,
       ``init_stuck``
   * - M6
     - The switch released traffic two cycles after its last MRW, so tMRD at
       its smallest value was never hit.
     - medium
     - Admission reopens with the second-to-last MRW and the queue in the
       cycle after the last.
     - ``top_maint_min_spacing_low_*``, ``freq_release``
   * - M7
     - A PHY window drained for a fixed 24 cycles whenever writes were
       queued, because no status showed write data in flight.
     - low
     - The channel reports write data in flight, and the window is granted
       once no data is in flight.
     - ``top_maint_window_drain_*``, ``init_drain``, ``dp_status``
   * - M8
     - Traffic on one rank kept the other rank of the channel out of
       power-down.
     - low
     - Activity is tracked per rank.
     - ``top_maint_pd_rank_large``, ``power_rank_busy``
   * - M9
     - The paths from a queue entry to the timing unit's legality registers
       and from the address map to the landing hold were about 50 gates
       deep, and the large build's netlist missed 320 MHz by 551 ps before
       repair.
     - high
     - The address map is decoded into registered selects, candidates are
       decoded before the pick, counters take one-hot selects and legality
       is a compare with constants.
     - ``make synth`` and ``make pnr``
   * - M10
     - A switch at 4x without self-refresh accrues 33 units over a 4 us
       blackout, so a debt paid down only to ``switch_threshold`` passes the
       postponement limit. A switch payment under unbroken audio traffic
       could wait forever.
     - high
     - The switch pays down to a target that covers the blackout at the
       multiplier in force, and stops the real-time port accepting while it
       pays.
     - ``refresh_two_ranks`` (blackout phase), ``freq_pay_wait``,
       ``top_sw_blackout_4x_*``
   * - M11
     - Both ranks of a channel reach the limit class in the same cycle at
       40 MHz and 4x in per-bank mode under saturating traffic. The next
       request after an acknowledge was chosen in the order of the cycle
       before, so the rank just refreshed could go again and wait out
       ``pbr2pbr`` while the other rank passed its limit (33 against 32).
     - high
     - After a refresh at the limit class the next choice starts with the
       other rank, so a rank waits behind at most one refresh of the other,
       as the lead assumes. The test starts the device model's accounting
       with the write that restarts the unit's debt, so that the device is
       not behind the unit and the audio guard sees no early refresh.
     - ``top_maint_limit_ranks_pb_large``, ``top_maint_limit_ranks_ab_large``
   * - M12
     - The device counts at a new multiplier from the MRR of MR4, the
       refresh unit from the readout. Rises read at 40 MHz and falls read
       at 320 MHz leave the unit's debt lower than the device's after every
       pair, so it drifts toward the limit.
     - high
     - The unit counts the ticks from the poll's acknowledge to its
       readout. Meanwhile the limit compare takes them at 4x, and a readout
       that raises the multiplier adds them again at the new rate.
     - ``top_maint_temp_drift_small``, ``top_maint_temp_drift_large``, the
       refresh unit tests
   * - M13
     - With the nominal tRRD, two per-bank refreshes of different banks
       cannot be 4 tCK apart, so ``pbr2pbr`` of 4 tCK is met exactly only
       when a new round starts on the bank that ended the last one, which
       the minimum-spacing test stopped producing.
     - low
     - No design change, because the second refresh already issues at its
       first legal cycle. The test adds an idle per-bank pull-in with tRRD
       of 4 tCK as well, and frequent ZQ calibration for ``zqlat``, each
       only when the earlier phases missed that rule.
     - ``top_maint_min_spacing_low_small`` and
       ``top_maint_min_spacing_low_large``, which hit both
   * - M14
     - The audio MRR sweep timed its first attempt from the previous MR4
       poll one period on. A background poll goes wherever traffic leaves
       its rank a gap, up to ``escalate_wait`` before it would escalate, so
       the sweep found no poll near its reference.
     - low
     - No design change, because the specification lets a background poll
       go at any gap and holds it only while audio is on its way. The sweep
       measures its first attempt again when the poll came early.
     - ``top_maint_audio_mrr_small``
   * - M15
     - A refresh paid for a switch or a PHY window, an escalated pull-in,
       MRR or ZQ step, or a postponed refresh on a later piece of a read
       held back by the audio master's RREADY, started on the bank or rank
       of an audio request that the port had accepted and the queue had not
       yet taken. Holding every drain refresh while audio was on its way
       kept 40 MHz switches waiting for ``escalate_wait``.
     - high
     - The real-time port reports the banks of the audio that it holds, per
       rank, from the cycle after the handshake, and the scheduler keeps
       every maintenance command below the limit class off those banks and
       ranks, as for queued audio, and a request held off by audio in the
       port closes no bank. The refresh unit moves a drain REFPB to another bank. The
       real-time port stops accepting while a switch payment refresh waits
       on its audio (M20), because at 40 MHz the audio stream keeps one
       bank busy for good. Once the
       payment has waited ``escalate_wait``, the best-effort ports are held
       as well, so that saturating traffic at 40 MHz and 4x cannot keep the
       payment from completing.
     - ``top_maint_audio_pay_switch_*``, ``top_maint_audio_pay_window_*``,
       ``top_maint_audio_pullin_large``, ``top_maint_audio_mrr_large``,
       ``top_maint_audio_zq_*``, ``top_sw_debt_audio_small``,
       ``top_sw_debt_limit_audio_*``, ``top_sw_stretch_*``,
       ``top_sw_underrun_*``, ``top_sw_blackout_idle_*``,
       ``top_sw_blackout_sr_*``, ``top_maint_temp_drift_large``
   * - M16
     - With all four ranks at 4x in per-bank mode under traffic from three
       ports, the switch from 40 MHz to 320 MHz did not leave its payment
       within 60 us, and the device model once saw ranks owe 33 and 34
       per-bank refreshes against the limit of 32. Both ranks of a channel
       paid at the drain class, and the next request after an acknowledge
       kept the order of the cycle before. Each rank therefore took two
       refreshes in a row, the second waiting out ``pbr2pbr`` while the
       other rank had none, and at 40 MHz and 4x the pair gained nothing on
       its debts.
     - high
     - After a drain refresh, as after a limit refresh, the next choice
       starts with the other rank, so each rank of the channel can take one
       refresh per ``pbr2pbr``. The specification states that the payment
       gains only the difference between ``pbr2pbr`` and a unit, which you
       must keep positive at the highest multiplier in use.
     - ``top_sw_blackout_4x_large``, ``top_maint_limit_ranks_pb_large``,
       ``top_maint_limit_ranks_ab_large``
   * - M17
     - The refresh unit made up a rise of the multiplier at the MR4 readout
       but not a fall. Falls from 4x to 0.25x read at 40 MHz left it about
       1.6 units ahead of the device each, so idle ranks that pulled in to
       the plain pull-in floor took the device 33 units ahead, past a
       pull-in limit of 32, in the fourth or fifth fall.
     - high
     - Replaced by row A1. A multiplier now counts from its readout, and
       nothing is made up or taken back, so no error adds up.
     - ``top_maint_temp_drift_falls_*``, ``top_maint_temp_drift_*``, the
       refresh unit tests
   * - M18
     - At 40 MHz and 4x under sustained load, the target of the rank whose
       refresh waited behind the other rank's could take a WR until its own
       request was presented, so the two closes of 18 tCK ran one after
       the other, 68 tCK for a pair of refreshes against 38.8 tCK for the
       two units. The target was chosen among banks without queued work,
       which a bank that has just taken a write is.
     - high
     - The refresh unit takes a target that is closed or can be closed at
       once before one that cannot, and the scheduler keeps best-effort
       work off a limit-class target that waits behind the other rank's
       refresh (row A4).
     - ``top_maint_aimed_pair_most_large``, ``top_maint_limit_aimed_*``,
       ``top_maint_limit_ranks_pb_large``
   * - M19
     - In the coverage simulator the audio guard flagged a REFPB on the bank
       of a waiting audio read in two tests. In one, the read was a 4 KB
       INCR burst across its page, which the port refuses, and the guard's
       own check took it as legal because the coverage simulator passed a
       wrong address and burst type to a constructor from struct fields. In
       the other, the REFPB was in the refresh unit's limit class while the
       device model had 4.4 us left against a lead of 1.13 us.
     - medium
     - No change to the port or the scheduler, because neither run showed a
       fault in the port's report or in the scheduler's block. The guard
       copies the burst fields before its check and names the refresh
       unit's class in each report. The port unit tests check every audio
       bank shown against the expected pieces and bursts. Row M21 fixes
       the limit-class refresh.
     - ``top_mp_audio_rready_large``, ``top_maint_min_spacing_high_large``
       (in the coverage simulator since M21),
       ``unit_axi_port_rt_2rank_*``
   * - M20
     - The real-time port stopped accepting for the whole switch payment,
       so the audio DMA saw a stall as long as the payment and the latency
       bound did not cover a read that waited at the port. In the coverage
       simulator ``top_sw_stretch_large`` underran the playback FIFO and
       ``top_sw_underrun_large`` saw an audio read of 171 cycles. The top
       level also built the admission holds of the two port classes from
       two complementary expressions.
     - medium
     - A channel reports a payment refresh that has waited two cycles on a
       bank or rank marked by the real-time port, until that refresh is
       decided, and the port is held only while a channel reports. Every
       hold ends with a refresh paid, so the payment still finishes under
       unbroken audio. The switch unit drives one admission hold for every
       port and one for the best-effort ports.
     - ``freq_pay_wait``, ``top_maint_audio_pay_switch_*``,
       ``top_sw_stretch_*``, ``top_sw_underrun_*`` (``_large`` also in the
       coverage simulator), ``top_sw_debt_*``, ``top_maint_temp_drift_*``
   * - M21
     - In the coverage simulator a REFPB in the refresh unit's limit class
       was decided on the bank of a waiting audio read while the device
       model had 4.4 us left against a lead of 1.13 us. A probe of the same
       test showed every such early limit class in an open MR4 readout
       window at 1x, which the limit compare takes at 4x, so it raised the
       class with up to four leads left.
     - medium
     - Replaced by row A1. The readout window and the poll hold are gone,
       and the limit compare takes the multiplier in force.
     - ``unit_refresh.list``, ``top_maint_min_spacing_high_large`` (both
       simulators), ``top_maint_refresh_*_large``, ``top_maint_limit_*``,
       ``top_maint_temp_drift_*``

Faults found by the edge tests
------------------------------

The top-level edge tests found the following faults after the reviews.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - E1
     - A master drives WLAST on the wrong beat, or on none. The port counts
       the beats by AWLEN as the interface specification says, and writes
       and answers the burst correctly, but the write-data assertion of the
       port fails on every such beat, so a system simulation stops on
       input that the specification allows.
     - low
     - The assertion is removed and the specification states that such a
       burst is taken as its AWLEN says. A protocol checker on the bus
       still reports the missing WLAST.
     - ``top_edge_wlast_ignored_small``, ``top_edge_wlast_ignored_large``
   * - E2
     - ``i_phy_error`` is held high through a controller reset. The
       initialization unit sees a rise in the last reset cycle, and the
       release edge loads its failure flag, so the ports fail in the first
       cycle after the reset. A read accepted in that cycle is refused and
       raises the SLVERR event, where the interface specification refuses
       only handshakes from the cycle after it.
     - medium
     - The unit ignores ``i_phy_error`` in the last reset cycle and counts a
       level that is high in the first cycle after the reset as a rise.
     - ``top_edge_phy_error_reset_small``, ``top_edge_phy_error_reset_large``,
       ``init_phy_error``

Review of the refresh, switch and window amendments
---------------------------------------------------

A later amendment made a multiplier count from its readout, bounded every
payment and gave the PHY windows a late payment. It was read against the
requirements in the same way, and the following faults were fixed before
the RTL changed.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - D1
     - A fallback to all-bank refresh keyed on ``tRFCpb`` alone would force
       all-bank refresh at 4x with nominal 8 Gb values (a unit is 122 ns,
       ``tRFCpb`` 140 ns), and an all-bank refresh at the limit in front
       of audio costs 160 to 178 cycles.
     - high
     - Per-bank refresh keeps pace while the per-bank spacing is below a
       unit and ``tRFCpb`` below a round of eight units at the multiplier
       in force. Otherwise the rank is paid with REFAB, and where
       ``tRFCab`` reaches eight units the refresh-miss error is raised.
     - ``top_maint_pb_nominal_4x_40_*``, ``top_maint_pb_nominal_4x_320_*``,
       ``top_maint_pbr_largest_4x_*``, ``top_maint_rfcab_miss_*``,
       ``top_maint_aimed_pair_most_large``, ``unit_refresh.list``
   * - D2
     - A per-bank switch payment from a debt of 64 at 40 MHz took about
       7.4 us with the real-time port held, and with drain and blackout
       the audio FIFO's 10 us was passed.
     - high
     - Switch payments use REFAB, which pays eight units per ``tRFCab``.
       The specification sums payment, port holds, drain, blackout and one
       audio read and gives the switch threshold's range in the register
       reference. The sum does not stay below 10 us for every legal
       threshold (see the README's known issues).
     - ``top_maint_switch_debt_40_*``, ``top_sw_hold_run_*``,
       ``top_sw_underrun_*``
   * - D3
     - An MR4 readout of 2x that lands after the payment lets the drain
       and blackout add about 15 units, to about 70 against a limit of 64.
     - high
     - No MR4 poll is issued from the switch request to the release, and
       switch readiness is checked again at the end of the precharge, so a
       late readout sends the switch back to its payment.
     - ``top_maint_switch_poll_rise_*``, ``freq_random``
   * - D4
     - A PHY window's payment of 16 per-bank units at 320 MHz takes about
       570 cycles while audio is held, and under audio on every bank of a
       rank the window waited without bound.
     - high
     - The window threshold is bounded by the window's length and the
       lead (register reference), the payment yields to audio until the
       window has waited ``WINDOW_RESPONSE``, and then takes the limit
       class, by REFAB where per-bank refresh cannot gain for the ranks
       paid. The specification gives the grant bound.
     - ``top_audio_window_320_*``, ``top_audio_window_40_4x_*``,
       ``init_window_late_*``, ``top_maint_update_windows_*``
   * - D5
     - An audio read accepted in the cycle of a switch request reaches the
       queue four cycles later, and a payment refresh could start on its
       rank first.
     - medium
     - No change. The real-time port reports the banks of audio that it
       has accepted and not yet queued, and maintenance below the limit
       class keeps off them.
     - ``top_sw_accept_cycle_*``
   * - D6
     - Laying out only the large build's channel would leave the ports,
       registers, switch and initialization units unplaced.
     - low
     - The large build is laid out whole where the flow fits the machine,
       and otherwise as its channel beside the small build laid out whole.
     - ``make pnr``

Faults found in the amended units
---------------------------------

The tests of the amendment and a reading of its RTL found the following
faults.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - A1
     - The refresh unit made up or took back the time between an MR4 poll
       and its readout. Each readout left it up to 0.9 units ahead of the
       device at 40 MHz, a fall was counted at the old rate until the
       readout, and the 4x window of the limit compare raised the limit
       class early enough to pass waiting audio.
     - high
     - A multiplier counts from the cycle after its readout is loaded, and
       the readout window, its counts, the make-up, the take-back and the
       poll hold are gone. The device model switches its rate at the
       mirrored reference edge of the first tick at the new multiplier.
     - ``top_maint_temp_drift_load_40_*``, ``top_maint_temp_drift_pd_40_*``,
       ``top_maint_temp_drift_load_320_*``,
       ``top_maint_temp_drift_pd_320_*``, ``top_maint_temp_drift_*``,
       ``unit_refresh.list``
   * - A2
     - A held MR4 poll at the drain class stayed on the refresh request
       for one cycle after a PHY window paused the unit, and the scheduler
       could decide it inside the window's hold.
     - medium
     - A held poll is masked while the unit is paused.
     - ``top_maint_pbr_largest_4x_*``
   * - A3
     - Under the refresh-miss error a rank's MR4 poll waited behind
       postponed and pull-in REFPBs for up to ``escalate_wait`` (83 us), so
       a fall of the temperature was not read and the rank stayed at 4x.
     - medium
     - The poll of a rank that no refresh mode keeps pace with escalates
       to the drain class as soon as it falls due.
     - ``top_maint_rfcab_miss_*``
   * - A4
     - At 40 MHz and 4x under sustained load, the target of a rank whose
       limit-class refresh waited behind the other rank's could take a
       write, so a pair of refreshes took 68 tCK against 38.8 tCK for two
       units.
     - high
     - The refresh unit reports the targets of limit-class refreshes that
       wait, and the scheduler keeps best-effort work off them.
     - ``refresh_two_ranks`` (test bug M111), ``top_maint_aimed_pair_*``,
       which do not reproduce the case on the RTL before the fix
   * - A5
     - A switch at 4x without self-refresh from or to 80 or 40 MHz took up
       to 12.2 us with its payment, and the unit paid for the blackout
       even when the ranks would hold their debt in self-refresh.
     - high
     - The switch goes through self-refresh when any rank is at 4x at the
       end of the precharge, the unit pays for the blackout only without
       self-refresh, and a 4x payment stops at ``postpone_limit - 19``.
     - ``freq_random_4x``, ``freq_random_4x_small``,
       ``top_sw_blackout_4x_*``, ``top_maint_switch_poll_rise_*``
   * - A6
     - Any refresh acknowledge ended a channel's report of a payment
       refresh blocked by audio, so each limit-class REFPB released the
       real-time port's hold before the blocked REFAB was decided. A
       switch from 40 MHz with the debt at its limit took 10.8 to 12.8 us.
     - high
     - The report ends when a drain-class refresh is decided, when the
       request falls below that class or when the payment ends.
     - ``top_maint_switch_debt_40_large``
   * - A7
     - The reset window threshold of 16 broke the window threshold rule at
       40 MHz and 4x in the large build, where 13 is the largest allowed.
     - medium
     - The reset value is 12, which keeps the rule at every point and
       multiplier of both builds.
     - ``regs_large``, ``top_regs_doc_*``, ``top_maint_update_windows_*``
   * - A8
     - ``top_maint_limit_aimed_*`` did not drain in the coverage simulator.
       Its aiming loops read a flag local to the task that forked them,
       and the coverage simulator gives such a process its own copy, so
       they never stopped.
     - low
     - The flag is a member of the test class. No RTL change.
     - ``top_maint_limit_aimed_*`` in both simulators
   * - A9
     - After switches from 320 MHz to 40 and 80 MHz through self-refresh,
       a limit-class REFAB was decided on the rank of a waiting audio write
       9.5 ns before the audio guard's lead. The refresh unit applied its
       start and the rank's self-refresh state to ticks as they arrived,
       four cycles after their reference edges, while the device counts
       from the commands on the DFI, so each self-refresh left the unit
       ahead, by up to 122 ns after five switches. Without the alignment
       the ticks lost at each entry and found at each exit do not cancel,
       and after repeated switches through self-refresh the device owed 33
       per-bank refreshes against its limit of 32.
     - high
     - The unit delays the start by four cycles and the self-refresh state
       by five before its counting gate, so it counts the ticks whose edges
       fall while the device accrues. The split tick at each end is not
       carried, and the specification states the difference that it
       leaves (see the README's known issues).
     - ``top_sw_debt_audio_large``, ``top_sw_debt_audio_small``,
       ``top_maint_temp_drift_small``, ``top_maint_temp_drift_large``,
       ``top_sw_blackout_sr_*``, ``unit_refresh.list``
   * - A10
     - Where neither per-bank nor all-bank refresh keeps pace on both
       ranks of a channel, back-to-back limit-class REFABs kept the MR4
       poll off the DFI, so a rank stayed at 4x after the temperature fell
       and its refresh miss never ended.
     - high
     - A rank in refresh miss polls at ``MPRI_LIMIT`` as soon as the poll
       falls due, in the place of its own refresh, so the ranks keep taking
       turns, and audio does not hold that poll back. The specification
       gives the bound from the poll falling due to the MRR on the DFI.
     - ``refresh_poll_no_pace``, ``refresh_poll_no_pace_one_rank``
   * - A11
     - A controller update was given up whenever an audio entry was
       queued, so unbroken audio traffic put it off without bound. This
       changes the rule of R9 that controller updates are not requested
       while audio is queued.
     - medium
     - An update still put off one full ``CTRLUPD_INTERVAL`` after it fell
       due is requested whatever audio is queued, goes late after
       ``WINDOW_RESPONSE`` like a PHY update, and is granted within the PHY
       update's grant bound from that request. A forced update right after
       a PHY window stands outside the audio latency bound.
     - ``init_ctrlupd_audio_small``, ``init_ctrlupd_audio_large``,
       ``init_window_late``
   * - A12
     - The captures of TEMP_RANGE, TEMP_MISS and REF_MISS held the rank but
       not the channel, so firmware of the large build could not tell
       which device raised them.
     - low
     - The channel is captured in ADDR.
     - ``top_feat_err_channel_large``
   * - A13
     - A late MR4 poll took its rank's turn ahead of a waiting limit-class
       refresh, and the limit lead counts one request per rank, so once per
       late poll the debt could pass ``postpone_limit`` by one unit at 1x
       and up to four at 4x.
     - high
     - Late polls and late ZQ steps hold a late window one at a time. From
       1,024 ticks before the item is late until it is decided, the limit
       compare takes a late lead of one more request and an MRR's wait for
       a read slot, so refreshes pay down ahead of it.
     - ``refresh_late_lead``, ``refresh_late_lead_4x``,
       ``refresh_late_lead_one_rank``, ``top_maint_poll_late_limit_*``
   * - A14
     - ZQ calibration was never raised above the drain class and was
       withdrawn while audio was on its way, so unbroken audio kept it back
       without bound.
     - medium
     - A ZQ step open for ``escalate_wait`` plus 2,048 ticks is late like a
       poll, goes to the limit class, is not held back by audio and takes
       its rank's place.
     - ``refresh_zq_audio``, ``refresh_zq_audio_one_rank``,
       ``refresh_poll_audio``, ``top_maint_zq_audio_*``
   * - A15
     - A limit-class MRR to one rank was never legal while back-to-back
       reads ran on the other rank, because each read renewed the rank
       switch spacing, so a late poll held the refresh unit's request and
       refresh stopped on both ranks.
     - high
     - While a limit-class MRR is offered and not decided, the scheduler
       holds every column command of the queue from the next cycle.
     - ``sched_mrr_audio``, ``top_maint_poll_late_audio_*``,
       ``top_maint_poll_late_limit_1x_large``
   * - A16
     - The fallback count of reference time counted whole cycles per tick,
       so it ran 63% fast at 40 MHz. After reference faults the time gained
       was kept, refreshes passed waiting audio microseconds early and the
       large build refreshed 34 per-bank units ahead against a pull-in
       limit of 32.
     - high
     - The REF_FALLBACK fields are in sixteenths of a cycle and the count
       carries the fraction, so it runs at most 0.2% fast.
     - ``reftime_fallback_points``, ``top_ref_reset_switch_*``
   * - A17
     - A controller update could start right after a PHY window, so an
       audio read accepted before the window ended waited through both.
     - medium
     - A controller update starts only after 150 cycles without a window
       hold.
     - ``init_ctrlupd_gap_large``, ``init_ctrlupd_gap_small``
   * - A18
     - A payment refresh that audio held at the real-time port during the
       switch drain could not be decided while admission was held, so the
       precharge sent the switch back to its payment and it drained twice,
       about 2 us more at 40 MHz than its bound counts.
     - medium
     - While a channel reports a blocked payment refresh in the drain, the
       real-time port alone is admitted and accepts nothing new, and the
       drain does not end until the report clears.
     - ``freq_drain_pay``, ``freq_drain_pay_small``,
       ``top_maint_switch_debt_40_large``
   * - A19
     - The poll of a rank in refresh miss took its rank's turn at the limit
       class as soon as it fell due, and the limit lead does not count an
       MRR's wait for an in-flight read slot, so once per poll a
       limit-class refresh of the other rank could reach the DRAM up to
       ``F`` cycles late and the device could see it owe one unit more than
       ``postpone_limit``. With a late item of the channel pending as well,
       such a refresh waited for both.
     - high
     - The poll of a rank in refresh miss is a late item whose count starts
       at the late window. It goes to the limit class only after it has
       held the window, and with it the late lead, for 1,024 open ticks,
       one late item at a time.
     - ``refresh_miss_lead``, ``refresh_poll_no_pace``,
       ``top_maint_poll_no_pace_*``
   * - A20
     - Under a steady audio stream with a unit of debt every few cycles,
       each hold of the real-time port in the switch drain admitted the held
       audio and then took new audio, which blocked the next unit, so the
       drain never ended and the switch hung until the watchdog.
     - high
     - From the first blocked report in a drain until the drain ends, the
       real-time port accepts nothing new, so only audio it already holds
       can block a refresh.
     - ``freq_drain_stream``, ``freq_drain_pay``
   * - A21
     - The bound of each hold of the real-time port in a switch payment
       counted one REFPB ahead of the audio, but audio taken just after the
       payment REFAB that ended the previous hold waits that REFAB's
       ``rfcab``, so the hold assertion fired at 176 cycles against 175.
     - medium
     - That wait is part of the held audio's own time, which the bound no
       longer counts (A26).
     - ``freq_drain_pulse``, ``top_ref_reset_switch_small``
   * - A22
     - A switch made while the reference is missing holds the controller
       clock for about 250 ns, which the fallback count took as one cycle,
       so each such switch left refresh about half a unit late and the
       device model saw a rank owe 33 of 32.
     - high
     - The reference-time unit adds the stretch (``STRETCH_SIXTEENTHS``)
       and carries the part tick across the change of point. A recovery
       rounds the fallback time to the nearest tick.
     - ``reftime_fault_switches_320``, ``reftime_fault_switches_40``,
       ``reftime_faults_*``, ``top_ref_reset_switch_large``
   * - A23
     - The refresh unit counted the reference periods split by its start,
       each SRE and each SRX as a whole tick or none, so its count drifted
       from the device's by up to a tick and a cycle per self-refresh,
       without bound.
     - high
     - Each rank times the split parts in 1/48 of a 320 MHz cycle and
       carries them, so the count stays within a fixed bound apart from
       the sampling of each SRE and SRX.
     - ``refresh_carry_320``, ``refresh_carry_40``,
       ``refresh_carry_40_behind``, ``refresh_carry_switch``,
       ``top_soak_sr_small``
   * - A24
     - The power unit could form an SRE in the cycle in which a reference
       tick ended the refresh round owed since the last SRX, so it asked
       for self-refresh before the round was done, and an SRX that nothing
       asked for followed.
     - high
     - The power unit forms an SRE only in a cycle without a reference
       tick.
     - ``power_round_race``, ``top_soak_sr_small``
   * - A25
     - Beside a rank in refresh miss, each REFAB of that rank held the
       request register through its own ``rfcab``, so the other rank got
       one refresh per REFAB and passed its postponement limit by over 150
       units at 40 MHz with ``rfcab`` 511 tCK.
     - high
     - The refreshes of a rank in refresh miss give way to a limit-class
       refresh of a rank that keeps pace, and while a rank of the channel
       is in refresh miss a late item holds the all-bank late lead.
     - ``top_soak_ref_miss_large``
   * - A26
     - The bound of each hold of the real-time port in a switch payment
       counted the audio latency bound for the audio that the port held,
       but that bound does not cover audio bursts larger than the queue
       reserve or audio behind an all-bank refresh at its limit (per-bank
       refresh that cannot keep pace at 40 MHz), so the hold assertion
       fired on legal input at 220 cycles against 219.
     - medium
     - The hold still lasts until the payment refresh is decided, because
       an earlier end would let new audio block the bank again (A20), and
       the refresh still waits for the audio. The bound counts from the
       cycle in which the channel has no accepted audio left and covers
       the close of the bank, one refresh of the rank at its limit, the
       decision and the registers (114 cycles with the reset set).
     - ``freq_hold_audio``, ``freq_hold_audio_small``,
       ``top_switch_bursts_large``, ``top_switch_bursts_audio_hold_small``,
       ``top_fault_pay_hold_*``
   * - A27
     - A rank in refresh miss requested its REFABs at the limit class back
       to back, above every queue entry, so no request to the rank
       completed until a readout or a switch ended the miss. The reset
       timing set at 40 MHz with ``refi_unit`` of 64 at 1x gives it.
     - high
     - After each REFAB of a rank in refresh miss, its refresh stays at
       ``MPRI_POSTPONED`` at most for ``2 * ceil(rfcab / 4)`` cycles, so
       queue work has the rank for at least one ``rfcab`` in each period.
     - ``refresh_miss_share``, ``refresh_miss_share_per_bank``,
       ``refresh_miss_share_one_rank``, ``top_fault_ref_miss_traffic_small``
       and ``_large``

   * - A28
     - A read whose latency reached the largest value of the worst-latency
       counter (65,535 cycles) left CNT_STATUS.SATURATED clear, because
       only the overflow of the burst, byte and latency sums set it.
     - low
     - A counter that reaches its largest value sets the bit, the worst
       latency included, and so does a refused burst whose byte count the
       port clamps.
     - ``regs_small``, ``regs_large``, ``top_fault_lat_saturated_small``
       and ``_large``
   * - A29
     - A REF_LIMITS write that lowered PULLIN_LIMIT under the credit
       already taken fired the pull-in assertion, which compared the credit
       with the limit as it stood. A refresh presented before the write
       was still decided after it and took the credit past the new limit.
     - medium
     - A presented refresh that the pull-in limit in force no longer allows
       is withdrawn, and the assertions check each decision and each fall
       of the debt against the limits in force.
     - ``refresh_limit_write``, ``refresh_limit_write_held``,
       ``top_fault_pullin_write_small`` and ``_large``
   * - A30
     - A PHY master window granted inside a switch lasted up to
       PHY_MASTER.MAX cycles of the point being left, 2.4 us at 40 MHz
       with the reset value, and the blackout of a switch from 40 MHz
       reached 5.2 us.
     - high
     - Inside a switch the window counts PHY_MASTER.MAX in 320 MHz cycles
       (row S4).
     - ``init_master_points_small`` and ``_large``,
       ``top_fault_master_switch_40_*``, ``top_fault_master_switch_80_*``
   * - A31
     - A reference reset cleared the valid flag and the Gray count of the
       crossing word in one edge. The bits may reach the controller up to a
       cycle apart, so a sample could show valid with part of the count
       cleared and count up to 15 ticks that never passed.
     - high
     - The reset drops the valid flag an edge before it clears the count
       (row R7).
     - ``reftime_torn_reset_320``, ``reftime_torn_reset_40``
   * - A32
     - Each acceptance pulse of a switch payment ended with one payment
       refresh, after which the real-time port accepted again. With the
       reset set left at 40 MHz a REFAB's eight units fell due while the
       audio taken after a pulse issued, so under a steady audio stream the
       debt stayed near 28 units and the switch never left its payment.
       Escalation held only the best-effort ports.
     - high
     - Once the payment steps of a switch have lasted ``escalate_wait +
       2048`` ticks in sum, 2,048 ticks after the best-effort ports are
       held, the real-time port accepts no address until the precharge
       ends, so a return to the payment finds no new audio. The drain no
       longer restarts the count, so a return to an escalated payment
       holds the ports at once.
     - ``freq_pay_stream``, ``freq_pay_stream_return`` and their
       ``_small`` runs, ``top_fault_pay_stream_*``, ``top_esc_*``
   * - A33
     - With every field of point 3 at its largest, or with ``rfcab`` of 511
       tCK at 40 MHz and REFI_UNIT 160, the debt of a paying rank came back
       into its limit lead at about the end of each tRFCab. The payment
       REFAB was still at ``MPRI_DRAIN`` in its first legal cycle, the queue
       opened rows then, and the raise to the limit class a few cycles
       later closed them at tRAS with no column command. Neither the queued
       bursts nor the payment ended. The same happened in the drain each
       time the debt crossed the switch threshold.
     - high
     - A request below ``MPRI_WINDOW`` no longer stops the first column
       operation on a row that the queue opened, one per ACT, and the limit
       lead counts ``rcd`` before the write or read recovery of the close.
     - ``top_limit_largest_*``, ``top_limit_edge_*``,
       ``top_lead_stream_160_*``, ``top_esc_rfcab_edge_*``
   * - A34
     - With every field of point 3 at its largest and light traffic, every
       return from the precharge to the payment admitted new bursts, whose
       drain grew the debt past the threshold again, because only the
       payment steps counted toward the escalation.
     - high
     - The escalation counts the drain and precharge steps as well.
     - ``top_limit_largest_small``, ``freq_pay_stream_return``
   * - A35
     - Where every payment REFAB was raised to the limit class before it
       was legal, the payment report stayed set through several limit-class
       refreshes, and a pulse outlasted its bound (``a_accept_hold_bound``
       at 154 cycles against 152, and 184 against 182 at the largest set).
     - medium
     - Once the channel holds no audio, the report also ends when a REFAB
       of the reported rank is decided at the limit class. The bound's close term counts ``rcd`` like the
       limit lead.
     - ``top_limit_pulse_small``, ``top_lead_stream_168_*``,
       ``top_esc_rfcab_step_*``
   * - A36
     - The lead compare covered 16 units and took the compare of the 16th
       for a larger gap, so a lead plus tXSR of 19 units, or a blackout
       lead of 17, held a switch's self-refresh entry or its payment at
       every debt above the pull-in floor. A per-bank rank whose per-bank
       refresh could not keep pace counted as able to pay down to room for
       one REFPB, which it never reached, and the switch waited for good.
     - high
     - The compare covers 32 units. Such a rank counts as paid down once a
       REFAB no longer fits in the pull-in limit, and it pays its
       self-refresh round with REFAB.
     - ``top_lead_sr_entry_*``, ``top_lead_stream_*``, the refresh unit
       tests of the lead and the floor
   * - A37
     - At 4x with tXSR of 511 tCK at 40 MHz, a switch waited in its
       self-refresh entry for a refresh that gave way to audio held at the
       real-time port, which itself waited for the switch. Once that was
       mended, the entry at the old point left no room for the target
       point's tXSR, and the device passed its postponement limit after the
       exit.
     - high
     - While the switch holds the queues, audio held at the port keeps no
       maintenance request off its bank. The round owed before the entry of
       a switch is paid with REFAB, and the entry hold takes the longer of
       the tXSR of the point in force and of the target point.
     - ``top_lead_sr_4x_*``, ``top_sw_sr_exit_lead_4x_*``,
       ``top_esc_rfcab_most_large``
