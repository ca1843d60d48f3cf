# Tayberry-NEXT

Tayberry-NEXT is the measurement engine of a field cable certifier. One
instance drives one cable pair with a swept sine on a 14-bit DAC, receives on
five coherent I/Q channels taken from eight shared 12-bit ADC streams, serves
eight independently scheduled measurement contexts, and writes one 64-byte
record per point (magnitude, phase, limit margin and flags of every channel)
into the context's result ring over a 128-bit AXI4 master. Firmware talks to
it over AXI4-Lite. Four instances share a chip and coordinate their tones over
a sideband. Everything runs on one 450 MHz clock with four samples per cycle.
The repository also holds the distance-to-fault engine `tnx_dtf`, a block of
its own that turns a swept return-loss measurement into a reflection profile
(section Distance-to-fault engine).

```
 AXI4-Lite                                                 sideband tones
    |                                                       ^          |
    v                                                       |          v
 +---------+  head points  +-----------+  point  +---------+ |  +-------------+
 | tnx_ctx |-------------->| tnx_sched |-------->| tnx_dds |-+  | other three |
 |         |<--------------|  claims   |<--------|         |    |  instances  |
 +---------+  take, counts +-----------+  start  +---------+    +-------------+
    ^   ^                                           |  |
    |   | list reads                      start,cut |  +----> m_dac_data
    |   |                                           v
 +---------+ records +--------+ num/den +---------+ I/Q +-----------+
 | tnx_dma |<--------| tnx_db |<--------| tnx_vec |<----| tnx_demod |<-- s_adc_data
 +---------+         +--------+         +---------+     +-----------+
    |  ^ table reads      ^ limit lines     ^ calibration
    v  |                  |                 |
 AXI4 master (128-bit) ---+-----------------+
```

## Features

- Seven units: registers and contexts (`tnx_ctx`), scheduler (`tnx_sched`),
  synthesizer (`tnx_dds`), demodulator (`tnx_demod`), vector unit
  (`tnx_vec`), dB unit (`tnx_db`) and record writer (`tnx_dma`), with the
  instance top `tnx_top`.
- Eight contexts with four-deep descriptor queues, linear sweeps (ascending or
  descending, exact tuning words) and list sweeps from memory, abort of one
  context, status counters and interrupts. A queued sweep starts with the
  selection of the last point ahead of it, prepared while that sweep runs.
- Smooth deficit-weighted round robin at point granularity with eight
  pipeline credits and per-context ring credits, so a full ring holds back
  only its own context.
- Cross-instance tone claims on the sideband with deferral and urgency.
- 48-bit four-lane phase accumulator, quarter-wave sine table with Taylor
  correction, raised-cosine ramps and triangular dither, 14-bit output.
- Five-channel demodulator with a Kaiser window (beta 16, leakage at most
  -130 dB at eight bins and beyond), 40 multipliers and 56-bit accumulators,
  LAT alignment from 0 to 1023 samples.
- Block floating point numerator and denominator pairs, pipelined CORDIC and
  log conversion to 1/1024 dB and 1/65536 turn, limit lines with margins.
- Result rings with hardware head and firmware tail, up to four outstanding
  record bursts, list, calibration and limit reads.

## Repository

The folders are listed in the following table.

| Folder | Content |
|---|---|
| `rtl/` | RTL, file lists (`tnx_top.f` and one per unit, `tnx_dtf.f` for the distance-to-fault engine), shared definitions, constant-table generators in `rtl/gen/` |
| `dv/` | engine testbench (`dv/tb/`), unit benches (`dv/unit/`), bound checkers (`dv/checkers/`), reference model (`dv/model/`), test cases (`dv/tests/cases/`), coverage (`dv/coverage/`), proofs (`dv/formal/`), mutation flow (`dv/mutants/`), gate-level benches (`dv/gate/`), and the distance-to-fault bench, model, checkers, proofs and coverage (`dv/dtf/`, cases in `dv/tests/cases/dtf/`, unit benches in `dv/unit/dtf_*`) |
| `doc/` | the five documents listed below |
| `syn/` | OpenROAD flow configuration, constraints, timing, area and layout report scripts |
| `sw/` | register headers of the engine (`tnx_regs.h`) and the distance-to-fault engine (`tnx_dtf_regs.h`) |

The documents are listed in the following table.

| Document | File | Content |
|---|---|---|
| Tayberry-NEXT Engine Interface Specification | `doc/interface.rst` | ports, registers, descriptors, records and rings of the engine, and the distance-to-fault engine in section 14 |
| Tayberry-NEXT Engine Design Description | `doc/design.rst` | unit contracts, memories, area, synthesis and layout in section 6, and the distance-to-fault engine in section 7 |
| Tayberry-NEXT Testbench | `doc/testbench.rst` | testbench components, command format, random soak, gate-level simulation, and the distance-to-fault bench in section 10 |
| Tayberry-NEXT Signal-Path Verification Plan | `doc/verification.rst` | reference model, checker, cases, coverage, mutants, proofs, CI targets, and the distance-to-fault engine in section 16 |
| Tayberry-NEXT Design Review Results | `doc/design_review.rst` | failing cases found in review and their fixes |

## Build and test

The tools are Verilator 5.052 (through ccache where it is installed, with
the cache in the build folder), slang, Yosys with `read_slang`, SymbiYosys
and eqy, Python 3 with NumPy and SciPy, Icarus Verilog 13 for the gate-level
reset test, and for synthesis and layout the OpenROAD flow scripts with
ASAP7. The test command, which CI runs through `.ci/run`, is

```
make lint elab test coverage formal mutants
```

Every CI target covers both blocks. The targets are listed in the following
table, and the Tayberry-NEXT Signal-Path Verification Plan, section 15.3,
gives what each one checks and when it fails.

| Target | CI | What it runs |
|---|---|---|
| `make lint` | yes | Verilator `-Wall` and slang on the shipped and synthesis builds of both blocks and on the four units at their layout sizes |
| `make elab` | yes | Yosys on the same builds, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | yes | every unit bench and top-level case, ending with one line `N passed, N failed`. A failing test listed under known issues does not fail the run. |
| `make coverage` | yes | line and branch coverage of each block's RTL over its top-level cases, failing below 90 % |
| `make formal` | yes | the SymbiYosys proofs of both blocks |
| `make mutants` | yes | the deliberate faults of `dv/mutants/mutants.tsv`, ending with `N killed, N proved equivalent, N waived, N survived` and failing on any survivor |
| `make synth`, `make synth-dtf` | no | synthesis of both blocks, and of the distance-to-fault engine alone, each timed before placement and failing on negative setup slack |
| `make pnr`, `make pnr-dtf` | no | layout of the units of both blocks, and of the distance-to-fault engine's alone (section Layout) |
| `make gate-reset`, `make gate-case`, `make gate-reset-dtf`, `make gate-case-dtf` | no | simulation of the synthesized netlists of both blocks (section Gate-level tests) |
| `make soak SOAK_SEEDS="1 2 3"` | no | random cases of the whole instance, one a seed, against the model and the checkers |
| `make iso-study ISO_SEEDS="1 2 3"` | no | the isolation cases over other plant noise and bench seeds, and NumPy trials of the conversion over many noise draws (`ISO_TRIALS`) |

