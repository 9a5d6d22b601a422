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
slots, drives the stage clock enables of every engine and makes the drain
reservations. It also hands every frame that enables a beam to hx_beam in
the cycle of the frame's acquire. ``hx_opnet`` reads the
frame buffer one chunk (16 times of one channel at 4 bits, 8 at 8 bits) at a
time, transposes each chunk into per-time signal vectors and hands every engine
the 16 row and 16 column lanes of its tile as 5-bit operands. Width, mode and
tile table are taken from each frame's own ``frm_cfg``, so consecutive frames
may differ in both. The block masks of the four subarrays (``frm_blocks``)
decide which tiles of the table are computed. A tile of no subarray is skipped,
and its engine is idle for that round.

All engines work in lockstep on the same slot, channel and time. A round gives
engine e tile ``NUM_ENG * r + e`` of the mode's table and covers the four
channels of the frame one after the other. A unit is one tile-channel of 256
samples, which takes 256 passes at 4 bits and 1,024 at 8 bits. Chunk reads run ahead of the operands continuously, across unit, round
and frame boundaries. No stall reaches the engines. The only flow control is a
hold at the head of the pass stream, once per unit, described in section 5.

With Walsh demodulation enabled in a frame's configuration, ``hx_opnet``
negates the operands of every antenna whose Walsh sign is -1 and drives zero
operands for blanked samples, as the interface specification defines in
section 6.3. The phase, sign and index copy logic sits in ``hx_opnet_walsh``
and is described in section 9. It adds no cycle to the operand path.

2 Rounds
========

The round figures of both builds are listed below. Busy cycles are those with
``stage_en[HX_STAGE_LANE]`` high, per engine and frame, at 4 bits. ``make test``
counts them on both builds (``test_back_to_back`` for full polarization,
``test_parallel_hand`` for a mix of both modes) and finds them exact, with
every stage enable high once per sample. The busy span of a frame is longer by
the head's hold cycles (section 5).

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
An engine without a tile in a round, or whose tile is skipped, gets no stage
enables.

Each unit carries its tag from the chunk command to the drain. The fields are
those of the specification. The subarray field holds the subarray of the tile,
and half and first are that subarray's bits of ``frm_halves`` and
``frm_firsts``. ``frame_last`` is set on the unit with channel 3 of the last
round in which the engine computes a tile of the frame, so skipped tiles after
it do not delay it.

2.1 Tile membership
-------------------

A full-polarization tile (rb, cb) belongs to subarray s when blocks rb and cb
are both in M_s. A parallel-hand tile (RB, CB) of either half belongs to s when
blocks 2RB, 2RB+1, 2CB and 2CB+1 are all in M_s. Mask bits of blocks that the
build lacks are never looked at. The membership of every entry of the table
(16 rounds by ``NUM_ENG`` engines) and its subarray are formed from
``s_frm_blocks`` and the mode of ``s_frm_cfg`` when the frame command is taken,
with two gate levels per entry, and registered with the command. When the frame
becomes current, three more vectors are registered from them: the rounds that
have a member, the final member round of each engine, and the engines with no
member at all. The walk shifts these vectors down one round at every round
step, so the current round is always in the low entries and no lookup by round
index follows a register. No path runs from the frame command to a stage
enable in one cycle.

A round with no member is passed over in one cycle, without a chunk command,
so it costs neither reads nor compute time. The first round is kept when a
frame has no member at all (every mask empty, which the commit rules refuse),
so that its slot is still read to the end and released. A skipped engine in a
round that is walked has its ``chunk_active`` bit low. It then gets no lane
sample, no stage enable, no hold check, no reservation and no drain, and its
operand registers and tag keep their values (section 6).

2.2 Frame skips
---------------

An engine that computes no unit of a frame would never send a unit with
``frame_last`` for it, so hx_tsched tells hx_lta about the frame with a skip.
The ports are listed below.

=======================  ============  ===================================================
Port                     Width         Meaning
=======================  ============  ===================================================
``s_frm_blocks``         32            Block mask of subarray s in bits 8s+7:8s
``s_frm_halves``         4             Half of subarray s's current record in bit s
``s_frm_firsts``         4             First frame of its group in subarray s's record
``frame_skip``           ``NUM_ENG``   Registered pulse: the engine has no unit in the frame
``frame_skip_units``     2 x engines   Units issued to the engine since reset, modulo 4
=======================  ============  ===================================================

Each engine has a 2-bit count of issued units, advanced at the first chunk
command of every unit that the engine computes. The skips are pulsed the cycle
after a frame becomes current, which is after the last chunk command of the
frame before and before the first command of the new one, with the counts of
that moment. hx_lta counts the skip once it has accepted the last cell of that
many units of the engine (interface 8.6), so the skip waits behind the drains
still in flight. At most three units of an engine are issued and not yet
drained (one draining, one computing, one whose first chunk is being read),
because the hold pass of a unit waits for the previous drain, so the count
modulo 4 is unambiguous. Every computed tile gives four units, one per
channel, so the count is always 0 modulo 4 when a skip is pulsed, and hx_lta
counts the skip when the engine's drained count next reaches a multiple of 4,
which is when every unit issued before the skip has drained.

