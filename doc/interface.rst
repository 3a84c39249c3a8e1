Hampstead-DFE interface specification
======================================

Hampstead-DFE is a synchronous block with one clock, ``clk``, at 76.8 MHz and
one active-low reset, ``rst_n``. Every input is sampled on the rising edge of
``clk``. ``rst_n`` passes a synchronizer inside the block, so it need not be
synchronous to ``clk``. There is one clock domain, so a reset always resets the
whole block.

This document defines everything that can be observed at the ports and in
the registers. The arithmetic is defined exactly, so a reference model
written from this document is bit-exact with the design.

Terms
-----

Cycle *k* is the interval that ends with rising edge *k*. A signal is
"sampled high in cycle *k*" when it is high at edge *k*. Cycle 0 is the first
cycle after reset, defined in the Reset section from the cycles in which
``rst_n`` is sampled. Every register holds its reset value during cycle 0.

The 153.6 Msample/s stream is indexed by the sample index *n*. The carrier
and composite samples at 30.72 Msample/s are indexed by *c*. Sample *n* of the
fast stream is ``5c + p`` with phase *p* from 0 to 4. Two fast samples travel
together as a pair, lane 0 holding sample ``2j`` and lane 1 sample ``2j + 1``
of pair *j*.

Parameters
----------

=============  ==========  ========  =================================================
parameter      range       default   meaning
=============  ==========  ========  =================================================
NUM_CARRIERS   1 to 2      2         carrier inputs in use
MEM_DEPTH      2 to 4      4         memory depth *M*, giving 2M predistorter branches
LUT_ENTRIES    16 to 64    32        entries per branch LUT, a power of two
NUM_CPG        2 to 8      4         pulse generators per CFR stage
CAPTURE_LEN    1024-4096   4096      observation capture length, a power of two
=============  ==========  ========  =================================================

Ports
-----

=================  ===  =====  ===============================================================
port               dir  width  description
=================  ===  =====  ===============================================================
clk                in   1      clock, 76.8 MHz
rst_n              in   1      reset, active low, synchronized inside the block
paddr              in   16     APB byte address
psel               in   1      APB select
penable            in   1      APB enable
pwrite             in   1      APB write
pwdata             in   32     APB write data
pstrb              in   4      APB write strobes
pprot              in   3      APB protection, ignored
prdata             out  32     APB read data, zero when not reading
pready             out  1      APB ready
pslverr            out  1      APB error, valid with ``pready``
irq                out  1      level interrupt, OR of the enabled IRQ_STATUS bits
s0_axis_tvalid     in   1      carrier 0 AXI4-Stream valid
s0_axis_tready     out  1      carrier 0 AXI4-Stream ready
s0_axis_tdata      in   32     carrier 0 sample, I in [15:0], Q in [31:16]
s1_axis_tvalid     in   1      carrier 1 valid
s1_axis_tready     out  1      carrier 1 ready, held low when NUM_CARRIERS is 1
s1_axis_tdata      in   32     carrier 1 sample
dac_data           out  64     lane 0 I [15:0], Q [31:16], lane 1 I [47:32], Q [63:48]
dac_valid          out  1      DAC pair valid
obs_data           in   56     lane 0 I [13:0], Q [27:14], lane 1 I [41:28], Q [55:42]
obs_valid          in   1      observation pair valid
frame_strobe       in   1      frame timing, rising edge commits armed values
tdd_tx_on          in   1      transmit period, high while the PA transmits
pa_mute            out  1      PA mute, high in reset and while muted
=================  ===  =====  ===============================================================

Samples are two's complement. Every transmit sample has 16-bit I and Q, and
every observation sample 14-bit I and Q, I in the low half.

Reset
-----

``rst_n`` passes a two-stage synchronizer, whose output is the reset input of
every unit. Each unit registers that input once more in its own reset leaves
and resets every register from them, so a unit enters and leaves reset one
cycle after its reset input, and every unit enters and leaves reset on the
same cycle, three cycles after the port. The block is in reset in cycle *c*
when ``rst_n`` is sampled low in cycle ``c - 3``. When ``rst_n`` is sampled low in cycle *k* and high in cycle
``k + 1``, cycle ``k + 4`` is cycle 0, so the block leaves reset three cycles
after ``rst_n`` is first sampled high. One cycle with ``rst_n`` sampled low is
enough for a complete reset.

In every cycle in reset, ``pready``, ``pslverr``, ``irq``, both ``tready``
outputs and ``dac_valid`` are low, ``prdata`` and ``dac_data`` are zero and
``pa_mute`` is high, so no port accepts a transfer while the logic behind it
is in reset. In cycle 0 the outputs hold their reset values, except that
``pa_mute`` is low. Both carriers are disabled after reset, so ``tready``
stays low until a commit enables a carrier. All registers take the reset
values given in the register map, the transmit path holds zeros and every
counter is zero. The contents of the LUT banks and the pulse tables are
unknown after reset, and the status bits LUT_STALE, LUT_ACTIVE_VALID and
TABLE_VALID record that.

A reset that starts in the middle of traffic takes effect three cycles after
``rst_n`` is sampled low. In the two cycles before, the block runs on, and
transfers completed in them are accepted and then lost with every other
sample, access and run in flight. Carrier samples offered in reset are not
accepted, and a transfer offered in cycle 0 is not accepted either, because
``tready`` is low. An APB transfer that has not completed when the reset
takes effect is held with ``pready`` low through the reset and is taken again
in cycle 0 as a new transfer, as if its setup phase were cycle 0, so a
register access then completes in cycle 2. An APB access whose setup phase is
cycle 0 also completes in cycle 2.

Carrier inputs
--------------

A cadence counter counts cycles modulo five, with value 0 in cycle 0. The
cycles where the counter is 0 or 2 are accept slots. Composite sample *c* is
formed from the slot numbered *c*, counting slots from cycle 0, so even *c*
falls on counter value 0. Both carriers share the slots.

An enabled carrier drives ``tready`` high in its slots and low elsewhere. A
transfer happens when ``tvalid`` and ``tready`` are both high. If ``tvalid`` is
low in a slot, the carrier sample is zero, and at the edge that ends the cycle
after the slot the carrier's underflow counter increments and
IRQ_STATUS.UNDERFLOW is set. A disabled carrier holds ``tready`` low and its sample is zero, without an underflow. With
NUM_CARRIERS set to 1, carrier 1 is always disabled and CAR_ENABLE bit 1 reads
0, also in the shadow value.

``tdata`` is only sampled in a transfer. ``tvalid`` may be high outside slots
and is then ignored.

Transmit arithmetic
-------------------

Rounding and saturation
~~~~~~~~~~~~~~~~~~~~~~~

Every rounding in the transmit path is round half up, ``round(a, s) =
floor((a + 2^(s-1)) / 2^s)`` on the exact integer *a*, computed as an addition
followed by an arithmetic right shift. Saturation to 16 bits is symmetric, to
the range -32767 to +32767. ``sat(a)`` clamps to that range. A value of
-32768 can therefore never appear at a unit boundary or at the DAC port, but
it is accepted at the carrier inputs.

Coefficient tables
~~~~~~~~~~~~~~~~~~

The channel filter, the interpolator, the NCO table and the inverse square
root seed table are constants generated by ``rtl/gen/hmp_coef.py`` and
committed as ``rtl/hmp_coef_pkg.sv``, with the same values in
``dv/model/hmp_coef.h`` for the reference model. Filter coefficients are
18-bit signed integers with 17 fractional bits.

=====================  ===============================================================
table                  content
=====================  ===============================================================
``CHAN_COEF[k]``       channel filter, ``CHAN_TAPS`` taps, odd length, symmetric
``INTERP_COEF[k]``     interpolator, ``5 * INTERP_PHASE_TAPS`` taps, symmetric
``NCO_OCTANT[j]``      ``C[j] 2^15 + S[j]`` for *j* from 0 to 511, with
                       ``S[j] = round(32767 sin(theta_j))``,
                       ``C[j] = round(32767 cos(theta_j))`` and
                       ``theta_j = 2 pi (j + 0.5) / 4096``
``RSQRT_SEED[i]``      ``round(256 / sqrt((i + 0.5) / 32))`` for *i* from 8 to 31, 9 bits
=====================  ===============================================================

Here ``round(v)`` is ``floor(v + 0.5)``. ``S[j]`` lies from 25 to 23,152
and ``C[j]`` from 23,188 to 32,767, so each fits 15 unsigned bits.

Both filters are linear phase, and their coefficients as quantized meet the
responses below. The ripple is the largest deviation of the passband gain from
its nominal value, which is 1 for the channel filter and 5 for the
interpolator (1 for each of its phases). The attenuation is taken relative to
that nominal gain, from the stopband edge to half the sample rate.

