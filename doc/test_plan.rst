Test plan
=========

The top-level testbench drives ``bsl_top`` through its AXI, APB and PHY
ports and judges every response against one transaction-level reference
model written from the interface specification. No expected value comes
from the design. The same testbench builds for the small and the large
build and runs in the simulator, and ``make coverage`` runs every list in
the coverage simulator as well.

Every top-level test starts from a controller reset with the device models
powered off. The testbench programs the initialization settings with
shortened waits over APB, starts initialization and waits for it to
complete, and the device models check the power-up sequence and keep
refresh accounting in real time from then on.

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
   * - audio guard
     - ``dv/tb/bsl_audio_guard.svh``
     - flags maintenance that passes a waiting audio request (see Audio
       guard below)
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

Audio guard
-----------

The audio guard runs in every top-level test from the end of power-up. It
follows the real-time port and the command bus of every channel, and it
fails the test when a REFPB on the bank, or a REFAB, MRR, ZQ start, ZQ latch
or SRE on the rank, of a waiting audio request is decided while the device
model's time left before the postponement limit is longer than the refresh
unit's lead. The lead comes from the refresh unit's specification, computed
from the timing set and operating point in force, the number of ranks and
the refresh mode, and is capped at 32 units of the rank's rate. A rank in
per-bank mode whose per-bank refresh cannot keep pace at its rate
(``pbr2pbr`` not below one unit, or ``rfcpb`` not below eight) takes the
all-bank lead, because its limit class pays by REFAB. Two cycles
of the point in force are added to it. Note that this is tighter than the
refresh unit's specification, which also allows one tick and one cycle for
each SRX and one tick for the start, because the unit does not carry the
split reference period at either. The SRE of a switch is left out, because
a switch drains audio first.

The refresh unit counts the tick of a rate change's reference edge at the
new rate, and the device model changes its rate at that edge (specification,
Temperature multiplier), so a rise leaves the unit ahead of the model by
that tick's difference between the two rates, and a fall leaves it behind.
The guard sums these differences for each rank from the start of the
model's accounting and adds the sum, where it is positive, to the lead and
the late lead. After a rise from 1x to 4x it is three quarters of a tick
(30.5 ns).

An audio request waits on each 64-byte block that it addresses, from the
cycle of its address handshake until a RD (for a read) or a WR or MWR (for
a write) of that block, decided after the handshake, reaches the DFI. Such
a command ends the wait of every audio request of its direction on the
block, because the queue may serve two of them with one command. The
guard places a block by the address map in force, with bank hashing, as the
test programs it. A
maintenance command counts when it is decided, two cycles before it
reaches the DFI, in a later cycle than the handshake, so a command decided
before the audio request arrived is not flagged. A write block counts once a
beat with a strobe set has arrived for it, and a block that no such beat
addresses stops waiting at the write's last beat. A read forwarded from a
queued write takes no RD and stops waiting at its last R beat, and a write
answered with an error stops at its B. A command that passes waiting blocks
fails the test once one of those blocks gets its column command. If every
one of them stops waiting without a column command, the command is not
flagged, because the request had then stopped waiting at its last column
command before. A burst that the reference model
expects the port to refuse (an SLVERR or DECERR burst, such as an INCR
burst that crosses a 4 KB boundary) makes no DRAM access, so it never
waits.

A PHY update or PHY master window that waits past its response time pays
its refresh ahead of audio, so the guard passes a REFPB or REFAB that is
decided while a PHY update or PHY master request of its channel has been
high for at least WINDOW_RESPONSE.CYCLES without a grant. The request counts
from its rise, and the guard takes the response time that the test
programs (4,096 cycles, the reset value, otherwise). A switch takes the
channel from a waiting window, so refreshes decided during a switch are
judged as usual. The guard counts the refreshes that it passes in its
report as late window payments.

A controller update that audio keeps off for one interval after it fell due
is forced and then goes late like a PHY update. Where a test enables
controller updates and tells the guard their interval, the guard also
passes a REFPB or REFAB decided at least two intervals less one reference
tick, and then the response time, after the channel's last controller
update request (or after power-up). That is the earliest that a forced
update can be late, so the guard may pass a refresh up to one tick early.

While the switch holds the queues, from the precharge
step until the MRW table (SWITCH_STATUS.STEP 3 to 9), audio can only wait
at the real-time port, which blocks no maintenance command, so the guard
passes every command decided then, and counts them in its report.

The guard also follows each channel's payment report to the switch unit
(``o_pay_blocked`` of the channel, through a probe). It prints and counts
each report that stays set more than two cycles after the refresh unit
presents a REFPB or REFAB at ``MPRI_LIMIT`` or above, or while the switch
holds the queues (SWITCH_STATUS.STEP 3 to 9), but does not fail the test.
The report ends on a limit-class REFAB of its rank only once the channel's
audio has issued, so such reports are expected, and the switch unit asserts
the bound of every pulse (``a_accept_hold_bound``).

The guard follows the late MR4 polls and ZQ steps of every channel as the
refresh unit counts them (specification, Late maintenance). It counts the
reference edges from the end of initialization, each four cycles after the
cycle of its edge. The poll timer of each rank and the ZQ sequence timer
start there, so the first poll falls due ``temp_interval`` ticks and the
first ZQ sequence ``zq_interval`` ticks after initialization. A poll that
falls due again while its rank still waits is owed once more, and counts
from the cycle after the acknowledge of the MRR before it. Each ZQ step
after the first of a sequence counts from the acknowledge of the step before
it, a step of a rank in self-refresh is skipped, and the next sequence
starts ``zq_interval`` ticks after the start of the last one, once that one
has ended. An item ages by the ticks in which it is open, that is while it
is due, no switch is paying or running, no PHY window of its channel is
granted, no controller update is requested, and its rank is out of
self-refresh. An item asks for the late window once it has come within
1,024 ticks of ``escalate_wait + 2048`` (65,535 where that is larger), and
without the window its count stops there. The window goes to one item at a
time, in the order poll of rank 0, poll of rank 1, ZQ step, starting after
the last item that was acknowledged while it held the window. The holder
keeps it until the cycle after its acknowledge. An item that closes after
it has asked falls back to the start of the window and loses it, but does
not move the turn on, so it gets the window back first when it reopens, as
the refresh unit was seen to do after a PHY update window.

The guard passes an MRR or ZQ step of the refresh unit that is late by this
count when it is acknowledged, and an MRR at ``MPRI_LIMIT`` of a rank whose
``rfcab`` is eight units or more at its rate (refresh miss). It passes a
limit-class REFPB or REFAB within the late lead, capped and with two cycles
added like the lead, only if the late window was held when the refresh unit
raised the request to the limit class, three cycles late as the unit takes
it. It takes the intervals, the enables and the escalation wait that the
test programs, and counts the polls, ZQ steps and refreshes that it passes
in its report. Each of these is looser than the refresh unit's rule where
the guard cannot see the unit:

* Initialization is taken to have completed up to eight cycles before
  INIT_STATUS.DONE was read, so an item can age one tick early.
* The late lead is taken from one tick and two cycles before the guard
  hands out the window, and for two cycles more after it is released.
* An item stays open while its rank waits for the readout of an MRR.
* Only the late tests tell the guard that polling or ZQ calibration is off,
  so in other tests it follows items that the unit does not run.

The report also gives the most time left beyond the lead of any refresh
judged at the limit lead, and beyond the late lead of any judged at the late
lead, with the decision cycle of each.

Each report names the class of the refresh unit's request when the
refresh unit acknowledged the command in its decision cycle, so that a
refresh in the limit class, which the scheduler lets past waiting audio, can
be told from one that the scheduler should have held. With
``+GUARD_VERBOSE`` the guard prints every block that starts and stops
waiting.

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
       in that cycle and complete once initialization has run again, and a
       read of data written before the reset. PREADY must stay low while the
       reset lasts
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
       write to ID and for reads of an unlisted address in the error
       capture range and of an unused address (which return 0), and ID
       reads while AXI traffic runs, all through the
       top-level port with the values of the register reference
     - APB beside AXI traffic
     -
   * - ``top_timing_commit``
     - the 4 tCK set committed to point 0 while point 0 is in force and
       random traffic runs, and the raised 4 tCK set committed to point 1
       under the same traffic. The directed sequences of
       ``top_min_spacing`` must then still meet the reset-default set
       exactly. After a switch to point 1 its raised set must bind ras, rc,
       faw and ccdmw, and after the switch back to point 0 the 4 tCK set
       must bind every rule of that set
     - commit of the point in force under traffic, commit of another
       point, switch away and back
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
       ccd, wtr, rtw, rtp, wr and ccdmw bind, run three times on fresh rows
       so that a refresh falling into one run leaves the others to bind,
       with the smallest spacing
       that the monitor saw required to equal the programmed value, and
       the device model's count of commands that landed on a minimum. The
       reset-default faw is exactly four times rrd, and the column
       commands between the activates take CA slots, so faw is only
       checked for no violation until a larger faw can be programmed
     - each constraint hit at its programmed minimum
     - R4, R10
   * - ``top_min_spacing_4tck``
     - the 4 tCK set, then the raised 4 tCK set (see Timing sets), each
       committed to point 0 while idle and brought into force by a switch
       away and back. On every channel and rank: reads to five closed
       banks, two rows of one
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

The spacing tests write a whole set into point 0 and commit it while no
traffic runs. A committed set takes effect at the next switch into its
point, so each test then switches to point 1 and back, and the device models
take the set at the clock change into point 0. These tests run the power-up
sequence first, because a switch needs initialization to have completed. The
rules of the main path are checked in each set where they can bind. A rule
cannot bind when the other constraints of the same sequence always add up to
more, so each test also runs a second set in which only those fields move.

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

Operating-point switch tests
----------------------------

These tests are listed in ``dv/lists/top_switch.list``. Each one runs the
power-up sequence through the registers, with the device models' refresh
accounting on and refresh enabled in the controller, and ends at point 0.
Unless a test says otherwise, every point has the nominal set converted to
its clock (each field divided by ``2 ** p`` and rounded up, at least 4 tCK,
ccd and the same-direction rank gaps at least 8, mrw and mrd at least 10),
and point 3 has an MRW table of 8 entries.

Every switch goes through one task that checks its outcome. After the start
is written to SWITCH_CTRL, SWITCH_STATUS.BUSY must fall within 20 us with
SWITCH_STATUS.POINT at the target, IRQ_STATUS.SWITCH_DONE must be set, and
the clock must have been held high exactly once (never for a switch to the
point in force). The device models take the target's live set at the clock
change. After the clock change each channel must see exactly the point's
MRW_COUNT entries, in table order, with their address and value, to every
rank at once, and each at least WAIT_CYCLES after the one before. A switch
through self-refresh must send SRE to every rank before the clock change and
SRX to every rank after it.

A monitor watches the clock and the command bus through every test. A cycle
longer than 60 ns is a stretched cycle, since the slowest clock has a period
of 25 ns. No command may appear in a stretched cycle or in the cycle before
it, in which the clock request rose, and every bank must be closed at the
clock change. The blackout of a switch runs from the last traffic command
(ACT, RD, WR, MWR or PRE) before the clock change to the first one after
it, in reference time. Tests that measure it keep best-effort traffic
pending across the switch, so that the first traffic command follows the
release at once. Tests that change the sets or tables away from the nominal
ones print their worst blackout without measuring it against the target.
The audio latency bound applies at 320 MHz outside switch
windows, as the interface specification states, so audio reads that overlap
a switch or run at another point are left out of it, and their worst latency
is printed apart.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - test
     - what it checks
     - cover points
   * - ``top_sw_blackout_idle``
     - every ordered pair of points once (12 switches), in precharged idle,
       with the audio DMA at 150 MB/s each way and the best-effort ports
       saturating, the blackout of each switch printed and the worst
       measured against 4 us, no underrun
     - every pair, 8 MRW entries at 40 MHz
   * - ``top_sw_blackout_sr``
     - the same through self-refresh
     - every pair, self-refresh entry and exit around the clock change
   * - ``top_sw_underrun``
     - 100 switches to random points, with random self-refresh choice and
       MRW tables of 0 to 8 entries, 1 to 5 us apart, with the audio DMA
       and the best-effort ports saturating. The playback FIFO must never
       underrun
     - 100 switches
   * - ``top_sw_debt_audio``
     - all-bank refresh, postponement limit 16 (limit level 14), switch
       threshold 10, the audio DMA and best-effort traffic to every bank at
       320 MHz, so that refresh waits for the rank until the debt reaches
       the limit level. Then four audio reads are offered and a switch is
       requested at once, three times. The debt must reach 13 or more
       within 100 us, the reads must complete, the switch must end, the
       device models' refresh accounting must hold and the audio FIFO must
       not underrun
     - switch with the debt at its limit and an audio burst pending
   * - ``top_sw_raw``
     - a write and a read of the same 64 bytes, accepted just before a
       switch request, during the switch, and on either side of the
       request from two ports. The read must return the write's data
     - write and read queued across a switch
   * - ``top_sw_debt_limit_audio``
     - the settings of ``top_sw_debt_audio``, with the debt of channel 0
       rank 0 left to reach the limit level of 14 under saturating traffic
       within 100 us. Then four 64-byte audio reads to the last rank of
       channel 0 are offered and a switch is requested while they are
       pending, twice. The test fails if
       the debt or the pending reads are missing at the request. The reads
       must complete with OKAY and the data the reference model expects,
       the switch must end and the device models' refresh accounting must
       hold
     - ``corner_switch_debt_audio``
   * - ``top_sw_raw_queued``
     - all-bank refresh and switch threshold 1 under best-effort traffic.
       Six times, once the debt of channel 0 rank 0 reaches 4, the
       background traffic turns to reads only, a 64-byte write with byte 0
       masked and, 4 cycles after its data, a read of the same bytes are
       offered from one or two best-effort ports without waiting for the B,
       and the switch is requested as soon as the read waits for the write
       in the queue (or after 2,000 cycles). The mask keeps the read from
       taking its data from the write data buffer, and the read group keeps
       the lone write queued. The testbench watches the queue of channel 0
       for the condition of the cover point, and the test fails if it never
       holds. The reference model checks that the read returns the newest
       data in admission order, and no constraint may be violated
     - ``corner_switch_raw_queued``
   * - ``top_sw_faw``
     - faw at 127 tCK and rrd at 4 at every point, reads to four closed
       banks, then a switch between 320 and 40 MHz with a read to a fifth
       bank offered two cycles after the request. The device model checks
       the window in real time across the clock change, and the test prints
       how far the fifth activate fell from the first
     - four-activate window across the timing swap (R8)
   * - ``top_sw_row_hits``
     - per-bank refresh, postponement limit 64 and an MR4 readout of tREFI
       times 0.25 (rate shift 2, four times the refresh rate), while one
       port streams row hits to bank 0. Four switches must each end within
       30 us
     - switch under a stream of row hits (S2)
   * - ``top_sw_blackout_4x``
     - the reset refresh settings, with MR4 polled every 100 ticks and a
       readout of tREFI times 0.25 on every rank. Six switches in
       precharged idle (0 to 3, 3 to 0, 0 to 2, 2 to 3, 3 to 1 and 1 to
       0), each requested once the debt of channel 0 rank 0 reaches 12,
       under traffic from every best-effort port and with MRW waits that
       stretch the blackout toward 4 us. Each switch must end within
       60 us and the device model's refresh accounting must hold
     - blackout payment at 4x, and in the large build both ranks of a
       channel paying at 40 MHz
   * - ``top_sw_sr_320``
     - tSR at 31 tCK at every point, switches into point 0 through
       self-refresh, so that the SRX follows the clock change from 40 MHz
       with the tSR counter frozen at the old scale, and 8 MRW entries at
       40 MHz
     - self-refresh exit at the new scale (R8)
   * - ``top_sw_mrw_40``
     - the 8-entry MRW table at 40 MHz with waits of up to 40 cycles and
       mrw and mrd at 31 tCK, through self-refresh on the large build
     - longest MRW table (R11)
   * - ``top_sw_min_spacing``
     - for each point, the 4 tCK set there and the largest set at every
       other point. A write and three reads to closed banks are in flight
       under the largest set when the switch starts. Requests offered
       during the switch from the largest set
       must meet rcd, rrd and ccd for reads and for writes at exactly their
       minimum on the first commands after it, and the directed sequences
       of the spacing tests must then meet every rule of the 4 tCK set
     - each constraint at its minimum right after a switch into each point
   * - ``top_sw_same_point``
     - six switches to the point in force, at 320 and at 80 MHz, under
       traffic. SWITCH_STATUS.BUSY must read low within 16 cycles of the
       write, with no stretched cycle and
       no gap between traffic commands of 400 ns or more
     - switch to the point in force
   * - ``top_sw_timeout``
     - SWITCH_TIMEOUT at 16 reference ticks (0.65 us) against the PHY
       model's 2 us relock. IRQ_STATUS.HANDSHAKE and the interrupt must
       rise within 10 us and fall when the status is cleared
     - handshake timeout
   * - ``top_sw_stretch``
     - 20 switches to random points under traffic and the audio DMA, with
       the stretched cycles counted. There must be one per switch, with no
       command in or just before any of them
     - no command while the clock is stretched

Register tests
--------------

``top_regs_doc`` reads the field tables of the register reference itself
(offset, field, bits, access and reset of every row, with the reset of the
build where the table gives one per build) and places the copies of the
timing sets, tables, error captures, refresh status and counter blocks at
the addresses that the reference gives. After a controller reset it checks,
register by register, the reset value of every field whose reset is a
number, that bits outside every field read 0, that RW fields take all ones,
all zeros and a random value and read them back, that other fields do not
move, that a write to a register whose fields are all read-only is refused
with PSLVERR, and that WO registers read 0. Every word address that no
table lists must answer a read with PSLVERR and 0 and a write with PSLVERR.
A switch start before initialization and a second initialization start must
be refused.

``top_regs_header`` reads ``include/bsl_regs.h``, with its offsets,
``_SHIFT`` and ``_MASK`` pairs and reset values (per build where the header
has two), and requires every field of the reference to appear in the header
at the same offset and bits with the same reset and access type, and every
header field to appear in the reference. It then runs the same port checks
as ``top_regs_doc`` with the header's offsets, masks and reset values. A
``#define`` whose name runs into its value is reported as malformed.

Per-port counters
-----------------

``top_counters`` checks the counter blocks against the reference model,
which keeps every completed burst with its port, direction, bytes
(``(len + 1) << size``) and latency (address handshake to last R beat, or
to B). A CNT_CTRL write acts at the end of its access phase, so the model
counts a burst in a window when it completes at or after the cycle of the
START write and before the cycle of the SNAPSHOT or STOP write. The test
uses full-width INCR bursts of 1 to 16 beats from every port on every
channel, and compares bursts, bytes, summed and worst latency of every port
and direction for three windows: one opened and read while idle, one read
while traffic runs and again after STOP, and one ended by START and
SNAPSHOT together, with BREADY and RREADY backpressure on port 1.

Main-path tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - test
     - what it checks
     - cover points
   * - ``top_mp_starve``
     - QOS weights 1, 15 and 15 and a starvation limit of 64 cycles, the
       audio DMA running and ports 2 and 3 saturating channel 0, while port
       1 keeps two reads outstanding. No port 1 read may wait more than
       3,000 cycles, and the worst is printed
     - urgency of a starved best-effort port reaching the scheduler
   * - ``top_mp_fwd_stream``
     - one port writes and reads one 64-byte block back to back, so that
       its reads are forwarded without a break, while another port reads a
       different row of the channel. That read must complete within 1,000
       cycles
     - forwarded reads beside a waiting DRAM read
   * - ``top_mp_audio_rready``
     - audio reads of 16 beats (FIXED, its largest AXI length), 128 and
       256 beats (INCR) with RREADY held low, while a best-effort port runs
       48 bursts on the same channel, which must all complete before the
       audio read may finish
     - audio read buffer full, every channel

Maintenance tests
-----------------

These tests exercise refresh, power states, power-up, training and the PHY
windows. Each is a line of ``dv/lists/top_maint.list`` named
``top_maint_<test>_<build>``, and each runs on both builds (``util_mix`` on
the large build only). They always run the power-up sequence and the
device models' refresh accounting, whatever the plusargs.

Power-up in the testbench
~~~~~~~~~~~~~~~~~~~~~~~~~

