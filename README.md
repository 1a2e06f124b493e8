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

- AXI4 ports with every burst type, narrow and unaligned transfers, strobes, DECERR and SLVERR, in-order read return and a 4 KB audio read buffer per channel.
- Admission with strict audio priority, weighted round-robin, starvation timers and a queue reserve for audio.
- An 8-entry queue per channel with a programmable address map, bank hashing, hazard checks and forwarding of queued write data.
- A scheduler with an adaptive page policy, read/write grouping, the audio rule and up to two commands a cycle.
- Every timing constraint in tCK, with the four-activate window and two live timing banks.
- Refresh in reference time, all-bank or per-bank, with postponement and pull-in limits, MR4 polling and ZQ calibration.
- Power-down and self-refresh on idle timers, with an early wake for audio.
- Operating-point switches by clock stretching, with refresh payment, drain, PHY relock, timing-bank swap and MRW table.
- Power-up sequencing, PHY training and PHY update, controller update and PHY master windows.
- APB4 registers for every setting and table, status, errors, interrupts and per-port counters, with a C header.

## Builds

| build | channels | ranks per channel | AXI ports | file list |
|---|---|---|---|---|
| small | 1 | 1 | 2 | `rtl/bsl_small.f` |
| large | 2 | 2 | 4 | `rtl/bsl_large.f` |

## Running it

The test command, which CI runs, is `make ci`. It runs the six CI targets
side by side, writes each log to `build/ci/TARGET.log` and prints the end of
the log of any target that fails. You can run one list with
`make test TEST_LISTS=dv/lists/unit_sched.list`. The tools behind each target
and their versions are listed in [tools/README.rst](tools/README.rst), and
the CI shares, coverage rules and proofs are described in
`doc/verification.rst`.

| target | in CI | what it does |
|---|---|---|
| `make lint` | yes | both linters on both builds, every waiver with its reason |
| `make elab` | yes | elaboration of both builds, failing on a latch, combinational loop, undriven or multiply driven net |
| `make test` | yes | every unit and top-level test of `dv/lists/*.list` in the simulator |
| `make coverage` | yes | every test again in the coverage simulator, then line and branch coverage of the RTL and the cover points of `dv/cover` |
| `make formal` | yes | the proofs of `dv/formal`, then the same properties as assertions in the simulator |
| `make mutants` | yes | each test bug of `dv/mutants/mutants.tsv` applied to a copy of the RTL and run against its test |
| `make model` | no | the ordering models of `model/` (Debian package `rumur`) |
| `make synth` | no | full-size synthesis and timing at the slow corner (`SYNTH_BUILD=small\|large`, `SYNTH_TOP=bsl_top\|bsl_channel`) |
| `make pnr` | no | synthesis, layout, report check and equivalence check of each build, then `make netlist-sim` |
| `make netlist-sim` | no | `top_smoke_small` and a reset from unknown state on the synthesized small build |

## Measured results

The figures are measured at 320 MHz with the reset-default timing set and
per-bank refresh on, with the device models checking every constraint and
refresh in real time. The test, test-bug and coverage figures are from the
clean-clone CI run of revision f7753b5, the layout figures from `make pnr`
on revision a809d11, which has the same RTL and constraints, and the
figures before repair from `make synth` on revision 5d85b4d. Later commits
change only documents.

