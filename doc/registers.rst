Registers
=========

The controller is configured and observed through a 4 KB register space on
its APB4 port. Every register is 32 bits wide and word aligned, and the two
low address bits are ignored. The C header ``include/bsl_regs.h`` gives the
same offsets, and for every field a ``_SHIFT`` and an in-place ``_MASK``
macro, with ``BSL_FIELD_GET`` and ``BSL_FIELD_PREP`` to use them.

The port answers without wait states. ``PREADY`` is low while the controller
reset is asserted and in the cycle in which it is released, and high from the
next cycle on. A transfer whose setup phase falls in the release cycle
completes without a wait state. Writes honour ``PSTRB`` byte by byte, and ``PPROT`` is ignored. ``PSLVERR`` is
set in these cases:

* an access to an address that holds no register,
* a write to a register whose fields are all read-only,
* a write to SWITCH_CTRL with START set while a switch runs or before
  initialization has completed,
* a write to INIT_CTRL with START set after initialization was started once
  since the controller reset.

A read returns the register as it stood in the cycle of the setup phase, and
a write takes effect at the end of the access phase, so a read that follows
a write sees it. A refused write changes nothing and starts nothing, and a
refused read returns 0. Bits that no field uses read 0 and ignore writes. Registers that
belong to a channel, rank or port that the build lacks are still mapped, and
they read 0.

Access types in the tables: RO is read-only, RW is read-write, W1C is
cleared by writing 1, and WO is write-only and reads 0. A reset given as
input marks a field that shows the live state of a unit and has no stored
value of its own.

The register file is reset by the controller reset (``i_rst_n``), which
returns every field to its reset value, and has no reset of its own. A
reset of the reference domain alone does not reset them.

Writes while the controller runs
--------------------------------

Apart from the start bits, no write is refused because a unit is busy. Every
setting except the timing sets, POINT_CFG and CNT_CTRL is used by its unit
as it stands in each cycle, from the cycle after the write. A new value
therefore applies to the decisions that follow the write and never undoes a
command already decided. The settings that behave otherwise are listed here.

.. list-table::
   :header-rows: 1

   * - setting
     - effect of a write while the unit works
   * - AMAP0, AMAP1
     - The ports and the queues decode addresses with the new map at once,
       so pieces already accepted can be placed with one map and checked
       with the other. The outcome is not defined while any traffic is in
       flight.
   * - timing sets
     - The write goes to the shadow set and has no effect until a commit
       and the next switch into the point (see Timing sets).
   * - QOS weights
     - The port whose turn it is keeps the grants left from its old weight,
       and the new weight applies from each port's next turn.
   * - REF_CTRL.ENABLE cleared
     - The debt of every rank, and the time counted towards its next unit, are cleared in the next
       cycle, and a refresh that is waiting to be decided is withdrawn.
   * - REF_CTRL.TEMP_ENABLE cleared
     - A poll that is waiting is withdrawn, and the readout of an MRR
       already decided is ignored.
   * - REF_CTRL.ZQ_ENABLE cleared
     - A calibration that is waiting is withdrawn, and one whose ZQSTART has
       been decided gets no ZQLATCH. The interval starts from 0 when you set
       the bit again.
   * - REF_LIMITS
     - A refresh presented in the first cycle after the write was built
       under the old limits and can still be decided in that cycle. From
       the next cycle, a refresh that would leave its rank less than one
       unit inside the new PULLIN_LIMIT is withdrawn. The limit class takes
       a new POSTPONE_LIMIT a cycle later than the other settings. A debt
       or credit that the write leaves outside the new limits returns by
       time or by refresh at the limit class.
   * - POWER_CTRL enables cleared
     - No rank enters the state from then on. A rank that is already in
       power-down or self-refresh stays there until work wakes it.
   * - POINT_CFG
     - Taken when a switch starts, so a write during a switch applies to the
       next switch into the point.
   * - MRW_ENTRY of the target point, INIT_MRW_ENTRY
     - Each entry is read when it is played, so a write during a switch or
       an initialization changes the entries not yet played. Write the tables
       before you start.
   * - TEMP_ENTRY
     - Used at the next readout.
   * - CNT_CTRL
     - Acts at the end of its access phase (see Per-port counters).

Register space
--------------

.. list-table::
   :header-rows: 1

   * - range
     - contents
   * - 0x000 to 0x0FF
     - identification, status, interrupts, counter control, address map,
       queue, scheduler and arbiter settings, reference fallback, timing commit
   * - 0x100 to 0x1FF
     - timing sets of operating points 0 to 3, 0x40 bytes each
   * - 0x200 to 0x2FF
     - refresh settings and refresh status
   * - 0x300 to 0x37F
     - power-state settings and status
   * - 0x380 to 0x3FF
     - operating-point switch
   * - 0x400 to 0x4FF
     - initialization, PHY training and update settings
   * - 0x500 to 0x5FF
     - error capture
   * - 0x600 to 0x7FF
     - MRW tables
   * - 0x800 to 0x8FF
     - temperature table
   * - 0x900 to 0x9FF
     - per-port latency and bandwidth counters
   * - 0xA00 to 0xFFF
     - unused

Every address in these ranges that no table below lists holds no register.

General registers
-----------------


Identification (ID)
~~~~~~~~~~~~~~~~~~~

You can read this register to find the block and the version of this map.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x000
     - IDENT
     - 31:16
     - RO
     - 0xb51c
     - Block identifier, 0xB51C
   * -
     - MAJOR
     - 15:8
     - RO
     - 0x1
     - Major version of the register map
   * -
     - MINOR
     - 7:0
     - RO
     - 0x0
     - Minor version of the register map

Build (BUILD)
~~~~~~~~~~~~~

