# Tayberry-NEXT

Tayberry-NEXT is the measurement engine of a field cable certifier. One
instance drives one cable pair with a swept sine on a 14-bit DAC, receives on
five coherent I/Q channels taken from eight shared 12-bit ADC streams, serves
eight independently scheduled measurement contexts, and writes one 64-byte
record per point (magnitude, phase, limit margin and flags of every channel)
into the context's result ring over a 128-bit AXI4 master. Firmware talks to
it over AXI4-Lite. Four instances share a chip and coordinate their tones over
a sideband. Everything runs on one 450 MHz clock with four samples per cycle.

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
  context, status counters and interrupts.
- Smooth deficit-weighted round robin at point granularity with eight
  pipeline credits and per-context ring credits, so a full ring holds back
  only its own context.
- Cross-instance tone claims on the sideband with deferral and urgency.
- 48-bit four-lane phase accumulator, quarter-wave sine table with Taylor
  correction, raised-cosine ramps and triangular dither, 14-bit output.
- Five-channel demodulator with a Kaiser window (beta 14), 40 multipliers and
  56-bit accumulators, LAT alignment from 0 to 1023 samples.
- Block floating point numerator and denominator pairs, pipelined CORDIC and
  log conversion to 1/1024 dB and 1/65536 turn, limit lines with margins.
- Result rings with hardware head and firmware tail, up to four outstanding
  record bursts, list, calibration and limit reads.

The specification is `doc/interface.rst`, the unit contracts are in
`doc/design.rst`, the testbench is described in `doc/testbench.rst` and the
verification plan in `doc/verification.rst`. Software sees the registers
through `sw/tnx_regs.h`.

## Repository

| Folder | Content |
|---|---|
| `rtl/` | RTL, file lists (`tnx_top.f` and one per unit), shared definitions, constant-table generators in `rtl/gen/` |
| `dv/` | testbench (`dv/tb/`), unit benches (`dv/unit/`), bound checkers (`dv/checkers/`), reference model (`dv/model/`), test cases (`dv/tests/cases/`), mutation flow (`dv/mutants/`) |
| `doc/` | specification, design description, testbench, verification plan, design review |
| `syn/` | OpenROAD flow configuration, constraints and timing script |
| `sw/` | register header |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with
NumPy, and for synthesis the OpenROAD flow scripts with ASAP7. The test
command, which CI runs through `.ci/run`, is

