Top-level test plan
===================

The top-level testbench drives ``bsl_top`` through its AXI, APB and PHY
ports and judges every response against one transaction-level reference
model written from the interface specification. No expected value comes
from the design. The same testbench builds for the small and the large
build, and it runs in the simulator and in the coverage simulator.

Power-up sequencing and refresh are not built yet. The device models
therefore start initialized and idle, with refresh accounting off, and
every measurement line printed by a test says so.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - part
     - file
     - job
   * - harness
     - ``dv/tb/tb_top.sv``
     - ``bsl_top`` with the parameters ``NUM_CHANNELS``, ``NUM_RANKS`` and
       ``NUM_PORTS``, the clock-generator model, a 24.576 MHz reference
       clock, separate controller and reference resets, one PHY and device
       model per channel, one AXI master per port, the APB driver, a cycle
       count and per-channel data-bus phase counts
   * - environment
     - ``dv/tb/bsl_top_env.svh``
     - reset sequencing, address helpers for the default address map,
       bounded waits, utilization windows, measurement lines and the final
       verdict
   * - spacing monitor
     - ``dv/tb/bsl_spacing_monitor.svh``
     - the smallest distance in tCK seen between the two commands of each
       main-path constraint, less 8 tCK after a BL32 first command, and the
       raw distance of each pair of column commands by burst length
   * - AXI master
     - ``dv/agents/bsl_axi_master.svh``
     - INCR, WRAP and FIXED bursts of any legal size, length and alignment,
       strobe patterns, several IDs, outstanding limits, random valid gaps
       and random R and B backpressure. It checks the slave side: B and R
       held with a stable payload until accepted, RLAST on the last beat
       only, no response without a request, no B before the last W beat,
       every ready low during a controller reset, and R and B in request
       order per port
   * - audio DMA
     - ``dv/agents/bsl_audio_dma.svh``
     - playback reads and capture writes on port 0 at a programmed rate
       through a 10 us FIFO each way, with underrun and overflow detection
       and the worst read latency
   * - APB driver
     - ``dv/agents/bsl_apb_driver.svh``
     - APB4 reads and writes with a PREADY timeout
   * - reference model
     - ``dv/ref/bsl_ref_model.sv``
     - expected responses, per-ID order, read data and the audio latency
       bound

Running the tests
-----------------

Every test is one line of ``dv/lists/top.list`` and runs with ``make test``.
The list name selects the test through ``+TEST``, with the build as its
suffix (``top_smoke_small`` runs the smoke test on the small build). You can
run a single test by passing the list line's file list, top module
(``tb_top``), seed and plusargs to the simulator. ``+CYCLES=N`` changes the
length of a measurement, and ``+MAX_CYCLES=N`` moves the harness watchdog
(400,000 cycles by default). A test prints its progress, its measurements
and the reference model's counts, and ends with ``PASS`` and its name.

The random-start test carries ``+random_state=bsl_top`` in its list line,
so the test runner starts ``bsl_top`` from random register contents. The harness holds both resets from time
zero and reads no design state before the resets end, so it works from any
start.

Reference model
---------------

The model keeps every write as a record of its bytes per 16-byte row, with
the cycle of its AW handshake and of its B. A read may return, for each
byte, the value of any write that it cannot be proved to follow. A write
``W2`` hides an older write ``W`` from a read accepted at cycle ``t`` when
``W2`` got its B before ``t`` and either its AW came after the B of ``W``
or both come from one port and ``W2`` came later. A byte that no write
reached before the read is free, since the DRAM content at start is not
specified. This is exactly the freedom that the interface specification
gives under "Requests that meet", so the model accepts every legal order and
no other, byte by byte. It does not check that the bytes of one piece come
from one write, so a torn piece whose every byte is some legal value passes.
Beats of one FIXED burst are separate pieces and are kept apart.

A controller reset ends every outstanding transaction. Writes that were
outstanding may or may not have reached the DRAM, and so may writes that
had their B but could still wait in a queue. Their bytes stay possible
values but hide no older write, and a byte left with no sure write is free.
A test that needs data to survive a reset waits until the command bus has
been idle for 64 cycles and then marks every completed write as reached.

The expected response follows the interface specification's response
table: SLVERR for a reserved burst type, a WRAP length other than 2, 4, 8
or 16, or an INCR burst crossing 4 KB, otherwise DECERR when the burst's
address range reaches the capacity of the default address map (1 GB on the
small build, 4 GB on the large one). Every R beat of a read carries the
expected response, and the data of an OKAY read is checked for all 16 bytes
of each beat, because the port returns the whole row.

Audio reads (port 0) have their latency taken from the AR handshake to the
last R beat. A test that enables the bound fails any read over 150 cycles.

