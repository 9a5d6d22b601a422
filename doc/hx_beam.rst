.. ============================================================================
.. hx_beam.rst : tied-array beamformer datasheet
.. ============================================================================

===============================
Tied-Array Beamformer (hx_beam)
===============================

1 Design
========

``hx_beam`` forms up to four tied-array beams in both polarizations from every
frame that enables one, reading the frame's words once through its own port of
``hx_ftbuf`` while the engines compute the same frame. The behaviour at the
ports and registers is given in the interface specification (sections 4.3,
6.4, 8.11 to 8.13). This section describes the unit's structure.

The unit is a small tree of modules.

========================  ====================================================
Module                    Job
========================  ====================================================
``hx_beam``               Frame queue, pass sequencing and release of the
                          frame's slots
``hx_beam_reader``        Read requests, weight table fills and reads, Walsh
                          signs and blanks, word tags
``hx_beam_mac``           32 lanes by four beams of complex products, two
                          accumulator sets (one per chunk of the pair), the
                          8-bit nibble combine
``hx_beam_weights``       Two weight banks with the window port, the weight
                          generator (phasor table, complex gain products) and
                          the double-buffered channel table
``hx_beam_phasor``        Constant table of the phasors, by quadrant (generated)
``hx_beam_pack``          Reservation and drop decision, header and trailer,
                          beam FIFO and ``m_axis_beam``
``hx_beam_pack_requant``  Shift, rounding, saturation and their count
========================  ====================================================

2 Internal Interfaces
=====================

The interfaces between the modules of the tree are fixed here. Every signal
named *registered* leaves a flop of the module that drives it.

2.1 Channel table (hx_beam to hx_beam_weights)
----------------------------------------------

The channel table has two buffers. Each holds the weights of one channel for
every beam, polarization and antenna. A fill writes one buffer from one bank
and one absolute channel number. It reads the bank entry (b, a) for b = 0 to 3
and a = 0 to ``NUM_ANT`` - 1, one entry per cycle, and forms both polarization
weights of that entry, so a fill writes 4 * ``NUM_ANT`` entries (256 large, 128
small). ``fill_done`` pulses when the last entry can be read, at most
``FILL_LATENCY`` = 16 cycles after the last bank read. The generator has
priority over the window at the bank's port, so a fill is never slowed by the
window. A fill starts only while no fill is busy.

====================  =====  ===========================================================
Signal                Width  Meaning
====================  =====  ===========================================================
``fill_start``        1      Pulse: start a fill
``fill_bank``         1      Bank to read, valid with ``fill_start``
``fill_channel``      10     Absolute channel c = 4g + i, valid with ``fill_start``
``fill_buffer``       1      Buffer to write, valid with ``fill_start``
``fill_busy``         1      Registered: a fill is in progress
``fill_done``         1      Registered pulse: the fill's entries can be read
``table_rd_valid``    1      Read the weights of one antenna
``table_rd_buffer``   1      Buffer
``table_rd_ant``      6      Antenna a
``table_rd_data``     144    Registered, ``TABLE_LATENCY`` = 2 cycles after
                             ``table_rd_valid``: W_b(2a + p) in bits 36b + 18p + 17 :
                             36b + 18p, real part in the low 9 bits, imaginary part in
                             the high 9 bits, two's complement
====================  =====  ===========================================================

A read of a buffer that is being filled returns unknown values, so hx_beam
reads a buffer only after its ``fill_done`` and starts the next fill of that
buffer only after its last read.

2.2 Beats (hx_beam to hx_beam_pack)
-----------------------------------

At the start of every pass hx_beam sends one request with the frame's fields.
hx_beam_pack answers with exactly one registered pulse, ``pkt_grant`` when the
FIFO's free space holds 2 + 64E beats (the space is then reserved) or
``pkt_drop`` otherwise, between one and four cycles after ``pkt_request``. The
sequence number advances with either answer. After a grant, hx_beam sends the
64E data beats of the packet in packet order (4.3) and marks the last one.
hx_beam_pack writes the header, shifts, rounds and saturates every component
of every beat with the shift of its beam, writes each beat and, after the last
one, the trailer. It takes a beat in every cycle and never holds one back.

