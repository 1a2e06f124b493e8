AXI port
========

``bsl_axi_port`` is the AXI4 slave of one controller port. It checks each
burst, cuts it into 32- and 64-byte pieces, presents one head piece per
channel to that channel's arbiter, holds write data until a piece is taken,
and keeps a read buffer per channel from which it returns R beats in request
order. Port 0 is built with ``AUDIO`` set and adds the acceptance rules of
the real-time port.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - meaning
   * - ``NUM_CHANNELS``
     - 1 or 2, as in ``bsl_top``
   * - ``NUM_RANKS``
     - 1 or 2, as in ``bsl_top``, for ``o_audio_banks``
   * - ``PORT_ID``
     - port number carried in every piece and matched in read returns
   * - ``AUDIO``
     - set on the real-time port only

Structure
---------

The port is split into these modules, all under ``rtl/frontend``.

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``bsl_axi_addr``
     - two-entry skid for AR or AW, then a register with the checked burst
       (response, piece count, channels touched)
   * - ``bsl_axi_split``
     - walks a checked burst and makes one piece per cycle
   * - ``bsl_axi_rdata``
     - read buffer RAMs, slot rings, return tracking, the R beat walk and
       the R output FIFO
   * - ``bsl_axi_wdata``
     - W acceptance, the write buffer RAM, complete-piece FIFO, the write
       stream to the channel and the B FIFO
   * - ``bsl_axi_stat``
     - the latency stamps, byte counts and ``o_stat`` of completed bursts,
       and the error events of refused bursts
   * - ``bsl_axi_audio_banks``
     - the banks of accepted audio that the arbiter has not yet taken
   * - ``bsl_axi_fifo``
     - small FIFO in flops used by the others
   * - ``bsl_axi_port``
     - the two address stages and splitters, the read piece FIFOs, the head
       register of each channel and the real-time acceptance logic

A read burst goes AR skid, checked register, read splitter. Each piece then
takes a read buffer slot, enters the read piece FIFO of its channel (four
entries) and from there the channel's head register. A write burst goes AW
skid, checked register, write splitter, where each piece takes a write buffer
slot and waits in a plan FIFO (four entries) for its W beats. A piece whose
data is complete enters the complete-piece FIFO, in AW order, and from there
the head register of its channel.

Pieces
------

The port walks a burst in beat order and cuts it into runs of beats. A run
ends at a 64-byte boundary, at the wrap point of a WRAP burst and after every
beat of a FIXED write. Each run becomes pieces by these rules:

* A run that covers an aligned 64-byte block completely becomes one 64-byte
  piece.
* A run of an INCR read that touches both halves of its block becomes one
  64-byte piece, even when it starts or ends inside the block.
* Any other run becomes one 32-byte piece for each 32-byte half that it
  touches, lower half first.
* A FIXED read is one 32-byte piece, the half that holds its address. Its
  row is read once and returned on every beat.

So a FIXED write gives one 32-byte piece per beat, and a WRAP burst starts
with the piece that holds its start address. A WRAP burst that starts inside
a block, for example 8 beats of 16 bytes at ``0x30``, gives the pieces
``0x20``, ``0x40`` and then ``0x00`` and ``0x20`` again, because the block at
``0x00`` is covered in two runs. An unaligned INCR write start is placed in
the piece of its first byte, and that piece is never a 64-byte piece.

A read burst therefore never has more pieces than the 64-byte blocks it
touches, which is at most 64 for an INCR burst and 1 for a FIXED burst. The
extra bytes that a 64-byte read piece fetches are dropped by the R walk.

Every piece carries:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``addr``
     - byte address of the piece divided by 32 (even for a 64-byte piece)
   * - ``len64``
     - set for a 64-byte piece
   * - ``rslot``
     - read buffer slot (reads), 0 for writes
   * - ``half_full``
     - writes only: bit ``h`` set when all 32 strobes of half ``h`` are set
       and the piece covers that half
   * - ``audio``, ``port``
     - ``AUDIO`` and ``PORT_ID``

The channel of a piece is ``addr[chan_pos]`` of its byte address when
``NUM_CHANNELS`` is 2 and ``two_channels`` is set, and 0 otherwise. The
channel bit must be at byte address bit 6 or above, so that no piece spans
two channels.

Reads
-----

Each read piece takes the next slot of the read buffer of its channel, in
request order, and a slot is freed when the last R beat of its piece has
been read out. The channel returns beats on ``i_rret``. The port takes the
beats whose ``port`` equals ``PORT_ID`` and writes beat ``b`` to row ``b``
of slot ``rslot``. A 32-byte piece receives only the two beats of its half.

R beats leave in the order in which pieces were made, across both channels.
Every R beat carries the 128-bit row that holds the beat's address, so a
narrow read returns the whole row and several narrow beats can return the
same row. An R beat is issued once its own row has arrived, and the last
beat of a piece also waits for every row of the piece. The port returns one
R beat per cycle with no gap between pieces or bursts while data is there
and RREADY is high.

