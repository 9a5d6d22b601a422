.. ============================================================================
.. verification.rst : top-level test plan of hx_xeng
.. ============================================================================

=====================================
Holbrook-XENG Top-Level Test Plan
=====================================

1 Testbench
===========

The top-level tests drive ``hx_xeng`` through its four ports only, and every
expected value comes from a Python transaction model written from the
Interface Specification. The testbench is cocotb 2.1 with cocotbext-axi, built
with Verilator through ``dv/run_tests.py`` (``make test``). Both builds run the
same tests of ``dv/tests/test_top.py``. The small build runs them all in one
suite, ``top_small``. Each test of the large build is a suite of its own,
``top_large_<test>`` without the ``test_`` prefix, and these suites share one
Verilator model and run side by side. The cover points need every test in
one process, so they are checked on the small build. Flops start random
(Verilator ``--x-initial unique``) and the memory model is filled with
random bytes before every test, so the first reset of a run leaves genuinely
random state behind it.

The components are listed below.

=================  =============================  ==============================================
Component          File                           Job
=================  =============================  ==============================================
Packet source      ``dv/tb/hx_source.py``         Drives ``s_axis`` one beat per cycle from a
                                                  start cycle per packet, and stamps the cycle
                                                  of each packet's first and last beat
Memory             ``dv/tb/hx_memory.py``         Read and write halves on ``m_axi``
                                                  with random read latency, random write
                                                  response delay, random gaps on all five
                                                  channels and byte counts per direction, ID
                                                  and region. It checks burst size, length,
                                                  type, cache, strobes and 4 KB boundaries.
Register master    ``dv/tb/hx_regs.py``           AxiLiteMaster with helpers named after the
                                                  register map
Output sink        ``dv/tb/hx_sink.py``           Stream sink with a random or held
                                                  ``m_axis_tready``, and the packet parser
Environment        ``dv/tb/hx_env.py``            Clock, reset, cycle watchdog, port rules and
                                                  the comparison of packets and counters
Model              ``dv/model/hx_model.py``       Ingest, integration, accumulation, readout
                                                  and counters
Packets            ``dv/model/hx_packets.py``     Input packet builder and output packet
                                                  parser, using the names of ``hx_defs.vh``
=================  =============================  ==============================================

The source, the memory and the sink are served by one task at the falling
clock edge, which reads the outputs and writes the next inputs through the
simulator handles directly. The clock and these writes take effect at once,
so a cycle costs two evaluations of the model. Reading at the falling edge
gives the values of the next rising edge because every output of the block
is driven from a register, which ``make elab`` checks. The one exception,
``rst_n``, is written by the environment only at a falling edge. The register
master is cocotbext-axi's ``AxiLiteMaster``.

The environment also checks the port rules of the Interface Specification in
every cycle. While ``rst_n`` is low no ready or valid of the block and no
``irq`` may be high, from the first falling edge after power-on and from the
second falling edge after a later fall of ``rst_n``, because the values read
in the cycle of the fall were read before it. ``s_axis_tready`` must be low
for three edges after ``rst_n`` rises and high in every later cycle, and
``m_axi_rready`` and ``m_axi_bready`` must be high outside reset.

The checker ``hx_port_reset_checker``, bound into ``hx_xeng``, checks the
same reset rules inside the simulation from time 0. The ports must be quiet
while ``rst_n`` is low, checked without a clock and at both clock edges, and
at every rising edge at which the synchronizer output or the reset copy of
the unit behind a port is high. ``s_axis_tready`` must be low at the third
and high at the fourth rising edge after ``rst_n`` rises. None of these
checks waits for a first edge or a first reset.

2 Reference Model
=================

The model takes the packets as they were sent, with their cycle stamps, and the
cycles at which START and STOP were written. Its ingest part applies the header
checks, the frame window, the anchor and the close rules in the order of the
specification and produces the frame tokens and the event counts. Its
integration part applies the boundaries, the region alternation, first frames,
saturating accumulation per frame and the weights, and produces every output
packet, header beat included.

The products are computed with NumPy ``einsum`` over the whole signal matrix of
each frame, with the signals of absent antennas zeroed, and are then cut into
tiles by the tile table. Accumulation is per frame and per component, with
-2^31 sticky. ``dv/tests/test_model.py`` checks the model against plain complex
arithmetic per cell, the payload layout against a decoder written from the byte
table, the diagonal-tile symmetry, and hand-worked window and saturation cases.
It runs as the first test of each suite and also as a plain script.

2.1 Outcomes that depend on timing
----------------------------------

The specification leaves some outcomes to the design's own pipeline. The tests
are built so that none of them matters, and the model refuses to guess.