=====================  ======  ============================================================
Signal                 Width   Meaning
=====================  ======  ============================================================
``pkt_request``        1       Pulse: a pass starts
``pkt_t``              32      t, valid with ``pkt_request``
``pkt_group``          8       g
``pkt_width``          1       Sample width
``pkt_walsh``          29      Walsh fields (``HX_WALSH_W``)
``pkt_beam``           21      Beam fields (``HX_BEAM_W``)
``pkt_mask``           N       Antennas present
``pkt_grant``          1       Registered pulse: the packet's room is reserved
``pkt_drop``           1       Registered pulse: the packet is dropped
``beat_valid``         1       A data beat of the granted packet
``beat_beam``          2       Its beam
``beat_last``          1       The packet's last data beat
``beat_sums``          1472    Exact sums of the beat: component q = 2 (2m + p) + r, for
                               sample m (0 to 15), polarization p and part r (0 real,
                               1 imaginary), in bits 23q + 22 : 23q, two's complement
=====================  ======  ============================================================

hx_beam_pack drives ``m_axis_beam`` and the events ``beam_packet``,
``beam_dropped`` and ``beam_sat_count`` of interface 8.13.

3 Frames and Passes
===================

The work of ``hx_beam`` itself is split into two modules. ``hx_beam`` holds
the frame queue, the pass sequencer and the release, and ``hx_beam_reader``
holds the read requests, the channel table fills and reads, the Walsh signs
and the word tags.

3.1 Frame queue
---------------

The queue has one entry per slot (six) and is written by ``beam_frm_valid``
in hand-off order. An entry holds the frame's slots, t, g, mask, width, Walsh
fields and beam fields. Every queued frame owns a slot that hx_ftbuf cannot
give to another frame, so the queue cannot overflow. Beam enables at or above
the ``BEAMS`` parameter are cleared as a frame leaves the queue, so a layout
run with fewer beams treats them as not enabled in the packet as well. A
frame left with no enabled beam gets a packet of a header and a trailer, and
its pass ends at ``pkt_grant`` as it does at ``pkt_drop``, without reads.

3.2 Pass sequence
-----------------

A pass starts when the queue is not empty, no pass runs and no weight fill is
in flight. The frame is taken from the queue in that cycle (cycle P), and the
pass starts in cycle P + 1. The events of a pass are listed below.

=============================  ============================================================
Cycle                          Event
=============================  ============================================================
P + 1 (pass start)             ``pkt_request``, ``fill_start`` of channel 0 into buffer 0,
                               ``beam_index_rd_valid`` for the frame's first slot
P + 4                          The Walsh index entry is registered
Answer (P + 2 to P + 5)        ``pkt_drop``: ``beam_done_valid`` in the next cycle, and
                               the pass ends. ``pkt_grant``: the reads may start
``fill_done`` + 2              First read requests of the pass (chunk pair 0 of channel 0)
Last beat + 1                  ``beam_done_valid`` with the frame's slots
=============================  ============================================================

A dropped frame's first fill keeps running after the release, so the next
pass waits for it. The reads never wait for ``m_axis_beam``, because
hx_beam_pack reserved the packet's room and takes a beat in every cycle.

4 Reads
=======

4.1 Pair order
--------------

A pass reads channel 0 to 3 in turn and, within a channel, one chunk pair
(2m, 2m + 1) after the other. Every antenna 0 to ``NUM_ANT`` - 1 of both
chunks of a pair is read before the next pair starts. The pairs of a channel
are listed below.

