.. ============================================================================
.. known_issues.rst : failing tests, missed targets and features not built
.. ============================================================================

============
Known Issues
============

This list holds every failing test, every missed or unmeasured target and
every feature of the requirements that the block does not have, for release
1.4 (release 1.3 with the tied-array beamformer). None of the entries is a
data corruption or a hang. Each line gives the reason. A test
listed here that fails is also listed in ``dv/known_failures.txt`` so that it
does not fail CI.

1 Features Not Built
====================

Every feature of the requirements is in release 1.0 and is tested at the top
level of both builds. Of the requirements' later work, the independent
subarrays (release 1.1), the spectral-kurtosis flagging at ingest (release
1.2), the Walsh phase-switch demodulation with timed commits (release 1.3)
and the tied-array beamformer tapping the frame buffer (release 1.4) are
built and tested at the top level of both builds. The 2x16-bit output is not
built. The
tile is laid out only at ``DIM`` = 4, and hx_lta has no layout at the large
build's size. The layouts of hx_tile and hx_lta are of the release 1.1 RTL,
which neither unit has changed since (Build and Test, section 8.5).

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
   * - Layout of hx_beam
     - ``make pnr DESIGN=hx_beam`` was not run. The unit did not exist at
       the start of the work, and the small build's synthesis and the CI
       runs took the machine until the release. The flow config for it
       (32 antennas, ``BEAMS`` from make) is in ``syn/config.mk``.
   * - Two-core CI time of release 1.4
     - ``.ci/run`` under ``taskset -c 0,1`` on an idle machine was not run
       for release 1.4. The beam suites add about 25 CPU-minutes of tests
       and 20 mutant rows to the 50.4 minutes of release 1.3, so the figure
       is expected near 70 minutes but is not measured.
   * - Gate-level test of release 1.4
     - ``make gate-test`` (five tests, ``test_beam_random_4bit`` among them)
       did not finish on the small netlist of the release RTL (1,539,912
       cells). It was stopped after 94 minutes with Verilator still
       converting the top-level model (90 CPU-minutes, about 21 GB in two
       processes), so no test ran. The release 1.3 netlist (944,946 cells)
       took 41 minutes in all. The gate-level test figures in the README are
       of the release 1.3 netlist. ``make gate-reset`` passed on the release
       netlist.
   * - Unconstrained endpoints
     - OpenSTA ``check_setup`` on both netlists of the release RTL found no
       unclocked register and no loop, and 33 (small) and 87 (large)
       unconstrained endpoints, every one on the reset tree that the false
       path from the reset sources takes out of timing: the D pins of the
       reset copies, the synchronizer's second flop and the three readies
       that depend on the reset alone (Build and Test, section 8.5). The
       check is run by hand, not by a make target.
   * - hx_lta slack in synthesis
     - hx_lta has not changed since release 1.1, but the slack of its write
       FIFO groups at WC differs from netlist to netlist: outside the ten
       worst in release 1.1, then between +293.7 ps and +474.9 ps, and
       +400.7 ps in the large build of the release RTL (outside the ten
       worst of the small build). The slack is positive, and the cause was
       not looked into.
   * - Synthesis runs beside other work
     - The synthesis of the large build shared the machine with unit test
       runs and that of the small build with a ``.ci/run``, so their run
       times are not those of an idle machine.
   * - Formal proof of hx_lta
     - The hazard-ordering proof of ``hx_lta_issue`` is bounded (depth 17 at
       two engines, 18 at one, reduced sizes). PDR and k-induction at depth
       20 with strengthening invariants did not close it (hx_lta datasheet,
       9.4).

4 Weaknesses Found
==================

