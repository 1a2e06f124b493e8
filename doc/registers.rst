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
set for an access to an address that holds no register, including the
reserved ranges, and for a write to a register whose fields are all read-only
(ID, BUILD and STATUS). Such a write changes nothing, and a refused read
returns 0. Bits that no field uses read 0 and ignore writes.

Access types in the tables: RO is read-only, RW is read-write, W1C is
cleared by writing 1, and WO is write-only and reads 0.

Register space
--------------

.. list-table::
   :header-rows: 1

   * - range
     - contents
   * - 0x000 to 0x0FF
     - identification, status, interrupts, address map, queue, scheduler and
       arbiter settings, reference fallback, timing commit
   * - 0x100 to 0x1FF
     - timing sets of operating points 0 to 3, 0x40 bytes each
   * - 0x200 to 0x2FF
     - reserved for refresh settings
   * - 0x300 to 0x37F
     - reserved for power-state settings
   * - 0x380 to 0x3FF
     - reserved for the operating-point switch
   * - 0x400 to 0x4FF
     - reserved for PHY training and update settings
   * - 0x500 to 0x5FF
     - unused
   * - 0x600 to 0x7FF
     - reserved for the MRW tables
   * - 0x800 to 0x8FF
     - reserved for the temperature table
   * - 0x900 to 0x9FF
     - reserved for the per-port latency and bandwidth counters
   * - 0xA00 to 0xFFF
     - unused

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

Interrupt status (IRQ_STATUS)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each bit is set by an event and stays set until you write 1 to it. A
new event in the same cycle as the clear wins. The reference-fault event is
the start of a reference fault, which means that reference time is being
counted from the controller clock until the reference counter restarts (see
STATUS.REF_FAULT for the level).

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
     - Set when a reference fault starts, write 1 to clear

Interrupt enable (IRQ_ENABLE)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interrupt output is high while any bit is set in both IRQ_STATUS
and IRQ_ENABLE. It is a level, so it stays high until you clear the status
bit or the enable.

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
     - Enables the reference-fault interrupt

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
Round the value down, so that time is never counted late and refresh is
never owed unseen. The reset values assume that point ``n`` runs at
320 / 2^n MHz, giving 13, 6, 3 and 1 cycles for the 24.576 MHz reference.
Program them again if your points run at other clocks.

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
     - 0xd
     - Controller cycles per reference tick at point 0
   * -
     - POINT1
     - 15:8
     - RW
     - 0x6
     - The same at point 1
   * -
     - POINT2
     - 23:16
     - RW
     - 0x3
     - The same at point 2
   * -
     - POINT3
     - 31:24
     - RW
     - 0x1
     - The same at point 3

Timing sets
-----------

There are four timing sets, one per operating point. Set ``p`` starts at
``0x100 + 0x40 * p`` and holds the nine words below, at the offsets given
from the start of the set. Each value is in DRAM clocks (tCK) and must be at
least 4, except PPD and the PHY latencies. A value marked (+BL) is the one
for a BL16 first command, and 8 tCK are added after a BL32 command. The reset
values of every set are the nominal 8 Gb values at 320 MHz.

What you write goes into a shadow copy, which is what you read back. The
controller keeps using the live copy until you commit the set.


Timing commit (TIMING_COMMIT)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Writing 1 to bit ``p`` copies shadow set ``p`` into live set ``p`` at the end of
the write. The set for the point in force takes effect at the next
operating-point switch. You can commit several sets with one write.

The operating-point switch is not built yet. Until it is, a commit of the
set for the point in force takes effect at once: queue commands are held
for two cycles, and the new set replaces the old one between them. Commit it
only while no traffic runs.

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

Checking the header
-------------------

The register testbench compiles ``include/bsl_regs.h`` into its C side and
takes every offset, shift, mask and reset value from it. It checks every
reset value through the port and at the outputs of the register file, writes
and reads back every field, checks that shadow writes leave the live sets
alone until their commit and that the commit pulse lasts one cycle, checks
byte strobes, the interrupt, and PSLVERR on the read-only registers and on
unmapped and reserved addresses, and resets the block in the middle of a
write. It runs for both builds as ``regs_small`` and ``regs_large``.
