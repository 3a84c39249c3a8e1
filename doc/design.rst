Hampstead-DFE design
====================

Hampstead-DFE is a single-clock transmit front end. Every register runs on
``clk`` at 76.8 MHz and is reset synchronously. The transmit path is a
fixed-latency stream without backpressure: two carriers enter at
30.72 Msample/s, are filtered, mixed, scaled and summed, then interpolated by
five to 153.6 Msample/s and carried two samples per clock through two CFR
stages, the predistorter and the guard to the DAC port. The adaptation path
(capture, alignment, accumulation, solve and LUT build) is not built yet. Its
ports exist at the top level and are unused.

::

   s0_axis ─┐                                  CFR stage 1        CFR stage 2
   s1_axis ─┴─ hmp_carrier ── hmp_interp ── peak ─ cpg ── peak ─ cpg ── hmp_dpd_act ── hmp_guard ── dac_data
               30.72 Msps      x5, 2 lanes                                    │ v
                                                                              └── capture reference (not built)
   APB ── hmp_regs ── configuration and status of every unit, LUT and pulse-table windows, irq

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
hmp_carrier      11         cadence, channel filter, NCO, mixer, gains, sum
hmp_interp       5          five polyphase outputs, rate buffer
CFR stage (x2)   90         peak pipeline and scale unit, main delay, pulse sum
hmp_dpd_act      21         magnitude (10), lookup, interpolation, products
hmp_guard        8          power measurement, gain, rounding
total            225        carrier slot to the DAC pair
===============  =========  ===================================================

The total is measured by ``hmp_sim`` and printed with every run.

Carrier unit
------------

A cadence counter, started by reset, defines two accept slots in every five
clocks. Both carriers share one symmetric channel filter engine with 63
constant taps. Each tap pair is folded before its constant multiply, and the
constant multiplies are shift-and-add networks (``hmp_csd_mult``) whose
canonical signed digits are computed at elaboration from the generated table.
The digits are added in groups of up to eight, and only each group's sum is
registered, at the width its result can occupy (``hmp_carrier_csd_pkg``
works out the grouping).
The engine filters carrier 0 in the clock after a slot and carrier 1 in the
clock after that, from per-carrier delay lines. One quarter-wave table gives
sine and cosine for both NCOs, and one three-multiplier complex mixer and two
gain multipliers are shared by the carriers. New enables and frequency words
apply at the marked slot, and new gains when the marker reaches the gain
stage.

Interpolator
------------

The interpolator has 115 taps, 23 per phase, and computes all five phases of
one input in one clock from constant shift-and-add products, grouped and
registered as in the channel filter. Phases 0 and 4,
and phases 1 and 3, are mirror images, so each pair is formed as a sum and a
difference, which needs 58 constant products per component instead of 115. A
ten-entry rate buffer emits one pair per clock. After priming its occupancy
repeats the pattern 5, 3, 6, 4, 2, which a bound assertion checks.

CFR stages
----------

Each stage is ``hmp_cfr_stage``, holding ``hmp_cfr_peak`` and
``hmp_cfr_cpg``. The peak unit squares both lanes, qualifies local maxima
across the lane and clock boundaries and passes at most one peak per clock to
the scale unit (``hmp_cfr_scale``). The scale unit seeds the inverse square
root from a table, refines it with one Newton step and forms the clip value
and the pulse amplitude, one peak per clock. The seed square of the Newton
step is a constant table derived from the seed table at elaboration, which
saves a multiplier per stage. The allocator gives the peak to the
lowest-numbered free generator, or replaces the sample by its clip value when
none is free. A peak reaches the allocation register 15 clocks after it
enters the stage.

``hmp_cfr_cpg`` holds the main delay (69 words of a 256-word two-port RAM
built from two 256x32 macros), the generators and the pulse sum. Each
generator (``hmp_cfr_gen``) owns a 256x64 single-port RAM with the active and
shadow banks of its copy of the pulse table, reads one word (two taps) per
clock for 128 clocks and retires in the next. A one-tap holding register
absorbs a lane-1 start. APB writes are broadcast to the shadow bank of every
copy and taken by each copy in a clock in which it does not read. A read is
answered by the lowest-numbered copy that is not reading. The generator
outputs are summed in an adder tree with as many levels as NUM_CPG needs,
each level only as wide as its sum, and subtracted from the delayed main path
with the rounding constant folded into the main term. Only the lane that is
not the peak candidate travels beside the scale unit, and the main-path pair
is rebuilt at the allocation register. A stage has ``10 + 6 NUM_CPG`` multipliers, 34
in the default build.

Predistorter
------------

``hmp_magnitude`` computes the exact integer magnitude in 10 clocks (squares,
power and eight two-bit square-root stages) and carries a user tag along, so
other units can reuse it without knowing its latency. The actuator registers
the LUT index and fraction of every branch and lane, with one index register
per read port to bound the select fan-out, reads every value that a
pair needs in one clock from the active banks, interpolates, forms the
diagonal products and the single cross-term product per lane, sums them in
one carry-save stage and one final adder, rounds to ``v``, applies ``G_out``
and rounds to ``z``. DPD_CTRL.ENABLE is sampled with each pair on the edge
that captures its LUT reads.

Each branch has an active and a shadow bank in ``hmp_lut_array``, a latch
array with clock-gated writes. Shadow writes register their data and address
on the rising edge and open the entry latch in the following high phase. The
swap copies the whole shadow bank into the active bank in the low phase of
the acknowledge cycle, because a high-phase copy would let the read registers
see the new bank one pair early. A LUT write never shares the copy cycle, to
avoid a hold race between the closing copy latches and an opening shadow
latch. Only the active bank has read multiplexers, split into even and odd
entries.

Guard
-----

The guard measures the power of each pair six clocks ahead of its gain stage,
so a trip decided on a pair changes the gain from the next pair on. The
window sum is split into a 32-bit and a 20-bit part with a registered carry,
so no adder is wider than 48 bits. After RELEASE the gain holds until the
first pair of the new window reaches the gain stage, so a fault that is still
present trips again before the gain has risen by more than one step. The
histogram has 32 bins of 24 bits and counts both lanes of a pair in one
clock.

Register file
-------------

``hmp_regs`` answers register accesses in the first access cycle and window
accesses when the owning unit acknowledges. It refuses every PSLVERR case
itself before any request is raised, so an error has no side effect. The
commit state machine (idle, armed, in flight) drives ``commit_start`` for one
clock after the frame strobe edge and ends the commit when the marker leaves
the predistorter.

Memories
--------

Every RAM is instantiated through ``hmp_ram_1p`` or ``hmp_ram_2p``. The
wrappers hold a behavioral model for simulation and map to the SG13G2 SRAM
macros when ``HMP_IHP_MACROS`` is defined. The macros' delay inputs are tied
high and their BIST ports are tied off. The clock gate ``hmp_clock_gate``
maps to ``sg13g2_lgcp_1`` when ``HMP_IHP_CELLS`` is defined.

===================  ==============  =====================================  ==========
memory               owner           organisation (default build)           macros
===================  ==============  =====================================  ==========
pulse table copies   hmp_cfr_cpg     per generator, 2 banks of 128 x 64     8 x 1P 256x64
CFR main delay       hmp_cfr_cpg     per stage, 69 of 256 x 64              4 x 2P 256x32
LUT banks            hmp_dpd_act     8 branches x 32 entries x 32 bits, 2   latches
===================  ==============  =====================================  ==========
