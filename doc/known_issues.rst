.. ============================================================================
.. known_issues.rst : failing tests, missed targets and features not built
.. ============================================================================

============
Known Issues
============

This list holds every failing test, every missed or unmeasured target and
every feature of the requirements that this release does not have. Each line
gives the reason. A test listed here that fails is also listed in
``dv/known_failures.txt`` so that it does not fail CI.

1 Features Not Built
====================

The features below are not in this release.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State and reason
   * - Coverage target
     - No ``make coverage`` target. The 90% line and branch figure and the
       test plan's cover points under coverage are not measured, so CI runs
       lint, test, elab, formal and mutants without coverage.
   * - Release layout and gate-level checks
     - ``make pnr DESIGN=hx_tile`` passes at ``DIM`` = 4 on the present RTL,
       and ``make gate-test`` and ``make gate-reset`` pass on the small
       build's netlist. The
       layout of hx_lta (small build, 44,845 cells) stopped in clock tree
       synthesis on hold at its input ports (Build and Test, section 8.6),
       and no second attempt was run. The tile has no layout at ``DIM`` = 16, and hx_lta none at the large
       build's size.

2 Failing Tests
===============

No test in ``dv/known_failures.txt`` fails at present.

3 Missed or Unmeasured Figures
==============================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - State
   * - CI time on two cores
     - ``.ci/run`` on a clean clone, restricted to two cores with
       ``taskset -c 0,1``, took 64.9 minutes and passed, 4.9 minutes over
       the 60-minute limit (README, CI time). This is the best figure after
       two attempts: an earlier release took 60.1 minutes before that
       release's new top-level suites, and this release cut the CPU time of
       the testbenches and builds but added those suites. The run used
       126.9 minutes of CPU time: model builds 30.7, unit suites 14.1,
       small-build top-level suites 14.6, large-build top-level suites 48.6,
       mutants about 12, formal and elaboration about 6. About three
       quarters of a large-build top-level test's time is spent in the
       Verilator model (Verification, section 8), so faster port models
       alone cannot close the gap. Closing it needs fewer simulated cycles
       in the commit and width suites or a cheaper model evaluation.
   * - Test time on eight cores
     - ``make lint``, ``make test`` and ``make elab`` took 20.7 minutes of
       wall-clock time in the eight-core ``.ci/run`` (lint 33 s, the tests
       20.2 minutes with elab beside them), against the ten-minute aim.
       The whole ``.ci/run`` took 25.4 minutes there.
   * - Mutant run time
     - ``make mutants`` took 7.0 minutes in the two-core ``.ci/run`` and
       3.7 minutes in the eight-core one. Of its CPU time in the two-core
       run, the 41 builds (8 baselines and 33 rows, each at ``-O0`` through
       ccache) took 483 s and their tests 248 s. Row m24 has the costliest
       test (75 s of CPU time), because it runs to the 400,000-cycle packet
       limit with the fault in place, and no faster test of hx_dump that
       fails with it is known.
   * - Mutant table size
     - The table holds 33 rows, 17 of them on control lines, where the
       requirements give 30 with half on control lines, because the share of
       hx_tpg was drawn when it joined and rows leave only when their line is
       gone or they do not build.
   * - Layout of hx_lta
     - Not reached. The one attempt (``make pnr DESIGN=hx_lta``, small
       build) stopped in clock tree synthesis with a worst hold slack of
       -422.3 ps at the register that takes ``m_axi_rdata``, after 10,071
       hold buffers reached the flow's limit. The 40 ps minimum input delay
       against the clock insertion delay inside the block limits it (Build
       and Test, section 8.6).
   * - Formal proof of hx_lta
     - The hazard-ordering proof of ``hx_lta_issue`` is bounded (depth 17 at
       two engines, 18 at one, reduced sizes). An unbounded attempt did not
       finish.
   * - Protocol model of the drain credits
     - The drain reservation between hx_tsched and hx_lta was not
       model-checked, because rumur is not installed on the project's
       machine. The Murphi models in ``dv/protocol`` predate it.

