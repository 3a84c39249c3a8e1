Measured results
================

The README holds the figures that meet or miss a target of the requirements.
This document holds the figures behind them: area and timing by unit, the
adaptation runs of every build, the unit layouts, the netlist test and the
time of a CI run. Each figure names the make target or command that measured
it.

Area by unit
------------

Standard-cell area by unit from the synthesis step of ``make timing`` (the
same as ``make synth``) on tree 9234ffb, without the synthesis buffers and
delay cells that the floorplan step removes, against the unit area lines of
the design document, with the area after placement and resize from the same
run and the split by cell class (clock gates take 0.010 mm² in all, 0.007 of
it in the predistorter). The SRAM macros are listed apart in the design
document (17 macros, 2.534 mm²).

.. list-table::
   :header-rows: 1

   * - unit
     - area line (mm²)
     - synthesis (mm²)
     - after placement (mm²)
     - flops
     - latches
     - multiplexers
     - logic
   * - ``hmp_regs``
     - 0.08
     - 0.077
     - 0.091
     - 0.041
     - 0.000
     - 0.003
     - 0.033
   * - ``hmp_carrier``
     - 0.57
     - 0.580
     - 0.637
     - 0.196
     - 0.000
     - 0.009
     - 0.375
   * - ``hmp_interp``
     - 0.23
     - 0.213
     - 0.231
     - 0.059
     - 0.000
     - 0.007
     - 0.146
   * - CFR, two stages
     - 1.05
     - 1.212
     - 1.380
     - 0.352
     - 0.000
     - 0.032
     - 0.827
   * - ``hmp_dpd_act``
     - 1.47
     - 1.603
     - 1.762
     - 0.251
     - 0.390
     - 0.012
     - 0.942
   * - ``hmp_guard``
     - 0.20
     - 0.337
     - 0.369
     - 0.099
     - 0.000
     - 0.008
     - 0.231
   * - ``hmp_obs``
     - 0.08
     - 0.140
     - 0.161
     - 0.049
     - 0.000
     - 0.005
     - 0.086
   * - ``hmp_align``
     - 0.12
     - 0.175
     - 0.196
     - 0.073
     - 0.000
     - 0.025
     - 0.077
   * - ``hmp_gram``
     - 0.80
     - 1.018
     - 1.147
     - 0.206
     - 0.000
     - 0.052
     - 0.760
   * - ``hmp_solve``
     - 0.18
     - 0.261
     - 0.289
     - 0.102
     - 0.000
     - 0.034
     - 0.124
   * - ``hmp_lutgen``
     - 0.08
     - 0.066
     - 0.074
     - 0.034
     - 0.000
     - 0.001
     - 0.030
   * - the rest (top level, reset synchronizer)
     -
     - 0.000
     - 0.015
     - 0.000
     - 0.000
     - 0.000
     - 0.000
   * - total
     - 4.86 (target 4.5)
     - 5.682
     - 6.353
     - 1.462
     - 0.390
     - 0.189
     - 3.632

Timing by unit
--------------

On tree 94afd4a, with the 48-bit accumulators, the registered operand select
of the Gram array, the Booth-coded array operands, the carry-save basis slot
products and the rebalanced predistorter and CFR pipelines, ``make timing``
gives -1.108 ns worst and -13.1 ns in total on 26 endpoints, in about 95
minutes beside a second timing run, a netlist test and a CI run. The failing
groups are the solve's b-slot select into the operand register that it issues
to the Gram array (-1.108 ns, 23 endpoints, through wires of 1.2 and 1.6 ns)
and the Gram basis power chain (-0.121 ns, 3). Every other unit meets:
``hmp_dpd_act`` 0.000 (latch time borrowing, no failing endpoint),
``hmp_guard`` +0.045, ``hmp_align`` +0.457, ``hmp_carrier`` +0.487,
``hmp_obs`` +0.510, CFR stage 2 +1.724, ``hmp_regs`` +2.207, CFR stage 1
+2.259, ``hmp_interp`` +2.867 and ``hmp_lutgen`` +5.417. Standard-cell area
is 5.860 mm² without the synthesis buffers (``hmp_gram`` 1.150 mm²) and
6.537 mm² after placement and resize, 0.421 mm² of it resize buffers. The
first run of the change, on tree df54db4 (before the carry-save basis
products, the registered LUT write, the kept CFR generator gains and the
correlation-only c operands), gave -1.870 ns and -5.0 ns on 6 endpoints: the
basis slot products (-1.870 ns, 5) behind a fanout tree of 4.7 ns from the
sign bit of their sample, and ``hmp_carrier`` (-0.051 ns, 1). At the max
build's sizes (``make timing SYN_CONFIG=max``) tree 94afd4a gives -1.103 ns
and -7.6 ns, with the Gram basis power chain (-1.103 ns, 12), the CFR
stage-1 generator group sum (-0.792 ns, 4) and the predistorter's index root
into its odd weight (-0.756 ns, 3), and 7.150 mm² without the synthesis
buffers. Tree df54db4 gave -1.221 ns and -23.6 ns there, with the array's
accumulate stage behind its shift select (-1.152 ns, 16), the CFR stage-2
generator products (-1.221 ns, 3), the predistorter's LUT write data (-0.592
ns, 27), an input port into ``hmp_obs`` (-1.004 ns, 7) and ``hmp_carrier``
(-0.389 ns, 4).