==========  =================  =======================================  ==================
Width       Pairs per channel  Slot of pair m                           ``beam_rd_pair``
==========  =================  =======================================  ==================
4 bits      8                  ``beam_frm_slot``                        m
8 bits      16                 ``beam_frm_slot`` for m < 8, else        m mod 8
                               ``beam_frm_slot2``
==========  =================  =======================================  ==================

At 8 bits pair m holds 8-bit chunks 2m and 2m + 1, the times 16m to 16m + 15
of the channel, so a pair is one output block at either width.

4.2 Requests
------------

The request registers hold the pair, the slot, the channel, the next antenna
of each chunk and the preference. Bit c of ``beam_rd_req`` is set while chunk
2m + c has reads left. The grant only advances these registers and loads the
first word tag, so it reaches no adder and no other unit. The preference
names the chunk with more reads left and alternates between the two on a tie.
The compares behind it are formed from the registers for each of the three
grant outcomes and selected by the grant.

The next pair's requests follow the last grant of a pair in the next cycle.
At the end of a channel this holds only when the next channel's table is
ready, and otherwise the requests resume in the cycle after its
``fill_done``.

4.3 Channel table
-----------------

Channel i of the pass uses table buffer i mod 2. The fill of channel 0 starts
at the pass start, and the fill of channel i + 1 is requested when the first
pair of channel i starts. It is issued once no fill is busy and the first word
tag holds no read of its buffer, so it starts one cycle after the last table
read of channel i - 1 at the earliest. A buffer is marked ready by the
``fill_done`` of its fill and not ready when its channel's last pair has been
granted. A fill of channel i + 1 takes 4 ``NUM_ANT`` cycles and its latency,
and channel i takes at least 16 ``NUM_ANT`` cycles, so in practice the reads
never wait at a channel change.

5 Word Pipeline
===============

Each granted word passes the stages below, counted from its grant in cycle
G. The weights of the word's antenna are read from the table in cycle G + 1
and arrive with the word at the operand stage, because the table and the
frame buffer have the same latency of two cycles.

==========  =================  ================================================================
Register    Cycle loaded       Contents
==========  =================  ================================================================
Tag 1       G + 1              Chunk, antenna, first and last antenna, final pair, table buffer;
                               the table read leaves from it
Tag 2       G + 2              Antenna present (mask bit), Walsh index of the antenna
Sign        G + 3              The word, the sign and blank bit of each of its times
Operand     G + 4              32 lanes of 5-bit operands, the 144-bit weights
Product     G + 5              Four 5 by 9 bit products per lane and beam
Combine     G + 6              Complex product per lane and beam (15-bit parts)
Accumulate  G + 7              23-bit sums of the chunk's set
Hold        G + 8              Copy of a finished set
==========  =================  ================================================================

6 Walsh Signs
=============

At 4 bits a word holds the times 16u to 16u + 15 of chunk u, and at 8 bits
the times 8k to 8k + 7 of chunk k. Every word of a chunk shares these times,
so the step and blank bit of each time are formed once per pair. In the
pair's first request cycle the phase of each chunk's first time,
(256 t + k0 + OFFSET) mod 2^16, is registered. In the next cycle the step
(phase >> p) mod 128 and the blank bit (phase mod 2^p < B) of each of the 16
times of both chunks are registered, into one of two sets that alternate by
pair, so the last words of a pair keep their steps while the next pair's are
formed. With ENABLE clear the steps and blank bits are zero. The sign stage
forms the parity of (index AND step) for each time of the word.

7 Lanes and Arithmetic
======================

The lanes of a word are assigned as below. Each lane is one 5-bit complex
operand. Its polarization selects the weight of each beam.

==========  ============================================  ===============  ==================
Width       Lane l                                        Polarization     Operand parts
==========  ============================================  ===============  ==================
4 bits      Byte l, time l / 2                            l mod 2          Signed nibbles
8 bits      l = 2 (2m + p) + n, time m, bytes 4m + 2p     p                n = 0 high nibble,
            (real) and 4m + 2p + 1 (imaginary)                             signed; n = 1 low
                                                                           nibble, unsigned
