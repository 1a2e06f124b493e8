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
  APB4 --> bsl_regs            24.576 MHz reference --> bsl_reftime
```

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

Outside CI: `make synth` (full-size synthesis and timing at the slow corner,
`SYNTH_BUILD=small|large`, `SYNTH_TOP=bsl_top|bsl_channel`) and `make model`
(the ordering models). The tools behind each target, and their versions, are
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
