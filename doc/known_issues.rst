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
   * - 8-bit samples
     - The tile engine computes the four 8-bit passes (unit tests pass), but
       ingest writes only 4-bit payloads, the two-slot frame layout is not
       specified, and hx_tsched and hx_opnet issue one pass per sample. A
       START with WIDTH 1 is refused with CONFIG_ERROR.
   * - Commit at integration boundaries
     - COMMIT while running has no effect and ``STATUS.COMMIT_PENDING`` reads
       zero. hx_ingest has no port for a pending configuration. The shadow
       registers take effect at the next START. Design review finding 6 and
       second-review case 2 wait for this.
   * - hx_tpg test-pattern sources
     - Not written. Because this unit does not run at the top level, CI still
       runs lint, test, elab and mutants only, without coverage and formal.
   * - Coverage target
     - No ``make coverage`` target. The 90% line and branch figure is not
       measured.
   * - Target 3 (parallel-hand clock enables and operand toggles)
     - Parallel-hand mode runs end to end and is bit-exact at the top level,
       and the tile unit tests count zero operand toggles on cells with a
       flagged lane, but the enable fraction and toggle count at the top
       level in parallel-hand mode at full rate are not measured.
   * - Release layout and synthesis
     - ``make pnr DESIGN=hx_tile`` passes at ``DIM`` = 4. ``make synth``
       fails on both builds (section 3), no layout of hx_lta was run, and the
       gate-level top-level test and the Icarus reset from X were not run.

2 Failing Tests
===============

The failing tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``hx_compute_large``, all eight tests
     - The run stops at the first clock edge (1 ns) on
       ``assert_quiet_in_reset`` of ``hx_compute_checker``
       (``rst |=> !rd_valid``). Verilator keeps the previous ``rst`` of the
       property in a register that ``--x-initial unique`` starts at a random
       value, so the property can fire before any reset has been seen. The
       outcome depends on the random start values, which differ between
       model builds. The property needs the ``reset_seen`` guard of the
       properties next to it.

3 Missed or Unmeasured Figures
==============================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - State
   * - CI time
     - The requirements aim at ten minutes. ``.ci/run`` on a clean clone
       with an empty compiler cache took about 36 minutes on this 8-core
       machine, mostly in the five top-level large-build suites (17 to 22
       minutes each, side by side), which simulate about a thousand cycles
       a second.
   * - Synthesis of the small build at 480 MHz
     - ``make synth BUILDS=small`` stops because the hx_lta buffers are flop
       arrays above the flow's 4,096-bit limit. With those arrays cut to one
       row, setup fails by 4,161.6 ps at the slow corner on the hx_wgt
       macro address and enables, which one gate drives into 176 macros. The
       address and enables must be registered and replicated next to each
       group of macros.
   * - Weight storage size
     - Weights per baseline and per group take 176 macros of 256x34 per
       region in the small build and about 11.9 Mbit in the large build.
       The storage needs an architecture review.
   * - Formal proofs of hx_lta
     - The hazard-ordering proof of ``hx_lta_issue`` is bounded (depth 17 at
       two engines, 18 at one, reduced sizes). An unbounded attempt did not
       finish.

4 Weaknesses Found
==================

The weaknesses below were found by the designers or by reasoning, and have
no failing test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Freeze path
     - The stall decision in hx_tsched depends combinationally on every
       engine's ``shadow_free``, which depends on the accumulator's drain
       ready, and fans out to about 3,000 flop enables and 33 clock-gate
       enables. It has not been timed.
   * - hx_lta buffers
     - The contribution and read-data buffers use a one-write one-read RAM
       wrapper (``hx_lta_ram``) that is a flop model and is not mapped to the
       platform's register-file macros.
   * - hx_wgt selects
     - The 48 pair-mask selects of 64:1 and the 512:1 saturation-flag select
       in hx_dump are the likeliest long paths of the output path and have
       not been timed.
   * - hx_tile reset gating
     - ``m_drain_valid`` and ``shadow_free`` are gated by reset without a
       register. This meets timing at ``DIM`` = 4, but the reset tree grows
       about sixteen times at full size.
   * - Mutant rows on moved lines
     - ``dv/mutants/run.py`` reports a row whose old text has moved to
       another line as gone. A later RTL edit above a drawn line needs the
       row's line number brought along by hand, as was done for m27.
   * - Mutant classification
     - The control or data class of a drawn line is decided from signal
       names by the draw script.
