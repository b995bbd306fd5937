Photon-counting correction engine interface specification
=========================================================

The photon-counting correction engine (``vhc_pcd_top``) corrects the counts of a
photon-counting detector for pile-up and charge sharing, one pixel per clock at 480 MHz.
Every pixel counts photons above four energy thresholds in every view. The block scales
each count by a rate-dependent factor read from a per-threshold curve, replaces the
counts of invalid pixels from their row neighbours, and applies two 4x4 matrices to the
pixel and to the sum of its four neighbours. Software computes every table value from
calibration scans and loads it through the register port. The block never divides.

This document states what is visible at the ports and registers, and gives every
arithmetic step exactly, so that a model written from it is bit-exact. Where a behaviour
is not stated here, the order of events is free and a testbench must accept any order.

Parameters
----------

===============  =====================  =======  ============================================
Parameter        Values                 Default  Meaning
===============  =====================  =======  ============================================
``MAX_ROW_LEN``  power of two, 8 to     512      Largest ``ROW_LEN``. The stencil's pixel
                 2,048                           ring holds 2 x ``MAX_ROW_LEN`` + 128 pixels
``MAX_PIXELS``   power of two, 2        16,384   Largest ``ROW_LEN`` x ``NUM_ROWS``, and the
                 ``MAX_ROW_LEN`` to              depth of the pixel table
                 65,536
``COUNT_W``      8 to 32                32       Width of the event counters. The product uses
                                                 32, and tests use a smaller width to reach
                                                 saturation.
===============  =====================  =======  ============================================

Ports
-----

All ports are synchronous to ``clk``. Every AXI and APB signal follows the AMBA
specifications unless this document says otherwise.

=================  ===  =====  ============================================================
Port               Dir  Width  Description
=================  ===  =====  ============================================================
``clk``            in   1      The only clock, 480 MHz in the product
``rst_n``          in   1      Asynchronous reset, active low. Deassertion is synchronized
                               inside the block.
``irq``            out  1      Level interrupt, high while any enabled interrupt status bit
                               is set. It follows the status and enable bits one cycle
                               later.
``s_axis_tvalid``  in   1      Input stream from the detector link
``s_axis_tready``  out  1
``s_axis_tdata``   in   64     Header, pixel or trailer beat
``s_axis_tuser``   in   1      High on a header beat
``s_axis_tlast``   in   1      High on a trailer beat
``m_axis_tvalid``  out  1      Output stream
``m_axis_tready``  in   1
``m_axis_tdata``   out  128    Header, pixel or trailer beat
``m_axis_tuser``   out  1      High on a header beat
``m_axis_tlast``   out  1      High on a trailer beat
``psel``           in   1      APB4 register port
``penable``        in   1
``pwrite``         in   1
``paddr``          in   12     Byte address, bits 1:0 ignored
``pwdata``         in   32
``pstrb``          in   4      A write with ``pstrb`` other than 4'hF is not performed and
                               gets ``pslverr``
``pprot``          in   3      Ignored
``prdata``         out  32
``pready``         out  1      Every access completes in its second access cycle, except
                               an access to the table group (``0x024`` to ``0x03C``), which
                               completes within its eighth
``pslverr``        out  1      Set for a refused access (see Registers)
=================  ===  =====  ============================================================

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
outputs fitting in one cycle of ``clk`` with the port delays of the constraints.

Reset returns every register to its reset value, clears the counters and the interrupt
status, empties every buffer and closes any open view without output. A view that was
partly sent on ``m_axis`` is cut off: its trailer never comes, and the next beat after
reset is a header. Both table sets become not valid, set 0 becomes the active set and a
pending swap is dropped. Table contents are not cleared. A transfer offered in the first
cycle in which a port is ready again is served normally.

Input stream
------------

A view is a header beat, pixel beats in raster order and a trailer beat. A beat with
``s_axis_tuser`` high is a header, whatever ``s_axis_tlast`` says. A beat with
``s_axis_tlast`` high and ``s_axis_tuser`` low is a trailer. Any other beat is a pixel.