| figure | target | small build | large build | make target |
|---|---|---|---|---|
| data-bus utilization, 64-byte sequential reads, one port | at least 85% | 98.0% | 99.9% | `make test` (`top_util_seq_*`, `top_maint_util_seq_*`) |
| data-bus utilization, random 2:1 read/write mix, three ports | at least 55% | not applicable | 64.3% to 66.9% | `make test` (`top_util_mix_large`, `top_maint_util_mix_large`) |
| worst audio read latency, other ports saturating | at most 150 cycles | 73 cycles | 71 cycles | `make test` (`top_r6_audio_latency_*`, `top_maint_audio_latency_*`) |
| worst audio read latency with PHY update windows | at most 150 cycles | 91 cycles | 72 cycles | `make test` (`top_maint_update_windows_*`) |
| worst audio read latency with PHY update windows under audio on every bank of a rank | at most 150 cycles | 141 cycles | 119 cycles | `make test` (`top_audio_window_320_*`, `top_audio_window_40_4x_*`) |
| worst audio read latency with a late PHY window paid by REFAB, audio on every bank of a rank | at most 150 cycles | 360 cycles (missed, 4x) | 337 cycles (missed, 2x and 4x) | `make test` (`top_audio_window_late_refab_*`, known failures) |
| switch request to release, 40 MHz, debt at its limit, audio DMA running | at most 10 us (audio FIFO) | 6.6 us | 7.5 us | `make test` (`top_maint_switch_debt_40_*`) |
| switch blackout, worst pair of points | at most 4 us | 3.6 us | 3.5 us | `make test` (`top_sw_blackout_idle_*`, `top_sw_blackout_sr_*`, `top_sw_underrun_*`) |
| audio FIFO underruns over 100 random switches | none | none | none | `make test` (`top_sw_underrun_*`) |
| constraint violations seen by the device model | zero | zero | zero | `make test` |
| constraints met at exactly their minimum in a directed test | every one | every one | every one | `make test` (`top_min_spacing_4tck_*`, `top_max_spacing_*`, `top_maint_min_spacing_low_*`, `top_maint_min_spacing_high_*`, `top_feat_rpab_exact_*`) |
| test bugs caught | every one, at most two waived | 107 of 114 caught, 5 proved equivalent, 2 waived | | `make mutants` |
| ordering models | every shipped configuration passes, every rejected rule fails | 3 pass, 7 fail as expected (run on revision d9d22d2; the models are unchanged since) | | `make model` |
| line and branch coverage of the RTL, both builds | at least 90% each, every cover point hit | 99.2% of lines, 98.2% of branches (97.7% of expressions, reported only) over both builds, all 217 cover points hit | | `make coverage` |
| full-size synthesis, slow corner | no negative slack | 2 ps on the layout estimate (`make pnr`, 146,961 cells), 349 ps short before repair (`make synth` on revision 5d85b4d) | 12 ps on the layout estimate (`make pnr`, 362,013 cells), 594 ps short before repair (`make synth` on revision 5d85b4d) | `make pnr`, `make synth` |
| setup slack after layout, WC | no negative slack | 186.5 ps | 312.1 ps | `make pnr` |
| hold slack after layout, WC | no negative slack | 31.8 ps | 9.9 ps | `make pnr` |
| setup slack after layout, BC | no negative slack | 1014.6 ps | 864.3 ps | `make pnr` |
| hold slack after layout, BC | no negative slack | 5.7 ps | 2.4 ps | `make pnr` |
| unrouted nets and router DRC violations | none | none | none | `make pnr` |
| cells after layout, with clock tree and hold buffers | | 177,952, 15 macros, 26,065 um2 | 441,004, 38 macros, 63,657 um2 | `make pnr` |
| routed netlist equal to the RTL | proved | proved | proved | `make pnr` |
| synthesized netlist runs `top_smoke_small`, control outputs known after reset | both pass | both pass | not required | `make pnr`, `make netlist-sim` |

The latency and blackout figures are the worst of the named tests. The
blackout row leaves out `top_sw_blackout_4x_*`, which stretches the MRW waits
toward 4 us to test refresh accounting. Each build was laid out whole in
one `make pnr` run, whose first equivalence check of the large build ran
out of its time budget on a loaded machine; the same check run again proved
it equal (`doc/implementation.rst`).

## Layout

The layout flow, its constraints and its results are described in `doc/implementation.rst`.

## Documents

| document | contents |
|---|---|
| `doc/interface.rst` | ports, AXI behaviour, DFI-style timing, resets and the outcome of requests that meet |
| `doc/registers.rst` | the register map, which `include/bsl_regs.h` gives to software |
| `doc/specification.rst` | units, their contracts and the timing-constraint table |
| `doc/units/` | one page per unit |
| `doc/verification.rst` | CI, coverage rules and the formal proofs |
| `doc/test_plan.rst` | the tests and what each checks |
| `doc/implementation.rst` | synthesis, layout, constraints and their results |
| `doc/design_review.rst` | the review findings, their fixes and the tests that cover them |
| `tools/README.rst` | the tools behind each make target and their versions |

## Release