==========  ============================================  ===============  ==================

A negative antenna's parts are negated and a blanked time's parts are zero,
as in hx_opnet. The operand and weight registers load only with a word of a
present antenna, so the multiplier operands hold while absent antennas are
read. The accumulate stage adds nothing for such a word, and the first word
of a chunk (antenna 0, present or not) loads its set, so no set is cleared
between pairs. The widths are listed below.

======================  ===========  ==============================================
Value                   Width        Range
======================  ===========  ==============================================
Operand part            5            -15 to 15 (-8 to 8 at 4 bits)
Weight part             9            -254 to 254
Real product            14           at most 3,810 in magnitude
Complex product part    15           at most 7,620 in magnitude
Sum                     23           below 2^22 in magnitude, also for 16 h + l
======================  ===========  ==============================================

8 Pair Hazard and Holding Registers
===================================

The next pair's first word reaches the accumulators one cycle after the
finished pair's last word, while the finished pair's beats leave at one per
cycle (up to eight at 4 bits). Each accumulator set is therefore copied into
a holding register in the cycle after its last word, and the beats leave from
the holding registers. The reads never stall for the hazard. At 8 bits the
copy combines the nibble lanes, so holding component 2j + r (j = 2m + p) is
16 times lane 2j plus lane 2j + 1, part r.

The copy costs a second 128 complex 23-bit registers per set (11,776 flops in
all). A stall of the next pair until the beats have left would cost up to
eight cycles per pair, 256 cycles per pass at 4 bits, which the pass budget
does not hold. A holding register is written again at the earliest
``NUM_ANT`` cycles after its beats started, so its beats have always left.

9 Beats
=======

Once both sets of a pair are held, the beats leave one per cycle in packet
order. At 4 bits these are the enabled beams of chunk 2m, then those of
chunk 2m + 1 (blocks 2m and 2m + 1). At 8 bits there is one beat per enabled
beam, with samples 0 to 7 from the even set and 8 to 15 from the odd set.
``beat_sums`` component q = 2 (2m + p) + r is the exact sum of sample m,
polarization p, part r. ``beat_last`` marks the last beat of the last pair of
channel 3.

10 Pass Budget
==============

A pass from its start to ``beam_done_valid`` takes the fill of channel 0, the
reads of the pairs and a fixed tail, as listed below with A = ``NUM_ANT``.

===================================  =====================================================
Part                                 Cycles
===================================  =====================================================
First fill                           At most 4A + 16 (``FILL_LATENCY``, 2.1)
Fill done to the first request       2
Reads of a pair                      2A when a request is always granted, at most 2A + 16
                                     (4 bits) or 2A + 32 (8 bits) by the interface
Last grant to the release            18 at 4 bits and 14 at 8 bits with four beams (7
                                     to the last sum, 1 to the holding registers, 2 to
                                     the first beat, then the beats and 1 to the release)
===================================  =====================================================

The table of interface 6.4 holds 4A for the first fill and the pairs' bound
and nothing else, so the fixed parts (at most 36 cycles at 4 bits and 32 at 8
bits) fit only while the tails of the pairs sum to at least that much less
than their bound. Note that a pair reaches its bound only when one chunk parity is blocked for a whole
run of compute reads at the pair's end. The passes measured by the unit bench
(``make test``, suites ``hx_beam_large`` and ``hx_beam_small``) are listed
below, with the compute read pattern of each test.

