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
               CRC-32,   curves,   pixels    4 row      K S,      beats
               checks    C x k     from row  slots,     round,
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
``vhc_pcd_stencil``   Input FIFO, four row slots, neighbour window, sums        6 from pop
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

Rows are numbered continuously across views, and row g is kept in slot g mod 4. Popping
pixel (r, c) with r >= 1 writes it to its slot and issues output (r - 1, c) in the same
cycle, reading the pixel above it from slot g - 2 and its right neighbour from slot g - 1.
The popped pixel is the one below. The centre row's left and centre values travel in a
shift register, and the first pixel of each row is also held in a register of its slot,
so that no slot is read twice in a cycle. Each slot is a 1R1W RAM of ``MAX_ROW_LEN``
entries of 148 bits (C', the raw C0 and the flags).

A trailer starts the drain of the outputs its view still owes: the rest of the row above
after a short last row, then the received pixels of the last row. The FIFO entry of each
item records, from the pushes before it, how many outputs the view would owe if it ended
there, so the drain starts in the cycle the trailer pops. Headers and trailers that pop
while a drain runs wait in an eight-entry queue and are issued in order after it, so a
view of zero or one pixel does not block the FIFO. Pixels of the next views' first rows
may pop during the drain, because they issue nothing. Such a pixel waits only while the
ownership rule below holds it.

After a view whose last row is short, the drain reads the first columns of the view's
last two rows until it ends, and a view shorter than a row that follows holds a third slot
until its own drain. The fourth slot takes the first row of the next view, whose pixels
wait only until the drain has passed their columns of the short view's second last row,
which it does before they arrive. Two or more views shorter than a row after a short last
row take more slots than there are. The first row of the full view after them then waits
for the short view's drain to end, and ``s_axis_tready`` falls for up to about 450 cycles
at ``MAX_ROW_LEN`` 512.

Ownership of a slot entry follows one rule: pixel (g, c) of global row g is written only
after output (g - 3, c) has been issued, because that output is the last reader of the
entry that it overwrites. The first-pixel register that it overwrites was last read by
output (g - 4, 0). A pixel below a view's first row issues output (g - 1, c) itself, so
the rule holds back only first-row pixels. The checker keeps a row tag per entry and
asserts the rule, and that no slot sees two reads or two writes in one cycle.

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
Row slots                    4 x 512 x 148 bits                1R1W register files
Stencil input FIFO           64 x 192 bits                     1R1W register file
Stencil header and trailer   8 entries                         flops
queue
Output FIFO                  512 x 128 bits, and 512 x 2 bits  1R1W register files, and
                                                               flops for TUSER and TLAST
Coefficient sets, TABLE_IDs  2 x (512 + 32) bits               flops
===========================  ================================  ===========================
