Hampstead-DFE interface specification
======================================

Hampstead-DFE is a synchronous block with one clock, ``clk``, at 76.8 MHz and
one synchronous active-low reset, ``rst_n``, which the integrator delivers
already synchronized to ``clk``. Every input is sampled on the rising edge of
``clk``. There is one clock domain, so a reset always resets the whole block.

This document defines everything that can be observed at the ports and in
the registers. The arithmetic is defined exactly, so a reference model
written from this document is bit-exact with the design.

Terms
-----

Cycle *k* is the interval that ends with rising edge *k*. A signal is
"sampled high in cycle *k*" when it is high at edge *k*. Cycle 0 is the first
cycle after reset: ``rst_n`` was sampled low at the edge that began it and is
high during it. Every register holds its reset value during cycle 0.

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
rst_n              in   1      synchronous reset, active low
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

While ``rst_n`` is sampled low, ``pready``, ``pslverr``, ``irq``, both
``tready`` outputs and ``dac_valid`` are low, ``prdata`` and ``dac_data`` are
zero and ``pa_mute`` is high. No port accepts a transfer in a cycle whose
ending edge samples ``rst_n`` low.

In cycle 0 the outputs hold their reset values, except that ``pa_mute`` is
low. An APB access whose setup phase is cycle 0 completes normally in cycle 1.
Both carriers are disabled after reset, so ``tready`` stays low until a commit
enables a carrier. All registers take the reset values given in the register
map, the transmit path holds zeros and every counter is zero. The LUT banks
and the pulse tables are RAM and latch arrays without reset, so their contents
are unknown, and the status bits LUT_STALE, LUT_ACTIVE_VALID and TABLE_VALID
record that.

A reset in the middle of traffic drops every sample in flight. Carrier samples
offered during reset are not accepted, and a transfer offered in cycle 0 is
not accepted either, because ``tready`` is low.

Carrier inputs
--------------

A cadence counter counts cycles modulo five, with value 0 in cycle 0. The
cycles where the counter is 0 or 2 are accept slots. Composite sample *c* is
formed from the slot numbered *c*, counting slots from cycle 0, so even *c*
falls on counter value 0. Both carriers share the slots.

An enabled carrier drives ``tready`` high in its slots and low elsewhere. A
transfer happens when ``tvalid`` and ``tready`` are both high. If ``tvalid`` is
low in a slot, the carrier sample is zero, the carrier's underflow counter
increments and IRQ_STATUS.UNDERFLOW is set. A disabled carrier holds
``tready`` low and its sample is zero, without an underflow. With
NUM_CARRIERS set to 1, carrier 1 is always disabled.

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

The channel filter, the interpolator and the quarter-wave sine table are
constants generated by ``rtl/gen/hmp_coef.py`` and committed as
``rtl/hmp_coef_pkg.sv``, with the same values in ``dv/model/hmp_coef.h`` for
the reference model. Filter coefficients are 18-bit signed integers with 17
fractional bits.

=====================  ===============================================================
table                  content
=====================  ===============================================================
``CHAN_COEF[k]``       channel filter, ``CHAN_TAPS`` taps, odd length, symmetric
``INTERP_COEF[k]``     interpolator, ``5 * INTERP_PHASE_TAPS`` taps, symmetric
``SINE_QUARTER[i]``    ``round(32767 sin(2 pi (i + 0.5) / 4096))`` for *i* from 0 to 1023
``RSQRT_SEED[i]``      ``round(65536 / sqrt((i + 0.5) / 256))`` for *i* from 64 to 255
=====================  ===============================================================

The channel filter passes an 18 MHz occupied carrier at 30.72 Msample/s
(passband edge 9 MHz, stopband edge 11 MHz). The interpolator passes the
composite band of ±13.5 MHz at 153.6 Msample/s and stops from 17.22 MHz, the
lowest image frequency.

Carrier path
~~~~~~~~~~~~

For carrier *q* with input sample ``x_q[c]`` (zero when disabled or
underflowed):

* filter: ``a_q[c] = sat(round(sum_k CHAN_COEF[k] x_q[c-k], 17))`` per
  component, with ``x_q[c] = 0`` for every *c* before reset ended,