The build parameters. Software that serves both builds reads them here.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x004
     - CHANNELS
     - 3:0
     - RO
     - 0x1 small, 0x2 large
     - Number of channels
   * -
     - RANKS
     - 7:4
     - RO
     - 0x1 small, 0x2 large
     - Ranks per channel
   * -
     - PORTS
     - 11:8
     - RO
     - 0x2 small, 0x4 large
     - AXI ports, port 0 is the audio port
   * -
     - POINTS
     - 15:12
     - RO
     - 0x4
     - Operating points
   * -
     - QUEUE_DEPTH
     - 23:16
     - RO
     - 0x8
     - Command queue entries per channel

Status (STATUS)
~~~~~~~~~~~~~~~

The live state of the controller, sampled when you read it. The channel fields of channel ``c`` start at bit ``8 + 8c``.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x008
     - POINT
     - 1:0
     - RO
     - input
     - Operating point in force
   * -
     - REF_FAULT
     - 4
     - RO
     - input
     - Reference time is counted from the controller clock
   * -
     - CH0_BANKS_CLOSED
     - 9:8
     - RO
     - input
     - Channel 0, one bit per rank with every bank closed
   * -
     - CH0_WDB_EMPTY
     - 10
     - RO
     - input
     - Channel 0 write data buffer empty
   * -
     - CH0_INFLIGHT_EMPTY
     - 11
     - RO
     - input
     - Channel 0 has no read in flight
   * -
     - CH0_AUDIO_QUEUED
     - 12
     - RO
     - input
     - Channel 0 queue holds an audio entry
   * -
     - CH0_QUEUE_EMPTY
     - 13
     - RO
     - input
     - Channel 0 queue empty
   * -
     - CH0_WDATA_EMPTY
     - 14
     - RO
     - input
     - Channel 0 has no write data in flight
   * -
     - CH1_BANKS_CLOSED
     - 17:16
     - RO
     - input
     - Channel 1, as for channel 0 (0 in a one-channel build)
   * -
     - CH1_WDB_EMPTY
     - 18
     - RO
     - input
     - Channel 1, as for channel 0
   * -
     - CH1_INFLIGHT_EMPTY
     - 19
     - RO
     - input
     - Channel 1, as for channel 0
   * -
     - CH1_AUDIO_QUEUED
     - 20
     - RO
     - input
     - Channel 1, as for channel 0
   * -
     - CH1_QUEUE_EMPTY
     - 21
     - RO
     - input
     - Channel 1, as for channel 0
   * -
     - CH1_WDATA_EMPTY
     - 22
     - RO
     - input
     - Channel 1, as for channel 0

Interrupt status (IRQ_STATUS)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each bit is set by its event and stays set until you write 1 to it. A new
event in the same cycle as the clear wins. A bit is set whether or not its
interrupt is enabled. The reference-fault event is the start of a reference
fault, which means that reference time is being counted from the controller
clock until the reference counter restarts (see STATUS.REF_FAULT for the
level). Each error bit also holds the capture of its source (see Error
capture) until you clear it. SWITCH_DONE is set when a switch that you
started ends, and INIT_DONE when the initialization that you started
completes or fails.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x010
     - REF_FAULT
     - 0
     - W1C
     - 0x0
     - Set when a reference fault starts
   * -
     - DECERR
     - 1
     - W1C
     - 0x0
     - Set when a port answered a burst with DECERR
   * -
     - SLVERR
     - 2
     - W1C
     - 0x0
     - Set when a port answered a burst with SLVERR
   * -
     - INIT_TIMEOUT
     - 3
     - W1C
     - 0x0
     - Set when an initialization step timed out
   * -
     - TRAIN_FAIL
     - 4
     - W1C
     - 0x0
     - Set when a PHY training step failed
   * -
     - PHY
     - 5
     - W1C
     - 0x0
     - Set when the PHY reported an error
   * -
     - HANDSHAKE
     - 6
     - W1C
     - 0x0
     - Set when a switch handshake timed out
   * -
     - TEMP_RANGE
     - 7
     - W1C
     - 0x0
     - Set when a temperature readout matched an out-of-range entry
   * -
     - TEMP_MISS
     - 8
     - W1C
     - 0x0
     - Set when a temperature readout matched no entry
   * -
     - WINDOW
     - 9
     - W1C
     - 0x0
     - Set when a PHY update or master window overran its maximum
   * -
     - REF_MISS
     - 10
     - W1C
     - 0x0
     - Set when no refresh mode keeps pace with a rank at its multiplier
   * -
     - SWITCH_DONE
     - 16
     - W1C
     - 0x0
     - Set when an operating-point switch ends
   * -
     - INIT_DONE
     - 17
     - W1C
     - 0x0
     - Set when initialization ends, passed or failed

Interrupt enable (IRQ_ENABLE)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interrupt output is high while any bit is set in both IRQ_STATUS
and IRQ_ENABLE. It is a level, so it stays high until you clear the status
bit or the enable. ``o_irq`` changes in the cycle after the event, or after
the access phase of the write that clears a bit or changes an enable.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x014
     - REF_FAULT
     - 0
     - RW
     - 0x0
     - Enables the interrupt when a reference fault starts
   * -
     - DECERR
     - 1
     - RW
     - 0x0
     - Enables the interrupt when a port answered a burst with DECERR
   * -
     - SLVERR
     - 2
     - RW
     - 0x0
     - Enables the interrupt when a port answered a burst with SLVERR
   * -
     - INIT_TIMEOUT
     - 3
     - RW
     - 0x0
     - Enables the interrupt when an initialization step timed out
   * -
     - TRAIN_FAIL
     - 4
     - RW
     - 0x0
     - Enables the interrupt when a PHY training step failed
   * -
     - PHY
     - 5
     - RW
     - 0x0
     - Enables the interrupt when the PHY reported an error
   * -
     - HANDSHAKE
     - 6
     - RW
     - 0x0
     - Enables the interrupt when a switch handshake timed out
   * -
     - TEMP_RANGE
     - 7
     - RW
     - 0x0
     - Enables the interrupt when a temperature readout matched an out-of-range entry
   * -
     - TEMP_MISS
     - 8
     - RW
     - 0x0
     - Enables the interrupt when a temperature readout matched no entry
   * -
     - WINDOW
     - 9
     - RW
     - 0x0
     - Enables the interrupt when a PHY update or master window overran its maximum
   * -
     - REF_MISS
     - 10
     - RW
     - 0x0
     - Enables the interrupt when no refresh mode keeps pace with a rank
   * -
     - SWITCH_DONE
     - 16
     - RW
     - 0x0
     - Enables the interrupt when an operating-point switch ends
   * -
     - INIT_DONE
     - 17
     - RW
     - 0x0
     - Enables the interrupt when initialization ends, passed or failed

