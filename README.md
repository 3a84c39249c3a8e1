# Hampstead-DFE

Hampstead-DFE is a two-carrier transmit digital front end for a small-cell
transceiver on IHP SG13G2, written in SystemVerilog. It runs on one clock at
76.8 MHz, takes two 30.72 Msample/s carriers over AXI4-Stream, and delivers
153.6 Msample/s to the DAC port at two samples per clock through two stages of
peak-cancellation CFR and a generalized-memory-polynomial LUT predistorter.
Firmware drives it over APB.

```
s0_axis ─┐                                   CFR stage 1        CFR stage 2
s1_axis ─┴─ hmp_carrier ── hmp_interp ── peak ─ cpg ── peak ─ cpg ── hmp_dpd_act ──┬── hmp_guard ── dac_data
            30.72 Msps      x5, 2 lanes                                           │ v (branch sum before G_out)
obs_data ── hmp_obs (DC removal, saturation, capture RAMs, sequencer) ◄───────────┘
              └── hmp_align ── hmp_gram ── hmp_solve ── hmp_lutgen ──► shadow LUT bank in hmp_dpd_act
APB ── hmp_regs ── configuration and status of every unit, RAM windows, irq
```

## Features

These work on main and are covered by the tests:

- Two carrier inputs with a five-clock accept cadence and underflow counting,
  a 47-tap shared channel filter of 58 constant signed digits with partial
  products truncated below the final rounding, 32-bit NCOs with
  phase-continuous retune on one octant sine and cosine table shared by both
  carriers, a shared three-multiplier mixer, gains and a rounded, saturated
  sum.
- A 5x polyphase interpolator (55 constant signed-digit taps) for a
  composite of ±10.5 MHz, with a rate buffer to two samples per clock.
- Two CFR stages with peak qualification across lanes and clocks, an inverse
  square root from a 24-entry seed table and one Newton step, allocation to
  NUM_CPG pulse generators with a counted hard clip on overflow, 255-tap
  pulse tables in per-generator SRAM copies used at 11-bit taps and 10-bit
  amplitudes, and whole-table commits.
- A predistorter with 2M branches (diagonal and cross-term), latch LUT banks
  of 14-bit entries with a hitless swap between two pairs, linear
  interpolation with a fraction of 5 bits at 16 entries and 4 bits at 32 and
  64, one complex product with `x(n)` per lane shared by the first diagonal
  branch and the cross terms, output gain, rounding, saturation and bypass at
  constant latency.
- An output guard with power and peak trips, a gain ramp to mute that a
  RELEASE turns around without a step, firmware mute and a 32-bin power
  histogram from the CFR or DAC output.
- A reset synchronizer and a registered reset tree that releases every unit
  on the same cycle, three cycles after `rst_n` rises.
- An APB4 register file with the request registered before its decode (one
  wait state on registers), shadowed, frame-committed registers, a commit
  marker that switches every unit on the same sample, interrupts, counters
  and timestamps.
- On-chip adaptation by indirect learning: DC removal, saturation and
  silence checks and a synchronized dual capture of the branch sum and the
  observation (1,024 to 4,096 samples), a sequencer gated by `tdd_tx_on` with
  restarts, rejects, ABORT and a swap grant as the acceptance point,
  alignment by envelope correlation over ±64 samples with a parabolic
  fraction, an 8-tap Farrow filter and complex gain normalization, Gram
  accumulation with four complex MACs into SRAM, a block-floating-point
  diagonally loaded LDL^H solve with a damped update and a COEF_RANGE reject
  for a solution outside the coefficient format, and a Horner LUT build with
  overflow and gain-bound checks into the shadow bank, swapped hitlessly. A
  run builds the LUT up to a hold point a quarter above the capture's peak
  magnitude, not rounded to the grid, and holds it beyond, so a low drive
  level adapts and the LUT does not depend on where one capture's peak falls
  against the grid. Alignment, solve and
  build borrow the four MACs of the Gram unit. DPD_CTRL.BUILD builds a LUT
  from coefficients written over APB.

