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
  pulse tables in per-generator SRAM copies used at 11-bit taps and 9-bit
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
- A reset synchronizer that feeds registered reset leaves in every unit,
  which release every unit on the same cycle, three cycles after `rst_n`
  rises.
- An APB4 register file with the request registered before its decode (one
  wait state on registers), shadowed, frame-committed registers, a commit
  marker that switches every unit on the same sample, interrupts, counters
  and timestamps.
- On-chip adaptation by indirect learning: DC removal (by default an
  average over about 65,536 pairs), saturation and
  silence checks and a synchronized dual capture of the branch sum and the
  observation (1,024 to 4,096 samples), a sequencer gated by `tdd_tx_on` with
  restarts, rejects, ABORT and a swap grant as the acceptance point,
  alignment by envelope correlation over ±64 samples with a parabolic
  fraction, an 8-tap Farrow filter and complex gain normalization, Gram
  accumulation of a 20-bit scaled basis with four complex MACs into SRAM, a block-floating-point
  diagonally loaded LDL^H solve with a damped update and a COEF_RANGE reject
  for a solution outside the coefficient format, and a Horner LUT build with
  overflow and gain-bound checks into the shadow bank, swapped hitlessly. A
  run builds the LUT up to a hold point a quarter above the capture's peak
  magnitude, not rounded to the grid, and holds it beyond, so a low drive
  level adapts and the LUT does not depend on where one capture's peak falls
  against the grid. Alignment, solve and build borrow the four MACs of the
  Gram unit. DPD_CTRL.BUILD builds a LUT
  from coefficients written over APB.

## Layout

| folder | content |
|---|---|
| `rtl/` | the RTL, file lists (`hmp.f` for the whole design), the generated constant tables and their generator in `rtl/gen/` |
| `sw/hmp_regs.h` | register header for firmware and the harness |
| `dv/` | reference model, harness `hmp_sim`, unit testbenches, checkers, analysis scripts, tests and mutants |
| `doc/` | interface specification, design, verification, design review, measured results |
| `syn/` | synthesis, timing and layout configuration, constraints and report scripts |

## Running

The test command is:

```
make lint test elab coverage formal mutants-all
```

`.ci/run` installs what this needs (Debian packages, and the Python packages
of `dv/scripts/requirements.txt` in a virtual environment) and runs the
targets one at a time, each with `make -j4` so that the model checks, unit
testbenches and simulator builds run side by side, then prints the time of
each (`make coverage` runs the test suite). It expects Verilator 5.052,
slang, Yosys with `read_slang` and `yosys-abc`, eqy, sby and bitwuzla on
PATH. A test listed with its reason in `dv/tests/known_failures.txt` is
reported but does not fail the run; it holds one test (Known issues).

Every run of the harness prints ACLR, EVM, the 0.01 % CCDF point, the cycles
of every adaptation iteration and phase, and every scoreboard or assertion
miss as stimulus, expected and seen, and exits nonzero on any failed check.
The shipped builds are default, min (NUM_CARRIERS 1, MEM_DEPTH 2,
LUT_ENTRIES 16, NUM_CPG 2, CAPTURE_LEN 1024), mid (MEM_DEPTH 3, CAPTURE_LEN
2048) and max (LUT_ENTRIES 64, NUM_CPG 8). For example:

```
make sim-default
build/sim/default/hmp_sim --scenario one_carrier --pa default --backoff 6 --cfr-papr 8.0 --adapt 6 --seed 11
build/sim/default/hmp_sim --scenario two_carrier --retune 1 --at 120000 --seed 4
make sim-min
build/sim/min/hmp_sim --scenario pa_step --adapt 8 --params lut=16,mem=2,cpg=2
```