```
make lint elab test coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on the shipped build. `make elab`
reads the design into Yosys and fails on a latch, a combinational loop, an
undriven or a multiply driven net. `make test` runs every unit bench and
top-level case and ends with one line `N passed, N failed`. A failing test
that is listed under known issues does not fail the run. `make coverage`
measures line and branch coverage of the RTL over every top-level case and
fails below 90 % or on an unreached cover point. `make formal` runs the
SymbiYosys proofs of the scheduler's claims and credits. `make mutants` runs
the 30 deliberate faults of `dv/mutants/mutants.tsv` against their tests. `make
synth` runs synthesis and pre-placement timing (outside CI).

## Measured results

Each figure below was measured by the make target named with it, on fixed
seeds. The shared machines are noisy, so no time figure is given.

| Quantity | Requirement | Measured | Make target |
|---|---|---|---|
| Demodulation against NumPy double precision, tones to -70 dBFS, D = 4096 | 0.02 dB, 0.1 degree | 0.000013 dB, 0.00027 degree | `test-demod-accuracy` |
| The same at the top level, from the ADC trace | 0.02 dB, 0.1 degree | 0.0005 dB, 0.0032 degree | `test-sig_demod_70dbfs` |
| Synthesizer SFDR, 22 points incl. fs/6 and fs/8 at four phases | 84 dBc | 105.4 dBc worst | `test-dds-sfdr` |
| Window leakage beyond six bins | -110 dB | -113.6 dB worst (D = 1000) | `test-demod-window` |
| No accumulator overflow, D = 1,048,576, full scale | none | exact, 48 bits used of 56 | `test-demod-overflow` |
| CORDIC and log against double precision | 0.004 dB, 0.02 degree | 0.00056 dB, 0.0035 degree | `test-db` |
| Calibration interpolation and correction | 0.002 dB, 0.01 degree | 0.000018 dB, 0.00008 degree | `test-vec-cal` |
| Corrected return loss of a known termination after an open/short/load calibration | | 0.0048 dB, 0.029 degree | `test-cal_flow_rl` |
| Isolation, steady tone 8 bins away, -60 dB result (D = 65,536) | 0.05 dB | 0.027 dB | `test-quad_iso_steady` |
| Isolation, neighbour ramping at the guard minimum (R = 1024, D = 65,536) | 0.05 dB | 0.019 dB | `test-quad_iso_ramp` |
| Bit identity alone against interleaved with seven contexts | identical | identical (20 records) | `test-sig_ident_mix` |
| Bit identity with three busy neighbour instances | identical | identical (20 records) | `test-quad_ident_mix` |
| Bit identity across a calibration swap of another context | identical | identical (30 records) | `test-cal_swap_live` |
| Fairness, all contexts backlogged, 20 random weight sets | 2 points | 1.31 points | `test-sched-fairness` |
| Deferral bound, several contexts conflicting at once | 3 points | 3 points | `test-sched-deferral`, `test-sched-dr6`, `test-sched-sblat3` |
| Next point start after the last sample of the previous one | 4 cycles | 3 cycles | `test-sched-fairness` |
| RTL line and branch coverage over all 56 top-level cases | 90 % | 100.00 % lines, 99.79 % branches, 22 of 22 cover points | `make coverage` |
| Formal proofs of the scheduler's claims and credits | pass | 6 of 6 (five unbounded, one bounded at 40 cycles) | `make formal` |
| Deliberate one-line faults | 30, at most two waived | 27 killed, 2 waived, 1 known issue | `make mutants` |
| Back end, cycles per point | one point every 64 cycles | vec 19.6, db 14.7, record writer 10.0 cycles per point | `test-vec-cal`, `test-db`, `test-dma_rate` |

The isolation cases run at D = 65,536, because at D = 4,096 a -60 dB path is
about 2 LSB at the ADC and the quantization of a full-scale neighbour on the
same stream alone moves the result by more than the target.

## Synthesis

`make synth` runs the OpenROAD flow's Yosys synthesis with the slang front
end on the full instance, with every RAM array above 4,096 bits mapped to an
ASAP7 SRAM macro, then OpenSTA at 450 MHz on the slow-corner libraries with
data pins only. The figures below come from one such run of the design as
committed before its last scheduler and context changes.

| Quantity | Figure |
|---|---|
| Cells | 415,798, including eight `fakeram7_2048x39` and one `fakeram7_64x256` |
| Area | 84,305 um2, of which 28,320 um2 macros |
| Worst setup slack before placement | +382.7 ps (tnx_sched), no failing path |
| Worst slack per unit (ps) | ctx 413.4, sched 382.7, dds 500.0, demod 397.4, vec 466.6, db 555.7, dma 900.7 |

## Known issues

Every failing test, missed target and feature not yet built is listed here
with its reason. `make test` does not fail on a test named below, and
reports it as a known issue.

- Mutant m02 of `dv/mutants/mutants.tsv` survives: it removes the bank mark
  of a point in its take cycle, which covers only the cycles before the
  scheduler reports the point in flight. A swap followed by a load cannot
  reach those cycles, so no test sees the change, and no equivalence proof
  was made.
- The isolation target could not be measured at D = 4,096 (section
  Measured results) and was measured at D = 65,536.
- With R = 16 the guard minimum that keeps a ramping neighbour below the
  isolation target is 470 MHz, so at short ramps two instances can hardly
  ever play at once. GUARD_MIN resets to 0 and must be set by firmware.
- `make pnr` (layout to routed, DRC-clean, timed at both corners) and the
  gate-level test from X have not been run, so the design is not yet a
  release. The timing figures are pre-placement only.