## Layout

| folder | content |
|---|---|
| `rtl/` | the RTL, file lists (`hmp.f` for the whole design), the generated constant tables and their generator in `rtl/gen/` |
| `sw/hmp_regs.h` | register header for firmware and the harness |
| `dv/` | reference model, harness `hmp_sim`, unit testbenches, checkers, analysis scripts, tests and mutants |
| `doc/` | interface specification, design, verification, design review |
| `syn/` | synthesis, timing and layout configuration, constraints and report scripts |

## Running

The test command is:

```
make lint test elab coverage formal mutants-all
```

`.ci/run` installs what this needs (Debian and pip packages, ccache for the
mutant builds) and runs it. It expects Verilator 5.052, slang, Yosys with
`read_slang`, eqy, sby and bitwuzla on PATH. The shipped builds are default,
min (NUM_CARRIERS 1, MEM_DEPTH 2, LUT_ENTRIES 16, NUM_CPG 2, CAPTURE_LEN
1024), mid (MEM_DEPTH 3, CAPTURE_LEN 2048) and max (LUT_ENTRIES 64, NUM_CPG
8). Every simulation build counts coverage. `make coverage` prints the line,
branch and cover-point figures of the test run per module and fails when a
module misses 95 % of its lines or 90 % of its branches, or a cover bin is not
hit, after the exclusions listed in the verification document, and
`make coverage-report` prints the same figures without applying the targets.
`make formal` runs the SymbiYosys proofs. `make mutants-all` runs the whole
mutation table, and `make mutants` the rows of the units whose tests pass,
which is every unit. Further targets are
`make synth` (OpenROAD flow synthesis for IHP SG13G2 with per-unit area),
`make timing` (synthesis, floorplan and global placement with resize, then
timing after buffering and the placed area), `make unit-area UNIT=u_carrier`
(a quick per-unit area with the SRAM macros as black boxes),
`make pnr UNIT=u_lutgen` (layout of one unit through detailed routing, timed
at both corners after extraction, see Measured results),
`make width-sweep-cfr` and `make width-sweep-act` (the word-width sweeps),
`make hold-sweep` (the LUT hold margin from the double-precision model),
`make area-contributors` (the largest area contributors below unit level),
`make netlist-test` (one harness run replayed on the synthesized netlist in
Icarus, after `make synth` or `make timing`), and single runs of the harness,
for example:

```
make sim-default
build/sim/default/hmp_sim --scenario one_carrier --pa default --backoff 6 --cfr-papr 8.0 --adapt 6 --seed 11
build/sim/default/hmp_sim --scenario two_carrier --retune 1 --at 120000 --seed 4
make sim-min
build/sim/min/hmp_sim --scenario pa_step --adapt 8 --params lut=16,mem=2,cpg=2
```

## Measured results

Each figure names the make target or command that measured it. Targets are
the requirements' figures.

