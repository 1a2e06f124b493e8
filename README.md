# Bislig-LPDDR

Bislig-LPDDR is an LPDDR4 memory controller for a mobile audio SoC. It drives
one or two x16 channels through a 1:4 DFI-style PHY interface and serves four
128-bit AXI4 ports, one of them a strict-priority real-time port for audio
DMA. It is written in SystemVerilog for ASAP7 at 320 MHz.

```
 AXI port 0 (audio) --+                          per channel
 AXI ports 1..3 ------+--> bsl_qos_arb --> bsl_cmd_queue --> bsl_sched --> DFI commands, 4 phases
  (bsl_axi_port)           (1 grant/cycle)  (8 entries)          |   ^
       ^                                                         v   |
       |                                   bsl_datapath <---- bsl_timing
       +---- read data (per port, per channel buffer) ----+  write data, read capture, 16 read slots
  bsl_refresh, bsl_power (per channel) --> maintenance requests --> bsl_sched
  bsl_freq, bsl_init (shared) --> holds, clock-generator and PHY handshakes
  APB4 --> bsl_regs            24.576 MHz reference --> bsl_reftime
```

## Features

- AXI4 ports with INCR, WRAP and FIXED bursts, narrow and unaligned
  transfers, write strobes, DECERR and SLVERR, in-order read return per
  port, and a 4 KB audio read buffer per channel reserved at acceptance,
  which every read burst fits.
- Admission with strict audio priority, weighted round-robin, starvation
  timers, urgency carried into the scheduler and a queue reserve for audio.
- An 8-entry queue per channel with a programmable address map, bank
  hashing, hazard dependencies at 32-byte granularity, forwarding of queued
  write data to reads, and a hold of reads until earlier write data has
  reached the DRAM.
- A scheduler with bank state per rank, an adaptive page policy,
  read/write grouping, the audio rule and placement of up to two commands a
  cycle.
- A timing unit with every constraint of the specification in tCK, the
  four-activate window and two live timing banks with rescaling.
- A datapath with masked writes, read capture and realignment, a 16-slot
  in-flight tracker and forwarding.
- Refresh in reference time, all-bank or per-bank with postponement and
  pull-in limits, MR4 temperature polling through a firmware table, and ZQ
  calibration rank after rank.
- Power-down and self-refresh on idle timers, with an early wake for audio.
- Operating-point switches by clock stretching, with drain, refresh payment,
  precharged idle or self-refresh, the PHY relock, the timing-bank swap and
  the point's MRW table.
- Power-up sequencing after every controller reset, PHY training steps, PHY
  update, controller update and PHY master windows.
- APB4 registers for every setting and table, status, error capture,
  interrupts and per-port latency and bandwidth counters, with a C header.

## Builds

| build | channels | ranks per channel | AXI ports | file list |
|---|---|---|---|---|
| small | 1 | 1 | 2 | `rtl/bsl_small.f` |
| large | 2 | 2 | 4 | `rtl/bsl_large.f` |

## Use

The test command, which CI runs, is `make ci`. It runs these targets side
by side, writes each one's output to `build/ci/TARGET.log` and prints a line
as each starts and ends, with the end of the log of any that fails:

| target | what it does |
|---|---|
| `make lint` | both linters on both builds, every waiver with its reason |
| `make elab` | elaboration of both builds with no latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit and top-level test of `dv/lists/*.list` in the simulator |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each against its test, in parallel |
| `make formal` | the proofs of `dv/formal` (timing counters, bank-state consistency, no command while the clock is stretched), then the same properties as concurrent assertions in the simulator |
| `make coverage` | every test of `dv/lists/*.list` again in the coverage simulator, then line, branch and expression coverage of the RTL over both builds, and the hits of every cover point of `dv/cover` |

In CI the test runs take two cores, the test bugs two and the coverage runs
four, and the proofs run one at a time. Outside CI each target takes every
core (`JOBS`, `MUTANT_JOBS` and `COVERAGE_JOBS` set the count).

Outside CI: `make model` (the ordering
models, with the Debian package `rumur`), `make synth` (full-size synthesis
and timing at the slow corner, `SYNTH_BUILD=small|large`,
`SYNTH_TOP=bsl_top|bsl_channel`). The tools behind each target, and their
versions, are listed in [tools/README.rst](tools/README.rst).

