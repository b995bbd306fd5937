# Vihren-CAL

Vihren-CAL is a background calibration engine for the data acquisition system of a CT
scanner. It corrects 32,768 detector channels, digitized by 512 time-interleaved
integrating converters, at one 20-bit sample per clock at 480 MHz. Every sample gets its
channel and slice offsets subtracted and is multiplied by its slice and channel gains,
then rounded and saturated to a signed 24-bit value. Bad channels are replaced by
interpolation along their detector row. The block builds its own tables from dark and
flat frames and tracks slice drift between calibrations, without stopping the stream.

Version 1.0 release candidate. It is not released as 1.0 because `make pnr` has not
passed (see known issues). Every feature below is built and tested, and no data
corruption or hang is known.

It ships in two builds from one RTL: SE (`vhc_se`, one table set) and DE (`vhc_de`, two
sets selected per view by the kV tag, for fast kV switching). Its first companion block,
the projection compressor (`vhc_pc_top`), compresses the engine's output without loss for
the slip-ring link. The second, the photon-counting correction engine (`vhc_pcd_top`),
corrects a photon-counting detector's threshold counts for pile-up and charge sharing.
Each companion block is usable alone and is described in its own section below.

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
- `doc/signoff.rst`: what each check of the release flow gave, and what was not run.
- `include/vhc_regs.h`: the register header for software.
- `doc/pc_interface.rst`, `doc/pc_architecture.rst` and `include/vhc_pc_regs.h`: the
  same for the projection compressor (below).
- `doc/pcd_interface.rst`, `doc/pcd_architecture.rst` and `include/vhc_pcd_regs.h`: the
  same for the photon-counting correction engine (below).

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
SymbiYosys with yices and bitwuzla, eqy, Verible, Icarus Verilog 13, Python 3.11, and the
OpenROAD flow for ASAP7 in `$FLOW_HOME`. `.ci/run` installs the pinned Python packages
(cocotb 2.1.0, pytest, pytest-xdist, NumPy) into `build/venv` and runs the test command:

```
make lint test elab coverage mutants formal
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, on the compressor and on the photon-counting engine (at its default and smallest sizes), with and without the bound checkers, and slang on the macro mapping. Waivers are in `scripts/verilator.vlt` with their reasons. |
| `make test` | Every cocotb test under `dv/` on Verilator with assertions and coverage counting on, in parallel with pytest-xdist. The engine's top-level tests run at 4 converters, and the throughput, read-wait and mask tests at 512. The compressor's tests (`test_pc_*.py`, `dv/units/pc_*`) run at its default `MAX_ROW_LEN` of 256, and at 4,095 and 128 where a test needs it. The photon-counting engine's tests (`test_pcd_*.py`, `dv/units/pcd_*`) run at `MAX_ROW_LEN` 16 and `MAX_PIXELS` 256, and the throughput, latency and short-view tests at the default 512 and 16,384. Set `VHC_COVERAGE=0` for faster local runs. |
| `make elab` | Yosys reads both builds at 4 and 512 converters, the compressor with `MAX_ROW_LEN` 256 and 4,095, and the photon-counting engine at 512/16,384 and 16/256, and fails on any latch, combinational loop, undriven or multiply driven net. |
| `make coverage` | Merges the line, branch and cover-point counts of the last `make test` (running it first when its data is missing or older than the RTL), reports them per file, in total and per block, and fails when the engine, the compressor or the photon-counting engine is below 90% of its lines or branches, or on any unhit cover point. The bound checkers and the RAM simulation models are not counted. Exclusions are in `dv/coverage_exclusions.txt`, each with its reason. |
| `make mutants` | Applies each planted fault of `dv/mutants.tsv` to a copy of `rtl/` and runs the test named in its row, for the units listed in `dv/mutants_enabled.txt`. These are deliberate test bugs, never switches in the design. Only a failing test or the testbench's cycle watchdog counts as a kill. |
| `make formal` | Runs every SymbiYosys proof under `dv/formal/` and fails on any proof that is not proved. |
| `make mutant-proofs` | Runs the eqy proofs of the mutants marked equivalent (M001, M012, M025 and M059). Not part of CI. |
| `make synth` | The OpenROAD flow synthesizes every block at full size, one after the other: both engine builds at 512 converters with the table memories as ASAP7 fakeram macros, the compressor, and the photon-counting engine at its default sizes. It then times each netlist, setup at the slow corner (WC) and hold at the fast corner (BC), and fails on negative setup slack. `BUILDS` selects fewer (`se de pc pcd` by default). Not part of CI. |
| `make pnr` | Lays out every block in the order of `BUILDS`, from `syn/config.mk`, `syn/block.mk` and `syn/constraints.sdc`. It hardens every unit of both engine builds at 16 converters as a block of the flow's hierarchical mode and then lays out `vhc_se` and `vhc_de` with the units as macros. It lays out the compressor whole, in one flat run. It hardens seven units of the photon-counting engine and the matrix's row module at `MAX_ROW_LEN` 64 and `MAX_PIXELS` 512 in the same way and then lays out `vhc_pcd_top` with them as macros, the row block four times. `syn/pnr_report.py` reads the flow's reports of each design and also times, with the timer's preset and clear arcs on, the paths from `rst_n` through the asynchronous clears to the outputs within one cycle at WC and BC, which bounds the reset guarantee of the interface specification. A design fails on any router DRC violation or unrouted net, on negative setup, hold or reset path slack at WC or BC, or when a figure is missing, and `make pnr` fails when any design fails. Not part of CI. |
| `make gl` | Simulates the gate-level netlists in Icarus with the ASAP7 cell models and the models of the fakeram macros in `dv/gl/`: every control output known from the first edge in reset when started from X, and one stream test, with tables for the engine and with every packet word checked against the model for the compressor (`BUILDS=pc`, whose flat netlist is the only one). Not part of CI. |

On a clean clone `bash .ci/run` passed in 62 minutes (3,722 s) on 2 of the 8 cores of
the development machine (`taskset`), while the other cores ran simulations: 32 minutes of
tests and 21 of mutant runs. The sign-off page gives the run in detail.

The whole block is about 130,000 standard cells even at 16 converters, because most of
its logic does not scale with the number of converters, and one flat run of that size
does not route in reasonable time and memory here. `make pnr` therefore hardens each unit
as a block: the flow lays the unit out and writes its abstract (a LEF view) and timing
models at WC and BC, which include the unit's own clock tree. The top level (`vhc_se` or
`vhc_de`) is then laid out with the units as macros, so every path between units is
timed through their models. The units share `syn/block.mk`, which sets only what differs
per unit, and every design uses the same SDC. DE hardens the units that change with the
set count and takes `vhc_badchan` and `vhc_egress` from SE. At 16 converters every table
memory is still a fakeram macro. `make gl` simulates the top level's routed netlist with
the units' final netlists in place of the blocks.

Four settings of the flow serve every design. After placement the clock pin is moved to
the free track on the die edge nearest the centre of the clock sinks (`syn/clock_pin.tcl`).
The pin placer had put it in a corner of `vhc_table_mgr`, where the wire to the tree root
added about 200 ps of insertion delay. The flow's hold repair (`syn/hold_repair.tcl`) may
use the platform's hold buffer cells, which its don't-use list otherwise excludes. It
repairs the output ports 40 ps beyond the flow's 40 ps hold margin, because the extracted
clock tree of a final layout comes out up to 51 ps faster than the estimate of the last
repair. It also times the paths through the preset and clear arcs, so that setup repair
sizes the reset tree for the reset paths that the layout report checks, and hold repair
keeps its chains within them. The output delays of the constraints are restored after
each repair, so every report and SDC of a stage keeps them. `syn/block.mk` sets what
differs per unit: 40% utilization for `vhc_table_mgr`, whose global routing beside its
slice memories had not finished after 45 minutes at 50%, 20% for `vhc_ctrl`, whose hold
buffers overflowed global routing at 35%, and a chain of buffers at the clock pin of
`vhc_ctrl` that brings its clock tree to about 200 ps at BC (`syn/clock_delay.tcl`). Its
tree is otherwise about 110 ps deep, so every one of its 433 outputs needs a hold chain
against the 240 ps insertion delay that the constraints give a neighbour.

The RTL file lists are `rtl/vhc_se.f` and `rtl/vhc_de.f`, and `rtl/chk.f` lists the
checker modules and their bind files. `NUM_CONV` sets the number of converters (512 in
the product, any even number down to 2 for tests and reduced-size layout).

## Measured results

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Correction accuracy | within 1 LSB of a float64 model | worst 0.51 LSB from the real-valued result, SE and DE at 4 converters, none beyond 1 LSB | `make test` (`test_stream.py`, tables, and the end-of-test check of every top-level test) |
| Throughput | full rate with 10% random output stalls, input ready never low, no view lost | 0.80 beats per cycle in, input ready high in every cycle, every view out, SE and DE at 512 converters | `make test` (`test_stream.py`, throughput) |
| Reciprocal accuracy | relative error below 2^-22 | worst 2^-23.68 over 138,448 operands | `make test` (`dv/units/recip`) |
| Spike rejection | 0.25 LSB rms | 0.021 (full-scale spikes), 0.023 (sub-saturation), 0.023 (prior 30 LSB off) LSB rms | `make test` (`test_capture.py`) |
| Drift tracking | 0.5% slice gain step below 0.01% within 200 views | worst slice after 200 views with 4 LSB rms injection noise. With `TRK_INTERVAL` 1: 0.0011% (SE) and 0.0017% (DE) at 2 converters, 0.0017% with a stuck reference and outliers at 4 converters. With `TRK_INTERVAL` 3, missed: 0.0512% (SE) and 0.0515% (DE) at 2 converters, 0.0527% (SE) and 0.0526% (DE) at 512 converters (see known issues) | `make test` (`test_tracker.py`: `test_drift_interval_1_*`, `test_drift_stuck_and_outliers_*`, `test_drift_interval_3_*`). The 512-converter figures come from one run per build of the same case outside the suite |
| AXI read wait of an active bank | within the bounds of the specification (1,047 cycles with the output always ready, 2,498 under any output stalls) | worst 1,031 cycles with the output ready, 2,364 (SE) and 2,343 (DE) with a full queue meeting a full-rate burst, at 512 converters | `make test` (`test_corner_cases.py`) |
| Coverage | 90% of lines and branches, every cover point hit | 100% of 2,229 lines and 985 branches after 11 exclusions, all 39 cover points hit | `make coverage` |
| Mutants | 30 one-line faults, at most two waived | 25 killed by their tests, 3 proved equivalent (M001, M012, M025), 2 waived (M013, M020) | `make mutants`, `make mutant-proofs` |
| Formal | ordering, ownership, nothing lost or duplicated, progress | 11 proofs, every one unbounded (k-induction): stream FIFOs, output credits and datapath order, row buffer, event counters, RAM read-back, write protection of active banks, shadow ownership, swap timing and refusal, AXI read progress, flat gain clamp and rounding | `make formal` |
| Clock, full size | 480 MHz at the slow corner | worst setup slack +261.1 ps (SE) and +216.0 ps (DE), before placement, data pins only, with the current constraints | `make synth` |
| Clock, layout | 480 MHz, no negative setup or hold slack at WC and BC, every net routed, no DRC violation | not met: most designs have not been laid out with the current files. With the current files `vhc_ingest`, `vhc_ctrl` and `vhc_egress` pass (SE, 16 converters), and `vhc_correct` passed with the earlier repair, which did not time the reset paths. The top levels and DE were not laid out with the current files (table below and known issues) | `make pnr` |
| Reset assertion | outputs low from the second rising edge of `clk` at which `rst_n` is low (interface specification, Reset), so the path from `rst_n` through the clears to the outputs fits one cycle | met where it was timed with the current files: `vhc_ingest` +51.1 ps (WC) and +657.2 ps (BC), `vhc_ctrl` +31.3 and +616.9 ps, `vhc_egress` +46.9 and +652.2 ps (SE, 16 converters), and `vhc_correct` +242.8 and +725.7 ps with the earlier repair. Missed with the earlier repair by `vhc_ingest` (-496.4 ps at WC) and `vhc_ctrl` (-88.9 ps). Not timed for the other units and the top levels, which have no layout with the current files | `make pnr` |
| Gate level | netlist passes the stream test with tables, control outputs known after reset from X | not run on the hardened layout, whose top level has not been laid out. The last run, on netlists synthesized at 16 converters before the units were hardened (SE from the eight unit netlists, DE whole, and SE again with an earlier routed `vhc_ingest`), passed: all 15 control outputs known from the first edge in reset, 2 views of 1,024 samples identical to the model, worst 0.51 LSB from float64 | `make gl` |

`make synth` at 512 converters gave the figures below with the current constraints. The
table memories are macros, so they take nearly all of the area. Hold at the fast corner before placement is timed
with an ideal clock and without hold repair, which the layout flow does after the clock
tree is built.

| Build | Standard cells (sequential) | Macros | Cell area | Total area | Setup at WC | Hold at BC |
|---|---|---|---|---|---|---|
| SE | 151,681 (22,199) | 147: 128 fakeram7_2048x39, 12 fakeram7_256x256, 7 fakeregfile_128x64 | 19,174 um^2 | 488,190 um^2 | +261.1 ps | -274.2 ps on 177 endpoints |
| DE | 181,237 (27,418) | 215: 192 fakeram7_2048x39, 16 fakeram7_256x256, 7 fakeregfile_128x64 | 22,866 um^2 | 719,820 um^2 | +216.0 ps | -274.2 ps on 172 endpoints |

`make pnr` of SE at 16 converters gave the figures below, read by `syn/pnr_report.py` from
the final layout and timed on extracted parasitics. Hold buffers are the cells that hold
repair inserted, with their share of the unit's cells. Reset is the worst slack of the
paths from `rst_n` through the clears to the outputs within one cycle. The rows marked
"earlier repair" come from the current files except that the flow's timing repair did
not yet time those reset paths, and they were not run again. Designs not in the table
have not been laid out with the current files (known issues). The sign-off page keeps
the figures of earlier files.

| Design | Files | Standard cells without tap cells (sequential) | Hold buffers | Macros | Die area | DRC | Unrouted nets | Setup WC / BC | Hold WC / BC | Reset WC / BC | Result | Measured by |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `vhc_ingest` | current | 7,705 (971) | 2,025 (26.3%) | 6 | 43,144 um^2 | 0 | 0 of 7,883 | +591.9 / +1,093.1 ps | +78.6 / +21.8 ps | +51.1 / +657.2 ps | pass | `make pnr` |
| `vhc_ctrl` | current | 13,718 (1,607) | 1,594 (11.6%) | 0 | 7,468 um^2 | 0 | 0 of 13,788 | +643.6 / +1,149.3 ps | +42.5 / +38.1 ps | +31.3 / +616.9 ps | pass | `make pnr` |
| `vhc_egress` | current | 2,658 (363) | 279 (10.5%) | 4 | 4,170 um^2 | 0 | 0 of 2,818 | +186.8 / +966.9 ps | +96.7 / +38.6 ps | +46.9 / +652.2 ps | pass | `make pnr` |
| `vhc_correct` | earlier repair | 22,988 (2,449) | 3,321 (14.4%) | 0 | 7,418 um^2 | 0 | 0 of 23,355 | +551.3 / +1,122.6 ps | +90.1 / +31.6 ps | +242.8 / +725.7 ps | pass | `make pnr` |
| `vhc_ctrl` | earlier repair | 13,709 (1,607) | 1,584 (11.6%) | 0 | 7,468 um^2 | 0 | 0 of 13,779 | +646.9 / +1,150.6 ps | +43.6 / +38.1 ps | -88.9 / +564.0 ps | fails the reset paths at WC | `make pnr` |
| `vhc_ingest` | earlier repair | 7,551 (971) | 1,884 (25.0%) | 6 | 43,144 um^2 | 0 | 0 of 7,729 | +190.0 / +920.3 ps | +80.4 / +19.4 ps | -496.4 / +430.3 ps | fails the reset paths at WC | `make pnr` |
| `vhc_table_mgr` | earlier repair | | 2,228 at CTS, 363 after global routing | 8 | | | | | | | stopped in detailed routing at 30%, killed at 13.3 GB when the machine ran out of memory beside other layouts | `make pnr` |

## Known issues

- `make pnr` does not pass, because most designs have not been laid out with the current
  files. Of the engine's units, `vhc_ingest`, `vhc_ctrl` and `vhc_egress` pass with the current files (table above).
  `vhc_correct` passed with the earlier repair and was not run again. `vhc_capture` is
  the largest unit (about 44,600 cells with its hold buffers): with earlier files its
  detailed routing reached 18.9 GB and was killed when the machine ran out of memory,
  and its run with the earlier repair, like that of `vhc_tracker`, was stopped in detailed
  routing to free memory for other layouts. Both need the machine to themselves.
  `vhc_table_mgr` now gets through clock tree synthesis and global routing (table above),
  but its detailed routing has not finished. `vhc_badchan` passed with the files before the clock pin and the hold repair changed (sign-off page) and has not been laid out with the current ones. The SE and DE top levels,
  every DE unit and `make gl` on routed engine netlists have not run with the current
  files. One DE run of `vhc_ctrl`, with the output hold repair but without the clock
  delay and the hold buffer cells, routed cleanly and met setup and hold, but missed its
  reset paths by 309.4 ps at WC with 7,558 hold buffers (38.3% of its cells). Each unit
  can continue where it stopped with `VHC_PNR_RESUME=1 syn/run_pnr.sh se UNIT`.
- The reset paths decide most layouts. The constraints give every neighbour a 240 ps
  clock insertion delay at every corner, so a unit whose own tree is shallower at BC
  carries hold buffers on its outputs. Those chains take about 2.25 times longer at WC,
  where the path from `rst_n` through the reset tree, a clear and the chain must fit one
  cycle after the 20% budgets of both ports. Before the flow's repair timed these paths,
  `vhc_ingest` missed them by 496.4 ps at WC, the compressor by 275.3 ps and `vhc_ctrl`
  by 88.9 ps with its clock delay. With the clear arcs on in the repair, the resizer
  also sizes the reset tree, and `vhc_ingest` passes with +51.1 ps.
- One port insertion delay (240 ps) does not fit every unit. With the clock pin next to
  the sinks, the clock sinks see at BC 99.1 to 125.1 ps in `vhc_correct`, 192.1 to
  586.4 ps in `vhc_ingest` (whose macros are far apart) and 192.9 to 226.5 ps in
  `vhc_ctrl` with its clock delay. Only `vhc_ctrl` has its tree delayed, because the
  other shallow units so far meet their reset paths without it.
- The output ports are repaired 80 ps beyond the constraints, the flow's 40 ps margin and
  40 ps more in `syn/hold_repair.tcl`, because the extracted clock tree of a final layout
  came out up to 51 ps faster than the estimate of the last repair, and only outputs lose
  by that. It costs hold buffers on every output and lengthens the reset paths through
  them.
- A top level built from hardened units times its reset paths from reset timing models
  that each unit's report writes. This OpenSTA writes about the WC delays into a unit's BC
  model (`vhc_egress`: 786.7 ps from `clk` to `m_axis_tvalid` in the BC model against
  787.7 ps at WC, although its BC clock tree is about 60 ps faster), which makes the top
  level's reset figure at BC pessimistic and may make its ordinary hold check at BC
  optimistic. No top level has been laid out, so neither has been seen in a run.
- The fast-corner (BC) cell libraries of the flow are of mixed releases, and the timer
  warns that some arcs of the fast XOR cells have no match in the slow library. The hold
  figures at BC rest on those libraries as they are.
- The drift target is missed with `TRK_INTERVAL` 3. Each slice then gets about 8
  injection updates in 200 views, and a step of 2^-2 leaves up to 0.052% of a 0.5% gain
  step against the 0.01% target, at 2 converters with 4 LSB rms injection noise.
  `test_drift_interval_3_se` and `_de` assert that figure and fail on any other check
  as usual. At 512 converters with the same noise it is 0.053%, from one run per build
  outside the suite. The target is met with `TRK_INTERVAL` 1.
- The drift target holds only with injection noise below about 20 LSB rms. The tests use
  4 LSB, and realistic shot noise would leave about 0.07% even with `TRK_INTERVAL` 1.
- Two planted faults are waived because no port shows their effect: M013 (a reciprocal
  stage register loading while its stage is empty) and M020 (a table manager value that
  only a refused capture could read). M001, M012 and M025 are proved equivalent by eqy
  (`make mutant-proofs`, outside CI).
- An AXI read of a shadow bank waits for every write of the bank's owner, so it can wait
  for the whole of a capture pass or a tracker walk. An AXI read of an active bank is
  bounded only while the input keeps to the link limit.
- Slice writes over AXI take about four cycles per beat, because each is a
  read-modify-write.
- The capture, tracker and bad-channel tests run at reduced size, apart from the
  full-size throughput, read-wait and mask runs.
- Line and branch counts include cycles before the first reset, when the state is
  random, so a few points may count as hit only there. The cover points count only
  after reset.
- The formal proofs of the tables run in DE at 2 converters, so SE is covered only
  through the same RTL. The FIFO proof covers the RAM-backed FIFO, not the flop-based one
  of the AXI read buffer. The egress proof replaces the bad-channel handler by a free
  delay whose two assumptions are proved separately. A view's trailer leaving within 161
  cycles of entering the input FIFO, with the output always ready, is a sum of proved
  bounds, not one proof.

## Projection compressor

The projection compressor (`vhc_pc_top`) is the first companion block. It takes the
calibration engine's output stream and compresses it without loss for the slip-ring
link, at one sample per clock at 480 MHz. Each sample is predicted from its neighbours
with the median edge predictor, and the residuals are Rice-coded in blocks of 16 with the
cheapest of 26 options per block. Every view becomes one packet with its own geometry
and CRC-32, so a packet decodes alone and a packet lost on the link costs one view. The
block is usable alone: it has its own file list (`rtl/vhc_pc.f`, checkers in
`rtl/chk_pc.f`), specification, registers and tests, and shares only the RAM wrapper,
the CRC step and the reset synchronizer with the engine.

Version 1.0 release candidate. It is not released as 1.0 because its layout misses
hold at the fast corner on some outputs (see its known issues). Every
feature below is built and tested, and no data corruption or hang is known.

```
 AXIS in ─> frame ─> predict ─> select ─> code ─> pack ─> egress ─> AXIS out
 (32b)      views,   row buffer, costs,    code-   bit     output     (64b)
            orphans, MED,        option,   words,  packer, FIFO
            credits  residual,   sample    side    CRC-32  (128 words
                     zigzag      ring      bits            + skid)
              ▲                                              │
              └───────────────── credit return ──────────────┘
 APB4 ─> vhc_pc_ctrl: registers, counters, interrupt