* phase: ``ph_q[c] = (ph_q[c-1] + f_q[c]) mod 2^32`` with ``ph_q[-1] = 0``,
  where ``f_q[c]`` is the frequency word in force for composite sample *c*,
* sine and cosine: with ``u = ph[31:20]``, quadrant ``u[11:10]`` and index
  ``i = u[9:0]``, ``sin(u)`` is ``SINE_QUARTER[i]``, ``SINE_QUARTER[1023-i]``,
  ``-SINE_QUARTER[i]`` and ``-SINE_QUARTER[1023-i]`` in quadrants 0 to 3, and
  ``cos(u) = sin((u + 1024) mod 4096)``,
* mixer: ``m_I = sat(round(a_I cos - a_Q sin, 15))`` and
  ``m_Q = sat(round(a_I sin + a_Q cos, 15))``, a shift to the positive
  frequency ``f 76.8 MHz * 2/5 / 2^32``,
* gain and sum: ``s[c] = sat(round(g_0[c] m_0[c] + g_1[c] m_1[c], 14))`` per
  component, where ``g_q`` is the signed 16-bit carrier gain (16384 is unity).
  With NUM_CARRIERS set to 1 the second term is absent.

The table is sampled at half-step offsets, so even frequency word 0 applies a
constant rotation of half a table step (0.044 degrees). The phase accumulators
step in every slot whether the carrier is enabled or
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
composite sample is constant in every mode. Its value is printed by
``hmp_sim``.

The composite is formed at 30.72 Msample/s, so the occupied bands of the
carriers after their NCO offsets must lie within ±13.5 MHz (for example one
18 MHz carrier at 0 Hz, or two 9 MHz carriers at ±6 MHz). Outside that limit
the carriers fold onto each other. Nothing in the block checks this limit.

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
2. Seed: ``y0 = RSQRT_SEED[P >> 24]`` for the table index from 64 to 255,
   from the table of that name.
3. One Newton step: ``m = P >> 16``, ``s = (y0 y0) >> 16``,
   ``t = (m s) >> 16``, ``u = 3 * 65536 - t``, ``y1 = (y0 u) >> 17``.
4. ``q = min((T y1) >> (16 - k), 65535)``.

The clip value is ``clip_I = round(x_I q, 16)`` and ``clip_Q = round(x_Q q,
16)`` on signed products, and the pulse amplitude is ``c = x - clip``.

Peaks are allocated in sample order to the lowest-numbered free pulse
generator. A generator given the peak in pair *j* is free again for a peak in
pair ``j + 129`` or later. A peak that finds no free generator is hard-clipped:
``x[n]`` is replaced by its clip value, no pulse is started, the stage's clip
counter increments and IRQ_STATUS.CFR_CLIP is set.

The pulse table ``h[t]``, *t* from 0 to 254, holds complex taps with 15
fractional bits, centred on tap 127. With ``x'`` the input after hard
clipping, the stage output is

