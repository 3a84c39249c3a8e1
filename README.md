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

- Two carrier inputs with a five-clock accept cadence, underflow counting, a
  47-tap shared channel filter from constant shift-and-add products, 32-bit
  NCOs with phase-continuous retune, a shared three-multiplier mixer, gains
  and a rounded, saturated sum.
- A 5x polyphase interpolator (55 constant signed-digit taps) for a
  composite of ±10.5 MHz, with a rate buffer to two samples per clock.
- Two CFR stages with peak qualification across lanes and clocks, a
  table-seeded inverse square root with a Newton step, allocation to
  NUM_CPG pulse generators with a counted hard clip on overflow, 255-tap
  pulse tables in per-generator SRAM copies used at 11-bit taps and 10-bit
  amplitudes, and whole-table commits.
- A predistorter with 2M branches (diagonal and cross-term), latch LUT banks
  with a hitless swap between two pairs, linear interpolation, output gain,
  rounding, saturation and bypass at constant latency.
- An output guard with power and peak trips, a gain ramp to mute, RELEASE,
  firmware mute and a 32-bin power histogram from the CFR or DAC output.
- An APB4 register file with shadowed, frame-committed registers, a commit
  marker that switches every unit on the same sample, interrupts, counters
  and timestamps.
- On-chip adaptation by indirect learning: DC removal, saturation and
  silence checks and a synchronized dual capture of the branch sum and the
  observation (1,024 to 4,096 samples), a sequencer gated by `tdd_tx_on` with
  restarts, rejects, ABORT and a swap grant as the acceptance point,
  alignment by envelope correlation over ±64 samples with a parabolic
  fraction, an 8-tap Farrow filter and complex gain normalization, Gram
  accumulation with four complex MACs into SRAM, a block-floating-point
  diagonally loaded LDL^H solve with a damped update, and a Horner LUT build
  with overflow and gain-bound checks into the shadow bank, swapped
  hitlessly. Alignment, solve and build borrow the four MACs of the Gram unit.
  DPD_CTRL.BUILD builds a LUT from coefficients written over APB.

## Layout

| folder | content |
|---|---|
| `rtl/` | the RTL, file lists (`hmp.f` for the whole design), the generated constant tables and their generator in `rtl/gen/` |
| `sw/hmp_regs.h` | register header for firmware and the harness |
| `dv/` | reference model, harness `hmp_sim`, unit testbenches, checkers, analysis scripts, tests and mutants |
| `doc/` | interface specification, design, verification, design review |
| `syn/` | synthesis configuration, constraints and reports |

## Running

The test command is:

```
make lint test elab mutants
```

`.ci/run` installs what this needs (Debian and pip packages, ccache for the
mutant builds) and runs it. It expects Verilator 5.052, slang, Yosys with
`read_slang`, eqy and sby on PATH. The shipped builds are default, min
(NUM_CARRIERS 1, MEM_DEPTH 2, LUT_ENTRIES 16, NUM_CPG 2, CAPTURE_LEN 1024),
mid (MEM_DEPTH 3, CAPTURE_LEN 2048) and max (LUT_ENTRIES 64, NUM_CPG 8).
`make mutants` runs the mutation table for the units whose tests pass, which
is now every unit. Further targets are `make mutants-all` (the whole table),
`make synth` (OpenROAD flow synthesis for IHP SG13G2 with per-unit area),
`make timing` (synthesis, floorplan and global placement with resize, then
timing after buffering), `make unit-area UNIT=u_carrier` (a quick per-unit
area), `make width-sweep-cfr` and `make width-sweep-act` (the word-width
sweeps), and single runs of the harness, for example:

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
| ACLR improvement over no predistortion after six adaptation iterations, default PA at 6 dB back-off, one 18 MHz 64-QAM carrier, CFR at 8.0 dB | at least 15 dB | 24.28 dB (-34.52 to -58.80 dBc) | `make test` (test `adapt_one_carrier`) |
| ACLR against the double-precision model of the same structure, same run | within 2 dB | 0.68 dB (model -59.48 dBc) | `make test` (test `adapt_one_carrier`) |
| coefficient error against `numpy.linalg.lstsq` of the same regularized problem, every iteration | at most -40 dB | -53.8 to -70.1 dB | `make test` (test `adapt_one_carrier`) |
| cycles per adaptation iteration, default build, 4,096-sample capture | at most 768,000 | 648,510 (capture 2,080, alignment 44,483, accumulation 577,030, solve 22,839, build and swap 1,053, wait 1,025) | `make test` (tests `adapt_one_carrier`, `adapt_phase_cycles`) |
| CFR, 0.01 % PAPR at the stage-2 output, one 18 MHz carrier, programmed 8.0 dB | 8.0 dB within 0.3 dB | 8.01 dB | `make test` (test `one_carrier_cfr_target`) |
| CFR, rms EVM at the stage-2 output, same run | at most 4 % | 1.89 % | `make test` (test `one_carrier_cfr_target`) |
| CFR, 0.01 % PAPR and EVM, two 9 MHz carriers at ±6 MHz | as above | 8.02 dB, 1.93 % | `make test` (test `two_carrier_cfr_target`) |
| standard-cell area without synthesis buffers, whole design | at most 4.5 mm² | 7.54 mm² (11.00 mm² with the 3.46 mm² of synthesis buffers and delay cells that the floorplan step removes) | `make synth` |
| SRAM macros, reported separately | | 8 x 1P 256x64, 4 x 2P 256x32, 2 x 1P 2048x64 and 3 x 1P 1024x32, 2.534 mm² | `make synth` |
| worst setup slack before placement, slow corner, data pins, 13.02 ns | no negative slack | -7.58 ns (predistorter), -5.01 ns (carrier), -2.25 ns (Gram unit), every other unit met | `make synth` |
| worst setup slack after placement and resize, slow corner, 13.02 ns | no negative slack | not measured on this tree | `make timing` |
| latency from a carrier slot to the DAC pair | constant | 216 cycles in every mode | `make test` (printed by `hmp_sim`) |
| bit-exact match with the reference model at every stream point | every sample | every sample of every test | `make test` |

