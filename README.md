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
  switch handshake timeout) answer every later AXI burst with SLVERR, and
  the rest of every outstanding burst from two cycles after detection,
  without waiting for the channels, until a controller reset.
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
| `make coverage` | every test of `dv/lists/*.list` again in the coverage simulator, then line, branch and expression coverage of the RTL over both builds, and the hits of every cover point of `dv/cover` |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its test |
| `make formal` | the proofs of `dv/formal` (timing counters, bank-state consistency, the queue's age order, the first-legal rule at the scheduler's pick, no command while the clock is stretched), then the same properties as concurrent assertions in the simulator |

In CI the test runs and the coverage runs may each take every core, the
test bugs take four and the proofs two, so that no core idles once the
shorter targets end. Each proof task has an hour in CI. Outside CI each
target takes every core (`JOBS`, `COVERAGE_JOBS`, `MUTANT_JOBS` and
`FORMAL_JOBS` set the count).

The test, coverage and test-bug runners read the lists through
`dv/lists/test_list.py`, so a line means the same to each of them, and a
line that it cannot read fails the run. The test and coverage runs start
the longest tests first, by the expected times in `dv/lists/durations.txt`.
A test that the table does not name is given the median time of its
testbench. You can refresh the table from the results of a run with
`python3 dv/lists/test_list.py durations build/test/results.txt`
(`--run coverage` for `build/coverage/results.txt`).

`make formal` prints each proof task with its mode and depth, and fails
when a task fails, times out or is left undecided. Every proof is
unbounded except the reachability run of the stretch proof, which is
bounded at 55 cycles. The sizes, assumptions and run times are in the
test plan's formal section. The times below are those of the last
`make formal` run, with `FORMAL_JOBS=2` on the shared 8-core machine
while other runs held its load average above 20.

| proof task | property | mode | depth | `make formal` time, wall (process) |
|---|---|---|---|---|
| `bsl_timing_counter:burst`, `:plain` | a timing counter's legality against the load formula | prove | unbounded | 7 s (2 s), 5 s (2 s) |
| `bsl_sched_bank` | bank-state consistency of the scheduler with the queue, for any decisions that keep to the pick facts | prove | unbounded | 642 s (369 s) |
| `bsl_cmd_queue_order` | the queue's age order is a strict total order, and every dependency points at an older entry | prove | unbounded | 65 s (32 s) |
| `bsl_sched_pick:pick_one_rank`, `:pick_two_ranks` | a legal candidate of the highest class present is decided in its cycle and first free phase, for all fourteen candidates, and the pick facts that the bank-state proof assumes | prove | unbounded | 177 s (43 s), 256 s (59 s) |
| `bsl_sched_pick:candidates` | the candidate facts that the pick proof assumes | prove | unbounded | 177 s (69 s) |
| `bsl_freq_stretch:prove` | no command while the clock is stretched, with the switch and initialization units | prove | unbounded | 127 s (63 s) |
| `bsl_freq_stretch:reach` | the stretch proof's cover points (the boot stretch, a PREA carried into a switch) | cover | 55 cycles | 219 s (138 s) |
| `bsl_formal_tb` | the same properties as concurrent assertions in the simulator | simulation | 20,000 cycles | 7 s |

The file `dv/formal/bsl_sched_bind.sv` places the first-legal rule as
concurrent assertions in every scheduler, and both top-level file lists
include it, so every top-level test checks the rule.

Outside CI: `make model` (the ordering
models, with the Debian package `rumur`), `make synth` (full-size synthesis
and timing at the slow corner, `SYNTH_BUILD=small|large`,
`SYNTH_TOP=bsl_top|bsl_channel`), `make pnr` (layout of both builds,
described below) and `make netlist-sim` (the simulation checks of the
synthesized small build alone). The tools behind each target, and their
versions, are listed in [tools/README.rst](tools/README.rst).


### Coverage

