.. ============================================================================
.. design_review.rst : findings of the plan reviews and their coverage
.. ============================================================================

=============
Design Review
=============

1 Method
========

The plan was reviewed twice before design work, and once more after its
revision, by readers who had only the requirements and the plan. They worked
concrete cases through it and reported only faults they could show with a
failing case. The plan was fixed for each finding, and each finding is covered
by a test or a run.

Tests are named as ``suite::test``, with the suite names of
``dv/run_tests.py``. A star stands for both builds. ``top_*`` is ``top_small``
and the large-build suite of the test, ``top_large_<test>``. For the other
families (``ingest_*``, ``hx_compute_*``, ``hx_lta_*``, ``hx_output_*``,
``hx_csr_*``, ``commit_*``, ``width_*``, ``top_flow_*`` and ``memerr_*``) it is
the small-build suite and the large-build suite that hold the test. Every
cited test runs in ``make test``, and none of them is skipped.

Where a cited test does not reach every case that the review asked for, the
row says so and names the test that was added for it.

2 First Review
==============

The findings of the first review are those of the Design Review of the
Architecture Plan, section Findings, in its numbering. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - One gated clock for the whole MAC pipeline leaves the last samples of
       a frame in the pipeline, so after a stop the region never closes.
     - High
     - Every pipeline stage has its own gated clock, enabled by the sample
       valid delayed to that stage.
     - ``hx_tile::test_last_unit_drains``, ``hx_compute_*::test_single_frame``,
       ``top_*::test_one_frame_stop``, and target 3 per stage enable in
       ``top_flow_*::test_target3_parallel_hand``, which also requires each
       stage enable to be high once per sample
   * - 2
     - A straggler for a timed-out frame reopens it and its samples are
       added twice.
     - High
     - A high-water mark of the newest closed frame; any packet at or below
       it is late, and a complete frame keeps its bitmap until its token
       leaves.
     - ``ingest_*::test_straggler_after_timeout``,
       ``ingest_*::test_duplicate_after_complete``,
       ``top_*::test_missing_late_duplicate``
   * - 3
     - Weight counts and per-group frame counts in RAM start with stale
       values after reset.
     - High
     - A clearing sweep after reset; a start waits for it.
     - ``hx_output_*::test_reset_in_weights`` (RAM starts random in every
       test), ``top_*::test_random_initial_state``
   * - 4
     - A region freed on its last memory read lets a held token add to
       weights that are still being sent.
     - High
     - The region goes FREE only after its last weight packet, with the
       weights cleared and the record used.
     - ``hx_output_*::test_token_held``, ``top_*::test_output_held``,
       ``top_*::test_output_held_interval1``. The first two run at n = 0.
       The third was added for the case of the review (one group, n = 1,
       output held), and requires the token of t = 4 to be held while the
       weight packet of region 0 is unsent.
   * - 5
     - Plain comparison of t fails after the 2^32 wrap.
     - Medium
     - Serial-number comparison everywhere t is compared.
     - ``ingest_*::test_t_wrap``, ``hx_output_*::test_time_wrap``,
       ``top_*::test_time_wrap``
   * - 6
     - Raising the interval at an old boundary breaks alignment.
     - Medium
     - An interval change applies at a multiple of the larger 2^n.
     - ``ingest_*::test_commit_interval``,
       ``commit_*::test_commit_interval_up_down``,
       ``commit_*::test_commit_interval_boundary``. The first two commit with
       t_new between boundaries only. The third was added with t_new on a
       boundary of the larger interval, raising and lowering, and just before
       one. On the small build only the third fails with the deliberate
       test bug of Verification, section 3.2, that applies a commit on such
       a boundary at t_new itself.
   * - 7
     - Dropped frames queue tokens without bound behind a held token.
     - Medium
     - A dropped frame emits no token. It is counted, and ingest queues at
       most one token per slot.
     - ``ingest_*::test_drop_tokens_held``, ``top_*::test_output_held``,
       ``top_*::test_output_held_frames``. The first top-level test runs at
       n = 0 with one group, where a drop removes a whole integration, so no
       header can show the loss. The second was added at n = 2, where the
       first frame without a slot is the third of an integration, and
       requires that integration to be sent with the frames it kept.
   * - 8
     - Target 2 cannot be measured in a time window because first frames
       skip the read.
     - Medium
     - Reads are credited to integrations by region over complete
       integrations.
     - ``top_*::test_target2_traffic``, ``width_*::test_width8_target2``,
       ``commit_*::test_commit_target2_mode``. The review also asked for a
       mode change, which no test measured, so the third test was added. It
       commits parallel hand at n = 1 and places both layouts in region 0.
   * - 9
     - Saturation takes millions of cycles to reach.
     - Medium
     - Near-limit values are written into the memory model after a first
       frame, and the reference is given the same values.
     - ``hx_lta_*::test_saturation``, ``top_*::test_saturation``,
       ``width_*::test_width8_saturation``
   * - 10
     - 128 reads in flight do not cover the loop's own stages.
     - Low
     - At least 144 read beats in flight.
     - ``hx_lta_*::test_sustained_throughput``
   * - 11
     - Checking TREADY alone makes target 1 vacuous.
     - Low
     - The test also requires no dropped or late frame and measures busy
       over a stated window.
     - ``top_*::test_target1_throughput``, ``width_*::test_width8_target1``

