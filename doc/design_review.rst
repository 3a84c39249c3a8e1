Design review
=============

Before design work the plan was reviewed independently of its writing, by
working concrete cases through it. A second review of the plan added the cases
S1 to S4. Each row gives the failing case, its severity, the fix and the test
or run that covers it. A test is named as in the test list, a unit testbench
case together with its testbench, a proof by its wrapper in ``make formal``,
and a run by its make target.

CI runs ``make lint test elab coverage formal mutants-all``, which includes
every top-level test, every unit testbench case and every proof named below.
``make synth``, ``make timing``, ``make unit-area``, ``make width-sweep-act``
and ``make hold-sweep`` run outside CI, and a row that only they cover says
that no test covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Learning from the DAC word, after ``G_out``, settles on a wrong inverse.
       With ``G_out`` at 0.8 and a third-order PA only 5 dB of the distortion
       is removed, and at 0.5 ACLR gets worse.
     - serious
     - The capture reference is the branch sum ``v`` before ``G_out``.
     - ``adapt_one_carrier`` and ``adapt_gout_08`` each meet the 15 dB
       improvement and the 2 dB margin to the double-precision model, and
       ``adapt_gout_08`` also ends within 2 dB of the double-precision model
       at unity ``G_out``. ``adapt_gout_pair`` adapts at ``G_out`` 0.8 and
       1.0 on one seed, and both meet the 15 dB improvement with adapted
       ACLRs within 2 dB of each other.
   * - R2
     - A commit that switched every unit in the same clock left about 190
       old-level samples between the carrier unit and CFR stage 2 facing the
       new threshold, so pulses overflowed and samples were hard-clipped.
     - serious
     - A commit marker travels with the stream and each unit switches on the
       marked sample. Committed registers refuse writes until COMMIT_DONE.
     - ``commit_all``, ``min_commit_all`` and ``max_commit_all`` halve the
       carrier gains and both CFR thresholds, move carrier 0 by 1 MHz and
       change ``G_out`` and the pulse tables in one commit, then restore them
       in a second. Every stream point stays bit-exact with the model, which
       switches every unit on the marked sample, and the hard-clip counts
       equal the model's. Register file testbench case ``commit_refusals``,
       and the ``hmp_regs`` proof (no committed register or pulse-table word
       is written while a commit is armed or in flight).
   * - R3
     - Checking diagonally loaded coefficients against plain least squares
       misses the -40 dB target by a wide margin.
     - serious
     - The reference is the least-squares solution of the same regularized
       problem on the same aligned capture.
     - coefficient check at -40 dB in every iteration of
       ``adapt_one_carrier``, ``min_adapt_one_carrier``,
       ``mid_adapt_one_carrier``, ``max_adapt_one_carrier``,
       ``adapt_pa_step``, ``adapt_low_drive`` and ``adapt_very_low_drive``
   * - R4
     - An unscaled 18-bit basis keeps too few bits in the highest orders, and
       a 24-bit solve mantissa gives only -22 dB coefficient error.
     - serious
     - Power-of-two prescale per basis order, mantissas of at least 32 bits.
     - the coefficient check of R3, solve testbench cases
       ``ill_conditioned`` and ``constant_envelope``
   * - R5
     - ABORT or a guard trip could not stop a running phase, and a trip in the
       clock of the swap acknowledge reported a reject for a live LUT.
     - serious
     - Abort and abort acknowledge in the phase handshake, windows freed only
       after it, and the sequencer alone grants the swap.
     - ``min_adapt_abort_wait``, ``min_adapt_abort_capture``,
       ``min_adapt_abort_align``, ``min_adapt_abort_accum``,
       ``min_adapt_abort_solve`` and ``min_adapt_abort_build``, each followed
       by a checked iteration. ``min_adapt_abort_after_grant`` (ABORT in SWAP
       keeps the accepted iteration), ``min_adapt_guard_trip_grant`` (a
       measured peak trip early in the build and after the swap acknowledge,
       then on the last cycle that still rejects, found by bisection, and on
       its neighbours, every outcome on one side of one boundary) and
       ``min_adapt_guard_grant`` (a mute late in BUILD and in SWAP). The
       ``hmp_adapt_seq`` proof (a grant never follows an abort, trip or
       reject, and ABORT rejects within 72 cycles) and the abort acknowledge
       within 64 cycles in the ``hmp_align``, ``hmp_gram``, ``hmp_solve`` and
       ``hmp_lutgen`` proofs. No test checks where the boundary lies against
       the grant, because the specification places the grant by its effect.
   * - R6
     - LUT_SWAP and BUILD could bypass a reject, swapping a rejected or half
       built bank into use.
     - serious
     - Stale mark on a rejected or aborted build, LUT_SWAP refused while stale
       or busy, BUILD refused while busy.
     - ``lut_refusals`` (LUT_SWAP and ENABLE refused before a whole bank is
       written), ``adapt_refusals`` and ``min_adapt_refusals`` (BUILD and
       LUT_SWAP refused in WAIT, CAPTURE and ALIGN of a run and during a
       BUILD), ``adapt_lut_swap_in_build`` (LUT_SWAP of a whole shadow bank
       written back to back through the BUILD phase of a run, every write
       refused, and the run accepted with the one swap of its own build),
       ``adapt_lut_overflow`` and ``adapt_gain_bound`` (no swap after a
       rejected build, and LUT_SWAP of the stale shadow refused, also after
       one more shadow write), the register testbench ``tb_regs_adapt``
       (BUILD and LUT_SWAP refused while a run is busy), and the scoreboard
       check of every adaptation test that the actuator never used a rejected
       bank. The rule that LUT_SWAP never meets a build write is not proved.
   * - R7
     - Pulse-table writes pending at a commit left generator copies with
       different tables, and a partly written table mixed two generations.
     - serious
     - Writes refused while a commit is armed or in flight, and a table flips
       only when every word was written since the previous commit.
     - ``pulse_tables``, ``min_pulse_tables`` and ``max_pulse_tables``
       (writes refused while a commit is armed, a partial table that does not
       flip), CFR stage testbench cases ``apb_race``, ``commit_in_flight``
       and ``partial_table``, and the ``hmp_regs`` proof (no pulse-table word
       is written while a commit is armed or in flight)
   * - R8
     - Two 18 MHz carriers do not fit the 30.72 Msample/s composite.
     - serious
     - The specification limits the occupied bands after NCO offset to
       ±13.5 MHz, narrowed to ±10.5 MHz by A2.
     - ``two_carrier_cfr_target`` (two 9 MHz carriers at ±6 MHz, on the
       edge of the limit, meet the PAPR and EVM targets), ``two_carrier``,
       ``max_two_carrier``, ``two_carrier_retune`` and
       ``two_carrier_retune_late`` (bit-exact and the filter check),
       ``two_carrier_retune_cfr_target`` (carrier 1 moved 1.5 MHz inward at a
       commit in mid-traffic, PAPR and EVM targets on the stage-2 output
       after the retune's marker has passed it), ``adapt_two_carrier`` (ACLR
       within 2 dB of the double-precision model). No adaptation run
       retunes a carrier.
   * - R9
     - The area estimate left out about 180 transmit multipliers.
     - serious
     - A multiplier count per unit and the area-saving structures of the plan,
       with an early synthesis.
     - ``make synth``, which counts the multipliers of every unit. It runs
       outside CI, and no test covers the row.
   * - R10
     - Unbounded TDD restarts hung a run without an interrupt.
     - minor
     - RESTART_LIMIT rejects the iteration.
     - ``adapt_short_bursts`` (bursts shorter than SETTLE plus a capture
       reject with RESTART_LIMIT), ``adapt_restart_limit`` (RESTART_LIMIT 2
       and 0 against periodic bursts) and ``min_adapt_tdd_restart``
   * - R11
     - A mute or a ramp-up during a capture biased the fit.
     - minor
     - Capture waits for unity guard gain, and a mute rejects the iteration.
     - ``adapt_mute_capture`` (a mute during a capture rejects, and a run
       started during the ramp waits for unity gain) and
       ``min_adapt_guard_grant``
   * - R12
     - A threshold change between qualification and scaling could give a
       negative pulse amplitude.
     - minor
     - The threshold travels with the peak.
     - ``commit_all``, CFR stage testbench case ``commit_in_flight`` (a new
       threshold with peaks on both sides of the marker)
   * - R13
     - A histogram after the actuator moves the 0.01% point of the CFR target.
     - minor
     - The CFR target is measured on the stage-2 output and the histogram has
       a source select.
     - ``one_carrier_cfr_target`` (target at the stage-2 output),
       ``hist_gap`` (histograms from both sources), guard testbench cases
       ``hist_gap`` and ``hist_restart``
   * - R14
     - ``c_cur`` had no reset value.
     - minor
     - Identity at reset, and firmware builds the identity LUT before ENABLE.
     - ``adapt_reset`` and ``min_adapt_reset`` (``c_cur`` and ``c_new`` read
       as identity after reset, and the identity BUILD leaves ``c_cur`` as
       identity)
   * - R15
     - The Gram RAM could not hold 560 entries of 96 bits, and four lags per
       pass missed the alignment budget.
     - minor
     - Three 1024x32 macros, eight lags per pass.
     - ``adapt_phase_cycles``, Gram testbench case ``accum_random``
       (accumulation within 5 % of the MAC minimum, and within 600,000
       cycles in the default build) and the budget check of every completed
       alignment in the alignment testbench (for example ``delay_plus_63``).
       The three 1P 1024x32 Gram macros are shown by ``make synth``, outside
       CI.
   * - R16
     - The pulse start parity was stated the wrong way round, and the clip
       counters had two owners.
     - minor
     - Wording fixed, and the guard owns the clip counters.
     - guard testbench cases ``clear_same_cycle`` and ``counters_reset``,
       and ``cfr_overflow``, ``min_cfr_overflow`` and ``max_cfr_overflow``
       (hard-clip counts read back against the model) for the clip counters.
       CFR stage testbench cases ``peak_lane0`` and ``peak_lane1`` for the
       pulse start parity.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - Nearly collinear memory taps give large branch entries of opposite
       sign. An entry beyond the LUT format saturates, so the stored LUT
       differs from the solved one by several dB while the gain check on the
       sum still passes, and nothing rejects it.
     - serious
     - A build rejects with reason LUT_OVERFLOW when any branch entry exceeds
       the LUT format before saturation. The gain check stays.
     - ``adapt_lut_overflow``
   * - S2
     - Rows at the capture edges, without valid delayed samples or aligned
       data, enter the fit and dominate the memory-tap directions. A reference
       solution on the same rows repeats the error.
     - serious
     - Alignment reports the first and last valid aligned sample, and only
       rows whose delayed samples are all valid are accumulated, in the
       design and the reference alike.
     - ``min_adapt_capture_edges``
   * - S3
     - The loaded pivot never falls below ``2^-LAMBDA G_ii``, so a pivot limit
       of ``2^-16 G_ii`` can never trip for LAMBDA up to 16, and a
       constant-envelope capture is accepted.
     - serious
     - The limit is a multiple, greater than one, of the loading term.
     - ``min_adapt_constant_envelope``, solve testbench case
       ``constant_envelope``
   * - S4
     - A BUILD rejected by the gain check left its coefficients in ``c_cur``,
       and the next damped update blended half of them into a LUT that went
       live.
     - serious
     - BUILD builds from ``c_new``, and ``c_cur`` takes ``c_new`` only at the
       swap acknowledge.
     - ``min_adapt_build_reject_then_adapt``

