.. ============================================================================
.. verification.rst : top-level test plan of hx_xeng
.. ============================================================================

=====================================
Holbrook-XENG Top-Level Test Plan
=====================================

1 Testbench
===========

The top-level tests drive ``hx_xeng`` through its five ports only, and every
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
                                                  Error rules return SLVERR or DECERR on
                                                  chosen write responses and read beats
                                                  (section 5.1) and log those taken. The
                                                  readout monitor (section 3.3) watches
                                                  every burst
Register master    ``dv/tb/hx_regs.py``           AxiLiteMaster with helpers named after the
                                                  register map
Output sink        ``dv/tb/hx_sink.py``           Stream sink with a random or held
                                                  ``m_axis_tready``, and the packet parser
Beam sink          ``dv/tb/hx_sink.py``           Sink of ``m_axis_beam`` with
                                                  ``m_axis_beam_tready`` high one edge in n
                                                  (``beam_ready_every``), packets as lists of
                                                  512-bit beats (``beam_packets``). A beat
                                                  that changes or is withdrawn while stalled,
                                                  or a ``tkeep`` that is not all ones, stops
                                                  the test (``BeamStreamFault``)
Environment        ``dv/tb/hx_env.py``            Clock, reset, cycle watchdog, port rules and
                                                  the comparison of packets and counters
Model              ``dv/model/hx_model.py``       Ingest, commits, records, accumulation,
                                                  readout and counters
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
integration part applies the boundaries, the records of every subarray, first frames,
saturating accumulation per frame and the weights, and produces every output
packet, header beat included.

The products are computed with NumPy ``einsum`` over the whole signal matrix of
each frame, with the signals of absent antennas zeroed, and are then cut into
tiles by the tile table. Accumulation is per frame and per component, with
-2^31 sticky. ``dv/tests/test_model.py`` checks the model against plain complex
arithmetic per cell, the payload layout against a decoder written from the byte
table, the diagonal-tile symmetry, and hand-worked window and saturation cases.
It runs as the first test of each suite and also as a plain script.

The model also takes the error responses that the block accepted, each as its
kind (write response, RMW read beat or readout read beat), half and ordinal.
The ordinal counts the responses or beats of that kind in that half since
reset. While one subarray at a time has records in a half, a record's traffic
in that half ends before the next record there begins, so the ordinal names
the record, and for readout beats the group. With records of two subarrays
in one half the ordinals interleave, and the model raises ``Undetermined``
rather than place an error. From these the model gives the counts of events 23 to 25, the
MEM_ERROR cause and the ERROR bit of every output packet. An error response
that no expected traffic explains fails the test.

2.1 Subarrays
-------------

A configuration holds the global fields and the four block masks and
intervals. The reset value gives subarray 0 every block of the build, so a
test that never writes ``SUB_CONFIG`` runs the default configuration, and the
testbench then leaves those registers alone. The model of a COMMIT takes the
named set from ``CTRL.SUBARRAYS`` (0 names all four), checks the six rules of
the commit table against the configuration last applied, and counts event 26
for a refusal by a rule or while pending. An accepted COMMIT merges the shadow
values of the named subarrays into the configuration in force, takes m as the
largest interval of a named subarray's old and new configuration with blocks
(0 when none has blocks) and toggles the epoch bits of the named subarrays
only. A START is refused on rules 1 to 4 and on an illegal shadow, and is
ignored while running.

The integration part keeps the current record of every subarray and handles
each token in the three steps of the specification. A token ends a record
when the subarray has no blocks, its epoch or index differs, or its mask,
interval, mode, width or group count differs. A subarray that had a record
opens in the other half. Any other subarray opens in half 0 if it can open
there when the token passes, otherwise in half 1. Records closed by the same
token are still CLOSING then, and records that an opening of the same token
must wait for are FREE by the time it passes, so those cases are decided.
Whether a record closed by an earlier token is still read out depends on the
readout speed. When the choice depends on such a record the model raises
``Undetermined``, unless the test passes ``settled``, which states that every
record closed by an earlier token is FREE when the next token arrives. After a
stop every record is FREE, because the block stops only then.

Closed records are kept in closing order, by subarray number within one
token, which is the readout order. A record's data packet holds its member
tiles in table order, and its weight packet the 8 by 8 squares of its block
pairs, taken from a per-group antenna by antenna count matrix. Saturation
and the SATURATION count use the member tiles only. The model also gives, per
record, the bursts that its tiles take in its half for every group with
frames, which the readout monitor and target 2 use.

``dv/tests/test_model.py`` checks the membership of tiles and block pairs
against the tile coordinates, every commit rule with a case that breaks it
and one that keeps it, the refused START and COMMIT, a commit that names only
subarray 1, a commit of an empty subarray with m = 0 (Design review, finding
22), two subarrays at n = 0 and n = 3 sharing half 0 against plain complex
arithmetic and a direct weight count (finding 19), a record that must wait for
its own readout with and without a commit that moves it (finding 18), the half
of a split subarray (finding 20), all eight records in use, and the readout
monitor.

2.2 Outcomes that depend on timing
----------------------------------

The specification leaves some outcomes to the design's own pipeline. The tests
are built so that none of them matters, and the model refuses to guess.

* A timeout is decided from the packet stamps. Any packet event, START or STOP
  closer than 64 cycles to a frame's timeout makes the model raise
  ``Undetermined``, which fails the test as a testbench fault. The tests place
  timeouts several thousand cycles away from any packet.
* Whether a frame finds a free slot depends on compute and readout timing. Of
  the tests in this table, only ``test_output_held`` and
  ``test_output_held_frames`` drop frames. ``test_output_held`` runs at
  interval 0 with one group, so every accepted frame is its own integration,
  and the set of dropped frames is read from the INDEX fields of the data
  packets. ``test_output_held_frames`` runs at interval 2 and takes the one
  contiguous run of frames whose loss gives the FRAMES field of every data
  packet. The model is then run with that set, and every other count must
  match exactly.
* ``TOKEN_HELD`` depends on readout speed. It is not compared except in the
  three ``test_output_held`` tests, where it must be at least one.
* A run of at most six frames is sent back to back, because the six frame
  buffer slots hold all of them and none can be dropped. Longer runs, and runs
  with timeouts, send one frame per 12,288 cycles, the full rate of target 1.
  ``test_missing_late_duplicate`` sends its two frames of one t back to back
  and the next t one frame period later. ``test_output_held_frames`` sends the
  frames that arrive behind its held token back to back, because none of them
  is computed before the release.
  ``test_weight_boundary_walk`` sends one 4-bit parallel-hand frame per
  compute time of such a frame plus 1,024 cycles (6,144 large, 7,168 small),
  and its ``FRAME_DROPPED`` count must be zero.

2.3 Spectral kurtosis
---------------------

A configuration also holds the SK enable and the (LOWER, UPPER) thresholds of
every subarray. A START applies all of them, and an accepted COMMIT merges
those of the named subarrays with their masks and intervals, so a COMMIT that
changes only SK values toggles the epochs of the subarrays it names like any
other. An accepted packet is judged with the values of the subarray whose
mask, in the configuration of the packet's own frame, holds the antenna's
block. When no mask holds it, or that subarray's enable is clear, the packet
passes unjudged.

For a judged packet the model forms S1 and S2 per channel and polarization
with NumPy in 64-bit integers and makes the two comparisons of the Interface
Specification (section 3.7) in Python integers, because the products reach
2^62 at 8 bits. The verdict keeps the low, high and zero vectors, with bit
2c+p for the pair (c, p), as ``hx_ingest_sk`` reports them. Every frame
carries an arrival bitmap and a valid bitmap. The window rules and
``FRAME_INCOMPLETE`` use the arrival bitmap, and the token carries the valid
bitmap as its mask, so a flagged antenna is left out of the products and
weights of that frame only. A failed verdict counts ``SK_FLAGGED``, and the
model lists the flags with the stamp of the packet's last beat, from which a
test forms ``SK_STATUS`` and the ``SK_FLAGGED`` cause after a clear.

The model applies a verdict at the packet's last beat. The design writes it
``HX_SK_LATENCY`` edges later and holds the frame's token until then, so the
tokens, their masks and the counts are the same. A W1C of ``SK_STATUS``
within that latency of a failing packet's last beat is left to the design's
timing, so a test must keep such writes away from failing packets. With every
SK enable clear, which is the reset value, the valid bitmap equals the
arrival bitmap and the model gives what it gave before SK was added.

``dv/tests/test_model.py`` checks the comparison against the ratio K in
fractions for noise, uniform, negative-limit and single-sample payloads under
six windows, the edge of constant power at -128, a flagged antenna that still
completes its frame and makes its next packet ``DUPLICATE``, an antenna in no
subarray, and a COMMIT that gives one subarray a new window at t_c while the
other keeps its own.

2.4 Walsh demodulation
----------------------

A configuration also holds the Walsh enable, step exponent p, blank count B,
offset and one index per antenna (``walsh_enable``, ``walsh_step``,
``walsh_blank``, ``walsh_offset`` and ``walsh_index`` of ``Config``). The
signs come from a 128 by 128 Sylvester Hadamard matrix built with
``numpy.kron`` in ``dv/model/hx_walsh.py``, not from the parity rule of the
Interface Specification (section 6.3), and ``dv/tests/test_model.py`` checks
once that the two readings agree at every (m, s). For a frame t the model
forms the phase of each time k, its step and blank bit, multiplies both
components of both polarizations of each antenna by its sign, sets the
blanked times to zero and then forms the products with einsum as before, with
the Walsh values of the frame's own configuration. A weight is the pair count
times K, and the header fields WALSH, STEP and BLANK are those of the record's
configuration. The model stops with an error if the Walsh fields change inside
one integration, which the commit rules forbid.

Rules 7 to 10 of the commit table and rule 11 of timed commits are checked by
``commit_rules`` and ``IngestModel.commit``, and a START by ``start_rules``.
A timed commit takes its t_c from ``COMMIT_TIME`` and is pending even before
a frame has opened. ``commit_tc`` gives what ``COMMIT_TC`` should read. The
pattern source model multiplies each pattern sample by the sign of its
antenna when the last START enabled demodulation.

``dv/tests/test_model.py`` checks the phase, step and blank rule across both
wraps (phase at 2^16 and t at 2^32), the table of K, the register and header
packing, the products against sample-by-sample arithmetic, samples at -8 and
-128 on negative steps, a crosstalk constant, weights with an antenna missing
and a run across t = 2^32. Five deliberate faults of the model (blanking,
offset, t, step and K ignored or shifted) each failed these checks. They were
applied to a copy of the model and not kept.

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
                                 reset value, ``ID`` fields IDENT, MAJOR and MINOR of
                                 release 1.0, counters zero, SLVERR on an unlisted address,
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
``test_third_frame_forces``      Three frames back to back: an open frame with a missing     Section 3.4 step 3
                                 antenna is closed by the first packet of the third, well
                                 before its timeout; the straggler after that is LATE
``test_bad_packets``             Every header reason, payload BAD_KEEP, TRUNCATED and         Section 3.3
                                 OVERLONG followed by a good packet of the same antenna,
                                 a truncated payload with no retry, a packet while stopped
``test_one_frame_stop``          One frame then STOP: full readout, STOPPED and               Review 1, section 5.2
                                 INTEGRATION_SENT causes, ``irq`` level and W1C; then
                                 START with STOP while stopped, and CLEAR_COUNTERS
``test_output_held``             ``m_axis_tready`` held at n = 0 until the last of 9         Corner case 4, review 7
                                 frames, one per 12,288 cycles, has arrived: drops
                                 counted, accepted frames exact, input never stalled
``test_output_held_interval1``   ``m_axis_tready`` held over six frames, one group,          Review 4
                                 n = 1, until frames 0 to 3 are written and the token of
                                 t = 4 is held: before the release no packet has left
                                 and region 0 is not FREE; then every packet exact and
                                 no frame dropped
``test_output_held_frames``      ``m_axis_tready`` held at n = 2 over 17 frames from         Review 7
                                 t = 203: t = 203 to 207 are computed, t = 208 to 216
                                 arrive back to back while the token of t = 208 is held,
                                 and t = 217 to 219 follow the release one frame period
                                 apart. The first frame without a slot, t = 214, is the
                                 third of an integration, which is sent with FRAMES 2;
                                 drops counted, accepted frames exact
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
``test_weight_macro_boundary``   Parallel hand at n = 0 with 3 groups, one frame in every     Weight storage
                                 group of both halves. Every block of a frame takes its own
                                 presence pattern, with antenna 6 missing and antennas 2, 5
                                 and 7 present, so that in every block-pair square entries
                                 22 and 23 differ, entries 45 and 46 differ and each bank
                                 holds counted and missing entries. No two frames share a
                                 pattern, and the weights of every group are exact
``test_weight_boundary_walk``    Parallel hand at n = 0 with 129 groups, one frame in        Weight storage
                                 groups 0, 1, 2, 4, ..., 128 of both halves, so every bit
                                 of the macro word address is set in some read. Three
                                 eighths of the antennas are missing in each frame, drawn
                                 so that each bank slice of every square holds counted and
                                 missing entries and differs from that slice in every other
                                 frame. Every two block pairs differ in every bank in some
                                 frame. The weights of every group of both halves are exact
``test_cover_points``            Every cover point of section 4 was hit                       Section 4
===============================  ==========================================================  ==========================

The two weight tests aim at the storage by block pair of the hx_output
datasheet, section 3.1. A row taken from the wrong bank edge, macro, group
word or half then differs from the model. In ``test_weight_macro_boundary``
the third bank of a square depends only on its column block, because the
edge rule fixes antennas 5 to 7 of every block, so the macro selects of that
bank are told apart by the walk alone. The output sink of
``test_weight_boundary_walk`` never pauses. Its cycle watchdog is twice the
planned length of the run (about 2.3 million cycles on the large build and
885,000 on the small one), because every group of both halves is read out
and most of them are sent as zeros.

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

Target 2 is also credited per record, by half and by the record's tile
addresses, because two subarrays can share a half. The accesses of every
512-byte burst are split at its readout reads, and the n-th part belongs to
the n-th record, in readout order, that takes that burst with frames in its
group. Each part must be exactly a first-frame write, then one RMW read and
one write per further frame, then one readout read. The bytes so credited to
each record must equal its T_s x 4 x 256 x 8 bytes per group and frame in the
same three terms. A record still open at the end of a test has no readout
read yet. Every top-level test that calls ``check_all`` runs this check, and
the target 2 tests also log the figures of every record.

3.2 Deliberate test bugs
------------------------

The deliberate test bugs below were applied to copies of the RTL, never to the
shipped RTL, and each copy was run with ``dv/run_tests.py --rtl-root`` to
show that the tests of these weaknesses can fail. They are not part of the
mutant table.

============================================  =======================================================  ================================================
Deliberate test bug                           Test                                                     Result
============================================  =======================================================  ================================================
hx_lta counts a sum of exactly 2^31 - 1 as    ``width_small::test_width8_saturation``                  Fails: word 1027 reads -2^31 where the model
an overflow                                                                                            gives 2^31 - 1
hx_tpg starts frame 0 in the third cycle      ``top_tpg_small::test_tpg_frame_timing``                 Fails: 3 packets reach ingest with the STOP
after the START, not the fourth                                                                        a cycle before the third header
hx_tpg waits one idle cycle after a frame     ``top_tpg_small::test_tpg_frame_timing``                 Fails: 64 packets reach ingest with the STOP
that ran past its period                                                                               at frame 1's first header, not 65
hx_wgt_bank reads the second 2048x39 macro    ``top_large_weight_macro_boundary``                      Fails: group 69's weights differ at 38 pairs
through the first macro's data                                                                         from pair 1,744 on, and group 70's at 253
                                                                                                       pairs
hx_xeng registers ``running`` once more on    ``top_tpg_small::test_tpg_start_latency``                Fails: the first header is taken 6 edges
its way to hx_tpg, so the START and the STOP                                                           after the START write was accepted, not 5.
both reach the source a cycle late                                                                     ``test_tpg_frame_timing`` passes
hx_tpg sends the first header of frame 0 in   ``top_tpg_small::test_tpg_restart_in_packet``            Fails: ``a_length`` of ``hx_tpg_checker``
the fourth cycle after the START even while                                                            stops the simulation in the cycle in which
a packet of the last run is in progress                                                                the cut packet should have ended
hx_tpg leaves an idle cycle after the packet  ``top_tpg_small::test_tpg_restart_in_packet``            Fails: frame 0 starts at edge 3082, the
of the last run before frame 0                                                                         model gives 3081. ``test_tpg_frame_timing``
                                                                                                       and ``test_tpg_start_latency`` pass
In region 1 only, hx_wgt takes the first      ``top_small::test_weight_boundary_walk``                 Fails: group 69's weights in region 1
2048x39 row (row 768 small) for a 256x34                                                               differ at 32 pairs from pair 432 (row 768).
row, so it selects no macro                                                                            ``test_weight_macro_boundary`` passes on the
                                                                                                       same copy
hx_wgt decodes row 5,120, the first row of    ``top_large_weight_boundary_walk``                       Fails: group 116's weights differ at 46 pairs
the third 2048x39 macro, to no macro                                                                   in region 0 and 47 in region 1, all in row
                                                                                                       5,120. ``top_large_weight_macro_boundary``
                                                                                                       passes on the same copy
hx_ingest_config takes t_c as the first       ``commit_small_c::test_commit_interval_boundary``        Fails: the first commit applies from t = 4
multiple of 2^m at or after t_new, not                                                                 instead of t = 6, and 16 output packets leave
later than it                                                                                          where the model gives 14.
                                                                                                       ``commit_small_a::test_commit_interval_up_down``
                                                                                                       and ``ingest_small::test_commit_interval`` pass
                                                                                                       with it.
hx_readout reports a region done when its     ``top_small::test_output_held_interval1``                Fails: the bound checker ``hx_output_checker``
last data packet ends, before the weight                                                               stops the simulation on a weight update and read
packet                                                                                                 of region 0 at once.
hx_tsched takes the second slot of an         ``hx_compute_small::test_slot_reuse``                    Fails: ``assert_acquire_free_slot``
8-bit pair as the slot after the first                                                                 when the full-polarization pair is
(modulo six) and ignores ``frm_slot2``                                                                 acquired as slots 0 and 1 in place
                                                                                                       of 0 and 5, while slot 1 is still
                                                                                                       in use. The suite as it stood before
                                                                                                       that pair passes all 13 tests
``HX_REGION_CLOSING`` of the include file     ``top_small::test_random_g2_n1`` and                     With the bound checkers, ``a_readout_written``
coded as READOUT (3), so a record is read     ``test_random_g3_n2``, first with the bound              of ``hx_dump_checker`` stops both tests at
out as soon as it closes                      checkers and then on a copy of the testbench             3,700 cycles. Without them the readout monitor
                                              that leaves them out                                     fails both: an RMW read after a readout read
                                                                                                       at edge 43,231 (g2_n1), and a readout read
                                                                                                       with a write unanswered at edge 45,877 (g3_n2)
hx_dump opens a record without requiring it   ``hx_dump_small::test_reopen_in_readout`` and            With the checker, ``a_open_free`` stops the two
to be FREE (finding 18)                       ``test_reopen_in_readout_moved``, first with the bound   tests at 674 ns and 686 ns, where record 0 opens
                                              checkers and then on a copy of the testbench that        in READOUT. Without it, both fail on a frame
                                              leaves ``hx_dump_checker`` out                           command sent while the token must wait for
                                                                                                       record_done
The same bug                                  ``subarray_small_hold_a::test_readout_held_no_commit``   Fails: ``a_open_free`` of ``hx_dump_checker``
                                              and ``test_readout_held_commit_move``                    stops both tests at 52,425 ns, where record 1
                                                                                                       opens in READOUT
hx_readout reads every tile of the record's   ``subarray_small::test_two_intervals``                   Fails: the readout monitor stops the test at
half, not only the tiles of the record's                                                               edge 11,289, on an RMW read of burst 0xe000
blocks (finding 19)                                                                                    after its readout read, where a first-frame
                                                                                                       write must come first
hx_dump opens a subarray without a current    ``hx_dump_small::test_split_opens_at_once``              Fails: the frame command of t = 3 has halves
record in half 0 only (finding 20)                                                                     0b01, the model gives 0b11
The same bug                                  ``subarray_small_hold_b::test_split_under_traffic``      Fails: 21 bursts of half 0 from 0xe000 on belong
                                                                                                       to no record of the model, and record 3
                                                                                                       (subarray 1, index 1) has no traffic. The
                                                                                                       counters read after t = 9 show TOKEN_HELD 1
hx_dump marks a frame as first from the       ``subarray_small_hold_a::test_target2_per_record``       Fails: the readout monitor stops the test at
count of subarray 0's record in the half,                                                              edge 46,032, on an RMW read of burst 0xe000
not from the count of the frame's own record                                                           after its readout read, where a first-frame
(finding 21)                                                                                           write must come first. The crediting per record
                                                                                                       is not reached
hx_ingest_config counts the interval of a     ``ingest_small::test_sub_commit_empty_named``            Fails: the commit time is 16, the model gives 10
named subarray without blocks in the commit
time (finding 22)
The same bug                                  ``subarray_small::test_commit_refusals``                 Passes. The empty subarray of its commit has
                                                                                                       interval 0, so m is 0 with the bug as well
hx_readout issues no read of a record until   ``hx_output_small::test_read_ahead_rate``                Fails: the read rate is 0.3907 beats per cycle,
the record before it has been sent (finding                                                            below 0.40
23)
The same bug                                  ``subarray_small_hold_c::test_n0_latency256`` and        Both pass, with no token held and no frame
                                              ``subarray_large_n0_latency256``                         dropped. The 208-beat readout ring of hx_lta
                                                                                                       allows about 0.78 beats per cycle, so one read
                                                                                                       latency lost per record does not hold a token
