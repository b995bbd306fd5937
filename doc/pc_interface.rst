Projection compressor interface specification
=============================================

The projection compressor (``vhc_pc_top``) compresses the corrected projection data of a
CT gantry chip without loss, one sample per clock at 480 MHz, for the slip-ring link. It
takes the calibration engine's output stream, predicts each sample from its neighbours in
the detector row above and to its left, and codes the prediction residuals with a Rice
code whose parameter is chosen per block of 16 samples. Each input view becomes one
output packet that a decoder on the stationary side can decode alone, from its own bits.
You configure the block over APB4.

This document states what is visible at the ports and registers. Where a behaviour is
not stated here, the order of events is free and a testbench must accept any order.

Parameters
----------

===============  ============  =======  ==================================================
Parameter        Values        Default  Meaning
===============  ============  =======  ==================================================
``MAX_ROW_LEN``  128 to 4,095  256      Largest row length that ``ROW_LEN`` accepts, and
                                        the depth of the row buffer
``COUNT_W``      8 to 32       32       Width of the event counters. The product uses 32.
                                        Tests use a smaller width to reach saturation.
===============  ============  =======  ==================================================

Ports
-----

All ports are synchronous to ``clk``. Every AXI and APB signal follows the AMBA
specifications unless this document says otherwise.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

=========  ===  =====  ===========================================================
Port       Dir  Width  Description
=========  ===  =====  ===========================================================
``clk``    in   1      The only clock, 480 MHz in the product.
``rst_n``  in   1      Asynchronous reset, active low. Deassertion is synchronized
                       inside the block.
``irq``    out  1      Level interrupt, high while any enabled interrupt status bit
                       is set. It follows the status and enable bits one cycle
                       later.
=========  ===  =====  ===========================================================

AXI4-Stream input
~~~~~~~~~~~~~~~~~

=================  ===  =====  =======================================================
Port               Dir  Width  Description
=================  ===  =====  =======================================================
``s_axis_tvalid``  in   1
``s_axis_tready``  out  1
``s_axis_tdata``   in   32     Header, sample or trailer word
``s_axis_tuser``   in   1      High on a header beat
``s_axis_tlast``   in   1      High on a trailer beat
=================  ===  =====  =======================================================

AXI4-Stream output
~~~~~~~~~~~~~~~~~~

=================  ===  =====  =======================================================
Port               Dir  Width  Description
=================  ===  =====  =======================================================
``m_axis_tvalid``  out  1
``m_axis_tready``  in   1
``m_axis_tdata``   out  64     Packet word
``m_axis_tuser``   out  1      High on the first word of a packet
``m_axis_tlast``   out  1      High on the last word of a packet
=================  ===  =====  =======================================================

APB4 register port
~~~~~~~~~~~~~~~~~~

The register port has the same timing as the calibration engine's.

===========  ===  =====  =============================================================
Port         Dir  Width  Description
===========  ===  =====  =============================================================
``psel``     in   1
``penable``  in   1
``pwrite``   in   1
``paddr``    in   12     Byte address, bits 1:0 ignored
``pwdata``   in   32
``pstrb``    in   4      A write with ``pstrb`` other than 4'hF is not performed and
                         gets ``pslverr``
``pprot``    in   3      Ignored
``prdata``   out  32
``pready``   out  1      One wait state: every access completes in its second access
                         cycle
``pslverr``  out  1      Set for an address outside the register map, for a write with
                         a partial ``pstrb`` and for a refused ``ROW_LEN`` value
===========  ===  =====  =============================================================

Reset
-----

From the second rising edge of ``clk`` at which ``rst_n`` is low until two cycles after
``rst_n`` rises, while the deassertion is synchronized, the block accepts no transfer:
``s_axis_tready`` and ``pready`` are low, and ``m_axis_tvalid`` and ``irq`` are low.
``m_axis_tuser``, ``m_axis_tlast``, ``pslverr`` and ``prdata`` are known (0) from the
same edge.

The first rising edge of ``clk`` at which ``rst_n`` is low is not covered. ``rst_n``
clears the block asynchronously and can fall just before that edge, before the clear
has reached the output flops, so at that edge an output can still hold its value from
before the reset or be changing. A neighbour must not rely on the outputs at the first
edge, and the outcome of a transfer that appears to complete there is undefined. The
guarantee rests on the path from ``rst_n`` through the asynchronous clears to these
outputs fitting in one cycle of ``clk`` with the port delays of the constraints, which
the layout report checks at both corners. A testbench that starts from random state
checks the outputs from the second edge on.