=============  ==========  ================================================================
Beat           Bits        Field
=============  ==========  ================================================================
Header         31:0        VIEW, the view number
Header         63:32       Detector status word, carried unchanged
Pixel          16 b + 15   Count C_b of threshold b (b = 0 to 3), C0 the lowest threshold
               to 16 b
Trailer        31:0        CRC-32 of every earlier beat of the view, header included
Trailer        63:32       Ignored
=============  ==========  ================================================================

The CRC is the CRC-32 of IEEE 802.3 (reflected polynomial 0xEDB88320, initial value all
ones, final inversion) over the bytes of each beat, least significant byte first, beats
in order. The pixel beats of a long view that are dropped are included.

Framing
~~~~~~~

A header opens a view. ``ROW_LEN``, ``NUM_ROWS``, ``RATE_SCALE``, ``CTRL.ENABLE`` and the
table set are taken in the cycle of the header's handshake and hold for the whole view.

=============================================  ==========================================
Input                                          Outcome
=============================================  ==========================================
Header while ``CTRL.ENABLE`` is 1              Opens a view, event VIEW_IN
Header while ``CTRL.ENABLE`` is 0              Opens a dropped view: the view's beats are
                                               accepted and none leaves. Event
                                               VIEW_DROPPED.
Pixel in a view, fewer than ROW_LEN x          Pixel p of the view, row p / ROW_LEN,
NUM_ROWS before it                             column p mod ROW_LEN. Event PIXEL_IN.
Pixel in a view beyond ROW_LEN x NUM_ROWS      Dropped, included in the CRC, counted in
                                               the trailer's DROPPED field
Trailer in a view                              Closes the view
Header while a view is open                    Closes the open view as unterminated, then
                                               opens the next view. ``s_axis_tready`` is
                                               low for one cycle after the header's
                                               handshake.
Pixel or trailer with no open view             Dropped, event ORPHAN
=============================================  ==========================================

A view with fewer pixels than ``ROW_LEN`` x ``NUM_ROWS`` at its close is short. A view
with dropped pixels is long. Each view that is closed reports its status in its output
trailer:

==============  ===========================================================================
Status bit      Set when
==============  ===========================================================================
0 CRC_ERROR     The trailer's CRC differs from the computed CRC. Event CRC_ERROR.
1 GAP           The CRC is good, an earlier view since reset had a good CRC, and VIEW is
                not the VIEW of the last view with a good CRC plus 1 (modulo 2^32). Event
                GAP.
2 SHORT         The view is short. Event SHORT.
3 LONG          The view is long. Event LONG.
4 UNTERMINATED  A header closed the view. Event UNTERMINATED. An unterminated view has no
                CRC result, so CRC_ERROR and GAP are 0 and it does not count as a view
                with a good CRC.
5 NO_CAL        The view's table set was not valid at its header
==============  ===========================================================================

Dropped views report nothing and their CRC is not checked.

Corrections
-----------

Every step below is integer arithmetic. A shift right is a floor division by a power of
two, also for negative values.

Counter checks
~~~~~~~~~~~~~~

A pixel is saturated when any C_b is 65,535, and out of order when C_b < C_(b+1) for any
b from 0 to 2.

Rate index
~~~~~~~~~~

The pixel table entry of pixel p gives DEAD_TIME (12 bits, unsigned) and BAD. The rate
index is

  u = (C0 x DEAD_TIME x RATE_SCALE) >> 24

with the 44-bit product kept whole. The rate is out of range when u >= 2^16. Otherwise
the segment is j = u >> 8 and the fraction f = u mod 256.

Pile-up factor
~~~~~~~~~~~~~~