### Coverage

`make coverage` builds each testbench of the lists once in the coverage
simulator, runs every test there with its own seed and plusargs, and merges
the counts of the passing tests by source line, so a line of `rtl/` is hit
when any instance in either build reached it. It fails when a test fails,
when lines or branches fall below 90%, when a cover point of `dv/cover` was
never hit or is placed in no build, and when a data file is missing or holds
a line that it cannot read. Every exclusion is in `dv/coverage_exclusions.txt` with its reason. The
log shows the figures per unit and every cover point with its hit count, and
`build/coverage` keeps the missed points (`missed.txt`), the cover points
(`cover_points.txt`) and the annotated sources.

| kind | one point is | target |
|---|---|---|
| lines | a block of statements in a procedural block | at least 90% |
| branches | an arm of an `if`, a `case` or a conditional operator, also in a continuous assignment | at least 90% |
| expressions | a term of a logical condition that decides its result, in procedural code and in continuous assignments | reported only |
| cover points | a bin of a covergroup or a cover property of `dv/cover` | every one hit |

The coverage simulator does not count a continuous assignment without a
condition (it has no line point of its own), a condition with more than 32
combinations of its terms, toggles of signals, or the states and arcs of
state machines. Lines and branches of the testbenches and models are not
counted.

## Documents

| document | contents |
|---|---|
| `doc/interface.rst` | ports, AXI behaviour, DFI-style timing, resets and the outcome of requests that meet |
| `doc/registers.rst` | the register map; `include/bsl_regs.h` is the same map for software |
| `doc/specification.rst` | units, their contracts and the timing-constraint table |
| `doc/units/` | one page per unit |
| `doc/design_review.rst` | the review findings, their fixes and the tests that cover them |
| `doc/test_plan.rst` | the tests and what each checks |

## Measured results

Measured at 320 MHz with the reset-default timing set, refresh on (per-bank,
the default), after power-up through the registers, with the device models
checking every constraint, the power-up sequence and refresh accounting in
real time.

| figure | target | small build | large build | make target |
|---|---|---|---|---|
| data-bus utilization, 64-byte sequential reads, one port | at least 85% | 98.0% | 99.9% | `make test` (`top_util_seq_*`, `top_maint_util_seq_*`) |
| data-bus utilization, random 2:1 read/write mix, three ports | at least 55% | not applicable | 62.2% to 65.0% | `make test` (`top_util_mix_large`, `top_maint_util_mix_large`) |
| worst audio read latency, other ports saturating | at most 150 cycles | 84 cycles | 73 cycles | `make test` (`top_r6_audio_latency_*`, `top_maint_audio_latency_*`) |
| worst audio read latency with PHY update windows | at most 150 cycles | 90 cycles | 88 cycles | `make test` (`top_maint_update_windows_*`) |
| switch blackout, worst of every pair of points, precharged idle or self-refresh, 100 random switches | at most 4 us | 3.6 us | 3.5 us | `make test` (`top_sw_blackout_*`, `top_sw_underrun_*`) |
| audio DMA FIFO underruns over 100 random switches | none | none | none | `make test` (`top_sw_underrun_*`) |
| constraint violations seen by the device model | zero | zero | zero | `make test` |
| deliberate test bugs caught | every one, at most two waived | 44 of 47 caught, 1 proved equivalent, 2 waived as equivalent | | `make mutants` |
| full-size synthesis at the slow corner, 320 MHz | no negative slack | met with 11 ps to spare, 121,064 cells | met with 1 ps to spare, 306,568 cells | `make synth` |
| line, branch and expression coverage of the RTL, unit and model lists only | at least 90% of lines and of branches, and every cover point hit | 99.2% of lines, 97.7% of branches, 96.2% of expressions; 181 of 183 cover points hit | | `make coverage TEST_LISTS="dv/lists/models.list dv/lists/unit_*.list"` |

Synthesis figures are the synthesis estimate of the layout (wires, clock
tree and port buffers). The latest path of the large build runs from the
scheduler's open-bank flags to the write data buffer's reference counts,
and that of the small build from a queue entry register to the timing
unit's registered legality bits. Neither build has been placed and routed.

## Known issues

Each line is a known failure, a missed check or a feature not yet built,
with its reason.