The bug of finding 23                         ``hx_output_large::test_read_ahead_rate``                Passes: 0.4116 beats per cycle against 0.40
The bug of finding 23                         ``hx_output_small::test_read_ahead_records`` and         Fails on both builds: the last read is issued
                                              ``hx_output_large::test_read_ahead_records``, added for  572 cycles after the first, 496 of them waiting
                                              it                                                       at the record change after the 32nd of 64
                                                                                                       reads. The unchanged RTL waits at most 9 cycles
The bugs of findings 18, 20 and 22            ``hx_dump_large::test_reopen_in_readout``,               Fail as on the small build: ``a_open_free`` at
                                              ``hx_dump_large::test_split_opens_at_once`` and          674 ns, halves 0b01 for 0b11 at t = 3, and
                                              ``ingest_large::test_sub_commit_empty_named``            commit time 16 for 10
hx_csr passes the live ``SK_ENABLE`` and      ``sk_commit_small::test_sk_window_commit``               Fails: frame t = 5 of subarray 0 weighs
``SK_WINDOW`` registers to hx_ingest, which                                                            antennas 0 to 3 as 0 and 4 to 5 as 1,024, the
judges each packet at its header with them                                                             reverse of the model, subarray 1's integration
(finding 24)                                                                                           counts 4,096 where the model gives 3,072, and
                                                                                                       ``SK_FLAGGED`` reads 45 for 48
The bug of finding 24                         ``sk_commit_large_window_commit``                        Fails: the same pattern, with ``SK_FLAGGED``
                                              (``test_sk_window_commit``)                              90 for 106
hx_opnet keeps one Walsh index copy per       ``walsh_commit_small::test_reopen_held_drain``           Fails: 56 words of the first data packet
frame, taken at its first quad read, in                                                                differ from the model, from word 770 (tile
place of one per chunk buffer (finding 25)                                                             0, channel 3, cell 2)
The bug of finding 25                         ``walsh_commit_large_reopen_held_drain``                 Fails: the same 56 words from word 770
hx_ingest resolves a timed commit as an       ``walsh_commit_small::test_timed_index_commit``,         ``a_timed_tc`` of ``hx_ingest_checker`` stops
untimed one and ignores ``COMMIT_TIME``       ``test_timed_global_commit`` and                         the first test at 8,595 ns (pending t_c 10,
(finding 26)                                  ``test_timed_refusals``                                  programmed 12), so all three are reported
                                                                                                       failed. On a copy of the testbench without that
                                                                                                       checker's bind, all three run and fail on their
                                                                                                       own checks, the first with ``COMMIT_TC`` reading
                                                                                                       10 after the COMMIT
hx_csr accepts a COMMIT that changes a Walsh  ``walsh_commit_small::test_tpg_walsh`` and               ``test_tpg_walsh`` fails: the index change of
value while the pattern source is selected    ``test_walsh_refusals``                                  antenna 3 under the pattern source leaves
(finding 27)                                                                                           STATUS 0x19 without COMMIT_REFUSED and with
                                                                                                       COMMIT_PENDING. ``test_walsh_refusals``
                                                                                                       passes, because it has no pattern source
hx_ingest drops the valid bit of a passing    ``ingest_small::test_sk_verdict_at_*`` (all three) and   All three fail on both builds. The token of t =
verdict when its frame's token enters the     the same tests of ``ingest_large``                       42 (verdict in the cycle of the third frame's
queue in the same cycle                                                                                close) carries mask 0x1 where the model gives
                                                                                                       0x3, and the tokens of t = 64 and 84 (verdict
                                                                                                       one cycle after a timeout or stop close) carry
                                                                                                       0x0 for 0x2. The other 40 tests of
                                                                                                       ``ingest_small`` pass
hx_ingest drops the valid bit of a passing    ``ingest_small::test_sk_verdict_at_timeout_close``       Fails: the token of t = 62 (verdict in the cycle
verdict in a cycle in which a frame times                                                              of the timeout) carries mask 0x0 for 0x2. The
out                                                                                                    other 42 tests pass
hx_ingest_config takes the SK values in       ``ingest_small::test_sk_subarrays_and_commit``,          ``a_sk_active_enable`` fails in both ingest
force from the high side for every token      ``ingest_large::test_sk_active_values`` and              tests, with enables 0b0011 in force where 0b0001
                                              ``sk_commit_small::test_sk_window_commit``               is expected, and ``a_sk_active_windows`` in the
                                                                                                       third at 6,023 ns, with subarray 0's new window
                                                                                                       (0x1C00_0C00) where the old one (0x2800_1800) is
                                                                                                       expected
hx_ingest_config takes the SK values in       ``ingest_small::test_sk_subarrays_and_commit``           ``a_sk_active_enable`` fails, with enables
force from the low side for every token                                                                0b0001 in force where 0b0011 is expected
hx_dump takes a new record's Walsh fields     ``walsh_commit_small``, the whole suite                  ``a_frame_walsh`` of ``hx_dump_checker`` stops
from its token input port, the next token,                                                             ``test_reopen_held_drain`` at 1,777 ns with
and not from the token that opens the record                                                           fields 0x9 on the frame and 0x50e388b in the
                                                                                                       record. The simulation ends there, so the five
                                                                                                       tests after it did not run
hx_csr keeps a COMMIT with SWAP pending, and  ``beam_commit_small_a::test_finding29_swap_beams_off``   Both fail. With every beam off, COMMIT_PENDING
refuses later COMMITs and window writes,      and ``hx_csr_small::swap_with_beams_off``                is still set 36,864 cycles after the swap
until hx_beam sends or drops a packet                                                                  COMMIT. The unit test reads BEAM_STATUS 0x2
(finding 29)                                                                                           (SHADOW_BUSY) after ``commit_pending`` has
                                                                                                       fallen
hx_csr refuses a window write only while a    ``test_finding30_refused_in_flight`` and                 Both fail. After the swap and after the STOP,
COMMIT with SWAP is pending, not while a      ``test_finding30_across_stop`` of                        BEAM_STATUS shows BANK1_FRAMES without
frame of the shadow bank holds a slot         ``beam_commit_small_a``                                  SHADOW_BUSY and the window writes are answered
(finding 30)                                                                                           OKAY. They reach frames in flight, so 3,893
                                                                                                       components of the packet of t = 22 and 2,978 of
                                                                                                       t = 31 differ from the model
The bug of finding 30                         ``hx_csr_small::window_refused_by_frames`` and           Both fail: BEAM_STATUS reads 0x9 and 0xc,
                                              ``window_across_stop``                                   without SHADOW_BUSY, while ``bank_frames`` names
                                                                                                       the shadow bank
hx_beam_weights generates one weight per two  ``beam_flow_large_finding31_parallel_4bit``              Fails: ``a_fill_latency`` of
cycles, so a channel table fill takes 1,024                                                            ``hx_beam_weights_checker`` stops the test at
cycles in the large build (finding 31)                                                                 34,341 ns, with no ``fill_done`` 273 cycles
                                                                                                       after ``fill_start``
The bug of finding 31                         ``beam_flow_large_finding31_parallel_4bit``, on a copy   Fails: ``a_pass_budget`` of ``hx_beam_checker``
                                              of the testbench without the bind of                     stops the test at 43,525 ns, on a pass longer
                                              ``hx_beam_weights_checker``                              than 4,864 cycles
hx_beam_pack grants a pass only when the      ``beam_flow_small_c::test_finding32_hold_recovery``      Fails: the packet of t = 83, the fourth frame,
FIFO has room for twice its packet (finding                                                            is dropped after the hold. ``BEAM_DROPPED``
32)                                                                                                    reads 1 and 7 beam packets leave for 8
hx_csr makes the START or COMMIT after any    ``test_finding33_commit_one_subarray`` of                Both fail. Rule 12 refuses the COMMIT that names
window write a bank swap (finding 33)         ``beam_commit_small_b`` and                              subarray 1 (STATUS 0x211, ``COMMIT_REFUSED``
                                              ``hx_csr_small::beam_rule_12``                           counted once), so the headers of packets 10 and
                                                                                                       11 keep interval 1 where the model gives 2. The
                                                                                                       unit test finds the same COMMIT refused
============================================  =======================================================  ================================================

The four bugs of the verdict-at-close tests and of the SK values in force
were run with the whole ``ingest_small`` suite. The first was also run with
the three close tests of ``ingest_large``, and the third with
``sk_commit_small`` and with ``ingest_large::test_sk_active_values`` alone.
Both SK values bugs stop the simulation at the assertion, so every later
test of the same run is reported as failed too. With the first two bugs
every other test of ``ingest_small`` passed. The third was not run without
the assertion, so it is not known whether the earlier tests fail on their
own with it.

The three hx_wgt bugs of the table were applied to the release 1.0 weight
storage of 2048x39 and 256x34 macros and run against the earlier forms of
``test_weight_macro_boundary`` and ``test_weight_boundary_walk``. They have
not been repeated on the storage by block pair.

The bugs of findings 25 to 27 of the review of the Walsh demodulation plan
(Design Review, section 8) are kept as patches in ``dv/findings/`` as well, and
were run in the same way against the tests that the design review names for
them.

The bugs of findings 29 to 33 of the review of the beamformer plan (Design
Review, section 9) are kept as patches in ``dv/findings/`` too. Each copy was
run with the bound checkers against the tests that the design review names
for it, on the small build, and the bug of finding 31 on the large build,
which is the only build of its suite. Every named test failed, so no test was
added. The bugs of findings 29, 30 and 33 were not run on the large-build
suites of those tests. The bug of finding 31 is stopped by a bound assertion
before the test reaches its own checks, and so is its run on a copy of the
testbench without the bind of ``hx_beam_weights_checker``. That copy was not
run without ``hx_beam_checker`` as well, so it is not known whether the pass
budget and slot hold checks of the test catch the bug on their own.

The plan's fault of finding 32 was a drop-free rate stated too low, which is
a fault of the specification and cannot be planted in the RTL. Its deliberate
test bug takes room from the FIFO instead, so that a pass of four beams is
dropped whenever a beat of the packet before it is still in the FIFO at its
start. By the same reasoning it would also drop back-to-back passes that
follow no hold, which was not run.

The bugs of findings 18 to 23 of the review of the subarray plan (Design
Review, section 6) are kept as patches in ``dv/findings/``, and
``dv/findings/apply.py`` copies rtl/ and applies one of them. Each copy was
run with ``dv/run_tests.py --rtl-root``, on the small build, and the unit
tests of findings 18, 20, 22 and 23 and ``test_n0_latency256`` on the large
build as well. No cited test caught the bug of finding 23 on the large build,
so ``test_read_ahead_records`` was added. The bug of finding 21 is stopped by the
readout monitor before the crediting per record is reached, because a frame
marked first by the wrong count also breaks the order of the accesses of its
bursts. No bug could be constructed that moves traffic between the two
records of a half and leaves the packets right, because the two records own
different tiles. The crediting per record has therefore not been shown to
catch a fault that the readout monitor and the packet check miss.

3.3 Readout monitor
-------------------

The specification forbids a readout read of any word of a record in ACCUM or
CLOSING. The record states are not visible at the ports, so the monitor in
``dv/tb/hx_memory.py`` works from the traffic of each 512-byte burst, the unit
of every RMW and readout burst. It stops the test in the cycle of the fault
(``ReadoutFault``), as the watchdog does. Its rules are listed below.

=====================================================  ==============================================
Rule                                                   Fault caught
=====================================================  ==============================================
At a readout read (ID 1) of a burst, no RMW read of    Readout of a record whose last frames are
it may lack its write and no RMW write of it may       still being accumulated or written
lack its response
After a readout read of a burst, the next ID 0         Readout of a record that still takes frames
access to it must be a write (a first-frame write)     (ACCUM), or of a CLOSING record whose last
                                                       frame has not reached that burst yet
Every burst is one aligned 512-byte unit               Monitor bookkeeping
At the end of a test, the per-record crediting of      A readout read before the record's last write
section 3.1                                            of that burst, also at n = 0 where every write
                                                       is a first-frame write
=====================================================  ==============================================

The monitor cannot see a readout read of a record in CLOSING or ACCUM whose
burst has already taken every access of that record, because memory then
holds the final value and no later access shows the order. It also cannot
tell a readout read issued just after the last write response of a burst
from one issued while the record was still CLOSING for other bursts. Both
leave the data correct, which the packet comparison confirms. The end-of-test
crediting needs the model's records and runs only in tests that call
``check_all``, while the two cycle rules run in every top-level test.

3.4 Beam monitor
----------------

``hx_beam_monitor`` is bound into ``hx_xeng`` as ``u_beam_monitor`` and
counts what the beam tests measure at the unit interfaces of hx_beam (8.11,
8.12) and at compute's releases (8.4). A test reads a counter as
``dut.u_beam_monitor.<name>``. Every counter is 32 bits wide and is cleared
by reset. A pass starts at the later of its frame's hand-off and the
previous ``beam_done_valid`` and ends at its own ``beam_done_valid``,
because hx_beam takes the frames one at a time in hand-off order. A pass so
measured includes the cycles from the hand-off to hx_beam's own start of
the pass, so it is never shorter than the pass of the specification. The
counters are listed below.

====================  ===========================================================
Counter               Counts
====================  ===========================================================
``handoffs``          Cycles with ``beam_frm_valid``
``passes``            Cycles with ``beam_done_valid``, for passes and drops
``pass_max_4``        Longest pass of a 4-bit frame, in cycles
``pass_max_8``        Longest pass of an 8-bit frame, in cycles
``pass_last``         Length of the latest pass, in cycles
``pass_over_budget``  Passes longer than the pass figure of Interface
                      Specification section 6.4 for the build and width
``held_frames``       Frames whose ``beam_done_valid`` came after compute's
                      ``release_valid`` of their first slot
``held_cycles``       Sum over those frames of the cycles from compute's release
                      to ``beam_done_valid``
``grant_refused``     Cycles with ``beam_rd_req`` nonzero and ``beam_rd_grant``
                      zero
``conflict_grants``   Cycles with both requests, one granted, and the other
                      meeting a compute read of its macro (same slot and chunk
                      parity, and in the large build the same antenna half)
====================  ===========================================================

``hx_beam_top_checker``, bound beside it, asserts the rules of the beam path
that can be seen between the units. Frames reach hx_beam in the order of the
tokens that enable a beam, with every field of their token. Each hand-off
comes with ``acquire`` and ``acquire_beam`` and names the acquired slots. No
slot is handed off again before its ``beam_done_valid``, each release names
the first slot and pair of a held frame in hand-off order, ``slot_owed``
equals the slots handed off and not released, and an owed slot is never
FREE. On ``m_axis_beam`` a stalled beat is held unchanged, ``tkeep`` is all
ones, the header carries the magic number and 2 + 64E beats for its E
enabled beams, and ``tlast`` marks exactly the last of them.

4 Cover Points
==============

Every cover point of the test plan is a named SVA ``cover property``. The
top-level points are in ``hx_xeng_cover_checker``
(``dv/checkers/hx_xeng_cover_checker.sv``), which is bound into ``hx_xeng``
and reads its nets and a few nets of ``hx_ingest``, ``hx_csr``, ``hx_dump``
and ``hx_tsched``, so they are hit only by the top-level suites. The hazard
point is in ``hx_lta_issue_checker`` and is hit by the ``hx_lta`` unit
suites. The spectral-kurtosis points (``c_sk_*``) are in
``hx_ingest_checker``, bound into every ``hx_ingest``, so the ingest unit
suites and the top-level suites both count them. The models of ``make test`` are built with ``--coverage-user``, and
``make coverage`` lists every cover property of ``dv/checkers`` with its
hits in each build and fails if one was never hit (section 11). The points
are given in the following table.

========================================  ============================================================
Cover property                            Hit when
========================================  ============================================================
``c_event_<name>`` (28 points)            Event ``<name>`` is counted, for each of events 0 to 27.
                                          Events 0 to 14 are the packet outcomes of section 3.3 of the
                                          Interface Specification. Events 23 to 25 count only after an
                                          error response of their kind (write response, RMW read on ID
                                          0, readout read on ID 1).
``c_close_complete``                      A frame closes with every enabled antenna in it
``c_close_timeout_missing_antenna``       A frame closes at its timeout with an antenna missing
``c_close_forced_by_third_frame``         An open frame is closed by the first packet of a third frame
``c_close_stop``                          A frame is closed by STOP
``c_late_after_timeout``                  A packet is LATE after a timeout close
``c_interval_0`` to ``_2``                An integration at n = 0, 1 or 2 enters readout
``c_groups_1`` to ``_3``                  An integration of 1, 2 or 3 groups enters readout
``c_region_0``, ``c_region_1``            An integration of region 0 or 1 enters readout
``c_index_wrap``                          An integration's index is below the one before it (2^32
                                          wrap)
``c_mode_change_at_boundary``             Two integrations in a row differ in mode, after a commit
``c_interval_change_at_boundary``         Two integrations in a row differ in interval, after a commit
``c_commit_refused_while_pending``        A commit is refused while one is pending
``c_commit_refused_rule_1`` to ``_6``     A commit is refused by that rule of the commit table alone,
                                          with no commit pending
``c_start_refused_masks``                 A START is refused on rules 1 to 4
``c_integration_full``                    A group is read out with 2^n frames
``c_integration_partial``                 A group is read out with between 1 and 2^n - 1 frames
``c_group_without_frames``                A group is read out with no frame
``c_group_saturated``                     A group is read out with its saturation flag set
``c_saturation_8bit_long``                A word saturates in an 8-bit integration of n = 8 or more
``c_frame_in_two_slots``                  An 8-bit frame is acquired as a slot pair
``c_memory_held_frames_arrive``           A frame is accepted while hx_lta has work and no AXI channel
                                          has moved for 256 cycles
``c_memory_held_frame_dropped``           A frame is dropped after such a frame, before hx_lta is idle
``c_write_responses_held``                An RMW read is issued after 1,024 cycles without a write
                                          response, while writes are outstanding
``c_reset_in_packet``                     Reset rises in mid-packet while hx_lta has work
``c_reset_in_readout``                    Reset rises while an integration is in readout
``c_diagonal_tile``                       A diagonal tile (row block equal to column block) is issued
``c_real_autocorrelation``                A diagonal cell of a diagonal tile drains with a zero
                                          imaginary and a non-zero real part
``c_hazard_hold``                         An hx_lta candidate burst is held by a tracker match for two
                                          cycles
``c_record_free_to_accum``                A record passes from FREE to ACCUM
``c_record_accum_to_closing``             A record passes from ACCUM to CLOSING
``c_record_closing_to_readout``           A record passes from CLOSING to READOUT
``c_record_readout_to_free``              A record passes from READOUT to FREE
``c_new_subarray_half_0``, ``_1``         A subarray without a current record opens a record in half 0
                                          or 1
``c_token_held_record_not_free``          hx_dump holds a token because a record it opens is not FREE
``c_token_held_blocks_meet``              hx_dump holds a token because a record of another subarray,
                                          not FREE, in the half of an opening shares a block with it
``c_token_held_other_mode``               hx_dump holds a token because a record of another subarray,
                                          not FREE, in the half of an opening has the other mode
``c_token_held_new_subarray``             hx_dump holds a token because a subarray without a current
                                          record can open in neither half
``c_skip_engine_idle_in_round``           A unit is issued while an engine whose tile of that round is
                                          skipped stays idle
``c_skip_round_left_out``                 A round whose tiles are all skipped is passed over
``c_skip_last_units_of_frame``            A unit marked frame_last is issued on an engine whose later
                                          tiles in the table are skipped
``c_skip_engine_whole_frame``             An engine has no unit in a frame (``frame_skip``)
``c_skip_tiles_between_subarrays``        A frame command has blocks in two or more subarrays, so the
                                          tiles between them are skipped
``c_skip_tiles_of_no_subarray``           A frame command leaves a block of the build in no subarray
``c_beam_handoff_1_beam`` to ``_4``       A frame is handed to hx_beam with 1, 2, 3 or 4 beams enabled
``c_beam_handoff_4bit``, ``_8bit``        A frame of that width is handed to hx_beam
``c_beam_dropped``                        A beam packet is dropped (event 29)
``c_beam_window_refused``                 A window write is refused (event 31, counted in hx_csr)
``c_beam_bank_swap``                      A token leaves hx_ingest with another weight bank than the
                                          token before it
``c_beam_grant_refused_conflict``         A beam read request is offered and none is granted, because
                                          each meets a compute read of its macro
``c_sk_verdict_in_open_frame``            An SK verdict is written while its frame is open in the
                                          window
``c_sk_verdict_in_closed_frame``          An SK verdict is written while its frame is closed-waiting
``c_sk_verdict_in_token_queue``           An SK verdict is written while its frame's token is queued
``c_sk_token_held_for_verdict``           The head token is held because its frame's verdict is
                                          pending
``c_sk_pending_at_close_complete``        A frame with a pending verdict closes complete
``c_sk_pending_at_close_third_frame``     A frame with a pending verdict, still open, is forced out
                                          by a third frame
``c_sk_pending_at_close_timeout``         A frame with a pending verdict times out
``c_sk_pending_at_close_stop``            A frame with a pending verdict is closed by STOP
``c_sk_verdict_at_close``                 An SK verdict is written in the cycle in which its frame
                                          closes (by timeout, a third frame or STOP)
``c_sk_verdict_failed``                   An SK verdict fails
``c_sk_commit_sk_only``                   A commit is taken whose named subarrays change their SK
                                          enable or window and nothing else, with the global fields
                                          and antenna enables unchanged
``c_sk_active_keeps_old``                 A token leaves with the older SK values of a subarray whose
                                          newer values differ
``c_sk_active_takes_new``                 A leaving token changes the SK values in force
``c_commit_refused_rule_7`` to ``_10``    A commit is refused by that Walsh rule alone, with no commit
                                          pending or awaiting the ack of hx_ingest
``c_commit_refused_rule_11``              hx_ingest refuses a timed commit (rule 11)
``c_start_refused_walsh_step``            A START is refused on rule 7
``c_timed_commit_accepted``               hx_ingest takes a timed commit
``c_timed_accepted``,                     In ``hx_ingest_checker``: a timed commit is taken, refused as
``c_timed_refused_late``,                 late, refused as off the 2^m grid, or pending with no frame
``c_timed_refused_multiple``,             opened since the start
``c_timed_pending_no_frame``
``c_step_0``, ``_1``, ``_3``, ``_8``      In ``hx_opnet_walsh_checker``: a sample is formed with
                                          demodulation on at that step exponent
