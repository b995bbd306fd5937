Vihren-CAL interface specification
==================================

Vihren-CAL corrects the detector samples of a CT data acquisition chip. It takes one
20-bit sample per clock from an AXI4-Stream input, subtracts a channel offset and a
slice offset, multiplies by a slice gain and a channel gain, rounds and saturates the
result to a signed 24-bit value and sends it out on an AXI4-Stream output together with
per-sample flags. Bad channels are replaced by interpolation along their detector row.
You load the correction tables over a 64-bit AXI4 slave, or let the block build them
from dark and flat frames, and you control the block over APB4.

This document states what is visible at the ports and registers. Where a behaviour is
not stated here, the order of events is free and a testbench must accept any order.

Builds and parameters
---------------------

=============  ==========  ===========================================================
Parameter      Values      Meaning
=============  ==========  ===========================================================
``NUM_SETS``   1, 2        Table sets. 1 is the SE build (``vhc_se``), 2 the DE build
                           (``vhc_de``).
``NUM_CONV``   2 to 512,   Converters. The product has 512. Smaller values shorten
               even        the view for tests and reduced-size layout.
=============  ==========  ===========================================================

Every other size follows from ``NUM_CONV``:

==========================  =======================================================
Quantity                    Rule
==========================  =======================================================
Channels per view           ``NUM_CHAN = 64 * NUM_CONV`` (32,768 in the product)
Channel c                   the c-th sample beat of a view, counting from 0
Converter, local channel    ``c / 64``, ``c mod 64``
Slice of channel c, view v  ``(c + v) mod 8``, where v is the header's view number
Row, column                 ``c / 128``, ``c mod 128``
Shielded channels           local channels 0 and 1 of every converter
Charge-injection channel    local channel 63 of every converter
==========================  =======================================================

The reference channels are ordinary channels in the stream and in the tables.

Ports
-----

All ports are synchronous to ``clk``. Every AXI and APB signal follows the AMBA
specifications unless this document says otherwise.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

=========  ===  =====  =======================================================
Port       Dir  Width  Description
=========  ===  =====  =======================================================
``clk``    in   1      The only clock, 480 MHz in the product.
``rst_n``  in   1      Asynchronous reset, active low. Deassertion is
                       synchronized inside the block.
``irq``    out  1      Level interrupt, high while any enabled interrupt status
                       bit is set.
=========  ===  =====  =======================================================

AXI4-Stream input
~~~~~~~~~~~~~~~~~

=================  ===  =====  ===================================================
Port               Dir  Width  Description
=================  ===  =====  ===================================================
``s_axis_tvalid``  in   1
``s_axis_tready``  out  1
``s_axis_tdata``   in   32     Header, sample or trailer word
``s_axis_tuser``   in   1      High on a header beat
``s_axis_tlast``   in   1      High on a trailer beat
=================  ===  =====  ===================================================

AXI4-Stream output
~~~~~~~~~~~~~~~~~~

=================  ===  =====  ===================================================
Port               Dir  Width  Description
=================  ===  =====  ===================================================
``m_axis_tvalid``  out  1
``m_axis_tready``  in   1
``m_axis_tdata``   out  32     Header, corrected sample or trailer status word
``m_axis_tuser``   out  1      High on a header beat
``m_axis_tlast``   out  1      High on a trailer beat
=================  ===  =====  ===================================================

APB4 register port
~~~~~~~~~~~~~~~~~~

===========  ===  =====  =========================================================
Port         Dir  Width  Description
===========  ===  =====  =========================================================
``psel``     in   1
``penable``  in   1
``pwrite``   in   1
``paddr``    in   12     Byte address, bits 1:0 ignored
``pwdata``   in   32
``pstrb``    in   4      A write with ``pstrb`` other than 4'hF is not performed
                         and gets ``pslverr``
``pprot``    in   3      Ignored
``prdata``   out  32
``pready``   out  1      One wait state: every access completes in its second
                         access cycle
``pslverr``  out  1      Set for an address outside the register map and for a
                         write with a partial ``pstrb``
===========  ===  =====  =========================================================

AXI4 table port
~~~~~~~~~~~~~~~

The table port is an AXI4 slave with 24-bit addresses, 64-bit data and 4-bit IDs. It
has the five channels with the signals below. ``AxLOCK``, ``AxCACHE``, ``AxPROT``,
``AxQOS`` and ``AxREGION`` are not present, and the slave behaves as if they were zero.

==================================================  ===  ====================
Port                                                Dir  Width
==================================================  ===  ====================
``s_axi_awid``, ``s_axi_awaddr``, ``s_axi_awlen``,  in   4, 24, 8, 3, 2
``s_axi_awsize``, ``s_axi_awburst``
``s_axi_awvalid`` / ``s_axi_awready``               in   1 / out 1
``s_axi_wdata``, ``s_axi_wstrb``, ``s_axi_wlast``   in   64, 8, 1
``s_axi_wvalid`` / ``s_axi_wready``                 in   1 / out 1
``s_axi_bid``, ``s_axi_bresp``                      out  4, 2
``s_axi_bvalid`` / ``s_axi_bready``                 out  1 / in 1
``s_axi_arid``, ``s_axi_araddr``, ``s_axi_arlen``,  in   4, 24, 8, 3, 2
``s_axi_arsize``, ``s_axi_arburst``
``s_axi_arvalid`` / ``s_axi_arready``               in   1 / out 1
``s_axi_rid``, ``s_axi_rdata``, ``s_axi_rresp``,    out  4, 64, 2, 1
``s_axi_rlast``
``s_axi_rvalid`` / ``s_axi_rready``                 out  1 / in 1
==================================================  ===  ====================

Reset
-----

The block has one clock domain and one reset. From the second rising edge of ``clk``
at which ``rst_n`` is low until two cycles after ``rst_n`` rises, while the deassertion
is synchronized, the block accepts no transfer on any port: ``s_axis_tready``,
``s_axi_awready``, ``s_axi_wready`` and ``s_axi_arready`` are low, ``pready`` is low,
and ``m_axis_tvalid``, ``s_axi_bvalid`` and ``s_axi_rvalid`` are low. ``irq`` is low.

