Implementation
==============

The controller is laid out in ASAP7 at 320 MHz with the stock
OpenROAD-flow-scripts flow, starting from the netlist of the project's own
synthesis step. ``make pnr`` synthesizes each layout block, places and
routes it, checks the flow's reports, proves the routed netlist equal to
the RTL and then runs the synthesized small build in the simulator. It runs
outside CI. The tools behind each step and their versions are listed in the
Tools guide in ``tools/``.

Running the layout
------------------

You select the blocks with ``PNR_BLOCKS``, a list of build and top-module
pairs such as ``small:bsl_top``. The default is ``small:bsl_top
large:bsl_top``. A top other than ``bsl_top`` takes the build's parameters
less the channel count, so ``large:bsl_channel`` is one channel of the large
build with two ranks and four ports. ``PNR_THREADS`` (4) sets the threads of
every step, and ``PNR_EQ_WALL`` (3,600 s) the wall budget of each
equivalence check. Results go to ``build/pnr/BUILD-TOP``.

A block passes when every signal net is routed, the router reports no DRC
violation, neither setup nor hold slack is negative at the slow corner (WC)
or the fast corner (BC), and the routed netlist is proved equal to the RTL
within its budget. The report lists the failing paths of each of the four
checks. A missing report, a line that the check cannot read
and an undecided proof each fail the block.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``syn/config.mk``
     - flow settings: platform, corners, macros, utilization and hooks
   * - ``syn/bsl_top.sdc``
     - constraints of every block
   * - ``syn/macro_place.tcl``
     - placement of the register-file macros
   * - ``syn/hold_repair.tcl``
     - second hold repair after the clock tree
   * - ``syn/reset_untimed.tcl``, ``syn/reset_timed.tcl``
     - reset inputs out of timing before the clock tree and back in after it
   * - ``syn/corner_report.tcl``
     - slack per corner, failing paths, cells and unrouted nets of the final
       block
   * - ``syn/check_pnr.py``
     - report check
   * - ``tools/align_clocks.tcl``, ``tools/route_hold.tcl``
     - the two hooks that use the router's own commands, for the latency of
       the virtual clock and the hold repair on the extracted wires

Constraints
-----------

The controller clock (``i_clk``) is timed at 320 MHz (3,125 ps) and the
reference clock (``i_ref_clk``) at 24.576 MHz (40,690 ps). Setup and hold
are both checked at WC and at BC.

.. list-table::
   :header-rows: 1

   * - constraint
     - value
     - reason
   * - clock uncertainty, setup
     - 100 ps
     - jitter, skew and variation
   * - clock uncertainty, hold
     - 25 ps
     - hold compares edges of one clock after the clock tree is built, with
       its skew propagated, so jitter does not apply
   * - hold uncertainty at the register-file write pins (write data,
       address, enable and mask)
     - 125 ps
     - the read-return wires into the ports' read-data macros came out up to
       96 ps faster once extracted than on their global routes, with the
       same cells on their paths
   * - input and output delay, maximum
     - 625 ps (a fifth of the period)
     - logic of the neighbouring block
   * - input and output delay, minimum
     - 20 ps
     - hold at the neighbour
   * - driving cell of every input but the clocks
     - ``BUFx2_ASAP7_75t_R``
     - a small buffer of the neighbouring block, so port paths see a real
       input edge
   * - load on every output
     - 4 fF
     - wire and pins outside the block, so the last driver of each output
       is sized for a load
   * - reference reset input delay
     - a fifth of the reference period, against ``i_ref_clk``
     - the reset is driven in the reference domain
   * - reference word into the synchronizer
     - one controller period, maximum delay
     - the bits of a sampled Gray word must never be more than one cycle
       apart

The port delays count from a virtual copy of the controller clock. From
the end of the floorplan on, a flow hook gives it the arrival of the clock
tree as its latency, because the neighbours that drive and take the ports
sit on the same tree. That latency is one figure for both corners, so
paths through the ports read somewhat worse at each corner than they are.

Only the Gray-coded reference word crosses between the two clocks. Its hold
check and the path back into the reference domain are cut. A clock group is
not used, because it would leave the crossing untimed.

The reset inputs fan out to every register and are buffered only by the
placement repair. They are left out of timing through the floorplan and
placement, so that their unbuffered nets steer neither, and are timed again
from the clock tree on.

The hold margin at the write pins is set on the macros' write clock pins,
so it applies to every register-file macro. Its 100 ps above the clock's
hold figure makes the repairs before routing pad these ends, and leaves the
repair on the extracted wires little to add in the crowded area beside the
macros.

Macros
------

RAMs over 4,096 bits are built from the platform's register-file macros
(64x64 and 128x64, one read and one write port) through the RAM wrapper. The
small build holds 15 of them and the large build 38.

``syn/macro_place.tcl`` stacks the macros in columns at the left and right
edges of the core, with their pins toward the core, a halo of 2 um and
20 um between columns. The flow's own macro placer left pin edges facing
other macros across gaps of 2 to 5 um, which the router could not clear of
violations. The tallest macros are placed first, so the 128x64 macros fill
the left columns: in the small build's right column the router could not
clear the pin access of a 128x64 macro of short circuits on M4. The core is
sized for 45% utilization.

Hold repair
-----------

Hold is repaired three times:

1. The flow's repair after the clock tree, which stops once its hold
   buffers reach a fifth of the cell count.
2. ``syn/hold_repair.tcl``, right after it, with no limit on that share.
3. A hook after detailed routing, which repairs hold once more on the
   extracted wires with a target of 2 ps, routes the changed nets again,
   and undoes a round that leaves timing worse.