## Measured results

Each figure below was measured by the make target named with it, on fixed
seeds, except where a row says it was derived by reading the RTL. The shared machines are noisy, so no time figure is given.

| Quantity | Requirement | Measured | Make target |
|---|---|---|---|
| Demodulation against NumPy double precision, tones to -70 dBFS, D = 4096 | 0.02 dB, 0.1 degree | 0.000014 dB, 0.000276 degree | `test-demod-accuracy` |
| The same at the top level, from the ADC trace | 0.02 dB, 0.1 degree | 0.0005 dB, 0.0029 degree | `test-sig_demod_70dbfs` |
| Synthesizer SFDR, 22 points including fs/6 and fs/8 at four phases | 84 dBc | 105.4 dBc worst | `test-dds-sfdr` |
| Window leakage at eight bins and beyond, every dwell from 256 to 1,048,576 | -130 dB | -133.03 dB worst (D = 261) | `test-demod-window` |
| No accumulator overflow, D = 1,048,576, full scale | none | exact, 48 bits used of 56 | `test-demod-overflow` |
| CORDIC and log against double precision | 0.004 dB, 0.02 degree | 0.00056 dB, 0.0035 degree | `test-db` |
| Calibration interpolation and correction | 0.002 dB, 0.01 degree | 0.000018 dB, 0.00008 degree | `test-vec-cal` |
| Corrected return loss of a known termination after an open/short/load calibration | | 0.0048 dB, 0.0346 degree | `test-cal_flow_rl` |
| Isolation, steady tone 8 bins away, -60 dB result (D = 65,536) | 0.05 dB | 0.0078 dB in the committed run, and at worst 0.0410 dB over ten other noise seeds. Over 2,500 NumPy noise draws on the committed run, 42 of 10,000 results (0.4 %) move by more than 0.05 dB, up to 0.0670 dB, missed (see known issues). | `test-quad_iso_steady`, `make iso-study ISO_TRIALS=2500 ISO_BENCH_SEEDS="1 2 3"` |
| Isolation, neighbour ramping at the guard minimum (R = 1024, D = 65,536) | 0.05 dB | 0.0381 dB in the committed run, and at worst 0.0479 dB over ten other noise seeds. Over 2,500 NumPy noise draws on the committed run, 129 of 10,000 results (1.3 %) move by more than 0.05 dB, up to 0.0767 dB, missed (see known issues). | `test-quad_iso_ramp`, `make iso-study ISO_TRIALS=2500 ISO_BENCH_SEEDS="1 2 3"` |
| Bit identity alone against interleaved with seven contexts | identical | identical (20 records) | `test-sig_ident_mix` |
| Bit identity with three busy neighbour instances | identical | identical (20 records) | `test-quad_ident_mix` |
| Bit identity across a calibration swap of another context | identical | identical (30 records) | `test-cal_swap_live` |
| Fairness in the scheduler bench, all contexts backlogged, 20 random weight sets | 2 points | 1.31 points | `test-sched-fairness` |
| Fairness at the top level from the record order, all eight contexts backlogged, three weight sets (about 820 windows of 256 each) | 2 points | 1.36, 1.01 and 0.00 points | `test-fair_weights_a`, `test-fair_weights_b`, `test-fair_weights_c` |
| The same with every context running short sweeps and four more queued, topped up every 50 cycles (1,218 windows) | 2 points | 1.18 points | `test-fair_queued_topup` |
| Deferral bound in the scheduler bench, several contexts conflicting at once | 3 points | 3 points | `test-sched-deferral`, `test-sched-dr6`, `test-sched-sblat3` |
| Deferral bound at the top level, four instances with conflicting tones, from records and the sideband trace | 3 points | 3 points in each case | `test-fair_defer_equal`, `test-fair_defer_high`, `test-fair_defer_weights` |
| Next point start after the last sample of the previous one | 4 cycles | 4 cycles at R = 16 and 1 cycle from R = 32 up at SB_LAT = 2 in every gap the record checker judges, also for the first point of a queued sweep and where other contexts enter the backlog shortly before the end of a point by their sweep starts, their next points or after aborts. A context that enters too late to take part in the choice waits for the next one (see known issues). At SB_LAT = 3 the figure is 5 cycles at R = 16, derived by reading the RTL. The scheduler bench reports 3 cycles, because its synthesizer model leaves out two cycles. | `test-ctl_gap_r16_even`, `test-ctl_gap_r16_odd`, `test-ctl_gap_ramps`, `test-ctl_gap_queued_r16`, `test-ctl_gap_queued_r32`, `test-ctl_gap_prepared_r16`, `test-ctl_gap_prepared_r32`, `test-ctl_gap_sweep_start`, `test-ctl_gap_sweep_start_even`, `test-ctl_gap_random_r16_a` to `_e`, `test-ctl_gap_random_r32`, `test-ctl_gap_random_r64`, `test-sig_dr1_aborts`, `test-sig_dr4_aborts`, `test-sig_abort_burst`, `test-sched-fairness`, `test-sched-newcomer`, `test-sched-guard-pass` |
| RTL line and branch coverage over all top-level cases | 90 % | The engine reaches 100.00 % of lines (741) and 100.00 % of branches (1,023), with 22 of 22 cover points, over its 150 top-level cases. Each branch excluded as unreachable has a proof in `make formal`, one of them at two contexts only (see known issues). The distance-to-fault engine reaches 99.40 % of lines (334 of 336) and 100.00 % of branches (436), with 27 of 27 cover points, over its 127 top-level cases, with its generated tables excluded (`make coverage-dtf`). | `make coverage`, `make coverage-dtf` |
| Formal proofs | pass | 32 of 32 passed, the engine's 27 in `make formal` and the distance-to-fault engine's 5 in `make formal-dtf`. Of the 32, 25 are proofs and 7 covers. Twenty-four proofs are unbounded, the scheduler pair proof is bounded at 40 cycles, and several run at reduced sizes (Tayberry-NEXT Signal-Path Verification Plan, sections 11 and 16.3). | `make formal`, `make formal-dtf` |
| Deliberate one-line faults | 30 per block, at most two waived | Of the engine's 90 rows, 85 are killed and 5 proved equivalent (m05, m08, m34 and m52 by SymbiYosys, m56 by eqy) with none waived, and of the distance-to-fault engine's 36 rows, 33 are killed, 2 proved equivalent (m91 by SymbiYosys, m93 by eqy) and 1 waived (m76). | `make mutants`, for the distance-to-fault rows `make mutants MUTANT_UNITS=dtf` |
| Back end, cycles per point | one point every 64 cycles | vec 19.6, db 14.7, record writer 10.0 cycles per point | `test-vec-cal`, `test-db`, `test-dma_rate` |