With ``+POWER_UP``, or in any maintenance test, the harness powers off
every PHY and device model before the resets end, so the controller must
run the whole power-up sequence. After the resets the environment programs
over APB the refresh, temperature table, power, initialization and PHY
window settings and the initialization MRW table, enables every interrupt,
writes INIT_CTRL.START and polls INIT_STATUS until DONE or FAILED. The
waits are shortened to 8, 20 and 4 reference ticks (tINIT1, tINIT3 and
tINIT5), and the device models check the sequence against exactly these
values. When initialization is done, the device models start their refresh
accounting at zero debt with the programmed tREFI and limits, as the
controller does. ``+REFRESH_CHECK`` turns on the accounting at the end of
reset for a test that skips the power-up.

Without ``+POWER_UP`` a controller reset in mid-traffic closes every
bank of the device models for the controller. With it, the
testbench only drops the data in flight, and the controller must run the
power-up sequence again after firmware writes INIT_CTRL.START. A test does
this by calling ``power_up`` after ``controller_reset``, or by passing
``reinit`` to ``controller_reset``, which then runs it in the background so
that an access can still be presented in the first cycle after the reset.
Register accesses take a lock, so the background power-up and a test can
share the APB port.

The temperature table that the environment loads maps the LPDDR4 MR4
refresh-rate codes 1 to 6 to the shifts -2, -1, 0, 1, 2 and 2, and marks
code 7 out of range. A test changes the MR4 code with
``device_temperature``, which also gives the device models the shift that
the table selects. A code that matches no entry keeps each model's shift.
An optional channel mask loads the code into some channels' models only.

The environment offers these tasks to every test class: ``power_up``,
``wait_init``, ``program_maintenance`` (and its parts), ``device_power_off``,
``device_refresh_start``, ``device_temperature``, ``phy_setup``,
``phy_request_update``, ``phy_request_master``, ``switch_to`` (a switch
whose timing set the device models take at the clock-generator ack),
``program_point``, ``commit_timing``, ``read_debt``, ``read_irq_status``,
``clear_irq`` and ``read_error_info``. A derived class chooses settings
before ``start`` by overriding ``configure_maintenance``.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checked
   * - ``refresh_temps``, ``refresh_allbank``
     - per-bank or all-bank refresh, temperature polled every 100 ticks,
       escalation after 50 ticks, the MR4 code stepped through 3, 5, 1, 4, 2, 6 and 3, 30 us each,
       random traffic
     - no device violation, REF_STATUS shows each code and the shift the
       table gives, REFPB and REFAB counts printed
   * - ``refresh_limits_low``, ``refresh_limits_high``
     - all-bank refresh with both limits at 8 or at 127, idle until the
       pull-in limit, then saturating traffic until the postponement limit
     - no device violation, the lowest and highest device debt printed
       against the limits
   * - ``refresh_power``
     - power-down after 16 idle cycles and self-refresh after 24 idle
       ticks, 24 traffic bursts with idle gaps from 0.3 to 6 us, then eight
       short self-refresh periods each ended by one read
     - no device violation (a full refresh round between every exit and
       the next entry included), at least eight SRE
   * - ``refresh_ref_reset``
     - two 5 us resets of the reference domain alone in random traffic
     - no device violation
   * - ``min_spacing_low``, ``min_spacing_high``
     - a switch to point 1 with tRFCab, tRFCpb, tpbR2pbR, tXP, tCKE, tXSR,
       tSR, tMRW, tMRD, tMRR, tZQCAL and tZQLAT at 4 or at their largest
       encodable value and a four-entry MRW table with no waits, then
       all-bank and per-bank refresh in traffic, idle pull-in, and reads
       at varied times with short power-down and self-refresh timers,
       polls every 60 and calibrations every 300 ticks, escalation after 8
       ticks. Then audio reads aimed at a self-refresh entry, launched at
       the entry decision at the largest tSR and, at 4 tCK, from the
       refresh that completes the round ahead of the entry, one cycle
       later on each attempt. Then pairs of audio reads with self-refresh
       off, the second launched around the power-down entry that the first
       leaves behind, one cycle later on each attempt, and switches with
       traffic queued. In the run at
       4 tCK, if no exact tpbR2pbR was seen, the debt restarts at zero for
       an idle per-bank pull-in at point 0 with tRRD of 4 tCK as well. If no
       exact tZQLAT was seen, ZQ calibration runs every 40 ticks under
       traffic until one is. Then a controller reset and power-up with the
       same MRW table
     - no device violation, and every one of these rules met exactly at its
       minimum at least once
   * - ``audio_latency``, ``util_seq``, ``util_mix``
     - the main-path measurements (``r6_audio_latency``, ``util_seq`` and
       ``util_mix``) after power-up, with refresh on
     - as in the main-path tests, and no device violation
   * - ``audio_refpb_bank``
     - 400 audio reads on bank 5 with random gaps, best-effort reads on the
       other banks
     - no REFPB to bank 5 while an audio read is outstanding and the debt
       is below the limit, audio latency at most 150 cycles
   * - ``sr_audio_entry``
     - self-refresh after 24 idle ticks. Each attempt writes, waits for the
       response and goes idle. The testbench reads the self-refresh round
       of rank 0 through probes and launches one audio read in the cycle in
       which the refresh that completes the round is decided, so that the
       read is accepted in the cycle in which the entry is first offered.
       Every other attempt launches one cycle later, in the cycle in which
       the entry can be decided. An attempt whose round was already done
       sends its read after the entry. Up to 32 attempts, ending after
       three reads of each kind
     - at least three reads accepted as the entry is first offered, at
       least three while the entry request is up, at least one accepted in
       the cycle in which the entry was decided or in the two cycles after
       it, every read returns the data written, and each within 150 cycles
       plus tSR and tXSR
   * - ``sr_phase``, ``sr_phase_two``
     - ``sr_audio_entry`` after a switch to point 1, whose tSR is 21 tCK
       for ``sr_phase`` and 22 tCK for ``sr_phase_two`` (``+SR_TCK`` sets
       it). An exit requested in the entry cycle waits exactly tSR, so an
       entry at phase 0 puts the SRX in phase 1 or 2
     - as ``sr_audio_entry``, and at least one SRX of channel 0 in the DFI
       phase of tSR modulo 4
   * - ``polling_saturated``
     - temperature polled every 200 ticks, ZQ every 1,000, escalation after
       50, 300 us of saturating traffic on every port
     - each rank's longest poll and calibration interval within its
       interval plus the escalation wait plus 400 cycles
   * - ``power_up``, ``power_up_switch``
     - power-up, random traffic, then (after a switch to point 1 through
       self-refresh for ``power_up_switch``) a controller reset alone with
       a write presented in the first cycle after it, power-up again, then
       a reference reset alone with an audio write as it ends
     - two complete power-up sequences per device model, no violation,
       both writes read back
   * - ``power_up_full``
     - the reset values of INIT_TIMES0 and INIT_TIMES1 (tINIT1 200 us,
       tINIT3 2 ms, tINIT5 2 us)
     - initialization takes at least the full waits, the device model
       checks them, then one write
   * - ``training_pass``
     - all eight training steps and a four-entry initialization MRW table
     - INIT_STATUS DONE, INIT_DONE interrupt and the output raised, eight
       steps run per channel, an access in the first cycle after
   * - ``training_fail``
     - for each step 0 to 7 in turn, a controller reset and power-up with
       that step failing
     - INIT_STATUS FAILED, TRAIN_FAIL and INIT_DONE in IRQ_STATUS, the
       output raised, the step in the TRAIN_FAIL capture, and a write and a
       read answered with SLVERR
   * - ``training_timeout``
     - training step 2 never completes, timeout 200 ticks
     - FAILED, INIT_TIMEOUT, SLVERR
   * - ``phy_error``
     - a PHY error on channel 0 after traffic
     - PHY in IRQ_STATUS, the output raised, SLVERR
   * - ``update_windows``
     - PHY update windows of 40 ns every 8 us and controller updates every
       400 ticks for 80 us, saturating traffic and the audio DMA, then one
       PHY update of 400 ns
     - at least five updates, no grant longer than UPDATE_MAX, the long
       one cut with a WINDOW error, no audio underrun, audio latency at
       most 150 cycles, no device violation
   * - ``update_debt_limit``
     - all-bank refresh with a postponement limit of 16 under saturating
       traffic, and four PHY updates, each requested once a rank's device
       debt is within three units of the limit
     - each granted and closed within 20,000 cycles, no device violation,
       the debt at each request printed

Refresh limit, audio hazards, failures and windows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests are also lines of ``dv/lists/top_maint.list`` and run on both
builds, except where the table names one. The audio guard judges every one
of them.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checked
   * - ``limit_ranks_pb``, ``limit_ranks_ab`` (large build)
     - per-bank or all-bank refresh with the default limits at 40 MHz and
       temperature polls every 50 ticks. Both ranks are taken to 4x by an
       MR4 readout, then refresh is turned off
       and on again so that both debts restart together, the device model's
       accounting starting with the write that turns it on, then the audio DMA
       and saturating traffic to every bank for 60 us. The device model's
       grace is 0, because the refresh unit's lead covers its counting delay
     - no device violation, the cycles in which both ranks of channel 0 are
       inside the lead with the same time left (at least one), the guard
   * - ``temp_drift``
     - per-bank refresh, polls every 50 ticks, escalation after 8 ticks,
       device model grace 0, saturating traffic. Eight times: a switch to
       40 MHz, an MR4 code for 4x until every rank shows shift +2, 4 us, a
       switch to 320 MHz, a code for 1x until every rank shows shift 0, 4 us
     - no device violation, the highest device debt printed against the
       limit
   * - ``temp_drift_falls``
     - as ``temp_drift``, without traffic. Eight times: a code for 4x until
       every rank shows shift +2 at 320 MHz, 4 us, a switch to 40 MHz, a
       code for 0.25x until every rank shows shift -2, four units at 0.25x
       idle, a switch to 320 MHz
     - no device violation, the lowest device debt at or above
       ``-pullin_limit``
   * - ``limit_aimed``
     - as ``limit_ranks_pb``, without the audio DMA and random traffic.
       Writes of 64 bytes to rows 600 to 663 of every bank of channel 0 that
       is still to be refreshed in its rank's round, once four banks of the
       round are done, read from the refresh unit through a probe
     - no device violation, the highest device debt at or below the limit,
       at least one REFPB within 12 cycles of a write to its bank
   * - ``audio_pay_switch``, ``audio_pay_window``
     - all-bank refresh, pull-in limit 8, switch and window thresholds 4,
       saturating traffic on channel 0. Once the device debt of rank 0 is 8,
       a switch to point 1 (or a PHY update) is requested. The testbench
       reads the refresh unit's request on channel 0 through a probe, and
       launches one audio read to rank 0 in the cycle in which the paid
       REFAB appears at drain class. Up to 64 attempts, ending after three
       hits
     - the guard, and at least three hits. A hit is a read whose address
       handshake lands while the matching request is up and not yet
       acknowledged on its rank, or in the cycle before such a request is
       raised. Sixteen more attempts then alternate. A control attempt
       sends no read and measures how long after the rank's closing PREA
       (or after the request, with no PREA) the request is decided, and
       the next attempt launches its read so that it is accepted one cycle
       before that. A read timed from the PREA allows for the cycles from
       its launch to its address handshake, measured on the sweep's last
       read, because they depend on the order in which the simulator wakes
       the test and the master, and until one such read lands, each late
       read moves the aim a cycle earlier and each early one a cycle later.
       A read timed from the request is launched two cycles before the
       measured decision. At least one of
       these reads must be accepted while the request still waits, either
       in the last cycle before the request is decided or withdrawn, or no
       earlier than one cycle before the decision that the control
       measured. Both counts are printed. In
       ``audio_pay_switch`` the second phase runs even without the hits,
       and its reads are timed from the payment request alone
   * - ``audio_mrr``, ``audio_zq``
     - polls every 100 ticks (or ZQ every 150 ticks), escalation after 8
       ticks, saturating traffic on channel 0, so that each MRR (or ZQ
       step) of rank 0 escalates to drain class. Each attempt launches the
       read in the cycle in which the escalated request appears
     - as above
   * - ``audio_pullin`` (large build)
     - per-bank refresh, escalation after 2 ticks, power-down after 16 idle
       cycles and no traffic on channel 0. A pull-in does not wake its
       rank, so it waits in power-down until it escalates, and the wake of
       the escalated request then takes the rank out. Each attempt launches
       the read to the bank of an escalated REFPB of rank 1 in the cycle in
       which that request appears, and the aimed reads of the second phase
       follow as above
     - as above, with the hits on the bank of the pull-in
   * - ``audio_pullin_awake`` (large build)
     - as ``audio_pullin`` with power-down off and escalation after 1 tick
       (13 to 26 cycles at 320 MHz), which is shorter than ``pbr2pbr`` (29
       cycles). Rank 1 of channel 0 takes saturating traffic for 3,000
       cycles and then idles for 3,000, over and over, and once idle it
       pulls in one bank after another, each pull-in waiting for the
       spacing after the one before, so that it escalates while the rank
       is awake
     - as above
   * - ``refresh_off_power``
     - refresh turned off, power-down after 16 cycles and self-refresh after
       24 ticks, six rounds of traffic each followed by idle time
     - every rank of every channel enters self-refresh within 20,000 cycles
       after each round. With refresh off no round is owed after a
       self-refresh exit, and the device model's round check is off
   * - ``refresh_off_switch``
     - as above, with three rounds of an idle self-refresh entry, a read to
       every rank that takes it out, and a switch through self-refresh away
       from point 0 and back, with a read in between. Idle self-refresh is
       off from the reads to the end of the switches, so that every rank is
       awake when a switch starts
     - every switch ends within 30 us, the idle entries
   * - ``fatal_init_timeout``, ``fatal_train_fail``
     - bursts of 1 to 16 beats offered from every port before and during a
       power-up whose training step 2 hangs (timeout 200 ticks) or fails,
       only the failure's interrupt enabled, then 1,500 more cycles of
       bursts. The device models' refresh accounting stops at the
       interrupt, because a failed controller need not refresh. Then a
       controller reset, a clean power-up and a write and read on every
       port and channel
     - every burst ends within ``2 * N + 200`` cycles of the end of the
       offers, with ``N`` the beats left. With the interrupt first seen
       high in cycle ``i``, every burst accepted in ``i`` or later is
       SLVERR on every beat, every port has a burst accepted before ``i``
       and still open in ``i``, every B and last R beat after ``i`` is SLVERR,
       no OKAY beat follows an SLVERR beat in a burst, and no burst of a
       port ends with an OKAY beat or B after an SLVERR response of that
       port. Traffic after the reset is OKAY
       and reads back
   * - ``fatal_switch_timeout``
     - as above after a clean power-up, with the switch timeout at 16 ticks
       against the PHY's 2 us relock and a switch to point 2 under the
       bursts
     - as above
   * - ``phy_stuck_update``, ``phy_stuck_master``
     - traffic on channel 0 and a PHY update (or PHY master, deferred 16
       ticks, maximum 40 cycles) whose request the PHY model never drops.
       After 2,000 cycles the request is dropped and a normal window
       requested. For the PHY master, a held request is then also made
       just before a switch to point 1
     - the WINDOW error, the acknowledge high for exactly the maximum plus
       one cycle (UPDATE_MAX, the smaller of the two for a PHY master
       alone, the master maximum inside a switch), traffic on the channel
       while the request stays high, no second grant for it, the later
       window granted, the switch ended, no device violation
   * - ``window_drain``
     - writes saturating channel 0, window threshold 127, twelve PHY
       updates of 40 ns
     - each grant comes at least 2 cycles after the last write data phase
       and 12 cycles after the first cycle without a traffic decision. It
       comes no later than 2 cycles after the last write data phase or 15
       cycles after the start of the drain, whichever is later, where the
       drain is taken to start in the later of that first cycle and the
       cycle after the request
   * - ``pd_rank`` (large build)
     - power-down after 16 idle cycles, saturating traffic on rank 0 of
       channel 0, and ten audio reads to rank 1 each once it has entered
       power-down
     - a PDE of rank 1 within 20 cycles of traffic on rank 0, a PDX of rank
       1 for each audio read, audio latency at most 150 cycles, no device
       violation

The reference model does not predict SLVERR after a failure, so the
failure tests check those responses themselves and take back the model's
errors for them.

Four stimuli in ``min_spacing_low`` and ``min_spacing_high`` are chosen so
that the specification forces an exact hit:

* An audio read that arrives in the cycle of a self-refresh entry makes the
  SRX follow at the first cycle that tSR allows.
* An audio read that arrives in the cycle of a power-down entry makes the
  PDX follow at the first cycle that tCKE allows.
* An escalated ZQ latch closes a rank with queued work, so the next ACT
  waits for exactly tZQLAT.
* In power-up, ZQ start follows the last MRW of a table with no waits as
  soon as tMRD allows.

A controller reset brings back the reset timing sets, and point 0 keeps
them until the first switch into it, so power-up always runs with tMRD at
its reset value of 18 tCK. Outside power-up, an MRW comes only from a
switch, whose queues are released in the cycle after the last MRW is
decided, so a command queued across the switch can follow it at exactly
tMRD. ``min_spacing_low`` requires a tMRD hit at 4 tCK while its own set is
in force, and counts the power-up hit at 18 tCK apart.

Every top-level test also checks that no command is on the DFI in a cycle in
which the clock-generator model holds the clock high, and counts those
cycles. The final wait of a test ends once no command other than REFAB,
REFPB, MRR, ZQ start, ZQ latch and the power-state commands has reached the
PHY for 64 cycles, so refresh at a high rate does not keep it waiting.

A unit testbench checks ``bsl_refresh`` against its own model of the
refresh unit's specification (``dv/unit/refresh``,
``dv/lists/unit_refresh.list``). The model keeps the accumulator exactly as
specified (``16 * 2 ** shift`` per tick against ``refi_unit``, at most one
unit per cycle, the remainder kept across a rate change) and applies a
readout's shift from the cycle after the readout, with nothing made up or
taken back for the time since the MRR. Reference ticks are 0
around the first enable, so its start is exact. The model counts from the
ticks of the fifth cycle after the first enable, and holds a rank's debt for
the ticks from the fifth cycle after its self-refresh state rises to the
fifth cycle after it falls, so a self-refresh hold off by a cycle shows as a
debt mismatch in the self-refresh phases. It carries the split periods of
the start, each SRE and each SRX by the rule of the refresh unit's page
(Split periods), from the cycles of the point and the ticks it drives, so a
tick skipped or taken in the wrong cycle shows in the same way. A scheduler model
acknowledges after a random wait, at once at the limit, never for a rank in
self-refresh, and holds postponable and background requests on a target
with queued work. Audio pieces on their way to the queue
(``i_audio_pending``) come in random bursts. The timing set is the reset
set taken to the point's longer tCK, never below 4. The tests run with one
rank (``refresh_one_rank``) and two ranks (``refresh_two_ranks``) at
40 MHz, with two ranks at 320 MHz (``refresh_two_ranks_320``), with up to
two ticks a cycle at 40 MHz (``refresh_fast_ticks``) and with a lead of
18.8 units at 2x and 37.5 units at 4x, from the largest ``ras``, ``wr``,
``rppb`` and ``faw`` (``refresh_long_lead``, which leaves out the blackout
and self-refresh lead phases), each with both limits at 8 and at 127, and
check:

* the debt shown equals the model's in every cycle,
* every decided refresh against the pull-in limit of its decision cycle
  (or, in the first cycle after a write, of the cycle before), and the
  debt at or below ``postpone_limit`` except where a write lowered it, in
  which case the debt must be back under the new limit within 400 cycles,
* each request against the state of the cycle that built it: limit class
  exactly when the time left before the limit, from the debt less any
  payment just decided and the accumulator, is below the lead that the
  model derives from the timing set and point (the all-bank lead for a
  per-bank rank that cannot keep pace, compared exactly over 32 units),
  or while ``i_pay_switch`` holds a rank at the limit class from the cycle
  in which it reached it until its debt is at or below the payment level,
  a limit request whenever a rank is past its lead or so held, except in
  the rest of a rank in refresh miss,
  where its refresh is at ``MPRI_POSTPONED`` at most, no refresh past the
  spare unit of pull-in, a
  plain pull-in that stops eight units inside the limit, a postponed
  refresh only with debt, an MRR or ZQ step no higher than drain class
  except the poll of a rank in refresh miss or one that has been due for
  ``escalate_wait + 2048`` ticks, less four times the most ticks of a cycle,
  no refresh below drain class and no MRR or ZQ step below limit class
  while audio is pending and two cycles after, and no request after a
  cycle with ``i_enable`` low or for a rank in self-refresh,
