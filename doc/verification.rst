Hampstead-DFE verification
==========================

The block is verified against one transaction-level reference model, written
in C++ from the interface specification without reference to the RTL. The
model is bit-exact for the composite, the interpolator output, both CFR stage
outputs, the predistorter output and the DAC port. Expected values come only
from the model, from the double-precision signal models or from SciPy.

Testbench
---------

``hmp_sim`` is the Verilator harness of the whole block (``dv/sim``). It
drives APB, both AXI4-Stream carrier inputs (with random ``tvalid`` gaps under
a seed), the frame strobe and reset, and runs the firmware routines built on
the register header ``sw/hmp_regs.h``. A monitor bound into ``hmp_top``
(``dv/sim/hmp_tap.sv``) passes the internal streams to C++ through DPI, so
every stream point is scoreboarded. The model runs on the slot inputs that
were actually delivered, with each commit placed at the marked composite
sample that the harness derives from the commit rules and then checks against
COMMIT_TS. For a LUT swap or a change of DPD_CTRL.ENABLE the harness runs the
model both ways and requires every sample to match exactly one of them, both
lanes of a pair to agree, one switch, and SWAP_TS to name the first new
sample. Every miss is printed as stimulus, expected and seen, and the run
exits nonzero on any failed check or assertion.

The checkers are bound modules in ``dv/sva`` with concurrent assertions on
the handshakes, the rate buffer, the commit marker, one bank per clock, the
generator allocation and the pulse-table writes. The ownership checker of the
arithmetic array asserts that every issue comes from the unit whose phase runs
and whose phase also held in the cycle before, because the Gram unit selects
the array's operands a cycle behind the phase. The checkers are compiled into every
simulation. The top-level checker asserts that every unit's reset input is
``rst_n`` two cycles late and that every reset leaf of every unit is ``rst_n``
three cycles late.
A checker bound to a unit takes its reset from the unit's reset leaves, alone or
together with the unit's reset input, so it is disabled in every cycle in which
the leaves take a reset.

``dv/model`` also holds the signal models: a 64-QAM OFDM source, the CFR
pulse routine, a generalized memory polynomial PA with compression and AM/PM
whose coefficients can change at a given sample, the observation path
(integer and fractional delay, complex gain, DC offset, noise and 14-bit
quantization), a double-precision predistorter of the same structure,
fitted offline by indirect learning, the specified DC removal, capture
statistics and alignment (``hmp_align_ref``), and a double-precision model of
the on-chip adaptation (``hmp_adapt_ref``). ``make adapt-check`` checks the
streaming PA and observation models against the whole-vector ones, the LUT
build, damped update, alignment and DC removal against known answers, the
ranges of the scaled Gram basis for every peak magnitude of a 16-bit ``y'``,
and ``check_coef.py`` on synthetic captures. For every peak magnitude it also
bounds every partial sum of a Gram word at each exponent, with its products
rounded, and of a cross-vector word, summed exactly, and requires each bound
and each rounded word to lie inside the signed 48-bit range. The widest case
of each word kind is then accumulated once more by the model, which must not
flag it, and an exponent that no peak magnitude gives fails the check.
``make elab`` finds the accumulators of the arithmetic array as the flops of
``hmp_adapt_mac`` whose output returns to their input through an adder, and
fails unless it finds eight, each 48 bits wide.
``dv/scripts/analyze.py`` computes ACLR
(E-UTRA definition, adjacent channels at ±B/0.9 over the occupied bandwidth
B), EVM and the PAPR at a CCDF of 0.01 % with ``scipy.signal.welch`` and
NumPy, and ``dv/scripts/check_filters.py`` checks the composite and the
interpolator output of a run against ``scipy.signal.upfirdn`` and both
filters' coefficient tables against their specified responses.

Unit testbenches
----------------

The CFR stage, the predistorter, the guard, the register file, the
accumulation unit, the solve with the LUT build, the alignment and the
observation unit with the sequencer have testbenches of their own
(``dv/unit``, run by the targets of ``dv/unit/unit.mk``), which drive the unit
ports directly. The transmit-path testbenches compare every output sample
with the model. The adaptation testbenches compare with the specified
arithmetic, bit for bit, and with double-precision solutions. The guard and
register file testbenches place the same-cycle cases of the table of requests
that meet in the interface specification, and expect the outcome that its
rules give. The observation testbench runs the sequencer with stand-in phase
units, so it can place the phase answers, aborts and transmit edges on exact
cycles, and ``tb_regs_adapt`` connects the register file to a stand-in of the
adaptation units.

A unit leaves reset one cycle after its reset input rises, because it
registers that input in its own leaves. The guard and register file
testbenches therefore count a cycle as reset from the cycle after ``rst_n``
is driven low until the cycle after it is driven high, and expect the reset
values at the ports only then. With random initial state the first clock is
not checked, because the leaves hold no driven value before it.

==================  ==========================================================
testbench           tests
==================  ==========================================================
CFR stage           reset state, APB access in the first cycle, peaks in lane
                    0 and lane 1, peaks in consecutive clocks, more peaks than
                    generators, reallocation 128 and 129 pairs apart, equal
                    neighbours, threshold and table change at the marker with
                    pulses in flight, APB writes racing generator reads,
                    partial table, shadow read-back, reset in mid-traffic,
                    random initial state, random traffic (NUM_CPG 2, 4, 8)
predistorter        identity LUT, random LUTs with saturation, ENABLE right
                    after a swap, bypass latency, ``G_out`` at the marker,
                    swap in mid-stream, stale tracking, ENABLE switching,
                    commit after reset, reset in mid-traffic, random initial
                    state, random traffic (MEM_DEPTH 2 and 4, LUT_ENTRIES 16,
                    32 and 64)
guard               reset state, power and peak trips in one pair and in one
                    window, CLEAR_COUNTERS in the cycle of a trip, a clip and
                    a saturation, HIST_START while busy, histograms started
                    after reset and across gaps in both sources (HIST_TS and
                    bins), RELEASE in the ramp to mute with and without gaps,
                    random trips and releases with gaps from random initial
                    state
register file       reset values and an access in cycle 0, read-back of the
                    transmit registers, W1C of IRQ_STATUS in the cycle of an
                    event for every transmit interrupt, CLEAR_COUNTERS in the
                    cycle of an underflow, COMMIT in the cycle of a frame
                    strobe edge, refusals while armed and in flight, MUTE and
                    RELEASE in one write, SAMPLE_COUNT, LUT window reads and
                    unmapped writes refused before any window request
accumulation        reset values of the vectors with an access right after
                    reset, the coefficient window, the arithmetic array on
                    random operands, uniform, full-scale, small and Gaussian
                    captures with odd and even range ends, one row, no rows
                    and a silent capture, captures whose Gram sums come
                    within 1 % of the largest that the specification allows,
                    in both signs of I and Q (held on the I axis, turned by a
                    quarter and negated each sample, with small offsets so
                    that every product and word is rounded): at a peak of
                    32,766 the products rounded by 4 (the rows times 2^34),
                    at a peak of 2,047 the exact sums of exponent 4 (the
                    rows times 2^33), two low-level captures (peaks of 3,000
                    and 2,200) whose words take every exponent from 0 to 4
                    between them, every Gram and cross-vector word and the
                    prescales bit-exact against the specified arithmetic
                    (the 20-bit scaled basis, each product rounded by the
                    term shift of its word and each sum rounded once more by
                    its exponent, a running sum or word outside the signed
                    48-bit range reported as a model failure, and that
                    report checked at its limits),
                    the cycle count within 5 % of the MAC minimum, aborts
                    while idle and in a pass, random initial state, one cycle
                    of reset as the first reset from random initial state,
                    after the vector reset and during it (MEM_DEPTH 2 to 4,
                    CAPTURE_LEN 1,024 to 4,096)
solve and build     healthy and narrow-band Gram matrices, written from
                    captures by the specified scaled basis and words, within
                    -40 dB of the double-precision solution of the loaded
                    problem, both on the words given to the solve and on the
                    unscaled basis of the capture, and within the cycle
                    budget, the same on the words for every LAMBDA from 0 to
                    16 (COEF_RANGE where the solution leaves the format), the
                    exact damped update, a constant envelope and a zero basis
                    rejected with PIVOT,
                    aborts, COEF_RANGE of a solution, of low-level captures
                    (the expected reject taken from the pivots of the model's
                    words), of the damped update at both ends of the format
                    and of a solution beyond its word, LAMBDA 31 with
                    PIVOT_LOG2 0,
                    identity, random, overflowing and gain-bound builds
                    against the specified Horner arithmetic, the hold above
                    the capture peak, build aborts, an abort that meets the
                    idle build unit, an abort that rises with the solve's done
                    and with its PIVOT reject (MEM_DEPTH 2 and 4, LUT_ENTRIES
                    16 and 32)
alignment           integer and fractional delays up to ±63 samples, rejects
                    at ±64 and beyond, complex gains and a saturated gain,
                    every result and aligned sample bit-exact against the
                    specified alignment and close to the double-precision
                    one, aborts in every pass and on consecutive cycles of
                    the filter pass, reset in mid-run, one cycle of reset as
                    the first reset and in mid-run, back-to-back runs, random
                    scenes from random initial state (CAPTURE_LEN 1,024 and
                    4,096, with a model of the array and with the shared
                    array)