On tree 9fcb4d9 (the RTL of main), with the Gram array's products split into
registered halves and a copy of each a operand, ``make timing`` gives -0.841 ns
worst and -25.7 ns in total on 79 endpoints, in about 95 minutes beside a
second timing run and a CI run. The failing groups are the predistorter's
diagonal gain products into the branch sum (-0.841 ns, 14 endpoints) and its
LUT write data into the shadow latches (-0.266 ns, 20), the sequencer phase
into the Gram array's operand select (-0.728 ns, 19), the Gram basis slot
products (-0.535 ns, 3), the array's upper partial products (-0.382 ns, 4),
the APB address into the Gram RAM data (-0.242 ns, 5) and the CFR power
squares (stage 2 -0.620 ns, 7, stage 1 -0.295 ns, 6). Every other unit meets:
``hmp_guard`` +0.797, ``hmp_obs`` +0.943, ``hmp_carrier`` +1.038,
``hmp_regs`` +1.707, ``hmp_solve`` +1.822, ``hmp_align`` +1.904,
``hmp_interp`` +2.705 and ``hmp_lutgen`` +5.629. Standard-cell area is 5.941
mm² without the synthesis buffers (``hmp_gram`` 1.225 mm²) and 6.638 mm² after
placement and resize, 0.447 mm² of it resize buffers. The split products
without the operand copy (tree e36d738, whose array also rounded each Gram
term into 48-bit accumulators) gave -1.097 ns and -40.4 ns, with the array's
a operand into its upper partial products at -1.097 ns through a fanout tree
of 2 ns. At the max build's sizes (``make timing SYN_CONFIG=max``) tree 9fcb4d9
gives -1.335 ns and -92.1 ns, with no array product failing, against -1.666 ns
and -143.1 ns on tree 74914c2, and 7.214 mm² without the synthesis buffers.

On tree e13bd67, with the 20-bit Gram basis, ``make timing`` gives -2.000 ns
worst and -20.0 ns in total, in about 50 minutes beside a CI run. The failing
groups are the Gram array's 20 by 20 products from their operand registers
(-2.000 ns, 30 endpoints) and the CFR stage-2 power squares (-0.571 ns, 6).
Every other unit meets: CFR stage 1 +0.109 ns, ``hmp_guard`` +0.245,
``hmp_obs`` +0.340, ``hmp_carrier`` +0.495, ``hmp_solve`` +1.086,
``hmp_align`` +1.940, ``hmp_interp`` +2.227, ``hmp_regs`` +2.908 and
``hmp_lutgen`` +6.538. Standard-cell area is 5.870 mm² without the synthesis
buffers (``hmp_gram`` 1.151 mm²) and 6.561 mm² after placement and resize,
0.444 mm² of it resize buffers.

On tree 9234ffb, with the narrower CFR amplitude, the reciprocal on the
shared array and the narrower prescale search, ``make timing`` gives -2.413 ns
worst and -38.3 ns in total. The failing groups are the Gram array's operand
registers selected from the sequencer phase in ``hmp_obs`` (-2.413 ns, 46
endpoints), the predistorter's gain-0 product (-1.330 ns, 6), the alignment
step counter into the search sums (-0.264 ns, 14) and the CFR stage-1 power
squares (-0.025 ns, 1). Every other unit meets: CFR stage 2 +0.258 ns,
``hmp_carrier`` +0.572, ``hmp_guard`` +0.853, ``hmp_obs`` +1.212,
``hmp_solve`` +1.790, ``hmp_interp`` +2.078, ``hmp_regs`` +2.739 and
``hmp_lutgen`` +6.107. The run took about 105 minutes beside the max-build run and a CI run.

