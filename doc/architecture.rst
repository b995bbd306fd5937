Vihren-CAL architecture
=======================

Vihren-CAL sits between the detector-module link deserializers and the slip-ring
transmitter of a gantry data-handling chip. It corrects one 20-bit sample per clock at
480 MHz, which serves 32,768 channels at 12,000 views per second with 18% of the cycles
to spare for headers, trailers and output backpressure. This guide describes how the
block is built. What you see at the ports and registers is fixed by the interface
specification.

Block diagram
-------------

.. code-block:: text

    AXIS in ─> vhc_ingest ─> input FIFO ─> vhc_correct ─> vhc_badchan ─> vhc_egress ─> AXIS out
               framing, CRC,  (256 beats)   table read,    row buffer,    output FIFO
               checks, flags                subtract,      interpolation  (512 beats)
               stuck history                two multiplies
                                                 │ taps
                       ┌─────────────────────────┼───────────────────────┐
                vhc_dark_capture          vhc_flat_capture           vhc_tracker
                       └── vhc_accum ─── vhc_recip ─┘                    │
                                 │                                       │
    AXI4 (64b) ──────────> vhc_table_mgr: dark, flat and slice banks, swaps, ownership
    APB4 ────────────────> vhc_ctrl: registers, counters, interrupt

Units
-----

=====================  ===============================================================
Unit                   Job
=====================  ===============================================================
``vhc_ingest``         AXI4-Stream input, view framing, CRC-32, view-number gap, length
                       checks, saturation, slice-tag and stuck-code flags, kV tag, the
                       256-beat input FIFO
``vhc_correct``        table reads, ``16 X - O - o``, the two multiplies, rounding and
                       saturation, output flags, the credit counter, the taps for the
                       capture engines and the tracker
``vhc_badchan``        the one-row buffer and the interpolation of bad channels
``vhc_egress``         the 512-beat output FIFO and the AXI4-Stream output
``vhc_table_mgr``      the table memories, their banks, swaps, ownership and write
                       protection, and the AXI4 table slave
``vhc_capture``        arming, frame acceptance and the pass sequence of the dark and
                       flat captures (``vhc_capture_ctrl``, ``vhc_dark_capture``,
                       ``vhc_flat_capture``), around the shared accumulator
                       (``vhc_accum``) and reciprocal (``vhc_recip``)
``vhc_tracker``        staging of the reference readings, per-view and per-converter
                       usability, and the walk that writes the updated slice table
                       (``vhc_tracker_update``)
``vhc_ctrl``           the APB4 registers, event counters, interrupt status and ``irq``
=====================  ===============================================================

Flow control
------------

The correction pipeline never stalls. ``vhc_correct`` takes a beat from the input FIFO
only when it holds a credit, and it starts with one credit for every entry of the
output FIFO. ``vhc_egress`` returns a credit for every beat it sends. Backpressure from
the output therefore stops at the input FIFO and never reaches a multiplier enable.

The input FIFO absorbs the link's bursts. The link limit of the specification
(``185 + 0.82 W`` beats in any window of W cycles) keeps the backlog below about 200
beats when the output is stalled in 10% of the cycles, so input ready stays high. The
output FIFO and the pipeline add to that margin because credits let beats move on
whenever the output side has room.

Datapath
--------

Headers, samples and trailers travel the pipeline in order. At stage s0 a beat issues
its table request, and ``vhc_table_mgr`` answers four cycles later with the channel's
offset and flat entry and, at the first sample of each converter, the eight slice
entries of that converter for the view's set. The slice entries are held in registers
for the 64 samples of the converter, so the slice memory sees one datapath read per
converter and view.

The arithmetic is fixed-point throughout. The three-operand subtract is one stage, each
multiply of 24x24 class is split over two stages, and the final rounding and saturation
take one more stage.

Tables and banks
----------------

Each set has a dark table and a flat table, and the slice table holds both sets in
every entry in DE. Every table has two banks built from the single-port RAM wrapper.
The datapath reads only active banks, the owner of a shadow (a capture, the tracker or
AXI) writes only the shadow, and a swap exchanges the roles at a view boundary.

====================  ==================  =========================================
Memory                Size per bank       Access
====================  ==================  =========================================
Dark table            NUM_CHAN x 24       active: datapath, then AXI and the dark
                                          pass by turns in free cycles
Flat table            NUM_CHAN x 25       active: datapath, AXI reads in free cycles
Slice table           NUM_CONV x 320      active: datapath once per converter,
                      (x 640 in DE)       tracker and AXI by turns in free cycles
Stuck history         NUM_CHAN x 16, in   one bank read and the other written in
                      two halves          every view
Accumulator           NUM_CHAN x 39, in   one bank read and the other written per
                      two halves          frame
Tracker staging       NUM_CONV x 77       one view staged while the other is walked
Row buffer            128 beats           1R1W
Input FIFO            256 beats           1R1W
Output FIFO           512 beats           1R1W
====================  ==================  =========================================

The RAM wrappers map every array of more than 4,096 bits to the ASAP7 fakeram macros in
synthesis (``VHC_SYNTH_MACROS``) and use a behavioral model in simulation. Their read
latency is two cycles in every configuration: the macro output is registered before
the column multiplexer.

Calibration engines
-------------------

The dark and flat captures share one accumulator and one reciprocal, because only one
capture runs at a time. The accumulator holds a 39-bit word per channel in two banks.
Each frame reads the committed bank and writes the other, and the written bank becomes
committed only when the frame is accepted at its trailer, so a rejected frame costs
nothing. Each bank is split into a lower and an upper channel half, because the last
writes of one frame and the first reads of the next fall in the same few cycles.

A mean dark capture sums the difference from the prior, which the distance limit
bounds, so the 32-bit sum cannot overflow. Its pass reads the prior again from the
active dark table in cycles the datapath leaves free and adds the rounded mean back.
The flat pass takes the reciprocal of each channel's sum through ``vhc_recip``, which
normalizes the operand, reads a 64-entry seed and runs two Newton-Raphson iterations
over ten pipeline stages.

The tracker stages three readings per converter in each view, decides at the trailer
whether the view is usable, and walks every converter during the next view. A walk
writes the whole shadow slice table and requests a swap, which is taken at the next
view boundary, so an update from view v is in effect from view v + 2. Each walk write
clears the shadow's complete bits, and only the last write of a full walk sets them, so
a walk cut short by clearing ``TRACK_ENABLE`` never leaves a complete mix of two
generations.

Bad-channel handler
-------------------

``vhc_badchan`` holds up to one row (128 samples) in a register-file buffer. A sample
leaves once a row end, a header or a trailer has arrived behind it, so both neighbours
of a bad sample are known when it leaves. The value of the good sample that ends a run
of bad samples is recorded in a small run table as it is written, and the last good
value on the left is kept as samples leave, so no search is needed. The beats the
buffer holds are covered by the datapath's credits, so the output FIFO cannot overflow.

Reset
-----

``rst_n`` is asserted asynchronously and released through a two-flop synchronizer, so
every port stays closed for two cycles after it rises. Memories are not cleared, and
every valid bit starts clear, so the datapath reads identity values until a table is
loaded and swapped in.
