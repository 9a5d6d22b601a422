.. ============================================================================
.. design_review.rst : findings of the plan reviews and their coverage
.. ============================================================================

=============
Design Review
=============

1 Method
========

The plan was reviewed twice before design work, by readers who had only the
requirements and the plan. They worked concrete cases through it and reported
only faults they could show with a failing case. The plan was fixed for each
finding, and each finding is covered by a test or a run. Where the covering
feature is not built yet, the table says which feature it waits for, and the
known-issues list carries the same line. Tests are named as
``suite::test``. A star stands for both builds: ``top_*`` is ``top_small``
and the large-build suite of the test, ``top_large_<test>``.

2 First Review
==============

The findings of the first review are listed below.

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
       ``top_*::test_one_frame_stop``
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
     - ``hx_output_*::test_token_held``, ``top_*::test_output_held``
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
     - Waits for commit at integration boundaries (known issue).
   * - 7
     - Dropped frames queue tokens without bound behind a held token.
     - Medium
     - A dropped frame emits no token; ingest queues at most one token per
       slot.
     - ``ingest_*::test_drop_tokens_held``, ``top_*::test_output_held``
   * - 8
     - Target 2 cannot be measured in a time window because first frames
       skip the read.
     - Medium
     - Reads are credited to integrations by region over complete
       integrations.
     - ``top_*::test_target2_traffic``
   * - 9
     - Saturation takes millions of cycles to reach.
     - Medium
     - Near-limit values are written into the memory model after a first
       frame, and the reference is given the same values.
     - ``hx_lta_*::test_saturation``, ``top_*::test_saturation``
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
     - ``top_*::test_target1_throughput``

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
     - Waits for 8-bit samples and commit at boundaries (known issue).
   * - 3
     - Weights summed over all groups match no group's visibilities.
     - High
     - Counts per baseline and group, sent after each group's data packet.
     - ``hx_output_*::test_weights_per_group``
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
     - ``hx_tile::test_operand_toggles_flagged``
