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
| `make mutant-proofs` | Runs the eqy proofs of the mutants marked equivalent. Not part of CI. |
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
| Drift tracking | 0.5% slice gain step below 0.01% within 200 views | see the known issues | `make test` (`test_tracker.py`) |
| Clock, SE | 480 MHz at the slow corner | worst setup slack +327 ps before placement | `make synth` |

`make synth` on SE at 512 converters gives 149,035 standard cells (22,231 sequential)
and 147 macros (128 fakeram7_2048x39, 12 fakeram7_256x256, 7 fakeregfile_128x64), with
20,268 um^2 of standard cells and 489,283 um^2 in all.

## Known issues

- Layout (`make pnr`), coverage and formal targets do not exist yet.
- Hold timing is not reported, because the fast-corner libraries of the platform do not
  load together with the slow ones in the timing script.
- The capture, tracker and bad-channel tests run at reduced size only, apart from the
  full-size throughput runs.
