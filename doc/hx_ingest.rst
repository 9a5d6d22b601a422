.. ============================================================================
.. hx_ingest.rst : input path and frame buffer datasheet
.. ============================================================================

=================================
Input Path (hx_ingest, hx_ftbuf)
=================================

1 Design
========

``hx_ingest`` takes one 512-bit beat per cycle from ``s_axis``, checks each
packet header, finds or opens the packet's frame and writes the payload into
that frame's slot of ``hx_ftbuf`` as it arrives. When a frame closes, a token
with its key, slot, antenna mask and configuration enters a token queue towards
hx_dump. ``hx_ftbuf`` holds six slots of one 4-bit frame each, tracks the owner
of every slot and serves the compute port.

``s_axis_tready`` is the inverse of reset, so the port never stalls. Packets
that cannot be used are discarded and counted. The header checks, the window
lookup and the frame decision take two register stages, and the payload beats
move through the same stages, so the beat that follows a header always meets
the decision for that header.

The unit is split into ``hx_ingest`` (input stages, header checks, payload
checks, slot writes, token queue and events) and ``hx_ingest_window`` (frame
window, high-water mark, anchor, candidate set, timers, stop sequence).

2 Pipeline
==========

The stages of the input path are listed below. A header and its payload beats
pass through them in order, one beat per cycle.

=====  ========================  ============================================================
Stage  Register                  Work
=====  ========================  ============================================================
0      ``in_*_reg``              Input beat, header framing (first beat after reset or tlast)
1      ``beat_*_reg``            Header checks in outcome order, 32-bit serial differences of
                                 t against both window entries, the high-water mark and the
                                 anchor, equality with the candidate t
2      ``packet_*_reg``          Frame decision for a header, payload checks for other beats,
                                 window and slot state update
3      ``write_*_reg``           Frame buffer write of two 256-bit words
=====  ========================  ============================================================

A packet that reaches the frame checks has at least two beats, so two frame
decisions are never in consecutive cycles. The lookup of stage 1 therefore
always sees the state left by the previous decision. The only change that can
fall between lookup and decision is a window entry leaving, and the decision
then takes the mark from that entry's own comparison. Background retires wait
in a cycle with a decision, so at most one token enters the queue per cycle.

The per-entry close timer is a 32-bit down counter, and the candidate set keeps
an incremental count of distinct antennas instead of a popcount.

3 Frame Window
==============

The window has two physical entries and a bit that names the older one. A new
frame takes the free entry, or the place of the older entry when that one is
forced out by the third-frame rule, and is ordered by its key.

An entry is open until it is complete, times out, is forced out or is closed by a
stop. A closed entry leaves the window when no older entry remains, which pushes
its token (unless it was opened as dropped), moves the high-water mark to its
key and takes its slot from FILL to READY. A closed entry with no open entry
ahead of it is treated as gone in the decision of its cycle, so a packet for
that key, or for an older one, is ``LATE`` exactly as if the token had already
left.

An entry times out ``CLOSE_TIMEOUT`` + 1 cycles after the decision that opened
it. A packet whose decision falls in the cycle of the timeout is ``LATE``. Only
one entry times out per cycle, so every ``FRAME_TIMEOUT`` is its own pulse.

4 Ingest to Frame Buffer Interface
==================================

The signals between the two units are listed below. All are driven from
registers of ``hx_ingest`` except ``slot_free``, which is decoded from the slot
states of ``hx_ftbuf``.

=======================  ======================  ===================================================
Signal                   Width                   Meaning
=======================  ======================  ===================================================
``fill_start``           1                       A frame opens on a slot, FREE to FILL
``fill_start_slot``      ``HX_SLOT_W``           Lowest FREE slot
``fill_done``            1                       The frame's token enters the queue, FILL to READY
``fill_done_slot``       ``HX_SLOT_W``           Slot of that frame
``wr_valid``             1                       Write one payload beat
``wr_slot``              ``HX_SLOT_W``           Slot of the packet's frame (FILL)
``wr_ant``               ``HX_ANT_W``            Antenna
``wr_ch``                ``HX_CH_W``             Channel, beat b / 8
``wr_pair``              ``HX_CHUNK_W`` - 1      Chunk pair, chunks 2(b mod 8) and 2(b mod 8)+1
``wr_data``              ``HX_AXIS_W``           Beat, low half the even chunk, high half the odd one
``slot_free``            ``HX_NUM_SLOTS``        Slot is FREE
=======================  ======================  ===================================================

A frame decision sees ``slot_free`` of its own cycle, so a release in the same
cycle is seen one cycle later. A payload beat reaches its macro at the fourth
clock edge after the port takes it. A write is issued only while the packet's frame is open, and
only for beats with ``tkeep`` all ones.

5 Frame Buffer
==============

Each slot has its own macros, 16 in the large build and 8 in the small build,
each an ``hx_ram_sp`` of ``HX_FTBUF_DEPTH`` by ``HX_FTBUF_WORD_W``. The word of
antenna a, channel c and chunk u is placed as listed below.