Address map
-----------

These fields place the channel, bank, rank, row and column fields in the
byte address. Change them only while no traffic is in flight. The reset
values place row above rank above bank above channel above column, at 8 Gb.


Address map, first word (AMAP0)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The density and the column placement.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x020
     - DENSITY
     - 1:0
     - RW
     - 0x1
     - 0 for 4 Gb, 1 for 8 Gb, 2 for 16 Gb per channel (3 acts as 16 Gb)
   * -
     - TWO_CHANNELS
     - 4
     - RW
     - 0x0 small, 0x1 large
     - Channel bit in use, fixed at 0 in a one-channel build
   * -
     - TWO_RANKS
     - 5
     - RW
     - 0x0 small, 0x1 large
     - Rank bit in use, fixed at 0 in a one-rank build
   * -
     - BANK_HASH
     - 8
     - RW
     - 0x0
     - Bank is the bank field XOR the three low row bits
   * -
     - COL_LOW_BITS
     - 18:16
     - RW
     - 0x6
     - Column bits placed at byte address bit 5 upward
   * -
     - COL_HIGH_POS
     - 29:24
     - RW
     - 0xb
     - Byte address bit of the remaining column bits

Address map, field positions (AMAP1)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lowest byte-address bit of each field.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x024
     - CHAN_POS
     - 5:0
     - RW
     - 0xb
     - Byte address bit of the channel bit
   * -
     - BANK_POS
     - 13:8
     - RW
     - 0xb small, 0xc large
     - Lowest byte address bit of the bank field
   * -
     - RANK_POS
     - 21:16
     - RW
     - 0xe small, 0xf large
     - Byte address bit of the rank bit
   * -
     - ROW_POS
     - 29:24
     - RW
     - 0xe small, 0x10 large
     - Lowest byte address bit of the row field

Queue, scheduler and arbiter
----------------------------


Queue (QUEUE)
~~~~~~~~~~~~~

The audio reserve and the write watermarks. A best-effort piece enters a
channel queue only while its free entries exceed RT_RESERVED.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x030
     - RT_RESERVED
     - 2:0
     - RW
     - 0x2
     - Queue entries kept for the audio port, 0 to 4
   * -
     - WR_HIGH_WM
     - 11:8
     - RW
     - 0x5
     - Issuable writes that start a write group
   * -
     - WR_LOW_WM
     - 19:16
     - RW
     - 0x1
     - Issuable writes at which a write group ends

Scheduler (SCHED)
~~~~~~~~~~~~~~~~~

The page policy and aging settings.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x034
     - PAGE_IDLE
     - 7:0
     - RW
     - 0x10
     - Controller cycles an open-predicted page stays open without a hit
   * -
     - AGE_LIMIT
     - 15:8
     - RW
     - 0x80
     - Cycles after which a best-effort entry counts as aged

Arbiter (QOS)
~~~~~~~~~~~~~

The shares of the best-effort ports and the starvation limit. A port with
weight ``w`` gets up to ``w`` consecutive grants in its turn.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x038
     - WEIGHT0
     - 3:0
     - RW
     - 0x1
     - Weight of port 0, not used because port 0 has strict priority
   * -
     - WEIGHT1
     - 7:4
     - RW
     - 0x1
     - Consecutive grants of port 1 in its turn, 0 acts as 1
   * -
     - WEIGHT2
     - 11:8
     - RW
     - 0x1
     - As WEIGHT1, for port 2
   * -
     - WEIGHT3
     - 15:12
     - RW
     - 0x1
     - As WEIGHT1, for port 3
   * -
     - STARVE_LIMIT
     - 25:16
     - RW
     - 0x100
     - Cycles a best-effort head waits before it becomes urgent

Reference fallback (REF_FALLBACK)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While the reference clock is missing, the controller counts one reference
tick every REF_FALLBACK.POINTn controller cycles at operating point ``n``.
Each field holds the cycles per tick in sixteenths, with four integer and
four fraction bits, so 16 to 255 give 1 to 15.94 cycles. Values 0 to 15 act
as 16. Round the value down, so that time is never counted late and refresh
is never owed unseen. The reset values assume that point ``n`` runs at
320 / 2^n MHz, giving 208, 104, 52 and 26 (13.0, 6.5, 3.25 and 1.625 cycles)
for the 24.576 MHz reference. Program them again if your points run at other
clocks.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x040
     - POINT0
     - 7:0
     - RW
     - 0xd0
     - Controller cycles per reference tick at point 0, in sixteenths
   * -
     - POINT1
     - 15:8
     - RW
     - 0x68
     - The same at point 1
   * -
     - POINT2
     - 23:16
     - RW
     - 0x34
     - The same at point 2
   * -
     - POINT3
     - 31:24
     - RW
     - 0x1a
     - The same at point 3

Timing sets
-----------