* the switch and window readiness, one cycle after the debt, with a rank
  short of the blackout waiting only while it can still gain (one unit of
  room in the pull-in limit with per-bank pace, eight without), the
  switch readiness low while an MR4 poll waits for its readout, a switch
  payment at 4x that stops at ``postpone_limit - 19`` and covers no
  blackout, and the report of a rank at 4x for a switch through
  self-refresh,
* the targets kept free of best-effort work for a rank at the limit class
  behind the other rank's request, one bank in per-bank mode and the whole
  rank in all-bank mode, and none for the rank whose request is presented,
* the payment of a switch in per-bank mode with REFAB below the limit
  class, built or held while ``i_pay_switch`` was set, REFAB at other
  classes only for a rank whose per-bank refresh cannot keep pace, such a
  rank's limit class, switch payment and self-refresh round by REFAB
  wherever the pull-in limit leaves room for one, and no MR4 poll
  decided while ``i_pay_switch`` is set,
* ``o_round_done`` low while a rank that can still gain is inside the lead
  plus ``xsr``, and high within four cycles once a rank that owes no round
  is clear of it,
* rounds that cover every bank before a repeat and prefer idle banks, polls
  within their interval and escalation wait, the shift that each MR4
  readout selects and the count of range and miss events, ZQ start and
  latch without overlap between ranks, the debt held in self-refresh and
  the round owed after SRX, the payment before a switch, raised while a
  limit-class refresh is presented and held for three cycles, a stretched
  cycle of 15 ticks at 4x while disabled, whose units come out one per
  cycle, and no round owed and no refresh after an SRX with refresh off.

``refresh_carry_320``, ``refresh_carry_40``, ``refresh_carry_40_behind``
and ``refresh_carry_switch`` check the count of time against real time over
many self-refreshes, with two ranks. The testbench runs the reference clock
at exactly 24.576 MHz and the controller clock at the point's period in
whole picoseconds, and presents the edges of each cycle on ``i_ref_ticks``
four cycles later. Each rank enters and leaves self-refresh 120 times
(``i_rank_sr``, with ``i_srx``) after random waits of up to 30 ticks and
for up to 40 ticks, one in eight times for a few cycles only. Each SRE and
SRX is placed in the cycle that holds, or the cycle before, the first
reference edge after a random time, so that the edge takes any phase in its
cycle, and so that counting whole ticks makes the count fall behind by up
to a tick per self-refresh (``refresh_carry_320`` at 320 MHz and
``refresh_carry_40_behind`` at 40 MHz) or run ahead (``refresh_carry_40``).
``refresh_carry_switch`` runs 100 rounds in which both ranks enter
self-refresh, the clock stops for a stretched cycle of up to 0.25 us and
comes back at a random other point, both ranks leave, and each then takes
one more self-refresh at that point. An independent device count adds up the
normal-mode time of each rank from the start of the cycle after the first
enable and of the DFI cycle of each SRE and SRX (one cycle after
``i_rank_sr`` changes), and in every cycle the tests check that the time
held in the debt and accumulator (1,000 ticks a unit) is at most one tick
ahead of it and at most one tick and seven cycles behind (the bound of the
specification, Maintenance, Reference time, and the cycle in which the
testbench reads the registers), each widened by ``2 * sqrt(N + 1)``
cycles after ``N`` self-refreshes for the sampling, at the slowest point
used so far. All four fail on an RTL that counts the split periods as
whole ticks or not at all, where the count drifts by 45 to 146 ticks.

``refresh_poll_no_pace`` (two ranks) and ``refresh_poll_no_pace_one_rank``
run in all-bank mode at 40 MHz with ``rfcab`` of 300 tCK, which no mode
keeps pace with at 4x, and a scheduler model that also holds every command
to a rank for ``rfcab`` after its REFAB. Every rank goes to 4x and past its
postponement limit, where a limit-class REFAB follows each rest. The
temperature then falls three times: without audio, with audio pending in
almost every cycle, and with audio while the scheduler model decides every
limit-class request in the longest time (``c`` cycles, and ``c + F`` for an
MRR), so that other requests are decided while a late poll waits. The
tests time each poll of a rank in refresh miss in
ticks from the cycle in which its interval, counted from the settings, makes
it due, and check that it is not at ``MPRI_DRAIN`` before it has been due
for ``escalate_wait`` ticks nor at ``MPRI_LIMIT`` before 1,024 ticks, that
it is decided within 1,024 ticks plus ``d``, plus
1,024 ticks and ``d`` for each other late item that can hold the late window
first, where ``d`` is ``(R + 1) * (ceil(rfcab / 4) + 2) + 4`` cycles of the
most ticks per cycle (``(R + 1) * (c + F)`` cycles more in the third round),
and that every rank is back at 1x within as many
cycles as four times the poll interval and that bound in ticks, divided by
the most ticks per cycle. They leave out the debt, class and readiness
checks of the other tests, because a rank in refresh miss passes its
limit.

Two checks of the turn run in every test of this testbench. From the
cycle after a poll is first late and open until it is decided, a request
at ``MPRI_LIMIT`` must be presented in every cycle, whatever the audio.
The testbench takes the lateness from the unit, because its model does not
follow the late window. After a limit-class refresh, or the poll of a rank
in refresh miss, a rank that asks at the limit class (past its lead, out
of self-refresh and out of a rest) must be decided before the next
limit-class refresh of the same rank if it still asks then, unless the
waiting rank is in refresh miss and the other keeps pace at either of the
two refreshes, because a readout between them can end either miss. The
first check fails on an RTL that leaves a late poll out of the choice made
in an acknowledge cycle while audio is on its way, and the second on one
that never passes the turn on.

``refresh_miss_lead`` runs two ranks in all-bank mode at 40 MHz with
``rfcab`` of 160 tCK and reference ticks at the real rate of the point.
Rank 0 reads 4x, where ``rfcab`` is more than eight units, so it is in
refresh miss and a limit-class REFAB follows each of its rests, and rank 1
reads 1x. The scheduler model holds every command to a rank for ``rfcab``
after its REFAB. Every bank is then queued and audio is pending as in
``refresh_poll_audio``, with a poll every 200 ticks and a ZQ sequence every
9,000 ticks, so that rank 1 pays at the limit class between the REFABs of
rank 0 while its own polls and the ZQ steps go late beside the polls in
refresh miss. The scheduler model decides a limit-class MRR ``c + F``
cycles after it is presented and the next limit-class refresh of each rank
``c`` cycles after it, as in ``refresh_late_lead``. With every check of the
other tests on for rank 1, and the class allowed to rise at the late lead
while a late item or a poll in refresh miss can hold the late window, the
test checks that every limit-class refresh of rank 1 is decided at least
``DECISION_TO_DFI`` cycles before its debt would pass ``postpone_limit``,
that its debt never passes it, that no poll in refresh miss is at the limit
class before it has been due for 1,024 ticks, and that rank 0 takes at least
four polls in refresh miss. It fails on an RTL whose poll in refresh miss
goes to the limit class without the late lead.

``refresh_miss_share`` (two ranks, all-bank), ``refresh_miss_share_per_bank``
(two ranks, per-bank) and ``refresh_miss_share_one_rank`` take the reset
timing set at 40 MHz with ``refi_unit`` of 64 and every readout at 1x, so
every rank is in refresh miss (``rfcab`` of 359 tCK against eight units of
163 ns). Reference ticks come at the real rate of the point, every bank is
queued, the scheduler model holds every command to a rank for ``rfcab``
after its REFAB, and a poll falls due every 2,000 ticks. With every check of
the other tests on, including the class in the rest, the tests run 40,000
cycles and count the cycles in which queue work could reach each rank: the
rank is not within ``rfcab`` of a REFAB, no refresh of it at ``MPRI_DRAIN``
or above is presented, and none of its targets is kept free. They check
that every rank is free in at least a third of the cycles, that it is never
closed for longer than ``ceil(rfcab / 4) + c`` cycles, that it gets at
least half of ``40000 / (2 * ceil(rfcab / 4) + c)`` REFABs, and that it takes
at least two polls in refresh miss. All three fail on an RTL that requests
the REFABs of a rank in refresh miss back to back, where no rank is free in
any cycle.

``refresh_limit_write`` runs two ranks per-bank at 40 MHz with a pull-in
limit of 3 and a postponement limit of 8. After 3,000 idle cycles each rank
owes a self-refresh round, which pulls it in to a credit of 2. With no
refresh presented, PULLIN_LIMIT is written to 1. The test checks that the
round is still paid, that every debt is back within the new limit after
20,000 cycles and that no later pull-in passes it. Every bank is then
queued until each debt is 5, and POSTPONE_LIMIT is written to 2. The test
checks that every rank is back under the new limit within 400 cycles and
stays there, and allows the old class only for requests presented in the
two cycles after the write. It fails on an RTL that asserts the pull-in
limit against the debt as it stands, because the write leaves a credit of 2
over a limit of 1.

``refresh_limit_write_held`` first holds a refresh presented at a credit of
1, writes PULLIN_LIMIT from 3 to 1 in the next cycle and releases the
scheduler model a cycle after the write. The refresh must be withdrawn, so
no refresh of that rank is decided until its debt allows it, and the test
then goes on as ``refresh_limit_write``. It fails on an RTL that keeps a
held refresh after the pull-in limit is lowered under it.

``refresh_poll_audio`` (two ranks) and ``refresh_poll_audio_one_rank`` run
per-bank at 40 MHz and 1x, where every rank keeps pace, with
``escalate_wait`` of 400 ticks, a poll every 4,000 ticks and a ZQ sequence
every 6,000 ticks. Audio is pending in every cycle except single cycles
between bursts, so it never leaves a gap of three cycles. The tests count
the ticks of each poll and ZQ step from the cycle in which the settings make
it due. Over seven poll intervals they check that each rank takes at least
three late polls, that at least one ZQ sequence per rank completes, and
that every poll and ZQ step is decided within ``escalate_wait + 2048``
ticks, plus 1,024 ticks and ``(R + 1) * 2 + 4`` cycles for each other late
item that can hold the late window first, plus its own ``(R + 1) * 2 + 4``
cycles, with every check of the other tests on. Both fail on an RTL in
which audio holds back every poll or ZQ step below the limit class.

``refresh_zq_audio`` (two ranks) and ``refresh_zq_audio_one_rank`` run the
same audio with MR4 polling off and a ZQ sequence every 6,000 ticks. They
check that at least one sequence per rank completes and that every ZQ step
is decided within ``escalate_wait + 2048`` ticks and ``(R + 1) * 2 + 4``
cycles of the cycle in which it falls due. Both fail on an RTL that never
raises a ZQ step above ``MPRI_DRAIN``.

``refresh_late_lead`` (two ranks, 1x), ``refresh_late_lead_4x`` (two ranks,
4x) and ``refresh_late_lead_one_rank`` run per-bank at 320 MHz with the
reset-default timing set and reference ticks at the real rate of the point.
Early polls set the multiplier, then every bank is queued and audio is
pending as in ``refresh_poll_audio``, so that both ranks pay at the limit
class while their polls and ZQ steps go late. The scheduler model decides
every limit-class request at once, except that a late item is decided
``ceil((wait + 16) / 4)`` cycles after it is presented, plus ``F`` for an
MRR, and so is the next limit-class refresh of each rank after it, with the
per-bank ``wait`` of the limit lead and ``F`` as in the specification
(Maintenance, Poll in refresh miss). With every check of the other tests on, and the class allowed to
rise at the late lead while a late item can hold the late window, the
tests check that every limit-class refresh is decided at least
``DECISION_TO_DFI`` cycles before its debt would pass ``postpone_limit``,
that the debt never passes it, and that each rank takes at least two late
polls. They fail on an RTL whose limit lead does not count the late item.

``refresh_mid_lead`` (two ranks at 2x) and ``refresh_mid_lead_one_rank``
(one rank at 4x) take the timing set of ``refresh_long_lead``, where the
lead plus ``xsr`` is 20.0 and 22.2 units, with both limits at 32. A switch
payment raised at a debt of ``switch_threshold + 4`` with every bank queued
must end when the rank clears the blackout and the lead. A self-refresh
entry request made at the limit lead with nothing queued must be allowed
once the rank clears the lead plus ``xsr``. Both must happen before the
debt reaches the pull-in limit, and a round after SRX follows. Both tests
fail on an RTL that compares over 16 units only, which holds the switch and
the entry until the pull-in limit.

``refresh_no_pace`` (two ranks) and ``refresh_no_pace_one_rank`` run
per-bank at 40 MHz with ``pbr2pbr`` of 100 tCK, over one unit at 1x,
``rfcab`` of 200 tCK, ``xsr`` of 511 tCK, both limits at 8 and the switch
threshold at 0, so a rank never covers the blackout or the lead plus
``xsr`` and gains only by REFAB. From the limit lead, a switch payment and
then a self-refresh entry request must end once the pull-in limit leaves no
room for a REFAB, with no REFPB at ``MPRI_DRAIN`` or above in the payment
and none while the entry is held, and the round after SRX must be paid by
REFAB once the debt leaves room. Both fail on an RTL that counts such a rank
as able to pay at one unit of room.

A unit testbench drives ``bsl_init`` with stand-ins for the switch unit, the
power units, the scheduler with queue traffic and refresh, and the PHY
(``dv/unit/init``, ``dv/lists/unit_init.list``). The expected order, waits
and limits come from the settings and tables. In every test it checks that
no command reaches the DFI during DRAM reset, PHY start, training or a
granted window, that a grant outside a switch finds no data in flight and
follows the first cycle, from the twelfth of the drain on, in which the
status shows none, that the queue is held only after the refresh has been
paid, that a PHY master alone finds every bank closed, that a window at its
limit drops its acknowledge in the next cycle with one error event, and that
``o_window_late`` is set exactly while a PHY update or PHY master window
waits for its grant with its request high for ``response`` cycles or more,
or a controller update waits with ``response`` cycles or more passed since
it was forced. Every controller update starts its payment no earlier than
cycle 152 after the last cycle in which a window held its channel, the
cycle after the end of the gap. A controller update that nothing else holds
starts its payment within two cycles of the later of the end of that gap
and the reference tick that completes its interval, counted from the cycle
after its request. A forced update starts its payment in the cycle after
the later of the cycle in which it is forced and the end of the gap.

.. list-table::
   :header-rows: 1

   * - test
     - what it adds
   * - ``init_full_large``, ``init_full_small``, ``init_spec``,
       ``init_full_random_state``
     - the whole sequence with short waits and a random table, with the
       waits in ticks, resets during boot and in mid-sequence, the reset
       values at the real tick rate, and a start from random register
       contents
   * - ``init_train_fail_*``, ``init_timeout``, ``init_phy_error``
     - a failed training step, handshakes that never complete, PHY errors
       during and after power-up
   * - ``init_phyupd_*``, ``init_ctrlupd``, ``init_master_switch``,
       ``init_master_alone``, ``init_drain``
     - each window kind under traffic with refresh to pay, controller
       updates held off by queued audio until just before they would be
       forced and spaced by their interval, PHY
       master requests inside and outside a switch, drains with write data
       in flight for up to 30 cycles after the hold
   * - ``init_overrun``, ``init_stuck``, ``init_stuck_small``
     - windows that reach their limit, and requests held high that are
       ignored until the PHY drops them
   * - ``init_master_points_large``, ``init_master_points_small``
     - a PHY master request raised as a switch starts at each of the four
       points, with the reset PHY_MASTER.MAX, and dropped in cycle 94 of
       the window. The acknowledge must last ``ceil(96 / d) + 1`` cycles
       with one WINDOW error where that is shorter, 95 cycles without one
       at 320 MHz, and less than ``(96 + 2 * d) * 3.125`` ns. A PHY master
       alone at 40 MHz is still taken back after ``update_max`` controller
       cycles
   * - ``init_windows_random_*``
     - random windows of every kind, switches and queued audio on every
       channel, with a response time of 24 cycles so that some windows are
       late. Then every channel is left alone until it pays one controller
       update that nothing else holds, whose payment must start within 2
       cycles of the interval
   * - ``init_window_late_large``, ``init_window_late_small``
     - a payment that audio holds off until the window is late, with the
       late flag rising exactly ``response`` cycles after the request and
       the grant within the response time, the payment and the drain, a
       response time of 0, a PHY master alone that is late once its
       deferral ends, and a controller update whose payment is held off,
       which is granted only after it is forced and late
   * - ``init_ctrlupd_audio_large``, ``init_ctrlupd_audio_small``
     - an audio entry queued without a break and refresh held off, with a
       controller update interval of 60 ticks and a response time of 40
       cycles. Four updates per channel must each start their payment in
       the cycle after they are forced, go late exactly ``response`` cycles
       after that, and be granted within the response time, the payment and
       the drain from there, and so within the interval and that bound from
       the cycle in which they fell due
   * - ``init_ctrlupd_gap_large``, ``init_ctrlupd_gap_small``
     - the same settings with audio queued throughout. In three rounds a PHY
       update is requested three ticks before the controller update of
       channel 0 is forced, so the update is forced while the PHY window
       holds the channel. The update must start its payment exactly in
       cycle 152 after the last cycle of that hold, so it is not granted
       within the gap, and be granted within the response time, the payment
       and the drain from there. Both fail on an RTL that starts a forced
       update right after a PHY window

Audio rule tests
----------------

These tests are the lines of ``dv/lists/top_audio_rules.list``. Each runs
on both builds, with the power-up sequence and the device models' refresh
accounting, and the audio guard judges every one of them. The audio stream
below is a process that keeps a given number of 64-byte audio reads
outstanding on port 0, one block after another over the eight banks of
rank 0 of channel 0, on one row per bank, so that every bank of the rank
always has audio waiting.

The window tests take their bound from the PHY windows section of the
specification. The window threshold is the reset value (16) where the
threshold rule allows it and the largest value that the rule allows
otherwise. The grant bound is ``response + N * c + D + 5``, with ``c``,
``N`` and ``D`` computed from the timing set at the test's point, the
refresh mode, the number of ranks and ``refi_unit``. At 40 MHz and 4x the
reset ``refi_unit`` makes ``R * c`` longer than a unit, where the
specification gives no bound, so the test lengthens ``refi_unit`` in steps
of 64 until ``R * c`` is at most four fifths of a unit. The audio latency
bound is checked at both points.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checked
   * - ``audio_window_320``
     - per-bank refresh at 320 MHz and 1x, window threshold 16, response
       400 cycles, PHY windows of 40 ns. Best-effort traffic on every port
       and an audio stream of 12 reads. Four PHY update requests on channel
       0, 2,000 cycles apart, each once the device debt of rank 0 is above
       the threshold plus 1. A request still waiting at four times the
       bound has the audio stream stopped, so that the test ends
     - every grant, from the rise of the request to the rise of the
       acknowledge, within the bound, every audio read within 150 cycles,
       no device violation, the guard
   * - ``audio_window_40_4x``
     - as ``audio_window_320`` at 40 MHz after an MR4 readout of 4x, with a
       response of 60 cycles, temperature polls every 100 ticks and
       ``refi_unit`` lengthened as above
     - as ``audio_window_320``
   * - ``sw_hold_run``
     - all-bank refresh, switch threshold 0, the audio DMA at 150 MB/s each
       way, an audio stream of 4 reads and best-effort traffic. Four
       switches, alternately to 40 MHz and back to 320 MHz, each once the
       device debt of rank 0 is above 16 or after 40,000 cycles, so that
       every REFAB of the payment waits on audio and holds the real-time
       port
     - at least one run of two holds or more, every hold within 150 cycles
       plus the close term of the refresh unit's lead in cycles (rounded
       up) plus 4, no playback underrun and no capture overflow. A hold is
       a run of cycles in which the payment runs and both AR and AW ready
       of port 0 are low. A run is a chain of holds with at most eight
       accepting cycles between them. The test prints the longest hold,
       the longest run, the time of a run in which an audio address waited
       at the port (the audio DMA's stall over the run, measured against
       the 10 us FIFO), the longest wait of one address during a payment
       and the lowest playback level of the audio DMA
   * - ``sw_accept_cycle``
     - all-bank refresh, switch threshold 0, no pull-in and no traffic, so
       that idle rank 0 owes up to eight units. Switches from 320 MHz to
       160 MHz and back, each once the device debt is above 3. A control
       switch with no read times the payment's REFAB on the DFI from the
       request cycle, in which the APB write to SWITCH_CTRL completes. The
       other switches aim one audio read to rank 0 at an address handshake
       in the request cycle, and then 3, 4, 5 and 6 cycles before the
       REFAB's decision that the control measured, moving the launch after
       each attempt until the handshake lands
     - all five handshakes landed with a payment REFAB of rank 0 in the
       switch, at least one REFAB pushed later than in the control, the
       guard

