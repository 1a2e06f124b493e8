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
refresh in real time. The synthesis and layout figures are on revision
0dfe866, whose RTL, constraints and layout scripts are those of this
revision.

| figure | target | small build | large build | make target |
|---|---|---|---|---|
| data-bus utilization, 64-byte sequential reads, one port | at least 85% | 98.0% | 99.9% | `make test` (`top_util_seq_*`, `top_maint_util_seq_*`) |
| data-bus utilization, random 2:1 read/write mix, three ports | at least 55% | not applicable | 64.3% to 66.9% | `make test` (`top_util_mix_large`, `top_maint_util_mix_large`) |
| worst audio read latency, other ports saturating | at most 150 cycles | 73 cycles | 71 cycles | `make test` (`top_r6_audio_latency_*`, `top_maint_audio_latency_*`) |
| worst audio read latency with PHY update windows | at most 150 cycles | 66 cycles | 78 cycles | `make test` (`top_maint_update_windows_*`) |
| worst audio read latency with PHY update windows under audio on every bank of a rank | at most 150 cycles | 141 cycles | 119 cycles | `make test` (`top_audio_window_*`) |
| worst audio read latency with a late PHY window paid by REFAB, audio on every bank of a rank | at most 150 cycles | 360 cycles (missed, 4x) | 337 cycles (missed, 2x and 4x) | `make test` (`top_audio_window_late_refab_*`, known failures) |
| switch request to release, 40 MHz, debt at its limit, audio DMA running | at most 10 us (audio FIFO) | 6.6 us | 8.1 us | `make test` (`top_maint_switch_debt_40_*`) |
| switch blackout, worst pair of points | at most 4 us | 3.6 us | 3.5 us | `make test` (`top_sw_blackout_idle_*`, `top_sw_blackout_sr_*`, `top_sw_underrun_*`) |
| audio FIFO underruns over 100 random switches | none | none | none | `make test` (`top_sw_underrun_*`) |
| constraint violations seen by the device model | zero | zero | zero | `make test` |
| constraints met at exactly their minimum in a directed test | every one | every one | every one | `make test` (`top_min_spacing_4tck_*`, `top_max_spacing_*`, `top_maint_min_spacing_low_*`, `top_maint_min_spacing_high_*`, `top_feat_rpab_exact_*`) |
| test bugs caught | every one, at most two waived | 85 of 92 caught, 5 proved equivalent, 2 waived | | `make mutants` |
| ordering models | every shipped configuration passes, every rejected rule fails | 3 pass, 7 fail as expected | | `make model` |
| line and branch coverage of the RTL, both builds | at least 90% each, every cover point hit | 99.0% of lines, 98.0% of branches (97.6% of expressions, reported only) over both builds, every cover point hit | | `make coverage` |
| full-size synthesis, slow corner | no negative slack | 10 ps on the layout estimate, 225 ps short before repair (132,817 cells) | 7 ps on the layout estimate, 404 ps short before repair (336,082 cells) | `make synth` |
| setup slack after layout, WC | no negative slack | 194.8 ps | 360.4 ps | `make pnr` |
| hold slack after layout, BC | no negative slack | 5.5 ps | 5.6 ps | `make pnr` |
| unrouted nets and router DRC violations | none | none | none | `make pnr` |
| cells after layout, with clock tree and hold buffers | | 175,057, 15 macros, 25,635 um2 | 423,571, 38 macros, 61,722 um2 | `make pnr` |
| routed netlist equal to the RTL | proved | proved | proved | `make pnr` |
| synthesized netlist runs `top_smoke_small`, control outputs known after reset | both pass | both pass | not required | `make pnr`, `make netlist-sim` |

