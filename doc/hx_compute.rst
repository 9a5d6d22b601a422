.. ============================================================================
.. hx_compute.rst : tile scheduler and operand network datasheet
.. ============================================================================

=======================================
Compute Front End (hx_tsched, hx_opnet)
=======================================

1 Design
========

The compute front end turns frame commands from hx_dump into operand streams
for the tile engines. ``hx_tsched`` walks each frame through its rounds, picks
every engine's tile from the mode's table, acquires and releases frame buffer
slots and drives the stage clock enables of every engine. ``hx_opnet`` reads the
frame buffer one chunk (16 times of one channel) at a time, transposes each
chunk into per-time signal vectors and hands every engine the 16 row and 16
column lanes of its tile, sign-extended from 4 to 5 bits.

All engines work in lockstep on the same slot, channel and time. A round gives
engine e tile ``NUM_ENG * r + e`` of the mode's table and covers the four
channels of the frame one after the other. A unit is one tile-channel of 256
samples. Chunk reads run ahead of the operands continuously, across unit, round
and frame boundaries, so a steady stream of frames keeps every engine busy with
no bubble.

2 Rounds
========

The round figures of both builds are listed below. Busy cycles are those with
``stage_en[HX_STAGE_LANE]`` high, per engine and frame, at 4 bits. ``make test``
measures them on both builds (``test_back_to_back`` for full polarization,
``test_parallel_hand`` for a mix of both modes) and finds them exact, with
every stage enable high once per sample and no idle cycle between frames.

========================================  =========  =========
Figure                                    Large      Small
========================================  =========  =========
Engines                                   4          1
Tiles, full polarization                  36         10
Rounds, full polarization                 9          10
Busy cycles per frame, full polarization  9,216      10,240
Tiles, parallel hand                      20         6
Rounds, parallel hand                     5          6
Busy cycles per frame, parallel hand      5,120      6,144
Quad reads per chunk                      16         8
========================================  =========  =========

The tile tables are constant functions of ``NUM_ANT`` and ``NUM_ENG`` in
``hx_tsched_tiles``. In full polarization a row or column select b names signals
16b to 16b+15. In parallel hand the select is {h, b} and names polarization h of
antennas 16b to 16b+15, so the X half comes first in the table, then the Y half.
An engine without a tile in a round gets no stage enables.

Each unit carries its tag from the chunk command to the drain. The fields are
those of the specification, and ``frame_last`` is set on the unit with channel 3
of the last round in which the engine has a tile.

3 Interface between hx_tsched and hx_opnet
==========================================

``hx_tsched`` sends one chunk command per chunk, in frame, round, channel and
chunk order. ``hx_opnet`` accepts one command per 16 advancing cycles. The
signals are listed below.

==========================  ======================  ======================================================
Signal                      Width                   Meaning
==========================  ======================  ======================================================
``chunk_valid/ready``       1                       Command handshake, ready only in advancing cycles
``chunk_slot``              ``HX_SLOT_W``           Slot of the frame
``chunk_ch``                ``HX_CH_W``             Channel
``chunk_index``             ``HX_CHUNK_W``          Chunk u, times 16u to 16u+15
``chunk_first``             1                       Chunk 0 of a unit, ``first`` goes with its time 0
``chunk_last``              1                       Chunk 15 of a unit, ``last`` goes with its time 15
``chunk_final``             1                       Final chunk of the frame, its final read is marked
``chunk_mode``              1                       Mode of the frame
``chunk_shift``             ``HX_SHIFT_W``          Pass shift, ``HX_SHIFT_0`` at 4 bits
``chunk_mask``              ``NUM_ANT``             Antennas present in the frame
``chunk_active``            ``NUM_ENG``             Engines with a tile in the round
``chunk_row_select``        ``NUM_ENG`` x select    Row block select per engine
``chunk_col_select``        ``NUM_ENG`` x select    Column block select per engine
``chunk_tag``               ``NUM_ENG*HX_UTAG_W``   Unit tag per engine
``rd_final``                1                       With ``rd_valid``, the last read of a frame
``lane_sample``             ``NUM_ENG``             Engine e has a sample on its lane outputs
``lane_last``               1                       That sample carries ``last``
``advance``                 1                       Not a freeze cycle, so the operand network may move
==========================  ======================  ======================================================

4 Timing
========

Every step of the operand path counts advancing cycles only. The table below
gives the step of each event for chunk m, counted from the cycle in which its
first read is decided (cycle 0).

======================================  ===========  =================================================
Event                                   Cycle        Note
======================================  ===========  =================================================
Read of quad q decided                  q            One per cycle, quads 0 to ``NUM_ANT``/4-1
``rd_valid`` for quad q                 q+1          Registered, also in a freeze cycle
``rd_data_valid``, pushed to return     q+3          ``HX_FTBUF_RD_LATENCY`` later, in real cycles
Quad q written into chunk buffer        q+4          Popped from the return FIFO
Time t read from chunk buffer           20+t
Time t in vector register               21+t
Time t on lane outputs                  22+t         ``stage_en[HX_STAGE_LANE]`` of this cycle takes it
Time t in stage s of hx_tile            22+t+s
Next command accepted                   15           Chunk m+1 decides its first read in cycle 16
======================================  ===========  =================================================