Edge tests
----------

These tests check outcomes of the interface specification and the register
reference at the edges of normal operation. Each is a line of
``dv/lists/top_edge.list`` for both builds, with a fixed seed and a raised
watchdog, and each runs the power-up sequence and refresh accounting of the
maintenance tests.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checked
   * - ``top_edge_w_before_aw``
     - on port 0 and the last port, W beats of a burst offered 24 cycles
       before its AW, for lengths 1 to 64 beats, then runs of eight bursts
       whose W beats go back to back while their AWs trail at random gaps
       of up to 12 cycles. WLAST is set on the last beat only
     - no W beat is taken before or in the cycle of its AW handshake, one B
       per burst, and every burst read back as the reference model predicts
   * - ``top_edge_wlast_ignored``
     - as ``top_edge_w_before_aw``, with WLAST never set, set on every beat
       or set at random
     - beats counted from AWLEN, one B per burst, data as the reference
       model predicts
   * - ``top_edge_ref_enables``
     - random traffic with polls every 100 ticks and calibration every 300.
       REF_CTRL.ENABLE cleared for 25 us, TEMP_ENABLE cleared just after an
       MR4 read, ZQ_ENABLE cleared between a ZQSTART and its ZQLATCH, each
       set again afterwards
     - debt reads 0 and no refresh while ENABLE is clear, refresh resumes
       with the device models counting from zero, no poll while
       TEMP_ENABLE is clear, no ZQLATCH for the started calibration, the
       first ZQSTART after the bit is set again between the interval less
       two ticks and the interval plus the escalation wait, no device
       violation and no hang
   * - ``top_edge_phy_error_reset``
     - ``i_phy_error`` raised after traffic and held through a controller
       reset, with no initialization after it. A best-effort read offered
       in the first cycle after the reset and a second read behind it, and
       on port 0 a read held back one cycle and a write held back three.
       Then the error dropped, a second reset, power-up and traffic
     - the first read accepted in cycle ``t``, the first cycle after the
       reset, and the reads behind it in ``t + 1``. Every response SLVERR
       within ``2 * N + 200`` cycles of ``t + 2``, and the first SLVERR
       event captured is the port 0 read of ``t + 1``, because the read of
       ``t`` raises none. IRQ_STATUS.PHY set after the first reset and
       clear after the second, then clean traffic
   * - ``top_edge_qos_weight``
     - saturating random traffic from every best-effort port, 40 random
       QOS weight writes 1 to 60 cycles apart, then weights 15 and 1 held
       for 15 us each way round
     - every best-effort port completes bursts under each held setting,
       data as predicted and no hang. The completion counts are printed,
       because the register reference bounds only the grants in a turn
   * - ``top_edge_reset_handshake``
     - a controller reset asserted as the clock generator takes the
       request of a switch to point 3, and another while the PHY relocks
       for a switch to point 1 through self-refresh
     - after each, the boot handshake returns the clock to 320 MHz,
       power-up through the registers completes, and a write and read-back
       on every port and random traffic run clean. A switch to point 2
       and back ends the test
   * - ``top_edge_first_cycle``
     - a controller reset in traffic, then an AR and an AW on every port
       and an APB access phase all in the first cycle after it, twice (an
       APB write of IRQ_ENABLE, then a read of ID)
     - every AR and AW accepted in that cycle and served once power-up
       completes, the APB access completed in it without PSLVERR, the
       written value read back and the ID value returned

Feature tests
-------------

These tests exercise the address map, the page policy, dual issue, the
starvation timers, tRPab and the channel of the error capture through the
registers and the AXI ports. Each is a line of ``dv/lists/top_feature.list``
for both builds, except two that run on the large build only:
``top_feat_urgency``, which needs two best-effort ports besides the victim,
and ``top_feat_err_channel``, which needs two channels. Each runs the
power-up sequence and refresh accounting of the maintenance tests. The tests
read the commands of every channel from the DFI outputs, and an open row is
taken from the last ACT to its bank.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checked
   * - ``top_feat_addr_map``
     - before any traffic, AMAP0 and AMAP1 set to 4 Gb with bank hashing on,
       two column bits at bit 5, the bank at bit 7, then the channel and
       rank bits, the other four column bits and the row. A 32-byte write
       to address zero and to a walking one on every address bit below the
       capacity, and to 24 random addresses, then a read of each
     - the registers read back as written, every WR and RD lands on the
       channel, rank, bank, row and column that the decode rules of the
       specification give (bank XOR the three low row bits), no command is
       left over or missing, the data comes back as written, and a read at
       the 4 Gb capacity returns DECERR
   * - ``top_feat_page_policy``
     - refresh, MR4 polling and ZQ off. Single reads to fresh rows of one
       bank with PAGE_IDLE at 48 and 120, two pairs of reads to two rows of
       bank 2, a read of a fresh row, then two reads of that row again
     - an open-predicted bank is closed 48 to 52 (120 to 124) cycles after
       its read, and after each conflict, the fresh row and the first
       reopen the bank closes within 40 cycles. The second reopen turns the
       predictor back to open, so the bank stays open 120 to 124 cycles
   * - ``top_feat_dual_issue``
     - 4,000 cycles of random 64-byte reads and writes from every
       best-effort port over three rows of every bank, rank and channel,
       with refresh on
     - at least one cycle decides two commands, no cycle decides more, no
       two commands of a cycle are linked as the scheduler specification
       defines it, and no command starts inside the CA slot (2 or 4 tCK) of
       the one before it. The pairs seen are printed by kind
   * - ``top_feat_urgency``
     - AGE_LIMIT 255, PAGE_IDLE 255 and weights 1, 15 and 15. Ports 2 and 3
       keep 64-byte row hits to bank 4 of channel 0 queued, and port 1 reads
       another row of that bank eight times. A run with a starvation limit
       of 1,023, then one with 16. A port 1 read still waiting after 4,000
       cycles stops the hits
     - the first run must show a port 1 read waiting at least 255 cycles,
       so the traffic starves it. In the second run every port 1 read must
       complete in under 255 cycles, because an urgent entry takes the aged
       class from its admission
   * - ``top_feat_rpab_exact``
     - all-bank refresh and PAGE_IDLE 255, with 40,000 cycles of random
       reads and writes to two rows of six banks of every rank, so that
       each refresh finds several banks open
     - at least one PREA is sent and at least one command comes at exactly
       tRPab after it, by the device model's exact-minimum count. The
       device model checks every other spacing as a minimum
   * - ``top_feat_err_channel``
     - MR4 polled every 100 reference ticks. The device model of channel 1
       alone is given the code 0x00, which matches no temperature table
       entry. Once the capture has been read, channel 1 is given 0x03 again,
       TEMP_MISS is cleared, and the same is done on channel 0
     - IRQ_STATUS.TEMP_MISS rises within four poll intervals plus 20 us. The
       TEMP_MISS capture holds the channel in ADDR, ADDR_HIGH clear, in PORT
       the rank of the first MR4 readout of 0x00 by the device model, and
       0x00 in INFO. After the restore and the clear, TEMP_MISS stays clear
       for two poll intervals

``top_feat_urgency`` does not measure the arbiter's bound of
``starve_limit + 4 * B + 1`` open cycles, because an open cycle depends on
the queue's free count, which the ports do not show. The arbiter testbench
checks that bound.

Results
~~~~~~~

The results below come from ``make test`` on the lines of
``dv/lists/top_feature.list`` with ``JOBS=2``.

.. list-table::
   :header-rows: 1

   * - test
     - small build
     - large build
   * - ``top_feat_addr_map``
     - pass, 55 of 55 writes and reads placed
     - pass, 55 of 55 writes and reads placed
   * - ``top_feat_page_policy``
     - pass, open pages closed 49 and 121 cycles after the read,
       closed-predicted pages 7 to 8 cycles after it
     - pass, the same gaps
   * - ``top_feat_dual_issue``
     - pass, 25 cycles with two commands
     - pass, 202 cycles with two commands
   * - ``top_feat_urgency``
     - not applicable, large build only
     - pass, worst port 1 read 386 cycles with a starvation limit of 1,023
       and 80 cycles with 16
   * - ``top_feat_rpab_exact``
     - pass, 38 of 38 PREAs followed at exactly 27 tCK
     - pass, 127 commands at exactly 27 tCK after 138 PREAs

``top_feat_urgency`` needs the aged entries' stop on younger hits. Without
it, bank 4 keeps its row open under the hits, because with the
reset-default set a BL32 RD needs 18 tCK before a PRE (``rtp`` of 10 plus 8)
and the next BL32 RD only 16 tCK (``ccd``).

``top_feat_addr_map`` checks where each access is placed, not only its data,
so a map with BANK_HASH clear fails it on the first WR.

Refresh rule tests
------------------

These tests check the temperature multiplier, the refresh modes and the
switch payment against the device model's refresh accounting. They are the
lines of ``dv/lists/top_refresh_rules.list`` and run on both builds, except
``aimed_pair_*``, which needs two ranks and runs on the large build only.
Each runs the power-up sequence, and the device model's grace is one
reference tick and four cycles of the slowest point the test uses (53.2 ns
at 320 MHz, 140.7 ns at 40 MHz). MR4 codes 0x05, 0x03 and 0x01 read as 4x,
1x and 0.25x, and a test waits until REF_STATUS shows the shift on every
rank before it goes on.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checked
   * - ``temp_drift_load_40``, ``temp_drift_load_320``
     - per-bank refresh at 40 or 320 MHz, polls every 50 ticks, escalation
       after 8 ticks, saturating traffic. Twelve pairs of a code for 4x and
       3 us, then a code for 0.25x and 16 us
     - no device violation, the highest and lowest device debt printed
       against both limits
   * - ``temp_drift_pd_40``, ``temp_drift_pd_320``
     - the same with no traffic and power-down after 16 idle cycles, and
       8 us at 0.25x, so that every rank pulls in to the floor before the
       next rise is read
     - the same
   * - ``switch_poll_rise``
     - per-bank refresh, default limits and threshold, polls every 50 ticks,
       saturating traffic. Eight times: a code for 1x, a wait until the
       debt of channel 0 rank 0 reaches the switch threshold, a code for 4x,
       and a switch requested as soon as the next poll of that rank is on
       the DFI (3 cycles later), to 40, 80 or 320 MHz
     - no MR4 poll on the DFI from the fourth cycle after the request's
       write to the last MRW of the switch, the device debt of every rank at
       the clock hold at most one above its payment target (the threshold,
       or ``postpone_limit - 19`` for a rank at 4x where that is higher),
       rank 0 at shift +2 after the switch, no device violation
   * - ``pbr_largest_4x``
     - pbr2pbr 127 and tRFCpb 255 tCK at 40 MHz and 4x, nominal values at
       the other points, traffic. Six rounds of 8 us, a PHY update of
       100 ns, a switch to 320 MHz and back
     - every switch and window completes, at least one REFAB outside the
       switches, no device violation
   * - ``rfcab_miss``
     - tRFCab of eight units at 40 MHz and 4x (156 tCK), traffic for at
       least 20 us, device accounting off
     - IRQ_STATUS.REF_MISS set within 40 us, the error's INFO at shift +2,
       every request completes, and a fall to a 1x code read by every rank
       within 40 us while the set is still in force
   * - ``switch_debt_40``
     - per-bank refresh, postponement limit 64, switch threshold 40 (the
       smallest legal value), audio
       DMA and saturating traffic. Four times: at 40 MHz until the debt of
       channel 0 rank 0 reaches 62, then a switch to 320 MHz
     - each switch at most 10 us from the request to the release, no
       playback underrun, no device violation
   * - ``pb_nominal_4x_40``, ``pb_nominal_4x_320``
     - nominal values at 40 or 320 MHz and 4x, traffic for 40 us
     - REFPB and no REFAB on the DFI outside switches, no device violation
   * - ``aimed_pair_least``, ``aimed_pair_most``
     - pbr2pbr 4 or 127 tCK at 40 MHz and 4x. A write of 64 bytes to a
       row of rows 600 to 663 of the refresh candidate of each rank of
       channel 0, read through a probe, or of the next bank owed in its
       round, whenever the target changes or 8 cycles after the last, for
       60 us
     - the highest device debt at or below the postponement limit, no
       device violation

Late maintenance tests
----------------------

These tests are the lines of ``dv/lists/top_late.list`` and run on both
builds with the power-up sequence, at 320 MHz with the reset-default timing
set and ``escalate_wait`` of 8 ticks. The audio stream keeps 40 reads
outstanding on port 0, one 64-byte block after another over the eight banks
of rank 0 of channel 0, so that ARVALID of port 0 never falls for three
cycles, and the other ports send random reads and writes. Each test fails
if ARVALID falls for three cycles or more.

The testbench records the controller cycle of every reference edge from
time zero. An item that falls due ``n`` ticks after the refresh unit starts
counting is taken as late in the fifth cycle after the ``n + escalate_wait
+ 2048``-th edge after initialization completed, or after the decision of
the step before it. Where the polls of two ranks fall due together, the
one decided second is taken as late no earlier than 1,024 ticks after the
decision of the first, because it counts its last 1,024 ticks only while
it holds the refresh unit's late window. A rank whose poll of the round
before was still waiting when the next one fell due owes that poll once
more, so its MRR is searched after the one that the round before took, and
it is taken as late ``escalate_wait + 2048`` ticks after the decision of
that MRR. This is the latest cycle in which an item can go late, so a
measured time from lateness to the DFI can be short by up to a tick, and is
negative for an item decided before it. Audio reads that are outstanding at
the decision of a late MRR or ZQ step are
counted apart, because the audio latency bound does not cover them. Every
other audio read must complete within 150 cycles.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checked
   * - ``maint_zq_audio``
     - temperature polling off, ``zq_interval`` 200 ticks (raised to its
       largest value once the first ZQ start is on the DFI, so that one
       sequence runs), the audio stream and best-effort traffic
     - every ZQ start and latch of every rank of channel 0 on the DFI, each
       within the late poll bound of the specification's Late poll and one
       more ``c + F`` of the cycle in which it is late, no device violation,
       the guard. The test prints each step's time from lateness to the DFI
   * - ``maint_poll_late_audio``
     - ZQ off, MR4 polled every 2,200 ticks, three polls under the audio
       stream and best-effort traffic
     - every poll of every rank of channel 0 late, its MRR on the DFI within
       ``(R + 1) * (c + F) + DECISION_TO_DFI`` cycles of the cycle in which
       it is late (specification, Late poll), the worst audio read that no
       late poll passed within 150 cycles and the worst one that a late poll
       passed within 203 cycles, no device violation, the guard
   * - ``maint_poll_late_limit_4x``, ``maint_poll_late_limit_1x``
     - ZQ off, the MR4 poll read at 4x (or 1x) before the audio starts
       with a poll interval of 100 ticks, which is then set to 2,200 ticks.
       The audio stream keeps every bank of rank 0 busy, so that its
       refreshes wait for the limit class. Six late polls, each with an
       escalation wait chosen so that the poll goes late 0, -1, +1, -2, +2
       and -3 ticks from the reference edge of a limit-class refresh of
       channel 0 that the testbench predicts from the last ones, which it
       reads from the refresh unit's request. The escalation wait aims the
       poll that goes late first in its round, which in the large build is
       the poll of rank 1 while rank 0 still owes its poll of the round
       before
     - the device model never sees the postponement limit passed, the MRR
       of every rank within the late poll bound, at least one aimed poll
       that goes late while a limit-class refresh of channel 0 waits or
       reaches the limit class, the worst audio read that no late poll
       passed within 150 cycles, the guard. The test prints the least time
       left before the limit, the highest debt per rank, and at 4x the
       cycle in which the device model takes the new rate and the cycles
       between which REF_STATUS first shows it

Late window, poll and controller update tests
---------------------------------------------

These tests are the lines of ``dv/lists/top_release.list`` and run on both
builds with the power-up sequence. The audio stream is the one of the audio
rule tests, and each bound below is computed from the timing set in force,
the number of ranks and the refresh settings that the test programs.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checked
   * - ``audio_window_late_refab``
     - the reset timing set and refresh settings at 320 MHz (window
       threshold 12, postponement limit 32, ``refi_unit`` 191), polls every
       100 ticks, escalation after 8 ticks, response 400 cycles, PHY
       windows of 40 ns. MR4 readouts of 2x for the first two windows and
       4x for the last two in the large build, and of 4x for all four in
       the small build, each read with the audio stream stopped, because a
       poll never passes waiting audio. Best-effort traffic on every port
       and an audio stream of 12 reads. Four PHY update requests on channel
       0, 2,000 cycles apart, each once the device debt of rank 0 is above
       the threshold plus 1
     - the specification pays the late payment with REFAB at each window's
       multiplier, every grant within ``response + N * c + D + 5`` with the
       all-bank terms of the PHY windows section, at least one window late
       with a REFAB on channel 0 after it went late, every audio read within
       150 cycles, no device violation, the guard. The test prints each
       window's grant time, its REFABs after it went late and its worst
       audio read
   * - ``maint_poll_no_pace``
     - 40 MHz and an MR4 readout of 4x, then a set with ``rfcab`` of ten
       units (195 tCK), ``pbr2pbr`` 127 and ``rfcpb`` 255 committed and put
       in force by a switch to 320 MHz and back, so that neither refresh
       mode keeps pace on any rank. Polls every 200 ticks. Best-effort
       traffic on every port and audio reads on port 0 (one every 40
       cycles, at most two outstanding). The device accounting and the
       audio guard are off, because the DRAM cannot be refreshed in time.
       After REF_MISS, 30 us and one poll wait at 4x, then a code for 1x
     - IRQ_STATUS.REF_MISS within 40 us, at most one poll interval plus the
       poll wait between two MR4
       polls of a rank from one interval after the miss was seen, and from
       the fall to the next poll of every rank, where the poll wait is
       1,024 ticks and the bound of the specification's Poll in refresh
       miss for the poll and for each other late item of the channel, plus
       5 cycles, every rank at shift 0 in
       REF_STATUS within 20 us, then every request completes and a switch
       to 320 MHz ends, no device violation
   * - ``maint_ctrlupd_audio``
     - controller updates every 100 ticks with ``update_max`` 20, response
       400 cycles, window threshold at the largest that the threshold rule
       allows at 320 MHz and 1x. Two intervals on an idle channel, then the
       audio stream of 12 reads and best-effort traffic on every port for
       three times the gap bound
     - at least one update on the idle channel and one under audio, every
       time from one controller update request to the next, counted from
       the last request before the audio and up to the end, within ``2 *
       TICKS + 2`` ticks plus the PHY update grant bound (specification,
       Controller update deferral), every audio read within 150 cycles, no
       device violation, the guard
   * - ``maint_ctrlupd_audio_late``
     - as ``maint_ctrlupd_audio`` with the reset window threshold (12), so
       that a forced update pays refresh of the audio rank and goes late
     - as ``maint_ctrlupd_audio``, and at least one refresh that the guard
       passes as a late payment

Map, interrupt, limit and sleep tests
-------------------------------------