observation         reset values, the sequencer through a run of two
                    iterations with its phase counts, the capture windows,
                    restarts and the restart limit, saturated and silent
                    captures, rejects of each phase unit, ABORT in every
                    phase, after the grant and with nothing running, a guard
                    trip in a phase, before the wait and after the grant, WAIT
                    held without unity gain, BUILD, the settle time, the
                    sequencer corners of the coverage table, a DC estimate
                    cleared while no pair arrives, ``tdd_tx_on`` low in one
                    cycle from the last running cycle of a capture to the
                    alignment start, and one cycle of reset after a BUILD, in
                    a capture and after a discard (CAPTURE_LEN 1,024 and
                    4,096)
``tb_regs_adapt``   reset values and field masks of the adaptation registers
                    of the register file, the figures of the units read back,
                    DPD_CTRL refusals while idle and during a run, settings,
                    windows and LUT writes refused during a run, windows
                    during a BUILD, ENABLE taken and ITER_COUNT and MU kept
                    during a run, ABORT forwarded, the window bounds,
                    LAST_REJECT, the adaptation interrupts, RESTART_COUNT and
                    CAPTURE_TS
==================  ==========================================================

Top-level tests
---------------

The tests are listed in ``dv/tests/cases/tests.txt`` and run by
``dv/tests/run_tests.py``. Every test is bit-exact at every stream point.

=========================  ===================================================
test                       what it exercises
=========================  ===================================================
one_carrier, two_carrier   OFDM traffic (18 MHz at 0 Hz, two 9 MHz carriers at
                           ±6 MHz), LUT loaded over APB and swapped, CFR
                           tables from the pulse routine, filter check
\*_cfr_target              CFR PAPR and EVM on the stage-2 output, and in
                           ``two_carrier_retune_cfr_target`` again on the
                           stretch after a retune
two_carrier_retune         retune at a commit in mid-stream
gaps, gaps_seed2           random traffic with ``tvalid`` gaps and underflow
carrier_switch             carrier switched off and on at commits
commit_all                 one commit of gains, ``G_out``, NCO word, thresholds
                           and a pulse table, with a commit written in the
                           cycle of a strobe edge
lut_swap                   APB-loaded LUTs swapped during traffic
lut_refusals               LUT_SWAP before any load and after a partial load,
                           ENABLE before any swap
lut_window_refusals        refused LUT window accesses have no effect
pslverr                    every PSLVERR case, each with its side effects read
                           back
pulse_tables               writes during an armed commit, a partial table
cfr_overflow               more coincident peaks than generators
guard, guard_retrip        power and peak trips, ramp, ``pa_mute``, RELEASE,
                           firmware MUTE, histogram, RELEASE into a standing
                           fault
guard_release_in_ramp      a peak trip placed on a known pair (peak limit zero
                           and a count of 39), GUARD_STATUS.TRIPPED read back
                           to back around it, then RELEASE one cycle before
                           TRIPPED is set (no effect, the ramp runs on to a
                           mute), in the first cycle with TRIPPED set, in the
                           middle of the ramp, on the pair that would reach
                           zero gain and two pairs after it; the turn-round
                           pair is checked against the RELEASE cycle, every
                           gain against the model, and ``pa_mute`` must stay
                           low after every RELEASE that takes
nco_spur, min_nco_spur     a constant carrier input mixed to a tone of 4,001
                           and of -10,923 cycles in 65,536 composite samples, so
                           the phase stays on whole steps of 2^16 and the angle
                           visits every table entry; the largest other line of
                           an FFT of the composite (``analyze.py --tone``) must
                           lie 66 dB below the tone
hist_gap                   histograms started after a reset in gapped traffic,
                           before the stage-2 output and before the
                           predistorter output are valid, HIST_TS exact
counters, sample_count     counters, CLEAR_COUNTERS, interrupts, SAMPLE_COUNT
irq_timing                 ``irq`` cycle by cycle against IRQ_STATUS and
                           IRQ_ENABLE: an underflow seen at every offset
                           through three read phases, IRQ_ENABLE off, other
                           bits and on, W1C, and W1C one edge before, on and
                           after the edge that sets the bit again
reset_traffic              reset in mid-traffic, APB access and carrier
                           transfer in the first cycle after reset, reset
                           values of every register and port
random_init_*              runs from random initial state
min_*, max_*               the parameter extremes
mid_*                      memory depth 3 and a 2,048-sample capture
one_carrier_pa             fixed-LUT linearization against the PA model
two_carrier_retune_late    the requirements' second command, a retune of
                           carrier 1 at composite sample 120,000
adapt_*                    adaptation, see below
=========================  ===================================================

When a run has both ``--cfr-papr`` and ``--retune``, the CFR target is
measured a second time on the stretch after the retune. The stretch starts 256
stage-2 samples after the retune's commit marker leaves stage 2 and ends with
the traffic. The offset covers a pulse started on the old table and the
interpolator's history at the old frequency. The carriers of the ACLR figure
are taken from the committed NCO words. ``two_carrier_retune_cfr_target``
moves carrier 1 from +6 MHz to +4.5 MHz at composite sample 30,000 of 120,000,
with CFR at 8.0 dB and a new pulse table in the same commit, which leaves about
450,000 samples for the 0.01 % point. The 0.01 % PAPR must lie within 0.3 dB of
the programmed value and the rms EVM against the interpolator output must be
at most 4 %, as on the whole run.

Adaptation runs
~~~~~~~~~~~~~~~

With ``--adapt N`` the harness closes the loop through its own models. Every
DAC pair goes through the PA model and the observation model and is driven on
``obs_data`` in the next cycle with ``obs_valid`` high. The PA is scaled so
that its 1 dB compression point lies the back-off above the DAC rms without
predistortion, so ``G_out`` is part of the plant. The observation path delays
by 37.3 samples, applies a gain of 0.17 + 0.11j, a DC offset of 12 - 7j and
1 LSB of noise per component, and rounds and saturates to 14 bits. While
``tdd_tx_on`` is low the PA output is zero. OBS_DELAY is set to the even part
of the loop delay from ``v`` to ``obs_data``, which the harness takes from its
taps. Firmware builds the identity LUT with BUILD, sets ENABLE, starts traffic
at a composite rms of -10 dBFS and runs N runs of ITER_COUNT 1 at MU 0.75
(``--mu``). The level matters: at -13 dBFS the fitted polynomials overflow the
LUT format at the top of the grid from the second iteration on, in the
double-precision model as well, because the grid reaches far above the
largest magnitude of the capture.

A monitor on the LUT build port mirrors the shadow bank. Each acknowledged
swap hands the mirrored bank to the scoreboard, which places it by SWAP_TS as
it places LUT_SWAP, so the actuator output is checked bit for bit across every
on-chip swap. After every run the harness reads back the captures, ALIGN_*,
PRESCALE, SOLVE_CTRL, CYCLES_* and the three coefficient vectors, writes them
to files and checks the following.

==================  ==========================================================
check               rule
==================  ==========================================================
``c_ls``            ``check_coef.py`` builds the basis from the read-back
                    ``y'`` as specified and solves the loaded problem with
                    ``numpy.linalg.lstsq``. The normalized error must be at
                    most -40 dB.
COEF_RANGE          ``check_coef.py`` tries every ``c_ls`` within -40 dB of
                    that solution, and its damped update, against the
                    coefficient format. An accepted iteration fails when all
                    of them leave it, and a COEF_RANGE reject when none does.
``c_new``           equal to ``c_cur + ((c_ls - c_cur) MU) >> 15`` from the
                    ``c_cur`` read before the run, and inside the format
``c_cur``           equal to ``c_new`` after an accepted iteration
LUT                 every entry written on the build port equals the build of
                    ``c_cur`` by the specified Horner arithmetic, and that
                    build passes its checks. A GAIN_BOUND or LUT_OVERFLOW
                    reject must be the one the same arithmetic gives for
                    ``c_new``.
reference capture   equal to the model's branch sum ``v`` from CAPTURE_TS on
observation         the harness keeps every pair it drove on ``obs_data``,
                    replays the DC estimate up to the capture and stores the
                    capture as specified. CAPTURE_SAT, CAPTURE_POWER and
                    CAPTURE_PEAK must equal the replay, and ALIGN_DELAY,
                    ALIGN_GAIN, ALIGN_RANGE and every sample of ``y'`` must
                    equal the specified alignment of the replayed observation
                    against the read-back reference capture. Every earlier
                    capture freezes the replayed estimate up to its last
                    running cycle, which the harness takes from the cycles
                    it drove ``tdd_tx_on`` and ``obs_valid`` low, the valid of
                    *v*, the completion of ABORT writes and the first TRIPPED
                    cycle of a MUTE write, and OBS_CTRL is taken as written
                    cycle by cycle. A capture that guard limits could have
                    ended stops at a cycle the harness does not place, and a
                    replay across one fails.
PRESCALE            equal to the fields that the peak of ``y'`` over
                    ALIGN_RANGE gives, and each field puts the largest scaled
                    component of its power in [2^17, 2^19) where the range
                    allows it
bench               ALIGN_DELAY within 2.5 samples of the delay the bench
                    applies beyond OBS_DELAY, ALIGN_GAIN within 15 % of half
                    the inverse of the observation gain times ``G_out`` (the
                    filtered observation has one more fractional bit),
                    ALIGN_RANGE spanning the capture less the lag and 16
                    samples