3 Interface between hx_tsched and hx_opnet
==========================================

``hx_tsched`` sends one chunk command per chunk, in frame, round, channel and
chunk order. ``hx_opnet`` accepts one command per 16 flowing cycles at 4 bits and per 32 at
8 bits. The
signals are listed below.

==========================  ======================  ======================================================
Signal                      Width                   Meaning
==========================  ======================  ======================================================
``chunk_valid/ready``       1                       Command handshake, ready only in flowing cycles
``chunk_slot``              ``HX_SLOT_W``           Slot of the frame
``chunk_ch``                ``HX_CH_W``             Channel
``chunk_index``             ``HX_CHUNK_W``          Chunk of the slot (interface 8.3)
``chunk_first``             1                       Chunk 0 of a unit, ``first`` goes with its time 0
``chunk_last``              1                       Chunk 15 of a unit, ``last`` goes with its time 15
``chunk_final``             1                       Final chunk of the frame, its final read is marked
``chunk_hold``              1                       The chunk holds the hold pass of its unit
``chunk_hold_time``         ``HX_CHUNK8_W``         Step of the hold pass within the chunk
``chunk_width``             1                       8-bit frame
``chunk_partner``           ``HX_SLOT_W``           First slot of the frame, returned on ``rd_partner``
``chunk_mode``              1                       Mode of the frame
``chunk_shift``             ``HX_SHIFT_W``          Pass shift, ``HX_SHIFT_0`` at 4 bits
``chunk_mask``              ``NUM_ANT``             Antennas present in the frame
``chunk_active``            ``NUM_ENG``             Engines with a tile in the round
``chunk_row_select``        ``NUM_ENG`` x select    Row block select per engine
``chunk_col_select``        ``NUM_ENG`` x select    Column block select per engine
``chunk_tag``               ``NUM_ENG*HX_UTAG_W``   Unit tag per engine
``chunk_start``             1                       First chunk of the frame, which reads the Walsh index entry
``chunk_walsh``             ``HX_WALSH_W``          {phase, blank, step, enable} of the frame's Walsh fields,
                                                    with the phase of the chunk's first time in place of the
                                                    offset (section 9)
``rd_final``                1                       With ``rd_valid``, the last read of a frame
``rd_pair``                 1                       With ``rd_final``, the frame owns two slots
``rd_partner``              ``HX_SLOT_W``           With ``rd_final``, the frame's first slot
``lane_sample``             ``NUM_ENG``             Engine e has a sample on its lane outputs
``lane_last``               1                       That sample carries ``last``
``head_open``               ``NUM_ENG``             ``drain_tail & drain_room`` per engine
``head_reserve``            ``NUM_ENG``             The head moves past the hold pass: reserve for these
                                                    engines (driven on ``drain_reserve``)
==========================  ======================  ======================================================

4 Timing
========

Every step of the operand path up to the chunk buffer read counts flowing
cycles only, which are all cycles except those in which the head holds. The
table below gives the step of each event for chunk m, counted from the cycle in
which its first read is decided (cycle 0), when the head does not hold, for
4-bit chunks. At 8 bits a chunk is read over 32 phases and consumed in 32 steps
(section 8).

======================================  ===========  =================================================
Event                                   Cycle        Note
======================================  ===========  =================================================
Read of quad q decided                  q            One per cycle, quads 0 to ``NUM_ANT``/4-1
``rd_valid`` for quad q                 q+1          Registered, also in a hold cycle
``rd_data_valid``, pushed to return     q+3          ``HX_FTBUF_RD_LATENCY`` later, in real cycles
Quad q written into chunk buffer        q+4          Popped from the return FIFO
Walsh index entry read (first chunk)    Q            With ``rd_valid`` of the last quad, Q = ``NUM_ANT``/4
Index copy of the buffer written        Q+2          Real cycles, in every chunk (section 9)
Time t in Walsh phase stage             20+t         Step and blank of the time being read
Time t read from chunk buffer           20+t
Time t in vector and sign registers     21+t
Time t on lane outputs                  22+t         ``stage_en[HX_STAGE_LANE]`` of this cycle takes it
Time t in stage s of hx_tile            22+t+s       Real cycles from here on
Next command accepted                   15           Chunk m+1 decides its first read in cycle 16
======================================  ===========  =================================================

Chunk m+2 writes the same chunk buffer from cycle 36, after chunk m was last
read in cycle 35. The margin is one cycle, so the return data must reach the
buffer at a fixed number of advancing cycles after its read was decided. Read
data arrives in real cycles, so it is held in a four-entry return FIFO and
popped by a delay line that moves only in flowing cycles. A hold therefore
stops the buffer writes together with the consumer. The return FIFO holds at
most the four reads decided in the last four flowing cycles.