These tests are the lines of ``dv/lists/top_gaps.list``. Each runs the
power-up sequence and the device models' refresh accounting, and the audio
guard and the reference model judge every one of them.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checked
   * - ``top_map_bursts``
     - the map of ``top_feat_addr_map`` (4 Gb, bank hashing on, every field
       moved) programmed before any traffic. Two 64 KB regions, at the
       bottom and at the top of the capacity, preloaded, then four rounds of
       60 random bursts per port over them (INCR, WRAP and FIXED of every
       size, unaligned starts, random strobes, four reads and four writes
       outstanding per port), then 300 random 32- and 64-byte reads, writes
       and masked writes from every port on six hot blocks, then both
       regions read back
     - every read returns what the reference model predicts, every
       response in order per ID, no device violation, and a read at the
       capacity returns DECERR
   * - ``top_irq_errors``
     - the same map, every interrupt enable off and every status cleared.
       A DECERR read from every port, one at a time, then a DECERR write
       at an address with bit 32 set after the clear. A WRAP write of 3
       beats and a reserved-type read for SLVERR. The enables of DECERR and
       SLVERR written on and off, then clean traffic. Then MR4 polls every
       100 ticks and the code 0x07, which matches the out-of-range entry,
       on channel 0, then 0x03 again
     - each status bit set with its enable off and the output low, the
       output high one cycle after the access phase of the enable write and
       low one cycle after that of the clear or of the enable's removal.
       The DECERR and SLVERR captures hold the first burst's address,
       ADDR_HIGH, port and ID over the later events, and a DECERR after the
       clear is captured anew. TEMP_RANGE rises without TEMP_MISS within
       four poll intervals plus 20 us, with channel 0 in ADDR, the rank of
       the first MR4 readout of 0x07 in PORT and 0x07 in INFO, and stays
       clear for two poll intervals after the restore
   * - ``top_queue_settings``
     - the audio DMA at 150 MB/s each way and the best-effort ports
       saturating as in ``top_r6_audio_latency``, for 6,000 cycles under
       each of seven QUEUE settings in turn (RT_RESERVED, WR_HIGH_WM,
       WR_LOW_WM): 4, 5, 1; 0, 5, 1; 1, 15, 15; 4, 0, 0; 2, 1, 15; 2, 15, 0;
       and the reset value 2, 5, 1. Each setting is written while no
       traffic runs
     - QUEUE reads back as written, every burst completes within the
       drain bound and reads back, no playback underrun, and every audio
       read within 150 cycles wherever RT_RESERVED is at least 1. With
       RT_RESERVED at 0 the worst audio read is printed only, because the
       interface specification bounds only bursts that fit the reserve
   * - ``top_starve_limits`` (large build)
     - weights 0, 15 and 15, ports 2 and 3 saturating channel 0 and the
       audio DMA running, while port 1 keeps two reads outstanding, for
       12,000 cycles under each pair of STARVE_LIMIT and AGE_LIMIT in turn:
       1,023 and 255, 0 and 0, 1,023 and 0, 0 and 255
     - QOS reads back as written, no port 1 read waits more than
       ``4 * (STARVE_LIMIT + AGE_LIMIT) + 4000`` cycles, which is a progress
       bound of the test and not a figure of the specification, port 1 is
       served under every pair, and the worst port 1 read is printed
   * - ``top_switch_asleep``
     - power-down after 16 idle cycles and self-refresh after 24 idle
       ticks, a 16 KB region preloaded. Sixteen rounds of 24 random bursts
       of every type per port, a drain, then a switch to a random other
       point with or without self-refresh and an MRW table of 0 to 8
       entries (empty every third round). In turn the switch is requested
       once every rank is in self-refresh, once every rank is in power-down
       or self-refresh but not all in self-refresh, once every rank is in
       self-refresh with a read offered together with the request, and
       right after the drain. After each switch a write and its read-back
       on every rank of every channel, and at the end the region read back
     - every switch ends within 30 us with the checks of the switch tests,
       where a rank that already sleeps in self-refresh at a switch through
       self-refresh counts as having entered it, because it gets no second
       SRE. At least two switches are requested from each of the three
       sleeping states. The data reads back as the reference model
       predicts, with no device violation
   * - ``top_switch_bursts``
     - a 16 KB region preloaded, then random bursts of every type, size and
       strobe pattern from every port kept in flight over it, up to three
       queued per port, while twelve events come 800 to 3,000 cycles apart:
       eight switches to random points with a random self-refresh choice
       and MRW tables of 0 to 8 entries, and four PHY windows of 40 ns on
       channel 0, updates and master windows in turn, with PHY_MASTER.DEFER
       at 16 ticks so that a master window between switches runs alone.
       Then the region is read back at point 0
     - every switch ends within 30 us with the checks of the switch tests,
       every window is granted within 20,000 cycles, every read returns what
       the reference model predicts, no device violation, and the switch
       unit's assertions, among them its bound on a real-time port hold
       after the held audio has issued
   * - ``top_switch_bursts_audio64``
     - as ``top_switch_bursts``, with the audio port kept to 64-byte reads
       and writes, at most two outstanding each way, so that its bursts fit
       the queue reserve
     - as ``top_switch_bursts``
   * - ``top_ref_reset_switch``
     - the bursts of ``top_switch_bursts`` over another region. Six
       reference resets of 2 to 5 us, each with a switch to a random point
       through self-refresh or not: the reset asserted first and the switch
       requested inside it, the switch requested first and the reset
       asserted 0 to 1.5 us into it, and the reset held through a whole
       switch, twice each. A read offered in the cycle after each release
     - every switch ends within 30 us with the checks of the switch tests,
       each read completes, STATUS.REF_FAULT falls within 2 us of the
       release, IRQ_STATUS.REF_FAULT is set, the region reads back as the
       reference model predicts, the device models' refresh accounting and
       the audio guard hold

Refresh soak tests
------------------

These tests are the lines of ``dv/lists/top_soak.list``. Each runs the
power-up sequence and the device models' refresh accounting with a grace of
one reference tick and four cycles at 40 MHz (140.7 ns), and prints the
device debt of every rank, owed in real time less issued, with its lowest
and highest value since the last print. The device debt is taken from the
time that the model gives before the postponement limit. The self-refresh
and reference-fault tests program per-bank refresh, ``refi_unit`` 64 (a unit
of 163 ns at 1x), a pull-in limit of 1 and the smallest postponement limit at
which a refresh raised at a debt of one still has the limit lead of 40 MHz
at 1x (4 in the small build, 6 in the large one), so that a drift of the
refresh unit's count against real time reaches a limit soonest.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checked
   * - ``soak_sr``
     - self-refresh after 8 idle ticks, power-down off. 100 rounds: every
       rank enters self-refresh by its idle timer, each rank is woken by one
       read in turn, and one random 64-byte read or write per rank follows.
       Two legs of rounds at 320 MHz and two at 40 MHz alternate, with
       switches through self-refresh between them and back to 320 MHz at
       the end. The small build runs 40 rounds of each 50 at 320 MHz and the
       large build, which simulates several times slower, 15. Before a
       switch, idle entry is turned off and every sleeping rank is woken, so
       that the switch makes the entries. The testbench measures the cycles
       from a wake read to its SRX and launches the next wake read of the
       rank so that the SRX lands in the DFI cycle that holds a reference
       edge. For every SRE and SRX it takes the split that the
       specification (Maintenance, Temperature multiplier) gives, from the
       last reference edge before the SRE's DFI cycle to the SRE, and from
       the period start of the first edge in or after the SRX's DFI cycle to
       the SRX, and prints the sum per rank every five rounds
     - no device violation, every rank at least 100 SRE, no SRX of a rank
       that no read, wake or switch asked for
   * - ``soak_ref_fault``
     - 32 resets of the reference domain alone, 16 at 320 MHz and 16 at
       40 MHz after a switch through self-refresh, of 1 to 200 ticks, each
       asserted 0.3 to 1.3 us into random traffic and followed by 1.5 us
       idle, in which refresh pulls in to its limit
     - IRQ_STATUS.REF_FAULT after every reset, no device violation, the
       debt printed after every reset
   * - ``soak_ref_miss``
     - large build. At 40 MHz, ``rfcab`` 511 tCK, ``pbr2pbr`` 20 tCK,
       ``refi_unit`` 160, limits +16 and -8, MR4 polled every 300 ticks and
       escalated after 50. Random 64-byte reads, six queued per port, from
       ports 2 and 3 to rank 1 of channel 0 and from port 1 to channel 1,
       until a refresh of rank 1 reaches the limit class. Then every MR4 poll of
       rank 0 reads a 4x code and every poll of rank 1 a 1x code: the
       testbench follows the refresh unit's MRR request and its decision,
       and changes the device model's code after each MRR reaches it. At 4x
       ``rfcab`` is over eight units and rank 0 is in refresh miss, while
       rank 1 keeps pace by either mode at 1x. Six polls of rank 0 follow.
       The device models run with ``+expect_violations=0`` and the test
       judges their crossings per rank
     - IRQ_STATUS.REF_MISS set once, the interrupt output high, the capture
       of source REF_MISS with channel 0 in ADDR, rank 0 in PORT and shift
       +2 in INFO, rank 0 at shift +2 and rank 1 at 0 after the polls, at
       least six polls of rank 0 on the DFI, a limit-class refresh of rank 1
       during the polls, no device rank past its pull-in limit, no device
       rank other than rank 0 of channel 0 past its postponement limit, and
       no other device violation

Fault cases
-----------

These tests are the lines of ``dv/lists/top_faults.list``, each in both
builds. They run the power-up sequence and the device models' refresh
accounting, and are written from the ports and the registers alone.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checked
   * - ``top_fault_ref_miss_traffic``
     - REF_CTRL with ENABLE and PER_BANK, TEMP_ENABLE off and REFI_UNIT 64,
       the reset timing set left in every slot, then a switch to point 3,
       where ``rfcab`` (2.24 us) is above eight units (1.30 us). After
       REF_MISS, 10 bursts of 64 bytes on every port. The device model's
       accounting and the audio guard stop before the switch, because the
       DRAM cannot be refreshed in time there
     - REF_MISS set within 100 us, every burst complete within 40,000
       cycles (the time taken is printed), REFABs of a rank no closer than
       ``rfcab``, no device violation
   * - ``top_fault_lat_saturated``
     - CNT_CTRL.START, one single-beat read on every port with RREADY low
       for 66,000 cycles, then CNT_CTRL.SNAPSHOT
     - the worst read latency of every port reads 65,535 and
       CNT_STATUS.SATURATED has bit ``2p`` set for every port ``p``
   * - ``top_fault_pay_hold``
     - the reset set in every slot and the reset refresh settings. Random
       bursts from the best-effort ports and audio reads and writes of one
       to four 16-byte beats with at most three open, while ten switches to
       random points with random self-refresh choice and MRW tables of 0 to
       8 entries come 800 to 3,000 cycles apart
     - no assertion fails and the audio guard flags nothing. Every run of
       cycles in which port 0 holds AWREADY and ARREADY low before the
       clock step of a switch ends at most
       ``ceil((close + max(rfcab, rfcpb, pbr2pbr)) / 4) + 4`` cycles (120
       with the reset set) after the last DFI column command that can serve
       the audio bursts that port 0 had accepted when the run began, on
       either channel. A read piece that needs no column command counts at
       its last R beat. A run that ends within 2 cycles of the switch
       leaving the drain (STEP 2 in SWITCH_STATUS) counts as a drain hold,
       and neither it nor a run that the clock step cuts short is judged
   * - ``top_fault_pay_hold_audio32``
     - as ``top_fault_pay_hold``, with audio reads of 1 to 32 beats
     - as ``top_fault_pay_hold``
   * - ``top_fault_pullin_write``
     - all-bank refresh with PULLIN_LIMIT 3, ports idle for 3,000 cycles,
       then REF_LIMITS written with PULLIN_LIMIT 1 just after a REFAB has
       left a credit of 2. Idle, traffic and idle again for 21,000 cycles.
       The device models take the new limit four cycles after the write
     - the write is taken without an assertion failure, no device
       violation, and the credit is within the new limit at the end
   * - ``top_fault_master_switch_40``
     - the nominal sets and tables, a PHY relock of 2 us and the reset
       PHY_MASTER. At point 3 under traffic, the PHY raises its master
       request in the cycle in which the SWITCH_CTRL write starts a switch
       to point 0, and drops it 94 cycles of point 3 after the acknowledge
     - the window is granted in the switch and taken back with a WINDOW
       error (channel 0, PHY master) once its count in 320 MHz cycles
       reaches PHY_MASTER.MAX, so the acknowledge is high for exactly
       ``ceil(MAX / d) + 1`` cycles (13 at 40 MHz, 25 at 80 MHz), and the
       blackout is at most 4 us
   * - ``top_fault_master_switch_80``
     - as ``top_fault_master_switch_40``, in a switch from point 2 to
       point 3, with the request dropped 94 cycles of point 2 after the
       acknowledge
     - as ``top_fault_master_switch_40``
   * - ``top_fault_master_switch_40_short``
     - as ``top_fault_master_switch_40``, with the request dropped 8 cycles
       of point 3 (64 cycles at 320 MHz) after the acknowledge
     - the window is granted in the switch, no WINDOW error, the
       acknowledge is high for at most 13 cycles and the blackout is at
       most 4 us
   * - ``top_fault_pay_stream``
     - the reset set in every slot and the reset refresh settings, random
       self-refresh choice and MRW tables of 0 to 8 entries with waits of up
       to 6 cycles. At point 3, port 0 alone keeps six audio bursts open on
       three banks and two rows of rank 0 of channel 0 (INCR, WRAP or FIXED,
       1 to 32 beats, narrow and unaligned, reads and writes in turn),
       offering a new one in 30% of the cycles while fewer are open, with
       RREADY and BREADY high. Under this stream, four switches from point 3,
       one to each of points 0, 1 and 2 in random order and a fourth to a
       random one of them, each followed by a switch back to point 3. A
       switch that misses its bound stops the stream and ends the test once
       it has ended
     - every switch ends, with SWITCH_STATUS.BUSY low, within 206.6 us of
       its request (REF_ESCALATE of 2,048 ticks, the audio's 2,048 ticks
       and 40 us). The time of each
       switch, the longest run of cycles with AWREADY and ARREADY of port 0
       both low, REF_STATUS.DEBT of rank 0 of channel 0 at the request and
       after the switch, and its highest debt by the device model in the
       switch are printed. No assertion fails, the reference model and the
       audio guard flag nothing and the device models report no violation
   * - ``top_fault_pay_stream_one``
     - as ``top_fault_pay_stream``, with one audio burst open instead of six
     - as ``top_fault_pay_stream``

Escalated switch payments
-------------------------

These tests are the lines of ``dv/lists/top_escalate.list``. They run the
power-up sequence and the device models' refresh accounting, and follow
SWITCH_STATUS.STEP through every switch. The payment steps of each switch
are summed, and once the sum is past REF_ESCALATE and 2,048 ticks by one
tick for each payment step and six cycles, port 0 must hold AWREADY and
ARREADY low in
every later cycle of the payment step. They must also stay low in every
later payment, drain and precharge step of the switch, returns from the
precharge included, from the cycle after the step begins until it ends, so
the port takes no address until the switch leaves the precharge for the
self-refresh entry or the pause. An escalated payment step must then end
within ``ceil(U / n)`` payment steps ``s`` of the moment at which every
burst that port 0 had accepted at the escalation or the return has
completed, with ``U`` at its largest, ``postpone_limit`` less the payment
target, and ``s`` and ``n`` as in the switch-time table of the
specification. A setting in which ``s`` is not shorter than eight units has
no such bound, and the step is only reported.

The stream tests leave the reset set in every slot unless they say
otherwise, and keep six bursts open on port 0 alone (INCR, WRAP and FIXED,
1 to 32 beats of any size and alignment, half reads and half writes, three
banks and two rows of each named rank), offering one in 30% of the cycles
that have room. The stream runs 20 us at 40 MHz before each switch to
point 0, 1 or 2, and each switch is followed by one back to point 3. A
switch that has not ended after REF_ESCALATE, 2,048 ticks, the escalated
steps and 300 us more is a failure, and the test then stops the stream and waits
400 us more, printing the debt of every rank and the REFABs of channel 0.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checked
   * - ``top_esc_short_0``, ``top_esc_short_1``, ``top_esc_short_8``,
       ``top_esc_short_64``
     - REF_ESCALATE of 0, 1, 8 or 64 ticks and the nominal sets. Twenty
       switches to random points with random self-refresh choice and MRW
       tables of 0 to 8 entries, 1 to 5 us apart, with the audio DMA and
       saturating best-effort traffic, and every switch out of 40 MHz
       requested once the debt of channel 0 rank 0 reaches
       ``postpone_limit - 2`` (or after 100 us)
     - the escalation rules above, every switch from the request to the
       release seen through SWITCH_STATUS within the audio FIFO of 10 us,
       every blackout at most 4 us, no playback underrun
   * - ``top_esc_return``
     - the stream on rank 0 of channel 0 with the reset refresh settings,
       switching until two switches have gone back from the precharge to
       an escalated payment, or 40 switches
     - the escalation rules above, every switch ends, and at least one
       return to the payment after its escalation is seen
   * - ``top_esc_allbank``
     - as ``top_esc_return`` with all-bank refresh and six switches
     - the escalation rules above and every switch ends
   * - ``top_esc_ranks``
     - as ``top_esc_allbank`` in per-bank mode, with the stream on both
       ranks of channel 0 (large build only)
     - as ``top_esc_allbank``
   * - ``top_esc_channels``
     - as ``top_esc_ranks``, with the stream on rank 0 of both channels
       (large build only)
     - as ``top_esc_allbank``
   * - ``top_esc_rfcab_most``
     - as ``top_esc_allbank`` in per-bank mode, with rfcab at its largest
       value of 511 tCK at point 3 (3.19 us, 6.6 units, a step of 6.9
       units)
     - as ``top_esc_allbank``
   * - ``top_esc_rfcab_edge``
     - as ``top_esc_rfcab_most`` with REFI_UNIT 160, so that rfcab is
       1,278 sixteenths of a tick against eight units of 1,280 and a step
       is 8.24 units
     - as ``top_esc_allbank``, and REF_MISS stays clear
   * - ``top_esc_rfcab_step``
     - as ``top_esc_rfcab_most`` with REFI_UNIT 168, so that a step is
       7.85 units and the escalated steps take up to 537 us
     - as ``top_esc_rfcab_edge``

The lines of ``dv/lists/top_limit.list`` take point 3 to the largest
``rfcab`` with random POINT_CFG and MRW tables. ``top_limit_largest`` sets
every field of point 3 at its largest (``wrdata`` 30, ``rddata`` 60) and runs
bursts of 1 to 3 beats on every port, two open per port over eight banks and
three rows, with RREADY high in 90% of the cycles. It then switches three
times from point 3 to point 0 and back. ``top_limit_edge`` runs the stream
with REFI_UNIT 160 and switches to random other points. ``top_limit_pulse``
(small build) runs the stream with REFI_UNIT 168, and then the largest set
with the light traffic, switching between points 3 and 2. Each switch must
end within REF_ESCALATE, 2,048 ticks, the escalated steps and 300 us more.
Where a step is not shorter than eight units, the test allows 20 ms, well
above the ``ceil(U / m)`` back-to-back REFABs that the specification gives
after the held audio. The time of every switch is printed. The
escalation rules above apply, every burst must complete with correct data,
and the switch unit's hold assertion must not fire. A switch that does not
end is handled as in the stream tests.

The lines of ``dv/lists/top_lead.list`` give the refresh unit leads of more
than 16 units. ``top_lead_sr_entry`` commits rfcab of 511 tCK at point 3 and
self-refresh at point 2, switches to point 3 with no traffic and, 150 us
later, to point 2. ``top_lead_sr_entry_160`` and ``top_lead_sr_entry_168``
do the same with REFI_UNIT 160 and 168. ``top_lead_stream_160`` and
``top_lead_stream_168`` keep that set with self-refresh off at every point
and switch under the stream from point 3 to each other point and back.
``top_lead_sr_4x`` commits the nominal sets with tXSR of 511 tCK at
point 3, maps every MR4 readout to 4x with temperature table entry 0 alone
and polls every 400 ticks, so every switch goes through self-refresh. It
switches from point 3 to each other point and back, first with no traffic
and then under the stream. Every switch must end within 5,000 us, and its
time is printed. A switch with no traffic that goes through self-refresh
must also end its payment steps within the payment term of the switch-time
table plus one step, with ``U`` taken from the highest debt read before the
request plus one unit, where a step is shorter than eight units. Under the
stream the escalation rules above apply, and the tests drain every burst
against the reference model.

Kept seeds
----------

The random top-level tests also run on seeds other than those of their own
lines. A seed that shows a fault is kept as a line of
``dv/lists/top_seeds.list``, which runs the test named by ``+TEST`` on that
seed and prints the line's own name, given by ``+NAME``, in its PASS line.
Each kept test checks what its test checks.

.. list-table::
   :header-rows: 1

   * - test
     - runs
     - shows
   * - ``top_switch_bursts_audio_hold_small``
     - ``top_switch_bursts_small``, seed 7002
     - random audio bursts beyond the queue reserve holding the real-time
       port in a switch payment for far longer than the audio latency bound
       while that audio issues, with the part after it within the switch
       unit's hold bound
   * - ``top_ref_reset_switch_audio_hold_small``,
       ``top_ref_reset_switch_audio_hold_large``
     - ``top_ref_reset_switch_small`` and ``_large``, seed 7002
     - the same, in a switch with the reference domain held in reset
       through it
   * - ``top_ref_reset_switch_refresh_limit_small``,
       ``top_ref_reset_switch_refresh_limit_large``
     - ``top_ref_reset_switch_small``, seed 7003, and
       ``top_ref_reset_switch_large``, seed 7004
     - a rank owing one per-bank refresh over its postponement limit, by
       the device model's count, after switches whose clock stretch falls
       inside a reference reset
   * - ``top_fault_pay_hold_overrun_large``
     - ``top_fault_pay_hold_large``, seed 906
     - a hold of the real-time port that starts in the drain at 80 MHz and
       lasts to its end, 193 cycles after the audio it held has issued,
       after which the switch goes from the precharge back to the payment
       with no PREA, SRE or clock request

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
   * - switch blackout, from the last traffic command before the clock
       change to the first after it, with the nominal sets and 8 MRW entries
       at 40 MHz
     - at most 4 us
     - ``top_sw_blackout_idle``, ``top_sw_blackout_sr``, ``top_sw_underrun``

