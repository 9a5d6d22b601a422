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
that frame's slots of ``hx_ftbuf`` as it arrives. Every accepted packet is
also judged by the spectral kurtosis of its channels in ``hx_ingest_sk``. When
a frame closes, a token with its key, slots, global configuration, Walsh
and beam fields and the block mask, interval and epoch of each of the four subarrays
enters a token queue towards hx_dump, and it takes the frame's valid bitmap as
its antenna mask when it leaves the queue. ``hx_ftbuf`` holds six slots, tracks
the owner of every slot and serves the compute port. A 4-bit frame fills one
slot and an 8-bit frame fills two, which always change owner together. Each
slot also has an entry in the Walsh index table, which hx_ingest writes when
the frame opens and hx_opnet reads while the frame computes. A frame that
enables a beam is also read by hx_beam through a second read port of
``hx_ftbuf``, where compute reads keep priority at every macro, and its slots
return to FREE only when compute and hx_beam have both released them.

``hx_ingest`` also keeps the configuration in force, including the SK enable
and thresholds of each subarray, the Walsh fields and indices and the beam
fields. A start applies the shadow values from hx_csr at once, and a commit
applies the global fields (the Walsh and beam values among them) and the values of the subarrays it names
from a commit time t_c onwards, so that frames before t_c keep the old
configuration. The commit time is resolved by hx_ingest, or taken from
``commit_time`` for a timed commit and checked against rule 11. For the weight
banks of hx_beam, ``hx_ingest`` reports on ``bank_frames`` which banks are
named by frames that hold frame buffer slots.

``s_axis_tready`` is the inverse of reset, so the port never stalls. Packets
that cannot be used are discarded and counted. The header checks, the window
lookup and the frame decision take two register stages, and the payload beats
move through the same stages, so the beat that follows a header always meets
the decision for that header.

The unit is split into ``hx_ingest`` (input stages, header checks, payload
checks, slot writes, valid bitmaps, token queue and events),
``hx_ingest_window`` (frame window, arrival bitmaps, high-water mark, anchor,
candidate set, timers, stop sequence), ``hx_ingest_config`` (configurations on
both sides of t_c, commit time, per-subarray epochs and the configuration in
force) and ``hx_ingest_sk`` (the SK sums and threshold compares of one packet
at a time).

2 Ports
=======

The data, window and frame buffer ports follow the specification. The
configuration ports are listed below.

==========================  ======================  =========  ==========================================
Port                        Width                   Direction  Meaning
==========================  ======================  =========  ==========================================
``run_start``               1                       in         Start, applies the shadow values at once
``run_stop``                1                       in         Stop, cancels a pending commit
``commit``                  1                       in         Commit accepted by hx_csr
``cfg_shadow``              ``HX_CFG_W``            in         Shadow global configuration, interval
                                                               field of subarray 0
``ant_enable_shadow``       ``NUM_ANT``             in         Shadow antenna enables
``sub_blocks_shadow``       ``HX_SUB_MASKS_W``      in         Shadow block masks, 8 bits per subarray
``sub_intervals_shadow``    ``HX_SUB_INTERVALS_W``  in         Shadow intervals, 4 bits per subarray
``commit_subs``             ``HX_NUM_SUB``          in         Subarrays named by the commit
``sk_enable_shadow``        ``HX_NUM_SUB``          in         Shadow SK enables, bit s for subarray s
``sk_windows_shadow``       ``HX_SK_WINDOWS_W``     in         Shadow SK windows, 32 bits per subarray
                                                               (LOWER low half, UPPER high half)
``walsh_shadow``            ``HX_WALSH_W``          in         Shadow Walsh fields {offset, blank, step,
                                                               enable}
``walsh_index_shadow``      7 x ``NUM_ANT``         in         Shadow Walsh indices, antenna a in bits
                                                               7a+6:7a
``commit_timed``            1                       in         The commit is timed, valid with ``commit``
``commit_time``             32                      in         t_c of a timed commit, valid with
                                                               ``commit``
``beam_shadow``             ``HX_BEAM_W``           in         Shadow beam fields {bank, shifts,
                                                               enables}, bank already chosen by hx_csr
``commit_pending``          1                       out        A commit waits for its first token
``commit_done``             1                       out        Pulse, a commit took effect
``cfg_active``              ``HX_CFG_W``            out        Configuration of the newest token
``ant_enable_active``       ``NUM_ANT``             out        Antenna enables of the newest token
``sub_blocks_active``       ``HX_SUB_MASKS_W``      out        Block masks of the newest token
``sub_intervals_active``    ``HX_SUB_INTERVALS_W``  out        Intervals of the newest token
``sk_enable_active``        ``HX_NUM_SUB``          out        SK enables of the newest token
``sk_windows_active``       ``HX_SK_WINDOWS_W``     out        SK windows of the newest token
``walsh_active``            ``HX_WALSH_W``          out        Walsh fields of the newest token
``walsh_index_active``      7 x ``NUM_ANT``         out        Walsh indices of the newest token
``beam_active``             ``HX_BEAM_W``           out        Beam fields of the newest token
``bank_frames``             2                       out        Registered: bit k high while a frame of
                                                               bank k holds a slot (section 6)
``commit_ack``              1                       out        Pulse, registered: the commit was taken
``commit_late``             1                       out        With ``commit_ack``: refused by rule 11
``commit_tc``               32                      out        t_c of the pending commit, valid while
                                                               ``commit_pending``
``sk_flag``                 1                       out        Pulse, registered: a verdict failed
``sk_flag_ant``             ``HX_ANT_W``            out        Antenna of that verdict
``m_tok_slot2``             ``HX_SLOT_W``           out        Second slot, equal to ``m_tok_slot`` at
                                                               4 bits
``m_tok_mask``              ``NUM_ANT``             out        Valid bitmap of the head token's slot
``m_tok_blocks``            ``HX_SUB_MASKS_W``      out        Block masks of the frame
``m_tok_intervals``         ``HX_SUB_INTERVALS_W``  out        Intervals of the frame
``m_tok_epochs``            ``HX_NUM_SUB``          out        Configuration epoch of each subarray
``m_tok_walsh``             ``HX_WALSH_W``          out        Walsh fields of the frame
``m_tok_beam``              ``HX_BEAM_W``           out        Beam fields of the frame
==========================  ======================  =========  ==========================================

3 Pipeline
==========

The stages of the input path are listed below. A header and its payload beats
pass through them in order, one beat per cycle.

=====  ========================  ============================================================
Stage  Register                  Work
=====  ========================  ============================================================
0      ``in_*_reg``              Input beat, header framing (first beat after reset or tlast)
1      ``beat_*_reg``            t against t_c, header checks against both configurations
                                 and the pick of one, with its Walsh fields, SK enable and
                                 window of the antenna's
                                 subarray on both sides and the pick of one, serial
                                 differences of t against both window entries, the
                                 high-water mark and the anchor, equality with the
                                 candidate t