The latency and blackout figures are the worst of the named tests. The
blackout row leaves out `top_sw_blackout_4x_*`, which stretches the MRW waits
toward 4 us to test refresh accounting. Each build was laid out whole in
one `make pnr` run.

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
and tested at the top level, but the known issues below still hold a refresh
limit that a late MR4 poll can pass by a few units, ZQ calibration that
unbroken audio keeps back without bound, and audio latency misses for a late
PHY window payment by REFAB and for a late MR4 poll. A release needs none of
the first two and a figure for each miss.

## Known issues

Each line is a known failure, a missed check or a weakness, with its reason.
Two tests are marked as known failures in both simulators (`top_audio_window_late_refab_*`), and one in the coverage simulator alone (`top_maint_ctrlupd_audio_late_small`).

Refresh, switch and PHY windows:

- The specification's switch bound (payment, port holds, drain, blackout and one audio read) reaches 10.2 us for 80 to 40 MHz with 24 units to pay, so it does not show the audio FIFO's 10 us for every legal `SWITCH_THRESHOLD`; a 40 MHz switch stays below 10 us only while its port holds add at most 2.8 us (worst seen 8.1 us in the last run of `top_maint_switch_debt_40_large`, 8.4 us in earlier runs, no underrun in any test).
- Each REFAB of a switch payment that audio blocks holds the real-time port once (about 0.7 us at 40 MHz), because the other rank's drain-class REFAB ends the channel's blocked report.
- `top_audio_window_late_refab_small` and `_large` are known failures: a late PHY window payment by REFAB (large build at 2x and above, small build at 4x, reset timing set) issues the REFABs of the audio rank back to back, so audio reads wait up to about three tRFCab, 360 cycles (small) and 337 cycles (large) against 150; the grants stay within their bound (612 of 902 cycles, and 622 of 1,278 and 1,936), and the audio guard also flags a few limit-class REFPBs up to 9.4 ns before its lead, inside the start allowance.
- The grant bound of a late PHY window paid by REFAB needs the ranks' REFAB spacing below eight units, a programming rule that the hardware does not check.
- The audio budget with one update window stays within 150 cycles only while the drain and `UPDATE_MAX` add up to at most 35 cycles, and the reset values allow 27 and 20: `top_audio_window_320_small` measured 144 cycles in the coverage simulator with 12 audio reads outstanding, and `top_maint_ctrlupd_audio_late_small` measured 165 cycles there during the late payment of a forced controller update, so it is marked `xfail-coverage` (129 cycles in the simulator).
- While a rank is in refresh miss, its limit-class MR4 poll can delay the other rank's limit-class refresh by its wait for an in-flight read slot (up to `17 + ceil(rddata / 4)` cycles), which the limit lead does not count; the specification states it.
- A late MR4 poll (one that audio has kept back for `escalate_wait` plus 2,048 open ticks) passes audio, and the 150-cycle audio bound does not cover a read that it passes (up to about 203 cycles with the reset-default set, by reasoning, no test).
- The limit lead does not count a late MR4 poll, which takes its rank's turn ahead of a waiting limit-class refresh, so once per late poll that refresh can reach the DRAM up to `c + F` cycles late (121 cycles with the reset-default set at 320 MHz) and the debt can pass `postpone_limit` by one unit at 1x and up to four at 4x (found by reasoning, no test).
- ZQ calibration is never raised above the drain class and is withdrawn while audio is on its way to the queue, so unbroken audio keeps it back for as long as it lasts (`refresh_poll_audio` saw no ZQ step in over 20,000 ticks).
- A stream of audio-class forwarded reads holds back every DRAM read, and every MRR below the limit class, for as long as it lasts, and an MRR at background or postponed class stops no forwarded read, so it waits through a stream of them until the refresh unit escalates it (found by reading, no test).
- The poll bounds of the specification do not count the forward hold, which can add up to 27 cycles.
- The refresh unit does not carry the reference period split at its start or at each SRE and SRX, so each SRX can leave its time left up to one tick plus one cycle shorter than the device's, and the differences add up over self-refreshes, while the audio guard allows two cycles (a long run with many self-refreshes could be flagged).
- A controller update forced after a whole interval under audio that starts right after a PHY window can put two windows into one audio read's wait, which the audio latency bound does not cover (specification, PHY windows).
- A channel whose ranks are below 4x pays for the blackout even when a rank of another channel sends the switch through self-refresh, which costs time but breaks no limit.
- A switch payment's first REFAB on an idle, precharged rank reaches the DFI about 252 cycles after the request at 320 MHz, which has not been examined.
- The sustained-load case at 40 MHz and 4x (a waiting limit-class target taking writes) is not reproduced at the smallest `pbr2pbr` by `top_maint_aimed_pair_least_large`, which also passes without the fix, so only the refresh unit test checks the block on waiting targets.
- `top_maint_switch_poll_rise_small` cannot catch an MR4 poll during the switch payment, because its one poll timer restarts just before each request, so only `_large` checks that rule.
- The device models start their refresh accounting after the INIT_STATUS poll, a few cycles after the refresh unit starts its debt, which makes the audio guard slightly stricter and the limit check slightly looser than exact.
- Younger best-effort hits can wait for a group turn behind an urgent entry that needs a PRE, because an older hit of the other group keeps the PRE back (found by reading, not tested).
- Firmware cannot send its own MRW or MRR, because mode registers are written only from the initialization and per-point tables.
- An update window requested during a switch waits until the switch ends.
- A PHY window is granted no earlier than 12 cycles into its drain, because the power unit reports no status for an exit it requested before the pause.
- A read of either half of a write sent as two BL16 commands waits a cycle or two for the second half's data too.
- Audio priority passes along a dependency chain one link per cycle.
- The reference crossing rejects a step above 15 ticks (0.61 us), and its fallback count runs up to 63% fast at 40 MHz.