=========================  =======================  =====  =============  ======
Test                       Compute reads            Build  Pass, cycles   Budget
=========================  =======================  =====  =============  ======
``test_random_4bit``       75 %, runs of 16         Large  4,387 / 4,381  4,864
``test_extremes``, 4 bits  every cycle, runs of 16  Large  4,387          4,864
``test_random_8bit``       every cycle, runs of 32  Large  8,470          10,496
``test_extremes``, 8 bits  every cycle, runs of 16  Large  8,475          10,496
``test_random_4bit``       75 %, runs of 16         Small  2,247 / 2,284  2,688
``test_extremes``, 4 bits  every cycle, runs of 16  Small  2,204          2,688
``test_random_8bit``       every cycle, runs of 32  Small  4,247          6,272
``test_extremes``, 8 bits  every cycle, runs of 16  Small  4,249          6,272
=========================  =======================  =====  =============  ======

11 Reset
========

Every control register is reset: the queue pointers and count, the pass
state, the request, fill and pair registers, the tag valids and the beat
sequencer. A pass in progress is abandoned, with hx_ftbuf and
hx_beam_weights reset in the same cycle. ``beam_rd_req``,
``beam_index_rd_valid`` and ``beam_done_valid`` are gated by ``rst``, so they
are low from the first reset edge. The data registers (frame fields, words,
operands, products, sums) are not reset, because every one of them is written
before it is used.

12 Weights and Packets
======================

12.1 Weight banks and the window
--------------------------------

Each of the two banks in ``hx_beam_weights`` is a gains store of 32-bit words
({Y im, Y re, X im, X re}) and a slope store of 16-bit words, both with one
entry per beam and antenna at address b * ``NUM_ANT`` + a. The stores are
separate because the platform's single-port macros have no write mask. The
sizes and their storage are listed below for four beams.

=============  ===============  ============  ================================
Store          Large build      Small build   Storage
=============  ===============  ============  ================================
Gains, a bank  256 x 32 bits    128 x 32      Macro (large), flops (small)
Slope, a bank  256 x 16 bits    128 x 16      Flops (4,096 bits or less)
=============  ===============  ============  ================================

A window access is issued in the first cycle in which ``win_valid`` is high,
unless the weight fill reads the same bank in that cycle. The fill keeps the
port of its bank for the whole read phase of a fill, one entry per cycle, and
a window access to that bank waits until the read phase ends. An access to
the other bank is issued at once. ``win_done`` and ``win_rdata`` follow two
cycles after the issue. A slope reads back with bits 31:16 zero, and a write
stores only bits 15:0 of a slope word. The window can issue at most one access
in three cycles, because the next access is offered after ``win_done``. The
banks are not reset.

12.2 Weight generator
---------------------

``fill_start`` is taken only while ``fill_busy`` is low. ``fill_busy`` is high
from the cycle after ``fill_start`` to the cycle before ``fill_done``, so a new
fill can start in the cycle of ``fill_done``. The fill reads entry (b, a) in the
order b, then a, one per cycle from the cycle after ``fill_start``, and each
entry passes through the stages below. Both polarizations of an entry share one
phasor lookup, because the slope belongs to the antenna.

=====  ======================================================================
Stage  Work
=====  ======================================================================
0      Bank output valid (macro or flop read)
1      Bank output registered, after the 2-to-1 bank select
2      Partial products of theta: D * c[4:0] (16 bits kept) and
       D * c[9:5] (11 bits kept)
3      theta = low + (high << 5) mod 2^16, index j = theta[15:6]
4      Phasor lookup (``hx_beam_phasor``, registered)
5      Eight 8 x 8 signed products, X and Y
6      Complex sums (17 bits)
7      (P + 64 - [P < 0]) >>> 7, which is rnd(P / 128) with ties away from zero
8      Write of the entry's 36 bits into the channel table
=====  ======================================================================

``fill_done`` is asserted nine cycles after the last bank read, within the
``FILL_LATENCY`` of 16. A fill of four beams takes 4 * ``NUM_ANT`` + 9 cycles
from ``fill_start`` to ``fill_done`` (265 large, 137 small).

The phasor table is generated by ``sw/gen_phasor.py`` from the definition in
interface 6.4 with NumPy. The generator stops with an error if a part lies
within 10^-6 of a rounding tie, and ``--check`` compares the committed
``rtl/hx_beam_phasor.v`` with what it would write.