Each measurement prints one line that starts with ``MEASURE`` and gives the
value, the target and whether it was met. A missed target fails neither the
test nor the list; it goes into the known-issues list. The measurements are
taken at 320 MHz with the reset-default timing set and refresh on.

Cases of the review
-------------------

The cases of the plan's reviews and the corner cases of the requirements
are covered by these tests. Each runs under a cycle watchdog.

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - switch under a stream of row hits (review S2)
     - ``top_sw_row_hits_small``, ``top_sw_row_hits_large``
   * - audio read before an update window (review S3)
     - ``top_maint_update_windows_*``, ``top_maint_update_debt_limit_*``
   * - PHY master window inside a switch (review S4)
     - ``init_master_switch``, ``init_master_points_*``, ``freq_window``
   * - controller reset away from the boot point (review S5)
     - ``top_maint_power_up_switch_small``, ``top_maint_power_up_switch_large``
   * - short self-refresh periods (review S6)
     - ``top_maint_refresh_power_*``, ``power_all``
   * - switch with refresh debt at its limit and an audio burst pending
     - ``top_sw_debt_audio_small``, ``top_sw_debt_audio_large``,
       ``top_sw_debt_limit_audio_small``, ``top_sw_debt_limit_audio_large``
   * - audio request in the cycle of self-refresh entry
     - ``top_maint_sr_audio_entry_small``, ``top_maint_sr_audio_entry_large``
   * - write and read of one address queued across a switch
     - ``top_sw_raw_small``, ``top_sw_raw_large``,
       ``top_sw_raw_queued_small``, ``top_sw_raw_queued_large``
   * - four-activate window across the timing swap
     - ``top_sw_faw_small``, ``top_sw_faw_large``, ``timing_faw_swap``
   * - per-bank refresh due on the bank holding the audio page
     - ``top_maint_audio_refpb_bank_small``, ``top_maint_audio_refpb_bank_large``

Requirements and their tests
----------------------------

The table maps each feature, invariant, target and corner case of the
requirements to the top-level tests that exercise and check it, and to the
unit tests and proofs behind them. A test name without a build stands for
both builds. Status is "top level" where a top-level test checks the item
against an expected value, and names the known issue or missed target that
still stands against it.

.. list-table::
   :header-rows: 1
   :widths: 22 36 24 18

   * - requirement
     - top-level tests
     - unit tests and proofs
     - status
   * - two builds
     - every top-level test runs on both, except the large-only lines
     - the unit lists of each unit
     - top level
   * - AXI4 bursts of every type, size and alignment, split into 32- and
       64-byte accesses, with strobes
     - ``top_bursts``, ``top_fixed_bursts``, ``top_map_bursts``,
       ``top_switch_bursts*``, ``top_edge_w_before_aw``,
       ``top_edge_wlast_ignored``, ``top_same_addr``
     - ``unit_axi_port_random_*``, ``unit_axi_port_stream``
     - top level
   * - DECERR, SLVERR and exclusive access
     - ``top_errors``, ``top_irq_errors``, ``top_maint_fatal_*``,
       ``top_edge_phy_error_reset``
     - ``unit_axi_port_error``, ``unit_axi_port_fail*``
     - top level
   * - per-ID order, and a read returns the newest write even when both
       are queued
     - the reference model in every test, ``top_same_addr``,
       ``top_r1_audio_masked``, ``top_r3_stale_half``, ``top_sw_raw``,
       ``top_sw_raw_queued``, ``top_map_bursts``
     - ``cmd_queue_*``, ``dp_fwd``, ``bsl_cmd_queue_order``, the ordering
       models
     - top level
   * - backpressure, full queue, write buffer and read buffers
     - ``top_backpressure``, ``top_full_queues``, ``top_audio_rready_hold``,
       ``top_mp_audio_rready``
     - ``unit_axi_port_rt_rstall``, ``cmd_queue_full``, ``dp_tracker_full``
     - top level
   * - APB4 registers, reset values, refused accesses, C header
     - ``top_apb``, ``top_regs_doc``, ``top_regs_header``,
       ``top_edge_first_cycle``
     - ``regs_*``
     - top level
   * - interrupt status, enable, output and error captures
     - ``top_irq_errors``, ``top_ref_reset``, ``top_maint_training_*``,
       ``top_maint_phy_error``, ``top_sw_timeout``, ``top_feat_err_channel``,
       ``top_maint_phy_stuck_*``, ``top_maint_poll_no_pace``,
       ``top_soak_ref_miss_large``
     - ``regs_*``
     - top level
   * - per-port latency and bandwidth counters
     - ``top_counters``
     - ``regs_*``, ``unit_axi_port_stat_wrap``
     - top level
   * - clock-generator handshake, no command while the clock is stretched
     - the stretch monitor in every test, ``top_sw_stretch``,
       ``top_sw_timeout``, ``top_edge_reset_handshake``
     - ``freq_*``, ``bsl_freq_stretch``
     - top level
   * - PHY status, training, update and master windows
     - ``top_maint_training_*``, ``top_maint_update_windows``,
       ``top_maint_window_drain``, ``top_maint_phy_stuck_*``,
       ``top_audio_window_*``, ``top_maint_ctrlupd_audio*``,
       ``top_switch_bursts*``
     - ``init_*``
     - top level, audio miss of a late payment by REFAB
   * - command set at every DFI phase, with bank, row, column and chip
       select
     - the device model in every test, ``top_feat_dual_issue``,
       ``top_maint_min_spacing_*``, ``top_feat_rpab_exact``
     - ``sched_random``, ``timing_*``
     - top level
   * - mode registers written only from firmware tables
     - ``top_sw_mrw_40``, ``top_maint_training_pass``, the MRW check of
       every switch
     - ``freq_sequence``, ``init_full_*``
     - top level
   * - MR4 readout to multiplier through the mask-and-compare table
     - ``top_maint_refresh_temps``, ``top_maint_temp_drift*``,
       ``top_feat_err_channel``, ``top_irq_errors``
     - ``refresh_two_ranks``, ``refresh_one_rank``
     - top level
   * - timing per operating point through registers, smallest and largest
       encodable values
     - ``top_min_spacing_4tck``, ``top_max_spacing``,
       ``top_maint_min_spacing_low``, ``top_maint_min_spacing_high``,
       ``top_sw_min_spacing``, ``top_timing_commit``,
       ``top_mixed_spacing_*``
     - ``timing_min``, ``timing_max``
     - top level
   * - every command meets every enabled constraint, also around a switch
     - the device model in every test, ``top_sw_min_spacing``,
       ``top_sw_faw``, ``top_sw_sr_320``
     - ``timing_*``, ``sched_timing_*``, ``bsl_timing_counter``
     - top level
   * - an unblocked command issues on its first legal cycle
     - the first-legal assertions bound into the scheduler in every test
     - ``sched_*``, ``bsl_sched_pick``
     - top level, page-close and maintenance precharges and entries near
       ``age_limit`` left out
   * - refresh in reference time within the postponement and pull-in
       limits, at every point and across switches, power-down and
       self-refresh
     - the device models' refresh accounting in every test,
       ``top_maint_refresh_*``, ``top_maint_limit_*``,
       ``top_maint_temp_drift*``, the refresh rule tests,
       ``top_sw_blackout_4x``, ``top_soak_sr_*``, ``top_soak_ref_fault_*``,
       ``top_soak_ref_miss_large``
     - ``refresh_*``, ``reftime_*``
     - top level, a late MR4 poll can pass the limit (no test), the pull-in
       limit passed after reference resets at 80 and 40 MHz, a limit
       passed after many self-refreshes (``top_soak_sr_*``), the other rank
       of a rank in refresh miss past its postponement limit
       (``top_soak_ref_miss_large``)
   * - no best-effort request passes waiting audio, and audio never waits
       behind a refresh that could be postponed
     - the audio guard in every test, ``top_r1_audio_masked``,
       ``top_maint_audio_refpb_bank``, ``top_maint_audio_pay_*``,
       ``top_maint_audio_mrr``, ``top_maint_audio_zq``,
       ``top_sw_accept_cycle``
     - ``qos_arb_audio_large``, ``sched_random_audio``,
       ``refresh_poll_audio*``
     - top level, a late MR4 poll passes audio by design, limit-class
       refresh passes audio early after reference resets at 80 and 40 MHz
   * - arbiter: strict audio priority, weighted round-robin, starvation
       timers and urgency
     - ``top_edge_qos_weight``, ``top_mp_starve``, ``top_feat_urgency``,
       ``top_starve_limits_large``
     - ``qos_arb_*``, ``sched_urgent``
     - top level
   * - queue: audio reserve, address map and bank hashing, hazards and
       forwarding
     - ``top_queue_settings``, ``top_feat_addr_map``, ``top_map_bursts``,
       ``top_same_addr``, ``top_mp_fwd_stream``
     - ``cmd_queue_*``, ``unit_axi_port_rt_2rank_low_map``
     - top level
   * - scheduler: bank state, adaptive page policy, read/write grouping
       with watermarks, dual issue
     - ``top_feat_page_policy``, ``top_r2_grouping``,
       ``top_queue_settings``, ``top_feat_dual_issue``
     - ``sched_*``, ``bsl_sched_bank``
     - top level
   * - timing unit: four-activate window, two live timing banks
     - ``top_sw_faw``, ``top_sw_min_spacing``, ``top_timing_commit``
     - ``timing_swap``, ``timing_faw_swap``
     - top level
   * - refresh unit: all-bank and per-bank refresh, MR4 polling, ZQ
       calibration
     - ``top_maint_refresh_allbank``, ``top_maint_refresh_temps``,
       ``top_maint_polling_saturated``, ``top_edge_ref_enables``,
       ``top_maint_poll_no_pace``
     - ``refresh_*``
     - top level, ZQ held back by unbroken audio
   * - power-down and self-refresh on idle timers, wake for audio
     - ``top_maint_refresh_power``, ``top_maint_pd_rank_large``,
       ``top_maint_sr_audio_entry``, ``top_maint_sr_phase*``,
       ``top_maint_refresh_off_power``, ``top_switch_asleep``,
       ``top_soak_sr_*``
     - ``power_*``
     - top level, an SRE against the power unit's round assertion at
       40 MHz, followed by an SRX that nothing asked for
       (``top_soak_sr_*``)
   * - operating-point switch: drain, precharge, self-refresh or idle,
       handshakes, timing swap, MRW table
     - ``top_sw_*``, ``top_maint_switch_debt_40``,
       ``top_maint_refresh_off_switch``, ``top_switch_asleep``,
       ``top_switch_bursts*``
     - ``freq_*``
     - top level, a real-time port hold past its bound under audio bursts
       beyond the queue reserve
   * - power-up sequencing and training
     - ``top_maint_power_up*``, ``top_maint_training_*``,
       ``top_maint_fatal_*``
     - ``init_*``
     - top level
   * - datapath: write masks, read capture, 16 read slots per channel
     - ``top_same_addr``, ``top_r1_audio_masked``, ``top_full_queues``
     - ``dp_*``
     - top level
   * - shadowed timing sets
     - ``top_timing_commit``, ``top_sw_min_spacing``
     - ``regs_*``
     - top level
   * - each reset alone, in mid-traffic, and an access in the first cycle
       after it
     - ``top_reset``, ``top_edge_first_cycle``, ``top_ref_reset``,
       ``top_maint_power_up*``, ``top_maint_refresh_ref_reset``,
       ``top_edge_reset_handshake``, ``top_random_start``,
       ``top_ref_reset_switch``, ``top_soak_ref_fault_*``
     - the reset tests of each unit list
     - top level, refresh and audio rules broken after reference resets at
       80 and 40 MHz, a reference reset of one tick fails an assertion of
       the reference time unit (``top_soak_ref_fault_*``)
   * - audio read latency at most 150 cycles
     - ``top_r6_audio_latency``, ``top_maint_audio_latency``,
       ``top_maint_update_windows``, ``top_audio_window_*``,
       ``top_queue_settings``, ``top_audio_window_late_refab``
     - ``qos_arb_audio_large``, ``sched_random_audio``
     - met, except a late PHY window paid by REFAB (known failure)
   * - switch blackout at most 4 us, with 2 us relock
     - ``top_sw_blackout_idle``, ``top_sw_blackout_sr``,
       ``top_sw_underrun``
     - ``freq_blackout``
     - met
   * - no audio FIFO underrun over 100 random switches
     - ``top_sw_underrun``
     - ``freq_random``
     - met
   * - utilization at least 85%, sequential 64-byte reads
     - ``top_util_seq``, ``top_maint_util_seq``
     -
     - met
   * - utilization at least 55%, random 2:1 mix from three ports
     - ``top_util_mix_large``, ``top_maint_util_mix_large``
     -
     - met, large build only
   * - zero constraint violations reported by the device model
     - every top-level test
     - ``models_checker``
     - met
   * - each constraint hit at exactly its minimum in a directed test
     - ``top_min_spacing_4tck``, ``top_max_spacing``,
       ``top_maint_min_spacing_*``, ``top_feat_rpab_exact``,
       ``top_r10_bl_pairs``, ``top_burst_gap_4tck``
     - ``timing_min``
     - met, some hits rest on the random stream
   * - corner cases of the requirements
     - the tests of Cases of the review
     - ``timing_faw_swap``, ``freq_pay_wait``
     - top level
   * - proofs of the timing counters, bank state and no command while the
       clock is stretched, also run as assertions
     - the bound assertions in every test
     - the proofs of ``dv/formal``
     - top level by assertion

Each wait that the specification bounds is driven to its bound by at least
one top-level test:

.. list-table::
   :header-rows: 1

   * - wait
     - top-level tests
   * - queue, write buffer and read buffers full
     - ``top_full_queues``, ``top_audio_rready_hold``, ``top_mp_audio_rready``
   * - audio reserve at 0 and at 4
     - ``top_queue_settings``
   * - starvation timers at 0, 16, 64 and 1,023 cycles
     - ``top_starve_limits_large``, ``top_mp_starve``, ``top_feat_urgency_large``
   * - PHY windows at their maximum, held requests, late payment
     - ``top_maint_phy_stuck_*``, ``top_maint_window_drain``,
       ``top_audio_window_*``, ``top_maint_update_debt_limit``,
       ``top_maint_ctrlupd_audio_late``
   * - switch handshake timeout, payment at the limit level
     - ``top_sw_timeout``, ``top_maint_fatal_switch_timeout``,
       ``top_sw_debt_limit_audio``, ``top_maint_switch_debt_40``
   * - self-refresh wake at tSR and tXSR, and a switch from sleeping ranks
     - ``top_maint_sr_audio_entry``, ``top_maint_sr_phase*``,
       ``top_maint_min_spacing_low``, ``top_maint_min_spacing_high``,
       ``top_switch_asleep``
   * - MRR readout before a switch, poll in refresh miss
     - ``top_maint_switch_poll_rise``, ``top_maint_audio_mrr``,
       ``top_maint_poll_no_pace``
   * - initialization and training timeout
     - ``top_maint_training_timeout``, ``top_maint_fatal_init_timeout``

Cover points
------------

The cover points sit in ``dv/cover``. Each file holds one module and the
``bind`` that places it, on the ports of a unit or on the testbench, so the
points of a unit count in its own testbench as well as at the top level.
``make coverage`` reads their hits from the coverage data, merged over every
test of both builds, and fails if any bin or property was never hit. The
table names each point by its covergroup and cross, or by its property.

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - cover point
     - placed on
     - hit when
   * - ``cg_dfi_phase.cmd_x_phase``
     - ``bsl_sched``
     - each of the 16 command kinds leaves on ``o_dfi_cmd`` in each of the
       four phases (64 bins)
   * - ``cg_min_spacing.cp_rule``
     - ``tb_top``
     - the device model counts a command exactly at the programmed minimum
       of each of its 31 spacing rules, one per row of the specification's
       constraint table
   * - ``cg_switch_pair.pair_x_wait``
     - ``bsl_freq``
     - a switch ends for each of the 12 ordered pairs of points, once through
       precharged idle and once through self-refresh (``o_sr_enter`` pulsed
       during the switch), 24 bins
   * - ``cg_error_irq.cp_source``
     - ``bsl_regs_errors``
     - ``o_irq`` rises within two cycles of an event of each of the 10 error
       sources (for the reference fault, also a rise of ``i_ref_fault``)
   * - ``cg_power_state.cp_change``
     - ``bsl_power``
     - PDE, PDX, SRE and SRX are decided, and PDX and SRX are decided after an
       audio wake that came since the entry. The PDX of power-up is left out.
   * - ``cg_refresh_class.cmd_x_class``
     - ``bsl_refresh``
     - REFAB and REFPB are acknowledged at each of ``MPRI_BACKGROUND``,
       ``MPRI_POSTPONED``, ``MPRI_DRAIN`` and ``MPRI_LIMIT`` (8 bins)
   * - ``cg_axi_burst.kind_x_direction``
     - ``bsl_axi_port``
     - FIXED, INCR and WRAP bursts are accepted at full size and narrow, and
       FIXED and INCR bursts unaligned, for reads and for writes (16 bins)
   * - ``full_queue``
     - ``bsl_cmd_queue``
     - ``o_free_count`` is 0
   * - ``full_read_slots``
     - ``bsl_dp_tracker``
     - ``o_full`` is asserted
   * - ``full_audio_read_buffer``
     - ``bsl_axi_rdata`` of port 0
     - all 64 slots of one channel are in use
   * - ``corner_switch_debt_audio``
     - ``bsl_channel``
     - the switch asks the channel to pay refresh (``i_pay_switch``) while
       the debt of a rank is at the limit level (the postponement limit less
       2) and an audio request is pending or queued
   * - ``corner_audio_at_sr_entry``
     - ``bsl_power``
     - SRE is decided in a cycle with ``i_audio_wake`` asserted
   * - ``corner_switch_raw_queued``
     - ``bsl_channel``, with the queue's ports
     - a queued read depends on a queued write while the switch asks the
       channel to pay refresh
   * - ``corner_faw_across_swap``
     - ``bsl_timing``
     - an activate issues to a rank after a swap (``i_swap``) that came while
       the four-activate window of an earlier activate to that rank was
       still open, counting tCK only while the counters are not frozen
   * - ``corner_refpb_audio_bank``
     - ``bsl_sched``
     - the refresh unit requests REFPB on the rank and bank of a queued audio
       entry

Unit tests
----------

The hardest units also have a testbench of their own under ``dv/unit``. Each
predicts the unit's outputs from the unit's rules in its own model, written
from the specification and not from the RTL, and checks them in every cycle.
The tests are the lines of ``dv/lists/unit_*.list``, and every one of them
also runs in the coverage simulator.

AXI port
~~~~~~~~

The testbench acts as the AXI master, the arbiter and the channel. It
predicts every piece, write beat, R beat and B from the port's rules and
checks them, with random valid and ready backpressure, random takes, read
returns after random delays and returns for other ports mixed in. It also
checks ``o_stat`` on each R and B handshake against the cycle of the
burst's own address handshake, and each error event against the refused
bursts in request order.

For the real-time port the testbench also models the queue entries,
best-effort takes and ``i_rt_space``. It checks that a head is never shown
without ``o_audio_pending``, that no piece of a burst of up to four pieces
waits for a queue entry, and ``o_audio_wake``. It decodes the channel, rank
and bank of every expected audio piece from the address map on its own, and
requires that bank to be set in ``o_audio_banks`` from the cycle after the
address handshake to the second cycle after the take. Every bank set there
must lie in the marks of a burst that still holds a piece, except while a
refused burst waits for its response. These checks are off after a failure.

After a failure the testbench expects SLVERR on every R beat and B first
shown in or after the cycle after ``i_fail`` was sampled, the model's
response and data on the others, the full beat count and RLAST of every
burst, each B after its last W beat, no head, no audio pending or wake, and
the exact write beats of pieces taken before. The channel model either stops
returning data or goes on returning rows, and stray rows to random slots of
the port, with a marker pattern that must never reach R. ``i_fail`` is held
high or pulsed for one cycle, each on half of the seeds unless the list sets
it.

