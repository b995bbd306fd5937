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
``make lint``        Verilator ``-Wall`` and slang clean on SE, DE and the     passed
                     compressor
``make test``        884 tests passed (617 of them the compressor model's      passed
                     own checks), 2 expected failures (the drift target with
                     ``TRK_INTERVAL`` 3)
``make elab``        no latch, loop, undriven or multiply driven net in SE     passed
                     and DE at 4 and 512 converters, and in the compressor
                     with ``MAX_ROW_LEN`` 256 and 4,095
``make coverage``    engine: 100% of 2,219 lines and 982 branches after 13     passed
                     exclusions. Compressor: 99.7% of 757 lines and 347
                     branches, no exclusion. 103 of 103 cover points hit
``make mutants``     53 mutants run, every one killed by its test; the other   passed
                     7 rows are proved equivalent or waived
``make formal``      15 proofs: 14 unbounded, the compressor's sample ring     passed
                     bounded at 18 cycles
===================  ========================================================  ==========================

On a clean clone, ``bash .ci/run`` passed in 2,583 s on 4 of the 8 cores of the
development machine (``taskset``), while layout runs kept the other cores busy. The test
suite took 1,151 s of that and the mutant runs 1,162 s. On 2 cores it passed in about 68
minutes, on a commit that lacked only the sample-ring proof, the chained test's file
lists and documents: 36 minutes of tests, 28 of mutant runs and 4 of proofs.

Proofs
------

Every proof but ``pc_select_ring`` runs in ``mode prove`` (k-induction) and is
unbounded. Each property is also a concurrent assertion in a bound checker, so it runs in
every simulation.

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
``pc_select_ring``      Bounded (bmc, 18 cycles from reset): the sample ring holds at most 21
                        entries, the option queue never overflows, and samples leave in order
                        only after their block's option is known. Full blocks close at cycle
                        17 at the earliest, so only short blocks are reached.
======================  ========================================================================

Implementation checks
---------------------

===============  ==========================================================================
Target           What was run
===============  ==========================================================================
``make synth``   Both builds at 512 converters. Setup met at WC with +593 ps (SE) and
                 +419 ps (DE) before placement. Hold at BC before clock tree and hold
                 repair is -4.3 ps on about 50 endpoints in each build.
``make pnr``     Not met for the block. The whole block is about 132,000 cells at 16
                 converters, so it is laid out unit by unit. ``vhc_ingest`` passes:
                 every net routed, no DRC violation, setup +791 ps (WC) and +1,253 ps
                 (BC), hold +42.5 ps (WC) and +5.5 ps (BC). ``vhc_correct`` met setup
                 and hold after global routing but did not finish detailed routing
                 before the runs were stopped. ``vhc_table_mgr`` failed detailed
                 placement after 17,604 hold buffers. The other units were not laid
                 out.
``make synth``   The compressor (``make synth BUILDS=pc``): setup met at WC with
(compressor)     +848 ps before placement, 42,422 standard cells and 6 register-file
                 macros. Hold at BC before the clock tree is -0.1 ps on one endpoint.
``make gl``      Passed on synthesized netlists at 16 converters: SE from the eight
                 unit netlists, DE from the whole netlist. SE passed again with the
                 routed ``vhc_ingest`` in place of its synthesized netlist. All 15
                 control outputs are known from the first edge in reset when started
                 from X, and two streamed views match the model sample for sample.
===============  ==========================================================================

Not run
-------

- ``make mutant-proofs`` runs outside CI. Its last runs proved M001, M012 and M025
  equivalent, M025 on the current RTL.
- No sign-off DRC or LVS deck exists for ASAP7 beyond the router's own checks.
- No layout of the whole block, which is too large for the flow here (see the README).
- The compressor was not laid out, and no gate-level simulation of it was run.
- ``make mutant-proofs`` also proves the compressor's M059 equivalent. It ran once, on
  the RTL of this release.