```

Documents: `doc/pc_interface.rst` (ports, packet format, bitstream with worked examples,
bounds, registers, events and meetings), `doc/pc_architecture.rst` (units, flow control,
sample ring, stage delays) and `include/vhc_pc_regs.h` (register header).

Features:
- AXI4-Stream input in the engine's output format (header, samples of a 24-bit value and
  an 8-bit side field, trailer) and a 64-bit AXI4-Stream output of packets, TUSER on a
  packet's first word and TLAST on its last.
- Framing with orphan beats dropped and counted, a header that closes an open view as
  unterminated, a 65,535-sample limit per view, and views taken whole or dropped whole
  by the enable bit, which is sampled only at a header. ROW_LEN (2 to `MAX_ROW_LEN`) and
  FORCE_RAW are also taken per view.
- Median edge prediction from a one-row buffer, modulo residual and zigzag map; Rice
  options k = 0 to 23 with a 40-bit escape, RAW, ZERO, SHORT last blocks and END with
  the view's status; side fields coded by change bits.
- Costs of every option computed in parallel as the samples pass, the cheapest chosen
  with a fixed tie rule, and a sample ring that holds each block until its option is
  known, so gaps in the input and late trailers never release a sample early.
- Output room reserved per input beat (one word, three for a trailer, 88 words in all),
  a two-word FIFO write port and a skid word, so a long output stall stops the input and
  loses nothing, and the words queued ahead of a trailer after a stall still leave within
  the latency bound.
- APB4 registers, 12 saturating event counters (width `COUNT_W`, 32 in the product) with
  interrupt status and one level interrupt.

`MAX_ROW_LEN` (default 256) sizes the row buffer. `make lint` and `make elab` check the
compressor with the engine builds, and `make synth BUILDS=pc` synthesizes it.

### Measured results

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Lossless | every input word back bit-exact from the model decoder | every packet of every test equal word for word to the model encoder and decoded back to its input words, side fields included, malformed views included | `make test` (`test_pc_*.py`) |
| Throughput | one input beat a cycle, views of 16 samples or more, output ready low in 10% of cycles at random, input ready always high | input ready high in every cycle over 40,440 beats of full-range white noise with random side fields and about 24,000 beats of phantom data (output ready low in 9.8% of cycles) | `make test` (`test_pc_stream.py`, throughput) |
| Long output stalls | input ready low, nothing lost | 101 packets through stalls, input ready low for 23,946 cycles, every word accounted for | `make test` (`test_pc_stream.py`) |
| Latency | final word within 100 cycles of the trailer's handshake, output ready | worst 38, mean 35 cycles over 280 views; worst 78 cycles over 107 views whose trailer was taken just after a stall of 3,000 cycles, with every reservation held | `make test` (`test_pc_stream.py`, latency and latency after a stall) |
| Block bound | no block over 534 bits | worst full block 534 bits, short block 510, sample 64 bits (model, constructed cases); worst-case data 33.35 bits a sample (white noise, random side fields) | `make test` (`dv/model/test_pc_model_selfcheck.py`, `test_pc_stream.py`) |
| Coverage | 90% of lines and branches, every cover point hit | 99.7% of 728 lines and 335 branches with no exclusion, all 161 cover points hit: the 64 of the cover modules (every reachable option, an escape in every place of a block, every short length, closings, orphans, disabled views, a full output) and 97 of the unit checkers (each counter and status bit cleared in its event's cycle, the largest residual, every credit held, among others). Two checker covers are unreachable and listed with their reasons | `make coverage` |
| Mutants | 30 one-line faults, at most two waived | 28 killed by their tests, 1 proved equivalent (M059), 1 waived (M036, a reset value that no item reads) | `make mutants`, `make mutant-proofs` |
| Formal | FIFO and skid never overflow, packer order, cheapest option, ring order | 5 proof files. Unbounded (k-induction): the output FIFO, skid and credits never overflow and words leave in order, with the real frame unit holding the credits; the packer emits every stream bit once, in order, with zero padding; the chosen option is the cheapest with the tie rule, ZERO and FORCE_RAW. Unbounded by induction (a base case from reset and a separate step, which ABC decides): the sample ring holds at most 20 entries, at most seven blocks are open so the option queue never overflows, and samples leave in order after their block's option | `make formal` |
| Clock, full size | 480 MHz at the slow corner | worst setup slack +931.7 ps before placement, data pins only, with the current constraints and cell list; 35,278 standard cells (5,608 sequential) and 4 macros (2 fakeregfile_64x64, 2 fakeregfile_128x64), 5,502.9 um^2. Hold at BC is -271.5 ps on 104 endpoints with the ideal clock and the port minimum delays, before the layout's hold repair | `make synth BUILDS=pc` |
| Clock, layout | 480 MHz, no negative slack at WC and BC, every net routed, no DRC violation | not met, by 5.4 ps of hold at BC. Laid out whole with the current files: 38,978 standard cells without tap cells (5,608 sequential), 3,920 hold buffers (10.1%), 4 macros, 16,228 um^2 die, every one of 38,968 nets routed, no DRC violation, setup +684.0 ps at WC and +1,161.5 ps at BC, hold +6.5 ps at WC and -5.4 ps at BC (total -23.7 ps), reset paths +43.2 ps at WC and +560.2 ps at BC to all 39 outputs. With the earlier repair, which did not time the reset paths, it met setup and hold but missed the reset paths by 275.3 ps at WC | `make pnr BUILDS=pc` |
| Gate level | reset from X and one stream test on the routed netlist | not run on the current layout. Passed on the routed netlist of the earlier layout (earlier RTL and constraints): all 7 control outputs known and 0 from the first edge in reset from X, 2 views of 330 and 300 samples with input gaps and output stalls, 137 words identical to the model's encoder | `make gl BUILDS=pc` |

Compression, as packet bits over input bits (headers and trailers included), for one
view per class with `ROW_LEN` 128. There is no ratio target, and no data class is tuned
to a ratio.

| Data class | Ratio | Payload bits a sample |
|---|---|---|
| phantom projection with Poisson noise | 0.372 | 11.8 |
| flat (air) view | 0.417 | 13.3 |
| dark view | 0.148 | 4.6 |
| white noise over the full range | 1.044 | 33.35 |
| constant view | 0.013 | 0.32 |
| alternating extremes | 0.019 | 0.50 |
| random side fields | 0.656 | 20.9 |
| sparse side fields | 0.386 | 12.3 |
| escapes placed in blocks | 0.188 | 5.9 |

These come from `make test` (`test_pc_stream.py`, compression ratio), which writes them
to `pc_stream_results.json` in its run folder.

### Known issues

- The layout misses hold at BC by 5.4 ps (total -23.7 ps), so `make pnr BUILDS=pc` fails
  and the release line stays at release candidate. With the reset paths timed in the
  flow's repair, hold repair reported that it could not repair every hold check within
  its margin, because the reset paths to the outputs leave little room for hold chains
  at WC. Its clock sinks see 165.5 to 223.9 ps at BC, below the 240 ps insertion delay
  of the constraints, so a clock delay like that of the engine's register block may
  close both. A layout takes about two hours here, most of it in detailed routing.
- The gate-level stream test starts the 6,221 flops without reset from random values,
  because the netlist's block-cost accumulators hold their value through logic that
  Icarus resolves to X from an X start, although every 0 or 1 start gives the same
  result. The reset check starts every flop at X.
- The sample-ring proof's induction step is a one-cycle bounded check from a free state
  on ABC, because the flow's k-induction (smtbmc) did not decide it in 15 minutes. The
  Rice sums and the choice are free values in it, and the choice itself has its own proof.
- The output FIFO stays within its two write ports and one skid word only because a
  header always separates two trailers, which the frame unit guarantees. The egress
  checker asserts the packer's word patterns and this order.
- One branch of the output FIFO (banks full while the packer writes) cannot be reached,
  because at most 88 words are held against 128 bank entries. It is the only line and
  branch of the compressor that `make coverage` reports as not hit, and its two covers
  are listed as unreachable in the coverage report.
- Rice 23 is never the chosen option, because Rice 22 or RAW always costs no more (the
  specification shows why). Decoders accept it, and the option coverage leaves it out.
- The register block repeats the calibration engine's APB logic instead of sharing a
  module, so that the compressor depends on no unit of the engine.

## Photon-counting correction engine

The photon-counting correction engine (`vhc_pcd_top`) serves a photon-counting detector
whose pixels count photons above four energy thresholds. It corrects the four counts of
one pixel per clock at 480 MHz: each count is scaled by a pile-up factor read from a
per-threshold rate curve, invalid pixels are replaced from their row neighbours, and two
4x4 matrices applied to the pixel and to the sum of its four neighbours undo charge
sharing. Software computes every table from calibration scans and loads it through the
register port, and the block never divides. It is usable alone: it has its own file list
(`rtl/vhc_pcd.f`, checkers in `rtl/chk_pcd.f`), specification, registers and tests, and
shares only library modules (RAM wrappers, FIFO, two-stage multiplier, CRC step, reset
synchronizer, APB port and counter bank) with the other two blocks.

Version 1.0 release candidate. It is not released as 1.0 because its closure (mutants,
layout and the gate-level run) is not done. Every feature below is built and tested.

```
 AXIS in ─> ingest ─> pileup ─> repair ─> stencil ─> matrix ─> egress ─> AXIS out
 (64b)      framing,  rate u,   invalid   FIFO,      M C' -    FIFO      (128b)
            CRC-32,   curves,   pixels    pixel      K S,      (512)
            checks    C x k     from row  ring,      round,
              ▲                 neighbours sums      saturate    │
              └─ credit A (stencil FIFO) ──┘ ▲ └─ credit B ──────┘
 APB4 ─> vhc_pcd_ctrl: registers, counters, interrupt
         vhc_pcd_table: pixel table, curves, coefficients, two sets, swap at a header