Segment j of the curve of threshold b gives a base K_b (18 bits, unsigned, 16 fraction
bits) and a step D_b (18 bits, two's complement, 16 fraction bits). The factor, with 24
fraction bits, is

  k_b = clamp(K_b x 2^8 + D_b x f, 0, 2^26 - 1)

and the corrected count, with 11 fraction bits (29 bits unsigned), is

  C'_b = (C_b x k_b + 2^12) >> 13

When the rate is out of range, k_b and C'_b are not formed, because the pixel is
invalid.

Validity
~~~~~~~~

A pixel is invalid when any of these holds, and each cause sets its flag and counts its
event, whichever others hold too:

=============  ====================================  ===========
Cause          Condition                             Event
=============  ====================================  ===========
BAD            BAD is set in its pixel table entry   BAD
SATURATED      saturated counter                     SATURATED
ORDER          threshold order broken                ORDER
RANGE          rate out of range                     RANGE
=============  ====================================  ===========

Repair
~~~~~~

An invalid pixel's C' values are replaced from its left and right neighbours in the same
row that are valid. The neighbours' own C' values are used, never repaired ones. Pixel
(r, c) has the left neighbour (r, c - 1) when c > 0, and the right neighbour
(r, c + 1) when c + 1 < ROW_LEN and that pixel was received.

==================  ============================================  =====================
Valid neighbours    Replacement C'_b                              Flag
==================  ============================================  =====================
both, a and b       (a_b + b_b + 1) >> 1                          INTERPOLATED
one, a              a_b                                           INTERPOLATED
none                0                                             UNRECOVERED, event
                                                                  UNRECOVERED
==================  ============================================  =====================

The value after this step is the pixel's final C'. A valid pixel's final C' is its own.

Neighbour sum
~~~~~~~~~~~~~

The neighbours of pixel (r, c) for the sum are left (r, c - 1), right (r, c + 1), above
(r - 1, c) and below (r + 1, c). A neighbour is missing when it lies outside the view's
geometry (c = 0, c = ROW_LEN - 1, r = 0 or r = NUM_ROWS - 1), when it was not received
because the view is short, or when it is unrecovered. Then

  S_b = sum over the four neighbours of their final C'_b, with each missing neighbour
  replaced by the pixel's own final C'_b

and the pixel gets the SUBSTITUTED flag when any neighbour was missing. S_b has 31 bits.

Matrix
~~~~~~

The coefficient set gives M and K, each a 4x4 matrix of 16-bit two's complement values
with 14 fraction bits (so from -2 to 2 - 2^-14). For each output b

  A_b = sum over i of M[b][i] x C'_i  -  sum over i of K[b][i] x S_i

  y_b = sat24((A_b + 2^20) >> 21)

where sat24 limits the value to -2^23 to 2^23 - 1. y_b is a two's complement count with
4 fraction bits. When any y_b is limited, the pixel gets the CLIPPED flag and event
CLIPPED counts it once.

Calibration identity
~~~~~~~~~~~~~~~~~~~~

While the view's table set is not valid, the block uses DEAD_TIME = 0, BAD = 0,
k_b = 2^24 (so C'_b = C_b x 2^11), M = I and K = 0, so y_b = 16 C_b, and every pixel gets
the NO_CAL flag. Saturated and out-of-order pixels are still invalid.

Accuracy
~~~~~~~~

A float64 evaluation of the same equations with the same table values forms k_b, C'_b,
the repair mean, S_b and y_b without the shifts, rounding or limits (the clamp of k_b and
the saturation of y_b are kept). The integer result differs from it by at most 0.82 of
an output LSB (2^-4):

- C'_b is rounded to nearest, so its error is at most e = 2^-12.
- A repair mean adds one more rounding to the mean of two values with error e, so a
  final C' has error at most 2e. S_b therefore has error at most 8e.
- With \|M[b][i]\| and \|K[b][i]\| at most 2, the error of A_b / 2^25 is at most
  4 x 2 x 2e + 4 x 2 x 8e = 80e = 0.0195, or 0.3125 LSB.
- The final rounding adds at most 0.5 LSB, so the sum is at most 0.8125 LSB.

Output stream
-------------

Every beat of an accepted view leaves exactly once, in input order: the header, one beat
per pixel received within the limit, and the trailer. A view closed by a header gets a
trailer beat. Dropped views and orphan beats leave nothing.

=============  ==========  ================================================================
Beat           Bits        Field
=============  ==========  ================================================================
Header         63:0        The input header beat
Header         79:64       ROW_LEN of the view
Header         95:80       NUM_ROWS of the view
Header         127:96      TABLE_ID of the view's table set
Pixel          24 b + 23   y_b (b = 0 to 3)
               to 24 b
Pixel          111:96      C0 as received
Pixel          127:112     Flags
Trailer        7:0         Status (see Framing)
Trailer        31:8        0
Trailer        63:32       PIXELS, the number of pixel beats of the view that left
Trailer        95:64       DROPPED, the number of pixel beats dropped past the limit,
                           stopping at 2^32 - 1
Trailer        127:96      VIEW, from the view's header
=============  ==========  ================================================================

=====  ==============  ====================================================================
Flag   Name            Set when
=====  ==============  ====================================================================
0      BAD             BAD is set in the pixel's table entry
1      SATURATED       a counter reads 65,535
2      ORDER           the threshold order is broken
3      RANGE           the rate is out of range
4      INTERPOLATED    the pixel is invalid and was replaced from a neighbour
5      UNRECOVERED     the pixel is invalid and no neighbour was valid
6      SUBSTITUTED     a neighbour of the sum was missing
7      CLIPPED         a y_b was limited
8      NO_CAL          the view's table set was not valid
15:9                   0
=====  ==============  ====================================================================

Flow control and performance
----------------------------

The block never drops a beat that it has accepted. Backpressure from the output stops at
``s_axis_tready``. The detector link delivers at most one beat a cycle and at most
0.8 W + 256 beats in any window of W cycles. A header that closes an open view counts as
two beats of the window, because it makes two output beats, the closing trailer and the
header. A run of beats in consecutive cycles therefore counts at most 1,280 beats. The
throughput and latency figures below hold while the input keeps to this envelope.

Throughput. With ``m_axis_tready`` low in at most 10% of cycles at random,
``s_axis_tready`` is high in every cycle and no view is lost, at ``MAX_ROW_LEN``. The
output of a row leaves when the row below it arrives, and the last row of a view leaves
at its trailer, at one beat a cycle. The headers and trailers of views that arrive while
a row drains, and the outputs of views shorter than a row, follow it at one beat a
cycle. At the end of a full-rate input run the block can therefore hold up to one row of
beats in the stencil that have not yet reached the output buffer, and up to 64 more items
in the stencil's input FIFO and the units ahead of it. It passes them on at one beat a
cycle while the input delivers 0.8. Output demand runs at the full rate for at most the
run plus the time to pay out those beats, 1,280 + 576 / 0.2 = 4,160 cycles, while the
output drains 0.9 beats a cycle. The backlog grows by at most 0.1 x 4,160 = 416 beats, and
about 60 more with random stalls, which the 512-entry output buffer holds. Under longer
output stalls ``s_axis_tready`` goes low and nothing is lost.

Latency. Beats leave in input order, so a view's trailer beat also waits for every beat
of an earlier view that is still inside the block. Let H be the number of output beats of
earlier views that leave after the handshake of the view's header, and let R be the
largest ``ROW_LEN`` of the view and of the earlier views whose beats H counts. While
``m_axis_tready`` has been high in every cycle since that handshake, the view's trailer
beat leaves within R + 64 + H cycles of the trailer's handshake. R covers an earlier
view with a longer row, because its last row leaves only once its trailer has reached
the stencil, and the output can wait for that row after the view's header. H is 0 when
every beat of earlier views has left by the header's handshake, and the bound is then
``ROW_LEN`` + 64 cycles. Output stalls and runs of ``s_axis_tready`` low leave such a
backlog, and it shrinks only in cycles in which the input delivers no beat.

Table sets
----------

The block has two table sets, each a pixel table, four rate curves, the coefficients M
and K and a TABLE_ID. One set is active and the other is the shadow. Every view uses
the set that was active at its header, until its trailer beat has left, so a swap never
changes the tables of a view in progress.

Software writes and reads only the shadow set, through the table port. Any write to the
shadow (``TABLE_DATA`` or ``TABLE_ID``) clears its valid bit, and software sets it with
``TABLE_VALID`` once the upload is complete. A write of 1 to ``SWAP`` requests a swap.
The request is pending until the next header's handshake, which takes it: that view and
every later one use the new active set. The old active set becomes the shadow, and it is
busy from that handshake until the last item of every view that used it has been
corrected, and for at least four cycles. The busy state ends no later than the handshake
of the last such view's trailer beat on ``m_axis``, or four cycles after the swap when no
view that used the set is in flight.

Refusals keep one set from being written while a view can still read it:

=====================================================  ====================================
Request                                                Refused (``pslverr``, event REFUSED)
=====================================================  ====================================
``SWAP``                                               while the shadow is not valid or is
                                                       busy
``TABLE_DATA`` write or read, ``TABLE_ID`` write,      while the shadow is busy or a swap
``TABLE_VALID`` write                                  is pending
=====================================================  ====================================

A refused request changes nothing. A second ``SWAP`` while one is pending is accepted and
changes nothing, and a write of 0 to ``SWAP`` is never refused and changes nothing. An
access to the table group is refused or not, and takes effect, in its first access cycle
(the first with ``penable`` high), and the meeting rules below count that cycle as the
cycle of the access. An accepted ``SWAP`` becomes pending at the end of the cycle in
which it completes.

Table port
~~~~~~~~~~

``TABLE_SEL`` selects the table, ``TABLE_ADDR`` the 32-bit word in it, and ``TABLE_DATA``
reads or writes that word of the shadow set, then adds 1 to ``TABLE_ADDR``. An access
to an address at or beyond the table's size is refused with ``pslverr`` and leaves
``TABLE_ADDR`` as it is. Unused bits read 0 and are ignored on write.

=========  ===========  ==================  =================================================
TABLE_SEL  Table        Words               Word a
=========  ===========  ==================  =================================================
0          Pixel        ``MAX_PIXELS``      pixel a: 11:0 DEAD_TIME, 12 BAD
1          Curve        2,048               segment a >> 3, threshold (a >> 1) mod 4,
                                            bits 17:0 hold K when a is even and D when a is
                                            odd
2          Coefficient  32                  M[b][i] at a = 4 b + i, K[b][i] at
                                            a = 16 + 4 b + i, bits 15:0
=========  ===========  ==================  =================================================

A curve segment is stored whole. Writes to curve words are collected in one staging
register of seven words, indexed by a mod 8, whatever segment they were written for. A
write to a word with a mod 8 = 7 stores the segment a >> 3 from the staging register and
the written value. A staging word never written since reset is 0. Software therefore
writes the eight words of a segment in order. A curve read returns the stored segment's
word and leaves the staging register as it is.

Registers
---------

Every register is 32 bits wide at a word address. Reserved bits read 0 and are ignored
on write. An access to an address that is not in the table gets ``pslverr``, a write to
it changes nothing and a read returns 0. A write to an RO register changes nothing and
gets no error. RW registers read back what was written, within their fields. A WC
register is cleared by any write. Every access that gets ``pslverr`` counts event
REFUSED.

=======  ================  ====  ==============================================  ===========
Offset   Name              Type  Fields                                          Reset
=======  ================  ====  ==============================================  ===========
0x000    ID                RO    31:0 0x56484401                                 0x56484401
0x004    MAX_ROW_LEN       RO    15:0 ``MAX_ROW_LEN``                            build
0x008    MAX_PIXELS        RO    16:0 ``MAX_PIXELS``                             build
0x010    CTRL              RW    0 ENABLE                                        0
0x014    STATUS            RO    see below                                       0x1
0x018    ROW_LEN           RW    15:0                                            MAX_ROW_LEN
0x01C    NUM_ROWS          RW    15:0                                            MAX_PIXELS /
                                                                                 MAX_ROW_LEN
0x020    RATE_SCALE        RW    15:0                                            0
0x024    TABLE_ID          RW    31:0, the shadow set's TABLE_ID                 0
0x028    ACTIVE_TABLE_ID   RO    31:0, the active set's TABLE_ID                 0
0x02C    SWAP              WO    0 write 1 to request a swap, reads 0            0
0x030    TABLE_SEL         RW    1:0                                             0
0x034    TABLE_ADDR        RW    15:0                                            0
0x038    TABLE_DATA        RW    see Table port                                  0
0x03C    TABLE_VALID       RW    0 VALID, the shadow set's valid bit             0
0x100    IRQ_STATUS        W1C   17:0, bit i set by event i                      0
0x104    IRQ_ENABLE        RW    17:0                                            0
0x200    COUNT_0 to        WC    saturating count of event i at ``0x200 + 4 i``  0
         COUNT_17                in bits COUNT_W-1:0. Any write clears it, and
                                 a read does not.
=======  ================  ====  ==============================================  ===========

A write of ``ROW_LEN`` outside 2 to ``MAX_ROW_LEN``, of ``NUM_ROWS`` below 1, or of either
that makes ``ROW_LEN`` x ``NUM_ROWS`` larger than ``MAX_PIXELS``, is refused, and so is a
write to ``TABLE_SEL`` whose bits 1:0 are 3, whatever its other bits. Bits 31:16 of a
written ``ROW_LEN`` or ``NUM_ROWS`` take part in the check. ``RATE_SCALE`` bits 31:16 are
ignored. A write with a partial ``pstrb`` is
refused at every address, read-only ones included.

==============  ===========================================================================
STATUS bit      Meaning
==============  ===========================================================================
0 IDLE          No view is open, no item is in flight and the output buffer is empty
1 SWAP_PENDING  A swap is requested and waits for a header
2 SHADOW_BUSY   The shadow set is still used by a view in flight
3 ACTIVE_VALID  The active set is valid
4 SHADOW_VALID  The shadow set is valid
5 VIEW_OPEN     The input is inside a view
6 ACTIVE_SET    The number (0 or 1) of the active set
==============  ===========================================================================

Events
------

Each event has a saturating counter and an interrupt status bit with the same index. A
status bit is set when its event occurs and cleared by writing 1 to it. An event that
occurs in the cycle of the clearing write sets the bit again. A counter that is written
in the cycle of its event is cleared and then counts the event, so it reads 1. A counter
stops at all ones. Events are counted a few cycles after they occur at the ports.

=====  ============  ========================================================================
Index  Event         Occurs
=====  ============  ========================================================================
0      VIEW_IN       at each header that opens a view while ENABLE is 1
1      VIEW_OUT      at each trailer beat sent on ``m_axis``
2      VIEW_DROPPED  at each header that opens a view while ENABLE is 0
3      CRC_ERROR     at each view with status CRC_ERROR
4      GAP           at each view with status GAP
5      SHORT         at each view with status SHORT
6      LONG          at each view with status LONG
7      UNTERMINATED  at each view with status UNTERMINATED
8      ORPHAN        for each beat dropped outside a view
9      PIXEL_IN      for each pixel of an accepted view within the limit
10     BAD           for each pixel with flag BAD
11     SATURATED     for each pixel with flag SATURATED
12     ORDER         for each pixel with flag ORDER
13     RANGE         for each pixel with flag RANGE
14     UNRECOVERED   for each pixel with flag UNRECOVERED
15     CLIPPED       for each pixel with flag CLIPPED
16     SWAP          at each swap taken
17     REFUSED       for each access that gets ``pslverr``
=====  ============  ========================================================================

Once the block is idle, ``VIEW_IN = VIEW_OUT``.

Where requests meet
-------------------

=================================================  ==========================================
Meeting                                            Outcome
=================================================  ==========================================
``CTRL``, ``ROW_LEN``, ``NUM_ROWS`` or             The header keeps the old value. A header
``RATE_SCALE`` written in the cycle of a           in any later cycle takes the new one.
header's handshake
``SWAP`` completing in the cycle of a header's     The header does not take it, and the
handshake                                          swap waits for the next header
A table write in the cycle in which a header       Refused, because the swap is pending in
takes a pending swap                               that cycle
A table write after the swap is taken, while the   Refused, because the shadow is busy
old set is in use
A table write after the swap is taken, with no     Refused in the first four cycles after
view in flight                                     the header's handshake, then served. It
                                                   writes the new shadow, the old active
                                                   set.
``SWAP`` while the shadow is busy                  Refused
A header that closes an open view                  The header is accepted, then
                                                   ``s_axis_tready`` is low for one cycle
                                                   while the closing trailer is passed on
A counter written in the cycle of its event        Cleared, then counts the event: 1
An interrupt status bit cleared in the cycle of    The bit stays set
its event
Reset in mid-view                                  See Reset
=================================================  ==========================================
