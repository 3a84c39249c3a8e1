Hampstead-DFE design
====================

Hampstead-DFE is a single-clock transmit front end. Every register runs on
``clk`` at 76.8 MHz and is reset synchronously by one of the reset leaves of
its unit. The transmit path is a fixed-latency stream without backpressure: two
carriers enter at 30.72 Msample/s, are filtered, mixed, scaled and summed,
then interpolated by five to 153.6 Msample/s and carried two samples per clock
through two CFR stages, the predistorter and the guard to the DAC port. The
adaptation path runs beside it as a sequence of phases (capture, alignment,
accumulation, solve, LUT build and swap) and touches the transmit path only
through the LUT swap.

::

   s0_axis ─┐                                  CFR stage 1        CFR stage 2
   s1_axis ─┴─ hmp_carrier ── hmp_interp ── peak ─ cpg ── peak ─ cpg ── hmp_dpd_act ──┬── hmp_guard ── dac_data
               30.72 Msps      x5, 2 lanes                                           │ v
   obs_data ── hmp_obs (DC removal, capture RAMs, sequencer) ◄─────────────────────────┘
                 └── hmp_align ── hmp_gram ── hmp_solve ── hmp_lutgen ──► shadow LUT bank
   APB ── hmp_regs ── configuration and status of every unit, RAM windows, irq

Units talk through SystemVerilog interfaces with modports. The sample stream
between units is ``hmp_iq_if``: a valid, one or two lane samples and the
commit marker. Configuration and events pass through one interface per unit
(``hmp_car_cfg_if``, ``hmp_cfr_cfg_if``, ``hmp_dpd_cfg_if`` and
``hmp_guard_cfg_if``), and APB reaches unit memories through ``hmp_win_if``,
where the owning unit decides when the access happens.

Latency
-------

The latency is the same in every mode, bypass included.

===============  =========  ===================================================
unit             cycles     main contents
===============  =========  ===================================================
hmp_carrier      10         cadence, channel filter, NCO, mixer, gains, sum
hmp_interp       5          five polyphase outputs of I, then of Q, rate buffer
CFR stage (x2)   81         input, peak pipeline and scale unit, main delay,
                            pulse sum
hmp_dpd_act      14         input, index (5), LUT read, interpolation,
                            gains, products, branch sum (2), gain (2)
hmp_guard        8          power measurement, gain, rounding
total            199        carrier slot to the DAC pair
===============  =========  ===================================================

The total is measured by ``hmp_sim`` and printed with every run.

Carrier unit
------------

A cadence counter, started by reset, defines two accept slots in every five
clocks. Both carriers share one symmetric channel filter engine with 47
constant taps. Each tap pair is folded before its constant multiply, and the
constant multiplies are shift-and-add networks (``hmp_csd_mult``) whose
canonical signed digits are computed at elaboration from the generated table.
Digit terms below bit 10 are floored to bit 10 before they are added, as the
specification defines, so every sum in the engine is 10 bits narrower at the
bottom. The digits are added in groups of up to eight, and only each group's
sum is registered, at the width its result can occupy
(``hmp_carrier_csd_pkg`` works out the grouping).

The generator searches the coefficients for the fewest signed digits that
meet the specified response. It tries every filter length from 31 taps up,
and for each length several stopband weights of the float design, removes
digits one at a time while the response holds (with 0.3 dB of stopband and
0.004 dB of ripple margin for the finer grid of the final check), and keeps
the shortest length that passes with the fewest digits.

=============================  ==========  ==========
channel filter                 before      after
=============================  ==========  ==========
taps                           63          47
signed digits                  125         58
digits truncated below bit 10  0           35
stopband from 11 MHz (dB)      61.44       60.81
passband ripple to 9 MHz (dB)  0.0132      0.0436
=============================  ==========  ==========

The engine filters carrier 0 in the clock after a slot and carrier 1 in the
clock after that, from one delay line of 93 samples that holds both carriers
interleaved. Carrier 0 shifts in at the slot and carrier 1, held for one
clock, in the clock after it. The even positions then hold the 47 taps of
carrier 0 in the clock after a slot and those of carrier 1 one clock later,
so the engine reads fixed positions and needs no carrier multiplexer in
front of it. The line shifts in four clocks of five, so it runs on a clock
gated by ``hmp_clock_gate`` (also open in reset) instead of holding through
an enable multiplexer per flop. With one carrier the line holds 47 samples
and shifts in slots only.

One octant table of 512 words gives sine and cosine for both NCOs in one
read. The engine reads it once per carrier sample, in three stages: the
octant fold of the angle is registered, then the table word, then the
swapped and negated pair, which lines up with the filter result. By octant
symmetry the table gives exactly the values of a 1,024-entry quarter-wave
sine table at the same angles, from half the entries and one port instead of
two tables. The last NCO stage registers the cosine and the sums
``sin + cos`` and ``sin - cos`` that the three-multiplier complex mixer needs,
so only the pre-add of the filtered sample sits in the stage of a product.
Two gain multipliers are shared by the carriers.
Frequency words, phases and gains are clocked through gates that open when
they change and in reset. New enables and frequency words apply at the
marked slot, and new gains when the marker reaches the gain stage. The gain
of each product is selected from the tag one stage ahead and registered, so
the tag decode and the carrier select no longer sit in front of the gain
multipliers (the path failed by 0.40 ns after placement). The new gain is
then read from the committed value one clock before the marked sample reaches
the products, which gives the same result because the register file refuses
writes to committed registers from the arming of a commit until COMMIT_DONE.
The carrier checker asserts that the committed gains hold in that clock.

The unit has one reset leaf for its control state, the phases, the gains and
the output (about 230 loads), and one for each section of 16 delay-line
samples (512 reset loads), six sections with two carriers and three with one.
The delay lines keep their reset. The filter reads every tap from the first slot after reset and the
specification counts carrier samples before reset as zero, so the line must
read zero, and a reset costs no area in this library where a valid mask per
tap would. ``tready`` is gated by the control leaf, so it is low in every
cycle of the unit's reset.

Areas from ``make unit-area UNIT=u_carrier`` (typical-corner library, no
buffers, so they compare with each other and not with ``make synth``), after
each group of changes:

==========================================  ========  ========  ========  ========
hmp_carrier                                 total     flops     muxes     other
                                            (mm²)     (mm²)     (mm²)     (mm²)
==========================================  ========  ========  ========  ========
before                                      0.7763    0.3010    0.0279    0.4471
coefficients, truncation, octant table      0.4860    0.2010    0.0222    0.2631
mixer pre-adds in the product stage         0.4797    0.1970    0.0220    0.2610
interleaved line, gated words and gains     0.4466    0.1940    0.0021    0.2499
trig pre-adds in the last NCO stage         0.4475    0.1952    0.0019    0.2504
==========================================  ========  ========  ========  ========

The flop count fell from 6,142 to 3,967, and the adder result bits of the
elaborated unit from 12,048 to 3,898. Synthesized alone against the
slow-corner library and timed in OpenSTA without buffers or wire load, as for
the interpolator below, the unit meets 13.02 ns with 2.14 ns of slack on its
worst path, so the NCO stages meet it too. Placement then showed the NCO
cosine through the trig pre-adds into the mixer products failing, and moving
those pre-adds into the NCO added 18 flops.

Of the 3,985 flops, 2,976 are the interleaved delay line and 32 the held
sample of carrier 1, which the filter reads in full every clock, and 376 are
the group and tree registers of the filter. The other 601 hold the NCO, mixer,
gain and sum stages, the phases and the committed frequency words and gains.
None of them can go without a change of the filter or of the carrier latency.

Interpolator
------------

The interpolator has 55 taps, 11 per phase, and computes all five phases of
one component of one input in one clock from constant shift-and-add
products. Phases 0 and 4, and phases 1 and 3, are mirror images, so each pair
is formed as a sum and a difference, which needs 28 constant products instead
of 55. The generator quantizes the coefficients to a budget of signed digits
against the specified response, and the 28 products hold 98 digits. The
folded operands are registered, and the products are added in groups of up
to 12 digits, because no adder or select precedes them. Each group sum is
registered without the zero bits below its lowest digit, ten groups in all.
The next stage adds the one or two groups of each phase sum, rounds,
saturates and writes the rate buffer. Every sum is taken modulo the width of
the rounded phase output before saturation, which is exact because only the
final value must fit.

Inputs arrive at most two in five clocks and never in adjacent clocks, so
one engine serves both components: it filters I in the clock after an input
and Q in the clock after that. The folds are registered one clock ahead of
the engine. The I folds are taken in the input clock from the window that the
history will hold after its shift (the input sample and the first ten
history taps), and the Q folds in the clock after it from the shifted
history. The component select has one register per tap, so no net drives all
176 window multiplexers, and a checker asserts the spacing of the inputs. The
rate buffer takes the I results one clock before the Q results. That clock is safe because the
half of the buffer being written was read out completely at least one clock
earlier, which the occupancy pattern below guarantees.

The input history shifts on a clock gated by the input valid, so that valid
drives one clock gate instead of an enable multiplexer on each of the 352
history flops. Each half of the rate buffer holds its samples for five
clocks, and its I and Q fields are written through clock gates of their own.
A ten-entry rate buffer emits one pair per clock. After priming its occupancy
repeats the pattern 5, 3, 6, 4, 2, which a bound assertion checks.

One reset leaf serves the unit's 444 reset loads, most of them the input
history, which keeps its reset because the specification counts composite
samples before reset as zero.

The elaborated netlist held 6,597 adder result bits in ``hmp_interp`` outside
the constant products and 5,046 inside them. Of the 6,597, 4,510 were
additions of constant zero: each group sum ran over every product of its phase
sum with the products of other groups tied to zero, and every product and
phase sum started from zero. Synthesis removes those, so they cost no area,
but they hid the real count. The sums now run over their own members only,
which leaves 2,087 bits outside the products (folds, group sums, phase sums
and the early and late outputs) and 3,768 inside. Sharing the engine between
I and Q then halves both, to 1,065 and 1,884 bits. No output changed.

Areas from ``make unit-area UNIT=u_interp``, which synthesizes the unit alone
against the typical-corner library without buffers, so the figures compare
with each other and not with ``make synth``:

==============================  ==========  ==========
hmp_interp                      before      after
==============================  ==========  ==========
standard-cell area (mm²)        0.2808      0.1656
flops (mm²)                     0.0776      0.0579
flop count                      1,585       1,181
multiplexers (mm²)              0.0001      0.0030
other logic (mm²)               0.2031      0.1047
==============================  ==========  ==========

Synthesized alone against the slow-corner library
(``sg13g2_stdcell_slow_1p08V_125C``, ``abc`` with a 13.02 ns delay target)
and timed in OpenSTA without buffers or wire load, the unit meets 13.02 ns
with 4.07 ns of slack.

CFR stages
----------

Each stage is ``hmp_cfr_stage``, holding ``hmp_cfr_peak`` and ``hmp_cfr_cpg``.
The peak unit squares both lanes, qualifies local maxima across the lane and
clock boundaries and passes at most one peak per clock to the scale unit
(``hmp_cfr_scale``). The peak unit registers its input before the squarers,
because the output register of the unit in front of it is placed far away
(-1.05 ns after placement in ``make timing`` for the interpolator output
register into the stage-1 squares). The powers take the next two clocks.
The first reduces the rows of both squares of a lane to sum and carry words
in one carry-save tree and registers them, and the second adds the words. A
negative component is squared as its ones' complement ``c``, with ``2c + 1``
as one more row, so no negation comes before the tree. Every row is
non-negative, so the two words add to the power without a wrap. Completed in
the first clock, the squares missed by 0.620 ns in stage 2 and by 0.295 ns in
stage 1 after placement in ``make timing``. The threshold square is kept in
sum and carry words as well, and the comparisons with it and with the lane-0
power of the next pair, which is not yet added, take the sign of the
difference of the three words. The powers are squared from the raw input and
not zeroed when the input is not valid, because every use of a power is
qualified by its own valid, and this keeps the valid with its fan-out to
every data bit off the squarers. The
scale unit seeds the inverse square root from a 24-entry table of 9-bit
values, refines it with one Newton step and forms the clip value and the pulse amplitude, one peak per clock. The seed
index is the top five bits of the 14-bit mantissa ``m``, so the first Newton
product multiplies only the nine low bits of ``m`` by the seed square and adds
the index times the seed square, both constant tables derived from the seed
table at elaboration. Over all 12,288 mantissas ``u`` lies from ``2^17 -
3920`` to ``2^17 + 3784``, so the second product takes the 9-bit seed by the
13-bit difference ``u - 2^17`` and adds the seed shifted. The Newton products
are 9 by 18 and 9 by 13 bits, and ``y1`` is the one that the specification
defines for every mantissa. The seed leaves an error of about 3 %, which the
Newton step brings to 1.3e-3, far below what the 9-bit pulse amplitude
resolves. The allocator gives the peak to the lowest-numbered free generator,
or replaces the sample by its clip value when none is free. Each generator has
a busy count and a registered free flag, which is set when the count is about
to reach zero, so the search for the lowest free generator starts from
registers. A peak reaches the allocation register 11 clocks after it enters
the stage. The scale unit takes 6 of them, because its Newton step and its
clip value each hold one product and a short add in one clock, and the
normalization shares a clock with the seed lookup. The allocation needs only the peak flag, so it is decided from
the scale unit's fifth stage. The generator start, the start lane and a copy of
the commit marker (the start mark) are registered one clock ahead of their
pair, and the table bank flips on the start mark, so a peak in the marked pair
starts on the new table. The clip decision is registered with the start and
selects the clip value at the allocation register, so that register is not
behind the search for a free generator.

