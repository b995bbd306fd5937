Design review
=============

The plan was read against the requirements before design, and again later, by readers
who had no part in it. Each reading worked concrete cases through the plan and reported
the faults it could show. The table keeps every fault, the change made for it, and the
test or run that covers it. A row whose covering test has not been written says so.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The first dark capture after reset has no valid prior, so outlier and leakage
       checks are off. Spikes enter the offsets, which then serve as the prior of every
       later capture.
     - high
     - A minimum-mode capture builds the first prior from each channel's lowest
       unflagged value, which spikes and leakage cannot lower. Arming a mean capture
       without a valid dark table is refused.
     - ``test_capture.py``: the three spike runs start from reset with a minimum capture, a swap and a mean capture of 256 frames. ``test_arm_refusals`` refuses a mean capture without a valid dark table.
   * - R2
     - Replacing rejected samples by a stale prior biases the offset, and a prior more
       than the distance limit off locks a channel to its wrong value.
     - high
     - Rejected samples are left out, a reject count per channel divides the sum by
       N minus rejects, and a channel at the reject limit keeps its prior and is
       counted.
     - ``test_capture.py``: ``test_spike_prior_off`` (prior 30 LSB off) and ``test_reject_limits`` (prior beyond the distance limit keeps its prior and is counted).
   * - R3
     - With single-port accumulator banks, the last writes of one frame and the first
       reads of the next meet in the same cycles when frames are back to back, and one
       access is lost.
     - high
     - Every accumulator bank, and every history bank of the stuck check, is split
       into a lower and an upper channel half.
     - ``test_capture.py``: ``test_back_to_back_se`` and ``_de``, every channel checked. The stuck history is covered by ``test_stream.py`` with views back to back.
   * - R4
     - In DE, per-set slice swaps flip the other set onto never-written halves of the
       shared slice words while its valid bit stays set.
     - high
     - The slice table is one table for all sets, with one bank pointer, one valid
       bit, one owner and one swap.
     - ``test_tables.py``: ``test_one_set_slices_de``, and ``test_tracker.py``: ``test_one_set_slices_identity_de``, both from random memory contents.
   * - R5
     - The tracker reads a never-written slice RAM after reset, and its swaps never set
       the valid bit, so tracking from reset never reaches the data.
     - high
     - The tracker reads identity while the slice table is not valid, and a complete
       walk marks its bank complete so the swap sets valid.
     - ``test_tracker.py``: ``test_drift_interval_1_se`` and ``_de`` run from reset with no slice upload.
   * - R6
     - One stuck reference channel flags every view and a global freeze stops all
       tracking. Random reference outliers leave too few usable views.
     - high
     - Usability is decided per converter, and a converter enable mask retires a dead
       reference. CRC and completeness stay per view.
     - ``test_tracker.py``: ``test_drift_stuck_and_outliers_se`` and ``_de``.
   * - R7
     - A dark swap during a flat capture, or a flat capture without a valid dark table,
       mixes offsets inside the flat sum.
     - medium
     - An armed capture locks its set's dark table, a dark swap is refused while it
       runs, and flat arming needs a valid dark table.
     - ``test_capture.py``: ``test_arm_refusals_se`` and ``_de``, and ``test_regs.py``: ``test_capture_commands``.
   * - R8
     - A dark capture on the raw sample sees tracked slice drift as leakage in every
       frame and never completes, or subtracts the drift twice.
     - high
     - Dark capture works on ``16 X - o`` compared with the channel offset, and a
       discarded-frame limit ends a capture with an error status.
     - ``test_capture.py``: ``test_slice_recapture`` (nonzero slice offsets) and ``test_discard_limit`` (leakage in every frame).
   * - R9
     - An even tracker interval visits only half the slices, and in DE only one kV.
     - medium
     - The interval is odd. An even value is stored as the next odd value.
     - ``test_regs.py`` checks the stored value. ``test_tracker.py``: ``test_drift_interval_3_se`` and ``_de`` miss the drift target, which is listed as a known issue.
   * - R10
     - Input FIFO sizing rested on a test-only link model, and a full-rate burst of a
       whole view needs about 3,300 entries.
     - medium
     - The specification states the link limit, the input FIFO holds 256 beats and
       input beyond the limit gets backpressure without loss.
     - ``test_stream.py``: ``test_stream_throughput_full_se`` and ``_de`` at the link limit, ``test_stream_backpressure`` beyond it, and ``test_badchan.py``: ``test_throughput_bad_channels``.
   * - R11
     - The gain clamp invariant fails for gains committed before the clamp changed or
       uploaded over AXI.
     - medium
     - AXI-written gains outside the clamp are stored as bad, and the datapath treats a
       valid gain outside the current clamp as bad and counts it.
     - ``test_tables.py``: ``test_flat_clamp``, and ``test_capture.py``, which reads the whole flat table back after every flat capture.
   * - R12
     - The reciprocal has little margin against its 2^-22 error bound.
     - low
     - The multiplies round and keep guard bits.
     - ``dv/units/recip/test_recip.py``, worst error printed.
   * - S1
     - A channel stuck at a mid-range code with correct tags and CRC is not caught by a
       check for fixed codes, because no earlier code is stored. It passes the flat
       tests and is committed as good.
     - high
     - Ingest keeps a per-channel history (low 11 bits of the last code and a run
       count) in two banks that alternate by view, and flags a channel whose code has
       not changed for ``STUCK_VIEWS`` views.
     - ``test_stream.py``: ``test_stream_errors`` (stuck codes), and ``test_capture.py``: ``test_flat_corners`` (a stuck channel in flat frames is marked bad).
   * - S2
     - A dark capture absorbs the injected charge into the injection channel's offset,
       so the flat capture marks it bad and the tracker never updates any converter.
     - high
     - The specification requires injection to be off for dark captures and on for
       flat captures and scans, and the tracker makes no update while a dark capture
       is armed.
     - ``test_tracker.py``: ``test_dark_capture_freezes`` and ``test_drift_captured_tables_se``.
   * - S3
     - A 32-bit dark sum of ``16 X - o`` overflows for dark levels from 131,072 codes
       at N = 1,024, and the offset is silently wrong.
     - high
     - The dark sum holds the difference from the prior, bounded by the 17-bit
       distance limit, and the offset pass adds the prior back, read in cycles the
       datapath leaves free.
     - ``test_review_cases.py``: ``test_high_dark_level`` (dark level of 150,000 codes at N = 1,024).
   * - S4
     - An AXI read of a shadow bank and the capture pass writing it need the single
       RAM port in one cycle, so a write is lost in a bank later marked complete.
     - high
     - The owner's writes have priority, and the AXI read waits for a cycle without
       one.
     - ``test_review_cases.py``: ``test_shadow_reads_pass`` and ``test_shadow_reads_walk``.
   * - S5
     - A burst limit stated per burst, with no gap between bursts, lets a link send
       a whole view almost back to back and overflow the 256-beat input FIFO.
     - medium
     - The limit holds for every window: at most ``185 + 0.82 W`` beats in any W
       cycles.
     - ``test_stream.py``: the throughput runs drive the link at the window limit, including many bursts separated by single idle cycles.
   * - S6
     - A header with a corrupted view number counts thousands of missing views before
       its CRC fails, and the next good view counts a second false gap.
     - medium
     - The gap is evaluated at the trailer and only with a good CRC. After a CRC
       failure the expected number advances by one.
     - ``test_stream.py``: ``test_stream_errors`` (corrupted header view number).
   * - C1
     - Tracking is switched off part way through a walk into a slice shadow that is
       still marked complete from its time as the active bank. A software swap then
       brings in a bank that mixes two tracker generations and marks it valid.
     - high
     - Every tracker write clears the slice shadow's complete bit for each set, and
       only a walk that writes every converter marks it complete again.
     - ``test_corner_cases.py``: ``test_slice_walk_cut_short`` (SE and DE, walk cut at
       about half of 64 converters, swap, identity slice values and the valid bit).
   * - C2
     - In DE the slice bit of the ``COMPLETE`` readback follows set 0 only, so software
       can read a shadow as complete while the other set's half is not.
     - low
     - The bit reads 1 only when the slice shadow is complete for every set of the
       build.
     - ``test_corner_cases.py``: ``test_slice_complete_per_set_de``.
   * - C3
     - A flat capture of 1,023 or 1,024 frames with extreme legal samples reaches the
       32-bit sum limit. The saturated sum gives a gain about 0.2% off, and the channel
       is committed as good.
     - medium
     - The pass treats a sum at 2^31 - 1 like a set sticky flag, and a sum at -2^31
       fails the low test.
     - ``test_corner_cases.py``: ``test_flat_sum_limit`` (1,024 frames, both limits and a
       sum just inside).
   * - C4
     - A header accepted one cycle before the arm completes was used as the first frame
       when it closed an open view, so the first frame depended on the framing of the
       view before it.
     - low
     - A view is used only when its header is accepted in or after the cycle in which
       the arm completes. The specification states the judgement latency and the abort
       boundary in port cycles.
     - ``test_corner_cases.py``: ``test_capture_arm_at_header`` and
       ``test_capture_abort_at_trailer``.
   * - C5
     - A mean dark pass or a tracker walk reading an active bank held off every AXI
       read of that bank for the whole pass or walk, about 520 cycles at full size.
     - medium
     - AXI and engine reads of an active bank take turns in the cycles the datapath
       leaves free. The specification bounds the wait at the link limit.
     - ``test_corner_cases.py``: ``test_active_read_wait_full`` and
       ``test_active_read_wait_queued_full`` at 512 converters, and the read-wait
       assertions of the table port checker in every test.
   * - L1
     - Every port had a zero minimum delay against the ideal clock, while the flops
       inside a unit see the propagated tree. Every path from a port to a flop then
       needed about one clock insertion delay of hold buffering: 4,663 buffers in
       ``vhc_correct`` (25% of its cells) and 17,604 in ``vhc_table_mgr``, whose
       detailed placement then failed.
     - high
     - The minimum port delays model a neighbour on the same balanced clock tree. The
       input minimum is the insertion delay plus the fastest clock-to-output at BC, and
       the output minimum is minus the insertion delay (sign-off status, Layout
       constraints).
     - ``make pnr`` of SE: the final layout of ``vhc_table_mgr`` holds 2,315 hold
       buffers (12.4% of its cells) and passes. With the current constraints
       ``vhc_correct`` holds 2,792 (12.4%) and ``vhc_egress`` 695 (22.6%).
   * - L2
     - The flow's last hold repair follows global routing, where the estimated clock
       tree is slower than the extracted one. Output ports, whose capturing clock is
       outside the design, lost 23.5 ps (``vhc_egress``) to 51 ps (the compressor) of
       hold slack after detailed routing and failed at BC. A flow margin of 60 ps on
       every endpoint stopped clock tree synthesis at the resizer's buffer limit.
     - high
     - The output minimum delay carries a 60 ps hold margin, and sign-off uses it too.
       Because the same constraint is signed off, outputs still lost 15.1 ps
       (``vhc_egress``) and 35.8 ps (``vhc_correct``) with no flow margin, so the flow's
       hold margin is 40 ps, with its reason in the configuration.
     - ``make pnr`` of SE: ``vhc_egress`` passes at 40 ps with +23.0 ps of hold at BC,
       and ``vhc_badchan`` with +9.1 ps. ``vhc_correct`` and the other units have not
       finished a run at 40 ps, so this row is not yet shown fixed for them.