cycles              wait at most SETTLE + 128, capture at most
                    CAPTURE_LEN/2 + OBS_DELAY/2 + 128, alignment 60,000,
                    accumulation 600,000, solve 40,000, build 4,000,
                    sequencing 2,000 and the iteration 768,000, in every build
==================  ==========================================================

With ``--adapt-single`` the harness runs one ADAPT with ITER_COUNT N instead
and checks the last iteration only. The exact update is not checked then,
because ``c_cur`` of the previous iteration cannot be read during a run.

After the last iteration the harness measures 120,000 samples that start
4,096 samples after the last swap. The PA model is run on the DAC samples, on
the stage-2 output scaled by ``G_out`` (no predistortion) and on the DAC
stream of the double-precision model. That model has the same 2M branches,
basis, rows, LAMBDA, MU and iteration count. It captures at the chip's
CAPTURE_TS positions from the same PA model, with the observation noise
referred to the PA output, aligns ideally, fits by the loaded least squares
and applies the damped update, all in double precision. Like the LUT build of
a run, it holds every branch polynomial above a hold point, here at
``min(r, H)`` with ``H = (1 + m) R`` exactly, where ``R`` is the peak
magnitude of its own last aligned capture and ``m`` the LUT hold margin (2/8).
The expected shadow bank of a run is built from the chip's ``R`` by the
fixed-point rule of the specification. The model's observation has no DC
offset and no DC removal, whereas a chip capture keeps whatever error the DC
estimate had when it was frozen at the capture start. For every checked
iteration the harness prints that estimate and its distance from the offset
the bench adds, in LSB and in dB below the capture rms. The adapted ACLR must
lie within 2 dB of the double-precision model's. For one carrier on the
default PA at 6 dB back-off after six or more iterations it must also improve
on no predistortion by at least 15 dB. Every run prints ACLR, EVM and the
0.01 % PAPR of the stage-2 output, the DAC port and the three PA outputs, and
the cycles of each iteration and phase.

With ``--compare-gout G`` the harness also starts the same command at
``G_out`` G in a child process, with its sample files and log in
``gout_companion`` below its own. After its own analysis it waits for the
child, which must pass every check of its own run. The PA outputs of both runs
are then measured again, each must improve on no predistortion by at least
15 dB, and the two adapted ACLRs must lie within 2 dB of each other. ``G_out``
is part of the plant, so the fixed point of the loop must not move with it.
The two runs go side by side, so the test takes two cores for the time of one,
and the child is killed when the harness ends, so a timeout stops both.

With ``--adapt-delay N`` the harness waits N more cycles before the first
ADAPT write, so every capture of the run moves by N cycles on the same
stimulus. With ``--compare-delay A,B`` it also starts the same command with
each of those further delays in a child process, with its files and log in
``delay_companion_N`` below its own. Every child must pass its own checks,
including the 2 dB to its own double-precision model, each of the runs must
improve on no predistortion by at least 15 dB, and the adapted ACLRs of all
the runs must lie within 1 dB of each other. A hold that depended on where
one capture's peak fell would fail this comparison.

With ``--dc-shift N`` the firmware writes OBS_CTRL with DC_ENABLE and
DC_SHIFT N right after reset, so the DC estimate of every capture in the run
averages over about 2^N pairs. The companion runs take the same value.

The scenario ``wideband_capture`` takes one iteration of a capture without
CFR. One carrier of 64-QAM OFDM occupies 55 % of the carrier rate at 9,000
LSB rms complex magnitude, both CFR stages are disabled and the predistorter
stays in bypass, so the aligned capture keeps the crest factor of the
uncut signal after the PA. The observation delay (24 to 59 samples with a
fraction), the DC offset (200 to 400 LSB) and the residual lag after
OBS_DELAY (up to 16 samples either way) are drawn from the seed, with 0.5 LSB
of noise. The iteration runs at MU 0.25 and is checked in full, the
coefficients against ``lstsq`` at -40 dB. ``--lambda N`` writes
SOLVE_CTRL.LAMBDA before it, with PIVOT_LOG2 at its reset value.

==============================  ===================================================
test                            what it exercises
==============================  ===================================================
adapt_one_carrier               the requirements' first command, six checked
                                iterations, the improvement target, the CFR target
adapt_two_carrier               two 9 MHz carriers at ±6 MHz, three iterations in
                                one run
adapt_gout_08                   ``G_out`` of 0.8, six iterations in one run, the
                                improvement target and the double-precision model
                                at unity ``G_out`` within 2 dB (design review R1)
adapt_gout_pair                 ``G_out`` of 0.8 with a companion run at 1.0 on
                                the same seed, six iterations in one run each,
                                both improvement targets and the two adapted
                                ACLRs within 2 dB of each other (design review R1)
adapt_capture_offset            six iterations in one run with companion runs
                                whose captures move by 3 and by 300 cycles on the
                                same seed, each run within 2 dB of its model and
                                improving by 15 dB, and the three adapted ACLRs
                                within 1 dB of each other
adapt_one_carrier_seed111       as ``adapt_one_carrier`` on seeds 111 and 112
adapt_one_carrier_seed112
min_adapt_one_carrier           1,024-sample capture, memory depth 2, 16 entries,
                                six iterations
mid_adapt_one_carrier           2,048-sample capture, memory depth 3
mid_adapt_one_carrier_seed113   as ``mid_adapt_one_carrier`` on seeds 113 and 114
mid_adapt_one_carrier_seed114
max_adapt_one_carrier           64 entries, two iterations
adapt_low_drive                 composite at -13 dBFS (``--drive``), six checked
                                iterations, LUT entries above the hold point held
adapt_very_low_drive            composite at -20 dBFS, six checked iterations
adapt_wideband_capture          ``wideband_capture`` on the default PA at 10 dB
                                back-off, LAMBDA 14, seeds 130 to 132 (the
                                aligned capture peaks near 23,000)
adapt_wideband_capture_seed131
adapt_wideband_capture_seed132
min_adapt_wideband_capture      the same on the smallest build, seeds 133 to 135
min_adapt_wideband_capture_*
min_adapt_wideband_lambda31     the same on the smallest build at LAMBDA 31, the
min_adapt_wideband_lambda31_*   largest that SOLVE_CTRL accepts, seeds 135 to 138
adapt_wideband_lambda16,        the same at LAMBDA 16, the largest for which the
adapt_wideband_lambda16_*,      specification bounds the coefficient error, seeds
min_adapt_wideband_lambda16*    130 to 132 and 133, 135 and 137 on the smallest
                                build
adapt_pa_step                   the requirements' third command: the PA changes
                                from the default to the strong model halfway
                                through the observation capture of iteration 4 of
                                8, every iteration checked, and the final ACLR
                                within 2 dB of the double-precision model that
                                sees the same step
==============================  ===================================================

Adaptation controls
~~~~~~~~~~~~~~~~~~~

The directed adaptation tests drive ``tdd_tx_on`` and the observation port
through the PA and observation models and check every outcome against the
adaptation rules of the interface specification. A rejected run or build is
checked for its reason, the idle status, free windows, ``c_cur`` and SWAP_TS
read back unchanged, the stale mark and the absence of a swap on the LUT build
port, and the scoreboard confirms at the end that the actuator never used a
rejected bank. ADAPT_REJECT must follow an ABORT write within 72 cycles, the
64 in which the phase stops and 8 for the handshake. The build and swap phases
are placed by reading ADAPT_STATUS back to back. After an ABORT in CAPTURE
the next run starts at once, and its capture is replayed with the DC estimate
resumed in the cycle after the ABORT write. The observation DC offset steps at
the start of the aborted run (and of the run with discarded captures), so the
estimate is still moving when the capture stops and a replay that resumes it
in any other cycle misses. Tests that need whole iterations run on the
smallest build, where a capture is 1,024 samples.

Tests that need an exact cycle of a phase take it from the run, never from a
fixed latency. The capture starts in the cycle that a SAMPLE_COUNT read
gives for CAPTURE_TS, alignment starts six cycles after the capture ends,
and every later phase starts where the CYCLES register of the one before it
ends. A timing iteration checks these starts against back-to-back reads of
ADAPT_STATUS, and single reads in further iterations find the first SWAP
cycle, counted from the start of BUILD. The first TRIPPED cycle of a measured
peak trip is the completion of its ENABLE write plus a distance found by
single GUARD_STATUS reads in repeated trips. IRQ_STATUS.GUARD_TRIP, and
``irq`` with it, is set one cycle after TRIPPED, so ``irq`` only bounds that
distance.

=================================  ===========================================
test                               what it exercises
=================================  ===========================================
adapt_reset, min_adapt_reset       reset value of every adaptation register,
                                   the vectors in the coefficient and Gram
                                   windows, reads in cycle 0 and a refused
                                   ``c_new`` write while the vectors are set,
                                   field masks, then a reset during a run,
                                   and the identity BUILD once the vectors are
                                   set and while they are being set
adapt_refusals,                    ADAPT with ITER_COUNT 0, two commands or
min_adapt_refusals                 ABORT with a command in one write, ABORT
                                   with nothing running, read-only and unmapped
                                   window words, commands, windows, settings
                                   and LUT writes refused during a run and a
                                   BUILD, ITER_COUNT and MU kept by a plain
                                   DPD_CTRL write during a run
