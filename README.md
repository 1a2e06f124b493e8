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

The test command, which CI runs, is `make ci`. It runs:

| target | what it does |
|---|---|
| `make lint` | both linters on both builds, every waiver with its reason |
| `make elab` | elaboration of both builds with no latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit and top-level test of `dv/lists/*.list` in the simulator |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each against its test |

Outside CI: `make model` (the ordering models, with the Debian package
`rumur`), `make synth` (full-size synthesis and timing at the slow corner,
`SYNTH_BUILD=small|large`, `SYNTH_TOP=bsl_top|bsl_channel`). The tools behind each target, and their versions, are
listed in [tools/README.rst](tools/README.rst).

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

Measured at 320 MHz with the default timing set. Refresh and power-up
sequencing are not built, so every figure was taken without refresh.

| figure | target | small build | large build | make target |
|---|---|---|---|---|
| data-bus utilization, 64-byte sequential reads, one port | at least 85% | 100.0% | 99.9% | `make test` (`top_util_seq_*`) |
| data-bus utilization, random 2:1 read/write mix, three ports | at least 55% | not applicable | 70.8% | `make test` (`top_util_mix_large`) |
| worst audio read latency, other ports saturating | at most 150 cycles | 53 cycles | 66 cycles | `make test` (`top_r6_audio_latency_*`) |
| constraint violations seen by the device model | zero | zero | zero | `make test` |
| deliberate test bugs caught | every one, at most two waived | 27 of 30 caught, 1 proved equivalent, 2 waived as equivalent | | `make mutants` |
| full-size synthesis at the slow corner, 320 MHz | no negative slack | not run | met with 1 ps to spare by the synthesis estimate of the layout | `make synth` |

## Known issues

Each line is a known failure, a missed check or a feature not yet built,
with its reason.

- Refresh, temperature polling and ZQ calibration are not built, so every
  test runs without refresh and the device model's refresh accounting is off.
- Power-down and self-refresh are not built.
- The operating-point switch is not built. The controller stays at the boot
  point, and the clock-generator and PHY frequency handshakes stay idle.
- Power-up sequencing and training are not built. `o_dram_reset_n` stays
  high, the DRAM must be initialized when the controller reset ends, and a
  controller reset in mid-traffic leaves banks open (the testbench closes
  them, as power-up sequencing will).
- PHY update, controller update and PHY master windows are not built, so
  their requests are never acknowledged.
- A commit of the timing set in force takes effect at once, because the
  switch that should apply it does not exist yet. `top_timing_commit_small`
  and `top_timing_commit_large` check the specified behaviour (effect at the
  next switch) and fail.
- The registers of refresh, power states, the switch, the PHY, the MRW and
  temperature tables and the per-port counters are not built. Their address
  ranges answer PSLVERR.
- The coverage, formal and layout targets are not built yet. CI runs lint,
  elaboration, the tests and the test bugs.
- The timing margin at 320 MHz is 1 ps by the synthesis estimate, and the
  design has not been placed and routed. The latest path runs from the
  arbiter's admission register through the queue decode and the scheduler's
  same-cycle hit bypass.
- An unbroken stream of forwarded best-effort reads holds best-effort reads
  from the DRAM for as long as it lasts, because each forward keeps return
  cycles free. Audio reads are not held this way.
- An audio read that needs more than 64 read-buffer slots on one channel (a
  FIXED burst over 64 beats, or an unaligned INCR burst that touches all 64
  blocks of its 4 KB page) waits for an empty read buffer, and its last
  pieces can then wait for the audio master's RREADY.
- The scheduler promotes aged best-effort entries, but not entries of ports
  that the arbiter found urgent, because queue entries carry no urgency.
- Maintenance commands below best-effort priority (ZQ, MRR, power-state
  entry) can wait a long time under unbroken traffic. Refresh escalates to
  its limit priority instead.
- Per-bank refreshes of different banks of one rank are held `rfcpb` apart,
  which is stricter than the device needs.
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
- The tests run in the simulator in CI. They also build and run in the
  coverage simulator, where coverage will be measured, but CI does not run
  them there yet.