The first rising edge of ``clk`` at which ``rst_n`` is low is not covered. ``rst_n``
clears the block asynchronously and can fall just before that edge, before the clear
has reached the output flops, so at that edge an output can still hold its value from
before the reset or be changing. A neighbour must not rely on the outputs at the first
edge, and the outcome of a transfer that appears to complete there is undefined. The
guarantee rests on the path from ``rst_n`` through the asynchronous clears to these
outputs fitting in one cycle of ``clk`` with the port delays of the constraints, which
the layout report checks at both corners. A testbench that starts from random state
checks the outputs from the second edge on.

Reset returns every piece of control state to its reset value. The FIFOs are emptied,
so a view in progress is lost without a trailer and without being counted. Every
register takes the reset value of the register map, the counters and interrupt status
are cleared, every bank pointer points to bank 0, every bank complete bit and every
valid bit is clear, captures and the tracker are idle and own nothing, and no swap is
pending. The table, accumulator and history memories are not cleared. Nothing reads
them before it has written them, because a table whose valid bit is clear reads as
identity.

A transfer offered in the first cycle in which a port is ready again is served
normally.

Input stream
------------

View framing
~~~~~~~~~~~~

A view is a header beat, ``NUM_CHAN`` sample beats and a trailer beat. A beat with
``s_axis_tuser`` high is a header whatever ``s_axis_tlast`` is. A beat with
``s_axis_tlast`` high and ``s_axis_tuser`` low is a trailer. Every other beat is a
sample.

Header word:

=====  =========  ================================================================
Bits   Field      Description
=====  =========  ================================================================
15:0   VIEW       View number, incrementing by one per view and wrapping at 2^16
16     KV         kV tag. In DE it selects the table set (0 or 1). Ignored in SE.
31:17  reserved   Ignored, and covered by the CRC
=====  =========  ================================================================

Sample word:

=====  =========  ================================================================
Bits   Field      Description
=====  =========  ================================================================
19:0   CODE       Unsigned converter code
22:20  TAG        Slice that converted the sample, as reported by the converter
31:23  reserved   Ignored, and covered by the CRC
=====  =========  ================================================================

Trailer word: the CRC-32 of the view's header beat and every sample beat that followed
it, including samples that were dropped as extra. Each beat enters the CRC as four
bytes, least significant byte first. The CRC is the IEEE 802.3 CRC-32: polynomial
0x04C11DB7 in reflected form (0xEDB88320), initial value 0xFFFFFFFF, reflected input
and output, final XOR 0xFFFFFFFF. It equals ``zlib.crc32`` of the little-endian byte
string of the beats.

Framing rules
~~~~~~~~~~~~~

Ingest is either inside a view or outside. The rules below give every case.

.. list-table::
   :header-rows: 1

   * - Beat arrives
     - Result
   * - Header, outside a view
     - Opens a view.
   * - Header, inside a view
     - Closes the open view with status NO_TRAILER (and SHORT or LONG as its sample count says), then opens the new view. The closing trailer is generated by the block. Input ready can be low for one cycle.
   * - Sample, inside a view, with fewer than ``NUM_CHAN`` so far
     - Forwarded as channel c, the number of samples already forwarded in this view.
   * - Sample, inside a view, with ``NUM_CHAN`` already forwarded
     - Dropped. The view gets status LONG.
   * - Trailer, inside a view
     - Closes the view. The CRC is compared. The view is SHORT if it has fewer than ``NUM_CHAN`` samples.
   * - Sample or trailer, outside a view
     - Dropped and counted (ORPHAN).

A view is counted once (VIEW_IN) when it opens and produces exactly one output view: a
header, one beat for each forwarded sample, and one trailer. The only exception is a
view that opens while ``CTRL.ENABLE`` is 0. It is dropped whole and counted
(VIEW_DROPPED), but every check below still runs on it and its events are counted.
``CTRL.ENABLE`` is sampled when a header opens a view.

Checks
~~~~~~

=========================  ==========================================================
Check                      Rule
=========================  ==========================================================
CRC                        At a received trailer, status CRC_ERR is set when the
                           trailer word differs from the CRC of the view. A view
                           closed by a header has no CRC result and CRC_ERR is clear.
View-number gap            Evaluated at a received trailer whose CRC is good, because
                           a corrupted header must not count as a gap. When an
                           expected number is known and VIEW differs from it, the
                           view gets status GAP, GAP is counted once and MISSING is
                           counted by (VIEW - expected) mod 2^16. The expected number
                           then becomes VIEW + 1. After a CRC failure or a view
                           closed without a trailer the expected number, if known,
                           advances by one. After reset no number is expected until
                           the first view with a good CRC.
Same kV twice (DE only)    At a header, when the previous view opened since reset had
                           the same KV. The view gets status KV_SEQ and uses the set
                           of its own tag.
Slice tag                  A sample whose TAG differs from ``(c + v) mod 8`` is flagged
                           TAG_ERR. The block uses the computed slice, not the tag.
Saturation                 A sample with ``CODE >= SAT_LEVEL`` is flagged SAT_IN.
Stuck code                 See below. The sample is flagged STUCK.
=========================  ==========================================================

Stuck detection keeps a history entry per channel: the low 11 bits of the last code and
a run count of 5 bits. There are two history banks. The k-th view opened since reset
(counting from 0, dropped views included) writes bank ``k mod 2`` and reads the other
bank. For each forwarded sample of channel c:

* If the other bank is primed, the previous entry is read from it. A bank is primed
  once a view that forwarded all ``NUM_CHAN`` samples has written it since reset.
* The new run is the previous run plus one (saturating at 31) when the other bank is
  primed and the previous entry's 11 bits equal ``CODE[10:0]``, and 0 otherwise.
* The sample is STUCK when ``STUCK_VIEWS`` is not 0 and the new run is at least
  ``STUCK_VIEWS``.
* The entry ``{CODE[10:0], run}`` is written to the view's own bank.

Dropped extra samples are neither checked nor written. A channel that a short view did
not deliver keeps its older entry in that bank.

Link burst limit
~~~~~~~~~~~~~~~~