Reset returns every register to its reset value, clears the counters and the interrupt
status, empties every buffer and closes any open view without a packet. A packet that
was partly sent on ``m_axis`` is cut off: its last word never comes, and the next word
after reset is the first word of a new packet. The row buffer is not cleared, because
no view reads a row that it has not written.

A transfer offered in the first cycle in which a port is ready again is served normally.

Input stream
------------

A view is a header beat, zero or more sample beats and a trailer beat. A beat with
``s_axis_tuser`` high is a header, whatever ``s_axis_tlast`` says. A beat with
``s_axis_tlast`` high and ``s_axis_tuser`` low is a trailer. Any other beat is a sample.

The compressor does not interpret the header or the trailer word. It carries both
unchanged into the packet. A sample word holds a value and a side field:

=====  =======  ======================================================================
Bits   Field    Description
=====  =======  ======================================================================
23:0   VALUE    Sample value, two's complement
31:24  SIDE     Side field (the calibration engine's sample flags), carried unchanged
=====  =======  ======================================================================

Framing rules
~~~~~~~~~~~~~

The input is either inside a view or outside. A view is either compressed or dropped,
which is decided when its header is accepted. The rules below give every case.

.. list-table::
   :header-rows: 1

   * - Beat arrives
     - Result
   * - Header, outside a view
     - Opens a view (VIEW_IN). The view is compressed if ``CTRL.ENABLE`` is 1, and
       dropped whole otherwise (VIEW_DROPPED). ``ROW_LEN`` and ``CTRL.FORCE_RAW`` are
       taken for the view.
   * - Header, inside a view
     - Closes the open view as unterminated (NO_TRAILER), then opens the new view as
       above. ``s_axis_tready`` is low for at least one cycle after the header's
       handshake while the block inserts the closing.
   * - Sample, inside a view, with fewer than 65,535 samples so far
     - Becomes the view's next sample (SAMPLE_IN in a compressed view).
   * - Sample, inside a view, with 65,535 samples so far
     - Closes the view as unterminated and overlong (LONG) and is dropped as an orphan.
       ``s_axis_tready`` is low for at least one cycle after its handshake.
   * - Trailer, inside a view
     - Closes the view. Its word becomes the packet's trailer word.
   * - Sample or trailer, outside a view
     - Dropped (ORPHAN).

A compressed view produces exactly one packet. A dropped view produces nothing, and its
beats are accepted at the full rate. Its header, and an orphan beat, still wait for input
ready, which needs room for three output words whatever the beat turns out to be. Every other event of a dropped view (NO_TRAILER,
LONG) is counted as for a compressed view, but SAMPLE_IN counts the samples of
compressed views only.

``CTRL.ENABLE``, ``CTRL.FORCE_RAW`` and ``ROW_LEN`` are sampled only when a header is
accepted, and apply to that view as a whole. A write that completes in the same cycle as
a header's handshake is not seen by that header. A header accepted in any later cycle
sees it. Clearing ``CTRL.ENABLE`` therefore never cuts a packet short, and setting it
mid-view takes effect at the next header.

Output packets
--------------

Every compressed view gives one packet, and the packets leave in input order. A packet is
a header word, one or more payload words and a final word. ``m_axis_tuser`` is high on
the header word and ``m_axis_tlast`` on the final word, so a packet has at least three
words.

Header word:

======  ========  ====================================================================
Bits    Field     Description
======  ========  ====================================================================
63:48   SYNC      0x5CA7
47:44   VERSION   1
43:32   ROW_LEN   The row length used for this view
31:0    HEADER    The view's header word
======  ========  ====================================================================

The payload is the bitstream of the view (below), padded with zero bits to a whole
number of words. Bits fill each word from bit 63 down to bit 0, so the first bit of the
stream is bit 63 of the first payload word.

Final word:

======  ========  ====================================================================
Bits    Field     Description
======  ========  ====================================================================
63:32   TRAILER   The view's trailer word, or 0 when the view is unterminated
31:0    CRC       CRC-32 of every packet bit before this field
======  ========  ====================================================================

The CRC is the IEEE 802.3 CRC-32 (reflected polynomial 0xEDB88320, initial value
0xFFFFFFFF, final XOR 0xFFFFFFFF) of the byte string made of the header word, each
payload word and the TRAILER field, with each word's bytes taken least significant
first. In Python it is ``zlib.crc32`` of the words written little-endian (eight bytes
each, and four for the trailer word). It covers the trailer word, so a flipped bit
anywhere in a packet is detected.

The geometry of a view comes from its packet and never from a register, and predictor
and coder state restart at every header. A decoder therefore needs nothing but the
packet, and a packet lost on the link costs only its own view.

Bitstream
---------

Prediction
~~~~~~~~~~

Samples are numbered i = 0, 1, ... in a view, and sample i lies in row r = i / L and
column j = i mod L, where L is the view's ``ROW_LEN``. Let x be the sample's VALUE read as
a signed 24-bit number, W the value of sample i - 1, N the value of sample i - L and NW
the value of sample i - L - 1. The prediction p is:

==========================  ==========================================================
Position                    Prediction
==========================  ==========================================================
i = 0                       0
row 0, i > 0                W
column 0, row above 0       N
elsewhere                   min(W, N) if NW >= max(W, N), max(W, N) if
                            NW <= min(W, N), otherwise W + N - NW
==========================  ==========================================================

The comparisons are signed. The residual e is x - p reduced modulo 2^24 into
[-2^23, 2^23 - 1], and the mapped residual is m = 2e for e >= 0 and m = -2e - 1 for
e < 0, so 0 <= m < 2^24. A decoder recovers e from m and adds p modulo 2^24.

Blocks and options
~~~~~~~~~~~~~~~~~~

The samples of a view are coded in blocks of 16 consecutive samples. Blocks run across
row ends. If the number of samples n is not a multiple of 16, the last block is short,
with n mod 16 samples. A view with no samples has no block.

Each block begins with a 5-bit option code. The codes are:

========  ========  ===================================================================
Code      Option    Meaning
========  ========  ===================================================================
0 to 23   Rice k    Each sample is coded with the Rice code of parameter k = code
24        RAW       Each sample is coded as the 24 bits of m
25        ZERO      Every m of the block is 0 and every side field equals the one
                    before it. Nothing follows the code.
26        SHORT     Precedes a short block: a 4-bit sample count (1 to 15), then the
                    block's own option code (0 to 25)
27        END       Ends the view's bitstream: the status follows
28 to 31            Not used
========  ========  ===================================================================

The Rice code of m with parameter k takes q = m >> k. If q < 16 the codeword is q one
bits, a zero bit and the k low bits of m, (q + 1 + k) bits in all. If q >= 16 it is the
escape: 16 one bits and the 24 bits of m, 40 bits in all. A RAW codeword is the 24 bits
of m. Every field in the bitstream is written most significant bit first.

Choice of option
~~~~~~~~~~~~~~~~

The cost of an option is the number of codeword bits that it gives the block's samples:
the sum of the codeword lengths for Rice k, and 24 bits a sample for RAW. The option of a
block is chosen in this order:

#. RAW, if ``CTRL.FORCE_RAW`` was set when the view's header was accepted.
#. ZERO, if every m of the block is 0 and every side field of the block equals the one
   before it.
#. Otherwise the option of least cost among Rice 0 to 23 and RAW. Where several have the
   least cost, the lowest code wins, so RAW is chosen only when it is cheaper than every
   Rice option.

Rice 23 is never chosen by this rule, although a decoder must accept it. When every m of
a block is below 2^23, Rice 22 costs no more than Rice 23 and has the lower code, and
when any m is 2^23 or more, RAW costs less than Rice 23.

Side fields
~~~~~~~~~~~

The side field before the first sample of a view counts as 0, and the side field before
any later sample is that of the sample before it in the view. After the option code of
every block but a ZERO block comes one SAME bit. SAME is 1 when every side field of the
block equals the one before it, and then no side bits follow any sample of the block.
When SAME is 0, each sample's codeword is followed by one bit, which is 0 when its side
field equals the one before it, and 1 followed by the 8-bit side field when it does not.

Layout of a view
~~~~~~~~~~~~~~~~

The bitstream of a view is its blocks in order, then END:

.. code-block:: text

    full block:   OPTION(5) [SAME(1)] { CODEWORD [SIDE BITS] } x 16
    short block:  SHORT(5) COUNT(4) OPTION(5) [SAME(1)] { CODEWORD [SIDE BITS] } x COUNT
    end:          END(5) UNTERMINATED(1) OVERLONG(1) SAMPLES(16)

The SAME bit, the codewords and the side bits are absent in a ZERO block. After END the
stream is padded with zero bits to the end of its word.

=============  =======================================================================
END field      Meaning
=============  =======================================================================
UNTERMINATED   1 when the view was closed by a header or at the sample limit, in
               which case the final word's TRAILER field is 0
OVERLONG       1 when the view was closed at the sample limit of 65,535 samples
SAMPLES        The number of samples in the view
=============  =======================================================================

A decoder reads an option code at each block. It knows from SHORT that the block is the
view's last, and from END that the view has ended, so it never reads past the current
block to find the end of the view.

Bounds
~~~~~~

A codeword is at most 40 bits (the escape). The bits that belong to one sample are its
codeword, its side bits (at most 1 + 8) and, for the first sample of a block, the block's
header (at most 5 + 4 + 5 + 1 = 15 bits in a short block), so at most 40 + 9 + 15 = 64
bits. The chosen option never costs more than RAW, so a full block is at most
5 + 1 + 16 x (24 + 9) = 534 bits, which is 33.4 bits a sample. A short block is at most
5 + 4 + 5 + 1 + 15 x 33 = 510 bits, and END is 23 bits.

A view of n samples therefore takes at most 64 n + 23 payload bits, which is at most
n + 1 payload words, so its packet is at most n + 3 words.

Worked examples
~~~~~~~~~~~~~~~

A view with header word 0x00000001, ``ROW_LEN`` 4, the samples 5, 7, 6, 6 (side fields 0)
and trailer word 0x12345678. All four samples lie in row 0, so the predictions are 0, 5,
7 and 6, the residuals 5, 2, -1 and 0, and the mapped residuals 10, 4, 1 and 0. The block
is short with 4 samples. Rice 1 and Rice 2 both cost 15 bits, the least, so Rice 1 is
chosen. Every side field is 0, so SAME is 1. The bitstream is SHORT ``11010``, count
``0100``, option ``00001``, SAME ``1``, the codewords ``1111100``, ``1100``, ``01`` and
``00``, and END ``11011 0 0 0000000000000100``. The packet is:

.. code-block:: text

    5CA7100400000001  header word
    D207F31360002000  payload
    123456785F4F9CC3  trailer word and CRC

A view with header word 0x00000002, ``ROW_LEN`` 128, fifteen samples of 0 and a sixteenth
of 1000, trailer word 0. The mapped residuals are 0 fifteen times and 2000. Rice 0 costs
15 + 40 = 55 bits with an escape on the last sample, less than every other option:

.. code-block:: text

    5CA7108000000002
    040007FFF8003E86
    C001000000000000
    00000000E7B4EA38

A view with header word 0x00000003, ``ROW_LEN`` 128, no samples and trailer word 0:

.. code-block:: text

    5CA7108000000003
    D800000000000000
    00000000B98C2314

A view with header word 0x00000004, ``ROW_LEN`` 128, sixteen samples of 0 with side field
0 and a seventeenth of 0 with side field 0x20, closed by the next header. The first block
is ZERO. The second is short with one sample, coded with Rice 0, SAME 0 and the side bits
``1 00100000``. END has UNTERMINATED set:

.. code-block:: text

    5CA7108000000004
    CE84048370008800
    000000002633004E

Flow control and performance
----------------------------

The output words of a view can only be known once the view's blocks are coded, so the
block reserves room in its output buffer as it accepts each beat: one word for a header
or a sample, and three for a trailer. The bound above shows that a view never needs more
than it has reserved. A header that closes an open view reserves three words for the
closing and one for itself. ``s_axis_tready`` is high only while the free room covers
every reservation that is still in flight and the largest one a beat can make, and a
reservation is given back as the view's words are written. Because ``s_axis_tready`` is
decided before the beat is seen, a header that closes a view is accepted first, and
``s_axis_tready`` is then low while the closing and the header are passed on. A long output stall therefore stops the input and loses
nothing. At most 88 output words are held or reserved at any time.

While the output is ready in at least 90% of cycles, at random, the block accepts one
beat in every cycle for any data, provided every view has at least 16 samples. A full
block then needs at most 534 / 64 = 8.4 words for 16 input beats.

A packet's final word leaves on ``m_axis`` within 100 cycles of the handshake of its
view's trailer, while ``m_axis_tready`` is high. Before its trailer item can be coded the
block waits for the samples queued ahead of it (at most two blocks) and for the choice of
the last block's option, and each further stage adds a fixed delay. The architecture
guide gives the stage delays that make up this figure, about 36 cycles. After a long
output stall the words ahead of the final word set the bound instead. Each of them holds
one of the 88 reservations, so at most 87 words are ahead of it, and at one word a cycle
the final word leaves within 90 cycles.

Registers
---------

Every register is 32 bits wide at a word address. Reserved bits read 0 and are ignored
on write. An access to an address that is not in the table gets ``pslverr``, a write to
it changes nothing and a read returns 0. A write to an RO register changes nothing and
gets no error. RW registers read back what was written, within their fields. A WC
register is cleared by any write.

=======  ============  ====  ================================================  ==========
Offset   Name          Type  Fields                                            Reset
=======  ============  ====  ================================================  ==========
0x000    ID            RO    31:0 0x56485001                                   0x56485001
0x004    BUILD         RO    11:0 MAX_ROW_LEN, 21:16 COUNT_W                   build
0x008    CTRL          RW    0 ENABLE, 1 FORCE_RAW                             0
0x00C    ROW_LEN       RW    11:0, from 2 to MAX_ROW_LEN                       128
0x010    STATUS        RO    0 VIEW_OPEN, 1 DROPPING, 2 OUTPUT_EMPTY, 3 IDLE   0xC
0x100    IRQ_STATUS    W1C   11:0, bit i set by event i                        0
0x104    IRQ_ENABLE    RW    11:0                                              0
0x200    COUNT_0 to    WC    saturating count of event i at ``0x200 + 4 i``,   0
         COUNT_11            in bits COUNT_W-1:0. Any write clears it, and a
                             read does not.
=======  ============  ====  ================================================  ==========

A write of ``ROW_LEN`` outside 2 to ``MAX_ROW_LEN`` is refused with ``pslverr`` and the
register keeps its value. Bits 31:12 of the written value take part in the range check,
so a value of 0x1000 or more is refused.

=============  =======================================================================
STATUS bit     Meaning
=============  =======================================================================
VIEW_OPEN      The input is inside a view
DROPPING       The open view is being dropped
OUTPUT_EMPTY   The output buffer holds no word
IDLE           Every beat accepted for a compressed view has passed the packer and
               the output buffer is empty. The bits of an open view can still wait
               in the packer, and a dropped view leaves IDLE set.
=============  =======================================================================

Events
------

Each event has a saturating counter and an interrupt status bit with the same index. A
status bit is set when its event occurs and cleared by writing 1 to it. An event that
occurs in the cycle of the clearing write sets the bit again. A counter that is written
in the cycle of its event is cleared and then counts the event, so it reads 1. A counter
stops at all ones.

=====  =============  =================================================================
Index  Event          Occurs
=====  =============  =================================================================
0      VIEW_IN        at each header accepted
1      PACKET_OUT     at each final word sent on ``m_axis``
2      VIEW_DROPPED   at each view opened while ``CTRL.ENABLE`` is 0
3      NO_TRAILER     at each view closed by a header
4      LONG           at each view closed at the sample limit
5      ORPHAN         for each beat dropped outside a view
6      SAMPLE_IN      for each sample of a compressed view
7      WORD_OUT       for each word sent on ``m_axis``
8      ESCAPE         for each sample coded with the escape
9      BLOCK_ZERO     for each block coded as ZERO
10     BLOCK_RAW      for each block coded as RAW
11     BLOCK_RICE     for each block coded with a Rice option
=====  =============  =================================================================

Short blocks count as blocks. Once the block is idle, ``VIEW_IN = PACKET_OUT +
VIEW_DROPPED``.

Where requests meet
-------------------

=================================================  ====================================
Meeting                                            Outcome
=================================================  ====================================
``ROW_LEN``, ``CTRL.FORCE_RAW`` or                 The header keeps the old value. A
``CTRL.ENABLE`` written in the cycle of a          header in any later cycle takes the
header's handshake                                 new one.
A header closes an open view while the output      The header is accepted when
stalls                                             ``s_axis_tready`` is high. Ready then
                                                   stays low until there is room for the
                                                   header's own word. Nothing is lost.
A sample beyond the limit while the output stalls  As above. The sample is an orphan.
A counter written in the cycle of its event        Cleared, then counts the event: 1
An interrupt status bit cleared in the cycle of    The bit stays set
its event
A refused ``ROW_LEN`` write                        No change, ``pslverr``
=================================================  ====================================