A 4-bit sample is read from bits 7:4 (real) and 3:0 (imaginary) of its byte and
sign-extended to ``HX_OPERAND_W`` bits.

5 Head Flow Control
===================

The engines are never stalled. ``stage_en[HX_STAGE_LANE]`` of an engine is
``lane_sample``, and ``stage_en[s]`` is ``stage_en[s-1]`` of the previous cycle,
so every stage is clocked exactly once per sample pass and a pass moves one stage
per cycle from the lane registers to the accumulators. ``engine_busy`` is
``stage_en[HX_STAGE_LANE]`` of each engine. No ready, shadow or drain signal
enters these enables, and neither does the reset. Each engine enters reset one
edge after hx_tsched (Interface, section 7.1), so the passes in flight keep
moving in that cycle and the engine's reset clears what they leave.

A drain may wait on hx_lta while the next unit computes, because the shadow
bank holds the previous unit's cells. The shadow bank must be empty when the
next unit's last pass reaches the accumulate stage. This is ensured at the head
of the pass stream, the chunk buffer read in ``hx_opnet``. Each unit has one
hold pass, ``HEAD_LEAD`` = ``HX_DRAIN_TAIL`` - 6 = 18 passes before its last
pass (pass 237 of 256, chunk 14, time 13). The consumer reads the hold pass
only in a cycle in which ``drain_tail`` and ``drain_room`` are both high for
every engine active in the unit. In that cycle ``drain_reserve`` is pulsed for
each of those engines. Until then the head holds, which stops the reader, the
return pops, the chunk buffer writes and the consumer (``flow`` low), and the
pass stream gets a bubble. The vector register, the lane registers and every
engine stage keep moving, so the passes already issued reach the shadow bank.

Both flags are flops in their own units (``drain_tail`` in hx_tile,
``drain_room`` in hx_lta), and ``flow`` is one gate level from them and from
the consumer's own registers. It reaches only front end registers and clock
gates (reader, return path, chunk buffers, vector register), never a stage
enable of an engine.

The timing of the rule is given below, with cycle I the cycle in which the
hold pass is read.

=======================================  ==============  ==============================================
Event                                    Cycle           Note
=======================================  ==============  ==============================================
``drain_tail`` and ``drain_room`` high   I               At most 24 cells of the previous drain left
``drain_reserve`` pulse                  I
``drain_ready`` held high by hx_lta      I+2 at latest   Until ``drain_last`` of that drain
Last pass of the unit read               I+18 or later   Later if the consumer waits for chunk data
Last pass in the accumulate stage        I+24 or later   Shadow bank load
Final cell read out of the shadow bank   I+24 at latest  Same cycle as the load, which the drain allows
=======================================  ==============  ==============================================

``drain_tail`` is computed from the next state of the drain, so it shows the
count of cells not yet accepted at the start of its own cycle. With at most 24
cells left and ready high from I+2, the final cell moves from the bank to the
drain output register by cycle I+24, the cycle of the load, which the drain
allows. Ready from I+1 leaves one cycle of margin. ``HX_DRAIN_TAIL`` (24)
therefore matches this pipeline exactly, and a deeper head lead would need a
larger value.

With the drain at full rate, the previous drain has 26 cells left when the
hold pass comes up, because the two units then follow each other at one cell
per cycle and the flags see the count two cycles before the load. The head
therefore holds for 2 cycles per unit at full rate (0.8 percent of a 4-bit
unit). Target 1 allows 3 points. The tests bound the holds at full rate to 2 per
unit.

6 Slots and Flagging
====================

A frame's slots are acquired in the cycle after the frame's first chunk command
is loaded, which is at least two cycles before its first read. They are
released in the cycle after the read marked ``rd_final``, the last read of the
last round, and not when its computation ends. The next frame's command is taken into a
one-entry register as soon as it arrives, so its slot is acquired while the
previous frame is still being read.

A lane is valid when its antenna is present in the frame's mask. A flagged lane,
and every lane of an engine without a sample, keeps its operand register
unchanged and drives its valid low, so the engine's operand registers do not
toggle. A skipped tile is handled in the same way as a round without a tile,
through the engine's ``chunk_active`` bit, so ``hx_opnet`` needed no change for
subarrays.

6.1 Beam frame hand-off
-----------------------

A frame whose ``frm_beam`` has any of its four enable bits set is acquired
with ``acquire_beam`` high, so hx_ftbuf marks its slots as owed to hx_beam. In
the same cycle ``beam_frm_valid`` pulses with the fields below, all
registered at the acquire from the current frame registers. A frame whose
enables are all clear gives neither, whatever its shifts and bank hold.