The link deserializers spread a view over the view period. In any window of W
consecutive cycles they deliver at most ``185 + 0.82 W`` beats. With the output ready
low in at most 10% of cycles, chosen at random, ``s_axis_tready`` stays high for every
input that keeps this limit. Input beyond the limit gets backpressure and loses
nothing.

Output stream
-------------

Every output view is a header, its samples in channel order and a trailer, and views
leave in the order they arrived. The header word is the input header word unchanged.

Sample word:

=====  =========  ================================================================
Bits   Field      Description
=====  =========  ================================================================
23:0   VALUE      Corrected sample, two's complement
24     SAT_IN     Input code at or above ``SAT_LEVEL``
25     STUCK      Stuck code
26     TAG_ERR    Slice tag differed from the computed slice
27     UNCAL      A table of the view's set was not valid, so identity was used
28     BAD        The flat table marks the channel bad, or its valid gain lies
                   outside [``GAIN_MIN``, ``GAIN_MAX``]
29     SAT_OUT    VALUE was saturated
30     INTERP     VALUE was replaced by interpolation
31     INTERP_F   The channel needed interpolation but had no good neighbour in
                   its row, so VALUE is its own corrected value
=====  =========  ================================================================

Trailer word:

=====  ===========  ==============================================================
Bits   Field        Description
=====  ===========  ==============================================================
0      CRC_ERR      The trailer word did not match the CRC
1      SHORT        Fewer than ``NUM_CHAN`` samples
2      LONG         Extra samples were dropped
3      NO_TRAILER   The view was closed by the next header
4      GAP          View-number gap before this view
5      KV_SEQ       Same kV tag as the previous view (DE)
6      DARK_BANK    Dark bank used by this view
7      FLAT_BANK    Flat bank used by this view
8      SLICE_BANK   Slice bank used by this view
9      SET          Table set used by this view
10     DARK_VALID   The dark table used was valid
11     FLAT_VALID   The flat table used was valid
12     SLICE_VALID  The slice table used was valid
15:13  reserved     Zero
31:16  SAMPLES      Number of sample beats in this output view
=====  ===========  ==============================================================

A view is usable for calibration and tracking when CRC_ERR, SHORT, LONG and
NO_TRAILER are all clear.

Correction arithmetic
---------------------

For sample c of view v with code X, the set is the view's set and the slice is
``s = (c + v) mod 8``. The tables give, for that set:

.. list-table::
   :header-rows: 1

   * - Value
     - Meaning
     - Format
     - Identity
   * - O
     - Channel offset (dark table)
     - unsigned, 24 bits, LSB 2^-4
     - 0
   * - G, B
     - Channel gain and bad flag (flat table)
     - unsigned, 24 bits, LSB 2^-22
     - 2^22, 0
   * - o
     - Slice offset (slice table)
     - signed, 16 bits, LSB 2^-4
     - 0
   * - g
     - Slice gain (slice table)
     - unsigned, 24 bits, LSB 2^-23
     - 2^23

A table whose valid bit is clear gives its identity values, and every reader sees the
same values: the datapath, the capture engines and the tracker. The integer arithmetic
is exact:

.. code-block:: text

   diff   = 16*X - O - o                          (signed, LSB 2^-4)
   scaled = floor((diff * g + 2^20) / 2^21)        (signed, LSB 2^-6)
   full   = floor((scaled * G + 2^27) / 2^28)      (signed, LSB 1)
   VALUE  = min(max(full, -2^23), 2^23 - 1)        SAT_OUT when clipped

``floor`` rounds towards minus infinity, so the additions round half up. A VALUE that
is not saturated is within 1 LSB of the real-valued result
``R = (X - O/16 - o/16) * (g/2^23) * (G/2^22)``, and a saturated one (SAT_OUT set) is
within 1 LSB of R clipped to [-2^23, 2^23 - 1].

BAD is set when the flat table is valid and B is set, or when the flat table is valid,
B is clear and G lies outside [``GAIN_MIN``, ``GAIN_MAX``]. The latter case is counted
(GAIN_CLAMP) for every such sample, because the clamp registers can change after a
table was committed. VALUE is computed with the stored gain in every case.

Tables
------

Sets, banks and formats
~~~~~~~~~~~~~~~~~~~~~~~

Each set has a dark table (O per channel) and a flat table (G and B per channel). There
is one slice table (o and g for each of the eight slices of every converter), and in DE
each of its entries holds both sets. Each of these tables has two banks. At any time
one bank is active and the other is the shadow. The datapath reads only active banks,
and writes go only to shadow banks.

Each bank has a complete bit. A table is valid when its active bank is complete. A
bank becomes complete when a capture pass or a tracker walk has written all of it, or
when you mark the shadow complete with the ``COMPLETE`` register. Any write to a bank by
AXI clears its complete bit (for the slice table, only the complete bit of the written
set's half). The first write of a tracker walk clears the complete bit of the slice
shadow for every set, so a walk that stops before its last converter leaves the shadow
incomplete, and a swap of that shadow clears the slice valid bit.

The slice table keeps its complete bit per set. Each slice bank also has a written bit
per set, which is set by every AXI write to that set's half of the bank and by the
first write of every tracker walk, and cleared only by reset. ``COMPLETE`` marks a set's
half of the slice shadow complete only when that half is written, and a tracker walk
that writes every converter marks both halves complete. The slice table is valid for a
set when the set's half of the active bank is complete. A half that was never written
since reset therefore reads as identity even after the other set's half was uploaded,
marked complete and swapped in. The slice table still has one bank pointer, one owner
and one swap for all sets.

In DE the set of a view is its header's KV bit. In SE the set is always 0.

Table address map
~~~~~~~~~~~~~~~~~

Every table entry occupies one 64-bit word of the AXI address space.

========  ========================================================================
Bits      Field
========  ========================================================================
23        Must be 0
22:20     Region: 0 dark, 1 flat, 2 slice, 3 converter enable mask, others
          undefined
19        Set
18        Bank (the physical bank, 0 or 1, not its role)
17:3      Index: the channel (dark, flat), ``8 * converter + slice`` (slice), or
          the mask word (mask)
2:0       Must be 0
========  ========================================================================

======  ============================================================================
Region  Entry layout of the 64-bit word
======  ============================================================================
Dark    bits 23:0 O. Other bits read 0 and are ignored on write.
Flat    bits 23:0 G, bit 31 B. Other bits read 0 and are ignored on write.
Slice   bits 15:0 o, bits 55:32 g, for the set of address bit 19. Other bits read
        0 and are ignored on write.
Mask    bit b of word w enables the tracker for converter ``64 w + b``. Bits of
        converters at or beyond ``NUM_CONV`` read 0. Set and bank bits must be 0.
        Reset value: every converter enabled.
======  ============================================================================

An address is undefined when bit 23 or bits 2:0 are set, the region is 4 to 7, the set
is ``NUM_SETS`` or more, the index is at or beyond the table's size (``NUM_CHAN``,
``8 * NUM_CONV`` or ``ceil(NUM_CONV / 64)``), or bits 19:18 are not 0 in the mask
region.

