Sign-off status
===============

This page lists the checks of the release flow, the make target that runs each one, and
what its last run gave. The per-landing checks run in CI through ``.ci/run``. The
implementation checks (``make synth``, ``make pnr`` and ``make gl``) run outside CI
because they take hours. A check that was not run, or did not finish, says so.

Per-landing checks
------------------

===================  ========================================================  ==========================
Target               What the last run gave                                    Status
===================  ========================================================  ==========================
``make lint``        Verilator ``-Wall`` and slang clean on SE, DE, the        passed
                     compressor and the photon-counting engine
``make test``        1,063 tests passed, none failed and none marked as an     passed
                     expected failure. The listed miss (drift with
                     ``TRK_INTERVAL`` 3) is asserted against its
                     known-issue figure
``make elab``        no latch, loop, undriven or multiply driven net in SE     passed
                     and DE at 4 and 512 converters, in the compressor with
                     ``MAX_ROW_LEN`` 256 and 4,095, and in the
                     photon-counting engine at 512/16,384 and 16/256
``make coverage``    engine: 100% of 2,229 lines and 985 branches after 11     passed
                     exclusions. Compressor: 99.7% of 728 lines and 335
                     branches, no exclusion. Photon-counting engine: 100%
                     of 1,085 lines and 99.8% of 485 branches, no
                     exclusion.
                     200 of 200 cover points hit, the compressor's checker
                     covers included, and 2 unreachable covers listed with
                     their reasons. The photon-counting engine's checker
                     covers are not counted yet
``make mutants``     53 mutants run, every one killed by its test; the other   passed
                     7 rows are proved equivalent or waived
``make formal``      25 proof files, all passed: 21 unbounded (k-induction     passed
                     or PDR), the compressor's sample ring unbounded by a
                     base case and a separate induction step, and the
                     photon-counting stencil's ownership, ring and order
                     bounded at depths 14, 16 and 12
===================  ========================================================  ==========================

On a clean clone with an empty home folder, ``bash .ci/run`` passed in 3,722 s (62
minutes) on 2 of the 8 cores of the development machine (``taskset``), while simulations
ran on the other cores: 1,063 tests in 1,907 s, 53 mutants killed in 1,243 s and 25 of 25
proofs. The clone was taken before the last commits, which change only the
photon-counting interface specification, the design review, the README and this
page.

Proofs
------