The weaknesses below were found by the designers, by the verifiers or by
reasoning, and have no failing test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Weakness
   * - Beam pass budget
     - The pass budget of Interface, section 6.4, is the first weight fill
       plus the worst case of every chunk pair, and leaves no room for the
       fixed overheads of hx_beam (the fill latency, two cycles to the first
       request, the pipeline and the last beats, up to 36 cycles). A compute
       read pattern that gave every pair its longest tail could exceed the
       budget by that much. The longest passes measured were 404 cycles or
       more under the budget in every build and width (Verification, section
       5.5), and ``a_pass_budget`` of ``hx_beam_checker`` would stop a test
       that exceeded it.
   * - Beam area
     - hx_beam copies each finished accumulator set into a holding register,
       so that the next pair's reads never stall (11,776 flops beside the
       accumulators, hx_beam datasheet, section 8). With the 128 products
       the small build grew from 944,946 to 1,539,912 cells in synthesis.
   * - Beam accumulator enables
     - ``sum_present_reg`` of ``hx_beam_mac`` reaches 8,410 accumulator
       flops, the worst path groups of the small build's synthesis (+311.1
       ps at WC, +352.2 ps in the large build), and ``sum_first_reg``
       starts the next beam groups (+319.3 ps and +378.4 ps). Synthesis has
       ideal wires and no buffering, so a layout would need to buffer or
       replicate these flops.
   * - Beam tests
     - Target 1 at 8 bits with beams is measured over 2 frame periods, not
       the 4 of the 8-bit target 1 tests. Finding 32's back-to-back passes
       are inferred from the monitor's hand-offs less its releases reaching
       2 or more, not from the FIFO's occupancy. The data tests write their
       weights only while the block is stopped (the swaps under traffic are
       in the commit tests). The 32-bit wrap of the beam sequence number is
       not tested. ``check_counts`` of the testbench compares events 0 to 27
       only, so events 28 to 31 are checked by the beam tests alone.
   * - Beam monitor
     - ``u_beam_monitor`` measures a pass from its frame's hand-off, so its
       figure includes hx_beam's queueing and can only read longer than the
       pass. ``conflict_grants`` derives the grant rule of Interface, section
       8.12, again, and ``held_frames`` looks at the release of a frame's
       first slot only. The netlist of ``make gate-test`` has no monitors,
       so the gate-level beam test checks the packets only.
   * - Beam proof
     - The ownership proof of hx_ftbuf with the second reader runs on the
       small build only. The large build's antenna-half bit of the grant
       rule is checked in simulation only.
   * - Mutant stage on the CI machine
     - The CI run of 0c4d127 on the CI machine (8 cores) passed lint, the
       tests and coverage and stopped in ``make mutants`` with a Python
       exception raised while a row ran. The log kept by CI ends inside the
       traceback, before the exception's type and text, so the cause was not
       seen. The runs here never raised it. Each row then kept its copy of
       ``rtl/`` and its whole model (12 GB for 84 rows in a run here), so a
       full disk is the likely cause, but it was not confirmed. The runner
       now removes a killed row's copy and model (730 MB at the end of the
       two-core run of 640e52f), prints any error of a row as its ``not
       judged`` result, which fails the run with its text, and ``.ci/run``
       prints the free disk. Whether the CI machine raises the same
       exception again is not known until CI runs on it.
   * - Walsh index copies in hx_ingest
     - hx_ingest keeps five copies of the Walsh indices (old, new, the held
       commit, the values in force and the registered table write), 2,240
       flops in the large build, beside the 3,584 flops of the table in
       hx_ftbuf and the two chunk-buffer copies in hx_opnet that the plan
       counted. hx_tpg keeps its own copy of the START's values (477 flops),
       which rule 10 makes equal to hx_csr's held copy.
   * - Walsh fields of a record
     - hx_dump keeps the Walsh fields of the token that opens a record, and
       the commit rules make every later token of the record carry the same
       fields, so a design that kept the newest token's fields would pass
       every test. ``a_frame_walsh`` of ``hx_dump_checker`` asserts in every
       simulation that each frame command carries the Walsh fields of the
       records it adds to, so a rule fault that let them differ would stop
       the test (Verification, section 3.2).
   * - Walsh phase modulus
     - Only the phase bits up to p + 6 decide a sign or a blank, so a design
       that wrapped the phase at any power of two of 2^15 or more would give
       the same products. The 2^16 wrap itself is not observable.
   * - Blank assertion
     - The bound assertion that every lane that is not held carries zero on a
       blanked sample forms the blank bit from hx_opnet's own phase
       registers. Whether the phase is right is checked only by the products
       against the model.
   * - Commit flags at the ack
     - CONFIG_ERROR and COMMIT_REFUSED are cleared when hx_ingest accepts a
       commit. A COMMIT refused between hx_csr's acceptance and the ack (one
       to three cycles) therefore loses its COMMIT_REFUSED flag at the ack,
       while its cause and its count remain. No register master of the
       testbench writes that fast, so it is tested only by the hx_csr unit
       suites.
   * - Finding 25 test and checker names
     - ``test_reopen_held_drain`` finds the moment of the reopened slot
       through the bound checkers of hx_tsched and hx_ingest. A renamed
       checker signal stops the test with a plain message rather than
       letting it pass.
   * - Proof of the index table
     - The ownership proof of hx_ftbuf runs on the small build with one-bit
       words and two-bit index entries only.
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
   * - Drain room never decides
     - ``drain_room`` never holds the head on its own, because
       ``HX_DRAIN_TAIL`` is shorter than a burst and ``drain_tail`` is high
       only in a drain's last burst. A fault in room therefore passes every
       test and the reservation model (hx_lta datasheet, 7.1).
   * - Reservation model scope
     - The reservation model leaves out frames that end on one engine
       before the other, consumer waits inside a unit and the hazard. With
       the first of these it took more than five minutes (hx_lta datasheet,
       6.3).
   * - Pipeline model run time
     - ``hx_lta_pipe`` took 193 s, 233 s and, in the last ``make model`` on
       an idle machine, 261 s on 2 threads, against the 300 s limit. On a
       loaded machine it passed 300 s once and stopped ``make model`` before
       the records model ran. In that last run every model passed, the
       records model ``hx_subarray`` with 1,303,649 states in 92 s.
   * - Pipeline model and readout ring
     - The pipeline model has no readout ring and no shared RDB read port
       (hx_lta datasheet, 6.5).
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
   * - Layout of hx_lta
     - Passed on the release 1.1 RTL (``make pnr DESIGN=hx_lta``, small
       build, Build and Test, sections 8.5 and 8.6), with WC setup slack of
       +25.9 ps on a path from an input port to an output port, against
       +132.2 ps on the release 1.0 RTL, and BC hold slack of +20.2 ps. Its
       config allows the ASAP7 hold buffers in every step of the flow, so
       they also stand in the netlist as ordinary buffers from synthesis,
       port buffering and design repair (9,992 instance lines of
       ``HB1xp67`` to ``HB4xp67`` in the final netlist). Detailed routing took 1 hour 57
       minutes with 4 threads and peaked at 22.5 GB of the machine's 24 GB,
       so a machine with less memory may not route it, and nothing else of
       size can run beside it. hx_lta at the large build's size was not laid
       out.
   * - Tokens of an earlier run
     - If tokens of a previous run are still queued after a start, their
       leaving sets ``ACTIVE_CONFIG`` to their configuration. The commit
       countdown is immune to them. ``ACTIVE_SK_ENABLE`` and
       ``ACTIVE_SK_WINDOW`` keep the start's values instead, because both SK
       sides of hx_ingest hold them after a start. ``a_sk_active_enable`` of
       ``hx_ingest_checker`` expects the values of the token's own run and
       fails on it. This was shown by a probe on the small unit bench that is
       not kept as a test (SK enable 0b0001 in the first run and 0 in the
       second, a held token of the first run released after the second
       START, seen 0b0000 where 0b0001 is expected). Only a unit test can hold
       tokens across a stop and a start, because a START is accepted only
       once the block is stopped, after the stop marker has left hx_ingest
       (Interface 5.2).
   * - Weight storage boundaries
     - ``test_weight_macro_boundary`` and ``test_weight_boundary_walk`` give
       every group one frame at n = 0, so every count is 0 or 1,024 and a
       count bit above bit 0 that sticks at zero is not seen at the top level.
       The pattern rule of ``test_weight_macro_boundary`` fixes antennas 5 to
       7 of every block, so a wrong macro select in the third bank between
       block pairs of one column block is caught only by the walk. The
       planted hx_wgt bugs of Verification, section 3.2 were run on the
       release 1.0 storage and not again.
   * - Pattern source start after a packet in progress
     - ``top_tpg_small::test_tpg_restart_in_packet`` drives the START at one
       place only, well inside the 8-bit packet that the STOP left in
       progress. The case in which the fourth cycle after the START is the
       cycle after that packet's last beat is driven only by the unit test
       ``tpg_*::restart_during_packet``. The test does not run on the large
       build.
   * - Register write latency
     - ``top_tpg_small::test_tpg_start_latency`` measures the START and STOP
       writes against the pattern stream at the input of hx_ingest. The
       cycle in which a change of ``TPG_CTRL.ENABLE`` takes effect is not
       measured by a top-level test, and the test does not run on the large
       build.
   * - One past the positive limit
     - A sum of exactly 2^31 wraps to -2^31, the saturation value, so a
       design that let it through would read out the same word. Only the
       ``SATURATION`` count of the 8-bit saturation test could differ, and
       only when no other word of that beat saturates in the same frame.
   * - RMW hazard at the top level
     - hx_lta's tracker holds 32 bursts and frames keep their order at the
       issue queue, so one group's address is read again only 160 (small)
       or 576 (large) bursts after its write. No top-level test can make a
       tracker compare match. ``top_*::test_write_responses_held`` shows
       only that the next frame's RMW reads start while writes of the
       previous frame are unanswered. The hazard itself is tested by the
       hx_lta unit suites.
   * - Reset in the weight packet at the top level
     - ``top_*::test_reset_in_readout`` resets the block once the first data
       packet has been received, polled every 256 cycles, and does not check
       that the weight packet is still being sent at the reset. Only
       ``hx_output_*::test_reset_in_weights`` places the reset inside a
       weight packet (five cycles after its header).
   * - Slot reuse in the compute tests
     - ``hx_compute_*::test_slot_reuse`` places 8-bit pairs of both modes and
       a full-polarization 4-bit frame in released slots. No compute test
       places a 4-bit frame in a slot that an 8-bit pair released. The
       hx_ftbuf suite does this at the frame buffer's own ports
       (``test_pair_ownership``). Every other 8-bit pair of the compute tests
       is in consecutive slots (modulo six), so the full-polarization pair of
       ``test_slot_reuse`` is the only one that shows whether ``frm_slot2`` is
       used.
   * - Flop-array check
     - ``make elab`` finds flop arrays above 4,096 bits only where Yosys
       keeps them as memories. An array that ``read_slang`` splits into
       single registers, as it does for an array with a reset, is not seen
       (Build and Test, section 5).
   * - Mutant proofs
     - The eqy proofs are not part of ``make mutants`` and must be rerun by
       hand (``dv/mutants/eqy/prove.py``) after an RTL edit near their lines.
       On the release 1.1 RTL the proofs of m15, m18 and m46 passed in both
       builds, the longest (m15, large build, 5,192 partitions) in 39.8
       minutes on two cores (Build and Test, section 6.2). The proof of m07 has never finished, because hx_opnet splits into 20,592
       partitions in the small build and 44,255 in the large build, so m07
       stays waived.
   * - Coverage measure
     - Verilator's line coverage counts the statement lines of procedural
       blocks and the arms of ``if``, ``case`` and ``?:``. Continuous
       assignments without ``?:`` and the terms of a condition are not
       measured (no expression or toggle coverage), so full line and branch
       coverage does not show that every term of a condition was exercised.
   * - Commit rules in one cycle
     - hx_csr checks the six refusal rules in the cycle of the COMMIT write,
       without a pipeline stage. The small build's synthesis meets 480 MHz
       with it (the worst register path of hx_csr had +734.7 ps at WC on the
       release 1.1 RTL, and on the release 1.2 RTL no hx_csr group is among
       the ten worst, whose slacks are all +375.1 ps or more), and hx_csr
       has no bound checker of its own.
   * - CLOSING waits for weight updates
     - A record passes from CLOSING to READOUT only when no weight update is
       pending or running for any record, so its handover can wait a few
       hundred cycles behind another subarray's update.
   * - Weight port round
     - hx_wgt shares each half's banks between the update and the
       read-and-clear on a fixed four-cycle round, which gives the weight
       packet exactly one beat per cycle with no margin.
   * - Weight sweep power
     - The sweep after reset writes every weight macro of both halves (216
       large, 60 small) in each of its 256 cycles.
   * - Read-ahead margin
     - ``hx_output_*::test_read_ahead_rate`` measures 0.419 (large) and 0.409
       (small) readout beats per cycle against 0.40. A copy without read-ahead
       across records measured 0.391 on the small build and 0.412 on the large
       build, where the test passes with it.
       ``hx_output_*::test_read_ahead_records`` fails with that copy on both
       builds.
   * - Skip hold on the large build
     - A deliberate test bug that removes the skip hold of hx_lta is caught
       only on the small build. On the large build the frame barrier holds the
       later unit.
   * - Models and proofs of skips
     - The Murphi models of hx_lta and the hazard proof do not cover frame
       skips; the hazard harness ties the skip inputs low. ``frame_skip_units``
       is always 0 modulo 4 at a skip, because every computed tile gives four
       units.
   * - Operand toggles of skipped engines
     - The zero-toggle count of ``subarray_*::test_skipped_tiles`` covers
       engines that are idle for the whole test. Operands held in a skipped
       round between computed rounds rest on the lane-hold assertion.
   * - Records model scope
     - The records model (hx_lta datasheet, section 10) keeps block 0 out of
       subarray 1, follows every stop at once by a start, lands a frame's
       writes together and leaves out parallel-hand pairing, to fit five
       minutes.
   * - Half chosen by readout timing
     - When a new subarray can open in neither half at once, its half depends
       on which readout ends first. The transaction model raises
       ``Undetermined`` there unless a test marks the case settled. Where a
       new subarray can open in both halves, as after every START, Interface
       6.1 leaves the half free, but the model takes half 0, as the block
       does. ``subarray_*::test_target2_per_record`` compares the memory
       traffic of each subarray and half with the model, so a design that
       took half 1 there would fail it although it meets the specification.
   * - Memory errors with two subarrays in a half
     - The model places ID 0 memory errors by their order within a half, which
       is undetermined when two subarrays have records in one half.
       ``subarray_*::test_saturation_error_one_subarray`` therefore names the
       errored record from where it plants the error.
   * - Subarray tests and planted RTL bugs
     - One deliberate RTL bug for each of findings 18 to 23 was run on the
       small build (Verification, section 3.2). Each made a cited test fail,
       but two cited top-level tests pass with theirs.
       ``subarray_*::test_n0_latency256`` passes on both builds when readout
       reads wait at every record change, and so does
       ``hx_output_large::test_read_ahead_rate`` (0.4116 beats per cycle).
       ``hx_output_*::test_read_ahead_records`` was added and fails with it.
       ``subarray_*::test_commit_refusals`` passes when the interval of an
       empty named subarray is counted, because that subarray has interval 0,
       and only ``ingest_*::test_sub_commit_empty_named`` fails. The bug of
       finding 21 is stopped by the readout monitor, so the crediting per
       record has not been shown to catch a fault of its own. On the large
       build only the unit tests of findings 18, 20, 22 and 23 and
       ``test_n0_latency256`` were run with the bugs.
   * - Refusals while pending
     - The refusal rules are tested at the top level before any frame opens,
       not while a commit is pending, and rule 3 only on the small build,
       because the large build has every block.
   * - Readout monitor
     - The readout monitor (Verification) cannot see a readout read of a
       burst that has already taken every access of its record, because such
       a read returns the final value.
   * - Mutant classification
     - The control or data class of a drawn line is decided from signal
       names by the draw script. The script does not skip the reductions
       that only silence lint on unused bits, so m46 fell on one and is
       equivalent by construction, and hx_wgt holds another candidate of
       that kind.
   * - Subarray cover points
     - The held-token points count every cycle in which hx_dump decides again
       to hold a token, and take the cause from the cycle before the
       decision, which holds for the present evaluation order only. The two
       per-frame skip points are conditions on the frame's masks, not
       observations of a skipped tile, and the idle-engine point finds the
       round from the tile of the lowest active engine (Verification,
       section 4).
   * - Frames with every tile skipped
     - Such a frame cannot come from hx_dump (Interface 8.2), so the handling
       in hx_tsched and hx_lta is exercised only by the unit benches
       (``hx_compute_*::test_engine_without_unit``,
       ``hx_lta_*::test_skip_frames``) and by mutant m47.
   * - Record rules proof scope
     - The k-induction proof of ``make formal`` covers hx_dump alone. Its
       two input assumptions (disjoint masks in a token, ``record_done`` only
       while a record is taken) are checked in simulation by
       ``hx_ingest_checker`` and ``hx_dump_checker``, not proved. Its covers
       run only at the reduced size. The readout order, the conditions of
       CLOSING to READOUT, the counts and flags, stop completion and the
       release of every held token are not proved (Verification, section 9).
   * - Channel spacing in hx_ingest_sk
     - The channel hold and the threshold capture of ``hx_ingest_sk`` need
       channel ends at least 8 cycles apart, with no margin. The payload
       order guarantees it, and ``a_channel_spacing`` checks it in every
       simulation.
   * - SK status clear near a verdict
     - A write of one to ``SK_STATUS`` within the verdict latency of a
       failing packet is not tested. The top-level tests keep such writes
       away from failing packets, because the cycle in which the bit is set
       follows the verdict pipeline.
   * - Flagged cells in target 3
     - ``sk_commit_*::test_sk_target3`` counts operand toggles only in
       cycles in which a cell does not load. A cell of an SK-flagged antenna
       that loaded and whose product was dropped later would not be counted,
       and the output would still be exact. No test checks that flagged cells
       never load.
   * - SK on one subarray in the functional tests
     - ``test_top_sk.py`` judges subarray 0 only, which holds two blocks in
       most of its tests and every block in the 8-bit noise test. Per-subarray
       enables and windows and commits of SK values are tested by
       ``sk_commit_*`` and ``ingest_*::test_sk_subarrays_and_commit``.
   * - Mutant baseline taken from the test stage
     - ``make mutants`` takes the baseline pass of a test from the results of
       ``make test`` of the same sources and seed (Build and Test, section
       6). There the test ran after the others of its suite, on a model with
       coverage, while a mutant run starts it alone from the same seed.
   * - Run time of killed suites
     - A suite killed at its time limit is reported with about 1 s of CPU
       time, because the simulator processes that were killed are not
       counted by the runner.
   * - Testbench share of CI time
     - A profile of two top-level tests put the Verilator model at about 70%
       (large build) and 55% (small build) of the CPU time, and the cocotb
       testbench at about 23% and 37%. Trimming the per-cycle Python work
       saved no measurable time, and the remaining simulated cycles are
       mostly those the tests' purposes need (Verification, section 8.4).
   * - Queued count clear test
     - ``test_top_readout_clear.py`` makes a weight header wait for the
       queued count clear of the group before it by placing the last
       packet of group 2 at 13 to 40 cycles before that header. It logs the
       wait but does not assert it, because the specification gives no such
       timing, so a later change of readout timing could leave the hazard
       unreached while the test still passes. On the readout that loaded
       the clear's group while waiting, the test failed from an offset of
       34 cycles on.
   * - Older packets near 2^31
     - A packet whose t is exactly 2^31 from the commit time before the
       newest has no serial order against it. The RTL and both models count
       it as older and so ``LATE``, and no test sends one.
   * - Completion port of hx_lta_pack
     - The completion register reloads at every completed burst without
       waiting for its ready, safe by the timing bound of the hx_lta
       datasheet. A bound handshake checker now guards it, but the two
       planted faults tried were stopped first by other assertions, so that
       checker has not been seen to fire (hx_lta datasheet, section 9.4).