3 Second Review
===============

The cases of the second review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - One packet far ahead in time moves the high-water mark, and every
       good packet is late for hours.
     - High
     - New frames open only near the anchor; a far frame needs ``QUORUM``
       antennas to move it. The first frame after a start follows the same
       rule.
     - ``ingest_*::test_anchor``, ``top_*::test_anchor_far_ahead``
   * - 2
     - A switch from 8-bit to 4-bit samples at full rate drops frames with
       four slots.
     - High
     - Six slots.
     - ``commit_*::test_commit_width_8_to_4``
   * - 3
     - Weights summed over all groups match no group's visibilities.
     - High
     - Counts per baseline and group, sent after each group's data packet.
     - ``hx_output_*::test_weights_per_group``,
       ``top_*::test_missing_late_duplicate``
   * - 4
     - A start does not clear the high-water mark, so a restart with an
       earlier t discards all input.
     - High
     - Every start invalidates the mark, the anchor and the candidates.
     - ``ingest_*::test_restart_earlier_t``,
       ``top_*::test_restart_earlier_t``
   * - 5
     - A cell with one flagged lane still sees its other operand toggle.
     - Medium
     - Every cell has its own operand registers, loaded only when both of
       its lanes are valid.
     - ``hx_tile::test_operand_toggles_flagged``,
       ``top_flow_*::test_target3_parallel_hand``

4 Review of the Revised Plan
============================