4 Weaknesses Found
==================

The weaknesses below were found by the designers, by the verifiers or by
reasoning, and have no failing test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Head hold at full rate
     - With a 24-cell tail and a drain at exactly one cell per cycle, the
       head holds about 2 cycles per 4-bit unit (0.8%). Target 1 still
       measures 75.00% and 83.33% busy.
   * - Drain tail in the reduced tile
     - ``hx_tile_fast`` (``DIM`` = 4) cannot exercise ``drain_tail``, because
       a 16-cell tile is always within the 24-cell tail.
   * - Readout latency
     - Readout data now passes through its ring in hx_lta, which adds about
       3 cycles of latency to ``m_rd``.
   * - Credit test bug not caught
     - The deliberate test bug that drops the open-burst term of hx_lta's
       ready was not caught, because for the covered cells it behaves like
       the design (doc/hx_lta.rst).
   * - Sequential cells in the gate-level test
     - ``make gate-test`` simulates the flops, latches and clock gates of
       the netlist with the behavioral models of
       ``dv/gate/asap7_seq_models.v``, not the PDK's UDP models, which only
       ``make gate-reset`` runs. The model of ``DFFASRHQNx1`` differs from
       the PDK model when SETN is released while RESETN is still low. The
       netlist ties RESETN high.
   * - Reset from X with idle inputs
     - ``make gate-reset`` holds every input idle (no valid, every ready
       high), so an output that becomes unknown only under traffic right
       after reset is not covered.
   * - hx_lta above the layout size
     - hx_lta of the small build is 44,845 cells after synthesis, above the
       40,000 cells up to which a block is laid out whole, and it has no
       reduced size.
   * - Commit time of older frames
     - hx_ingest keeps only the newest commit time. A packet older than the
       commit before it is checked against the wrong configuration. Such a
       packet is always late, so only its reject reason can differ. The
       model has the same limit.
   * - Tokens of an earlier run
     - If tokens of a previous run are still queued after a start, their
       leaving sets ``ACTIVE_CONFIG`` to their configuration. The commit
       countdown is immune to them.
   * - Weight storage boundaries
     - The boundary between two 2048x39 macros of the large build's weight
       storage (group 69) is not tested.
   * - Pattern source timing rules
     - No top-level test reaches the rule that a pattern frame longer than
       its period starts straight after the previous one (the model
       self-check covers it). The first pattern frame's cycle is taken from
       the START write response, so a start delay wrong by a few cycles
       would not be caught.
   * - 8-bit saturation
     - The 8-bit saturation test checks the exact negative limit only. The
       positive limit word is pushed over by the third frame, so an
       off-by-one there would go unseen.
   * - RMW hazard at the top level
     - hx_lta's tracker holds 32 bursts and frames keep their order at the
       issue queue, so one group's address is read again only 160 (small)
       or 576 (large) bursts after its write. No top-level test can make a
       tracker compare match. ``top_*::test_write_responses_held`` shows
       only that the next frame's RMW reads start while writes of the
       previous frame are unanswered. The hazard itself is tested by the
       hx_lta unit suites.
   * - Slot reuse in the compute tests
     - ``hx_compute_*::test_slot_reuse`` reuses frame-buffer slots with
       parallel-hand frames only, to keep it short. It asserts that a slot
       was used twice.
   * - Flop-array check
     - ``make elab`` finds flop arrays above 4,096 bits only where Yosys
       keeps them as memories. An array that ``read_slang`` splits into
       single registers, as it does for an array with a reset, is not seen
       (Build and Test, section 5).
   * - Mutant proofs
     - The eqy proofs of m15 and m18 took about 70 minutes on the shared
       machine. They are not part of ``make mutants`` and must be rerun by
       hand (``dv/mutants/eqy/prove.py``) after an RTL edit near their lines.
   * - Mutant classification
     - The control or data class of a drawn line is decided from signal
       names by the draw script.