2      ``packet_*_reg``          Frame decision for a header, payload checks for other beats,
                                 window and slot state update, beat into ``hx_ingest_sk``
3      ``write_*_reg``           Frame buffer write of two 256-bit words
=====  ========================  ============================================================

``hx_ingest_sk`` takes the stage 2 beats that are written to the frame buffer,
with the beat number, the width, and the judge bit and thresholds that the
header left in ``packet_sk_reg``. Its ``beat_end`` is the arrival bit set
(``set_valid``), and its verdict follows ``HX_SK_LATENCY`` cycles later. Its
stages are given in section 8.

A packet that reaches the frame checks has at least two beats, so two frame
decisions are never in consecutive cycles. The lookup of stage 1 therefore
always sees the state left by the previous decision. The only change that can
fall between lookup and decision is a window entry leaving, and the decision
then takes the mark from that entry's own comparison. Background retires wait
in a cycle with a decision, so at most one token enters the queue per cycle.

The per-entry close timer is a 32-bit down counter, and the candidate set keeps
an incremental count of distinct antennas instead of a popcount. The stage 1
comparison with t_c is one 32-bit add, because t - t_c equals t + ~(t_c - 1)
and t_c - 1 is the anchor with the interval bits set. In the cycle in which a
commit resolves, the interval bits come from eight interval decodes (old and
new of each subarray), each gated by its name and mask bits and ORed together,
so no interval is compared with another. This adds about six gate levels ahead
of the add. In ``make synth`` of the release 1.2 RTL no path group that ends
in the t_c comparison is among the ten worst of either build at WC, which
are all +375.1 ps or more. The one group of the header stages among them is
the window's anchor subtraction for the lookup (``lookup_anchor_diff_reg``,
+478.7 ps, large build) (Build and Test, section 8.5).
Release 1.3 adds one 2:1 select ahead of the add, which takes the registered
t_c - 1 of a timed commit. The rule 11 compares of a timed commit are two
32-bit subtractions from registers into ``timed_late_reg``, with the frame
decision only selecting between their results. ``make synth`` was not run on
the release 1.3 RTL.

4 Frame Window
==============

The window has two physical entries and a bit that names the older one. A new
frame takes the free entry, or the place of the older entry when that one is
forced out by the third-frame rule, and is ordered by its key. Every entry
holds its own configuration, antenna enables and subarray fields (masks,
intervals and epochs), taken from the packet that opened it, and completes
against its own enables.

An entry is open until it is complete, times out, is forced out or is closed by a
stop. A closed entry leaves the window when no older entry remains, which pushes
its token (unless it was opened as dropped), moves the high-water mark to its
key and takes its slots from FILL to READY. A closed entry with no open entry
ahead of it is treated as gone in the decision of its cycle, so a packet for
that key, or for an older one, is ``LATE`` exactly as if the token had already
left.

An entry times out ``CLOSE_TIMEOUT`` + 1 cycles after the decision that opened
it. A packet whose decision falls in the cycle of the timeout is ``LATE``. Only
one entry times out per cycle, so every ``FRAME_TIMEOUT`` is its own pulse.

A new 4-bit frame takes the lowest FREE slot. A new 8-bit frame takes the two
lowest FREE slots and is opened as dropped when fewer than two are FREE.

5 Configuration and Commit
==========================

``hx_ingest_config`` holds a low and a high configuration and the commit
time. Each holds the global fields (mode, width, groups, the Walsh fields and
the beam fields),
the antenna enables, the Walsh indices, and the block mask, interval, epoch
and SK values of each subarray. The interval field of
the global configuration is always a copy of subarray 0's interval. A packet
whose t is at or after t_c, in serial order, takes the high configuration,
and every other packet the low one. Without a commit time both are the same.
The unit also keeps the commit time before the newest, which is where the
low configuration begins. A packet before it has no configuration kept, and
its frame has left the window, because a commit is taken only after the
first token at or after the last t_c has left. Such a packet skips the four
configuration checks and is rejected at the header as ``LATE``, after the
``tkeep`` and ``tlast`` checks of its header beat.
The header checks (WIDTH, ANTENNA, GROUP, LENGTH), the payload length, the
slot count and the completeness of a frame all follow that pick. Masks and
intervals do not change how a packet is checked. They are carried to hx_dump.

A commit builds the new high configuration from the old one. The global
fields, the antenna enables and the Walsh indices come from the shadow, each named subarray takes
its shadow mask and interval and toggles its epoch, and every other subarray
keeps its values and epoch. The interval field of ``cfg_shadow`` is therefore
used only when subarray 0 is named. A start takes every shadow value and
toggles all four epochs.

The commit time is the first multiple of 2^m later than the anchor, where m is
the largest interval among the named subarrays, counting the old interval of a
subarray whose old mask holds a block and the new interval of one whose new
mask holds a block. When none of these masks holds a block, m is 0 and t_c is
the frame after the anchor. The anchor is the newest t of any frame opened
since the start, so it is the t_new of the specification.

The events that change the configuration are listed below.

===========================  ==================================================================
Event                        Effect
===========================  ==================================================================
Start                        Low and high become the shadow, every epoch toggles, both t_c cleared,
                             pending commit cancelled, the values in force become the shadow
Commit, no frame opened      Low and high become the new configuration, the named epochs
                             toggle, both t_c are cleared, and ``commit_done`` pulses without
                             ``commit_pending``
Commit, frames opened        Low becomes the old high, high becomes the new configuration,
                             the old t_c becomes the one before the newest, t_c is set as
                             above, ``commit_pending`` rises
Timed commit accepted        As a commit with frames opened, with t_c from ``commit_time``,
                             also when no frame has opened
Timed commit refused         Nothing changes, ``commit_late`` is high with the ack
First token at or after t_c  ``commit_pending`` falls and ``commit_done`` pulses in the cycle
leaves                       after the handshake
Token leaves                 The values in force take its configuration, enables, masks,
                             intervals, Walsh fields and beam fields, and the SK values and
                             Walsh indices of the side that its epochs name
Stop                         Pending commit cancelled, open frames keep their configuration
Commit while pending         Ignored
===========================  ==================================================================

A commit in the cycle of a frame decision resolves one cycle later, so that
t_c counts the frame that the decision opens. The first token at or after t_c
is found by its epochs when it enters the queue and is then counted down to
the queue head, so a token left in the queue from an earlier run cannot end a
commit. Because a commit names at least one subarray, its epochs differ from
those of every frame before t_c.