After the first release the plan was revised (commit time, flow control at
the head only, register-file buffers in hx_lta, weight storage in banked
macros) and read again by one reviewer with the requirements and the revised
plan alone. Its findings are those of the Design Review of the Architecture
Plan, section Review of the revised plan, numbered after those of the first
review. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 12
     - Reserving a whole unit of drain per engine at the last-sample check
       ties up about 69 beats per engine, so a 144-beat buffer runs at 0.34
       beats per cycle and busy falls to about 67%. The read data buffer
       also serves the readout, which at n = 0 adds as many reads as the RMW.
     - High
     - Only the drain's last ``HX_DRAIN_TAIL`` (24) cells are reserved, at
       the hold pass of each unit. The read data buffer is split into a
       176-beat RMW ring and an 80-beat readout ring.
     - ``top_flow_*::test_target1_latency256_n0``,
       ``top_flow_*::test_target1_latency256_n2``,
       ``hx_lta_*::test_sustained_throughput``
   * - 13
     - After a start no reference time exists, so a first packet from an
       antenna whose t is 2^30 ahead opens its frame and makes every real
       packet late for 2^30 frames.
     - High
     - While no reference time exists, a frame opens only when ``QUORUM``
       antennas have sent its (t, g).
     - ``ingest_*::test_stuck_counter_at_start``, ``ingest_*::test_anchor``,
       ``commit_*::test_start_stuck_counter``
   * - 14
     - With n going from 0 to 1 and t_c = 2, tokens 2 and 3 have index 1,
       equal to that of the old integration begun at t = 1, and are added
       onto it.
     - High
     - Every token carries a configuration epoch, and a change of epoch
       starts a new integration.
     - ``hx_output_*::test_epoch_interval_step``,
       ``hx_output_*::test_epoch_same_config``,
       ``commit_*::test_commit_interval_step``
   * - 15
     - With the output held, two closed frames whose tokens cannot leave
       fill both window entries, so the next frame can neither open nor
       force one closed although slots are free.
     - Medium
     - A closed frame leaves the window for a token queue with one entry
       per slot.
     - ``commit_*::test_output_held_slots``
   * - 16
     - A commit whose t_c was never reached survives a stop and a start with
       an earlier t, so the old configuration applies for up to 2^n frames
       and every new commit is refused.
     - Medium
     - Stop, start and reset each cancel a pending commit, and a start
       applies the shadow configuration.
     - ``ingest_*::test_commit_cancel``,
       ``commit_*::test_commit_stop_restart``
   * - 17
     - The requirements name four frames, but at an 8-to-4-bit change the
       small build needs five slots at once.
     - Low
     - Six slots, kept as a written deviation.
     - ``commit_*::test_commit_width_8_to_4``

5 Findings After the Reviews
============================

The findings below were made by a review of the RTL after the reviews of the
plan, and are handled in the same way.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - The synchronizer output drives the reset of every unit and engine
       from one flop. The port valids and readies come from flops that hold
       random values until the first clock edge, so ``s_axil_bvalid`` can be
       high while ``rst_n`` is low from power-on, and a reset in mid-traffic
       leaves the ports active until the next edge.
     - Medium
     - Every unit and engine takes its own registered copy of the
       synchronizer output, and each engine registers it again. Every port
       valid, ready and ``irq`` is gated by ``rst_n``, the synchronizer
       output and the copy of the unit behind the port (Interface, section
       7.1).
     - ``hx_port_reset_checker``, bound in every top-level test, with
       ``top_*::test_random_initial_state``, ``top_*::test_reset_in_traffic``
       and ``top_*::test_reset_in_readout``. ``make elab`` checks that
       ``rst_n`` is the only input that reaches an output.
   * - 19
     - A write response or read beat with SLVERR or DECERR is taken as OKAY,
       so an integration built on failed memory accesses leaves the block
       with nothing to tell software that its data is in doubt.
     - Medium
     - Every SLVERR and DECERR is counted (events 23 to 25) and sets the
       MEM_ERROR interrupt cause, and the output headers of its integration
       carry the ERROR bit (Interface, section 7.3). The data path is
       unchanged.
     - ``memerr_*::test_rmw_read_error``, ``memerr_*::test_write_response_error``,
       ``memerr_*::test_readout_read_error``,
       ``memerr_*::test_reset_with_error_outstanding``,
       ``memerr_*::test_readout_error_read_ahead``,
       ``hx_lta_*::test_memory_errors_random``,
       ``hx_lta_*::test_memory_errors_by_region``,
       ``hx_lta_*::test_memory_errors_reset``,
       ``hx_output_*::test_error_region_flag``,
       ``hx_output_*::test_error_report_at_frame_done``,
       ``hx_output_*::test_error_read_beats``,
       ``hx_output_*::test_error_reset``,
       ``hx_csr_*::mem_error_counters``

6 Review of the Subarray Plan
=============================

