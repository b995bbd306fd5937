Photon-counting correction engine architecture
==============================================

The engine is a pipeline of eight units that passes one item a cycle from the input to
the output. Every input beat of an accepted view becomes one item, and items keep input
order everywhere. The pile-up, repair and matrix pipelines have fixed latencies and never
stall. Backpressure is carried by two credit loops, so ``m_axis_tready`` never reaches a
multiplier enable.

.. code-block:: text

    AXIS in ─> ingest ─> pileup ─> repair ─> stencil ─> matrix ─> egress ─> AXIS out
     (64b)     framing,  rate u,   invalid   FIFO 64,   M C' -    FIFO 512   (128b)
               CRC-32,   curves,   pixels    pixel      K S,      beats
               checks    C x k     from row  ring,      round,
                  ▲                neighbours sums      saturate     │
                  └── credit A (stencil FIFO) ┘ ▲ └── credit B ──────┘
    APB4 ─> ctrl: registers, counters, interrupt
              └─> table: pixel table, curves, coefficients, TABLE_ID, sets, swap, busy

Units
-----

====================  ========================================================  ==========
Unit                  Job                                                       Latency
====================  ========================================================  ==========
``vhc_pcd_ingest``    Input handshake, framing, CRC-32, view-number gap,        2 to 3
                      short, long and unterminated views, orphans, counter
                      checks, row, column and pixel index counters, settings
                      and table set taken at the header, credit A
``vhc_pcd_pileup``    Pixel-table read, rate index (two multiplies), curve      16
                      read, interpolation and clamp of k, four C x k
                      multiplies with rounding
``vhc_pcd_repair``    Validity, replacement from the row neighbours, events     3 for a
                      by cause                                                  header or
                                                                                trailer
``vhc_pcd_stencil``   Input FIFO, pixel ring, neighbour window, sums            6 from pop
                      with substitution, drain of a view's last row, credit B   to issue
``vhc_pcd_matrix``    M C' - K S, rounding and saturation                       7
``vhc_pcd_egress``    Output FIFO, output beats, credit return                  2 to 3
``vhc_pcd_table``     Table banks, coefficient sets, table port, swaps, busy    3 per read
                      tracking
``vhc_pcd_ctrl``      APB4 registers, counters, interrupt
====================  ========================================================  ==========

The register block is built on the library modules ``vhc_apb_port`` and
``vhc_event_counters``, which the calibration engine and the projection compressor share.

Items
-----

Each unit passes a packed item with a valid bit and no ready. An item carries its view's
context on every beat: the kind, the table set tag, the no-calibration bit, ``ROW_LEN``,
``NUM_ROWS`` and, for a pixel, its row, column and index. Units downstream therefore need
no view state for the set or the geometry, and a swap never reaches a view in flight. A
header carries the input header word, and a trailer carries the view status, the pixel
count and the dropped count.

Ingest takes the settings and the table set in the cycle of the header's handshake and
hands every item on within three cycles of the handshake that made it. A header that
closes an open view stays in the input register for a second cycle, in which ingest
sends the closing trailer, and ``s_axis_tready`` is low for that cycle.

Pile-up
-------

The pixel-table read is issued in the item's first cycle. While it is outstanding, C0 is
multiplied by ``RATE_SCALE``, and the product is then multiplied by DEAD_TIME, so that the
44-bit product is kept whole. The curve is read with the segment, and the step times the
fraction, the base and the clamp give k with 24 fraction bits. Each product C x k is
rounded to 11 fraction bits. Every multiply is split over two stages, and the table data
and the curve word are registered before any multiply. The tables are read only for
pixels of views with a valid set.

Repair
------

Repair holds each pixel until the next item of its view arrives, because that item is
the pixel's right neighbour or shows that it has none. A header or trailer is never held.
The hold keeps the left neighbour's own C' and validity, so replacing an invalid pixel
takes one add and no search.

Stencil
-------