adapt_lut_swap_in_build            LUT_SWAP of a whole shadow bank accepted
                                   while idle, then written back to back
                                   through the BUILD phase of a run, each
                                   write refused with DPD_CTRL kept, the
                                   iteration accepted with LAST_REJECT NONE
                                   and the one swap of its passing build,
                                   and LUT_SWAP accepted again after the run
min_adapt_lut_swap_in_swap         LUT_SWAP with its first access cycle in
                                   the first and in the last SWAP cycle of a
                                   run, placed from the phase cycles of the
                                   run, each refused with DPD_CTRL and
                                   DPD_STATUS kept and the granted swap the
                                   only one
adapt_saturated                    SATURATED, also under the highest
                                   SILENT_LIMIT, and the same observation
                                   taken at SAT_LIMIT 0xFFFF
adapt_silent                       SILENT, and the same observation taken at
                                   SILENT_LIMIT 0
min_adapt_tdd_restart              ``tdd_tx_on`` and ``obs_valid`` low during
                                   captures, RESTART_COUNT, CAPTURE_TS, the
                                   reference capture of the capture that
                                   completes the iteration and its observation
                                   replayed with the DC estimate resumed after
                                   each discarded capture
adapt_restart_limit                a fall of ``tdd_tx_on`` during the settle
                                   time (no restart), RESTART_LIMIT 2 and 0
                                   against periodic transmit bursts
adapt_short_bursts                 bursts shorter than SETTLE and a capture end
                                   the run with RESTART_LIMIT
min_adapt_abort_wait to            ABORT in WAIT, CAPTURE, ALIGN, ACCUM, SOLVE
min_adapt_abort_build              and BUILD, each followed by a whole
                                   iteration checked against the reference
min_adapt_abort_after_grant        ABORT in SWAP accepts that iteration, then
                                   rejects the run