12.3 Channel table
------------------

The table is one ``hx_ram_1r1w`` per beam, 2 * ``NUM_ANT`` entries of 36 bits
with the buffer as the top address bit (a 32x46 regfile macro tiling in the
large build, flops in the small build). A read of all beams of one antenna is
issued with ``table_rd_valid``, and ``table_rd_data`` is registered one cycle
after the RAM output, two cycles after the read.

12.4 Packet reservation
-----------------------

``hx_beam_pack`` counts the *committed* beats: those reserved and not yet
written, those in the FIFO, and those in the two output stages, up to the
cycle after they are taken on ``m_axis_beam``. A request is taken into
registers with its length 2 + 64E. In the next cycle it is granted when the
committed count plus the length is at most 516, and dropped otherwise, so the
answer is visible two cycles after ``pkt_request``. The header registers hold
one packet, so a request waits while the previous header is not yet written
(the trailer before it still in flight). Only the request after a packet
without data beats can meet such a header, when that packet was granted within
a few cycles of the last data beat before it, and the answer then comes at
most four cycles after the request. A request can be made in the
cycle of the previous answer, and must not be made before the last data beat
of a granted packet. The first data beat can be sent in the cycle of
``pkt_grant``.

12.5 Requantization
-------------------

Every data beat passes through the four registered stages of
``hx_beam_pack_requant`` listed below, and it is written to the FIFO four
cycles after it is taken.

=====  ======================================================================
Stage  Work
=====  ======================================================================
1      Beat registered, with the SHIFT S of its beam
2      Bias added: 2^(S-1) - [v < 0] for S of 1 to 15, nothing for S = 0
       (24 bits)
3      Arithmetic shift right by S, clamp to -127 to 127, saturation flag
4      Count of the 64 saturation flags (adder tree)
=====  ======================================================================

The bias and the arithmetic shift give sign(v) * floor((abs(v) + 2^(S-1)) /
2^S) of interface 6.4. ``beam_sat_count`` is the beat's count of saturated
components in the cycle of the write, and zero in every other cycle. Each beam's saturation count for the trailer is a 13-bit
sum (a beam has at most 64 beats of 64 components), cleared when the header is
written.

12.6 Beam FIFO and output
-------------------------

Beats are written into the FIFO in packet order: the header as soon as the
previous trailer is written, each data beat four cycles after it is taken, and
the trailer in the cycle after the last data beat. Data beats have priority at
the write port and are never held. The FIFO is 516 words of 512 bits on
``hx_ram_1r1w`` (regfile macros) beside a 516 x 1 flop array of ``tlast``
bits. A read is issued when the landing queue (four entries of ``hx_fifo``) has
room for it and for the read in flight, and the queue feeds ``hx_reg_slice``,
whose registers drive ``m_axis_beam``. ``beam_packet`` is registered from the
transfer of a beat with ``tlast``, and ``beam_dropped`` is the ``pkt_drop``
register.

12.7 Fewer beams
----------------

With ``BEAMS`` below four, the table and packet formats of four beams are kept
and beams at or above ``BEAMS`` are never enabled. The banks hold ``BEAMS`` *
``NUM_ANT`` entries, a fill reads only those, and the table reads zero weights
for the other beams. A window write to such a beam is accepted with no effect,
and a read returns zero. ``hx_beam_pack`` clears their enable bits in the
request, so they are absent from ENABLE, BEATS and the beat count. A frame that
enables only such beams gives a packet of a header and a trailer.

12.8 Verification
-----------------

The unit benches compute every expected value with NumPy from interface 6.4.
They are run with ``python3 dv/run_tests.py --suite 'hx_beam_weights_*' --suite
'hx_beam_pack_*'``, and ``hx_beam_pack_checker`` is bound in every suite. The
suites are listed below.