====================  ======================================================
Signal                Value
====================  ======================================================
``beam_frm_slot``     The frame's first slot, as ``acquire_slot``
``beam_frm_slot2``    The second slot at 8 bits, the first slot at 4 bits
``beam_frm_t``        ``frm_t``, all 32 bits
``beam_frm_group``    ``frm_group``
``beam_frm_mask``     ``frm_mask``
``beam_frm_width``    The WIDTH bit of ``frm_cfg``
``beam_frm_walsh``    ``frm_walsh`` as received, with the original OFFSET
``beam_frm_beam``     ``frm_beam``
====================  ======================================================

A frame in which every tile is skipped still walks its first round, so it is
acquired, handed off and released as any other frame. Compute never waits
for hx_beam. Its release follows the last read as before, and a slot that is
still owed then stays in COMPUTE inside hx_ftbuf until hx_beam releases it.

7 Resources
===========

The storage of both units is listed below. The figures are counted from the
RTL structure, not measured, because no make target synthesizes these units
alone.

==================================  ============  ============
Storage                             Large (bits)  Small (bits)
==================================  ============  ============
Chunk buffers (2 x quads)           32,768        16,384
Return FIFO (4 reads)               4,096         4,096
Signal vector register (16 bits
per signal)                         2,048         1,024
Lane operand registers              1,280         320
Walsh index copies (2 x 7N)         896           448
Walsh fields of the chunk buffers   58            58
(2 x 29)
Walsh phase stage                   37            37
Walsh signs and blank copies        68            33
Beam hand-off, t and beam fields    268           236
(hx_tsched)
==================================  ============  ============

The chunk buffers are flops in independent register groups of one quad word
(1,024 bits) each, with one gated clock per buffer and quad. They are not put
behind ``hx_ram_sp``, because the transpose reads one time of every antenna in
the same cycle, a corner turn across all quad words that a RAM cannot do in one
cycle. The
transpose (a 32-to-1 select per signal over buffer and time) and the lane
selection (16-to-1 large, 8-to-1 small, over the block selects of both modes)
each end in their own register stage.

8 Sample Widths
===============

An 8-bit frame owns two slots. Chunk k (times 8k to 8k+7, k = 0 to 31) of a
channel is chunk k mod 16 of ``frm_slot`` for k < 16 and of ``frm_slot2``
otherwise, so ``hx_tsched`` counts 32 chunks per channel and sends the slot and
chunk of each. Both slots are acquired together (``acquire_pair``,
``acquire_slot2``) with the frame's first command. The final read of an 8-bit
frame is in its second slot, so the first slot travels with the commands and
returns as ``rd_partner``, and both are released together (``release_pair``,
``release_slot2``) in the cycle after that read. At 4 bits ``acquire_slot2``
and ``release_slot2`` repeat the single slot and the pair bits are low.

The consumer takes 16 steps per chunk at 4 bits and 32 at 8 bits, four passes
per time. The passes and their shifts are listed below.

====  ===========  ==============  ============
Pass  Row part     Column part     Shift
====  ===========  ==============  ============
0     High         High            ``HX_SHIFT_8``
1     High         Low             ``HX_SHIFT_4``
2     Low          High            ``HX_SHIFT_4``
3     Low          Low             ``HX_SHIFT_0``
====  ===========  ==============  ============

A high part is the upper nibble of the 8-bit component, sign-extended to 5
bits. A low part is the lower nibble, zero-extended to 5 bits (0 to 15), which
the 5-bit signed multipliers take without correction. The signal vector holds
16 bits per signal, {real, imaginary} at 8 bits and the sample byte in the low
half at 4 bits, and the lane stage unpacks the parts of each pass.

The reader gives each chunk as many phases as the consumer takes steps for the
chunk before it, so each chunk is complete when the consumer finishes the one
before it and the chunk buffer it fills is free, also at a width change. A
4-bit frame followed by an 8-bit frame, or the reverse, therefore runs without
a bubble. The hold pass of an 8-bit unit is pass 1,005 (chunk 31, step 13),
18 passes before its last one, as at 4 bits.

9 Walsh Demodulation
====================

9.1 Phase, signs and negation
-----------------------------

``hx_tsched`` takes ``s_frm_t`` and ``s_frm_walsh`` with each frame command.
When the command is taken it forms the frame's phase at time 0, (256 t +
OFFSET) mod 2^16, for which only t mod 256 matters. Each chunk command then
carries ``chunk_walsh``, the frame's enable, STEP and BLANK with the phase of
the chunk's first time (16u for 4-bit chunk u, 8k for 8-bit chunk k) in place
of the offset, and ``chunk_start`` on the first chunk command of the frame.
``hx_opnet`` keeps these fields with the chunk's metadata until the chunk is
consumed.

The three Walsh steps each end in a register, and the stage depths are listed
below with the cycles of section 4.

