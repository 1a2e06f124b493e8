Timing unit
===========

``bsl_timing`` keeps every constraint of the operating point in force as a
set of counters in tCK, one channel per instance, and tells the scheduler in
which phases of the coming cycle each command may start. Each counter holds
the tCK remaining until the commands that it gates are legal, measured from
phase 0 of the current cycle. A counter falls by 4 every cycle and stops at
0. A command issued at phase ``p`` loads each counter that it starts with
``max(remaining - 4, p + T - 4)``, where ``T`` is the constraint in force,
plus 8 tCK for a (+BL) field after a BL32 command. A MRR counts as BL16
whatever its ``bl32`` bit says.

The unit is split into these modules:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bsl_timing``
     - the two timing banks, one ``bsl_timing_rank`` per rank, the channel
       counters, the merge into ``o_legal`` and its register
   * - ``bsl_timing_rank``
     - the rank counters and the four-activate window of one rank, and the
       masks of that rank
   * - ``bsl_timing_bank``
     - the counters of the eight banks of one rank
   * - ``bsl_timing_channel``
     - the column-to-column counters of the channel
   * - ``bsl_timing_load``
     - the load value and its legality for every phase and burst length of
       one field, shared by all counters of that field
   * - ``bsl_timing_counter``
     - one counter with its next-cycle legality and rescale
   * - ``bsl_timing_faw``
     - the four-entry window of one rank

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_issue[1:0]``
     - in
     - commands decided in this cycle, each with its phase, in either slot
   * - ``i_issue_decode[1:0]``
     - in
     - the same slots decoded by ``decode_issue`` (chip selects clear in an
       empty slot, one-hot bank, phase and phase with burst length, one bit
       per command)
   * - ``o_legal[r]``
     - out
     - registered phase masks for the coming cycle, per rank, bank and
       command. Ranks at or above ``NUM_RANKS`` read 0.
   * - ``i_load_valid``, ``i_load``
     - in
     - write a timing set into the standby bank
   * - ``i_freeze``
     - in
     - hold every counter and window entry
   * - ``i_swap``, ``i_shift``
     - in
     - make the standby bank the bank in force and rescale (one cycle)
   * - ``o_timing``
     - out
     - the bank in force, registered

Counters
--------

Widths are in bits. A counter is three bits (``RESCALE_BITS``) wider than
its field, so that a count can grow eightfold at a switch. A (+BL) counter
has one more bit, because a BL32 load of a field at its largest value is
7 tCK above the field's range before it is rescaled.

Counters per bank (eight per rank):

.. list-table::
   :header-rows: 1

   * - counter
     - width
     - loaded by
     - gates
   * - ``rcd``
     - 9
     - ACT to the bank
     - RD, WR and MWR to the bank
   * - ``ras``
     - 10
     - ACT to the bank
     - PRE to the bank, PREA
   * - ``rc``
     - 10
     - ACT to the bank
     - ACT to the bank
   * - ``rppb``
     - 9
     - PRE to the bank
     - ACT and REFPB to the bank
   * - ``rfcpb``
     - 11
     - REFPB to the bank
     - ACT and REFPB to the bank
   * - ``rtp`` (+BL)
     - 9
     - RD to the bank
     - PRE to the bank, PREA
   * - ``wr`` (+BL)
     - 11
     - WR and MWR to the bank
     - PRE to the bank, PREA
   * - ``ccdmw`` (+BL)
     - 10
     - WR and MWR to the bank
     - MWR to the bank
   * - ``rrd``
     - 8
     - ACT and REFPB to any other bank of the rank
     - ACT and REFPB to the bank

``rrd`` is kept per bank so that an ACT is never held by the ``rrd`` of an
earlier ACT or REFPB to its own bank, which the table exempts.

Per-bank refreshes of different banks of a rank are spaced by ``pbr2pbr``
(and ``rrd`` and the window, since a REFPB counts as an activate). ``rfcpb``
holds only the refreshed bank, for its next ACT and its next REFPB. An ACT to
another bank after a REFPB waits for ``rrd`` alone.

Counters per rank:

.. list-table::
   :header-rows: 1

   * - counter
     - width
     - loaded by
     - gates
   * - window (four entries)
     - 10 each
     - ACT, REFPB
     - ACT, REFPB
   * - ``ppd``
     - 6
     - PRE, PREA
     - PRE, PREA
   * - ``closed`` (``rppb``)
     - 9
     - PRE to any bank
     - REFAB, SRE, PDE
   * - ``rpab``
     - 9
     - PREA
     - ACT, REFPB, REFAB, SRE, PDE
   * - ``pbr2pbr``
     - 10
     - REFPB
     - REFPB
   * - ``rfcab``
     - 12
     - REFAB
     - every command
   * - ``xp``
     - 8
     - PDX
     - every command
   * - ``xsr``
     - 12
     - SRX
     - every command
   * - ``zqlat``
     - 9
     - ZQLATCH
     - every command
   * - ``mrd``
     - 8
     - MRW
     - every command but MRW
   * - ``mrr``
     - 7
     - MRR
     - every command but RD and MRR
   * - ``mrw``
     - 8
     - MRW
     - MRW
   * - ``cke``
     - 8
     - PDE
     - PDX
   * - ``sr``
     - 8
     - SRE
     - SRX
   * - ``zqcal``
     - 14
     - ZQSTART
     - ZQLATCH

Counters per channel, one set for each rank of the earlier command. The four
rank-switch counters exist only in the two-rank build.

.. list-table::
   :header-rows: 1

   * - counter
     - width
     - loaded by
     - gates
   * - ``ccd_rd`` (+BL)
     - 8
     - RD, MRR
     - RD, MRR on the same rank
   * - ``ccd_wr`` (+BL)
     - 8
     - WR, MWR
     - WR, MWR on the same rank
   * - ``rtw`` (+BL)
     - 10
     - RD, MRR
     - WR, MWR on the same rank
   * - ``wtr`` (+BL)
     - 10
     - WR, MWR
     - RD, MRR on the same rank
   * - ``rd_rd_rank`` (+BL)
     - 10
     - RD, MRR
     - RD, MRR on the other rank
   * - ``wr_wr_rank`` (+BL)
     - 10
     - WR, MWR
     - WR, MWR on the other rank
   * - ``rd_wr_rank`` (+BL)
     - 10
     - RD, MRR
     - WR, MWR on the other rank
   * - ``wr_rd_rank`` (+BL)
     - 10
     - WR, MWR
     - RD, MRR on the other rank

A command with several chip-select bits loads the counters of each of its
ranks. Because the burst length that is added belongs to the earlier
command, ``rd16`` and ``rd32`` are always equal, and so are ``wr16`` and
``wr32``.

The window holds the end of the window of each of the last four ACT or
REFPB commands of the rank, oldest first. A new activate shifts the oldest
out and enters ``p + faw - 4``. ACT and REFPB are legal in phase ``q`` when
the oldest entry is at most ``q``. The entries are kept in issue order, not
sorted, because after a switch a newer entry can end earlier than an older
one.

Legality pipeline
-----------------

Bit ``q`` of a mask in ``o_legal`` is set in a cycle when every counter that
gates that command is at most ``q`` in that cycle. The unit computes the
masks of the next cycle and registers them, so the scheduler sees flops.

The loop from ``i_issue`` back to ``o_legal`` closes in one cycle, so the
work is arranged to leave only selects and ANDs after ``i_issue`` arrives:

1. From registers alone, each counter forms its counted-down and rescaled
   values, and a flag per load variant (phase and burst length) telling
   whether the count already covers that load. Every legality bit is a
   compare of the count register with a constant: the counted-down count is
   at most ``q`` when the count is at most ``q + 4``, and a rescaled count
   is at most ``q`` when the count before it is at most ``q >> shift`` or
   ``q << -shift``. A count covers a load when it is at least the field plus
   the variant's offset. Each ``bsl_timing_load`` forms the load value and
   its legality bits for every variant of its field.
2. When ``i_issue_decode`` arrives, its one-hot phase (or phase and burst
   length, for a (+BL) field) selects one variant per slot in each field and
   each counter, and the loads of each counter are ANDs of its decoded chip
   select, bank and command bits. The scheduler decodes every candidate
   before its pick, so no decoder follows the decision. ``i_issue`` itself
   is read only by the assertions.