``c_blanked``, ``c_unblanked``            A sample with demodulation on is blanked, or not
``c_negated_minus_8``                     A 4-bit component of -8 on a negative step reaches a lane
``c_negated_minus_128``                   An 8-bit component of -128 on a negative step reaches a lane
                                          (+8 in the high pass, 0 in the low pass)
``c_weight_scaled``                       In ``hx_readout_checker``: a weight beat of a record with K
                                          below 1,024 leaves
``c_weight_stalled``                      Four weight beats are in the readout's multiply stages while
                                          ``m_axis_tready`` is low
``c_index_write``, ``c_index_read``,      In ``hx_ftbuf_checker``: a Walsh index entry is written, read,
``c_index_refused``                       or an access of the wrong owner is refused (unit suites only)
========================================  ============================================================

Every point of ``hx_xeng_cover_checker`` waits for the first reset, because
the state before it is random. Events 23 to 25 are the memory error counters
(MEM_WRITE_ERROR, MEM_RMW_ERROR and MEM_READ_ERROR), hit by the ``memerr_*``
suites, and each counts only after an error response of its kind at the
memory port.

Event 26 (COMMIT_REFUSED) is read at the counter input of ``hx_csr``,
because ``hx_csr`` adds its own refusals there and its bit of the ``events``
bus of ``hx_xeng`` stays low. ``c_commit_refused_while_pending`` reads the
refusal of ``hx_csr`` together with ``commit_pending``. Before the subarray
points were added it read the refusal alone, so a refusal by a rule also hit
it.

The subarray points read ``hx_dump``, ``hx_tsched`` and ``hx_csr`` through
the bind, as the other points do. A cover property counts cycles, so a cycle
in which two records take the same step, or two subarrays open, counts once.
The record steps are counted over all eight records together and leave out
the first cycle after a reset, so that the return to FREE in reset is not
counted as a readout. A token held for several cycles is counted in every
cycle in which ``hx_dump`` decides again to hold it, with the cause taken
from the cycle before the decision. The checker works out the open rule of
a record (Interface Specification, section 6.1) and the skipped tiles of a
frame (section 8.2) itself, from the record states, masks and modes, and
takes from ``hx_dump`` only which subarrays open and which had a current
record. For a subarray without a current record both halves are examined,
and every cause found in either counts.

Three points cannot be hit in one of the builds. Rule 3 applies to the small
build only, because the large build has all eight blocks, so
``c_commit_refused_rule_3`` is hit only there. The small build has one
engine, so a round is either issued or passed over and an engine never waits
for a whole frame, and ``c_skip_engine_idle_in_round`` and
``c_skip_engine_whole_frame`` are hit only in the large build. A frame whose
tiles are all skipped cannot reach ``hx_tsched`` in either build: every block
of a mask has its diagonal tile, rule 2 keeps parallel-hand pairs whole, and
rule 4 refuses a configuration without blocks. It has no point.

No subarray or commit suite held a token for a block that meets the opening,
and the other top-level suites run one subarray, which can meet no other.
The two tests of ``dv/tests/test_top_subarray_cover.py`` were therefore
added, in the suites ``subarray_large_cover`` and ``subarray_small_cover``.
Each compares every packet, counter and burst with the transaction model.

* ``test_split_held_both_halves`` starts subarray 0 on every block at n = 0,
  holds the output port, sends frames t = 2 to 4 6,144 cycles apart, and
  commits a split into the lower and upper blocks between the first packets
  of t = 3 and t = 4, so t_c = 4. The token of t = 4 then waits, subarray 0
  for its own record of t = 2 and the new subarray 1 for the records of
  t = 2 and 3, which hold every block in both halves. 2,048 cycles after
  TOKEN_HELD reaches 1, the test checks that record 0 is in READOUT and
  record 1 is not FREE, with TOKEN_HELD still at 1, and then releases the
  port. The model opens subarray 1 in half 0, the
  half that frees first.
* ``test_block_moved_held`` runs the lower blocks at n = 0 and the upper
  blocks at n = 1, sends t = 2 to 4 at the same spacing, and moves the lowest
  upper block to subarray 0 with t_c = 4. Subarray 0 must open in half 0,
  where the record of subarray 1 for t = 2 and 3, closed by the same token,
  still holds the moved block, so the token waits once.

``test_cover_points`` of ``top_small`` still checks the model's view of the
same tests: every packet outcome, every close, intervals 0 to 2, 1 to 3
groups, full and partial integrations, a group without frames, a saturated
group, both regions, the index wrap, a held token, a dropped frame, reset in
traffic, reset in readout and write responses held.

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
                                                               at 49,152 cycles per frame over 4 frame periods,
                                                               target 2, and 8-bit saturation at interval 10,
                                                               with words that end the integration exactly on
                                                               2^31 - 1 and one past it
``test_top_commit.py``  ``commit_small_a`` to ``_d``,          Mode, interval, group count, enable and width
                        ``commit_large_a`` to ``_g``           commits under traffic, interval commits with t_new
                                                               on and just before a boundary, target 2 across a
                                                               mode commit, the epoch case with t_c = 2^n, a
                                                               commit held at the region handover, stop and
                                                               restart, a stuck counter after a start, the
                                                               output held past the slot count, the
                                                               COMMIT_PENDING, COMMIT_REFUSED and interrupt
                                                               rules, and a packet older than the commit before
                                                               the newest one (section 5.6)
``test_top_tpg.py``     ``top_tpg_small``,                     Both patterns and widths bit-exact, the rotation
                        ``top_tpg_large_a`` and ``_b``         rule checked from the output alone, antenna
                                                               enables, external packets discarded and counted,
                                                               reset in a pattern run, the start cycle of the
                                                               first pattern frame and of a frame that follows
                                                               one longer than its period, the delay from a
                                                               START write to the first pattern header, a
                                                               START while a packet of the last run is still
                                                               being sent, and a header in the cycle of a STOP
``test_top_flow.py``    ``top_flow_small``,                    Target 3 in parallel hand with two antennas
                        ``top_flow_large_a`` to ``_c``         missing, target 1 at a fixed 256-cycle read
                                                               latency at n = 0 and n = 2 (over 2 and 5
                                                               frame periods), and memory backpressure with
                                                               frames dropped and recovery
``test_top_memerr.py``  ``memerr_small``, ``memerr_large_a``   SLVERR and DECERR on RMW read beats, write
                        and ``_b``                             responses and readout read beats, and a reset
                                                               with error responses outstanding (5.1)
``test_top_sk.py``      ``sk_small``, ``sk_large_<test>``      Spectral-kurtosis flags from noise, tones and
                                                               bursts at both widths, verdicts pending at every
                                                               kind of close and at reset, and the pattern
                                                               source with SK enabled (5.3)
======================  =====================================  ==================================================

``test_tpg_frame_timing`` places STOP writes on either side of a pattern
header. The cycle in which a register write takes effect is read at the
``s_axil`` port, as the cycle after both its address and its data were
accepted. A STOP that takes effect in the cycle of a header still lets that
packet through, and one a cycle earlier does not, so the number of packets
that reach ingest (the sum of the packet outcome counters) pins the header to
its cycle. The test does this for the third header of frame 0, four cycles
after the START plus two packets, and for the first header of frame 1, which
must follow the last beat of frame 0 because the period is 100 cycles. The
pattern sends two groups to a block configured for one, so every frame ends
in packets rejected as ``BAD_GROUP``, and a first run stopped inside them is
compared bit-exact with the model. Of the four STOP probes that follow, the
two at the third header of frame 0 open a frame, which the STOP closes. For
the two at the first header of frame 1 the block is configured for 8 bits,
so their 4-bit pattern packets are rejected as ``BAD_WIDTH`` (a header in the
cycle of the STOP as ``STOPPED_PKT``) and no frame is left to compute and
read out after the STOP. The test requires an accepted packet in each of the
first two probes and none in the last two.

The pattern packets reach no port of the block, so the first three tests of
the table below read the stream from hx_tpg to hx_ingest through the checkers
bound into hx_tpg (``u_tpg_checker`` and ``u_tpg_stream_checker``). Every
beat and the edge at which it was taken are compared with the pattern model.
In these three tests the block is configured for the other sample width, so
every pattern packet is rejected as ``BAD_WIDTH``, no frame opens and a STOP
is finished within a few cycles. The tests of the table run in
``top_tpg_small`` only.

=========================================  ===================================================================
Test                                       Stimulus and check
=========================================  ===================================================================
``test_tpg_start_latency``                 Two runs of 4-bit packets. The first header must be taken 5 edges
                                           after the edge at which the address and data of the START write
                                           were both accepted, 1 for the write to take effect and 4 for the
                                           source (Interface Specification, sections 2.5 and 5.6). The STOP
                                           takes effect a cycle before the third header in the first run and
                                           in its cycle in the second, so that the source sends 2 and then 3
                                           packets. The number of packets counted by ingest must match.
``test_tpg_restart_in_packet``             A run of 8-bit packets is stopped a cycle after its second header,
                                           and START is written as soon as ``STATUS`` reads stopped. Frame 0
                                           of the new run must start in the cycle after the last beat of the
                                           packet that the STOP left in progress. The counters are compared
                                           with the model.
``test_tpg_header_at_stop``                The STOP takes effect in the cycle of the second header. The
                                           stream and the counters are compared with the model, which counts
                                           that packet as ``STOPPED_PKT``. Fails (Known Issues, section 2).
``test_tpg_passthrough_header_at_stop``    Source off. An ``s_axis`` packet for an open frame is placed so
                                           that its header is taken in the cycle in which the STOP takes
                                           effect, and the counters and outputs are compared with the model,
                                           which counts it as ``STOPPED_PKT``. Fails (Known Issues, section 2).
=========================================  ===================================================================

Target 3 reads the counters of ``hx_tile_power_monitor``, which is bound into
every engine and counts, per stage, the cycles with the stage clock enable
high, and the bit changes at the multiplier operand inputs of every cell in
cycles where that cell's product is not taken. The test takes their
differences over the 2 frame periods after the first frame closes. Both ends
of the window lie in idle time, so the enable counts hold whole frames and
give the same fraction as a longer window.

5.1 Memory error responses
--------------------------

The memory model holds a list of error rules. A rule names the direction and
the response code, and any of an ID, an address range, a region and a set of
ordinals. The first rule that matches a write response or a read beat sets
its ``bresp`` or ``rresp``, and nothing else changes: an error beat carries
the stored data and a write answered with an error has written its data.
Every error response that the block takes is logged with its place, and the
log and the ordinals are cleared with the memory at reset.

Each test below first checks that its rules produced exactly the planned
number of error responses, so a rule that matched nothing fails. The first
three tests also return EXOKAY, which is not an error, on one response or beat
of an integration that must stay clean. These tests run the error integrations and stop, then check ``IRQ_STATUS``
bit 7 against the model, ``irq`` low with ``IRQ_ENABLE`` clear and equal to
the cause with bit 7 enabled, and bit 7 and ``irq`` low after its W1C. The
rules are then removed, one more integration is started, and after it every
packet (ERROR bit included) and every counter is compared with the model.
The ERROR bit must be set on exactly the packets listed, and ``IRQ_STATUS``
bit 7 must still be clear at the end. Every run has at most six frames, sent
back to back.

The tests are listed below.

=======================================  ==========================================================  ==============================
Test                                     Stimulus                                                    Packets with ERROR
=======================================  ==========================================================  ==============================
``test_rmw_read_error``                  1 group, n = 1, t = 4 to 7 then 10 and 11. SLVERR and       Both packets of integration 2
                                         DECERR on two beats of one random RMW read burst of
                                         integration 2 (region 0). Event 24 must be 2
``test_write_response_error``            2 groups, n = 0, t = 8 to 10 then 11. SLVERR on a random    All four packets of
                                         write response and DECERR on the last write response of     integration 9
                                         integration 9 (region 1), the latest an error can come
                                         before the region leaves CLOSING. Event 23 must be 2
``test_readout_read_error``              2 groups, n = 0, t = 12 to 14 then 15. SLVERR on a random   Integration 12 from the weight
                                         readout beat of group 0 of integration 12 and DECERR on     packet of group 0 on, and the
                                         the last readout beat of integration 13. Event 25 must      weight packet of group 1 of
                                         be 2                                                        integration 13
``test_reset_with_error_outstanding``    1 group, n = 1, t = 20 and 21 with DECERR on every write    None after the reset
                                         response and SLVERR on every RMW read beat of region 0.
                                         Once four RMW read errors are taken, write responses and
                                         read data are held for 512 cycles, ``COUNT[23]``,
                                         ``COUNT[24]``, bit 7 and ``irq`` are checked, and reset
                                         is asserted with error responses and beats outstanding.
                                         After reset every counter, ``IRQ_STATUS``,
                                         ``IRQ_ENABLE`` and ``irq`` must be zero and t = 30, 31
                                         must be exact
``test_readout_error_read_ahead``        2 groups, n = 0, t = 40 and 41 (group 0). SLVERR on the     The weight packet of group 1
                                         first readout beat of group 1 of integration 40. The        of integration 40
                                         output is held from the end of the first data packet
                                         until that beat has been read or for 4,000 cycles, so
                                         the readout can read ahead of the headers that are still
                                         to be sent. Event 25 must be 1
=======================================  ==========================================================  ==============================

The large build runs the five tests in two suites on the shared model.

The results below were measured with ``dv/run_tests.py --suite NAME -j 2
--make-jobs 2``, the runner of ``make test``, with default seeds and bound
checkers included, on a shared machine. Every test passed.

=====================  =====  ==============  ========
Suite                  Tests  Wall-clock (s)  CPU (s)
=====================  =====  ==============  ========
``memerr_small``       5      56              55
``memerr_large_a``     2      73              73
``memerr_large_b``     3      85              84
=====================  =====  ==============  ========

5.2 Subarrays
-------------

The subarray tests are in ``dv/tests/test_top_subarray.py``,
``test_top_subarray_hold.py`` and ``test_top_subarray_cover.py`` (the last
two tests of the table, in suites ``subarray_large_cover`` and
``subarray_small_cover``, written to reach two cover points), with their session, memory hooks and checks in
``subarray_support.py``. Each large-build test is a suite of its own,
``subarray_large_<test>``, on the shared large model, and the small build runs
them in ``subarray_small`` and ``subarray_small_hold_a`` to ``_c``.
``test_queued_count_clear`` is in ``test_top_readout_clear.py``, and its
small-build suite is ``subarray_small_queued_count_clear``. Every test
starts from random flops with a falling ``rst_n``, takes every expected packet
and counter from the transaction model and NumPy, checks every burst against
the model's records with the readout monitor, and compares all 28 event
counters, ``SUB_SENT`` and ``RECORD_STATE`` after the stop. The tests are
listed below with the design review finding that each covers and their
simulated cycles in ``make test`` (``dv/run_tests.py --coverage``), which do
not depend on the load of the machine.

=======================================  =======  ==========  ==========  ===================================================
Test                                     Finding  Large       Small       Checks
=======================================  =======  ==========  ==========  ===================================================
``test_model_subarrays``                 none     none        0           Model against direct sums and the tile tables
``test_two_intervals``                   19       39,714      28,404      n = 0 and n = 3, records of one half read out while
                                                                          the other subarray accumulates there
``test_four_intervals``                  19       38,401      none        Four subarrays at n = 0 to 3
``test_four_n0_full_rate``               none     60,376      none        Four subarrays at n = 0, one group, full rate, no
                                                                          token held and no frame dropped (the worst
                                                                          case of Architecture, section 11.7)
``test_parallel_hand_pairs``             none     26,042      19,610      Subarrays of paired blocks, and a commit that splits
                                                                          a pair is refused
``test_commit_refusals``                 22       39,647      32,476      Rules 1 to 6, a START refused on a mask rule, and a
                                                                          commit naming only an empty subarray
``test_skipped_tiles``                   none     17,649      11,201      Block 0 alone, then the last block alone: frame
                                                                          completion, readout, zero operand toggles and no
                                                                          busy cycles on skipped engines
``test_readout_held_commit_move``        18       56,586      52,404      Readout reads held past the next boundary while a
                                                                          commit moves the subarray
``test_readout_held_no_commit``          18       64,814      52,392      The same hold with one subarray and no commit
``test_split_under_traffic``             20       53,422      46,724      The default subarray split in two, no token held and
                                                                          no frame dropped
``test_mode_change_opposite_halves``     none     87,684      72,590      Token held until the readouts end, drops counted,
                                                                          every packet exact
``test_saturation_error_one_subarray``   none     43,116      30,588      Saturation in one subarray and a write response
                                                                          error in the other mark only their own headers
``test_target2_per_record``              21       67,312      59,525      Target 2 per record with n = 0 and n = 1, no traffic
                                                                          to skipped tiles
``test_n0_latency256``                   23       121,370     113,449     n = 0, two groups, four integrations at a fixed
                                                                          256-cycle read latency, no token held or frame
                                                                          dropped
``test_stop_reset_mid_readout``          none     66,753      40,362      Stop and reset in mid-readout with several
                                                                          subarrays, and an access in the first cycle after
                                                                          the reset
``test_queued_count_clear``              none     363,927     364,255     Parallel hand, G = 3, fixed memory latency. The
                                                                          last beat of group 2 falls 40 to 13 cycles before
                                                                          a weight header, one cycle less per index, so its
                                                                          frame command holds the information port while a
                                                                          count clear is queued. Fails from offset 34 up on a
                                                                          readout that gives the queued clear the group of
                                                                          the next weight header
``test_split_held_both_halves``          none     34,138      30,512      The array split while both halves are held in
                                                                          READOUT, so the new subarray can open in neither
                                                                          half at once
``test_block_moved_held``                none     36,061      24,733      One block moved between two running subarrays, so
                                                                          the token waits for the other subarray's record
=======================================  =======  ==========  ==========  ===================================================

5.3 Spectral kurtosis
---------------------

The payload builders are in ``dv/tests/sk_support.py``. They give quantized
complex Gaussian noise of a chosen sigma, uniform samples, a tone of constant
power (K = 1 exactly), impulsive bursts, every component at -8 or -128, one
nonzero sample and all zeros, at 4 and 8 bits in the payload order. Any of
them can be placed on one channel and polarization of another payload, so a
test can flag one pair of one antenna. An edge set is one pair whose S1 is a
power of two and whose 2^20 * S2 equals T * S1^2 for a chosen threshold T.
It is found by moving power between samples at a fixed S1 until S2 is within
a few units of its target, and 32 couples of samples at powers (1, 1) or
(2, 0) then make up the rest exactly. The same set with one couple changed
lies one step (2 in S2) above or below the edge. ``passing_window`` gives the
thresholds that pass a list of payloads with a margin in K, and
``flagged_frame`` a frame of noise inside a window in which chosen pairs of
chosen antennas carry a tone or a burst.

The unit bench ``dv/tests/test_hx_ingest_sk.py`` (suite ``ingest_sk``) has
``hx_ingest_sk`` as its toplevel with the ports of the Interface
Specification (section 8.9) and the small-build define. It drives one beat
per cycle, with one idle cycle between packets for the header, and random
values on every input that is don't care while ``beat_valid`` is low. In
every cycle it checks that ``verdict_valid`` is high exactly
``HX_SK_LATENCY`` cycles after each ``beat_end`` and never otherwise, and
that ``verdict_pass`` and the three pair vectors equal the NumPy verdict. Its
tests are listed below.

==============================  ===========================================================================
Test                            Stimulus
==============================  ===========================================================================
``test_reset_quiet``            Random inputs with ``beat_valid`` low, and a reset. No verdict may appear
``test_noise_sets``             Gaussian payloads at both widths in a window with margin and in the reset
                                window, and uniform payloads
``test_extreme_sets``           -8 and -128, one nonzero sample, all zeros, tone and burst, each under the
                                reset window, 0 and 0xFFFF in all four combinations, and 0x1000 for both
``test_edges``                  Edge sets at 0x1800, 0x2000, 0x2800 and 0x3C00 on a random pair at both
                                widths, with each bound on the edge and one step to either side, the sets
                                one step above and below, and -8 and -128 on the edge at 0x1000
``test_flag_one_pair``          A tone and a burst on each of the eight pairs in turn of passing noise
``test_back_to_back_widths``    60 packets of random width, payload, window and ``judge``
``test_cut_short``              Packets that end without ``beat_end`` after 1 beat, inside and at the end of
                                a channel, at the last beat and at every beat, each followed by noise in a
                                window of margin 0.02, also across a change of width
``test_judge_low``              Failing and passing payloads with ``judge`` low and high
``test_gaps``                   Idle cycles inside packets and pauses between them
``test_reset_pending``          A reset 0 to ``HX_SK_LATENCY`` - 2 cycles after ``beat_end``, whose
                                verdict must not appear, then a good packet
==============================  ===========================================================================

The suite checks 358 verdicts in 19,780 cycles and took 17 s (14 s
CPU) with ``dv/run_tests.py --suite ingest_sk -j 2 --make-jobs 2``. The
top-level tests of spectral kurtosis use the model of section 2.3.

The ingest bench (``dv/tests/test_hx_ingest.py``, suites ``ingest_small`` and
``ingest_large``) judges every accepted packet in its reference model
``dv/tests/ingest_ref.py`` with the SK values of the packet's frame, by the
integer rule on NumPy sums of the packet's bytes. Every test compares the
tokens and their valid bitmaps, the events and the ``sk_flag`` antennas with
the model, and at its end ``sk_enable_active`` and ``sk_windows_active`` with
the model's values in force. The tests below place a verdict on its frame's
close and check the values in force across a commit.

==========================================  =====================================================================
Test                                        Stimulus
==========================================  =====================================================================
``test_sk_verdict_at_third_frame_close``    A packet of antenna 1 ends in the older of two open frames, and the
                                            header of a third frame follows its last beat after 22, 23 or 24
                                            idle cycles, so that the third frame closes the older one one cycle
                                            before, in or one cycle after the verdict's cycle
