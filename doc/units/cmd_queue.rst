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

Verification
------------

The testbench drives the queue with a two-rank and a one-rank instance side
by side and checks both against a reference that it keeps from the rules
above, not from the RTL. Every admission is checked for its index, decode,
``fwd``, ``wslot`` and the copied fields, ``urgent`` among them, and every
cycle for the valid, dependency and age
tables and both counts. Every test starts with a reset under random inputs
and an admission in the first cycle after it. You run a test with
``+test=<name>``, and the random tests also take ``+seed``, ``+cycles`` and
``+reset_at``.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - ``cmd_queue_random_1`` to ``_3``
     - 20,000 cycles of random admissions and retires over three 64-byte
       blocks and random addresses, with a new random map every 2,000
       cycles and a reset in mid-traffic
   * - ``cmd_queue_r3``
     - the R3 sequence of the design review, with Wb retiring first
   * - ``cmd_queue_war``
     - a write behind two overlapping reads waits for both
   * - ``cmd_queue_split_write``
     - a read behind a masked 64-byte write, a forward from its full half,
       and a forward that outlives its write
   * - ``cmd_queue_forward``
     - forward from a full write, no forward behind a newer read or from a
       masked write, write after read and write after write
   * - ``cmd_queue_audio_masked``
     - an audio read and a best-effort masked write to one block, in both
       orders
   * - ``cmd_queue_same_cycle``
     - admissions in the cycle in which an overlapping write or read retires
   * - ``cmd_queue_full``
     - a full queue, a retire, and admission into the lowest free entry
       while another entry retires
   * - ``cmd_queue_decode``
     - 1,440 admissions over each density, with and without hashing, on
       the four default maps and eight random maps

The counterexamples of the ordering models map to these tests as the
ordering model page lists. The random tests reach about 8,900 admissions,
850 forwards and 3,900 admissions in a retire cycle per seed.

Results
-------

The queue alone was synthesized for the large build at the ASAP7 slow
corner and 320 MHz, with a fifth of the period (625 ps) kept outside the
block on every input and output.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells
     - 3,289
   * - registers
     - 705
   * - worst setup slack
     - +154 ps, from ``i_retire_idx`` through the forward check to
       ``o_new_entry.wslot``

``i_retire_idx`` comes from the scheduler's pick. In the whole channel
the forward check ends at registers: the write data buffer counts the
reference one cycle after the admission, and the scheduler's landing hold
does not read ``fwd``. That run predates the registered address map
selects.
