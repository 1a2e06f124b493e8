Datapath
========

``bsl_datapath`` moves the data of one channel. It holds the write data of
queued writes, puts it on the DFI write data bus at the PHY's write latency,
realigns read data from the PHY into 128-bit beats, keeps the in-flight read
tracker and serves forwarded reads (FWD) from the write data buffer. One
instance sits in each channel, next to the scheduler.

Structure
---------

The datapath is built from five units and a return multiplexer.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bsl_dp_wdb``
     - write data buffer: a 64-row RAM of 128 data bits and 16 strobe bits
       (sixteen 64-byte slots of four beats), slot allocation, beat
       bookkeeping, FWD reference counts and slot release
   * - ``bsl_dp_wr_align``
     - queue of decided writes, buffer reads at the right cycle, rotation
       of rows onto DFI phases and the write mask
   * - ``bsl_dp_fwd``
     - FWD command queue (4 entries), buffer reads in cycles that the write
       path leaves free, 8-beat FWD beat buffer and the ready flag
   * - ``bsl_dp_tracker``
     - in-flight read FIFO of 16 entries (port, read slot, half, length,
       MRR flag, rank)
   * - ``bsl_dp_rd_capture``
     - input register, packing of valid phases into beats, beat naming from
       the tracker head and the MRR readout

The buffer RAM goes through ``bsl_ram_1r1w`` and maps to register-file
macros. Row ``4s + b`` holds beat ``b`` of slot ``s``. The write port takes
``i_wdb_write`` every cycle. The read port is shared, and the DFI write path
always has it. FWD reads use the cycles in which no write row is read.

The return path ``o_rret`` is registered. A realigned read beat always wins,
because read data from the PHY cannot wait. A forwarded beat goes out in a
cycle with no read beat.

Interface
---------

The port list is fixed by the channel. The table gives what each group does.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``o_wdb_free_valid``, ``o_wdb_free_slot``
     - out
     - lowest free slot, registered, counting an allocation in the current
       cycle
   * - ``i_wdb_alloc``
     - in
     - takes the offered slot
   * - ``i_wdb_write``
     - in
     - writes one beat (slot, beat index, data, strobes)
   * - ``o_wslot_ready``
     - out
     - bit ``s`` is set once every beat of the piece in slot ``s`` is
       written, registered
   * - ``i_new_valid``, ``i_new_entry``
     - in
     - admitted entry; a write gives the slot's length and half, and a read
       with ``fwd`` set adds one reference to its slot
   * - ``i_dp_cmd``
     - in
     - column operation decided in the current cycle
   * - ``o_inflight_full``, ``o_inflight_empty``
     - out
     - tracker full (registered); no read and no FWD in flight
   * - ``o_wdata_empty``
     - out
     - no write data in flight, registered
   * - ``o_rank_busy``
     - out
     - per rank, a read or write data in flight, registered
   * - ``o_fwd_ready``
     - out
     - a FWD may be decided in this cycle, registered
   * - ``o_wdb_empty``
     - out
     - no slot allocated
   * - ``o_dfi_wrdata_en``, ``o_dfi_wrdata``, ``o_dfi_wrdata_mask``
     - out
     - write data per phase, registered
   * - ``i_dfi_rddata_valid``, ``i_dfi_rddata``
     - in
     - read data per phase
   * - ``o_rret``
     - out
     - one returned beat per cycle (port, read slot, beat index, data)
   * - ``o_mrr``
     - out
     - first byte of an MRR burst with its rank

Write data buffer
-----------------

A slot is offered on ``o_wdb_free_slot`` and taken with ``i_wdb_alloc``.
The write entry that the queue admits for the slot gives its beats: all four
for a 64-byte piece, beats 0 and 1 or 2 and 3 for a 32-byte piece on half 0
or 1. ``o_wslot_ready`` is set in the cycle after the last of those beats is
written and the entry is admitted, whichever comes later.