Every proof runs in ``mode prove`` (k-induction) and is unbounded, except
``pc_select_ring``, whose induction step is the separate proof ``pc_select_ring_step``
(a one-cycle step from any state that meets the harness's invariants, decided by ABC),
and the two together are unbounded, and the photon-counting engine's proofs, whose
engines and depths the table gives. Each property is also a concurrent assertion in a
bound checker, so it runs in every simulation.

======================  ========================================================================
Proof                   Property
======================  ========================================================================
``fifo``                The input FIFO (256 entries) and output FIFO (512 entries) lose,
                        duplicate and reorder nothing, and count, full and empty agree.
``egress``              Credits never exceed the output FIFO, nothing is pushed into a full
                        FIFO, the datapath takes exactly 14 cycles and keeps every beat in
                        order, and every beat leaves ``m_axis`` once.
``badchan``             The row buffer never holds more than 127 beats, and every beat leaves
                        once, in order, with its framing, within 132 cycles of its release.
``counters``            All 32 event counters add exactly their events, saturate at all ones
                        and clear on write.
``ram_1r1w``            The one-read one-write RAM wrapper returns what was written.
``table_write``         No writer (capture pass, tracker walk or AXI) ever writes an active
                        bank, for every table and set.
``table_owner``         Every shadow bank has at most one writer, and only its owner writes.
``table_swap``          A swap is taken only at a view boundary, and a refused swap leaves
                        nothing pending.
``table_read``          An AXI read of a shadow bank is served unless the owner writes in that
                        cycle, and one of an active bank by the second cycle free of datapath
                        reads.
``flat_gain``           Every gain the flat pass writes lies inside the clamp or is marked
                        bad, and no low sum reaches the reciprocal.
``flat_round``          A good channel's gain is rounded and clamped as specified, and marked
                        bad exactly when it was clamped.
``pc_egress``           The compressor's output FIFO and skid word never overflow under the
                        reservation rule, with the real frame unit holding the credits and a
                        free packer that keeps to the reservations, and a chosen word leaves
                        once, intact and in order.
``pc_pack``             The compressor's coder and packer emit every stream bit once, at its
                        word and bit, with zero padding, and frame every packet with its
                        header and final words. The CRC value is not part of the proof.
``pc_select_choice``    The chosen option is the cheapest over all 25 for any costs, with the
                        lowest code on a tie, ZERO and FORCE_RAW first.
``pc_select_ring``      The sample ring holds at most 20 entries and never reads and writes
                        one entry in a cycle, at most seven blocks are open so the option
                        queue never overflows, every option carries its block's length, and a
                        sample leaves only after its block's option, in order and intact. The
                        base case is 4 cycles from reset and ``pc_select_ring_step`` the
                        induction step. The Rice sums and the choice are free values.
``pcd_repair``          Unbounded (k-induction). Every item leaves the repair unit once, in
                        order and intact, a header or trailer exactly 3 cycles after it
                        enters whatever follows, and a pixel exactly 2 cycles after the next
                        item of its view.
``pcd_egress``          Unbounded (k-induction). Under the stencil's credit rule the output
                        FIFO and its framing flops never overflow and stay in step, and every
                        item leaves once, in order, as the beat of the specification.
``pcd_stencil_credit``  Unbounded (k-induction). With sends under ingest's credit rule the
                        stencil's input FIFO never overflows, and nothing is issued without
                        an output credit.
``pcd_stencil_frames``  Unbounded (k-induction). The stencil's frame queue alone, with 8
                        entries and free pushes and pops: the head is valid in exactly the
                        cycles in which the queue holds an entry, a stalled head stays, the
                        count matches the transfers and refuses a push when full, a chosen
                        entry leaves once, in its place and intact, and no RAM word is read
                        and written in one cycle.
``pcd_ingest_credit``   Unbounded (ABC PDR). With free pops, ingest never builds an item
                        without a credit, and its credits and the items out always add to 64.
``pcd_table``           Unbounded (ABC PDR). The table port never reads or writes any table,
                        TABLE_ID or valid bit of a set named by the open view or an item in
                        flight, and never meets a pile-up read. Requests are assumed at least
                        two cycles after the previous response, and pile-up reads only for a
                        set with an item in flight or leaving ingest in that cycle.
``pcd_stencil_slot``    Bounded, depth 14 (ABC BMC), up to 11 items, with ``MAX_ROW_LEN`` 4,
                        a ring of 10 entries, two first-pixel registers (the fewest that the
                        rotation allows) and a frame queue of 8 entries. Every pixel is
                        written to its own ring entry, and to a first-pixel register exactly
                        when it starts a row below its view's first row. No entry or register
                        is overwritten before its last read, every read finds the neighbour
                        or centre it needs, and no RAM is read or written twice in a cycle.
                        The input FIFO and the output credits are cut and driven freely.
``pcd_stencil_ring``    Bounded, depth 16 (ABC BMC), up to 13 items. The same properties with
                        ``MAX_ROW_LEN`` 2 and a ring of 6 entries, so that the ring wraps and
                        a first row that pops during a drain meets the ring's limit.
``pcd_stencil_order``   Bounded, depth 12 (ABC BMC), with ``MAX_ROW_LEN`` 4, a ring of 10
                        entries and a frame queue of 8 entries, through whose RAM frames pass
                        within the depth. Every popped item is issued once, in order, each
                        pixel at its own row, column and index and each frame with its own
                        geometry.
======================  ========================================================================

Implementation checks
---------------------

===============  ==========================================================================
Target           What was run
===============  ==========================================================================
``make synth``   Plain ``make synth`` synthesized and timed all four builds and passed
                 in 38 minutes on a clean clone. Both engine builds at
                 512 converters with the current constraints: setup met at WC with
                 +261.1 ps (SE) and +216.0 ps (DE) before placement. Hold at BC before
                 clock tree and hold repair is -274.2 ps on 177 (SE) and 172 (DE)
                 endpoints.
``make synth``   The compressor (``make synth BUILDS=pc``) with the current constraints:
(compressor)     setup met at WC with +931.7 ps before placement, 35,278 standard cells
                 (5,608 sequential) and 4 register-file macros. Hold at BC is -271.5 ps
                 on 104 endpoints with the ideal clock, before the layout's clock tree
                 and hold repair.
``make synth``   The photon-counting engine (``make synth BUILDS=pcd``) at its default
(photon-         sizes with the current constraints and the matrix split into row
counting)        modules: setup met at WC with +228.2 ps before placement, 234,031
                 standard cells (24,510 sequential) and 67 macros, 78,182 um^2. Hold at
                 BC is -271.5 ps on 219 endpoints with the ideal clock, before the
                 layout's clock tree and hold repair.
``make pnr``     Not met. Each unit is hardened as a block at 16 converters, and the
                 top level is laid out with the units as macros. With the current files
                 ``vhc_ingest``, ``vhc_ctrl`` and ``vhc_egress`` pass in SE (table
                 below).
                 ``vhc_correct`` passed before the flow's repair timed the reset
                 paths. ``vhc_table_mgr``, ``vhc_capture`` and ``vhc_tracker`` were
                 stopped in detailed routing to free memory or when the machine ran
                 out of it. The other units, both top levels and DE were not laid out
                 with the current files.
``make pnr``     Not met. The units and the matrix's row module are hardened at
(photon-         ``MAX_ROW_LEN`` 64 and ``MAX_PIXELS`` 512. The row block reached
counting)        detailed routing with the earlier repair and was stopped to free
                 memory. No other design of the block has been laid out.
``make pnr``     Not met, by 5.4 ps of hold at BC (total -23.7 ps). Laid out whole with
(compressor)     the current files, the compressor routes every net with no DRC
                 violation, meets setup (+684.0 ps at WC) and its reset paths (+43.2 ps
                 at WC, +560.2 ps at BC), and holds +6.5 ps at WC. With the earlier
                 repair it met hold but missed the reset paths by 275.3 ps at WC.
``make gl``      Not run on the engine's hardened layout, because the top level's
                 routed netlist does not exist yet. Its last run, on netlists
                 synthesized at 16 converters before the units were hardened, passed
                 for SE and DE: all 15 control outputs known from the first edge in
                 reset when started from X, and two streamed views identical to the
                 model.
``make gl``      ``make gl BUILDS=pc`` on the compressor's routed netlist passed: all 7
(compressor)     control outputs known and 0 from the first edge in reset from X, and
                 two views with input gaps and output stalls, 137 words identical to
                 the model's encoder. The flops without reset start from random values
                 in the stream test (README, known issues).
===============  ==========================================================================

Layout constraints
------------------

One SDC serves the synthesis runs, every hardened unit and both top levels. Every port
but the clock has a maximum and a minimum delay against ``clk``. The minimum delays model
a neighbour clocked from the same balanced tree: its data leaves one clock insertion
delay plus a clock-to-output after the edge, and its capturing flop sees the edge one
insertion delay late. The insertion delay is one figure for every port, taken from the
clock tree report of an earlier run of ``vhc_table_mgr`` at 35% utilization, whose
sinks saw 244.1 to 490.5 ps at BC after clock tree synthesis. In the final layout at
50% they see 295.5 to 410.7 ps. No port delay is removed, and there is no false path,
multicycle path or other exception. The reset input keeps the same delays, because a
unit's reset comes from the synchronizer's flop and the top level's reset reaches only
the synchronizer.

===================  =========  ===================================================
Constraint           Value      Basis
===================  =========  ===================================================
Clock period         2,083 ps   480 MHz
Setup uncertainty    60 ps      clock jitter and margin
Hold uncertainty     10 ps      skew left between two branches of a balanced tree
Input delay, max     416.6 ps   20% of the period
Input delay, min     272 ps     240 ps insertion delay plus 32 ps, the fastest
                                clock-to-output of a flop at BC (``DFFHQNx1``)
Output delay, max    416.6 ps   20% of the period
Output delay, min    -300 ps    minus the insertion delay and a 60 ps hold margin
===================  =========  ===================================================

The output hold margin is there because the flow's last hold repair follows global
routing, where the estimated clock tree came out 23.5 ps (``vhc_egress``) to 51 ps (the
compressor) slower than the extracted one, and only outputs lose by that, since their
capturing clock is outside the design. Sign-off timing uses the same constraint. The
flow's own ``HOLD_SLACK_MARGIN`` is 40 ps, so that hold repair also covers what the
outputs lose after detailed routing. It stays below 60 ps because it applies to every
endpoint, and 60 ps stopped clock tree synthesis at the resizer's buffer limit.
The output ports are repaired 40 ps beyond that margin by ``syn/hold_repair.tcl``, which
makes the minimum output delays stricter only while the flow repairs, lets the repair use
the platform's hold buffer cells, and turns on the preset and clear arcs for it, so that
setup repair also sizes the reset tree for the reset paths below and hold repair keeps its
chains within them. The constraints' output delays are restored after each repair and
checked, so every report and SDC of a stage keeps them. After placement the clock pin is
moved to the free track on the die edge nearest the centre of the clock sinks
(``syn/clock_pin.tcl``). ``vhc_ctrl``, whose own tree is about 110 ps deep at BC, gets a
chain of buffers at its clock pin that brings the tree to about 200 ps
(``syn/clock_delay.tcl``), closer to the insertion delay of the constraints.
``DFFHQx4`` is on the don't-use list of every design, because synthesis otherwise maps
every flop without reset to it for its true Q output, and the resizer cannot replace it.

The reset guarantee of the interface specifications starts at the second rising edge of
``clk`` at which ``rst_n`` is low. ``rst_n`` can fall at any moment before the first such
edge, so at least one full period passes before the second. The layout report therefore
turns on the timer's preset and clear arcs, which ordinary timing leaves out, and times
every path from ``rst_n`` through the asynchronous clears to the outputs within one
cycle, with the port delays above, at WC and BC (``syn/reset_paths.tcl``). A hardened
unit checks every output, and a top level the outputs that its Reset section names,
from reset timing models that each unit's report writes with the clear arcs kept
(``syn/reset_report.tcl``). A design fails when a figure is missing or negative, or
when no path is found.

Layout results
--------------

``make pnr`` at 16 converters gave the figures below, read by ``syn/pnr_report.py`` from
the final layout and timed on extracted parasitics. Hold buffers are the cells that hold
repair inserted, with their share of the unit's cells. The rows marked "earlier repair"
had the current files except that the flow's repair did not yet time the reset paths.
Designs that are not listed were not laid out with the current files.

===============  ==============  ==================  =============  ==================  =================  ==================  =================
Design           Files           Cells (sequential)  Hold buffers   Setup WC / BC (ps)  Hold WC / BC (ps)  Reset WC / BC (ps)  Result
===============  ==============  ==================  =============  ==================  =================  ==================  =================
``vhc_ingest``   current         7,705 (971)         2,025 (26.3%)  +591.9 / +1,093.1   +78.6 / +21.8      +51.1 / +657.2      pass
``vhc_ctrl``     current         13,718 (1,607)      1,594 (11.6%)  +643.6 / +1,149.3   +42.5 / +38.1      +31.3 / +616.9      pass
``vhc_egress``   current         2,658 (363)         279 (10.5%)    +186.8 / +966.9     +96.7 / +38.6      +46.9 / +652.2      pass
``vhc_correct``  earlier repair  22,988 (2,449)      3,321 (14.4%)  +551.3 / +1,122.6   +90.1 / +31.6      +242.8 / +725.7     pass
``vhc_ctrl``     earlier repair  13,709 (1,607)      1,584 (11.6%)  +646.9 / +1,150.6   +43.6 / +38.1      -88.9 / +564.0      fails reset at WC
``vhc_ingest``   earlier repair  7,551 (971)         1,884 (25.0%)  +190.0 / +920.3     +80.4 / +19.4      -496.4 / +430.3     fails reset at WC
===============  ==============  ==================  =============  ==================  =================  ==================  =================

``vhc_table_mgr`` with the earlier repair inserted 2,228 hold buffers at clock tree
synthesis and 363 after global routing, and its detailed routing was killed at 30% when
it had taken 13.3 GB and the machine ran out of memory beside other layouts. At 50%
utilization its incremental global routing after hold repair had not finished after
45 minutes and was stopped. The compressor is listed on the compressor's rows.

Earlier layouts
~~~~~~~~~~~~~~~

The next figures come from the current constraints and cell list, before the clock pin
was moved and before ``syn/hold_repair.tcl`` existed, with SE at 16 converters. The two
``vhc_table_mgr`` runs give the worst hold slack at BC that clock tree synthesis left
when hold repair reached the resizer's buffer limit.

=================  ==================  =============  ======  ===========  ===================  =================  ======  ===========================
Design             Cells (sequential)  Hold buffers   Macros  Die area     Setup WC / BC (ps)   Hold WC / BC (ps)  Margin  Result
=================  ==================  =============  ======  ===========  ===================  =================  ======  ===========================
``vhc_egress``     2,909 (363)         529 (18.2%)    4       4,170 um^2   +787.1 / +1,217.8    +69.9 / -15.1      0 ps    fails hold at BC on outputs
``vhc_egress``     3,075 (363)         695 (22.6%)    4       4,170 um^2   +590.8 / +1,129.1    +96.6 / +23.0      40 ps   pass, no DRC, 0 unrouted
``vhc_correct``    22,459 (2,449)      2,792 (12.4%)  0       7,418 um^2   +551.4 / +1,217.2    +53.7 / -35.8      0 ps    fails hold at BC on outputs
``vhc_badchan``    19,749 (3,521)      925 (4.7%)     1       8,022 um^2   +833.7 / +1,225.9    +46.8 / +9.1       40 ps   pass, no DRC, 0 unrouted
``vhc_capture``                                                                                                    0 ps    stopped in detailed routing
                                                                                                                           at 30%, out of memory
``vhc_table_mgr``                      4,240 at CTS   8                                         -272.3 at CTS      40 ps   stopped at CTS, buffer
                                                                                                                           limit
``vhc_table_mgr``                      4,239 at CTS   8                                         -205.5 at CTS      0 ps    stopped at CTS, buffer
                                                                                                                           limit
=================  ==================  =============  ======  ===========  ===================  =================  ======  ===========================

``vhc_egress`` (40 ps) and ``vhc_badchan`` timed their reset paths as follows.

===============  =====================  =====================  ==================
Design           Reset WC (ps)          Reset BC (ps)          Outputs reached
===============  =====================  =====================  ==================
``vhc_egress``   +312.1                 +768.1                 6 of 69
``vhc_badchan``  +497.1                 +856.6                 2 of 82
===============  =====================  =====================  ==================

The figures below come from the earlier files: an output minimum delay of -240 ps,
``DFFHQx4`` allowed, and the compressor with a 64-entry sample ring and its output flags
in a second macro lane. They are kept as history and are not release figures. The margin
is the flow's ``HOLD_SLACK_MARGIN`` of each run.

=================  ==================  =============  ======  ===========  ===================  =================  ======  ===========================
Design             Cells (sequential)  Hold buffers   Macros  Die area     Setup WC / BC (ps)   Hold WC / BC (ps)  Margin  Result
=================  ==================  =============  ======  ===========  ===================  =================  ======  ===========================
``vhc_table_mgr``  18,691 (2,747)      2,315 (12.4%)  8       54,461 um^2  +394.4 / +890.7      +57.1 / +11.5      0 ps    pass, no DRC, 0 unrouted
``vhc_egress``     2,811 (363)         466 (16.6%)    4       4,219 um^2   +936.0 / +1,274.9    +83.1 / +12.6      30 ps   pass, no DRC, 0 unrouted
``vhc_badchan``    19,096 (3,521)      392 (2.1%)     1       8,741 um^2   +736.4 / +1,206.7    +59.5 / +4.5       30 ps   pass, no DRC, 0 unrouted
``vhc_ctrl``       15,732 (1,607)      3,710 (23.6%)  0       4,269 um^2   +745.1 / +1,185.7    +76.8 / +2.4       30 ps   pass, no DRC, 0 unrouted
``vhc_capture``    37,777 (synthesis)  1,273 at CTS                        +253.9 after global                     0 ps    stopped in detailed routing
                                                                           routing
``vhc_correct``    19,002 (synthesis)  626 at CTS                          +521.3 after CTS                        0 ps    stopped in global routing
``vhc_ingest``     8,825 (971)         3,159 (35.8%)  6       43,274 um^2  +715.0 / +1,162.4    +120.1 / +18.3     60 ps   pass, no DRC, 0 unrouted
``vhc_tracker``                        5,835 at CTS                                                                60 ps   stopped at CTS, buffer limit
``vhc_se``                                                                                                                 not run
``vhc_pc_top``     43,713 (7,083)      1,614 (3.7%)   6       21,500 um^2  +642.9 / +1,286.0    +66.4 / -18.8      30 ps   fails hold at BC, no DRC,
                                                                                                                           0 unrouted
=================  ==================  =============  ======  ===========  ===================  =================  ======  ===========================

The cell counts leave out tap and fill cells. The hold buffer counts at CTS are those
that the flow's log reports for that stage, and the setup figures of the unfinished
units come from the flow's own stage reports. ``vhc_pc_top`` is the compressor, laid out
whole with ``make pnr BUILDS=pc``.

Not run
-------

- ``make mutant-proofs`` runs outside CI. Its last runs proved M001, M012 and M025
  equivalent, M025 on the current RTL.
- No sign-off DRC or LVS deck exists for ASAP7 beyond the router's own checks.
- The SE top level and every DE design were not laid out (see the README's known
  issues), so the paths between units are not timed after layout.
- ``make mutant-proofs`` also proves the compressor's M059 equivalent. It ran once, on
  the RTL of this release.