Popped pixels are stored one after another, across views, in a ring of
2 x ``MAX_ROW_LEN`` + 64 entries of 148 bits (C', the raw C0 and the flags). Within a
view each row starts one pitch after the row above it, where the pitch is ``ROW_LEN``
rounded up to an even number, so a row of odd length leaves one entry unused. Popping
pixel (r, c) with r >= 1 writes it to the ring and issues output (r - 1, c) in the same
cycle, reading the pixel above it one pitch back and its right neighbour from the next
entry. The popped pixel is the one below. Because the pitch is even, the two reads fall
in entries of different parity, and the ring is kept as two 1R1W RAMs by address parity,
so no RAM is read twice in a cycle. The centre row's left and centre values travel in a
shift register. The first pixel of each row is needed in the same cycle as its above
neighbour, from the same RAM, so it is also held in one of eight registers, chosen by the
row's number across views modulo 8.

A trailer starts the drain of the outputs its view still owes: the rest of the row above
after a short last row, then the received pixels of the last row. The FIFO entry of each
item records, from the pushes before it, how many outputs the view would owe if it ended
there, so the drain starts in the cycle the trailer pops. Headers and trailers that pop
while a drain runs wait in an eight-entry queue and are issued in order after it, so a
view of zero or one pixel does not block the FIFO. A queued trailer carries its drain and
starts it in the cycle it reaches the head of the queue once the drain ahead of it has
ended. Whether the trailer was queued or not, the drain's first output, or the trailer
itself when nothing is owed, is issued in the cycle the drain starts, so a view boundary
costs no issue cycle. The queue entry also flags a drain of zero or one output, which
keeps the compares off the issue decision. Pixels of the next views' first rows may pop
during the drain, because they issue nothing, and are written to the ring behind the
entries that the drain still reads. Such a pixel waits only while the ownership rules
below hold it.

Ring entries are freed in order. Outputs are issued in order, and each reads nothing
before the entry one pitch before its own, so every entry before the above neighbour of
the next output to issue is free. A first-row pixel is written only to a free entry, that
is, while fewer entries than the ring holds lie between that point and the pixel's own
entry. A drain starts with the pop one row ahead of the issue, and the pop gains on the
issue only in the cycles in which frames are issued, so two rows and the 64 spare entries
cover it. A pixel below a view's first row issues output (r - 1, c) itself and needs only
two rows of the ring. A first pixel also waits while its register still holds the first
pixel of a row whose first output has not been issued. The checker tags every entry and
register with the pixel written into it and asserts that every read finds the neighbour
it needs, and that no RAM sees two reads or two writes in one cycle.

During the drain of a view's last row, the frame queue holds the headers and trailers of
up to three views shorter than a row, empty ones included, and the next header. When four
or more such views arrive before the drain ends, the next header waits for it, and
``s_axis_tready`` falls if the input FIFO fills first. The README's known issues give the
length of that run.

Credits
-------

Credit A counts the free entries of the stencil's 64-entry input FIFO. Ingest takes a
credit when it builds an item and gets one back for every pop. ``s_axis_tready`` is a
flop, high only while the credits cover every item the next accepted beat can make: two
for a header that closes a view, and three while an item is still owed.

Credit B counts the free entries of the 512-entry output FIFO. The stencil takes a credit
for every item it issues and gets one back for every beat that leaves on ``m_axis``, so
the FIFO never overflows and the items in the matrix always have room.

Tables
------

Each set has its own pixel bank and curve bank, so the port, which only touches the
shadow set, never meets a pile-up read. The pixel bank packs two 13-bit entries per
26-bit word, so a port write of a pixel entry reads the word and writes it back. A curve
segment is one 144-bit word, written whole from a staging register, because the
single-port macros have no write mask. Coefficients and TABLE_IDs are flops.

The table unit counts the items in flight per set, from ingest's output to the matrix's
output. A swap is taken in the cycle of a header's handshake. The old set is busy for
four cycles, one more than ingest's latency, so that an item still inside ingest is
counted, and then while its count is not zero. TABLE_ID is read by the egress when a
header item leaves the matrix, while its set is still counted.

Storage
-------

===========================  ================================  ===========================
Storage                      Size at the default parameters    Form
===========================  ================================  ===========================
Pixel banks                  2 x 8,192 x 26 bits               4 fakeram7_2048x39 per set
Curve banks                  2 x 256 x 144 bits                1 fakeram7_256x256 per set
Stencil pixel ring           2 x 544 x 148 bits                1R1W register files
Stencil first pixels         8 x 148 bits                      flops
Stencil input FIFO           64 x 192 bits                     1R1W register file
Stencil header and trailer   8 entries                         flops
queue
Output FIFO                  512 x 128 bits, and 512 x 2 bits  1R1W register files, and
                                                               flops for TUSER and TLAST
Coefficient sets, TABLE_IDs  2 x (512 + 32) bits               flops
===========================  ================================  ===========================