Each admitted read with ``fwd`` set adds one to its slot's reference count,
and each FWD takes one off when its last row has been read from the RAM.
The count takes the reference in the cycle after the admission, because the
admission's forward check ends late in its cycle, and a slot with a
reference pending in that cycle is not released.
A slot is released when the last column command of its write (``last`` set
on a WR or MWR) has had its last row read and the reference count is zero.
The release is placed one cycle after that last read, so the slot is
offered again no earlier than the cycle that carries the last write data
phase of the burst on the DFI.

Write timing
------------

A WR or MWR decided in cycle ``t`` at phase ``p`` appears on the DFI in
cycle ``t + 2`` at phase ``p`` (``DECISION_TO_DFI``). Its data starts at tCK
index ``4(t + 2) + p + wrdata`` and lasts 8 tCK (BL16, half ``half`` of the
slot) or 16 tCK (BL32, the whole slot). Phase ``k`` of the burst carries
bytes ``4k`` to ``4k + 3`` of the burst on ``o_dfi_wrdata[32q +: 32]`` with
``o_dfi_wrdata_en[q]`` set, where ``q`` is its DFI phase.
``o_dfi_wrdata_mask[4q +: 4]`` has a bit set for every byte whose strobe is
clear on a MWR, and is zero on a WR.

With ``lead = floor((p + wrdata) / 4)`` and ``shift = (p + wrdata) mod 4``,
the datapath reads row ``j`` of the burst in cycle ``t + lead + j``. The row
leaves the RAM a cycle later. The aligner then places its words on phases
``shift`` to 3 of the next output cycle and keeps the row for one more
cycle, whose phases 0 to ``shift - 1`` take the rest. The output registers
are loaded from the row in the RAM output and the row before it, so two
bursts that meet in one output cycle are merged phase by phase.

The decision is written straight into the write queue, which is the first
register stage, so the earliest row read is in cycle ``t + 1``. This sets
the smallest write latency.

.. list-table::
   :header-rows: 1

   * - quantity
     - value
   * - smallest ``wrdata``
     - 4 tCK
   * - largest ``wrdata``
     - 63 tCK (the field maximum)
   * - waiting writes
     - 16 entries, 9 at most in use at 63 tCK with BL16 writes every 8 tCK

A write counts as in flight from the cycle after its decision up to the
cycle before the one that carries its last data phase, which is cycle
``t + 2 + floor((p + wrdata + N - 1) / 4)`` with ``N`` of 8 (BL16) or 16
(BL32). The datapath keeps one down-counter per rank for this, loaded at each
decision with ``1 + floor((p + wrdata + N - 1) / 4)`` unless it holds more.
``o_wdata_empty`` is set while every counter is zero, so it rises in the
cycle that carries the last data phase, and no write data phase follows
while it stays set. The PHY window drain reads the flag. The write data buffer cannot
serve for this, because it also holds the data of writes that are still
queued.

Bursts may follow each other at tCCD, including BL16 after BL32 and any
change of phase. The scheduler must never place two write bursts on the same
tCK or on the read port at once. Both are checked by assertions.

Read capture
------------

``i_dfi_rddata_valid`` and ``i_dfi_rddata`` are registered first. In the
next cycle the valid phases are packed in order and appended to up to three
words held from earlier cycles. Four words make a beat. Every burst is 8 or
16 phases long and its phases are consecutive, so a beat never spans two
bursts, and a gap between bursts of any length and at any phase is allowed.
The exact read latency is never used, so ``rddata`` may take any value.

A beat is named from the head of the tracker. A BL32 read returns beats 0
to 3 and a BL16 read on half ``h`` returns beats ``2h`` and ``2h + 1``.
The beat reaches ``o_rret`` two cycles after the cycle that carries its last
phase. Beats of one burst come out on consecutive cycles.

An MRR burst returns nothing on ``o_rret``. Its first byte (bits 7 to 0 of
DFI phase word 0) goes to ``o_mrr`` with the rank, one cycle after the first
beat is packed.