Standard-cell area per unit without synthesis buffers, from the first
whole-design synthesis of the transmit path and from `make synth` on the
design as it stands:

| unit | first synthesis (mm²) | budget (mm²) | now (mm²) |
|---|---|---|---|
| hmp_dpd_act | 2.29 to 2.50 | 1.55 | 2.49 |
| CFR, two stages | 2.0 to 2.1 | 1.00 | 1.38 |
| hmp_carrier | 1.0 to 1.14 | 0.55 | 1.00 |
| hmp_interp | 0.85 to 1.07 | 0.30 | 0.38 |
| hmp_guard | 0.30 to 0.33 | 0.20 | 0.33 |
| hmp_regs | 0.06 | 0.12 | 0.08 |
| hmp_gram, hmp_align, hmp_solve, hmp_lutgen | not built | 0.64 | 1.73 |
| hmp_obs | not built | 0.05 | 0.16 |
| total | 6.8 to 7.2 (transmit path) | 4.41 (target 4.5) | 7.54 |

Adaptation in the other builds and scenarios, all at 6 dB back-off on the
default PA unless named:

| test | build | ACLR adapted | without predistortion | double-precision model |
|---|---|---|---|---|
| `adapt_two_carrier` (two 9 MHz carriers, 3 iterations in one run) | default | -58.52 dBc | -31.37 dBc | -58.52 dBc |
| `adapt_gout_08` (G_out 0.8, 6 iterations in one run) | default | -59.76 dBc | -34.48 dBc | -59.71 dBc |
| `adapt_pa_step` (PA step in iteration 4 of 8) | min | -60.94 dBc | -33.17 dBc | -61.07 dBc |
| `min_adapt_one_carrier` (M 2, 16 entries, 1,024 capture) | min | -59.02 dBc | -34.59 dBc | -59.51 dBc |
| `mid_adapt_one_carrier` (M 3, 2,048 capture, 3 iterations) | mid | -58.13 dBc | -34.66 dBc | -58.63 dBc |
| `max_adapt_one_carrier` (64 entries, 8 generators, 2 iterations) | max | -56.15 dBc | -34.65 dBc | -56.10 dBc |

Fixed-LUT linearization. The harness also fits a predistorter of the
specified structure offline, in double precision, from its own PA model,
loads it over APB and swaps it in, which exercises the actuator on its own.

| PA model, 6 dB back-off, one 18 MHz carrier | ACLR without predistortion | ACLR with the fixed LUT | measured by |
|---|---|---|---|
| default | -34.60 dBc | -64.96 dBc | `make test` (test `one_carrier_pa`) |
| strong | -33.37 dBc | -71.14 dBc | `make test` (test `one_carrier_pa_strong`) |

