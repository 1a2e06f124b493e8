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
- Fatal errors (initialization timeout, training failure, PHY error,
  switch handshake timeout) end every outstanding and later AXI burst with
  SLVERR, without waiting for the channels, until a controller reset.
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
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each against its test, in parallel |
| `make formal` | the proofs of `dv/formal` (timing counters, bank-state consistency, no command while the clock is stretched), then the same properties as concurrent assertions in the simulator |

Outside CI: `make coverage` (line and branch coverage of the RTL in the
coverage simulator over every test list), `make model` (the ordering
models, with the Debian package `rumur`), `make synth` (full-size synthesis
and timing at the slow corner, `SYNTH_BUILD=small|large`,
`SYNTH_TOP=bsl_top|bsl_channel`). The tools behind each target, and their
versions, are listed in [tools/README.rst](tools/README.rst).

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
| line and branch coverage of the RTL | at least 90% each, and the test plan's cover points | 99.4% of lines, 98.6% of branches over both builds; cover points not checked | | `make coverage` |

Synthesis figures are the synthesis estimate of the layout (wires, clock
tree and port buffers). The latest path of the large build runs from the
scheduler's open-bank flags to the write data buffer's reference counts,
and that of the small build from a queue entry register to the timing
unit's registered legality bits. Neither build has been placed and routed.
The coverage simulator counts statements in procedural blocks only, not
continuous assignments or expressions, so its figures overstate coverage.

## Known issues

Each line is a known failure, a missed check or a feature not yet built,
with its reason.

- `make coverage` runs outside CI and fails: the test plan's cover points
  are prose that the target cannot check. `top_sw_row_hits_*` also failed
  there before its
  stream flag and the watcher of `top_maint_audio_refpb_bank_*` moved to
  class members, because the coverage simulator gives a forked process its
  own copy of a task's locals; the coverage run was not repeated after
  that change.
- The design has not been placed and routed (no `make pnr`).
- The bank-state proof covers one rank, two banks and two rows with the
  default address map. The stretched-clock proof runs the switch unit
  against a model of the channel, and one of its assumptions (the
  initialization unit sends no command once a switch has paused traffic)
  rests on a reading of that unit, not on the specification.
- The timing margin at 320 MHz is 11 ps (small build) and 1 ps (large
  build) by the synthesis estimate, before placement.
- Firmware cannot send its own MRW or MRR to the DRAM. Mode registers are
  written only from the initialization and per-point tables.
- An update window requested during a switch waits until the switch ends.
- A PHY window is granted no earlier than 12 cycles into its drain, even
  with no data in flight, because the power unit reports no status for a
  power-down or self-refresh exit that it requested before the pause.
- A read of either half of a write sent as two BL16 commands waits for the
  second half's data too, a cycle or two longer than needed.
- MRR reads are not part of the turn-taking between forwarded and DRAM
  reads.
- Audio priority passes along a dependency chain one link per cycle.
- The ordering model's four-entry pipeline run is bounded at 9 cycles,
  because the full run takes over five minutes, and the pipeline model
  leaves out one of its eleven request kinds.
- The refresh limit lead does not cover a rise of the temperature
  multiplier between an MRR and its readout, during which the device already
  counts at the new rate while the refresh unit counts at the old one. By
  reasoning, the difference is also never taken back: a rise read at a slow
  point and a fall read at a fast point (a shorter readout delay) leave the
  unit's debt a little lower than the device's each time, so it can drift
  toward the limit over many such pairs. Taking the new multiplier from the
  MRR decision, with the compare at 4x and the lead plus the elapsed ticks
  until the readout, would close both. It is not built.
- A PHY window relies on payment down to `window_threshold`, which you must
  keep, with the units of the window and the lead, within the postponement
  limit. A refresh paid for a PHY window waits while audio entries hold its
  bank or rank, so under unbroken audio traffic to every bank of a rank the
  window waits until the traffic breaks or the PHY withdraws its request.
  A switch holds admission after `escalate_wait` and does not wait.
- The switch payment covers a 4 us blackout with the limit lead of the
  point in force. After a switch into a slower point the lead is longer, so
  the debt after the blackout can be inside the new lead. With refresh
  limits too tight for the blackout at the multiplier in force
  (`postpone_limit + pullin_limit` below the blackout units plus the lead),
  or a `refi_unit` below 93, the payment stops at the pull-in limit and the
  debt can pass the postponement limit in the blackout.
- `top_sw_blackout_4x_*` passes on the design before the blackout payment
  too, although the refresh unit testbench measures 33 units over a 4 us
  pause at 4x, which takes a debt of 8 past the limit of 32. Why the device
  model's accounting sees no violation in that run was not found.
- The coverage simulator was not run on the refresh unit testbench's
  blackout and self-refresh lead phases, nor on `freq_pay_wait`.
- A refresh paid for a switch or a PHY window, or a pull-in escalated past
  its wait, can start on the bank or rank of an audio request that the port
  has accepted and the queue has not yet taken. Holding these back too kept
  `top_sw_stretch_small` from ever starting a switch at 40 MHz under audio
  traffic.
- The reference-time crossing rejects a step above 15 ticks (0.61 us), and
  its fallback count runs up to 63% fast at 40 MHz, where one controller
  cycle stands for one tick.
- The scheduler testbench checks the first-legal-phase rule across cycles
  for ACT, audio column commands and best-effort reads in runs without
  writes, not for every command.