`make coverage` builds each testbench of the lists once in the coverage
simulator, runs every test there with its own seed and plusargs, and merges
the counts of the passing tests by source line, so a line of `rtl/` is hit
when any instance in either build reached it. It fails when a test fails,
when lines or branches fall below 90%, when a cover point of `dv/cover` was
never hit or is placed in no build, and when a data file is missing or holds
a line that it cannot read. Every exclusion is in `dv/coverage_exclusions.txt` with its reason.
A test line marked `xfail-coverage` is a known failure in the coverage
simulator only, and one marked `xfail-simulator` in the simulator only. The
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

### CI time

The last clean-clone run of `.ci/run` on the shared 8-core machine took
2,651 s in all. Every target passed except `make coverage`, which failed
only on the five tests whose marks were then set (see Known issues). Its targets run side by side, and the longest path is the
coverage simulator's build of the large top-level testbench followed by
its longest tests.

| target | time in that run |
|---|---|
| `make formal` | 409 s |
| `make mutants` | 415 s |
| `make test` | 1,215 s |
| `make coverage` | 2,651 s |
| build of `tb_large` in the coverage simulator, per-cycle code at `-O1` | 1,919 s |
| `top_maint_power_up_full_large` in the coverage simulator | 703 s |

The top-level coverage builds compile their per-cycle code at `-O1`, which
runs the top-level tests three to six times faster than unoptimized, and
the unit testbenches stay unoptimized, because at `-O1` the compiler spent
over an hour on the queue testbench's per-cycle file in an earlier run.

## Layout

`make pnr` synthesizes each build whole, places and routes it with the
stock OpenROAD-flow-scripts flow on ASAP7 under the router, checks the
flow's reports, proves the routed netlist equal to the RTL, and then runs
the synthesized small build in the simulator. It runs outside CI. The flow
settings are in `syn/config.mk`, the constraints in `syn/bsl_top.sdc` and
the report check in `syn/check_pnr.py`. The two flow hooks that use the
router's own commands are in `tools/` (see
[tools/README.rst](tools/README.rst)). You can select blocks with
`PNR_BLOCKS` (pairs of build and top module, `small:bsl_top large:bsl_top`
by default), and results go to `build/pnr/BUILD-TOP`.

### Constraints

The block is timed at 320 MHz (3,125 ps). Setup is checked at the slow
corner (WC) and hold at the fast corner (BC), with 100 ps of clock
uncertainty on both. Every data port has a maximum delay of a fifth of the
period and a minimum delay of 20 ps. These delays count from a virtual copy
of the controller clock, which the router aligns with the clock tree from
the end of the floorplan on, so that the neighbours that drive and take the
ports are taken to sit on the same tree. The reference reset has the same
share of the reference period, against the reference clock. The reset
inputs are left out of timing until the clock tree is built, because only
the placement repair buffers their nets.

The hold check at the write pins of the register-file macros (write data,
address, enable and mask) carries 150 ps of uncertainty. The read-return
wires into these pins time up to 48 ps faster once extracted than on their
global routes, and the extra margin has the repairs before routing pad
them.

### Macros

RAMs over 4,096 bits are placed as the platform's register-file macros
(64x64 and 128x64, one read and one write port), 15 in the small build
and 38 in the large one. `syn/macro_place.tcl` stacks them in columns at
the left and right edges of the core, with their pins toward the core and
a halo of 2 um. The flow's own macro placer left pin edges facing other
macros across gaps of 2 to 5 um, and the router could not clear the 465
violations in such a gap. The core is sized for 45% utilization.

### Hold repair

At the fast corner nearly every register pair needs padding, a register's
path back to itself included. The flow's repair after the clock tree stops
with a warning once its hold buffers reach a fifth of the cell count.
`syn/hold_repair.tcl` runs the hold repair again right after it, with no
limit on that share. After detailed routing, a hook repairs hold once more
on the extracted wires and routes the changed nets again, in rounds, and
undoes a round that leaves timing worse. Without it, ends
that the repair on global routes had left at zero slack came out of
routing up to 48 ps short.

### Results

