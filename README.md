# Vihren-CAL

Vihren-CAL is a background calibration engine for the data acquisition system of a CT
scanner. It corrects 32,768 detector channels, digitized by 512 time-interleaved
integrating converters, at one 20-bit sample per clock at 480 MHz. Every sample gets its
channel and slice offsets subtracted and is multiplied by its slice and channel gains,
then rounded and saturated to a signed 24-bit value. Bad channels are replaced by
interpolation along their detector row. The block builds its own tables from dark and
flat frames and tracks slice drift between calibrations, without stopping the stream.

It ships in two builds from one RTL: SE (`vhc_se`, one table set) and DE (`vhc_de`, two
sets selected per view by the kV tag, for fast kV switching).

```
 AXIS in ─> vhc_ingest ─> input FIFO ─> vhc_correct ─> vhc_badchan ─> vhc_egress ─> AXIS out
 (32b)      framing, CRC,  (256)         table read,    row buffer,    output FIFO    (32b)
            checks, stuck                subtract,      interpolation  (512)
            history                      two multiplies
                                              │ taps
                    ┌─────────────────────────┼──────────────────────┐
             vhc_dark_capture          vhc_flat_capture          vhc_tracker
                    └── vhc_accum ──── vhc_recip ─┘                  │
                              │                                      │
 AXI4 (64b) ───────────> vhc_table_mgr: dark, flat and slice banks, swaps, ownership
 APB4 ─────────────────> vhc_ctrl: registers, counters, interrupt
```

## Documents

- `doc/interface.rst`: the specification of everything seen at the ports and
  registers, complete enough to verify from.
- `doc/architecture.rst`: how the block is built.
- `doc/design_review.rst`: the faults found in the plan and the tests that cover them.
- `include/vhc_regs.h`: the register header for software.

## Features

- AXI4-Stream input with view framing by TUSER and TLAST, CRC-32 check, view-number gap
  detection evaluated only on views with a good CRC, short, long and unterminated views,
  orphan beats, slice-tag check, saturation flag and a per-channel stuck-code history.
- Correction at one sample per clock, with identity values for tables that are not
  valid, and every multiply split over two pipeline stages.
- Double-buffered dark, flat and slice tables with swaps taken at view boundaries,
  shadow ownership, capture locks and write protection, loaded and read back over a
  64-bit AXI4 slave.
- Dark capture in mean mode (outlier rejection against the prior, leakage frame
  discard, reject counts) and minimum mode, and flat capture with a pipelined
  Newton-Raphson reciprocal, gain clamp and bad-channel classification.
- Background LMS tracker of slice offsets and gains from the shielded and
  charge-injection channels, with per-converter freeze and an enable mask.
- Bad-channel interpolation along the row from a one-row buffer, without a search loop.
- APB4 registers, 32 saturating event counters with interrupt status and one level
  interrupt.

## Build and test

The tools come with the machine image: Verilator 5.052, slang, Yosys with `read_slang`,
eqy, Verible, Python 3.11, and the OpenROAD flow for ASAP7 in `$FLOW_HOME`. `.ci/run`
installs the pinned Python packages (cocotb 2.1.0, pytest, pytest-xdist, NumPy) into
`build/venv` and runs the test command:

```
make lint test elab mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, with and without the bound checkers, and slang on the macro mapping. Waivers are in `scripts/verilator.vlt` with their reasons. |
| `make test` | Every cocotb test under `dv/` on Verilator with assertions on, in parallel with pytest-xdist. Top-level tests run at 4 converters, the throughput tests at 512. |
| `make elab` | Yosys reads both builds at 4 and 512 converters and fails on any latch, combinational loop, undriven or multiply driven net. |
| `make mutants` | Applies each planted fault of `dv/mutants.tsv` to a copy of `rtl/` and runs the test named in its row, for the units listed in `dv/mutants_enabled.txt`. These are deliberate test bugs, never switches in the design. |
| `make mutant-proofs` | Runs the eqy proofs of the mutants marked equivalent (M001 and M012, both proved, about an hour together on this machine). Not part of CI. |
| `make synth` | The OpenROAD flow synthesizes both builds at 512 converters with the table memories as ASAP7 fakeram macros, then times the netlist at the slow corner. Not part of CI. |

The RTL file lists are `rtl/vhc_se.f` and `rtl/vhc_de.f`, and `rtl/chk.f` lists the
checker modules and their bind files. `NUM_CONV` sets the number of converters (512 in
the product, any even number down to 2 for tests and reduced-size layout).

## Measured results

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Correction accuracy | within 1 LSB of a float64 model | worst 0.51 LSB, none beyond 1 LSB | `make test` (`test_stream.py`, tables) |
| Throughput | full rate with 10% random output stalls, input ready never low, no view lost | 0.80 beats per cycle in, input ready high in every cycle, every view out, SE and DE at 512 converters | `make test` (`test_stream.py`, throughput) |
| Reciprocal accuracy | relative error below 2^-22 | worst 2^-23.68 over 138,448 operands | `make test` (`dv/units/recip`) |
| Spike rejection | 0.25 LSB rms | 0.021 (full-scale spikes), 0.023 (sub-saturation), 0.023 (prior 30 LSB off) LSB rms | `make test` (`test_capture.py`) |
| Drift tracking | 0.5% slice gain step below 0.01% within 200 views | with `TRK_INTERVAL` 1: 0.0011% (SE) and 0.0017% (DE) worst slice after 200 views, 0.0017% with a stuck reference and outliers. With `TRK_INTERVAL` 3: 0.051%, missed (see known issues) | `make test` (`test_tracker.py`) |
| Clock | 480 MHz at the slow corner | worst setup slack +378 ps (SE) and +451 ps (DE) before placement, data pins only | `make synth` |

`make synth` at 512 converters gives the figures below. The table memories are macros,
so they take nearly all of the area.

| Build | Standard cells (sequential) | Macros | Cell area | Total area |
|---|---|---|---|---|
| SE | 148,792 (22,201) | 147: 128 fakeram7_2048x39, 12 fakeram7_256x256, 7 fakeregfile_128x64 | 20,231 um^2 | 489,246 um^2 |
| DE | 179,120 (27,413) | 215: 192 fakeram7_2048x39, 16 fakeram7_256x256, 7 fakeregfile_128x64 | 24,339 um^2 | 721,293 um^2 |

The first run missed the clock by 195 ps in the stuck-code history, where the compare
drove the write data of all 32 history macros. The history write is now registered one
stage later.

## Known issues

- The drift target is missed with `TRK_INTERVAL` 3. Each slice then gets about 8
  injection updates in 200 views, and a step of 2^-2 leaves 0.051% of a 0.5% gain step
  against the 0.01% target (`test_drift_interval_3_se` and `_de`, which stay in the
  suite as expected failures). The target is met with `TRK_INTERVAL` 1.
- The drift target holds only with injection noise below about 20 LSB rms. The tests use
  4 LSB, and realistic shot noise would leave about 0.07% even with `TRK_INTERVAL` 1.
- Six planted faults cannot be caught by any test, because no port shows their effect.
  M013 (a reciprocal stage register loading while its stage is empty) and M020 (a table
  manager value that only a refused capture could read) are waived with their reasons.
  M001, M012 and M025 (a reset value of the flat engine's accumulator request, hidden by
  the capture's mode select) are marked equivalent, with eqy proofs run by
  `make mutant-proofs`. M026 (a flat sample sent again while the datapath tap is idle,
  which repeats an identical accumulator write) has neither a proof nor a waiver, so the
  flat capture's share of the mutants does not run in CI. Its proof would have to follow
  the repeated write through the accumulator memories, which eqy's partitioned induction
  does not do.
- `bash .ci/run` took about 20 minutes on 8 cores, above the ten-minute aim. Most of it
  is the mutant runs, each with its own Verilator build.
- Layout (`make pnr`), coverage and formal targets do not exist yet, so the netlist
  has had no gate-level test and no hold check.
- The timing figures are from synthesis before placement, with the reset network
  excluded because it is unbuffered until placement.
- The capture, tracker and bad-channel tests run at reduced size, apart from the
  full-size throughput runs. The flat sum's saturation at 2^31 and the capture's
  cycle-exact arm boundary are not tested.
- If tracking is switched off during a walk, the slice shadow can keep a complete bit
  from before while only part of it is updated, and a later software swap would make
  that mix valid. Mark or upload the slice table before swapping it in by software.
- In DE, the slice bit of the `COMPLETE` readback shows set 0 only.
- Slice writes over AXI take about four cycles per beat because each is a
  read-modify-write, and AXI reads of an active bank can wait for the whole of a view
  streaming at full rate.