=============  ================================  ===========  ==================================================
Stage          Registers                         Time t held  Logic before the registers
=============  ================================  ===========  ==================================================
Phase          Phase (16), step index (7),       20+t         Chunk phase at a chunk start, otherwise the phase
               blank bit, enable, p and B                     plus one at each new time, then the shift by p,
                                                              the mask and the compare with B
Sign           One sign per antenna, the blank   21+t         Copy select, 7-bit AND and parity per antenna
               bit once per engine
Negation       Lane operand registers            22+t         Lane select of data and signs, unpack, 5-bit
                                                              negation, zero for a blanked sample
=============  ================================  ===========  ==================================================

The phase stage changes with the consumer's time counter, so it always holds
the time that the consumer reads. The sign stage loads with the vector
register, and the negation is the last logic of the lane stage. With
demodulation off the step index is forced to 0, where every Walsh function is
+1, and the blank bit is low, so no operand is changed. At 8 bits the phase
advances once per four passes, so all four passes of a time share its sign and
blank bit, and each 5-bit part is negated on its own. A held lane (flagged
antenna or engine without a sample) does not load, so its operand registers
keep their value whether the sample is blanked or not.

The operand path therefore keeps its depth. Time t still reaches the lane
outputs in cycle 22+t, and ``lane_sample``, which drives the stage enables of
hx_tsched, keeps its place, so the enables needed no change and the hold pass
keeps 24 cycles from the reservation to the shadow load (section 5). An extra
register stage between the chunk buffer and the engine would have left 27
cells of the previous drain at the hold pass with the drain at full rate (20
plus the depth from chunk buffer read to accumulate stage), and the head would
have held 3 cycles per unit in place of 2.

The phase stage is an incrementer or a load, a shift of up to 8 places and a
16-bit compare. The sign stage starts from a 2-to-1 select of the copies. The
lane stage adds a 5-bit conditional negation and a zero after the lane select
and unpack, and the per-lane sign select runs beside the data select. These
figures are from the RTL structure. No make target times ``hx_opnet`` alone.

9.2 Index copy per chunk buffer
-------------------------------

``hx_opnet`` reads the Walsh index entry of a frame's first slot once, with the
last quad read of the frame's first chunk (``index_rd_valid`` and
``index_rd_slot`` with ``rd_valid``). Each chunk buffer has its own copy of an
entry. It is written ``HX_FTBUF_RD_LATENCY`` cycles after the last quad read of
every chunk, counted in real cycles like the read data, so the entry of a first
chunk is taken from ``index_rd_data`` in the cycle in which it arrives. Every
later chunk copies the copy of the other buffer, which holds its own frame.

The last quad read of chunk m is decided at least 4 flowing cycles after
chunk m-2, which used the same buffer, was last read from it, and the signs of
that last time were formed in the same cycle as that read. The copy is written
at least two cycles before chunk m is first read. No copy therefore changes
under a chunk that is still consumed, and the write does not depend on how long
hx_ftbuf keeps its read data. hx_tsched releases a
slot after the final read of the frame, while the last chunk is still consumed
and possibly held on drain credits. The slot can then be reopened and its entry
rewritten, but the last chunks keep the entry of their own frame in their
copies. Only the COMPUTE owner reads the table, because the read comes with a
chunk read of the slot.

10 Verification
===============

The subsystem testbench (``dv/tests/test_hx_compute.py``) connects
``hx_tsched``, ``hx_opnet``, ``hx_ftbuf`` and ``NUM_ENG`` copies of ``hx_tile``.
Frames of random 4-bit or 8-bit samples, with the negative limit in both parts,
are written through the ingest port of the frame buffer, an 8-bit frame into
two slots. Every cell of every unit is compared with NumPy einsum over the
present antennas, and the tag of every unit is checked. The testbench decides
the member tiles of each frame from its block masks and mode by the rule of
section 2.1, written from the specification, and expects a unit of exactly those
tiles, with the subarray, half, first and frame_last of the specification. The testbench also
plays the drain side of hx_lta (``drain_room``, ``drain_reserve`` and
``drain_ready`` as flops) and withholds ready and room at random. The bound
checkers in ``dv/checkers/hx_compute_checker.sv`` hold the stage enable rule
(each stage one cycle after the one before), the reservation rule (a reserve
only with tail and room high, and a reserved drain never sees ready low), the
head bubble, slot ownership and release of single slots and pairs, and the
lane hold rule in every test, and ``hx_tile_checker`` holds the shadow rule.
Every test also checks, per engine, the busy cycles of every stage, the number
of drains and of reservations (one per computed unit), the quad reads of the
rounds that have a member, that an engine with no unit in the test has zero
operand register changes, and the skip pulses, one per frame and engine without
a unit, with the count of units issued to that engine before the frame. The
checker also requires every slot to be read once per quad for each chunk
command that names it, in whole rounds. No drain or hold may be left at the
end. The tests are listed below.