Projection compressor
---------------------

The compressor's plan was read against the requirements in the same way before its
design, for ordinary operation, limits and mode changes, and budgets. Every test named
below checks each packet word for word against the model's encoder.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PC1
     - A delay line of fixed length between the option choice and the coder lets a
       block's first sample leave before its option is known when the samples arrive
       with gaps. A view's last block learns its length only at the trailer, which can
       come thousands of cycles after the last sample. Advancing the line per input
       beat instead holds the last block until the next view arrives, so the last view
       of a scan never leaves.
     - high
     - The samples wait in a ring and the options in a queue. A block closes at its
       16th sample, at the trailer or at a header that closes the view, and is coded
       only once its option is known. A proof shows that the ring never holds more
       than one block and the items of the selection latency, 20 entries, so it has
       32. The reservations count the samples held in the ring.
     - ``test_pc_review.py``: ``test_c1_gaps_and_late_trailers`` (random input gaps,
       trailers thousands of cycles after the last sample, last blocks of 1 to 15
       samples, and a last view that must leave with no further input).
   * - PC2
     - A trailer can make three output words (two payload words and the final word)
       and a header that closes an open view four, because END and its status can
       cross a word boundary. With one word reserved per beat the output buffer
       overflows under a long stall. Giving credits back per word sent instead holds
       input ready low on highly compressible data.
     - high
     - One word is reserved per header or sample and three per trailer. A header that
       closes a view reserves three words for the closing and one for itself, and input
       ready is low after it while the frame unit passes on the closing. A reservation is
       given back when its item leaves the packer.
     - ``test_pc_review.py``: ``test_c2_long_stalls`` (stalls of thousands of cycles
       with views of 0, 1 and 2 samples, constant views and unterminated views, nothing
       lost), the output buffer's checker in every test, and the proof in
       ``pc_egress.sby`` that the words held and reserved never exceed the buffer.
   * - PC3
     - An output buffer with a one-word write port and one skid register cannot take
       back-to-back views of zero or one sample, which make three words in two cycles,
       or in one cycle for a trailer that finds 43 or more bits in the packer.
     - high
     - The output buffer takes two words a cycle, and one skid word is counted by the
       reservations.
     - ``test_pc_review.py``: ``test_c3_back_to_back_small_views`` (views of 0 and 1
       samples back to back, with the output always ready and with stalls), and the
       proof in ``pc_egress.sby``.
   * - PC4
     - The packet did not carry ``ROW_LEN``. After a permitted change between views the
       decoder kept the old geometry, mispredicted every later sample, and the CRC
       still passed.
     - high
     - The packet header carries the ``ROW_LEN`` used for the view, and the decoder
       takes the geometry from the packet only.
     - ``test_pc_review.py``: ``test_c4_row_len_from_packets`` (``ROW_LEN`` changed
       between views and written mid-view, decoded from the packets alone), and
       ``test_pc_modes.py``: ``test_row_len_changes`` and ``test_config_meets_header``.
   * - PC5
     - The CRC covered only the words before the final word, so a link error in the
       trailer word went undetected and a bad view looked usable.
     - high
     - The CRC covers every packet bit before the CRC field, the trailer word included.
     - ``test_pc_review.py``: ``test_c5_every_bit_flipped`` (each bit of each word of
       packets from the block flipped in turn, and the decoder's CRC check fails every
       time).
   * - PC6
     - With the reservations allowed up to the buffer's 129 words, a long output stall
       filled the buffer, and a trailer taken just after the stall ended waited behind
       every word ahead of it. Its final word left 120 cycles after the handshake with
       the output ready throughout, against the 100 of the specification.
     - medium
     - The reservations are capped at 88 words. Every word ahead of a final word holds
       one, so at most 87 leave before it. The banks keep their 128 entries, the
       smallest pair of macros.
     - ``test_pc_stream.py``: ``test_pc_stream_latency_after_stall`` (four stalls of
       3,000 cycles under white noise at the full rate, latency measured for every
       trailer taken after a stall ends): 78 cycles at worst, and 120 with the earlier
       cap.