.. list-table::
   :header-rows: 1

   * - read buffer
     - best-effort port
     - real-time port
   * - slots of 64 bytes per channel
     - 16
     - 64
   * - rows of 128 bits per channel
     - 64
     - 256
   * - storage
     - RAM wrapper
     - RAM wrapper

Writes
------

W beats are accepted one per cycle, with no gap between bursts, while the
plan FIFO holds the piece that the next beat belongs to. W beats may arrive
before their AW. Strobes outside the byte lanes of a beat are cleared, and
narrow beats that fall in one row are merged before the row is written.
Bytes that no beat strobed carry strobe 0, including the rows of a 32-byte
piece that its beats do not reach.

A write piece is presented only when all of its data is in the write buffer.
After a take in cycle ``t`` the port drives the piece's rows on ``o_wbeat``
in cycles ``t+1`` to ``t+N`` (N is 4 or 2). Only one write head is presented
at a time, and the next one may appear in the cycle of the last beat of the
running stream. The write buffer slot is freed when its last row has been
read.

B responses leave in AW order. A burst's B is valid from the cycle after
the last beat of its last piece has been driven.

.. list-table::
   :header-rows: 1

   * - write buffer
     - value
   * - slots of 64 bytes
     - 16, allocated from a free list
   * - row
     - 128 data bits and 16 strobe bits
   * - storage
     - one 64 x 144 RAM through the RAM wrapper

The real-time port uses the same write buffer. Its 9,216 bits go through the
RAM wrapper like those of the best-effort ports, so every port has the same
layout.

Heads
-----

Each channel has one head register. When it is empty or taken, it loads the
read piece FIFO head of the channel or the next complete write piece, if that
write is for this channel and may be presented. When both wait, reads and
writes alternate. Reads and writes of one port have no ordering between
them, which AXI allows. Writes keep AW order, and reads keep AR order on
each channel.

Real-time port
--------------

The real-time port accepts a read burst into its splitter only when all of
these hold:

* the read splitter is idle,
* for every channel that the burst touches, the slots in use plus the
  burst's piece count (at most 64) fit in the 64 slots,
* ``o_audio_pending`` of every channel that the burst touches was set in the
  previous cycle,
* for every channel that the burst touches, the queue test passes for the
  burst's piece count ``n``.

The queue test for channel ``c`` passes when ``unseen + n <= i_rt_space[c]``,
or when ``unseen`` is 0 and ``i_rt_space[c]`` is at least the smaller of
``n`` and 4. ``unseen`` counts the audio pieces of channel ``c`` that have
been made (reads) or released (writes) and not yet taken, plus the takes of
the last two cycles, because ``i_rt_space`` shows a take two cycles later.
``n`` is the piece count of the whole burst, so a burst that touches both
channels is tested on each with its full count.

Because no read burst has more than 64 pieces, the slot test always covers
the whole burst. Read buffer space for every piece is free at acceptance and
only the splitter takes slots, so every piece of an accepted burst gets its
slot at once. Its pieces therefore enter the queue even while the master holds
RREADY low, and ``o_audio_pending`` falls as soon as they are taken, so
best-effort ports on the channel are never blocked by a stalled audio
master. A burst that waits for read buffer space does not raise
``o_audio_pending``.

Write pieces of the real-time port are released one at a time, once their
data is in, when ``o_audio_pending`` of their channel was set in the previous
cycle and the queue test passes for one piece. Because only one write
streams at a time, a whole-burst test would gain nothing for writes, and a
burst larger than the write buffer could never be tested whole. A release
never happens in the cycle of a read acceptance or while the read splitter
is busy, so the counts that both tests use are exact.

``o_audio_pending[c]`` is set while any of these holds:

* an audio piece of channel ``c`` has been made or released and not taken,
* the read splitter is working on a burst that touches channel ``c``,
* a checked read burst that touches channel ``c`` waits with the slot test
  passed,
* a complete write piece for channel ``c`` waits for its release.

The waiting terms stop best-effort takes at least one cycle before the test,
so every best-effort take is seen in ``i_rt_space`` when the test reads it.
``o_audio_wake[c]`` is AR or AW
valid on the port with an address in channel ``c``.

``o_audio_banks[c][r][b]`` is set while the port holds audio for bank ``b``
of rank ``r`` on channel ``c`` that the arbiter has not taken, from the
cycle after the address handshake, and for two cycles after the take,
until the entry can be seen in the queue. It is decoded with the address
map as the queue decodes it. A burst that has not yet been cut into pieces
marks every bank between its first and last byte (the whole wrap container
for WRAP), and every bank when those bytes differ above the bank field or,
with ``bank_hash``, in the hashed row bits. It marks them on every channel
and rank that those bytes reach. The pieces in
the read piece FIFOs, the plan and complete-piece FIFOs and the head
registers mark their own banks. Every mark is in a register, so the
scheduler and the refresh unit can use it in the same cycle.

``i_hold_accept`` holds AWREADY and ARREADY low. It is set on the real-time
port only, while a switch payment refresh waits on audio that the port has
accepted (Operating-point switch).

Errors
------

A burst with an error makes no piece. A read gets ``len + 1`` R beats with
the error response and zero data, and a write gets one B after its W beats,
in AW order with the other writes.

