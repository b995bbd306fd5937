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
``make lint``        Verilator ``-Wall`` and slang clean on SE and DE          passed
``make test``        193 tests passed, 2 expected failures (the drift target   passed
                     with ``TRK_INTERVAL`` 3)
``make elab``        no latch, loop, undriven or multiply driven net at 4      passed
                     and 512 converters
``make coverage``    100% of 2,219 lines and 982 branches after 13             passed
                     exclusions, 39 of 39 cover points hit
``make mutants``     every enabled mutant killed by its test                   passed
``make formal``      11 proofs, all unbounded                                  passed
===================  ========================================================  ==========================

On a clean clone, ``bash .ci/run`` passed in 1,387 s on 4 of the 8 cores of the
development machine and in 2,577 s on 2 cores (``taskset``). The test suite took 710 s
and 1,370 s of that, and the mutant runs 508 s and 968 s.

Proofs
------

Every proof runs in ``mode prove`` (k-induction) and is unbounded. Each property is also
a concurrent assertion in a bound checker, so it runs in every simulation.

===============  ========================================================================
Proof            Property
===============  ========================================================================
``fifo``         The input FIFO (256 entries) and output FIFO (512 entries) lose,
                 duplicate and reorder nothing, and count, full and empty agree.
``egress``       Credits never exceed the output FIFO, nothing is pushed into a full
                 FIFO, the datapath takes exactly 14 cycles and keeps every beat in
                 order, and every beat leaves ``m_axis`` once.
``badchan``      The row buffer never holds more than 127 beats, and every beat leaves
                 once, in order, with its framing, within 132 cycles of its release.
``counters``     All 32 event counters add exactly their events, saturate at all ones
                 and clear on write.
``ram_1r1w``     The one-read one-write RAM wrapper returns what was written.
``table_write``  No writer (capture pass, tracker walk or AXI) ever writes an active
                 bank, for every table and set.
``table_owner``  Every shadow bank has at most one writer, and only its owner writes.
``table_swap``   A swap is taken only at a view boundary, and a refused swap leaves
                 nothing pending.
``table_read``   An AXI read of a shadow bank is served unless the owner writes in that
                 cycle, and one of an active bank by the second cycle free of datapath
                 reads.
``flat_gain``    Every gain the flat pass writes lies inside the clamp or is marked
                 bad, and no low sum reaches the reciprocal.
``flat_round``   A good channel's gain is rounded and clamped as specified, and marked
                 bad exactly when it was clamped.
===============  ========================================================================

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
