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
2 x ``MAX_ROW_LEN`` + 128 entries of 148 bits (C', the raw C0 and the flags). Within a
view each row starts one pitch after the row above it, where the pitch is ``ROW_LEN``
rounded up to an even number, so a row of odd length leaves one entry unused. Popping
pixel (r, c) with r >= 1 writes it to the ring and issues output (r - 1, c) in the same
cycle, reading the pixel above it one pitch back and its right neighbour from the next
entry. The popped pixel is the one below. Because the pitch is even, the two reads fall
in entries of different parity, and the ring is kept as two 1R1W RAMs by address parity,
so no RAM is read twice in a cycle. The centre row's left and centre values travel in a
shift register.

The first output of a row needs its centre, the row's first pixel, from the same RAM as
its above neighbour. Output (0, 0) of a view has no above neighbour, so its centre is read
through that RAM's port instead. The first pixel of every later row is also written to one
of four registers, taken in turn by those rows only, and the first output reads its
centre there.

A trailer starts the drain of the outputs its view still owes: the rest of the row above
after a short last row, then the received pixels of the last row. The FIFO entry of each
item records, from the pushes before it, how many outputs the view would owe if it ended
there, so the drain starts in the cycle the trailer pops. Headers and trailers that pop
while issues are owed before them wait in the frame queue and are issued in order after
them. A queued trailer carries its drain and starts it in the cycle it reaches the head of
the queue once the drain ahead of it has ended. Whether the trailer was queued or not, the
drain's first output, or the trailer itself when nothing is owed, is issued in the cycle
the drain starts, so a view boundary costs no issue cycle. The queue entry also flags a
drain of zero or one output, which keeps the compares off the issue decision. A frame is
queued without its row, column and index, which no later unit reads, so headers and
trailers leave the stencil with those fields zero.

The frame queue holds ``FRAME_QUEUE_DEPTH`` entries, by default the smallest power of two
of at least ``MAX_ROW_LEN`` + 72 (1,024 at ``MAX_ROW_LEN`` 512). Its entries are kept in a
1R1W RAM behind four head registers, which a push takes directly while nothing waits in
the RAM. A RAM read is issued in the cycle after a pop frees a head register, and its word
arrives as the three entries ahead of it leave, so the head is valid in every cycle in
which the queue holds an entry. The issue decision reads the head registers only.

Pixels of the next views' first rows pop during a drain, because they issue nothing, and
are written to the ring behind the entries that the drain still reads. Ring entries are
freed in order. Outputs are issued in order, and each reads nothing before the entry one
pitch before its own, so every entry before the above neighbour of the next output to
issue is free. A first-row pixel is written only to a free entry, that is, while fewer
entries than the ring holds lie between that point and the pixel's own entry, and this is
the only wait of a first-row pixel. A pixel below a view's first row issues output
(r - 1, c) itself, so it pops only when nothing is owed before it. A first pixel register
is therefore written only after every earlier output has been issued, and at most two of
them hold a row whose first output has not yet read it, so four leave room.

While credit B is available, the stencil issues an item in every cycle in which one is
owed. In a cycle with nothing to issue, the items popped and not issued are only the open
view's pixels that wait for the row below them (at most ``ROW_LEN``), and the input FIFO
holds at most 64. Because at most one item arrives per cycle, a cycle that issues an item
does not add to the items not yet issued, so they never exceed ``MAX_ROW_LEN`` + 65. The
frame queue holds more frames than that, and the ring holds a pitch above the next output
plus that many pixels and two pad entries with more than 60 entries to spare. No header or
trailer therefore waits for the queue, and no first-row pixel waits for the ring, whatever
the sizes of the views. Only a pixel below a view's first row waits, for the items owed
before it. Those are issued one a cycle while its own view's first row arrives, so at
``MAX_ROW_LEN`` it waits a few cycles at most. Under a long output stall credit B runs
out, and the queue or the ring can fill. The pop then waits, the input FIFO fills and
``s_axis_tready`` falls, and nothing is lost.

The checker tags every ring entry and first pixel register with the pixel written into it
and asserts that every read finds the pixel it needs, that no RAM sees two reads or two
writes in one cycle, that at most two first pixel registers wait to be read, and the
bound on the items not yet issued while credit B has not run out.

Matrix
------

The matrix selects the view's coefficients, registers them with C' and the neighbour sums,
and passes each output threshold's row of M and K to its own ``vhc_pcd_matrix_row``, which
multiplies, adds, rounds and saturates in stages s2 to s7. Every port of the row module is
a register, so the layout hardens it once and places it four times, and the matrix only
ORs the rows' clip bits into the item's clipped flag and the clip event.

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
Stencil pixel ring           2 x 576 x 148 bits                1R1W register files
Stencil first pixels         4 x 148 bits                      flops
Stencil input FIFO           64 x 184 bits                     1R1W register file
Stencil frame queue          1,024 x 127 bits, and             1R1W register file, and
                             4 x 127 bits                      flops for the head
Output FIFO                  512 x 128 bits, and 512 x 2 bits  1R1W register files, and
                                                               flops for TUSER and TLAST
Coefficient sets, TABLE_IDs  2 x (512 + 32) bits               flops
===========================  ================================  ===========================
