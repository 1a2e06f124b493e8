Reference time
==============

``bsl_reftime`` brings the 24.576 MHz reference clock into the controller
domain as a count of elapsed ticks. A free-running counter in the reference
domain is Gray coded and crossed through the synchronizer wrapper, and the
controller domain gives on ``o_ticks``, in every cycle, the number of
reference ticks since its previous sample. Because a count crosses rather
than a pulse, no tick is lost while the controller clock is slow or held high
during a switch. The refresh, power and interval timers add ``o_ticks`` every
cycle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_ref_clk``, ``i_ref_rst_n``
     - in
     - reference clock and its own synchronous reset
   * - ``i_clk``, ``i_rst_n``
     - in
     - controller clock and reset
   * - ``i_fallback_cycles``
     - in
     - controller cycles per reference tick at the operating point in force, in sixteenths
   * - ``o_ticks``
     - out
     - reference ticks elapsed in this cycle, 0 to 15, registered
   * - ``o_fault``
     - out
     - the reference is missing and time is counted from the controller clock

Normal operation
----------------

The reference domain holds a 6-bit binary counter and its Gray code, and a
valid flag. The word that crosses is the flag and the Gray code, 7 bits, taken
straight from flops. After a reference reset the count stays at zero for 4
ticks, then the flag rises, then the count starts, so every tick changes
exactly one bit of the word and the synchronizer never sees a torn value.

In the controller domain the word passes two synchronizer stages and is
converted back to binary into a register. The difference from the last
accepted sample, modulo 64, is the elapsed time. It is accepted when the flag
is set and the difference is at most 15 ticks (about 0.61 us). The longest
controller cycle, including a stretch, must stay below this bound. The
stretch of a switch is about 0.25 us, or 6 ticks. From the reference edge to
``o_ticks`` the latency is four controller cycles, so over any window the
summed ticks differ from the reference edges in the window by at most one.

Fallback
--------

When the flag drops, or a difference above the bound is seen, the unit counts
one tick at once for the tick in progress, raises ``o_fault``, and from then
on counts one tick every ``i_fallback_cycles`` controller cycles. The value
is in sixteenths of a cycle (four integer and four fraction bits), so 16 to
255 give 1 to 15.94 cycles a tick, and 0 to 15 act as 16. An accumulator
adds 16 in every cycle. When the sum reaches the value, a tick is counted
and the value is taken off, so the fraction carries over and at most one
tick is counted in a cycle. After a tick the accumulator keeps at most 15,
so a smaller value after a switch adds one tick at most.

The register file gives the value for the operating point in force, which
you should round down (208 at 320 MHz, for 13.02 cycles), so the fallback
count runs ahead of real time and refresh is never owed unseen. The reset
values are 208, 104, 52 and 26 for 320, 160, 80 and 40 MHz, against
13.02, 6.51, 3.255 and 1.628 cycles. When the flag is set again, the
first valid sample becomes the new base and its jump is not counted. A part
tick in progress at that moment is counted as a whole one. ``o_fault`` drops
in the same cycle. The interrupt status in the register file keeps the event.

Across a reference fault, the counted time is never behind real time by more
than one tick. It runs ahead by at most two ticks plus the rounding of
``i_fallback_cycles`` for the time the fault lasts. With the reset values
the rounding is 0.16% at every point, within 0.2%, or about 8 ticks in a
200 us fault.

Resets
------

A reset of the reference domain alone clears its counter and flag. The
controller domain sees the flag low within two reference periods and a few
controller cycles, and switches to fallback counting as above, so no jump of
the counter is ever taken as elapsed time.

A reset of the controller domain alone clears the synchronizer and the
accepted base. ``o_ticks`` is 0 during it. After it the unit counts fallback
ticks until the first valid sample, which takes three cycles when the
reference runs, and then follows the reference again without a fault. If the
reference is still invalid after 16 fallback ticks from a controller reset,
for example because its own reset is held, ``o_fault`` is raised.