Worst setup endpoint by unit after global placement and resize at the slow
corner (``make timing``, 13.02 ns), at the default sizes and at the sizes of
the max build (``make timing SYN_CONFIG=max``), both on the RTL with the reset
leaves and the register copies and pipeline stages (tree 7b17d2a), before the narrower CFR
amplitude, the reciprocal on the shared array, the narrower prescale search
and the three path fixes named below. Each run took 97 and 114 minutes on the
shared 8-core machine.

.. list-table::
   :header-rows: 1

   * - unit
     - default build (ns)
     - failing endpoints
     - max build (ns)
     - failing endpoints
   * - CFR stage 1
     - -1.934
     - 264
     - +0.167
     - 0
   * - CFR stage 2
     - -1.343
     - 164
     - -1.608
     - 11
   * - hmp_dpd_act
     - -1.275
     - 49
     - -0.451
     - 65
   * - hmp_gram
     - +0.271
     - 0
     - -1.066
     - 29
   * - hmp_guard
     - +0.404
     - 0
     - +0.694
     - 0
   * - hmp_carrier
     - +0.429
     - 0
     - +1.413
     - 0
   * - hmp_solve
     - +0.495
     - 0
     - +1.384
     - 0
   * - hmp_align
     - +1.056
     - 0
     - +1.505
     - 0
   * - hmp_obs
     - +1.597
     - 0
     - +1.630
     - 0
   * - hmp_interp
     - +1.692
     - 0
     - +2.164
     - 0
   * - hmp_regs
     - +3.566
     - 0
     - +2.525
     - 0
   * - hmp_lutgen
     - +5.437
     - 0
     - +5.459
     - 0
   * - total negative slack
     - -334.4
     -
     - -30.15
     -

The failing paths and what was changed after these runs:

* CFR stages, default build. The register file's window direction register
  drove the grant logic of every pulse-table macro and the 255 written-word
  flags of both stages across the floorplan. The stage now takes the
  direction into a register of its own in every cycle, because the register
  file drives it from the cycle before the request, and the written flags are
  set a clock after the last copy takes the write. The request itself still
  reaches the macro enables through the grant logic in the same cycle.
* Predistorter. A sample history register drove the products of every term
  through about 2.8 ns of buffers before a 16 by 15 product. Every complex
  product now reads its own kept copy of its sample.
* Gram unit, max build only. A delayed basis power drove several products
  through about 6 ns of buffers. Every product now reads its own kept copy
  of its operands. The same RTL met with +0.271 ns at the default sizes.
* CFR stage 2, max build only. The pulse-table window read takes the macro
  output through an eight-way multiplexer across the stage into its
  register. Registering the macro output first adds a clock to every
  window read, which takes the worst read at NUM_CPG 2 to 133 access cycles,
  one over the specification's limit, so it is not built.

Adaptation in every build
-------------------------

All runs are at 6 dB back-off on the default PA unless named, from
``make test`` in the CI run of tree 9ba13d8:

.. list-table::
   :header-rows: 1

   * - test
     - build
     - ACLR adapted
     - without predistortion
     - double-precision model
   * - ``adapt_one_carrier_seed111``, ``adapt_one_carrier_seed112`` (seeds 111 and 112)
     - default
     - -59.65 and -59.58 dBc
     - -34.48 and -34.40 dBc
     - -59.92 and -59.57 dBc
   * - ``adapt_low_drive`` (composite at -13 dBFS, 6 iterations)
     - default
     - -59.49 dBc
     - -34.57 dBc
     - -59.61 dBc
   * - ``adapt_very_low_drive`` (composite at -20 dBFS, 6 iterations)
     - default
     - -59.09 dBc
     - -34.47 dBc
     - -59.50 dBc
   * - ``adapt_two_carrier`` (two 9 MHz carriers, 3 iterations in one run)
     - default
     - -58.78 dBc
     - -31.49 dBc
     - -58.85 dBc
   * - ``adapt_gout_08`` (G_out 0.8, 6 iterations in one run)
     - default
     - -59.58 dBc
     - -34.42 dBc
     - -59.46 dBc
   * - ``adapt_gout_pair`` (G_out 0.8 and, in a companion run on the same seed, 1.0)
     - default
     - -59.34 dBc at 0.8, -59.18 dBc at 1.0
     - -34.72 dBc
     - -59.86 dBc at 0.8
   * - ``adapt_capture_offset`` (every capture moved by 0, 3 and 300 cycles, seed 115)
     - default
     - -60.33, -60.33 and -60.50 dBc
     - -34.61 and -34.62 dBc
     - -60.30 dBc at 0 cycles
   * - ``adapt_pa_step`` (PA step in iteration 4 of 8)
     - min
     - -61.30 dBc
     - -33.30 dBc
     - -61.27 dBc
   * - ``min_adapt_one_carrier`` (M 2, 16 entries, 1,024 capture)
     - min
     - -59.00 dBc
     - -34.56 dBc
     - -58.03 dBc
   * - ``mid_adapt_one_carrier`` and its seeds 113 and 114 (M 3, 2,048 capture, 3 iterations)
     - mid
     - -58.99, -59.16 and -57.18 dBc
     - -34.62, -34.38 and -34.61 dBc
     - -58.82, -59.10 and -57.24 dBc
   * - ``max_adapt_one_carrier`` (64 entries, 8 generators, 2 iterations)
     - max
     - -56.25 dBc
     - -34.77 dBc
     - -56.28 dBc