The small build was laid out on revision 7cb8e51, taken whole through
`make pnr` on a shared machine with three threads, before the hold repair
on extracted wires was added. The flow's repair after the
clock tree added 31,115 hold buffers and stopped at its limit with 22,181
ends short, and the second repair padded them with 93,403 more. The run
routed with no DRC violation and met setup at both corners, but it missed
hold at BC by 47.7 ps on 387 ends: 159 write pins of the ports' read-data
macros fed from the channel's read return (`o_rret`), and 228 other ends
by up to 7 ps. Timed with 100 ps of uncertainty at every end, it missed
by 23.2 ps on 240 ends. The second attempt took the first run's global
routes through detailed routing again with the hold repair on extracted
wires, and passed every check. Its first round found 4,020 ends under the 2 ps
margin that the hook aims for, padded them with 2,257 buffers and resized
30,863 cells, which cost 6 ps of setup at WC.

The large build has no routed result on this revision. Its whole
`make pnr` run and a run resumed from its placement were each stopped by
the machine's out-of-memory killer during the clock tree stage, while
other work on the shared machine held most of its 23 GB. A third run,
resumed from the same placement, ended after the second hold repair of
the clock tree stage (187,357 buffers added, worst setup -19.3 ps on the
placement estimate before setup repair) without writing a result. Its row below is from the flow's repair alone on earlier
RTL.

| block | cells | macros | area | setup at WC, worst and total | hold at WC | setup at BC | hold at BC, worst and total | unrouted nets | DRC violations | flow time |
|---|---|---|---|---|---|---|---|---|---|---|
| small build, second attempt, with the hold repair on extracted wires | 278,328 | 15 | 33,196 um2 | 68.8 ps, 0 ps | 2.2 ps | 950.9 ps | 2.2 ps, 0 ps | 0 of 280,620 | 0 | 3,163 s (stages up to global routing from the first run) |
| small build, whole, first run | 276,065 | 15 | 33,411 um2 | 74.8 ps, 0 ps | 1.4 ps | 970.3 ps | -47.7 ps, -1,525.7 ps | 0 of 278,357 | 0 | 3,142 s |
| large build, whole, earlier RTL, flow's repair alone | 508,035 | 38 | 67,221 um2 | -272.3 ps, -1,601.7 ps | not recorded | not recorded | -206.2 ps, -1,263,502 ps | 0 of 514,241 | 0 | 2,845 s |

Cell counts include the clock tree and the hold buffers, and leave out
fillers and taps. Synthesis in `make pnr` gave 142,035 cells for the small
build and 340,602 for the large one, with 24,747 and 52,829 registers.

The equivalence check proves the routed netlist equal to the RTL with the
macros compared at their pins. Values that the RTL leaves unknown are taken
as don't-care, because the reference holds some, and registers need not
pair one to one. The synthesized netlist of the small build runs
`top_smoke_small` with the platform's cell models through a wrapper
that restores the RTL top's parameters and port types
(`dv/netlist/bsl_top_netlist_wrap.sv`), and `dv/netlist/tb_reset_x.sv`
starts it from unknown register contents, holds both resets for 64
cycles and checks for 256 cycles after their release that every control
output is known: AXI valids and readies, APB ready, the DFI command and
chip select of every phase, write data enables, the DRAM reset, the
interrupt and the handshake requests and acknowledges. The controller has
no CKE pin. CKE follows from the power-down and self-refresh commands in
the command field.

| check | small build | large build |
|---|---|---|
| routed netlist equal to the RTL | proved for the second attempt's netlist, with the 15 macros compared at their pins. The check of the whole run's netlist ran out of its 3,600 s wall budget with no answer. | not run |
| `top_smoke_small` on the synthesized netlist | passes | not run |
| control outputs known after reset from unknown state | every one known for 256 cycles after release | not run |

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
real time, and the audio guard and the first-legal assertions on.