==============  ===============  =============  =============  ========  ==============
filter          sample rate      passband edge  stopband edge  ripple    attenuation
==============  ===============  =============  =============  ========  ==============
channel filter  30.72 Msample/s  9 MHz          11 MHz         ±0.05 dB  at least 60 dB
interpolator    153.6 Msample/s  10.5 MHz       20.22 MHz      ±0.05 dB  at least 70 dB
==============  ===============  =============  =============  ========  ==============

The channel filter passes an 18 MHz occupied carrier. The interpolator passes
the composite band of ±10.5 MHz and stops from 20.22 MHz, the lowest image of
that band (30.72 MHz less 10.5 MHz).

Carrier path
~~~~~~~~~~~~

For carrier *q* with input sample ``x_q[c]`` (zero when disabled or
underflowed), every step is taken per component:

* filter: ``a_q[c] = sat(round(F_q[c], 17))``, with ``x_q[c] = 0`` for every
  *c* before reset ended and the sum ``F`` defined below,
* phase: ``ph_q[c] = (ph_q[c-1] + f_q[c]) mod 2^32`` with ``ph_q[-1] = 0``,
  where ``f_q[c]`` is the frequency word in force for composite sample *c*,
* sine and cosine: from the angle ``u = ph[31:20]`` as defined below,
* mixer: ``m_I = sat(round(a_I cos - a_Q sin, 15))`` and
  ``m_Q = sat(round(a_I sin + a_Q cos, 15))``, a shift to the positive
  frequency ``f 76.8 MHz * 2/5 / 2^32``,
* gain and sum: ``s[c] = sat(round(g_0[c] m_0[c] + g_1[c] m_1[c], 14))``,
  where ``g_q`` is the signed 16-bit carrier gain (16384 is unity).
  With NUM_CARRIERS set to 1 the second term is absent.

Filter sum. With ``N = CHAN_TAPS`` and ``H = (N - 1) / 2``, the folded samples
are ``v_k = x[c-k] + x[c-(N-1-k)]`` for *k* from 0 to ``H - 1`` and
``v_H = x[c-H]``. Each coefficient ``CHAN_COEF[k]``, *k* from 0 to *H*, is
written in its canonical signed-digit form (the non-adjacent form, which is
unique) as ``sum_d e_{k,d} 2^d`` with digits ``e_{k,d}`` of -1, 0 or +1. Digit
terms at bit 10 or above are exact, and those below it are truncated before
the sum:

``F = sum_k sum_d e_{k,d} t(v_k, d)``, with ``t(v, d) = v 2^d`` for
``d >= 10`` and ``t(v, d) = floor(v / 2^(10-d)) 2^10`` for ``d < 10``.

The sign of a digit applies after the truncation. Each truncated term is off
by less than ``2^10`` in either direction, and the generator keeps the count
of digits below bit 10 at 64 or less, so ``F`` differs from the exact sum
``sum_k CHAN_COEF[k] x[c-k]`` by less than ``2^16``, half an output LSB.

NCO lookup. The quadrant is ``u[11:10]`` and the index ``i = u[9:0]``. In
the first octant of the quadrant (``i[9]`` low) the table index is
``j = i``, and ``s0 = S[j]``, ``c0 = C[j]``. In the second (``i[9]`` high)
it is ``j = 1023 - i`` (the complement of ``i[8:0]``), and ``s0 = C[j]``,
``c0 = S[j]``. Then

=========  ===========  ===========
quadrant   ``sin``      ``cos``
=========  ===========  ===========
0          ``s0``       ``c0``
1          ``c0``       ``-s0``
2          ``-s0``      ``-c0``
3          ``-c0``      ``s0``
=========  ===========  ===========

One lookup gives both values of one carrier, so both carriers share one table
with one read per composite sample and carrier. The values are those of a
sine table sampled at half-step offsets, so even frequency word 0 applies a
constant rotation of half a table step (0.044 degrees).

Spur level. With a constant carrier input and any frequency word, every
spectral line of the composite other than the tone lies at least 66 dB below
the tone (the 12-bit angle gives about -68.3 dBc at worst, and the 16-bit
values add little). The phase truncation spurs are copies of the whole
carrier at other frequencies, so they can land in the adjacent channel. At
-66 dBc they stay 6 dB below the channel filter's 60 dB stopband and add less
than 0.05 % to the EVM. An 11-bit angle would give about -62 dBc.

The phase accumulators step in every slot whether the carrier is enabled or
not, so a carrier that is re-enabled keeps its phase. A disabled carrier feeds
zeros into its channel filter, so its contribution decays over the filter
length rather than stopping at once.

Interpolator
~~~~~~~~~~~~

``y[5c + p] = sat(round(sum_k INTERP_COEF[5k + p] s[c-k], 17))`` for phase *p*
from 0 to 4, with ``s[c] = 0`` before reset ended.

The first DAC pair after reset (pair 0) holds samples 0 and 1 of this stream.
From the first ``dac_valid`` on, ``dac_valid`` is high in every cycle, and the
latency from a carrier slot to the DAC pair holding the samples of that
composite sample is constant in every mode and every build, 199 cycles.
``hmp_sim`` prints it with every run.

The composite is formed at 30.72 Msample/s, so the occupied bands of the
carriers after their NCO offsets must lie within ±10.5 MHz, the
interpolator's passband (for example one 18 MHz carrier at 0 Hz, or two 9 MHz
carriers at ±6 MHz). Outside that limit the interpolator no longer passes the
band flat or suppresses its images, and past ±15.36 MHz the carriers fold onto
each other. Nothing in the block checks this limit.

CFR stage
~~~~~~~~~

Each of the two stages works on its input stream ``x[n]`` with power
``p[n] = x_I^2 + x_Q^2`` and the threshold ``T[n]`` in force for sample *n*.
A stage that is disabled, or whose active pulse table was never loaded, uses
``T = 65535``, so no sample qualifies.

Sample *n* is a peak when ``p[n] > T[n]^2``, ``p[n] >= p[n-1]`` and
``p[n] > p[n+1]``, with ``p[-1] = 0``. Two peaks are never adjacent, so a pair
holds at most one peak.

For a peak the scale ``q = T / |x|`` is computed as follows, every operation
on unsigned integers and every shift a truncation.

1. Choose *k* from 0 to 15 so that ``P = p 4^k`` lies in ``[2^30, 2^32)``.
2. Seed: ``y0 = RSQRT_SEED[P >> 27]`` for the table index from 8 to 31,
   from the table of that name.
3. One Newton step: ``m = P >> 18``, ``t = (m y0 y0) >> 14``,
   ``u = 3 * 65536 - t``, ``y1 = (y0 u) >> 9``.
4. ``q = min((T y1) >> (16 - k), 65535)``.

The seed is good to about 3 % and the Newton step leaves ``y1`` between
1.33e-3 below and 1.3e-4 above ``2^32 / sqrt(P)``, which moves the clipped
magnitude by less than 0.012 dB.

The clip value is ``clip_I = round(x_I q, 16)`` and ``clip_Q = round(x_Q q,
16)`` on signed products, and the pulse amplitude is ``c = x - clip``. The
generators use it rounded to 9 bits, ``c' = sat9(round(c, 7))`` per
component, where ``sat9`` clamps symmetrically to ±255.

Peaks are allocated in sample order to the lowest-numbered free pulse
generator. A generator given the peak in pair *j* is free again for a peak in
pair ``j + 129`` or later. A peak that finds no free generator is hard-clipped:
``x[n]`` is replaced by its clip value, no pulse is started, the stage's clip
counter increments and IRQ_STATUS.CFR_CLIP is set.

The pulse table ``h[t]``, *t* from 0 to 254, holds complex 16-bit taps with
15 fractional bits, centred on tap 127. The generators use the top 11 bits of
every tap, ``h'[t] = h[t] >> 5`` per component (an arithmetic shift). The low
5 bits are stored and read back but take no part in the output. With ``x'``
the input after hard clipping, the stage output is