The subarray section of the plan (Architecture, section 11) was reviewed by
one reader with the requirements and the plan alone, before any of its RTL
was written. The findings are numbered as in the Design Review of the
Architecture Plan, section Review of the subarray plan, and are separate from
the rows of section 5. Findings 18 and 19 were fixed in the plan before
design work. The suites are ``subarray_small``, ``subarray_small_hold_*`` and
one large-build suite per test, ``subarray_large_<test>``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - A record in READOUT, whose readout reads are held, is reopened by the
       next boundary because the new mask meets nothing in its half. Its mask
       and index are overwritten under the readout and a group keeps its old
       frame count, so its next frame adds onto stale words. The same happens
       with one subarray under read backpressure.
     - High
     - A record opens only when it is itself FREE, as well as when no other
       record of its half that is not FREE has another mode or a meeting
       mask (Interface, section 6.1).
     - ``subarray_*::test_readout_held_commit_move``,
       ``subarray_*::test_readout_held_no_commit``,
       ``hx_dump_*::test_reopen_in_readout``,
       ``hx_dump_*::test_reopen_in_readout_moved``, and the assertion that a
       record opens only when FREE in ``hx_dump_checker``
   * - 19
     - Two subarrays at n = 0 and n = 3 share half 0, so a per-half check
       that readout never reads an accumulating region fails in ordinary
       operation.
     - High
     - A region is one subarray's tiles in one half, and the invariant is
       kept per record and checked per word.
     - The readout monitor of the memory model in every top-level test
       (Verification), and ``subarray_*::test_two_intervals``
   * - 20
     - A split of the default subarray opens the new subarray in the half
       that the old record just closed, and the token waits for that whole
       readout while every frame is dropped.
     - Medium
     - A subarray without a current record opens in a half in which it can
       open at once.
     - ``subarray_*::test_split_under_traffic``,
       ``hx_dump_*::test_split_opens_at_once``
   * - 21
     - With two subarrays in one half, the reads and writes of that half
       belong to two integrations, so target 2 cannot be credited by half.
     - Low
     - Target 2 is credited per record, by half and by the record's tile
       addresses.
     - ``subarray_*::test_target2_per_record``. It fails with the
       deliberate test bug of Verification, section 3.2, that marks first
       frames by half, on the readout monitor before its crediting is
       reached.
   * - 22
     - A commit that names only an empty subarray leaves the commit time
       without an interval.
     - Low
     - m = 0 when no named subarray has blocks before or after the commit.
     - ``hx_csr_*::commit_empty_named``,
       ``ingest_*::test_sub_commit_empty_named``,
       ``subarray_*::test_commit_refusals``. The first checks the fields
       and the refusals of such a COMMIT. Its bench does not contain
       hx_ingest_config, where the commit time is formed. With the
       deliberate test bug of Verification, section 3.2, that counts the
       interval of a named subarray without blocks, the second fails and the
       third passes on the small build, because the empty subarray of the
       third has interval 0.
   * - 23
     - The readout share of the read data buffer covers exactly the 0.375
       beats per cycle of one array at n = 0, so a readout that pauses at
       headers, weight packets or a record change falls behind and tokens
       are held.
     - Medium
     - The share is sized for 0.40 beats per cycle at a 256-cycle latency,
       and readout reads run ahead across headers, weight packets, groups and
       records.
     - ``subarray_*::test_n0_latency256``,
       ``hx_output_*::test_read_ahead_rate``,
       ``hx_output_*::test_read_ahead_records``. With the deliberate test bug
       of Verification, section 3.2, that issues no read of a record until
       the record before it has been sent, the first passes on both builds,
       because the readout ring of hx_lta has room for about 0.78 beats per
       cycle, and the second fails only on the small build. The third was
       added for that bug and fails on both builds.

7 Review of the Spectral-Kurtosis Plan
======================================