| quantity | target | measured | measured by |
|---|---|---|---|
| ACLR improvement over no predistortion after six adaptation iterations, default PA at 6 dB back-off, one 18 MHz 64-QAM carrier, CFR at 8.0 dB | at least 15 dB | 23.89 dB (-34.50 to -58.39 dBc) | `make test` (test `adapt_one_carrier`) |
| ACLR against the double-precision model of the same structure, same run | within 2 dB | 0.44 dB (model -57.95 dBc) | `make test` (test `adapt_one_carrier`) |
| coefficient error against `numpy.linalg.lstsq` of the same regularized problem, every iteration | at most -40 dB | -46.5 to -56.8 dB | `make test` (test `adapt_one_carrier`) |
| cycles per adaptation iteration, default build, 4,096-sample capture | at most 768,000 | 648,716 (capture 2,080, alignment 44,464, accumulation 577,026, solve 23,068, build and swap 1,053, wait 1,025) | `make test` (tests `adapt_one_carrier`, `adapt_phase_cycles`) |
| CFR, 0.01 % PAPR at the stage-2 output, one 18 MHz carrier, programmed 8.0 dB | 8.0 dB within 0.3 dB | 8.00 dB | `make test` (test `one_carrier_cfr_target`) |
| CFR, rms EVM at the stage-2 output, same run | at most 4 % | 1.89 % | `make test` (test `one_carrier_cfr_target`) |
| CFR, 0.01 % PAPR and EVM, two 9 MHz carriers at ±6 MHz | as above | 8.02 dB, 1.93 % | `make test` (test `two_carrier_cfr_target`) |
| CFR, 0.01 % PAPR and EVM after carrier 1 of the two is retuned 1.5 MHz inward at a commit, measured from 256 samples after the marker leaves stage 2 | as above | 8.08 dB, 1.82 % | `make test` (test `two_carrier_retune_cfr_target`) |
| standard-cell area without synthesis buffers, whole design | at most 4.5 mm² | 5.72 mm² (8.26 mm² with the 2.54 mm² of synthesis buffers and delay cells that the floorplan step removes) | `make synth` |
| SRAM macros, reported separately | | 8 x 1P 256x64, 4 x 2P 256x32, 2 x 1P 2048x64 and 3 x 1P 1024x32, 2.534 mm² | `make synth` |
| worst setup slack before placement, slow corner, data pins, 13.02 ns | no negative slack | -1.28 ns in the predistorter (LUT latch to the lookup register, 64 endpoints, -35.0 ns in total), every other transmit unit met; the Gram unit's basis products at -4.08 ns (111 endpoints) in the run before, -2.32 ns with the operand registers that were backed out | `make synth` |
| worst setup slack after placement and resize, slow corner, 13.02 ns | no negative slack | -4.94 ns (Gram unit basis products), total negative slack -2,045.6 ns; the reset and APB port paths meet | `make timing` |
| standard-cell area after placement and resize | | 6.34 mm², 0.44 mm² of it buffers added by resize | `make timing` |
| NCO spur level, tone at 1.8755 MHz | at most -66 dBc (specification) | -72.19 dBc | `make test` (tests `nco_spur`, `min_nco_spur`) |
| latency from a carrier slot to the DAC pair | constant | 192 cycles in every mode | `make test` (printed by `hmp_sim`) |
| bit-exact match with the reference model at every stream point | every sample | every sample of every test | `make test` |