`.ci/run` (`make lint test elab mutants`) took 1,406 s on a clean clone on an
8-core machine, with a synthesis run of the same tree going on beside it.

## Known issues

| issue | reason |
|---|---|
| Standard-cell area is over the 4.5 mm² target. | 7.54 mm² without synthesis buffers in `make synth`. The three largest units are the predistorter (2.49 mm² against its 1.55 mm² line), the Gram unit (1.04 mm², part of the 0.64 mm² line it shares with alignment, solve and LUT build) and the carrier (1.00 mm² against 0.55 mm²). The CFR stages are 0.68 and 0.70 mm² against 0.50 mm² each. Per-unit figures are in the design document. |
| Setup timing fails at 13.02 ns at the slow corner. | Before placement `make synth` gives -7.58 ns on the predistorter's interpolation fraction registers, which synthesis merges to one copy per window position so that each drives several slope multipliers, -5.01 ns on the carrier's NCO table read (quadrant fold, 1,024-entry table and negation in one stage) and -2.25 ns on the sum enable of the Gram unit's array. `make timing` has not completed on this tree. On the transmit-path netlist from before the adaptation units and the fan-out fixes it gave -11.98 ns after resize, on APB address paths into the CFR pulse tables across a 5.6 mm die and on the carrier filter select that is now registered per tap. |
| The adaptation units are over their area lines. | In `make synth` without buffers the Gram unit is 1.04 mm², alignment 0.19 mm², the solve 0.34 mm² and the LUT build 0.16 mm², 1.73 mm² against their shared 0.64 mm² line, and `hmp_obs` is 0.16 mm² against 0.05 mm². Most of the Gram unit is its arithmetic array (33 multipliers, 37 in 16 by 16 equivalents). |
| Coverage and formal targets are not set up, and neither is `make pnr`. | Every unit now runs at the top level, so coverage (90 % of lines and branches) and SymbiYosys proofs are due in CI; they were not built in this round. `make pnr` is a release step. |
| The actuator keeps 16-bit LUT entries. | The model sweep (`make width-sweep-act`) shows 14-bit entries with a 4-bit fraction would hold the linearization figures, but the LUT build, its overflow rule and the adaptation tests are specified on the 16-bit format, so the narrower words were not built. |
| A drive level well below the default can make a build reject with LUT_OVERFLOW. | At a composite of -13 dBFS the fitted polynomial is evaluated on LUT grid points far above the capture's peak magnitude and overflows there in the second iteration; the specification's arithmetic and the double-precision model agree. The adaptation tests run at -10 dBFS. Holding the polynomial above the capture peak would remove this and is not built. |
| Coefficients beyond ±128 cannot be represented. | Very low-level or nearly collinear captures can give a least-squares solution outside the 32-bit format with 24 fractional bits; such a capture misses the -40 dB coefficient check (seen in the solve unit testbench, not at the top level). |
| The exact cycle in which the DC estimate resumes after an aborted capture is not specified. | The harness replay cannot follow it, so `min_adapt_abort_capture` and its neighbours wait 100,000 cycles before the next checked iteration. |
| A guard RELEASE during the ramp to mute is not tested at the top level. | The harness's guard model kept ramping down until the release pair where the specification holds the gain, and the test now waits for `pa_mute` first. Either the model or the specification's wording needs fixing. |
| The guard trip around the swap grant is tested with a firmware mute, not a power or peak trip. | The specification says a mute does the same as a trip; a measured trip could not be placed against the grant from the ports. |
| G_out 0.8 and 1.0 are compared by their figures, not in one test. | `adapt_gout_08` (-59.76 dBc) and `adapt_one_carrier` (-58.80 dBc) each check their own improvement and double-precision margin; no test asserts the difference between the two. |
| The Gram window is not compared after a run. | The solve factors the matrix in place, so the harness checks the coefficients instead; the Gram words are checked bit-exactly in the `hmp_gram` unit testbench. |
| `hmp_align` (955 lines), `hmp_regs` (767), `hmp_dpd_act` (741), `hmp_solve` (724) and `hmp_gram` (654) are past the 600-line split guideline. | Not split in this round. |
| Testbench code is repeated between `tb_align.cpp`, `tb_gram.cpp` and the shared helper header, and between `tb_regs_adapt.sv` and `tb_regs.sv`. | Found by the duplicates check after the adaptation testbenches landed; not merged in this round. |
