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

======================  ====================================================
Module                  Job
======================  ====================================================
``hx_beam``             Frame queue, pass sequencing, read requests, Walsh
                        signs and blanks, weight table reads, release of
                        the frame's slots
``hx_beam_mac``         32 lanes by four beams of complex products, two
                        accumulator sets (one per chunk of the pair), the
                        8-bit nibble combine
``hx_beam_weights``     Two weight banks with the window port, the weight
                        generator (phasor table, complex gain products) and
                        the double-buffered channel table
``hx_beam_phasor``      Constant table of the 1,024 phasors (generated)
``hx_beam_pack``        Reservation and drop decision, requantization,
                        header and trailer, beam FIFO and ``m_axis_beam``
======================  ====================================================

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

4 Weights and Packets
=====================

4.1 Weight banks and the window
-------------------------------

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

4.2 Weight generator
--------------------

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

4.3 Channel table
-----------------

The table is one ``hx_ram_1r1w`` per beam, 2 * ``NUM_ANT`` entries of 36 bits
with the buffer as the top address bit (a 32x46 regfile macro tiling in the
large build, flops in the small build). A read of all beams of one antenna is
issued with ``table_rd_valid``, and ``table_rd_data`` is registered one cycle
after the RAM output, two cycles after the read.

4.4 Packet reservation
----------------------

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

4.5 Requantization
------------------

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

4.6 Beam FIFO and output
------------------------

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

4.7 Fewer beams
---------------

With ``BEAMS`` below four, the table and packet formats of four beams are kept
and beams at or above ``BEAMS`` are never enabled. The banks hold ``BEAMS`` *
``NUM_ANT`` entries, a fill reads only those, and the table reads zero weights
for the other beams. A window write to such a beam is accepted with no effect,
and a read returns zero. ``hx_beam_pack`` clears their enable bits in the
request, so they are absent from ENABLE, BEATS and the beat count. A frame that
enables only such beams gives a packet of a header and a trailer.

4.8 Verification
----------------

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