Review of the area budget
-------------------------

After the first synthesis the revised plan was reviewed once more for budgets
that cannot be met as written.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - A1
     - At 16-bit LUT entries and an 11-bit fraction the actuator's floor is
       about 1.8 mm², over its 1.55 mm² line.
     - serious
     - Entry and fraction widths are chosen from a model sweep against the
       linearization target and its 2 dB margin, then fixed in the
       specification and model.
     - ``make width-sweep-act`` (14-bit entries and a fraction of
       ``max(4, s - 6)`` bits, five at 16 entries, with the tables in the
       design document) at 16, 32 and 64 entries on both PA models, and
       ``make synth`` per unit, both outside CI. In CI the chosen widths are
       held by the bit-exact actuator tests and the linearization target of
       ``adapt_one_carrier``.
   * - A2
     - A ±13.5 MHz composite needs about 150 interpolator taps and 0.55 to
       0.7 mm² of constant-filter adders.
     - serious
     - The composite limit is ±10.5 MHz and the interpolator stops from
       20.22 MHz.
     - ``one_carrier`` and ``two_carrier`` (filter check of both coefficient
       tables against the specified response and of the outputs against
       ``upfirdn``) and ``two_carrier_cfr_target`` at the new edge. The area
       is shown by ``make synth`` per unit, outside CI.
   * - A3
     - Alignment, accumulation and the solve each need their own arithmetic,
       which together exceeds their area lines, and ``c_cur`` in flops alone
       is 0.07 mm².
     - serious
     - The phases share the four complex MACs of ``hmp_gram`` under one
       0.64 mm² line, and the coefficient vectors live in spare Gram RAM
       words.
     - ``adapt_phase_cycles``, the ``hmp_adapt_seq`` proof (one phase unit
       at a time owns the array and the Gram RAM), the ``hmp_gram`` proof
       (the array serves exactly the running phase's client), and the three
       coefficient vectors, which share the Gram RAM, checked after every
       adaptation run and in the Gram window by ``adapt_reset``. The area is
       shown by ``make synth`` per unit, outside CI.
   * - A4
     - The guard's ramp, squarers, window accumulators and histogram exceed
       its 0.12 mm² line.
     - serious
     - The guard line is 0.20 mm², and the histogram bins stay in flops.
     - ``make unit-area UNIT=u_guard`` and ``make synth`` per unit, both
       outside CI. No test covers the row.
   * - A5
     - Dropping resets saves no area in this library, and fewer flops save
       only about 0.45 mm².
     - serious
     - Holding banks run on a gated clock instead of an enable multiplexer
       per flop, and the word-width sweeps carry the rest of the cut.
     - ``make synth`` per unit, and ``make unit-area UNIT=u_carrier`` before
       and after the interleaved delay line with gated words and gains (0.480
       to 0.447 mm², in the design document), both outside CI. No test covers
       the row.

Review of the area budget after the second synthesis
----------------------------------------------------

The budget was split again from the measured classes of the whole design and
reviewed for lines that the named structure changes cannot reach.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - B1
     - The adaptation line had no lever on basis generation, 16.7 of the Gram
       unit's 37 multipliers in 16 by 16 equivalents. Three-multiplier complex
       MACs save only about 0.03 mm² after their pre-adders and cut the
       alignment correlation to six or four lags per pass, 55,000 to 78,000
       cycles against 60,000.
     - serious
     - Basis generation forms ``conj(y_b) y_b'`` once per branch pair and
       sample and scales it by the real power product. The array keeps its 16
       real multipliers. The factored basis was withdrawn with C1 and never
       built.
     - ``adapt_phase_cycles`` (alignment within its budget with four
       multipliers a lane) and the coefficient check of R3 on the unfactored
       basis. ``make unit-area UNIT=u_gram`` runs outside CI.
   * - B2
     - The actuator's latch banks, read multiplexers, about 40 multipliers and
       a minimal pipeline leave a floor of about 1.65 mm² against its 1.55 mm²
       line.
     - serious
     - Diagonal branch 0 and the cross terms share one complex product with
       ``x(n)``, six multipliers fewer, and the plan names pipeline depth and
       hold multiplexers for the rest of the gap.
     - The actuator testbench (MEM_DEPTH 2 and 4, bit-exact against the
       model), ``one_carrier_pa``, ``one_carrier_pa_strong`` and
       ``adapt_one_carrier``. ``make unit-area UNIT=u_dpd_act`` (2.073 to
       1.267 mm²) runs outside CI.
   * - B3
     - Adder bits were priced at 45 µm², which overstated the filter cuts, and
       one NCO table port cannot give eight lookups in five clocks.
     - serious
     - Constant-add bits are priced near 28 µm², and the shared NCO table is
       an octant table that returns sine and cosine in one word, sized to the
       specified spur level.
     - the filter check of ``one_carrier`` and ``two_carrier``, and
       ``nco_spur`` and ``min_nco_spur`` (every octant-table entry visited,
       spurs at least 66 dB below the tone). ``make unit-area
       UNIT=u_carrier`` (0.776 to 0.447 mm²) runs outside CI.
   * - B4
     - A histogram bin register file needs two read-modify-writes a clock and
       costs more per bin bit than the counters it would replace.
     - serious
     - The bins stay counters in flops, and the power sums are narrowed
       instead.
     - ``make unit-area UNIT=u_guard`` (0.261 to 0.242 mm²), outside CI. No
       test covers the area. The narrowed sums and the bin counters are
       checked against the model by guard testbench cases ``window_limit``
       and ``hist_saturation``.
   * - B5
     - The ABC area mode mostly moved area into synthesis buffers that
       placement partly restores, and the split kept 0.4 % of margin.
     - serious
     - The ABC area mode counts for nothing, ``make timing`` prints the area
       after placement and resize beside the ``make synth`` figures, and the
       split sums to 4.45 mm².
     - ``make synth`` and ``make timing``, both outside CI. No test covers
       the row.

Review of the unit area lines and the LUT hold point
----------------------------------------------------

The area changes behind the unit area lines (a factored Gram basis, three-multiplier
array lanes, a margin on the LUT hold point and new area lines) were reviewed
against the requirements, and its budgets were recomputed with an independent
numerical model.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - A Gram entry formed as an 18-bit ``conj(y(n - a)) y(n - a')`` times an
       18-bit real power product is rounded per entry, not per basis, so the
       matrix is no longer the Gram matrix of one rounded basis. The error is
       amplified by the condition number of the loaded matrix (about
       2 x 10^6 at LAMBDA 16) and gives -28 to -41 dB coefficient error
       against -40 dB, failing every seed at full drive.
     - serious
     - The factored basis is dropped. Every basis value is rounded once to 18
       bits, and the Gram line is 0.80 mm².
     - the -40 dB coefficient check in every adaptation test
   * - C2
     - In the factored basis the cross-vector factor ``conj(y) v`` peaks at
       ``R R_v`` with the reference peak 1.11 to 1.16 times the observation
       peak, so a prescale from the observation peak alone saturates it at
       about a fifth of the drive levels.
     - serious
     - Moot with C1. The array's cross-vector operand ``v`` keeps its own
       range.
     - the coefficient check of ``adapt_low_drive``,
       ``adapt_very_low_drive`` and ``adapt_one_carrier``
   * - C3
     - Rounding the hold point ``(1 + m) R`` up to a grid point makes
       ``H / R`` jump from 1.27 to 2.47 when ``R`` crosses 0.8 of a grid step,
       so at low drive a 2 % change of the capture peak moves the held gain by
       5 to 8 dB or causes a GAIN_BOUND reject.
     - minor
     - The hold point is ``H = R + floor(R m)`` exactly, the build evaluates
       at ``min(i S, H)``, and the double-precision model holds at
       ``(1 + m) R``.
     - ``adapt_capture_offset`` (captures moved by 0, 3 and 300 cycles, the
       adapted ACLRs within 1 dB of each other), ``adapt_low_drive`` and
       ``adapt_very_low_drive`` (the expected shadow bank built from the
       chip's ``R`` by the specified hold rule). ``make hold-sweep``, outside
       CI, sets the margin.
   * - C4
     - One squarer pair for the capture statistics sees every other sample
       at two samples a clock, so the recorded peak can be 0.6 dB low.
     - minor
     - The statistics keep four squares a clock.
     - the observation testbench ``tb_obs`` (CAPTURE_LEN 1024 and 4096),
       which checks CAPTURE_POWER, CAPTURE_PEAK and CAPTURE_SAT over every
       sample of both lanes at the start of every alignment, and the same
       figures against the harness replay in every adaptation test
   * - C5
     - Three-multiplier lanes widen the operands to 19 bits behind their
       pre-adders, save about 0.03 mm² and cut the alignment search to four
       lags a pass (about 79,000 cycles).
     - minor
     - The array keeps four multipliers a lane.
     - ``adapt_phase_cycles`` (alignment within its budget).
       ``make unit-area UNIT=u_gram`` runs outside CI.