| figure | target | small build | large build | make target |
|---|---|---|---|---|
| data-bus utilization, 64-byte sequential reads, one port | at least 85% | 98.0% | 99.9% | `make test` (`top_util_seq_*`, `top_maint_util_seq_*`) |
| data-bus utilization, random 2:1 read/write mix, three ports | at least 55% | not applicable | 65.6% to 65.9% | `make test` (`top_util_mix_large`, `top_maint_util_mix_large`) |
| worst audio read latency in the latency tests, other ports saturating | at most 150 cycles | 69 cycles | 70 cycles | `make test` (`top_r6_audio_latency_*`, `top_maint_audio_latency_*`) |
| worst audio read latency in the window tests, with PHY update windows | at most 150 cycles | 72 cycles | 78 cycles | `make test` (`top_maint_update_windows_*`) |
| switch blackout, worst of every pair of points, precharged idle or self-refresh | at most 4 us | 3.48 us | 3.57 us | `make test` (`top_sw_blackout_idle_*`, `top_sw_blackout_sr_*`, `top_sw_underrun_*`) |
| audio DMA FIFO underruns over 100 random switches | none | none over 100 switches | none over 100 switches | `make test` (`top_sw_underrun_*`) |
| constraint violations seen by the device model | zero | zero | zero | `make test` |
| constraints of the requirements met at exactly their minimum in a directed test | every one | every one | every one | `make test` (`top_min_spacing_4tck_*`, `top_max_spacing_*`, `top_maint_min_spacing_low_*`, `top_maint_min_spacing_high_*`, `top_feat_rpab_exact_*`) |
| deliberate test bugs caught | every one, at most two waived | 66 of 72 caught, 4 proved equivalent, 2 waived with their reasons | | `make mutants` |
| ordering models: every shipped configuration passes and every rejected rule fails | all ten as expected | three configurations pass, seven rejected rules fail, in 625 s, on the RTL before this revision's changes | | `make model` |
| full-size synthesis at the slow corner, 320 MHz | no negative slack | met with 13 ps to spare, 133,770 cells; 299 ps short before repair | met with 8 ps to spare, 327,582 cells; 596 ps short before repair | `make synth` |
| line, branch and expression coverage of the RTL, both builds | at least 90% of lines and of branches, and every cover point hit | 99.4% of lines, 98.4% of branches and 97.5% of expressions over the 349 merged tests of both builds, every cover point hit; that run failed on five tests, four known coverage-simulator failures since marked and one known simulator failure that passed there | | `make coverage`, in `make ci` |
| setup slack after layout at the slow corner (WC), 320 MHz | no negative slack | 68.8 ps | -272.3 ps on earlier RTL, missed | `make pnr`, second attempt from global routing for the small build |
| hold slack after layout at the fast corner (BC) | no negative slack | 2.2 ps (-47.7 ps in the whole run, before the hold repair on extracted wires) | -206.2 ps on earlier RTL, missed | `make pnr`, second attempt from global routing for the small build |
| nets left unrouted and router DRC violations | none | none | none on earlier RTL | `make pnr`, both attempts for the small build |
| routed netlist proved equal to the RTL | proved | proved (second attempt) | not run | `make pnr`, second attempt from global routing for the small build |
| synthesized netlist: `top_smoke_small`, and control outputs known after a reset from unknown state | both pass | both pass | not run | `make pnr`, `make netlist-sim` |

The latency and underrun figures are the worst of the tests named in
their rows, in the simulator. The blackout row leaves out `top_sw_blackout_4x_*`,
which programs MRW waits of about 0.9 us per point to stretch every
blackout toward 4 us, and whose longest blackout in the large build was
4.13 us; that test checks refresh accounting, not the blackout. The exact-minimum tests require each of their
rules to be met at exactly its programmed value at least once.

The `make synth` figures are the synthesis estimate of the layout (wires,
clock tree and port buffers) on revision 7cb8e51, before the refresh, switch-hold, port and scheduler
changes merged after it. The figures before
repair time the netlist as synthesis leaves it, with ideal clocks and wires
by fan-out and no buffers added. Before repair, the latest path of the
large build runs from the channel arbiter's admission register
(`u_arb.admit_r`) into the refresh unit's request register and the write
data buffer's ready flags, and that of the small build runs from the read
splitter's address register through the audio port's bank count
(`u_banks.count_r`). The latest path of the large build's estimate runs
from a queue entry into the timing unit's legality registers. The layout
figures of the large build were taken on earlier RTL (see Layout).

