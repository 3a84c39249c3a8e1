Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and worked concrete cases through it. A second review of the plan added the
cases S1 to S4. Each row gives the failing case, its severity, the fix and the
test or run that covers it. A test marked "to come" belongs to a unit that is
not built yet.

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
     - adaptation runs at ``G_out`` 0.8 and 1.0 (to come)
   * - R2
     - A commit that switched every unit in the same clock left about 190
       old-level samples between the carrier unit and CFR stage 2 facing the
       new threshold, so pulses overflowed and samples were hard-clipped.
     - serious
     - A commit marker travels with the stream and each unit switches on the
       marked sample. Committed registers refuse writes until COMMIT_DONE.
     - ``commit_all``, register file unit test ``commit_refusals`` (present)
   * - R3
     - Checking diagonally loaded coefficients against plain least squares
       misses the -40 dB target by a wide margin.
     - serious
     - The reference is the least-squares solution of the same regularized
       problem on the same aligned capture.
     - coefficient check in every adaptation test (to come)
   * - R4
     - An unscaled 18-bit basis keeps too few bits in the highest orders, and
       a 24-bit solve mantissa gives only -22 dB coefficient error.
     - serious
     - Power-of-two prescale per basis order, mantissas of at least 32 bits.
     - coefficient check, solve unit test on an ill-conditioned matrix (to
       come)
   * - R5
     - ABORT or a guard trip could not stop a running phase, and a trip in the
       clock of the swap acknowledge reported a reject for a live LUT.
     - serious
     - Abort and abort acknowledge in the phase handshake, windows freed only
       after it, and the sequencer alone grants the swap.
     - ``min_adapt_abort_*`` in each phase, ``min_adapt_abort_after_grant``
       and ``min_adapt_guard_grant``
   * - R6
     - LUT_SWAP and BUILD could bypass a reject, swapping a rejected or half
       built bank into use.
     - serious
     - Stale mark on a rejected or aborted build, LUT_SWAP refused while stale
       or busy, BUILD refused while busy.
     - ``lut_refusals`` for the stale rules, ``adapt_refusals`` for the run
       and build rules, ``adapt_lut_overflow`` for LUT_SWAP after a rejected
       build
   * - R7
     - Pulse-table writes pending at a commit left generator copies with
       different tables, and a partly written table mixed two generations.
     - serious
     - Writes refused while a commit is armed or in flight, and a table flips
       only when every word was written since the previous commit.
     - ``table_commit``, ``table_partial`` and the CFR stage unit tests
       (present)
   * - R8
     - Two 18 MHz carriers do not fit the 30.72 Msample/s composite.
     - serious
     - The specification limits the occupied bands after NCO offset to
       ±13.5 MHz.
     - ``two_carrier`` and ``retune`` at the edge of the limit (present)
   * - R9
     - The area estimate left out about 180 transmit multipliers.
     - serious
     - A multiplier count per unit and the area-saving structures of the plan,
       with an early synthesis.
     - ``make synth`` (to come)
   * - R10
     - Unbounded TDD restarts hung a run without an interrupt.
     - minor
     - RESTART_LIMIT rejects the iteration.
     - ``adapt_short_bursts`` and ``adapt_restart_limit``
   * - R11
     - A mute or a ramp-up during a capture biased the fit.
     - minor
     - Capture waits for unity guard gain, and a mute rejects the iteration.
     - ``adapt_mute_capture`` and ``min_adapt_guard_grant``
   * - R12
     - A threshold change between qualification and scaling could give a
       negative pulse amplitude.
     - minor
     - The threshold travels with the peak.
     - ``commit_all`` and the CFR stage unit tests (present)
   * - R13
     - A histogram after the actuator moves the 0.01% point of the CFR target.
     - minor
     - The CFR target is measured on the stage-2 output and the histogram has
       a source select.
     - ``one_carrier_cfr_target``, ``hist_gap`` and the guard unit tests
       (present)
   * - R14
     - ``c_cur`` had no reset value.
     - minor
     - Identity at reset, and firmware builds the identity LUT before ENABLE.
     - ``adapt_reset`` and ``min_adapt_reset``
   * - R15
     - The Gram RAM could not hold 560 entries of 96 bits, and four lags per
       pass missed the alignment budget.
     - minor
     - Three 1024x32 macros, eight lags per pass.
     - cycle count per phase (to come)
   * - R16
     - The pulse start parity was stated the wrong way round, and the clip
       counters had two owners.
     - minor
     - Wording fixed, and the guard owns the clip counters.
     - guard unit test ``clear_same_cycle`` (present)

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
     - ``min_adapt_constant_envelope``
   * - S4
     - A BUILD rejected by the gain check left its coefficients in ``c_cur``,
       and the next damped update blended half of them into a LUT that went
       live.
     - serious
     - BUILD builds from ``c_new``, and ``c_cur`` takes ``c_new`` only at the
       swap acknowledge.
     - ``min_adapt_build_reject_then_adapt``