AXI transactions
~~~~~~~~~~~~~~~~

The slave serves one burst at a time. When a write and a read address are both
waiting, the one accepted first is served first, and when both arrive in the same
cycle the write goes first. A burst is served beat by beat, and each beat is decoded at
its own address (start address plus 8 per beat).

.. list-table::
   :header-rows: 1

   * - Case
     - Response
   * - ``AxBURST`` not INCR or ``AxSIZE`` not 3
     - SLVERR for every beat, nothing written, read data zero
   * - Beat at an undefined address
     - DECERR for that beat, nothing written, read data zero
   * - Write beat with ``WSTRB`` other than 8'hFF
     - SLVERR, nothing written
   * - Write to an active bank
     - SLVERR, nothing written
   * - Write to a shadow owned by a capture or the tracker
     - SLVERR, nothing written
   * - Write to a shadow with a swap pending
     - SLVERR, nothing written
   * - Flat write with G outside [``GAIN_MIN``, ``GAIN_MAX``]
     - OKAY. The entry is stored with B set and counted (AXI_GAIN_BAD).
   * - Any other write
     - OKAY, written
   * - Any read
     - OKAY with the stored entry, which is the raw memory content, not identity

A write burst gets one response, the worst of its beats (DECERR over SLVERR over
OKAY). A read burst gets a response per beat. Every beat answered with SLVERR or
DECERR is counted (AXI_ERROR).

Where two requesters meet on one table memory, the outcome is fixed:

===================================  =============================================
Meeting                              Outcome
===================================  =============================================
AXI read of an active bank and the   The datapath reads. The AXI read waits for a
datapath                             cycle in which the datapath does not read that
                                     memory (see Read wait below).
AXI read of an active bank and a     They take turns in the cycles that the datapath
capture's prior read or the          leaves free. When both wait in such a cycle,
tracker's slice read                 the one that was not served in the last such
                                     cycle with both waiting goes first.
AXI read of a shadow bank and the    The owner writes. The AXI read waits for a
owner's write (capture pass or       cycle without an owner write. It returns the
tracker walk)                        old or the new entry, never a mix.
AXI write and AXI read of one        Served in the order of the rule above. A read
address                              issued after the write's response returns the
                                     written entry.
Capture's prior read and the         The datapath reads first, the capture waits.
datapath
Tracker's slice read and the         The datapath reads first, the tracker waits.
datapath
===================================  =============================================

Read wait
~~~~~~~~~

An AXI read of an active bank waits for the cycles in which the datapath reads that
memory, and for at most one read of a capture or the tracker. The datapath reads the
dark and flat tables of a set once for every sample of a view of that set, and the slice
table once for every converter of a view. The wait below runs from the AR handshake to
``s_axi_rvalid`` of the burst's first beat, for a burst whose first beat reads an active
bank and that arrives while the slave has no other burst in service or waiting. Without
any wait ``s_axi_rvalid`` rises 5 cycles after the AR handshake: the beat tries the
memory 2 cycles after the handshake, and its data leaves 3 cycles after it gets the
memory.

Take S as the number of cycles from the first try to the cycle in which the beat gets
the memory. At most two of them are free of datapath reads, so the other S - 2 cycles
carry samples that the input delivered in a window of about S cycles. The wait therefore
follows from the link burst limit (at most ``185 + 0.82 W`` beats in any W consecutive
cycles) and from the samples already queued when the wait starts.

.. list-table::
   :header-rows: 1

   * - Case
     - Bound on S
     - AR handshake to ``s_axi_rvalid``
   * - No output beat has waited for ``m_axis_tready`` since reset, input within the link
       burst limit
     - S - 2 <= 185 + 0.82 (S + 1), so S <= 1,043
     - at most 1,047 cycles
   * - Any ``m_axis_tready`` pattern, input within the link burst limit
     - S - 2 <= 262 + 185 + 0.82 S, so S <= 2,494
     - at most 2,498 cycles
   * - Input beyond the link burst limit
     - none
     - not bounded

With the output always ready the datapath takes every beat as it arrives, so its reads
follow the input with a fixed delay, shifted by at most one cycle where a header closes
an open view. Under output backpressure the datapath can read without a break for as long
as queued beats remain, and the queue holds at most 262 samples (256 in the input FIFO
and 6 in the framing stages). An output stall cannot lengthen the wait beyond this,
because the datapath reads nothing while it has no credit. Input beyond the link limit
(for example one beat in every cycle) can keep the datapath reading for a whole view of
the set, whose header and trailer leave the only free cycles.

Swaps, ownership and locks
~~~~~~~~~~~~~~~~~~~~~~~~~~

A swap exchanges the active and shadow banks of one table. The SWAP, COMPLETE and
table status registers use this bit vector:

====  =====================
Bit   Table
====  =====================
0     Dark table, set 0
1     Flat table, set 0
2     Dark table, set 1 (DE)
3     Flat table, set 1 (DE)
4     Slice table
====  =====================

You request a swap by writing 1 to its bit of ``SWAP``. Bits of tables that the build
does not have (2 and 3 in SE) are ignored by ``SWAP`` and ``COMPLETE`` and read 0. The request is refused when the
table's shadow is owned by a capture or the tracker, or when it is the dark table of a
set with an armed capture. A refused request is counted (CMD_REFUSED, once per register
write) and leaves nothing pending. An accepted request is pending until it is taken. An
accepted request for a table whose swap is already pending changes nothing.