Each frame also carries a time t and Walsh fields, and the testbench writes its
index entry through the frame buffer's index write port in the cycle after the
slot opens, as hx_ingest does. The expected sums multiply every sample by the
Walsh sign of its antenna and time and zero the blanked times, with the signs
taken from a Sylvester Hadamard matrix built with ``numpy.kron`` and the phase,
step and blank rule of the specification, not from the parity rule of the
RTL. Frames without demodulation expect the products of release 1.2.

==================================  ================================================================================
Test                                Checks
==================================  ================================================================================
``test_single_frame``               One frame, busy cycles per engine, complete drain after the stream
``test_flagged_antennas``           Random masks and a frame with one antenna present
``test_back_to_back``               Three frames, the busy span longer only by the hold cycles, at most 2 per unit
``test_drain_backpressure``         Random drain ready, the head holds, exact sums
``test_parallel_hand``              Both modes mixed, busy cycles of both tile tables
``test_slot_reuse``                 Five parallel-hand frames, then a parallel-hand 8-bit pair, a full-polarization
                                    frame and a full-polarization 8-bit pair that must take released slots, the
                                    last in the first pair's slots with their roles swapped, the slots of every
                                    acquire and release, the busy span
``test_reset_mid_traffic``          Reset while computing and draining, new frame right after
``test_random_traffic``             Random modes, masks, tags, gaps and drain ready
``test_room_withheld``              Room withheld at random, the head holds
``test_drain_held_every_position``  Ready of engine 0 low for 40 cycles from cell d of its drain d, for d = 0 to 255
``test_last_unit_no_more_work``     One parallel-hand frame, slow drain and no further work: every drain completes
``test_8bit_both_modes``            8-bit frames in both modes, -128 in both parts, a flagged antenna
``test_width_mode_change``          Four frames alternating width and mode, each from its own configuration
``test_skip_block0_alone``          Subarray 2 holds block 0 alone, so only tile 0 is computed, on engine 0. Three
                                    frames, the tags carry subarray 2 and its half and first bits, and engine 0 is
                                    busy over no more than one round per frame plus the hold cycles
``test_skip_last_tile_only``        The only member is the last tile of the table (subarray 1 of the last block),
                                    so the rounds before it are left out, with the same bound on the busy span
``test_four_subarrays``             Four subarrays of adjacent blocks with random halves and first bits and
                                    flagged antennas, units of all four subarrays seen
``test_parallel_subarrays``         Parallel-hand subarrays of paired blocks (a block pair in no subarray in the
                                    large build), at 4 and 8 bits
``test_engine_without_unit``        Frames of block 0 alone, of the last block alone, with every mask empty, of
                                    every block and of blocks 0 and 1, with drain backpressure. Every engine is
                                    skipped in some frame
``test_walsh_4bit_steps``           4-bit frames of both modes at p = 0 (B 0), 1 (B 1), 3 (B 1 and 7) and 8
                                    (B 255), t from 2^32 - 2 across the wrap, phases across the 2^16 wrap, flagged
                                    antennas with blanking, and -8 in a tenth of all parts, present on negative
                                    steps in every frame. Blanked times per frame checked against (256 / 2^p) B
``test_walsh_8bit_steps``           8-bit frames of both modes at p = 8 (B 0 and 1), 3 (B 0), 0 and 1 (B 1), with
                                    -128 in a tenth of all parts, present on negative steps in every frame
``test_walsh_off_equals_plain``     Enable clear with random indices, p = 3, B = 5 and offset, at both widths:
                                    the products of release 1.2
``test_walsh_slot_reopened``        A frame's last unit holds on withheld room while its slot, released after
                                    the final read, is reopened with a new index entry and a new frame. Both
                                    frames exact. The test checks that the head still holds and the unit is not
                                    drained when the entry is rewritten
``test_beam_handoff``               Five frames, four with beams enabled (a 4-bit frame, an 8-bit parallel-hand
                                    pair, a frame with every tile skipped and a 4-bit frame with Walsh fields)
                                    and one with shifts and bank set but every enable clear. Every hand-off field
                                    against the frame command, in the cycle of its acquire, no hand-off for the
                                    frame with beams off, exact sums, and hx_beam's releases before compute's
                                    release and up to 3,000 cycles after it, with no slot owed at the end
==================================  ================================================================================

The testbench stands in for hx_beam. It releases every handed-off frame
through ``beam_done`` at a planned number of cycles after its hand-off or
after compute's release, and returns a slot to its free list only after the
later of the two releases, so a frame loaded into a slot that hx_ftbuf still
holds would raise ``access_error``. The scheduler checker also requires
``acquire_beam`` only with ``acquire``, ``beam_frm_valid`` exactly with
``acquire_beam``, and the hand-off slots to be those of the acquire.