There are four timing sets, one per operating point. Set ``p`` starts at
``0x100 + 0x40 * p`` and holds the nine words below, at the offsets given
from the start of the set. Each value is in DRAM clocks (tCK) and must be at
least 4, except RDDATA. PPD is included, because every constraint is
encoded from 4 tCK, and so is WRDATA, because 4 tCK is the smallest write
latency that the datapath supports. A value marked (+BL) is
the one for a BL16 first command, and 8 tCK are added after a BL32 command.
The reset values of every set are the nominal 8 Gb values at 320 MHz.

What you write goes into a shadow copy, which is what you read back. A
commit copies the shadow set into the live set, and the timing unit loads
the live set of a point when it switches into that point.


Timing commit (TIMING_COMMIT)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Writing 1 to bit ``p`` copies shadow set ``p`` into live set ``p`` at the end of
the write. A committed set takes effect at the next switch into its point,
so a new set for the point in force needs a switch away and back. The timing
unit takes the live set in the cycle in which the switch loads it, after the
drain and before the clock step. A commit of the target set during a switch
is therefore used by that switch if it comes before the load and by the next
switch into the point otherwise. Commit before you start the switch to
avoid the race. You can commit several sets
with one write. Point 0 is loaded by the handshake that follows a controller
reset, before you can write anything, so it runs with the reset values until
the first switch into it.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x080
     - POINT
     - 3:0
     - WO
     - 0x0
     - Write 1 to bit p to make the shadow set of point p live

Timing word 0 (TIMING0)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x00
     - RCD
     - 5:0
     - RW
     - 23
     - ACT to RD, WR or MWR, same bank
   * -
     - RPPB
     - 13:8
     - RW
     - 23
     - PRE to ACT or refresh, same bank
   * -
     - RPAB
     - 21:16
     - RW
     - 27
     - PREA to ACT or refresh
   * -
     - RAS
     - 30:24
     - RW
     - 54
     - ACT to PRE, same bank

Timing word 1 (TIMING1)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x04
     - RC
     - 6:0
     - RW
     - 77
     - ACT to ACT, same bank
   * -
     - RRD
     - 12:8
     - RW
     - 13
     - ACT to ACT, other bank of the rank
   * -
     - FAW
     - 22:16
     - RW
     - 52
     - Four-activate window
   * -
     - CCD
     - 27:24
     - RW
     - 8
     - Column to column, same rank (+BL)

Timing word 2 (TIMING2)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x08
     - CCDMW
     - 5:0
     - RW
     - 32
     - WR or MWR to MWR, same bank (+BL)
   * -
     - RTP
     - 12:8
     - RW
     - 10
     - RD to PRE (+BL)
   * -
     - WR
     - 22:16
     - RW
     - 44
     - Write recovery, WR or MWR to PRE (+BL)
   * -
     - WTR
     - 29:24
     - RW
     - 34
     - WR or MWR to RD or MRR, same rank (+BL)

Timing word 3 (TIMING3)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x0C
     - RTW
     - 5:0
     - RW
     - 26
     - RD or MRR to WR or MWR, same rank (+BL)
   * -
     - RD_RD_RANK
     - 13:8
     - RW
     - 12
     - RD to RD, other rank (+BL)
   * -
     - WR_WR_RANK
     - 21:16
     - RW
     - 12
     - WR to WR, other rank (+BL)
   * -
     - WR_RD_RANK
     - 29:24
     - RW
     - 22
     - WR to RD, other rank (+BL)

Timing word 4 (TIMING4)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x10
     - RD_WR_RANK
     - 5:0
     - RW
     - 26
     - RD to WR, other rank (+BL)
   * -
     - RFCPB
     - 15:8
     - RW
     - 180
     - REFPB to ACT or REFPB
   * -
     - PBR2PBR
     - 22:16
     - RW
     - 116
     - REFPB to REFPB, rank
   * -
     - PPD
     - 26:24
     - RW
     - 4
     - PRE to PRE, rank

Timing word 5 (TIMING5)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x14
     - RFCAB
     - 8:0
     - RW
     - 359
     - REFAB to any command
   * -
     - XSR
     - 24:16
     - RW
     - 369
     - SRX to any command

Timing word 6 (TIMING6)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x18
     - XP
     - 4:0
     - RW
     - 10
     - PDX to any command
   * -
     - CKE
     - 12:8
     - RW
     - 10
     - PDE to PDX
   * -
     - SR
     - 20:16
     - RW
     - 20
     - SRE to SRX
   * -
     - MRW
     - 28:24
     - RW
     - 13
     - MRW to MRW

Timing word 7 (TIMING7)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x1C
     - MRD
     - 4:0
     - RW
     - 18
     - MRW to any command but MRW
   * -
     - MRR
     - 11:8
     - RW
     - 8
     - MRR to any command but RD and MRR
   * -
     - ZQLAT
     - 21:16
     - RW
     - 39
     - ZQLATCH to any command

Timing word 8 (TIMING8)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x20
     - ZQCAL
     - 10:0
     - RW
     - 1280
     - ZQSTART to ZQLATCH
   * -
     - WRDATA
     - 21:16
     - RW
     - 12
     - WR to write data, PHY latency
   * -
     - RDDATA
     - 30:24
     - RW
     - 40
     - RD to read data, PHY latency

Refresh
-------

Refresh debt is counted per rank in per-bank refreshes, and grows by one
every REFI_UNIT sixteenths of a reference tick, scaled by the rate shift of
the last temperature readout. An all-bank refresh pays 8 and a per-bank
refresh 1. The reset values give a tREFI of 3.886 us at the nominal rate, a
temperature poll every 4 ms and a ZQ calibration every 100 ms.


Refresh control (REF_CTRL)
~~~~~~~~~~~~~~~~~~~~~~~~~~