The third repair is needed because ends that the repair on global routes
leaves near zero slack can come out of routing a few tens of picoseconds
short. With 25 ps of hold uncertainty the first repair pads only a few
thousand ends, so the second rarely has much to add.

Layout blocks
-------------

Both builds are laid out whole, from the same configuration and
constraints. The small build holds every unit of the controller, and the
large build adds the second channel, the second rank and two more ports.

If the large build does not fit the machine's memory, you can lay out its
channel instead, beside the small build
(``PNR_BLOCKS="small:bsl_top large:bsl_channel"``). The small build then
covers the ports, registers, switch and initialization units, and the
channel covers two ranks and the traffic of four ports. The channel block
has not been laid out on this revision.

Checks of the netlist
---------------------

The equivalence check proves the routed netlist equal to the RTL, with the
macros compared at their pins. Values that the RTL leaves unknown are taken
as don't-care where the reference holds some, and registers need not pair
one to one.

The synthesized netlist of the small build runs ``top_smoke_small`` with
the platform's cell models, through a wrapper that restores the RTL top's
parameters and port types (``dv/netlist/bsl_top_netlist_wrap.sv``). The
testbench ``dv/netlist/tb_reset_x.sv`` starts the netlist from unknown
register contents, holds both resets for 64 cycles and checks, for 256
cycles after their release, that every control output is known: AXI valids
and readies, the APB ready, the DFI command and chip select of every phase,
the write data enables, the DRAM reset, the interrupt, and the handshake
requests and acknowledges. The controller has no CKE pin, because CKE
follows from the power-down and self-refresh commands. You can run these two
checks alone with ``make netlist-sim`` once ``make pnr`` has synthesized the
small build.

Results
-------

Every figure below comes from one whole run of ``make pnr`` with both
blocks, on a shared 8-core machine with four threads, on revision a809d11,
whose RTL and constraints are those of the delivered revision. Cells include
the clock tree and the hold buffers and leave out fillers and taps. The area
is that of the cells and macros. Flow time runs from synthesis to the report
check, and leaves out the equivalence check.

.. list-table::
   :header-rows: 1

   * - figure
     - small build, whole
     - large build, whole
   * - cells
     - 177,952 (15 macros)
     - 441,004 (38 macros)
   * - area
     - 26,065 um2
     - 63,657 um2
   * - setup slack at WC
     - 186.5 ps
     - 312.1 ps
   * - hold slack at WC
     - 31.8 ps
     - 9.9 ps
   * - setup slack at BC
     - 1014.6 ps
     - 864.3 ps
   * - hold slack at BC
     - 5.7 ps
     - 2.4 ps
   * - unrouted signal nets
     - 0 of 181,079
     - 0 of 448,895
   * - router DRC violations
     - 0
     - 0
   * - routed netlist equal to the RTL
     - proved (about 8 minutes)
     - proved on the second run (about 34 minutes), see below
   * - synthesized netlist runs ``top_smoke_small``, control outputs known
       after reset
     - both pass
     - not run, small build only
   * - flow time
     - 1,954 s
     - 1,468 s

Synthesis in ``make pnr`` gave 146,961 cells with 25,631 registers for the
small build and 362,013 cells with 54,601 registers for the large one, and
met the clock on its estimate after repair with 2 ps and 12 ps to spare.

The machine also ran the whole test suite and a clean-clone CI run during
that ``make pnr``, so its flow and equivalence times are longer than on an
idle machine. The first equivalence check of the large build reached its
3,600 s budget with no answer (exit 2, which fails). The same check, run
again on the same routed netlist, proved it equal in about 34
minutes. The
flow needs at most 2.9 GB of memory for the small build and 6.9 GB for the
large one, and the equivalence check 5.2 GB and 10.3 GB, as measured on
revision 4f43648.

The hold repairs of the ``make pnr`` runs on 4f43648 added the following. Total
negative slack is zero at both corners in both builds.

.. list-table::
   :header-rows: 1

   * - repair
     - small build
     - large build
   * - flow's repair after the clock tree
     - 21,165 buffers for 3,810 ends
     - 38,467 buffers for 5,574 ends
   * - second repair after the clock tree
     - none needed
     - 1,876 buffers for the one end left
   * - repair on global routes
     - 1,831 buffers for 50 ends
     - 4,440 buffers for 213 ends
   * - repair on the extracted wires
     - 23 ends short by up to 34.3 ps, mended with 90 buffers and 189
       resized cells
     - 40 ends short by up to 21.1 ps, mended with 273 buffers and 325
       resized cells

Full-size synthesis
-------------------

``make synth`` synthesizes one whole build (``SYNTH_BUILD``, large by
default) at the slow corner with the layout's constraints, and writes the
twenty worst paths to ``build/synth/bsl_top-BUILD/timing.rpt``. The slack
before repair is taken with ideal clocks and with wires estimated from
fan-out alone. The estimate after repair adds wires, the clock tree and the
port buffers. The synthesis trades spare time for area, so a change in one
unit can move the paths that lead before repair into another.

The figures below are from revision 5d85b4d, on a shared 8-core machine.
The delivered revision differs from it only in the switch unit's port holds,
and ``make synth`` was not run on it.

.. list-table::
   :header-rows: 1

   * - build
     - cells
     - registers
     - worst slack before repair
     - estimate after repair
     - worst paths before repair
   * - small
     - 135,815
     - 25,437
     - -349.3 ps
     - met, 8 ps to spare
     - the real-time port's write splitter into its read splitter's
       address register, and a port's statistics into the per-port
       counters (-345.0 ps)
   * - large
     - 341,148
     - 54,243
     - -593.6 ps
     - met, 7 ps to spare
     - the refresh unit's request register through the choice of the next
       request back into itself