The Walsh checker (``hx_opnet_walsh_checker``, bound into every ``hx_opnet``,
so in the harness and in the top level) holds the properties below.

======================================  ========================================================================
Property                                Rule
======================================  ========================================================================
``assert_held_*_invalid``,              A lane held in a pass (engine without a sample or antenna flagged, taken
``assert_held_*_operands_stable``       from the vector stage registers) is invalid and keeps its operands, row
                                        and column, every engine
``assert_blanked_*_zero``               A valid lane carries zero operands on a blanked sample. The blank bit is
                                        formed again by the checker from the phase stage and carried to the lane
                                        outputs
``assert_index_read_with_first_chunk``  An index read comes only with a read of a frame's first chunk, from the
                                        same slot
``assert_index_read_once``,             Exactly one index read per frame
``assert_index_read_per_frame``
======================================  ========================================================================

The cover points are listed below. A lane part of +8 at 4 bits, or an 8-bit
high part of +8, can only be a negated -8, because unnegated parts lie in -8 to
7.

=========================  =====================================================================================
Cover point                Hit when
=========================  =====================================================================================
``c_step_0`` to            A sample with demodulation on at p = 0, 1, 3 or 8 reaches a valid lane
``c_step_8``
``c_blanked``              A blanked sample reaches a valid lane
``c_unblanked``            A sample with demodulation on and not blanked reaches a valid lane
``c_negated_minus_8``      A 4-bit part of +8 on a valid lane
``c_negated_minus_128``    An 8-bit part of +8 in the high-by-high pass and 0 in the low-by-low pass of the
                           same lane
=========================  =====================================================================================

The deliberate test bugs below were applied to copies of the RTL, outside the
project, and run on the small build to confirm that the tests can fail. The
first four were run on the previous design, in which a freeze stalled every
engine, and were not repeated. The rest were run on this design. Every one was
caught.

================================================  ===================================  ================================================
Deliberate test bug                               Test                                 Caught by
================================================  ===================================  ================================================
Parallel-hand lanes always take polarization X    ``test_parallel_hand``               Cell values against NumPy
Freeze term tied low                              ``test_drain_backpressure``          ``hx_tile`` shadow assertion
Return data popped one advancing cycle early      ``test_single_frame``                ``assert_return_data_due``
Return data popped in freeze cycles               ``test_drain_backpressure``          ``assert_return_data_due``
Head never holds (``head_shut`` tied low)         ``test_drain_backpressure``          ``assert_reserve_with_tail_and_room``
8-bit low nibble sign-extended                    ``test_8bit_both_modes``             Cell values against NumPy
Hold pass 2 passes too late (lead 16, not 18)     ``test_drain_held_every_position``   ``assert_transfer_into_free_shadow`` (hx_tile)
Second slot of an 8-bit pair never released       ``test_slot_reuse``                  ``a_pair_together`` (hx_ftbuf checker)
Second slot of a pair taken as the first plus     ``test_slot_reuse``                  ``assert_acquire_free_slot``
one (modulo six), ``frm_slot2`` ignored
================================================  ===================================  ================================================

The last bug was placed in a wrapper around ``hx_tsched`` in the copy. The
suite as it stood before the full-polarization 8-bit pair was added to
``test_slot_reuse`` passes all 13 tests with it, because each of its pairs
sits in consecutive slots (modulo six).

For the subarrays, two more deliberate test bugs were applied in the same way
to copies of the RTL and run on the small build. Both were caught.

================================================  ===================================  ================================================
Deliberate test bug                               Test                                 Caught by
================================================  ===================================  ================================================
Skip count one too high                           ``test_engine_without_unit``         Skip list against the reference
Rounds without a member walked (``round_issue``   ``test_skip_last_tile_only``         Quad read count (10,240 against 1,024)
tied to the frame valid)
================================================  ===================================  ================================================

For the beam hand-off, one more deliberate test bug was applied in the same
way to a copy of the RTL and run on the small build with ``test_beam_handoff``
alone. It was caught.

================================================  ===================================  ================================================
Deliberate test bug                               Test                                 Caught by
================================================  ===================================  ================================================
Hand-off and ``acquire_beam`` at every acquire,   ``test_beam_handoff``                Hand-off list against the frame commands
the beam enables ignored
================================================  ===================================  ================================================

For Walsh demodulation, the deliberate test bug of design review finding 25
is ``dv/findings/finding25_walsh_index_live.patch``, applied with
``dv/findings/apply.py`` to a copy of the RTL and never to ``rtl/``. It keeps
one index copy per frame in place of one per chunk buffer, taken when the
entry read with the frame's first quad read returns, so the next frame's
entry reaches the last chunk of the frame before it. The runs with it are
listed below.

=======================================  ====================  ====================
Test                                     Small build           Large build
=======================================  ====================  ====================
``test_walsh_slot_reopened``             Fails (224 cells of   Fails (224 cells of
                                         the last unit)        the last unit)
