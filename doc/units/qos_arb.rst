Admission arbiter
=================

``bsl_qos_arb`` decides, once per controller cycle and per channel, which port
head piece enters the command queue. There is one instance per channel. It
takes at most one piece per cycle with ``o_piece_take``, in the same cycle as
the head is presented, and admits it to the queue in the next cycle on
``o_admit_valid`` and ``o_admit``. Reads can be taken in every cycle. A write
also moves its data from the port into the write data buffer, so the channel
takes no other write until that stream has nearly finished.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_cfg``
     - in
     - ``rt_reserved``, ``qos_weight`` and ``starve_limit`` are used
   * - ``i_hold_admit``
     - in
     - nothing is taken while it is set
   * - ``i_hold_best_effort``
     - in
     - no best-effort head is taken while it is set
   * - ``i_piece_valid``, ``i_piece``
     - in
     - head piece of each port for this channel, port 0 is the audio port
   * - ``o_piece_take``
     - out
     - one-hot or zero, the head taken this cycle
   * - ``i_wbeat_valid``, ``i_wbeat``
     - in
     - write beats that each port drives after its write was taken
   * - ``i_audio_pending``
     - in
     - the audio port holds accepted audio pieces for this channel that are not yet taken
   * - ``o_rt_space``
     - out
     - queue entries that the audio port may still count on, registered
   * - ``i_q_free_count``
     - in
     - free queue entries, registered by the queue, without the admission of the current cycle
   * - ``i_q_audio_count``
     - in
     - not used
   * - ``o_admit_valid``, ``o_admit``
     - out
     - the piece taken in the previous cycle, with its write data slot and
       ``urgent`` set when its port was urgent at the take
   * - ``i_wdb_free_valid``, ``i_wdb_free_slot``
     - in
     - a free slot of the write data buffer
   * - ``o_wdb_alloc``
     - out
     - pulses in the cycle in which a write is taken, the slot is ``i_wdb_free_slot``
   * - ``o_wdb_write``
     - out
     - write beats into the buffer, one cycle after the port drove them

Selection
---------

The audio port has strict priority. Its head is taken whenever the queue has
at least one free entry, admission is not held, and, for a write, the write
path is open. While ``i_audio_pending`` is set no best-effort head is taken,
even when the audio head itself cannot go yet, so a best-effort piece never
enters the queue ahead of audio that has already arrived.

A best-effort head is taken only while the free entries, less the admission
in flight, exceed ``rt_reserved``. Among the best-effort heads that can go,
urgent ones are served first. Within each class the choice rotates from the
port whose turn it is, so the pick is a fixed priority encoder over a request
vector masked by registered turn bits. You set the share of each best-effort
port with ``qos_weight``: a port with weight ``w`` receives up to ``w``
consecutive grants in its turn before the turn moves to the next port. A
weight of 0 acts as 1. If the port whose turn it is has no head that can go,
the next port in rotation is served and its turn starts there, so no grant
is wasted.

Every best-effort port has a starvation timer that counts the cycles in which
its head waits. When it has waited ``starve_limit`` cycles, the port becomes
urgent from the next cycle until its head is taken. The urgency and the turn
are registered, so the pick never waits for the timers.

A piece taken from an urgent port carries ``urgent`` into the queue entry.
The scheduler gives such an entry the aged class from the cycle it is
admitted, so the urgency that got the piece into the queue also gets it out.
Audio pieces never carry ``urgent``.

With ``starve_limit`` of at least 16, a best-effort head is taken within
``starve_limit + 4 * B + 1`` open cycles, where ``B`` is the number of
best-effort ports (13 extra cycles in the large build, 5 in the small one).
An open cycle for a head is one in which admission is not held, no audio is
pending, the reserve allows a best-effort piece and, for a write, a write data
slot is free. The extra cycles cover the other urgent ports ahead of it in
the rotation and a write stream of four beats for each of them.

Write streams
-------------

A write is taken only while ``i_wdb_free_valid`` is set and no stream is in
progress, or the stream in progress is in its last beat. ``o_wdb_alloc``
pulses in the take cycle and the slot goes with the admission in
``o_admit.wslot``. The port drives its beats in the following cycles, and the
arbiter copies each one to ``o_wdb_write`` in the next cycle with the slot and
the beat index. A 64-byte write has beats 0 to 3. A 32-byte write has beats 0
and 1, or 2 and 3 when its address is odd in 32-byte units. Because a new
write can be taken in the cycle of the last beat of the previous one, a
channel can move a beat in every cycle, and beats of two writes never share a
cycle on ``o_wdb_write``.

Queue space
-----------

``o_rt_space`` is registered. It is the free count less the admission in
flight and less the piece taken in the same cycle, so in the next cycle it
never exceeds the entries that are really free. Entries retired in that cycle
appear one cycle later. After reset it is ``QUEUE_DEPTH``.

Reset
-----

While ``i_rst_n`` is low nothing is taken, even from heads that a port still
presents. The first cycle after reset can take a head.