min_adapt_guard_trip_grant         a measured peak trip (the guard enabled
                                   with a peak limit of zero at a cycle
                                   counted from the build's first LUT write)
                                   early in the build and after the swap
                                   acknowledge, then bisection for the last
                                   cycle that rejects and a run on each side
                                   of it: GUARD with no swap before the
                                   grant, the swap and a GUARD reject of the
                                   next iteration after it, every outcome on
                                   its side of one boundary
min_adapt_guard_grant              firmware mute late in BUILD (GUARD, stale
                                   shadow, no swap) and in SWAP (iteration
                                   accepted, the next one rejected)
min_adapt_guard_grant_cycle        TRIPPED set by a MUTE write and by a
                                   measured peak trip in the grant cycle
                                   (GUARD, stale shadow, no swap) and in the
                                   first SWAP cycle (the swap stands and the
                                   next iteration rejects with GUARD), with
                                   the grant placed from the phase cycles of
                                   the run
min_adapt_trip_capture_replay      a measured peak trip that ends a capture
                                   in its middle at DC_SHIFT 10 and SETTLE 64,
                                   then two whole iterations whose captures
                                   are replayed with the DC estimate frozen
                                   up to the first TRIPPED cycle
adapt_mute_capture                 mute during a capture, WAIT held while the
                                   gain ramps up, a mute present at the start
                                   of a run, and a BUILD while muted
adapt_lut_overflow                 branch entries beyond the LUT format with
                                   the summed gain within the bound, the
                                   rounding edge at 32767 and -32768, and
                                   LUT_SWAP refused after one shadow write
adapt_gain_bound                   static gain over, at and one LSB over
                                   GAIN_BOUND, complex gains, a bound of one
min_adapt_build_reject_then_adapt  a BUILD rejected by the gain bound leaves
                                   ``c_cur``, and the update with MU 0.5 that
                                   follows starts from it
min_adapt_constant_envelope        a tone capture rejects with PIVOT at the
                                   default LAMBDA and leaves the vectors
adapt_full_range_envelope          an envelope held at its peak but for short
                                   dips, whose diagonal Gram words, computed
                                   from the read-back captures by the
                                   specified basis, all reach 2^45 within the
                                   specified range: PIVOT at the default
                                   SOLVE_CTRL with the model's smallest loaded
                                   pivot below 1.8 times its loading term, an
                                   accepted iteration at PIVOT_LOG2 0 with it
                                   above 1.01, and every component of the
                                   model's solution below 64 with a LUT build
                                   that passes
min_adapt_capture_edges            residual lags 0, +60 and -60 with
                                   ALIGN_DELAY, ALIGN_RANGE and the
                                   coefficients against the reference, then
                                   lags +64, -65 and ±66 rejected with
                                   ALIGN_RANGE, the lag search recomputed
                                   from the captures
adapt_align_range                  the ALIGN_RANGE rejects at the default
                                   capture length
adapt_phase_cycles                 every CYCLES register against its budget
                                   and against the phases read by polling
adapt_coef_range and                captures at -40 dBFS whose solution is far
min_adapt_coef_range               beyond ±128, at LAMBDA 14 and at LAMBDA 0
                                   with PIVOT_LOG2 0, reject with COEF_RANGE,
                                   raise irq with only ADAPT_REJECT enabled
                                   and leave the three vectors, SWAP_TS and
                                   the DAC stream on the identity bank
min_adapt_tdd_after_capture,       ``tdd_tx_on`` low in one cycle, one run for
adapt_tdd_after_capture            each cycle from the last running cycle of a
                                   capture to the alignment start, SETTLE 20:
                                   the last running cycle discards the capture
                                   with a restart counted, and every later one
                                   leaves CAPTURE_TS and RESTART_COUNT, PHASE
                                   reads ALIGN at the alignment start and the
                                   iteration is accepted on its first capture
                                   (in the default build the runs other than
                                   the one low two cycles after the capture are
                                   aborted about 200 cycles after the
                                   alignment start)
min_adapt_capture_end_requests     MUTE and ABORT completing in each cycle from
                                   the last running cycle of a capture to the
                                   alignment start, and ABORT completing in the
                                   cycle of a discard in the middle and at the
                                   end of a capture: GUARD or ABORTED, no
                                   restart and no further capture, then a whole
                                   iteration
min_adapt_solve_answer_requests    ABORT completing three, two and one cycle
                                   before the first BUILD cycle, and MUTE
                                   setting TRIPPED in those cycles, placed from
                                   the run's phase counts and CYCLES_SOLVE of a
                                   first iteration: ABORTED or GUARD with no
                                   swap, then an accepted iteration after each
                                   group (the stale mark is only noted for the
                                   ABORT one cycle before, which the sequencer
                                   sees in the first BUILD cycle)
min_adapt_pivot_answer_abort       tone captures rejected with PIVOT, every
                                   ADAPT in the same phase of the tone, and
                                   ABORT completing three to zero cycles before
                                   the end of the solve: ABORTED at three and
                                   two, ABORTED or PIVOT at one and zero, then
                                   an accepted iteration on noise
min_adapt_one_cycle_reset,         ``rst_n`` low in exactly one cycle as the
random_init_one_cycle_reset\*      first reset, 150 cycles after a reset and
                                   after an identity BUILD that ended with
                                   SWAP_DONE, each followed by the reset values
                                   of the adaptation registers, then an
                                   accepted run whose own reset is one cycle
                                   long, and the same from random initial
                                   state on five seeds
=================================  ===========================================

Planted one at a time in a copy of the source as deliberate test bugs outside
the mutation table, seven one-line faults of the register file each make
``adapt_lut_swap_in_build`` fail in the default build, and ``adapt_refusals``
misses the three that act in one phase of a run only: LUT_SWAP let through in
the BUILD phase (of a run and a BUILD, or of a run only), in the SWAP phase of
a run only or in every phase of a run, a refused LUT_SWAP that still swaps (at
every refusal, or in the BUILD phase of a run only), and a refused DPD_CTRL
write that still loads ITER_COUNT and MU.

Coverage
--------

Every simulation build counts line, branch and cover-point coverage
(Verilator ``--coverage-line --coverage-user``). Each top-level test writes
its own file into its test folder and each unit testbench context one file
into ``build/unit/coverage``. ``make coverage`` merges them after the test run
(``dv/scripts/coverage.py``) and prints, per module of ``rtl/``, the lines and
branches hit with the exclusions below removed, and every bin of the
covergroups with its count. It fails when a module has less than 95 % of its
lines or 90 % of its branches, when a module left no coverage data and is not
listed as having no statements, when a bin is not hit and not listed, when an
exclusion row matches no point, and when a top-level test or the unit
testbenches left no coverage file. ``make coverage-report`` prints the same
figures and fails only on missing or unreadable data. CI runs
``make coverage``. The mutant copies build without coverage.

The covergroups sit in bound modules (``dv/sva/hmp_*_cov.sv``) that sample
unit ports and interface signals: peaks in flight against free generators per
stage and lane, hard clips, carrier enable, retune and commit, every reject
reason of a run and of a BUILD, each phase aborted and the abort
acknowledged, ``tdd_tx_on`` falling in each phase, the pair of a swap in the
cadence and against the commit marker, guard trips by cause and ramp state,
RELEASE and MUTE in each ramp state, the histogram source and restarts, APB
errors per register class, and the build parameters. ``hmp_adapt_cov`` is
also compiled into the ``hmp_obs`` testbench, whose stand-in phase units
place the sequencer cases that a top-level run cannot place on a cycle.

The figures below come from the whole suite, 405 coverage files of the 131
top-level tests and the unit testbench contexts, merged by
``dv/scripts/coverage.py --strict`` as ``make coverage`` runs it in CI. Every
test passed but the one listed as a known failure, the targets were met with
the exclusions below, and all 296 bins were hit. Every module with statements
has every remaining line and branch hit except one point. The loop that delays
the Horner value in ``hmp_lutgen`` runs no step since the arithmetic array has
four stages, so its body (line 306) is counted and never hit:

====================  =================  =================
module                lines              branches
====================  =================  =================
hmp_adapt_mac         100.0 % (7/7)      100.0 % (10/10)
hmp_adapt_seq         100.0 % (55/55)    100.0 % (38/38)
hmp_align             100.0 % (65/65)    100.0 % (82/82)
hmp_align_divider     100.0 % (5/5)      100.0 % (14/14)
hmp_align_farrow      100.0 % (10/10)    100.0 % (22/22)
hmp_align_fit         100.0 % (19/19)    100.0 % (46/46)
hmp_align_search      100.0 % (13/13)    100.0 % (16/16)
hmp_carrier           100.0 % (18/18)    100.0 % (48/48)
hmp_carrier_sum_tree  100.0 % (4/4)      100.0 % (0/0)
hmp_cfr_cpg           100.0 % (26/26)    100.0 % (50/50)
hmp_cfr_gen           100.0 % (26/26)    100.0 % (16/16)
hmp_cfr_peak          100.0 % (20/20)    100.0 % (34/34)
hmp_cfr_scale         100.0 % (13/13)    100.0 % (6/6)
hmp_cfr_stage         no statements
hmp_chan_fir          100.0 % (7/7)      100.0 % (0/0)
hmp_clock_gate        100.0 % (1/1)      100.0 % (2/2)
hmp_csd_mult          100.0 % (3/3)      100.0 % (6/6)
hmp_dpd_act           100.0 % (49/49)    100.0 % (36/36)
hmp_dpd_csa           no statements
hmp_dpd_index         100.0 % (6/6)      100.0 % (6/6)
hmp_gram              100.0 % (58/58)    100.0 % (70/70)
hmp_gram_basis        100.0 % (18/18)    100.0 % (16/16)
hmp_gram_sched        100.0 % (46/46)    100.0 % (58/58)
hmp_guard             100.0 % (47/47)    100.0 % (72/72)
hmp_interp            100.0 % (19/19)    100.0 % (28/28)
hmp_keep_reg          100.0 % (1/1)      100.0 % (0/0)
hmp_latch             100.0 % (2/2)      100.0 % (2/2)
hmp_lut_array         100.0 % (3/3)      100.0 % (0/0)
hmp_lutgen            97.1 % (34/35)     100.0 % (60/60)
hmp_magnitude         100.0 % (7/7)      100.0 % (4/4)
hmp_nco               100.0 % (8/8)      100.0 % (6/6)
hmp_obs               100.0 % (43/43)    100.0 % (56/56)
hmp_ram_1p            100.0 % (2/2)      100.0 % (6/6)
hmp_ram_2p            100.0 % (1/1)      100.0 % (0/0)
hmp_recip             100.0 % (19/19)    100.0 % (20/20)
hmp_regs              100.0 % (31/31)    100.0 % (8/8)
hmp_regs_adapt        100.0 % (24/24)    100.0 % (32/32)
hmp_regs_apb          100.0 % (27/27)    100.0 % (18/18)
hmp_regs_commit       100.0 % (6/6)      100.0 % (16/16)
hmp_regs_field        100.0 % (1/1)      100.0 % (2/2)
hmp_regs_guard        100.0 % (3/3)      100.0 % (8/8)
hmp_regs_status       100.0 % (7/7)      100.0 % (24/24)
hmp_reset_sync        100.0 % (1/1)      100.0 % (0/0)
hmp_solve             100.0 % (63/63)    100.0 % (54/54)
hmp_solve_exponent    100.0 % (15/15)    100.0 % (24/24)
hmp_solve_issue       100.0 % (23/23)    100.0 % (22/22)
hmp_solve_path        100.0 % (47/47)    100.0 % (52/52)
hmp_top               100.0 % (0/0)      100.0 % (2/2)
====================  =================  =================

The bins, with the count of the least hit bin of each covergroup (the full
list with counts is printed by ``make coverage``):

====================  ======  =====  ============================================
covergroup            bins    hit    fewest hits
====================  ======  =====  ============================================
cg_adapt_abort        14      14     2 (cp_build_phase.build)
cg_adapt_end          5       5      11 (cp_restarts.restarted)
cg_adapt_phase_abort  14      14     9 (x_unit_event.accum_x_abort_ack)
cg_adapt_reject       13      13     2 (cp_run_reason.gain_bound)
cg_adapt_tdd_off      10      10     2 (cp_phase.accum)
cg_apb_access         37      37     4 (cp_error.lut_write)
cg_build_params       14      14     4 (cp_capture.capture_2048)
cg_carrier_commit     29      29     1 (x_action_other.switch_on_x_other_on)
cg_carrier_underflow  2       2      21245 (cp_carrier.carrier1)
cg_cfr_peak           86      86     230 (x_stage_free.stage2_x_free[6])
cg_dpd_swap           25      25     1 (x_commit_source.commit_same_pair_x_build_grant)
cg_guard_control      22      22     1 (cp_cleared.all)
cg_guard_hist         11      11     1 (x_source_event.dac_output_x_restart_busy)
cg_guard_trip         14      14     1 (x_cause_state.firmware_x_from_ramp_up)
====================  ======  =====  ============================================

These cases were added for points and bins that the suite did not reach:

====================================  ===========================================
test                                  what it reaches
====================================  ===========================================
guard ``ramp_up_corners``             a power, a power and peak and a firmware
                                      trip while the gain ramps up, MUTE while
                                      muted and in the ramp up, RELEASE in the
                                      ramp up (no effect), and RELEASE of the
                                      causes power and peak, firmware and power,
                                      and all three
guard ``window_limit``                WINDOW_LOG2 31 measures over 2^20 samples
guard ``hist_saturation``             2^24 + 10 samples in one bin, which holds
                                      2^24 - 1
``hmp_obs`` sequencer corners         ADAPT and BUILD during the vector reset,
                                      with ``tdd_tx_on`` falling and ABORT there,
                                      ``tdd_tx_on`` falling in ALIGN, ACCUM,
                                      SOLVE, BUILD and SWAP (no effect), no valid
                                      pair on *v* after the settle time and then
                                      the conditions failing (back to WAIT, no
                                      restart), ABORT after the grant of a BUILD,
                                      and a run rejected with LUT_OVERFLOW
CFR stage ``amplitude_saturation``    full-scale peaks over a threshold of 16,
                                      whose pulse amplitudes saturate at ±255
solve ``lambda_limit``                LAMBDA 31 with PIVOT_LOG2 0, and a diagonal
                                      Gram matrix whose pivots are powers of two
solve ``build_idle_abort``            an abort that meets the idle build unit, as
                                      after a build reject in the cycle of ABORT
``swap_at_commit`` (top level)        LUT_SWAP completed so that the new bank
                                      starts on the pair of a commit marker that
                                      also changes ``G_out``. A first swap gives
                                      the cycles from the write to the first new
                                      pair, and SWAP_TS must name the marked
                                      sample.
``build_at_commit`` (top level)       the same for the swap of a DPD_CTRL.BUILD,
                                      placed from a first BUILD and a first
                                      commit
====================================  ===========================================

Coverage exclusions
~~~~~~~~~~~~~~~~~~~

A row names its points in one of five ways: ``file:line kind``, a file and a
text in double back-quotes that must lie on exactly one line of it, with the
kind (``line`` or ``branch``), a function of a file (every point inside its
body, optionally of one kind), a file whose modules have no statements, or a
cover bin by its printed name. Rows by text or function follow the RTL when
lines move.

==================================================================================  ======================================
points                                                                              reason
==================================================================================  ======================================
rtl/hmp_interp.sv function phase_coef                                               elaboration only
rtl/hmp_interp.sv function pair_sum_coef                                            elaboration only
rtl/hmp_interp.sv function pair_diff_coef                                           elaboration only
rtl/hmp_interp.sv function is_diff                                                  elaboration only
rtl/hmp_interp.sv function term_count                                               elaboration only
rtl/hmp_interp.sv function term_coef                                                elaboration only
rtl/hmp_interp.sv function trailing_zeros                                           elaboration only
rtl/hmp_interp.sv function group_map                                                elaboration only
rtl/hmp_interp.sv function group_count                                              elaboration only
rtl/hmp_interp.sv function group_first                                              elaboration only
rtl/hmp_interp.sv function group_size                                               elaboration only
rtl/hmp_interp.sv function group_shift                                              elaboration only
rtl/hmp_interp.sv function group_bound                                              elaboration only
rtl/hmp_interp.sv function output_of                                                elaboration only
rtl/hmp_interp.sv function output_shift                                             elaboration only
rtl/hmp_interp.sv function output_width                                             elaboration only
rtl/hmp_interp.sv function widest_output                                            elaboration only
rtl/hmp_chan_fir.sv function group_map                                              elaboration only
rtl/hmp_chan_fir.sv function group_first                                            elaboration only
rtl/hmp_chan_fir.sv function group_size                                             elaboration only
rtl/hmp_chan_fir.sv function term_bound                                             elaboration only
rtl/hmp_chan_fir.sv function group_width                                            elaboration only
rtl/hmp_chan_fir.sv function sum_width                                              elaboration only
rtl/hmp_cfr_scale.sv function seed_squares                                          elaboration only
rtl/hmp_cfr_scale.sv function seed_bases                                            elaboration only
rtl/hmp_gram_sched.sv function row_words                                            elaboration only
rtl/hmp_dpd_act.sv ``if (branch < MEM_DEPTH) begin`` branch                         then-branch ends in a return
rtl/hmp_guard.sv ``if (&count[HIST_COUNT_WIDTH-1:1]) begin`` branch                 then-branch ends in a return
rtl/hmp_cfr_cpg.sv function round_amplitude branch                                  then-branch ends in a return
rtl/hmp_gram_basis.sv function basis_saturate branch                                then-branch ends in a return
rtl/hmp_gram_basis.sv function round_constant branch                                then-branch ends in a return
rtl/hmp_gram_basis.sv function sign_constant                                        elaboration only
rtl/hmp_align.sv function round_scaled branch                                       then-branch ends in a return
rtl/hmp_chan_fir.sv ``for (int p = 1; p < PARTIALS; p++)`` line                     one partial sum in every build
rtl/hmp_carrier_sum_tree.sv ``if (g * RADIX + k < COUNT) begin`` branch             every group full in every build
rtl/hmp_interp.sv ``if (ODD != 0) begin`` branch                                    odd phase length in every build
rtl/hmp_ram_2p.sv ``if (write) begin`` branch                                       enables tied high in every instance
rtl/hmp_ram_2p.sv ``if (read) begin`` branch                                        enables tied high in every instance
rtl/hmp_guard.sv ``rounded < ROUNDED_WIDTH'(SAMPLE_MIN)`` branch                    gain never above unity
rtl/hmp_guard.sv ``if (&count[COUNT_WIDTH-1:1]) begin`` branch                      saturation after 2^31 cycles
rtl/hmp_guard.sv ``room = count[0] ? 2'd0`` branch                                  saturation after 2^31 cycles
rtl/hmp_adapt_seq.sv ``assign phase_total =`` branch                                saturation after 2^32 - 1 cycles
rtl/hmp_adapt_seq.sv ``assign iter_total =`` branch                                 saturation after 2^32 - 1 cycles
rtl/hmp_adapt_seq.sv ``default: state_next = SEQ_IDLE;`` line                       state register holds named states only
rtl/hmp_regs_commit.sv ``default: commit_state_q <= COMMIT_IDLE;`` line             state register holds named states only
rtl/hmp_align.sv:335 line                                                           state register holds named states only
rtl/hmp_recip.sv ``estimate_q <= (|scaled_estimate[PRODUCT-1:MANT])`` branch        Newton step stays below 1
rtl/hmp_recip.sv ``right_q <= OPERAND'((|scaled_estimate[PRODUCT-1:MANT])`` branch  Newton step stays below 1
rtl/hmp_cfr_stage.sv module                                                         no statements
rtl/hmp_dpd_csa.sv module                                                           no statements
rtl/hmp_reset_leaves.sv module                                                      no statements
rtl/hmp_top.sv module                                                               no statements
==================================================================================  ======================================

The reasons in full:

* Elaboration only. These constant functions size the adder trees and fold
  the coefficient tables. Verilator instruments them, but they run only while
  the design is elaborated, so no simulation counts them.
* Then-branch ends in a return. Verilator 5.052 leaves the counter out of
  the then-branch of an ``if`` whose body returns from the function (the
  generated code jumps past it), so that branch reads zero however often it
  runs. The guard's histogram count shows it: in ``hist_saturation`` the
  conditional inside the returning branch counts 67 and 1 while the branch
  itself counts 0. The rows exclude every branch point of these lines or
  functions. The tests that run the returning branches are the actuator
  tests (``read_position`` of a diagonal branch), ``hist_saturation`` and the
  CFR stage's ``amplitude_saturation``, whose bit-exact outputs include the
  saturated amplitudes ±255 that the model gives. No test is known to
  reach the saturation of the scaled basis or of an alignment sample (see Not
  yet covered).
* One partial sum, every group full. The 58 digits of the channel filter pack
  into exactly TREE_RADIX (8) groups, so its sum tree has one full group and
  one partial sum. The filter is the same in every build.
* Odd phase length. Every polyphase branch of the interpolator has 11 taps
  (INTERP_PHASE_TAPS), so the centre tap is always present.
* Enables tied high. The two-port RAM wrapper is used only for the CFR main
  delay, which writes and reads every cycle.
* Gain never above unity. The ramp gain is at most 16384, which the guard
  checker asserts, so the rounded product of a 16-bit sample never lies below
  -32768.
* Saturation after 2^31 or 2^32 - 1 cycles. The trip, saturation and clip
  counters (COUNT_WIDTH, 32 bits) take at most two events a cycle, and the
  phase and iteration cycle counts take one, so they saturate only after 28 s
  and 56 s at 76.8 MHz. Both widths are package or local constants, so no
  narrow build exists.
* State register holds named states only. The default arm of the sequencer,
  commit and alignment state machines catches an encoding that reset and
  every assignment exclude. The register checker asserts it for the commit
  state.
* Newton step stays below 1. For a mantissa *m* in [1, 2) the step
  ``x (2 - m x)`` equals ``1/m - m (x - 1/m)^2``, so it never exceeds ``1/m``,
  and the truncation of ``m x`` to 32 fractional bits adds less than 2^-32.
  For ``m = 1`` the product is exact and the step stays below 1, and every
  larger *m* has ``1/m <= 1 - 2^-31 + 2^-62``, so the estimate never reaches
  1 and the clamp of ``hmp_recip`` is never taken.
* No statements. These modules hold only instances and continuous
  assignments, which Verilator does not count.

Formal proofs
-------------

``make formal`` proves the properties below with SymbiYosys on wrappers in
``dv/formal`` that read the RTL through Yosys ``read_slang``. Each property is
also a concurrent assertion in the unit's bound checker, and only the
induction helpers of the wrappers are not repeated there. A wrapper checks one
unit from the first cycle after a reset with free inputs, except for the rules
of its neighbours, which their own wrappers prove. Datapath registers are cut
into free values (the registers on gated clocks, and the wide arithmetic of the
solve, the LUT build and the peak scale unit), so control is proved for any
datapath value. Every proof but one is a full proof by k-induction, and an
induction that does not close fails the run, as does a failed base case.
CI runs ``make formal``.

=============  ==================================================================  ==================  =======
unit           property                                                            mode                time
=============  ==================================================================  ==================  =======
hmp_adapt_seq  One phase unit at a time owns the array and the Gram RAM, and only  k-induction, 8      5 s
               in its own phase. A grant follows a passing build and never an
               abort, trip or reject of the iteration. ABORT rejects within 72
               cycles.
hmp_align      The phase rules: an abort is acknowledged within 64 cycles, a done  k-induction, 20     30 s
               or reject answers only a start, and the array and RAM ports are
               used only between a start and its answer. A start is answered
               within the alignment bound below (10,693 cycles here).
hmp_gram       The phase rules, and the array and the Gram RAM serve exactly the   k-induction, 12     51 s
               running phase's client. A start is answered within the
               accumulation bound below (159,909 cycles here).
hmp_solve      The phase rules, and a start is answered by done, reject or abort   k-induction, 16     279 s
               acknowledge within the solve bound below (6,118 cycles here). The
               induction helpers fix a group's result at
               ``RAM_READ_LATENCY + MAC_LATENCY + 6`` cycles after its last
               product (a pivot two cycles earlier) and equate the outstanding
               count with the groups in flight.
hmp_lutgen     The phase rules, and a build start is answered by done, reject or   k-induction, 12     17 s
               abort acknowledge within ``5 S LUT_ENTRIES + 15`` cycles (335
               here). The swap request is held until its acknowledge, and no
               shadow write follows the request or the grant.
hmp_dpd_act    No shadow write in a copy cycle, and the swap mark on the first     k-induction, 10     7 s
               pair read after the copy.
hmp_lut_array  The active bank changes only in a copy cycle, to that cycle's       bounded, 24 cycles  26 s
               shadow bank, and reads return the active bank.
hmp_regs       A commit starts only at a frame strobe edge after arming, and no    k-induction, 8      3 s
               committed register or pulse-table word is written while armed or
               in flight.
hmp_cfr_peak   One start per clock to the lowest free generator, never within 129  k-induction, 8      1, 5 and 7 s
               clocks of its last start, and every peak starts a pulse or is
               clipped and counted. Proved at NUM_CPG 2, 4 and 8.
hmp_guard      The gain falls only on the ramp to mute, and ``pa_mute`` is         k-induction, 8      8 s
               asserted only at zero gain while tripped, with zero DAC words, or
               in reset. The registered RAMPING and UNITY flags equal their
               decode from the gain and the trip state.
=============  ==================================================================  ==================  =======

The times are those of single proofs on a shared machine with a load average
of 10 to 20, so they show the relative cost, not a figure to hold a run to.
The solve, accumulation and build proofs start first because they take
longest.

The proofs run at the smallest parameters (MEM_DEPTH 2, LUT_ENTRIES 16 and
CAPTURE_LEN 1024) and at four LUT entries for the latch array, except the peak
allocator, which is proved at NUM_CPG 2, 4 and 8, the whole tested range. A property proved at MEM_DEPTH 2 and LUT_ENTRIES 16 says nothing
by itself about MEM_DEPTH 3 and 4 or 32 and 64 entries, where the simulations
of the mid, default and max builds run the same properties as assertions.

Phase answer bounds
~~~~~~~~~~~~~~~~~~~

Every phase start must be answered by done, reject or an abort acknowledge within the bounds
below. They come from each unit's schedule with every data-dependent wait at its longest, and
the wrappers prove them by induction from the unit's own state and counters, so no search
depth limits them. The same bounds are concurrent assertions (``answer_in_time``) in the bound
checkers, with the parameters of each build.

============  ===================================================  ==========  ===========
unit          bound (cycles from the start)                        proof       default
============  ===================================================  ==========  ===========
hmp_align     ``17 (W - 43) + 5 W + 160`` with                     10,693      44,485
              ``W = CAPTURE_LEN / 2``
hmp_gram      ``2 (2^11 + 11) + 2 (2^11 + 1) P + 67`` with         159,909     577,905
              ``P = 7 M + 4 M (2 M - 1)`` passes and
              ``M = MEM_DEPTH``
hmp_solve     ``(2 N^3 + 39 N^2 + 1135 N + 372) / 6`` with         6,118       23,694
              ``N = 8 M``
hmp_lutgen    ``5 S LUT_ENTRIES + 15`` with                        335         1,295
              ``S = 4`` for ``M = 2``, 8 otherwise
============  ===================================================  ==========  ===========

The alignment bound counts 17 search passes, each with its pipeline drain of
``RAM_READ_LATENCY + MAC_LATENCY + 3`` cycles, three divisions of 17 cycles, the three Farrow
tap rounds, the filter, gain-sum and apply passes and their drains. The unit testbench measures
44,486 cycles at the default capture length (``make unit-align``). A reject for a delay at the
end of the lag range comes earlier.

The accumulation bound takes the longest window that any ``n_first`` and ``n_last`` give,
every capture word of the 2^11-word address range, so it does not depend on ``CAPTURE_LEN``. A
peak pass with ``n_last`` below ``n_first`` streams every word with eleven padding words. The
25-cycle drain after the peak pass, the ten prescale cycles and the 28-cycle drain and
write-out after the last pass are included. The unit testbench measures 577,885 cycles in the
default build with the whole capture as the window (``make unit-gram``). Below ``CAPTURE_LEN`` 4096 the assertion is looser
by the words that lie outside the capture.

The specification stops a running phase within 64 cycles of an ABORT. Counting the cycle in
which a unit's abort rises as the first of them, the acknowledge must come at most 63 cycles
after that cycle. The sequencer proof's assumption, the phase checks of the proofs, the bound
checkers of the sequencer and of every phase unit, and the unit testbenches of the alignment,
the accumulation and the observation all use this bound.

The units take their resets from reset leaves and leave reset one cycle after their ``rst_n``
rises. The alignment and accumulation proof wrappers delay their environment and checks by
that cycle, the unit testbenches give their first command after it, and the array checker waits
for a reset before it checks, because a leaf holds no known value before its first clock in
reset.

The solve bound is proved with a count of the cycles still to come, formed from the
sequencer's position: two per product left, one per group whose result write can still take an
issue slot (the groups in flight and those not yet issued, except the last of each pass), the
drain of each pass, 55 cycles for each pivot's test, normalization, reciprocal and diagonal
write, and five for each read of a row exponent. In a drain the count follows the youngest group
or scan read in flight, in the normalization the cycles spent in that state, and in the
reciprocal the unit's own state, step and piece. The wrapper asserts that the cycles since the
start plus the count never exceed the bound, which holds only if the count falls by at least
one in every cycle, and helpers keep the states, the row, column and inner counters and the
reciprocal's counters in range. The unit testbench measures 23,563 cycles in the default build
and 6,043 at M = 2, below the bound because a write that lands in a drain costs no cycle. With a
fault planted in a copy of the source, so that every result write holds the issue for two
cycles, the induction fails on the bound.

The latch array check is bounded. It needs the two-phase clock model, and in
the induction step of this flow the clock of that model does not toggle. At
four entries every reachable state of the array and its input registers is
reached within 14 cycles of reset, and the check runs 24 cycles.

The solve's induction closes on an accounting invariant. The result path has
no stall, so the wrapper keeps the cycles since each group's last product,
checks the fixed result latency and equates the outstanding count with the
groups in flight. The build's bound is proved by tying the cycles since its
start to its fixed schedule of setup, prefetch, eight points for every round of
every branch and batch, drain and decision.

Not proved:

* the values of the frequency, gain and threshold registers, which sit on gated
  registers that the register-file proof cuts,
* the register file's rule that LUT_SWAP never meets a build write, which the
  actuator proof assumes.

Mutation testing
----------------

``make mutants-all`` applies each row of ``dv/mutants/mutants.tsv``, a table
of deliberate test bugs, to its own copy of the source and runs the test named
in the row, and CI runs it. It fails on a mutant that is neither killed,
proved equivalent by ``eqy`` or ``sby`` nor one of at most two waivers, and a
proof that cannot run counts as not proved. ``make mutants`` runs the rows of
the units listed in ``dv/mutants.mk``, which is every unit. The table holds 112
rows, 55 of them in control logic, with six to eleven rows and both classes in
every unit. Ten survivors had once been redrawn on an argument (M41, M61,
M78, M90, M91, M99, M101, M102, M110 and M114). They are live rows again with
their original faults, the rows drawn in their place stay, and each is
killed, proved or waived. *Mutation testing*, the document kept with the
table, describes the draw, the proofs and the run time.

==============  =====  ======  ==========  ======
unit            rows   killed  equivalent  waived
==============  =====  ======  ==========  ======
hmp_dpd_act     11     11
hmp_carrier     7      6                   1
hmp_gram        8      8
hmp_cfr_peak    6      5       1
hmp_cfr_cpg     6      3       3
hmp_interp      6      5       1
hmp_regs        9      8       1
hmp_guard       8      6       2
hmp_solve       8      8
hmp_align       7      5       2
hmp_lutgen      9      4       5
hmp_obs         10     8       1           1
hmp_adapt_seq   11     9       2
hmp_regs_adapt  6      6
total           112    92      18          2
==============  =====  ======  ==========  ======

The figures are those of ``make mutants-all`` in the ``.ci/run`` recorded in
the README. M41 and M91 are the two waived rows, with their reasons in the
table. M61 is killed by the case ``lut_window`` of the register file
testbench and M99 by a check of the settle time of a run that leaves the
vector reset in the observation testbench. The other returned rows are
proved with ``eqy`` (M90, M110 and M114) or with an ``sby`` miter of the
unchanged and the mutated unit (M78, M101 and M102). With the four-stage
arithmetic array no abort of the alignment case ``abort`` met a pair waiting
for a write slot, so M130 survived it; ``abort_filter`` now also aborts in the
middle of the filter pass at delay 0, where such a pair waits, and kills it. Four cases were added for mutants that every other case missed:
``counters_reset`` of the guard testbench, which reads the event counters
after reset, a check of the reset values of the capture figures, phase and
iteration at the start of the observation testbench, ``enable_before_traffic``
of the predistorter testbench, which enables the first pairs after reset, and
``vector_range`` of the solve testbench, whose solution vector exceeds its
48-bit word and must be rejected with COEF_RANGE.

Capture position and DC removal
-------------------------------

``adapt_capture_offset`` failed until OBS_CTRL.DC_SHIFT reset to 16. At the
earlier reset value of 12 the DC estimate averaged over about 4,096 pairs and
also followed the transmit signal's own content near DC. The estimate that
was frozen for a capture then missed the offset that the bench adds by up to
tens of LSB, the fit took the residual as part of the observation, and the
LUT built from that capture lost up to 3 dB of ACLR. Which capture missed most
depended on the samples before it, so the result moved with the capture
position. The double-precision model has no offset to remove. The harness
option ``--dc-shift`` and the DC miss printed for every checked iteration
showed it. The DC miss in the table is that of the last capture, in LSB and in
dB below the capture rms, and the distance is to the run's own
double-precision model.

==============================  ========  ===============  ========  ========  ========
run                             DC_SHIFT  DC miss          ACLR      model     distance
==============================  ========  ===============  ========  ========  ========
adapt_capture_offset, moved 0   12        42.2, -33.6 dB   -57.85    -59.75    1.90
moved 3 cycles                  12        42.6, -33.5 dB   -57.62    -59.76    2.14
moved 300 cycles                12        64.4, -30.0 dB   -56.75    -59.96    3.21
adapt_capture_offset, moved 0   16        4.3, -53.5 dB    -59.55    -59.75    0.20
moved 3 cycles                  16        4.3, -53.4 dB    -59.35    -59.76    0.41
moved 300 cycles                16        5.7, -50.9 dB    -59.91    -59.96    0.05
adapt_one_carrier_seed112       12        34.7, -35.3 dB   -57.29    -58.93    1.64
adapt_one_carrier_seed112       16        1.6, -62.1 dB    -58.96    -58.93    0.03
==============================  ========  ===============  ========  ========  ========

These rows come from the design with the three-stage arithmetic array, with
DC_SHIFT given by ``--dc-shift``. In ``adapt_one_carrier_seed112`` the six
captures missed by 13.3 to 46.3 LSB at 12 and by 1.6 to 10.7 LSB at 16, where
the 10.7 belongs to the first capture, before the slower estimate has settled
after reset. With the four-stage array and the reset value of 16, ``make
test`` gives -60.31, -60.21 and -60.36 dBc for the three runs of
``adapt_capture_offset`` (0.15 dB apart), against -60.33, -60.28 and -60.25
dBc from their models, and the test is no longer a known failure.

Not yet covered
---------------

A test that fails stays in the suite and is listed in
``dv/tests/known_failures.txt`` with its reason. It holds one test,
``min_adapt_wideband_lambda31_seed135``. The specification bounds the
coefficient error for LAMBDA up to 16. At LAMBDA 31 on the smallest build
the specified 20-bit scaled basis of that capture, solved in double
precision, already lies -38.2 dB from the regularized ``lstsq`` solution,
and the design gives -37.41 dB.

The solve testbench checks LAMBDA 0 to 16 against the double-precision
solution of the words it is given. Against the unscaled basis of the capture,
the specified words themselves can miss the bound. In the sweep at MEM_DEPTH 2
(``tb --test sweep`` of the ``solve_m2_l16`` build) the wideband captures of
4,000 and 7,000 LSB rms give up to -38.6 dB at LAMBDA 16 and -48.5 dB at
LAMBDA 14, while the solve lies at most -59.1 dB and -68.6 dB from the
solution of its words.

Two trips of both causes in one window, and an IRQ_STATUS write-one-to-clear
in the same cycle as a new event, cannot be placed at an exact cycle from the
ports, so the guard and register file testbenches place them.

The saturation of the scaled basis in ``hmp_gram_basis`` is never reached.
No component of ``y'`` exceeds the peak magnitude *R*, so by the
specification's arithmetic no scaled component reaches 2^19, which ``make
adapt-check`` confirms for every *R*. No test is known to saturate a filtered
or normalized alignment sample of ``hmp_align``, which needs an aligned
observation with a magnitude of 2^15 or more, as only a capture near full
scale gives. Verilator cannot count either branch (see the coverage
exclusions). The sequencer and alignment state machines have no
assertion that their state register holds a named state.

The then-arm of ``left_overflow`` in ``hmp_solve_path`` (a left shift of the
solve's result of 80 bits or more) is hit in the current suite, as the merged
coverage of ``make coverage`` shows. The test that hits it has not been
singled out.

Netlist test
------------

``make netlist-test`` checks the synthesized whole-design netlist against the
RTL. The harness runs the scenario ``netlist_trace`` (``--seed 11 --frame
800``), and ``--port-trace`` writes the value of every port in every cycle.
The testbench ``syn/hmp_top_gate_tb.sv`` drives the trace's inputs into the
netlist in Icarus, with every flop and SRAM word unknown at the start, and
compares every control output and ``prdata`` in every cycle from the sixth
cycle of reset on, and the DAC word in every cycle with ``dac_valid``, with
the outputs of the RTL run. An unknown value is a difference, so the run also
shows that the netlist leaves reset with every control output known. The
whole trace is replayed unless ``NETLIST_CYCLES`` gives fewer cycles. The
same scenario runs against the model in ``make test`` as the test
``netlist_trace``, so a change that breaks the trace fails in CI before any
netlist is built.

Icarus simulates the netlist at 15 to 60 cycles a second while the datapath
carries zeros, and at one to three cycles a second once carrier samples flow,
depending on the other work on the machine. The scenario therefore does its
setup while the stream is zero and keeps the carrier traffic to one frame:

1. Reset, ID and PARAMS, IRQ_ENABLE.
2. A random LUT around unity with branch 0 at one and a half times unity,
   written entry by entry (256 writes of five cycles), swapped, and the
   predistorter enabled with a ``G_out`` of 30,000, so that peaks saturate.
3. The same 18 MHz pulse table into both stages. A table flips only when
   every one of its 255 words was written, so this is the cheapest load that
   the specification allows (510 writes of five cycles).
4. One OFDM carrier at -12 dBFS, CFR thresholds 4 dB (stage 1) and 3 dB
   (stage 2) above its rms, so that both stages start pulses and run out of
   generators, and the guard limits of a peak trip.
5. A commit, and as soon as it is over, a second commit that switches the
   carrier off at the next frame strobe.
6. Within that frame: a stage-2 histogram of 128 pairs, during which the
   guard is enabled, trips on peaks, ramps to mute (ramp step 0x800) and is
   released into open limits, and then a DAC histogram of 128 pairs.
7. The chain drains, the counters and IRQ_STATUS are read, every interrupt
   bit is cleared and ``irq`` must fall.

The harness checks the run against the model as in every other scenario, and
the scenario also fails if either stage starts no pulse or hard-clips no
peak, if the guard does not mute, or if CFR_CLIP, DAC_SAT or GUARD_TRIP is
not raised. The testbench fails on any difference, on a missing or unparsed
trace line, on a trace that ends before the cycles to compare and on a trace
without a DAC pair, and the target fails on a missing netlist, a failed
reference run, a compile error and a run without its pass line. It runs
outside CI, after ``make synth`` or ``make timing``.

The Measured results document gives the figures of the last run.

The first run found the CFR generators' gain registers unknown until a
generator's first pulse: the gate models of the products of an unknown gain
and a zero tap are unknown, the unknown reached stage 2's peak qualification,
busy counters and hard-clip event, and from there ``irq``, ``prdata``,
``pready`` and every DAC word. The gains were then cleared in reset. They
have no reset now, and a generator forces its terms to zero outside a pulse
instead, so an unknown gain does not reach the pulse sum.

Layout
------

Each laid-out unit has a reset test of its netlist from unknown state
(``make pnr-gate``). The unit's testbench ties every input idle, and Icarus
starts every flop and SRAM word unknown. Reset is held for eight clocks, and
the run fails if any control output is unknown in any of the sixteen clocks
that follow. Data outputs may stay unknown, and their count of unknown bits
is printed.

The control outputs are the handshakes, valids, commit marks, events,
reasons, phase controls, RAM enables and write strobes and the unit's own
state flags (``pa_mute``, ``tripped``, ``stale``). Sample words, RAM
addresses and data, counters, statistics and the configuration values that
``hmp_regs`` hands to the units count as data, and so do the write flags of
the RAM windows, which hold the last APB direction and are read only with
their request.

The test takes its port widths from the build (``PNR_CONFIG``), and a port
width that differs from the netlist fails its compile. Results on the RTL
before the reset leaves and the placed-timing changes of the design document,
on the flow's synthesis of each unit (``1_2_yosys.v`` of ``make pnr`` or
``make pnr-synth``) and on the routed netlist (``6_final.v``) of every unit
laid out:

==========  =======  ==========  =========  ========================================
unit        build    netlist     cells      result, unknown data bits after reset
==========  =======  ==========  =========  ========================================
u_regs      min      synthesis   5,068      pass, 257 of 708
u_carrier   min      synthesis   79,668     pass, 0 of 32
u_regs      default  routed      8,759      pass, 257 of 756
u_interp    default  routed      19,462     pass, 0 of 64
u_cfr1      min      routed      40,891     pass, 0 of 96
u_guard     default  routed      31,356     pass, 0 of 992
u_obs       default  routed      15,109     pass, 256 of 592
u_align     default  routed      16,259     pass, 64 of 662
u_solve     default  routed      26,020     pass, 242 of 538
u_lutgen    default  routed      6,058      pass, 10 of 520
u_cfr1      min      synthesis   44,843     pass, 0 of 96
u_dpd_act   min      synthesis   119,445    pass, 0 of 160
u_guard     default  synthesis   34,609     pass, 0 of 992
u_guard     min      synthesis   34,609     pass, 0 of 992
u_obs       default  synthesis   11,669     pass, 256 of 592
u_obs       min      synthesis   10,842     pass, 256 of 592
u_align     default  synthesis   13,421     pass, 64 of 662
u_align     min      synthesis   13,360     pass, 64 of 662
u_gram      min      synthesis   171,053    pass, 1,366 of 1,594
u_solve     default  synthesis   22,670     pass, 242 of 538
u_solve     min      synthesis   22,396     pass, 242 of 538
u_lutgen    default  synthesis   4,488      pass, 10 of 520
u_lutgen    min      synthesis   4,409      pass, 10 of 520
==========  =======  ==========  =========  ========================================

The synthesized cell counts include the synthesis buffers, and the routed
count is the standard cells without fill and antenna cells. The unknown data
bits are the RAM read data of the capture and Gram macros, the window
payloads of ``hmp_regs``, and data registers of the adaptation units that
have no reset (array operands and results, RAM addresses and write data).
The default-size synthesized netlists of ``u_carrier``, ``u_cfr1``,
``u_dpd_act`` and ``u_gram`` have not been run on this RTL, and
``u_carrier``, ``u_dpd_act`` and ``u_gram`` have no routed netlist. Before the testbenches took
the build's carrier count, the ``u_carrier`` and ``u_regs`` tests compiled
against their min netlists with Icarus padding or pruning the carrier
configuration ports and passed. The target now fails on that.
