# Hampstead-DFE

Hampstead-DFE is a two-carrier transmit digital front end for a small-cell
transceiver on IHP SG13G2, written in SystemVerilog. It runs on one clock at
76.8 MHz, takes two 30.72 Msample/s carriers over AXI4-Stream, and delivers
153.6 Msample/s to the DAC port at two samples per clock through two stages of
peak-cancellation CFR and a generalized-memory-polynomial LUT predistorter.
Firmware drives it over APB.

```
s0_axis ─┐                                  CFR stage 1        CFR stage 2
s1_axis ─┴─ hmp_carrier ── hmp_interp ── peak ─ cpg ── peak ─ cpg ── hmp_dpd_act ── hmp_guard ── dac_data
            30.72 Msps      x5, 2 lanes                                    │ v
                                                                           └── capture reference (adaptation, not built)
APB ── hmp_regs ── configuration and status of every unit, LUT and pulse-table windows, irq
```

## Features

These work on main and are covered by the tests:

- Two carrier inputs with a five-clock accept cadence, underflow counting, a
  63-tap shared channel filter from constant shift-and-add products, 32-bit
  NCOs with phase-continuous retune, a shared three-multiplier mixer, gains
  and a rounded, saturated sum.
- A 5x polyphase interpolator (115 constant taps) with a rate buffer to two
  samples per clock.
- Two CFR stages with peak qualification across lanes and clocks, a
  table-seeded inverse square root with a Newton step, allocation to
  NUM_CPG pulse generators with a counted hard clip on overflow, 255-tap
  pulse tables in per-generator SRAM copies, and whole-table commits.
- A predistorter with 2M branches (diagonal and cross-term), latch LUT banks
  with a hitless swap between two pairs, linear interpolation, output gain,
  rounding, saturation and bypass at constant latency.
- An output guard with power and peak trips, a gain ramp to mute, RELEASE,
  firmware mute and a 32-bin power histogram from the CFR or DAC output.
- An APB4 register file with shadowed, frame-committed registers, a commit
  marker that switches every unit on the same sample, interrupts, counters
  and timestamps.