A pending swap is taken in the first cycle in which no view is open at the table-read
stage of the datapath: at once when no view is open, and otherwise when the open view's
trailer passes that stage. The view in progress finishes on the old bank and every later
view uses the new one. Taking a swap toggles the active bank, so the table's valid bit
becomes the complete bit of its new active bank.

Each shadow bank has at most one owner:

==========  ===========================================================================
Owner       Owns
==========  ===========================================================================
Capture     From arm until the capture ends (done, failed or aborted): the shadow of
            the captured table of its set. It also locks the dark table of its set,
            so a dark swap of that set is refused.
Tracker     The slice shadow while ``CTRL.TRACK_ENABLE`` is 1.
AXI         Every shadow that neither of the above owns.
==========  ===========================================================================

``COMPLETE`` marks the shadow of each table whose bit is written as 1 complete. It is
refused and counted (CMD_REFUSED) for a shadow owned by a capture or the tracker.

Calibration
-----------

Captures
~~~~~~~~

One capture runs at a time. You choose the mode and set in ``CAP_CFG``, the number of
frames N in ``CAP_FRAMES`` and arm it with ``CAP_CMD.ARM``. The capture samples
``CAP_CFG``, ``CAP_FRAMES``, ``CAP_DISCARD_LIMIT``, ``DARK_DISTANCE``,
``LEAK_THRESHOLD``, ``LEAK_COUNT``, ``REJECT_LIMIT``, ``FLAT_TARGET``, ``FLAT_MIN``,
``GAIN_MIN`` and ``GAIN_MAX`` when it is armed, so later writes apply to the next
capture.

An arm is refused and counted (ARM_REFUSED) in the cases below, tested in this order. A
refused arm writes its reason to ``CAP_STATUS.RESULT`` and changes nothing else, so a
capture that is running goes on.

==========================================================  ==============
Case                                                        RESULT
==========================================================  ==============
A capture is armed or in its pass                           3 (busy)
MODE is 3, SET is not a set of the build, or N is outside   4 (bad config)
64 to 1,024
A swap of the captured table or of the set's dark table is  3 (busy)
pending
A mean dark or a flat capture, and the set's dark table is  2 (no prior)
not valid
==========================================================  ==============

An accepted arm sets STATE to armed and RESULT to none and clears the accepted and
discarded counts. From then until the capture ends, the capture owns the shadow of its
table and locks the dark table of its set (``TABLE_OWNER``).

A view is used by the capture when its header is accepted on ``s_axis`` in or after the
cycle in which the write of ``CAP_CMD.ARM`` completes (the APB cycle with ``pready``
high). A view whose header was accepted in an earlier cycle is not used, whether or not
that header closed an open view. The rule counts views, so it holds whatever the input
FIFO holds. Views of the other set, and views dropped because ``CTRL.ENABLE`` was 0 at
their header, are not frames of the capture, so they are neither accepted nor discarded.
Every other used view is a frame. A frame is accepted at its trailer when the view is
usable and, for a mean dark capture, it is not a leakage frame. Otherwise it is
discarded (FRAME_DISCARD) and costs nothing, the last frame of a capture included.

The capture judges a frame (accepts or discards it) 21 cycles after its trailer is
accepted on ``s_axis``. For a view closed by the next header (NO_TRAILER), the cycle in
which that header is accepted takes the place of the trailer's. This latency holds while
the datapath takes every beat as it arrives, which is the case when no output beat has
waited for ``m_axis_tready`` since reset. Under output backpressure the judgement can come
later by the time the view's beats wait in the input FIFO.

After N accepted frames the capture runs its pass over every channel, writes the shadow
table, marks it complete and ends with STATE done and RESULT ok (CAP_DONE). The capture
fails at the discarded frame that brings ``CAP_DISCARDED`` to ``CAP_DISCARD_LIMIT`` (a
limit of 0 acts as 1). STATE becomes failed and RESULT discard limit (CAP_ERROR), and the
shadow is neither written nor marked complete. After a capture is done you swap the
table in with ``SWAP``.

``CAP_CMD.ABORT`` ends a capture in STATE armed at once, with STATE idle and RESULT
aborted. It has no effect during the pass or when no capture is armed. A write with both
ARM and ABORT set acts as an arm followed by an abort. STATE and the counts keep their
values until the next accepted arm.

An abort whose write completes in cycle T acts before any judgement made in cycle T or
later. A frame judged in cycle T or later is neither accepted nor discarded, and nothing
of it reaches the accumulator or the counts. A frame judged in cycle T - 1 or earlier
counts as usual. When it was the N-th accepted frame, the capture is then in its pass and
the abort has no effect. With the latency above, a frame whose trailer is accepted on
``s_axis`` in cycle r counts (accepted or discarded) before an abort that completes in
cycle T exactly when r + 21 < T.

The pass takes one channel per cycle. A mean dark pass reads the prior of each channel
from the active dark table only in cycles in which the datapath does not read that
table, so it runs slower while views of the set stream.

Dark capture
~~~~~~~~~~~~

A mean-mode dark capture works on ``e = 16*X - o - O`` (the datapath's ``diff``, LSB
2^-4), where O is the channel's active offset, the prior. A sample is left out and
counts as a reject of its channel when it is flagged SAT_IN, STUCK or TAG_ERR, or when
``|e| > DARK_DISTANCE``. DARK_OUTLIER counts every sample left out of every frame,
including frames that are discarded later. A frame is a leakage frame when more than
``LEAK_COUNT`` of its shielded channels, flagged or not, have ``e > LEAK_THRESHOLD``.
LEAK_FRAME counts every leakage frame, whether or not the view is also unusable.

Over the accepted frames each channel forms the sum S of e over its kept samples and
its reject count k, which saturates at 63. The pass computes, with ``d = N - k``,

.. code-block:: text

   O' = O                                                     when k >= REJECT_LIMIT
   O' = min(max(O + floor((2*S + d) / (2*d)), 0), 2^24 - 1)   otherwise

where ``floor((2*S + d) / (2*d))`` is S / d rounded half up. The result is exact. The
unit takes a first quotient from the reciprocal of d and corrects it by one where an
exact remainder test requires, so the reciprocal's error never shows. Each channel that
keeps its prior is counted (REJECT_LIMIT), and a ``REJECT_LIMIT`` of 0 keeps every
prior.

