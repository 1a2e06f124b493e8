Command queue
=============

``bsl_cmd_queue`` holds the eight entries of one channel. It decodes each
admitted piece into rank, bank, row and column, compares it with every
valid entry and records what the new entry must wait for. The scheduler
reads the tables and reports the last column command of each entry, and the
queue then frees that entry and clears every dependency on it.

An admission in cycle ``t`` is decoded, compared and reported on
``o_new_*`` in the same cycle, and the entry appears on ``o_valid`` and
``o_entry`` from ``t+1``. The new entry takes the lowest entry that is free
at the start of the cycle, so an entry that retires in cycle ``t`` is not
reused before ``t+1``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_amap``
     - in
     - address map, turned into registered bit selects that the decode uses
       from the next cycle
   * - ``i_admit_valid``, ``i_admit``
     - in
     - piece admitted by the arbiter this cycle, with its write data slot
   * - ``o_free_count``
     - out
     - free entries, registered, without the admission of this cycle
   * - ``o_audio_count``
     - out
     - valid audio entries, registered
   * - ``o_new_valid``, ``o_new_idx``, ``o_new_entry``
     - out
     - the admission of this cycle, decoded, with ``fwd`` and ``wslot``
   * - ``o_valid``, ``o_entry``
     - out
     - entry tables, registered
   * - ``o_dep``
     - out
     - ``o_dep[i][j]`` is set while entry ``i`` waits for entry ``j`` to retire
   * - ``o_older``
     - out
     - ``o_older[i][j]`` is set when entry ``j`` is older than entry ``i``
   * - ``i_retire_valid``, ``i_retire_idx``
     - in
     - last column command (or FWD) of an entry, decided this cycle

Hazard compare
--------------

The compare works on raw piece addresses, so it runs in parallel with the
decode. A piece covers one or both 32-byte halves of its 64-byte block. Two
pieces overlap when the piece address bits above bit 0 match and they share
a half. Only entries that stay valid through the cycle take part, which
leaves out the entry retiring in the same cycle.

A new write depends on every overlapping entry. A new read depends on every
overlapping write. A read is marked ``fwd`` instead when, for each half it
covers, the newest overlapping entry is the same write and that write has
``half_full`` set for the half. A forwarded read has no dependency bits and
carries the write's ``wslot``. It keeps them after the write retires, so the
write data buffer must keep the slot readable until every forward from it
has completed.

The other fields of the piece (``write``, ``len64``, ``audio``, ``port``,
``addr``, ``rslot`` and ``urgent``) are copied into the entry unchanged.
``urgent`` is set by the arbiter on a best-effort piece whose port had waited
its starvation limit, and the scheduler promotes such an entry at once.

The newest overlapping entry of a half is found from the age matrix (an
overlapping entry with no younger overlapping entry), which needs no
priority encoder across the queue. The compare, the newest-entry search and
the forward check take about eleven gate levels.

Address decode
--------------

Fields are taken from the byte address, which is the piece address with five
zero bits appended. The map is not decoded at the admission. In every cycle
the queue turns it into one select per field bit, a mask over the piece
address bits that is registered, and an admission gathers each bit as the OR
of its address bits under that mask. The density is folded into the row
selects, ``two_ranks`` into the rank select, and ``bank_hash`` into a second
select per bank bit whose result is XORed in. The select registers load in
every cycle, reset included, so they have no reset value, and they follow a
changed map one cycle later. You must change the map only while the queue is
empty, with at least one cycle before the next admission. Every position in ``i_amap`` is a byte-address bit
number. The channel bit is not decoded because the port has already picked
the channel. ``col_low_bits`` must be at least 1, or the two halves of a
64-byte piece land in different column pairs and it can no longer go out as
one BL32 burst.

.. list-table::
   :header-rows: 1

   * - field
     - taken from
   * - ``col[9:4]``
     - ``col_low_bits`` bits from bit 5, the rest from ``col_high_pos``
   * - ``col[3:0]``
     - zero
   * - ``row``
     - 15, 16 or 17 bits from ``row_pos``, by ``density``
   * - ``bank``
     - 3 bits from ``bank_pos``, XOR ``row[2:0]`` when ``bank_hash`` is set
   * - ``rank``
     - bit ``rank_pos`` when ``NUM_RANKS`` is 2 and ``two_ranks`` is set, otherwise 0

Tables and reset
----------------

A reset clears ``o_valid``, ``o_dep``, ``o_older`` and both counts. The
entry payload has no reset, because it is read only under ``o_valid``. On a
retire, the row and the column of the retiring entry are cleared in
``o_dep`` and ``o_older``. On an admission, the new row of ``o_older`` is
the set of entries that stay valid, and the new column is cleared.

The module contains assertions for an admission into a full queue, a retire
of an empty entry, the free count against ``o_valid``, a dependency on an
invalid or younger entry, an age matrix that is not antisymmetric, and a
forwarded entry with dependency bits or a write flag.