``out[n] = sat(round(x'[n] 2^3 - sum c'_e h'_e[n - n_e + 127], 3))``

per component, the sum taken over every allocated peak *e* at sample ``n_e``
with ``|n - n_e| <= 127``, using the table ``h'_e`` in force at sample
``n_e``. The complex products ``c' h'`` and their sum are exact.

A pair leaves a stage 81 cycles after it enters it. A stage registers its
reset input, so a stage on its own enters and leaves reset one cycle after its
``rst_n`` falls and rises.

Predistorter
~~~~~~~~~~~~

The actuator input is the stage-2 output ``x[n]``, with ``x[n] = 0`` before
reset ended. Its components lie from -32767 to 32767, because the stage
output is saturated symmetrically. The magnitude is
``r[n] = floor(sqrt(x_I^2 + x_Q^2))``, exact, from 0 to 46339.

Each branch *b* from 0 to 2M-1 has LUT_ENTRIES complex entries ``L_b[i]``,
signed 14-bit I and Q with 12 fractional bits, so a component lies from -2 to
just below 2. Entry *i* belongs to the magnitude ``i S`` with ``S = 2^s`` and
``s = 15 - log2(LUT_ENTRIES)``. The interpolated value for magnitude *r* uses
a fraction of ``F = max(4, s - 6)`` bits, which is 5 bits at 16 entries and
4 bits at 32 and 64 entries:

* ``rc = min(r, (LUT_ENTRIES - 1) S)``,
* ``i = min(rc >> s, LUT_ENTRIES - 2)`` and ``f = (rc - i S) >> (s - F)``,
  from 0 to ``2^F``,
* ``Lint_b(r) = L_b[i] + round((L_b[i+1] - L_b[i]) f, F)`` per component.

``Lint_b(r)`` lies between ``L_b[i]`` and ``L_b[i+1]``, so it is a 14-bit
value. Only ``r >> (s - F)`` enters the lookup, and it equals
``floor(sqrt(floor((x_I^2 + x_Q^2) / 4^(s-F))))``.

Branches 0 to M-1 are the diagonal branches and M to 2M-1 the cross-term
branches. The branch sum is

``A[n] = sum_m x[n-m] Lint_m(r[n-m]) + x[n] sum_j Lint_{M+j}(r[n-j-1])``

with *m* and *j* from 0 to M-1, as an exact complex integer sum, and

* ``v[n] = sat(round(A[n], 12))``,
* ``z[n] = sat(round(G v[n], 14))`` per component, with ``G`` the signed
  16-bit output gain DPD_GOUT in force for sample *n* (16384 is unity).

In bypass (DPD_CTRL.ENABLE low, the reset state) ``v[n] = x[n]`` and *z* is
computed from *v* as above, with the same latency. A sample is counted as
saturated when any of ``v_I``, ``v_Q``, ``z_I`` and ``z_Q`` saturated. Each
saturated sample increments DAC_SAT_COUNT and sets IRQ_STATUS.DAC_SAT.

Every LUT value that a sample needs is read in the same cycle from the active
bank, so each output sample is computed from one bank. A swap takes effect
between two pairs: every sample of a pair uses the same bank, and SWAP_TS
gives the index of the first sample computed from the new bank.

The branch sum *v* is the reference for the adaptation capture. A pair leaves
the predistorter, *z* and *v* together, 14 cycles after it leaves CFR stage 2.

Alone, the predistorter leaves reset one cycle after its ``rst_n`` input is
first sampled high, because its registers and LUT latches take their reset
from registered copies of that input. In the block that cycle is cycle 0 of
the Reset section.

Guard
~~~~~

The guard applies a gain ``g`` from 0 to 16384 to each pair:
``dac[n] = sat(round(z[n] g, 14))``, so at unity the DAC word is *z*. ``g``
changes between pairs only.

When GUARD_CTRL.ENABLE is set, the guard measures ``p[n] = z_I^2 + z_Q^2``
over windows of ``2^W`` samples (``W`` is GUARD_CTRL.WINDOW_LOG2, from 1 to
20), taken back to back. The first window starts with the first pair that
enters the guard after the cycle in which the write that sets ENABLE
completes, or with pair *r* of the last RELEASE. A WINDOW_LOG2 of 0 acts as 1,
and one above 20 as 20. A write that clears ENABLE and completes in cycle *c*
stops every trip decided from cycle ``c + 2`` on.

* Power trip: at the end of a window, ``(sum p) >> W`` is compared with
  GUARD_POWER_LIMIT, and the guard trips when it is greater.
* Peak trip: the samples with ``p > GUARD_PEAK_LIMIT`` are counted in each
  window, and the guard trips in the pair in which the count first exceeds
  GUARD_PEAK_COUNT.

The conditions of a pair are decided when it reaches the gain stage, six
cycles after it enters the guard (the cycle in which it is on the
predistorter output). A trip in pair *j* that entered in cycle *e* sets
GUARD_STATUS.TRIPPED with its cause and increments GUARD_TRIP_COUNT from cycle
``e + 7``, and sets IRQ_STATUS.GUARD_TRIP from cycle ``e + 8``. From pair
``j + 1`` on, ``g`` falls by GUARD_RAMP_STEP per pair, to no less than zero.
``pa_mute`` rises in the cycle in which the first pair with ``g = 0`` from pair
*j* on is on ``dac_data``, if TRIPPED is set in that cycle. A GUARD_RAMP_STEP
write that completes in cycle *w* applies from the pair decided in cycle
``w + 2``. While tripped, no further trip is counted. A write of
GUARD_CTRL.MUTE that completes in cycle *w* does the same as a trip
in the first pair that enters the guard in or after cycle ``w - 6``, with
cause FIRMWARE and without a count. TRIPPED is set from cycle ``w + 1`` and
IRQ_STATUS.GUARD_TRIP from cycle ``w + 2``.
While tripped, every further trip condition and MUTE adds its cause to CAUSE,
so a power and a peak condition in one window show both causes.

A write of GUARD_CTRL.RELEASE that completes in cycle *c* while tripped clears
TRIPPED and CAUSE and drops ``pa_mute`` in cycle ``c + 1``. The first pair
*r* that enters the guard after cycle *c* (in cycle ``c + 1`` while the stream
is continuous) starts the new measurement window, and it is the first pair
whose gain is raised:
``g[r] = min(g[r-1] + GUARD_RAMP_STEP, 16384)``, and every later pair adds
one more step until the gain is 16384. The pairs decided between the RELEASE
and pair *r* are not measured, so they cannot trip. The pairs before *r* keep
the gain of the ramp to mute. A RELEASE during that ramp therefore turns it around at
pair *r* from the gain it has reached, without a step. The gain may still
reach zero in a pair before *r*, but ``pa_mute`` rises only in a cycle in
which TRIPPED is set, so a zero-gain pair that is on ``dac_data`` after cycle
*c* leaves it low. RELEASE while not tripped has no effect. A trip condition
met in pair *r* trips again, so the gain falls from pair ``r + 1``. A RELEASE
that completes before TRIPPED is set, for example in the six cycles between
the entry of a trip pair and its decision, has no effect, and that trip then
takes its course.

GUARD_STATUS describes the gain of the latest pair whose gain is decided,
which is on ``dac_data`` two cycles later. RAMPING is set while tripped with
that gain above zero, and while not tripped with it below 16384. UNITY is set
while not tripped with that gain at 16384. MUTED follows ``pa_mute`` outside
reset. After a RELEASE in cycle *c*, TRIPPED, MUTED and CAUSE read zero from
cycle ``c + 1``, RAMPING stays set until the gain of the ramp up reaches
16384, and UNITY is set from then on.

Histogram
~~~~~~~~~

HIST_CTRL selects the source (``HIST_SRC`` 0 for the stage-2 CFR output,
1 for the DAC output) and the bin shift. A write of GUARD_CTRL.HIST_START
that completes in cycle *a* clears the 32 bins and counts ``2 HIST_LEN``
samples of the source, from the first pair that reaches the source in a cycle
after *a*. The DAC source is ``dac_data``. The CFR source is the stage-2
output, which every pair leaves 22 cycles before it is on ``dac_data``.
Sample *n* goes to bin ``min(p[n] >> HIST_SHIFT, 31)``, with *p* its power.
Bins are 24-bit and saturate. When the last sample is counted, HIST_DONE is
set in HIST_STATUS and IRQ_STATUS, and the bins hold until the next
HIST_START. HIST_START while busy restarts the histogram. HIST_START with
HIST_LEN 0 clears the bins and counts nothing, HIST_TS keeps its value and
HIST_DONE is set at once. HIST_CTRL is meant to be written while the histogram is not busy. A write that completes in
cycle *w* during a count applies to every pair that reaches the source after
cycle *w*, and the bins of the pairs that reach it in cycles ``w - 1`` and
*w* are not defined.

HIST_TS gives the index *n* of the first counted sample, lane 0 of the first
counted pair. The source need not hold a pair when the write completes, for
example in the cycles after reset before the stream reaches it, and the count
then starts with the next pair that arrives. HIST_TS is the index of that
pair in either case.

Commit
------

The committed registers are CAR_ENABLE, CAR0_FREQ, CAR1_FREQ, CAR0_GAIN,
CAR1_GAIN, CFR_CTRL, CFR1_THRESH, CFR2_THRESH, DPD_GOUT and the two pulse
tables. A write to one of them changes its shadow value, which reads back at
once, and has no effect on the stream until a commit.

1. A write of CTRL.COMMIT whose access completes in cycle *a* arms a commit.
2. The commit takes the first ``frame_strobe`` rising edge sampled in a cycle
   ``b >= a + 1`` (high in cycle *b*, low in cycle ``b - 1``).
3. The marked sample is composite sample *c* of the first slot with cadence
   value 0 in a cycle ``s >= b + 2``. Composite sample *c* and every later one
   use the new carrier enables, frequency words and gains. A carrier enabled
   by the commit raises ``tready`` in slot *s* itself.
4. Fast sample ``n_c = 5c`` is the first to use the new CFR enables,
   thresholds and pulse tables and the new DPD_GOUT. It is always in lane 0.
5. When sample ``n_c`` leaves the predistorter, COMMIT_TS is set to ``n_c``,
   IRQ_STATUS.COMMIT_DONE is set and the commit is over.

From arming until the commit is over, CTRL.COMMIT and every committed register
and pulse-table word refuse writes with PSLVERR. STATUS shows the armed and
in-flight states.

A pulse table flips at the marked sample only if each of its 255 words was
written since the previous commit. If some but not all were written, the old
table stays in force, STATUS.TABLE_ERR of that stage is set until the next
commit and IRQ_STATUS.TABLE_ERR is set. In both cases the write tracking
starts again. A table with no writes stays as it was. After a flip the shadow
table holds the previous table, so the next change needs a whole table again.
A stage whose table has flipped at least once has STATUS.TABLE_VALID set.

A peak at or after ``n_c`` uses the new threshold and table. A pulse started
before it finishes on the old table.

LUT swap
--------

The shadow bank of every branch is written over APB through the LUT window
(write-only). A write of DPD_CTRL.LUT_SWAP copies every shadow entry into the
active bank between two pairs. The access is held with wait states until the
copy is made, and the first pair computed from the new bank is the one at the
LUT read stage in the cycle in which ``pready`` is high. SWAP_TS is set when
the first new-bank sample leaves the predistorter, and IRQ_STATUS.SWAP_DONE is
set at that time.

The shadow bank is stale after reset. It stays stale until every entry of
every branch has been written since it became stale. LUT_SWAP gets PSLVERR
while the shadow is stale, and while a run or build is active. LUT_ACTIVE_VALID is set by the first swap. A write that sets
DPD_CTRL.ENABLE while LUT_ACTIVE_VALID is low gets PSLVERR.

DPD_CTRL.ENABLE takes effect between two pairs, at the same latency in both
modes. The enable is taken with each pair at the stage that reads the LUTs, so
every enabled pair was looked up after the write, and never from a bank older
than the last swap that completed before it. With the write completing in
cycle *w*, the first pair switched is the one at the LUT read stage in cycle
``w + 2``, which leaves the predistorter in cycle ``w + 9``.

APB
---

The slave follows APB4. It registers the request in the setup phase and
decodes it in the first access cycle. A register access has one wait state:
with its setup phase in cycle *s*, ``pready`` is high in cycle ``s + 2``. A
read returns the value that the register holds in the first access cycle,
``s + 1``, except SAMPLE_COUNT, which is defined at the completing cycle. A
write, its action bits included, takes effect at the edge that ends its
completing cycle, so the units see the new value or the action from the next
cycle on. Every rule of this document that names the cycle in which an access
completes refers to that completing cycle. The refusals below are judged on
the state in the first access cycle.

A window access, and a DPD_CTRL write with LUT_SWAP, is passed to the owning
unit in the cycle after the first access cycle and held with wait states
until the unit answers, and ``pready`` is high in the cycle after the answer. The
LUT window completes within five access cycles, the pulse-table windows
within 132 and the capture, Gram and coefficient windows within 10.
``prdata`` is zero except in the completing cycle of a read.

PSLVERR is given, always with no side effect at all, for:

* an address that is not mapped, or not 4-byte aligned,
* a write with ``pstrb`` other than ``4'b1111``,
* a write to a read-only register, or a read of the LUT window,
* a committed register, pulse-table word or CTRL.COMMIT written from arming
  until the commit is over,
* DPD_CTRL writes against the LUT swap rules above,
* DPD_CTRL, adaptation setting and LUT window writes against the
  adaptation rules below,
* GUARD_CTRL with both MUTE and RELEASE set,
* an access to the capture, Gram or coefficient window while it is busy, and
  a write to a read-only window.

A LUT window read, a write to a read-only window and an access to a busy
window are refused at decode, with ``pready`` in cycle ``s + 2``. A
coefficient write during the vector reset (Accumulation and solve) is passed
to the window and refused by it, within the window's limit. As the one
exception to the first access cycle, this refusal is judged on the state in
the cycle after the first access cycle, in which the window takes the write.
A write whose first access cycle is the last cycle of the vector reset is
therefore accepted.

Bits marked W1 are actions: writing 1 starts them, they read as 0.

Register map
------------

=======  ===================  ====  ============  ==============================================
offset   name                 type  reset         fields
=======  ===================  ====  ============  ==============================================
0x000    ID                   RO    0x484D5031    constant
0x004    PARAMS               RO    build         [3:0] NUM_CARRIERS, [7:4] MEM_DEPTH,
                                                  [15:8] LUT_ENTRIES, [19:16] NUM_CPG,
                                                  [28:24] log2 CAPTURE_LEN
0x008    CTRL                 RW    0             [0] COMMIT W1, [1] CLEAR_COUNTERS W1
0x00C    STATUS               RO    0x4           [0] COMMIT_ARMED, [1] COMMIT_IN_FLIGHT,
                                                  [2] LUT_STALE, [3] LUT_ACTIVE_VALID,
                                                  [4] TABLE_ERR1, [5] TABLE_ERR2,
                                                  [6] TABLE_VALID1, [7] TABLE_VALID2,
                                                  [8] ADAPT_BUSY, [9] BUILD_BUSY
0x010    IRQ_STATUS           W1C   0             one bit per interrupt, see below
0x014    IRQ_ENABLE           RW    0             same bits
0x018    SAMPLE_COUNT         RO    0             index of the lane-0 sample leaving the
                                                  predistorter in the completing cycle of the
                                                  read, 0 before the first pair leaves it
0x01C    COMMIT_TS            RO    0             index of the last marked sample
0x020    SWAP_TS              RO    0             index of the first sample of the last swap
0x024    CAPTURE_TS           RO    0             index of the first reference sample of the
                                                  last capture
0x028    UNDERFLOW0           RO    0             carrier 0 underflow count
0x02C    UNDERFLOW1           RO    0             carrier 1 underflow count
0x030    RESTART_COUNT        RO    0             captures discarded and restarted
0x040    CAR_ENABLE           C     0             [0] carrier 0, [1] carrier 1
0x044    CAR0_FREQ            C     0             NCO word, 32 bits
0x048    CAR1_FREQ            C     0             NCO word
0x04C    CAR0_GAIN            C     0x4000        [15:0] signed gain, 14 fractional bits
0x050    CAR1_GAIN            C     0x4000        same
0x060    CFR_CTRL             C     0             [0] stage 1 enable, [1] stage 2 enable
0x064    CFR1_THRESH          C     0xFFFF        [15:0] threshold magnitude
0x068    CFR2_THRESH          C     0xFFFF        same
0x06C    CFR1_CLIP_COUNT      RO    0             stage 1 hard clips
0x070    CFR2_CLIP_COUNT      RO    0             stage 2 hard clips
0x080    DPD_CTRL             RW    0             [0] ENABLE, [1] LUT_SWAP W1, [2] BUILD W1,
                                                  [3] ADAPT W1, [4] ABORT W1,
                                                  [15:8] ITER_COUNT, [31:16] MU
0x084    DPD_GOUT             C     0x4000        [15:0] signed gain, 14 fractional bits
0x088    DPD_STATUS           RO    0x1           [0] STALE, [1] ACTIVE_VALID, [2] ENABLED,
                                                  [7:4] LAST_REJECT
0x08C    DAC_SAT_COUNT        RO    0             saturated samples
0x0A0    ADAPT_STATUS         RO    0             [2:0] PHASE, [15:8] ITERATION
0x0A4    OBS_DELAY            RW    0             [11:1] delay of the observation capture in
                                                  samples, bit 0 reads 0
0x0A8    SETTLE               RW    0x400         [19:0] settle time in cycles
0x0AC    RESTART_LIMIT        RW    4             [7:0] restarts allowed per iteration
0x0B0    SOLVE_CTRL           RW    0x10E         [4:0] LAMBDA, [10:8] PIVOT_LOG2
0x0B4    GAIN_BOUND           RW    0x8000        [17:0] static gain bound, 14 fractional bits
0x0B8    OBS_CTRL             RW    0x110         [4:0] DC_SHIFT, [8] DC_ENABLE
0x0BC    SAT_LIMIT            RW    8             [15:0] saturated samples allowed per capture
0x0C0    SILENT_LIMIT         RW    0x10000       [27:0] lowest mean capture power
0x0C4    CAPTURE_POWER        RO    0             [27:0] mean power of the last capture
0x0C8    CAPTURE_PEAK         RO    0             [27:0] peak power of the last capture
0x0CC    CAPTURE_SAT          RO    0             [15:0] saturated samples of the last capture
0x0D0    ALIGN_DELAY          RO    0             [7:0] integer delay, signed,
                                                  [31:16] fractional delay, signed, 15
                                                  fractional bits
0x0D4    ALIGN_GAIN           RO    0             I [15:0], Q [31:16], signed, 12 fractional
                                                  bits
0x0D8    ALIGN_RANGE          RO    0             [12:0] N_FIRST, [28:16] N_LAST
0x0DC    PRESCALE             RO    0             [4p+3:4p] prescale of power *p*, *p* 0 to 4
0x0E0    CYCLES_WAIT          RO    0             cycles of the last wait for transmission
0x0E4    CYCLES_CAPTURE       RO    0             cycles of the last capture
0x0E8    CYCLES_ALIGN         RO    0             cycles of the last alignment
0x0EC    CYCLES_ACCUM         RO    0             cycles of the last accumulation
0x0F0    CYCLES_SOLVE         RO    0             cycles of the last solve
0x0F4    CYCLES_BUILD         RO    0             cycles of the last build, check and swap
0x0F8    CYCLES_ITER          RO    0             cycles of the last accepted iteration
0x100    GUARD_CTRL           RW    0             [0] ENABLE, [1] MUTE W1, [2] RELEASE W1,
                                                  [4] HIST_START W1, [12:8] WINDOW_LOG2
0x104    GUARD_POWER_LIMIT    RW    0x7FFFFFFF    [30:0] mean power limit
0x108    GUARD_PEAK_LIMIT     RW    0x7FFFFFFF    [30:0] peak power limit
0x10C    GUARD_PEAK_COUNT     RW    0             [15:0] allowed peaks per window
0x110    GUARD_RAMP_STEP      RW    0x100         [14:0] gain step per pair
0x114    GUARD_STATUS         RO    0x8           [0] TRIPPED, [1] MUTED, [2] RAMPING,
                                                  [3] UNITY, [6:4] CAUSE (power, peak,
                                                  firmware)
0x118    GUARD_TRIP_COUNT     RO    0             trips
0x120    HIST_CTRL            RW    0             [4:0] HIST_SHIFT, [8] HIST_SRC
0x124    HIST_LEN             RW    0             [23:0] pairs to count
0x128    HIST_STATUS          RO    0             [0] DONE, [1] BUSY
0x12C    HIST_TS              RO    0             index of the first counted sample
0x180    HIST_BIN0..31        RO    0             [23:0] bin count, 0x180 to 0x1FC
0x1000   LUT window           WO    unknown       branch *b*, entry *e* at 0x1000 + 0x100 b + 4 e,
                                                  I [13:0], Q [29:16], bits [15:14] and
                                                  [31:30] ignored
0x2000   pulse table 1        C     unknown       tap *t* at 0x2000 + 4 t, *t* 0 to 254,
                                                  I [15:0], Q [31:16], reads the shadow
0x2400   pulse table 2        C     unknown       tap *t* at 0x2400 + 4 t
0x3000   coefficient window   see   see below     vector *u* coefficient *i* at
                                                  0x3000 + 0x100 u + 8 i, I at +0, Q at +4
0x4000   reference capture    RO    unknown       sample *n* at 0x4000 + 4 n, I [15:0], Q [31:16]
0x8000   observation capture  RO    unknown       sample *n* at 0x8000 + 4 n, I [15:0], Q [31:16]
0xC000   Gram window          RO    unknown       slice *s* of RAM word *w* at
                                                  0xC000 + 0x1000 s + 4 w, *s* 0 to 2
=======  ===================  ====  ============  ==============================================

Type C is a committed register: read-write, shadowed and committed as
described above. Addresses in the LUT window beyond the built branches or
entries, and tap 255 of the pulse windows, are not mapped.

Counters are 32-bit, saturate at their maximum, and are cleared by
CTRL.CLEAR_COUNTERS. The sample index and the timestamps wrap at 2^32.

Interrupts
~~~~~~~~~~

===  ==============  ==========================================================
bit  name            set when
===  ==============  ==========================================================
0    COMMIT_DONE     a commit is over
1    UNDERFLOW       an enabled carrier had no sample in its slot
2    CFR_CLIP        a stage hard-clipped a peak
3    DAC_SAT         a sample saturated in the predistorter
4    GUARD_TRIP      the guard tripped
5    HIST_DONE       the histogram finished
6    TABLE_ERR       a partly written pulse table was refused at a commit
7    SWAP_DONE       a LUT swap reached the predistorter output
8    ADAPT_DONE      an adaptation run ended after its last iteration
9    ADAPT_REJECT    an adaptation run or a BUILD was rejected
===  ==============  ==========================================================

``irq`` is a register that changes on the same clock edge as IRQ_STATUS and
IRQ_ENABLE, so in every cycle it is the OR of the bits that are set in both
registers in that cycle, as a read with its first access cycle there would
return them. An enabled bit set by an event at the edge that ends cycle *e*
raises ``irq`` in cycle ``e + 1``. An IRQ_ENABLE write or an IRQ_STATUS
write-one-to-clear with its setup phase in cycle *s* completes in cycle
``s + 2`` and changes ``irq`` from cycle ``s + 3`` on.

Requests that meet
------------------

=========================================================  ==================================================
case                                                       outcome
=========================================================  ==================================================
CTRL.COMMIT completes in the cycle of a frame strobe edge  the edge is not taken, the commit waits for the next
a second CTRL.COMMIT while armed or in flight              PSLVERR
committed register or table write while armed/in flight    PSLVERR
IRQ_STATUS write-one-to-clear and a new event, same cycle  the bit stays set
register read and a change in its first access cycle       the read returns the value before the change
APB transfer not complete when a reset takes effect        held, taken again in cycle 0 as a new transfer
CLEAR_COUNTERS and an event in the same cycle              the counter restarts from the events of that cycle
pulse-table write while generators read their copies       each copy takes it in a cycle without a read;
                                                           ``pready`` waits for the last copy
commit marker at a stage with a partly written table       old table stays, TABLE_ERR
peak with every generator busy or retiring                 hard clip and count
generator in its retire cycle                              not free, it is free from the next pair
LUT shadow write and LUT_SWAP                              serialized by APB, the swap copies all earlier writes
LUT_SWAP and sample lookups                                swap between two pairs, never inside one
trip condition in the pair where RELEASE takes effect      trips again
MUTE and RELEASE in one write                              PSLVERR
HIST_START while busy                                      restart with cleared bins
HIST_START while the source holds no pair                  count from the next pair, HIST_TS its index
two trips in one window (power and peak)                   one trip, both causes
ADAPT or BUILD while a run or build is active              PSLVERR
ABORT and a phase answer in the same cycle                 the answer is discarded, reject ABORTED
guard trip and a phase answer in the same cycle            the answer is discarded, reject GUARD
ABORT and a guard trip in the same cycle                   reject ABORTED
ABORT after the grant                                      swap and copy finish, then reject ABORTED
guard trip after the grant                                 swap and copy finish, next iteration rejects
``tdd_tx_on`` low in cycle *k0*                            capture discarded, restart counted
capture conditions fail after the settle time, before k0   back to WAIT, no restart
``tdd_tx_on`` low after the capture's last running cycle   no effect on the iteration
guard trip or mute during a BUILD                          no effect on the build
=========================================================  ==================================================

Adaptation
----------

Firmware starts an adaptation run by writing DPD_CTRL with ADAPT set,
ITER_COUNT iterations and the step size MU. An iteration waits for
transmission, captures the reference and the observation, aligns the
observation, accumulates the Gram matrix, solves for the coefficients, builds
the LUT into the shadow bank and swaps it in. STATUS.ADAPT_BUSY is high from
the write until the run ends with IRQ_STATUS.ADAPT_DONE after the last
iteration or with IRQ_STATUS.ADAPT_REJECT and the reason in
DPD_STATUS.LAST_REJECT. ADAPT_STATUS shows the phase and the number of
iterations accepted in the current or last run. LAST_REJECT is set to NONE
when a run or a BUILD starts.

=====  ========  ==========================================================
PHASE  name      activity
=====  ========  ==========================================================
0      IDLE      no run or build
1      WAIT      waiting for transmission, unity guard gain and the settle time
2      CAPTURE   capturing
3      ALIGN     alignment
4      ACCUM     Gram accumulation
5      SOLVE     solve and damped update
6      BUILD     LUT build and checks
7      SWAP      waiting for the swap
=====  ========  ==========================================================

Every cycle of an iteration outside IDLE is counted in exactly one of
CYCLES_WAIT to CYCLES_BUILD, BUILD and SWAP both in CYCLES_BUILD. A phase
count is written one cycle after its phase ends, and CYCLES_ITER one cycle
after the swap that accepts the iteration. When that phase or iteration ends
the run, its count is written on the same clock edge as the IRQ_STATUS bit. A
discarded capture ends its phase, so after a restart CYCLES_WAIT and
CYCLES_CAPTURE hold the last wait and capture only.

Coefficients
~~~~~~~~~~~~

The predistorter polynomial of branch *b* is
``P_b(r) = sum_o c_{b,o} (r / 2^15)^(o + e_b)`` for *o* from 0 to 3, with
``e_b = 0`` for the diagonal branches and ``e_b = 1`` for the cross-term
branches. Coefficient *i* is ``c_{b,o}`` with ``i = 4 b + o``, from 0 to
``8 M - 1``. Each coefficient is complex, with 32-bit signed I and Q and 24
fractional bits, so the identity is ``c_{0,0} = 2^24`` and every other
coefficient zero.

Three vectors are kept: ``c_cur`` (u = 0, read-only), the accepted
coefficients, ``c_new`` (u = 1, read-write), the candidate, and ``c_ls``
(u = 2, read-only), the last least-squares solution. After reset ``c_cur``
and ``c_new`` are the identity and ``c_ls`` is zero. Coefficient addresses at
or above ``8 M`` and vectors above 2 are not mapped.

Capture
~~~~~~~

A run or BUILD written while the coefficient vectors still take their reset
values keeps PHASE at IDLE, with ADAPT_BUSY or BUILD_BUSY set, until they have
them, and then enters WAIT or BUILD. ABORT in that time rejects it with
ABORTED.

In WAIT the sequencer waits until ``tdd_tx_on`` is high, GUARD_STATUS.UNITY is
set and the guard is neither tripped nor muted. UNITY is taken one cycle late,
so the condition in cycle *k* uses the value that GUARD_STATUS.UNITY had in
cycle *k - 1*, while ``tdd_tx_on``, the trip and the mute are taken in cycle
*k*. ADAPT_STATUS.PHASE changes to CAPTURE once these conditions have held for
SETTLE + 1 cycles in a row, and the capture starts in cycle *k0*, the first
cycle in which PHASE reads CAPTURE and the predistorter's branch-sum output *v*
holds a valid pair. CAPTURE_TS is set to the index of the lane-0 sample of
that pair, which is the value of SAMPLE_COUNT in cycle *k0*. If the
conditions fail before *k0*, the iteration returns to WAIT without a restart.

With ``D = OBS_DELAY / 2`` and ``W = CAPTURE_LEN / 2``, the reference capture
stores the pairs of *v* of cycles *k0* to ``k0 + W - 1``, and the observation
capture stores the pairs on ``obs_data`` of cycles ``k0 + D`` to
``k0 + D + W - 1``. The pair of the *w*-th of these cycles is word *w* of its
capture RAM, so observation sample *n* is taken OBS_DELAY samples after
reference sample *n*. The capture is running from cycle *k0* to cycle
``k0 + D + W - 1``.

If ``tdd_tx_on``, ``obs_valid`` or the valid of *v* is low in a cycle *X* in
which the capture is running, the capture is discarded and the restart is made
in cycle ``X + 1``. PHASE reads WAIT from cycle ``X + 2``, where the settle
time starts again, so the next capture starts in cycle ``X + SETTLE + 3`` at
the earliest, and RESTART_COUNT shows the restart from cycle ``X + 3``. An
ABORT that completes in cycle ``X + 1``, or TRIPPED first set in that cycle,
rejects the run without counting the restart. The restart that would be the
(RESTART_LIMIT + 1)-th of the iteration rejects it with RESTART_LIMIT
instead.

DC removal. A DC estimate ``d`` per component, with 16 fractional bits, is
zero after reset and held at zero while OBS_CTRL.DC_ENABLE is low. Otherwise
every valid observation pair ``(y0, y1)`` of a cycle in which no capture is
running updates it once, per component:

``d <- d + (((y0 + y1) 2^15 - d) >> DC_SHIFT)``

with an arithmetic shift. The update by the pair of cycle *c* applies from
the pair of cycle ``c + 1`` on. An OBS_CTRL write that completes in cycle *w*
applies its DC_SHIFT and DC_ENABLE to the update by the pair of cycle *w*
already. The estimate stays frozen while a capture runs. A capture that is
not discarded runs last in cycle ``k0 + D + W - 1``. A discarded capture
runs last in the cycle in which it is discarded (the running cycle with ``tdd_tx_on``, ``obs_valid`` or the valid
of *v* low). A capture ended by ABORT runs last in the cycle in which the
DPD_CTRL write completes, and one ended by a guard trip or MUTE in the first
cycle in which GUARD_STATUS.TRIPPED is set. In every case the pair of the
next cycle, when valid, is the first to update the estimate again. A capture
that is armed but has not reached *k0* is not running and freezes nothing.
A stored observation sample is ``sat(y - round(d, 16))`` per component,
with the rounding of the transmit path and symmetric saturation to -8191 to
8191, sign-extended to 16 bits in the capture RAM.

An observation sample is saturated when its raw I or Q is -8192, -8191 or
8191. CAPTURE_SAT counts the saturated samples among the CAPTURE_LEN stored
ones, ``CAPTURE_POWER = (sum y_I^2 + y_Q^2) >> log2(CAPTURE_LEN)`` and
CAPTURE_PEAK is the largest ``y_I^2 + y_Q^2``, both on the stored samples. The
three registers are cleared in cycle *k0* and hold their final values from
the end of the capture until the next capture starts. A capture with
``CAPTURE_SAT > SAT_LIMIT`` rejects the iteration with SATURATED, and
otherwise one with ``CAPTURE_POWER < SILENT_LIMIT`` with SILENT. Alignment
starts six cycles after cycle ``k0 + D + W - 1``, and PHASE reads ALIGN from
that cycle, ``k0 + D + W + 5``. A capture that starts in its first CAPTURE
cycle therefore counts ``D + W + 5`` cycles in CYCLES_CAPTURE.

Alignment
~~~~~~~~~

Alignment estimates the delay of the observation against the reference,
resamples the observation at that delay and scales it by a complex gain. The
result ``y'`` has 16-bit I and Q and replaces the observation capture in place,
so that ``y'[n]`` lines up with ``v[n]``. Below, *N* is CAPTURE_LEN, ``v[n]``
and ``y[n]`` are the reference and observation samples for *n* from 0 to
N-1, and ``round`` and ``sat`` are the operations of the transmit path, applied
per component.

Integer delay. The envelope measure of a sample with components *I* and *Q* is
``M = max(|I|, |Q|) + floor(min(|I|, |Q|) / 4) + floor(min(|I|, |Q|) / 8)``.
The envelopes are ``e_v[n] = floor(M(v[n]) / 16)`` and
``e_y[n] = floor(M(y[n]) / 4)``, both at most 12 bits, with ``e_y[n] = 0``
outside 0 to N-1. For every lag *d* from -64 to +64 the correlation is

``C(d) = sum e_v[m] e_y[m + d]`` for *m* from 64 to N-65,

so every lag sums over the same reference samples. The integer delay *D* is
the lag with the largest ``C(d)``, and of equal values the lowest lag is
taken. A positive *D* means that the observation is late. When *D* is -64 or
+64, alignment rejects the iteration with ALIGN_RANGE and leaves the
observation capture unchanged.

Fractional delay. With ``a = C(D-1)``, ``b = C(D)`` and ``c = C(D+1)``, the
vertex of the parabola through the three values is

``r = floor((floor(|c - a| 2^16 / (2 (2b - a - c))) + 1) / 2)``

and the fraction is ``delta = r`` when ``c >= a`` and ``-r`` otherwise. The
divisor is positive because *b* is larger than *a* and not smaller than *c*,
so *delta* lies from -2^14 to +2^14 and has 15 fractional bits. The delay of
the observation is ``D + delta / 2^15`` samples. For the filter it is split
into a base ``B = D`` and a position ``mu = delta`` when *delta* is
non-negative, and ``B = D - 1`` and ``mu = delta + 2^15`` otherwise, so *mu*
lies from 0 to 2^15 - 1.

Farrow filter. Tap *k* of the 8-tap filter is a cubic in *mu* with the
coefficients ``F[k][p]`` of the table below, 18-bit signed integers with 16
fractional bits. The taps are evaluated once, on integers, by Horner's rule:
``h_k = F[k][3]``, then ``h_k = F[k][p] + floor((h_k mu + 2^14) / 2^15)`` for
*p* = 2, 1, 0. Every ``h_k`` and every intermediate value fits 18 bits. The
filtered observation is

``f[n] = sat(round(sum h_k y[n + B - 3 + k], 15))`` for *k* from 0 to 7

for *n* from ``n_first = max(0, 3 - B)`` to ``n_last = min(N - 1, N - 5 - B)``,
the samples whose taps all lie in the capture, and ``f[n] = 0`` for the other
*n*. Note that *f* carries one more fractional bit than *y*.

===  ======  =======  =======  =======
k    p = 0   p = 1    p = 2    p = 3
===  ======  =======  =======  =======
0    11      -1349    1657     -310
1    -76     10299    -13536   3251
2    169     -46783   69614    -22882
3    65405   -10344   -109657  54557
4    -39     65987    54013    -54557
5    117     -23798   968      22882
6    -61     7018     -3782    -3251
7    10      -1035    727      310
===  ======  =======  =======  =======

The table is a least-squares fit of the filter response to the ideal delay
over *mu* from 0 to 1 and normalized frequencies up to 0.2, weighted ten times
up to 0.07, made by ``rtl/gen/hmp_align_farrow.py``. Its worst error is
-56.7 dB up to 0.2 and -88.5 dB up to 0.07.

Gain. Over all *n*, ``P = sum (f_I^2 + f_Q^2)``, ``X_I = sum (v_I f_I + v_Q f_Q)``
and ``X_Q = sum (v_Q f_I - v_I f_Q)``, so that *X* is ``sum v conj(f)``. Each
component ``g_c`` of the gain, with 12 fractional bits, is 0 when *P* is 0.
Otherwise its magnitude is 32767 when ``|X_c| >= 8P``, and else
``min(32767, floor((floor(|X_c| 2^13 / P) + 1) / 2))``, with the sign of
``X_c``. The aligned observation is

``y'_I[n] = sat(round(g_I f_I[n] - g_Q f_Q[n], 12))``,
``y'_Q[n] = sat(round(g_I f_Q[n] + g_Q f_I[n], 12))``,

which is zero outside ``n_first`` to ``n_last``.

Results. ALIGN_DELAY holds *D* and *delta*, ALIGN_GAIN holds ``g_I`` and
``g_Q``, and ALIGN_RANGE holds ``n_first`` and ``n_last``. *D* is written when
the lag search ends, also when it rejects, *delta* and the range after the fit
and the gain at the end, and all of them hold until the next alignment. After
an ALIGN_RANGE reject the other fields keep the values of the last alignment.
An abort during alignment leaves the results and the observation capture
undefined. Alignment takes the same number of cycles for every capture of a
given length, which must be at most 60,000 at the default length.

Accumulation and solve
~~~~~~~~~~~~~~~~~~~~~~

With ``r[n] = floor(sqrt(y'_I^2 + y'_Q^2))`` the basis is

* ``phi_{m,o}[n] = y'[n-m] (r[n-m] / 2^15)^o`` for the diagonal branch *m*,
* ``phi_{M+j,o}[n] = y'[n] (r[n-j-1] / 2^15)^(o+1)`` for the cross-term
  branch ``M + j``,

with *m* and *j* from 0 to M-1 and *o* from 0 to 3. Row *n* is used when
``n - M >= n_first`` and ``n <= n_last``. With ``Phi`` the matrix of the
basis over these rows, ``G = Phi^H Phi`` and the reference samples ``v[n]`` of
the same rows as integers, the solve computes

``c_ls = argmin ||v - Phi c||^2 + 2^-LAMBDA sum_i G_ii |c_i|^2``

which is the least-squares solution of ``Phi`` stacked with the loading rows
``sqrt(2^-LAMBDA G_ii)`` and *v* stacked with zeros. For LAMBDA from 0 to 16
the result must lie within -40 dB normalized error of the double-precision
solution of the same problem, ``|c_ls - c_ref|^2 <= 10^-4 |c_ref|^2``. A
larger LAMBDA loads the problem less, and the error of the scaled basis then
grows with it, so no bound is given there. Then

``c_new = c_cur + ((c_ls - c_cur) MU) >> 15``

per component, exactly and with an arithmetic shift, so MU has 15 fractional
bits.

The solve factors the loaded matrix as ``L D L^H``. A pivot ``d_i`` rejects
the iteration with reason PIVOT when ``d_i < PIVOT_FACTOR 2^-LAMBDA G_ii``,
with ``PIVOT_FACTOR = 2^PIVOT_LOG2``, and also when ``d_i`` is not positive,
which a basis that is zero over the capture gives. The loaded pivot of a
positive semidefinite matrix is never below ``2^-LAMBDA G_ii``, so the limit
must be a multiple of the loading term to be reachable. A rejected solve
leaves ``c_cur``, ``c_new`` and ``c_ls`` as they were, and an aborted one may
leave ``c_ls`` and ``c_new`` partly written.

The defaults LAMBDA = 14 and PIVOT_LOG2 = 1 come from the solve's unit
testbench on Gram matrices of 4,096-sample captures with the default build.
The worst normalized error against the double-precision solution was -63.7 dB
for wideband captures and -57.3 dB for narrowband ones at LAMBDA 14, and
-45.0 dB for narrowband ones at LAMBDA 16, so 14 is the largest value with a
margin of 10 dB. At LAMBDA 14 the smallest pivot over its loading term was 17
for wideband and 5.0 for narrowband captures and 1.05 for a constant-envelope
capture, whose orders are collinear, so a factor of 2 rejects the last and
passes the others.

``c_ls`` is ``c_i`` rounded half up to 24 fractional bits, per component.

Coefficient range. Every component of ``c_ls`` and ``c_new`` must fit the
32-bit coefficient format, -2^31 to 2^31 - 1, which is -128 to just below
+128. The check is made on ``c_i`` after the rounding to 24 fractional bits,
so the compared integer is the value that ``c_ls`` would hold, and on the
exact result of the damped update above, before it is stored. When any
component of either vector lies outside the range, the solve rejects the
iteration with COEF_RANGE and leaves ``c_cur``, ``c_new``, ``c_ls`` and the
active LUT as they were. Nothing is saturated or clipped. A solution that does
not fit the format would give wrong coefficients, and a damped step past the
limit would move away from the fitted inverse. Because ``c_ls`` is only
specified to within the error bound above, a model decides the first check
from the double-precision solution, and a component whose reference lies
within that bound of -128 or +128 may go either way. The second check is
exact from ``c_ls`` and ``c_cur`` as read through the coefficient window. A
PIVOT reject comes first, because the factorization ends before any
coefficient is formed.

A solve answers its start with done or reject within
``T_solve = (2 N^3 + 39 N^2 + 1135 N + 372) / 6`` cycles, counted from the
cycle of the start to the cycle of the answer, with ``N = 8 M`` coefficients.
That is 23,694 cycles in the default build (M = 4), 12,954 at M = 3 and 6,118
at M = 2. The bound counts every result write as a lost issue slot, so a solve
that passes takes fewer cycles, the same number for every Gram matrix of a
build: 23,563 in the default build, which CYCLES_SOLVE reads as 23,564. A
PIVOT or COEF_RANGE reject answers earlier.

The accumulation works on a scaled basis ``phi~_i``, a 20-bit integer per
component that approximates ``phi_i 2^E_k``. Here *k* is the power of
``r`` in ``phi_i`` (``o`` for a diagonal branch, ``o + 1`` for a cross-term
branch) and ``E_k`` from 0 to 15 is PRESCALE field *k*. The scales follow from
the peak magnitude ``R``, the largest ``r[n]`` for ``n_first <= n <= n_last``,
and from *L*, the bit length of ``max(R, 1)``:

* ``u = r 2^(19 - L)``, the magnitude normalized below ``2^19``,
* ``rho_0 = 2^18``, ``rho_1 = u`` and ``rho_k = round(rho_(k-1) u, 19)`` for
  *k* from 2 to 4,
* ``c_0 = 18`` and ``c_k = 19 + k (15 - L)`` for *k* from 1 to 4,
* ``E_k = min(15, max(0, 19 + c_k - B_k))``, where ``B_k`` is the bit length of
  ``(R + 1) rho_k`` taken at ``r = R``,
* ``t_k = c_k - E_k``,
* ``h_k = min(4, max(0, 3 + c_k - B_k))``, the headroom of power *k*.

``round(a, s)`` is the rounding of the transmit path, ``round(a, 0) = a``. The
scaled basis of a sample *y* with the powers ``rho_k`` of a magnitude is
``sat(round(y rho_k, t_k))`` per component, where ``sat`` clamps to -524287
and 524287:

* ``phi~_{m,o}[n]`` takes ``y'[n-m]`` and the powers of ``r[n-m]``,
* ``phi~_{M+j,o}[n]`` takes ``y'[n]`` and the powers of ``r[n-j-1]``, with
  ``k = o + 1``.

Because ``|y'| < R + 1`` and ``rho_k`` grows with ``r``, the largest component
of power *k* lies in ``[2^17, 2^19)`` unless ``E_k`` was clamped. A headroom
above zero means that ``E_k`` was clamped at 15 with ``h_k + 1`` bits or more
to spare, so every component of power *k* is then at most ``2^(18 - h_k)`` in
magnitude, and in every case below ``2^(19 - h_k)``. A silent range
(``R = 0``) gives ``E_k = 15`` and a zero basis.

The Gram RAM holds, for ``p <= q``, the word

``G~_pq = round(sum round(conj(phi~_p) phi~_q, 4 - e_pq), e_pq)``

at word ``p N - p (p - 1) / 2 + (q - p)``, with ``N = 8 M``, and the cross
vector ``round(sum conj(phi~_p) v, 2)`` at word ``528 + p``, each as a complex
48-bit integer (I in bits 47 to 0, Q in bits 95 to 48). The sums run over the
rows and every rounding applies per component. The word's exponent is
``e_pq = min(4, h_kp + h_kq)``, with ``k_p`` and ``k_q`` the powers of ``r`` in
``phi_p`` and ``phi_q``, so a word of two bases with four bits of headroom
between them is the exact sum rounded once, and a word of two bases that were
not clamped is the sum of its products each rounded by 4. The bound on the
components above keeps every sum of rounded products, and every cross-vector
sum, inside the signed 48-bit range, so each is accumulated in 48 bits and
never wraps. Rounding every product of the full-scale bases instead of their
sum moved the worst error against the double-precision solution of the
capture by at most 0.6 dB either way in the solve's unit testbench (default
build, LAMBDA 0 to 16), while the exact sums keep the small words of clamped
high orders, which hold a few LSB at low drive levels, from turning the loaded
matrix indefinite. When no row is valid (``n_last < n_first + M``) every entry
and cross-vector word is zero. The solve returns ``c_i = c~_i 2^(E_k - 2)`` from
the solution ``c~`` of the scaled problem. The solve factors the loaded matrix
in place and overwrites every Gram and cross-vector word, and the Gram window
is busy whenever the RAM holds ``G~``, so the window never shows ``G~``.
Coefficient vector *u* is held at words ``560 + 32 u + i``, I in bits 31 to 0
and Q in bits 63 to 32. The other words of the RAM hold no defined value.

The Gram window shows slice *s* of word *w* as bits ``32 s + 31`` to
``32 s``:

=====  ==========================================================
slice  contents of a Gram or cross-vector word
=====  ==========================================================
0      I [31:0]
1      I [47:32] in bits 15 to 0, Q [15:0] in bits 31 to 16
2      Q [47:16]
=====  ==========================================================

A coefficient word shows I in slice 0 and Q in slice 1.
After reset the 96 vector words take their reset values one at a time, one
word in each cycle from cycle 0 on in which no window access holds the Gram
RAM. A window access holds it from the cycle after its first access cycle, a
read for three cycles and a refused write for two, so without window
accesses the vectors have their reset values from cycle 96. Until then a read
of a vector word, through either window, returns its reset value, and a
coefficient write that is judged before then gets PSLVERR (APB).

LUT build
~~~~~~~~~

The build evaluates every branch polynomial of ``c_new`` at one point ``x``
per grid entry *i*, by Horner's rule, on integers with 24 fractional bits and
arithmetic shifts:

* ``a = c_{b,3}``, then ``a = c_{b,o} + ((a x) >> 15)`` for *o* = 2, 1, 0,
* for a cross-term branch once more ``a = (a x) >> 15``,
* the entry is ``e_b[i] = round(a, 12)``, per component, with the rounding of
  the transmit path.

In an adaptation run the point is ``x = min(i S, H)``. ``S`` is the grid step
of the predistorter section, ``R`` is the peak magnitude of the aligned capture
that the accumulation of the same iteration measured for its prescales, and
the hold point is ``H = R + floor(R K / 8)``, an integer that is not rounded to
the grid. The margin ``K`` is given in eighths of ``R`` and is 2 in every
build (LUT_HOLD_MARGIN_EIGHTHS in the RTL package and the model), so
``H = R + floor(R / 4)``. A build started by DPD_CTRL.BUILD evaluates at
``x = i S``. The fitted polynomial is only known up to about ``R``, and at a
low drive level it grows quickly above it, so every grid point above ``H``
takes the value at ``H`` and the LUT holds that value beyond. Every segment
below the one that contains ``H`` interpolates between values of the
polynomial at its own grid points, and that segment interpolates toward the
value at ``H``. The margin is needed because transmit peaks after a capture
exceed the peak of the capture.

The entries are signed 14-bit values with 12 fractional bits (the LUT format
of the predistorter). If any component of any entry lies outside -8192 to
8191, the build rejects with LUT_OVERFLOW. Otherwise, if
``16 (s_I^2 + s_Q^2) > GAIN_BOUND^2`` at any grid point, with
``s = sum_b e_b[i]`` at 12 fractional bits and GAIN_BOUND at 14, it rejects
with GAIN_BOUND. Both checks apply to the entries as built, so in a run they
see the held values above ``H``. A build that passes has written
``L_b[i] = e_b[i]`` into the shadow bank of every branch and clears the stale
mark. A build that rejects has also written every entry, the low 14 bits of
each component, and marks the shadow bank stale, as does an abort at any time
before the grant. The sequencer then grants the swap, the shadow bank is
copied into the active bank as for LUT_SWAP (SWAP_TS, SWAP_DONE), and
``c_cur`` takes ``c_new``. The grant is the point at which an iteration is
accepted. In a run it is made in the last cycle in which ADAPT_STATUS.PHASE
reads BUILD, and PHASE reads SWAP from the next cycle until the swap and the
copy are made.

A write of DPD_CTRL with BUILD set runs the same build from ``c_new`` as
firmware wrote it, followed by the grant, the swap and the copy into
``c_cur``. STATUS.BUILD_BUSY is high until the copy is made. A failing BUILD
raises IRQ_STATUS.ADAPT_REJECT with its reason, and a passing one ends with the
swap. A rejected BUILD leaves ``c_cur`` unchanged, so it never reaches a later
damped update. Firmware builds the identity LUT this way before it sets
DPD_CTRL.ENABLE.

Rejects and aborts
~~~~~~~~~~~~~~~~~~

A reject ends the run. The shadow bank is marked stale when the reject or
abort comes during the build, and is left as it was otherwise. Neither the
swap nor the copy into ``c_cur`` happens, so a rejected update never reaches
the actuator.

A guard trip or a firmware mute rejects the iteration with GUARD when
GUARD_STATUS.TRIPPED is set in any cycle from the start of WAIT to the grant
cycle, that cycle included. A MUTE write that completes in the cycle before
the grant therefore rejects, and one that completes in the grant cycle does
not. A trip or mute whose TRIPPED is first set in the first SWAP cycle or
later leaves the swap and the acceptance of that iteration unchanged, and
rejects the next iteration when its WAIT starts. Trips and mutes have no
effect on a BUILD.

A write of DPD_CTRL with ABORT set stops a running phase within 64 cycles and
rejects the run or build with ABORTED. ABORT after the grant lets the swap and
the copy into ``c_cur`` finish, so that iteration is accepted and counted in
ITERATION, and then rejects the run with ABORTED. ABORT with no run or build
active has no effect.

ABORT takes precedence over a guard trip in the same cycle, and both take
precedence over a phase's answer, the end of a capture or a restart in that
cycle, so the answer is discarded. The windows become free and
IRQ_STATUS.ADAPT_REJECT is set only after the running phase has stopped.

Windows and refusals
~~~~~~~~~~~~~~~~~~~~

The capture windows show the reference capture and the observation capture
(``y'`` after alignment, the stored observation before it), 16-bit I and Q,
sign-extended from 14 bits before alignment. Samples at or above CAPTURE_LEN
are not mapped. The Gram window shows the words of the Gram RAM as the solve
left them. The capture windows are busy during a run, and the Gram and coefficient windows during a
run or build, because the build reads ``c_new`` from the Gram RAM and writes
``c_cur`` into it. A busy window answers PSLVERR, and so does a write to a
read-only window. Window reads are held with wait states until the owner
answers, within the limit of the APB section.

While a run or build is active, writes of OBS_DELAY, SETTLE, RESTART_LIMIT,
SOLVE_CTRL, GAIN_BOUND, OBS_CTRL, SAT_LIMIT and SILENT_LIMIT and writes to the
LUT window get PSLVERR, so a run works with one set of settings. A DPD_CTRL
write during a run or build that is not refused changes ENABLE and leaves
ITER_COUNT and MU unchanged.

A DPD_CTRL write gets PSLVERR, with no side effect at all, when:

* ADAPT is set while a run or build is active, or with ITER_COUNT zero,
* BUILD is set while a run or build is active,
* two or more of LUT_SWAP, BUILD and ADAPT are set,
* ABORT is set together with LUT_SWAP, BUILD or ADAPT,
* LUT_SWAP is set against the LUT swap rules.

ABORT may be written alone or with ENABLE.

Reject reasons
~~~~~~~~~~~~~~

=====  ===============  ======================================================
code   reason           cause
=====  ===============  ======================================================
0      NONE             no reject
1      SATURATED        the capture saturated
2      SILENT           the capture was near silent
3      RESTART_LIMIT    a capture was discarded once more than RESTART_LIMIT
4      ALIGN_RANGE      the correlation peak lay at the end of the lag range
5      PIVOT            an ill-conditioned pivot
6      GAIN_BOUND       the LUT gain bound was exceeded
7      GUARD            a guard trip or mute during the iteration
8      ABORTED          DPD_CTRL.ABORT
9      LUT_OVERFLOW     a branch entry exceeded the LUT format
10     COEF_RANGE       ``c_ls`` or ``c_new`` exceeded the coefficient format
=====  ===============  ======================================================