The spectral-kurtosis section of the plan (Architecture, section 12) was
reviewed by one reader with the requirements and the plan alone. The finding
is numbered as in the Design Review of the Architecture Plan, section Review
of the spectral-kurtosis plan, and was fixed in the plan before design work.
The suites are ``sk_commit_small`` and one large-build suite per test,
named after the test without ``test_sk_`` (``sk_commit_large_window_commit``
and ``sk_commit_large_enable_commit``).

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 24
     - The SK enable and thresholds take effect at the next packet header
       after their register write. A write for subarray 0 that lands while a
       frame arrives judges part of that frame with the old window and the
       rest with the new, mixes two rules inside one integration, and
       changes the flagging of a subarray at another interval that was not
       meant.
     - Medium
     - Each subarray has its own shadowed SK enable and thresholds, applied
       with that subarray's commit at t_c, and a packet is judged with the
       values of its antenna's subarray in its own frame's configuration
       (Interface, sections 3.7 and 5.3).
     - ``sk_commit_*::test_sk_window_commit``, with the commit written while
       a frame arrives and the other subarray's shadow values changed too,
       and ``sk_commit_*::test_sk_enable_commit``, a commit of an SK enable
       alone

8 Review of the Walsh Demodulation Plan
=======================================

The Walsh demodulation section of the plan (Architecture, section 13) was
reviewed by one reader with the requirements and the plan alone. The findings
are numbered as in the Design Review of the Architecture Plan, section Review
of the Walsh demodulation plan, and were fixed in the plan before design work.
The suites are ``walsh_commit_small`` and one large-build suite per test,
named after the test without ``test_`` (for example
``walsh_commit_large_reopen_held_drain``). Every test compares each output
packet, counter and record with the transaction model.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 25
     - hx_opnet reads a frame's Walsh indices from its slot's table entry
       while it forms the samples. hx_tsched releases the slot after the
       last chunk read, the head holds the last unit on drain credits, and
       the next frame, after a commit that changed an index, reopens the
       slot and rewrites the entry, so the last samples of the held frame
       are signed with the new function.
     - High
     - hx_opnet copies the entry with the frame's first chunk and keeps
       one copy per chunk buffer, and only the COMPUTE owner reads the table
       (Interface, sections 8.3 and 8.4).
     - ``walsh_commit_*::test_reopen_held_drain``. The memory is held until
       the last unit of a frame waits at its hold pass with its slot
       released, an index change is committed, and the next frame opens in
       that slot before the hold pass is passed. The test fails if the
       stimulus does not reach that point.
   * - 26
     - A commit resolved by hx_ingest lands at a t_c that depends on when
       its write arrives, so the receivers, the block and the other chips
       change functions at different frames, and the frames between carry
       a mixed function while their weights count them as valid.
     - Medium
     - A timed commit takes t_c from ``COMMIT_TIME``, is refused when t_c is
       not a multiple of 2^m or not later than t_new, and ``COMMIT_TC``
       shows the t_c in force while the commit is pending (Interface,
       section 5.3, rule 11).
     - ``walsh_commit_*::test_timed_index_commit``, indices of one subarray
       at a programmed t_c while another integrates,
       ``walsh_commit_*::test_timed_global_commit``, the global fields before
       any frame has opened and again under traffic, and
       ``walsh_commit_*::test_timed_refusals``, t_c off the grid, at t_new,
       before it and 2^31 after it, then an untimed commit resolved as in
       release 1.2
   * - 27
     - hx_tpg modulates with the Walsh values of the last start, so after a
       commit that changes an index the pattern and the demodulation
       disagree and a field check reports a fault that is not there.
     - Low
     - hx_csr refuses a commit that changes a Walsh value while the pattern
       source is selected (Interface, section 5.3, rule 10).
     - ``walsh_commit_*::test_tpg_walsh``. The pattern source runs with
       demodulation and blanking, two Walsh commits are refused and a
       commit without a Walsh change is taken. The products are also checked
       against the rotation rule of the common pattern.
   * - 28
     - The plan's test list ran B = 1 at p = 0, which the commit rules
       refuse, so the shortest blanked step went untested.
     - Low
     - p = 0 runs with B = 0 only, p = 1 runs with B = 1 (K = 512), and p = 0
       with B = 1 is a refusal test.
     - ``walsh_commit_*::test_walsh_refusals`` refuses p = 0 with B = 1 at
       START and COMMIT, with B = 2^p, p = 9, an index of an unnamed
       subarray and a global field while an unnamed subarray has blocks.
       ``walsh_commit_*::test_timed_refusals`` runs at p = 1 with B = 1, and
       ``walsh_*::test_walsh_full_4bit`` and ``test_walsh_8bit`` run random
       data at p = 1 with B = 1 (K = 512).

