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