Tests
-----

Every test runs on both builds, with the seed given in the list, except
where the table says otherwise. A review id refers to a finding of the
design review.

.. list-table::
   :header-rows: 1
   :widths: 18 42 28 12

   * - test
     - what it checks
     - cover points
     - review
   * - ``top_smoke``
     - one 64-byte write and its read-back on every port, compared with the
       written data as well as through the model
     - every port, OKAY
     -
   * - ``top_bursts``
     - 4 rounds of random bursts from every port over a preloaded 16 KB
       region, four reads and four writes outstanding per port, then the
       region read back
     - each burst type by size, unaligned starts, narrow transfers, WRAP of
       each length, FIXED bursts, random strobes, W before AW
     -
   * - ``top_fixed_bursts``
     - FIXED reads and writes of 1, 16, 17 and 255 beats of a random
       size, one at a time, from the audio port and the last best-effort
       port on every channel
     - long FIXED bursts, more pieces than a read buffer holds
     -
   * - ``top_same_addr``
     - forwarding (full write, read after B from another port), partial
       strobes over a full write, write after write from one port, read and
       write outstanding at once, then 400 random 32- and 64-byte reads,
       writes and masked writes from every port on three hot blocks per
       channel
     - read meets a write in flight, RAW, WAW, WAR, masked write over
       queued write, both ranks
     - R3
   * - ``top_full_queues``
     - 32 reads and 32 writes per port to one bank and six rows of each
       channel, up to 32 outstanding per port, then 1 KB bursts on the
       last rank, all completing within a bound
     - queue full, write data buffer full, read buffers full, conflicts
     -
   * - ``top_backpressure``
     - 2 rounds of random bursts with valid gaps of up to 5 cycles, BREADY
       high 30% and RREADY high 25% of cycles
     - B and R held under backpressure
     -
   * - ``top_errors``
     - DECERR for bursts at the capacity and at the top of the address
       space, SLVERR for a WRAP of 3 and of 5 beats, a reserved burst type
       and INCR bursts crossing 4 KB (one of them also crossing the
       capacity, which must give SLVERR), then an exclusive read and write,
       which must be answered OKAY, each mixed with OKAY traffic on every
       port
     - DECERR and SLVERR on reads and writes, both conditions at once,
       exclusive access
     -
   * - ``top_reset``
     - three controller resets in mid-traffic, then a read and a write
       offered in the first cycle after the reset, which must be accepted
       in that cycle, and a read of data written before the reset. PREADY
       must stay low while the reset lasts
     - reset with transactions outstanding, access in the first cycle
     -
   * - ``top_ref_reset``
     - two resets of the reference domain alone, 5 us each, in mid-traffic,
       with STATUS.REF_FAULT and the interrupt high 2.5 us into the reset,
       then a read and a write offered right after the reset ends, which
       must complete with the data written before it. After the traffic
       drains, STATUS.REF_FAULT must fall within 1 us, IRQ_STATUS.REF_FAULT
       must be set, and the interrupt must fall when the status is
       cleared. Refresh accounting is off, so the refresh time across the
       reset is not checked yet
     - reference reset with traffic outstanding
     - R7 (traffic part)
   * - ``top_apb``
     - ID, BUILD, the QUEUE and point 0 TIMING0 reset values, PSLVERR for a
       write to ID and for reads of a reserved and an unused address (which
       return 0), and ID reads while AXI traffic runs, all through the
       top-level port with the values of the register reference
     - APB beside AXI traffic
     -
   * - ``top_timing_commit``
     - every spacing field of point 0 set to 4 tCK and committed while
       point 0 is in force, then random traffic and the directed sequences
       of ``top_min_spacing``, which must still meet the reset-default set
       exactly, because the committed set waits for the next switch
     - commit of the point in force
     -
   * - ``top_random_start``
     - the smoke test and random bursts, started from random register
       contents
     - random start state
     -
   * - ``top_r1_audio_masked``
     - a best-effort masked write and an audio read of the same 64 bytes,
       in both arrival orders, during a read group and a write group, on
       every channel, with the audio latency bound enabled
     - both orders, both groups
     - R1
   * - ``top_r2_grouping``
     - a masked write and its dependent read behind read traffic, and
       writes behind older reads in a write group, each completing within
       5,000 cycles
     - both deadlock cases
     - R2
   * - ``top_r3_stale_half``
     - the sequence R0 (low half), Wa (low half), Wb (high half), R (64
       bytes) with R0 held behind a bank conflict, on four banks of every
       channel, and a read right after the B of a split masked write.
       The read must return Wa and Wb exactly
     - stale half, split masked write
     - R3
   * - ``top_r4_pre_hit``
     - four row hits to bank 3 while an audio read of another row of bank
       3 forces a PRE, at six offsets, checked by the device model
     - PRE while a hit is pending
     - R4
   * - ``top_r6_audio_latency``
     - the audio DMA reads and writes at 150 MB/s each way, with two
       bursts outstanding each way, while every best-effort port saturates
       with random 64-byte reads and writes (two reads per write), for
       10,000 cycles, with the latency bound enabled and no underrun
     - audio read and write at once, best-effort saturation
     - R6
   * - ``top_r10_bl_pairs``
     - RD and WR pairs of every burst-length combination on one row, and
       read-to-write and write-to-read pairs of every combination, with
       each pair's smallest spacing printed and required to equal its
       minimum (ccd, rtw or wtr, plus 8 tCK after a BL32 first command)
     - rd32-rd16, rd16-rd32, rd16-rd16, rd32-rd32 and the same for WR,
       rd-wr, wr-rd
     - R10
   * - ``top_min_spacing``
     - directed sequences that make each of rcd, rppb, ras, rc, rrd, faw,
       ccd, wtr, rtw, rtp, wr and ccdmw bind, with the smallest spacing
       that the monitor saw required to equal the programmed value, and
       the device model's count of commands that landed on a minimum. The
       reset-default faw is exactly four times rrd, and the column
       commands between the activates take CA slots, so faw is only
       checked for no violation until a larger faw can be programmed
     - each constraint hit at its programmed minimum
     - R4, R10
   * - ``top_min_spacing_4tck``
     - the 4 tCK set, then the raised 4 tCK set (see Timing sets), each
       committed to point 0 while idle and given to the device models. On
       every channel and rank: reads to five closed banks, two rows of one
       bank, row hits then a conflict, writes then a conflict, a read and a
       write to one row and two masked writes, each of BL16 and BL32, a read
       0 to 15 cycles after a write on the same and on the other rank, a
       read to another bank 0 to 7 cycles after a write, and on the large
       build reads and writes alternating between the ranks. Every rule
       listed for the set must have at least one command that the device
       model counts on exactly its minimum, and no spacing that the monitor
       saw may be below the programmed value
     - rcd, ras, rc, rppb, rtp, wr, ccdmw, rrd, faw, ccd for reads and for
       writes, rtw, wtr and the four rank gaps met at exactly their minimum
     - R10
   * - ``top_max_spacing``
     - the same sequences under the largest set, then under the lowered
       largest set
     - the same rules at their largest values
     - R10
   * - ``top_mixed_spacing_1`` to ``top_mixed_spacing_3``
     - one random set per seed, four rounds of 40 random bursts per port
       over 64 KB, then the directed sequences, with no violation, the
       reference model's data checks and the exact-minimum counts printed
     - random sets
     -
   * - ``top_burst_gap_4tck``
     - ccd, ``rd_rd_rank`` and ``wr_wr_rank`` at 4 tCK with every other field
       at 4 tCK, row hits of both burst lengths and rank switches. The
       specification holds same-direction bursts 8 tCK apart, so the device
       model checks these three fields at 8, and each must be met at
       exactly 8
     - column spacing below a BL16 burst
     -
   * - ``top_util_seq``
     - data-bus utilization over 1,000 cycles of 64-byte sequential reads
       from one port on channel 0 (channel 1 addresses are skipped)
     - measurement
     -
   * - ``top_util_mix``
     - data-bus utilization over 1,500 cycles of random 64-byte accesses,
       two reads per write, from ports 1 to 3 (large build only)
     - measurement
     -
   * - ``top_audio_rready_hold``
     - the audio master holds RREADY low during a 4 KB read while a
       best-effort port runs 48 bursts on the same channel, which must all
       complete, then the audio read completes
     - audio read buffer full
     - S1