A minimum-mode dark capture needs no prior. Each channel keeps the minimum m of
``16*X - o`` (LSB 2^-4) over its unflagged samples in the accepted frames, and the pass
writes ``O = min(max(m, 0), 2^24 - 1)``. A channel without any unflagged sample gets
2^24 - 1. Flagged samples count as DARK_OUTLIER. There is no leakage test, because
spikes and tube leakage only add charge and cannot reach the minimum. You use this mode
once after reset, swap its table in and then run a mean capture.

The charge-injection channels must not inject during dark frames, because their offset
would absorb the injected charge. Switch injection off for dark captures and on for
flat captures and scans.

Flat capture
~~~~~~~~~~~~

A flat capture accumulates, per channel, ``p = floor((scaled + 32) / 64)``, the
offset-corrected sample after the slice gain rounded to an integer, over every sample of
the accepted frames. The sum S has 32 bits, and each addition saturates at -2^31 and
2^31 - 1. A flagged sample (SAT_IN, STUCK or TAG_ERR) still adds its p and sets the
channel's sticky flag.

Legal input can reach both limits, but only in a capture of 1,023 or 1,024 frames. The
largest p of an unflagged sample is 2,101,244 (X = 2^20 - 2 below a ``SAT_LEVEL`` of
2^20 - 1, O = 0, o = -2^15, g = 2^24 - 1), and the smallest p is -2,101,248 (X = 0,
O = 2^24 - 1, o = 2^15 - 1, the same g). 1,022 frames sum to at most 2,147,471,368 and
at least -2,147,475,456, inside the limits, while 1,023 frames at the extremes pass
them. A sum that saturates has lost part of the flat signal, so the pass treats a final
S of 2^31 - 1 like a set sticky flag, and a final S of -2^31 is low.

With ``T = FLAT_TARGET`` the pass computes, for each channel,

.. code-block:: text

   low   when S <= N * FLAT_MIN:  G = GAIN_MAX and B = 1, no reciprocal is taken
   else  n  = floor(log2 S), M = mantissa of the reciprocal of S
         G0 = floor((T * N * M + 2^(1 + n)) / 2^(2 + n))          (LSB 2^-22)
         G  = GAIN_MAX when G0 > GAIN_MAX, GAIN_MIN when G0 < GAIN_MIN, else G0
         B  = 1 when the sticky flag is set, S = 2^31 - 1, or G0 lies outside
              [GAIN_MIN, GAIN_MAX]

and writes G and B into the shadow flat table. The reciprocal guarantees
``|M * S / 2^(24 + n) - 1| < 2^-22``, so G0 lies within ``T * N / S + 1/2`` LSB of the
real quotient ``T * N * 2^22 / S``, which is 1.5 LSB for a gain of one. G0 is not
bit-exact against the real quotient, and a model of it must allow this tolerance,
including on which side of a clamp limit G0 falls. Each bad channel is counted once,
under the first of FLAT_LOW (low), FLAT_STICKY (sticky flag or S = 2^31 - 1) and
FLAT_CLAMP (G0 outside the clamp).

Tracker
-------

While ``CTRL.TRACK_ENABLE`` is 1 the tracker follows slice offset and gain drift and
updates the slice table, whose shadow it then owns. It stages three readings of every
converter in a view, decides at the view's trailer whether to use the view, and walks the
converters during the next view to write an updated slice table into the shadow bank.

Staging
~~~~~~~

A view is considered by the tracker when ``TRACK_ENABLE`` is 1 from the time its header
leaves the datapath until its trailer does. A view whose header is accepted on
``s_axis`` after the write of ``TRACK_ENABLE`` completes, and whose trailer leaves on
``m_axis`` before the next such write, follows the written value. For a view in the
block during the write, either outcome is allowed. A view during which tracking is off
is neither used nor counted. In a considered view v the tracker stages, for every
converter:

=======  ================  =================  ==========================================
Reading  Local channel     Slice              Value
=======  ================  =================  ==========================================
r_A      0 (shielded)      ``v mod 8``        ``16*X - O``, signed, LSB 2^-4
r_B      1 (shielded)      ``(v + 1) mod 8``  ``16*X - O``, signed, LSB 2^-4
q        63 (injection)    ``(v + 7) mod 8``  VALUE of the sample before interpolation,
                                              signed 24 bits, LSB 1
=======  ================  =================  ==========================================

X is the sample's code and O the channel offset that the datapath used (0 when the dark
table is not valid), so r does not depend on the slice offset in effect. A reading is
flagged when its sample carries SAT_IN, STUCK or TAG_ERR. BAD and UNCAL do not count,
because the reference channels are normally marked bad and the slice table is not valid
until the first walk has been swapped in.

Using a view
~~~~~~~~~~~~

At the trailer of a considered view the tracker takes the first case that applies:

#. The view is not usable (CRC_ERR, SHORT, LONG or NO_TRAILER). It is frozen.
#. A dark capture is armed, from its arm until it ends, because the injection is
   switched off for dark frames. The view is frozen.
#. A walk is in progress, or a slice swap is pending (the tracker's own or one that you
   requested before enabling tracking). The view is frozen. This does not happen
   between complete views, because a walk ends long before the next view does.
#. Otherwise the view is usable. Of the usable views, the tracker uses one and skips the
   next ``TRK_CFG.INTERVAL - 1``. The count starts again whenever ``TRACK_ENABLE`` is
   0, so the first usable view after you enable tracking is used.

Each frozen view is counted once (TRK_FROZEN). A skipped usable view is not counted, and
its converters are not examined.

Walk and update
~~~~~~~~~~~~~~~

The walk of a used view starts after its trailer and takes converters 0 to
``NUM_CONV - 1`` in order, about one per cycle. For each it reads the slice word that
is active at that time, with the entries ``o_u(s)`` and ``g_u(s)`` of every set u
(identity when the slice table is not valid). The datapath reads the slice table first,
so the walk waits one cycle in 64. The walk uses ``TRK_CFG.SHIFT`` (k) and the other
``TRK_*`` registers as they were at the trailer of the used view, and the converter
enable mask as it is when the converter is read. With t the set of the view, the
integer arithmetic is exact:

.. code-block:: text

   s_A = v mod 8      s_B = (v + 1) mod 8      s_Q = (v + 7) mod 8

   e_A = r_A - o_t(s_A)                          signed 27 bits, LSB 2^-4
   e_B = r_B - o_t(s_B)                          signed 27 bits, LSB 2^-4
   d   = TRK_INJ_TARGET - q                      signed 25 bits, LSB 1

   skip = a reading is flagged, or the converter's mask bit is clear,
          or |e_A| > TRK_OFS_LIMIT, or |e_B| > TRK_OFS_LIMIT, or |d| > TRK_INJ_LIMIT

   unless skip:
   step_A   = min(max(asr(e_A, k), -TRK_OFS_STEP), TRK_OFS_STEP)
   o_t(s_A) = min(max(o_t(s_A) + step_A, -2^15), 2^15 - 1)
   step_B   = min(max(asr(e_B, k), -TRK_OFS_STEP), TRK_OFS_STEP)
   o_t(s_B) = min(max(o_t(s_B) + step_B, -2^15), 2^15 - 1)
   p        = d * TRK_INJ_RECIP                  signed 53 bits
   step_G   = min(max(asr(p, 24 + k), -TRK_GAIN_STEP), TRK_GAIN_STEP)    LSB 2^-23
   g_u(s_Q) = min(max(g_u(s_Q) + step_G, TRK_GAIN_MIN), TRK_GAIN_MAX)    for every set u

``asr(x, n)`` is ``floor(x / 2^n)``, an arithmetic shift right. The right-hand sides use
the entries as read. The three slices differ, so no entry takes two steps. The offset
steps go to the set of the view only. The gain step goes to slice s_Q of every set,
because in DE the views of one kV see the injection channel through only four of the
eight slices. Each gain is clamped on its own, and when ``TRK_GAIN_MIN`` is above
``TRK_GAIN_MAX`` the result is ``TRK_GAIN_MAX``. Set ``TRK_INJ_RECIP`` to
``round(2^47 / TRK_INJ_TARGET)``, so that step_G is about ``2^(23 - k) * d /
TRK_INJ_TARGET``.

A skipped converter is counted (TRK_SKIP_CONV) during the walk, once per used view, and
its word is written back unchanged, as is every entry that the update does not name. The
tracker writes each whole word to the shadow slice bank. After the last converter it
marks the shadow complete and requests a slice swap (TRK_SWAP). The swap is taken at
the next view boundary and sets the slice valid bit, so an update from view v is in
effect from view v + 2. Each walk starts from the values that are active when it runs,
and r does not depend on them, so no step is lost or applied twice.

``TRK_STATUS.WALKING`` is 1 from the start of a walk until its last write, and
``TRK_STATUS.SWAP_PENDING`` from the swap request until the swap is taken. When you
clear ``TRACK_ENABLE`` during a walk, the walk stops at once and requests no swap. The
shadow keeps the words written so far. The walk's first write cleared the shadow's
complete bit for every set, so a swap of that shadow makes the slice table not valid
until you upload the shadow or mark it with ``COMPLETE``. A walk stopped before its
first write leaves the shadow and its complete bits unchanged.

Bad-channel handler
-------------------

A channel is bad for interpolation when its sample is flagged BAD, STUCK or TAG_ERR.
While ``CTRL.INTERP_ENABLE`` is 1, a bad channel's VALUE is replaced by the average
``floor((left + right + 1) / 2)`` of the nearest good channels to its left and right in
the same row and of the same view, and INTERP is set. With a good channel on one side
only, VALUE is that channel's value and INTERP is set. With none, VALUE is the channel's
own corrected value and INTERP_F is set (INTERP_FAIL). A short view's last row is
interpolated within the samples that arrived.

Left and right are the VALUE fields of the good neighbours as they leave the block, so a
good neighbour flagged SAT_IN, SAT_OUT or UNCAL counts with its own, possibly saturated,
value. Row r holds channels ``128 r`` to ``128 r + 127``. Column 0 has no left neighbour
and column 127 has no right neighbour, and no neighbour is taken from another row or
another view. A replaced sample keeps every other flag bit of its own correction (BAD,
STUCK, TAG_ERR and SAT_OUT included). INTERP and INTERP_F are never set together, and
INTERP_FAIL is counted once for each sample sent with INTERP_F.

While ``CTRL.INTERP_ENABLE`` is 0, every sample passes unchanged: neither INTERP nor
INTERP_F is set and nothing is counted. The handler reads the bit once per view, when the
view's header passes it, and applies that value to the whole view. A write that changes
the bit applies from the first view whose header reaches the handler after the write,
which can be a view already accepted on ``s_axis``. When the first view concerned must be
known, change the bit after every earlier view has left on ``m_axis`` and before the next
header is sent.

The handler holds each sample until the last sample of its row (column 127) or the
trailer of its view has arrived, and it never holds a header or a trailer. The last row
of a view therefore leaves once the view's trailer has entered the block, without
waiting for the next view.

Registers
---------

Every register is 32 bits wide at a word address. Reserved bits read 0 and are ignored
on write. An access to an address that is not in the table gets ``pslverr``, a write
to it changes nothing and a read returns 0. A write to an RO register changes nothing
and gets no error. RW registers read back what was written, within their fields. A W1
command bit acts when written as 1 and reads as the value stated. A WC register is
cleared by any write.

=======  =================  ====  ============================================  ==========
Offset   Name               Type  Fields                                        Reset
=======  =================  ====  ============================================  ==========
0x000    ID                 RO    31:0 0x56484301                               0x56484301
0x004    BUILD              RO    1:0 NUM_SETS, 25:16 NUM_CONV                  build
0x008    CTRL               RW    0 ENABLE, 1 TRACK_ENABLE, 2 INTERP_ENABLE     0x4
0x00C    STATUS             RO    0 VIEW_OPEN, 1 CAPTURE_ACTIVE,                0x18
                                  2 TRACKER_BUSY, 3 INPUT_EMPTY,
                                  4 OUTPUT_EMPTY, 5 SWAP_PENDING