## Release

Release 1.0 is not named yet. It needs every feature of the requirements
built and tested at the top level, every target met or listed as a miss,
and a known-issues list with no data corruption and no hang. The list
below still holds broken invariants of the refresh and audio rules: the
early limit-class refresh of `top_sw_debt_audio_large` and of an escalated
MR4 poll, the pull-in limit that repeated multiplier changes can pass, and
the refresh limit that the sustained-load case at 40 MHz and 4x can pass.
It also holds waits with no bound: a switch payment that never ends when
`pbr2pbr` is at or above a unit, and a PHY window under unbroken audio to
every bank of a rank. In the coverage simulator the traffic of
`top_maint_limit_aimed_*` does not drain, which may be a hang. The large
build has no layout result.

## Known issues

Each line is a known failure, a missed check or a feature not yet built,
with its reason. The tests named here are marked `xfail` in their lists.

Failing tests:

- `top_sw_debt_audio_large` fails on the audio guard in the simulator
  since the merges of this revision, after passing on each branch alone,
  and passes in the coverage simulator (marked `xfail-simulator`). After a switch from
  point 0 to point 2 through self-refresh, a REFAB in the refresh unit's
  limit class is decided on the rank of a waiting audio write while the
  device model has 850.8 ns left against the guard's lead of 841.3 ns,
  9.5 ns early, which is less than one controller cycle at point 2. The
  unit's compare runs for the next cycle and its self-refresh accounting
  can leave it ahead of the device by two cycles of the point in force,
  which the guard allows, so the cause of the rest is not known. The
  refresh unit tests and the other switch and audio tests pass.
- `top_maint_limit_aimed_small` and `_large` fail in the coverage
  simulator only (marked `xfail-coverage`): after 60 us of writes aimed at
  the banks left in each rank's refresh round at 40 MHz and 4x, the traffic
  does not drain within 40,000 cycles (1 ms). Writes stay queued at the
  ports with 7 or 8 write responses outstanding per port, while the device
  debt stayed at 27 to 30 against 32. This may be a hang and has not been
  examined. It passes in the simulator.
- `top_maint_audio_pay_window_small` and `_large` fail in the coverage
  simulator only (marked `xfail-coverage`): none of the 8 (small) and 7
  (large) reads aimed at the cycle before an escalated REFAB's decision
  was accepted while the request waited, so the sweep did not reach its
  case there. The audio guard flagged nothing. They pass in the simulator.

Coverage, proofs and test bugs:

- Since the scheduler stopped younger hits behind an aged entry that
  needs a PRE, only `top_feat_urgency_large`, `sched_random`,
  `sched_random_audio` and `sched_timing_random` have been run in the
  coverage simulator. They pass, and the other tests there have not been
  run again.

- `make ci` took 2,651 s in its last clean-clone run, against its
  half-hour aim, on the shared 8-core machine (see CI time). The coverage
  simulator's build of `tb_large` and the longest top-level tests there
  set that time.
- The stretched-clock proof runs the switch and initialization units
  against a model of the channel without timing, so it assumes that a
  PREA which a PHY master window carries into a switch is decided within
  eight paused cycles or after the switch's self-refresh exit, as tPPD and
  the rank's self-refresh make it in the design. Its cover run no longer
  reaches a switch stretch after a late power exit.
- The formal harnesses hold the scheduler's input of the audio banks that
  the real-time port holds at zero, so no proof covers how that input keeps
  maintenance off waiting audio. The audio guard checks it in every
  top-level test, and the port unit tests check the port's side of it.
- The test bugs M58 to M61, in the audio banks of the real-time port, were
  drawn after the last `make mutants` run, so the figure in the results
  table leaves them out. Each was caught when its row was run alone.