OBS_CTRL.DC_SHIFT resets to 16. At a value of 12 the DC estimate frozen for a
capture followed the transmit signal's content near DC and missed the bench
offset by up to 64 LSB, which left ``adapt_capture_offset`` 2.14 and 3.21 dB
from its models and ``adapt_one_carrier_seed112`` 1.64 dB (``hmp_sim
--dc-shift 12`` on those tests' commands).

The LUT hold margin comes from ``make hold-sweep`` (double-precision model,
default, min and mid builds, both PA models, -10, -13 and -20 dBFS, seeds 11
to 15, captures moved by 3, 150 and 400 cycles). Every margin from 1/4 to 1
ends within 0.02 dB of the model without a hold, and margins of 3/8 and more
make the fixed-point build reject with LUT_OVERFLOW or GAIN_BOUND in 100 to
564 of 600 runs at -13 and -20 dBFS, so the margin is 1/4, the smallest the
specification allows.

Fixed-LUT linearization
-----------------------

The harness fits a predistorter of the specified structure offline, in double
precision, from its own PA model, quantizes it to the 14-bit LUT format,
loads it over APB and swaps it in, which exercises the actuator on its own.

.. list-table::
   :header-rows: 1

   * - PA model, 6 dB back-off, one 18 MHz carrier
     - ACLR without predistortion
     - ACLR with the fixed LUT
     - double-precision actuator
     - measured by
   * - default
     - -34.60 dBc
     - -64.28 dBc
     - -65.04 dBc
     - ``make test`` (test ``one_carrier_pa``)
   * - strong
     - -33.37 dBc
     - -69.91 dBc
     - -71.42 dBc
     - ``make test`` (test ``one_carrier_pa_strong``)


Unit layouts
------------

Each unit is laid out by ``make pnr UNIT=...`` as it sits in ``hmp_top``,
from ``syn/layout.mk`` and ``syn/constraint.sdc``, and the report script
times the routed design at both corners with the parasitics that the flow
extracted. The README gives slack, violations and wall time. The table below
adds the die, core and areas from the same reports, the power that the flow
reports at each corner, and how many data output bits stay unknown after
reset in ``make pnr-gate`` (only control outputs must be known).

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - die (µm, mm²)
     - core (µm)
     - standard cells, area
     - macros, area
     - power slow / fast (mW)
     - unknown data bits after reset
   * - ``u_lutgen``
     - default
     - 434.7 x 434.7, 0.189
     - 394.1 x 389.3
     - 6,058, 0.088 mm²
     - 0, 0.000 mm²
     - 5.62 / 8.59
     - 10 of 520
   * - ``u_regs``
     - default
     - 618.6 x 618.6, 0.383
     - 578.4 x 574.6
     - 8,759, 0.117 mm²
     - 0, 0.000 mm²
     - 4.47 / 6.88
     - 257 of 756
   * - ``u_align``
     - default
     - 700.3 x 700.3, 0.490
     - 660.0 x 653.9
     - 16,259, 0.233 mm²
     - 0, 0.000 mm²
     - 5.64 / 8.61
     - 64 of 662
   * - ``u_solve``
     - default
     - 873.4 x 873.4, 0.763
     - 832.8 x 827.8
     - 26,020, 0.360 mm²
     - 0, 0.000 mm²
     - 18.20 / 27.80
     - 242 of 538
   * - ``u_obs``
     - default
     - 2088.7 x 1269.2, 2.651
     - 2048.2 x 1224.7
     - 15,154, 0.201 mm²
     - 2, 0.983 mm²
     - 30.00 / 47.00
     - 256 of 592
   * - ``u_cfr1``
     - min
     - 1478.7 x 1478.7, 2.187
     - 1438.6 x 1432.6
     - 40,891, 0.510 mm²
     - 4, 0.379 mm²
     - 75.10 / 116.00
     - 0 of 96
   * - ``u_guard``
     - default
     - 1009.4 x 1009.4, 1.019
     - 969.1 x 963.9
     - 31,356, 0.386 mm²
     - 0, 0.000 mm²
     - 18.00 / 27.60
     - 0 of 992
   * - ``u_interp``
     - default
     - 771.0 x 771.0, 0.594
     - 730.6 x 725.8
     - 19,462, 0.247 mm²
     - 0, 0.000 mm²
     - 23.90 / 36.60
     - 0 of 64

``u_cfr1`` ran at the min sizes (two pulse generators, so two pulse-table
macros, and the two main-delay macros). Its failing setup path at the slow
corner runs from ``u_cpg.g_gen[1].u_gen.word_pipe[1]`` to
``product_common_q[0][20]`` (-1.259 ns), and its failing hold paths end on the
data and address pins of the main-delay and pulse-table macros (-0.119 ns
from ``u_cpg.write_pointer[1]`` at the slow corner, -0.094 ns from
``u_cpg.table_complete`` at the fast corner).

The detailed router started from far fewer violations with the current
configuration: ``u_regs`` from 6,528 instead of 26,448 in the run before its
pins were placed after the cells (that run was stopped in its third
iteration), and ``u_lutgen`` with 2,941 on 6,058 cells. ``u_carrier`` at the
min sizes began detailed routing with 44,274 instances and 24,235 violations
after the first iteration.

Netlist test
------------

``make netlist-test`` replays one harness run on the synthesized netlist of
the whole design from ``make synth`` (the SRAM macros as the kit's simulation
models, the IHP cell models without timing) in Icarus. The
run is the scenario ``netlist_trace`` with seed 11 and a frame of 800
cycles, described with the netlist test in the verification document. The
harness first runs the RTL against the model and writes every port of every
cycle, and the netlist then starts from unknown state and is compared on
every control output and ``prdata`` in every cycle and on the DAC word
whenever ``dac_valid`` is set. The figures are from the netlist that the
synthesis step of ``make timing`` wrote for tree 94afd4a, whose RTL differs
from main only in the declaration of the tap sum register of the CFR pulse
generator (a packed array instead of an unpacked one, the same logic).

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cycles replayed
     - 5,281, the whole trace
   * - cycles compared after reset
     - 5,276
   * - DAC pairs compared
     - 5,071, 924 of them from the carrier
   * - carrier transfers
     - 320 composite samples in one frame of 800 cycles
   * - CFR stage 1 and stage 2
     - 17 and 22 pulses, 11 and 22 hard clips
   * - saturated samples, guard trips
     - 36, one peak trip with its ramp to mute and its release
   * - mismatches
     - 0
   * - control outputs unknown after reset
     - none, from the first cycle
   * - the whole target, with the reference run and the compile
     - 1,275 seconds, beside two ``make timing`` runs and a CI run on the
       8-core machine

The reset check of each unit netlist (``make pnr-gate``) is given with the
unit layouts above.

CI run
------

``.ci/run`` installs its packages, then runs each target of the test command
with ``make -j4``. The run of main recorded in the README, on a clean clone
with an empty HOME, on the 8-core machine with two timing runs beside it for
its first half hour:

.. list-table::
   :header-rows: 1

   * - target
     - time (s)
     - what it holds
   * - ``make lint``
     - 21
     - Verilator and slang on the four shipped builds
   * - ``make coverage``
     - 1,415
     - the four harness builds, the model, signal and adaptation checks and
       the unit testbenches side by side, then the 132 top-level tests (the
       longest started first from the times in
       ``dv/tests/cases/durations.txt``) and the coverage figures
   * - ``make elab``
     - 17
     - Yosys elaboration of the whole design
   * - ``make formal``
     - 36
     - 12 proofs
   * - ``make mutants-all``
     - 496
     - 112 rows on six at once: 92 killed, 18 proved equivalent, 2 waived
   * - total
     - 1,999, with the package installs
     -

The run is of tree 9ba13d8. The CI run of tree e1f88b3 took 3,035 s alone on
the same machine, with ``adapt_one_carrier`` at 642 s against 353 s here.