The 26 tests run seven modes on five configurations: one or two channels,
with and without ``AUDIO``, and a real-time port with two channels and two
ranks (``tb_axi_port_rt_2rank``). Each test name gives its configuration
(``rt``, ``2ch``, ``rt_2ch``, ``rt_2rank``, or none for one best-effort
channel) and its mode, with ``rstall`` for the ``audio`` mode. The two random tests of the two-rank
configuration set ``bank_hash``, and ``unit_axi_port_rt_2rank_low_map``
places the bank, channel and rank bits inside a 4 KB page, so that one
burst reaches several of each.

.. list-table::
   :header-rows: 1

   * - mode
     - what it checks
   * - ``random``
     - a directed sweep of every burst type, sizes of 1 to 16 bytes,
       lengths of 1 to 256 beats and six start offsets, then random bursts
       with narrow, unaligned, exclusive and partly strobed transfers
   * - ``error``
     - DECERR and each SLVERR case mixed into random traffic, then a
       failure while a one-piece write waits in a head register with no
       other write outstanding, more bursts, a reset and clean traffic
   * - ``fail``
     - a failure in mid-traffic with a 256-beat write stopped inside its W
       beats, writes whose AW was taken before any data and a 256-beat read
       held after 2 to 201 of its R beats, then more bursts, a drain at full
       speed against the interface bound, a reset and clean traffic
   * - ``audio``
     - random traffic on the real-time port, then RREADY held low for 4,000
       cycles while audio reads keep arriving (FIXED reads of 256 beats and
       INCR reads of a whole page from aligned and unaligned starts). Pending
       must fall and best-effort takes must go on.
   * - ``reset``
     - a reset in mid-traffic, every ready low in reset and new traffic in
       the first cycle after it
   * - ``stream``
     - back-to-back reads and writes with no backpressure, one R beat and one
       W beat per cycle
   * - ``stat_wrap``
     - reads held for 66,000 cycles by RREADY, so that their latencies
       saturate, then traffic across the second wrap of the stamp counter

Admission arbiter
~~~~~~~~~~~~~~~~~

The testbench drives random read and write heads of 32 and 64 bytes, audio
bursts on port 0, random admission holds, a queue model with random
retirement and a write data buffer model that frees slots at random. In
every cycle it predicts whether a take must happen and whether it must be
the audio head. It checks each admission and its ``urgent`` flag (from its
own count of the cycles each head has waited), ``o_rt_space`` and every
write beat. It also measures the grant shares with every best-effort port
saturated and the longest open wait of every head against the bound of
``starve_limit + 4 * B + 1`` cycles. A reset is applied in mid-traffic with
heads presented throughout, and a head is presented in the first cycle
after it.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``qos_arb_random_large``, ``qos_arb_random_small``
     - random traffic and holds, with a reset in mid-traffic
   * - ``qos_arb_random_state``
     - random traffic from random register contents
   * - ``qos_arb_starve_large``
     - write-heavy traffic with a starvation limit of 16 to 20, so that
       urgency decides often
   * - ``qos_arb_audio_large``
     - frequent audio bursts and a nearly full queue
   * - ``qos_arb_weights_large``, ``qos_arb_weights_small``
     - grant shares within 1% of the weights, and no run of grants longer
       than the weight

Command queue
~~~~~~~~~~~~~

The testbench drives a two-rank and a one-rank queue side by side and
checks both against its own model of the queue rules. Every admission is
checked for its index, decode, ``fwd``, ``wslot`` and copied fields
(``urgent`` among them), and every cycle for the valid, dependency and age
tables and both counts. Every test starts with a reset under random inputs
and an admission in the first cycle after it. You select a test with
``+test=<name>``, and the random tests also take ``+seed``, ``+cycles`` and
``+reset_at``.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``cmd_queue_random_1`` to ``_3``
     - 20,000 cycles of random admissions and retires over three 64-byte
       blocks and random addresses, with a new random map every 2,000 cycles
       and a reset in mid-traffic
   * - ``cmd_queue_random_state``
     - random traffic from random register contents
   * - ``cmd_queue_r3``
     - the R3 sequence of the design review, with Wb retiring first
   * - ``cmd_queue_war``
     - a write behind two overlapping reads waits for both
   * - ``cmd_queue_split_write``
     - a read behind a masked 64-byte write, a forward from its full half,
       and a forward that outlives its write
   * - ``cmd_queue_forward``
     - a forward from a full write, no forward behind a newer read or from a
       masked write, write after read and write after write
   * - ``cmd_queue_audio_masked``
     - an audio read and a best-effort masked write to one block, in both
       orders
   * - ``cmd_queue_same_cycle``
     - admissions in the cycle in which an overlapping write or read retires
   * - ``cmd_queue_full``
     - a full queue, a retire, and admission into the lowest free entry while
       another entry retires
   * - ``cmd_queue_decode``
     - 1,440 admissions over each density, with and without hashing, on the
       four default maps and eight random maps

Scheduler
~~~~~~~~~

The testbench runs the scheduler with the timing unit. A queue model admits
random or scripted pieces and keeps the queue rules of the specification.
Write slots become ready one to six cycles after admission,
``i_inflight_full`` and ``i_fwd_ready`` toggle at random, and four
maintenance sources request refresh (escalated to ``MPRI_LIMIT`` after 300
cycles), power-down and self-refresh with exit, MRW, PRE and PREA under
``i_hold_queue``, and MRR and ZQ. It checks:

* every command on ``o_dfi_cmd`` against every row of the timing table, the
  whole-burst spacing of same-direction column commands and the CA
  occupancy, exactly in tCK, with a history model of its own that also
  counts every constraint met at exactly its minimum,
* that ``o_dfi_cmd`` carries each decided command in its phase two cycles
  later, and NOP elsewhere,
* that every command starts in the first phase in which the model finds it
  legal and the CA bus free of the previous cycle's spill and of the other
  command of the cycle,
* that after a cycle in which nothing was decided, a command decided now was
  not legal with a free CA bus in the idle cycle if it was surely offered
  there, for every queue command kind and the own command of every
  maintenance request,
* that in a cycle with fewer than two decisions and no queue hold, every
  queue command that is surely offered, legal in a free phase and not linked
  to the cycle's decision is decided,
* the bank state of every command, and no command to a sleeping rank,
* that each column operation matches its entry (operation, burst length,
  half, column, last flag, slots) and its datapath readiness,
* that no RD that overlaps an earlier write is decided before that write's
  data has reached the DFI,
* the audio rule, and no ``MPRI_POSTPONED`` refresh acknowledged on an
  audio entry's rank or bank,
* no RD or MRR inside the hold of a FWD, with a return path model that
  places read and FWD beats on ``o_rret`` and fails a FWD that takes longer
  than ``+fwd_bound`` cycles,
* that every acknowledge matches a decided command, and that ``o_status``
  matches the queue and bank state of the previous cycle,
* that no entry or request waits longer than its watchdog limit, and that
  the queue drains at the end. ``+urgent_bound`` and ``+read_bound`` set
  tighter limits for urgent entries and for the entries that a scenario
  watches.

A queue command counts as surely offered when no queue hold and no
maintenance request on its rank was present, its rank was awake, its bank
was not held for an audio entry, a best-effort PRE had no older pending hit,
a column command had no dependency and its datapath resource and no
limit-class MRR was requested, and a best-effort command was in the current
group. The group is read from the
scheduler's ``write_group_r`` and ``group_yield_r``, because the testbench
does not model the grouping rules. An entry counts as aged only when it is
urgent or more than two cycles past ``age_limit``, and a best-effort column
command behind an older entry on its bank that needs a PRE and may be aged
is left out. A maintenance request counts as offered when it was the same
request in the idle cycle, its ranks were awake (except for PDX and SRX),
its bank or ranks were closed where its command needs that, a postponed
refresh had no audio entry on its rank or bank, and an MRR had the tracker
and the return path free. Page-close PREs and the precharges that a
maintenance request sends ahead of its own command are not checked across
cycles. The missed-command check leaves out ranks with a maintenance
request, sleeping ranks, banks owned by an audio entry, FWD entries, and
best-effort PREs and column commands once writes have appeared.

With ``+fwd_throttle``, ``i_fwd_ready`` is low while more than four forward
beats wait for the return path model, as in the datapath. A test that names
constraints in ``+require`` fails unless each was met at exactly its minimum
at least once (``bl_pairs`` stands for the four burst-length pairs of
``ccd``, ``pre_hit`` for a PRE while a hit on the open row is queued, and
``bypass`` for an admission in the cycle of an ACT or PRE to its bank).

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``sched_random``
     - random traffic with maintenance, nominal timing, two ranks
   * - ``sched_random_audio``
     - the same with 40% audio pieces
   * - ``sched_page_idle``
     - a short page idle time and more rows per bank
   * - ``sched_one_rank``
     - the one-rank build
   * - ``sched_timing_min``, ``sched_timing_max``
     - every timing field at its smallest and at its largest encodable value
   * - ``sched_timing_random``
     - every timing field random within its range
   * - ``sched_stub_random``
     - ``sched_random`` against the testbench's own behavioral timing unit,
       which must decide exactly the same commands
   * - ``sched_r2_read``
     - a masked write and a dependent read in a read group with one write
       below the high watermark
   * - ``sched_r2_write``
     - two writes waiting on older reads in a write group
   * - ``sched_r4_pre``
     - audio reads closing a bank while an older hit waits, with ``rcd``,
       ``rppb`` and ``rtp`` at 4 tCK
   * - ``sched_r4_min``
     - ``rcd``, ``rppb`` and ``rrd`` at 4 tCK, each met at exactly its
       minimum
   * - ``sched_r10``
     - reads and writes of both burst lengths at the column spacing, each
       pair met exactly
   * - ``sched_reset``
     - a reset with a full queue in mid-traffic, and an admission in the
       first cycle after it
   * - ``sched_fwd_starve``
     - BL32 reads at ``ccd`` that fill the return path, with 28 FWDs of both
       lengths, each bounded to 26 cycles (``16 + ceil(rddata / 4)``)
   * - ``sched_ppd_pair``, ``sched_ppd_pair_max``
     - a maintenance PRE and a queue PRE to two banks of one rank, legal in
       one cycle, with the request above and below the entry's class in
       turn. They must go out in priority order, exactly ``ppd`` apart, with
       ``ppd`` nominal and at its largest value (7 tCK).
   * - ``sched_rank_pair``
     - PRE on both ranks, PRE on one rank with ACT on the other, and REFPB on
       one rank with ACT on the other, each pair released together from a
       queue hold and decided in one cycle
   * - ``sched_refresh_close``
     - four rounds of a read that opens bank 5 of the second rank, a
       per-bank refresh that closes it with its own precharge and a read of
       the same row. With ``page_idle`` at 40 the bank must stay open for 40
       cycles after each column command.
   * - ``sched_urgent``
     - best-effort and audio reads back to back on one row, which keep the
       channel in a read group, with full and masked writes of an urgent port
       to two other banks. With ``age_limit`` at 255 every urgent entry must
       retire within 80 cycles of its admission.
   * - ``sched_fwd_stream``
     - eight rounds of a best-effort DRAM read to a bank that holds another
       row open, a full write to each of two blocks and 96 forwarded 32-byte
       reads of those blocks, one a cycle. With ``age_limit`` at 255 each
       DRAM read must retire within 40 cycles of its admission.
   * - ``sched_fwd_hold``
     - six rounds, each of a best-effort DRAM read among 96 forwarded 32-byte
       reads as in ``sched_fwd_stream``, then a limit-class MRR raised among
       64 pairs of a full write and a forwarded 64-byte read of it, one
       piece a cycle. The MRR goes to each rank in turn, so on the second
       rank no bank block stops the FWDs. Each DRAM read must retire and
       each MRR must be acknowledged within 40 cycles.
   * - ``sched_mrr_audio``
     - six rounds, each of a best-effort read that leaves a row of the second
       rank open, then 96 audio 64-byte reads over every bank of the first
       rank, one a cycle, with a limit-class MRR to the second rank raised
       after the 24th. The MRR closes the second rank and must be
       acknowledged within 40 cycles.

Timing unit
~~~~~~~~~~~

The testbench drives random command streams and compares every mask of
``o_legal`` and ``o_timing`` with its own model in every cycle. The model
is written from the constraint table. It keeps the expiry time of each rule
for each rank and bank that started it, and the window ends of the last four
activates per rank, in units of the fastest tCK. At a swap each pending time
moves onto the new tCK grid, rounding toward later, and no time passes while
frozen.

The stimulus issues only commands that the model finds legal at the chosen
phase. It also picks a command, waits until it is legal and issues it at
its first legal phase, so that constraints are hit at exactly their
spacing. It places a second command after a 2-tCK command in the same
cycle, keeps the CA bus free of overlaps, uses either slot for either
command, sends MRW and SRX to both ranks at once, and fills the row,
column, mode-register and unused bank fields with random values. Each test
prints how often each rule held a command to exactly its spacing, the four
BL16 and BL32 pairs of tCCD, and the shifts used. A test fails on any
mismatch or assertion, and when it did not reach its aim (every shift in
``timing_swap``, a window across a swap in ``timing_faw_swap``, all four
tCCD burst pairs in the random tests).

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``timing_random_1`` to ``_3``
     - random sets with each field at 4, at its largest value or between,
       and a switch to a random point about every 200 cycles, for 40,000
       cycles. The second seed also resets the unit in mid-traffic and
       issues in the first cycle after the reset.
   * - ``timing_min``
     - every field at 4, no switch
   * - ``timing_max``
     - every field at its largest value, a switch about every 400 cycles
   * - ``timing_swap``
     - sets at their smallest, largest or random values, a switch about
       every 30 cycles, every shift from -3 to +3, frozen and unfrozen swaps,
       and loads in the swap cycle
   * - ``timing_faw_swap``
     - a long window, short activate spacing and a switch about every 25
       cycles, so that windows straddle the swap
   * - ``timing_one_rank``
     - the one-rank build with random sets and switches
   * - ``timing_refpb``
     - one REFPB from each phase, and the first legal tCK of a REFPB and an
       ACT to the same and to another bank, with ``pbr2pbr`` at 4 and 127
       against ``rfcpb`` at 255, and ``rrd`` at 31 against ``rfcpb`` at 4.
       The expected tCK are written from the constraint table.

Datapath
~~~~~~~~

The testbench acts as the arbiter, the scheduler and the PHY. It allocates
slots and writes beats with random strobes, decides WR, MWR, RD, MRR and
FWD operations at random phases with legal spacing and returns read data at
``rddata``. It checks every write data phase at its exact tCK, every
returned beat, every MRR readout, the slot offers, ``o_wslot_ready`` and
every flag (``o_wdata_empty`` and ``o_rank_busy`` of both ranks among them)
against its own model in every cycle. Each test ends with a drain, after
which every slot must be free.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``dp_random_1`` to ``dp_random_3``
     - a random mix with random ``wrdata`` and ``rddata``
   * - ``dp_min_latency``
     - ``wrdata`` and ``rddata`` at 4 tCK
   * - ``dp_max_latency``
     - ``wrdata`` at 63 tCK and ``rddata`` at 127 tCK
   * - ``dp_masked``
     - partial strobes on every piece, mostly MWR
   * - ``dp_full_rate``
     - writes alone and reads alone at tCCD, then all together
   * - ``dp_fwd``
     - heavy forwarding with reads at full rate and FWDs spaced as reads
   * - ``dp_fwd_starve``
     - the same without the spacing, so that FWD beats wait for the reads
   * - ``dp_tracker_full``
     - BL16 reads at tCCD with ``rddata`` at 127 tCK, which fill the tracker
   * - ``dp_reset``
     - three resets in mid-traffic, with traffic from the first cycle after
       each
   * - ``dp_status``
     - sparse traffic with long gaps on two ranks, so that the write data
       status and each rank's busy flag rise and fall often

Power states
~~~~~~~~~~~~

The testbench runs the power unit with stand-ins for the scheduler and the
refresh unit. The scheduler stand-in acknowledges a request in its first
legal cycle by its own tXP, tCKE, tSR and tXSR model, or later when a
random stall stands in for a command of a higher class. The refresh
stand-in drops the round on ``o_srx`` and completes it a fixed number of
awake cycles after ``o_sr_want`` rises, waking the rank meanwhile. The
testbench keeps its own model of every rank's state and checks in every
cycle:

* ``o_rank_awake`` and ``o_rank_sr`` against the model, ``o_all_sr`` only
  with every rank in self-refresh and no SRX pending, and ``o_srx`` against
  the acknowledge,
* every decided command against the rank's state, the power-up order and
  the chip selects,
* no PDE before ``pd_idle + 1`` quiet cycles, no entry-class SRE before
  ``sr_idle`` ticks without traffic, and no SRE decided or even requested
  while the refresh round is not done,
* that a woken rank is out within its exit time and a margin for stalls.

Directed phases check the exact power-down entry time, each wake source,
``i_rank_busy`` of each rank (a busy rank stays awake while the other
enters power-down and self-refresh at its exact idle time), the disabled
unit (work and audio do not wake a rank, ``i_wake`` does), self-refresh
through power-down, the refresh round after an exit, an audio wake in the
SRE decision cycle (SRX exactly at the first cycle that tSR allows) and one
cycle before it (the entry is withdrawn), a switch that starts from
power-down with one rank waiting for its round, and a round that the
stand-in refresh drops one cycle after a reference tick while an SRE is up.
A random phase then mixes traffic, wakes, settings, stalls and switches, and
a reset under traffic is followed by a second power-up.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - timing or phase
   * - ``power_all``
     - two ranks
     - tXP 12, tCKE 12, tSR 60, tXSR 96 tCK
   * - ``power_min_timing``
     - two ranks
     - 4 tCK each
   * - ``power_max_timing``
     - two ranks
     - tXP, tCKE and tSR 124, tXSR 2044 tCK
   * - ``power_one_rank``, ``power_one_rank_min``
     - one rank
     - default, 4 tCK each
   * - ``power_random_state``
     - two ranks
     - the random phase from random register contents
   * - ``power_random_seed_7``
     - two ranks
     - the random phase on another seed
   * - ``power_rank_busy``
     - two ranks
     - the per-rank phase alone: each rank idle beside the other with data
       in flight, self-refresh beside a busy rank, both busy
   * - ``power_round_race``
     - two ranks
     - the round-race phase alone: the stand-in refresh drops rank 0's round
       one cycle after a reference tick in which an SRE is up, and wakes the
       rank in the same cycle, as the refresh unit does. No SRE may be up or
       decided while the round is low, the SRE must follow the round, and no
       SRX may follow it

Reference time
~~~~~~~~~~~~~~

The testbench runs the reference clock and the controller clock from
unrelated periods and counts real reference edges on its own. In every
window the summed ticks must be within one of the real count, at most one
tick may be counted per cycle during a fault, and the fallback count must
never fall behind real time by more than one tick.

.. list-table::
   :header-rows: 1

   * - test
     - controller clock
     - what it checks
   * - ``reftime_320``
     - 320 MHz, 208 sixteenths a tick
     - power-up with the reference first, five 5 us windows each with one
       0.25 us stretch, a 5 us reference reset in mid-run (fault raised and
       cleared), windows after it, a controller reset alone and windows
       after it
   * - ``reftime_160``
     - 160 MHz, 104 sixteenths a tick
     - the same sequence
   * - ``reftime_40``
     - 40 MHz, 26 sixteenths a tick
     - the same sequence
   * - ``reftime_late_320``, ``reftime_late_40``
     - 320 and 40 MHz
     - power-up with the reference held in reset for 3 us after the
       controller (fault raised after the grace), then the same sequence
   * - ``reftime_fallback_points``
     - 320, 160, 80 and 40 MHz in turn, at the REF_FALLBACK reset value of
       each
     - a 200 us reference reset at each clock, after which the counted ticks
       must be within one tick behind and 0.2% of the fault time plus two
       ticks ahead of the real count, with one tick a cycle at most
   * - ``reftime_faults_320``, ``reftime_faults_160``, ``reftime_faults_40``
     - 320, 160 and 40 MHz, at the REF_FALLBACK reset value
     - 60 reference resets of 0.1 to 8.1 us, each started at a random phase
       of both clocks. After every one the counted ticks, less the count
       before the first, must be within two ticks behind and two ticks plus
       the fallback rate's surplus over all the faults so far ahead of the
       real count
   * - ``reftime_fault_switches_320``, ``reftime_fault_switches_40``
     - 320 or 40 MHz, and another point for a part of each fault
     - the same 60 resets, each 1.5 us longer and holding two 0.25 us
       stretches at random times, the first to a random other point with its
       clock, its REF_FALLBACK reset value and the stretch-done mark, and the
       second back, with the same bound
   * - ``reftime_torn_reset_320``, ``reftime_torn_reset_40``
     - 320 or 40 MHz, at the REF_FALLBACK reset value
     - reference resets of one tick, two ticks and 5 us, each starting at
       the edge after the count reaches 48. Where Gray bit 3 and other bits
       of the word change in one edge, bit 3 reaches the synchronizer one
       controller edge before the others, so that edge samples a torn word.
       Each reset must cross at least one torn word, raise and clear the
       fault, count one tick a cycle at most, and leave the counted ticks
       within one tick behind and the fallback surplus plus three ticks
       ahead of the real count