``hmp_cfr_cpg`` holds the main delay (68 words of a 256-word two-port RAM
built from two 256x32 macros), the generators and the pulse sum. Each
generator (``hmp_cfr_gen``) owns a 256x64 single-port RAM with the active and
shadow banks of its copy of the pulse table, reads one word (two taps) per
clock for 128 clocks and retires in the next. A one-tap holding register
absorbs a lane-1 start. APB writes are broadcast to the shadow bank of every
copy and taken by each copy in a clock in which it does not read. A read is
answered by the lowest-numbered copy that is not reading. Only the tap bits of
a table word (44 of 64) are registered in the generator, and a window read
takes the macro output of its copy into one 32-bit register in
``hmp_cfr_cpg``. The half of every copy is selected and gated by the one-hot
source flag of the read before the copies are ORed, so only the OR follows
the macro outputs, which have only the rest of the clock after their access
time. The register file drives the window address, data and
direction from its first access cycle, the cycle before it raises the request,
and holds them until the acknowledge. Every generator takes them, with the
shadow bank, into its own register copy (``hmp_keep_reg``) in every cycle, so
the address, data and write enable pins of each macro are driven from a
register beside it and the access takes no extra cycle. A single register for
all copies of a stage missed timing by 4.10 ns after placement. The grants
come from ``hmp_cfr_cpg``, which keeps the request, the pending copies and the
acknowledge. It registers the direction in every cycle as well and forms the
grants from that copy, because the direction from the register file through
the grant logic missed timing at the macro enables by 1.93 ns after placement.
The request itself is not registered, because that would add a cycle to every
access, so it enters the grant of each macro enable at the last gate. The
written flag of a tap is set one clock after the last copy took the write and
is ORed into the tracking in that clock, so the request does not reach the
255 written flags. The table state seen by the commit is the same as if the
flag were set with the write.

The amplitude ``c' = a + jb`` of a new pulse arrives with its pair, one clock
after the start. ``hmp_cfr_cpg`` rounds it to 9 bits once, forms ``a + b`` and
``b - a`` and registers the three values, and the generator takes them into
its gain registers two clocks after the start, when the last product of the
previous pulse has been formed. Each lane has its own copy of the three gain
registers (``hmp_keep_reg``), placed beside its products. With one set for
both lanes, the path from the gain register through its Booth recoding into
the products of both lanes missed by 1.221 ns at the max build's sizes in
``make timing``. For the tap ``h' = x + jy`` a generator selects the two taps
of the clock from the registered table word and the holding register, and
registers them together with the tap sum ``x + y`` of each lane. In the next
clock it forms three products per lane, ``a (x + y)``, ``y (a + b)`` and
``x (b - a)``, and registers them. In the clock after that it subtracts them
into the two components of ``-c' h'``, ``b y - a x`` and ``-(a y + b x)``, and
registers those. The tap select and the products in one clock missed timing by
1.26 ns in the placed ``u_cfr1`` layout, and the pre-add, 10 by 12 product and
22-bit subtract in one clock by 5.85 ns in ``make timing``, so the tap select
with the pre-add, the products and the subtract each have a clock of their
own. The gain copies and the tap sum registers add 53 flops to a generator,
and ``make unit-area UNIT=u_cfr2`` gives 485,717 µm² with them against
472,927 µm² without. A generator takes five clocks from its start to its
terms, and the main delay is one word longer to match. The gain registers have
no reset, so outside a pulse the terms are forced to zero, and a netlist
simulation carries no unknown gain into the pulse sum.

Every product and term is exact, so every partial sum is exact too. The main
term (with the rounding constant folded in) and the NUM_CPG terms of a
component are added in groups of at most three operands and registered, and
in the next clock the (at most three) group sums are added, rounded and
saturated into the output register. The sums carry the 3 fractional bits of
the products, which the final rounding needs to be exact. The sum takes the
same two clocks for every NUM_CPG. Only the lane that is not the
peak candidate travels beside the scale unit, and the main-path pair is rebuilt
at the allocation register. A stage has ``10 + 6 NUM_CPG`` multipliers, 34 in
the default build.

The main path carries no valid or mark delay line. The stream valid stays high
from its first cycle until reset, and a commit marker enters only after the
previous one has left the predistorter, so ``hmp_cfr_cpg`` counts the cycles
since the first valid and since the marker in two 7-bit counters instead.
Assertions in the stage checkers hold both conditions and compare the output
valid and mark with full delay lines.

The stage registers its ``rst_n`` in ``hmp_reset_leaves`` and runs every
register from one of its leaves: one for the peak unit with the scale unit,
one for the window control, table tracking, main delay and output register of
``hmp_cfr_cpg``, and one for each generator, placed beside its macro. A stage
therefore enters and leaves reset one cycle after its ``rst_n``. Control state
is reset. The input data, the main-delay data, the generator data pipeline
from the table word to the terms, the gain registers and the pulse sums are
not, because nothing reads them before they are written or their use is
qualified by a reset flag, so no reset passes through the gain clock gates.

Predistorter
------------

Each lane has an index unit, ``hmp_dpd_index``, that computes only what the
lookup needs. It takes its sample from the input register of the unit, which
also starts the sample delay, so the stage-2 CFR output register, placed
across the die, drives one register per bit instead of the squares of both
lanes (-2.79 ns in ``make timing`` with the squares and their sum behind it).
By the specification ``r >> (s - F)`` is the square root of the power with
its low ``2 (s - F)`` bits dropped. The unit squares each component in its
first clock, as a folded square of its ones' complement with the missing
``2c + 1`` added as a row, and registers the squares without their dropped
bits, together with the carry that those bits give in the sum, so no clock
holds a square and a wide adder. The sum of the squares and the first two
root steps follow in the second clock, and the ``log2(LUT_ENTRIES) + F`` root
bits are resolved over four clocks, two or three a clock. A power of ``2^30``
or more lies past the last grid point and is flagged rather than rooted. The
last root stage clamps, forms the even-bank and odd-bank addresses and
registers the weight of the odd entry. ``hmp_magnitude``, the exact magnitude
of the Gram unit and the LUT build, is not used here.

The fraction has ``F = max(4, s - 6)`` bits (``lut_fraction_bits`` in
``hmp_pkg``), 5 at 16 entries and 4 at 32 and 64. The interpolation always
starts from the even entry. With ``e`` and ``o`` the entries read from the
even and odd banks, ``Lint = e + round((o - e) w, F)``, where the weight ``w``
is ``f`` for an even index and ``2^F - f`` for an odd one. Both forms give the
specified value exactly, because they differ by a multiple of ``2^F`` before
the rounding, so the two entries never change places and no order
multiplexer follows the read. At the clamp the index is the last (odd) entry
with weight ``2^F``. The difference ``d = o - e`` is split as
``d = 2^F dH + dL``, and
``round(d w, F) = dH w + floor((dL w + 2^(F-1)) / 2^F)``. The second term
is formed from the ``F`` low bits, so the interpolation adds whole rows (the
base, that term and ``dH`` shifted once for each set bit of ``w``) without
rounding. A weight of ``2^F`` has no other bit set, so its row and the row
for ``2^(F-1)`` are one and-or. Every lookup is completed in the clock
after the read, by one carry-save tree (``hmp_dpd_csa``) of ``F + 2`` rows and
one adder per component, 15 bits wide for a 14-bit value. Each component of
a lookup takes its weight from its own kept copy, loaded beside the read
register, because a weight register shared by a window position would drive
the rows of every branch that reads it.

The diagonal branch 0 and the cross terms both multiply ``x(n)``, so their
M + 1 interpolated values are summed in one carry-save tree into the gain of
``x(n)``. A lane has M complex products of three multipliers,
``k1 = a (c + d)``, ``k2 = d (a + b)`` and ``k3 = c (b - a)`` for
``x = a + jb`` and ``L = c + jd``, so ``re = k1 - k2`` and ``im = k1 + k3``.
In this form only one product needs the sum of two gain components. For the
gain of ``x(n)`` that sum ``c + d`` is formed from the sum and carry words of
both components through a four-input carry-save level and one adder, beside
the two component adders, and for the other diagonal branches it is one
adder on the interpolated components. All of it is completed in the clock
after the interpolation, so the products start from registers with no adder
in front of them. The trees of the gain of ``x(n)`` are 18 bits wide, one
bit more than the value, so the sum and carry words of the two components
add to the exact ``c + d``, and the components themselves are taken from the
low bits. The sums ``a + b`` and ``b - a`` are formed once per sample and
kept in the sample history with ``a``.

The branch sum takes two clocks. The first reduces the ``2M`` products of a
component and a constant (the borrows of the inverted ``k2`` and the rounding
half) to sum and carry words in one carry-save tree and adds their low 18
bits, keeping the 6 bits from the rounding position on and the carry out.
The second adds the high words and that carry, and rounds and saturates into
the branch-sum register. With the tree, the whole adder and the saturation in
the clock after the products, the branch sum missed by 0.841 ns after
placement in ``make timing``.

Every complex product reads its own copy of its sample, an ``hmp_keep_reg``
loaded on the same edge and from the same value as its position in the sample
window. A copy of a history position therefore runs on the gated history
clock and loads zero in reset, like the history itself. The window registers
then drive only the history shift and the copies. When one window register
drove the multipliers of two complex products, the path into ``k1`` missed by
1.28 ns in ``make timing``, with 2.8 ns of the path in the buffer tree of that
register. Each product is now one multiplier from a register placed beside
it, with no add in the same clock, so the multiplier is not split. The copies
hold ``2M`` words of 50 bits (400 flops in the default build).

===========  ===================================================================
clock        registered at the end of the clock
===========  ===================================================================
1            the input pair, the first position of the sample delay
2            squares of each lane without their dropped bits, and the carry
             of those bits
3 to 6       power and root steps, then bank addresses and weight of each
             lane
7            every LUT read of the pair, even and odd entries as read, and a
             copy of the weight for every component of a lookup
8            every interpolated value of the pair
9            gain of ``x(n)`` and the diagonal values, each with the sum of its
             components, and ``a``, ``a + b``, ``b - a`` with a copy for
             every complex product
10           the three products of every complex product
11           high sum and carry words of the branch sum, and its low bits
             from the rounding position on with their carry
12           ``v``, rounded and saturated
13           ``G_out v``, rounded, and ``v`` beside it
14           ``z``, saturated, and ``v`` beside it
===========  ===================================================================

The sample pair is delayed beside the index units, the read and the
interpolation to clock 8.
The index and sample histories move only with a valid pair and the output gain
only at the marker, so each runs on a clock gated by ``hmp_clock_gate``
rather than through an enable multiplexer per flop. Of the registers, only
the control state, the histories (samples before reset are zero), the gain
and the output registers are reset.
DPD_CTRL.ENABLE is sampled with each pair on the edge that captures its LUT
reads. In bypass the gain of ``x(n)`` and its component sum are replaced by
unity and the other diagonal values by zero at clock 9, so ``v = x`` through
the same products.
This is exact because the input never holds -32768, the CFR stages saturating
symmetrically.

The product of ``v`` and ``G_out`` is registered after its rounding and
before its saturation. With the gain register, the product, the rounding and
the saturation in one clock, the output register missed by 2.32 ns in
``make timing``. ``G_out`` still switches when the marked pair enters the
branch-sum register, so the marked pair is the first one scaled by the new
gain, as before.

Each branch has an active and a shadow bank in ``hmp_lut_array``, a latch
array with clock-gated writes. The unit registers every shadow write, from the
LUT window or the build, where it is formed: a write enable per branch, the
entry index and the data. The arrays take them one cycle later, register the
data and address on the rising edge and open the entry latch in the following
high phase, so a write reaches its latch two cycles after it is taken. Every
group of up to 32 entries of an array takes the data into its own kept
register (``hmp_keep_reg``), because the latch input has only the high phase.
With one data register for the latches of every branch, which synthesis had
made of the registers of the arrays, the write data missed by 0.266 ns after
placement in ``make timing`` and by 0.582 ns at the max build's sizes. With
the data formed in the cycle of the write, through the window and build select
that a reset leaf gated, the copies missed by 0.592 ns at the max build's
sizes. The data and index registers have no reset. The enables are reset and
gated with the control leaf, so no write gate opens in reset. With the write
registers, ``make unit-area UNIT=u_dpd_act`` gives 1,355,130 µm² against
1,355,026 µm² without. The swap copies the whole shadow bank into the active
bank in the low phase of the acknowledge cycle, because a high-phase copy
would let the read registers see the new bank one pair early. The write enable
of an array is never high in the copy cycle, to avoid a hold race between the
closing copy latches and an opening shadow latch. The swap is decided in a
cycle without a window request or build write, so no write is taken in the
cycle before the copy and the copy holds every write taken before it. A window
request that meets the copy cycle is taken in the next cycle. Only the active
bank has read multiplexers, split into even and odd entries and built as a
decoded and-or, which maps to smaller cells than a tree of four-input
multiplexers.

The read multiplexers end in the read register of clock 7, with no logic
behind them. In the copy cycle the path from the latches has only the low
phase, and with the lookup arithmetic behind the multiplexers it missed by
2.49 ns in ``make timing`` (1.39 ns before placement). The lookup then works
from registered entries for a whole clock. Every branch is read at the same
edge and nothing after the read register sees the latches, so a swap cannot
fall between two reads of one pair.

Every latch is an ``hmp_latch``, which with ``HMP_IHP_CELLS`` is
``sg13g2_dlhrq_1`` (27.2 µm² against 30.8 µm² for the plain latch). Its
reset pin takes one of the unit's reset leaves, so the banks clear while the
unit is in reset. A tied-off reset pin would cost a tie cell per latch after
placement.
The latch gates are closed in reset, so the clear never meets a write or a
copy. The copy gate also stays closed in the first cycle after reset, so the
constraints time the reset release of every latch against the second closing
edge of its gate. Timed against the first, the shadow latches missed recovery
by 2.26 ns in ``make timing``, at the end of the buffer chain from the one
reset register that then drove the 14,336 reset pins of the default build.
The index registers of a window position drive every read port of that
position, because the selects are buffered after placement.

The unit's reset leaves (``u_reset_leaves``) are one for the control state
(window, write tracking, swap and the pair control), one for the datapath
registers that keep a reset (histories, gain and output registers) and
``ceil(2 LUT_ENTRIES 28 / 800)`` for the latches of each branch. The
shadow and active latches of one entry share a leaf, so a leaf drives 448
latches at 16 entries, about 600 at 32 and about 700 at 64 (26 leaves in the
default build). The sample delay and the data registers from the read
register to the gain product carry no reset, because each is written before
a valid pair reads it.

In ``make unit-area UNIT=u_dpd_act`` the unit was 1.312 mm² before the read
register, the gain stage and the reset leaves were added: latches 0.390,
flops 0.193 (3,949), multiplexers 0.008 and other logic 0.720, with 24
multipliers in the complex products and four in the output gain. Those
additions hold 1,162 flops in the default build (896 of them in the read
register), about 0.057 mm², which has not been measured. The same
measurement of the design with 16-bit entries gave 2.073 mm².