- The bank-state proof covers one rank, with queued entries in two banks
  and two rows. It takes the pick facts from the pick tasks instead of
  proving them through the pick, so it holds only while those tasks pass.
- The scheduler testbench's first-legal check leaves out page-close PREs,
  the precharges that a maintenance request sends ahead of its own
  command, and entries within two cycles of `age_limit`.
- The audio sweeps launch each read in the cycle in which the escalated
  request appears at the refresh unit, so the read is accepted while the
  request waits, but usually 7 to 30 cycles before the request would be
  decided. Their second phase aims up to eight reads at the last cycle
  before the decision, timed from the rank's closing PREA where a control
  attempt saw one and from the request otherwise. Because traffic moves
  the decision, only some of them land there, and one landing is
  required. In the last runs 6 of 8 land in `top_maint_audio_mrr_small`, 4
  of 7 in `top_maint_audio_mrr_large`, 5 of 8 in
  `top_maint_audio_zq_small`, 4 of 6 in `top_maint_audio_zq_large`, 6 of
  8 in each `top_maint_audio_pay_window_*` and 8 of 8 in
  `top_maint_audio_pullin_large`. The pull-in sweep reaches its
  escalations only in power-down, because a pull-in on a bank that takes
  queued work is withdrawn as soon as it escalates, when its rank, no
  longer idle, has no pull-in to replace it. The sweeps and
  `top_maint_sr_audio_entry_*` read the maintenance requests and the
  self-refresh round through white-box probes, which read zero on the
  synthesized netlist.
- Only `top_feat_addr_map_*` programs the address map, and only
  `top_feat_page_policy_*`, `top_feat_urgency_large` and
  `top_feat_rpab_exact_*` change SCHED. The other top-level tests run with
  the reset-default map, hashing off and a page idle time of 16 cycles.
- `top_feat_urgency_large` checks the end-to-end effect of urgency, not the
  arbiter's bound of `starve_limit + 4 * B + 1` open cycles, because open
  cycles depend on the queue's free count, which the ports do not show.
  Only the arbiter testbench checks that bound.
- The audio sweeps and the fatal-error tests have not been run in the
  coverage simulator since they were given the aimed-read requirement,
  the pull-in stimulus in power-down and the in-flight check. Two builds
  of `tb_large` there were stopped when the compiler ran out of memory on
  the shared machine.
- The ordering model's four-entry pipeline run is bounded at 9 cycles,
  because the full run takes over five minutes, and the pipeline model
  leaves out one of its eleven request kinds.

Layout and timing:

- `make pnr` has not been run whole with the hold repair on extracted
  wires. The small build passed every check in a second attempt that took
  the whole run's global routes through detailed routing again with it.
  The whole run missed hold at BC by 47.7 ps (1,525.7 ps in total) on 387
  ends, 159 of them write pins of the ports' read-data macros (see
  Layout).
- The equivalence check of the whole `make pnr` run's routed netlist of
  the small build ran out of its 3,600 s wall budget with no answer, on a
  shared machine that gave it half of its three threads. The second
  attempt's netlist, which the layout figures describe, was proved equal.
- The large build has no layout result on this revision, because the
  machine's out-of-memory killer stopped two runs during the clock tree
  stage and a third ended there without a result. On earlier RTL, with the flow's repair alone, it routed with no
  DRC violation but missed setup at WC by 272.3 ps and hold at BC by
  206.2 ps. Its routed netlist has not been proved equal to the RTL.
- Before repair, `make synth` misses 320 MHz by 299 ps in the small build
  and by 596 ps in the large one (1.1 us in total), and meets it only on
  the estimate after repair (13 ps and 8 ps to spare). The large build's
  worst paths run about 50 gates from the channel arbiter's admission
  register into the refresh unit's request and the write data buffer's
  ready flags.
- The layout and `make synth` figures are on revision 7cb8e51. The
  refresh unit's turn order and readout take-back, the payment's
  acceptance hold, the shared address decode and the scheduler's aged-miss
  block and ready-bank output came after it and have not been laid out or
  synthesized.