Photon-counting correction engine
---------------------------------

The engine's plan was read against the requirements in the same way before its
specification was written, across ordinary operation, limits, mode changes and budgets.
Row PCD6 came from working the specification's error bound through the formats of the
plan. Rows PCD7 and PCD8 came from a reading of the pixel ring that later replaced the
stencil's row slots, and rows PCD9 to PCD12 from a reading of the deeper frame queue and
the first-pixel rule that mended PCD8. Row PCD13 came from latency measured at the ports
with views whose ``ROW_LEN`` falls from one view to the next, and row PCD14 from a
reading of the RTL against the specification's throughput arithmetic.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PCD1
     - With one-port row slots, output (r - 1, 0) needs the centre row's first pixel
       while the same slot is written with that row's last pixel at the full rate. After
       a short view the drain reads the slot that the next view's first row may already
       write. A stale centre or a lost access follows.
     - high
     - Rows are kept in a pixel ring of two 1R1W RAMs split by address parity. Rows of a
       view lie one even pitch apart, so an output's above and right reads fall in
       different RAMs. The first pixel of each row is also kept in one of eight registers,
       and a pixel is written only to an entry that lies before the above neighbour of the
       next output to issue.
     - ``test_pcd_stencil.py``: ``test_pcd_stencil_shapes`` (``ROW_LEN`` 2, 3, 5, 8 and
       16 with ``NUM_ROWS`` from 1 to the largest view, back to back at the full rate),
       ``test_pcd_stencil_short_views`` (short views ending at columns 0, 1,
       ``ROW_LEN``/2 and ``ROW_LEN`` - 1, each followed at once by a full view of the
       same or another ``ROW_LEN``), ``test_pcd_stencil_full_rate``,
       ``test_pcd_stencil_drain_waits``, ``test_pcd_stencil_many_live_rows`` and
       ``test_pcd_stencil_reset_in_traffic``. ``test_pcd_stream.py``:
       ``test_pcd_stream_short_views``. In every test, the stencil checker's tags (every
       ring and register read finds the pixel it needs, the above and right reads fall in
       different RAMs) and the RAM checker's assertion that no entry is read and written
       in one cycle. The proofs ``pcd_stencil_slot`` (depth 14, ring of 10),
       ``pcd_stencil_ring`` (depth 16, ring of 6) and ``pcd_stencil_order`` (depth 12).
   * - PCD2
     - With C' rounded to 2 fraction bits before the matrix, M = I, K = 0, k = 1.000107
       and C0 = 1,000 give a result 1.7 output LSB from float64, and coefficients near 2
       give about 80 LSB.
     - high
     - C', the repair mean and S keep their fraction bits and y is rounded once. The
       multiplies are 16 x 30 and 16 x 32 bits, each over two stages.
     - ``test_pcd_stream.py``: ``test_pcd_stream_random_tables`` and
       ``test_pcd_stream_flux_sweep`` (float64 error reported, worst 0.538 LSB), and the
       model's bound check over coefficients of -2 and 2 in
       ``test_pcd_model_selfcheck.py``.
   * - PCD3
     - The repair hold released an item only when the next one arrived, so a trailer in
       the hold waited for the next view's header. The last row never drained after an
       idle link and the last view of a scan hung.
     - high
     - Only pixels wait for the next item. A header or trailer leaves the hold in the
       next cycle.
     - ``test_pcd_stream.py``: ``test_pcd_stream_idle_after_view`` (a view followed by a
       long idle link leaves whole, within the latency bound), and the repair checker's
       release assertions.
   * - PCD4
     - A link limit of bursts of 1,024 beats at 80% per view allowed 16 bursts separated
       by single idle cycles. The output backlog grew by 0.1 beat a cycle for 16,000
       cycles and input ready fell.
     - high
     - The link envelope is a window bound of 0.8 W + 256 beats in any W cycles, and the
       output FIFO holds 512 beats. The specification gives the backlog arithmetic.
     - ``test_pcd_stream.py``: ``test_pcd_stream_throughput`` (the worst envelope with
       10% random output stalls at ``MAX_ROW_LEN`` 512: input ready high in every cycle,
       every view out).
   * - PCD5
     - A table write accepted while a swap was pending could land in the set that became
       active at that header. A swap back to a busy shadow (``NUM_ROWS`` 1 makes views
       short) left two sets draining under one busy flag.
     - high
     - Table writes and readback are refused while the shadow is busy or a swap is
       pending, and a swap is refused while the shadow is busy, so at most one set
       drains at a time.
     - ``test_pcd_tables.py``: ``test_table_write_meets_swap``,
       ``test_swap_while_shadow_busy`` and ``test_swap_meets_header``, and the table
       checker's assertion that no set named by an item in flight is written.
   * - PCD6
     - With C' at 10 fraction bits and the repair mean at the same precision, a repaired
       pixel whose neighbours are also repaired, with every coefficient near 2, can be
       1.125 output LSB from float64, because the mean adds a second rounding.
     - medium
     - C', the repair mean and S keep 11 fraction bits, which bounds the error at 0.8125
       LSB. C' is 29 bits and S 31 bits.
     - The specification's Accuracy section, the model's bound check in
       ``test_pcd_model_selfcheck.py``, and the float64 comparison of every stream test.
   * - PCD7
     - A trailer that pops while a drain runs waits in the frame queue and takes one
       cycle more to issue, which a full-rate input never gives back. Views of
       ``ROW_LEN`` 2 and ``NUM_ROWS`` 2 with three pixels, each followed by an empty
       view, sent at the full rate within the link envelope, add about one entry per
       pair to the stencil's input FIFO. From about the 50th pair on, input ready falls
       once every eight cycles (71 cycles over 120 pairs), and a trailer leaves 89
       cycles after its handshake against ``ROW_LEN`` + 64 = 66.
     - medium
     - A queued trailer starts its drain and issues its first item, or itself when the
       drain is empty, in the cycle it reaches the head of the frame queue with no drain
       running, as a trailer that pops onto an empty queue does. Each queue entry carries
       drain-empty and single-output flags set at the push, which keep the count compares
       off the issue decision.
     - ``test_pcd_stream.py``: ``test_pcd_stream_short_then_empty`` (input ready high in
       every cycle over 240 views, worst trailer latency 40 cycles).
       ``test_pcd_stencil.py``: ``test_pcd_stencil_short_then_empty``. The stencil
       checker's assertion that a queued trailer with no drain running and a credit
       issues.
   * - PCD8
     - During the drain of a view whose last row is short, the frame queue holds the
       headers and trailers of three views shorter than a row and the next header. With
       four such views the next header waits for the drain, and at ``MAX_ROW_LEN`` 512 a
       view with one pixel in its last row, four views of one pixel and a full view hold
       input ready low for 443 cycles in a row. Any view's last-row drain can meet such
       views, and a drain that starts with beats in the input FIFO holds ready low for
       nearly the whole drain.
     - high
     - First-row pixels no longer take a first-pixel register: output (0, 0) reads its
       centre through the RAM port that its missing above neighbour leaves free, and the
       registers serve only rows below a view's first row. The frame queue holds
       ``MAX_ROW_LEN`` + 72 entries or more, rounded up to a power of two, in a RAM
       behind four head registers. While credit B lasts, the stencil never owes more
       than about one row of items, so no header or trailer waits for the queue and no
       first-row pixel waits for the ring.
     - ``test_pcd_stream.py``: ``test_pcd_stream_short_row_many_tiny``,
       ``test_pcd_stream_short_row_four_tiny``, ``test_pcd_stream_drain_with_backlog``
       (a drain that starts with the input FIFO full), ``test_pcd_stream_many_views_one_drain``
       (4 to 230 empty views, 160 one-pixel and 60 five-pixel views in one drain),
       ``test_pcd_stream_many_views_random`` and ``test_pcd_view_mix.py``, all with input
       ready high in every cycle. ``test_pcd_stencil.py``:
       ``test_pcd_stencil_tiny_views_full_rate`` and ``test_pcd_stencil_ring_and_queue_full``.
       The proofs ``pcd_stencil_slot``, ``pcd_stencil_ring``, ``pcd_stencil_order`` and
       ``pcd_stencil_frames``.
   * - PCD9
     - With the deeper queue the stencil can owe a whole row of headers and trailers at
       the end of a full-rate input run and pay them out at one a cycle while the input
       delivers 0.8. Output demand then runs at the full rate for 1,280 + 512 / 0.2 =
       3,840 cycles, not the 1,792 of the specification's earlier arithmetic, and the
       output backlog reaches about 384 beats plus random spread.
     - medium
     - The 512-entry output FIFO still holds it. The specification's throughput
       arithmetic states the longer run.
     - ``test_pcd_stream.py``: ``test_pcd_stream_backlog_payout`` (a view of two rows,
       its second row, its trailer and empty views in one 1,280-beat run, then empty
       views at 0.8 beats a cycle, with 10% output stalls): input ready high in every
       cycle.
   * - PCD10
     - A frame queue with one cycle more from push to head makes a trailer queued behind
       a header start its drain a cycle late. At ``ROW_LEN`` 2, pairs of a view of three
       pixels and a view of one pixel at the full rate then add one input FIFO entry per
       pair, and input ready falls.
     - medium
     - A push is taken straight into a free head register while nothing waits in the
       RAM, and a RAM word reaches its head register before the entries ahead of it have
       left, so the head is valid in every cycle in which the queue holds an entry.
     - ``test_pcd_stream.py``: ``test_pcd_stream_row_two_pairs`` and
       ``test_pcd_stream_short_then_empty``. The proof ``pcd_stencil_frames``.
   * - PCD11
     - A header that closes an open view is one input beat but makes two output beats,
       the closing trailer and the header. A stream of such headers at 0.5 beats a cycle
       keeps to the link envelope and asks one output beat a cycle, more than the 0.9 a
       cycle that 10% output stalls leave, so input ready falls once the output FIFO
       fills.
     - medium
     - The link envelope counts a header that closes an open view as two beats, so each
       counted beat makes at most one output beat and the throughput arithmetic holds.
     - None in the suite. The throughput tests send no view closed by a header (README
       known issues).
   * - PCD12
     - A view whose ``ROW_LEN`` is smaller than that of the view before it can reach its
       second row while that view's last row is still draining. Its second-row pixels
       issue outputs, so they wait for the drain, and the input FIFO fills.
     - low
     - Open. The throughput statement is made at ``ROW_LEN`` equal to ``MAX_ROW_LEN``.
       Listed in the README's known issues.
     - None.
   * - PCD13
     - The latency bound took the view's own ``ROW_LEN``. After a view at ``ROW_LEN`` 511
       that is shorter than one row, whose pixels leave only once its trailer has reached
       the stencil, the output waited for those pixels after the next view's header. A
       view at ``ROW_LEN`` 2 then left its trailer beat 10 cycles after its bound.
     - low
     - The bound takes the largest ``ROW_LEN`` of the view and of the earlier views whose
       beats H counts.
     - None in the suite. The latency tests hold ``ROW_LEN`` fixed (README known
       issues).
   * - PCD14
     - The throughput arithmetic held back one row at the end of a full-rate input run.
       The stencil's input FIFO and the units ahead of it can hold up to 64 more items,
       so output demand can run at the full rate for 1,280 + 576 / 0.2 = 4,160 cycles and
       the output backlog can reach 416 beats plus random spread.
     - low
     - The 512-entry output FIFO still holds it. The specification's arithmetic counts
       the 64 items.
     - No test is built for this worst case. ``test_pcd_stream.py``:
       ``test_pcd_stream_backlog_payout`` measured at most 431 beats accepted and not yet
       out.