Guard
-----

The guard measures the power of each pair six clocks ahead of its gain stage,
so a trip decided on a pair changes the gain from the next pair on. The four
squares of a pair are taken from the first stage register and registered one
per component. The sample powers, the pair power and the peak comparisons
follow in the next clock, so no clock holds a square and a further add (the
sum of the two squares in the square stage failed by 0.95 ns after
placement). Each square
is taken of the ones' complement of a negative component with ``2c + 1`` added
as a row, as in the index unit, so no negation carry chain precedes the
squares. The window sum is split into a 32-bit and a 20-bit part with a
registered carry, so no adder is wider than 48 bits. At the end of a window
the whole sum is shifted right by the window size and compared with the limit
in the clock that adds the high part, so neither a scaled threshold nor a copy
of the sum is registered.

A RELEASE marks the pairs that are already between the guard input and the
gain stage. They keep ramping down, and the last of them sets the gain of the
first new pair one step above its own, so the ramp turns without a step.
``pa_mute`` is set only while tripped. GUARD_STATUS.RAMPING and UNITY are
registered from the next gain and trip state, so they read exactly as if
decoded from the current ones while the register file reads a register
instead of the gain comparisons (that read path failed by 0.75 ns after
placement). The gain is split at bit 8, and each
component is registered as two partial products: the sample times the upper 7
gain bits with the rounding constant 2^5 added (22 bits), and the sample times
the lower 8 gain bits shifted right by 8 (16 bits). The dropped low bits never
carry into the rounded sample. The output register adds the two parts in one
22-bit adder, shifts the sum right by 6 and clamps, because the whole product
did not fit one clock after placement (``make timing``). The partial product
registers replace the one that held the rounded sample, so the guard latency is
unchanged. Because the gain never exceeds unity, the 22-bit sum cannot
overflow, the rounded product lies within the magnitude of the input, and only
-32768 needs the symmetric clamp. The result equals ``floor((z g + 2^13) /
2^14)`` for every 16-bit sample and every gain from 0 to 16384.

The guard has three reset leaves: one for the stream, the measurement, the
trip state, the gain, the output and the event counters (about 340 loads),
one for the histogram control and bins 0 to 15, and one for bins 16 to 31
(about 450 and 384 loads). The stage data, the squares and the partial
products carry no reset, because nothing reads them before the valid that
follows them. The DAC port and ``pa_mute`` are gated by the stream leaf, so
they hold their reset values in every cycle of the unit's reset.

The histogram has 32 bins of 24 bits and counts both lanes of a pair in one
clock. Its source multiplexer and the component magnitudes take one clock, the
squares and their sum the next, and the shift and clamp to a bin the third, so
the bins count three clocks after the source. The bins have no enable: a clock
without a counted pair adds zero. A bin saturates by limiting its increment
when its upper 23 bits are all ones, which the counters share.

The adder result bits of the elaborated unit (5,889) are accounted for in the
table below. The squares dominate the count, but each one is merged by
synthesis into one carry-save tree, which costs about 6,800 µm² of logic for a
16-bit operand against about 11,400 µm² for a general 16 by 16 product.
Counters and sums are as wide as the value they must hold: the event counters
and the bins as wide as their registers, the window position for 2^19 pairs,
and the window sum for 2^20 samples of the largest power. The per-window peak
count can reach 2^20 and is not narrowed to the 17 bits that the comparison
with GUARD_PEAK_COUNT needs, because holding it at saturation would take an
enable on every bit, which costs more than the four flops it saves.

==========================================  =====  =========================
adders                                      bits   width
==========================================  =====  =========================
rows of the eight squares                   4,096  8 x 16 rows of 32 bits
correction rows of negative components      128    4 x 32
sample and pair powers, peak count          134    2 x 32, 2 x 33, 4
gain partial products, rounding and sum     176    8 x 22
ramp down and up                            31     15, 16
window position, sums, carry, peak count    95     19, 33, 20, 2, 21
last position of the window                 37     from WINDOW_LOG2
histogram magnitudes and powers             128    4 x 16, 2 x 32
histogram bins and their increments         832    32 x 24, 32 x 2
histogram length, stamp and pair counts     102    24, 32, 10, 8, 28
trip, saturation and clip counters          130    4 x 32, 2
total                                       5,889
==========================================  =====  =========================

Observation and sequencer
-------------------------

``hmp_obs`` holds the capture RAMs, the observation front end and the
adaptation sequencer (``hmp_adapt_seq``). The capture is controlled at port
timing: a span counter runs from the first reference pair, the reference pair
of a cycle is registered beside its RAM and written in the next cycle, and the
observation pair enters a three-stage pipeline. The first stage registers the
raw pair, the second subtracts the rounded DC estimate and saturates, and the
third registers the RAM write beside the macro and forms ``I^2 + Q^2`` of both lanes from folded squares of the
13-bit magnitudes. The fourth stage adds both powers into a sum of
``27 + log2(CAPTURE_LEN)`` bits (39 at the default length) and keeps the peak.
The saturation count has ``log2(CAPTURE_LEN) + 1`` bits, enough for a capture
in which every sample saturates. The statistics run on gated clocks, so they
hold from the end of a capture to the start of the next without an enable
multiplexer per flop. The sum is shifted by the capture length when read, so
CAPTURE_POWER needs no register of its own. The
capture ends four cycles after its last observation pair, when the sum is
complete, and the verdict is registered with the end event.

The DC estimate is updated from the registered raw pair, once per pair with
the pair sum, so the loop holds one subtract, one shift and one add per clock.
It runs on a clock gated by the update condition, which is open also in reset
and while OBS_CTRL.DC_ENABLE is low. Without the last term a disable in a gap
of ``obs_valid`` would leave the old estimate in place until the next pair,
and the next capture would start from it. The ``dc restart`` case of the
``hmp_obs`` unit testbench covers this.

OBS_CTRL.DC_SHIFT resets to 16, an average over about 65,536 pairs. At 12
(about 4,096 pairs) the estimate also follows the transmit signal's own
content near DC, and the estimate frozen for a capture missed the bench's
offset by 13 to 64 LSB, about 30 to 35 dB below the capture rms. The fit
takes that residual as part of the observation, and the adapted ACLR ended
up to 3.2 dB from the double-precision model depending on where the
captures fell (tests ``adapt_capture_offset`` and
``adapt_one_carrier_seed112``). At 16 the miss is 1.6 to 10.7 LSB, the
largest on the first capture after reset, before the slower estimate has
settled.

A discarded capture, an abort and a guard trip flush the take flags of the
pipeline in the cycle they are seen, so no sample of a dead capture reaches
the statistics of the next one.

The RAM ports are multiplexed by phase: the capture in CAPTURE, the
alignment in ALIGN, the accumulation in ACCUM and the capture window in IDLE,
SOLVE, BUILD and SWAP. Each macro has its own source register (``hmp_keep_reg``),
decoded from the sequencer's next phase, so it changes on the same clock as
``cfg.phase``. The capture writes (enable, address and data) are registered
beside the macros as well, so the macro pins see registers and the source
multiplexer only, and no phase decode reaches them. A capture write therefore
reaches its RAM one clock after it is decided. A write that would land after
its capture phase has ended, by an abort, a discard or a reject, is dropped,
because that capture is void. Both macro outputs are registered once and
broadcast to every port, so read data follows a read by two cycles for every
owner. The
window issues one read, answers two cycles later with the selected half word
and refuses a write or a request outside its phases in the next cycle.

The sequencer is one state machine (idle, init, wait, capture, unit phase,
swap, abort) with a separate phase register for ADAPT_STATUS.PHASE. Its next
value is also an output, from which the RAM source registers are decoded. A command that arrives while ``hmp_gram`` still sets the
coefficient vectors after reset waits in init with the phase idle, because
``hmp_gram`` writes the vectors only in the idle phase. Start, abort and grant are registered outputs.
In a unit phase an abort or a guard trip raises the unit's abort, and the state then waits
only for the acknowledge, so an answer that crosses the abort is ignored. A
unit that answers in the cycle the abort rises is idle and acknowledges in the
next cycle. In capture the sequencer returns to wait when the wait conditions fail
only before the capture's first pair. It keeps its own flag of that pair, because
the engine's running flag is low again in the four drain cycles before the end
event. After the build's done the build phase still runs until
``swapped``, and an abort or trip before the grant aborts it. After the grant
an abort is only remembered. One phase counter and one iteration counter count
every cycle of an iteration into exactly one of the six phase slots (BUILD and
SWAP share one), so CYCLES_ITER is the sum of the six when the iteration had no
restart. The end of a phase and the acceptance are registered first, one-hot
by slot, and the count register is written in the next cycle from the
counter, which has counted on. The phase answers of the units then reach
seven flops instead of the enables of the 224 count flops. The count
registers run on gated clocks (open in reset), which replaces an enable
multiplexer per flop. The guard's unity status, a compare on the guard gain,
is registered in the sequencer before it reaches the settle counter and the
state, so the wait sees it one cycle late.

The unit's resets come from ``u_reset_leaves``, one leaf for the capture,
statistics and window logic and one for the sequencer, so the unit leaves
reset one cycle after its ``rst_n`` rises. Every register that had a reset
keeps it, because each is control state or a statistic that can be read at any
time.

Alignment
---------

``hmp_align`` works on the two single-port capture RAMs in place and does its
arithmetic on the shared array of ``hmp_gram``. The top module holds the pass
control, the RAM requests, the array issues and the write-back of filtered and
scaled pairs. Three submodules hold the rest:

====================  ========================================================
module                contents
====================  ========================================================
``hmp_align_search``  envelope window, reference envelopes, correlation peak
                      tracker and the integer delay
``hmp_align_fit``     adder shared by the fit, the Horner steps and the gain
                      sums, the restoring divider (``hmp_align_divider``, one
                      quotient bit per clock), the fraction, range and gain
                      results
``hmp_align_farrow``  Farrow taps, the five-sample filter window, the filter
                      geometry and the lane operands of the filter pass
====================  ========================================================

The constant Farrow table is ``hmp_align_farrow_pkg``. The array operands and
the RAM ports are registered, so an issue or a read leaves the unit one clock
after it is decided. The ``b`` and ``c`` operand registers are 16 and 14 bits
wide, which holds every value the unit issues, and are sign-extended onto the
18-bit array port. The alignment runs as a fixed schedule of passes:

=======  ==================================================  ===============
pass     work                                                cycles (4,096)
=======  ==================================================  ===============
search   17 passes of 8 lags, one word of each RAM a clock   17 x 2,007
fit      parabolic vertex, one 17-step division              about 26
taps     three Horner steps of all 8 taps                    45
filter   Farrow filter, observation read and written         about 4,120
sums     gain sums, both RAMs read                           about 2,060
gain     two 17-step divisions                               about 45
apply    gain, observation read and written                  about 4,110
total                                                        44,486
=======  ==================================================  ===============

The total is the same for every capture of a length. ``make unit-align``
measures 44,486 cycles at 4,096 samples and 10,694 cycles for 1,024 samples.

The divider holds its partial remainder already shifted for the next step, and
a dividend load stores the dividend unshifted, so the first step compares
without a shift and no first-step flag sits in front of the 49-bit subtractor.
A division must start with or after its dividend load, as every fit and gain
step does.

The shared adder takes its operation from a register that is decoded from the
pass step one clock ahead, so the step counter drives only that register and
not the 48-bit operand multiplexers. Every result of the adder therefore
appears two clocks after its step, and the fit, the Horner rounds and the gain
loads are placed one step later than the operands alone would need. The
search window, the peak tracker, the taps and the filter window hold on
clocks gated by their own update condition instead of enable multiplexers.

Search. Each pass streams the reference pairs 32 to N/2-33 and, four words
ahead, the observation words that the eight lags need. A pair of observation
envelopes enters a ten-envelope window per clock, so every lane of the array
gets the two reference envelopes of the pair as ``a`` and two adjacent window
positions as ``b`` and ``c`` and accumulates two lags with ``MAC_CORR``. After
the last issue of a pass the array holds its accumulators, and the eight
values are scanned one per clock in lag order directly from the array outputs.
The tracker keeps the best value, its lag, the values on either side and the
previous value. Lags above +64 in the last pass are ignored.

Filter. Output *x* of the pass is computed by lane ``x mod 4`` over four
clocks, one tap pair per clock, with ``MAC_CORR`` taking the taps as ``a``
and the I and Q samples as ``b`` and ``c``. The lanes start one clock apart,
so every clock finishes one output and the five-sample window moves by one
sample, which is exactly one word read every other clock and one word written
in between. The integer shift and the filter both move samples between words,
so the pass runs upward through the RAM for a non-negative base and downward
for a negative one. In either direction a word is read more than ten clocks
before the output that overwrites it is written, and no word is read after it
has been written. For the downward pass the taps are stored in reverse order
and the two halves of each word are taken high first. A pair whose second
sample is ready in a read clock waits one clock in the port's data register,
because no other pair completes in the next clock.

Sums and apply. The sums pass reads both RAMs and issues ``MAC_MUL_CONJ``
with ``v conj(f)`` in lanes 0 and 1 and ``f conj(f)`` in lanes 2 and 3. The
lane pairs are added in the unit's own adder before the divisions. The apply
pass reads one word every other clock, multiplies both samples by the gain in
lanes 0 and 1 and writes the rounded pair back in the clock between reads.

The filter and apply passes share two rounding units, one per lane of the
pair. Each takes the accumulator already shifted to one bit above its rounding
point, adds the rounding bit on 18 bits and saturates from a check that the
bits above are a sign extension, so no 48-bit adder or comparator is needed.

Abort. An abort clears the RAM and array requests and every pending write on
the clock it is seen and answers in the next clock, so no RAM or array access
follows the acknowledge.

Reset. The unit's resets come from ``u_reset_leaves``, one leaf each for the
pass control, the search, the fit with its divider and the Farrow taps, so the
unit leaves reset one cycle after its ``rst_n`` rises. The output positions of
the filter and apply passes (the pending word, the apply word and the output
sample) carry no reset, because the taps and gain steps set them before their
passes read them.

Accumulation and the arithmetic array
-------------------------------------