The `make synth` figures come from a tree that also held the registers ahead
of the Gram basis products, the solve's range flag and the sequencer's phase
end, which were backed out after it (about 0.02 mm² of the total, and the
Gram unit's timing, which is given from the run before). The `make timing`
figures come from the tree before this round's timing changes.

Standard-cell area per unit without synthesis buffers, from the second
whole-design synthesis and from `make synth` on the design as it stands, with
the class split of the new figure:

| unit | second synthesis (mm²) | budget (mm²) | now (mm²) | flops | latches | muxes | logic | adder bits | multipliers (16x16 eq.) |
|---|---|---|---|---|---|---|---|---|---|
| hmp_dpd_act | 2.49 | 1.55 | 1.52 | 0.170 | 0.390 | 0.012 | 0.939 | 3,972 | 60 (30.0) |
| CFR, two stages | 1.38 | 0.95 | 1.19 | 0.296 | 0 | 0.033 | 0.863 | 7,988 | 58 (32.2) |
| hmp_carrier | 1.00 | 0.58 | 0.60 | 0.194 | 0 | 0.010 | 0.398 | 3,898 | 5 (5.2) |
| hmp_interp | 0.38 | 0.27 | 0.23 | 0.058 | 0 | 0.009 | 0.164 | 2,949 | 0 |
| hmp_guard | 0.33 | 0.18 | 0.33 | 0.088 | 0 | 0.009 | 0.232 | 5,841 | 4 (4.0) |
| hmp_regs | 0.08 | 0.08 | 0.08 | 0.041 | 0 | 0.001 | 0.034 | 192 | 0 |
| hmp_gram, hmp_align, hmp_solve, hmp_lutgen | 1.73 | 0.78 | 1.63 | 0.411 | 0 | 0.133 | 1.088 | 7,282 | 50 (43.8) |
| hmp_obs | 0.16 | 0.06 | 0.14 | 0.042 | 0 | 0.006 | 0.088 | 2,022 | 0 |
| total | 7.54 | 4.45 (target 4.5) | 5.72 | 1.301 | 0.390 | 0.213 | 3.808 | 34,144 | 177 (115.3) |

Adaptation in the other builds and scenarios, all at 6 dB back-off on the
default PA unless named:

| test | build | ACLR adapted | without predistortion | double-precision model |
|---|---|---|---|---|
| `adapt_low_drive` (composite at -13 dBFS, 6 iterations) | default | -58.11 dBc | -34.53 dBc | -59.15 dBc |
| `adapt_very_low_drive` (composite at -20 dBFS, 6 iterations) | default | -59.14 dBc | -34.59 dBc | -59.44 dBc |
| `adapt_two_carrier` (two 9 MHz carriers, 3 iterations in one run) | default | -57.44 dBc | -31.52 dBc | -57.55 dBc |
| `adapt_gout_08` (G_out 0.8, 6 iterations in one run) | default | -58.64 dBc | -34.47 dBc | -58.84 dBc |
| `adapt_gout_pair` (G_out 0.8 and, in a companion run on the same seed, 1.0, 6 iterations in one run each) | default | -59.37 and -59.38 dBc | -34.79 dBc | -60.16 and -60.00 dBc |
| `adapt_pa_step` (PA step in iteration 4 of 8) | min | -60.14 dBc | -33.24 dBc | -61.53 dBc |
| `min_adapt_one_carrier` (M 2, 16 entries, 1,024 capture) | min | -58.53 dBc | -34.55 dBc | -59.71 dBc |
| `mid_adapt_one_carrier` (M 3, 2,048 capture, 3 iterations) | mid | -57.33 dBc | -34.57 dBc | -57.45 dBc |
| `max_adapt_one_carrier` (64 entries, 8 generators, 2 iterations) | max | -52.42 dBc | -34.61 dBc | -52.89 dBc |

Fixed-LUT linearization. The harness also fits a predistorter of the
specified structure offline, in double precision, from its own PA model,
quantizes it to the 14-bit LUT format, loads it over APB and swaps it in,
which exercises the actuator on its own.

| PA model, 6 dB back-off, one 18 MHz carrier | ACLR without predistortion | ACLR with the fixed LUT | double-precision actuator | measured by |
|---|---|---|---|---|
| default | -34.60 dBc | -64.28 dBc | -65.04 dBc | `make test` (test `one_carrier_pa`) |
| strong | -33.37 dBc | -69.91 dBc | -71.42 dBc | `make test` (test `one_carrier_pa_strong`) |

Layout of one unit (`make pnr UNIT=u_lutgen`, stock OpenROAD flow on IHP
SG13G2, timed after routing with extracted parasitics):

| figure | `u_lutgen` |
|---|---|
| die, core | 632.3 x 632.3 µm, 591.8 x 585.9 µm |
| utilization, standard-cell area, macros | 55.2 %, 0.191 mm², none |
| setup slack, slow and fast corner (worst, total) | +1.473 ns, 0; +6.115 ns, 0 |
| hold slack, slow and fast corner (worst, total) | +0.378 ns, 0; +0.177 ns, 0 |
| DRC and antenna violations after routing | 0, 0 |
| power reported by the flow, slow and fast corner | 38.50 mW, 58.70 mW |
| routed netlist from unknown state in Icarus (`make pnr-gate UNIT=u_lutgen`) | every control output known after reset |

`.ci/run` (`make lint test elab coverage formal mutants-all`) took 3,271 s
on a clean clone on an 8-core machine that also ran a four-core layout and,
for the first half of the run, a whole-design synthesis.

## Known issues

| issue | reason |
|---|---|
| Standard-cell area is over the 4.5 mm² target. | 5.72 mm² without synthesis buffers in `make synth` (5.68 mm² before this round's timing registers), from 7.54 mm², after the third round of structure changes. The three largest remaining contributors are the adaptation units (1.63 mm² against their shared 0.78 mm² line: flops 0.41, multiplexers 0.13, logic 1.09 mm², 50 multipliers of 43.8 in 16 by 16 equivalents, most of them in the Gram unit's array and basis generation), the predistorter (1.52 mm², under its 1.55 mm² line: latches 0.39, flops 0.17, logic 0.94 mm², 30.0 multiplier equivalents) and the two CFR stages (1.19 mm² against 0.95: flops 0.30, logic 0.86 mm², 32.2 multiplier equivalents). The guard (0.33 against 0.18) and `hmp_obs` (0.14 against 0.06) are also over their lines. |
| The basis generation of the Gram unit is not rebuilt. | Forming `conj(y_b) y_b'` once per branch pair and scaling it by the real power product changes the specified Gram arithmetic and the -40 dB check; it was not built in this round. The per-basis exponents of the solve also stay in flops. |
| Setup timing fails at 13.02 ns at the slow corner. | After global placement and resize `make timing` gives -4.94 ns worst slack and -2,045.6 ns in total, from -12.24 ns, and the reset and APB port paths that failed before now meet. The failing paths are logic depth: the Gram unit's basis products (an 18 by 18 product behind the slot multiplexer, -4.94 ns, 337 endpoints), the solve's range flags (-4.54 ns, 285), the predistorter's shared `x(n)` gain products (-3.54 ns, 1,241), the guard's histogram power sum (-3.16 ns, 88), and smaller misses in the register read multiplexer, the CFR stage-1 power, the sequencer cycle counters, the interpolator and the carrier mixer. Each needs a pipeline stage or a narrower operand. The predistorter's operand sums now form a clock early so no adder precedes a multiplier, the guard registers its histogram magnitudes, and the register file decodes its read selects in the setup phase, all at unchanged latency and bit-exact (`make unit-timing` before placement: +4.91, +4.29 and +7.78 ns on those paths); `make timing` has not been run on them. Registers ahead of the Gram basis products, the solve's range flag and the sequencer's phase end were built and backed out, because the later captures they caused left `mid_adapt_one_carrier` 3.9 dB from the double-precision model (see the adaptation figures row). |
| Two saturations have no test, and Verilator cannot count a branch that returns. | `make coverage` passes: every module has at least 95 % of its lines and 90 % of its branches and every cover bin is hit, with the exclusions and their reasons listed in the verification document. No test saturates the scaled basis of `hmp_gram_basis` or a filtered or normalized sample of `hmp_align`, which needs an aligned observation of 2^15 or more. Verilator 5.052 leaves the counter out of the then-branch of an `if` that returns from a function, so those two saturations, and the ones that tests do reach (CFR pulse amplitude, histogram bins, predistorter read positions), are excluded for that reason. |
| The CI run has not been timed on an idle machine. | `.ci/run` took 3,271 s, over the 45-minute aim, while the machine also ran a four-core layout and a whole-design synthesis; `make mutants-all` (100 rows, 86 killed and 14 proved equivalent by `eqy`) is its longest part after the test suite, because the mutant copies build their harnesses with an empty `ccache` and the `eqy` proofs that read a whole unit (M53, M75) take minutes each. Ten equivalent rows were redrawn rather than proved, because their proofs need a neighbouring unit or a RAM model. |
| Not every formal property is proved. | The done or reject of the solve has no proved bound (only its abort acknowledge is bounded), because no elapsed-time function of its nested row, column and inner-product loops has been written. The latch array check is bounded at 24 cycles because the induction step of the two-phase clock model does not advance the clock, and the proofs run at the smallest parameters except the peak allocator, which is proved at NUM_CPG 2, 4 and 8. |
| At 16 LUT entries the 4-bit interpolation fraction is close to the 2 dB margin. | `make width-sweep-act` now also sweeps the 16-entry build and fails there on the strong PA (2.12 dB from the double-precision actuator against 2 dB); a fraction of `(rc - i S) >> 6`, five bits at 16 entries, would give 1.03 dB. The default PA and the tested builds hold. |
| The adaptation figures move with the capture positions. | A change of latency moves every capture, and the hold of the LUT at the capture's peak depends on that one capture, so a test's ACLR moves by up to about 2 dB between trees on the same seed. Registers that made an accumulation 2 cycles and a solve 223 cycles longer moved the captures of `mid_adapt_one_carrier` so that its last capture's peak (24,442) fell just below the grid point 24,576 while the double-precision model's fell above it; the chip's LUT then held one grid point lower and ended 3.94 dB from the model (-53.01 against -56.95 dBc), a failed check. Those registers were backed out. A hold with a margin above the capture's peak, or at the largest peak of the run, would remove this dependence and is not built. Each test runs one seed. |
| Very low captures can reject with COEF_RANGE. | At low drive the high-order coefficients are barely observable and relative loading does not regularize them; a capture of about 800 LSB rms gave cross-term coefficients near ±2000 in the solve testbench. The -13 and -20 dBFS tests pass. |
| The latch arrays clear in reset through their reset pins. | The LUT latches take the unit reset on their reset pin, an asynchronous clear inside the latch wrapper, because a tied-off pin costs a tie cell per latch after placement. The specification still calls the LUT contents unknown after reset. |
| The Gram window is not compared after a run. | The solve factors the matrix in place, so the harness checks the coefficients instead; the Gram words are checked bit-exactly in the `hmp_gram` unit testbench. |
| `hmp_regs` (999 lines), `hmp_align` (954), `hmp_solve` (777), `hmp_dpd_act` (734), `hmp_gram` (655) and `hmp_lutgen` (616) are past the 600-line split guideline. | Not split in this round. |
| Test code repeats itself in places. | The duplicates check finds the formal wrappers repeating interface instances of the unit testbenches, repeated steps in the new guard testbench cases and in the coverage scenarios of `dv/sim`, and the register testbench include (`tb_regs_dut.svh`), which the check does not read. Not merged in this round. |
| The whole design is not laid out flat. | It is about 550,000 cells, and about 30,000 cells route in an hour on these machines, so a flat run does not finish in a working day. `make pnr UNIT=...` lays out one unit at a time, as it sits in `hmp_top`, from the same configuration and constraints. `u_cfr1` stands for the identical `u_cfr2`. |
| Only `u_lutgen` is laid out. | The other units wait for the rows below, and the flat design for the row above. |
| `make pnr UNIT=u_cfr1` stopped in global routing. | The unit (50,541 cells after the floorplan, six SRAM macros) had no setup violation after the clock tree step, which inserted 774 hold buffers, and `check_power_grid` found every instance and macro connected to VDD and VSS after placement. Global routing ended with 102 overflows (GRT-0116). Its congestion report of the twentieth iteration places every overflow in the 40 µm channel between two stacked pulse-table macros, where the pins on the bottom edge of the upper macro face the lower one. The halo is now 40 µm instead of 20 µm, which widens such channels to 80 µm. The unit has not been run again with it. |
| `u_regs`, `u_dpd_act`, `u_guard`, `u_obs`, `u_gram`, `u_solve`, `u_carrier`, `u_interp` and `u_align` are not laid out. | The RTL of the first three changed for timing in the same round, so their layout waits for it; each of the others would take three hours or more on the shared machine, judged by the `u_lutgen` run. |
| The routed netlists have not run a top-level test. | `make pnr-gate UNIT=u_lutgen` runs the routed `u_lutgen` netlist from unknown state in Icarus (every control output known from the first cycle after reset, 185 of 520 data bits unknown, which the check allows); no synthesized or routed netlist has run a test of the harness. |