```

Documents: `doc/pcd_interface.rst` (ports, beat formats, every arithmetic step, the
accuracy bound, flow control, table sets, registers, events and meetings),
`doc/pcd_architecture.rst` (units, items, stencil schedule, credits, storage) and
`include/vhc_pcd_regs.h` (register header).

Features:
- 64-bit AXI4-Stream input of views (header, pixels of four 16-bit counts in raster
  order, trailer with a CRC-32) and a 128-bit AXI4-Stream output with one beat per input
  beat: four signed 24-bit corrected counts with 4 fraction bits, the raw C0 and 16 flag
  bits per pixel, and header and trailer beats with the view's geometry, table set and
  status.
- Framing with CRC-32, view-number gaps on good-CRC views, short, long and unterminated
  views, orphans, and views taken whole or dropped whole by the enable bit at a header.
- Pile-up correction from a per-pixel dead time and four rate curves of 256 interpolated
  segments, with the rate index formed from C0 without a divider.
- Repair of bad, saturated, out-of-order and out-of-range pixels from their valid row
  neighbours, released by the next item so that gaps never release a pixel early and
  an idle link never holds one.
- Charge-sharing correction y = M C' - K S with missing neighbours substituted, 32
  multiplies each over two stages, one rounding and saturation.
- Two table sets, uploads and readback of the shadow set through the register port, and
  swaps taken at a header, refused while the shadow set is still in use.
- `ROW_LEN` from 2 to `MAX_ROW_LEN` and `NUM_ROWS` from 1, with `ROW_LEN` x `NUM_ROWS` up
  to `MAX_PIXELS`, taken per view. `MAX_ROW_LEN` (default 512) and `MAX_PIXELS` (default
  16,384) size the stencil's pixel ring and the pixel table.
- APB4 registers, 18 saturating event counters (width `COUNT_W`) with interrupt status
  and one level interrupt.

The block is about 233,000 standard cells at its default sizes, too large for one flat
layout here, so `make pnr BUILDS=pcd` lays it out as it does the calibration engine. Seven
of the eight units that `vhc_pcd_top` instantiates are hardened as blocks of the flow's
hierarchical mode, with their abstract and timing models at WC and BC. The matrix is about
131,000 standard cells after synthesis at every size, because its 32 multipliers do not
depend on `MAX_ROW_LEN` or `MAX_PIXELS`, so its row module `vhc_pcd_matrix_row` (31,701
cells after synthesis) is hardened instead and placed four times. `vhc_pcd_top` is then
laid out with these blocks as macros, and with its reset synchronizer and the matrix's
coefficient selection, operand registers and pipelines as standard cells. The blocks share
`syn/block.mk`, and every design uses `syn/constraints.sdc`. Each unit gets the sizes that
the top level passes it.

The layout runs at `MAX_ROW_LEN` 64 and `MAX_PIXELS` 512, which keeps every memory a
macro. Below 512 pixels each pixel bank of the table (256 words of 26 bits at 512 pixels)
falls under the RAM wrapper's 4,096-bit limit and becomes flops. After synthesis at these
sizes the stencil is 29,636 standard cells with 13 register-file macros and the table
holds 4 RAM macros, against 40,740 cells with 49 macros and 10 macros at the default
sizes. You can set other sizes with `VHC_PNR_MAX_ROW_LEN` and `VHC_PNR_MAX_PIXELS`, lay
out single units with `syn/run_pnr.sh pcd UNIT ...`, and let an interrupted design
continue with `VHC_PNR_RESUME=1`.

### Measured results

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Correction | bit-exact to the model, within 1 output LSB of float64 | every output beat of every test equal to the model; worst 0.538 LSB from float64 (random tables and coefficients, flux sweep past the out-of-range point, repairs); the specification's bound is 0.8125 LSB | `make test` (`test_pcd_stream.py`) |
| Throughput | output ready low in 10% of cycles at random, input at the link envelope's worst case, at `MAX_ROW_LEN`: input ready high in every cycle, every view out | input ready high in every cycle at 512/16,384: over 33,026 beats at the worst envelope (output ready low in 10.0% of cycles); with views shorter than a row during last-row drains (up to 230 empty, 160 one-pixel or 60 five-pixel views in one drain, and random sizes), with drains that start with beats in the input FIFO, and in three random view mixes of 7,076 to 8,629 views at `ROW_LEN` 512, 511, 201 and 200, with the output always ready or low in 10% of cycles; and when a row of owed beats is paid out after a full-rate run (at most 431 beats accepted and not yet out at the end of the pay-out, which the 512-entry output FIFO and the pipeline hold) | `make test` (`test_pcd_stream.py`: `throughput`, `throughput_tiny_views`, `short_row_*`, `drain_with_backlog`, `many_views_*`, `backlog_payout`; `test_pcd_view_mix.py`) |
| Long output stalls | nothing lost | 17 views through stalls, input ready low for 9,474 cycles, every beat accounted for | `make test` (`test_pcd_stream.py`, long stalls) |
| Latency | trailer beat within `ROW_LEN` + 64 cycles of the trailer's handshake, output ready | worst 550 cycles at `ROW_LEN` 512 (limit 576) over 20 views, worst 54 at `ROW_LEN` 16 (limit 80) over 35 views; can be missed when the header finds a backlog of earlier views' beats, which the specification adds to the bound with the largest `ROW_LEN` among those views and the view (known issues) | `make test` (`test_pcd_stream.py`, latency) |
| Coverage | 90% of lines and branches | 100% of 1,085 lines and 99.8% of 485 branches of the block's own files, no exclusion; the checkers' cover properties are not counted yet | `make coverage` |
| Formal | slot ownership, credits and FIFOs, every item once and in order, no table of a set in use touched by the port, repair release | 9 proof files: unbounded for the repair unit, the output FIFO, both credit loops, the stencil's frame queue and the table port's protection; the stencil's pixel ownership to depth 14, its ring limit to depth 16 and its order to depth 12, at the smallest rings (bounded, because each further step took minutes) | `make formal` |
| Clock, full size | 480 MHz at the slow corner | worst setup slack +228.2 ps before placement, data pins only, with the matrix split into row modules; 234,031 standard cells (24,510 sequential) and 67 macros (8 fakeram7_2048x39, 2 fakeram7_256x256, 54 fakeregfile_128x64, 3 fakeregfile_64x64), 78,182 um^2. Hold at BC is -271.5 ps on 219 endpoints with the ideal clock, before the layout's clock tree and hold repair | `make synth BUILDS=pcd` |
| Clock, layout | 480 MHz, no negative setup, hold or reset path slack at WC and BC, every net routed, no DRC violation | not run to the end. The matrix row block reached detailed routing with the files before the flow's repair timed the reset paths, and was stopped there to free memory for other layouts. No other unit and not the top level have been laid out | `make pnr BUILDS=pcd` |

The sign-off page lists each proof with its engine and depth.

### Known issues

- The throughput tests send no view that is closed by a header. The link envelope counts
  such a header as two beats, because it makes two output beats, and no test in the
  suite drives the envelope with that count.
- The throughput tests hold `ROW_LEN` fixed within a run of full-rate views. A view whose
  `ROW_LEN` is smaller than that of the view before it can reach its second row while
  that view's last row still drains. Its second-row pixels issue outputs, so they wait
  for the drain, and input ready can fall. No test drives it.
- The latency target can be missed by a view whose header finds beats of earlier views
  still inside the block, as an output stall or a run of input ready low can leave.
  Those beats leave first, and the output can wait for the last row of such a view with
  a longer row. The interface specification of the engine (Flow control and performance)
  adds those beats to the bound and takes the largest `ROW_LEN` of the view and of those
  views. The latency tests hold every view they measure to `ROW_LEN` + 64 cycles, and no
  test checks the added term or a view whose `ROW_LEN` is smaller than an earlier one's.
- The register block shows a forwarded table write to the APB port as a held read,
  because `vhc_apb_port` holds only reads for a late answer. The table unit performs the
  write from the forwarded request. A held-write option in the port would remove this.
- Each entry of the stencil's pixel ring is 148 bits, three macro lanes, because a
  pixel's flags and raw C0 are stored with its C'.
- Mutants and the gate-level run of the block have not been done, and its checkers'
  cover properties are not yet counted by `make coverage`. Its layout has not been run
  to the end (measured results), so `make pnr` fails for it.
- The stencil's ownership, ring and order proofs are bounded (depths 14, 16 and 12) and
  run at `MAX_ROW_LEN` 4 and 2 with the smallest rings, because each further step took
  minutes. The full-size ring is covered by simulation only.