``test_sk_verdict_at_timeout_close``        A packet of antenna 1 opens its frame alone with ``CLOSE_TIMEOUT``
                                            of 54, 55 or 56, so that the frame times out one cycle before, in
                                            or one cycle after the verdict's cycle
``test_sk_verdict_at_stop_close``           A packet of antenna 1 opens its frame alone, and ``run_stop`` is
                                            taken 24, 25 or 26 cycles after its last beat. The window closes
                                            at the next edge, one cycle before, in or one cycle after the
                                            verdict's cycle
``test_sk_active_values``                   A COMMIT before any frame enables SK for subarray 0 with a new
                                            window, which must be in force at once. With frame t = 5 open, a
                                            second COMMIT gives subarrays 0 and 1 new windows and enables
                                            subarray 1 (t_c = 6). The old values must stay in force while t = 5
                                            leaves after t = 6 has opened, and the new ones follow t = 6
==========================================  =====================================================================

Each close test runs each of the three offsets once with a passing packet
(noise) and once with a failing one (a tone), at LOWER 0x1400 and UPPER
0x4000. A lost write of a passing verdict leaves the antenna out of its
token, and a failing verdict checks ``sk_flag`` on the same path. The model
must flag the three tones and nothing else, and the offset of every verdict
of antenna 1 from its frame's close is read at the harness's debug outputs,
so a stimulus that misses its cycle fails the test. The three tests hit
``c_sk_verdict_at_close`` twice each. They take 4,652, 3,752 and 3,546
cycles on the small build and 8,748, 6,824 and 6,618 on the large build, and
``test_sk_active_values`` takes 1,562 and 2,586.

``hx_ingest_checker`` checks the SK values in force in every cycle of every
simulation that binds it (``a_sk_active_enable`` and
``a_sk_active_windows``). It keeps the SK enable and window of each subarray
under both values of the subarray's epoch bit. A START writes every
subarray's values under its new epoch, and an accepted commit those of the
subarrays it names, when it resolves (one cycle later when it falls in a
frame decision, as the hx_ingest datasheet gives in section 5). The values in
force are those of the epochs of the newest token that left, of the START,
or of a commit taken before any frame opened since the START. hx_ingest
instead compares all four epochs of the leaving token with its high side and
takes one side's values for every subarray.

The top-level tests of spectral-kurtosis flagging are in
``dv/tests/test_top_sk.py``. The small build runs them all in ``sk_small``, and
each large-build test is a suite of its own, ``sk_large_<test>``, on the shared
large model. Every run has one group, an interval of 0 or 1 and at most five
frames. The payloads come from ``dv/tests/sk_support.py``. The noise is
complex Gaussian with a standard deviation of 2.5 (4 bits) or 30 (8 bits) per
component, rounded and clipped to the sample range. A tone replaces one channel
and polarization of a packet by one sample turned by 90 degrees at every time,
so K = 1, at one of three phases (power 45 to 50 at 4 bits, 13,600 to 16,200
at 8 bits). A burst replaces one pair by noise of standard deviation 1 with
two samples at the negative limit in both components, which gives K above 10.
Unless a test says otherwise, SK is enabled for subarray 0 with LOWER = 0x1400
and UPPER = 0x3000 (K = 1.25 to 3.0). Over 20 seeds this noise gave K between
1.62 and 2.57 per pair, so the default window would flag some of it.

The 8-bit noise test, and the reset test up to its reset, run on the whole
array. The other tests place subarray 0 on the two blocks of antennas 5 and
41 (5 and 21 small) and enable only the 16 antennas of those blocks, the
pattern source included. The other blocks are in no subarray, so a frame
computes 3 tiles in place of 36 (10 small), while every close and every
verdict happens at the ingest side as on the whole array. SK on every antenna
of the whole array at 4 bits is run by ``sk_commit_*::test_sk_target1``,
described below.

Every test first asserts that the model flags exactly the packets that the
stimulus means to flag, so a stimulus that goes wrong fails the test. Every
output packet (products and weights), the event counters other than
``TOKEN_HELD`` (and ``EXT_DISCARDED`` with the pattern source), ``SK_STATUS``
and ``IRQ_STATUS`` bit 8 are then compared with the model, whose SK verdicts
are computed from the samples with NumPy. The tests are listed below.

===============================  =============================================================================
Test                             Stimulus and check
===============================  =============================================================================
``test_sk_noise_4bit``,          One frame of noise at n = 0. No packet is
``test_sk_noise_8bit``           flagged, every product and weight is exact, ``SK_FLAGGED`` and
                                 ``SK_STATUS`` are zero and ``ACTIVE_SK_ENABLE`` reads 1
``test_sk_tone_burst_4bit``,     Two frames at n = 1, a tone on channel 2, polarization Y of antenna 5 in the
``test_sk_tone_burst_8bit``      first and a burst on channel 1, polarization X of antenna 41 (21 small) in
                                 the second. Only those two packets are flagged, with no
                                 ``FRAME_INCOMPLETE``. ``SK_STATUS`` must hold bits 5 and 41 (21), ``irq``
                                 must follow bit 8 when it is enabled, each W1C of one ``SK_STATUS`` bit must
                                 clear that bit alone and leave bit 8 set, and the W1C of bit 8 must clear it
                                 and ``irq``
``test_sk_flagged_completes``    A flagged packet of antenna 5 comes first in its frame and a clean packet of
                                 that antenna follows it, which must be ``DUPLICATE``. In the next frame the
                                 flagged packet is the last one. Both frames complete, with no
                                 ``FRAME_TIMEOUT`` and no ``FRAME_INCOMPLETE``