A timed commit is taken in the cycle after the ``commit`` pulse. Rule 11
refuses it when ``commit_time`` is not a multiple of 2^m, with m as above,
or when a frame has opened since the start and ``commit_time`` is not later
than t_new, in serial order. t_new counts every frame opened up to and
including the cycle in which the commit is taken. Both compares are
registered in the cycle of the pulse, and again in the next cycle when that
cycle holds a frame decision, so that a frame opened there counts. The commit
then resolves in the following cycle, which never holds a decision, and a
header in stage 1 of that cycle already sees the new t_c. The accepted commit
is pending until the first token at or after t_c leaves, as any commit is.
Its t_c - 1 is registered when the commit is taken, so the header compare
uses the same single add as for a resolved commit.

``commit_ack`` pulses once for every commit that hx_ingest takes. The table
below gives the cycle of the ack, counted from the cycle of the ``commit``
pulse.

===================================================  ===========
Commit                                               Ack
===================================================  ===========
Untimed, no frame decision in the pulse cycle        1
Untimed, in a frame decision cycle                   2
Timed, no frame decision in the next cycle           2
Timed, a frame decision in the next cycle            3
===================================================  ===========

A start or stop before the commit resolves cancels it, and no ack follows.
``commit_tc`` is t_c of the newest commit and is valid while
``commit_pending`` is high.

6 Ingest to Frame Buffer Interface
==================================

The signals between the two units are listed below. All are driven from
registers of ``hx_ingest`` except ``slot_free``, which is decoded from the slot
states of ``hx_ftbuf``.

=======================  ======================  ===================================================
Signal                   Width                   Meaning
=======================  ======================  ===================================================
``fill_start``           1                       A frame opens, FREE to FILL
``fill_start_slot``      ``HX_SLOT_W``           Lowest FREE slot
``fill_start_pair``      1                       The frame is 8-bit and takes a second slot
``fill_start_slot2``     ``HX_SLOT_W``           Second lowest FREE slot
``fill_done``            1                       The frame's token enters the queue, FILL to READY
``fill_done_slot``       ``HX_SLOT_W``           First slot of that frame
``fill_done_pair``       1                       The frame is 8-bit
``fill_done_slot2``      ``HX_SLOT_W``           Second slot of that frame
``wr_valid``             1                       Write one payload beat
``wr_slot``              ``HX_SLOT_W``           Slot of the beat (FILL)
``wr_ant``               ``HX_ANT_W``            Antenna
``wr_ch``                ``HX_CH_W``             Channel, b / 8 at 4 bits and b / 16 at 8 bits
``wr_pair``              ``HX_CHUNK_W`` - 1      Word pair, b mod 8 at 4 bits and (b mod 16) mod 8
                                                 at 8 bits
``wr_data``              ``HX_AXIS_W``           Beat, low half the even word, high half the odd one
``slot_free``            ``HX_NUM_SLOTS``        Slot is FREE
``index_wr_valid``       1                       Write the Walsh index entry of a frame's first slot
``index_wr_slot``        ``HX_SLOT_W``           That slot (FILL)
``index_wr_data``        7 x ``NUM_ANT``         Walsh indices of the frame's configuration
=======================  ======================  ===================================================

At 8 bits, payload beat b goes to the first slot when b mod 16 is below 8 and
to the second slot otherwise. A frame decision sees ``slot_free`` of its own
cycle, so a release in the same cycle is seen one cycle later. A payload beat
reaches its macro at the fourth clock edge after the port takes it. A write is
issued only while the packet's frame is open, and only for beats with
``tkeep`` all ones.

The index entry is written in the cycle after the ``fill_start`` that opens
the frame, when the slot is in FILL. Its indices are those of the low or high
configuration, chosen by the frame's epochs in the cycle of the
``fill_start``. No commit resolves between the frame decision and that
cycle, so the pick is the one that the header was checked with. A frame
opened as dropped has no ``fill_start`` and writes no entry.

The bank of a frame is the BANK of the beam fields of its own configuration,
picked with the header like every other field. It is registered with the
frame's ``fill_start`` and stored per slot, for both slots of an 8-bit frame.
``bank_frames[k]`` is registered high in every cycle after one in which a slot
that is not FREE (``slot_free`` low) holds a frame of bank k. Because
``slot_free`` falls only in the cycle after ``fill_start``, the bit is also
set from the frame decision and from the ``fill_start`` themselves, so a frame
of bank k raises ``bank_frames[k]`` in the cycle after its decision and keeps
it until the cycle after its slots are FREE. A STOP written to hx_csr reaches
hx_ingest one cycle later, and the next register write cannot take effect
earlier than two cycles after that, so every frame opened before the STOP is
seen by a window write that follows it. hx_ftbuf keeps an owed slot out of
FREE until hx_beam has released it, so the bit covers the beam pass as well.

7 Spectral-Kurtosis Verdicts
============================

A packet's SK values are picked in stage 1 from the configuration side that
its header checks use. Its block (antenna / 8) is looked up in the four block
masks of that side, and the subarray whose mask holds it gives the enable
(``judge``) and the LOWER and UPPER thresholds. A block in no mask gives
``judge`` low, so the packet passes. The pick is registered with the header
and held in ``packet_sk_reg`` for every payload beat of the packet.