Chunk m+2 writes the same chunk buffer from cycle 36, after chunk m was last
read in cycle 35. The margin is one cycle, so the return data must reach the
buffer at a fixed number of advancing cycles after its read was decided. Read
data arrives in real cycles, so it is held in a four-entry return FIFO and
popped by a delay line that moves only in advancing cycles. A freeze therefore
stalls the buffer writes together with the consumer. The return FIFO holds at
most the four reads decided in the last four advancing cycles.

A 4-bit sample is read from bits 7:4 (real) and 3:0 (imaginary) of its byte and
sign-extended to ``HX_OPERAND_W`` bits.

5 Stall Rule
============

All engines stall together. A cycle is a freeze cycle when a sample that carries
``last`` waits for the accumulate stage of any engine and the ``shadow_free`` of
any engine is low. In a freeze cycle every ``stage_en`` of every engine is low,
the stage delay line holds, and ``advance`` is low, so the operand network holds
its lane outputs, its consumer, its buffer writes and its read decisions. A read
decided in the cycle before a freeze still leaves on ``rd_valid`` and is held in
the return FIFO.

Outside a freeze, ``stage_en[s]`` of a cycle equals ``stage_en[s-1]`` of the
previous advancing cycle, and ``stage_en[HX_STAGE_LANE]`` equals
``lane_sample``. ``freeze`` is one AND-OR from ``shadow_free``, because
``shadow_free`` follows the drain ready combinationally. ``engine_busy`` is
``stage_en[HX_STAGE_LANE]`` of each engine.

6 Slots and Flagging
====================

A frame's slot is acquired in the cycle after the frame's first chunk command is
loaded, which is at least two cycles before its first read. The slot is released
in the cycle after the read marked ``rd_final``, the last read of the last round,
and not when its computation ends. The next frame's command is taken into a
one-entry register as soon as it arrives, so its slot is acquired while the
previous frame is still being read.

A lane is valid when its antenna is present in the frame's mask. A flagged lane,
and every lane of an engine without a sample, keeps its operand register
unchanged and drives its valid low, so the engine's operand registers do not
toggle.

7 Resources
===========

The storage of both units is listed below. The figures are counted from the
RTL structure, not measured, because no make target synthesizes these units
alone.

==================================  ============  ============
Storage                             Large (bits)  Small (bits)
==================================  ============  ============
Chunk buffers (2)                   32,768        16,384
Return FIFO (4 reads)               4,096         4,096
Signal vector register              1,024         512
Lane operand registers              1,280         320
==================================  ============  ============

The chunk buffers are flops, with one gated clock per buffer and quad. The
transpose (a 32-to-1 select per signal over buffer and time) and the lane
selection (16-to-1 large, 8-to-1 small, over the block selects of both modes)
each end in their own register stage.

8 Limits
========

Only 4-bit frames are scheduled. The width bit of the frame configuration is
ignored, so an 8-bit frame is processed as if its words held 4-bit samples. The
unit boundaries, ``first``, ``last`` and ``shift`` are carried per chunk command,
so four passes per sample can be added without changing the interfaces.

9 Verification
==============

The subsystem testbench (``dv/tests/test_hx_compute.py``) connects
``hx_tsched``, ``hx_opnet``, ``hx_ftbuf`` and ``NUM_ENG`` copies of ``hx_tile``.
Frames of random 4-bit samples, with -8 in both parts, are written through the
ingest port of the frame buffer. Every cell of every unit is compared with NumPy
einsum over the present antennas, and the tag of every unit is checked. The
bound checkers in ``dv/checkers/hx_compute_checker.sv`` hold the stage enable
order, the freeze rule, slot ownership and release, and the lane hold rule in
every test. The tests are listed below. All of them pass on both builds under
``make test``.

==========================  ==================================================================
Test                        Checks
==========================  ==================================================================
``test_single_frame``       One frame, busy cycles per engine, complete drain after the stream
``test_flagged_antennas``   Random masks and a frame with one antenna present
``test_back_to_back``       Three frames with no idle cycle and no freeze between them
``test_drain_backpressure`` Random drain ready, at least one freeze, exact sums
``test_parallel_hand``      Both modes mixed, busy cycles of both tile tables
``test_slot_reuse``         Eight frames through six slots, acquire and release order
``test_reset_mid_traffic``  Reset while computing and draining, new frame right after
``test_random_traffic``     Random modes, masks, tags, gaps and drain ready
==========================  ==================================================================

The deliberate test bugs below were applied to copies of the RTL, outside the
project, and run on the small build to confirm that the tests can fail. Each one
was caught.

======================================================  ===========================  ==========================================
Deliberate test bug                                     Test                         Caught by
======================================================  ===========================  ==========================================
Parallel-hand lanes always take polarization X          ``test_parallel_hand``       Cell values against NumPy
Freeze term tied low                                    ``test_drain_backpressure``  ``hx_tile`` shadow assertion
Return data popped one advancing cycle early            ``test_single_frame``        ``assert_return_data_due``
Return data popped in freeze cycles                     ``test_drain_backpressure``  ``assert_return_data_due``
======================================================  ===========================  ==========================================