0x010    SWAP               W1    4:0 request swap; reads the pending swaps     0
0x014    COMPLETE           W1    4:0 mark shadow complete; reads the shadow    0
                                  complete bits, where bit 4 reads 1 only
                                  when the slice shadow is complete for
                                  every set of the build
0x018    TABLE_ACTIVE       RO    4:0 active bank of each table                 0
0x01C    TABLE_VALID        RO    4:0 valid bit of each table, bit 4 for the    0
                                  slice table of set 0, 5 slice table of
                                  set 1 (DE)
0x020    TABLE_OWNER        RO    4:0 shadow owned by a capture or the          0
                                  tracker, 12:8 table locked by a capture
0x024    SAT_LEVEL          RW    19:0                                          0xFFFFF
0x028    STUCK_VIEWS        RW    4:0, 0 turns stuck detection off              16
0x02C    GAIN_MIN           RW    23:0, LSB 2^-22                               0x100000
0x030    GAIN_MAX           RW    23:0, LSB 2^-22                               0xFFFFFF
0x040    CAP_CFG            RW    1:0 MODE (0 dark mean, 1 dark minimum,        0
                                  2 flat), 4 SET
0x044    CAP_FRAMES         RW    10:0 N                                        256
0x048    CAP_CMD            W1    0 ARM, 1 ABORT; reads 0                       0
0x04C    CAP_STATUS         RO    2:0 STATE (0 idle, 1 armed, 2 pass, 3 done,   0
                                  4 failed), 7:4 RESULT (0 none, 1 ok,
                                  2 no prior, 3 busy, 4 bad config,
                                  5 discard limit, 6 aborted),
                                  26:16 accepted frames
0x050    CAP_DISCARDED      RO    10:0 frames discarded by the capture          0
0x054    CAP_DISCARD_LIMIT  RW    10:0                                          64
0x058    DARK_DISTANCE      RW    16:0, LSB 2^-4                                0x1000
0x05C    LEAK_THRESHOLD     RW    16:0, LSB 2^-4                                0x400
0x060    LEAK_COUNT         RW    10:0                                          0
0x064    REJECT_LIMIT       RW    5:0                                           32
0x068    FLAT_TARGET        RW    19:0, LSB 1                                   0x80000
0x06C    FLAT_MIN           RW    19:0, LSB 1                                   0x100
0x080    TRK_CFG            RW    3:0 SHIFT, 15:8 INTERVAL (an even value is    0x0102
                                  stored as the next odd value)
0x084    TRK_OFS_LIMIT      RW    19:0, LSB 2^-4                                0x1000
0x088    TRK_INJ_LIMIT      RW    19:0, LSB 1                                   0x1000
0x08C    TRK_OFS_STEP       RW    15:0, LSB 2^-4                                0x10
0x090    TRK_GAIN_STEP      RW    23:0, LSB 2^-23                               0x4000
0x094    TRK_GAIN_MIN       RW    23:0, LSB 2^-23                               0x780000
0x098    TRK_GAIN_MAX       RW    23:0, LSB 2^-23                               0x880000
0x09C    TRK_INJ_TARGET     RW    19:0, LSB 1                                   0x40000
0x0A0    TRK_INJ_RECIP      RW    31:0                                          0x20000000
0x0A4    TRK_STATUS         RO    0 WALKING, 1 SWAP_PENDING                     0
0x100    IRQ_STATUS         W1C   31:0, bit i set by event i                    0
0x104    IRQ_ENABLE         RW    31:0                                          0
0x200    COUNT_0 to         WC    31:0 saturating count of event i, at          0
         COUNT_31                 ``0x200 + 4 i``. Any write clears it, and a
                                  read does not.
=======  =================  ====  ============================================  ==========

``TRK_CFG.INTERVAL`` of 0 is stored as 1.

Events
------

Each event has a saturating 32-bit counter and an interrupt status bit with the same
index. A status bit is set when its event occurs and cleared by writing 1 to it. An
event that occurs in the cycle of the clearing write sets the bit again.

=====  ==============  ================================================================
Index  Event           Occurs
=====  ==============  ================================================================
0      CRC_ERR         at a received trailer whose CRC does not match
1      GAP             at a view with status GAP
2      MISSING         at a view with status GAP, counting the missing views
3      SHORT           at a view closed with fewer than ``NUM_CHAN`` samples
4      LONG            at a view with dropped extra samples
5      NO_TRAILER      at a view closed by the next header
6      ORPHAN          for each beat outside a view
7      TAG_ERR         for each sample with a wrong slice tag
8      SAT             for each sample flagged SAT_IN
9      STUCK           for each sample flagged STUCK
10     KV_SEQ          at a header with status KV_SEQ
11     VIEW_DROPPED    at a view dropped while ``CTRL.ENABLE`` is 0
12     GAIN_CLAMP      for each sample whose valid gain lies outside the clamp
13     AXI_ERROR       for each AXI beat answered with SLVERR or DECERR
14     AXI_GAIN_BAD    for each flat write stored as bad because of the clamp
15     CMD_REFUSED     for each refused SWAP or COMPLETE write
16     DARK_OUTLIER    for each sample left out of a dark capture
17     LEAK_FRAME      for each leakage frame
18     FRAME_DISCARD   for each frame discarded by a capture
19     REJECT_LIMIT    for each channel that kept its prior
20     FLAT_LOW        for each channel bad because of a low flat sum
21     FLAT_CLAMP      for each channel bad because its gain was clamped
22     FLAT_STICKY     for each channel bad because of a flagged flat sample or a sum
                       at 2^31 - 1
23     CAP_ERROR       when a capture fails
24     ARM_REFUSED     for each refused arm
25     TRK_FROZEN      for each view the tracker freezes
26     TRK_SKIP_CONV   for each converter that a walk skips
27     INTERP_FAIL     for each sample flagged INTERP_F
28     CAP_DONE        when a capture completes
29     TRK_SWAP        when the tracker requests a slice swap
30     VIEW_OUT        at each trailer sent on the output
31     VIEW_IN         at each view opened
=====  ==============  ================================================================

The views satisfy ``VIEW_IN = VIEW_OUT + VIEW_DROPPED`` once the block is idle.