The isolation cases run at D = 65,536, because at D = 4,096 a -60 dB path is
about 2 LSB at the ADC and the quantization of a full-scale neighbour on the
same stream alone moves the result by more than the target.

## Synthesis

`make synth` synthesizes the full instance with the OpenROAD flow's Yosys
and the slang front end, maps every RAM array above 4,096 bits to an ASAP7
SRAM macro, keeps the unit hierarchy, and times the netlist before placement
at 450 MHz on the slow-corner libraries. It first runs `make synth-dtf`
(section Distance-to-fault engine), and either synthesis fails the target on
any negative setup slack, so a failure of the distance-to-fault engine stops
it before the instance is synthesized. A plain `make synth` on a clean
clone at commit 55c6a6e ran both and passed in 48 minutes on a loaded
machine, and the instance's sources and flow configuration are unchanged
since. The instance gave 499,579 cells, of which 55,197
are flip-flops, with eight `fakeram7_2048x39` and one `fakeram7_64x256`, and
94,288 um2 of area, of which 28,320 um2 are macros. The worst setup slack
before placement is +601.0 ps, and no path fails. The figures of each unit
and of the largest submodules are given in the Tayberry-NEXT Engine Design
Description, sections 5 and 6.4.

## Layout

`make pnr` runs the stock OpenROAD flow unit by unit from one `syn/config.mk`
and one `syn/constraint.sdc`, at 450 MHz with corners WC and BC and separate
minimum and maximum delays on every port, and `syn/pnr_report.py` prints per
unit the cells, area, worst setup and hold slack per corner, DRC count and
unrouted nets. Setup and hold are repaired to a margin of 20 and 10 ps before
routing. Hold is repaired to 40 ps in the context and vector units and in the
distance-to-fault engine's preparation stage and transform, because the
context unit's register-to-SRAM paths lost a few picoseconds of hold in
detailed routing. A unit above about 40,000 cells is laid out at a reduced
size set by parameters of its top module, whose defaults build the instance,
or around blocks of its own. A block is one of the unit's submodules, laid out
first on four layers and then placed in the unit from its abstract views.
`UNIT_BLOCKS_<unit>` in `syn/config.mk` names the blocks of each unit. The reduced
layouts are listed in the following table.

| Unit | Layout size | What the reduced layout leaves out |
|---|---|---|
| tnx_ctx | `CONTEXTS=2` | contexts 2 to 7, whose state repeats that of 0 and 1, and the width of the context muxes and round robins |
| tnx_dds | `LANES=2` | lanes 2 and 3 with their phase offsets |
| tnx_demod | `CHANNELS=1 BUILT_LANES=1 QUEUE_ENTRIES=2` | four channels, three LO lanes with their products and the lane-sum adders, six start-queue entries |
| tnx_vec | `SLOTS=1`, with `tnx_vec_cmac` laid out first as a block of its own | two of three point slots, so the slot operand selection is a third as wide. The multiply-add block is placed from its abstract views, and the paths into it are timed against its timing models |

At `SLOTS=1` the vector unit without its multiply-add block is 34,641 cells
after synthesis (`make pnr-synth-vec`), and the block 21,403 after layout.

Every layout run starts from an empty work folder and records its commit, a
checksum of every file it reads and the flow's exit status, and
`syn/pnr_report.py` fails a unit whose flow failed or whose sources changed
since its run (Tayberry-NEXT Engine Design Description, section 6.1). The
flow's own makefile fails under parallel make, so every unit's flow runs
serially and stops at its first failure. `make pnr` lays out the units
two at a time, each on half the cores and every block ahead of its unit,
except the four units with the largest detailed routes, the dB unit, the
vector unit and the distance-to-fault preparation stage and transform, which
then run one at a time on all cores. A unit whose flow fails lets the others run and then fails the
target.

The units of the engine whose layout passed on the committed RTL,
configuration and SDC are listed in the following table, with the figures
printed by `syn/pnr_report.py` (`make pnr-<unit>`), slack in ps and the
commit that each run was made from. Each ran in one piece, the vector unit
with six threads and the others with four. The scheduler ran beside other
layouts and builds. The synthesizer, record writer, dB unit, demodulator and
context unit ran on one day on a lightly loaded machine, at most two beside
each other, which is why their times are shorter than those of earlier runs.
No unit of the table was laid out again after commits 846f6df and 55c6a6e,
which added the blocks of the distance-to-fault engine and run every unit's
flow serially. That change leaves the sources of these units and the digest
of their flow configuration that `syn/pnr_report.py` checks as they were.

| Unit | Layout size | Cells | Area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Minutes | Commit |
|---|---|---|---|---|---|---|---|---|---|---|---|
| tnx_sched | full | 33,770 | 4,806.1 | +263.7 | +48.5 | +611.4 | +20.0 | 0 | 0 | 32.9 | 62a683d |
| tnx_dds | `LANES=2` | 26,447 | 3,213.8 | +668.5 | +65.1 | +1,215.9 | +30.7 | 0 | 0 | 27.6 | ab3c92e |
| tnx_dma | full | 37,417 | 5,600.1 | +401.7 | +87.1 | +671.0 | +42.5 | 0 | 0 | 37.2 | ab3c92e |
| tnx_db | full | 40,911 | 9,081.6 | +466.8 | +44.9 | +693.2 | +18.9 | 0 | 0 | 38.9 | 47eb949 |
| tnx_demod | `CHANNELS=1 BUILT_LANES=1 QUEUE_ENTRIES=2` | 34,877 | 4,501.5 | +586.9 | +49.9 | +1,107.2 | +23.2 | 0 | 0 | 31.3 | 47eb949 |
| tnx_ctx | `CONTEXTS=2` | 29,803 | 5,619.6 | +511.9 | +78.9 | +670.2 | +20.7 | 0 | 0 | 37.7 | 23f1409 |
| tnx_vec_cmac | block of `tnx_vec` | 21,403 | 2,850.4 | +47.2 | +53.7 | +822.0 | +20.4 | 0 | 0 | 26.9 | adb5cdb |
| tnx_vec | `SLOTS=1`, around its block | 44,557 | 38,821.6 | +202.6 | +57.0 | +656.8 | +30.2 | 0 | 0 | 124.0 | 304d4ac |

Every unit of the engine has a passing layout on the committed RTL. `make
pnr` itself, which lays out every unit of both blocks again in one build
folder, was not run as a whole. The work folders of the vector unit's and
its block's runs were not kept beside the others, so no single report lists
all eight.