In-flight tracker
-----------------

A RD or MRR takes an entry in the cycle it is decided and frees it in the
cycle its last beat is packed. The tracker holds 16 entries in issue order.
``o_inflight_full`` is registered and is set when the count after the
current cycle's decision and release is 16, so the scheduler reads a flag
that already includes its own decision. ``o_inflight_empty`` is set when the
tracker is empty and no FWD beat is reserved.

The tracker also counts its entries per rank. ``o_rank_busy[r]`` is set in
the cycles in which rank ``r`` has an entry in the tracker or a write whose
data is in flight (see write timing), so for reads it has the timing of
``o_inflight_empty``. The power unit of the channel times each rank's
idleness from it.

Forwarding
----------

A FWD decided in cycle ``t`` is queued in that cycle and reads its rows
(two or four) in the following cycles whenever the DFI write path leaves the
read port free. Each row goes into the FWD beat buffer and leaves on
``o_rret`` in a cycle with no read beat. The first beat can reach
``o_rret`` four cycles after the decision.

The ready rule is as follows. A FWD reserves its beats (2 for BL16, 4 for
BL32) in the cycle it is decided and gives one back as each beat goes out on
``o_rret``. ``o_fwd_ready`` is registered, and is set in a cycle when at
most 4 of the 8 buffer beats are reserved after the previous cycle's
decisions and returns. A FWD decided while it is set always finds room, so
no FWD row is read into a full buffer and neither the write path nor read
data ever waits for a forward.

Because read data has priority on ``o_rret``, the scheduler must leave a
return cycle for every forwarded beat. It does so by holding RD and MRR
decisions after a FWD until the return path has a free cycle for each of
its beats (see the scheduler's forward return cycles). If reads were decided
back to back without that hold, FWD beats would wait in the buffer until the
reads paused, and their slots would stay allocated meanwhile.

Reset
-----

Every control register is reset by ``i_rst_n``. In reset and in the first
cycle after it, ``o_wdb_free_valid`` and ``o_fwd_ready`` are low,
``o_inflight_full`` is high, every empty flag is high and ``o_rank_busy`` is
low, so the datapath accepts no slot, read or forward. The data outputs carry no enable
or valid. From the second cycle the flags follow the rules above. The
buffer contents are not cleared.

Assertions
----------

Each module carries its own concurrent assertions.

.. list-table::
   :header-rows: 1

   * - module
     - property
   * - ``bsl_dp_wdb``
     - allocation only of the offered slot; beats only into an allocated
       slot; rows read only from a ready slot; a reference only on a live
       slot; no reference count overflow; a FWD completion only on a
       referenced slot; no slot freed with references pending
   * - ``bsl_dp_wr_align``
     - ``wrdata`` at least 4 tCK at every write decision; no write queue
       overflow; the head row never read late; no two bursts on the read
       port; no phase driven by two bursts; a WR row has every strobe set
   * - ``bsl_dp_fwd``
     - FWD decided only while ready; reservation within the buffer; no
       command queue or beat buffer overflow; buffered beats covered by the
       reservation
   * - ``bsl_dp_tracker``
     - no push when full, no pop when empty; the per-rank counts add up to
       the tracker count
   * - ``bsl_dp_rd_capture``
     - read data never arrives with the tracker empty; no gap inside a beat
   * - ``bsl_datapath``
     - no two beats for ``o_rret`` in one cycle; no read-port collision;
       RD or MRR only while not full; column commands only on ready slots;
       MRR rank within the build; no write data phase in the cycle after
       one with ``o_wdata_empty`` set

Known limits
------------

* A FWD beat waits while read data returns in every cycle, and a FWD row
  waits while write data uses every read-port cycle. Both complete in the
  first free cycle.
* The FWD ready rule reserves room for a BL32 FWD even when the next FWD is
  BL16.