3. Each counter selects its next value and legality bits (hold, count down,
   load from slot 0 or 1, or rescale). The legality of a loaded counter is
   the AND of the counted-down legality and the load's legality, since
   ``max`` on counts is AND on their masks.
4. The selected bits of all counters that gate a command are ANDed into its
   mask and registered in ``o_legal``.

Two loads of one counter in one cycle never happen in a legal command
stream, because every pair of sources of one counter is itself spaced by a
constraint of at least 4 tCK, or, for PDE and SRE, by the power state. The
unit asserts this instead of resolving it.

Timing banks and the swap
-------------------------

The unit holds two timing sets: the bank in force, which the counters and
``o_timing`` use, and the standby bank. Both hold ``TIMING_DEFAULT`` after
reset. ``i_load_valid`` writes ``i_load`` into the standby bank. ``i_swap``
exchanges the two banks at the end of its cycle. When ``i_load_valid`` and
``i_swap`` come in the same cycle, ``i_load`` goes straight into force and
the old bank in force becomes the standby bank.

While ``i_freeze`` is set, no counter or window entry counts down, and
``i_issue`` must be idle. You should freeze from the clock-generator request
until after the swap, so that no real time is counted at the wrong scale.

In the swap cycle every counter and window entry is rescaled to the new tCK
by ``i_shift``, the base-2 logarithm of the old tCK over the new tCK:

.. list-table::
   :header-rows: 1

   * - ``i_shift``
     - clock
     - new count
   * - 1 to 3
     - faster
     - ``count << i_shift``
   * - 0
     - unchanged
     - ``count``
   * - -1 to -3
     - slower
     - ``ceil(count / 2 ** -i_shift)``

A count of 0 stays 0, and rounding is always toward later. If the swap
cycle is not frozen, it must carry no command, and the counters first count
down that cycle at the old scale and then rescale. The rescaled masks are
in ``o_legal`` in the first cycle after the swap.

A count never overflows its counter as long as the operating points are at
most eight times apart: a count is at most the field's largest value plus
7 tCK of the slowest clock, which is eight times as many tCK of the fastest.

Limits
------

* Every field must be at least 4. A smaller value still loads, saturating at
  0, but the premise that no command becomes legal in the cycle of the
  command it depends on no longer holds.
* ``i_shift`` of -4 is outside the range and is asserted against.
* The window gates REFPB as well as ACT, as the constraint table states.

Assertions
----------

Every assertion is disabled during reset.

.. list-table::
   :header-rows: 1

   * - module
     - assertion
     - checks
   * - ``bsl_timing``
     - ``a_freeze_idle``
     - no command is issued while ``i_freeze`` is set
   * - ``bsl_timing``
     - ``a_decode_matches``
     - each slot of ``i_issue_decode`` is ``decode_issue`` of its slot of
       ``i_issue``, or has no chip select when the slot is empty
   * - ``bsl_timing``
     - ``a_swap_quiet``
     - a swap comes only while frozen or with no command
   * - ``bsl_timing``
     - ``a_thermometer``
     - every mask of every rank is thermometer-shaped (legal in phase ``q``
       implies legal in every later phase)
   * - ``bsl_timing_counter``
     - ``a_legal_matches_count``
     - the precomputed next-cycle legality equals a direct compare of the
       next count with each phase
   * - ``bsl_timing_faw``
     - ``a_legal_matches_oldest``
     - the same for the oldest window entry
   * - ``bsl_timing_counter``
     - ``a_rescale_fits``, ``a_load_fits``
     - a rescaled or loaded count fits the counter
   * - ``bsl_timing_counter``, ``bsl_timing_faw``
     - ``a_one_load``
     - at most one issue slot loads a counter or window per cycle
   * - ``bsl_timing_counter``, ``bsl_timing_faw``
     - ``a_no_load_frozen``
     - no load while frozen or swapping
   * - ``bsl_timing_counter``
     - ``a_shift_range``
     - ``i_shift`` is within -3 to +3 at a swap
   * - ``bsl_timing_faw``
     - ``a_rescale_fits``
     - a rescaled window entry fits its width