Not built yet: the adaptation path (`hmp_obs`, `hmp_align`, `hmp_gram`,
`hmp_solve`, `hmp_lutgen`). Its registers answer PSLVERR, and its ports are
unused.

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
make lint test elab
```

`.ci/run` installs what this needs (Debian and pip packages) and runs it. It
expects Verilator 5.052, slang and Yosys with `read_slang` on PATH. Further
targets are `make mutants` (mutation testing), `make synth` (OpenROAD flow
synthesis for IHP SG13G2) and single runs of the harness, for example:

```
make sim-default
build/sim/default/hmp_sim --scenario one_carrier --pa default --backoff 6 --cfr-papr 8.0 --seed 11
```

## Measured results

Each figure names the make target or command that measured it. Targets are
the requirements' figures.

| quantity | target | measured | measured by |
|---|---|---|---|
| CFR, 0.01 % PAPR at the stage-2 output, one 18 MHz carrier, programmed 8.0 dB | 8.0 dB within 0.3 dB | 8.00 dB | `make test` (test `one_carrier_cfr_target`) |
| CFR, rms EVM at the stage-2 output, same run | at most 4 % | 1.89 % | `make test` (test `one_carrier_cfr_target`) |
| CFR, 0.01 % PAPR and EVM, two 9 MHz carriers at ±6 MHz | as above | 8.01 dB, 1.93 % | `make test` (test `two_carrier_cfr_target`) |
| ACLR improvement after six adaptation iterations, default PA at 6 dB back-off | at least 15 dB | not measured, adaptation not built | |
| cycles per adaptation iteration | at most 768,000 | not measured, adaptation not built | |
| standard-cell area, whole design as built (transmit path only, before the area cuts below) | at most 4.5 mm² | 12.22 mm², of which 4.56 mm² are synthesis buffers that placement removes (7.66 mm² without them) | `make synth` |
| SRAM macros, reported separately | | 8 x 1P 256x64 and 4 x 2P 256x32, 1.131 mm² | `make synth` |
| worst setup slack before placement, slow corner, data pins, 13.02 ns (same run) | no negative slack | -55.6 ns (carrier), -15.9 ns (interpolator), -13.4 ns (predistorter), CFR and guard met | `make synth` |
| latency from a carrier slot to the DAC pair | constant | 225 cycles in every mode | `make test` (printed by `hmp_sim`) |
| bit-exact match with the reference model at every stream point | every sample | every sample of every test | `make test` |

After that synthesis run, one round of area cuts was made unit by unit. It
was measured with per-unit Yosys runs, not with `make synth`: against the
typical-corner library for the carrier, interpolator, CFR stage and guard,
and with the flow's own synthesis script for the predistorter, so only the
before and after figures of one unit compare with each other:

| unit | plan's share (mm²) | before (mm²) | after (mm²) |
|---|---|---|---|
| hmp_carrier | 0.45 | 0.938 | 0.833 |
| hmp_interp | 0.30 | 0.921 | 0.832 |
| CFR stage, each of two | 0.375 | 1.017 | 0.942 |
| hmp_dpd_act (including 1.17 mm² of synthesis buffers) | 1.40 | 3.669 | 3.635 |
| hmp_guard | 0.15 | 0.354 | 0.283 |

Fixed-LUT linearization. The harness fits a predistorter of the specified
structure offline, in double precision, from its own PA model on the stage-2
CFR output, quantizes it to the LUT format, loads it over APB and swaps it in.
This exercises the actuator with a meaningful LUT against the PA model. It is
not the adaptation target, which needs the on-chip adaptation.

| PA model, 6 dB back-off, one 18 MHz carrier | ACLR without predistortion | ACLR with the fixed LUT | measured by |
|---|---|---|---|
| default | -34.59 dBc | -63.50 dBc | `make test` (test `one_carrier_pa`) |
| strong | -33.36 dBc | -66.75 dBc | `make test` (test `one_carrier_pa_strong`) |

## Known issues

| issue | reason |
|---|---|
| The adaptation path (`hmp_obs`, `hmp_align`, `hmp_gram`, `hmp_solve`, `hmp_lutgen`) is not built. | Later work. Its registers and windows answer PSLVERR, and `obs_data`, `obs_valid`, `tdd_tx_on` and the branch-sum stream `v` are unused. |
| Tests `adapt_one_carrier` and `adapt_pa_step` fail. | They need the adaptation path. They are listed in `dv/tests/known_failures.txt` and do not fail CI. |
| The ACLR improvement target, the adaptation-time target and the coefficient check are not measured. | They need the adaptation path. |
| Standard-cell area is over the 4.5 mm² target. | 12.22 mm² in `make synth` (7.66 mm² without synthesis buffers) before one round of cuts, which saved about 0.5 mm² in per-unit runs. The transmit units are 2 to 3 times their planned shares, and the multiplier counts are over the plan (predistorter 70 against 56, CFR 68 against 56, guard 12 against 2). `make synth` has not been rerun on the cut RTL. |
| Setup timing before placement fails at 13.02 ns. | -55.6 ns in `make synth`, on select and valid nets with up to 1,500 loads (carrier, interpolator, predistorter) that are not yet duplicated in the RTL. The area cuts deepened the carrier and interpolator stages to groups of eight CSD digits, which is not yet timed. |
| `make pnr`, coverage and formal are not set up. | `make pnr` is a release step; coverage and formal join CI once every unit runs at the top level. |
| The double-precision fit `fit_dpd` does not report a diverging fit. | It returns its last result even when samples clamp and the error grows, so a bad setup would go unnoticed outside the ACLR check of `one_carrier_pa`. |
| Two trips of both causes in one guard window, and an IRQ_STATUS write-one-to-clear in the cycle of a new event, are not tested at the top level. | The exact cycle cannot be placed from the ports. |
| HIST_TS assumes a continuous stream. | A histogram started before the predistorter output is valid would get a wrong stamp. |
| `make mutants` is not yet part of the CI command. | Its first run on the drawn table: 19 killed, M17 proved equivalent by eqy, M19 and M20 survive and are waived as equivalent (reset values that are replaced before use), and M24 survives unwaived, because it is equivalent by the same kind of argument (a guard flag cleared in an idle stage is masked two stages later) but a third waiver is not allowed and its eqy proof is not written yet. M23 did not build and left the table, so `hmp_regs` has no row until the next draw. |
| CI takes longer than the ten-minute aim. | `.ci/run` took 742 s on a clean clone on an 8-core machine, most of it in the harness, unit-testbench and model builds and the two-minute elaboration. |