- `refresh_fast_ticks` fails in the coverage simulator, whose random
  stream differs from the simulator's (a debt of 9 passed the limit of 8
  with up to two reference ticks a cycle, a rate above the 0.61 ticks a
  cycle that the refresh unit's limit margin is sized for), so
  `make coverage`, and with it `make ci`, fails.
- `make coverage` has not been run to its end over every list since the
  cover points and expression counts were added. Only the unit and model
  lists were run, so the coverage figures below leave out the top-level
  tests and the cover points that only they reach, and the run time of
  `make ci` with coverage is not known.
- The top-level lists were run in the coverage simulator only in part (92
  of 138 tests, the rest cut off by time). With the unit and model lists
  they give 99.4% of lines, 98.5% of branches and 97.2% of expressions, and
  every cover point is hit except the three switch corners below, so these
  figures are not yet those of a complete `make coverage`.
- `corner_faw_across_swap` is hit by `timing_faw_swap` at the timing unit,
  and `top_sw_faw_*` does not reach it.
- `top_sw_debt_audio_*` requests its switch at a debt of 13, one unit below
  the limit level of 14 (postponement limit 16), so
  `corner_switch_debt_audio` is not hit by it.
- `top_sw_raw_*` sends the read after the write's B, and the switch holds
  admission, so the read reaches the queue after the write has drained and
  `corner_switch_raw_queued` is not hit by it.
- `top_sw_row_hits_*` failed in the coverage simulator before its stream
  flag and the watcher of `top_maint_audio_refpb_bank_*` moved to class
  members, because that simulator gives a forked process its own copy of
  a task's locals. Neither has been run there since.
- The design has not been placed and routed (no `make pnr`).
- The bank-state proof covers one rank, two banks and two rows with the
  default address map. The stretched-clock proof runs the switch unit
  against a model of the channel, and one of its assumptions (the
  initialization unit sends no command once a switch has paused traffic)
  rests on a reading of that unit, not on the specification.
- The timing margin at 320 MHz is 11 ps (small build) and 1 ps (large
  build) by the synthesis estimate, before placement.
- tMRD at its smallest value (4 tCK) is never hit exactly, because the
  switch releases traffic at least two cycles after its last MRW and only
  the switch sends MRW outside power-up, where the reset set is in force.
  `top_maint_min_spacing_low_small` and `_large` fail for this reason.
- Firmware cannot send its own MRW or MRR to the DRAM. Mode registers are
  written only from the initialization and per-point tables.
- A refresh takes the class that ranks above audio two units before the
  postponement limit, so that it issues before the limit at every operating
  point. Audio can therefore wait behind a refresh that had two units of
  postponement left.
- A refresh paid for a switch or a PHY window, a pull-in escalated past its
  wait, or an escalated MRR or ZQ step can start on the bank or rank of a
  pending audio entry.
- With refresh turned off in its settings, the refresh round that a rank
  owes after a self-refresh exit never completes, so a later self-refresh
  entry, and a switch through self-refresh, wait forever.
- The two-unit margin of the limit class holds for one rank at the slowest
  point. When both ranks of a channel reach it in the same cycle at 40 MHz
  and 4x, the second refresh can land up to 60 ns after its limit by
  estimate.
- When initialization fails, requests that the ports accepted before the
  failure wait until the next controller reset.
- A PHY that never drops its update or master request holds its channel.
  Only the window error is raised.
- An update window requested during a switch waits until the switch ends.
- A channel with queued writes drains for 24 cycles before a PHY window is
  granted, because no channel status shows write data in flight.
- The power units treat a channel with any read or write data in flight as
  busy, so traffic on one rank keeps the other out of power-down.
- A read of either half of a write sent as two BL16 commands waits for the
  second half's data too, a cycle or two longer than needed.
- MRR reads are not part of the turn-taking between forwarded and DRAM
  reads.
- Audio priority passes along a dependency chain one link per cycle.
- The ordering model's four-entry pipeline run is bounded at 9 cycles,
  because the full run takes over five minutes, and the pipeline model
  leaves out one of its eleven request kinds.
- The reference-time crossing rejects a step above 15 ticks (0.61 us), and
  its fallback count runs up to 63% fast at 40 MHz, where one controller
  cycle stands for one tick.
- The scheduler testbench checks the first-legal-phase rule across cycles
  for ACT, audio column commands and best-effort reads in runs without
  writes, not for every command.