``test_sk_pending_third_frame``  A frame waits for one antenna while the next frame is complete. That
                                 antenna's packet is followed at once by a packet of a third frame, which
                                 closes the frame 1 cycle after the packet's last beat. Done once with a
                                 passing packet (its antenna must be in the frame's products) and once with
                                 a failing one
``test_sk_pending_timeout``      ``CLOSE_TIMEOUT`` = 3,000. The last packet of an incomplete frame ends 10
                                 cycles before the frame's timeout, once passing and once failing, and the
                                 second frame starts 200 cycles after the first one's timeout. The model
                                 runs with a margin of 8 cycles here (section 2.2)
``test_sk_pending_stop``         The STOP takes effect 10 cycles after the last beat of a packet of an
                                 incomplete frame, placed at the ``s_axil`` port as in
                                 ``test_tpg_frame_timing``, once passing and once failing
``test_sk_reset_pending``        A tone packet is followed at once by another packet, and reset is asserted
                                 10 cycles after the tone's last beat. A packet and an ``ID`` read are driven
                                 in the first cycle after reset. Every counter but ``STOPPED_PKT``, the SK
                                 registers and ``IRQ_STATUS`` must hold their reset values. A frame with a
                                 tone (which the reset window fails) is then run without writing the SK
                                 registers and must pass unflagged
``test_sk_tpg``                  The independent pattern, one frame at the reset window, which fails every
                                 packet because the pattern's K lies between about 1.28 and 1.47, and one at
                                 LOWER = 0x1500 (K = 1.3125), which fails 6 of 16 (8 of 16 large) packets
===============================  =============================================================================

In each pending case the verdict is written about 24 cycles after the last
beat, so the close comes first and the token must still carry it. A passing
packet tells a verdict that is applied apart from one that is lost, because a
lost verdict leaves the antenna out of the products, and a failing packet
checks ``SK_FLAGGED`` and ``SK_STATUS`` on the same path.

The results below were measured with ``dv/run_tests.py --coverage --suite
'sk_*' -j 2 --make-jobs 2``, with default seeds and bound checkers included,
on a machine shared with other runs. Every test passed. The simulated cycles
are those of cocotb's summary (SIM TIME over 2 ns), which do not depend on
the load. The CPU times are the suites' ``cost_s``.

==================================  =====  ==============  ========  ================
Suite                               Tests  Wall-clock (s)  CPU (s)   Simulated cycles
==================================  =====  ==============  ========  ================
``sk_small``                        10     37              34        156,205
``sk_large_noise_4bit``             1      7               6         5,794
``sk_large_noise_8bit``             1      76              34        48,040
``sk_large_tone_burst_4bit``        1      11              7         8,924
``sk_large_tone_burst_8bit``        1      46              19        27,974
``sk_large_flagged_completes``      1      14              8         8,942
``sk_large_pending_third_frame``    1      33              15        18,630
``sk_large_pending_timeout``        1      14              9         11,416
``sk_large_pending_stop``           1      20              10        11,186
``sk_large_reset_pending``          1      10              7         6,650
``sk_large_tpg``                    1      10              8         10,888
==================================  =====  ==============  ========  ================

The commits of SK values and the targets with SK on are tested in
``dv/tests/test_top_sk_commit.py``. The small build runs its four tests in
``sk_commit_small``, and each large-build test is a suite of its own on the
shared large model, named after the test without ``test_sk_``
(``sk_commit_large_window_commit``, ``_enable_commit``, ``_target1`` and
``_target3``). A packet carries either Gaussian noise (``gaussian`` at 4 bits
and sigma 2.0, K near 2) or a tone of power 25 (``tone`` from a random first
sample, K exactly 1). Each payload is drawn again until its verdicts under the
test's windows are the planned ones, so that the stimulus cannot lose the
case it is built for. The old window is K = 1.5 to 2.5 (LOWER 0x1800, UPPER
0x2800), which passes noise and fails a tone, and the new window is K = 0.75
to 1.75 (0x0C00, 0x1C00), which does the opposite. Every antenna of a commit
test therefore changes its verdict where its window changes.

Besides the model comparison of every packet, weight and counter (section
5.2), each commit test reads the diagonal weights of every record and
compares them with the valid sets computed from the payloads with the window
planned for each frame, and checks ``ACTIVE_SK_ENABLE``,
``ACTIVE_SK_WINDOW`` before and after t_c, ``SK_STATUS`` and the outcome and
t_c of the commit in the model. The model comparison runs last, so that a
failure reports both. The tests are listed below with their simulated cycles.

==========================  =======  =========  =========  ====================================================
Test                        Finding  Large      Small      Stimulus and checks
==========================  =======  =========  =========  ====================================================
``test_sk_window_commit``   24       39,860     28,386     Subarray 0 (lower half of the blocks, n = 0) and
                                                           subarray 1 (upper half, n = 2), SK on in both with
                                                           the old window, t = 4 to 7 one frame after another.
                                                           In frame 5 the shadow ``SK_WINDOW[0]`` and
                                                           ``SK_WINDOW[1]`` take the new window and
                                                           ``SK_ENABLE`` clears bit 1, and then a COMMIT names
                                                           subarray 0 alone (t_c = 6). Frames 4 and 5 of
                                                           subarray 0 must be judged with the old window and
                                                           frames 6 and 7 with the new, and the integration of
                                                           subarray 1 must keep its four frames, its enable
                                                           and its old window
``test_sk_enable_commit``   24       39,809     28,367     Subarray 0 at n = 1 with SK off, subarray 1 at n = 2
                                                           with SK on. In frame 4 a COMMIT naming subarray 0
                                                           sets its enable alone (t_c = 6, from subarray 0's
                                                           interval). Subarray 0 must be unjudged in its
                                                           record of t = 4 and 5 and judged from its new
                                                           record at t_c, and subarray 1 undisturbed
``test_sk_target1``         none     116,776    112,448    Target 1 as in ``test_target1_throughput`` with SK on
                                                           for every antenna and two antennas flagged by a tone
                                                           in each of 8 frames. The window of 8 frame periods
                                                           starts 1,000 cycles before the first frame closes
                                                           and ends after the last frame's compute. Engine busy
                                                           within 3 points of the computed load (75.0% large,
                                                           83.3% small), no frame dropped, late or timed out,
                                                           ``s_axis_tready`` never low, and ``SK_FLAGGED``,
                                                           ``SK_STATUS`` and cause 8 as planned
``test_sk_target3``         none     39,860     37,600     Target 3 as in ``test_target3_parallel_hand`` with
                                                           antennas 5 and ``NUM_ANT`` - 3 flagged by a tone in
                                                           each of 2 frames in place of missing. Every frame
                                                           completes, so the window of 2 frame periods starts
                                                           1,000 cycles before the first frame closes. Every
                                                           stage enable low in at least 50% of cycles and high
                                                           once per sample, and zero operand toggles in idle
                                                           or flagged cycles
==========================  =======  =========  =========  ====================================================

The operand toggles of target 3 are counted by ``hx_tile_power_monitor`` in
cycles in which a cell does not load. A cell of a flagged lane that loaded
the flagged samples and had its product discarded later would therefore not
be counted, and the output would still be exact. No test checks separately
that the cells of a flagged antenna never load.

The results below were measured with ``dv/run_tests.py --coverage --suite
'sk_*' -j 2 --make-jobs 2``, with default seeds and bound checkers included,
on a machine shared with other runs. Every test passed. The target figures
are those of ``make test`` (``sk_commit_*::test_sk_target1`` and
``sk_commit_*::test_sk_target3``). They equal the SK-off figures of
``top_*::test_target1_throughput`` and ``top_flow_*::test_target3_parallel_hand``
in the README's measured results, which were not rerun for this table.

=================================  =====  ==============  ========  ==============================================
Suite                              Tests  Wall-clock (s)  CPU (s)   Target figures
=================================  =====  ==============  ========  ==============================================
``sk_commit_small``                4      115             52        Engine busy 83.33%, lowest stage enable low
                                                                    50.00%, 0 operand toggles
``sk_commit_large_window_commit``  1      60              31
``sk_commit_large_enable_commit``  1      42              29
``sk_commit_large_target1``        1      170             80        Engine busy 75.00% on each engine
``sk_commit_large_target3``        1      53              24        Lowest stage enable low 58.33%, 0 operand
                                                                    toggles
=================================  =====  ==============  ========  ==============================================

5.4 Walsh demodulation
----------------------

The Walsh tests are in ``dv/tests/test_top_walsh.py`` (data, suites
``walsh_large_*`` and ``walsh_small``) and ``dv/tests/test_top_walsh_commit.py``
(commits and refusals, suites ``walsh_commit_large_*`` and
``walsh_commit_small``), with their helpers in ``walsh_support.py`` and
``walsh_commit_support.py``. Every test runs on both builds, compares every
output packet, counter and burst with the model of section 2.4, and uses one
fixed seed. The data tests set the Walsh values before a START. The tests are
listed below.

==============================  ===========================================================================
Test                            Stimulus and checks
==============================  ===========================================================================
``test_walsh_full_4bit``        Full polarization at 4 bits: p = 0 across t = 2^32, p = 1 with B = 1
                                (K = 512), p = 3 with B = 1, OFFSET near the 2^16 wrap
``test_walsh_parallel_4bit``    Parallel hand: p = 3 with B = 0 and 7, p = 8 with B = 1, and the enable
                                clear with STEP and BLANK set (headers carry them as configured)
``test_walsh_8bit``             8-bit samples: full polarization at p = 8, B = 0 and p = 1, B = 1, parallel
                                hand at p = 8, B = 255 (K = 4)
``test_walsh_extremes``         Antennas on a negative step carry -8 or -128 in every sample, so unit sums
                                reach 2^15 and 2^23
``test_walsh_crosstalk``        One unswitched constant on every antenna over whole Walsh cycles. Every
                                product of two antennas with different indices is exactly zero (17,712 in
                                the large build), autocorrelations and same-antenna cross-polarization
                                products are unchanged
``test_walsh_weights``          p = 3, B = 7 (K = 128) with an antenna missing in one frame and SK-flagged
                                in the other
``test_walsh_target1``          Target 1 with demodulation and blanking enabled at full rate over 8 frame
                                periods
``test_walsh_target3``          Target 3 with demodulation on in parallel hand at full rate, two antennas
                                missing
``test_walsh_reset``            Reset in mid-frame with demodulation on, an access in the first cycle
                                after reset, Walsh registers zero after it and the products of release 1.2
``test_walsh_commit_model``     The model's rules 7 to 11, timed commits and pattern modulation, both builds
``test_reopen_held_drain``      Finding 25: memory held until a frame's last unit waits at its hold pass
                                with its slot released, a COMMIT of antenna 1's index from 1 to 3, and the
                                next frame opened in that slot before the hold pass is passed. The test
                                fails if that point is not reached, and checks from the model that the new
                                index would change the products
``test_timed_index_commit``     Finding 26: subarray 0 (n = 1) takes new indices at a programmed t_c of 12
                                while subarray 1 (n = 2) integrates; ``COMMIT_TC`` read while pending
``test_timed_global_commit``    Demodulation switched on for both subarrays by a commit timed before any
                                frame (t_c = 22), then new p, B and OFFSET at t_c = 26
``test_timed_refusals``         Timed t_c off the 2^m grid, at t_new, before it and half the range away,
                                each refused by rule 11; then a timed and an untimed commit accepted, the
                                untimed one at its resolved t_c; also p = 1 with B = 1
``test_tpg_walsh``              Finding 27: the pattern source with demodulation and blanking (p = 3,
                                B = 2), weights and products from the model, and Walsh commits refused
                                under it (rule 10)
``test_walsh_refusals``         Finding 28 and the other refusals: START on rule 7, COMMIT on rule 7 (p = 0
                                with B = 1, B = 2^p, p = 9), rule 8 (a global field with an unnamed subarray
                                that has blocks) and rule 9 (an index in a subarray not named)
==============================  ===========================================================================

The figures of the target tests, measured by ``make test``, are listed below.

==============================  ==================================  ==================================
Figure                          Large build                         Small build
==============================  ==================================  ==================================
Engine busy, target 1           75.00% on each engine               83.33%
Drops, late frames, TREADY low  none                                none
Enables low, target 3           58.33% (lowest stage)               50.00% (lowest stage)
Operand toggles, target 3       0                                   0
==============================  ==================================  ==================================

The unit suites test demodulation as well: ``hx_compute_*`` (steps, blanks,
extremes, flagged lanes, a slot reopened before the last sample is formed,
demodulation off), ``ingest_*`` and ``ftbuf_*`` (timed commits, the ack, the
index table and its owners), ``hx_csr_*`` (Walsh registers, rules 7 to 10,
the ack protocol), ``tpg_*`` (modulation against a Hadamard reference) and
``hx_output_*`` and ``hx_dump_*`` (the weight factor at every K of the
table under backpressure, version 3 headers, the record fields).

5.5 Tied-array beams
--------------------

The beam tests are in ``dv/tests/test_top_beam.py`` (data, suites
``beam_large_*`` and ``beam_small``), ``dv/tests/test_top_beam_flow.py``
(targets, drops and holds, suites ``beam_flow_large_*`` and
``beam_flow_small_*``) and ``dv/tests/test_top_beam_commit.py`` (banks, swaps
and the window, suites ``beam_commit_large_*`` and ``beam_commit_small_*``),
with their helpers in ``beam_support.py`` and ``beam_flow_support.py``. The
transaction model of the beams is ``dv/model/hx_beam_model.py``. It builds the
phasor table from its definition with NumPy, takes the Walsh signs from the
Sylvester matrix of ``hx_walsh.py``, forms each beam with ``np.einsum`` over the
antennas of the frame's mask and then shifts, rounds and saturates. Every test
runs on both builds, compares every beam packet (header, data and trailer) with
the model, runs the correlator checks of the release 1.3 tests on the same
frames, and checks from ``u_beam_monitor`` (section 3.4) that every frame that
enables a beam has one pass and that no pass exceeds the budget of Interface,
section 6.4. The tests are listed below.

=======================================  ====================================================================
Test                                     Stimulus and checks
=======================================  ====================================================================
``test_beam_random_4bit``                Random data and weights with four beams (full polarization, n = 1),
                                         two beams in parallel hand and one beam
``test_beam_random_8bit``                The same at 8 bits with four beams and two beams in parallel hand
``test_beam_point_source``               A common signal with a phase ramp across the channels that the
                                         slope of beam 0 matches: beam 0's power is over 8 times that of
                                         every other beam, and every value is exact
``test_beam_extremes``                   Samples of -8 and -128 with gain parts of -128 and 127
``test_beam_saturation``                 Every beam saturated with shifts 0 to 3, trailer counts and
                                         ``BEAM_SATURATED`` against the model
``test_beam_flagged``                    Disabled, missing (timed out) and SK-flagged antennas at 4 and 8 bits,
                                         three beams
``test_beam_walsh``                      Demodulation at p = 3, B = 1 and at p = 8, B = 1 at t = 2^32 - 1,
                                         three beams
``test_beam_channels``                   G = 256 with only groups 63, 128, 254 and 255 sent, so absolute
                                         channels reach 1,023
``test_beam_tpg``                        The pattern source with four beams
``test_target1_*``                       Target 1 with four beams and the beam port ready one cycle in four,
                                         both modes at 4 and 8 bits: no beam drop, engine busy unchanged, no
                                         slot held past compute's release (``held_frames`` 0)
``test_finding31_parallel_4bit``         Finding 31, the large build's case of the above in parallel hand at 4
                                         bits
``test_target3_beams``                   Target 3 with beams on: enables low and operand toggles unchanged
``test_one_block_subarray``              A one-block subarray at full rate: slots held past compute (4
                                         frames), no frame dropped
``test_held_port``                       The beam port held low, then released: whole packets only, two
                                         dropped and counted, the sequence gap, the interrupt cause, the
                                         correlator bit-exact
``test_finding32_hold_recovery``         Finding 32: small build, a one-block subarray, the port at one beat
                                         in 8 cycles, a memory hold that queues frames, no beam drop after it
``test_reset_mid_pass``                  Reset during a pass, a register read and a packet in the first cycle
                                         after reset, then a clean bit-exact run
``test_finding29_swap_beams_off``        Finding 29: a swap COMMIT with every beam off stops being pending
                                         and the next COMMIT is accepted
``test_finding30_refused_in_flight``     Finding 30: window writes refused while a frame of the shadow bank
                                         holds a slot, both packets with their own bank's weights
``test_finding30_across_stop``           Finding 30 across a STOP with frames of both banks in flight
``test_finding33_commit_one_subarray``  Finding 33: a COMMIT naming one of two subarrays after a window
                                         write is accepted and the bank is unchanged
``test_timed_swap_under_traffic``        A timed swap: frames before t_c on the old weights, from t_c on the
                                         new, header BANK field
``test_rule12_refusals``                 A swap and a ``BEAM_CTRL`` change refused by rule 12, accepted when
                                         every subarray with blocks is named
``test_start_swap_status_window``        START with SWAP, ``BEAM_STATUS``, window read-back, and the small
                                         build's window words of antennas 32 to 63
=======================================  ====================================================================

The longest passes that ``u_beam_monitor`` measured in the target 1 tests of
``make test`` are listed below against the budget of Interface, section 6.4.
The monitor counts a pass from its frame's hand-off, so its figure can only be
longer than the pass itself.

==================  =========================  =======================  ========
Build, width        Full polarization          Parallel hand            Budget
==================  =========================  =======================  ========
Large, 4 bits       4,426                      4,426                    4,864
Large, 8 bits       8,487                      8,487                    10,496
Small, 4 bits       2,225                      2,225                    2,688
Small, 8 bits       4,255                      4,255                    6,272
==================  =========================  =======================  ========

Engine busy stayed within 0.01 points of the computed load in all eight
target 1 cases with beams on (75.0% and 41.7% large, 83.3% and 50.0% small).
The unit benches ``hx_beam_*``, ``hx_beam_weights_*`` and ``hx_beam_pack_*``
check the unit's sums, weights, requantization, reservation and FIFO against
NumPy (hx_beam datasheet, sections 13 and 12.8), ``ftbuf_*`` the owed slots,
the grant rule and the beam read port, ``hx_compute_*`` the hand-off,
``hx_csr_*`` the beam registers, rule 12, the swap and the window refusal, and
``ingest_*`` the beam fields on every token and ``bank_frames``.

5.6 Packets older than the configurations kept
----------------------------------------------

Ingest keeps the configurations of every t from the t_c of the commit before
the newest accepted one (Interface Specification, section 5.3). A packet of
an older t is counted ``LATE`` after the MAGIC, VERSION and header-beat
``tkeep`` and ``tlast`` checks, and every other packet is checked against the
configuration of its own t. ``IngestRef`` and ``IngestModel`` apply this
rule, and the model self-check works one case by hand
(``check_commit_older_packets``). The tests are listed below.

===================================  ==========================  ===============================================
Test                                 Suites                      Stimulus and checks
===================================  ==========================  ===============================================
``test_commit_old_packets``          ``ingest_small``,           G = 3 with frames 40 and 41 in every group, G = 2
                                     ``ingest_large``            from t_c = 42, then commits at t_c = 44 (G = 3,
                                                                 n = 2) and 48. While the second is pending, a
                                                                 valid packet of t = 41 and group 2 and one with a
                                                                 bad WIDTH are ``LATE``, and header faults give
                                                                 ``BAD_KEEP``, ``TRUNCATED`` and ``BAD_MAGIC``.
                                                                 Packets of t = 42 and 43 are rejected by the
                                                                 configuration of t = 42, group 2 included. After
                                                                 the second commit t = 41 stays ``LATE``, and with
                                                                 the third pending t = 42 and 43 are ``LATE`` and
                                                                 t = 44 is checked. The event counts are compared
                                                                 with the model after each step
``test_timed_commit_old_packets``    ``ingest_small``,           The same with the second and third commits timed
                                     ``ingest_large``
``test_commit_old_packet``           ``commit_small_d``,         G from 3 to 2 at t_c = 62, a second commit
                                     ``commit_large_g``          pending at 63, then a valid packet of t = 61 and
                                                                 group 2. ``COUNT[10]`` must read 1,
                                                                 ``COUNT[5]`` 0 and ``IRQ_STATUS.BAD_PACKET``
                                                                 clear, and every output packet and counter must
                                                                 match the model
===================================  ==========================  ===============================================

The tests were run with ``dv/run_tests.py`` (the runner of ``make test``) and
the bound checkers, first on the RTL of commit 4d75233, in which hx_ingest kept
one commit time, and then on the RTL that keeps the commit time before the
newest. On the first, every new test failed with ``BAD_GROUP`` or
``BAD_WIDTH`` counted where the model gives ``LATE``, ``BAD_KEEP`` or
``TRUNCATED``. The results are listed below, with the CPU time of each suite
on the second RTL.

==================  =================  ==================  ========  ================
Suite               New tests, before  Whole suite, after  CPU time  Simulated cycles
==================  =================  ==================  ========  ================
``ingest_small``    0 of 2 passed      57 of 57 passed     27 s      not recorded
``ingest_large``    0 of 2 passed      57 of 57 passed     59 s      not recorded
``commit_small_d``  0 of 1 passed      1 of 1 passed       13 s      112,942
``commit_large_g``  0 of 1 passed      1 of 1 passed       39 s      119,836
==================  =================  ==================  ========  ================

6 Not Tested
============

The items below are not covered by these tests.

* A register read and write meeting in one cycle, and START with STOP written
  while running, are not driven at the top level.
* A completion and a third frame meeting in one cycle are not driven, because
  the outcome of section 7.2 needs the two in the same cycle, which the single
  input stream cannot produce at the top level.
* Memory errors are placed by ordinal only while one subarray at a time has
  records in a half (section 2).
* An SK verdict written in the cycle of its frame's close, and a W1C of
  ``SK_STATUS`` or ``IRQ_STATUS`` bit 8 in the cycle of a new flag, are not
  driven at the top level, because the verdict's cycle is not seen at a port.
  The ingest unit bench drives the first (section 5.3).
* A memory error and a W1C of ``IRQ_STATUS`` bit 7 in one cycle, and reset
  falling in the cycle in which an error response is taken, are not driven.
  ``irq`` is checked four cycles after each change of the cause or enable,
  not in the cycle after it.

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

8.1 Top-level suites before and after the cycle cuts
----------------------------------------------------

The top-level suites were cut to fewer frames where a check does not need
them, and one 8-bit test to one group. No test or check was dropped, and the
target 1 and target 3 tests keep their windows of 8 frame periods. The CPU
time of every suite was measured with ``make test`` (``dv/run_tests.py``
with ``--suite`` patterns for ``top_*``, ``commit_*`` and ``width_*``, ``-j 2``,
under ``taskset -c 0,1``) before and after the cuts, on the shared machine,
and is given in the following table. The new tests of this release are
included in the after column.

====================================  ==========  =========  ===========================================================
Suite                                 Before (s)  After (s)  Change
====================================  ==========  =========  ===========================================================
``top_large_anchor_far_ahead``                26         22
``top_large_bad_packets``                     29         25
``top_large_missing_late_duplicate``          29         23
``top_large_model_selfcheck``                  4          4
``top_large_one_frame_stop``                  12         10
``top_large_output_held``                     77         68  12 frames to 10
``top_large_parallel_hand``                   18         14
``top_large_random_g1_n0``                    25         23
``top_large_random_g2_n1``                    36         33
``top_large_random_g3_n2``                    36         32
``top_large_random_initial_state``             5          5
``top_large_reset_in_readout``                46         30  4 frames to 2 before the reset
``top_large_reset_in_traffic``                23         24
``top_large_restart_earlier_t``               34         27
``top_large_saturation``                      25         21
``top_large_target1_throughput``              61         55
``top_large_target2_traffic``                 46         41
``top_large_third_frame_forces``              31         24  4 frames to 3
``top_large_time_wrap``                       31         25  5 frames to 4
``top_large_weight_macro_boundary``                      67  New test
``top_large_write_responses_held``            20         20
``top_small``                                184        190  All test_top changes below, and the new weight test
``commit_large_a``                           116         89  Mode round trip 8 frames to 7, interval up and down 10 to 9
``commit_large_b``                           115        103  Groups 8 frames to 7, enable window 4 to 3
``commit_large_c``                           167        111  8 to 4 bits 7 frames to 5, 4 to 8 bits 6 to 5
``commit_large_d``                           138        116  Readout held 5 frames to 4, stop and restart 6 to 5
``commit_large_e``                           130        103  Stuck counter 4 frames to 2, output held 17 to 16
``commit_small_a``                           126         98  As commit_large_a to _c
``commit_small_b``                            82         86  As commit_large_d and _e
``top_flow_large_a``                          54         44
``top_flow_large_b``                         111        104
``top_flow_large_c``                         116         91  Memory backpressure 20 frames to 16
``top_flow_small``                            85         89  As top_flow_large_c
``top_tpg_large_a``                           74         71
``top_tpg_large_b``                           87        120  New frame timing test
``top_tpg_small``                             42         56  New frame timing test
``width_large_a``                            137        105  8-bit parallel hand 2 groups to 1 (4 frames to 2)
``width_large_b``                            121        117
``width_large_c``                            209        186
``width_small``                              173        156  As width_large_a
Total                                      2,881      2,628
====================================  ==========  =========  ===========================================================

The suites that were not changed took 998 s before and 901 s after, 10% less,
so differences of that size come from the load on the shared machine and not
from the cuts. The changed suites, new tests included, went from 1,883 s to
1,660 s. ``test_random_initial_state`` failed in both runs on both builds,
because those runs predate the RTL of event counters 23 to 25, which then
read nonzero after reset. It passes with that RTL. Simulated cycles, which
do not depend on the load, were not recorded for the run before the cuts.

8.2 Weight boundary walk
------------------------

The weight tests were first written for the release 1.0 storage, whose rows
of 48 counts crossed macros at fixed rows. To reach the last of those
boundaries the walk read out 211 groups in each half of the large build and
71 of the small build. The storage by block pair (hx_output datasheet,
section 3.1) has its boundaries at the bank edges inside every square, between
the macros of the block pairs, in the bits of the group word and between the
halves, so both tests were derived again from it. The walk now reads out 129
groups on both builds, which shortens it on the large build and lengthens it
on the small one.

Both forms were run with ``dv/run_tests.py`` (the runner of ``make test``),
with ``--test`` on the small build, on the shared machine at a load average
of 2 to 33 on 8 cores. Cycles are the simulated time over the 2 ns clock
period, and the times are those of the test alone. The results are given in
the following table. Every run passed.

==========================================  =============  ============  ===============  ==============
Suite and test                              Cycles before  Cycles after  Wall before (s)  Wall after (s)
==========================================  =============  ============  ===============  ==============
``top_large_weight_boundary_walk``              1,304,326       767,557              858             437
``top_large_weight_macro_boundary``               213,485        45,430              147              39
``top_small::test_weight_boundary_walk``          199,599       293,524               47              86
``top_small::test_weight_macro_boundary``          80,047        43,592               14              13
==========================================  =============  ============  ===============  ==============

Most of the walk's cycles are the readout of every group of both halves, of
which all but nine per half have no frames and are still sent in full (2,560
data beats each in parallel hand on the large build, 768 on the small one).
The suite ``top_large_weight_boundary_walk`` took 441 s of its 1,800 s limit
(439 s CPU), against 864 s (758 s CPU) before.

8.3 Cycle cuts for output format version 2
------------------------------------------

The weight packet by block pair is 144 beats in the large build and 40 in
the small build in place of 130 and 33, which adds 14 and 7 beats per group
and integration to every readout of the default configuration. Against a data
packet of 4,608 and 1,280 beats this is 0.3% and 0.5% of the readout. The
two cuts in the following table take out whole frames where no check needs
them. No test or check was dropped.

===================================  ==========================  =============================================
Test                                 Cut                         What the checks still see
===================================  ==========================  =============================================
``test_random_g1_n0``                4 integrations to 3         Half 0 used twice, every packet exact
``test_restart_earlier_t``           2 frames per run to 1       A frame at t = 10 after a run at t = 1,000 is
                                                                 not late, and the run after the START opens
                                                                 in half 0
===================================  ==========================  =============================================

The top-level suites of release 1.0 were run after the subarray RTL reached the
main branch, with ``dv/run_tests.py`` (the runner of ``make test``), the
``--suite`` patterns ``top_*``, ``commit_*``, ``memerr_*`` and ``width_*`` and
``-j 2 --make-jobs 2``, on the shared machine at a load average of 5 to 21 on 8
cores. All 48 suites finished in 3,822 s with 125 tests passed and 2 failed,
the same test on each build, which is listed in ``dv/known_failures.txt``. The
ten longest suites by wall-clock time are given in the following table, with
the simulated cycles of the longest test of each.

==================================  ========  =======  =========  ==============================
Suite                               Wall (s)  CPU (s)  Cycles     Longest test
==================================  ========  =======  =========  ==============================
``top_large_weight_boundary_walk``       868      796  1,304,326  ``test_weight_boundary_walk``
``top_small``                            439      432    293,776  ``test_output_held_frames``
``width_large_c``                        360      332    486,112  ``test_width8_target1``
``width_small``                          258      235    485,328  ``test_width8_target1``
``top_large_output_held_frames``         218      205    282,511  ``test_output_held_frames``
``top_flow_small``                       217      166    235,911  ``test_memory_backpressure``
``commit_large_c``                       192      187    141,380  ``test_commit_width_4_to_8``
``commit_large_b``                       190      184    102,888  ``test_commit_groups``
``top_flow_large_b``                     189      187    127,586  ``test_target1_latency256_n0``
``commit_large_e``                       186      186    227,378  ``test_output_held_slots``
==================================  ========  =======  =========  ==============================

The walk in this table is its release 1.0 form (section 8.2). Against the
figures of section 8.1 and an earlier run of that walk the suites took 1.6 to
2 times the CPU time (``commit_large_c`` 187 s against 111 s,
``top_large_target1_throughput`` 99 s against 55 s), while the simulated cycles
stayed within 1% (the walk 1,304,326 cycles against 1,309,269). The readout
monitor adds a few dictionary updates per burst and one pass over the records'
bursts per test, which is small against the per-cycle work of the port models,
but the share of the larger RTL and of the machine's load was not separated,
and the release 1.0 RTL was not run under the same load. The two-core figure of
89.3 minutes for ``.ci/run`` can therefore not be carried over, and ``.ci/run``
was not run for this release.

8.4 Cycle cuts for the two-core CI time
---------------------------------------

In the eight-core ``.ci/run`` of commit ef1a774 the suites took 115.2 minutes
of CPU time and the model builds 46.0 (README, CI time), against 159 minutes
in all for the release 1.0 run that took 89.3 minutes on two cores. The tests
in the following table were therefore cut again in simulated cycles. No test
or check was removed, and each test still reaches the case that section 3 or 5
gives it. The cuts end the output hold tests sooner after their first dropped
frame, take the last frame out of three commit tests, where it only repeated
the configuration that the frame before it already showed, and shorten the
windows of the target tests that do not measure the 8-frame run of target 1
(``test_target1_throughput`` keeps its 8 frame periods on both builds). Cycles
are the simulated time over the 2 ns clock, read from each suite's
``results.xml``, before (the ef1a774 run) and after.

=================================  ==========================================  ===================  ===================
Test                               Cut                                         Large cycles         Small cycles
=================================  ==========================================  ===================  ===================
``test_width8_target1``            9 frames to 5, window of 8 periods to 4     486,112 to 289,504   485,328 to 288,720
``test_target3_parallel_hand``     9 frames to 5, window of 8 periods to 4     125,728 to 76,576    123,372 to 74,220
``test_target1_latency256_n0``     9 frames to 5, window of 8 periods to 4     127,586 to 78,434    123,774 to 75,136
``test_target1_latency256_n2``     9 frames to 6, window of 8 periods to 5     127,586 to 91,238    123,774 to 87,424
``test_memory_backpressure``       16 frames to 14, write channels held for    238,686 to 215,140   235,912 to 212,880
                                   8 periods in place of 10
``test_output_held_frames``        20 frames from t = 200 to 18 from t = 202,  282,512 to 257,936   293,776 to 269,200
                                   held 14 periods in place of 16
``test_output_held``               10 frames to 9, held 9 periods              189,832 to 178,058   189,310 to 177,022
``test_output_held_interval1``     released after 5 periods in place of 6      104,196 to 91,392    98,524 to 86,236
``test_output_held_slots``         16 frames to 15, held 9 periods             227,379 to 215,091   240,570 to 228,282
``test_commit_interval_up_down``   9 frames to 8                               126,434 to 114,146   123,660 to 111,372
``test_commit_interval_boundary``  10 frames to 9                              138,722 to 126,434   135,948 to 123,660
``test_commit_registers``          6 frames to 5                               84,028 to 71,740     82,788 to 70,500
Total                                                                          2,258,801 to         2,256,736 to
                                                                               1,805,689            1,804,652
=================================  ==========================================  ===================  ===================

The window of ``test_width8_target1`` is now 196,608 cycles, twice that of
the 4-bit target 1 tests. At n = 2 the fixed-latency window of 5 periods
still holds the readout of the first integration beside the accumulation of
the next. The figures over the shorter windows are 74.99% on each engine of
the large build at 8 bits (75.00% over 8 periods), so the window edges move
the figure by 0.01 points. Every other figure is unchanged: 83.33% at 8 bits
on the small build, 75.00% and 83.33% at the fixed latency at n = 0 and n = 2,
and for target 3 a lowest enable-low fraction of 58.33% (large) and 50.00%
(small) with no operand toggle. The output hold tests dropped the frames
given in the following table, and each still drops the frame named in its
description first.

=================================  =============================  ============================
Test                               Large build                    Small build
=================================  =============================  ============================
``test_output_held``               208 (208 and 209 before)       208 (208 and 209 before)
``test_output_held_frames``        214 to 217 (unchanged)         214 to 216 (unchanged)
``test_output_held_slots``         208 to 210 (208 to 211)        208 and 209 (208 to 210)
``test_memory_backpressure``       3 frames (5 before)            3 frames (5 before)
=================================  =============================  ============================

Every changed suite was run with ``dv/run_tests.py --coverage`` (the runner of
``make test``) and ``-j 1`` per build, on the shared machine at a load average
of 13 to 16 on 8 cores, and every test passed. The CPU times of that run
are given in the following table beside those of the ef1a774 run, which had an
otherwise idle machine. The unchanged suite ``top_large_target1_throughput``
took 110 s against 97 s, and some suites took more CPU time for fewer cycles
(``commit_large_e`` 213 s against 171 s), so the CPU figures of the two runs
differ by the load as much as by the cuts. The memerr, top_tpg and hx_compute suites
only gained their ``cost_s`` key and were not run again.

====================================  ==========  =========
Suite                                 Before (s)  After (s)
====================================  ==========  =========
``width_large_c``                            286        161
``width_small``                              192        147
``top_flow_large_a``                          72         58
``top_flow_large_b``                         176        108
``top_flow_large_c``                         148        156
``top_flow_small``                           125         87
``top_large_output_held``                    108        135
``top_large_output_held_frames``             183        164
``top_large_output_held_interval1``           66         82
``top_small``                                338        400
``commit_large_a``                           162        130
``commit_large_b``                           152        156
``commit_large_e``                           171        213
``commit_large_f``                           129        147
``commit_small_a``                           143        148
``commit_small_b``                           114        133
``commit_small_c``                            41         45
Total                                      2,606      2,470
====================================  ==========  =========

Taken as each changed test's CPU time in the ef1a774 run times its share of
cycles removed, the cuts save about 366 s (6.1 minutes) of suite CPU time, of
which 153 s are in ``test_width8_target1`` and 116 s in the target tests of
``test_top_flow.py``. To stay within the 90-minute limit with room for this
release's new mutant rows, cover points and proof, the suites were to lose
about 25 minutes against the ef1a774 run, so this is well short. Most of the
remaining time is in cycles that the tests' purposes need: about 698,000 of
the 767,557 cycles of ``test_weight_boundary_walk`` on the large build are the
readout of the 129 groups of both halves (2,704 beats each), the target 1
tests of the requirement keep their 8 frames, and every output hold test must
let six held slots drain after its release. The coverage data of every changed
suite was compared with that of the ef1a774 run. Four points that
``top_large_output_held`` hit before are no longer hit by it, and other
large-build suites of that run hit all four, so no line, branch or cover point
lost its only hit. The cover points of section 4 were hit in ``top_small``
(``test_cover_points`` passed). The two-core ``.ci/run`` was not run.

8.5 Work done twice and the stage tails
---------------------------------------

The figures of this section were measured on the shared 8-core machine at a
load average of 9 to 20, beside the model builds of other work and a
layout, so a CPU time here can differ from an idle run by as much as the
cuts. Simulated cycles do not depend on the load. The changes of this
section remove no test and no check.

The two hold tests in the following table were run with ``dv/run_tests.py
--coverage`` (the runner of ``make test``) to see what a cut could take out.
Neither was cut, so the cycles before and after are the same. Cycles are
read from each test's ``results.xml`` (simulated time over the 2 ns clock),
and they match section 5.2.

======================================  ====  =========================  ==================  ==================
Test                                    Cut   Reason                     Large cycles (CPU)  Small cycles (CPU)
======================================  ====  =========================  ==================  ==================
``test_mode_change_opposite_halves``    none  The first dropped frames   148,842 (137 s)     138,480 (43 s)
                                              are the last two, t = 8
                                              and 9
``test_n0_latency256``                  none  Four integrations give     121,370 (131 s)     113,449 (38 s)
                                              two handovers under load
======================================  ====  =========================  ==================  ==================

In ``test_mode_change_opposite_halves`` the frames of t = 2 to 7 wait in
the frame buffer while the output is held, and frames are dropped only once
it is full. Both builds dropped exactly (8, 0) and (9, 0), so a shorter hold
or fewer frames would drop nothing and the test would no longer reach its
case. Releasing the output between the two drops would save at most half a
frame period (6,144 cycles, about 4%), which was not tried. In
``test_n0_latency256`` the two halves alternate, so the token of t = 42 needs
the half that the readout of t = 40 holds, and the token of t = 43 the half
of t = 41. Three integrations would leave one such handover, and the design
review asks for several integrations. The mode change test was cut later
in another way (section 8.8).

Rows m42 and m44 of the mutant table were applied to copies of the RTL and
the whole ``hx_output_small`` suite was run against each copy
(``dv/run_tests.py --rtl-root``, ``--opt=-O0`` as in ``make mutants``), to
find a test that fails on a compare before the 200,000-cycle watchdog. None
does. Every test that ran failed by its 200,000-cycle watchdog or by the
200,000-cycle wait of ``expect`` for the next output packet, 200,000 to
201,326 cycles after it started, and none failed on a compare of a packet
or a count. With m42 that was 8 tests, with m44 11 tests, and the suite then
reached its 600 s limit. The rows keep ``test_weights_one_subarray`` and
``test_zero_group``, and remain watchdog kills.

Both tests need far fewer cycles than the watchdog allows. On the unchanged
RTL ``test_weights_one_subarray`` took 10,940 cycles on the large build and
3,437 on the small build, and ``test_zero_group`` 2,939 and 959. Their
watchdogs were therefore set to 50,000 and 20,000 cycles, about five and
seven times the large build's need, as given in the following table. A
tighter watchdog can only fail a run sooner, so every kill stays a kill, and
the other rows of ``test_zero_group`` (m25, m27, m43 and m45) fail no later
than before. The other tests of the bench keep their limits.

===============================  =================  ==========================
Test                             Watchdog (cycles)  Row killed by the watchdog
===============================  =================  ==========================
``test_weights_one_subarray``    200,000 to 50,000  m42
``test_zero_group``              200,000 to 20,000  m44
===============================  =================  ==========================

Both suites passed with the new limits on both builds (``dv/run_tests.py
--coverage --suite hx_output_small --suite hx_output_large``, 28 passed), and
the simulated cycles of every test are unchanged. ``dv/mutants/run.py --rows
m25 m27 m42 m43 m44 m45`` then took its 2 baseline tests from that report
and killed all 6 rows in 60 s of wall-clock time (114 s of CPU time with the
builds, which ccache partly served): m42 at 50,000 cycles, m25 and m44 at
20,000 cycles, each by the watchdog, and m27, m43 and m45 on a compare of a
packet's length or header.

``make mutants`` ran its baseline, 21 named tests in 9 suites for the 49
rows, on models of its own, although ``make test`` of the same run had just
passed them with the same seeds on the same RTL. ``make test`` now writes
``build/test/results.json``, and a named test that passed there on the same
sources is not run again (Build and Test, section 6). Without ``make test``,
or after a source change, every named test runs as before, and a missing or
failed record never counts as a pass. With ``hx_csr_small`` run as in
``make test`` beforehand, ``dv/mutants/run.py --units hx_csr`` took its 4
baseline tests from the report, ran none, and killed all 7 rows. With a
report in which that test failed, and with ``--no-reuse``, the baseline ran
it again before row m28. The first row of each suite now builds the model
that the baseline used to build, so the saving is the baseline's test runs,
not its builds. It was not timed over the whole table.

The large ``hx_compute_harness`` model is built for one suite, whose
3,600 s limit puts its per-cycle code at ``-O2``. Both flags were built and
run with ``dv/run_tests.py --coverage --suite hx_compute_large -j 1
--make-jobs 1``, each with an empty ccache of its own, side by side on the
shared machine. The results are given in the following table. All 18 tests
passed at both flags.

=====  ===============  =============  ===========  ==================
Flag   Build CPU (s)    Run CPU (s)    Total (s)    Run wall time (s)
=====  ===============  =============  ===========  ==================
-O2               737            616        1,353                 627
-O1               294            668          962                 748
=====  ===============  =============  ===========  ==================

At ``-O1`` the build takes 443 s less and the run 52 s (8%) more, 391 s less
in all. The suite now sets ``opt`` to ``-O1``. The one-run comparison on an
idle machine in section 8 gave 159 s less build time and 44 s more run
time, so the saving depends on the load, and the idle two-core run will
show it.

``make elab`` took 121 s of CPU time for both builds (93 s large, 28 s
small) and 161 s of wall-clock time. Yosys spends 38% of it in ``check`` and
20% in ``scc`` on the flattened design. The 612 s and 4,816 s of the README
are wall-clock times at nice 19 beside the test stage, which leaves it
little CPU until the tests end. ``make formal`` was not run here. Both now
run side by side in the side stage, so that what is left of them when the
test stage ends runs on both cores. This was checked only for the start and
the status files of the side stage, not timed in a ``make ci`` run.

8.6 Cycle cuts of the 8-bit, pattern and hx_lta suites
------------------------------------------------------

The tests in the following table were cut in simulated cycles. No test or
check was removed, and each test still reaches the case that it is named for.
Cycles are the simulated time over the 2 ns clock, from the cocotb summary in
each suite's ``sim.log``. The figures before are those of the eight-core
``.ci/run`` of 5c8e353, whose RTL and tests are those that the cuts started
from. The figures after were measured with ``dv/run_tests.py --coverage -j 1``
(the runner of ``make test``) on the shared machine at a load average of about
20 on 8 cores.

=========================================  ==========================================  ===================  ===================
Test                                       Cut                                         Large cycles         Small cycles
=========================================  ==========================================  ===================  ===================
``test_width8_full``                       2 frames at n = 1 to 1 frame at n = 0       84,600 to 47,995     87,128 to 45,876
``test_tpg_8bit``                          2 frames at n = 1 to 1 frame at n = 0       84,568 to 48,054     87,119 to 45,970
``test_tpg_reset_in_run``                  Run after the reset 2 frames to 1           33,026 to 23,780     29,367 to 19,091
``test_tpg_frame_timing``                  Block set for 8 bits in the two STOP        95,431 to 69,754     77,712 to 56,148
                                           probes of frame 1
``test_reserve_every_position``            Frames until 33 units over all engines,     77,314 to 38,753     22,621 (unchanged)
                                           not 27 per engine
``test_long_write_stalls_held_responses``  4 frames under the stalls to 3              98,658 to 74,531     32,314 to 22,126
``test_backpressure_heavy``                3 groups to 2, 9 frames to 6                28,568 to 20,140     14,722 to 10,523
=========================================  ==========================================  ===================  ===================

Over the eleven suites of ``test_top_width.py``, ``test_top_tpg.py``,
``test_hx_compute.py`` and ``test_hx_lta.py`` the simulated cycles went from
4,402,588 to 4,094,802 (7.0% less), with the figures of the suites that
were not changed carried over from the 5c8e353 run. Most of what is left is
compute that the tests need, because an 8-bit frame keeps the engines busy
for 36,864 cycles on the large build and 40,960 on the small one. The
following tests were not cut, for the reasons given.

* ``test_width8_target1`` keeps its 5 frames and its window of 4 frame
  periods (section 5 and the README). Its frames after the first close all
  lie in the window, and the rest is the last frame's compute and readout.
* ``test_width8_target2`` needs its 3 frames for one group whose words are
  read before they are written and one group with a single frame.
* ``test_width8_saturation`` needs 3 frames, as the test describes, and
  ``test_width8_worst_case`` 2, because no single frame reaches both
  extremes.
* ``test_width8_parallel`` keeps 2 frames, so that an 8-bit parallel-hand
  integration still accumulates.
* ``test_tpg_antenna_enable`` needs its third frame to force the first one
  closed (``c_close_forced_by_third_frame``, lost with 2 frames). With
  ``test_tpg_external_discarded`` cut to 1 frame and all four STOP probes of
  ``test_tpg_frame_timing`` at 8 bits, ``top_tpg_large_b`` no longer hit
  ``c_region_1``, ``c_integration_full``, ``c_close_stop``,
  ``c_event_frame_incomplete``, ``c_event_late`` and
  ``c_sk_pending_at_close_stop``. The cut of ``test_tpg_external_discarded``
  was undone, and the two probes of frame 0 keep their frame.
* The hx_compute tests run the frames that their names need (more frames than
  slots, four changes of width and mode, every drain position), so
  ``hx_compute_large`` and ``hx_compute_small`` were not changed.
* ``test_random_rmw`` and ``test_memory_errors_random`` are named by
  deliberate test bugs of the hx_lta datasheet, which were not applied again,
  so they were not cut.

The coverage data of every changed suite was compared point by point with
that of the 5c8e353 run. Every line, branch and cover point that a suite hit
before is still hit by it. Both deliberate test bugs of hx_tpg in section 3.2
were applied again to copies of ``rtl/`` and run with ``--rtl-root`` against
``top_tpg_small::test_tpg_frame_timing``. It fails on both as the table there
gives (3 packets with the STOP a cycle before the third header, and 64
packets with the STOP at frame 1's first header).

8.7 Frames of the commit tests
------------------------------

The commit tests send every frame at the full input rate, so each test takes
one frame period (12,288 cycles, 49,152 at 8 bits) per frame, and one to two
periods more for the reset, the sweep and the readout after the STOP. The
cuts in the following table take out frames that no commit case needs. Three
tests made their first commit in the second frame of the run, and no check
used the frame before it. They now commit in the first frame, as
``test_commit_interval_boundary`` already did. Every commit keeps its t_new
and t_c unless the table gives new ones, and no test or check was removed.
Cycles are the simulated time over the 2 ns clock, read from each suite's
``results.xml``.

=================================  ===========================================  ===================  ===================
Test                               Cut                                          Large cycles         Small cycles
=================================  ===========================================  ===================  ===================
``test_commit_mode_round_trip``    t = 1 to 6 in place of 0 to 6                101,862 to 89,574    99,088 to 86,800
``test_commit_interval_up_down``   t = 2 to 8 in place of 1 to 8                114,150 to 101,862   111,376 to 99,088
``test_commit_groups``             t = 1 to 4 in place of 0 to 4                102,892 to 90,604    99,088 to 86,800
``test_commit_width_4_to_8``       Commit at t_new = 1 (t_c = 2) in place of 3  141,384 to 116,808   140,609 to 116,033
                                   (4), 3 frames in place of 5
``test_commit_stop_restart``       1 frame before the STOP in place of 2, with  92,714 to 80,426     87,173 to 74,885
                                   t_new = 100 in place of 101 (t_c = 104)
``test_commit_registers``          Last commit at t_new = 32 (t_c = 33) in      71,744 to 59,456     70,503 to 58,215
                                   place of 33 (34), 4 frames in place of 5
``test_output_held_slots``         14 frames in place of 15, held 9 periods     215,094 to 205,896   228,285 to 218,057
Total                                                                           839,840 to 744,626   836,122 to 739,878
=================================  ===========================================  ===================  ===================

``test_output_held_slots`` dropped t = 208 to 210 on the large build and 208
and 209 on the small build, as before the cut, and the three frames after the
last drop were accepted, which its checks require. Its watchdog was lowered
from 1,000,000 to 500,000 cycles, more than twice the cycles that it took on
either build.

The suites ``commit_small_a`` and ``commit_small_b`` were run in full before
and after the cuts with ``dv/run_tests.py --coverage`` (the runner of ``make
test``), and on the large build the seven tests of the table were run alone
in their suites, before and after, on the same model and with the seeds of
``make test``. Every test passed. The shared machine ran at a load average of
20 to 24 on 8 cores. The small suites were run once more, before and after
side by side at a load average of 7 to 10, for the CPU times in the following
table. The cycles of both runs were the same, and the unchanged tests took the
same cycles before and after.

=================================  ===================  ==================
Suite                              Cycles               CPU (s)
=================================  ===================  ==================
``commit_small_a``                 712,242 to 638,514   134 to 121
``commit_small_b``                 552,900 to 530,384   102 to 98
=================================  ===================  ==================

No SVA cover point that a run hit before the cut went unhit after it. A few
line and branch points of the readout, whose hits depend on the random output
backpressure, moved between tests. In ``commit_small_a`` one branch
(``hx_fifo.v`` line 180) went unhit, which ``memerr_small`` also hits. On the
large build one line (``hx_fifo.v`` line 166) and one branch
(``hx_readout.v`` line 649) went unhit in the tests of ``commit_large_b``
and ``commit_large_c``, and other tests of the table still hit both. The
second run of ``test_commit_stop_restart`` keeps t = 10 to 12, because with
t = 11 and 12 alone no integration after the START made a read-modify-write.

The commit tests that were not cut need their frames for the case that they
are named for. ``test_commit_width_8_to_4`` sends one 8-bit frame and the
four 4-bit frames that must wait behind it in compute,
``test_commit_interval_step`` needs tokens 2 and 3 in both of its runs,
``test_commit_interval_boundary`` needs t = 4 to 12 for its three commits,
and ``test_commit_target2_mode`` must place both layouts in region 0 over
whole integrations. The memory error tests were not changed. They send their
frames back to back, so their cycles are already those of compute, and their
integrations carry the errors, the EXOKAY response that must not flag its
packets and the clean run after the rules are removed. The cuts take 11% of
the cycles of the changed tests and 7.6% of the two small suites. Sending
frames faster than the full rate would take out up to a quarter of each frame
period on the large build, where a frame computes for 9,216 cycles, but it
would change the stimulus that the tests are described with, so it was not
done.

8.8 Cycle cuts of the subarray and flow suites
----------------------------------------------

The subarray suites and the suites of ``test_top_flow.py`` were cut in
simulated cycles for the two-core CI time. No test, check, comparison or
cover point was removed. Fixed waits were replaced by waits for the
condition, frames were sent back to back where a test is not about the
input rate, and frames that only repeated a stimulus were taken out. The
cuts are given in the following table, with the cycles of ``make test``
(``dv/run_tests.py --coverage``) before and after, read from each suite's
``results.xml``. The small-build figures before are from a run of the
commit before the cuts, and the large-build figures before are those of
section 5.2 and, for ``test_top_flow.py``, of section 8.4.

=======================================  ============================================  ===================  ===================
Test                                     Cut                                           Large cycles         Small cycles
=======================================  ============================================  ===================  ===================
``test_two_intervals``                   Record states sampled until the records of    53,334 to 39,714     51,274 to 28,404
                                         t = 6 and 7 are sent, in place of a fixed
                                         wait of 4 frame periods
``test_four_n0_full_rate``               6 frames to 4                                 84,949 to 60,376     not run
``test_parallel_hand_pairs``             4 frames back to back in place of one per     47,812 to 26,042     44,145 to 19,610
                                         frame period
``test_split_under_traffic``             8 frames to 4, output held 3.5 frame          102,568 to 53,422    95,876 to 46,724
                                         periods in place of 7.5
``test_mode_change_opposite_halves``     10 frames to 9, t = 3 to 8 sent back to       148,842 to 87,684    138,484 to 72,590
                                         back behind the held token, output released
                                         2,048 cycles after the first dropped frame
                                         in place of after 9 frame periods
``test_saturation_error_one_subarray``   t = 2 and 3 back to back after t = 1          51,073 to 43,116     42,752 to 30,588
``test_split_held_both_halves``          States read 2,048 cycles after TOKEN_HELD     48,338 to 34,138     40,616 to 30,512
                                         reaches 1, in place of at 5 frame spacings
``test_target3_parallel_hand``           5 frames to 3, window of 4 periods to 2       76,576 to 52,002     74,224 to 49,648
``test_target1_latency256_n0``           5 frames to 3, window of 4 periods to 2       78,434 to 53,864     75,142 to 50,566
``test_memory_backpressure``             14 frames to 12, 2 periods to settle in       215,140 to 196,746   212,884 to 192,428
                                         place of 3
=======================================  ============================================  ===================  ===================

Over all 20 tests of these suites, the unchanged ones included, the cycles
went from 1,506,897 to 1,230,754 on the large build (18%) and from
1,249,450 to 982,648 on the small build (21%), 20% in all. That is short
of the 40% that was aimed at, because most of what is left is needed by
the tests' purposes:

* ``test_memory_backpressure`` drops frames only once the six slots of the
  frame buffer are full, which takes six frame periods at the full rate,
  and after the release about five frames are still waiting to be computed
  at 75% (large) or 83% (small) load. With the write channels released
  after 7 periods only both groups of t = 303 were dropped, no group was
  left without frames, and ``c_group_without_frames``, three branches of
  hx_readout and one of ``hx_fifo`` were no longer hit in
  ``top_flow_small``. The release stays
  at 8 periods, so (303, 0), (303, 1) and (304, 0) are dropped on both
  builds, as before.
* ``test_n0_latency256`` keeps four integrations (section 8.5).
* ``test_target1_latency256_n2`` keeps its window of 5 periods, which must
  hold the readout of the first integration.
* ``test_target2_per_record`` keeps its keys and their spacing. Section
  3.2 gives its deliberate test bug of finding 21 as caught at edge 46,032
  of 59,528, so a cut would have to be run against that bug again, which
  was not done.
* ``test_commit_refusals`` is the gate-level test and was not changed.
  ``test_four_intervals``, ``test_skipped_tiles``,
  ``test_stop_reset_mid_readout`` and ``test_block_moved_held`` were not
  changed.

The figures of the targets are unchanged: the lowest stage enable low
58.33% (large) and 50.00% (small) with no operand toggle over 24,576
cycles, and engine busy 75.00% on each engine (large) and 83.33% (small) at
n = 0 over 24,576 cycles. ``test_mode_change_opposite_halves`` now drops
(8, 0) on both builds, where it dropped (8, 0) and (9, 0). The deliberate
test bugs of findings 18 to 20 were applied with ``dv/findings/apply.py``
and the changed tests run on the small build with ``dv/run_tests.py
--rtl-root``, each on its own. Each still fails, with the results of
section 3.2.

The coverage data of the changed suites was compared, point by point, with
that of the run before the cuts on the small build (``subarray_small``,
``subarray_small_cover``, ``subarray_small_hold_a`` and ``_b`` and
``top_flow_small``), before the last two changes of this section (the start
of ``test_target3_parallel_hand`` moved to t = 402, and five frames in
``readout_held``), whose own effect on the coverage was not compared. No
cover point lost its hit in that comparison. One branch of
``hx_fifo`` in hx_readout's data buffer is no longer hit in
``subarray_small_hold_b`` and is hit in ``subarray_small``,
``subarray_small_cover`` and ``subarray_small_hold_a`` and ``_c``. The
large build's suites were not compared point by point. The merged coverage
of both builds after all cuts is that of section 11.

8.9 Runner and stage order for the two-core CI time
---------------------------------------------------

The two-core ``.ci/run`` of release 1.2 took 85.8 minutes (README, CI time),
and release 1.3 adds top-level suites, mutant rows and logic per simulated
cycle. The work of this section looked for at least 15 minutes of that time
without removing any test, check, proof, mutant row or cover point. It
found the three changes in the following table, which save an estimated 7
to 8 minutes of the two-core run together. This is short of 15 minutes, so
by that estimate alone the release 1.3 run was not safe within its
90-minute limit. The two-core run of release 1.3, made afterwards, took
50.4 minutes (end of this section).

=========================================  ==============================================  ============================
Change                                     Effect                                          Saving
=========================================  ==============================================  ============================
Only the ports of ``hx_xeng`` public       Verilator may optimize the top module's own     12% to 13% of the CPU time
(``dv/run_tests.py``)                      signals, which no test reads. The simulated     of the top-level suites,
                                           cycles of every suite run are unchanged.        about 6 to 7 minutes of a
                                                                                           two-core run (estimate)
Assertion-control rewrite by line          The runner matches only the lines of the        80 s to 100 s of CPU time
(``dv/run_tests.py``)                      Verilator output that hold ``assertCtlGet``.    per run, 40 s to 50 s of a
                                           The files it writes are byte for byte the       two-core run (estimate from
                                           same as before.                                 the step times)
Mutants beside the end of the side stage   ``make coverage`` and ``make mutants`` start    Under 146 s, likely under a
(``Makefile``)                             when the tests end, beside what is left of      minute (not timed)
                                           ``make elab`` and ``make formal``, in place
                                           of after them.
=========================================  ==============================================  ============================

The figures of this section were measured on the shared 8-core machine at a
load average of 4 to 28, and each is one run. The include files of this
branch already describe release 1.3 (output format version 3, ID 1.3),
while its RTL and testbench are those of release 1.2, so the output and
top-level tests fail on the version field. Every timed run was therefore
made on an export of c3fa44a, the last release 1.2 commit, whose ``dv/`` is that of
this branch, with the changed scripts copied in. This machine ran the same
work faster than the CI runs did. The ``cost_s`` keys, taken from the
eight-core run of ef1a774, are about 1.4 times the CPU times measured here
(``top_large_one_frame_stop`` 11 s against 8 s), and the mutant stage of the
release 1.2 two-core run held its two cores for 2.5 times the CPU time of
the same rows here (below), which was not explained.

The runner used to make every signal of the suite's toplevel public to
VPI. For ``hx_xeng`` it now makes its ports public only (Build and Test,
section 4.2), because the top-level tests and ``dv/tb`` reach the design
through the ports and through checkers and monitors, which keep their own
rule. A test module that reads another signal of ``hx_xeng`` would fail at
that read, not pass silently. The 15 small-build top-level suites and six
large-build suites were run with ``dv/run_tests.py --coverage`` (the runner
of ``make test``) under both rules, side by side under the same load, and
all 101 tests passed under both. The small-build suites run every top-level
test function but ``test_four_intervals`` and ``test_four_n0_full_rate``,
which two of the six large-build suites run. The simulated time of every
suite was the same under both rules. Their CPU times are given in the
following table.

=====================================  ========  ==========  =========
Suites                                 Tests     Before (s)  After (s)
=====================================  ========  ==========  =========
15 small-build top-level suites        95        786         689
``top_large_random_g1_n0``,            4         46          40
``top_large_one_frame_stop``,
``sk_large_noise_4bit`` and
``top_flow_large_a``
``subarray_large_four_intervals``      2         31          27
and ``_four_n0_full_rate``
=====================================  ========  ==========  =========

An earlier run of the four large-build suites, one rule after the other on
a less loaded machine and with the ports given as name patterns, took 34 s
against 44 s. At 12% of the 6,334 s of ``cost_s`` that the top-level suites
hold, the change saves about 760 s of CPU time per run. The coverage data of
every suite run was compared point by point under both rules. The counts
of lines and branches in combinational logic differ, by how often Verilator
evaluates them, and the merged hits of the 15 small-build suites are the
same 1,771 points. In a large-build suite up to 15 branch and line points
of combinational logic went unhit. Merged over the six large-build suites,
four branch points went unhit (``hx_dump.v`` line 580, ``hx_ingest_config.v``
line 281, ``hx_ingest_window.v`` line 472 and ``hx_readout.v`` line 668) and
two were newly hit (``hx_readout.v`` line 668 and ``hx_tpg.v`` line 164).
The four are hit in the small-build suites under the new rule. No cover
point lost its hit in any suite. The other 63 large-build suites were not
run under the new rule, and ``make coverage`` was not run on it, so the
large build's merged line and branch figures and its exclusion in
``hx_csr.v`` (a point that must stay unhit) were not checked.

The runner rewrites the ``assertCtlGet`` calls of every model (Build and
Test, section 4.2). The pattern begins with the receiver of the call, a run
of identifier characters, and Python's matcher tried it from every character
of every identifier in the 65 MB of C++ of the large model. It is now
applied only to the lines that hold a call. Both forms were run on one core
on the same Verilator output, restored to the text that Verilator writes.
Their CPU times are given in the following table, where two figures are two
runs. The files written by both forms were identical, and identical to
those of the model that the old runner had built.

=====================================  ============  =============
Model                                  Before (s)    After (s)
=====================================  ============  =============
``hx_xeng`` large, coverage            6.7 and 7.0   0.25
``hx_xeng`` small, coverage            4.5           0.22
``hx_compute_harness`` small           2.9 and 5.1   0.16 and 0.18
``hx_output_harness`` small            1.2 and 1.3   0.15 and 0.18
``hx_input_harness`` small             0.8 and 0.9   0.15 and 0.16
``hx_ftbuf`` small                     0.60          0.20
``hx_lta`` small                       0.43          0.16
``hx_ingest_sk``                       0.41          0.23
``hx_tile`` (``DIM`` 4)                0.32          0.15
``hx_csr`` small                       0.21          0.11
=====================================  ============  =============

The step runs once for each model of ``make test`` and once for each of the
61 rows of ``make mutants``, which build the unit models above. Summed over
those builds, the saving is the one given in the first table.

In the release 1.2 run ``make formal`` ended 146 s after the test stage
(4,238 s against 4,092 s), and for part of that time one proof task ran on
one core while coverage and the mutants waited. They now start when the
tests end, and the side stage returns to normal priority at the same moment,
so a mutant row can take a core that a lone proof task leaves idle. The
output of elab and formal is printed after the mutants, and ``make ci``
still fails when either fails. The longest mutant test took 23 s of its
600 s limit (m26), so sharing the cores for the length of that tail does not
put a limit at risk. The order was checked with stand-in targets: the side
stage started at nice 19, was at 0 after the test stage, and its status was
read after the mutants. No ``make ci`` was timed.

The mutant stage was run as CI runs it before and after the
assertion-control change. The ten unit suites that the rows name were run
with ``dv/run_tests.py --coverage --json build/test/results.json`` under
``taskset -c 0,1`` on a clean export, and then ``dv/mutants/run.py`` with its defaults, which took
all 27 baseline passes from that report. The results are given in the
following table.

==================================  ========  ========  ===========  ===========  ============================
Runner                              Wall (s)  CPU (s)   Row builds   Row tests    Rows
                                                        (CPU s)      (CPU s)
==================================  ========  ========  ===========  ===========  ============================
Before (c3fa44a)                         382       710          470          163  57 killed, 4 survived and
                                                                                  accepted
After (assertion-control change)         428       732          463          184  The same, with the same
                                                                                  messages
==================================  ========  ========  ===========  ===========  ============================

The run after the change had another job on a third core and more load from
other work, so its CPU time rose by more than the change can save, and the
whole-stage figures do not show the change. Both runs got 524 ccache hits of
739 compiles. A row's model differs from the unchanged one in 1 to 3 C++
files of 0.4 to 4.5 MB, because Verilator places the changed logic in
several evaluation functions.

The changes in the following table were measured and not kept.

===========================================  ========================================================  ================================
Change                                       Measurement                                               Reason
===========================================  ========================================================  ================================
``-Os`` for the per-cycle code of the        Build 412 s of CPU time against 442 s at ``-O2``,         Within the scatter of the load
large ``hx_xeng`` model                      ``top_large_random_g1_n0`` 15 s against 14 s and 15 s
No ccache in ``make test``, where no two     Small ``hx_xeng`` model built cold in 143 s against       3%, and a rerun after a small
models are alike                             147 s through ccache                                      change would lose the cache
Smaller C++ files and functions for the      ``--output-split 4000 --output-split-cfuncs 4000``:       The rows rebuild as much, and
mutant copies                                6 rows of ``hx_output_small`` built in 6 s to 8 s         the first build costs more
                                             either way, the unchanged model in 45 s against 32 s,
                                             149 s against 126 s in all
``smtbmc yices`` for the one-engine task     ``abc bmc3`` reaches depth 18 in 70 s, and yices had      Slower
of ``hx_lta_hazard``                         reached step 14 after 101 s when it was stopped
===========================================  ========================================================  ================================

The following were considered and not run. Merging the single-test
large-build suites into their shares would save only the start of each
process. ``top_large_model_selfcheck`` took 3 s of CPU time in all, so the
52 such suites hold less than 160 s, and each test would find the state of
the test before it in place of random initial state. Dropping ``scc`` from
``syn/elab.tcl``, where ``check`` also reports loops, would save about a
fifth of ``make elab`` (8 s of 38 s on the large build here), but the two
find loops in different ways, so it would not be the same check. No further
cycle cut was found that keeps each test's case, for the reasons given in
sections 8.4 to 8.8. The weight walk spends about 698,000 of its 767,557
cycles on the readout of the 129 groups of both halves, which the design
sends in full.

One ``perf`` sample of ``top_large_random_g1_n0`` (36,778 cycles, 14 s of
CPU time, about 3,100 cycles per second) put 77% of the simulator process in
the Verilator model and 23% in Python, and no function of the model took
more than 1.2% of the samples. Verilator itself took 21 s of the large
model's build, which took 442 s of CPU time cold. The missing time would
therefore have to come mostly from simulated cycles of the top-level suites or
from the per-cycle cost of the testbench in ``dv/tb``. The model time
above was taken before the change to the public signals.

The two-core ``.ci/run`` of release 1.3 was then made on a clean clone of
640e52f with an empty ``HOME``, under ``taskset -c 0,1`` while the other six
cores were idle, and passed in 50.4 minutes (README, CI time). The test
stage took 41.0 minutes against 68.2 for release 1.2, its 128 suites 3,482 s
and its 29 model builds 1,281 s of CPU time against 6,690 s and 1,499 s,
``make formal`` ended about a minute after the tests, and the 84 mutant rows
took 8.9 minutes against 14.7 for 61 rows. The run saved far more than the
7 to 8 minutes estimated above. The suites' CPU times in this run are within
a few percent of those of the eight-core run of 0c4d127 (for example
``hx_compute_large`` 287 s against 278 s, ``top_small`` 214 s against
210 s). How much of the difference from release 1.2 comes from the changes
of this section and how much from the machine was not separated, because
release 1.2 was not rerun on this machine.

8.10 Mutant rows of release 1.4
-------------------------------

Rows m91 to m110 were drawn on the lines changed or new since 76e9a5d, and
their tests were named and committed before any of them was run. Each names
a unit suite, because a top-level model takes several minutes to build.
They were run with the other 37 rows of hx_ftbuf, hx_tsched, hx_ingest and
hx_csr, whose RTL changed in this release, by ``dv/mutants/run.py --units
hx_beam hx_ftbuf hx_tsched hx_ingest hx_csr -j 2 --make-jobs 1``. The 37
older rows were all killed again, apart from m15, which survived as an
equivalent row. The results of the new rows are given in the following
table.

=====  ==========  ==========================================  ====================================
Row    Unit        Test                                        Result
=====  ==========  ==========================================  ====================================
m91    hx_beam     ``hx_beam_small::test_random_4bit``         killed, beat compare
m92    hx_beam     ``hx_beam_small::test_random_4bit``         killed, beat compare
m93    hx_beam     ``hx_beam_pack_small::test_requant_edges``  killed, beat compare
m94    hx_beam     ``hx_beam_small::test_random_4bit``         killed, beat compare
m95    hx_beam     ``hx_beam_small::test_random_4bit``         survived, equivalent (eqy)
m96    hx_beam     ``hx_beam_small::test_high_beams``          killed, beat count
m97    hx_beam     ``hx_beam_small::test_random_4bit``         killed, beat compare
m98    hx_beam     ``hx_beam_pack_small::test_requant_edges``  killed, beat compare
m99    hx_ftbuf    ``ftbuf_small::test_owed_beam_first``       killed, bound assertion
m100   hx_ftbuf    ``ftbuf_small::test_grant_rule``            killed, bound assertion
m101   hx_ftbuf    ``ftbuf_small::test_beam_data_4bit``        killed, bound assertion
m102   hx_ftbuf    ``ftbuf_small::test_beam_data_4bit``        survived; line removed, row left
m103   hx_tsched   ``hx_compute_small::test_slot_reuse``       killed, bound assertion
m104   hx_tsched   ``hx_compute_small::test_room_withheld``    killed, bound assertion
m105   hx_tsched   ``hx_compute_small::test_single_frame``     killed, bound assertion
m106   hx_ingest   ``ingest_small::test_bank_frames``          killed, ``bank_frames`` compare
m107   hx_csr      ``hx_csr_small::window_forwarding``         killed, window access compare
m108   hx_csr      ``hx_csr_small::sub_registers``             killed, register read compare
m109   hx_csr      ``hx_csr_small::beam_registers``            survived, waived
m110   hx_csr      ``hx_csr_small::window_refused_by_frames``  killed, ``BEAM_STATUS`` compare
=====  ==========  ==========================================  ====================================

The assertions of the six rows killed by a bound assertion are named in
Build and Test, section 6.1. Whether the tests' own checks would also fail
without the checkers was not run.

No row needed a new or stronger test, because each of the three survivors
changes logic that cannot reach an output. Row m95 widens the select of
``frame_t`` in the Walsh phase of hx_beam_reader, and the extra bits fall
outside the 16-bit phase register. It was proved equivalent with eqy. Rows
m102 and m109 change the drivers of ``slot_beam_read`` of hx_ftbuf and of
the lint sink ``unused_bits`` of hx_csr, which nothing reads. The wire of
m102 was then removed from hx_ftbuf, so that row left the table, and the eqy
proofs of m109 were stopped unfinished, so that row is waived. The proofs and the waiver are described in Build and Test,
section 6.

Over the whole table of 101 rows, 94 are active and were killed when last
run, 5 are equivalent (m15, m18, m46, m80 and m95) and 2 are waived (m07 and
m109). The run above took 22.5 minutes of wall time
and 2,418 s of CPU time, its 30 baseline tests included, because no ``make
test`` report was present. It was not timed in ``.ci/run``.

9 Formal Proofs
===============

``make formal`` runs every ``dv/formal/*.sby`` (Build and Test, section 7).
Each proof reads the RTL with ``read_slang`` and the same bound checker that
the simulations use, whose ``FORMAL`` branch holds the properties as
immediate assertions. Every property of a proof is also a concurrent
assertion that runs in Verilator in the unit tests. The record rules proof of
hx_dump is the exception, because its harness holds the properties itself
(section 9.1). The proofs are listed below.

====================  ===================  ======================  ================================  =========
Job                   Unit                 Method                  Properties                        Time
====================  ===================  ======================  ================================  =========
``hx_ftbuf_own``      hx_ftbuf, one-bit    k-induction, depth 3    Slot and pair ownership           10 s
                      words                                        (hx_ingest datasheet)
``hx_lta_pack``       hx_lta_pack, large   k-induction, depth 4    Covered cells and open bursts     below 1 s
                      build sizes                                  find ready high (hx_lta
                                                                   datasheet, 9.4)
``hx_lta_hazard``     hx_lta_issue,        Bounded, depth 17 and   Hazard order, write order, frame  149 s
                      reduced sizes        18                      completion (hx_lta datasheet,
                                                                   9.4)
``hx_dump_records``   hx_dump, large       k-induction, depth 3,   Record rules (Interface           16 s,
                      build sizes, covers  covers to step 41       Specification, 6.1)               covers
                      at a reduced size                                                              63 s
====================  ===================  ======================  ================================  =========

The times are wall-clock times of one ``make formal`` run of this revision on
a machine shared with simulations (load average about 12 on 8 cores), 227 s
in all. Two cores are enough, because at most two tasks run at once. These
are the two tasks of the hazard proof (72 s and 149 s) and the proof and cover
tasks of the record rules (16 s and 63 s, or 17 s and 75 s of CPU time). The
hazard proof of ``hx_lta_issue`` is the only bounded one. Two unbounded attempts on it did not
close (hx_lta datasheet, 9.4).

Each proof can be shown to fail. ``dv/formal/bugs.py`` applies the deliberate
test bugs of ``dv/formal/formal_bugs.tsv`` to copies of the RTL under
``build/formal-bugs`` and runs the proof on each copy. It is not part of CI.
The bugs of the hx_ftbuf and hazard proofs were run by hand and are listed in
the hx_ingest and hx_lta datasheets.

9.1 Record Rules of hx_dump
---------------------------

``hx_dump_records`` proves the record rules of Interface Specification
section 6.1 on hx_dump alone. The harness ``dv/formal/hx_dump_formal.sv``
instantiates hx_dump with every input free except for the three assumptions
below, and reads its registers by hierarchical reference. The properties are
listed below.

==========================  ===================================================
Property                    Statement
==========================  ===================================================
Open only when FREE         A record whose open strobe (``record_opens``) is
                            high is FREE. A record that leaves FREE enters
                            ACCUM, and only in the cycle after its open strobe.
Opened with the token       In the cycle after its open, a record holds the
                            block mask of its subarray and the mode of the last
                            token taken at the port.
Records apart               Two records of one half that are not FREE share no
                            block and have the same mode.
==========================  ===================================================

The first and the third property are also concurrent assertions of
``hx_dump_checker`` (``a_open_free``, ``a_open_step``, ``a_apart``,
``a_one_mode``), which is bound to hx_dump in every simulation.

The proof is k-induction at depth 3 with Bitwuzla, on the large build's
sizes, with ``hx_defs.vh`` read unchanged and ``NUM_ANT`` at 64. The job runs
``memory_map`` after ``prep``, so that the record, queue and index arrays of
hx_dump become flops. Left as SMT arrays, the induction step was still open
after 5 minutes at the reduced size. The count RAM and the saturation flags
drive only outputs that the properties do not read, so Yosys removes them.

The induction needs the invariants below. Each is an assertion of the harness
and is proved with the rules.

=================  ============================================================
Group              Invariant
=================  ============================================================
Control            The control state code is at most 13 (``FSM_INFO_WRITE``).
                   Outside IDLE and the four information states the token
                   register is full, and from EVALUATE to SEND it holds no
                   stop marker.
Token              A full token register holds the block masks and mode of the
                   last token taken at the port, and they are disjoint unless
                   it holds a stop marker.
Held token         While a token is held, the token register is full and holds
                   no stop marker, and the control is in IDLE, EVALUATE,
                   DECIDE or an information state.
Current records    A record is ACCUM exactly when it is its subarray's current
                   record (``current_reg``, ``current_half_reg``). In EVALUATE
                   and DECIDE, and while a token is held, no subarray that is
                   to open has a current record.
Decision           In DECIDE with ``go_reg`` set, every record that is to open
                   is FREE, and every other record of its half that is not
                   FREE has the token's mode and shares no block with the
                   token's mask of that subarray.
Close-order queue  The queue holds at most 8 entries, which are exactly the
                   CLOSING and READOUT records, each once. Its tail is its head
                   plus its count. Its taken count equals the number of
                   records that the readout has taken and not yet done, and
                   the taken entries are READOUT. An offered record is the
                   entry after the taken ones and is READOUT.
=================  ============================================================

The count RAM sweep needs no invariant, because it only keeps the control in
IDLE while it runs.

The assumptions are listed below with their reasons. Every other input is
free, including ``frame_done``, the error and saturation inputs, the frame and
update handshakes, ``wgt_update_busy``, ``wgt_sweep_busy``, information
requests and every token field. A valid and its payload are not held stable
either, so the proof does not rest on the handshake rule of section 2.

=====================================  ========================================
Assumption                             Reason
=====================================  ========================================
The first cycle is a reset cycle.      Every run starts from reset. Reset may
                                       come again at any later cycle.
The block masks of a valid token that  The masks of the four subarrays are
is not a stop marker share no block.   disjoint (Interface Specification,
                                       section 1). hx_csr refuses a START or
                                       COMMIT that breaks rule 1 of section
                                       5.3, and each token carries the masks
                                       of its frame's configuration (6.1).
                                       ``hx_ingest_checker`` asserts this in
                                       simulation (``a_masks_disjoint``).
``record_done`` is high only while     ``record_done`` frees the oldest taken
the readout holds a taken record that  record not yet freed (section 8.7).
is not yet done. The harness counts    ``hx_dump_checker`` asserts this in
these records from ``record_valid``,   simulation.
``record_ready`` and ``record_done``.
=====================================  ========================================

The covers run at a reduced size, because at the shipped size the count RAM
sweep alone takes 256 cycles after reset. The job file redefines, for these
tasks only, 8 groups (a sweep of 8 cycles), 4-bit block masks (the small
build's four blocks), 8-bit frame times and 32 antennas. hx_dump is not
changed. These tasks use Yices, which found the covers faster than Bitwuzla,
while Yices left the induction at the shipped size open after 10 minutes. The
covers are listed below with the step of the shortest trace, from one run that
checked every step. In ``make formal`` the cover task checks only from step 41
on, to depth 45, because every cover can also be reached later. Checked from
step 38 on, the task took 107 s of CPU time against 71 s from step 41 on.

======================  =======================================================  ====
Cover                   State reached                                            Step
======================  =======================================================  ====
``c_half0_busy``        Two records of half 0 are not FREE                       15
``c_all_current``       All four subarrays have a current record                 15
``c_open_beside_busy``  A record opens while another record of its half is not   26
                        FREE
``c_half1_busy``        Two records of half 1 are not FREE                       27
``c_two_taken``         The readout holds two taken records                      30
``c_reopen``            A record that has been CLOSING opens again               31
``c_held``              ``token_held`` pulses                                    39
``c_held_opens``        A held token opens its records                           41
======================  =======================================================  ====

Two further tasks are not run by ``make formal``. ``reduced`` is the same
proof at the reduced size, which passed in 14 s. ``bounded`` checks the rules
alone, without the invariants, from reset to depth 35 at the reduced size, so
that a deliberate bug shows as a broken rule with a trace. On the unchanged
hx_dump it passed in 91 s. ``bugs.py`` runs every task of the job, for every
row of the table or for the rows named on its command line. Its two rows for
hx_dump are listed below. They are deliberate test bugs, applied to a copy of
``rtl/hx_dump.v``.

==========================  ==============================  ==========================================
Bug                         Change                          Result
==========================  ==============================  ==========================================
``dump_open_without_free``  A record can open without       Caught. ``bounded`` fails at step 31 on
                            being FREE                      ``a_open_free`` of record 6, and the
                                                            induction of ``shipped`` and ``reduced``
                                                            fails (UNKNOWN)
``dump_mode_not_compared``  The mode of the other records   Caught. ``bounded`` fails at step 27 on
                            of the half is not compared     the mode check of two records of one
                                                            half, and the induction of ``shipped``
                                                            and ``reduced`` fails (UNKNOWN)
==========================  ==============================  ==========================================

The cover task passes with either bug. The table shows one run of
``bugs.py dump_open_without_free dump_mode_not_compared``, which took 4.4
minutes.

The proof does not cover the order of the readout, the conditions from
CLOSING to READOUT, frame counts and first marks, saturation and error flags,
stop completion, or whether every held token is released in the end. The
assumptions are checked in simulation only, and the covers only at the reduced
size. A rename of one of the hx_dump registers that the harness reads stops
the job at elaboration, which fails ``make formal``.

10 Protocol Models
==================

``make model`` runs the Murphi models of ``dv/protocol`` with rumur (Build
and Test, section 7). They are not part of CI. The models and their results
are listed below, with the figures of one run of ``make model`` of this
revision on 2 threads, which took 7.0 minutes.

======================  ==================================================  ===========  =======
Model                   Scope                                               States       Time
======================  ==================================================  ===========  =======
``hx_lta_msg``          RMW, hazard and region handover messages            394          0 s
``hx_lta_pipe``         hx_lta pipeline, cycle by cycle                     643,288      233 s
``hx_drain_reserve``    Drain reservation from the head of hx_tsched to     1,658,924    153 s
                        the issue queue of hx_lta, cycle by cycle
======================  ==================================================  ===========  =======

Every model reported no error, no deadlock and its liveness property. Their
sizes, checks, omissions and deliberate test bugs are given in the hx_lta
datasheet, section 6. ``make -f dv/protocol/model.mk model-bugs`` runs those
bugs on copies of the models.

11 Coverage
===========

``make test`` builds every model with Verilator's line and user coverage and
keeps the data of each suite (Build and Test, section 4.4). ``make coverage``
runs ``dv/coverage.py``, which merges that data per build with
``verilator_coverage --write`` into ``build/coverage/<build>.dat``, writes
the annotated sources (``verilator_coverage --annotate``) into
``build/coverage/<build>_annotated/``, lists every hole in
``build/coverage/<build>_holes.txt`` and prints the report, which is also
kept in ``build/coverage/report.txt``. Only the points of ``rtl/*.v`` count
toward the line and branch figures. The checkers, harnesses and macro models
carry no line points, because ``dv/coverage.vlt`` turns line coverage off for
them. Verilator gives the points of a function in an included file under the
include's name, so the tile order functions of ``rtl/hx_tile_order.vh`` and
the macro choice of ``rtl/hx_ram_tiling.vh`` do not count either.

11.1 Builds
-----------

The data of a suite joins the small build when its defines hold
``HX_BUILD_SMALL``, and the large build when they hold ``HX_BUILD_LARGE`` or
the suite's name ends in ``_large`` (``hx_lta_large``, whose RTL defaults to
the large build). The other suites, those of the common cells and of
``hx_tile``, join both. So each build's figures merge its top-level suites
with the unit suites of its sizes. Code that no model of a build elaborates
(a generate branch not taken, or a wrapper branch selected by a define that
no suite sets) has no points and does not enter that build's figures.

11.2 Lines and Branches
-----------------------

Verilator gives every point a type, a comment, the line and column where it
sits, and the source lines of the statements it counts. The points are read
as given in the following table.

==========  ==============================  ==================================================
Type        Comment                         Counts as
==========  ==============================  ==================================================
``line``    ``block``                       Lines of an always block, function or task body
                                            outside its branches. Not a branch.
``line``    ``if``, ``elsif``, ``else``     Lines and one branch arm of an ``if`` that has an
                                            ``else`` (``elsif`` marks the first arm of an
                                            ``if`` whose ``else`` is another ``if``)
``line``    ``case``                        Lines and one branch arm per case item, a written
                                            ``default`` included
``branch``  ``if``, ``else``                Arms of an ``if`` without ``else``. The ``if`` arm
                                            has lines and the implicit ``else`` arm has none.
``branch``  ``cond_then``, ``cond_else``    The two arms of a ``?:``, on the line of the
                                            operator
``user``    the property's label            Cover point (section 4), never a line or branch
==========  ==============================  ==================================================

A source line counts once per build, however many points and instances name
it, and it is hit when any point that names it has a non-zero count. A
branch arm is one per point position (file, line, column and comment), its
counts summed over every instance of the module and every suite, and it is
hit when the sum is non-zero. So a line with several arms, such as
``if (a) x <= 1; else x <= 0;``, is one line and two branches. A continuous
assignment without ``?:`` has no point and is not counted. A point of
another type or comment in ``rtl/`` fails ``make coverage``.

11.3 Pass Criteria
------------------

``make coverage`` fails on any of the following:

* a suite of ``make test`` without data, with data from a run of part of its
  tests, or with data from other RTL, checkers or test sources than the
  worktree holds (each suite's data is stamped with a hash of them);
* a line of a data file that cannot be parsed, or a point that has no line
  or branch meaning;
* line or branch coverage of either build below 90%;
* a ``cover property`` of ``dv/checkers`` with no hit in either build;
* an exclusion that names a hit line or arm, or nothing with a point in its
  build.

11.4 Exclusions
---------------

Every exclusion is a line of ``dv/coverage_exclusions.txt`` with the build,
the file, the scope (a line, a whole function, or one branch arm), the text
of the line and the reason. The exclusions of this release are given in the
following table. Code that no test can reach in either build is removed
from the RTL, never excluded, and a hole that a test can reach gets a test.

===========================  ======  ===================================================
Exclusion                    Build   Reason
===========================  ======  ===================================================
``macro_depth``,             both    Constant functions of the macro choice in
``macro_width`` of                   ``hx_ram_sp`` and ``hx_ram_1r1w``, called only in
both RAM wrappers                    localparams. Verilator evaluates them while it
                                     elaborates, so their points never count.
Four tile-table functions    both    Same reason, for ``full_row``, ``full_col``,
of ``hx_tsched_tiles``               ``parallel_row`` and ``parallel_col``
``hx_lta``, slowest-engine   small   The loop starts at engine 1 and the small build
loop body (2 lines)                  has one engine
``hx_lta_issue``, ``else``   small   With one engine the next candidate always wraps
arm of the grant wrap
``hx_csr``, zero read of a   large   Four engines build every ``ENGINE_BUSY``
missing engine (``?:``               register
``else`` arm)
===========================  ======  ===================================================

11.5 Results
------------

The figures below are those of ``make coverage`` in the eight-core
``.ci/run`` of commit 623fa20, the release 1.3 RTL (README, CI time), from
the data of its ``make test`` (653 tests). The line and branch figures of each
unit and of the whole block are given in the following table, after the
exclusions of section 11.4. The lines of ``hx_ingest_sk`` and the other
``hx_ingest_*`` files are counted under ``hx_ingest``.

==============  =======================  =======================  =======================  =======================
Unit            Lines, large             Branches, large          Lines, small             Branches, small
==============  =======================  =======================  =======================  =======================
``hx_csr``      308 of 308 (100.0%)      173 of 173 (100.0%)      308 of 308 (100.0%)      174 of 174 (100.0%)
``hx_dump``     264 of 264 (100.0%)      133 of 133 (100.0%)      264 of 264 (100.0%)      133 of 133 (100.0%)
``hx_ftbuf``    88 of 88 (100.0%)        36 of 36 (100.0%)        88 of 88 (100.0%)        36 of 36 (100.0%)
``hx_ingest``   636 of 636 (100.0%)      256 of 256 (100.0%)      636 of 636 (100.0%)      256 of 256 (100.0%)
``hx_lta``      449 of 449 (100.0%)      200 of 200 (100.0%)      447 of 447 (100.0%)      197 of 197 (100.0%)
``hx_opnet``    220 of 220 (100.0%)      88 of 88 (100.0%)        220 of 220 (100.0%)      88 of 88 (100.0%)
``hx_readout``  299 of 300 (99.7%)       154 of 160 (96.2%)       295 of 300 (98.3%)       150 of 160 (93.8%)
``hx_tile``     142 of 142 (100.0%)      42 of 42 (100.0%)        142 of 142 (100.0%)      42 of 42 (100.0%)
``hx_tpg``      146 of 146 (100.0%)      83 of 83 (100.0%)        146 of 146 (100.0%)      83 of 83 (100.0%)
``hx_tsched``   169 of 169 (100.0%)      66 of 66 (100.0%)        169 of 169 (100.0%)      66 of 66 (100.0%)
``hx_wgt``      131 of 131 (100.0%)      51 of 51 (100.0%)        131 of 131 (100.0%)      51 of 51 (100.0%)
Common cells    155 of 155 (100.0%)      74 of 74 (100.0%)        155 of 155 (100.0%)      74 of 74 (100.0%)
Whole block     3,007 of 3,008 (99.97%)  1,356 of 1,362 (99.6%)   3,001 of 3,006 (99.8%)   1,350 of 1,360 (99.3%)
==============  =======================  =======================  =======================  =======================

``hx_xeng.v`` holds only instances and continuous assignments, so it has no
points. The holes left are in hx_readout, on 1 line and 6 branch arms of
the large build and 5 lines and 10 arms of the small build, and are listed
in ``build/coverage/<build>_holes.txt`` by ``make coverage``. In release
1.0, before the exclusions and a new test, the first run left holes on 65
lines of the large build and 67 of the small build. Each was either
excluded (section 11.4) or reached by a new test. The one reachable hole was
the countdown of ``hx_ingest_config`` (the ``ahead_reg`` decrement of
``rtl/hx_ingest_config.v``), which needs the first token after a commit to
wait in the token queue behind older tokens. ``test_commit_tokens_ahead`` of
the ingest suites now drives it. No dead code was found.

The hits of each cover point in each build are given in the following
table, from the same run. A point of ``hx_xeng_cover_checker`` is hit only
by the top-level suites, and ``c_hazard_hold`` only by the ``hx_lta`` unit
suites. ``c_lower_equal`` and ``c_upper_equal`` of ``hx_ingest_sk_checker``
are reached only by the ``ingest_sk`` bench, which is built for the small
build only. The cover properties that ``hx_ftbuf_checker`` and
``hx_ingest_checker`` held before this release are not part of the plan, and
are listed and judged in the same way. Every point of
``hx_xeng_cover_checker`` waits for the first reset, so no hit comes from
the random state before it.

=======================================  ============================  =======  =======
Cover property                           Checker                       Large    Small
=======================================  ============================  =======  =======
``c_acquire``                            ``hx_ftbuf_checker``          1,247    1,219
``c_acquire_pair``                       ``hx_ftbuf_checker``          387      382
``c_index_read``                         ``hx_ftbuf_checker``          727      728
``c_index_refused``                      ``hx_ftbuf_checker``          9        9
``c_index_write``                        ``hx_ftbuf_checker``          738      739
``c_refused``                            ``hx_ftbuf_checker``          3,006    3,037
``c_release``                            ``hx_ftbuf_checker``          1,205    1,203
``c_release_pair``                       ``hx_ftbuf_checker``          386      381
``c_epoch_change``                       ``hx_ingest_checker``         61       61
``c_partial_epoch_change``               ``hx_ingest_checker``         19       19
``c_sk_active_keeps_old``                ``hx_ingest_checker``         5        5
``c_sk_active_takes_new``                ``hx_ingest_checker``         4        4
``c_sk_commit_sk_only``                  ``hx_ingest_checker``         5        5
``c_sk_pending_at_close_complete``       ``hx_ingest_checker``         555      549
``c_sk_pending_at_close_stop``           ``hx_ingest_checker``         10       10
``c_sk_pending_at_close_third_frame``    ``hx_ingest_checker``         9        8
``c_sk_pending_at_close_timeout``        ``hx_ingest_checker``         7        7
``c_sk_token_held_for_verdict``          ``hx_ingest_checker``         11,135   10,914
``c_sk_verdict_at_close``                ``hx_ingest_checker``         6        6
``c_sk_verdict_failed``                  ``hx_ingest_checker``         247      157
``c_sk_verdict_in_closed_frame``         ``hx_ingest_checker``         18       18
``c_sk_verdict_in_open_frame``           ``hx_ingest_checker``         34,581   17,264
``c_sk_verdict_in_token_queue``          ``hx_ingest_checker``         556      549
``c_timed_accepted``                     ``hx_ingest_checker``         11       11
``c_timed_pending_no_frame``             ``hx_ingest_checker``         2        2
``c_timed_refused_late``                 ``hx_ingest_checker``         9        9
``c_timed_refused_multiple``             ``hx_ingest_checker``         5        5
``c_window_full``                        ``hx_ingest_checker``         368,755  314,989
``c_back_to_back``                       ``hx_ingest_sk_checker``      25,440   13,234
``c_lower_equal``                        ``hx_ingest_sk_checker``      0        56
``c_pair_high``                          ``hx_ingest_sk_checker``      14,017   5,663
``c_pair_low``                           ``hx_ingest_sk_checker``      249,273  127,795
``c_pair_zero``                          ``hx_ingest_sk_checker``      5        406
``c_upper_equal``                        ``hx_ingest_sk_checker``      0        56
``c_verdict_fail``                       ``hx_ingest_sk_checker``      247      379
``c_wide_packet``                        ``hx_ingest_sk_checker``      2,400    1,403
``c_hazard_hold``                        ``hx_lta_issue_checker``      23,863   22,549
``c_blanked``                            ``hx_opnet_walsh_checker``    97,857   109,227
``c_negated_minus_128``                  ``hx_opnet_walsh_checker``    17,077   18,593
``c_negated_minus_8``                    ``hx_opnet_walsh_checker``    196,386  204,777
``c_step_0``                             ``hx_opnet_walsh_checker``    47,104   55,296
``c_step_1``                             ``hx_opnet_walsh_checker``    76,770   82,390
``c_step_3``                             ``hx_opnet_walsh_checker``    160,768  177,152
``c_step_8``                             ``hx_opnet_walsh_checker``    118,784  135,168
``c_unblanked``                          ``hx_opnet_walsh_checker``    327,073  362,283
``c_weight_scaled``                      ``hx_readout_checker``        2,264    728
``c_weight_stalled``                     ``hx_readout_checker``        3,714    840
``c_close_complete``                     ``hx_xeng_cover_checker``     439      433
``c_close_forced_by_third_frame``        ``hx_xeng_cover_checker``     34       32
``c_close_stop``                         ``hx_xeng_cover_checker``     11       12
``c_close_timeout_missing_antenna``      ``hx_xeng_cover_checker``     12       12
``c_commit_refused_rule_1``              ``hx_xeng_cover_checker``     1        1
``c_commit_refused_rule_10``             ``hx_xeng_cover_checker``     2        2
``c_commit_refused_rule_11``             ``hx_xeng_cover_checker``     5        5
``c_commit_refused_rule_2``              ``hx_xeng_cover_checker``     2        2
``c_commit_refused_rule_3``              ``hx_xeng_cover_checker``     0        1
``c_commit_refused_rule_4``              ``hx_xeng_cover_checker``     1        1
``c_commit_refused_rule_5``              ``hx_xeng_cover_checker``     1        1
``c_commit_refused_rule_6``              ``hx_xeng_cover_checker``     1        1
``c_commit_refused_rule_7``              ``hx_xeng_cover_checker``     3        3
``c_commit_refused_rule_8``              ``hx_xeng_cover_checker``     2        2
``c_commit_refused_rule_9``              ``hx_xeng_cover_checker``     1        1
``c_commit_refused_while_pending``       ``hx_xeng_cover_checker``     2        2
``c_diagonal_tile``                      ``hx_xeng_cover_checker``     188,821  114,778
``c_event_bad_antenna``                  ``hx_xeng_cover_checker``     25       25
``c_event_bad_group``                    ``hx_xeng_cover_checker``     103      55
``c_event_bad_keep``                     ``hx_xeng_cover_checker``     5        5
``c_event_bad_length``                   ``hx_xeng_cover_checker``     4        4
``c_event_bad_magic``                    ``hx_xeng_cover_checker``     4        4
``c_event_bad_version``                  ``hx_xeng_cover_checker``     4        4
``c_event_bad_width``                    ``hx_xeng_cover_checker``     260      141
``c_event_commit_refused``               ``hx_xeng_cover_checker``     24       25
``c_event_dropped_pkt``                  ``hx_xeng_cover_checker``     768      320
``c_event_duplicate``                    ``hx_xeng_cover_checker``     4        4
``c_event_ext_discarded``                ``hx_xeng_cover_checker``     6        6
``c_event_frame_accepted``               ``hx_xeng_cover_checker``     487      482
``c_event_frame_dropped``                ``hx_xeng_cover_checker``     12       10
``c_event_frame_incomplete``             ``hx_xeng_cover_checker``     48       49
``c_event_frame_timeout``                ``hx_xeng_cover_checker``     12       12
``c_event_integration_sent``             ``hx_xeng_cover_checker``     355      331
``c_event_late``                         ``hx_xeng_cover_checker``     4        4
``c_event_mem_read_error``               ``hx_xeng_cover_checker``     3        3
``c_event_mem_rmw_error``                ``hx_xeng_cover_checker``     23       10
``c_event_mem_write_error``              ``hx_xeng_cover_checker``     579      163
``c_event_overlong``                     ``hx_xeng_cover_checker``     1        1
``c_event_pkt_accepted``                 ``hx_xeng_cover_checker``     27,187   13,808
``c_event_saturation``                   ``hx_xeng_cover_checker``     7        7
``c_event_sk_flagged``                   ``hx_xeng_cover_checker``     208      120
``c_event_stopped_pkt``                  ``hx_xeng_cover_checker``     9        12
``c_event_token_held``                   ``hx_xeng_cover_checker``     55       53
``c_event_truncated``                    ``hx_xeng_cover_checker``     6        6
``c_event_unanchored``                   ``hx_xeng_cover_checker``     4        4
``c_frame_in_two_slots``                 ``hx_xeng_cover_checker``     26       26
``c_group_saturated``                    ``hx_xeng_cover_checker``     6        6
``c_group_without_frames``               ``hx_xeng_cover_checker``     488      488
``c_groups_1``                           ``hx_xeng_cover_checker``     301      277
``c_groups_2``                           ``hx_xeng_cover_checker``     50       50
``c_groups_3``                           ``hx_xeng_cover_checker``     4        4
``c_index_wrap``                         ``hx_xeng_cover_checker``     44       38
``c_integration_full``                   ``hx_xeng_cover_checker``     380      507
``c_integration_partial``                ``hx_xeng_cover_checker``     347      169
``c_interval_0``                         ``hx_xeng_cover_checker``     213      195
``c_interval_1``                         ``hx_xeng_cover_checker``     94       92
``c_interval_2``                         ``hx_xeng_cover_checker``     41       39
``c_interval_change_at_boundary``        ``hx_xeng_cover_checker``     35       35
``c_late_after_timeout``                 ``hx_xeng_cover_checker``     2        2
``c_memory_held_frame_dropped``          ``hx_xeng_cover_checker``     3        3
``c_memory_held_frames_arrive``          ``hx_xeng_cover_checker``     13       17
``c_mode_change_at_boundary``            ``hx_xeng_cover_checker``     10       10
``c_new_subarray_half_0``                ``hx_xeng_cover_checker``     133      132
``c_new_subarray_half_1``                ``hx_xeng_cover_checker``     1        1
``c_real_autocorrelation``               ``hx_xeng_cover_checker``     173,981  103,980
``c_record_accum_to_closing``            ``hx_xeng_cover_checker``     299      293
``c_record_closing_to_readout``          ``hx_xeng_cover_checker``     298      292
``c_record_free_to_accum``               ``hx_xeng_cover_checker``     303      297
``c_record_readout_to_free``             ``hx_xeng_cover_checker``     355      331
``c_region_0``                           ``hx_xeng_cover_checker``     223      211
``c_region_1``                           ``hx_xeng_cover_checker``     134      122
``c_reset_in_packet``                    ``hx_xeng_cover_checker``     2        2
``c_reset_in_readout``                   ``hx_xeng_cover_checker``     2        2
``c_saturation_8bit_long``               ``hx_xeng_cover_checker``     3        3
``c_skip_engine_idle_in_round``          ``hx_xeng_cover_checker``     2,081    0
``c_skip_engine_whole_frame``            ``hx_xeng_cover_checker``     71       0
``c_skip_last_units_of_frame``           ``hx_xeng_cover_checker``     191      85
``c_skip_round_left_out``                ``hx_xeng_cover_checker``     240      444
``c_skip_tiles_between_subarrays``       ``hx_xeng_cover_checker``     80       72
``c_skip_tiles_of_no_subarray``          ``hx_xeng_cover_checker``     94       94
``c_start_refused_masks``                ``hx_xeng_cover_checker``     1        1
``c_start_refused_walsh_step``           ``hx_xeng_cover_checker``     2        2
``c_timed_commit_accepted``              ``hx_xeng_cover_checker``     4        4
``c_token_held_blocks_meet``             ``hx_xeng_cover_checker``     4,868    1,631
``c_token_held_new_subarray``            ``hx_xeng_cover_checker``     2,339    1,166
``c_token_held_other_mode``              ``hx_xeng_cover_checker``     8,904    6,586
``c_token_held_record_not_free``         ``hx_xeng_cover_checker``     199,501  158,387
``c_write_responses_held``               ``hx_xeng_cover_checker``     15       15
=======================================  ============================  =======  =======

``c_reset_in_packet`` was first never hit: ``test_reset_in_traffic`` sent
its frames one per frame period and reset at a fixed cycle, and with paced
frames the packets and the RMW traffic never overlapped, so the reset always
met an idle hx_lta. The test now sends its frames back to back and asserts
reset in a cycle in which a packet is arriving and RMW traffic waits at the
memory port, and hits the point once in each build.

A record step counts cycles, not records. Records closed by one token are
often handed over in one cycle but are freed one at a time, so
``c_record_readout_to_free`` exceeds ``c_record_closing_to_readout``. The
five zeros are the three cases that the build cannot reach (section 4) and
the two threshold-equality points on the large build, whose bench is of the
small build only.
Before the full run, the subarray and commit suites were run alone with
coverage, and there ``c_token_held_new_subarray`` was hit only by
``test_split_held_both_halves`` and ``c_token_held_blocks_meet`` by that
test and by ``test_block_moved_held`` (2,536 and 454 hits in a run of the
latter by itself). A held
token counts once per decision, so the hold points count thousands of cycles
for a few held tokens.

11.6 Cost of the Instrumentation
--------------------------------

The CPU time of a model build and of its suite, without and with coverage,
is given in the following table. Each pair was taken on the same shared
8-core machine within two hours, with ``ccache`` off. The machine was loaded
by other work, and a unit suite varied by up to a third between runs, so
only the ``hx_xeng`` figures show a clear cost.

===========================  =========  ===========  ================================  =======  ===========
Model                        Build (s)  Build (s)    Suite                             Run (s)  Run (s)
                             plain      coverage                                       plain    coverage
===========================  =========  ===========  ================================  =======  ===========
``hx_xeng`` large (``-O2``)  383        680 and 567  ``top_large_target1_throughput``  55       65 and 69
``hx_xeng`` small (``-O2``)  147        334 and 245  ``top_small``                     200      231 and 210
``hx_output_harness`` small  47         53           ``hx_output_small``               27       24
``hx_input_harness`` small   42         46           ``ingest_small``                  13       15
``hx_tpg_harness`` small     16         19           ``tpg_small``                     7        8
``hx_lta`` small             9          10           ``hx_lta_small``                  25       18
``hx_csr`` small             4          4            ``hx_csr_small``                  1        1
``hx_tile`` at ``DIM`` = 4   5          4            ``hx_tile_fast``                  2        2
===========================  =========  ===========  ================================  =======  ===========

The two coverage figures of ``hx_xeng`` come from the two full runs of
``make test`` with coverage, at three and at two suites or builds at once.
The plain ``hx_xeng`` figures come from one run of seven suites at two at
once, in which the small build also compiled the Verilator runtime objects.
The other pairs come from back-to-back runs of six suites with the runtime
objects cached. The large ``hx_compute_harness`` took 369 s and 270 s to
build with coverage and was not built without it for this comparison.

Coverage makes the ``hx_xeng`` builds take 1.5 to 2.3 times their CPU time
and adds 5% to 25% to the run time of the top-level suites. The unit models
change within the spread of the measurement. ``make coverage`` itself takes
about 3 s. The second full run (``-j 2 --make-jobs 2``, all 63 suites) took
42 minutes of wall-clock time on the loaded machine, with 24.8 minutes of
CPU time in the 26 builds and 61.7 in the suites.