``out[n] = sat(round(x'[n] 2^15 - sum c_e h_e[n - n_e + 127], 15))``

per component, the sum taken over every allocated peak *e* at sample ``n_e``
with ``|n - n_e| <= 127``, using the table ``h_e`` in force at sample ``n_e``.
The complex product ``c h`` is exact.

Predistorter
~~~~~~~~~~~~

The actuator input is the stage-2 output ``x[n]``, with ``x[n] = 0`` before
reset ended. The magnitude is ``r[n] = floor(sqrt(x_I^2 + x_Q^2))``, exact,
from 0 to 46340.

Each branch *b* from 0 to 2M-1 has LUT_ENTRIES complex entries ``L_b[i]``,
signed 16-bit I and Q with 14 fractional bits. Entry *i* belongs to the
magnitude ``i S`` with ``S = 2^s`` and ``s = 15 - log2(LUT_ENTRIES)``. The
interpolated value for magnitude *r* is

* ``rc = min(r, (LUT_ENTRIES - 1) S)``,
* ``i = min(rc >> s, LUT_ENTRIES - 2)`` and ``f = rc - i S``, from 0 to *S*,
* ``Lint_b(r) = L_b[i] + round((L_b[i+1] - L_b[i]) f, s)`` per component.

Branches 0 to M-1 are the diagonal branches and M to 2M-1 the cross-term
branches. The branch sum is

``A[n] = sum_m x[n-m] Lint_m(r[n-m]) + x[n] sum_j Lint_{M+j}(r[n-j-1])``

with *m* and *j* from 0 to M-1, as an exact complex integer sum, and

* ``v[n] = sat(round(A[n], 14))``,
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

The branch sum *v* is the reference for the adaptation capture.

Guard
~~~~~

The guard applies a gain ``g`` from 0 to 16384 to each pair:
``dac[n] = sat(round(z[n] g, 14))``, so at unity the DAC word is *z*. ``g``
changes between pairs only.

When GUARD_CTRL.ENABLE is set, the guard measures ``p[n] = z_I^2 + z_Q^2``
over windows of ``2^W`` samples (``W`` is GUARD_CTRL.WINDOW_LOG2, from 1 to
20), taken back to back from the pair in which ENABLE was set or the last
RELEASE took effect.

* Power trip: at the end of a window, ``(sum p) >> W`` is compared with
  GUARD_POWER_LIMIT, and the guard trips when it is greater.
* Peak trip: the samples with ``p > GUARD_PEAK_LIMIT`` are counted in each
  window, and the guard trips in the pair in which the count first exceeds
  GUARD_PEAK_COUNT.

A trip in pair *j* sets GUARD_STATUS.TRIPPED with its cause, increments
GUARD_TRIP_COUNT and sets IRQ_STATUS.GUARD_TRIP. From pair ``j + 1`` on,
``g`` falls by GUARD_RAMP_STEP per pair, to no less than zero. ``pa_mute`` rises
in the cycle in which the first pair with ``g = 0`` is on ``dac_data``. While
tripped, no further trip is counted. A write of GUARD_CTRL.MUTE does the same
as a trip, with cause FIRMWARE and without a count.

A write of GUARD_CTRL.RELEASE clears TRIPPED and the cause and drops
``pa_mute`` in the next cycle. The pair that enters the guard in the cycle
after the write starts the new measurement window, and it is also the first
pair whose gain is raised: ``g`` holds until that pair and then rises by
GUARD_RAMP_STEP per pair up to 16384. RELEASE while not tripped has no
effect. A trip condition met in the pair in which RELEASE takes effect trips
again, so the gain falls from the next pair.

Histogram
~~~~~~~~~

HIST_CTRL selects the source (``HIST_SRC`` 0 for the stage-2 CFR output,
1 for the DAC output) and the bin shift. A write of GUARD_CTRL.HIST_START
clears the 32 bins and counts the next ``2 HIST_LEN`` samples of the source.
Sample *n* goes to bin ``min(p[n] >> HIST_SHIFT, 31)``, with *p* its power.
Bins are 24-bit and saturate. When the last sample is counted, HIST_DONE is
set in HIST_STATUS and IRQ_STATUS, and the bins hold until the next
HIST_START. HIST_TS gives the index of the first counted sample. HIST_START
while busy restarts the histogram.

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
copy is made, SWAP_TS is set when the first new-bank sample leaves the
predistorter, and IRQ_STATUS.SWAP_DONE is set at that time.

The shadow bank is stale after reset. It stays stale until every entry of
every branch has been written since it became stale. LUT_SWAP gets PSLVERR
while the shadow is stale, and once adaptation exists, while a run or build
is active. LUT_ACTIVE_VALID is set by the first swap. A write that sets
DPD_CTRL.ENABLE while LUT_ACTIVE_VALID is low gets PSLVERR.

DPD_CTRL.ENABLE takes effect between two pairs, at the same latency in both
modes. The enable is taken with each pair at the stage that reads the LUTs, so
every enabled pair was looked up after the write, and never from a bank older
than the last swap that completed before it.

APB
---

The slave follows APB4. Registers answer with no wait state: ``pready`` is
high in the first access cycle. The LUT window answers within two cycles, and
the pulse-table windows within 130 cycles. ``prdata`` is zero except in the
completing cycle of a read.

PSLVERR is given, always with no side effect at all, for:

* an address that is not mapped, or not 4-byte aligned,
* a write with ``pstrb`` other than ``4'b1111``,
* a write to a read-only register, or a read of the LUT window,
* a committed register, pulse-table word or CTRL.COMMIT written from arming
  until the commit is over,
* DPD_CTRL writes against the LUT swap rules above,
* DPD_CTRL with BUILD or ADAPT set, and GUARD_CTRL with both MUTE and RELEASE
  set,
* a register or window marked "not built" below.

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
                                                  predistorter in the cycle of the read
0x01C    COMMIT_TS            RO    0             index of the last marked sample
0x020    SWAP_TS              RO    0             index of the first sample of the last swap
0x024    CAPTURE_TS           RO    0             not built
0x028    UNDERFLOW0           RO    0             carrier 0 underflow count
0x02C    UNDERFLOW1           RO    0             carrier 1 underflow count
0x030    RESTART_COUNT        RO    0             not built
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
0x0A0    adaptation block     -     -             0x0A0 to 0x0FF, not built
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
                                                  I [15:0], Q [31:16]
0x2000   pulse table 1        C     unknown       tap *t* at 0x2000 + 4 t, *t* 0 to 254,
                                                  I [15:0], Q [31:16], reads the shadow
0x2400   pulse table 2        C     unknown       tap *t* at 0x2400 + 4 t
0x3000   coefficient window   -     -             0x3000 to 0x3FFF, not built
0x4000   capture windows      -     -             0x4000 to 0xBFFF, not built
0xC000   Gram window          -     -             0xC000 to 0xEFFF, not built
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
8    ADAPT_DONE      not built
9    ADAPT_REJECT    not built
===  ==============  ==========================================================

Requests that meet
------------------

=========================================================  ==================================================
case                                                       outcome
=========================================================  ==================================================
CTRL.COMMIT completes in the cycle of a frame strobe edge  the edge is not taken, the commit waits for the next
a second CTRL.COMMIT while armed or in flight              PSLVERR
committed register or table write while armed/in flight    PSLVERR
IRQ_STATUS write-one-to-clear and a new event, same cycle  the bit stays set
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
two trips in one window (power and peak)                   one trip, both causes
=========================================================  ==================================================

Adaptation rules
----------------

The adaptation units are not built yet. The rules below are fixed now,
because firmware, the reference solution and the tests depend on them.

* A LUT build evaluates every branch entry at full precision before storing
  it. If the real or imaginary part of any branch entry lies outside the LUT
  format (-2 to 2 - 2^-14) before saturation, the build is rejected with
  reason LUT_OVERFLOW, the shadow bank is marked stale and ``c_cur`` is
  unchanged. The gain check of ``|sum_b L_b[i]|`` against GAIN_BOUND is made
  on the unsaturated sum and remains.
* Alignment reports the first and last aligned sample that holds captured
  data (``n_first`` and ``n_last``). Accumulation uses row *n* only when
  ``n - M >= n_first`` and ``n <= n_last``, so every delayed sample of the
  basis is valid. The double-precision reference solution uses the same rows.
* The diagonally loaded pivot of a positive semidefinite Gram matrix is never
  below ``2^-LAMBDA G_ii``, so a limit on the pivot relative to ``G_ii`` alone
  can never trip once LAMBDA is small enough. A pivot ``d_i`` rejects the
  iteration with reason PIVOT when ``d_i < PIVOT_FACTOR 2^-LAMBDA G_ii``, with
  PIVOT_FACTOR a power of two from 2 to 256. Its default is set from
  measured healthy and degenerate captures when the solve is built.
* DPD_CTRL.BUILD builds the LUT from ``c_new``, which firmware writes through
  the coefficient window. ``c_cur`` takes ``c_new`` only when the swap is
  acknowledged, as after an adaptation build, so a rejected BUILD leaves
  ``c_cur`` unchanged and never reaches a later damped update.

=====  ===============  ======================================================
code   reason           cause
=====  ===============  ======================================================
0      NONE             no reject
1      SATURATED        the capture saturated
2      SILENT           the capture was near silent
3      RESTART_LIMIT    ``tdd_tx_on`` fell during RESTART_LIMIT captures
4      ALIGN_RANGE      the correlation peak lay at the end of the lag range
5      PIVOT            an ill-conditioned pivot
6      GAIN_BOUND       the LUT gain bound was exceeded
7      GUARD            a guard trip or mute during the iteration
8      ABORTED          DPD_CTRL.ABORT
9      LUT_OVERFLOW     a branch entry exceeded the LUT format
=====  ===============  ======================================================