Proofs, coverage and test bugs:

- The exact-minimum hits of `top_maint_min_spacing_*` that no sweep aims (tZQLAT among them) depend on the random stream, so a changed stream can miss one despite the fallback loop.
- The stretch proof assumes that a PREA carried into a switch is decided within eight paused cycles, because its channel model has no timing, and its cover run no longer reaches a stretch after a late power exit.
- No proof covers how the audio-bank input keeps maintenance off waiting audio, because the formal harnesses hold that input at zero.
- The bank-state proof covers one rank, two banks and two rows, and holds only while the pick tasks that give its assumptions pass.
- The scheduler testbench's first-legal check leaves out page-close PREs, maintenance precharges and entries within two cycles of `age_limit`, because it does not model them exactly.
- The audio sweeps land only some of their aimed reads on the cycle before the decision, because traffic moves it, and they read white-box probes that are zero on the netlist.
- Only `top_feat_addr_map_*` programs the address map and only `top_feat_page_policy_*`, `top_feat_urgency_large` and `top_feat_rpab_exact_*` change SCHED, so other tests use the defaults.
- `top_feat_urgency_large` does not check the arbiter's bound of `starve_limit + 4 * B + 1` open cycles, because the ports do not show the queue's free count.
- The ordering model's four-entry pipeline run is bounded at 9 cycles and leaves out one request kind, because the full run takes over five minutes.
- `make ci` took 70 minutes in its last clean-clone run against its half-hour aim, on an 8-core machine that was laying out both builds at the same time; the coverage target was the longest (4,212 s, of which 2,703 s for the coverage simulator's build of `tb_large`), then the test target (2,361 s).

Layout and timing:

- Before repair, `make synth` misses 320 MHz by 225 ps in the small build, within the aim of about 300 ps, and by 404 ps in the large build (a queue entry's valid flag into the timing unit's legality registers of channel 1); no refresh path is among the worst since the refresh unit was pipelined, the leading paths move between units from one synthesis to the next (330 ps and 470 ps in runs on nearby revisions), and both builds meet the clock on the estimate after repair.
- Paths through ports read worse than they are, because all port delays count from one virtual clock whose latency spans both corners.