The distance-to-fault engine is laid out unit by unit from the same
`syn/config.mk` and `syn/constraint.sdc` (`UNIT=dtf_<unit>`), each unit whole
at its default parameters, and `make pnr-dtf` runs its ten layouts in the
order above. Its preparation stage (`tnx_dtf_prep`) places its kernel
generator (`tnx_dtf_kernel`) and log window (`tnx_dtf_window_log`) as blocks,
and its transform (`tnx_dtf_fft`) the butterfly's two complex multipliers
(`tnx_dtf_twiddle_mul`, `tnx_dtf_product_mul`), which register their operands
(Tayberry-NEXT Engine Design Description, sections 7.4 and 7.12). The fetch,
register, write and post units passed, as listed in the following table. The
post unit ran from commit eee6ffb with four threads beside other work on the
machine, and was not laid out again after commits 846f6df and 55c6a6e, which
leave its sources and configuration digest as they were. The fetch and
register units were laid out again on the committed tree with three threads
each, side by side from `make -k -j2`, and the write unit alone with eight,
and each gave the same cells, area and slack as its run from commit
eee6ffb.

| Unit | Layout size | Cells | Area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Minutes | Commit |
|---|---|---|---|---|---|---|---|---|---|---|---|
| tnx_dtf_fetch | full | 5,263 | 662.6 | +453.6 | +91.2 | +808.5 | +46.7 | 0 | 0 | 10.9 | 6e86830 |
| tnx_dtf_regs | full | 6,619 | 1,022.4 | +418.6 | +102.0 | +667.9 | +50.2 | 0 | 0 | 18.9 | 6e86830 |
| tnx_dtf_wr | full | 16,082 | 2,208.9 | +666.9 | +102.1 | +802.5 | +50.6 | 0 | 0 | 18.3 | 222a2e3 |
| tnx_dtf_post | full | 28,104 | 4,023.5 | +265.7 | +54.8 | +740.5 | +23.0 | 0 | 0 | 60.5 | eee6ffb |

The layouts of the four blocks and of the preparation stage and transform
around them passed on the committed RTL, as listed in the following table.
They ran in one build folder with four threads, two at a time, the blocks
before their parents, and `syn/pnr_report.py` accepts each against the
committed tree. The preparation stage's detailed route was held stopped for
71 of its 174.3 minutes while that of the transform ran, because the two
did not fit in memory together.

| Unit | Layout size | Cells | Area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Minutes | Commit |
|---|---|---|---|---|---|---|---|---|---|---|---|
| tnx_dtf_kernel | block of `tnx_dtf_prep` | 21,928 | 2,720.2 | +159.4 | +51.0 | +904.9 | +22.2 | 0 | 0 | 50.4 | 55c6a6e |
| tnx_dtf_window_log | block of `tnx_dtf_prep` | 11,701 | 1,291.7 | +62.3 | +51.8 | +817.4 | +26.3 | 0 | 0 | 47.3 | 387c8e9 |
| tnx_dtf_prep | full, around its blocks | 37,175 | 21,708.3 | +85.2 | +74.7 | +561.0 | +37.6 | 0 | 0 | 174.3 | 9153b46 |
| tnx_dtf_twiddle_mul | block of `tnx_dtf_fft` | 25,498 | 3,017.4 | +389.4 | +73.0 | +1,365.2 | +37.0 | 0 | 0 | 40.1 | 55c6a6e |
| tnx_dtf_product_mul | block of `tnx_dtf_fft` | 15,903 | 1,929.2 | +539.5 | +54.6 | +1,431.8 | +23.0 | 0 | 0 | 21.8 | 387c8e9 |
| tnx_dtf_fft | full, around its blocks | 36,248 | 61,677.9 | +476.1 | +72.8 | +702.6 | +35.8 | 0 | 0 | 140.9 | 9153b46 |

The cells of a unit around blocks count each block as one cell, and its
area includes the blocks and SRAM macros. The detailed routes of the
preparation stage and the transform held 19.3 and 18.4 GiB.

The vector unit's area includes its seven SRAM macros and the block. Its
detailed route ended its iterations with 8,011, 775 and fewer violations and
reached none, with a peak of 18.9 GB. The vector unit and the
distance-to-fault units around blocks have power grid scripts of their own
(`syn/pnr_pdn_vec.tcl`, `syn/pnr_pdn_blocks.tcl`), because the platform's
block strategy connects macros on M5 and M6 only and left the M4 power pins
of the SRAM macros unconnected, which the final report's power grid check
refused.

Detailed routes with four threads held 3.4 GB (tnx_dtf_regs) to 16.3 GB
(tnx_db), and the vector unit's with six threads 18.9 GB, so at most two
run beside each other on 24 GB, and the largest alone.

The scheduler registers the increment and the guard settings ahead of the
multiply fed from `i_head_point`, so a head is ready after four valid cycles
instead of three and the path meets setup after global routing
(Tayberry-NEXT Engine Design Description, section 6.3).

## Gate-level tests

`make gate-reset` starts the synthesized netlist from X in Icarus and fails
on any unknown control output after reset. `make gate-case` runs the
top-level case `sig_rl_sweep` on the netlist in Verilator, with the cell
functions taken from the ASAP7 Liberty files, and judges it with the same
record checker as the RTL. On the netlist of section Synthesis, from the
committed RTL, `make gate-reset` passed and saw no unknown control output in
297 cycles, and `make gate-case` passed with 67 records written without
error in 61,015 cycles. Its records and register reads were byte-identical
to those of `make test-sig_rl_sweep` on the RTL of the same commit, compared
by hand (Tayberry-NEXT Testbench, section 8). The case's build took 11
minutes and needs about 7 GB.