================================  ========================================================
Suite                             Build and tests
================================  ========================================================
``hx_beam_weights_large``         64 antennas, four beams, macros: fills with random and
                                  extreme gains and slopes (-128 parts, slope 0xFFFF,
                                  c = 0 and 1023), every phasor entry through gains of
                                  -128 and -128j, a table read during a fill of the other
                                  buffer, window read-back, window accesses offered at
                                  four points of a fill, reset in mid-fill
``hx_beam_weights_small``         32 antennas, four beams, flops: the same tests
``hx_beam_weights_three_beams``   32 antennas, three beams: the same tests
``hx_beam_pack_large``            64 antennas, four beams, macros: ties at every shift
                                  from 0 to 15, -2^22 and saturation of both signs,
                                  back-to-back packets, random backpressure and beat gaps,
                                  drops with a held sink, a packet that fills the 516
                                  beats exactly and one beat more, reset with a packet in
                                  the FIFO
``hx_beam_pack_small``            32 antennas, four beams, flops: the same tests
``hx_beam_pack_two_beams``        32 antennas, two beams: absent beams down to a
                                  two-beat packet, back-to-back packets
================================  ========================================================

The cover points of ``hx_beam_pack_checker`` are listed below. Each is hit by
the ``hx_beam_pack`` suites.

==============================  ==============================================
Cover point                     Event
==============================  ==============================================
``c_drop``                      A packet is dropped
``c_fifo_full``                 516 beats are committed
``c_request_at_answer``         A request in the cycle of the previous answer
``c_answer_after_header_wait``  An answer more than two cycles after its request
``c_packet_without_data``       A packet of two beats is granted
``c_port_stall``                A beat is offered and not taken
``c_landing_full``              The landing queue is full
==============================  ==============================================

The results of ``python3 dv/run_tests.py --suite 'hx_beam_weights_*' --suite
'hx_beam_pack_*'`` on this release are listed below.

===============================  =====  ======  ======
Suite                            Tests  Passed  Failed
===============================  =====  ======  ======
``hx_beam_weights_large``        5      5       0
``hx_beam_weights_small``        5      5       0
``hx_beam_weights_three_beams``  5      5       0
``hx_beam_pack_large``           6      6       0
``hx_beam_pack_small``           6      6       0
``hx_beam_pack_two_beams``       2      2       0
===============================  =====  ======  ======

No bound checker covers the window and fill handshakes of
``hx_beam_weights``. The timing of the stages above has not been measured,
because no synthesis was run for these modules.


13 Verification
===============

``hx_beam_checker`` is bound to ``hx_beam`` and runs in every simulation. It
keeps its own copy of the frame queue. Its assertions are listed below.

=============================  =================================================================
Assertion                      Rule
=============================  =================================================================
``a_queue_overflow``           No hand-off into a full queue
``a_queue_count``              The queue holds the frames handed off and not yet started
``a_pass_order``               A pass starts with a queued frame and only while no pass runs
``a_one_answer``               One ``pkt_grant`` or ``pkt_drop`` per pass
``a_beat_granted``             No beat while no packet is granted
``a_last_after_reads``         The last beat follows the last grant of the pass
``a_grant_onehot``             ``beam_rd_grant`` is at most one-hot
``a_grant_requested``          A grant names a requested chunk
``a_read_own_slot``            Requests name a slot of the pass's frame, inside a granted packet
``a_index_own_slot``           The index read names the oldest frame's first slot at the pass
                               start
``a_data_tagged``              ``beam_rd_data_valid`` matches the word tags
``a_done_once``                One release per pass, after its answer
``a_done_after_last``          No release while the packet has beats left
``a_done_slots``               The release names the slots and width of the oldest frame
                               handed off, so passes run in hand-off order
``a_pass_budget``              A pass ends within the budget of its build and width
``a_ports_quiet_in_reset``     No request, index read or release in reset
``a_packet_quiet_in_reset``    No packet request or beat from the second reset edge
=============================  =================================================================