Timing sets
-----------

The spacing tests write a whole set into point 0, commit it while no
traffic runs and give the same set to the device models. The rules of the
main path are checked in each set where they can bind. A rule cannot bind
when the other constraints of the same sequence always add up to more, so
each test also runs a second set in which only those fields move.

.. list-table::
   :header-rows: 1

   * - set
     - fields
     - rules required
   * - 4 tCK
     - every field at 4 tCK, except ccd, ``rd_rd_rank`` and
       ``wr_wr_rank`` at 8 tCK, ``wrdata`` at 12 and ``rddata`` at 40
     - rcd, rppb, rtp, wr, rrd, ccd for reads and writes, rtw, wtr and the
       four rank gaps
   * - raised 4 tCK
     - the 4 tCK set with ras 24, rc 40, faw 40 and ccdmw 16
     - ras, rc, faw, ccdmw
   * - largest
     - every field at its largest encodable value, ``wrdata`` at 12 and
       ``rddata`` at 40
     - as the 4 tCK set, and ras and ccdmw
   * - lowered largest
     - the largest set with rcd 20, rppb 40, ras 40, rtp 10 and rrd 20
     - rc, faw
   * - random
     - every field between 4 and its largest value, ccd and the two
       same-direction rank gaps from 8, ``wrdata`` and ``rddata`` over their
       whole range
     - none, the counts are printed