* A timeout is decided from the packet stamps. Any packet event, START or STOP
  closer than 64 cycles to a frame's timeout makes the model raise
  ``Undetermined``, which fails the test as a testbench fault. The tests place
  timeouts several thousand cycles away from any packet.
* Whether a frame finds a free slot depends on compute and readout timing. Only
  ``test_output_held`` drops frames. It runs at interval 0 with one group, so
  every accepted frame is its own integration, and the set of dropped frames is
  read from the INDEX fields of the data packets. The model is then run with
  that set, and every other count must match exactly.
* ``TOKEN_HELD`` depends on readout speed. It is not compared except in
  ``test_output_held``, where it must be at least one.
* A run of at most six frames is sent back to back, because the six frame
  buffer slots hold all of them and none can be dropped. Longer runs, and runs
  with timeouts, send one frame per 12,288 cycles, the full rate of target 1.

3 Tests
=======

Every test starts with a reset, fills the memory with random bytes, and runs
under a cycle watchdog of 600,000 cycles. Unless stated otherwise, the memory
has 10% random gaps on every channel and read latencies of 4 to 64 cycles, and
the output sink pauses in 10% of cycles. Each test compares every output
packet (header beat, payload words and weights), all event counters, the port
rules and, for diagonal tiles, the conjugate symmetry and the zero imaginary
part of real autocorrelations read from the output packets.

The tests are listed below in the order in which they run.

===============================  ==========================================================  ==========================
Test                             Stimulus and checks                                         Covers
===============================  ==========================================================  ==========================
``test_model_selfcheck``         Model self-check (section 2)                                Model
``test_random_initial_state``    First reset from random flops and memory; every register    Reset values, review 3
                                 reset value, counters zero, SLVERR on an unlisted address,
                                 RO write ignored, RWS write refused while running; one
                                 integration of two groups
``test_random_g1_n0``            Random 4-bit data with -8, 1 group, n = 0, 4 integrations   Target 4
``test_random_g2_n1``            2 groups, n = 1, a partial and a full integration            Target 4, PARTIAL
``test_random_g3_n2``            3 groups, n = 2, two partial integrations                    Target 4
``test_parallel_hand``           Parallel-hand mode, 2 groups, n = 1, two integrations        Parallel hand, target 4
``test_missing_late_duplicate``  Antenna missing in group 1 only (timeout), its packet        Corner case 1, review 2,
                                 after the timeout (LATE), duplicates in an open frame and    weights per group
                                 in a complete frame waiting behind an open one, a late
                                 packet for a timed-out open frame
``test_third_frame_forces``      An open frame with a missing antenna is closed by the        Section 3.4 step 3
                                 first packet of a third frame, well before its timeout;
                                 the straggler after that is LATE
``test_bad_packets``             Every header reason, payload BAD_KEEP, TRUNCATED and         Section 3.3
                                 OVERLONG followed by a good packet of the same antenna,
                                 a truncated payload with no retry, a packet while stopped
``test_one_frame_stop``          One frame then STOP: full readout, STOPPED and               Review 1, section 5.2
                                 INTEGRATION_SENT causes, ``irq`` level and W1C; then
                                 START with STOP while stopped, and CLEAR_COUNTERS
``test_output_held``             ``m_axis_tready`` held for 10 frame periods at n = 0:         Corner case 4, review 7
                                 drops counted, accepted frames exact, input never stalled
``test_reset_in_traffic``        Reset in mid-packet with RMW traffic; a packet beat and a    Reset under traffic
                                 register read address taken at the 4th edge after
                                 ``rst_n`` rises, a fresh memory model; then a clean
                                 integration
``test_reset_in_readout``        Reset after the first data packet (during the weight         Corner case 5, review 3
                                 packet), the same accesses at the 4th edge, then an
                                 integration with the same keys
``test_time_wrap``               t from 2^32 - 3 across the wrap at n = 1                     Review 5
``test_anchor_far_ahead``        QUORUM 2: first frame opened by the second antenna, a        Review (anchor rule)
                                 packet at t + 2^20 in mid-frame is UNANCHORED
``test_restart_earlier_t``       Stop, then start with a much earlier t                       Review (restart)
``test_saturation``              Near-limit words written into memory after the first        Corner case 3, review 9
                                 frame: overflow and exact limit at both signs, a real
                                 autocorrelation, stickiness in a later frame
``test_target1_throughput``      9 frames at one per 12,288 cycles, packets spread over      Target 1, review 11
                                 the period, read latency 32 to 256 cycles; engine busy
                                 over 8 frame periods after the first frame closes
``test_target2_traffic``         Complete integrations at n = 0 (one group without frames)   Target 2, review 8
                                 and n = 2, each stopped and read out; bytes per region