``hmp_gram`` holds the one arithmetic array of the adaptation path
(``hmp_adapt_mac``), the Gram RAM and the Gram accumulation. The array has four
complex lanes. Each lane forms the four real products of a complex product of
20-bit operands and accumulates the real and imaginary sums in two 48-bit
accumulators, in four stages (MAC_LATENCY):

==========  =====================================================================
stage       contents
==========  =====================================================================
operand     the radix-4 Booth digits of the halves of ``a``, 20-bit ``b`` and
            ``x`` with the ``MAC_CORR`` selection in front of them, and the
            lane's negate flags
product     two partial products of each real product, 30 bits each
sum         one 41-bit sum per component of its four partial products, the
            negation carries and the rounding constant
accumulate  48-bit accumulators, each adding its sum shifted right by the
            lane's term shift, with the clear selected after the adders
==========  =====================================================================

A product ``a b`` is registered as ``b a_h`` and ``b a_l``, where ``a_h`` is
the signed upper ten bits of ``a`` and ``a_l`` its unsigned lower ten bits,
and the sum stage adds ``2^10 b a_h + b a_l``. The halves are recoded into
Booth digits (five for ``a_h``, six for ``a_l``) in front of the operand
registers, and a partial product sums its digit rows of ``b`` or ``x``, each
row the operand, twice the operand or zero, inverted with a carry for a
negative digit. The product stage thus starts from the digit selects, and
the recoding takes its time in the operand stage. The products with ``b`` and
the products with ``x`` read their own registered copy of the digits
(``hmp_keep_reg``), so each copy drives two partial products. No stage holds
a 20 by 20 product, because a product of that size between two registers does
not fit the clock after placement. The product that a component subtracts (``MAC_MUL`` and
``MAC_MUL_CONJ``) is registered with its partial products inverted, and the
two carries that complete the negation enter the sum, so the sum stage holds
one multi-operand adder. Every lane takes its own registered copy of the
negate flags (``hmp_keep_reg``), because one flag register that drove the
sums of all four lanes missed the clock by 3.00 ns after placement. A clear
loads the shifted sum in place of the accumulator adders' result, because a
select in front of the adders missed the clock after placement. The
accumulators hold between issues on a clock gated by the issue, so they need
no enable multiplexer. The operands come from the unit whose phase runs
(``cfg.phase``). Each lane selects them by its own one-hot copy of the owner
(``hmp_keep_reg``), and the operation by one more, registered from the phase,
because a select decoded from the sequencer's phase register and spread over
every lane missed the clock after placement. The select is therefore a cycle
behind the phase, and no client may issue in the first cycle of its phase.
None does: alignment, solve and LUT build issue two or more cycles after their
start, and the unit's own issues follow its capture reads. The checkers assert
that every issue finds the previous cycle in the issuer's phase. The enable
is selected by the phase itself, so an issue outside the owner's phase is
dropped. A client's ``c`` operand enters only with its own ``MAC_CORR``, the one
operation that reads it. The owner code travels with the issue, so ``acc_valid`` reaches only
the client that issued even when the phase changes while results are in
flight. The accumulators are shared by all clients.

The client ports (``hmp_mac_if`` at its default widths) keep 18-bit operands,
and only the bus inside ``hmp_gram`` is built at the 20-bit array operands. A
client operand is sign-extended into the array.

=============  ========  ============  ============================================
bus            operands  accumulators  users
=============  ========  ============  ============================================
client ports   18 bits   48 bits       ``hmp_align``, ``hmp_solve``, ``hmp_lutgen``
array bus      20 bits   48 bits       ``hmp_adapt_mac`` and the Gram lanes
=============  ========  ============  ============================================

Every issue gives each lane a word exponent *e* and a term shift *s*
(``word_exponent`` and ``term_shift`` of ``hmp_adapt_mac``). The lane's sum
is rounded half up by *s* bits to give its term, and the accumulator holds the
sum of the terms plus ``2^(e - 1)``, half an LSB of the word, so bits *e* and
up of it are the word rounded half up by *e*. The sum stage adds the rounding
constant ``2^(s - 1)``, and on a clear also the bias placed above the shift as
``2^(e - 1 + s)``, into its multi-operand sum. The accumulate stage shifts the
sum right by one of five shifts, selected one-hot from a register of the sum
stage, before its adders. Neither rounding needs an adder of its own, and the
write-out takes bits *e* and up of the accumulator, sign-extended, with no
adder between the accumulators and the RAM. The clients issue with both at
zero and see the plain 48-bit sums of their products.

A Gram lane has ``e = min(4, h_kp + h_kq)`` and ``s = 4 - e``, and a
cross-vector lane ``e = 2`` and ``s = 0`` with the reference entering the
array unscaled, as the interface specification gives the words. The exponent
and shift therefore never add up to more than 4, so the rounding constant fits
five bits. The prescale block registers the headroom ``h_k`` of every power
beside ``E_k`` and ``t_k``, from the same ``19 + c_k - B_k``. The scheduler
keeps the powers of each lane's row and column slots with the lane pattern of
the pass, because the slot sources of the next pass are loaded one clock
ahead of the lanes and can change in the clock before the last row of a pass
issues. ``hmp_gram`` keeps the exponents of the lanes once more at the last
row of a pass for its write-out, because the lanes can take the next pass
before its words are written. The components of the scaled basis are bounded
by their headroom, so every running sum stays inside the signed 48-bit range,
and the array checker asserts that no accumulator add overflows and that
every issue's exponent lies in 0 to 4.

The accumulation streams the aligned range one sample a clock through
``hmp_gram_basis``:

===================  ======  ====================================================
step                 cycle   contents
===================  ======  ====================================================
early read           0       observation word, every other clock
magnitude            3-13    ``hmp_magnitude`` on the early sample
normalization        14      ``u = r 2^(19 - L)``
powers               15-20   ``rho_2``, ``rho_3``, ``rho_4``, a product and its
                             rounding in two stages each
late read            15      the same word again, for ``y'``, one clock in a delay
windows              20      ``y'`` of M samples, the powers of the row sample
slot operands        21      window sample of each pair, power of each slot
slot products        22      Booth rows of ``y' rho_k`` with ``2^(t_k - 1)`` in
                             carry-save form, their lower 20 bits added, and
                             the shift ``t_k`` of each slot
basis                23      upper bits added, shift by ``t_k``, saturation
reference read       20      ``v`` for the cross-vector lanes
issue                23      array operands, result visible at 27
===================  ======  ====================================================

Each power takes a product stage and a rounding stage, so no stage of the basis
holds more than one product of about 20 by 20 bits or a short add. The powers
are 19-bit unsigned numbers, and only the 20 bits of a power product from its
rounding bit upwards are registered, because the bits below cannot reach the
rounded power.