- The port delays count from one virtual clock, whose latency spans both
  corners, so paths through ports read worse at each corner than they are.

Design:

- Each MR4 readout that changes the temperature multiplier leaves the
  refresh unit ahead of the device by up to 0.9 units at 40 MHz, and
  nothing takes that back, so after enough changes an idle rank that pulls
  in to the plain pull-in floor takes the device past its pull-in limit.
  `top_maint_temp_drift_falls_large` ends eight pairs of changes between 4x
  and 0.25x at a device debt of -30 against -32.
- Until a fall of the multiplier is read, the unit counts at the old rate.
  At 40 MHz a fall from 4x adds 1.1 to 2.0 units over the readout window,
  more than the spare unit of pull-in, so a refresh decided in the window at
  the floor of a round or a switch payment can pass the pull-in limit. No
  test produces it. Holding all pull-in during the window stalled the
  40 MHz switch payments of `top_maint_temp_drift_large`.
- Under sustained load at 40 MHz and 4x, every unit is paid at the
  refresh limit class. When no idle bank that needs no close is left in a
  round, the target of the rank that waits behind the other rank's refresh
  can take a write until its own request is presented, and a pair of
  refreshes then takes 68 tCK against 38.8 tCK for two units.
  `top_maint_limit_aimed_*` aims writes at the banks left in each round and
  does not produce it.
- A block on the targets of every rank at the refresh limit class, which
  would let both closes run side by side, made `top_sw_debt_audio_large`
  fail on the audio guard with two REFABs decided on the rank of a waiting
  audio write 28 and 42 ns before the guard's lead, so it is not in the
  design. Why the limit class came that early is not yet examined. The
  limit compare's readout window at 4x can raise the class early by any
  amount up to three leads at 1x, but that run was not probed.
- An MR4 poll that has waited `escalate_wait` goes out even when its rank
  is close to the limit, and the limit compare, which takes the readout
  window at 4x, can then raise a refresh to the limit class with up to
  four leads left at 1x, so it passes waiting audio. No test produces it.
- A PHY window relies on payment down to `window_threshold`, which you
  must keep, with the units of the window and the lead, within the
  postponement limit. A refresh paid for a PHY window waits while audio
  entries hold its bank or rank, so under unbroken audio traffic to every
  bank of a rank the window waits until the traffic breaks or the PHY
  withdraws its request.
- A switch payment in per-bank mode gains on each rank's debt only by the
  units that a refresh pays less those that fall due in `pbr2pbr`. With
  `pbr2pbr` at or above a unit at the multiplier in force the payment never
  ends, and the switch waits with no error.
- The switch payment covers a 4 us blackout with the limit lead of the
  point in force. After a switch into a slower point the lead is longer,
  so the debt after the blackout can be inside the new lead. With refresh
  limits too tight for the blackout at the multiplier in force, or a
  `refi_unit` below 93, the payment stops at the pull-in limit and the
  debt can pass the postponement limit in the blackout.
- When an urgent best-effort entry needs a PRE on a bank where an older
  entry of the other read/write group has a hit, younger best-effort hits
  to that bank wait until the group turns, because the older hit keeps the
  PRE back and the aged entry's block keeps the younger hits back. This was
  found by reading the rule and is not tested.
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
- The reference-time crossing rejects a step above 15 ticks (0.61 us), and
  its fallback count runs up to 63% fast at 40 MHz, where one controller
  cycle stands for one tick.
- No assertion bounds how long the real-time port is held while a switch
  payment refresh waits on its audio. The bound in the specification is
  derived from the audio latency bound, and the longest hold printed by
  `make test` on the switch and audio payment tests was 52 cycles
  (650 ns, `top_sw_underrun_large`). Pulses may follow one another with
  as few as two accepting cycles between them, one for each REFAB of an
  all-bank payment under unbroken audio, and no test measures the
  audio DMA's stall over a run of them.