``test_write_responses_held``    Responses of the first frame's last 16 bursts held for      RMW order
                                 more than one frame period, one group, n = 2, two frames
                                 one period apart; writes unanswered at the next RMW read
``test_cover_points``            Every cover point of section 4 was hit                       Section 4
===============================  ==========================================================  ==========================

3.1 Target measurements
-----------------------

Target 1 reads ``CYCLES`` and ``ENGINE_BUSY[k]`` once the first frame has
closed and again 8 frame periods later. The busy figure of each engine is the
ratio of the two differences, and it must lie within 3 points of the computed
load, rounds x 4 channels x 256 samples per 12,288 cycles (75.0% large, 83.3%
small). The test also requires zero dropped and late frames and no cycle with
``s_axis_tready`` low. The measured figures are written to the test log.

Target 2 credits every read and write burst to a region by its address. For
each region the expected bytes are, summed over the integrations placed in it
and over their groups with FRAMES above zero:

* RMW reads (ID 0): (FRAMES - 1) x T x 4 x 256 x 8,
* readout reads (ID 1): T x 4 x 256 x 8,
* writes (ID 0): FRAMES x T x 4 x 256 x 8.

Reads of both IDs together must equal the writes, and no burst may fall outside
the regions.

4 Cover Points
==============

The cover points are collected from the model's view of each test that passed
its comparison, and ``test_cover_points`` fails if any was missed. They are:

* every packet outcome of section 3.3 of the Interface Specification,
* every way a frame closes (complete, timeout, forced by a third frame, stop),
* intervals 0, 1 and 2, and 1, 2 and 3 active groups,
* full and partial integrations, a group without frames, a saturated group,
* both regions, an integration index across the 2^32 wrap,
* a held token and a dropped frame (from the counters),
* reset in traffic, reset in readout, write responses held.

5 Tests of This Release's Features
==================================

The top-level tests of 8-bit samples, commits, the test-pattern source and
the head-only flow control are in their own modules and suites. Each module
has a small-build suite that runs all its tests and large-build suites that
share them out. Their expected values come from the model (with
``dv/model/hx_tpg_model.py`` for the pattern packets) and NumPy. The modules
are listed below.

======================  =====================================  ==================================================
Module                  Suites                                 Checks
======================  =====================================  ==================================================
``test_top_width.py``   ``width_small``, ``width_large_a``     8-bit samples in both modes with -128 in both
                        to ``_c``                              components, the accumulator worst case, target 1
                                                               at 49,152 cycles per frame, target 2, and 8-bit
                                                               saturation at interval 10
``test_top_commit.py``  ``commit_small_a``, ``_b``,            Mode, interval, group count, enable and width
                        ``commit_large_a`` to ``_e``           commits under traffic, the epoch case with t_c =
                                                               2^n, a commit held at the region handover, stop
                                                               and restart, a stuck counter after a start, the
                                                               output held past the slot count, and the
                                                               COMMIT_PENDING, COMMIT_REFUSED and interrupt rules
``test_top_tpg.py``     ``top_tpg_small``,                     Both patterns and widths bit-exact, the rotation
                        ``top_tpg_large_a`` and ``_b``         rule checked from the output alone, antenna
                                                               enables, external packets discarded and counted,
                                                               reset in a pattern run
``test_top_flow.py``    ``top_flow_small``,                    Target 3 in parallel hand with two antennas
                        ``top_flow_large_a`` to ``_c``         missing, target 1 at a fixed 256-cycle read
                                                               latency at n = 0 and n = 2, and memory
                                                               backpressure with frames dropped and recovery
======================  =====================================  ==================================================

Target 3 reads the counters of ``hx_tile_power_monitor``, which is bound into
every engine and counts, per stage, the cycles with the stage clock enable
high, and the bit changes at the multiplier operand inputs of every cell in
cycles where that cell's product is not taken. The test takes their
differences over the 8 frame periods after the first frame closes.

6 Not Tested
============

The items below are not covered by these tests.

* A register read and write meeting in one cycle, and START with STOP written
  while running, are not driven at the top level.
* A completion and a third frame meeting in one cycle are not driven, because
  the outcome of section 7.2 needs the two in the same cycle, which the single
  input stream cannot produce at the top level.

7 Results
=========

The results below were measured with ``make test`` (``dv/run_tests.py``, bound
checkers included, default seeds) on a shared and heavily loaded machine. The
run times are wall-clock times of that run.

===========================================  ==============  ==============
Figure                                       Large           Small
===========================================  ==============  ==============
Tests passed                                 20 of 20        21 of 21
Slowest suite run time                       242 s           544 s
Engine busy, target 1 (computed load)        75.00% on each  83.33% (83.3%)
                                             engine (75.0%)