The early and late reads of a word fall on clocks of opposite parity, so one
single-port RAM serves both and no sample is carried through the magnitude
pipeline. Each of the four slots picks a branch and an order, that is a window
sample for ``y'``, a power and a sample depth for ``rho``, and the shift of the
power. Slots 0 and 1 always take the same branch, and so do slots 2 and 3, so
each pair selects one window sample. The even slot of a pair multiplies the
registered sample and the odd slot a kept copy of it (``hmp_keep_reg``), loaded
from the same next value on the same edge. The sample registers are 17 bits
wide, which holds ``y'`` and the ``R + 1`` of the prescale cycles, so a slot
product is 17 by 19 bits (``y'`` by the unsigned power) and the 20-bit
width of the basis appears only after the rounding. A slot delays only its own
power. The power of the row sample enters the slot's delay line at the depth
of its sample, and the end of the line is the registered operand of the real
product. The imaginary product reads a kept copy of that register. Every
operand register thus drives one product and can be placed beside it, because
a power register that drove both products of its slot missed the clock by
1.07 ns after placement at the max build sizes (``make timing``). The Gram
checker asserts that every copy equals its original. No multiplexer sits
between a register and a slot product, because a window multiplexer and an
18 by 18 product did not fit one clock after placement.

No stage holds a whole slot product with its final adder, because a 17 by 20
product between two registers missed the clock by 1.870 ns after placement
(``make timing``). The product stage recodes the power into ten radix-4 Booth
digits, and ``hmp_dpd_csa`` compresses the ten rows of the sample (the sample,
twice the sample or zero, inverted for a negative digit) to a 37-bit sum and
carry. Every row has its sign bit inverted and one constant term completes all
the sign extensions, so no sign bit spreads over the columns above its row.
The rounding constant ``2^(t_k - 1)``, none for ``t_k = 0``, fills free bits
of the first and the last row, and these two rows enter the tree last, because
the constant is decoded from the slot's power in the same clock. The product
stage adds the lower 20 bits of the sum and the carry and registers the carry
out with the upper bits of both. The basis stage adds the upper bits, shifts
the sum right by ``t_k`` and saturates, with no increment after the shift.

The slot sources of a pass are loaded at stage 19, one clock ahead of the
lanes, so that the power of the pass's first sample already enters with them.
The lanes then take ``conj`` of a row slot times a column slot or the
reference, with ``MAC_MUL_CONJ``. The worst path of ``make unit-timing
UNIT=u_gram`` (slow corner, before placement) has 3.83 ns of slack, into the
accumulators.

A pass computes exactly four entries over the valid rows and writes them to
the Gram RAM once. Two kinds of pass cover the triangle:

* for each pair of branches (2g, 2g + 1), seven passes hold the ten upper
  entries of each diagonal block and the eight cross-vector entries of the
  two branches, the slots holding the four orders of one branch or orders 2
  and 3 of both,
* for each pair of branches ``A < B``, four passes hold the 2 by 2 sub-blocks
  of orders ``(2i, 2i + 1)`` of A against ``(2j, 2j + 1)`` of B.

That is ``7 M + 4 M (2 M - 1)`` passes, 140 for the default build and 38 for
M = 2, and no lane is idle. A pass streams the words of the aligned range and
one idle word, padded to eleven words for a short range. Rows issue from
sample ``n_first + M``, the first row clears the accumulators, and the four lanes
are written out in the four clocks after the last row's result appears,
before the next pass's first result at least M + 3 clocks later. The
scheduler keeps the pass of the last row and forms the Gram word of one lane
a clock, one clock ahead of its write, from a constant table of the row
starts ``p N - p (p - 1) / 2 - p``, so no address is a product of signals.
Because the window only ever holds samples of the current pass once rows
issue, passes follow each other without draining the pipeline.

The unit's resets come from ``u_reset_leaves``, one leaf for the phase
control, prescales and windows, one for the scheduler and one for the array
and the basis, so the unit leaves reset one cycle after its ``rst_n`` rises.
Every register that had a reset keeps it, because each is control state or,
like the prescales and the peak, can be read at any time.

Before the passes, one pass streams the range through the magnitude alone to
find ``R``. For ten clocks ``R`` is then forced into the normalization and
``R + 1`` into the slot samples. The real products of these samples take no
rounding constant, so the sums of the slots give ``(R + 1) rho_k(R)`` and
with them ``E_k``, ``t_k`` and ``h_k``. For a peak
above zero ``rho_k`` is at least ``2^(19 - k)``, so a slot product is zero or
lies between 2^16 and 2^35, and its leading one is searched in bits 16 to 34
only.
A shift ``t_k`` above 36 is held at 36, the width of a slot product, which
rounds every product to zero as the larger shift would and keeps the rounding
constant inside the sum. With no valid row the
accumulation writes zero to words 0 to 559 instead.

=============================  =========  ===============
build                          cycles     over the minimum
=============================  =========  ===============
M = 4, 4,096 samples           577,885    0.9 %
M = 2, 1,024 samples           40,081     3.2 %
=============================  =========  ===============

The minimum is the number of entries times the valid rows over four, 572,880
cycles for the default build at 4,092 rows. The cycle counts are measured by
the unit testbench over the whole capture.

=====================  ===========  ==================================
multipliers            count        size
=====================  ===========  ==================================
array                  32           20 by 10, two for each of 16
                                    products
slot products          8            17 by 19 (``y'`` by ``rho``), ten
                                    Booth rows each
power chain            3            19 by 19
magnitude              2            16 by 16 squares
total                  45
=====================  ===========  ==================================

The coefficient vectors live in Gram RAM words 560 to 655. After reset the
unit writes their reset values, one word a clock for 96 clocks, with
``vec_init`` high. Window accesses take the RAM first, a read of a vector word
not yet written returns its reset value, and a coefficient write gets an error
in that time. The windows are served only in IDLE, a read in three clocks and
a write in two. A read enables the RAM in its first clock whether it is
refused or not, because a refused read shows no data. An accepted write is
made in the second clock from the registered word, slice and data, so no RAM
input waits for the decision to refuse an access.

An abort clears the sample stream and its flag pipeline in the clock it is
seen and answers in the next clock, so no capture read, array issue or Gram
write follows the acknowledge.

Solve
-----

``hmp_solve`` works in block floating point on the Gram words in place. Each
basis *p* gets the exponent ``t_p = ceil((L + 1) / 2)`` from the leading one
*L* of its diagonal, so the scaled matrix ``A = G 2^-(t_p + t_q)`` has its
diagonal in [1/4, 1) and every entry below one. The cross vector gets one
common exponent that brings every scaled entry below one. Matrix values are
held as 33-bit Q3.30 numbers, vectors as 48-bit numbers with 30 fractional
bits, both sign-extended into the 48-bit fields of a word.

The factorization is a Crout ``L D L^H`` without square root. Row *j* is kept
as ``Vs_jq = V_jq 2^e_j``, where ``V_jq`` is the unnormalized row and the row
exponent ``e_j = ceil((61 - P) / 2)`` comes from the leading one *P* of the
pivot, which has 60 fractional bits. The scaled pivot ``D'_j = d_j 2^(2 e_j)``
then lies in [1, 4), and the diagonal word holds ``D'_j`` and its reciprocal.
Every value that feeds a product stays below two in magnitude, whatever the
pivot.

=========  ==================================================================  ==============
pass       work                                                                products
=========  ==================================================================  ==============
scan       diagonal and cross exponents                                        none
scale      ``A``, loaded diagonal in I and plain diagonal in Q, cross vector   one per word
column     ``m_k = -conj(Vs_kj) / D'_k`` into words 656 to 687                 *j*
pivot      ``d_j = A_jj + sum m_k Vs_kj``, PIVOT test, ``e_j``, reciprocal     *j* + 1
row        ``Vs_jq = (A_jq + sum m_k Vs_kq) 2^e_j``                            (*j* + 1) per *q*
forward    ``zeta_j``, then ``psi_j = zeta_j / D'_j`` (words 688 to 719)       *j* + 2
back       solution ``y_j`` (words 720 to 751, temporary word 752)             N - *j* + 1
output     ``c_ls`` with the exponents and prescales undone                    one per entry
update     ``c_new``, exact, from three products                               three per entry
=========  ==================================================================  ==============

Entry (*p*, *q*) with *p* <= *q* lies in word ``b_p + q - p``, where the
word of the diagonal entry ``b_p`` steps by ``b_(p+1) = b_p + N - p``. The
sequencer keeps ``b`` for its row, column and inner indices beside the
indices and steps it with them, so no address is formed by a product.

The unit is split into four modules. ``hmp_solve`` holds the sequencer, its
loop indices and the phase handshake. ``hmp_solve_issue`` forms the product
of each slot and drives the Gram RAM port. ``hmp_solve_exponent`` keeps the
basis and cross exponents, the block lengths of the vectors and the pivot
test. ``hmp_solve_path`` holds the operand, combine and result stages, and
``hmp_recip`` the reciprocal. Registers that are loaded at a known event and
then held run on gated clocks instead of enable multiplexers: LAMBDA,
PIVOT_LOG2, MU and the prescales from the start of the phase, each basis
exponent from its diagonal scan, the pivot before and after normalization,
its plain diagonal and operand *a* of each product.

The unit's reset passes ``u_reset_leaves``, four registered copies of
``rst_n``. The sequencer and ``hmp_solve_issue`` share one, and
``hmp_solve_path``, ``hmp_solve_exponent`` and ``hmp_recip`` have one each, so
the unit leaves reset one cycle after its ``rst_n`` rises. Only control state
is reset. The fields that travel with a product behind its valid bit (issue
slot, operand and array tags), the registered pivot test and the block lengths
of the vectors, which every start sets, have no reset.

The row exponent ``e_j`` is written to word 832 + *j* after the pivot test and
read back into the exponent register ahead of each forward and solution pass,
five clocks a pass, so the 32 row exponents need no flops of their own.

The output and update passes run twice. The first writes ``c_ls`` and
``c_new`` into the staging words 768 to 831 and records whether any
component fell outside the 32-bit coefficient field. If one did, the solve
rejects with COEF_RANGE and the coefficient vectors are untouched. Otherwise
the two passes run again into words 592 to 655, which costs about 300 clocks.

One complex product with 33-bit operands is issued to the arithmetic array
every other clock, because each needs two reads of the single-port Gram RAM.
Lane *l* multiplies piece *l* of the operands (high by high, high by low, low
by high and low by low, the low pieces unsigned), so the lanes accumulate a
whole dot product exactly and ``hmp_solve_path`` combines them once per group
into an 80-bit value in two stages. A shifter then rounds and saturates the
result into its word, and flags a coefficient that does not fit its 32-bit
field for the COEF_RANGE check. The shift direction and amount are formed in
the second combine stage, so the shifter sees only registers. A left shift
overflows when any bit that it moves into the sign position differs from the
sign, which a mask of the top bits shows without shifting the value back. The
range is decided from the high bits of the shifted value and the carry that
the rounding bias would take out of its low bits, so the flag does not wait
for the rounding add. The saturated value and the flag are registered before
the length of the value is taken for the block exponents and before the flag
reaches the reject. Vector operands take a window of 33 bits at the block
exponent of the vector, tracked from the lengths of the values written. A
group ends with an injected product by one, which adds the matrix or vector
term of the recurrence, so no separate adder is needed. Passes that depend on
the previous one wait until no group is in flight.

A pivot is normalized by the same shifter. It enters the first combine stage
in place of the lane sums, which is free because the solve asks for it only
when no group is in flight, and its result comes back four clocks later.

The PIVOT test and the row exponent are registered from the held pivot,
because the threshold shift and the 80-bit compare could not also drive the
sequencer and the Gram port in the check clock after placement (``make
timing``). The pivot register is loaded at least one clock before the check,
since the drain waits for the group count, which falls in the clock after the
pivot arrives. The test therefore adds no clock to the solve, and an assertion
in the solve checker holds the pivot and its diagonal stable into the check.

The reciprocal unit ``hmp_recip`` seeds ``1 / D'`` from a 16-entry table and
runs three Newton steps on the solve's slice of the shared array, in 46
clocks per pivot. The array is free then, because the pivot is taken only when
no group is in flight. Each product of two 34-bit operands is issued once,
with its four 17-bit unsigned pieces (high by high, high by low, low by high
and low by low) on lanes 0 to 3, and the unit combines the lane results
``MAC_LATENCY`` clocks later. That keeps the six clocks per product of the
piece loop on its own multiplier that it replaced, and the products are exact,
so the result is unchanged. With the mantissa ``m`` of ``D'`` in
[1, 2), entry *i* (taken from the four fraction bits below the leading one)
is ``SEED[i] = round(32 / (1 + (i + 0.5) / 16))``, a 5-bit value with 5
fractional bits, from 31 down to 16. Its relative error is at most 0.039,
below 2^-4.6, and each Newton step squares the error, so three steps reach
2^-37, beyond the truncation of the 32-bit steps. The result stays within one
LSB of ``1 / D'`` at 30 fractional bits, as with the 64-entry 10-bit table it
replaced, while a table of eight entries leaves 2^-32 after three steps and
misses that by a fraction of an LSB.

The schedule does not depend on the data. A product takes two clocks, a
result write takes the Gram port for one clock and holds the issue, and a pass
that writes drains for ``RAM_READ_LATENCY + MAC_LATENCY + 8`` clocks (14)
after its last product, a pivot pass for 11. Each pivot adds 55 clocks for the
test, the normalization, the 46 clocks of the reciprocal and the diagonal
write, and each forward and solution pass five clocks for the row exponent.
Counting every write as a lost issue slot gives the bound ``T_solve`` of the
interface specification (Accumulation and solve), 23,694 clocks in the default
build. The default build solves in 23,563 clocks (solve unit testbench)
against the budget of 40,000.
An abort clears every pipeline flag in the clock it is seen and answers in
the next clock.

The table gives the area of the unit from ``make unit-area UNIT=u_solve``
(typical corner) at each step of the last audit and after each later change.

==========================================  =========  =======  =========  =======
design                                      total      flops    muxes      logic
                                            (mm²)      (mm²)    (mm²)      (mm²)
==========================================  =========  =======  =========  =======
before the audit                            0.273      0.096    0.023      0.154
result register, shifter from registers     0.263      0.102    0.032      0.130
stepped addresses, split into modules       0.261      0.104    0.030      0.126
narrower array tags, gated holds            0.252      0.103    0.026      0.123
registered pivot test                       0.253      0.103    0.026      0.123
reset leaves, data registers without reset  0.251      0.105    0.026      0.121
reciprocal on the shared array              0.235      0.102    0.026      0.108
==========================================  =========  =======  =========  =======

At 0.235 mm² the unit is above its line of 0.18 mm², which is a ``make
synth`` figure, and ``make synth`` has not been run on it. The operand,
combine and result registers of ``hmp_solve_path`` are the largest part
left.

LUT build
---------

``hmp_lutgen`` runs Horner's rule through a loop of eight clocks around lanes 0
and 1 of the array, one step a clock, so a step's result is the operand of the
same slot's next step. The build runs point by point, and each slot of the loop
holds one branch of one grid point, with eight branches a point for M = 3 and 4
(two slots idle at M = 3) and two points of four branches for M = 2. A group of
points takes five rounds of the loop. Every step starts from zero, so the first
step of a branch gives ``c_{b,3}`` and every step reads exactly one
coefficient. A cross-term branch takes its five steps in rounds 0 to 4 and a
diagonal branch its four in rounds 1 to 4, so every entry of a point leaves the
loop in round 4, one a clock and branch by branch.

The coefficient of a step is read from the Gram RAM one clock after the step
issues and reaches the sum stage through one register, so no coefficient is
held in the unit. The same register holds the ``c_new`` word that the copy
writes into ``c_cur``. The gain sum of a point is a running total over its
consecutive entries, restarted at branch 0, and needs no enable. After the last branch
the total ``s`` goes to lane 2 of the array, which forms ``s conj(s)`` four
clocks later, and the unit compares ``16 |s|^2`` with the square of
GAIN_BOUND. That square is formed once in the setup cycle on lanes 2 and 3
from the 16-bit low piece and the 2-bit high piece of GAIN_BOUND (the low
piece squared, the cross product and the high piece squared) and added once
into a register.

In a run the point fed to the array is clamped to the hold point
``H = R + ((R K) >> 3)``, where ``R`` is the peak magnitude that ``hmp_gram``
found for its prescales and holds in ``cfg.peak`` until the next accumulation,
and ``K`` is the package constant LUT_HOLD_MARGIN_EIGHTHS, so the margin is a
constant shift and add. ``H`` is registered because ``cfg.peak`` comes from
another unit, and the clamp then costs one comparator and no cycle. With the
four-stage array the loop holds its value for one clock after the Horner sum
to keep the loop at eight.

A build takes ``5 S L`` clocks in the loop, where ``S`` is 8 for M = 3 and 4
and 4 for M = 2, plus one setup clock, twelve drain clocks and the decision,
1,280 plus 15 in the default build. The drain is ``2 MAC_LATENCY + 4`` clocks,
the time from the last step to the gain check of the last point. This is longer than a schedule that
shares each coefficient across eight points (896 plus 23) and well within the
build budget, and it removes the per-point gain sums, the coefficient
registers and the two squarers. After the swap acknowledge the unit copies
``c_new`` into ``c_cur`` in four clocks per word.

=========================================  ==========  ==========
``make unit-area UNIT=u_lutgen``           before      after
=========================================  ==========  ==========
total (µm²)                                121,441     54,863
flops                                      1,373       744
=========================================  ==========  ==========

The unit's reset passes ``u_reset_leaves`` with two leaves, one for the
sequencer and the handshake and one for the step pipeline and the gain checks,
so the unit leaves reset one cycle after its ``rst_n`` rises. Of the step tags
only the valid and read flags are reset.

Register file
-------------

``hmp_regs`` takes the APB request into a register in the setup phase, on a
clock gated by ``psel`` while no transfer is open, and decodes it from that
register in the first access cycle. A four-state machine (idle, decode, held,
done) then either answers in the next cycle or raises one registered window
request and waits for the owner's acknowledge. The decode drives nothing
outside ``hmp_regs`` directly: the window requests come from the state
register, the action strobes (CLEAR_COUNTERS, MUTE, RELEASE, HIST_START,
ADAPT, BUILD, ABORT) are registered from the decode and are high in the
completing cycle, and ``pready``, ``pslverr``, ``prdata`` and ``irq`` come
from registers. The register writes themselves happen at the end of the
completing cycle, decoded again from the held request, so units see every
write and action in the same cycle relative to completion as with a
combinational decode. ``irq`` is registered from the next interrupt status,
so it follows IRQ_STATUS without a cycle of delay, and SAMPLE_COUNT reads the
next count for the same reason. The count one pair ahead is held in a
second register, so the predistorter's pair valid, which arrives from across
the chip, only selects between two registers for the read and for the count.
Written as an increment by the valid, synthesis shares the adder and the
valid runs through 31 bits of carry logic before the read data register.

The read data is not decoded in the first access cycle. Beside the request
register, the setup phase registers two one-hot selects from ``paddr``, one
of eight groups (``paddr[8:6]``, only for an aligned address below 0x200)
and one of sixteen words (``paddr[5:2]``). In the first access cycle every
readable register, the 32 histogram bins and the registers of
``hmp_regs_adapt`` are gated by the and of their group and word select and
ORed into the read data register, a flat and-or with no address comparator and
no error term in it. An unmapped or misaligned offset selects nothing, so a
refused read returns zero without gating, and the refusal logic only drives
``pslverr``.

The registered request, response and strobes add 102 flops. To pay for
them, the thirteen wide registers that only change on a write (carrier words
and gains, thresholds, G_out, ITER_COUNT and MU, the guard limits and
HIST_LEN) run on gated clocks instead of enable multiplexers. With
``make unit-area UNIT=u_regs`` the unit went from 70,312 µm² (667 flops,
32,676 µm²) with the combinational decode to 71,520 µm² (769 flops,
37,672 µm², 14 clock gates). The read selects and the count one pair ahead then
brought it to 74,614 µm² (827 flops, 40,514 µm²).

Every PSLVERR case but one is refused in the decode cycle before any request
is raised, so an error has no side effect. The exception is a coefficient
write during the vector reset, which the register file passes to the Gram unit
and the Gram unit refuses without writing. The commit state machine (idle, armed,
in flight) drives ``commit_start`` for one clock after the frame strobe edge
and ends the commit when the marker leaves the predistorter.

The register file is split into modules along the same lines.
``hmp_regs_apb`` holds the request register, the read selects, the state
machine, the window requests and the port registers. ``hmp_regs_commit`` holds
the commit state machine and the committed shadows, ``hmp_regs_guard`` the
guard and histogram settings with the MUTE, RELEASE and HIST_START strobes, and
``hmp_regs_status`` the sample counter, the stamps, the interrupt status and
enable, the underflow counters and the CLEAR_COUNTERS strobe. Every wide
register that holds between writes is one ``hmp_regs_field``, a register on
its own gated clock. ``hmp_regs`` keeps the register decode, the read
multiplexer, the refusals and the interrupt events, and connects the unit
interfaces. The split changes no register, wait state or cycle at a port,
and ``make unit-area UNIT=u_regs`` gives 74,596 µm² (828 flops) after it.

The register file has three reset leaves: one for ``hmp_regs_apb``, the
decode-level registers and ``hmp_regs_guard``, one for ``hmp_regs_commit`` and
``hmp_regs_status``, and one for ``hmp_regs_adapt``. ``pready``, ``prdata`` and
``irq`` are gated by their own sub-block's leaf, so they hold their reset
values in every cycle of the unit's reset. The guard status read takes the
registered RAMPING and UNITY flags of the guard, so the read path from the
guard is one register and the and-or of the read multiplexer.

The adaptation registers, the restart counter, CAPTURE_TS and the coefficient,
capture and Gram windows sit in ``hmp_regs_adapt``, which decodes the offsets
that ``hmp_regs`` does not map and returns its read data, refusals and window
answers to it. It registers the ``adapt_start``, ``build_start`` and
``abort`` pulses from the decode of a DPD_CTRL write, so they are high in its
completing cycle. The sequencer's busy flags are registered, so they are high
from the cycle after the write, before any further APB access can complete.

Word widths
-----------

The tap and amplitude widths of the CFR pulse generators, and the LUT entry
and interpolation fraction widths of the predistorter, were chosen from
sweeps of the bit-exact model. ``make width-sweep-cfr`` and
``make width-sweep-act`` run them (``dv/model/width_check.cpp``), measure
every point with ``dv/scripts/analyze.py`` and print the tables below. The
lists can be changed with ``WIDTH_TAPS``, ``WIDTH_AMPLITUDES``,
``WIDTH_ENTRIES`` and ``WIDTH_FRACTIONS``, and ``WIDTH_GRID=1`` sweeps every
pair instead of one width at a time. ``make width-sweep-cfr`` fails if the
specified widths miss the CFR target with its margin at any generator count
in ``WIDTH_CFR_BUILDS`` (4, 2 and 8, the NUM_CPG of the default and mid
builds, the min build and the max build).

CFR pulse generators
~~~~~~~~~~~~~~~~~~~~

The CFR sweep runs the model's carrier path, interpolator and both stages on
the stimulus of the tests ``one_carrier_cfr_target`` (one 18 MHz carrier at
-13 dBFS) and ``two_carrier_cfr_target`` (two 9 MHz carriers at ±6 MHz,
-16 dBFS each), 120,000 composite samples each, and on the one-carrier case
12 dB lower (``one_low``). The threshold is set for 8.0 dB. The amplitude is
rounded in absolute steps, so its error grows as the signal level drops, and
the low case shows that. A point holds when every case has its 0.01 % PAPR
within 0.2 dB of 8.0 dB and its EVM at most 3 %, which keeps 0.1 dB and 1 %
of margin to the target, and when the stage-2 ACLR is at most 0.5 dB above
its figure at 16-bit widths and the same generator count, so the pulses do
not raise the adjacent-channel floor under the linearization tests. Each row
gives PAPR (dB), EVM (%) and ACLR (dBc) at the stage-2 output, with four
generators per stage.

===  ===  ======  ====  ======  ======  ====  ======  ======  ====  ======  =====
tap  amp  one dB  %     dBc     two dB  %     dBc     low dB  %     dBc     holds
===  ===  ======  ====  ======  ======  ====  ======  ======  ====  ======  =====
16   16   7.99    1.89  -80.34  8.01    1.90  -83.76  7.99    1.89  -76.34  yes
14   16   7.99    1.89  -80.34  8.01    1.90  -83.78  7.99    1.89  -76.34  yes
13   16   7.99    1.89  -80.33  8.01    1.90  -83.80  7.99    1.89  -76.34  yes
12   16   7.99    1.90  -80.33  8.01    1.90  -83.80  7.99    1.89  -76.33  yes
11   16   7.99    1.90  -80.29  8.01    1.90  -83.54  7.99    1.90  -76.31  yes
10   16   7.99    1.90  -80.17  8.01    1.90  -83.19  7.99    1.90  -76.26  no
9    16   7.99    1.90  -79.57  8.01    1.90  -80.57  7.99    1.90  -76.03  no
8    16   7.99    1.90  -77.82  8.01    1.91  -75.51  7.99    1.90  -75.20  no
16   14   7.99    1.89  -80.34  8.01    1.90  -83.76  7.99    1.90  -76.34  yes
16   13   7.99    1.90  -80.34  8.01    1.90  -83.76  8.00    1.90  -76.33  yes
16   12   7.99    1.90  -80.34  8.01    1.90  -83.75  8.00    1.89  -76.34  yes
16   11   7.99    1.90  -80.34  8.01    1.90  -83.77  8.01    1.89  -76.34  yes
16   10   8.00    1.90  -80.34  8.02    1.90  -83.76  8.03    1.89  -76.34  yes
16   9    8.01    1.89  -80.34  8.03    1.90  -83.76  8.07    1.91  -76.36  yes
16   8    8.04    1.89  -80.34  8.05    1.90  -83.76  8.18    1.94  -76.39  yes
11   10   8.00    1.90  -80.29  8.02    1.90  -83.54  8.03    1.89  -76.33  yes
11   9    8.01    1.89  -80.29  8.03    1.90  -83.55  8.07    1.91  -76.36  yes
===  ===  ======  ====  ======  ======  ====  ======  ======  ====  ======  =====

The last row is the specified pair, 11-bit taps and a 9-bit amplitude, and
the row above it the pair specified before the amplitude was narrowed. A
grid sweep (``WIDTH_GRID=1 WIDTH_TAPS=12,11,10 WIDTH_AMPLITUDES=12,11,10``)
holds for every pair with 11- or 12-bit taps and misses for every pair with
10-bit taps, on the two-carrier ACLR.

The specified pair holds at every generator count of the builds. With two
generators per stage the peaks of these cases overflow the generators, so
the hard clips set the ACLR, which then moves by several decibels with any
change of the pulses, in either direction.

=======  ===  ======  ====  ======  ======  ====  ======  ======  ====  ======  =====
NUM_CPG  amp  one dB  %     dBc     two dB  %     dBc     low dB  %     dBc     holds
=======  ===  ======  ====  ======  ======  ====  ======  ======  ====  ======  =====
4        16   7.99    1.89  -80.34  8.01    1.90  -83.76  7.99    1.89  -76.34  yes
4        9    8.01    1.89  -80.29  8.03    1.90  -83.55  8.07    1.91  -76.36  yes
2        16   7.99    1.90  -68.89  8.01    1.91  -64.51  7.99    1.90  -68.44  yes
2        9    8.01    1.91  -73.26  8.03    1.95  -67.97  8.07    1.92  -69.63  yes
8        16   7.99    1.89  -80.34  8.01    1.90  -83.76  7.99    1.89  -76.34  yes
8        9    8.01    1.89  -80.29  8.03    1.90  -83.55  8.07    1.91  -76.36  yes
=======  ===  ======  ====  ======  ======  ====  ======  ======  ====  ======  =====

The rows at 16 bits use 16-bit taps, and the rows at 9 bits 11-bit taps.

The generators use 11-bit taps and a 9-bit amplitude. Taps of 10 bits raise
the two-carrier ACLR by 0.6 dB. A 9-bit amplitude moves the PAPR of the low case by 0.08 dB, against 0.04 dB at
10 bits, which leaves it 0.13 dB inside the 0.2 dB that the sweep allows.
An 8-bit amplitude moves it by 0.19 dB, which would leave little margin a
few decibels lower. The table keeps 16 bits with 15 fractional bits at the APB
window, so a table can still be read back as written. The generator products
are 11 by 10 and 9 by 12 bits instead of 16 by 17.

The per-unit area of one stage was measured before and after the narrowing
to 11-bit taps and a 10-bit amplitude with Yosys 0.69 against the
typical-corner library (``sg13g2_stdcell_typ_1p20V_25C``): ``read_slang`` of
``rtl/common.f``, the
coefficient package and ``rtl/cfr.f`` with ``HMP_IHP_MACROS`` defined and the
CFR unit testbench wrapper (``dv/unit/cfr_stage/tb_cfr_stage.sv``) as top,
``synth -booth``, ``dfflibmap`` and ``abc`` against that library, and
``stat -liberty``. The SRAM macros are black boxes and not counted, and no
buffers are inserted, so the figures compare only with each other and not
with ``make synth``.

=====================================  ===========  ==========
one CFR stage, NUM_CPG 4 (mm²)         before       after
=====================================  ===========  ==========
four generators (``hmp_cfr_gen``)      0.482        0.209
``hmp_cfr_cpg`` without generators     0.110        0.116
``hmp_cfr_scale``                      0.124        0.113
``hmp_cfr_peak`` without scale unit    0.086        0.086
stage                                  0.803        0.521
of which flops                         0.278        0.190
=====================================  ===========  ==========

The unit figures come from the same run with the hierarchy kept. The stage
is still above its 0.50 mm² share of the area budget, which is judged on
``make synth`` without buffers, and ``make synth`` has not been rerun. The
9-bit amplitude is not in these figures.

Predistorter
~~~~~~~~~~~~

The actuator sweep runs a copy of the actuator arithmetic with the entry
width (two integer bits, the rest fractional) and the fraction width as
parameters, which must match ``run_actuator`` bit for bit at the specified
widths before any point is measured. The LUT is the fixed LUT of the tests
``one_carrier_pa`` and ``one_carrier_pa_strong``, fitted offline from the
double-precision coefficients and quantized to each entry width. The drive
is the stage-2 output of one 18 MHz carrier with CFR at 8.0 dB, and the PA
runs at 6 dB back-off. A point holds when ACLR at the PA output improves by
at least 15 dB on the PA without predistortion and ends within 2 dB of the
double-precision actuator with the same coefficients. The sweep covers the
default build (32 entries, MEM_DEPTH 4), the smallest (16 entries,
MEM_DEPTH 2) and the largest (64 entries, MEM_DEPTH 4), as listed in
``WIDTH_ACT_BUILDS``, and fails if the specified widths miss in any of them.

At the specified widths, 14-bit entries and a fraction of ``max(4, s - 6)``
bits, ``make width-sweep-act`` gives the following ACLR figures (dBc, with
the improvement and the distance to the double-precision actuator in dB):

=======  =======  =======  ======  ========  ======  ===========  =========  =====
entries  PA       without  double  fraction  ACLR    improvement  to double  holds
=======  =======  =======  ======  ========  ======  ===========  =========  =====
16       default  -34.63   -64.87  5         -64.02  29.39        0.85       yes
16       strong   -33.44   -67.80  5         -66.75  33.31        1.05       yes
32       default  -34.63   -65.18  4         -64.72  30.09        0.46       yes
32       strong   -33.44   -71.51  4         -69.85  36.41        1.66       yes
64       default  -34.63   -65.18  4         -64.72  30.09        0.46       yes
64       strong   -33.44   -71.51  4         -70.41  36.97        1.10       yes
=======  =======  =======  ======  ========  ======  ===========  =========  =====

One width at a time in the default build, from the same run:

=======  =====  ========  ======  ===========  =========  =====
PA       entry  fraction  ACLR    improvement  to double  holds
=======  =====  ========  ======  ===========  =========  =====
default  16     10        -65.05  30.42        0.13       yes
default  15     10        -65.14  30.51        0.04       yes
default  14     10        -64.91  30.28        0.27       yes
default  13     10        -64.27  29.64        0.91       yes
default  12     10        -62.07  27.44        3.11       no
default  11     10        -58.89  24.26        6.29       no
default  10     10        -54.30  19.67        10.88      no
default  16     9         -65.05  30.42        0.13       yes
default  16     8         -65.05  30.42        0.13       yes
default  16     7         -65.05  30.42        0.13       yes
default  16     6         -65.04  30.41        0.14       yes
default  16     5         -65.01  30.38        0.17       yes
default  16     4         -64.84  30.21        0.34       yes
strong   16     10        -71.36  37.92        0.15       yes
strong   15     10        -71.56  38.12        -0.05      yes
strong   14     10        -70.62  37.18        0.89       yes
strong   13     10        -68.45  35.01        3.06       no
strong   12     10        -65.83  32.39        5.68       no
strong   11     10        -59.70  26.26        11.81      no
strong   10     10        -54.92  21.48        16.59      no
strong   16     9         -71.35  37.91        0.16       yes
strong   16     8         -71.35  37.91        0.16       yes
strong   16     7         -71.34  37.90        0.17       yes
strong   16     6         -71.30  37.86        0.21       yes
strong   16     5         -71.11  37.67        0.40       yes
strong   16     4         -70.51  37.07        1.00       yes
=======  =====  ========  ======  ===========  =========  =====

Both widths together in the default build (``make width-sweep-act
WIDTH_GRID=1 WIDTH_ENTRIES=14,13 WIDTH_FRACTIONS=8,6,5,4
WIDTH_ACT_BUILDS=32,4``):

=======  =====  ========  ======  ===========  =========  =====
PA       entry  fraction  ACLR    improvement  to double  holds
=======  =====  ========  ======  ===========  =========  =====
default  14     8         -64.89  30.26        0.29       yes
default  14     6         -64.89  30.26        0.29       yes
default  14     5         -64.84  30.21        0.34       yes
default  14     4         -64.72  30.09        0.46       yes
default  13     8         -64.27  29.64        0.91       yes
default  13     6         -64.24  29.61        0.94       yes
default  13     5         -64.27  29.64        0.91       yes
default  13     4         -64.02  29.39        1.16       yes
strong   14     8         -70.61  37.17        0.90       yes
strong   14     6         -70.56  37.12        0.95       yes
strong   14     5         -70.37  36.93        1.14       yes
strong   14     4         -69.85  36.41        1.66       yes
strong   13     8         -68.43  34.99        3.08       no
strong   13     6         -68.41  34.97        3.10       no
strong   13     5         -68.29  34.85        3.22       no
strong   13     4         -67.90  34.46        3.61       no
=======  =====  ========  ======  ===========  =========  =====

Both widths together at 16 entries (``make width-sweep-act WIDTH_GRID=1
WIDTH_ENTRIES=14,13 WIDTH_FRACTIONS=6,5,4 WIDTH_ACT_BUILDS=16,2``):

=======  =====  ========  ======  ===========  =========  =====
PA       entry  fraction  ACLR    improvement  to double  holds
=======  =====  ========  ======  ===========  =========  =====
default  14     6         -64.17  29.54        0.70       yes
default  14     5         -64.02  29.39        0.85       yes
default  14     4         -63.62  28.99        1.25       yes
default  13     6         -63.81  29.18        1.06       yes
default  13     5         -63.76  29.13        1.11       yes
default  13     4         -63.35  28.72        1.52       yes
strong   14     6         -67.13  33.69        0.67       yes
strong   14     5         -66.75  33.31        1.05       yes
strong   14     4         -65.70  32.26        2.10       no
strong   13     6         -66.33  32.89        1.47       yes
strong   13     5         -65.96  32.52        1.84       yes
strong   13     4         -65.02  31.58        2.78       no
=======  =====  ========  ======  ===========  =========  =====

The narrowest widths that hold on both PA models in the default build are
14-bit entries and a 4-bit fraction, with 0.34 dB left to the 2 dB limit on
the strong PA. Entries of 13 bits miss the limit there by 1.1 dB or more. At
16 entries the grid step is twice as wide, and a 4-bit fraction misses the
limit on the strong PA (2.10 dB). The fraction therefore has
``F = max(4, s - 6)`` bits, 5 at 16 entries and 4 at 32 and 64, so its LSB is
at most 64 magnitude steps in every build. The specification, the model, the
LUT build and the actuator use 14-bit entries and this fraction.

LUT hold margin
~~~~~~~~~~~~~~~

In an adaptation run the LUT build holds every branch polynomial above
``H = R + floor(R m)``, and the margin *m* was chosen from a sweep of the
double-precision adaptation model. ``make hold-sweep``
(``dv/model/width_check.cpp``) adapts the model on its own captures of one
18 MHz carrier with CFR at 8.0 dB, at 6 dB back-off on the default and the
strong PA, at -10, -13 and -20 dBFS drive, on seeds 11 to 15, in the default
(six iterations), min (six) and mid (three) builds. Each run is repeated with
every capture moved by 3, 150 and 400 cycles, for *m* of 2/8, 3/8, 4/8, 6/8
and 8/8 and without a hold. ACLR is measured on 60,000 samples after the last
capture, from the model's own predistorter and from the LUT that the
fixed-point build makes of its final coefficients. Every iteration's
coefficients, rounded to the coefficient format, are also built by the
fixed-point rule at the capture's peak and counted as a reject when the build
overflows or exceeds GAIN_BOUND 2.0. A margin holds when the ACLR spread that
it adds to the spread over the capture offsets without a hold stays below
0.5 dB, every run improves ACLR by at least 15 dB and no build rejects, and
the sweep fails when no margin holds. The table gives the worst case over
every build, PA, drive and seed (spread and improvement in dB, rejects out
of 600 builds per drive level in dBFS).

======  =======  ======  ======  ======  ===========  =======  =======  =======
margin  spread   spread  spread  added   worst        rejects  rejects  rejects
        default  min     mid             improvement  -10      -13      -20
======  =======  ======  ======  ======  ===========  =======  =======  =======
2/8     0.50     3.31    2.01    0.02    21.11        0        0        0
3/8     0.50     3.31    2.01    0.00    21.11        0        100      103
4/8     0.50     3.31    2.01    0.00    21.11        0        236      240
6/8     0.50     3.31    2.01    0.00    21.11        0        456      457
8/8     0.50     3.31    2.01    0.00    21.11        0        545      564
none    0.50     3.31    2.01    0.00    21.11        0        549      600
======  =======  ======  ======  ======  ===========  =======  =======  =======

The ACLR does not depend on the margin in these runs. The model with a hold
ends within 0.02 dB of the model without one, and the LUT spreads are the
same for every margin, so almost no transmit sample after a capture reaches
its hold point once both CFR stages have limited the peaks. The spread over
the capture offsets comes from the captures themselves. It is 0.50 dB at most
in the default build and reaches 3.31 dB in the min build (1,024-sample
captures) and 2.01 dB in the mid build, with or without a hold. The LUT built from the
same coefficients spreads by up to 0.80, 3.29 and 2.12 dB. Margins of 3/8
and more make the build reject at -13 and -20 dBFS, because the polynomial
that a low-drive capture fits grows past the entry format or GAIN_BOUND
above its peak. The margin is therefore 1/4 (LUT_HOLD_MARGIN_EIGHTHS 2), the
smallest in the sweep and the only one that keeps low-drive adaptation.

Memories
--------

Every RAM is instantiated through ``hmp_ram_1p`` or ``hmp_ram_2p``. The
wrappers hold a behavioral model for simulation and map to the SG13G2 SRAM
macros when ``HMP_IHP_MACROS`` is defined. The macros' delay inputs are tied
high and their BIST ports are tied off. When ``HMP_IHP_CELLS`` is defined,
the clock gate ``hmp_clock_gate`` maps to ``sg13g2_lgcp_1``, the LUT latch
``hmp_latch`` to ``sg13g2_dlhrq_1``, and every bit of ``hmp_keep_reg`` (the
reset leaves and the register copies per macro and per lane) to a library
flop.

===================  ==============  =====================================  ==========
memory               owner           organisation (default build)           macros
===================  ==============  =====================================  ==========
pulse table copies   hmp_cfr_cpg     per generator, 2 banks of 128 x 64     8 x 1P 256x64
CFR main delay       hmp_cfr_cpg     per stage, 68 of 256 x 64              4 x 2P 256x32
LUT banks            hmp_dpd_act     8 branches x 32 entries x 28 bits, 2   latches
reference capture    hmp_obs         2,048 x 64, two samples a word         1P 2048x64
observation capture  hmp_obs         2,048 x 64, two samples a word         1P 2048x64
Gram RAM             hmp_gram        1,024 x 96, Gram, vector and solve     3 x 1P 1024x32
                                     words in three 32-bit slices
===================  ==============  =====================================  ==========

Area and timing
---------------

Standard-cell area is judged on the ``make synth`` netlist without the
buffers and delay cells that synthesis inserts, because the flow's floorplan
step removes all of them before placement adds the buffers it needs.
``make synth`` prints both figures per unit and splits every unit by cell
class. SRAM macros are reported apart. The table gives the last run, which
was made before the reset leaves and the placed-timing changes described in
the unit sections.

=====================================  ========  ==========  ===========
unit                                   budget    without     with
                                       (mm²)     buffers     buffers
=====================================  ========  ==========  ===========
hmp_regs                               0.08      0.078       0.086
hmp_carrier                            0.58      0.605       1.115
hmp_interp                             0.27      0.222       0.247
CFR stage 1                            0.475     0.613       0.767
CFR stage 2                            0.475     0.606       0.748
hmp_dpd_act                            1.55      1.491       2.257
hmp_guard                              0.18      0.326       0.428
hmp_obs                                0.06      0.141       0.159
gram, align, solve and LUT build       0.78      1.597       2.360
total                                  4.5       5.680       8.169
=====================================  ========  ==========  ===========

The levers named with the area budget, each measured with ``make unit-area``
before and after it (typical corner, SRAM macros as black boxes, so the
figures are lower than ``make synth``'s):

=========================================================  ===========  ====================
lever                                                      built        unit area (mm²)
=========================================================  ===========  ====================
actuator: 14-bit entries, 4-bit fraction, shift-and-add    yes          hmp_dpd_act 2.073 to
interpolation, one shared ``x(n)`` product, index-only                  1.267, in one change
magnitude, shorter pipeline
carrier: 58 signed digits, truncated partial products,     yes          hmp_carrier 0.776 to
one shared octant NCO table, interleaved delay line                     0.447
interpolator: adder bits outside the constant products     yes          hmp_interp 0.281 to
                                                                        0.166
CFR: 24-entry seed table per stage, shorter pipeline       yes          per stage 0.516 to
                                                                        0.455
guard: narrower power sums, gated holding registers        partly       0.261 to 0.242
hmp_obs: capture statistics and gated registers trimmed    partly       0.118 to 0.106
adaptation: MAC_LATENCY 3, gated accumulators, row         partly       gram, solve, lutgen
exponents in Gram RAM, 16-entry reciprocal seed                         and align 1.363 to
                                                                        1.278
adaptation: basis generation from ``conj(y_b) y_b'``       no           not measured
Gram unit: powers delayed per slot, one window sample per   yes          hmp_gram 0.727 to
slot pair, one write address a clock from a table of row                0.714
starts
register file: registered request, gated registers         yes          0.070 to 0.072
alignment: shared 18-bit rounding of the filter and apply  partly       hmp_align 0.163 to
passes, gated holding registers                                         0.160
hmp_obs: gated DC estimate, capture counters sized to the  partly       0.1065 to 0.1045
capture
=========================================================  ===========  ====================

The reset and the APB inputs no longer reach the units. ``rst_n`` passes the
two-stage synchronizer ``hmp_reset_sync`` in ``hmp_top``, whose output goes to
the reset input of every unit. Each unit registers it in one
``hmp_reset_leaves`` (``u_reset_leaves``) at its top, with one leaf per
sub-block, generator, lane group or pipeline section of roughly 300 to 800
reset loads, and every register of the unit takes its reset from one of those
leaves. The synchronized net therefore drives one flop per leaf, and a leaf
drives only loads that sit together. With one leaf per unit, a leaf reached
its loads through about 10 ns of buffers after placement (-2.29 ns into the
carrier's delay line). The synchronizer stages and the leaves are library
flops instantiated in their wrappers, because synthesis merges equivalent
behavioural flops into one. Before placement, ``make synth`` cuts the paths
from the reset tree, whose nets are not yet buffered. The APB inputs reach
only the request register with its read selects and, for ``psel``, its clock
gate and the state register. Every output port comes from a register through
at most the gate, driven by a leaf of the unit behind the port, that holds it
at its reset value during reset. The
constraints give each port a minimum and a maximum delay of 0.2 ns and 30 % of
the period.

Timing is judged at the slow corner after the high-fanout nets have been
buffered, which ``make timing`` does with the flow's floorplan, global
placement and resize steps. Before placement, a select with thousands of
loads shows tens of nanoseconds, so selects that would fan out across a whole
datapath are duplicated in the RTL. The component select of the interpolator
engine has one register per history tap, and the channel filter engine needs
no carrier select, because it reads fixed positions of one interleaved delay
line on a gated clock. Each copy is a one-bit register of its own with the
keep attribute, because synthesis splits a wider register into bits that lose
the attribute and merges the copies again. The run on the transmit path before
the duplication gave -68.05 ns on the carrier filter select.

The predistorter needs no such copies. Its fraction is a weight of ``F + 1``
bits per window position that gates adder rows, where it used to drive the slope
multipliers of several branches (the -7.58 ns path of the previous
``make synth``), and its index registers drive the read ports of their
position directly.

After global placement and resize, ``make timing`` on the whole design found
three paths of these units over the period: the predistorter's products with
the gain of ``x(n)`` (-3.54 ns, 1,241 endpoints), the guard's histogram power
sum (-3.16 ns, 88 endpoints) and the register read data (-1.6 ns). Each was
shortened in the RTL at the same latency, so the transmit latency, the
histogram timing and the register wait state are as before. The predistorter
forms the sum of the two gain components in the interpolation clock and
changes the form of its complex products, so no adder precedes a multiplier.
The guard registers the histogram source and its magnitudes in the clock that
used to delay the bin, and forms the pair power from folded squares. The
register file decodes its read selects in the setup phase and keeps the
sample count one pair ahead in a register. The table gives
``make unit-timing`` for each unit before and after, at the slow corner
before placement, which is optimistic by one to three nanoseconds against
placed timing and by more on the long carry chains of the products. The
headline worst slack of ``make unit-timing UNIT=u_dpd_act`` is that of a LUT
latch that borrows time (0.00 ns), so the predistorter rows are the worst
flop endpoints of the same netlist. ``make timing`` has not been run on the
changed design.

==================================================  ================  ================
path (``make unit-timing``, slack in ns)            before            after
==================================================  ================  ================
predistorter, ``k2`` with the gain of ``x(n)``      +3.21 (55 cells)  +4.91 (45 cells)
predistorter, worst complex product                 +3.11             +4.68
predistorter, worst LUT lookup                      +2.34             +2.45
predistorter, worst root step                       +1.30             +1.37
guard, histogram power sum                          -1.04             +4.29
guard, pair power and peak count                    +1.86             +2.73
register read data from a register                  +8.62 (23 cells)  +10.85 (15 cells)
register read data from the predistorter's valid    +5.15 (19 cells)  +7.78 (8 cells)
==================================================  ================  ================

The changes cost area, measured with ``make unit-area`` (typical corner):

=============  ===========  ===========  =======================================
unit           before       after        class split after (µm²)
               (µm²)        (µm²)
=============  ===========  ===========  =======================================
hmp_dpd_act    1,266,766    1,294,293    flops 170,236 (3,475), latches
                                         390,169, multiplexers 7,385, clock
                                         gates 7,267, logic 719,237
hmp_guard      242,118      250,671      flops 87,788 (1,792), multiplexers
                                         3,772, logic 159,111
hmp_regs       71,520       74,614       flops 40,514 (827), multiplexers 653,
                                         clock gates 381, logic 33,067
=============  ===========  ===========  =======================================

The remaining predistorter paths before placement are the LUT lookup (read
multiplexer, difference and low product) and the root steps of the index
unit, which were not changed.

The next ``make timing`` of the whole design still found two of these paths
over the period. In the predistorter, the 30-row tree of the gain of
``x(n)``, its four-input level and the adder of ``c + d`` sat in one clock
behind the interpolation weight (-6.10 ns, 239 endpoints). The tree now ends
in registered sum and carry words, and the adders follow in a clock of their
own. This adds one clock to the predistorter (11) and to the transmit latency
(192). The other diagonal trees complete their values in the first of the two
clocks and add the components in the second. In the interpolator, the
component select, the fold adders and a group sum of up to eight digits sat in
one clock (-2.37 ns, 10 endpoints). The folds are now registered one clock
earlier at the same latency, and without the adder and the select in front of
it a group takes up to 12 digits, which leaves ten group registers instead of
17. ``make timing`` has not been run on these changes. Their area in
``make unit-area`` (typical corner):

=============  ===========  ===========  =======================================
unit           before       after        class split after (µm²)
               (µm²)        (µm²)
=============  ===========  ===========  =======================================
hmp_dpd_act    1,294,293    1,302,529    flops 188,264 (3,843), latches
                                         390,169, multiplexers 6,913, clock
                                         gates 7,267, logic 709,917
hmp_interp     165,629      164,065      flops 58,640 (1,197), multiplexers
                                         3,302, clock gates 136, logic 101,987
=============  ===========  ===========  =======================================

Unit area lines
~~~~~~~~~~~~~~~

Every unit was audited against an area line of its own, and the timing
registers of the adaptation units, which the LUT hold point made safe, were
put back. ``make unit-area`` before and after, at the typical corner with
the SRAM macros as black boxes (CFR per stage, the second stage is the same
module):

===========  =======  =======  ==============================================
unit         before   after    change
             (mm²)    (mm²)
===========  =======  =======  ==============================================
hmp_regs     0.0746   0.0746   split into its APB front end and five register
                               groups, no change of logic
hmp_carrier  0.4466   0.4475   trig pre-adds in the last NCO stage (timing)
hmp_interp   0.1656   0.1641   folds registered a clock earlier, ten group
                               registers instead of 17
CFR stage    0.4550   0.4348   valid and mark delay lines replaced by two
                               counters, one tap pre-adder per generator,
                               44 tap bits registered, narrower Newton
                               products
hmp_dpd_act  1.2943   1.3025   gain trees registered in carry-save form
                               (timing), ``max(4, s - 6)`` fraction bits
hmp_guard    0.2507   0.2533   sample powers registered ahead of the pair
                               power (timing), every adder bit accounted
hmp_obs      0.1065   0.1026   gated DC estimate, counters sized to the
                               capture, sequencer counts on gated clocks
hmp_align    0.1633   0.1599   one 18-bit rounding unit shared by the filter
                               and apply passes, gated holds, split in three
hmp_gram     0.7188   0.7139   operand registers back, a power delay line per
                               slot, one window sample per slot pair, write
                               addresses from a table of row starts
hmp_solve    0.2732   0.2519   result register back, addresses stepped by
                               additions, gated holds, split in three
hmp_lutgen   0.1194   0.0549   build point by point with one running gain
                               total and the gain-bound squares on the array
===========  =======  =======  ==============================================

In ``make timing`` (whose synthesis step is that of ``make synth``) the
design went from 5.700 to 5.692 mm² without synthesis buffers and from 6.354
to 6.326 mm² after placement and resize. The register file (0.077 mm²), the
interpolator (0.212) and the LUT build (0.067) are under their lines. The CFR
stages grew in the flow's synthesis (1.196 to 1.265 mm² for both) although
``make unit-area`` measured them smaller, and the predistorter grew by the
flops of its carry-save registers (1.518 to 1.555). The Gram unit (0.997),
the solve (0.282), the alignment (0.176), ``hmp_obs`` (0.132), the guard
(0.335) and the carrier (0.593) stay over their lines. The audits found no
register whose removal the placed timing allows, and most of the remaining
area is in the arithmetic that the specification fixes (see the contributor
list below). The ABC area script of the flow was measured with ``make timing``
once with it and once without on the same tree (the design before the audit):

==============================================  ============  ============
figure                                          speed script  area script
==============================================  ============  ============
``make synth``, without synthesis buffers       5.700 mm²     5.325 mm²
after placement and resize, buffers included    6.354 mm²     5.813 mm²
of which resize buffers                         0.436 mm²     0.270 mm²
worst setup slack after placement               -6.10 ns      -6.94 ns
total negative slack                            -1,995 ns     -1,717 ns
==============================================  ============  ============

The area script saves more after placement (0.54 mm²) than in synthesis
(0.38 mm²), which is the first condition for it to count toward the target,
but timing after placement does not meet with either script and is worse with
the area script, so it does not count. The speed script stays the default.

Largest contributors
~~~~~~~~~~~~~~~~~~~~

The list below was taken once, on the RTL after the audit of the unit area
lines, and is not part of the flow. Every unit was mapped flat for its area
as in ``make unit-area`` (typical corner) and read again as generic gates
that keep their source lines. Each gate was priced at the library cell that
usually implements it, the gates of a product were given to the statement
that takes the product, library cells kept by the wrappers (LUT latches,
clock gates) kept their own area, and each unit's estimate was scaled to its
mapped area. The twenty largest statements of the design (CFR per stage, so
its rows count twice):

====  ===========  ======  ===========================================================
rank  unit         mm²     contents
====  ===========  ======  ===========================================================
1     hmp_dpd_act  0.225   three-multiplier complex products of the diagonal branches
                           1 to M-1 with ``x(n-m)``, both lanes
2     hmp_dpd_act  0.195   active LUT banks, latches
3     hmp_dpd_act  0.195   shadow LUT banks, latches
4     hmp_carrier  0.182   channel filter delay line (0.141 of flops) and tap folds
5     hmp_gram     0.129   array lane sums of the imaginary parts with their products
6     hmp_gram     0.128   array lane sums of the real parts with their products
7     CFR stage    0.104   generator products with the tap pre-adder, per stage
8     hmp_carrier  0.103   channel filter digit group sums and their registers
9     hmp_dpd_act  0.088   even-entry read multiplexers of the active banks
10    hmp_dpd_act  0.088   odd-entry read multiplexers of the active banks
11    hmp_interp   0.086   polyphase digit group sums and their registers
12    hmp_dpd_act  0.086   product of ``x(n)`` with the summed first diagonal and
                           cross-term gains
13    hmp_dpd_act  0.075   carry-save gain trees, majority half
14    hmp_gram     0.075   leading-one search of the prescale
15    CFR stage    0.073   generator imaginary product and term, per stage
16    hmp_gram     0.068   basis prescale shifters
17    hmp_carrier  0.048   shared three-multiplier mixer
18    hmp_dpd_act  0.046   saturation of ``v`` and ``z``
19    hmp_guard    0.045   ramp gain products
20    hmp_dpd_act  0.045   carry-save gain trees, sum half
====  ===========  ======  ===========================================================

Together they held about 2.1 mm² of the 4.39 mm² that ``make unit-area``
gave for the whole design in that run. The latch banks and the multipliers of the
predistorter and the Gram array are fixed by the specified structure and by
findings C1 and C5 of the design review. The channel filter delay line, the
leading-one search of the Gram prescale and the saturation logic of the
predistorter are the largest items that a narrower or shared structure could
still reach. The prescale search has since been narrowed to the bits that a
product can occupy (Accumulation and the arithmetic array), which took
``make unit-area UNIT=u_gram`` from 755,284 to 753,137 µm².

Layout
------

Each unit is laid out as a design of its own (``make pnr UNIT=...``). The
units with SRAM macros (the CFR stages, ``hmp_obs`` and ``hmp_gram``) place
them with ``syn/macro_place.tcl``, which the flow runs in its macro placement
step, so the flow's own macro placer has nothing left to place. Every signal
pin of the kit's SRAM macros lies on the bottom edge, on Metal2. The script
turns every macro with that edge up (MX) and stacks the macros in rows from
the bottom of the core, so no two pin edges face each other. A pin edge
faces either the plain edge of the next row across a channel or the standard
cells above the last row.

A channel is sized from the pin count of the largest macro in the row below
it: one horizontal track on Metal3 or Metal5 (0.42 µm pitch) for every signal
pin, with half the tracks of those layers counted as free. The gaps beside
and below the macros are the 40 µm halo. The script fails if a signal pin is
not on the bottom edge, if a macro is wider than the core, or if the rows
and the channel above the last one do not fit in the core. The first layout
of ``u_cfr1`` placed by the flow's macro placer stopped in global routing
with 102 overflows in a 40 µm channel between two stacked pulse-table macros
whose pin edges faced each other.

``make pnr-floorplan UNIT=...`` runs the flow's synthesis and floorplan steps
(floorplan, macro placement, tap cells and power grid) and stops before
placement. ``syn/macro_report.tcl`` then lists every macro with its origin,
size, orientation, placement status, pin side and the clear space in front
of its pin edge (to the next macro or the core edge), and fails on a pin edge
that faces another pin edge, on overlapping macros and on a macro that is
not placed. The two floorplans checked:

==========  ====================  ==========================================
unit        core (µm)             macros, origin (µm), orientation
==========  ====================  ==========================================
u_cfr1      1,972.8 x 1,969.4     2P 256x32 main delay at (60.3, 62.7) and
                                  (803.2, 62.7), 1P 256x64 pulse tables at
                                  (60.4, 355.9), (885.3, 355.9),
                                  (60.4, 620.0) and (885.3, 620.0), all MX;
                                  channels of 156.2 µm (372 pins) and
                                  145.3 µm (346 pins), 1,253 µm of standard
                                  cells above the last row
u_obs       2,046.7 x 1,224.7     1P 2048x64 captures at (60.4, 62.7) and
                                  (885.3, 62.7), MX, one row with 558 µm of
                                  standard cells above it
==========  ====================  ==========================================

``u_obs`` holds 0.98 mm² of macros and little logic. A square core at 45 %
utilization is 1,580 µm wide, narrower than the 1,688 µm row of both
capture macros with their halos, and stacking them needs 1,589 µm of core
height, so its core has an aspect ratio of 0.6 at the same area. Both
floorplans built their power grid, the macro grid over every macro
included. In ``u_cfr1`` a TopMetal1 stripe falls 2 µm right of the second
main-delay macro, inside the halo of its macro grid, so the 19 Metal1 rails
beside that macro get no via to it (PDN-0110 warnings). Those rails reach the
next stripe 75.6 µm further on. ``u_gram`` and ``u_cfr2`` use the same script and have not been
run through the floorplan. ``u_obs`` at the default sizes and ``u_cfr1`` at
the min sizes (two pulse-table and two main-delay macros) have been placed and
routed with it, and the measured results document gives their figures.

The global route derates the signal layers in ``syn/fastroute.tcl``: Metal2
by 0.45, Metal3 by 0.25, and Metal4 and Metal5 by 0.10. At the platform's
uniform 5 % the global routes stayed on Metal2 and Metal3, leaving Metal4 and
Metal5 almost empty, and the detailed router then spent hours on shorts in
the Metal2 pin access. The derating moves the global routes up to Metal4 and
Metal5. The ``u_interp`` layout of this release was routed before the
derating, at the platform's 5 %.

The pins of the units with SRAM macros keep off the bottom edge of the die,
where the macro rows stand: a pin below a row can neither cross the macro,
which blocks Metal2 to Metal4, nor pass along the halo under it. The first
global route of ``u_obs`` with such pins reported overflow in gcells of zero
capacity over the capture macros, on nets of bottom-edge ports, and was
stopped in its overflow iterations. In these units and
in ``u_regs`` the flow places the pins after a placement of the cells without
them, so each pin lies beside its cells. The other units place them in the
floorplan, before any cell.

Build sizes
~~~~~~~~~~~

``PNR_CONFIG`` lays a unit out at the sizes of another shipped build
(``make pnr UNIT=u_gram PNR_CONFIG=min``). The build's parameters are passed to
``hmp_top``, so the unit is cut out of the smaller chip with the same
configuration, constraints and macro placement, and the run works in
``build/pnr/u_gram-min``. It is meant for a unit whose layout at the default
sizes would not finish in about four hours on these machines. The min build
has one carrier, memory depth 2, 16 LUT entries, two pulse generators per
stage and a 1,024-sample capture.

The flow's synthesis of each unit (``1_2_yosys.v`` of ``make pnr`` or
``make pnr-synth``) gave the cell counts below. The counts include the
synthesis buffers and delay cells, which the floorplan step removes, and they
are given apart. A dash marks a unit whose netlist at that size has not been
read. ``u_interp`` and ``u_guard`` take no build parameter, and the two
``u_guard`` netlists have the same count of every cell type.

===========  ======================  ======================  ===================
unit         default build, cells    min build, cells        SRAM macros, min
             (buffers and delays)    (buffers and delays)
===========  ======================  ======================  ===================
u_regs       \-                      5,068 (911)             none
u_carrier    \-                      79,668 (41,070)         none
u_interp     19,214 (2,599)          same as default         none
u_cfr1       \-                      44,843 (12,689)         4
u_dpd_act    \-                      119,445 (59,543)        none
u_guard      34,609 (9,598)          34,609 (9,598)          none
u_obs        11,669 (1,867)          10,842 (1,613)          2
u_align      13,421 (2,123)          13,360 (2,100)          none
u_gram       \-                      171,053 (88,604)        3
u_solve      22,670 (3,559)          22,396 (3,571)          none
u_lutgen     4,488 (766)             4,409 (740)             none
===========  ======================  ======================  ===================

SRAM macros
~~~~~~~~~~~

Every RAM of the design is a macro. The wrappers map each size that the
builds use to one macro of the kit, and any other size stops synthesis, so
the macro list follows from the wrapper instances and the build parameters.
Every pulse generator of a CFR stage owns one 1P 256x64 table, each stage has
two 2P 256x32 main delay macros (one per lane), ``hmp_obs`` has two capture
macros of ``CAPTURE_LEN / 2`` words by 64 bits, and ``hmp_gram`` three 1P
1024x32 slices in every build. Sizes are the outlines of the kit's LEF views,
without halo. The table gives the default build in full and the totals of
the other builds, with the macro count in parentheses:

=======  =====================  ================  =====  =======  ===========  ===========  ===========
unit     macro, default build   size (µm)         count  default  min          mid          max
                                                         (mm²)    (mm²)        (mm²)        (mm²)
=======  =====================  ================  =====  =======  ===========  ===========  ===========
u_cfr1   1P 256x64 pulse table  784.48 x 118.78   4      0.3727
         2P 256x32 main delay   702.83 x 136.97   2      0.1925
         stage total                              6      0.5653   0.3789 (4)   0.5653 (6)   0.9380 (10)
u_cfr2   as ``u_cfr1``                            6      0.5653   0.3789 (4)   0.5653 (6)   0.9380 (10)
u_obs    1P 2048x64 capture     784.48 x 626.70   2      0.9833   0.3002 (2)   0.5279 (2)   0.9833 (2)
u_gram   1P 1024x32 Gram slice  416.64 x 336.46   3      0.4205   0.4205 (3)   0.4205 (3)   0.4205 (3)
total                                             17     2.5343   1.4785 (13)  2.0790 (17)  3.2798 (25)
=======  =====================  ================  =====  =======  ===========  ===========  ===========

The min build has two pulse tables per stage and captures of 1P 512x64
(784.48 x 191.34 µm), the mid build 1P 1024x64 captures (784.48 x 336.46
µm), and the max build eight pulse tables per stage. The other units hold no
macro: the LUT banks are latch arrays, the ROMs map to logic and the other
stores are flops. The
flow's synthesized netlists agree with the table where one has been read:
``u_cfr1`` at min (two 1P 256x64 and two 2P 256x32), ``u_obs`` at min (two 1P
512x64) and at default (two 1P 2048x64), and ``u_gram`` at min (three 1P
1024x32).