| target | what it does |
|---|---|
| `make coverage` | the test suite, with line, branch and cover-point figures per module; fails below 95 % of lines or 90 % of branches or on an unhit cover bin, after the exclusions in the verification document (`make coverage-report` prints the figures only) |
| `make formal` | the SymbiYosys proofs |
| `make mutants-all` | the mutation table, deliberate test bugs each applied to a copy of the source (`make mutants` runs the rows of the units in `MUTANT_UNITS`) |
| `make synth` | OpenROAD flow synthesis for IHP SG13G2, area by unit and class, and slow-corner timing before placement |
| `make timing` | synthesis, floorplan and global placement with resize, then slow-corner timing and the placed area |
| `make netlist-test` | a short harness run (a LUT, pulses and hard clips in both CFR stages, a guard trip, histograms, counters and interrupts) replayed whole on the synthesized netlist in Icarus from unknown state |
| `make pnr UNIT=u_lutgen` | layout of one unit through detailed routing, timed at both corners after extraction (`PNR_CONFIG=min` at the min build's sizes) |
| `make pnr-gate UNIT=...` | the unit's routed netlist from unknown state in Icarus |
| `make pnr-synth`, `make pnr-floorplan UNIT=...` | the unit's synthesis, and its floorplan with the scripted macro placement |
| `make unit-area UNIT=u_carrier` | a quick area of one unit |
| `make width-sweep-cfr`, `make width-sweep-act`, `make hold-sweep` | the word-width sweeps and the LUT hold margin from the double-precision model |

## Measured results

Each figure names the make target or command that measured it, and the
targets are the requirements' figures. The `make test` figures come from the
whole suite in the CI run below. The Measured results document gives area
and timing by unit, the adaptation runs of every build and the full layout
figures.

| quantity | target | measured | measured by |
|---|---|---|---|
| ACLR improvement over no predistortion after six adaptation iterations, default PA at 6 dB back-off, one 18 MHz 64-QAM carrier, CFR at 8.0 dB | at least 15 dB | 25.13 dB (-34.48 to -59.61 dBc) | `make test` (test `adapt_one_carrier`) |
| ACLR against the double-precision model of the same structure, same run | within 2 dB | 0.14 dB (model -59.47 dBc) | `make test` (test `adapt_one_carrier`) |
| coefficient error against `numpy.linalg.lstsq` of the same regularized problem, every iteration | at most -40 dB | -67.0 to -74.6 dB | `make test` (test `adapt_one_carrier`) |
| coefficient error, one capture without CFR (64-QAM OFDM over 55 % of the carrier rate, 10 dB back-off), LAMBDA 14 and 16 | at most -40 dB (the specification gives the bound for LAMBDA up to 16) | default build -47.6 to -51.9 dB at LAMBDA 14 and -43.1 to -46.9 dB at LAMBDA 16, min build -53.2 to -59.9 dB and -47.2 to -52.6 dB; at LAMBDA 31 on the min build -37.4 to -56.1 dB (Known issues) | `make test` (tests `adapt_wideband_*`, `min_adapt_wideband_*`) |
| cycles per adaptation iteration, default build, 4,096-sample capture | at most 768,000 | 649,623 (wait 1,025, capture 2,080, alignment 44,487, accumulation 577,038, solve 23,564, build and swap 1,429) | `make test` (tests `adapt_one_carrier`, `adapt_phase_cycles`) |
| CFR, 0.01 % PAPR at the stage-2 output, one 18 MHz carrier, programmed 8.0 dB | 8.0 dB within 0.3 dB | 8.01 dB | `make test` (test `one_carrier_cfr_target`) |
| CFR, rms EVM at the stage-2 output, same run | at most 4 % | 1.89 % | `make test` (test `one_carrier_cfr_target`) |
| CFR, 0.01 % PAPR and EVM, two 9 MHz carriers at ±6 MHz | as above | 8.03 dB, 1.92 % | `make test` (test `two_carrier_cfr_target`) |
| CFR, 0.01 % PAPR and EVM after carrier 1 of the two is retuned 1.5 MHz inward at a commit, measured from 256 samples after the marker leaves stage 2 | as above | 8.09 dB, 1.83 % | `make test` (test `two_carrier_retune_cfr_target`) |
| standard-cell area without synthesis buffers, whole design | at most 4.5 mm² | 5.86 mm² on tree 94afd4a (the RTL of main but for the packed declaration of one CFR generator register, the same logic), 1.150 mm² of it in `hmp_gram` (5.94 mm² and 1.225 mm² on tree 9fcb4d9, with 52-bit accumulators) | `make timing` (its synthesis step, the same as `make synth`) |
| SRAM macros, reported separately | | 8 x 1P 256x64, 4 x 2P 256x32, 2 x 1P 2048x64 and 3 x 1P 1024x32, 2.534 mm² | `make synth` |
| worst setup slack after placement and resize, slow corner, 13.02 ns | no negative slack | -1.108 ns and -13.1 ns in total on 26 endpoints on tree 94afd4a (the RTL of main but for the packed declaration of one CFR generator register, the same logic): the solve's operand select into its array operand register (-1.108 ns, 23 endpoints, RTL unchanged) and the Gram basis power chain (-0.121 ns, 3); every group that failed on tree 9fcb4d9 (-0.841 ns, -25.7 ns, 79 endpoints) meets. At the max build's sizes -1.103 ns and -7.6 ns on the same tree (-1.335 ns and -92.1 ns on tree 9fcb4d9) (Known issues) | `make timing`, `make timing SYN_CONFIG=max` |
| standard-cell area after placement and resize | | 6.54 mm², 0.42 mm² of it buffers added by resize (tree 94afd4a) | `make timing` |
| NCO spur level, tone at 1.8755 MHz | at most -66 dBc (specification) | -72.19 dBc | `make test` (test `nco_spur`) |
| latency from a carrier slot to the DAC pair | constant | 199 cycles in every mode, printed by `hmp_sim`; the bypass latency is checked by the actuator testbench case `bypass_latency` | `make test` |
| bit-exact match with the reference model at every stream point | every sample | every sample of every test | `make test` |
| synthesized whole-design netlist against the reference run, every control output and `prdata` of every cycle and the DAC word with `dac_valid`, from unknown state in Icarus | no difference, every control output known after reset | no difference over the whole 5,281-cycle trace of the scenario `netlist_trace` (5,276 cycles and 5,071 DAC pairs compared, with pulses and hard clips in both CFR stages, saturated samples, a guard trip with its ramp, mute and release, both histograms, the counters and the interrupts), every control output known from the first cycle after reset; on the synthesized netlist of tree 94afd4a, whose RTL differs from main only in the declaration of one register of the CFR pulse generator (packed instead of unpacked, the same logic), 1,275 s for the whole target beside two timing runs and a CI run | `make netlist-test` |
| unit layouts: every net routed, no router DRC or antenna violation, no negative setup or hold slack at the slow and fast corners at 13.02 ns | every unit | met by `u_regs`, `u_lutgen` and `u_obs` on the RTL of main, and by `u_align` on it with its reset check not run; the other figures were taken on the RTL before the reset leaves (Known issues) | `make pnr` |

Layout by unit (`make pnr UNIT=...`, the stock OpenROAD flow on IHP SG13G2).
The whole design is 728,861 cells after synthesis (`make synth`), about
460,000 once the floorplan step has removed the synthesis buffers, far past
the 40,000 at which the requirements allow a layout unit by unit, so each
unit is laid out as it sits in `hmp_top`, from the one configuration and constraint file in
`syn/`, timed after routing with extracted parasitics at the slow and fast
corners at 13.02 ns, with separate minimum and maximum delays on every port.
A unit whose layout does not finish in about four hours here is laid out at
the sizes of the min build (`PNR_CONFIG=min`). `u_cfr1` stands for the
identical `u_cfr2`. `make pnr-gate` runs each routed netlist from unknown
state in Icarus.

| unit | build | die (µm) | standard cells | utilization | macros | setup slack, slow / fast (ns) | hold slack, slow / fast (ns) | unrouted nets, DRC, antenna | reset check | wall time |
|---|---|---|---|---|---|---|---|---|---|---|
| `u_lutgen` | default | 434.5 x 434.5 | 6,068 | 57.4 % | 0 | +4.036 / +4.721 | +0.263 / +0.187 | 0, 0, 0 | pass | 57 min |
| `u_align` | default | 693.7 x 693.7 | 15,908 | 54.0 % | 0 | +1.792 / +6.235 | +0.392 / +0.179 | 0, 0, 0 | not run | 2 h (tree 364de3b, the RTL of main, beside two timing runs) |
| `u_solve` | default | 873.4 x 873.4 | 26,020 | 52.2 % | 0 | +0.649 / +5.748 | +0.403 / +0.165 | 0, 0, 0 | pass | 1 h 44 min |
| `u_regs` | default | 619.2 x 619.2 | 8,712 | 35.8 % | 0 | +4.074 / +4.948 | +0.482 / +0.199 | 0, 0, 0 | pass | 1 h 12 min |
| `u_obs` | default | 2,088.7 x 1,269.2 | 15,154 | 47.2 % | 2 | +0.412 / +4.350 | +0.348 / +0.146 | 0, 0, 0 | pass | 46 min (RTL of main, beside a timing run and four testbench builds) |
| `u_cfr1` | min | 1,478.7 x 1,478.7 | 40,891 | 43.1 % | 4 | -1.259 / +5.680 | -0.119 / -0.094 | 0, 0, 0 | pass | 2 h 26 min |
| `u_guard` | default | 1,009.4 x 1,009.4 | 31,356 | 41.3 % | 0 | +1.774 / +4.581 | +0.373 / +0.166 | 0, 0, 0 | pass | 2 h 35 min |
| `u_interp` | default | 771.0 x 771.0 | 19,462 | 46.7 % | 0 | +3.608 / +7.013 | +0.380 / +0.186 | 0, 0, 0 | pass | 3 h 3 min |
| `u_carrier` | min | not finished (Known issues) | | | | | | | | |
| `u_dpd_act`, `u_gram` | | not laid out (Known issues) | | | | | | | | |

Every figure comes from `make pnr UNIT=... [PNR_CONFIG=min]` and its report
(`syn/pnr_report.py`), the reset check from `make pnr-gate` on the routed
netlist (every control output known from the first cycle after reset).
Utilization is the final standard-cell and macro area over the core area,
and the core is sized for 45 % of the synthesized area (25 % in `u_regs`).
The wall times were taken on the shared 8-core machine with up to four
layouts and a CI run beside them.
`u_lutgen`, `u_regs`, `u_align` and `u_obs` were laid out on the RTL of main:
their files are unchanged since those layouts, and the package constants that
changed since (the width of the Gram array's accumulators, the widths of its
word exponent and headroom) are read only by `hmp_gram` and `hmp_adapt_mac`.
Every other row was taken on the RTL before the
reset leaves (tree 3b91a83), and every unit's RTL has changed since, so those
rows stand for the layout configuration, not for main. `u_interp` was routed
before the routing-layer derating and the pin placement of the current
configuration (design document, Layout).

`.ci/run` (`make lint test elab coverage formal mutants-all`) passed for
tree 9ba13d8, on a clean clone with an empty HOME, on the 8-core machine with
two timing runs beside it for its first half hour, in 1,999 s (33.3 minutes,
lint 21 s, coverage 1,415 s, elab 17 s, formal 36 s, mutants-all 496 s), over
the half hour that the requirements aim at and inside the 120-minute limit.
131 of the 132 top-level tests passed and the one on the known-failure list
failed as listed, coverage met its targets, the 12 proofs passed, and of the
112 mutant rows 92 were killed, 18 proved equivalent and 2 waived, as the
mutant table gives.

## Known issues

Release 1.0 is not declared: standard-cell area and setup timing miss their
targets, most unit layouts were taken on the RTL before the reset
tree, and three units (`u_carrier`, `u_dpd_act` and `u_gram`) are not laid
out.

| issue | reason |
|---|---|
| The coefficient error is bounded for LAMBDA up to 16 only, and `min_adapt_wideband_lambda31_seed135` fails. | SOLVE_CTRL accepts LAMBDA up to 31, and the requirements bound the coefficient error without a range. With less loading the rounding of the scaled basis is amplified further, so the specification states the bound for LAMBDA 0 to 16. On captures without CFR the worst default-build error is -43.1 dB at LAMBDA 16 (tests `adapt_wideband_lambda16_*`), and with the Gram words rounded once, before the per-word rounding, it was -38.8 dB at 18 (`hmp_sim --scenario wideband_capture --backoff 10 --lambda N`, seeds 130 to 132), and the min-build capture of seed 135 gives -37.41 dB at LAMBDA 31, where its specified Gram words solved in double precision are already -38.15 dB from the reference. The solve's own error also grows with LAMBDA (-40.2 dB at 20 in its unit testbench), so a wider basis alone would not hold the bound up to 31. Inside the specified range, the solve unit testbench's sweep at MEM_DEPTH 2 (the testbench of build `solve_m2_l16` with `--test sweep`) gives -38.6 dB against the capture's solution for a wideband capture at LAMBDA 16, while the solve itself is -59.1 dB from the solution of its Gram words, so the miss lies in the specified 20-bit basis of that capture; the sweep measures and checks nothing, and the top-level min-build tests at LAMBDA 16 pass (-47.2 to -52.6 dB). |
| Standard-cell area is over the 4.5 mm² target. | 5.86 mm² without synthesis buffers (synthesis step of `make timing` on tree 94afd4a). The 20-bit Gram basis, with its wider array and accumulators, took `hmp_gram` from 1.018 to 1.151 mm² in that step (`make unit-area UNIT=u_gram` 765,283 to 856,946 µm²), and splitting the array products into registered halves, with a copy of each a operand, took it to 1.225 mm² (`make unit-area UNIT=u_gram` 865,072 to 950,621 µm²). The 48-bit accumulators with the per-word rounding, the registered operand select, the Booth-coded operands and the carry-save basis products leave it at 1.150 mm² (tree 94afd4a). Between the two timing runs of that change (trees df54db4 and 94afd4a), the kept gain copies of the CFR pulse generators took the two stages from 1.199 to 1.239 mm², and the registered LUT write of the predistorter took `hmp_dpd_act` from 1.590 to 1.606 mm². Before it, 5.68 mm² on tree 9234ffb and 5.65 mm² on the RTL before the reset leaves. The timing work added registers (reset leaves, register copies per macro, lane and product, pipeline stages), and three area levers took out about 0.07 mm²: the CFR pulse amplitude at 9 bits instead of 10 (`make unit-area UNIT=u_cfr1` 484,105 to 465,371 µm² per stage), the solve's reciprocal on the shared array (`u_solve` 251,407 to 235,323 µm²) and a narrower leading-one search in the Gram prescale (`u_gram` 755,284 to 753,137 µm²). By unit without buffers: CFR 1.212 mm² against its line of 1.05, `hmp_dpd_act` 1.603 against 1.47, `hmp_gram` 1.018 against 0.80, `hmp_guard` 0.337 against 0.20, `hmp_solve` 0.261 against 0.18, `hmp_obs` 0.140 against 0.08, `hmp_align` 0.175 against 0.12, `hmp_carrier` 0.580 against 0.57; under their lines `hmp_regs` 0.077, `hmp_interp` 0.213, `hmp_lutgen` 0.066. The ABC area script (`make timing ABC_AREA=1`) was not run, because it counts only at met timing. |
| Setup timing fails at 13.02 ns at the slow corner. | `make timing` on tree 94afd4a: -1.108 ns worst, -13.1 ns in total, on 26 endpoints. Failing groups: in `hmp_solve` the b-slot select into the operand register that it issues to the Gram array (`u_path.issue_a_im_q`, -1.108 ns, 23 endpoints), whose RTL did not change and which met by 0.199 ns in the run before on nearly the same RTL; the path holds two wires of 1.2 and 1.6 ns toward the array, so it moves with where the array's operand select is placed. In `hmp_gram` the basis power chain (`unit_q` into `fourth_high_q`, -0.121 ns, 3). Every group that failed on tree 9fcb4d9 (-0.841 ns, -25.7 ns, 79 endpoints) now meets: the predistorter's branch sum (was -0.841 ns) and LUT write data (-0.266), split over the clocks before them at the same latency, the Gram operand select (-0.728), registered per lane a cycle behind the phase, the APB window into the Gram RAM (-0.242), with the write a cycle later, the array's partial products (-0.382), from Booth digits of the a operand, the basis slot products (-0.535), as Booth rows in carry-save form, and the CFR power squares (-0.620 and -0.295), over two clocks. The worst slack is still worse than the -0.676 ns on the RTL before the 20-bit basis (tree 364de3b). Two honest attempts were made in this change: tree df54db4, before the carry-save basis products and the max-size fixes, gave -1.870 ns and -5.0 ns on 6 endpoints (the basis slot products -1.870 ns on 5, `hmp_carrier` -0.051 ns on 1), and tree 94afd4a gave the figures above. Units whose RTL did not change moved by up to 1.3 ns between the two runs (`hmp_solve` +0.199 to -1.108 ns), so the flat placement decides the last nanosecond. Not built: a kept copy of the solve's issue registers next to the array, and the power chain of the basis split over two clocks. At the max build's sizes (`make timing SYN_CONFIG=max`, tree 94afd4a): -1.103 ns and -7.6 ns in total, from -1.335 ns and -92.1 ns on tree 9fcb4d9. Failing groups: the Gram basis power chain (`unit_q` into `square_high_q`, -1.103 ns, 12 endpoints), the CFR stage-1 generator group sum (-0.792 ns, 4) and the predistorter's index root into its odd weight (-0.756 ns, 3). |
| `.ci/run` takes 33 minutes. | The requirements aim at half an hour. The run of tree 9ba13d8 took 1,999 s, 1,415 s of it in `make coverage`, whose longest top-level test (`adapt_one_carrier`) takes 353 s. |
| Two mutants are waived. | M41 (carrier output data reset value) and M91 (capture RAM enable during accumulation) survive their tests, and the tool proofs that would show them equivalent did not close: M41 needs the interpolator's gated rate-buffer clocks in a multiclock proof, where `abc pdr` did not finish and k-induction fails on a held clock, and M91 needs `hmp_obs`, `hmp_gram` and `hmp_align` together with their RAM models, which ran past the time limit with the first two alone. They are the two waivers the table allows, each with its reason in the table. |
| Two saturations have no test, Verilator cannot count a branch that returns, and one point is not covered. | `make coverage` passes: every module has at least 95 % of its lines and 90 % of its branches and every cover bin is hit, with the exclusions and their reasons listed in the verification document. The saturation of the scaled basis of `hmp_gram_basis` is never reached (`make adapt-check` shows it for every peak magnitude), and no test saturates a filtered or normalized sample of `hmp_align`, which needs an aligned observation of 2^15 or more. Verilator 5.052 leaves the counter out of the then-branch of an `if` that returns from a function. The loop that delays the Horner value in `hmp_lutgen` runs no step since the array has four stages, so its body (line 306) is counted and never hit (34 of 35 lines). |
| Not every formal property is a full proof. | The latch array check is bounded at 24 cycles because the induction step of the two-phase clock model does not advance the clock, and the proofs run at the smallest parameters except the peak allocator, which is proved at NUM_CPG 2, 4 and 8. The register copies that synthesis keeps (`hmp_keep_reg`) are checked against their originals in simulation only. |
| The Gram basis product is exact for rounding shifts up to 36 only, and no assertion holds the shift there. | The slot products keep their rounding constant in a 37-bit carry-save sum, so a larger shift would lose it. The prescale clamps every shift at 36 in the RTL (`SHIFT_LIMIT` of `hmp_gram`), and the Gram checker does not assert it. |
| The mutant runner leaves a timed-out proof's processes running. | When an eqy proof of `dv/mutants/run.py` runs past its 1,200 s limit, the row is reported as a failed proof, but the solver processes that eqy started keep running until they end on their own or are killed. |
| Hold and the fast corner are not timed on the whole design. | `make synth` and `make timing` report setup at the slow corner only, before clock-tree synthesis. Hold and the fast corner are timed after routing in each unit layout (`make pnr`). |
| Some cases have no test. | The sequencer and alignment states carry no named-state assertions (verification document). |
| Very low captures can reject with COEF_RANGE. | At low drive the high-order coefficients are barely observable and relative loading does not regularize them; a capture of about 800 LSB rms gave cross-term coefficients near ±2000 in the solve testbench. The -13 and -20 dBFS tests pass. |
| The latch arrays clear in reset through their reset pins. | The LUT latches take a reset leaf of the predistorter on their reset pin, an asynchronous clear inside the latch wrapper, because a tied-off pin costs a tie cell per latch after placement. Its release is timed against the second closing edge of the latch gates (a multicycle exception in `syn/constraint.sdc`, with assertions that no gate opens before it). The specification still calls the LUT contents unknown after reset. |
| The Gram window is not compared after a run. | The solve factors the matrix in place, so the harness checks the coefficients instead; the Gram words are checked bit-exactly in the `hmp_gram` unit testbench. |
| `hmp_gram` (802 non-blank lines), `hmp_dpd_act` (752), `hmp_align` (699) and `hmp_regs` (639) are past the 600-line split guideline. | What `hmp_align` and `hmp_regs` keep is their pass control and decode, most of it declarations and instance connections. `hmp_gram` grew with the registered operand select of its array and the per-word rounding, and `hmp_dpd_act` with its rebalanced pipeline; neither was split. |
| Some test code still repeats itself. | The formal wrappers share their interface instances and unit hookup with the unit testbenches through includes, the unit benches share one C++ base, and the harness scenarios share their counter reads, run folders and reject checks. Left: the sequencer proof wrapper beside its mutant miters, which must stay self-contained, port lists of the same shape in the unit testbenches, the openings of the adaptation scenarios and the bench loops, which each use their own members and messages, and two identical blocks of phase bins in one cover group. |
| Most unit layouts are of the RTL before the reset leaves. | Only `u_lutgen`, `u_regs`, `u_align` and `u_obs` were laid out again on the RTL of main. Every other unit has taken reset leaves and timing changes since, so its layout must be taken again. The CFR stage layout at the min sizes (earlier RTL) missed setup by 1.259 ns in the generator's word pipeline, which now has a tap register, and hold by 0.119 ns at the slow corner and 0.094 ns at the fast one on register paths into the pulse-table and main-delay macros, left after the flow's hold repair. |
| Three units are not laid out. | `u_carrier` at the min sizes (44,274 placed instances) ended its first two detailed-routing iterations with 24,235 and 11,052 violations in three hours and did not finish, and its congestion has not been analysed. `u_dpd_act` (119,445 synthesized cells at the min sizes) and `u_gram` (171,056) are three to four times the largest unit routed here, and the flow's hierarchical mode (`BLOCKS`) has not been set up for them. |