ccd and the same-direction rank gaps start at 8 tCK because two BL16 bursts
closer than that overlap on the data bus. A controller that took ccd at 4
tCK as it stands would issue BL32 reads 12 tCK apart, the PHY model would
report colliding read data and the read would never complete.
``top_burst_gap_4tck`` keeps that case.

With every field at 4 tCK, four rules cannot bind:

* ras, because the read before the precharge and rtp already take 8 tCK
  (16 tCK after a BL32 read).
* rc, because an activate, a precharge and the next activate take at least
  ras plus rppb.
* faw, because five activates with a column command between each pair are
  already 32 tCK apart.
* ccdmw, because ccd from the same write binds first.

At the largest values, rc (127) is below ras plus rppb (190), and the read
that follows the third activate by rcd takes the CA slot in which the fifth
activate would meet faw. rrd at 4 tCK binds only when the first activate's
column command is not ready, which is why the sequences include a read to
another bank just after a write whose data is still arriving.

Measurements
------------

.. list-table::
   :header-rows: 1

   * - measurement
     - target
     - test
   * - data-bus utilization, 64-byte sequential reads from one port
     - at least 85%
     - ``top_util_seq``
   * - data-bus utilization, random 2:1 read/write mix of 64-byte accesses
       from three ports
     - at least 55%
     - ``top_util_mix``
   * - worst audio read latency with the other ports saturating
     - at most 150 cycles
     - ``top_r6_audio_latency``

Each measurement prints one line that starts with ``MEASURE`` and gives the
value, the target and whether it was met. A missed target fails neither the
test nor the list; it goes into the known-issues list. The measurements are
taken at 320 MHz with the reset-default timing set, without refresh.

Not covered yet
---------------

* The spacings that only maintenance commands start (rpab, rfcab, rfcpb,
  pbr2pbr, xp, cke, sr, xsr, mrw, mrd, mrr, zqcal and zqlat) are
  programmed by the spacing tests but not exercised, because the units that
  issue those commands are not built. ``top_min_spacing`` and
  ``top_r10_bl_pairs`` still run at the reset-default set.
* Refresh, power states, the operating-point switch (R8, R11), the
  refresh accounting across a reset of the reference domain alone (R7)
  and PHY windows (R9), which wait for their units.

Planned cases
-------------

These cases wait for the units that they exercise. Each is a directed
top-level test with a cycle watchdog, and the rule that it checks is already
in the design specification.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - expected
   * - switch under a stream of row hits (review S2)
     - per-bank refresh at 0.25x, postponement limit 64, a switch requested
       while one port streams row hits to bank 0
     - the refresh debt falls below the switch threshold and the switch
       starts within a bound
   * - audio read before an update window (review S3)
     - PHY update requested with the debt four units above the window
       threshold, an audio read one cycle later
     - the read completes within 150 cycles, and no postponable refresh
       starts ahead of it
   * - PHY master window inside a switch (review S4)
     - PHY master requests of 0.3 us and 7 us pending at a switch into
       40 MHz, the audio DMA running
     - blackout at most 4 us, the long window flagged as a PHY error, no
       audio underrun
   * - controller reset away from the boot point (review S5)
     - reset of the controller domain alone while 320 MHz is in force and
       the boot point is 40 MHz
     - clock generator and PHY are taken to the boot point before the first
       DRAM command, and the device model reports no violation
   * - short self-refresh periods (review S6)
     - repeated wake-ups of one read between self-refresh periods, and
       back-to-back switches through self-refresh
     - a full round of refresh between every exit and the next entry
   * - switch with refresh debt at its limit and an audio burst pending
     - debt at the postponement limit, audio reads queued, switch started
     - debt paid before the drain, no audio underrun, blackout at most 4 us
   * - audio request in the cycle of self-refresh entry
     - an audio AR in the cycle in which SRE issues
     - the entry completes, the exit starts as soon as tSR allows
   * - write and read of one address queued across a switch
     - a write and a read of the same 64 bytes accepted just before a
       switch
     - the read returns the written data
   * - four-activate window across the timing swap
     - four ACTs just before a switch, the fifth just after
     - the window holds in real time (unit test ``timing_faw_swap`` covers
       the timing unit alone)
   * - per-bank refresh due on the bank holding the audio page
     - per-bank refresh at its postponement limit on the audio entry's bank
     - the audio latency stays within its bound