``i_fail`` reports a fatal error. The top drives it from the initialization
unit's failure flag (initialization timeout, training failure, PHY error) and
from the switch unit's timeout event, which is a single-cycle pulse, so the
port keeps its own copy. The port enters its failed state in the cycle after
it first sees ``i_fail`` high and leaves it only with ``i_rst_n``. A burst
whose AR or AW handshake comes in a cycle with ``i_fail`` high or in the
failed state is refused with SLVERR at the check, like any other refused
burst.

In the failed state the port completes every burst that it holds without the
channel:

* Every head is dropped and ``o_piece_valid`` stays low, so the channel takes
  no further piece. A write stream that started before stays on ``o_wbeat``
  until its last row, because the channel expects the whole piece.
* Read pieces still leave the splitter and take a read buffer slot in order,
  but they skip the piece FIFOs, which are emptied. The R walk treats every
  row as returned and issues every beat with SLVERR and zero data, one beat
  a cycle, and frees each slot at the end of its piece as usual.
* ``i_rret`` is ignored, so a beat that the channel returns late writes
  neither the read buffer nor its row flags.
* W beats are taken and complete their pieces as usual. Each complete piece
  is dropped from the complete-piece FIFO at one a cycle (the piece in a head
  register first), which frees its write buffer slot and, for the last piece
  of a burst, marks the burst done.
* An R beat or a B that leaves the output in the failed state carries SLVERR,
  except one that was shown before and is still waiting for its ready, which
  stays as it was.
* On the real-time port, read bursts pass the acceptance tests, no write
  piece is released, and ``o_audio_pending`` and ``o_audio_wake`` are low.

Pieces of one burst can therefore be split between the channel and the
drop, and a burst can get OKAY beats for the rows shown before the failure
and SLVERR beats after them. Every burst gets exactly its ``len + 1`` R beats
or its one B, in order. A burst refused at its handshake raises an error
event, and one answered with SLVERR by the failed state raises none.

.. list-table::
   :header-rows: 1

   * - condition, in priority order
     - response
   * - ``i_fail`` set at the address handshake, or the port failed
     - SLVERR
   * - start address at or above the capacity of the address map
     - DECERR
   * - size larger than 16 bytes, burst type ``2'b11``, WRAP with a length
       other than 2, 4, 8 or 16, INCR crossing a 4 KB boundary
     - SLVERR
   * - exclusive access (``lock``)
     - treated as a normal access, OKAY

A WRAP burst with an unaligned address is served as if its address were
aligned to the transfer size.

Limits and latency
------------------

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - write bursts from the write splitter to B
     - 16, and up to three more wait at the address stage (two in the AW
       skid, one in the checked register)
   * - read bursts from AR handshake to the last R beat
     - 32 (AR ready stays low while 32 are in flight)
   * - read pieces in flight per channel
     - 16 (best effort) or 64 (real time), one per slot
   * - read bursts with an error, waiting for their R beats
     - 4
   * - AR handshake to first head valid, best-effort port
     - 5 cycles
   * - AR handshake to first head valid, real-time port
     - 6 cycles, or 5 when ``o_audio_pending`` is already set
   * - last W beat of a piece to its head valid
     - 2 cycles
   * - last needed ``i_rret`` beat to R valid
     - 3 cycles
   * - last write beat on ``o_wbeat`` to B valid
     - 1 cycle

Statistics and error events
---------------------------

``o_stat`` reports each completed burst in the cycle of its completing
handshake. Every burst, refused or not, is stamped at its address handshake
with a free-running cycle count. The stamps are kept in request order, 32 per
direction, and reads and writes complete in request order, so the oldest
stamp belongs to the burst that completes.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``rd_done``
     - set in the cycle of the R handshake with ``RLAST``
   * - ``rd_latency``
     - cycles from the AR handshake to that R handshake
   * - ``rd_bytes``
     - ``(len + 1) << size`` of the burst
   * - ``wr_done``
     - set in the cycle of the B handshake
   * - ``wr_latency``
     - cycles from the AW handshake to the B handshake
   * - ``wr_bytes``
     - ``(len + 1) << size`` of the burst

A latency of 65,535 cycles or more reads 65,535, and a byte count above
8,191 (only possible for the refused sizes above 16 bytes) reads 8,191. Each
stamp counts the wraps of the 16-bit cycle counter that it has seen, up to
two, which is how saturation is exact without a wider stamp.

``o_err_decerr`` and ``o_err_slverr`` pulse for one cycle, one cycle after a
refused burst leaves the checked register, with ``port`` set to
``PORT_ID``, ``addr`` to the burst address (aligned to the transfer size for
a WRAP burst) and ``info`` to its AXI ID. A read and a write are never
refused in the same cycle: a refused read waits one cycle when a refused
write is taken, so every refused burst gives exactly one event.

Reset
-----

Every ready is low while ``i_rst_n`` is low and up to the first rising edge
of ``i_clk`` that samples it high, and AW and AR ready are high from that
edge unless a limit above holds them. Reset clears every FIFO, slot ring, head, stamp and counter, and the port
forgets every burst in flight.