=============  ===================================  ============================
Field          Large build                          Small build
=============  ===================================  ============================
Macro          {a[5], a[1:0], u[0]}                 {a[1:0], u[0]}
Address        {a[4:2], c, u[3:1]}                  {a[4:2], c, u[3:1]}
Macros, total  96                                   48
=============  ===================================  ============================

The two words of an input beat differ in u[0], and the four words of a compute
read differ in a[1:0], so each access touches distinct macros of one slot.
Ingest writes only a FILL slot and compute reads only a COMPUTE slot, so the two
ports never meet in a macro.

The compute port follows the specification. A read is registered in the macro
and once more at the output, so ``rd_data`` and ``rd_data_valid`` follow
``rd_valid`` by ``HX_FTBUF_RD_LATENCY`` cycles. READY slots wait in a queue in
the order of their ``fill_done``, and ``acquire_slot`` must name its head
(``ready_head``, valid while ``ready_valid`` is high).

A request against the wrong owner is dropped and raises ``access_error`` one
cycle later. This covers a write outside FILL, a read outside COMPUTE (no
``rd_data_valid`` follows), ``fill_start`` outside FREE, ``fill_done`` outside
FILL, an acquire that is not the READY head and a release outside COMPUTE.
Slot numbers from ``HX_NUM_SLOTS`` up are refused the same way. ``slot_state``
gives the state of slot s in bits 2s+1:2s.

6 Stop and Reset
================

``run_stop`` makes the unit stop accepting packets at once. Packets whose header
the port takes in the cycle of ``run_stop`` or later are ``STOPPED_PKT``. The open entries close,
their tokens leave in key order, and the stop marker (``m_tok_stop`` high) is
queued behind them once the window is empty and no decision is pending.
``running`` stays high from ``run_start`` until the marker is queued.
``run_start`` invalidates the high-water mark, the anchor and the candidate set.

Reset clears all control state, empties the token queue and returns every slot
to FREE. Slot contents are not cleared. A packet in progress at reset is lost,
and the first beat after reset is a header.

7 Rules Chosen Here
===================

The specification leaves the following open, and the unit behaves as stated.

* A packet whose frame closes while its payload is arriving (by timeout or stop)
  is counted ``LATE`` at its first beat after the close. Its antenna bit is not
  set and its remaining beats are not written.
* Payload checks apply to the expected beats only. After ``OVERLONG`` the beats
  up to ``tlast`` are not checked for ``tkeep``.
* A packet that completes the candidate set clears it.
* ``FRAME_ACCEPTED`` and ``FRAME_INCOMPLETE`` pulse when a token enters the
  queue, not when hx_dump takes it.
* The token queue has eight entries, which holds six frame tokens and the stop
  marker.
* Only 4-bit frames are written. The header and length checks follow the
  configured width, but an 8-bit frame is not stored, because the one-slot
  layout of this release has no room for it.

8 Resources
===========

The storage of the input path is listed below. The figures follow from the
design. Flop counts and stage timing are not yet measured by a make target.

===================================  =========  =========
Item                                 Large      Small
===================================  =========  =========
Frame buffer macros (256 x 256)      96         48
Frame buffer capacity                768 KB     384 KB
Token queue entries                  8          8
Window entries                       2          2
===================================  =========  =========

9 Verification
==============

The unit tests drive ``hx_input_harness`` (both units, with a compute-side read
port) with cocotbext-axi ``AxiStreamSource`` and compare tokens, event pulses
and every slot word of every token with ``dv/tests/ingest_ref.py``, a model of
the ingest rules of the specification. ``hx_ftbuf`` is also tested alone. Every
test has a cycle watchdog, and the monitor fails a test if ``s_axis_tready``
differs from the inverse of reset in any cycle or ``access_error`` rises.

The suites are listed below with their result from ``dv/run_tests.py``, the
runner of ``make test``, on both builds.

================  =====  ===========================================================
Suite             Tests  Covers
================  =====  ===========================================================
``ingest_large``  17     Complete frames, every header and payload rejection,
``ingest_small``  17     timeout, timeout and stop under a packet, straggler after
                         timeout, duplicate behind an open frame, third frame, drops
                         with tokens or slots held, anchor and quorum, restart with
                         an earlier t, t across 2^32, reset in mid-packet with a
                         header in the first cycle after it, random traffic,
                         two-beat packets at full rate
``ftbuf_large``   5      Ownership errors, READY order, release and request in one
``ftbuf_small``   5      cycle, writes and reads every cycle on two slots, reset
                         under reads and writes
================  =====  ===========================================================

All 44 tests pass with the bound checkers (``hx_ftbuf_checker``,
``hx_ingest_checker`` and the token handshake checker) enabled. The ingest
checker also requires the tokens of one run to leave in key order.

``dv/formal/hx_ftbuf_own.sby`` proves the ownership properties of
``hx_ftbuf_checker`` by k-induction (depth 8) on the small build with one-bit
words. They state that a write needs FILL and a read COMPUTE, that every slot
step is legal and caused by its own request, that COMPUTE is entered only from
the READY head, that a refused request raises ``access_error`` and that the
READY queue holds exactly the READY slots, each once. ``make formal`` runs it,
and the proof passes with that command line in about ten seconds. The same
properties run as concurrent assertions in every simulation.