When a packet sets its arrival bit, its slot (the frame's first slot) and
antenna are kept with a pending flag. The verdict clears the flag and, on a
pass, sets the antenna's bit in the valid bitmap of that slot. A fail raises
``sk_flag`` with ``sk_flag_ant`` one cycle later. A packet has at least 33
beats and the latency is 24 cycles, so one pending verdict is enough.

Every slot has a valid bitmap of ``NUM_ANT`` bits. It is cleared in the cycle
of the decision that opens a frame in the slot, together with the window
entry's arrival bitmap, and is written only by verdicts. A verdict therefore
reaches its frame by slot wherever the frame is (open or closed-waiting in the
window, or in the token queue). The token queue does not carry the arrival
bitmap. ``m_tok_mask`` is read from the valid bitmap of the head token's slot,
and ``FRAME_INCOMPLETE`` is still decided from the arrival bitmap when the
token enters the queue.

The head token is held (``m_tok_valid`` low, no pop) while the pending flag is
set and the pending slot equals the head's slot. The stop marker is never
held. The hold and the mask read use only registers (the pending flag and
slot, and the queue head), so ``m_tok_ready`` reaches nothing but the queue's
pop. A slot stays out of FREE until its token has left, so a head token with
the pending slot is always the pending frame.

The values in force for hx_csr (``sk_enable_active``, ``sk_windows_active``)
change with ``sub_blocks_active`` when a token leaves. Tokens do not carry SK
values. A token that leaves belongs either to the low or to the high
configuration, and it belongs to the high one exactly when its epochs equal
those of the high side. A commit is taken only after the first token at or
after the previous t_c has left, and a later frame before that t_c would be
``LATE``, so no token of an older configuration is still queued. Tokens of an
earlier run still queued after a start are the exception (Known Issues), and
``hx_ingest_checker`` checks the values in force against its own record of
both epochs of every subarray (Verification, section 5.3).

8 Spectral-Kurtosis Pipeline
============================

``hx_ingest_sk`` computes the sums S1 and S2 of every channel and polarization
of a packet and compares them with the thresholds of the packet, as section 3.7
of the interface specification defines. It takes one payload beat per cycle
and never stalls. The beat pipeline forms the power of every sample, its
square and the two adder trees of each polarization, and accumulates them over
the 8 beats (4-bit) or 16 beats (8-bit) of a channel. A channel's sums restart
at its first beat, which is found from ``beat_index``, so a packet cut short
leaves nothing behind.

At the last beat of a channel the two polarizations enter one shared
evaluation pipeline in consecutive cycles, polarization 0 straight from the
channel sums and polarization 1 from a channel hold. A channel ends at most
every 8 cycles, so the evaluation is free again long before the next one. The
evaluation squares S1, forms L * S1^2 and U * S1^2 in 64 bits and compares
both with 2^20 * S2. Every multiply is split into partial products with a
register stage of their own, every tree level and accumulator add has its own
stage, and the adds of the products and the 64-bit compares are split at 24 or
32 bits.

8.1 Stages
----------

The stages are listed below. The cycle is counted from the cycle in which the
beat is on the inputs (the cycle of ``beat_end`` for the last beat).

=====  ====================================  ========  ====================================================
Stage  Register                              Cycle     Work
=====  ====================================  ========  ====================================================
B0     ``data_reg``                          1         Input beat
B1     ``power_reg``                         2         64 signed 8 by 8 component squarers shared by both
                                                       widths, power per sample
B2     ``entry1_reg``, ``entry2_reg``        3         P^2 (16 by 16 at 8 bits, 8 by 8 at 4 bits), 16
                                                       entries per polarization, two 4-bit samples added
                                                       per entry
B3     ``level1_s1_reg``, ``_s2_reg``        4         Adder trees, 16 to 8 per polarization
B4     ``level2_s1_reg``, ``_s2_reg``        5         Adder trees, 8 to 4
B5     ``level3_s1_reg``, ``_s2_reg``        6         Adder trees, 4 to 2
B6     ``beat_s1_reg``, ``beat_s2_reg``      7         Beat sums per polarization
B7     ``s1_reg``, ``s2_reg``                8         Channel sums, loaded at a channel's first beat
E1     ``high_high_reg`` and two more        9, 10     Three 12 by 12 partial products of S1, S1 = 0
E2     ``cross_reg``                         10, 11    Cross term and low square
E3     ``square_reg``                        11, 12    S1^2 in 48 bits
E4     ``lower_part_reg``, ``upper_*``       12, 13    Six 16 by 16 partial products of L and U with S1^2
E5     ``lower_sum_reg``, ``upper_*``        13, 14    Low two partial products added
E6     ``lower_product_reg``, ``upper_*``    14, 15    L * S1^2 and U * S1^2 in 64 bits
E7     ``lower_high_above_reg`` and five     15, 16    32-bit half compares with 2^20 * S2
V      ``verdict_*_reg``                     17        Pair vectors and pass, held until the next packet
V      ``verdict_delay_reg``                 17 to 24  Valid pulse delayed to ``HX_SK_LATENCY``
=====  ====================================  ========  ====================================================

The evaluation stages hold polarization 0 in the first cycle given and
polarization 1 in the second. The verdict is complete at cycle 17, and only
the valid pulse is delayed, by eight flops, so ``verdict_valid`` rises
``HX_SK_LATENCY`` (24) cycles after ``beat_end``. The pair vectors and
``verdict_pass`` are loaded at cycle 17 and held until the next packet's
verdict, at least 33 cycles later.

``judge``, ``lower`` and ``upper`` are captured at each channel's last beat
and copied into the channel hold with the channel sums, eight cycles later.
The next capture cannot land before that edge, and the hold is read until the
compare of polarization 1, six cycles after it is loaded, so both always hold
the values of the channel being judged.

8.2 Widths
----------

The widths of the sums are listed below. At 4 bits two samples of one
polarization share an entry, so both widths feed the same 16-entry trees.

==================  ===================  ===================  ===============
Quantity            4-bit                8-bit                Register bits
==================  ===================  ===================  ===============
P                   at most 2^7          at most 2^15         8 or 16
Entry of S1         at most 2^8          at most 2^15         16
Entry of S2         at most 2^15         at most 2^30         31
Beat S1             at most 2^12         at most 2^19         20
Beat S2             at most 2^19         at most 2^34         35
Channel S1          at most 2^15         at most 2^23         24
Channel S2          at most 2^22         at most 2^38         39
S1^2                at most 2^30         at most 2^46         48
L * S1^2, U * S1^2  below 2^46           below 2^62           64
==================  ===================  ===================  ===============

8.3 Resources
-------------

The flops of the pipeline are listed below. They were counted from the
register declarations of ``rtl/hx_ingest_sk.v`` and are the same in both
builds. They are not measured by a make target. In ``make synth`` of the
release 1.2 RTL the pipeline holds the worst setup path group of both builds
at WC: +375.1 ps in the small build (the power stage into ``entry2_reg``) and
+378.7 ps in the large build (from the data register of hx_ingest's write
stage into the power stage), with no negative slack (Build and Test, section
8.5). The largest flop array is ``entry2_reg`` with
992 bits.

==========================================  =====
Group                                       Flops
==========================================  =====
Input beat, beat control and capture        589
Sample power                                512
Power squares (entries)                     1,504
Adder trees                                 1,514
Channel sums and channel hold               269
Evaluation control                          49
S1 squared                                  182
Threshold products                          482
Compares, pair vectors and verdict          63
Total                                       5,164
==========================================  =====

8.4 Bound Checker
-----------------

``hx_ingest_sk_checker`` is bound to every instance of ``hx_ingest_sk`` by
``dv/checkers/hx_ingest_sk_binds.sv``. Its assertions and cover points are
listed below.

======================  ======  ==============================================================
Name                    Kind    Rule
======================  ======  ==============================================================
``a_verdict_latency``   assert  ``verdict_valid`` is high exactly ``HX_SK_LATENCY`` cycles
                                after each ``beat_end`` and in no other cycle
``a_one_pending``       assert  At most one verdict is pending
``a_pass_unjudged``     assert  A packet with ``judge`` low passes
``a_pass_pairs``        assert  A judged packet passes exactly when no pair bit is set
``a_channel_spacing``   assert  Channel ends are at least eight cycles apart
``c_pair_low``          cover   A pair fails the lower threshold
``c_pair_high``         cover   A pair fails the upper threshold
``c_pair_zero``         cover   A pair has S1 = 0
``c_lower_equal``       cover   L * S1^2 equals 2^20 * S2 with S1 above zero
``c_upper_equal``       cover   U * S1^2 equals 2^20 * S2 with S1 above zero
``c_back_to_back``      cover   A payload beat one or two cycles after a packet's last beat
``c_wide_packet``       cover   An 8-bit packet ends
``c_verdict_fail``      cover   A packet fails
======================  ======  ==============================================================


9 Frame Buffer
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

Every slot records whether it belongs to an 8-bit frame and, if so, its
partner slot, both set by ``fill_start``. ``fill_done``, ``acquire`` and
``release`` must name the frame exactly: the pair flag must match, and at 8
bits the second slot must be the partner. The READY queue holds frames by
their first slot in the order of their ``fill_done``, and ``acquire_slot``
must name its head (``ready_head``, valid while ``ready_valid`` is high, with
``ready_pair`` and ``ready_head2`` describing the head frame).

A read is registered in the macro and once more at the output, so ``rd_data``
and ``rd_data_valid`` follow ``rd_valid`` by ``HX_FTBUF_RD_LATENCY`` cycles.

A request against the wrong owner is dropped and raises ``access_error`` one
cycle later. This covers a write outside FILL, a read outside COMPUTE (no
``rd_data_valid`` follows), ``fill_start`` without enough distinct FREE slots,
``fill_done`` outside FILL, an acquire that is not the READY head, a release
outside COMPUTE, and every event that names one slot of an 8-bit frame alone
or a wrong partner. Slot numbers from ``HX_NUM_SLOTS`` up are refused the
same way. ``slot_state`` gives the state of slot s in bits 2s+1:2s.

The Walsh index table holds one entry of 7 x ``NUM_ANT`` bits per slot, each
its own register. An entry is written only while its slot is in FILL and read
only while it is in COMPUTE, and every other index access is refused and
raises ``access_error``. A read registers the slot, selects the entry in the
next cycle and registers it again, so ``index_rd_data`` follows
``index_rd_valid`` by ``HX_FTBUF_RD_LATENCY`` cycles and holds until the next
accepted read. The entry of a slot read in COMPUTE can be rewritten no sooner
than three cycles later (the last release, ``fill_start``, index write), so
the second cycle still selects the entry of the read.

9.1 Owed slots
--------------

An ``acquire`` with ``acquire_beam`` high marks both slots of the frame as
owed to hx_beam. Compute's release of an owed slot leaves it in COMPUTE and
sets its released bit, and ``beam_done`` clears the owed bit. The slot goes
FREE at the clock edge that takes the later of the two releases, so it reads
FREE in the next cycle. Both releases in one cycle free it in the same way. A
slot that is not owed goes FREE at compute's release, as before. The two bits
sit beside the state, whose encoding is unchanged, and the bits of the two
slots of an 8-bit frame change together. The per-slot registers are listed
below.

===================  =====  ====================================================
Register             Width  Meaning
===================  =====  ====================================================
``state_reg[s]``     2      FREE, FILL, READY or COMPUTE (``HX_SLOT_*``)
``owed_reg[s]``      1      Owed to hx_beam, driven on ``slot_owed``
``released_reg[s]``  1      Released by compute while owed
``paired_reg[s]``    1      Slot of an 8-bit frame
``partner_reg[s]``   3      Other slot of that frame
===================  =====  ====================================================

Compute owns a COMPUTE slot until its release, and hx_beam owns it while it
is owed. A compute read, compute index read or compute release of a released
slot is an access error. A beam request (``beam_rd_req`` not zero), a beam
index read or a ``beam_done`` of a slot that is not owed is an access error,
as is a ``beam_done`` that does not name the whole frame. A refused beam
request is never granted. Since an owed slot is not FREE, no ``fill_start``
can take it, and neither its words nor its index entry can be rewritten
before hx_beam has finished.

9.2 Beam read port
------------------

Each cycle hx_beam offers up to two requests of one slot, channel and chunk
pair m, request r for chunk 2m + r of antenna ``beam_rd_ant{r}``. Its word is
in macro {a[5], a[1:0], r} (a[5] in the large build only) at address {a[4:2],
c, m}. A request is free unless ``rd_valid`` is high with ``rd_slot`` equal to
``beam_rd_slot``, ``rd_chunk[0]`` equal to r and, in the large build,
``rd_quad[3]`` equal to a[5], which are exactly the cases in which the compute
read of that cycle uses the macro. The grant follows the table below. It is
formed from the request registers of hx_beam, the read registers of hx_opnet
and the slot's own owed bit, and the macro enable and address are driven from
it in the same cycle, so a macro never serves both readers in one cycle.

======================================  ==================================
Requests made and free                  ``beam_rd_grant``
======================================  ==================================
None, or the slot not owed              00
Only request r                          1 << r
Both                                    1 << ``beam_rd_prefer``
======================================  ==================================

The grant cycle registers the slot and macro of the granted word. In the next
cycle a 256-bit mux over the slot's macros selects it, and the result is
registered once more, so ``beam_rd_data`` and ``beam_rd_data_valid`` follow
the grant by ``HX_FTBUF_RD_LATENCY`` cycles, as a compute read does. The
grant looks at ``rd_valid`` rather than at the accepted compute read, which
keeps the state compare off the grant path and can only refuse more.

The second index port serves hx_beam in the same way as the first serves
hx_opnet. It reads only owed COMPUTE slots, registers the slot and selects
the entry in the next cycle, so ``beam_index_rd_data`` follows
``beam_index_rd_valid`` by ``HX_FTBUF_RD_LATENCY`` cycles and holds until its
next accepted read. Both ports can read one entry in the same cycle.

10 Stop and Reset
=================

``run_stop`` makes the unit stop accepting packets at once. Packets whose header
the port takes in the cycle of ``run_stop`` or later are ``STOPPED_PKT``. The open entries close,
their tokens leave in key order, and the stop marker (``m_tok_stop`` high) is
queued behind them once the window is empty and no decision is pending.
``running`` stays high from ``run_start`` until the marker is queued.
``run_start`` invalidates the high-water mark, the anchor and the candidate set.

Reset clears all control state, empties the token queue, discards a pending
verdict, cancels a pending commit, returns the configuration in force to the
reset values of the registers and returns every slot to FREE with its owed
and released bits clear, so frames in a beam pass are abandoned. The valid
bitmaps are not reset, since each is cleared when a frame opens in its slot. Slot contents are not cleared. A
packet in progress at reset is lost, and the first beat after reset is a
header.

11 Rules Chosen Here
====================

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
* A commit is ignored unless the unit is running, and while another commit is
  pending. Packets before the first start are checked against the reset
  configuration and are ``STOPPED_PKT`` in any case.
* A timed commit is taken in the cycle after its pulse, so a frame opened in
  that cycle counts in t_new (section 5).
* The Walsh indices in force and the index entry of a frame are picked by
  epochs, like the SK values in force. A token of an earlier run still queued
  after a start would pick the start's indices. hx_csr starts only when every
  record is FREE, so no such token remains.
* ``commit_tc`` keeps the last t_c when no commit is pending. hx_csr reads it
  only while ``commit_pending`` is high.
* ``commit_subs`` is used as given. hx_csr never sends an empty set, because
  SUBARRAYS of 0 names all four, and the bound checker fails a commit that
  names none.
* ``bank_frames`` counts a frame from its decision, one cycle before its slot
  leaves FREE, rather than from the slot state alone (section 6). A frame
  opened as dropped holds no slot and never sets it.
* The bank of a slot is kept in a flop per slot, set at ``fill_start``, rather
  than in a count per bank. The OR over six slots is smaller than two
  counters and cannot lose a frame.
* In ``hx_ftbuf``, a compute index read of a slot that compute has released
  is an access error, like a compute read of it, although the slot is still
  in COMPUTE. hx_opnet reads the entry with the frame's first chunk, so this
  never happens in operation.
* ``acquire_beam`` without ``acquire`` is ignored and raises no access error.
  hx_tsched drives it only with ``acquire``, which its bound checker requires.
* A beam request of a slot that is not owed raises ``access_error`` whether or
  not a compute read meets it in that cycle, and is never granted.

12 Resources
============

The storage of the input path is listed below. The figures follow from the
design. Flop counts are not measured by a make target. Stage timing is
measured by ``make synth`` (Build and Test, section 8.5).

===================================  =========  =========
Item                                 Large      Small
===================================  =========  =========
Frame buffer macros (256 x 256)      96         48
Frame buffer capacity                768 KB     384 KB
Token queue entries                  8          8
Token queue width (bits)             207        175
Window entries                       2          2
Valid bitmap flops (6 slots)         384        192
SK value flops (four copies)         528        528
Walsh field flops                    435        435
Walsh index flops, hx_ingest         2,240      1,120
Walsh index table flops, hx_ftbuf    3,584      1,792
Beam read data flops, hx_ftbuf       256        256
===================================  =========  =========

The Walsh field flops are the low, high, held and active copies in
``hx_ingest_config`` (116), the stage 1 register (29), the two window entries
(58) and the eight token queue entries (232). The Walsh index flops of
``hx_ingest`` are the low, high, held and active copies and the registered
index write, five copies of 7 x ``NUM_ANT`` bits. The table is six entries and
the registered outputs of its two read ports, and its largest register is one
entry of 448 bits (large). The beam read port adds a 256-bit output mux over
the slot macros (96 or 48 inputs) ahead of its data register. The largest
flop array of the input path is the token queue, 8 x 207 bits in the large
build.

13 Verification
===============

The unit tests drive ``hx_input_harness`` (both units, with a compute-side read
port) with cocotbext-axi ``AxiStreamSource`` and compare tokens, event pulses,
commit completions and acks, the configuration in force and every slot word
and Walsh index entry of every token with ``dv/tests/ingest_ref.py``, a model
of the ingest and commit rules of the specification. The compute side acquires and releases both slots of an
8-bit frame and reads both. ``hx_ftbuf`` is also tested alone, including a
random sequence of single and paired requests against an ownership model, and
a second one with beams, both releases in any order and the owed bits
compared in every cycle.
Every test has a cycle watchdog, and the monitor fails a test if
``s_axis_tready`` differs from the inverse of reset in any cycle or
``access_error`` rises.

The suites are listed below with their result from ``dv/run_tests.py``, the
runner of ``make test``.

================  =====  ===========================================================
Suite             Tests  Covers
================  =====  ===========================================================
``ingest_large``  57     Complete frames, every header and payload rejection,
``ingest_small``  57     timeout, timeout and stop under a packet, straggler after
                         timeout, duplicate behind an open frame, third frame, drops
                         with tokens or slots held, anchor and quorum, restart with
                         an earlier t, t across 2^32, reset in mid-packet with a
                         header in the first cycle after it, random traffic,
                         two-beat packets at full rate, 8-bit frames and their
                         payload errors, an 8-bit frame with one FREE slot, t_c
                         with frames opened out of order, interval raised and
                         lowered, enable mask and width across t_c, commit while
                         pending, stop and reset cancelling, commit with a token
                         leaving, commit in a decision cycle, commit before any
                         frame, a stuck counter 2^30 ahead at the start, a commit
                         naming subarray 0 only, one moving a block between
                         subarrays 1 and 2, one naming only an empty subarray
                         (m = 0), epochs at a start and at a commit before any
                         frame, SK flags at both widths, SK values by subarray and
                         an SK-only commit, failing verdicts at third-frame,
                         timeout and stop closes, verdicts one cycle before, in
                         and one cycle after each of these closes, SK values in
                         force across a commit, a timed commit accepted and its
                         token boundary, timed commits refused at, before and
                         2^31 after t_new, a timed t_c across 2^32, refusals of a
                         t_c that is not a multiple of 2^m, pending with no frame
                         opened, a frame opened in the cycle of a timed commit and
                         in the next one, a timed commit cancelled by a stop,
                         Walsh values through a start, an at-once and a resolved
                         commit with 8-bit frames, beam fields on both sides of
                         a timed and an untimed t_c and through a commit at
                         once, ``bank_frames`` for an open frame, a queued
                         frame, frames of both banks across a swap and after
                         compute releases them, packets older than the commit
                         time before the newest, untimed and timed
``ftbuf_large``   19     Ownership errors, READY order, release and request in one
``ftbuf_small``   19     cycle, writes and reads every cycle on two slots, reset
                         under reads and writes, paired ownership, random requests,
                         index table writes and reads with their latency, index
                         accesses against the wrong owner, owed slots released by
                         compute first, by hx_beam first and by both in one cycle,
                         owed 8-bit pairs, beam accesses of slots that are not
                         owed, every grant conflict case with the preference,
                         every word of a 4-bit and an 8-bit frame through the
                         beam port under compute reads, the second index port,
                         reset with owed slots and a beam read in flight, random
                         frames with and without beams against an owner model
                         with owed and released bits
================  =====  ===========================================================

Every ingest test also checks the Walsh values. The bench drives random Walsh
fields and indices unless a test sets them, so every index write carries
data. Each token's Walsh fields must equal the model's, the newest index
write to the token's first slot must hold the indices of the frame's
configuration, the compute side reads each frame's entry with its first chunk
read and compares it ``HX_FTBUF_RD_LATENCY`` cycles later, and every index
write must fall in the cycle after a ``fill_start`` of its slot. The number of
``commit_ack`` pulses must equal the commits that the model takes, each one to
three cycles after a ``commit`` pulse, with ``commit_late`` high exactly for
the model's rule 11 refusals. ``walsh_active`` and ``walsh_index_active`` are
compared with the model at the end of every test.

Every ingest test also checks the beam fields and ``bank_frames``. The bench
drives random beam fields (enables, shifts and bank) unless a test sets them,
the model carries them as global fields, and each token's ``m_tok_beam`` and
the final ``beam_active`` must equal the model's. In every cycle the monitor
compares ``bank_frames`` with the ``slot_state`` of the cycle before. A slot
that is not FREE and whose token has left must have the bit of that token's
bank set, and with every slot FREE and no ``fill_start`` in this cycle or the
one before no bit may be set. The ingest checker adds ``a_token_bank`` (a token
at the queue head has its bank's bit set), ``a_bank_frames_reset`` and the
cover point ``c_both_banks``.

With the commit time before the newest kept in ``hx_ingest_config``,
``ingest_large`` and ``ingest_small`` passed 57 of 57 each with the bound
checkers, run with ``dv/run_tests.py --suite 'ingest_*' -j 2``. The two new
tests (``test_commit_old_packets`` and ``test_timed_commit_old_packets``)
failed on the RTL that kept one commit time.

For release 1.4, ``ingest_large`` and ``ingest_small`` passed 55 of 55 each with
the bound checkers enabled, run with ``dv/run_tests.py --suite ingest_small``
and ``--suite ingest_large``. The ``ftbuf`` suites and the top-level suites
were not run for this change. Verilator ``-Wall`` and slang passed on the four
ingest files alone in both builds, and ``verible-verilog-format --verify``
passed on every changed file. ``make lint`` of the top level passed once
hx_xeng connected the new ports of hx_ingest and hx_csr.

For the beam reader of ``hx_ftbuf`` in release 1.4, ``ftbuf_large`` and
``ftbuf_small`` passed 19 of 19 each, and ``ingest_large`` and
``ingest_small`` 55 of 55 each, with bound checkers, run with
``dv/run_tests.py --suite 'ftbuf_*' --suite 'ingest_*' -j 2 --make-jobs 2``
on the merge of the beam reader with the ingest changes above. The input
harness ties the beam inputs of ``hx_ftbuf`` low, so the ingest suites see
the compute side unchanged. ``make lint`` passed on that merge, in which
``hx_xeng`` connects the new ports. The top-level suites were not run.

For release 1.3, ``ingest_large`` and ``ingest_small`` passed 51 of 51 each and
``ftbuf_large`` and ``ftbuf_small`` 9 of 9 each, run with ``dv/run_tests.py
--suite 'ingest_*' --suite 'ftbuf_*' -j 4 --make-jobs 4``. Verilator
``-Wall``, slang and ``verible-verilog-format --verify`` passed on the four
RTL files of the input path in both builds, each run on those files alone.
``make lint`` of the top level was not passed at the time, because other
units had not yet taken their new ports. The ingest checker gained
assertions that every ``commit_ack`` answers a commit taken, that an ack
follows within three cycles unless a start or stop intervenes, that
``commit_late`` comes only with the ack of a timed commit, that a pending
commit time is a multiple of 2^m of its commit, that a pending timed commit
keeps the programmed t_c, and that an index write follows every
``fill_start`` in the next cycle, to the same slot, and never comes without
one. Its SK model applies a timed commit at the ack. It also has cover points
for a timed commit accepted (``c_timed_accepted``), refused as late
(``c_timed_refused_late``), refused as not a multiple of 2^m
(``c_timed_refused_multiple``) and accepted with no frame opened since the
start (``c_timed_pending_no_frame``).

After the subarray fields were added, ``ingest_large`` and ``ingest_small``
passed 35 of 35 each with the bound checkers (``hx_ftbuf_checker``,
``hx_ingest_checker`` and the token handshake checker) enabled, run with
``dv/run_tests.py --suite ingest_small`` and ``--suite ingest_large``. Every
test compares the masks, intervals and epochs of each token with the model, so
the 31 tests that keep the reset configuration check that subarray 0 holds
every block with the interval of ``CONFIG``. The ``ftbuf`` suites were not run
again, because ``hx_ftbuf`` did not change. The ingest checker also requires
the tokens of one run to leave in key order, tokens whose epochs are all
unchanged to carry one configuration, a subarray whose epoch is unchanged to
keep its mask and interval, the interval of the global fields to be subarray
0's, the token masks to be disjoint, every commit to name a subarray, an 8-bit
frame to open on two distinct FREE slots and ``commit_done`` never to pulse
while ``commit_pending`` is high. Verilator ``-Wall``, slang and
``verible-verilog-format --verify`` passed on the three ingest files in both
builds. The top level was not run, because its wiring of the new ports is not
yet in place.

The SK tests enable SK with chosen sample sets (a constant-power tone, full-scale
bursts, a channel and polarization with S1 = 0, and quantized Gaussian noise)
and expect, for each accepted packet, the verdict that the integer rule of the
specification gives on sums computed with NumPy from the packet's own bytes.
The model's tokens then lose the failed antennas from their masks, and the
``sk_flag`` antennas must match the failed packets in order. The other tests
run with every SK enable clear, so every packet passes.

With the spectral-kurtosis changes (and the merged ``hx_ingest_sk``),
``ingest_large`` and ``ingest_small`` passed 39 of 39 each, and ``top_small``
passed 25 of 25, run with ``dv/run_tests.py --suite <suite> -j 2 --make-jobs
2``. ``make lint`` passed. The ingest checker gained five assertions: at most
one verdict pending, each verdict exactly ``HX_SK_LATENCY`` cycles after its
arrival bit, no token passed while its frame's verdict is pending, the
token's valid bitmap within the frame's arrival bitmap at the pop (the
checker keeps the arrival bitmap that each frame had when its token entered
the queue), and the valid bitmap of a window entry's slot within the entry's
arrival bitmap. ``s_axis_tready`` is checked by ``a_tready`` as before.

``dv/formal/hx_ftbuf_own.sby`` proves the ownership properties of
``hx_ftbuf_checker`` by k-induction (depth 7, bitwuzla) on the small build
with one-bit words and two-bit index entries, with every port of both readers
a free input. They state that a write needs FILL and a read COMPUTE,
that every slot step is legal and caused by a request naming its whole frame,
that COMPUTE is entered only from the READY head, that both slots of an 8-bit
frame are always in the same state, that the design's pairs agree with the
pairs the checker records from the fill starts, that a refused request raises
``access_error``, and that the READY queue holds exactly the READY frames,
each once by its first slot. For the Walsh index table they state that an
entry is written only in FILL and read only in COMPUTE, that an entry does
not change while its slot is READY or COMPUTE, that a refused index access
raises ``access_error``, and that the read data is the entry of the read
cycle ``HX_FTBUF_RD_LATENCY`` cycles later. The checker records the pairs
itself, so an event that names one slot of a pair is a refused request.

For the beam reader the checker records the owed and released bits from the
accepted requests. The proof states that an owed slot is never FREE and stays
in COMPUTE, that the design's bits agree with the recorded ones, that a slot
goes FREE exactly at the later of its releases, that compute reads neither a
word nor an index entry of a released slot, that beam reads, beam index reads
and beam releases name owed COMPUTE slots (so no FREE slot is read by either
reader), that the grant is at most one request, only a requested and free
one, one whenever a request is free and the preferred one when both are, that
the macro enables of both readers match the mapping and never share a macro,
that beam data follows the grant by ``HX_FTBUF_RD_LATENCY`` cycles, and that
the second index port returns the entry of its read cycle. Depth 7 lets the
base case reach the release of an owed slot from reset, which the two
deliberate test bugs of ``dv/formal/formal_bugs.tsv`` for ``hx_ftbuf_own``
need. ``sby`` with the command line of ``make formal`` and a prefix of its own
proved it (base case and induction passed) in 45 s for release 1.4, and
``dv/formal/bugs.py ftbuf_grant_ignores_compute ftbuf_owed_slot_freed``
reported both rows caught with a trace from reset, at ``f_grant_allowed`` and
``f_caused_step``. After the merge with the top level, ``make formal`` passed
every job, ``hx_ftbuf_own`` in 58 s. The same properties run as concurrent
assertions in every simulation.

The deliberate test bugs below were each applied to a copy of ``rtl/`` outside
the repository, never to the shipped RTL, and run with ``--rtl-root``.

====  ====================  =========================================  ==============================================
Bug   File                  Change                                     Caught by
====  ====================  =========================================  ==============================================
B1    ``hx_ftbuf.v``        A release need not name the whole frame    ``ftbuf_small::test_pair_ownership``
B2    ``hx_ingest.v``       8-bit beats swap first and second slot     ``ingest_small::test_wide_frames``
B3    ``hx_ingest_config``  t_c from the new interval only             ``ingest_small::test_commit_interval``
B4    ``hx_ingest_config``  A commit in a decision cycle resolves at   ``ingest_small::test_commit_decision_cycle``
                            once, without that frame
B5    ``hx_ingest_window``  Completeness against the packet's enables  ``ingest_small::test_commit_enable_mask``
                            instead of the entry's own
B6    ``hx_ingest_config``  Old intervals of unnamed subarrays         ``ingest_small::test_sub_commit_named``
                            counted in m
B7    ``hx_ingest_config``  Every epoch toggled at a commit            ``ingest_small::test_sub_commit_named``
B8    ``hx_ingest_config``  Interval of ``cfg_shadow`` applied         ``ingest_small::test_sub_commit_move``
                            without subarray 0 named                   (checker ``a_interval_alias``)
B9    ``hx_ingest_config``  New interval counted for an empty new      ``ingest_small::test_sub_commit_empty_named``
                            mask
B10   ``hx_ingest.v``       Valid bit set by a failing verdict         Every ``ingest_small::test_sk_*`` test
B11   ``hx_ingest.v``       Head token never held                      Every ``ingest_small::test_sk_*`` test
                                                                       (checker ``a_sk_token_after_verdict``)
B12   ``hx_ingest.v``       SK values always from the low side         ``ingest_small::test_sk_subarrays_and_commit``
B13   ``hx_ftbuf.v``        Index read data after one cycle            ``ftbuf_small::test_index_table`` (checker
                                                                       ``a_index_data``)
B14   ``hx_ftbuf.v``        Index write not gated by FILL              ``ftbuf_small::test_index_wrong_owner``
                                                                       (checker ``a_index_owned``)
B15   ``hx_ingest_config``  Index entry always from the low side       ``ingest_small::test_timed_commit_accepted``,
                                                                       ``test_timed_pending_no_frame``,
                                                                       ``test_walsh_untimed_commits``
B16   ``hx_ingest.v``       Timed commit resolved as an untimed one    ``ingest_small::test_timed_commit_accepted``
                            (``finding26_timed_commit_resolved``)      (checker ``a_timed_tc``)
B17   ``hx_ingest_config``  A STOP keeps the wait of an untimed        ``ingest_small::test_commit_cancelled_in_wait``
                            commit taken at a frame decision           (checker ``a_ack_owed``).
                                                                       ``test_commit_decision_cycle`` and
                                                                       ``test_timed_commit_cancelled`` pass
B18   ``hx_ingest.v``       ``bank_frames[0]`` without the slots that  ``ingest_small::test_bank_frames``,
                            are not FREE                               ``test_complete_frames`` (bench check)
B19   ``hx_ingest_config``  High beam fields kept at a resolve         ``ingest_small::test_beam_timed_commit``,
                                                                       ``test_beam_untimed_commits``
B20   ``hx_ftbuf.v``        Beam grant ignores the compute read        ``ftbuf_small::test_grant_rule``,
                                                                       ``test_beam_data_4bit`` (checker
                                                                       ``a_grant_allowed``)
====  ====================  =========================================  ==============================================

B1 is caught in simulation by the bound assertion ``a_pair_together``, which
ends the test. On the same copy ``hx_ftbuf_own.sby`` fails induction, and the
same job in bounded mode (depth 8) finds a trace from reset in which one slot
of a pair goes FREE alone. B8 is caught by the bound assertion
``a_interval_alias``. The other bugs fail the named test on its own expected
values. B6 to B9 were run on the revision that added the subarray fields, and
B10 to B12 on the revision that added the valid bitmaps, with the four
``test_sk_*`` tests only. B13 to B16 were run on the release 1.3 RTL, B13 and
B14 with ``ftbuf_small`` and B15 and B16 with ``ingest_small``, B16 with the
``test_timed_*`` tests only. B16 is the deliberate test bug of
``dv/findings/finding26_timed_commit_resolved.patch``, applied with
``dv/findings/apply.py``. The bound assertion ends each of these runs at its
first failure, so the tests after it fail as well. On the copy of B14,
``hx_ftbuf_own.sby`` fails both the base case and induction at
``f_index_owned``. B18 and B19 were run on the release 1.4 RTL with
``ingest_small`` and the named tests only. B20 was run on the release 1.4 RTL with
``ftbuf_small::test_grant_rule`` and ``test_beam_data_4bit`` only. It is the
same change as the formal bug row ``ftbuf_grant_ignores_compute``.