`make gate-reset-dtf` and `make gate-case-dtf` do the same for the
distance-to-fault engine's netlist from `make synth-dtf`, with the same cell
models, conversion and reset bench. `make gate-case-dtf` runs the case
`subst_clip` on the netlist, judges it with the block's trace checker, runs
it on the RTL as `make test-dtf-subst_clip` does, and fails unless both
traces are identical, cycles included (Tayberry-NEXT Testbench, section
8.1). On the netlist of the RTL of commit 55c6a6e (197,441 cells, 18,459
flip-flops and 13 `fakeram7_2048x39` macros), whose twiddle padding is the
same single register stage as now, written as a delay line of one, `make
gate-reset-dtf` passed with no unknown control output in 286 cycles, and
`make gate-case-dtf` passed in 15,668 cycles with a trace identical to that
of the RTL run (6,746 lines). On the engine's netlist of the same run `make
gate-reset` passed in 297 cycles and `make gate-case` passed. The case
benches' builds took 8 and 25 minutes beside other work.

## Distance-to-fault engine

`tnx_dtf` reads N complex reflection coefficients, taken at uniformly spaced
frequencies, from memory, applies a window, evaluates the inverse chirp-Z
transform at M distance bins of any start and spacing by Bluestein's
algorithm, and writes one entry per bin back to memory. Its input entry is
the channel entry of the engine's record, so firmware can point it at one
channel of a result ring. It needs no engine instance and shares no port or
state with one. Its specification is the Tayberry-NEXT Engine Interface
Specification, section 14, and its design and block diagram are in the
Tayberry-NEXT Engine Design Description, section 7. Software sees its
registers through `sw/tnx_dtf_regs.h`. Its features are listed below.

- Two-slot job queue with submit checks, abort, held results of the last
  job and a level interrupt.
- Strided gather of 64-bit entries with ring wrap and up to 16 reads
  outstanding, and 256-byte write bursts with up to four outstanding.
- Flag-mask substitution, clipping at +6 dB, rectangular, Hann and Kaiser
  (beta 6 and 13) windows, and exact chirp phases.
- An input level per job. The entries are held as codes in an entry store
  until the largest windowed code is known, and the window is applied in
  the log domain with a relative error below 2^-17, so the largest windowed
  sample converts at full scale and the error floor follows P at any input
  level and window position.
- Transform lengths L from 64 to 4,096 on one radix-2 butterfly per cycle,
  with three buffers on twelve `fakeram7_2048x39` macros and block floating
  point that no stage can overflow. The entry store takes a thirteenth.
  The buffers hold 36-bit components, the samples enter them whole, the
  twiddles come from a 22-bit quarter-wave table, and the product stage
  rounds the kernel transform to 22-bit coefficients.
- Magnitude in 1/1024 dB and phase of every bin, normalized by the window
  sum, with loss compensation, threshold flag and peak, on the engine's sine
  generator, CORDIC and log converter.

The key figures are listed in the following table with the make targets that
measured them. The accuracy limits are those of the specification, section
14.4.3, referred to P, the sum of w_k abs(G_k). Every measured figure of the
block is given in the Tayberry-NEXT Signal-Path Verification Plan, section
16.1.

| Quantity | Requirement | Measured | Make target |
|---|---|---|---|
| Cycles from start to the last write response, N = 1,601, M = 2,048, reads answered after 64 cycles | 100,000 | 76,554 (RESULT_CYCLES), 76,551 from the submit's response at the ports | `test-dtf-throughput` |
| Bins within 40 dB of P, worst over the 403 jobs of the top-level cases other than the window edge cases (`il_`) | 0.05 dB, 0.3 degree | 0.0047 dB, 0.0558 degree | `test-dtf-budget_twiddle`, `test-dtf-budget_search` (worst cases) |
| Complex error of every bin, worst share of the allowed error | 85 dB below P plus output rounding | 0.573 of the limit over the 436 jobs of the 124 top-level cases, at a bin near P where the rounding of the output codes leads, and 0.072 in `test-dtf-budget_kernel_bias` | `test-dtf-floor_one_strong` (worst case), `test-dtf-budget_kernel_bias` |
| Complex error in the model of the datapath, every legal job | 85 dB below P plus output rounding | not shown: the bounds of every step but the twiddles sum to 1.68 times the limit, and with the largest errors found for the twiddles, H coefficients and Y words in place of their bounds to 0.72. The worst searched job takes 0.261 where its entries cancel, 0.258 on the block (see known issues) | `make dtf-budget`, `test-dtf-budget_search` |
| Single reflections at -20, -40 and -60 dB, complex error below P | 85 dB | 122.6 dB in the bins more than 40 dB below P and 88.1 dB over all bins, at each level | `test-dtf-level_20db`, `test-dtf-level_40db`, `test-dtf-level_60db` |
| Entries at -100 and -110 dB, a -80 dB reflection and the most negative code, complex error below P | 85 dB plus output rounding | 84.8 dB or more at bins within 40 dB of P, where the output rounding term applies, and 121.6 dB or more at the others, 0.397 of the allowed error at worst | `test-dtf-input_level_floor` |
| Entry 0 kept alone, N = 2,048, M = 2,048, complex error below P | 85 dB plus output rounding | 0.145 (Hann) and 0.260 (Kaiser beta 13) of the allowed error, every bin within 0.0004 dB of P | `test-dtf-il_edge_alone` |
| Entry 0 at 0 dB and the others at -80 or -90 dB, Hann, N = 2,048, M = 2,048, complex error below P | 85 dB plus output rounding | 107.1 dB at -80 dB and 105.4 dB at -90 dB, bins within 40 dB of P within 0.0008 dB and 0.0042 degree | `test-dtf-il_edge_high` |
| Entries 0 and 1 at full scale cancelling, 2,046 entries just below one 2^-22 step at a common phase, N = 2,048, M = 2,048, worst share of the allowed error | 85 dB below P plus output rounding | 0.012 of the limit, and 0.004 in the first of its two jobs | `test-dtf-input_rounding` |

`make synth-dtf` synthesizes the block with its units kept as hierarchy and
times it before placement at 450 MHz on the slow-corner libraries, and `make
synth` runs it first. The run on the committed RTL gave 197,426 cells and
69,028 um2 for its six units, with 18,459 flip-flops and thirteen
`fakeram7_2048x39` macros (one above the twelve of the plan, for the entry
store of the prep unit), a worst setup slack of +552.6 ps before placement
and no failing path. The figures of each unit
are given in the Tayberry-NEXT Engine Design Description, section 7.10.

## Release status

The measurement engine has every feature, and lint, elab, coverage, formal
and mutants pass in CI. `make test` passes except for the cases listed under
known issues, which are missed targets and no known data corruption or hang.
On the engine's committed RTL its synthesis (section Synthesis), `make
gate-reset` and `make gate-case` passed outside CI, and every unit passed
its layout (section Layout), each in its own run, so `make pnr` as one run
of all eight units has not been made. No release is tagged. The
distance-to-fault engine's top-level, unit, coverage, formal and mutant
checks run in CI, and `make gate-reset-dtf` and `make gate-case-dtf` passed
outside CI on the RTL of commit 55c6a6e, whose twiddle padding is the same
single register stage as now, written as a delay line of one. Its fetch, register, write and post
units passed their layouts, and its preparation stage and transform passed
theirs around blocks of their own (section Layout). `make pnr` has not been
run as one run of every unit of both blocks, so neither block is a release.

## Known issues

Every failing test, missed target and feature not yet built is listed here
with its reason. A test listed below as failing is reported by `make test`
as a known issue and does not fail the run.

- The requirements ask for two companion blocks, each usable alone, and only
  the distance-to-fault engine is built. The remote-unit synchronization
  core, which phase-locks the far-end synthesizer over the cable for far-end
  crosstalk and insertion loss, is not built, and the repository holds no
  part of it.
- The isolation target is missed on a small share of noise draws, with the
  steady neighbour as with the one ramping at the guard minimum. Both
  committed cases pass (0.0078 dB steady, 0.0381 dB ramp), and so do ten
  other plant noise seeds and three bench seeds (at most 0.0479 dB). Ten
  seeds are too few to show a miss rate of this size, so `make iso-study
  ISO_TRIALS=2500 ISO_BENCH_SEEDS="1 2 3"` also repeats the conversion in
  NumPy on the DAC words of each committed run over 2,500 draws of the bench
  plant's Gaussian noise of 0.5 LSB rms. With the steady neighbour 42 of
  10,000 results (0.4 %) move by more than 0.05 dB, up to 0.0670 dB, and
  1.7 % of runs of four results miss the target. With the ramping neighbour
  129 of 10,000 results (1.3 %) do, up to 0.0767 dB, and 5.1 % of runs. The
  spread comes from the ADC rounding of the weak path of about 2 LSB, which
  the full-scale neighbour on the same stream changes sample by sample, and
  not from the engine, whose records match a double-precision demodulation
  of the same ADC samples to within 0.0014 dB (Tayberry-NEXT Signal-Path
  Verification Plan, section 5.3). The study ran on the RTL before the
  present counter clear and first-point grant of the context unit. Both
  cases run one context per instance and clear no counter, so neither change
  reaches them, which was derived by reading the RTL. The 18-bit LO and
  window coefficients also leave rounding spurs of up to -114 dB
  (`test-demod-window`), so the demodulator as a whole does not reach the
  -130 dB of its window.
- CI on two cores is close to its 90-minute limit. `taskset -c 0,1 bash
  .ci/run` on a clean clone with an empty HOME took 4,699 s (78.3 minutes)
  at commit 60013d7, with the layout of the distance-to-fault preparation
  stage on the other cores, and ended with exit 0. Lint, elab, test,
  coverage and formal had finished within the first 41 minutes, and the
  mutants took the rest, because each row rebuilds its bench. Later commits
  change documents only. An earlier run at commit e270d30 took 88.6
  minutes under heavier load, so the margin depends on the machine. The
  mutants are the part to cut.
- Some mutant kills depend on the random initial state of the mutated
  bench. A fault usually changes which signals Verilator keeps, so the
  mutated model starts from other random values than the unmutated one. m121
  is killed by `test-ctx-bounds` at seeds 7 and 8 but survives at seeds 9 and
  10, run by hand outside the make targets, so its kill at the table's seed
  is chance. m58 leaves a pipeline stage unwritten and probably depends on
  the initial state too; that was not confirmed. Of the mutant time on two
  cores at commit e270d30, 3,247 of 4,840 s of the rows went to building,
  most in the context and scheduler benches, whose faults usually change the
  model's class header so that the compiler cache serves no file.
- `make pnr` has not been run as a whole, because it takes longer than a
  working session here. Every unit of both blocks passed `make pnr-<unit>`
  on the committed RTL, configuration and SDC, but the units of the engine
  and the post unit of the distance-to-fault engine ran before
  the block split and the serial flow runs, and were not laid out again
  after them (section Layout). For them the change is the `-j1 -S` of the
  flow call, under which the four blocks and the fetch and register units
  ran from `make -k -j2`, as `make pnr` starts them. Which units `make pnr`
  runs alone rests on measured peaks of 14 to 19 GB for the dB, vector, preparation and transform
  routes, and at most 11 GB for each other unit whose peak was measured.
  The peaks of the scheduler, synthesizer, record writer and demodulator
  were not recorded on their own, so two of them side by side are assumed,
  not shown, to fit in 24 GB.
- The reduced unit layouts leave out parts of their units (section Layout).
  `make pnr-synth-vec` writes the vector unit's netlist and then stops,
  because the flow's next step needs the abstract views of the multiply-add
  block, which only `make pnr-vec_cmac` writes. The flow's synthesis step,
  called directly with `UNIT=dtf_prep` and `UNIT=dtf_fft` before their
  blocks were laid out, wrote its statistics (34,112 and 25,645 cells with
  the blocks as black boxes) and then stopped at the step that reads the
  blocks' views, so `make pnr-synth-dtf_prep` and `make pnr-synth-dtf_fft`
  are expected to stop the same way. Those two targets were not run.
- With R = 16 the guard minimum that keeps a ramping neighbour below the
  isolation target is 472.4 MHz (Tayberry-NEXT Engine Interface
  Specification, section 6.2), so at short ramps two instances can hardly
  ever play at once. GUARD_MIN resets to 0 and must be set by firmware.
- The deferral bound is measured as the specification counts a deferral,
  that is by the points that passed a point over for its conflict. Counted
  from a point's first pass-over to its start, a point waits up to 10 points
  (`test-fair_defer_weights`), because contexts with larger deficits are
  still served first.
- The scheduler branch that counts a deferral when the count is already
  three is excluded from coverage as unreachable. Its proof (`make formal`,
  `sched-defer`) runs at two contexts, because at eight contexts it was
  still undecided after 15 minutes and at four after 6 minutes.
- `test-cal_bind_rampdown` reaches the window between a claim and its take
  by a fixed wait and fails when it misses it. The take is not
  seen at the ports, so the check ends the window when the point's tone
  becomes active, and a design that took the point earlier within its claim
  would pass.
- The submit-to-start bound of 1,147 cycles (Tayberry-NEXT Engine Interface
  Specification, section 8.3) is met by the design's 1,120 cycles, and the
  first-point bounds of section 6.3 (1,051 and 1,058 cycles), all derived by
  reading the RTL and not proved. The context unit's bound checker asserts
  1,120 and 1,051, but the record checker sees the start only through STATUS
  reads, so it catches only an excess of 1,147 that a later read shows. Its
  next-start check takes the first point of a surely queued sweep as ready
  from the sweep's start, without the 1,051-cycle condition, so it could fail
  a design that meets the specification. The job order that these bounds
  rest on has no proof. The reference model takes a sweep's start as passed at
  the next command that waits on the design, so a calibration swap within
  the 1,147 cycles after a submit's response is judged against the banks
  before the swap only.
- `test-ctl_tail_answer` reaches the cycle in which a RING_TAIL write at
  head + 1 meets the head record's response through the host's timing, and
  would still pass if a timing change left it with no such cycle. The record
  writer's bench case `test-dma_tail_answer` hits it on purpose (626 times).
  While a firmware tail write leaves a ring overfull, the no-overflow
  assertion of the record writer's checker is not evaluated.
- The random soak (`make soak`) leaves out crosstalk between instances,
  calibration loads that fail, and every load or submit whose outcome
  depends on timing, such as a load soon after a swap while other sweeps may
  still hold the bank. Its bench and model cannot yet accept either response
  of a write and replay the one seen. Over seeds 1 to 16, seed 11 failed on
  a rule the specification left open and gave `test-ctl_worst_halt`, and
  seed 4 aborted 74 records against 124 to 266 for the other four-instance
  seeds. Seeds 17 to 58, run one at a time, passed except 31 and 44, which
  failed on the record checker's placement of points cut within their first
  samples. With the checker fixed, 31, 44, 1, 4, 11 and 34 pass when run
  again (Tayberry-NEXT Signal-Path Verification Plan, section 17). A cut
  point that leaves only zero samples on the DAC is still placed at its
  first silent fit, a guess that can misjudge its abort window. The
  record checker matches a record to its sweep by frequency, index, kind and
  standard, so two aborted sweeps of one context that start at the same
  frequency can be confused. The soak gives each sweep of a context its own
  start frequency to avoid it.
- A unit at a reduced size is linted and elaborated, but never simulated. At
  `CONTEXTS=2` the context numbers keep their 3-bit width, so a number of a
  context that is not built would index past the shortened arrays. No other
  unit sends one, and the lint of the reduced build waives that truncation
  for the context unit's files.
- A read beat whose ID has a burst open is taken as that burst's data, so
  the specification's "no request outstanding" is met as "no burst open".
  Beats of no open burst are dropped (`test-dma_stray`, unit bench only),
  and the top-level memory model never sends one, so no top-level case
  reaches the drop.
- After a halt the record checker bounds WORST_MARGIN only loosely until a
  restart shows how many points were dropped, and the margins of dropped
  points are known only to within the model's magnitude tolerance. No case
  clears WORST_MARGIN while points are in flight.
- A context takes part in the selection only from the 14th cycle of an
  unbroken run in which it is backlogged (Tayberry-NEXT Engine Interface
  Specification, section 6.3), the latest cycle in which the scheduler's
  conflict scan can have reached its head. A head that enters the backlog
  shortly before the end of a point is left out of that choice, and where it
  is the only one, as for the first point of a sweep on an idle instance,
  the next point waits until it takes part, up to 7 cycles longer than the
  scan itself needs (derived by reading the RTL). A first point therefore
  takes part up to 13 cycles after the bounds of section 6.3 make it ready.
  Section 4.1 counts the next start on `m_dac_data`, and a context that
  takes part from 15 cycles before the previous point's last sample starts
  within four cycles of it at SB_LAT = 2, as traced on a copy of the bench
  outside the make targets. A context that starts taking part J cycles
  later than that starts 19 cycles after J at R = 16. The record checker
  owes the four cycles only where another context surely takes part in
  time. It takes a point within a sweep as
  ready from the first sample of the point before it, because the
  specification gives no time for it, judges a queued first point only where
  the logs show its descriptor next for J cycles, and never judges the first
  point of a sweep on an idle context, so the take-part bounds of 73, 20 to
  23 and 1,071 cycles are not checked on their own. It skips a gap where a
  GUARD_MIN or GUARD_BINS write may come in force, and checks the gap on one
  instance only. The deferral replay of the four-instance cases still ranks
  backlogged contexts that do not yet take part, so it could count a
  pass-over that the specification does not, and all of them pass. A
  pass-over now counts across a guard write that makes the context count in
  again (`test-sched-guard-pass`), and the starvation that the scheduler
  bench shows without it was not shown at the engine's ports. No case checks
  at the ports that a claim rises no earlier than 17 cycles after a guard
  write comes in force. An urgent context can still hold the DAC idle while
  a free context counts in, for at most the neighbour's point, and guard
  writes 13 or fewer cycles apart keep every context out of the selection
  (Tayberry-NEXT Design Review Results, section 4, IR-26 and IR-27).
- At SB_LAT = 3 four cycles cannot be met without announcing a point that
  may still be cut. There the next point starts five cycles after the last
  sample at R = 16 and one cycle from R = 32. No make target builds the whole
  engine at SB_LAT = 3, so these figures were derived by reading the RTL.
  The scheduler bench's synthesizer model starts a point two cycles too
  early, so `test-sched-fairness` and `test-sched-newcomer` report 3 cycles.
  `make soak` was not run after the change of the selection.
- The sweep start bounds under random load (`make test-ctx-bounds`) pass on
  seeds 1 to 30, with idle linear first points of at most 60 cycles, the
  bound of Tayberry-NEXT Engine Interface Specification, section 6.3. The
  random starts reach at most 789 cycles from an idle submit's response and
  698 cycles to the first point of a queued sweep that was not prepared in
  time, so the design's worst cases of 1,120 and 1,058 cycles are reached by
  no case. The 60 cycles rest on the grant of a first point after a late
  preparation swap in the cycle it asks, and that on preparations ending at
  least 29 cycles apart. Both are proved without a bound at two contexts
  (`make formal`, `ctx-late` and `ctx-prep`, Tayberry-NEXT Signal-Path
  Verification Plan, section 11.4), and at eight contexts they rest on
  assertions in simulation. The proof of the grant takes the queue engine's
  rules as assumptions instead of proving both blocks together, because one
  proof of both was still undecided after 10 minutes, and its 60 support
  assertions are not checked in simulation. The 7 to 10 cycles of a prepared
  first point have no proof, and `test-ctx-grant` kills the mutant row that
  serves linear first points through the round robin (m120) only through the
  bench's timing of list answers.
- `test-ctl_clear_deferrals_meet` times DEFERRALS clears against one kind
  of deferral only, a candidate passed over for an active tone of another
  instance, once per trial. Its check takes the count to fall at the same
  offset in every trial, as the OVERFLOWS case does. A context passed over
  while ranked behind the candidate, a deferral after a lost claim, and the
  second and third deferrals of one point are not timed against a clear at
  the top. The context unit's bench clears both counts against single count
  pulses and under random load (Tayberry-NEXT Signal-Path Verification Plan,
  section 18.2).
- Some rules of the specification are checked only in the unit benches or
  the bound checkers, or not at all, because the engine's top-level bench
  cannot drive or see them. Its memory model answers SLVERR or DECERR on a
  chosen record write or list read, by address or by count, and on single
  beats of a load burst, and it returns read bursts of different IDs out of
  order or with their beats interleaved (`test-ctl_err_record_decerr`,
  `test-ctl_err_list_decerr`, `test-ctl_err_last_beat`,
  `test-ctl_err_busy_others`, `test-ctl_err_outstanding`,
  `test-ctl_err_deep_outstanding`, `test-ctl_err_list_full_ring`,
  `test-ctl_err_four_inst`, `test-ctl_read_reorder`,
  `test-ctl_read_reorder_errors`). How much is reordered depends on the
  seed and the latency. `test-ctl_read_reorder` has 9 bursts overtaking an
  older one and 36 interleaved beats, and `test-ctl_read_reorder_errors` has
  4 and 1, so no error beat is placed inside another burst on purpose. Write
  responses are never reordered across IDs, because every write of the
  engine carries AWID 0. A counted record write error may hit any context
  of its instance, so the checker lets every context be cut by it and then
  requires completion only of those without a failed record. Its host model
  can present a read and a write in one cycle (`test-ctl_host_overlap`), and
  in all nine such accesses the port took both in the same cycle, so the
  rule for a read taken after the write is not reached. The host model
  cannot accept either response of a write, so a global-setting write in
  the exact cycle of a selection or a counter clear meeting an event is not
  judged at the top (the context unit's bench races both). The record checker checks on the DAC trace the
  start rules of the Tayberry-NEXT Engine Interface Specification, section
  4.1, zero samples between points and the ramp down of every cut point, and
  on the interrupt trace the fall of `irq` after a clear (Tayberry-NEXT
  Signal-Path Verification Plan, sections 2.5 and 2.6). The four-cycle gap is
  checked only on one instance, where a claim cannot lose, and only where
  another point was surely ready, so it is left out around aborts, enable
  writes, list sweeps, tail writes and pipeline credits that may all be held.
  The specification does not give the shape of a ramp down that starts in the
  ramp up, so there the check takes any gain that falls from the level at the
  cut and is silent R samples later. `irq` is judged only around IRQ_STATUS
  reads, so a glitch between reads is not seen. List reads going first is not
  checked at the top, because the cycle in which a list read becomes due is
  not seen at the ports (the record writer's bench checks it). Counter wrap at
  2^32 is checked nowhere. A counter counts at most one event per point and a
  write clears it to 0, so a wrap needs 2^32 points, which no simulation
  reaches. The deferred flag of a record is checked only where a case asks for
  it, and the exact selection order only in the scheduler bench. A stale list
  answer crossing the new reads of the same context was not reached.
- The record checker decides which channels of a sweep carry more of another
  instance than of their own pair from the last plant of the case, not from
  the plant of that sweep. The three cases that change paths between sweeps
  (`test-cal_flow_rl`, `test-cal_flow_next`, `test-sig_lat_edges`) change
  pair 0 only, so no case is affected.
- The distance-to-fault engine synthesized to 197,426 cells (`make synth-dtf`
  on the committed RTL), well above the estimate of 40,000 to 60,000
  in Distance-to-Fault Engine Architecture, section 6. The kernel generator
  keeps two sine generators for one pair per cycle, the write side holds 20
  beats in flip-flops, the log-domain window of the prep unit takes 11,398
  cells, and the CORDIC and the two complex multipliers of the butterfly are
  built at full width. It is laid out unit by unit, and its preparation
  stage and transform, each above 40,000 cells, around blocks of their own
  (section Layout). The unit layouts time the paths between the units only
  through the port budgets of the constraint file, and each unit has paths
  from an input to an output with no register between (for example
  `i_job_stop` to `m_axi_rready` in the fetch unit), so no timing of the
  assembled block after placement exists. It has thirteen
  `fakeram7_2048x39` macros, because the entry store of the prep unit adds
  one to the twelve of the same section. Its worst setup slack before
  placement is +552.6 ps, in the product stage's multiplier. On the RTL of
  commit 6a3947b it was +536.2 ps, on the product select into a partial
  product of the twiddle multiplier, which that multiplier now registers at
  its port. Each complex multiplier of the butterfly still
  forms 15 x 22-bit partial products in one stage, a larger multiply than
  the one 16x16-class multiply per stage of the same section's stage rules.
- The error budget of the distance-to-fault datapath (Tayberry-NEXT Engine
  Design Description, section 7.13) closes only on searched figures, so the
  complex error limit of 85 dB below P (5.62e-5 P, Tayberry-NEXT Engine
  Interface Specification, section 14.4.3) is not shown for every legal
  job. With 36-bit buffer components and 22-bit H coefficients the bounds
  of every step but the twiddles sum to 1.68 times the limit (`make
  dtf-budget`). The twiddles have no bound below the limit, and the bounds
  of the H coefficients (4.3e-5 P) and of the Y words of the product stage
  (1.5e-5 P) grow with the norm of the kernel transform. With the largest
  errors found for these three steps in place of their bounds, the budget
  takes 0.72 of the limit. The worst job of the search takes 0.261 of the
  allowed error at the bin where its strong entries cancel, and 0.258 on
  the block in `test-dtf-budget_search`. The largest steps are the tables of
  the sample path and the kernel (the sine generator, the 2^f table and the
  log window), up to 7.6e-6 P each, which wider transform words do not
  reduce. The gain of every bin, -2.10e-5 to -1.05e-5, and the rounding of
  the output codes with the post unit's own error, 8.5e-5 abs(X_m), exceed
  the 1.05e-4 abs(X_m) term of the limit by 1.0e-6 abs(X_m), which the
  first term takes. The Kaiser beta 13 table of the window sum meets its
  2^-17 error limit with 0.3 % to spare (`test-dtf-prep-tables`), and the
  first kernel stage always shifts by two bits because it cannot measure
  its stream ahead, so H loses about one bit there.
- Distance-to-Fault Engine Architecture, section 6, asks that the reported
  peak bin of a job lie within 0.05 dB of the reference maximum. For a
  profile whose every bin lies more than 40 dB below P, the bins are bounded
  only by the 85 dB error floor, and the specification (Tayberry-NEXT Engine
  Interface Specification, section 14.4.3) applies the peak rule only within
  40 dB of P. `test-dtf-peak_below_band` and `test-dtf-queue_second` have
  such a profile (every bin about 100 dB below P). Their reported peak is
  the bin of the reference maximum, which the specification does not
  require there.
- The transform unit's bench checks the kernel and input transforms read
  from the buffers against NumPy at -95 dB of full scale, a limit of the
  bench. The worst value seen is -99.3 dB, for samples of a fraction of an
  LSB beside two cancelling ones (`test-dtf-fft-tones`). Its growth case reaches
  the forward shift limit only from above and never the inverse upper limit,
  and the last two forward stages cannot grow by 2 sqrt 2.
- The distance-to-fault bench observes the pass an abort lands in by polling
  STATUS a few cycles earlier, and checks STATUS only where a case reads it.
  The end cycle of a job is not seen at the ports, so the checker bounds it
  from the transfers and RESULT_CODE reads, and IRQ_STATUS, `irq` and the
  queue are checked to within that window. The cases that put an access into
  the cycles around a job's end (`test-dtf-end_cycle_write`,
  `test-dtf-end_cycle_read`, `test-dtf-abort_end_cycle`) reach them by waits
  tuned to the RTL, and a change of job timing moves them off those cycles.
  Its memory model has separate latency ranges for reads and writes
  (`test-dtf-mem_latency_split`) and can fail a single beat of a read burst
  (`test-dtf-read_error_beat`). The bench drives random and zero WSTRB,
  nonzero AWPROT and ARPROT on the register port and nonzero BID and RID,
  and a job run that way gives the same entries and results as with the
  defaults (`test-dtf-ignored_fields`). A bus switch presents register
  writes and reads that are accepted in one cycle, 52 of them in
  `test-dtf-lite_same_cycle`, and each read is judged by the register values
  of its accept cycle. `test-dtf-reset_mid_traffic` resets with read beats
  outstanding, a read burst split, a write burst split and write responses
  outstanding, each followed by an access in the first cycle after it, and
  `test-dtf-reset_cut_access` resets with register accesses accepted and
  unanswered. Not driven are responses out of request order (the single ID
  does not allow them) and more than one write and one read at a time on
  the register port. The cases that place an error response in one exact
  cycle (`test-dtf-read_error_edge`, `test-dtf-write_error_edge`) hold there
  only at their seed and latency.
- The distance-to-fault job fields are data registers without reset and are
  undefined before the first job, which no unit reads before a start.