The unit bench (``dv/tests/test_hx_beam.py``, harness
``dv/tests/hx_beam_harness.v``) runs ``hx_beam`` with hx_beam_weights and
hx_beam_pack. A behavioral frame buffer answers the read port with the grant
rule of interface 8.12 against a seeded pseudo-random compute read pattern,
in runs of one chunk parity, with an adjustable share of cycles and of reads
on the beam's slot. The expected beams are computed in the test from
interface 6.4 with NumPy: the phasor table from its formula, the weights with
ties away from zero, the Walsh signs from a Sylvester Hadamard matrix and the
sums with einsum. Every test compares the exact sums at the beat input of
hx_beam_pack and every packet on ``m_axis_beam`` (header, data, trailer and
saturation counts), and checks each pass against its budget. The suites
``hx_beam_large`` and ``hx_beam_small`` run every test, and
``hx_beam_two_beams`` runs ``test_random_4bit`` and ``test_high_beams`` on
the small build with ``BEAMS`` = 2, where the frames' enables of beams 2 and
3 are cleared. The tests are listed below.

==========================  ===========================================================================
Test                        Case
==========================  ===========================================================================
``test_random_4bit``        Two queued 4-bit frames from both banks, Walsh p = 3, B = 1 with an offset
                            near the wrap and p = 0, absent antennas (the first and the last among
                            them), three and four beams, sink ready half the time
``test_random_8bit``        An 8-bit frame over two slots, beams 0 and 2, Walsh p = 1, B = 1, absent
                            antennas (antenna 0 among them), a compute read in every cycle
``test_extremes``           Samples of -8 - 8j and -128 - 128j with gains of -128 - 128j, negated on
                            odd steps for half the antennas, shifts 0, 8, 12 and 15, saturation
``test_high_beams``         A frame of beams 2 and 3 and one of beam 1 alone; with two beams built
                            the first is a packet of a header and a trailer
``test_drop_when_held``     Sink held: six frames handed off back to back, two packets fill the
                            FIFO, the other four are dropped and released at once, and a seventh
                            frame wraps the queue and shows the sequence gap
``test_reset_mid_pass``     Reset in mid-pass, and a frame (Walsh p = 8, B = 255) handed off in the
                            first cycle after reset
==========================  ===========================================================================

The results of ``python3 dv/run_tests.py --suite 'hx_beam_*'`` on this
release are listed below.

=====================  =====  ======  ======
Suite                  Tests  Passed  Failed
=====================  =====  ======  ======
``hx_beam_large``      6      6       0
``hx_beam_small``      6      6       0
``hx_beam_two_beams``  2      2       0
=====================  =====  ======  ======

Line and branch coverage of the unit's own modules was measured with
``python3 dv/run_tests.py --suite hx_beam_large --suite hx_beam_small
--coverage`` and ``verilator_coverage``, over the points that Verilator
places in these files. ``make coverage`` does not yet list ``hx_beam`` among
its units. The figures are listed below.

======================  ==========  ===========
Module                  Lines       Branches
======================  ==========  ===========
``hx_beam``             58 of 58    24 of 24
``hx_beam_reader``      174 of 174  95 of 95
``hx_beam_mac``         124 of 124  69 of 69
======================  ==========  ===========

14 Known Limitations
====================

The limitations found so far are listed below.

* The fixed parts of a pass (section 10) are not in the budget of interface
  6.4. A compute read pattern that gave every pair its longest tail would
  make a pass up to 36 cycles longer than the budget. Every pass measured by
  the unit bench is at least 404 cycles below its budget, and no test drives
  hx_opnet's own read pattern against hx_beam.
* No top-level test of the beam path existed when these results were
  taken, so the hand-off from hx_tsched, the real hx_ftbuf port and the
  window accesses of hx_csr have not been run against ``hx_beam``.