The refresh mode, the periodic commands and the debt rate.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x200
     - ENABLE
     - 0
     - RW
     - 0x1
     - Refresh commands are issued. Clearing it clears the debt, and no
       refresh round is owed after a self-refresh exit while it is 0
   * -
     - PER_BANK
     - 1
     - RW
     - 0x1
     - Per-bank refresh, all-bank refresh when 0
   * -
     - TEMP_ENABLE
     - 2
     - RW
     - 0x1
     - Temperature polling by MRR of MR4
   * -
     - ZQ_ENABLE
     - 3
     - RW
     - 0x1
     - Periodic ZQ calibration
   * -
     - REFI_UNIT
     - 31:16
     - RW
     - 0xbf
     - tREFI / 8 in sixteenths of a reference tick. It must be at least 64
       while ENABLE is set

Refresh limits (REF_LIMITS)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The limits of the debt and the thresholds that a switch and a PHY window
wait for.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x204
     - POSTPONE_LIMIT
     - 6:0
     - RW
     - 0x20
     - Largest debt, in per-bank refreshes
   * -
     - PULLIN_LIMIT
     - 14:8
     - RW
     - 0x20
     - Largest credit, in per-bank refreshes
   * -
     - SWITCH_THRESHOLD
     - 22:16
     - RW
     - 0x8
     - Debt to reach on every rank before a switch drains. Keep it at
       or above POSTPONE_LIMIT - 24, so that a switch pays at most 24
       units (see the specification's switch bound). At 4x the switch pays
       down to no lower than
       POSTPONE_LIMIT - 19
   * -
     - WINDOW_THRESHOLD
     - 30:24
     - RW
     - 0xc
     - Debt to reach before a PHY window is granted. It must leave every
       rank its limit lead after the longest window (see below)

WINDOW_THRESHOLD must meet this rule at the slowest operating point and the
highest temperature multiplier in use, or refresh can pass its
postponement limit while a PHY window holds the channel::

   WINDOW_THRESHOLD <= POSTPONE_LIMIT - 1 - ceil((lead16 + hold16) * 2 ** s / REFI_UNIT)

``lead16`` is the refresh unit's limit lead in sixteenths of a reference
tick, ``hold16`` the longest hold of a PHY window in the same unit and
``s`` the multiplier shift. The specification gives both terms, under PHY
windows, with the largest threshold for the reset settings. The reset value
meets the rule in both builds at every operating point and multiplier, in
either refresh mode, with the timing sets that the specification names
there.

Temperature interval (REF_TEMP_INTERVAL)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

How often each rank is polled by MRR of MR4.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x208
     - TICKS
     - 23:0
     - RW
     - 0x18000
     - Reference ticks between temperature polls of a rank

ZQ interval (REF_ZQ_INTERVAL)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

How often each rank is calibrated. Ranks take turns.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x20C
     - TICKS
     - 27:0
     - RW
     - 0x258000
     - Reference ticks between ZQ calibrations of a rank

Escalation wait (REF_ESCALATE)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A temperature poll, ZQ calibration or pulled-in refresh that has waited this
long is raised above best-effort work. It stays below audio, except a
temperature poll that could have been sent for this long and 2,048 ticks
more, which goes ahead of audio so that unbroken audio cannot keep the
temperature unread. Once the payment steps of an operating-point switch
have lasted this long in sum, the best-effort ports stop taking new work
until the payment step ends, and once they have lasted 2,048 ticks more,
the real-time port stops accepting until the precharge ends, so that the
payment ends under unbroken audio. A larger
value written after that point releases the ports at a return from the
precharge until the larger wait is spent, so write it only while no switch
runs.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x210
     - TICKS
     - 15:0
     - RW
     - 0x800
     - Reference ticks a poll or calibration waits before it preempts traffic

Refresh status (REF_STATUS)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The live refresh state of rank ``r`` of channel ``c``, at
``0x280 + 0x8 * c + 0x4 * r``.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x00
     - DEBT
     - 7:0
     - RO
     - input
     - Refresh debt in per-bank refreshes, two's complement
   * -
     - SHIFT
     - 10:8
     - RO
     - input
     - Refresh rate shift in force, two's complement, -2 to 2
   * -
     - TEMPERATURE
     - 23:16
     - RO
     - input
     - Last MR4 readout

Power states
------------

Idle ranks enter power-down and then self-refresh when these are enabled. A
request for a rank, a refresh due or a maintenance command wakes it.


Power control (POWER_CTRL)
~~~~~~~~~~~~~~~~~~~~~~~~~~

Enables idle entry into each state.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x300
     - PD_ENABLE
     - 0
     - RW
     - 0x0
     - Idle ranks enter power-down
   * -
     - SR_ENABLE
     - 1
     - RW
     - 0x0
     - Idle ranks enter self-refresh

Power-down idle time (PD_IDLE)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A rank enters power-down after this many controller cycles without work.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x304
     - CYCLES
     - 11:0
     - RW
     - 0x40
     - Idle controller cycles before power-down entry

Self-refresh idle time (SR_IDLE)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A rank enters self-refresh after this much reference time without work.
The reset value is 100 us.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x308
     - TICKS
     - 19:0
     - RW
     - 0x99a
     - Idle reference ticks before self-refresh entry

Power status (POWER_STATUS)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The live power state. The fields of channel ``c`` start at bit ``8c``.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x340
     - CH0_POWER_DOWN
     - 1:0
     - RO
     - input
     - Channel 0, one bit per rank in power-down
   * -
     - CH0_SELF_REFRESH
     - 5:4
     - RO
     - input
     - Channel 0, one bit per rank in self-refresh
   * -
     - CH1_POWER_DOWN
     - 9:8
     - RO
     - input
     - Channel 1, as for channel 0 (0 in a one-channel build)
   * -
     - CH1_SELF_REFRESH
     - 13:12
     - RO
     - input
     - Channel 1, as for channel 0

Operating-point switch
----------------------

You start a switch by writing the target point and START to SWITCH_CTRL
after initialization has completed. A switch to the point in force completes
at once without a blackout. SWITCH_STATUS.BUSY is high from the write until
the switch has released traffic, and the SWITCH_DONE interrupt follows. BUSY
is also high while the controller brings the PHY to point 0 after a
controller reset, which raises no interrupt.
Commit the timing set of the target point and load its POINT_CFG and MRW
table before you start the switch.


Switch control (SWITCH_CTRL)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write with START set starts a switch to TARGET. It is refused with
PSLVERR while SWITCH_STATUS.BUSY is high or before INIT_STATUS.DONE is set.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x380
     - TARGET
     - 1:0
     - WO
     - 0x0
     - Operating point to switch to
   * -
     - START
     - 8
     - WO
     - 0x0
     - Write 1 to start a switch to TARGET

Switch status (SWITCH_STATUS)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The live state of the switch unit.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x384
     - BUSY
     - 0
     - RO
     - input
     - A switch is running
   * -
     - POINT
     - 5:4
     - RO
     - input
     - Operating point in force
   * -
     - TARGET
     - 9:8
     - RO
     - input
     - Target of the running or last switch
   * -
     - STEP
     - 19:16
     - RO
     - input
     - Step of the switch sequence, 0 when idle

STEP gives the step in force with these codes. A switch passes only through
the steps that its point needs, and a switch to the point in force passes
through none.

.. list-table::
   :header-rows: 1

   * - STEP
     - step
   * - 0
     - idle
   * - 1
     - refresh payment
   * - 2
     - drain
   * - 3
     - precharge of every rank
   * - 4
     - self-refresh entry
   * - 5
     - pause until the last commands have left the DFI, and any PHY master
       window inside the switch
   * - 6
     - timing load and counter freeze
   * - 7
     - clock-generator handshake
   * - 8
     - PHY relock
   * - 9
     - self-refresh exit
   * - 10
     - MRW table
   * - 11
     - wait after an MRW table entry
   * - 15
     - stopped on a HANDSHAKE error until the controller reset

Switch timeout (SWITCH_TIMEOUT)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A clock-generator or PHY handshake that takes longer raises the HANDSHAKE
error. The reset value is about 42 us.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x388
     - TICKS
     - 15:0
     - RW
     - 0x400
     - Reference ticks a switch handshake may take, 0 for no limit

Point settings (POINT_CFG)
~~~~~~~~~~~~~~~~~~~~~~~~~~

How a switch into point ``p`` runs, at ``0x390 + 0x4 * p``.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x00
     - SELF_REFRESH
     - 0
     - RW
     - 0x0
     - Ranks wait in self-refresh during a switch into this point. A
       switch also uses self-refresh when its bit is clear if any rank is at
       4x at the end of the precharge, so that the switch stays within the
       audio FIFO
   * -
     - MRW_COUNT
     - 11:8
     - RW
     - 0x0
     - MRW table entries played after a switch into this point, 0 to 8.
       A larger value plays 8

Initialization and PHY windows
------------------------------

After a controller reset the controller brings the PHY to point 0 and waits.
Load the tables and settings, then write INIT_CTRL.START. Initialization runs
the DRAM reset and CKE waits, the initialization MRW table, ZQ calibration
and the enabled training steps. Until it completes, the ports accept and
hold requests. If it fails, every later request is answered with SLVERR
until the controller is reset. The reset values of the waits are tINIT1
200 us, tINIT3 2 ms and tINIT5 2 us.


Initialization control (INIT_CTRL)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write with START set starts initialization. Initialization runs once per
controller reset, so a second start is refused with PSLVERR.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x400
     - START
     - 0
     - WO
     - 0x0
     - Write 1 to start DRAM initialization

Initialization status (INIT_STATUS)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The live state of the initialization unit.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x404
     - BUSY
     - 0
     - RO
     - input
     - Initialization is running
   * -
     - DONE
     - 1
     - RO
     - input
     - Initialization completed
   * -
     - FAILED
     - 2
     - RO
     - input
     - Initialization stopped on an error
   * -
     - STEP
     - 11:8
     - RO
     - input
     - Step of the power-up sequence
   * -
     - TRAIN_STEP
     - 18:16
     - RO
     - input
     - PHY training step running or last run

STEP gives the step of the power-up sequence with these codes.

.. list-table::
   :header-rows: 1

   * - STEP
     - step
   * - 0
     - boot handshake to point 0 after a controller reset
   * - 1
     - waiting for INIT_CTRL.START
   * - 2
     - DRAM reset held low
   * - 3
     - wait before CKE
   * - 4
     - CKE rise (the power-up PDX)
   * - 5
     - wait before the first command
   * - 6
     - PHY initialization handshake
   * - 7
     - initialization MRW table
   * - 8
     - ZQ calibration
   * - 9
     - PHY training
   * - 10
     - done
   * - 11
     - stopped on an error

Power-up waits (INIT_TIMES0)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DRAM reset and CKE waits, in reference ticks.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x410
     - RESET_TICKS
     - 15:0
     - RW
     - 0x1334
     - Reference ticks with DRAM reset held low
   * -
     - CKE_TICKS
     - 31:16
     - RW
     - 0xc001
     - Reference ticks from reset release to CKE high

First command wait and timeout (INIT_TIMES1)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A PHY handshake or training step that takes longer than TIMEOUT raises the
INIT_TIMEOUT error and stops initialization. The reset value is 1 ms.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x414
     - FIRST_CMD_TICKS
     - 15:0
     - RW
     - 0x32
     - Reference ticks from CKE high to the first command
   * -
     - TIMEOUT
     - 31:16
     - RW
     - 0x6000
     - Reference ticks an initialization handshake may take, 0 for no
       limit. Also the limit for the PHY to drop ``i_ctrlupd_ack`` after a
       controller update

Initialization steps (INIT_STEPS)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The MRW entries and training steps that initialization runs.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x418
     - MRW_COUNT
     - 4:0
     - RW
     - 0x0
     - Initialization MRW table entries played, 0 to 16. A larger value
       plays 16
   * -
     - TRAIN_ENABLE
     - 15:8
     - RW
     - 0x0
     - One bit per PHY training step to run

Update windows (PHY_UPDATE)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A PHY or controller update window that is still open after UPDATE_MAX
cycles raises the WINDOW error.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x420
     - UPDATE_MAX
     - 7:0
     - RW
     - 0x14
     - Longest update window in controller cycles
   * -
     - CTRLUPD_ENABLE
     - 8
     - RW
     - 0x0
     - Controller update windows are requested

Controller update interval (CTRLUPD_INTERVAL)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A controller update falls due TICKS after initialization completes and
again TICKS after each of its requests. It is put off while audio is queued
on the channel, but only until TICKS more have passed. It is then forced,
starts whatever audio is queued, and is granted like a late PHY update
within the bound that the specification gives (Maintenance, PHY windows).
With 0 every update is forced as soon as it falls due. The reset value is
10 ms.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x424
     - TICKS
     - 23:0
     - RW
     - 0x3c000
     - Reference ticks between controller update requests

PHY master windows (PHY_MASTER)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A PHY master request waits up to DEFER for a switch to run it in, and
otherwise runs alone. Inside a switch MAX is counted in 320 MHz cycles at
every operating point, because the window lies in the blackout. A PHY master
alone is limited to the smaller of MAX and PHY_UPDATE.UPDATE_MAX, in
controller cycles. A window longer than its limit raises the WINDOW error
(interface specification, PHY windows).

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x428
     - MAX
     - 15:0
     - RW
     - 0x60
     - Longest PHY master window inside a switch, in 320 MHz cycles
   * -
     - DEFER
     - 31:16
     - RW
     - 0x99a
     - Reference ticks a PHY master request waits for a switch

Window response time (WINDOW_RESPONSE)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A PHY update or PHY master request that has waited CYCLES without its grant
is late, and so is a controller update that has waited CYCLES since it was
forced (see CTRLUPD_INTERVAL). The refresh that a late window still has to
pay is then placed ahead of audio. Program the PHY's own response time less the late part of
the grant bound in the specification. With 0 every payment is late.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x42C
     - CYCLES
     - 15:0
     - RW
     - 0x1000
     - Controller cycles from a PHY request to its late point

Error capture
-------------

The first event of each error source is captured with its details, which
hold until you clear the source's bit in IRQ_STATUS. An event of the same
source in the cycle of the clear is captured. When several ports or
channels raise the same source in one cycle, the lowest-numbered port or
channel is captured. The capture of source ``e``
is a block of two words at ``0x500 + 0x8 * e``, with the offsets below given
from the start of the block. The sources and what they capture are listed
here, and a field that a source does not use reads 0.

.. list-table::
   :header-rows: 1

   * - source
     - name
     - IRQ_STATUS bit
     - captured
   * - 0
     - DECERR
     - 1
     - port in PORT, burst address in ADDR and ADDR_HIGH, AXI ID in INFO
   * - 1
     - SLVERR
     - 2
     - port in PORT, burst address in ADDR and ADDR_HIGH, AXI ID in INFO
   * - 2
     - INIT_TIMEOUT
     - 3
     - the power-up step that timed out (INIT_STATUS.STEP code) in INFO
   * - 3
     - TRAIN_FAIL
     - 4
     - channel in PORT, training step in INFO
   * - 4
     - PHY
     - 5
     - channel in PORT, the power-up step in force when the error rose
       (INIT_STATUS.STEP code, 10 after initialization) in INFO
   * - 5
     - HANDSHAKE
     - 6
     - the handshake in INFO (below), and in PORT the lowest channel whose
       PHY had not relocked, or 0 for the clock generator
   * - 6
     - TEMP_RANGE
     - 7
     - channel in ADDR, rank in PORT and readout in INFO
   * - 7
     - TEMP_MISS
     - 8
     - channel in ADDR, rank in PORT and readout in INFO
   * - 8
     - WINDOW
     - 9
     - channel in PORT, the window in INFO (0 PHY update, 1 controller
       update, 2 PHY master)
   * - 9
     - REF_FAULT
     - 0
     - none, the capture stays 0
   * - 10
     - REF_MISS
     - 10
     - channel in ADDR, rank in PORT, multiplier shift in INFO (two's
       complement)

For HANDSHAKE, INFO bits 3:0 hold the switch step that timed out (7 for the
clock-generator handshake, 8 for the PHY relock, as in SWITCH_STATUS.STEP),
bits 5:4 the target point, and bit 6 is set when the timeout came in the
boot handshake after a controller reset.

Captured address (ERR_ADDR)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x00
     - ADDR
     - 31:0
     - RO
     - 0x0
     - Bits 31:0 of the captured address, or the channel

Captured details (ERR_INFO)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x04
     - ADDR_HIGH
     - 0
     - RO
     - 0x0
     - Bit 32 of the captured address
   * -
     - PORT
     - 9:8
     - RO
     - 0x0
     - Captured port or rank
   * -
     - INFO
     - 23:16
     - RO
     - 0x0
     - Captured cause

Tables
------

The controller plays the MRW tables and matches the temperature table as
loaded and never interprets their values.


MRW table entry (MRW_ENTRY)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each operating point has a table of 8 entries. Entry ``n`` of point ``p``
sits at ``0x600 + 0x20 * p + 0x4 * n``. A switch into the point plays its
first POINT_CFG.MRW_COUNT entries in order, to every rank of each channel at
once.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x00
     - MR_ADDR
     - 5:0
     - RW
     - 0x0
     - Mode register address
   * -
     - MR_DATA
     - 15:8
     - RW
     - 0x0
     - Value written
   * -
     - WAIT_CYCLES
     - 23:16
     - RW
     - 0x0
     - Controller cycles to wait after the MRW

Initialization MRW table entry (INIT_MRW_ENTRY)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The initialization table has 16 entries. Entry ``n`` sits at
``0x700 + 0x4 * n``, and initialization plays its first
INIT_STEPS.MRW_COUNT entries.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x00
     - MR_ADDR
     - 5:0
     - RW
     - 0x0
     - Mode register address
   * -
     - MR_DATA
     - 15:8
     - RW
     - 0x0
     - Value written
   * -
     - WAIT_CYCLES
     - 23:16
     - RW
     - 0x0
     - Controller cycles to wait after the MRW

Temperature table entry (TEMP_ENTRY)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table has 8 entries. Entry ``n`` sits at ``0x800 + 0x4 * n``. A
readout of MR4 matches an entry when ``(readout & MASK) == (MATCH & MASK)``,
and the first valid match sets the rate shift of the rank. A readout that
matches no entry raises TEMP_MISS and keeps the shift.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x00
     - VALID
     - 0
     - RW
     - 0x0
     - The entry takes part in the match
   * -
     - OUT_OF_RANGE
     - 1
     - RW
     - 0x0
     - A match raises the TEMP_RANGE error
   * -
     - SHIFT
     - 6:4
     - RW
     - 0x0
     - Refresh rate shift, two's complement, -2 (0.25x) to 2 (4x)
   * -
     - MASK
     - 15:8
     - RW
     - 0x0
     - Readout bits compared
   * -
     - MATCH
     - 23:16
     - RW
     - 0x0
     - Value of the compared bits

Per-port counters
-----------------

The controller counts the completed read and write bursts of every port,
with their bytes and their latency. A latency is the count of cycles from
the address handshake to the handshake of the last R beat or of the B, so a
read answered in the next cycle counts 1. A burst counts
``(AxLEN + 1) * 2 ** AxSIZE`` bytes whatever its address and strobes.
Counters run only inside a window that you open with CNT_CTRL.START, which
also clears them, and close with CNT_CTRL.STOP. You read a snapshot, which
CNT_CTRL.SNAPSHOT copies from every counter in one cycle, so the values you
read belong together. The snapshot is taken at the end of the write, while
the window is open or after it is closed. Every counter saturates at its
largest value, and a counter that reaches it sets its bit in
CNT_STATUS.SATURATED, which the snapshot also copies. A burst that takes
65,535 cycles or more counts as 65,535 cycles, so it sets the bit through the
worst latency. A refused burst of more than 8,191 bytes counts as 8,191 bytes
and also sets the bit.

.. list-table::
   :header-rows: 1

   * - counter
     - width
     - saturates after
   * - bursts
     - 32 bits
     - 13 s at one burst per cycle
   * - bytes
     - 48 bits
     - 15 hours at 16 bytes per cycle
   * - summed latency
     - 48 bits
     - 2.4 hours at one burst per cycle with 100 cycles of latency
   * - worst latency
     - 16 bits
     - holds up to 65,535 cycles

Counter control (CNT_CTRL)
~~~~~~~~~~~~~~~~~~~~~~~~~~

A write acts at the end of its access phase, and a burst that completes in
that cycle counts as completing after it. A snapshot copies the counters as
they stood before the write, so a write of START and SNAPSHOT together
copies the window that ends and opens the next one with nothing lost.
A write of START and STOP together clears every counter and leaves the
window closed.

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x050
     - START
     - 0
     - WO
     - 0x0
     - Write 1 to clear every counter and open a window
   * -
     - STOP
     - 1
     - WO
     - 0x0
     - Write 1 to close the window, counters hold
   * -
     - SNAPSHOT
     - 2
     - WO
     - 0x0
     - Write 1 to copy every counter into the readable set

Counter status (CNT_STATUS)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - 0x054
     - RUNNING
     - 0
     - RO
     - 0x0
     - A window is open
   * -
     - SATURATED
     - 15:8
     - RO
     - 0x0
     - Bit 2p + d is set when a counter of port p saturated in the snapshot (d is 0 for reads, 1 for writes)

Counter blocks
~~~~~~~~~~~~~~

The counters of port ``p`` start at ``0x900 + 0x40 * p``, reads first and
writes at ``+0x20`` from there. Each block holds the six words below, at the
offsets given from the start of the block.


Bursts (CNT_BURSTS)
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x00
     - COUNT
     - 31:0
     - RO
     - 0x0
     - Bursts completed

Bytes, low word (CNT_BYTES_LO)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x04
     - COUNT
     - 31:0
     - RO
     - 0x0
     - Bits 31:0 of the bytes moved

Bytes, high word (CNT_BYTES_HI)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x08
     - COUNT
     - 15:0
     - RO
     - 0x0
     - Bits 47:32 of the bytes moved

Summed latency, low word (CNT_LAT_SUM_LO)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x0C
     - CYCLES
     - 31:0
     - RO
     - 0x0
     - Bits 31:0 of the summed latency

Summed latency, high word (CNT_LAT_SUM_HI)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x10
     - CYCLES
     - 15:0
     - RO
     - 0x0
     - Bits 47:32 of the summed latency

Worst latency (CNT_LAT_MAX)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - field
     - bits
     - access
     - reset
     - meaning
   * - +0x14
     - CYCLES
     - 15:0
     - RO
     - 0x0
     - Worst latency

Checking the header
-------------------

The register testbench compiles ``include/bsl_regs.h`` into its C side and
takes every offset, shift, mask and reset value from it. It checks every
reset value through the port and at the outputs of the register file, writes
and reads back every field, checks that shadow writes leave the live sets
alone until their commit, checks byte strobes, the interrupts, error capture,
the counters and PSLVERR on the read-only registers, on unmapped addresses
and on refused starts, and resets the block in the middle of a
write. It runs for both builds.
