Ordering models
===============

The ordering rules of the queue are model-checked with Rumur. There are two
models in ``model/``. One follows the
messages of a request from its port to the DRAM and back. The other follows
the queue pipeline cycle by cycle, with every table that the RTL keeps. You
run both, and every rejected rule, with ``make model``, which calls
``model/run.sh``. The generated C is compiled with ``-O2 -mcx16``, and each
run is stopped after five minutes.

Both models use one 64-byte block of two 32-byte halves, which is the
smallest size at which a 32-byte piece, a 64-byte piece and two pieces of
different halves collide. Written values cycle through 1 to ``NUM_VALUES``,
and 0 is the initial content. Every field of an empty entry, slot or
mailbox is undefined, so that states that differ only in stale data are
counted once.

Pipeline model
--------------

``queue_pipeline.m`` has one rule per controller cycle. In a cycle it issues
at most one column command or FWD, chosen freely among the entries with no
dependency bit set, and admits at most one new piece. All tables are
written at the end of the cycle, as the RTL does.

The state holds the entries with their halves, ``half_full`` flags, pending
halves and forward flag, the dependency and age matrices, the write data
slots with their forward counts, the DRAM contents and the newest value of
each half in admission order. A read records that newest value when it is
admitted, and its column command or FWD must return it. A 64-byte write
with both halves full goes out as one command. Any other write sends one
command per half, in either order, and retires on the last. A slot is freed
once its write has retired and no forward from it is left.

These stalls are modelled and no others: a full queue, and a write that
finds no free slot. The model checks that every read returns the newest
write, that dependencies point only at valid older entries, that the age
matrix is antisymmetric, that a forwarded read has no dependency, that no
slot is lost or shared, and that the oldest entry never has a dependency,
which together with the age order means that every entry can retire.

The model runs in two sizes.

.. list-table::
   :header-rows: 1

   * - run
     - entries
     - slots
     - values
     - request kinds
     - states
   * - ``pipeline``
     - 3
     - 3
     - 3
     - ten of eleven (the mirror of the 64-byte write with only its low half
       full is left out)
     - about 2.0 million
   * - ``pipeline_r3``
     - 4
     - 4
     - 2
     - low read, 64-byte read, full low write, full high write, bounded
       at nine cycles
     - about 0.9 million

The four-entry run exists for the R3 sequence of the design review, which
needs four entries. It is bounded because the full four-entry space did not
finish in five minutes. A cover property checks that it reaches the R3
state.

Message model
-------------

``ordering_messages.m`` has an audio port and a best-effort port on one
channel, two requests per port, a three-entry queue with one entry reserved
for audio, two write data slots and the read return path. Every link is a
one-message mailbox. A message that arrives in a state that does not expect
it is an error: write data for a slot that was not allocated, read data for
a read buffer slot that is not waiting, and data sent from a write data
slot that is not filled.

The arbiter takes the audio head first and holds best-effort pieces while an
audio piece waits. The queue uses the same compare as the pipeline model.
The scheduler keeps the audio rule (while an audio entry is queued, only
entries that it depends on, directly or through one more entry, may issue
besides it), the read/write groups with their watermarks counted over
entries without dependency bits, and the audio priority of the dependency
chain. The audio port keeps one request open at a time, and the ports
return read data in allocation order and write responses once the write is
queued. When every request has completed the model starts again, so a state
from which no rule can fire is a deadlock. The model checks read data at
the port, that no best-effort request accepted after an open audio request
issues before it, and deadlock. It has about 1.5 million states.

The message model leaves out timing, refresh, ranks and banks (all
requests go to one bank), the in-flight read limit and the split of a burst
into pieces.

Rejected rules
--------------

Every shipped rule must pass in both models. Each rejected rule below is
kept as a constant in its model, and ``model/run.sh`` checks that it still
fails. The checker runs on several threads, so the counterexample that it
prints can differ from run to run. The table gives the one that each
directed test reproduces.

.. list-table::
   :header-rows: 1

   * - rejected rule
     - counterexample
     - test
   * - a new entry depends only on the newest overlapping entry
       (``NEWEST_ONLY``)
     - a 64-byte read, a low read, then a low write: the write waits only
       for the low read, passes the 64-byte read and corrupts its data
     - ``cmd_queue_war``, ``cmd_queue_r3``
   * - a dependency clears on the first column command of a split write
       (``CLEAR_ON_FIRST``)
     - a high read behind a 64-byte write with a masked high half issues
       after the low command and before the high one, and reads stale data
     - ``cmd_queue_split_write``
   * - a read forwards from a write whatever its strobes
       (``FWD_ANY_STROBES``)
     - a low read forwards from a masked low write and returns bytes that
       no strobe wrote
     - ``cmd_queue_forward``, ``cmd_queue_split_write``
   * - an admission compares against the entry retiring in its cycle
       (``DEP_ON_RETIRING``)
     - a write admitted while an overlapping read retires keeps a
       dependency on a freed entry and never issues
     - ``cmd_queue_same_cycle``
   * - the arbiter takes best-effort pieces while an audio piece waits
       (``NO_AUDIO_HOLD``)
     - a best-effort read accepted after an audio write enters the queue
       first and issues before it
     - ``qos_arb_audio_large``, ``cmd_queue_audio_masked``
   * - a queued audio read ends a write group, and the audio chain keeps to
       its group (``PLAN_AUDIO_GROUPS``)
     - an audio read behind a best-effort masked write in a read group: the
       write cannot issue and the group cannot change
     - ``top_r1_audio_masked_small``, ``cmd_queue_audio_masked``
   * - groups change only at the watermarks, counted over all entries
       (``WATERMARK_ONLY``)
     - one write below the high watermark in a read group never issues
     - ``sched_r2_read``, ``sched_r2_write``

Decisions
---------

The models fix these rules, which the specification also states:

* The entry retiring in a cycle is left out of the whole admission compare,
  for forwarding as well as dependencies. Every entry older than it that
  overlaps it has already retired, so nothing is lost, and a read admitted
  then goes to the DRAM after the retiring write's command.
* The lowest free entry is taken among the entries free at the start of the
  cycle, so the retiring entry is not reused in its own cycle.
* A forwarded read can issue after its write has retired, so
  ``i_wslot_ready`` stays set until the slot is freed. A slot that stopped
  being ready when its write was sent would deadlock the read.
* A read whose newest overlapping entry is a read is not forwarded, even
  when a forwardable write lies behind it. It depends on that write instead.
* An audio read ends a write group only when it can issue. A queued audio
  read that waits for a write does not, and that write issues in either
  group with audio priority.
* Dependencies clear when the column command is decided, not when its data
  moves, which is correct only because commands reach the DRAM in decision
  order.