RMW reads, region 0, target 2 (bytes)        884,736         245,760
Readout reads, region 0 (bytes)              884,736         245,760
Writes, region 0 (bytes)                     1,769,472       491,520
Readout reads and writes, region 1 (bytes)   294,912         81,920
===========================================  ==============  ==============

In target 2, region 0 holds the first integration at n = 0 (two groups, one
frame each) and the integration at n = 2 (one group, four frames). Region 1
holds the second integration at n = 0, whose group 1 has no frame and is sent
without reading memory.

Two failures were found and fixed during the run. ``test_random_g2_n1`` hung
the block when the next group's information reached the readout after a weight
packet ended: the readout restarted its group index from zero. In the large
build, ``test_write_responses_held`` ran out of its stop limit, because with
every write response held for more than a frame period the accumulator
works through only as many bursts per hold as it keeps in flight, and two
large-build frames then take about half a million cycles. The test now
holds only the responses of the first frame's last 16 bursts, past the
second frame's first RMW read, and asserts that writes are still unanswered
at that read. It runs in about 51,000 cycles on the large build.

8 Run Time
==========

Every suite runs in each CI run through ``make test`` (Build and Test,
section 4). A suite must finish within half of its wall-clock limit
(``timeout_s``), so that a loaded or smaller CI machine still has a factor
of two in hand. The runner flags a suite above half as ``NEAR LIMIT`` and
lists it at the end. A suite killed at its limit reports the test that was
running as ``TIMEOUT`` and the tests after it as ``NOTRUN``, and keeps the
results of the tests that had already finished.

The CPU time of ``make test`` in the two-core run of ``.ci/run`` on a clean
clone (Build and Test, section 4.2; README, CI time) divides as given in the
following table. The run took 55.4 minutes of wall-clock time on 2 cores and
passed 347 tests.

=================================  ======  ============================================
Part                               Count   CPU time
=================================  ======  ============================================
Model builds                       26      30.7 min (``hx_xeng`` large 9.2 at
                                           ``-O2``, ``hx_compute_harness`` large
                                           7.1 at ``-O2``, ``hx_xeng`` small 3.5,
                                           ``hx_compute_harness`` small 1.8, the
                                           other 22 models 9.1)
Unit suites                        24      14.1 min
Small-build top-level suites       6       14.6 min
Large-build top-level suites       33      48.6 min
=================================  ======  ============================================

No suite came near half of its limit: the largest share was
``commit_large_c`` with 236 s of its 1,800 s (13%). In the eight-core run of
``.ci/run`` the same suites took 88.6 minutes of CPU time and the builds
39.3, more than on two cores; eight processes sharing the memory
bandwidth and caches is the likely reason, which was not checked.
``make test`` took 20.2 minutes of wall-clock time there, and the
largest share of a limit was 16% (``commit_large_c``). The costliest suites were
``hx_compute_large`` (284 s of CPU time), ``width_large_c`` (264 s),
``commit_large_c`` (233 s), ``top_small`` (230 s) and ``commit_large_d`` and
``_e`` (about 200 s each).

Where the time of a large-build top-level test goes was read from one run of
``top_large_target1_throughput`` (106 s of CPU time, 138,000 cycles) on an
idle machine. cocotb's profiler (``COCOTB_ENABLE_PROFILING``) counted 28 s in
Python, of which the per-cycle task of ``dv/tb/hx_env.py`` with the port
models took 14 s and cocotb's scheduling of the two tasks resumed every
cycle (that falling-edge task and the rising-edge cycle counter of
``hx_env``) about 10 s; the profiler inflates these figures. ``perf`` on the simulator process
put about three quarters of the samples in the Verilator model and its
runtime: the input-change evaluation (Verilator's ``ico`` functions) of the
tiles and the top, about 12% (the latch of ``hx_clock_gate``, which follows
the clock input, is the likely reason, which was not checked), Verilator's
assertion-enable lookup (``VerilatedContext::assertCtlGet``, a call into the
runtime for each assertion check in Verilator 5.052; Verilator's change
"Inline VerilatedContext::assertCtlGet", merged after 5.052 was released,
makes it inline) 8%, and the rest
spread over the tile cells and the other units. Building the large
``hx_xeng`` model at ``-O1`` in place of ``-O2`` saved 209 s of build CPU
time but cost 5% to 10% more in ``commit_large_c`` and ``width_large_c``, so
the two are about even over the 33 large-build suites; for the large
``hx_compute_harness`` ``-O1`` saved 159 s of build time and cost 44 s in its
suite. These comparisons were one run each, on an idle 8-core machine
against the two-core CI run.
