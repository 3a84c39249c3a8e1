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
generator allocation and the pulse-table writes. They are compiled into every
simulation.

``dv/model`` also holds the signal models: a 64-QAM OFDM source, the CFR
pulse routine, a generalized memory polynomial PA with compression and AM/PM
whose coefficients can change at a given sample, the observation path
(integer and fractional delay, complex gain, DC offset, noise and 14-bit
quantization) and a double-precision predistorter of the same structure,
fitted offline by indirect learning. ``dv/scripts/analyze.py`` computes ACLR
(E-UTRA definition, adjacent channels at ±B/0.9 over the occupied bandwidth
B), EVM and the PAPR at a CCDF of 0.01 % with ``scipy.signal.welch`` and
NumPy, and ``dv/scripts/check_filters.py`` checks the composite and the
interpolator output of a run against ``scipy.signal.upfirdn``.

Unit testbenches
----------------

The CFR stage and the predistorter have testbenches of their own
(``dv/unit``), which drive the unit ports directly and compare every output
sample with the model.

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
\*_cfr_target              CFR PAPR and EVM on the stage-2 output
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
counters, sample_count     counters, CLEAR_COUNTERS, interrupts, SAMPLE_COUNT
reset_traffic              reset in mid-traffic, APB access and carrier
                           transfer in the first cycle after reset, reset
                           values of every register and port
random_init_*              runs from random initial state
min_*, max_*               the parameter extremes
one_carrier_pa             fixed-LUT linearization against the PA model
adapt_*                    adaptation (not built, known failures)
=========================  ===================================================

Mutation testing
----------------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv``, a table of
deliberate test bugs, to its own copy of the source and runs the test named in
the row. ``dv/mutants/README.rst`` describes the draw and the outcomes.

Not yet covered
---------------

The adaptation path is not built, so the ACLR improvement target, the
coefficient check against the regularized least-squares solution and every
adaptation case of the design review are still to come. The test plan for it
already holds these cases, each from the adaptation rules of the interface
specification:

=========================  ===================================================
planned test               expected outcome
=========================  ===================================================
lut_overflow               a solve whose branch entry exceeds the LUT format
                           while the summed gain passes is rejected with
                           LUT_OVERFLOW, the shadow is stale and ``c_cur``
                           and the active LUT are unchanged
capture_edges              at lags of 0 and ±40 only rows with every delayed
                           sample valid are accumulated, and the coefficients
                           match the reference on the same rows within -40 dB
constant_envelope          a constant-envelope capture is rejected with PIVOT
                           at the default LAMBDA
build_reject_then_adapt    a BUILD rejected by the gain bound leaves ``c_cur``
                           unchanged, and a following adaptation with
                           ``mu = 0.5`` lands on the value computed without it
=========================  =================================================== Two trips of both
causes in one window, and an IRQ_STATUS write-one-to-clear in the same cycle
as a new event, are not tested at the top level, because the exact cycle
cannot be placed from the ports.