Register file
~~~~~~~~~~~~~

The testbench drives ``bsl_regs`` over APB. It takes every offset, field
mask, access type and reset value from the C header, which is compiled into
the testbench, so a difference between the header and the RTL fails the
test. Each test checks, in this order:

* the reset values, through APB and at the outputs,
* a write and read-back of every copy of every read-write field outside the
  timing sets, and unused bits reading 0 after a write of ones,
* that writes to a timing set leave the outputs alone until its commit,
  with one point committed alone and then the rest together,
* byte strobes,
* the response and read data of every mapped word, every read-only register
  and every unmapped address, the unused ranges included,
* that every live status field follows its input,
* the reference-fault interrupt, the error capture, the start commands and
  the per-port counters,
* CNT_STATUS.SATURATED of every port and direction after one burst of
  65,534 cycles (clear), one of 65,535 cycles (set) and one clamped to
  8,191 bytes (set),
* a reset in the middle of a write, with a setup phase in the cycle that
  releases the reset and the reset values checked again after it.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``regs_small``, ``regs_small_seed3``
     - the sequence on the small build, on two seeds
   * - ``regs_large``, ``regs_large_seed4``
     - the sequence on the large build, on two seeds
   * - ``regs_random_state``
     - the sequence on the small build from random register contents

Operating-point switch
~~~~~~~~~~~~~~~~~~~~~~

The testbench (``dv/unit/freq``) runs the switch unit with the
clock-generator model, which stretches the real clock, a simple PHY per
channel and a stand-in per channel for the queue, the scheduler, refresh and
power. The stand-in admits and issues random traffic with the channel's
status delay, acknowledges requests after a random wait, pays refresh while
asked, stops refresh one cycle after ``o_pause``, and enters and leaves
self-refresh. Where a test asks for it, it also puts idle ranks into
power-down, holds each wake until an exit that a random tCKE of up to eight
cycles allows, and wakes a paused rank only for a switch request that names
it. A PHY master stand-in grants windows while ``o_quiet`` is set, some in
its last cycle, and a PHY update stand-in keeps ``i_window_busy`` set from
the start of a switch for a random time. Timing sets are committed at random
times throughout.

The checks are written from the switch unit's sequence. A test fails on:

* a command decided while frozen or quiet, on the DFI in a cycle whose
  length differs from the one before, or on the DFI inside a PHY master
  window, and a PREA or SRE inside a PHY update window,
* admission held before refresh is paid, the queue held before the drain
  has ended, or ``o_hold_admit`` without ``o_hold_best_effort``,
* the best-effort ports held in ``PAY`` before ``i_pay_wait`` ticks,
  counted over every ``PAY`` step of the switch, the best-effort hold
  missing in a ``PAY`` cycle after a cycle in which that count had reached
  ``i_pay_wait``, and ``o_hold_accept`` missing in a ``PAY``, ``DRAIN`` or
  ``PRECHARGE`` cycle after a cycle in which it had reached ``i_pay_wait``
  and 2,048 ticks more, both including the first cycle after a return from
  ``PRECHARGE``,
* ``o_hold_accept`` outside ``PAY`` and ``DRAIN``, with admission held, or
  without a channel's report in the cycle before, except from the audio's
  escalation to the end of ``PRECHARGE`` and where it goes on in ``DRAIN``
  after a report,
  ``o_hold_accept`` dropped in ``DRAIN`` before the step ends, and a pulse
  (the real-time port held and admitted) longer than the specification's
  bound for the timing set in force,
* admission opened in ``DRAIN`` with the real-time port accepting or the
  best-effort ports running, and the queue held while a channel reports a
  payment waiting on held audio,
* self-refresh with a bank open, and a clock request with traffic running,
  a bank open, the wrong self-refresh state or a PHY master window open,
* a loaded set other than the target's live set, a load or swap outside a
  switch, a wrong shift, a swap before the clock has changed, and a PHY
  started before the swap or at the wrong frequency,
* an SRX or MRW out of turn, an MRW with the wrong entry or chip selects or
  before its wait, and a release before every entry has been sent,
* admission opened in another cycle than the first of the second-to-last
  entry's request (or the cycle before a one-entry table's request), and the
  queue released in any cycle but the one after the last entry's
  acknowledge and wait,
* ``o_quiet`` outside the quiet step of a switch or after fewer than three
  paused cycles, a PHY master grant outside the quiet step, and a switch
  request or self-refresh entry started while a window was busy,
* a power-down entry after the first paused cycle, and any unexpected
  error.

.. list-table::
   :header-rows: 1

   * - test
     - what it runs
   * - ``freq_sequence``, ``freq_sequence_small``
     - every ordered pair of points, self-refresh on every third switch and
       table lengths from 0 to 9
   * - ``freq_random``, ``freq_random_small``
     - 100 and 60 random requests, some for the point in force, with random
       tables, waits, thresholds and acknowledge delays
   * - ``freq_random_4x``, ``freq_random_4x_small``
     - 60 and 40 random requests, in a third of which a channel reports a
       rank at 4x, so the switch enters self-refresh whatever the table says
   * - ``freq_same_point``
     - requests for the point in force between switches
   * - ``freq_boot``
     - boot from point 2, and a reset while point 3 runs the clock
   * - ``freq_window``
     - a PHY master window of 1 to 60 cycles in every switch
   * - ``freq_clkgen_timeout``
     - a clock generator whose acknowledge never arrives, the failed state,
       then a reset, boot and switch
   * - ``freq_phy_timeout``
     - the last channel's PHY never relocks and the error names it, then a
       reset, boot and switch
   * - ``freq_reset``
     - controller resets at random points of 24 switches, each followed by
       boot and a switch
   * - ``freq_blackout``
     - switches between 320 and 40 MHz with self-refresh and eight entries,
       with the blackout checked against 4 us
   * - ``freq_random_state``
     - ten random requests from random register contents
   * - ``freq_window_late``
     - a PHY master request 0 to 12 cycles after each freeze starts, which
       must wait for the next switch
   * - ``freq_update_window``
     - a PHY update window of 1 to 80 cycles from the start of each of 24
       switches, with and without self-refresh
   * - ``freq_power_down``, ``freq_power_down_small``
     - 40 and 30 switches with ranks entering and leaving power-down up to
       the pause, some tables empty, and at least one exit decided in a pause
   * - ``freq_release``, ``freq_release_small``
     - 40 and 30 switches with tables of 1 to 8 entries, every other one with
       waits of up to 3 cycles, each release timed against the last MRW
       acknowledge
   * - ``freq_pay_wait``
     - eight switches with ``i_pay_wait`` of 200 ticks, in which the stand-in
       keeps its queue full of audio and pays only once the real-time port is
       held and the queue is empty. Every other switch hides the report until
       the best-effort ports are held. The test fails without at least one
       real-time port hold and one escalation, and a 40 us watchdog fails a
       switch that never completes.
   * - ``freq_pay_stream``, ``freq_pay_stream_small``
     - eight switches with ``i_pay_wait`` of 100 ticks, thresholds of 0 to 3
       and a unit every 6 cycles, in which the stand-in refills its queue
       with audio after every hold of the real-time port and pays only once
       the port is held and the queue is empty. Each hold then pays no
       faster than the debt grows, so only the hold of the real-time port
       2,048 ticks after the escalation ends the payment, and a 200 us
       watchdog fails a switch that never completes. The test fails without
       at least one such hold.
   * - ``freq_pay_stream_return``, ``freq_pay_stream_return_small``
     - 16 switches as in ``freq_pay_stream`` with a unit every 6 to 8
       cycles, in which the stand-in's real-time port also takes audio while
       admission is held and the port accepts. In the first ``PRECHARGE``
       of each switch a unit falls due every cycle and the threshold is
       below every debt, so the switch goes back to its payment. Escalated
       payments must hold every port from their first cycle back, and the
       real-time port from the escalation to the end of ``PRECHARGE``. The
       test fails without at least one return of an escalated payment.
   * - ``freq_drain_pay``, ``freq_drain_pay_small``
     - 40 and 30 switches with thresholds of 0 to 3 and a unit every 6 to 24
       cycles, in which the stand-in's real-time port takes audio while
       admission is held in the drain and the precharge, and refresh pays
       nothing while that audio waits at the port. The drain must admit that
       audio through a hold of the real-time port and must not end while the
       report stands. The test fails without at least one such hold.
   * - ``freq_drain_stream``
     - 24 switches as in ``freq_drain_pay`` with a unit every 6 cycles and
       audio at the real-time port in every cycle in which it accepts while
       admission is held, so that each refresh of the drain would wait on
       new audio. Every switch must end within the 40 us watchdog, and the
       test fails without at least one hold in the drain.
   * - ``freq_drain_pulse``
     - eight switches, in each of which channel 0 reports a blocked payment
       from the first cycle of the drain, with no audio held, for exactly
       the specification's longest pulse after the held audio in the timing
       set in force. The test fails unless the longest pulse seen equals the
       longest one raised.
   * - ``freq_hold_audio``, ``freq_hold_audio_small``
     - eight switches, four in the reset timing set and four with random
       commits, in each of which channel 0 reports a blocked payment from
       the first cycle of ``PAY`` while its real-time port holds audio for
       the time of a 256-beat read behind an all-bank refresh (256 cycles
       plus ``rfcab`` plus up to 40 cycles), and then for exactly the
       specification's longest pulse after that audio. The test fails
       unless the longest part after the audio equals that bound and the
       longest pulse equals the longest one raised.

The stand-ins have no ``xsr`` or ``mrw``, so the blackouts of these tests
stay below the switch unit's budget. The blackout of the whole controller
is measured at the top level, where the testbench also prints the number
of real-time port holds in switch payments and the longest of them at the
end of each test.

Device models
~~~~~~~~~~~~~

The models have their own tests in ``dv/models/selftest``, listed in
``dv/lists/models.list``, which also run in the coverage simulator.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - ``models_checker``
     - a two-rank device driven directly by a command script. For each of
       70 spacing cases (every rule of the table, each destination and
       scope, BL16 and BL32 first commands, MRR as a read, multi-rank
       MRW and SRX, the CA bus and one case across a clock change) the
       script places the critical command one tCK early and checks exactly
       one violation of that rule, then at exactly the minimum and checks
       none and a minimum hit. With a timing set in which every case breaks
       one rule only, and again with ``TIMING_DEFAULT``. Then 15 state
       cases that break each bank, power, chip-select and burst rule, a
       masked write merged into a BL32 read, MRW and MRR, and refresh
       accounting at and beyond both limits, with a rate change and
       self-refresh, the full round owed after an SRX (seven banks caught,
       eight and an all-bank refresh passed), and the power-up sequence
       passed once and broken seven ways (short reset, a command in reset,
       early CKE, CKE on one rank, an early first command, an access before
       ZQ)
   * - ``models_phy``
     - a one-rank PHY on the clock generator. Write, masked write and BL32
       read with the data checked at exactly ``rddata`` tCK, MRW and MRR,
       training with a failing step, the three update windows, a switch to
       80 MHz with the stretched cycle and the new period measured, a read
       12 tCK after its activate across the switch that passes on real
       time, the relock time, the faults of a command in the update
       window, in a stretched cycle and in DRAM reset and of stray write
       data, a power-up sequence after the DRAM reset, a training step
       that hangs and an update window cut by the controller, and a write
       dropped by ``flush`` and a bank closed by ``force_idle``

Formal proofs
-------------

``make formal`` runs every proof under ``dv/formal`` with the prover and
then runs the same properties as concurrent assertions in the simulator
(``bsl_formal_tb``, 20,000 cycles of random stimulus that keeps to the
proofs' assumptions). It prints one line per proof task with its mode, its
depth and its result, and fails unless every task passes. A proof that
times out, errs or is left undecided counts as a failure. Set
``FORMAL_JOBS`` to run that many tasks at once. Each proof sits in
a wrapper module of its own that places the unit under test beside a model
written from the specification. The prover sees each property as an
immediate assertion, and the simulator sees it as a concurrent property of
the same expression.

.. list-table::
   :header-rows: 1

   * - property
     - scope
     - depth
     - result
   * - the next-cycle legality of a timing counter equals the load formula
       of the timing unit (``max(remaining - 4, p + T - 4)``, plus 8 tCK after
       a BL32 command), through every load, freeze, swap and shift
     - ``bsl_timing_counter`` with ``bsl_timing_load``, a 3-bit field, with
       and without the burst length
     - unbounded
     - pass
   * - every command issued is legal for the bank state that the device
       sees (ACT and REFPB to a closed bank, RD, WR and MWR to an open bank
       and its open row, REFAB, SRE, PDE, MRW and MRR with every bank of the
       rank closed)
     - ``bsl_sched`` with ``bsl_cmd_queue``, one rank, entries in two banks
       and two rows, free timing legality, settings, queue hold and
       maintenance requests, and free decisions that keep to the pick facts
     - unbounded
     - pass
   * - the scheduler's open flags and rows, the per-entry row match and
       hit flags, and the reported closed ranks equal the device's bank
       state
     - the same
     - unbounded
     - pass
   * - the queue's age order is a strict total order over its valid entries
       (no entry older than itself or than an empty entry, exactly one of
       two entries older than the other, and the order transitive), and
       every dependency points at an older entry
     - ``bsl_cmd_queue``, eight entries, free admission and retirement
     - unbounded
     - pass
   * - first legal cycle at the pick: when a candidate of the highest class
       present can start in a phase that is legal and free of the CA spill,
       a command is decided in that cycle, and the first command decided is
       such a candidate, placed in its first such phase
     - ``bsl_sched`` with its candidate vector cut free, one and two ranks,
       all fourteen candidates in play, free spill register and inputs
     - unbounded
     - pass
   * - pick facts: at most one first and one second command are decided,
       each of them a valid candidate, and never a pair that the pick marks
       as unable to share a cycle
     - the same
     - unbounded
     - pass
   * - every valid queue candidate belongs to a valid queue entry
     - ``bsl_sched``, two ranks, every input free
     - unbounded
     - pass
   * - no command reaches the DFI in the cycle after the clock request or
       its acknowledge, no command is decided while the timing counters are
       frozen or the clock handshake runs, and initialization raises no
       request once a switch has been busy for a cycle
     - ``bsl_freq`` and ``bsl_init`` with a model of the channel: decisions
       from the queue, from refresh and power, from the scheduler's
       acknowledges of both units' requests, two registers from decision to
       DFI, and free PHY, training and window requests
     - unbounded
     - pass
   * - once the payment steps of a switch have lasted ``i_pay_wait``
       reference ticks and the audio's wait in sum, as the wrapper counts
       them, ``o_hold_accept`` is set in every later ``PAY``, ``DRAIN`` and
       ``PRECHARGE`` cycle of the switch, also after a return from
       ``PRECHARGE``
     - the same, with free payment reports, an escalation wait of 0 to 7
       ticks and the audio's wait narrowed from 2,048 to 2 ticks
     - unbounded
     - pass
   * - reachability of the boot stretch, and of the acknowledge of a PREA
       that a PHY master window carried into a switch
     - the same
     - 55 cycles (cover)
     - pass

The assumptions of each wrapper are written beside them with their reason.
The ones that carry most weight are these:

* The timing counter is loaded only with fields of at least 4, from one
  slot at a time, never while frozen or swapping, and is never rescaled
  past its width (the timing unit's own input rules).
* In the bank-state proof the queue admits only into a free entry, and
  each admitted entry decodes to rank 0, bank 0 or 1 and row 0 or 1. The
  proof cuts the pick's decisions and keeps them only to the pick facts,
  which the pick tasks prove for every candidate set. It also cuts the
  decoder's outputs, the queue's dependencies and forwards, and the page
  policy, age, read/write group, forward hold and write-landing state to
  free values, because these only gate or rank candidates. Timing
  legality, the settings, the queue hold and maintenance requests are left
  free, so the proof holds for any timing set.
* In the queue-order proof the queue admits only into a free entry. The
  proof also shows that every dependency points at an older valid entry.
  The reset, admission and order checks of the queue-order, pick and
  bank-state proofs come from one module, ``bsl_queue_rules_formal``. The
  three harnesses take the queue, the scheduler, these checks and the
  candidate and pick facts from ``bsl_sched_harness_formal``, which holds
  the scheduler's audio-bank input at zero. The pick proof gives it a free
  queue view in place of the queue, and the queue-order proof drives the
  retires itself and holds the scheduler idle.
* In the pick proof a new entry arrives only while an entry is free, the
  queue's age order is a strict total order over the valid entries and
  every dependency points at an older valid entry (the queue-order proof),
  every valid queue candidate belongs to a valid entry and only a FWD
  needs no CA slot (the candidate proof). The candidates are otherwise
  free, so the rule holds for every candidate set that the builder can
  make. The pick facts come from ``bsl_pick_rules_formal``, which the
  bank-state proof assumes and the pick tasks assert. The solver bitwuzla
  decides this one-step check with all fourteen candidates in about a
  minute of process time, where yices gave no answer within several
  minutes with nine or more.
* In the stretch proof the scheduler decides queue work only while the
  queue is not held and after the boot, refresh and power raise nothing
  after the first paused cycle except a power exit that was pending, which
  is decided within eight cycles (tCKE and tSR at their largest), the
  self-refresh exit of the switch and the wake that a switch MRW names, a
  switch starts only after initialization is done (the register file
  refuses it before), and the scheduler acknowledges only a request.
* A PREA that a PHY master window asked for before a switch started is
  carried into the switch, because the window keeps it until it is
  decided. The stretch proof has no timing, so it assumes that such a PREA
  is decided within the same eight paused cycles, or after the switch's
  self-refresh exit. This rests on timing: the PREA is legal within tPPD
  of the switch's own PREA of that rank, and in a switch with self-refresh
  the rank sleeps from its SRE until the exit. No other request of
  initialization is assumed about, because the real unit is in the proof.
* The stretch proof gives the escalation wait three bits and changes it
  only while the switch is idle. With the register's 16 bits PDR gives no
  answer within ten minutes. A longer wait written after the escalation
  would release the ports at a return from ``PRECHARGE`` until it is spent,
  which the property does not cover.

The cover run of the stretch proof alone sets the power-up waits, the
table lengths, the training steps, the timeouts, the PHY master deferral
and the tables to 0, turns controller updates off and stops the reference
ticks, so that its covers need fewer steps. The proof itself keeps every
setting and tick free.

The bank-state proof needs the scheduler's own bank registers and entry
flags among its assertions, because the command check alone is not
inductive. It also asserts that queued entries and open rows stay within
the admitted range, and gives the prover every assertion as one property,
so that PDR has these facts in every frame instead of finding them bit by
bit. The pick proof reads the scheduler's candidate vector
(``cand``) and CA spill register (``spill_r``), which the bind file
``dv/formal/bsl_sched_bind.sv`` connects to a checker inside every
``bsl_sched``. The same file is part of the top-level testbench, so every
top-level test runs the first-legal rule as concurrent assertions.

With the initialization unit in the proof, a switch can start only after
the whole power-up, which the cover run does not reach within a quarter of
an hour, so the stretch proof has no cover point for the clock handshake of
a switch. The switch handshakes with initialization in the loop are reached
in simulation (``bsl_formal_tb`` runs 69 switches).

The bank-state proof needs the cuts above to finish within the hour that
CI gives each proof. PDR gives up on a frame after a time limit and starts
a new pass, so its time varies with the load. Induction with yices and
bitwuzla at depths 1 to 6, with and without the cuts, gives no answer
within several minutes, so the proof uses PDR. The time of each proof task
is given in the verification flow, under Formal proofs.
