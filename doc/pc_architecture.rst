Projection compressor architecture
==================================

The projection compressor sits between the calibration engine's output and the slip-ring
transmitter. It codes one sample per clock at 480 MHz without loss, so that the data of
eight gantry chips fits the slip-ring link. It is a block of its own, with its own top
level (``vhc_pc_top``), file list (``rtl/vhc_pc.f``), registers and tests, and it shares
only library modules with the calibration engine: the RAM wrapper, the CRC step and the
reset synchronizer. This guide describes how the block is built. What you see at the ports
and registers is fixed by the projection compressor interface specification.

Block diagram
-------------

.. code-block:: text

    AXIS in ─> frame ─> predict ─> select ─> code ─> pack ─> egress ─> AXIS out
    (32b)      views,   row buffer, costs,    code-   bit     output     (64b)
               orphans, MED,        option,   words,  packer, FIFO
               credits  residual,   sample    side    CRC     (128 words
                        zigzag      ring      bits            + skid)
                 ▲                                             │
                 └──────────────── credit return ──────────────┘
    APB4 ─> ctrl: registers, counters, interrupt

Units
-----

====================  ===================================================================
Unit                  Job
====================  ===================================================================
``vhc_pc_frame``      Input handshake, view framing, orphans, closing of a view by a
                      header or at the sample limit, row and column counters, the view's
                      settings taken at its header, output-room credits
``vhc_pc_predict``    Row buffer (one row of 24-bit values in a 1R1W RAM), W, N and NW,
                      median edge predictor, modulo residual, zigzag map, side-field change
``vhc_pc_select``     Cost of every option for each block, choice of the option, sample
                      ring and option queue that hold a block until its option is known
``vhc_pc_code``       Block headers, codewords and side bits of each sample, END and its
                      status, as one item of at most 64 bits a cycle
``vhc_pc_pack``       Bit packer into 64-bit words, packet header and final words, CRC-32
``vhc_pc_egress``     Output FIFO with a two-word write port and a skid word, credit
                      return, AXIS output
``vhc_pc_ctrl``       APB4 registers, event counters and interrupt
====================  ===================================================================

Every input beat of a compressed view becomes exactly one item, and the items move from
the frame unit to the packer in input order, at most one a cycle, without a ready
signal. Nothing inside this path can stall, so the only backpressure is the input
handshake.

Flow control
------------

The frame unit holds a credit counter of free output room, which starts at 88 words.
The FIFO's 128 words and the skid word could take more, but every word held or reserved
ahead of a trailer's final word must leave before it, so the count bounds the latency
after a long output stall (87 words ahead, 90 cycles). The banks stay at 64 words each,
the smallest macro. Each item it sends takes one credit, or three
for a trailer item. The egress unit gives credits back: the part of an item's
reservation that its words did not use, when the item leaves the packer, and one credit
for each word sent on ``m_axis``. ``s_axis_tready`` is a flop that is high only while at
least three credits remain after the current cycle, so a beat is never accepted without
room for every word it can cause. The bound in the specification shows that a view of n
samples never makes more than n + 3 words against the n + 4 that it reserves.

The packer can complete three words in one cycle (two payload words and the final word
of a trailer). The FIFO takes two words a cycle and the skid word holds the third, which
enters the FIFO in the next cycle, when the packer completes at most one word.

A header that arrives while a view is open needs a closing item before its own, so the
frame unit holds ``s_axis_tready`` low for a cycle and sends the closing trailer item
first. A sample beyond the sample limit is handled the same way.

Sample ring
-----------

The option of a block is known only after its last sample, and a view's last block can
close thousands of cycles after its last sample, when the trailer arrives. The selector
therefore writes every item into a ring in input order and keeps each block's option in
a queue. The ring's head leaves as soon as it is a header or a trailer, or a sample whose
block's option is known. While the head block waits for its option, only the items
that arrive during the selection latency can queue behind it, because a block's option
comes 5 cycles after the block closes. The ring therefore never holds more than one block
and 4 more items, 20 entries, which the sample ring proof shows. It has 32 entries, the
smallest power of two that holds them.

Memories
--------

==============  ===============================  ==============================================
Memory          Size                             Built as
==============  ===============================  ==============================================
Row buffer      ``MAX_ROW_LEN`` x 24 bits        1R1W RAM wrapper (macro at 256 rows)
Sample ring     32 x 53 bits                     flops
Output FIFO     128 x 64 bits of data            two 1R1W banks of 64 x 64 bits, one macro each
Word flags      128 x 2 bits                     flops beside the banks
==============  ===============================  ==============================================

The first and last flags of each output word stay out of the banks, because two more bits
would take a second 64-bit macro lane in each bank.

Latency
-------

Each stage but the selector has a fixed delay, in cycles from its input to its output:

====================  =====  =============================================================
Unit                  Delay  Notes
====================  =====  =============================================================
``vhc_pc_frame``      1      The closing item of a closing header comes 1 cycle after the
                             handshake and the header's own item 1 cycle later.
``vhc_pc_predict``    4      Every kind of item
``vhc_pc_select``     4      A header or trailer with nothing waiting ahead of it. A
                             block's option is known 5 cycles after the item that closes
                             the block, and its first sample leaves 8 cycles after it.
``vhc_pc_code``       3
``vhc_pc_pack``       3
``vhc_pc_egress``     2      From a packer word to ``m_axis_tvalid`` with the FIFO empty,
                             5 through the banks
====================  =====  =============================================================

The slowest trailer closes a short block of 15 samples that follows a full block with no
gap. The full block's option is known when the short block's fifth sample arrives, so its
16 samples and the short block's 15 leave the selector one a cycle, and the trailer
leaves 23 cycles after it entered. With the output ready, the final word then reaches
``m_axis`` about 36 cycles after the trailer's handshake. The stream tests measure 38
cycles at worst (``make test``, ``test_pc_stream.py``), against the 100 cycles of the
specification.

Verification
------------

The NumPy model in ``dv/model`` has an encoder that gives the exact packets and a
separate decoder written from the bitstream section of the specification. Every
top-level test compares the packets word for word with the encoder's and decodes them
back to the input words. The data classes are generated in ``dv/tests/cases`` from named
seeds. The selector and the packer have their own unit testbenches.