``test_walsh_4bit_steps``                Fails (224 cells)     Fails (252 cells)
``test_walsh_8bit_steps``                Fails (128 cells)     Fails (128 cells)
``test_walsh_off_equals_plain``          Passes (no sign)      Passes (no sign)
=======================================  ====================  ====================

With the per-frame copy alone, the index still read with the last quad, the
reopened-slot test fails on the small build but passes on the large build,
because there the copy would change only after the last sample of the frame
before. ``test_walsh_4bit_steps`` and ``test_walsh_8bit_steps`` catch that
variant on both builds, at the frame boundaries of ordinary traffic.

11 Results
==========

The beam hand-off revision was run suite by suite with ``dv/run_tests.py
--suite <name> -j 1 --make-jobs 1``, with bound checkers, on a shared machine.
Verilator ``-Wall``, slang and ``verible-verilog-format --verify`` passed on
``hx_tsched`` alone in both builds, and ``make lint`` passed once ``hx_xeng``
connected the new ports. ``hx_compute_small`` was run again after that merge
and passed 23 of 23. The top-level suites were not run. The results are
listed below.

====================  =============  =======
Suite                 Result         CPU (s)
====================  =============  =======
``hx_compute_small``  23 of 23 pass  143
``hx_compute_large``  23 of 23 pass  524
====================  =============  =======

Nothing in the schedule changed, and the 22 earlier tests pass with every
beam enable clear, as before.

The Walsh revision was run with ``dv/run_tests.py --suite 'hx_compute*' -j 4
--make-jobs 4``, with bound checkers, on a shared machine, and ``make lint``
passed on both builds. The top-level suites were not run with this revision.
The results are listed below.

====================  =============  =======
Suite                 Result         CPU (s)
====================  =============  =======
``hx_compute_small``  22 of 22 pass  63
``hx_compute_large``  22 of 22 pass  229
====================  =============  =======

The four Walsh tests were also run with ``--coverage`` on both builds. The hit
counts of the cover points of section 10 are listed below, in cycles.

=========================  ======  ======
Cover point                Small   Large
=========================  ======  ======
``c_step_0``               24,576  19,456
``c_step_1``               10,240  10,240
``c_step_3``               15,360  14,336
``c_step_8``               14,336  13,312
``c_blanked``              14,328  12,412
``c_unblanked``            50,184  44,932
``c_negated_minus_8``      15,530  15,030
``c_negated_minus_128``    6,787   5,924
=========================  ======  ======

The top-level suites must reach the same points in their own runs, which were
not made here.

The subarray revision was run suite by suite with ``dv/run_tests.py --suite
<name> -j 1``, with bound checkers, on a shared and loaded machine. The
top-level suites, ``make lint`` and ``make elab`` were not run, because the top
level does not yet connect the new ports of hx_tsched and hx_lta. The results
are listed below.

====================  =============  =======
Suite                 Result         CPU (s)
====================  =============  =======
``hx_compute_small``  18 of 18 pass  130
``hx_compute_large``  18 of 18 pass  468
``hx_tile``           12 of 12 pass  39
``hx_tile_fast``      12 of 12 pass  4
====================  =============  =======

``dv/mutants/run.py --units hx_tsched`` kills m13 and m14. m15 survives as the
table's equivalent row, whose eqy proof was made on an earlier RTL and was not
run again. The table entry of ``hx_tsched_tiles`` holds the tile index in its
low bits, because with the tile index on top a wider tile select (m14) is cut
off again by the entry width and changes nothing.

The runs of the release, before the subarrays, are kept below. Both suites
were run then with ``dv/run_tests.py --suite 'hx_compute_*' -j 2 --make-jobs
2``, with bound checkers, and the top-level suites were not run with that
revision of the tests. The results are listed below.

====================  =============  ===============  =======
Suite                 Result         Wall-clock (s)   CPU (s)
====================  =============  ===============  =======
``hx_compute_small``  13 of 13 pass  107              104
``hx_compute_large``  13 of 13 pass  342              327
====================  =============  ===============  =======

``test_slot_reuse`` simulates 108,180 cycles on the small build and 94,820 on
the large build. The full-polarization 8-bit pair adds 40,960 and 36,864 of
them, exactly its compute time, so its fill costs no cycle. In back-to-back
runs of that test alone with the same runner, it took 19 s in place of 11 s on
the small build and 53 s to 66 s in place of 37 s on the large build.

An earlier large-build run failed three tests. ``test_room_withheld`` gave each
engine room in 5 percent of cycles, so all four engines almost never had room
at once, and it now uses 30 percent. ``test_8bit_both_modes`` found that the
large build read every quad twice in a 32-phase chunk, because its reader did
not limit the reads to the first 16 phases, and ``test_width_mode_change`` was
stopped by that assertion. Both were fixed before the runs above.