9 Review of the Beamformer Plan
===============================

The tied-array beamformer section of the plan (Architecture, section 14) was
reviewed by one reader with the requirements and the plan alone. The reader
recomputed the pass bounds, the accumulator and weight widths, the packet and
FIFO sizes and the weight storage. The findings are numbered as in the Design
Review of the Architecture Plan, section Review of the beamformer plan, and
were fixed in the plan before design work. The suites are
``beam_commit_small_*`` and ``beam_flow_small_*`` and one large-build suite
per test, named after the test without ``test_`` (for example
``beam_commit_large_finding29_swap_beams_off``). Every test compares each beam
packet with the transaction model.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 29
     - Every beam is off, software loads gains through the window and then
       commits a mode change. The write made the commit a bank swap that
       stayed pending until hx_beam took a frame at or after t_c, which
       never happens with every beam off, so every later commit and window
       write was refused.
     - High
     - A swap commit stays pending by the ordinary rule, a bank swap is made
       only by an explicit SWAP bit, and each bank is in use only while a
       configuration or a frame in flight names it (Interface, sections 5.3
       and 6.4).
     - ``beam_commit_*::test_finding29_swap_beams_off`` and
       ``hx_csr_*`` swap tests with every beam off
   * - 30
     - Bank A is active and B is loaded for t_c = 1,000. Frame 999 (bank A)
       is in its pass and frame 1,000 (bank B) is queued. A stop cancelled
       the pending swap and made the window writable, and new writes reached
       a bank that a frame in flight still read.
     - High
     - Window writes are refused while a frame of the shadow bank holds a
       slot, which does not depend on the commit's state, and slots return to
       FREE only after hx_beam's pass (Interface, sections 6.4, 7.2 and 8.12).
     - ``beam_commit_*::test_finding30_refused_in_flight`` and
       ``beam_commit_*::test_finding30_across_stop``, with both packets
       compared with their own bank's weights
   * - 31
     - Large build, 4 bits, parallel hand, four beams, full rate. The first
       channel table of a frame took 1,024 cycles to fill, so the pass
       (5,632 cycles) outlasted compute (5,120) and every frame held its
       slot past compute's release.
     - High
     - Two weights are generated per cycle, so the first fill takes 256
       cycles (128 small), and the pass budget lists the fill (Interface,
       section 6.4).
     - ``beam_flow_large_finding31_parallel_4bit``, which measures that no
       slot is held past compute's release and that no pass exceeds the
       budget
   * - 32
     - Small build, 4 bits, a one-block subarray, four beams and the port
       ready one cycle in 16. After a memory backpressure hold four frames
       were taken within about 4,100 cycles, their passes ran back to back,
       and the fourth found too little room and was dropped.
     - Medium
     - The drop-free rate is the production rate averaged over a pass, one
       beat in 8 cycles in the small build and one in 16 in the large build,
       and the bound on a slot's hold is the queue's drain (Interface, section
       6.4).
     - ``beam_flow_small_*::test_finding32_hold_recovery``, at one beat in 8
       cycles after a memory hold, with no beam drop
   * - 33
     - Subarray 0 at n = 10 and subarray 1 at n = 3. A window write before a
       commit that names only subarray 1 made that commit a bank swap, which
       rule 12 then refused as a global change.
     - Medium
     - Only a START or COMMIT with SWAP set swaps banks, and only such a
       commit is a global change (Interface, section 5.3, rule 12).
     - ``beam_commit_*::test_finding33_commit_one_subarray`` and the rule 12
       tests of ``hx_csr_*``