Release 1.0 is not named yet. Every feature of the requirements is built
and tested at the top level (the test plan maps each requirement to its
tests), and every target is met or listed below as a miss with its figure.
This revision fixes the faults of design review A26 to A37, among them a
switch held in its payment, its drain or its self-refresh entry at the
largest tRFCab or tXSR, and the routed netlists of both builds are proved
equal to their RTL. These still stand in the way of a release:

- `top_soak_sr_large`: in self-refresh rounds at 40 MHz with a pull-in limit
  of 1, the device model sees a rank two per-bank refreshes ahead, so the
  refresh count ran more than a unit ahead of real time, beyond the bound
  that the specification gives for split reference periods (not traced).
- The split parts of each self-refresh are timed in whole controller cycles,
  so a sampling error under one cycle per self-refresh stays uncarried. It
  has no bias, but nothing bounds its sum over self-refreshes whose phase to
  the reference repeats.
- The fallback count of a reference fault runs fast by the rounding of
  `REF_FALLBACK` (0.16% with the reset values), and the gain is kept, so many
  long faults add up to refreshes ahead of the device.
- A reference clock that stops while its reset is released is not detected.
  The tick count then freezes and refresh stops falling due (found by
  reading, no test).
- A switch can go back from its precharge to its payment more than once when
  audio taken during the precharge blocks a refresh of the debt that grew
  there, and nothing bounds the number of returns (by reasoning;
  `freq_drain_stream` saw about seven returns per switch, and every switch
  ended).
- With a payment step of eight units or more while `rfcab` stays below eight
  units (no refresh miss), a switch under a steady audio stream ends only
  after its held audio and then at most `ceil(U / m)` back-to-back REFABs
  with `m = 8 - rfcab / unit`, which is 0.15 units with REFI_UNIT 160 and
  rfcab of 511 tCK at 40 MHz, so such switches take milliseconds
  (`top_limit_edge_*` allow 20 ms).
- MR4 polls and ZQ steps never become late under unbroken audio while
  windows come closer than 1,024 ticks apart (`top_maint_poll_late_ctrlupd_*`).
- Beside a rank that pays its limit class with REFAB because per-bank
  refresh cannot keep pace, the per-bank lead of the other rank does not
  count `rfcab`, so its limit-class refresh can wait longer than its lead
  allows (by reasoning, no test).

## Known issues

Each line is a known failure, a missed check or a weakness, with its reason.
Tests marked as known failures are listed in the first lines.

Known failures:

- `top_audio_window_late_refab_small` and `_large`: a late PHY window payment by REFAB (large build at 2x and above, small build at 4x, reset timing set) issues the REFABs of the audio rank back to back, so audio reads wait up to about three tRFCab, 360 cycles (small) and 337 cycles (large) against 150. The grants stay within their bound (612 of 902 cycles, and 622 of 1,278 and 1,936).
- `refresh_two_ranks` in the coverage simulator only: in its stream the self-refresh entry hold at 4x lasts 51 cycles with 12 refreshes, and in two acknowledge cycles a unit falls due, so the refresh unit makes no request in the cycle after each of those two refreshes. The testbench allows one such cycle per hold. The simulator's stream passes.
- `refresh_no_pace` in the coverage simulator only: a switch payment for the blackout is presented as a REFPB where the pull-in limit leaves no room for a REFAB, which the refresh unit page allows (down to one unit inside the pull-in limit) and the testbench's count of REFPB payments does not. The simulator's stream passes.
- `top_soak_sr_large`: see Release. In the rounds at 40 MHz the device model sees rank 1 of channel 0 two per-bank refreshes ahead, over its pull-in limit of 1.
- `top_esc_return_small` in the simulator only (the large run and the coverage simulator's stream pass): in the 25th switch, from 40 MHz through self-refresh under the audio stream with the reset set in every slot, the audio guard counts REFABs of rank 0 that the refresh unit decides at the limit class 5.1 us before the rank's limit, against a lead of 2.7 us, with audio waiting on the rank. Not traced.
- `top_esc_rfcab_edge_small` and `_large`: with REFI_UNIT 160 and rfcab of 511 tCK at 40 MHz a payment step is 8.24 units, and the test gives each switch 467 us under the stream and 400 us after it stops, bounds taken from the escalation term for a step shorter than eight units. The specification gives such a payment `ceil(U / m)` back-to-back REFABs after the held audio, with `m` of 0.15 units (about 340 us for 16 units), which these bounds do not cover; `top_limit_edge_*` and `top_lead_stream_160_*` run the same setting with a 20 ms or 5 ms limit and pass.
- `top_sw_sr_exit_lead_4x_large`: every switch now ends, but from 61 us on, before the switch from 40 MHz, the device model sees rank 1 of channel 0 owe 33 refreshes against the limit of 32 (not traced).
- `top_maint_poll_late_ctrlupd_small` and `_large`: with controller updates forced every 100 ticks (a legal CTRLUPD_INTERVAL) and unbroken audio on a rank, no MR4 poll is sent 4,112 ticks after it fell due. A poll below the limit class gives way to audio and becomes late only after 1,024 open ticks, and each window hold closes it and restarts that count, so updates spaced closer than 1,024 ticks keep it from ever becoming late. ZQ steps share the late window and are exposed the same way (not tested).
- The kept seed `top_ref_reset_switch_refresh_limit_small`: after reference resets held through switches, no device limit is passed, but the audio guard flags four limit-class REFPBs decided up to 56 ns before its lead, because the fallback count runs ahead by its stated rate during a fault and keeps the gain, which the guard does not allow.
- The kept seed `top_ref_reset_switch_audio_hold_large` in the coverage simulator only: after reference resets the audio guard flags a limit-class REFPB decided 5 ns before its lead, for the same reason as `top_ref_reset_switch_refresh_limit_small`.
- The kept seed `top_ref_reset_switch_refresh_limit_small` is marked as failing in the simulator only, because the coverage simulator runs another stream from the same seed.

Refresh, switch and PHY windows:

- The audio guard lets any command decided while a switch holds the queues (SWITCH_STATUS.STEP 3 to 9) pass beside audio held at the real-time port, which the specification allows, and it only counts, rather than fails on, a payment report that stays set while a limit-class refresh is presented, because the report now ends on such a REFAB only once the channel's audio has issued.
- Test bug M275 (the REFAB of a switch's self-refresh round for a rank whose per-bank refresh keeps pace) is waived, the second waiver: no test bounds the entry wait that it shortens.
- The specification's switch bound is 9.2 us (9.3 us at 4x) without port holds, for every legal `SWITCH_THRESHOLD`, but each hold of the real-time port for a blocked payment can add the time that the audio it holds takes to issue, which has no bound inside a switch, and then up to 120 cycles with the reset set (1.5 us at 80 MHz), so the bound shows the audio FIFO's 10 us only while the holds add at most 0.8 us into 40 MHz and 0.7 us from 40 MHz. A return from the precharge to the payment is not counted (see Release). Worst seen 7.5 us (`top_maint_switch_debt_40_large`), no underrun in any test.
- A hold of the real-time port in a switch payment has no bound in cycles of its own, because it lasts until the audio that the port already holds has issued. Audio bursts larger than the queue reserve and an all-bank refresh at its limit ahead of that audio make it long (258 cycles in `top_switch_bursts_audio_hold_small`, 246 in `top_switch_bursts_large`), and an audio master that holds RREADY low or sends write data late keeps it for as long as it does so. The switch unit asserts only the part after that audio, 120 cycles with the reset set.
- In all-bank mode `SWITCH_THRESHOLD + PULLIN_LIMIT` must be 8 or more, a programming rule that the hardware does not check. Below it, a rank above the threshold but short of a whole REFAB makes no request until its debt grows, up to seven units (3.4 us at 1x); `top_sw_accept_cycle_*` shows this as 252 cycles from request to REFAB at 320 MHz. The all-bank margin of the blackout rule (`postpone_limit + pullin_limit`, plus 7 in all-bank mode) was found by reading and has no test.
- A refresh presented in the first cycle after a REF_LIMITS write that lowers `PULLIN_LIMIT` was built under the old limit and can still be decided in that cycle, so that one decision can take the credit up to the old limit. Withdrawing it in that cycle would put the limit compare on the scheduler's decision path (`refresh_limit_write_held` covers the withdrawal from the next cycle).
- A hold of the real-time port that starts once admission has stopped for the drain lasts until the drain ends, which has no bound in cycles: such holds reached 458 cycles in `top_fault_pay_hold_audio32_small` and 440 in `top_fault_pay_hold_large`, and the port-level check of those tests does not judge them. Its check of payment holds is also lenient, because the ports do not show which channel pays, so audio and best-effort column commands of either channel can move its reference point later.
- The switch figures hold only for timing sets that give each constraint at most its nominal nanoseconds (interface specification). With the reset set left in every point's slot (eight times the nominal nanoseconds at 40 MHz) and a steady audio stream, a switch from 40 MHz escalates its payment and took up to 202.4 us from request to release over seeds 861 to 864 and 870 to 873 (`top_fault_pay_stream_*` and their kept seeds, bound 206.7 us), far over the audio FIFO's 10 us: 83.3 us to the best-effort hold, 83.3 us more to the real-time port's hold, the audio that the port holds then (no bound in cycles, up to 42 us seen) and the payment steps after it. The 40 us margin of those tests over both waits therefore covers the held audio only as far as seen, and no seed sweep was run with the real-time port's hold at its present point. With one burst open instead of six no switch reached the escalation (56.0 us at most).
- A PHY update or controller update window granted just before a switch request counts controller cycles of the point being left, so if no queued command follows it, the rest of it adds up to `UPDATE_MAX + 1` cycles to the blackout, 0.53 us at 40 MHz with the reset value (by reasoning, no test). The switch unit's budget leaves 0.35 us for a PHY master window and MRW waits, of which the reset PHY_MASTER.MAX takes up to 0.33 us, and the switch from 80 MHz to 40 MHz through self-refresh with such a window measured 3.9 us.
- Each REFAB of a switch payment that audio blocks holds the real-time port once (about 0.7 us at 40 MHz), because the other rank's drain-class REFAB ends the channel's blocked report.
- The grant bound of a late PHY window paid by REFAB needs the ranks' REFAB spacing below eight units, a programming rule that the hardware does not check.
- The audio budget with one update window stays within 150 cycles only while the drain and `UPDATE_MAX` add up to at most 35 cycles, and the reset values allow 27 and 20: `top_audio_window_320_small` measured 144 cycles in the coverage simulator with 12 audio reads outstanding, and `top_maint_ctrlupd_audio_late_small` 165 cycles there in an earlier revision (it now passes there).
- A controller update starts only 150 cycles after the last window's hold, so a forced one can be granted up to 150 cycles later, and a PHY that raises a request within 151 cycles of every window's end keeps it out. The PHY must itself leave 150 cycles after a controller update before its next request, or an audio read can wait through both windows; the testbench's PHY model does not keep that spacing (`top_maint_update_windows_small` saw a PHY update 5 cycles after a controller update, with audio at 91 cycles).
- A late MR4 poll or ZQ step (one that audio has kept back for `escalate_wait` plus 2,048 open ticks) passes audio, and the 150-cycle audio bound does not cover a read that it passes: up to 203 cycles for a poll, 174 for a ZQ start and 184 for a ZQ latch by reasoning (specification, Late maintenance). `top_maint_poll_late_audio_small` measured 119 cycles for reads outstanding at a late poll; no test measures a late ZQ step passing audio.
- During the 1,024 ticks before a late item, limit-class refresh starts at the late lead (1.6 times the limit lead at 320 MHz), so more refreshes pass audio. The audio guard follows the late window item by item and accepts this only for a limit-class refresh raised while the window is held. It is looser than the refresh unit by one tick and two cycles before its own hand-out and two cycles after the release, by counting initialization up to eight cycles early, and by keeping an item open while its readout is awaited. It follows polling and ZQ calibration as enabled only in the late tests, which tell it.
- The specification hands the late window out starting after the last holder, but the refresh unit gives it back first to an item that closed while holding it (a PHY update grant closed the poll of rank 0 in `top_audio_window_40_4x_large`). The audio guard follows the unit. The specification does not say which is meant.
- After a multiplier rise the refresh unit is ahead of the device model by one reference tick at the difference of the two rates (30.5 ns from 1x to 4x), because the unit counts the tick of the change's edge at the new rate and the model changes at the edge. The audio guard adds this to its lead, summed over the changes.
- A poll that falls due while its rank's previous poll still waits is owed once more and counts from that MRR, which the specification does not state.
- An MRR below the limit class never becomes legal on a rank while back-to-back 64-byte reads run on the other rank, because each read renews the rank switch spacing, so every MR4 poll of a rank without audio then waits until it is late (`top_maint_poll_late_audio_large`).
- While a limit-class MRR waits, every column command of the queue is held, audio included, which adds up to the rank switch spacing or the forward hold still running (at most 27 cycles) to the reads it passes (by reasoning; no audio latency figure changed).
- Late items hold the late window one at a time, so a late item can also wait while up to two other items hold it, each for 1,024 ticks plus its own decision time.
- The MR4 poll of a rank in refresh miss reaches the limit class only after 1,024 open ticks (42 us) in the late window, and later while other late items hold the window, so a refresh miss lasts that much longer. While a rank is in refresh miss, its refreshes give way to a limit-class refresh of the other rank, and a late item holds the all-bank late lead.
- A rank in refresh miss rests for two tRFCab after each REFAB, so it gets at most about half the REFABs that back-to-back refresh would give (one per `2 * ceil(rfcab / 4)` cycles plus a decision), while queue work gets the rank for at least one tRFCab in each rest. A postponed-class REFAB that finds the rank idle during the rest starts a new rest, so a request that arrives just after it waits up to one tRFCab. During a rest the poll in refresh miss can go at the drain class before it is late.
- The self-refresh entry hold keeps the limit lead, so a rank that leaves self-refresh while a late item holds the late window can be short of time for its first refresh by up to the late lead less the limit lead (by reasoning, no test).
- A stream of audio-class forwarded reads holds back every DRAM read, and every MRR below the limit class, for as long as it lasts, and an MRR at background or postponed class stops no forwarded read, so it waits through a stream of them until the refresh unit escalates it (found by reading, no test).
- The poll bounds of the specification do not count the forward hold, which can add up to 27 cycles.
- The refresh unit carries the reference periods split by its start, each SRE and each SRX, but times the parts in whole controller cycles from the start of their DFI cycle. Each self-refresh leaves an uncarried error of under one cycle (zero mean, standard deviation 0.41 cycle) plus the difference of the SRE and SRX command phases (up to 3 tCK). The carry takes the clock ratio from the fixed frequencies (320 MHz divided by a power of two, and 24.576 MHz), not from `REF_FALLBACK`.
- The power unit forms an SRE only in a cycle without a reference tick. This does not cover an SRE formed within 15 cycles after a stretched switch cycle, where leftover units of debt fall due without a tick (possible only with `sr_idle` of one or two ticks).
- During a reference fault the fallback count runs fast by the rounding of REF_FALLBACK (0.16% with the reset values, 1.6 us per millisecond of fault), and the surplus is kept after the fault (see Release). At 40 MHz each fault can also leave one tick either way.
- A switch during a reference fault counts its clock stretch at `STRETCH_SIXTEENTHS` (250 ns by default), so a clock generator with another hold leaves the difference at every such switch, and a reference reset that starts while the clock is held loses the stretch (about 6 ticks). If the REF_FALLBACK values of two points are not in a power-of-two ratio, a switch during a fault can leave up to one tick.
- A channel whose ranks are below 4x pays for the blackout even when a rank of another channel sends the switch through self-refresh, which costs time but breaks no limit.
- The sustained-load case at 40 MHz and 4x (a waiting limit-class target taking writes) is not reproduced at the smallest `pbr2pbr` by `top_maint_aimed_pair_least_large`, which also passes without the fix, so only the refresh unit test checks the block on waiting targets.
- `top_maint_switch_poll_rise_small` cannot catch an MR4 poll during the switch payment, because its one poll timer restarts just before each request, so only `_large` checks that rule.
- The device models start their refresh accounting after the INIT_STATUS poll, a few cycles after the refresh unit starts its debt, which makes the audio guard slightly stricter and the limit check slightly looser than exact.
- Younger best-effort hits can wait for a group turn behind an urgent entry that needs a PRE, because an older hit of the other group keeps the PRE back (found by reading, not tested).
- Firmware cannot send its own MRW or MRR, because mode registers are written only from the initialization and per-point tables.
- An update window requested during a switch waits until the switch ends.
- A PHY window is granted no earlier than 12 cycles into its drain, because the power unit reports no status for an exit it requested before the pause.
- A read of either half of a write sent as two BL16 commands waits a cycle or two for the second half's data too.
- Audio priority passes along a dependency chain one link per cycle.
- The reference-time tests tear the crossing word in one pattern only (Gray bit 3 ahead of the others, from the count 48), and no formal check covers the crossing.
- The reference crossing rejects a step above 15 ticks (0.61 us); the reference-time tests stretch the clock by 0.25 us only.
- No test checks the AXI outstanding limits: 32 reads, and 16 writes plus three held at the address stage.
- `top_sw_hold_run` checks each hold of the real-time port against 150 cycles plus the close and four cycles, stricter than the specification's bound, and counts a drain hold that now lasts to the end of the drain, so another seed could fail it.
- A top-level test prints its PASS line even when an RTL assertion has fired; the runner still fails the run on its exit code.

Proofs, coverage and test bugs:

- The exact-minimum hits of `top_maint_min_spacing_*` that no sweep aims (tZQLAT among them) depend on the random stream, so a changed stream can miss one despite the fallback loop.
- The stretch proof assumes that a PREA carried into a switch is decided within eight paused cycles, because its channel model has no timing, and its cover run no longer reaches a stretch after a late power exit.
- No proof covers how the audio-bank input keeps maintenance off waiting audio, because the formal harnesses hold that input at zero.
- The bank-state proof covers one rank, two banks and two rows, and holds only while the pick tasks that give its assumptions pass.
- The refresh unit testbench's stand-in scheduler decides limit-class requests at once in most phases, so only the slow round of `refresh_poll_no_pace` and the late-lead phases decide other requests while a late item waits. Its check that a late poll stays presented takes lateness from the unit's own poll state, because the testbench does not model the late window.
- The refresh unit testbench's model of switch shortness and of the round owed at a self-refresh exit reads POSTPONE_LIMIT as it stands at the check, while the unit uses the value of the cycle before, so a stream that writes that limit just before a switch check could fail falsely (found by reading; the readiness check had the same fault for PULLIN_LIMIT and now uses the value of the cycle before).
- The scheduler testbench's first-legal check leaves out page-close PREs, maintenance precharges and entries within two cycles of `age_limit`, because it does not model them exactly.
- The audio sweeps land only some of their aimed reads on the cycle before the decision, because traffic moves it, and they read white-box probes that are zero on the netlist.
- Only `top_feat_addr_map_*` and `top_map_bursts_*` program the address map and only `top_feat_page_policy_*`, `top_feat_urgency_large` and `top_feat_rpab_exact_*` change SCHED, so other tests use the defaults.
- `top_feat_urgency_large` does not check the arbiter's bound of `starve_limit + 4 * B + 1` open cycles, because the ports do not show the queue's free count.
- The ordering model's four-entry pipeline run is bounded at 9 cycles and leaves out one request kind, because the full run takes over five minutes.
- The utilization and blackout tests print a missed figure in their result line but do not fail on it.
- `top_maint_refresh_limits_high_large` drives the device debt only to 101 units under saturating traffic, against its aim of 119 of the postponement limit of 127, and prints the figure as missed without failing, so in the large build no top-level test brings the debt near a postponement limit at its largest value (the small build reaches 127).
- Test bugs M61 (waived), M160, M161, M200 and M201 left the table because their lines are gone.
- `make ci` took 79 minutes (4,740 s) in its clean-clone run on revision f7753b5, far over its half-hour aim, on an 8-core machine with no layout running: lint 65 s, elab 5 s, formal 678 s, mutants 1,143 s (114 rows), test 3,508 s (535 pass, 10 known failures), coverage 4,740 s (534 tests merged, 11 known failures). Every step that shares the cores took longer than in the run before (37 minutes), with a load average near 57; the tests of this revision's switch settings run for milliseconds of simulated time, and no test was dropped to meet the aim.

Layout and timing:

- Before repair, `make synth` misses 320 MHz by 349 ps in the small build (the real-time port's write splitter into its read splitter's address register) and by 594 ps in the large build (the refresh unit's request register through the choice of the next request back into itself), both over the aim of a tenth of the period (313 ps). On earlier revisions the figures were 394 and 551 ps, and the leading path moved between the queue, the timing unit, the reference-time unit and the refresh unit's choice of request. Both builds meet the clock on the estimate after repair and after layout.
- Paths through ports read worse than they are, because all port delays count from one virtual clock whose latency spans both corners.
