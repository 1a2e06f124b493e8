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
   * - ``i_stretch_done``
     - in
     - set in the cycle after a stretched controller cycle (the switch unit's
       ``o_timing_swap``)
   * - ``o_ticks``
     - out
     - reference ticks elapsed in this cycle, 0 to 15, registered
   * - ``o_fault``
     - out
     - the reference is missing and time is counted from the controller clock

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``STRETCH_SIXTEENTHS``
     - 99
     - time for which the clock generator holds the controller clock high at
       a switch, in sixteenths of a reference tick (0 to 255)

Normal operation
----------------

The reference domain holds a 6-bit binary counter and its Gray code, and a
valid flag. The word that crosses is the flag and the Gray code, 7 bits, taken
straight from flops. While the flag is set, every tick changes one bit of the
word, so the synchronizer never sees a torn value. A reference reset drops
the flag in its first edge with the Gray code held, and the Gray code is
cleared an edge later, or in the first edge after a reset of one edge. The
bits of the word can reach the controller up to a cycle apart, so a sample
taken while the code is cleared can mix two words, but it always shows the
flag low and is never counted. After the reset the count stays at zero for 4
ticks, then the flag rises, then the count starts.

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
one tick at once, raises ``o_fault``, and from then on counts one tick every
``i_fallback_cycles`` controller cycles. The tick counted at once is the one
whose reference edge cleared the word, which the reference count can no
longer give. The value is in sixteenths of a cycle (four integer and four
fraction bits), so 16 to 255 give 1 to 15.94 cycles a tick, and 0 to 15 act
as 16. An accumulator adds 16 in every cycle. When the sum reaches the value,
a tick is counted and the value is taken off, so the fraction carries over
and at most one tick is counted in a cycle. Time that the accumulator holds
beyond one tick comes out one tick a cycle.

The register file gives the value for the operating point in force, which
you should round down (208 at 320 MHz, for 13.02 cycles), so the fallback
count runs ahead of real time and refresh is never owed unseen. The reset
values are 208, 104, 52 and 26 for 320, 160, 80 and 40 MHz, against
13.02, 6.51, 3.255 and 1.628 cycles.

The fallback count sees no time while the clock is held for a switch. The
unit therefore puts the stretched cycle back in the cycle after it, which the
switch unit marks with ``i_stretch_done``. It takes the stretched cycle to be
``STRETCH_SIXTEENTHS`` sixteenths of a tick held high and then half a cycle
low at the new point, as the clock generator gives it, in place of the one
cycle at the old point that the accumulator added. It also scales the part
tick that the accumulator carries from the old value to the new one, by the
power of two nearest their ratio, which is exact for the reset values. The
marked cycle holds the accumulator, and the cycle after it loads the result
from registers. Neither cycle counts a tick. The default of 99 is 250 ns
rounded up, so that a switch leaves the count ahead rather than behind. A
stretch in the boot grace after a controller reset, before the first valid
sample and before ``o_fault`` rises, is left out, because nothing is owed
against that time.

When the flag is set again, the first valid sample becomes the new base and
its jump is not counted. The fault was seen, and this sample is taken, the
same number of cycles after their reference edges, so the fallback time
between them is the reference time between those edges to within a cycle. The
unit rounds it to the nearest tick. It counts one tick in that cycle when the
accumulator with the cycle's 16 added holds at least half the value, and
none otherwise. Where the rounding would give a second tick, in the two
cycles of a switch, and in the cycle after the value changes, it recovers a
cycle later. ``o_fault`` drops in the cycle
in which the base is taken. The interrupt status in the register file keeps
the event.

Accuracy
--------

A fault leaves no error of its own when a cycle is shorter than half a tick
(a value of 32 or more, so every operating point but 40 MHz), and when what
the fallback rate adds over the fault stays within the rest of the half tick
(about 10 us at 320 MHz with the reset values). The rounding then finds the
exact count, so any number of such faults leaves the count where real time
is. At 40 MHz a cycle is 0.61 ticks, and a fault can leave one tick either
way. These errors are independent from fault to fault and come out even on
average.

The only error that builds up is the rounding of ``i_fallback_cycles``, which
is the accuracy of the specification during a fault. Every millisecond of
fault at a value rounded down by ``d`` sixteenths adds ``d`` / value of a
millisecond of reference time. With the reset values this is 0.16% at every
point, 1.6 us or 39 ticks a millisecond, or about 0.4 of a per-bank refresh
unit at the reset tREFI. Refresh is then paid early by that much and never
late. The REF_FAULT interrupt tells firmware when a fault starts, and
STATUS.REF_FAULT how long it lasts, so firmware can bound the surplus.

A switch during a fault adds the difference between the real stretch and
``STRETCH_SIXTEENTHS``, under a sixteenth of a tick for the clock generator
of the default. With values whose ratio between two points is not a power of
two, it can also leave up to one tick of the carried part tick.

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

After a controller reset the fallback time before the first sample is
rounded as at a recovery.

Limits
------

A reference reset that starts while the clock is held for a switch loses
the stretch, about 6 ticks, because the sample after the stretch already
shows the flag low and the fallback count starts after the marked cycle.
One that ends while the clock is held is counted in full.

The unit sees a fault only as a dropped flag or a jump above the bound. A
reference clock that stops while its reset is released freezes the word, and
the unit counts no tick and raises no fault until the clock runs again.
