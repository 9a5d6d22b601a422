.. ============================================================================
.. interface.rst : ports, formats, registers and behaviour of hx_xeng
.. ============================================================================

=====================================
Holbrook-XENG Interface Specification
=====================================

1 Design
========

Holbrook-XENG (``hx_xeng``) is the X-engine of an FX correlator. Antenna
packets arrive on a 512-bit AXI4-Stream port and are corner-turned into a frame
buffer. Tile engines form the complex products of every signal pair for one
channel at a time, and a long-term accumulator adds each finished tile-channel
into 2x32-bit words in external memory over an AXI4 master port. The array
can be split into up to four subarrays, each with its own integration interval
and boundaries, and each subarray alternates between two regions of its own,
one in each half of the memory area. Finished integrations leave on a 512-bit
AXI4-Stream port as data packets followed by weight packets. Software controls
the block through an AXI4-Lite slave. Ingest judges every packet by the
spectral kurtosis of its channels, and an antenna whose packet fails is left
out of that frame as an absent antenna is. The samples of each antenna can be
demodulated by a Walsh phase-switch function of its own before they are
correlated (6.3). Up to four tied-array beams are formed from every frame in
the frame buffer and leave on a third 512-bit AXI4-Stream port (6.4), without
changing the correlator's compute, memory traffic or output.

The whole block runs on one clock (``clk``, 480 MHz) with one reset
(``rst_n``). This document gives everything that is visible at the ports and
registers, and the interfaces between the units. Values that verification
needs are given once, here. The shared widths, field positions and codes are in
the include file ``rtl/hx_defs.vh``, named ``HX_*``.

1.1 Builds
----------

Two builds are shipped from one top level. The build is chosen by the file
list (``rtl/hx_xeng_large.f`` or ``rtl/hx_xeng_small.f``), which defines
``HX_BUILD_LARGE`` or ``HX_BUILD_SMALL``. The top-level parameters
``NUM_ANT`` and ``NUM_ENG`` take their defaults from that define, and any other
pair stops elaboration.

The build figures are listed below.

=====================================  =========  =========
Figure                                 Large      Small
=====================================  =========  =========
``NUM_ANT`` (antennas)                 64         32
Signals (2 polarizations each)         128        64
``NUM_ENG`` (tile engines)             4          1
Tiles, full polarization (T)           36         10
Tiles, parallel hand (T)               20         6
Rounds per frame, full polarization    9          10
Blocks of 8 antennas (``NUM_BLOCKS``)  8          4
Block pairs, one weight square each    36         10
Frame buffer slots                     6          6
Slot size                              128 KB     64 KB
=====================================  =========  =========

1.2 Terms
---------

A *frame* is 4 channels by 256 time samples of every antenna. Channel group
``g`` holds channels 4g to 4g+3, and ``G`` groups (1 to 256) are active. A frame
is identified by its key (t, g), where t is the 32-bit time frame index.

Time indices are compared in serial-number arithmetic modulo 2^32: t1 is later
than t0 when (t1 - t0) mod 2^32 lies in 1 to 2^31-1. A difference of exactly
2^31 is neither later nor earlier, and is treated as not later. Key (t1, g1) is
later than key (t0, g0) when t1 is later than t0, or t1 equals t0 and g1 > g0.
Every comparison of t in the block uses this rule.

An *integration* covers 2^n consecutive time indices (n = 0 to 10) of every
active group, aligned so that its index I = t >> n is the same for all of its
frames.

A *block* is 8 antennas (16 signals), so block b holds antennas 8b to 8b+7 and
is the full-polarization tile block b. A *subarray* s (0 to 3 in both builds)
is a set of blocks, given by its 8-bit block mask M_s, with its own interval
n_s. The masks of the four subarrays are disjoint. A tile belongs to subarray
s when every block of its row and column signals is in M_s, and a tile that
belongs to no subarray is *skipped*. A *half* is one of the two parts of the
memory area, at ``REGION0_BASE`` (half 0) or ``REGION1_BASE`` (half 1). A
*record* is one subarray's integration in one half. There are eight records,
numbered r = 2s + h, and a *region* is the set of words that the tiles of one
record's subarray take in its half.

2 Ports
=======

All ports are synchronous to ``clk``. Signals named ``*_tready``, ``*ready``
and ``*valid`` follow the AXI handshake: a transfer happens on a rising edge at
which both valid and ready are high, and a valid, once raised, stays high with
its payload unchanged until the transfer.

Every output is driven from a register, so no input reaches an output in the
same cycle. The one exception is ``rst_n``, which gates the valids and readies
of every port (7.1). ``make elab`` checks this on both builds.

2.1 Clock, reset and interrupt
------------------------------

===========  ===  =====  =======================================================
Port         Dir  Width  Description
===========  ===  =====  =======================================================
``clk``      in   1      Block clock, 480 MHz
``rst_n``    in   1      Reset, active low. Asserted asynchronously, released
                         through a synchronizer and per-unit copies (7.1)
``irq``      out  1      Interrupt, active high, level (section 5.5)
===========  ===  =====  =======================================================

2.2 Input stream ``s_axis``
---------------------------

==================  ===  =====  ==================================================
Port                Dir  Width  Description
==================  ===  =====  ==================================================
``s_axis_tdata``    in   512    Packet beat; byte k is ``tdata[8k+7:8k]``
``s_axis_tkeep``    in   64     Must be all ones on every beat
``s_axis_tlast``    in   1      Last beat of a packet
``s_axis_tvalid``   in   1      Beat valid
``s_axis_tready``   out  1      High in every cycle outside reset
==================  ===  =====  ==================================================

``s_axis_tready`` is low only while the block is in reset, so the port accepts
one beat every cycle. Packets that cannot be used are discarded and counted
(section 3.3).

2.3 Output stream ``m_axis``
----------------------------

==================  ===  =====  ==================================================
Port                Dir  Width  Description
==================  ===  =====  ==================================================
``m_axis_tdata``    out  512    Packet beat (section 4.2)
``m_axis_tkeep``    out  64     All ones
``m_axis_tlast``    out  1      Last beat of a packet
``m_axis_tvalid``   out  1      Beat valid
``m_axis_tready``   in   1      Any pattern of backpressure is allowed
==================  ===  =====  ==================================================

2.4 Memory master ``m_axi``
---------------------------

The AXI4 master has a 32-bit address and 512-bit data. The table below lists
its signals. Signals not listed (user, region, QoS) are not present.

====================================  ===  =====  ========================================
Port                                  Dir  Width  Value or use
====================================  ===  =====  ========================================
``m_axi_awid``, ``m_axi_arid``        out  1      0 for RMW traffic, 1 for readout reads
``m_axi_awaddr``, ``m_axi_araddr``    out  32     Byte address, burst aligned
``m_axi_awlen``, ``m_axi_arlen``      out  8      Beats minus one
``m_axi_awsize``, ``m_axi_arsize``    out  3      6 (64 bytes)
``m_axi_awburst``, ``m_axi_arburst``  out  2      1 (INCR)
``m_axi_awlock``, ``m_axi_arlock``    out  1      0
``m_axi_awcache``, ``m_axi_arcache``  out  4      4'b0011
``m_axi_awprot``, ``m_axi_arprot``    out  3      0
``m_axi_awvalid/awready``             o/i  1      Write address handshake
``m_axi_wdata``                       out  512    Write data
``m_axi_wstrb``                       out  64     All ones
``m_axi_wlast``                       out  1      Last beat of a burst
``m_axi_wvalid/wready``               o/i  1      Write data handshake
``m_axi_bid``                         in   1      Write response ID
``m_axi_bresp``                       in   2      SLVERR and DECERR are counted and flagged (7.3)
``m_axi_bvalid/bready``               i/o  1      ``bready`` high outside reset
``m_axi_arvalid/arready``             o/i  1      Read address handshake
``m_axi_rid``                         in   1      Read data ID
``m_axi_rdata``                       in   512    Read data
``m_axi_rresp``                       in   2      SLVERR and DECERR are counted and flagged (7.3)
``m_axi_rlast``                       in   1      Last beat of a burst
``m_axi_rvalid/rready``               i/o  1      ``rready`` high outside reset
====================================  ===  =====  ========================================

The master relies on the AXI ordering rule that responses with one ID return in
request order. Reads with ID 0 and ID 1 may return interleaved. A read is issued
only when room for all of its data is reserved, so ``m_axi_rready`` is high in
every cycle outside reset. ``m_axi_bready`` is also always high outside reset.
A write address is issued only when its data is ready, and write data never
leads its address by more than one burst. Bursts are 8 beats (512 bytes) and
never cross a 4 KB boundary.

2.5 Register slave ``s_axil``
-----------------------------

The AXI4-Lite slave has a 12-bit byte address and 32-bit data.

=====================================  ===  =====  ==================================
Port                                   Dir  Width  Description
=====================================  ===  =====  ==================================
``s_axil_awaddr``, ``s_axil_araddr``   in   12     Byte address; bits 1:0 ignored
``s_axil_awprot``, ``s_axil_arprot``   in   3      Ignored
``s_axil_awvalid/awready``             i/o  1      Write address handshake
``s_axil_wdata``                       in   32     Write data
``s_axil_wstrb``                       in   4      Byte enables
``s_axil_wvalid/wready``               i/o  1      Write data handshake
``s_axil_bresp``                       out  2      0 OKAY, 2 SLVERR
``s_axil_bvalid/bready``               o/i  1      Write response handshake
``s_axil_arvalid/arready``             i/o  1      Read address handshake
``s_axil_rdata``                       out  32     Read data
``s_axil_rresp``                       out  2      0 OKAY, 2 SLVERR
``s_axil_rvalid/rready``               o/i  1      Read data handshake
=====================================  ===  =====  ==================================

The slave accepts one write and one read at a time. The write address and data
may arrive in either order or together. A write takes effect in the cycle after
both have been accepted, and its response follows. A read returns the register
value of the cycle in which its address is accepted. When a read and a write to
one register are accepted in the same cycle, the read returns the old value. A
read accepted at the edge after a write's acceptance returns the old value, and
one accepted two or more edges after it returns the new value. Byte enables
apply to RW registers other than ``BEAM_WINDOW``, whose writes take the whole
word. Control (``CTRL``) and write-one-to-clear bits act only on bytes whose
enable is set.

2.6 Beam stream ``m_axis_beam``
-------------------------------

=======================  ===  =====  ==================================================
Port                     Dir  Width  Description
=======================  ===  =====  ==================================================
``m_axis_beam_tdata``    out  512    Beam packet beat (section 4.3)
``m_axis_beam_tkeep``    out  64     All ones
``m_axis_beam_tlast``    out  1      Last beat of a packet
``m_axis_beam_tvalid``   out  1      Beat valid
``m_axis_beam_tready``   in   1      Any pattern of backpressure is allowed
=======================  ===  =====  ==================================================

Backpressure on ``m_axis_beam`` never holds a frame buffer slot, compute or
ingest. A packet that finds no room in the beam FIFO when its frame's pass
starts is dropped whole and counted (6.4), so only whole packets are sent.

3 Input Packets
===============

3.1 Packet format
-----------------

Each packet carries one antenna, one channel group and one frame. It is a header
beat followed by the payload. At 4 bits the payload is 2,048 bytes (32 beats),
and at 8 bits it is 4,096 bytes (64 beats). ``tlast`` is set on the last payload
beat only.

The header fields are listed below. Bits not listed are ignored.

============  ==========  ======================================================
Field         Bits        Value
============  ==========  ======================================================
MAGIC         31:0        ``HX_IN_MAGIC`` = 0x4858_4E47
VERSION       39:32       ``HX_IN_VERSION`` = 1
WIDTH         47:40       0 for 4-bit samples, 1 for 8-bit samples (8 bits compared)
ANTENNA       55:48       Antenna number, 0 to ``NUM_ANT``-1
GROUP         79:64       Channel group g
LENGTH        95:80       Payload length in bytes (2,048 or 4,096)
T             127:96      Time frame index t
============  ==========  ======================================================

3.2 Payload order
-----------------

The payload runs in channel-major, then time, then polarization order. At 4 bits
a sample is one byte, with the real part in bits 7:4 and the imaginary part in
bits 3:0, each two's complement from -8 to 7. Payload beat b (0 to 31) holds
channel c = b / 8 and times 32(b mod 8) to 32(b mod 8)+31. Byte k of the beat
holds time 32(b mod 8) + k/2 and polarization k mod 2 (0 is X, 1 is Y).

At 8 bits a sample is two bytes, real then imaginary, each two's complement from
-128 to 127. Payload beat b (0 to 63) holds channel b / 16 and times 16(b mod 16)
to 16(b mod 16)+15. Bytes 4m to 4m+3 hold time 16(b mod 16) + m as X real, X
imaginary, Y real, Y imaginary.

Signal s of the correlation matrix is antenna s / 2, polarization s mod 2.

3.3 Packet outcomes
-------------------

Each packet is counted under exactly one outcome, decided in the order of the
table below. The first column names the event counter (section 5.4). The header
checks use the active configuration (section 5.3).

========================  ====================================================================
Outcome                   Condition
========================  ====================================================================
``STOPPED_PKT``           The block is not running: the header arrives in or after the cycle
                          in which a STOP takes effect (2.5), or while stopped
``BAD_MAGIC``             MAGIC differs from ``HX_IN_MAGIC``
``BAD_VERSION``           VERSION differs from 1
``BAD_WIDTH``             WIDTH is not the configured sample width code
``BAD_ANTENNA``           ANTENNA is ``NUM_ANT`` or more, or its enable bit is clear
``BAD_GROUP``             GROUP is ``G`` or more
``BAD_LENGTH``            LENGTH is not the payload length of the configured width
``BAD_KEEP``              ``tkeep`` is not all ones on the header beat
``TRUNCATED``             ``tlast`` on the header beat
``LATE``                  The key is not later than the high-water mark, or belongs to a
                          closed frame that still waits for its token and whose antenna bit
                          is clear, or is older than both frames of a full window (3.4)
``DUPLICATE``             The frame is open or closed-waiting and already holds this antenna
``DROPPED_PKT``           The frame was opened as dropped (no free slot)
``UNANCHORED``            A new frame whose t is not anchored (3.5)
``BAD_KEEP``              ``tkeep`` not all ones on a payload beat
``TRUNCATED``             ``tlast`` before the expected last payload beat
``OVERLONG``              No ``tlast`` on the expected last payload beat; the beats up to and
                          including the next ``tlast`` are discarded
``PKT_ACCEPTED``          None of the above: the antenna's bit is set in its frame's arrival
                          bitmap (3.4), and the packet is judged by spectral kurtosis (3.7)
========================  ====================================================================

The first nine outcomes are decided from the header beat. A packet rejected at
the header is discarded up to and including its ``tlast`` beat. A packet that
passes the header and the frame checks is written to its frame's slot as it
arrives. If a payload check then fails, the antenna's bit stays clear and the
partial data is never used, so the antenna remains flagged in that frame unless
a later packet for it arrives and succeeds. A packet that starts in the cycle
after a ``tlast`` beat is a new packet, whatever happened to the one before.
After an ``OVERLONG`` packet the discarded beats are not checked further. If
the packet's frame closes (by timeout or stop) while its payload is arriving,
the packet is counted as ``LATE`` at its next beat, its bit stays clear and its
remaining beats are not written. A payload beat in the cycle in which its frame
closes counts as after the close.

3.4 Frame window
----------------

The ingest unit holds at most two frames whose token has not yet entered the
token queue (the *window*). Each window entry is open or closed-waiting and
holds the arrival bitmap of the antennas whose packets were accepted. A packet
passes the frame checks as follows, in this order.

1. If the high-water mark is valid and the key is not later than it, the packet
   is ``LATE``.
2. If the key matches a window entry, the packet is ``DROPPED_PKT`` when the
   entry was opened as dropped, ``DUPLICATE`` when the antenna's bit is set,
   ``LATE`` when the entry is closed-waiting, and otherwise accepted.
3. Otherwise the key names a new frame. The anchor rule (3.5) is applied first.
   When the window is full and the key is not later than the older entry, the
   packet is ``LATE``. When the window is full otherwise, the older entry closes and its
   token enters the token queue at once (it is the oldest).
4. The new frame takes a free slot of the frame buffer, or two at 8 bits. If
   not enough are free, it is opened as dropped: ``FRAME_DROPPED`` is counted,
   its packets are counted as ``DROPPED_PKT`` and it will emit no token.

An entry closes when its bitmap equals the enabled antennas (complete), when it
has been open for ``CLOSE_TIMEOUT`` cycles (``FRAME_TIMEOUT`` is counted; the
entry closes ``CLOSE_TIMEOUT`` + 1 cycles after the header decision that opened
it, and a packet decided in that cycle is ``LATE``), when a packet for a third
frame forces it (step 3), or on a stop. A closed entry emits its token as soon
as no older entry is in the window, so tokens enter the token queue in key
order. A closed-waiting entry keeps its bitmap and accepts no packet. When a
token enters the token queue (or a dropped entry closes in its turn), the
high-water mark becomes that frame's key. ``FRAME_ACCEPTED`` is counted for
every token, and ``FRAME_INCOMPLETE`` for every token whose arrival bitmap
differs from the enabled antennas. Every rule of this section uses the arrival
bitmap, and the token carries the valid bitmap of 3.7 as its antenna mask.

A frame opened by a packet whose payload later fails still exists, and can
close with an empty bitmap. Its token is sent, and every product of that frame
is flagged.

3.5 Anchor
----------

A stray packet far ahead in time would otherwise open a frame, move the
high-water mark forward and make every good packet late until real time catches
up. New frames therefore open only near the *anchor*, which is the latest t of
any frame opened since the start.

A packet for a new frame is *anchored* when the anchor is valid and t is at most
``AHEAD_LIMIT`` indices later than it, or not later at all. An unanchored packet
is discarded and counted as ``UNANCHORED``, and its antenna is recorded in a
candidate set for its t. A packet with another t restarts the candidate set with
that t and antenna. When the candidate set holds ``QUORUM`` distinct antennas,
the packet that completed it is treated as anchored: the anchor becomes its t
and the packet opens its frame. The anchor, the candidate set and the
high-water mark are invalidated by every start, so the first frame after a
start opens only after ``QUORUM`` antennas have sent its t. ``QUORUM`` of 0 or 1
opens the first frame at its first packet.

3.6 Frame tokens and the frame buffer
-------------------------------------

The frame buffer holds six slots of one 4-bit frame each. A slot is FREE, FILL
(owned by ingest), READY (closed, queued for compute) or COMPUTE (owned by the
compute path). A slot goes from FREE to FILL when a frame opens, from FILL to
READY when its token enters the token queue, from READY to COMPUTE when the
compute path starts that frame, and back to FREE after the last read of its last
round. Slots reach COMPUTE in token order. An 8-bit frame takes any two FREE
slots, which change state together (8.3).

Six slots, rather than four, let four 4-bit frames wait behind an 8-bit frame
in compute, which is what a switch from 8-bit to 4-bit samples at full rate
needs in the small build (one 8-bit frame computes for 40,960 cycles while new
frames arrive every 12,288).

3.7 Spectral-kurtosis flagging
------------------------------

Every accepted packet is judged by the spectral kurtosis of its channels, and
an antenna whose packet fails is left out of that frame's products and weights
as an absent antenna is. For channel c of the packet (0 to 3 within the group)
and polarization p, the 256 samples x of that channel and polarization give
the power P = re(x)^2 + im(x)^2 of each sample and the sums S1 (of P) and S2
(of P^2). The pair (c, p) passes when S1 is not zero and

``L * S1^2 <= 2^20 * S2 <= U * S1^2``

in exact unsigned integer arithmetic, where L and U are the LOWER and UPPER
thresholds in force for the packet (below), taken as integers. Read as unsigned
Q4.12 values they bound K = 256 * S2 / S1^2, which is near 2 for complex
Gaussian noise and exactly 1 for a tone of constant power. A pair with S1 = 0
fails. The packet passes when all eight of its pairs pass. The widths that the
comparison needs are given below. The -8 and -128 sample values count as any
other value.

=====  ============  ============  ============  ==================================
Width  P             S1            S2            Largest product
=====  ============  ============  ============  ==================================
4-bit  at most 2^7   at most 2^15  at most 2^22  U * S1^2 < 2^46
8-bit  at most 2^15  at most 2^23  at most 2^38  U * S1^2 < 2^62, 2^20 * S2 <= 2^58
=====  ============  ============  ============  ==================================

A packet is judged with the SK enable and thresholds of the subarray whose
block mask holds its antenna's block (antenna a is in block a / 8), in the
configuration of the packet's own frame (5.3), which is the configuration that
its header checks use. A packet passes without being judged when its antenna's
block is in no subarray's mask, or when that subarray's SK enable is clear.
Every SK enable is clear after reset, so every packet passes.

Each frame has two bitmaps. The arrival bitmap is the bitmap of 3.4: an
accepted packet sets its antenna's bit at its last beat, and the completion,
``DUPLICATE``, ``LATE``, close and ``FRAME_INCOMPLETE`` rules use it alone.
The valid bitmap is empty when the frame opens, and the verdict of each
accepted packet sets its antenna's bit there when it passes. The token carries
the valid bitmap as its antenna mask (8.1). A packet that fails has still
arrived, so it can complete its frame, its frame's token is not counted as
``FRAME_INCOMPLETE`` on its account, and a second packet from its antenna for
that frame is ``DUPLICATE``. Only an accepted packet has a verdict. A packet
with any other outcome of 3.3, including one that is ``LATE`` because its
frame closed while its payload arrived, changes neither bitmap.

The verdict is written into the valid bitmap exactly ``HX_SK_LATENCY`` (24)
clock edges after the edge that sets the packet's arrival bit. A packet has at
least 33 beats, so at most one verdict is pending at any time. The window
never waits for a verdict. A frame that closes leaves the window as in 3.4,
and the verdict is applied to its frame by frame buffer slot, wherever the
frame is then (open, closed-waiting or in the token queue). A token is not
passed to hx_dump while the verdict of its frame is pending, which delays it
by at most the verdict latency. This holds for every close (complete, third
frame, timeout and stop).

A packet that fails counts ``SK_FLAGGED`` (event 27, 5.4), in addition to the
``PKT_ACCEPTED`` of its last beat, sets its antenna's bit in ``SK_STATUS``
(5.1) and sets the interrupt cause ``SK_FLAGGED`` (5.5). The three take effect
together, in the second cycle after the verdict is written, and a read of
``SK_STATUS`` or ``COUNT[27]`` sees them from the cycle after that. A reset
discards a pending verdict with the rest of the state of ingest.

4 Memory and Output Formats
===========================

4.1 External memory
-------------------

The memory area has two halves, whose base addresses are ``REGION0_BASE``
and ``REGION1_BASE`` (4 KB aligned). A cell word is 8 bytes, with the real part in
bits 31:0 and the imaginary part in bits 63:32, both two's complement. The word
for group g, memory tile index k, channel c (0 to 3 within the group) and cell
(r, col) is at byte address

``base + ((((g * T + k) * 4 + c) * 256) + 16 * r + col) * 8``

where base is the base of the record's half and T is the tile count of the
mode's table, whichever subarray holds the tile. A tile therefore has one
address in each half, the layout does not depend on the subarrays, and a half
takes ``G * T * 8`` KB. One tile-channel is 2 KB, aligned. Software must place
the two halves so that they do not overlap. The block does not check this.
Records of one half use disjoint words as long as their masks are disjoint and
their modes equal (6.1).

The memory tile index is the position of a tile in its mode's table. In full
polarization block b holds signals 16b to 16b+15 and the table lists the tiles
(rb, cb) with rb <= cb in row-major order: (0,0), (0,1), ... (0,B-1), (1,1),
and so on, with B = 8 (large) or 4 (small). Cell (r, col) of tile (rb, cb)
holds the product of row signal 16rb+r and column signal 16cb+col. In parallel
hand the X signals and the Y signals each form a half matrix of ``NUM_ANT``
signals cut into blocks of 16 antennas (B = 4 large, 2 small); the table lists
the X half in the same order, then the Y half.

A component that overflows the range -2^31+1 to 2^31-1 is set to -2^31
(``HX_SAT_VALUE``) and stays there for the rest of the integration, because
hx_lta never changes a value it reads as -2^31. The first frame of each group in
an integration is written without a read, which is how a region is cleared.

4.2 Output packets
------------------

For every record read out, the readout sends, for each group g from 0 to G-1,
one data packet and then one weight packet. Every packet is a header beat
followed by its payload beats, with ``tlast`` on the last beat. The output
format version is 3. The header fields are listed below, where s is the
record's subarray, n = n_s its interval, T_s the number of tiles of the mode's
table that belong to s and P_s the number of block pairs (bi <= bj) with both
blocks in M_s. Bits not listed are zero.

==============  ========  ==================================================================
Field           Bits      Value
==============  ========  ==================================================================
MAGIC           31:0      ``HX_OUT_MAGIC`` = 0x4858_4F55
VERSION         39:32     3
TYPE            47:40     0 data, 1 weights
MODE            48        0 full polarization, 1 parallel hand
WIDTH           49        0 4-bit, 1 8-bit
SATURATED       50        A component of this group saturated in this integration
PARTIAL         51        FRAMES is less than 2^n
ERROR           52        A memory error response belongs to this record's integration (7.3)
WALSH           53        Walsh demodulation was enabled for this integration (6.3)
INTERVAL        59:56     n
GROUP           79:64     g
GROUPS          95:80     G
INDEX           127:96    Integration index I = t >> n of subarray s
START_T         159:128   First time index of the integration, I * 2^n mod 2^32
FRAMES          175:160   Frames of group g accumulated in this integration
TILES           191:176   T_s
BEATS           223:192   Payload beats that follow: T_s * 128 (data), 4 * P_s (weights)
ANTENNAS        231:224   ``NUM_ANT``
SUBARRAY        233:232   s
BLOCKS          247:240   M_s, the record's block mask
STEP            259:256   Walsh step exponent p of the integration, as configured
BLANK           271:264   Blanked spectra per step B of the integration, as configured
==============  ========  ==================================================================

A data packet's payload is, for each tile k of the mode's table that belongs
to s, in table order, the 128 beats of that tile's four channels in memory
order. The beats of tile k are the words from ``base + (g * T + k) * 8192`` on,
beat j of the tile holding the words at byte offsets 64j to 64j+63 from there,
word i of the beat in bits 64i+63:64i. A group with FRAMES = 0 is sent as zeros
without reading memory.

A weight packet's payload holds one 8 by 8 square of counts for each block pair
(bi, bj) with bi <= bj and both blocks in M_s, in full-polarization tile order
(row-major over bi <= bj, whatever the mode). Each square takes four beats.
Count (i, j) of a square, for antenna 8bi+i and antenna 8bj+j, is entry m = 8i
+ j of the square and sits in beat m / 16 of the square, bits 32(m mod 16)+31:
32(m mod 16). A count is K times the number of frames of group g in this
integration in which both antennas were present, where K is the number of
samples of a frame that are not blanked (4 channels of 256 samples, less the
blanked spectra of 6.3), so the weights of one group match that group's
visibilities exactly. K is 1,024 when WALSH is clear and 1024 - (BLANK << (10
- STEP)) when it is set. A
diagonal square (bi = bj) holds every (i, j), so it is symmetric. A
cross-polarization or same-antenna product uses the count of its antenna pair.
With one subarray holding every block, a weight packet holds 2,304 counts (144
beats) in the large build and 640 (40 beats) in the small one.

The header of a weight packet repeats the data packet's fields, with TYPE 1 and
its own BEATS.

4.3 Beam packets
----------------

Every frame whose configuration enables at least one beam gives one beam
packet on ``m_axis_beam``, in the order in which hx_tsched takes the frames,
unless the packet is dropped (6.4). A packet is a header beat, then one beat
for each channel i (0 to 3), each block u of 16 times (0 to 15) and each
enabled beam b in ascending order, in that nesting, and a trailer beat with
``tlast``. With E enabled beams a packet has 2 + 64E beats (258 with four).
The header fields are listed below. Bits not listed are zero.

==========  ========  ==================================================================
Field       Bits      Value
==========  ========  ==================================================================
MAGIC       31:0      ``HX_BEAM_MAGIC`` = 0x4858_4246
VERSION     39:32     1
TYPE        47:40     2
WIDTH       48        Sample width of the frame, 0 4-bit, 1 8-bit
WALSH       49        Walsh demodulation enabled in the frame's configuration
BANK        50        Weight bank of the frame's configuration
STEP        55:52     Walsh step exponent p of the frame, as configured
BLANK       63:56     Blanked spectra per step B of the frame, as configured
GROUP       79:64     g
ENABLE      83:80     Beam enables of the frame, bit b for beam b
T           127:96    t
SHIFTS      143:128   Shift of beam b in bits 128+4b+3:128+4b
BEATS       159:144   Beats of the packet, header and trailer included (2 + 64E)
SEQUENCE    191:160   Packet sequence number
MASK        255:192   Antennas present in the frame (the token's mask), antenna a in
                      bit 192+a; bits of antennas at or above ``NUM_ANT`` are zero
ANTENNAS    263:256   ``NUM_ANT``
==========  ========  ==================================================================

In a data beat, sample m (0 to 15) of the block, time 16u + m of the channel,
takes bytes 4m to 4m+3: X real, X imaginary, Y real, Y imaginary, each an
8-bit two's complement value in -127 to 127 (6.4). The trailer holds in bits
32b+31:32b the number of components of beam b in this packet that saturated
(zero for a beam that is not enabled) and in bits 159:128 the packet's sequence
number. Its other bits are zero.

The sequence number is 32 bits, starts at zero after reset and wraps. It
advances by one for every frame that enables a beam, sent or dropped, so a
dropped packet shows as a gap. START and STOP do not change it.

5 Registers
===========

5.1 Register map
----------------

The registers are listed below. Access types are RO (read only), RW, WO (write
only, reads zero), RW1C (write one to clear) and RWS (RW, static: writes are
ignored and answered SLVERR unless the block is stopped). Shadow registers are
RW and take effect through a start or a commit (5.3). Addresses not listed read
zero and answer SLVERR. Writes to RO registers are ignored and answered OKAY.

==========  =========================  ======  ==================  ===============================================
Address     Name                       Access  Reset               Fields
==========  =========================  ======  ==================  ===============================================
0x000       ``ID``                     RO      0x4858_0104         31:16 IDENT, 15:8 MAJOR, 7:0 MINOR
0x004       ``BUILD``                  RO      build               7:0 antennas, 11:8 engines, 15:12 slots,
                                                                   23:16 tiles full, 31:24 tiles parallel
0x008       ``CTRL``                   WO      0                   0 START, 1 STOP, 2 COMMIT, 3 CLEAR_COUNTERS,
                                                                   7:4 SUBARRAYS (named by a COMMIT, 5.3),
                                                                   8 TIMED (the COMMIT is timed, 5.3),
                                                                   9 SWAP (the START or COMMIT swaps the
                                                                   weight banks, 6.4)
0x00C       ``STATUS``                 RO      0                   1:0 run state (0 stopped, 1 running,
                                                                   2 stopping), 2 SWEEP_BUSY, 3 COMMIT_PENDING,
                                                                   5:4 record 0 state, 7:6 record 1 state,
                                                                   8 CONFIG_ERROR, 9 COMMIT_REFUSED
0x010       ``CONFIG``                 RW      0x0001_0000         0 MODE, 1 WIDTH, 7:4 INTERVAL, 24:16 GROUPS
0x014       ``ANT_ENABLE_LO``          RW      all ones            Enables of antennas 31:0
0x018       ``ANT_ENABLE_HI``          RW      all ones (large)    Enables of antennas 63:32 (zero, small)
0x020       ``ACTIVE_CONFIG``          RO      0x0001_0000         Configuration in force, fields as ``CONFIG``
0x024       ``ACTIVE_ANT_LO``          RO      all ones            Antenna enables in force
0x028       ``ACTIVE_ANT_HI``          RO      as ANT_ENABLE_HI    Antenna enables in force
0x030       ``REGION0_BASE``           RWS     0                   Region 0 byte address, bits 11:0 read zero
0x034       ``REGION1_BASE``           RWS     0x0800_0000         Region 1 byte address, bits 11:0 read zero
0x038       ``CLOSE_TIMEOUT``          RWS     24,576              Frame close timeout in cycles
0x03C       ``WINDOW``                 RWS     0x0000_0204         7:0 AHEAD_LIMIT, 14:8 QUORUM
0x040       ``IRQ_STATUS``             RW1C    0                   Interrupt causes (5.5)
0x044       ``IRQ_ENABLE``             RW      0                   Enables, bits as ``IRQ_STATUS``
0x050       ``TPG_CTRL``               RWS     0x0001_0000         0 ENABLE, 1 PATTERN (0 common, 1 independent),
                                                                   2 WIDTH, 24:16 GROUPS (5.6)
0x054       ``TPG_PERIOD``             RWS     12,288              Cycles from one pattern frame to the next
0x058       ``TPG_SEED``               RWS     0x1234_5678         Pattern seed
0x05C       ``TPG_T0``                 RWS     0                   t of the first pattern frame after a start
0x060       ``TPG_ANT_LO``             RWS     all ones            Pattern antennas 31:0 that send
0x064       ``TPG_ANT_HI``             RWS     all ones (large)    Pattern antennas 63:32 that send (zero, small)
0x070+4s    ``SUB_CONFIG[s]``          RW      see below           7:0 BLOCKS, 11:8 INTERVAL of subarray s,
                                                                   s = 0 to 3 (shadow)
0x080+4s    ``ACTIVE_SUB[s]``          RO      as ``SUB_CONFIG``   Subarray configuration in force, fields as
                                                                   ``SUB_CONFIG``
0x090+4s    ``SUB_SENT[s]``            RO      0                   Integrations of subarray s whose last weight
                                                                   packet was sent
0x0A0       ``RECORD_STATE``           RO      0                   Bits 2r+1:2r hold the state of record r
0x0A4       ``SK_ENABLE``              RW      0                   3:0 ENABLE, bit s for subarray s (shadow)
0x0A8       ``ACTIVE_SK_ENABLE``       RO      0                   SK enables in force, fields as ``SK_ENABLE``
0x0B0+4s    ``SK_WINDOW[s]``           RW      0x2800_1800         15:0 LOWER, 31:16 UPPER of subarray s, unsigned
                                                                   Q4.12 (shadow)
0x0C0+4s    ``ACTIVE_SK_WIN[s]``       RO      0x2800_1800         Thresholds of subarray s in force
0x0D0       ``SK_STATUS_LO``           RW1C    0                   Antennas 31:0 flagged by SK since cleared
0x0D4       ``SK_STATUS_HI``           RW1C    0                   Antennas 63:32 flagged by SK since cleared (zero,
                                                                   small)
0x0D8       ``BEAM_STATUS``            RO      0x0000_0001         0 SHADOW_BANK (bank that the window reaches),
                                                                   1 SHADOW_BUSY (a window write would be refused),
                                                                   2 BANK0_FRAMES, 3 BANK1_FRAMES (6.4)
0x0E0       ``WALSH_CTRL``             RW      0                   0 ENABLE, 7:4 STEP (p), 15:8 BLANK (B) (shadow)
0x0E4       ``WALSH_OFFSET``           RW      0                   15:0 OFFSET (shadow)
0x0E8       ``ACTIVE_WALSH_CTRL``      RO      0                   Walsh settings in force, fields as ``WALSH_CTRL``
0x0EC       ``ACTIVE_WALSH_OFFSET``    RO      0                   Walsh offset in force, fields as ``WALSH_OFFSET``
0x0F0       ``COMMIT_TIME``            RW      0                   t_c of the next timed COMMIT (5.3)
0x0F4       ``COMMIT_TC``              RO      0                   t_c of the pending commit, zero when none is
                                                                   pending (5.3)
0x0F8       ``BEAM_CTRL``              RW      0                   3:0 ENABLE (bit b for beam b), 4b+7:4b+4 SHIFT
                                                                   of beam b (shadow, 6.4)
0x0FC       ``ACTIVE_BEAM_CTRL``       RO      0                   Beam settings in force, fields as ``BEAM_CTRL``,
                                                                   20 BANK (weight bank in force)
0x100+4e    ``COUNT[e]``               RO      0                   Event counter e, e = 0 to 31 (5.4)
0x180       ``CYCLES``                 RO      0                   Cycles spent running or stopping
0x184+4k    ``ENGINE_BUSY[k]``         RO      0                   Cycles in which engine k takes a sample,
                                                                   k = 0 to 3 (zero beyond ``NUM_ENG``)
0x200+4i    ``WALSH_INDEX[i]``         RW      0                   Walsh index of antenna 4i+j in bits 8j+6:8j,
                                                                   i = 0 to 15 (shadow)
0x240+4i    ``ACTIVE_WALSH_INDEX[i]``  RO      0                   Walsh indices in force, fields as
                                                                   ``WALSH_INDEX[i]``
0x800-FFF   ``BEAM_WINDOW``            RW      not reset           Weight window of the shadow bank (6.4), written
                                                                   whole (2.5). Word 0x800 + 0x200 b + 8 a holds
                                                                   the gains of beam b, antenna a (7:0 X real,
                                                                   15:8 X imaginary, 23:16 Y real, 31:24 Y
                                                                   imaginary), word 0x804 + 0x200 b + 8 a its
                                                                   slope in bits 15:0
==========  =========================  ======  ==================  ===============================================

Record states are coded FREE 0, ACCUM 1, CLOSING 2, READOUT 3. ``STATUS``
shows records 0 and 1, subarray 0 in halves 0 and 1, which are the regions of
release 1.0 when subarray 0 holds every block.

``SUB_CONFIG[s]`` resets to BLOCKS = all blocks of the build (0xFF large,
0x0F small) and INTERVAL = 0 for s = 0, and to zero for s = 1 to 3. All eight
BLOCKS bits are stored in both builds, so that a mask naming a missing block
can be refused (5.3). The INTERVAL field of ``SUB_CONFIG[0]`` and the INTERVAL
field of ``CONFIG`` are one register: a write to either changes both, and both
read the same value. Likewise ``ACTIVE_CONFIG.INTERVAL`` is
``ACTIVE_SUB[0].INTERVAL``. ``SUB_SENT`` counters are 32 bits, wrap, and are
cleared by reset and by CLEAR_COUNTERS.

The spectral-kurtosis registers follow the subarrays. ``SK_ENABLE`` and
``SK_WINDOW[s]`` are shadow registers, applied per subarray by a START or a
COMMIT that names the subarray (5.3). A LOWER of 0x1800 and an UPPER of 0x2800
stand for K = 1.5 and K = 2.5. No value is refused, and a LOWER above UPPER
fails every judged packet. ``ACTIVE_SK_ENABLE`` and ``ACTIVE_SK_WIN[s]`` show the
values in force and change together with ``ACTIVE_SUB``. Bit a of
``SK_STATUS`` (bits 31:0 in ``SK_STATUS_LO``, 63:32 in ``SK_STATUS_HI``) is
set when a packet of antenna a fails (3.7) and cleared by writing one. The
register names in ``sw/hx_xeng_regs.h`` are ``ACTIVE_SK_WINDOW0`` to
``ACTIVE_SK_WINDOW3``.

The Walsh registers follow the spectral-kurtosis ones (6.3). ``WALSH_CTRL``,
``WALSH_OFFSET`` and ``WALSH_INDEX[i]`` are shadow registers. ENABLE, STEP,
BLANK and OFFSET are global fields, and the indices are per antenna like the
antenna enables (5.3). In the small build ``WALSH_INDEX[8]`` to
``WALSH_INDEX[15]`` and their ``ACTIVE`` copies read zero, and writes to them
are ignored and answered OKAY. The values in force change together with
``ACTIVE_CONFIG``. Bit 7 of each byte of ``WALSH_INDEX[i]`` is not stored and
reads zero. The register names in ``sw/hx_xeng_regs.h`` are ``WALSH_INDEX0``
to ``WALSH_INDEX15`` and ``ACTIVE_WALSH_INDEX0`` to ``ACTIVE_WALSH_INDEX15``.

``COMMIT_TIME`` is read by a COMMIT written with TIMED set, and is neither
shadowed nor checked when written. ``COMMIT_TC`` holds the commit time t_c of
the pending commit, timed or resolved by hx_ingest, while
``STATUS.COMMIT_PENDING`` is set, and reads zero otherwise.

The beam registers follow the Walsh ones (6.4). ``BEAM_CTRL`` is a shadow
register of global fields, applied by a START or COMMIT with the others. Every
beam is off after reset. ``ACTIVE_BEAM_CTRL`` shows the values in force and
changes together with ``ACTIVE_CONFIG``, and its BANK field is the bank of the
newest token taken by hx_dump, or of the last START before the first token.
``BEAM_WINDOW`` reaches the shadow bank, which is the bank that is not in force
in the values that the last accepted START or COMMIT applied
(``BEAM_STATUS.SHADOW_BANK``). A window write is answered SLVERR, ignored and
counted as ``WINDOW_REFUSED`` when that bank is in use (6.4), and
``BEAM_STATUS.SHADOW_BUSY`` shows whether it is. Window reads are never refused
and return the shadow bank's word, a few cycles later than a register read. Bits
31:16 of a slope word read zero. In the small build the words of antennas 32 to
63 read zero, and writes to them are ignored and answered OKAY. Window words are
not reset, so software writes a complete set (every word of every beam that it
enables) before the bank is swapped in. BANK0_FRAMES and BANK1_FRAMES are set
while a frame whose configuration names that bank holds a frame buffer slot.

``ID`` identifies the block and its version. MAJOR and MINOR give the release
of the block, which is 1.4, and IDENT holds the characters "HX" in ASCII. The
fields are constant in both builds. A write leaves them unchanged and is
answered OKAY, as for every RO register. The fields of ``ID`` are listed below.

=====  =========  ======  ======  ============================
Bits   Field      Access  Value   Meaning
=====  =========  ======  ======  ============================
31:16  ``IDENT``  RO      0x4858  Block identifier ("HX")
15:8   ``MAJOR``  RO      1       Major number of the release
7:0    ``MINOR``  RO      4       Minor number of the release
=====  =========  ======  ======  ============================

5.2 Start and stop
------------------

The block leaves reset stopped. Writing START while stopped, with no sweep in
progress and a legal shadow configuration, copies ``CONFIG``, the antenna
enables, every ``SUB_CONFIG``, ``SK_ENABLE``, every ``SK_WINDOW``, the Walsh
registers and ``BEAM_CTRL`` into the active configuration, swaps the weight
banks when ``CTRL.SWAP`` is set with START, invalidates
the high-water mark, the anchor and the candidate set, and starts the block. A
START with an illegal shadow configuration (GROUPS 0 or above 256, or the
INTERVAL of any subarray above 10) is refused and sets CONFIG_ERROR, which the
next accepted START or COMMIT clears. A START whose shadow values break rule 1,
2, 3, 4 or 7 of 5.3 is refused as a refused commit is (COMMIT_REFUSED, the
COMMIT_REFUSED interrupt cause and event 26). When both apply, both are
signalled. An accepted START also cancels a pending commit and clears
COMMIT_REFUSED. START while running, stopping or sweeping is ignored.

Writing STOP while running makes the block stopping. Ingest closes its open
frames, their tokens leave in order, and packets are then discarded as
``STOPPED_PKT``. The integration in progress of every subarray ends with its last
frame, is read out in full, and when every record is FREE the block is stopped
and the STOPPED interrupt cause is set. STOPPED does not wait for hx_beam: a
beam pass that outlasts its frame's compute (6.4) still runs to its end and
its packet is sent after the block has become stopped. Once
``BEAM_STATUS.BANK0_FRAMES`` and ``BANK1_FRAMES`` are both clear every pass
has ended, and the packets still to come are those in the beam FIFO. A STOP cancels a pending commit. STOP while stopped or
stopping is ignored. When START and STOP are written together, STOP wins.

5.3 Configuration
-----------------

The global fields (mode, sample width, group count, antenna enables, and the
Walsh ENABLE, STEP, BLANK, OFFSET and antenna indices) and each subarray's
block mask, interval, SK enable and SK thresholds are shadowed. A START applies every
shadow value at once. A COMMIT names the subarrays that it applies to in
``CTRL.SUBARRAYS`` (bit s names subarray s), and a COMMIT with SUBARRAYS = 0
names all four. It applies the global fields and the masks, intervals, SK
enables and SK thresholds of the named subarrays while running, at a commit time t_c that hx_ingest chooses
so that every integration stays exactly 2^n_s frames long and aligned. The
subarrays that it does not name keep their masks, intervals, SK values and
integrations, so the SK values of a packet never change inside an
integration.

A COMMIT is accepted when the block is running, no commit is pending, the
shadow configuration is legal (5.2, with the INTERVAL of every subarray
checked, named or not) and the rules below are kept. hx_csr then
passes a copy of the shadow values and the named set to hx_ingest, and later
writes to the shadow registers do not change the pending commit. Let t_new be
the newest t of any frame opened since the start (a frame opened as dropped
counts, an unanchored packet does not). Let m be the largest interval among
the named subarrays, counting for each its interval in force if its mask in
force is not empty and its new interval if its new mask is not empty, and m =
0 when none of these masks has a block. The commit time t_c is the first
multiple of 2^m that is later than t_new, in serial order. Every frame whose t
is before t_c keeps the old configuration and every frame at or after t_c
takes the new one, in whatever order the frames open and close. The header checks of a packet
(WIDTH, ANTENNA, GROUP, LENGTH) and the completeness of its frame use the
configuration of the packet's own t, so the two frames of the window can carry
different configurations. The block keeps the configurations of every t from
the t_c of the commit before the newest one accepted since the start (a commit
that takes effect at once has no t_c). A packet of an older t is behind the high-water
mark, and it is counted ``LATE`` without the WIDTH, ANTENNA, GROUP and LENGTH
checks.

If no frame has opened since the start, the commit takes effect at once (for
the named subarrays only), and COMMIT_PENDING is not set. Otherwise COMMIT_PENDING is set
from the cycle after the COMMIT until the cycle after the first token at or
after t_c is taken from the token queue by hx_dump. In that cycle
``ACTIVE_CONFIG``, the ``ACTIVE_ANT`` registers and ``ACTIVE_SUB`` take the new
values and the COMMIT_DONE interrupt cause is set. They always show the
configuration of the newest token taken from the token queue by hx_dump, or of
the start before the first one. A token held at a record handover (6.1) keeps
the commit pending.

Every token carries a configuration epoch bit per subarray. Every epoch toggles
at a start, and the epoch of each named subarray toggles at every commit that
takes effect (at the first frame at or after t_c, or at once). A token whose
epoch of subarray s differs from that of s's current record starts a new
integration of s (6.1), so a named subarray starts a new integration at t_c
even when its own values did not change.

The SK values and the Walsh values take no part in t_c or in m. The SK values
take no part in the rules below either. A COMMIT that
changes only the SK values of a named subarray is an ordinary commit, and the
subarray starts a new integration at t_c.

The rules that a COMMIT must keep are listed below. R_s is the mask that
subarray s would have after the commit: the shadow ``SUB_CONFIG[s].BLOCKS``
for a named subarray and the mask in force for the others. The values in force
are those that the last accepted START or COMMIT applied.

====  ==========================================================================
Rule  The COMMIT is refused when
====  ==========================================================================
1     Two masks R_s and R_u (s /= u) share a block
2     The new MODE is parallel hand and a mask R_s holds one block of a pair
      (2m, 2m+1) without the other
3     A mask R_s holds a block at or above ``NUM_BLOCKS`` (small build only,
      since the large build has all eight)
4     Every mask R_s is empty
5     MODE, WIDTH or GROUPS of the shadow differs from the value in force while
      a subarray that is not named has a mask in force that is not empty
6     The shadow antenna enable of an antenna differs from its enable in force
      while the antenna's block is in the mask in force of a subarray that is
      not named
7     ``WALSH_CTRL.ENABLE`` of the shadow is set and its STEP is above 8 or its
      BLANK is 2^STEP or more
8     ENABLE, STEP, BLANK or OFFSET of the shadow Walsh registers differs from
      the value in force while a subarray that is not named has a mask in force
      that is not empty
9     The shadow Walsh index of an antenna differs from its index in force while
      the antenna's block is in the mask in force of a subarray that is not
      named
10    Any Walsh field (ENABLE, STEP, BLANK, OFFSET or an index) of the shadow
      differs from the value in force while ``TPG_CTRL.ENABLE`` is set
11    The COMMIT is timed and its t_c is not a multiple of 2^m, or a frame has
      opened since the start and t_c is not later than t_new (decided by
      hx_ingest, see below)
12    ``BEAM_CTRL`` of the shadow differs from the value in force, or SWAP is
      set with the COMMIT, while a subarray that is not named has a mask in
      force that is not empty
====  ==========================================================================

Rules 7 to 10 compare the register fields as written, whether ENABLE is set or
not. With ENABLE clear in force, no sample is negated or blanked whatever the
other fields and the indices hold.

A COMMIT refused by a rule has the outcome of a COMMIT refused while pending:
COMMIT_REFUSED and its interrupt cause are set, event 26 is counted, and
nothing else changes. A START is checked against rules 1 to 4 with R_s the
shadow masks, and against rule 7 (5.2). A COMMIT that names only subarrays whose masks are empty
before and after is legal when the rules hold, and takes effect with m = 0, so
it changes only antenna enables of blocks in no subarray (and the global
fields, if no subarray outside it has blocks).

The beam fields (``BEAM_CTRL`` and the bank) are global fields. They take no
part in t_c or in m, and rule 12 makes a change of them, or a swap, legal only
when every subarray with blocks is named. A COMMIT with SWAP set makes the
shadow bank the bank in force for frames at or after t_c, and a COMMIT without
SWAP leaves the bank unchanged, whatever the window was written with. A swap
commit stays pending by the rule above, whether or not a beam is enabled, and
can be timed. A weight window write is never a configuration change.

A COMMIT written with ``CTRL.TIMED`` set is timed. Its commit time is not
resolved but taken from ``COMMIT_TIME`` as written in the cycle of the COMMIT
write, so that every chip of an array and the receivers can change at the same
frame. hx_csr checks rules 1 to 10 and the pending commit as for any COMMIT, and
then hx_ingest checks rule 11 when it takes the commit, between one and three
cycles after the COMMIT write. t_new and m are those defined above, and t_new
counts every frame opened up to and including that cycle. Whether a frame whose
header beat comes within three cycles before the COMMIT takes effect counts in
t_new is free. ``COMMIT_TC`` shows the t_c chosen. A timed COMMIT refused by
rule 11 has the outcome of any refused COMMIT, set in the cycle in which
hx_ingest refuses it. An accepted timed COMMIT is pending until the first token
at or after t_c is taken from the token queue by hx_dump, whether or not a frame
has opened since the start, and every frame before t_c keeps the old
configuration. CONFIG_ERROR and COMMIT_REFUSED are cleared when hx_ingest
accepts a COMMIT, which for an untimed COMMIT is always the case. A COMMIT
written before hx_ingest has decided the previous one, up to and including the
cycle of that decision, is refused as while pending. An untimed COMMIT otherwise
follows the rules above unchanged. Timed commits serve every configuration
field, not only the Walsh values.

The cases in which a COMMIT meets another event are listed below.

==============================================  =============================================================
Case                                            Outcome
==============================================  =============================================================
COMMIT while a commit is pending                Refused: no effect on the pending commit, COMMIT_REFUSED
                                                (sticky, cleared by the next accepted COMMIT or START),
                                                the COMMIT_REFUSED interrupt cause and event 26 are set
COMMIT breaking a rule of the table above       Refused as while pending
COMMIT in the cycle in which the pending        Refused, because COMMIT_PENDING is still set in that cycle
commit's first token is taken from the token
queue by hx_dump
COMMIT with an illegal shadow configuration     Refused with CONFIG_ERROR only (no COMMIT_REFUSED, no
                                                interrupt cause); the configuration in force stays. If a
                                                commit is also pending or a rule is broken, both
                                                CONFIG_ERROR and COMMIT_REFUSED are set
COMMIT while stopped or stopping                Ignored; the next START applies the shadow registers
COMMIT written with START                       START applies the shadow registers, the COMMIT is ignored
COMMIT written with STOP                        STOP wins, the COMMIT is ignored
COMMIT before any frame has opened              Takes effect at once (see above); a timed COMMIT is
                                                pending until the first token at or after its t_c
Timed COMMIT with t_c at or before t_new        Refused by rule 11 (COMMIT_REFUSED, interrupt cause,
                                                event 26)
Token at a boundary in the COMMIT's cycle       t_c is computed from the frames opened up to and including
                                                that cycle; the token keeps the configuration of its own t
STOP, START or reset while a commit is pending  The pending commit is cancelled; the frames already open
                                                keep their configuration
==============================================  =============================================================

The static registers (region bases, close timeout, window and test pattern
settings) change only while the block is stopped.

5.4 Event counters
------------------

Every counter is 32 bits, wraps, and is cleared by reset and by
CLEAR_COUNTERS. An event in the cycle in which CLEAR_COUNTERS clears the
counters is not counted. Events that happen in one cycle in different units are
each counted. The counters are listed below by index e; the macro names are
``HX_EV_*``.

====  ========================  ==============================================================
e     Name                      Counts
====  ========================  ==============================================================
0     ``PKT_ACCEPTED``          Packets whose antenna bit was set
1     ``BAD_MAGIC``             Packets rejected for MAGIC
2     ``BAD_VERSION``           Packets rejected for VERSION
3     ``BAD_WIDTH``             Packets rejected for WIDTH
4     ``BAD_ANTENNA``           Packets rejected for ANTENNA (range or disabled)
5     ``BAD_GROUP``             Packets rejected for GROUP
6     ``BAD_LENGTH``            Packets rejected for LENGTH
7     ``BAD_KEEP``              Packets rejected for ``tkeep``
8     ``TRUNCATED``             Packets ending early
9     ``OVERLONG``              Packets without ``tlast`` where expected
10    ``LATE``                  Late packets
11    ``DUPLICATE``             Duplicate packets
12    ``UNANCHORED``            Packets discarded by the anchor rule
13    ``DROPPED_PKT``           Packets of dropped frames
14    ``STOPPED_PKT``           Packets that started while the block was not running
15    ``FRAME_ACCEPTED``        Frame tokens sent to compute
16    ``FRAME_DROPPED``         Frames opened without a slot
17    ``FRAME_TIMEOUT``         Frames closed by the timeout
18    ``FRAME_INCOMPLETE``      Tokens with at least one enabled antenna missing
19    ``SATURATION``            Memory writes of a beat in which a component newly saturated
20    ``INTEGRATION_SENT``      Records whose last weight packet was sent (one per integration of
                                each subarray)
21    ``TOKEN_HELD``            Tokens held because a record they open could not open (6.1)
22    ``EXT_DISCARDED``         Packets on ``s_axis`` discarded because the test pattern source
                                is enabled, counted at their ``tlast`` beat
23    ``MEM_WRITE_ERROR``       Write responses with ``m_axi_bresp`` SLVERR or DECERR
24    ``MEM_RMW_ERROR``         RMW read beats (ID 0) with ``m_axi_rresp`` SLVERR or DECERR
25    ``MEM_READ_ERROR``        Readout read beats (ID 1) with ``m_axi_rresp`` SLVERR or DECERR
26    ``COMMIT_REFUSED``        COMMIT writes refused while pending or by a rule (rule 11
                                included), and START writes refused by a rule (5.2, 5.3)
27    ``SK_FLAGGED``            Accepted packets that failed the spectral-kurtosis window (3.7)
28    ``BEAM_PACKET``           Beam packets whose last beat was sent on ``m_axis_beam``
29    ``BEAM_DROPPED``          Beam packets dropped for want of FIFO room at their pass start (6.4)
30    ``BEAM_SATURATED``        Beam output components that saturated; a cycle can add up to 64
31    ``WINDOW_REFUSED``        Weight window writes refused because the shadow bank was in use
====  ========================  ==============================================================

5.5 Interrupt
-------------

``IRQ_STATUS`` bits are set by the events below and cleared by writing one.
When a set event and a clear meet in one cycle, the bit stays set. ``irq`` is
high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set, one cycle after the
bit changes.

===  ====================  ====================================================
Bit  Name                  Set by
===  ====================  ====================================================
0    ``INTEGRATION_SENT``  A record's last weight packet sent
1    ``FRAME_DROPPED``     ``FRAME_DROPPED`` event
2    ``BAD_PACKET``        Any of events 1 to 9
3    ``SATURATION``        ``SATURATION`` event
4    ``STOPPED``           The block became stopped after a STOP
5    ``COMMIT_DONE``       A pending commit took effect, or a COMMIT took effect at once
6    ``COMMIT_REFUSED``    A COMMIT or START was refused by event 26's rules
7    ``MEM_ERROR``         Any of events 23 to 25
8    ``SK_FLAGGED``        ``SK_FLAGGED`` event
9    ``BEAM_DROPPED``      ``BEAM_DROPPED`` event
===  ====================  ====================================================

5.6 Test patterns
-----------------

The test pattern source (hx_tpg) sends packets in the input format (section 3)
in place of ``s_axis``. It is selected by ``TPG_CTRL.ENABLE``, which is static.
While it is set, ``s_axis_tready`` stays high, every packet that arrives on
``s_axis`` is discarded and counted as ``EXT_DISCARDED`` at its ``tlast`` beat,
and ingest sees only the pattern packets. While it is clear the source is idle
and ``s_axis`` reaches ingest unchanged. A change of ENABLE takes effect in the
second cycle after the cycle in which its write takes effect, and never inside
a pattern packet. ENABLE should be changed only while no packet is in progress
on ``s_axis``, because ingest would otherwise see a packet cut at the switch.
Reset clears ENABLE.

The source runs while the block is running. Pattern frame f (f = 0, 1, ...
after each START) has t = ``TPG_T0`` + f (mod 2^32). The first header of frame
0 reaches ingest in the fourth cycle after the cycle in which the START write
takes effect, or in the cycle after the last beat of a packet still being
completed from before that START, if that is later. The packets of frame f
start ``TPG_PERIOD`` cycles after those of frame f-1, or in the cycle after
frame f-1's last beat if that is later, and a ``TPG_PERIOD`` of 0 acts as 1.
A frame is sent as one packet per group g = 0 to GROUPS-1 and, within a group,
per antenna a in ascending order whose ``TPG_ANT`` bit is set, each packet back
to back with no idle cycle. GROUPS is used as written (0 to 511), so groups at
or above the configured G reach ingest and are rejected there as
``BAD_GROUP``. With GROUPS of 0 or no ``TPG_ANT`` bit set, no packet is sent. A
pattern antenna that is disabled in ``TPG_ANT`` is absent from every pattern
frame, so it is flagged in each one.

The header carries MAGIC, VERSION 1, WIDTH from ``TPG_CTRL.WIDTH``, ANTENNA a,
GROUP g, LENGTH to match the width (2,048 or 4,096) and T t. Bits not listed in
3.1 are zero, and ``tkeep`` is all ones on every beat. The source does not wait
for ingest, which is ready in every cycle outside reset (2.2).

A header is sent only while the block is running, that is up to and including
the cycle in which the STOP write takes effect. A header sent in that cycle is
counted as ``STOPPED_PKT`` by ingest (3.3). A packet whose header has been
sent is completed after a STOP, and no further packet starts. The next START
begins again at frame 0. A reset ends the packet in progress at once, and the
source then stays idle until ENABLE is set and a START is accepted.

The payload of the packet (t, g, a) is drawn from 16 lanes of 32-bit xorshift
generators. Lane j (0 to 15) starts the packet with

``x_j = (TPG_SEED ^ t ^ (g << 16) ^ (P ? a << 8 : 0) ^ K_j) | 1``

where P is ``TPG_CTRL.PATTERN`` and ``K_j = ((j + 1) * 0x9E37_79B9) mod 2^32``.
Payload beat b carries x_j in bits 32j+31:32j, and every lane then steps once
(``x ^= x << 13; x ^= x >> 17; x ^= x << 5``, on 32 bits) before beat b+1. The
beat is read as samples in the order of 3.2. A 4-bit sample takes the real part
from bits 7:4 and the imaginary part from bits 3:0 of its byte. An 8-bit sample
at bytes 2k and 2k+1 takes the real part from byte 2k and the imaginary part
from byte 2k+1. A component at the negative limit (-8 or -128) is replaced by
one more (-7 or -127), so every component lies in -7 to 7 (or -127 to 127).

With the common pattern (P = 0) the lanes do not depend on the antenna, so every
antenna carries the same source samples s, and antenna a then sends s times
j^(a mod 4): the pair (re, im) becomes (re, im), (-im, re), (-re, -im) or (im,
-re) for a mod 4 = 0, 1, 2 or 3. The visibility of signals (a, p) and (b, q) is
then j^((a - b) mod 4) times the common correlation of polarizations p and q,
exactly. With the independent pattern (P = 1) no rotation is applied.

When the Walsh values that the last accepted START applied have ENABLE set,
the source then multiplies every sample of antenna a at time k of a packet of
frame t by w_a(s), the sign of 6.3 for the phase of (t, k) with that START's
STEP, OFFSET and index of a. Both components of both polarizations are negated
on a negative step. Blanking does not change the source, and every component
still lies in -7 to 7 (or -127 to 127). Because a COMMIT that changes a Walsh
value is refused while the source is selected (rule 10 of 5.3), the
demodulation removes exactly this modulation, and the products are those of the
pattern without modulation less the blanked spectra.

6 Integration and Readout
=========================

6.1 Records and boundaries
--------------------------

Frame tokens reach the integration control (hx_dump) in key order. Each token
carries the global configuration and, per subarray, the block mask, interval
and epoch of its frame (8.1). A subarray has blocks in a token when its mask
there is not empty. Every subarray that has blocks in a token has a current
record, and the frame belongs to the current record of each of them. A
subarray without blocks has no current record.

A record is FREE, ACCUM (its integration takes frames), CLOSING (ended, writes
still outstanding) or READOUT. It holds its integration's configuration (the
global fields and the subarray's interval), block mask, index I = t >> n_s
(from which its start time I * 2^n_s follows), memory error flag, and per
group the frame count and saturation flag. hx_dump handles each token in three steps.

1. Close every current record that the token ends. A token ends the current
   record of subarray s when s has no blocks in the token, when its epoch of s
   differs from the record's, when t >> n_s differs from the record's index,
   or when its mask of s, interval of s, mode, width or group count differ
   from the record's. Antenna enables do not end a record. A stop marker ends every current record. A closed record passes
   from ACCUM to CLOSING.
2. For every subarray s that has blocks in the token and no current record
   after step 1, choose the half h of its new record. A subarray that had a
   current record before the token opens in the other half. Any other
   subarray opens in a half in which it can open. Which of two such halves it
   takes is free. Record (s, h) can open when it is FREE and every other
   record of half h that is not FREE has the token's mode and a mask that
   shares no block with the token's mask of s. While any new record cannot
   open, the token is held and ``TOKEN_HELD`` is counted once for it.
3. Open the new records, all in one cycle, mark the frame first for each
   subarray and group whose frame count in that subarray's record is zero, add
   one to those counts, and pass the frame on with each subarray's half and
   first mark (8.2).

Only closed records can keep a token waiting, and a closed record becomes FREE
without another token, so every hold ends. The longest hold is a mode change
while the records of the subarrays sit in both halves: the new records wait for
the readout of the old ones, no further token is taken, the frame buffer
fills, and ingest drops new frames and counts them. Frames already in the
buffer are never lost. A record in ACCUM or CLOSING is never read, and records
of one half that are not FREE never share a word.

Integrations in which no frame was accepted are never started or sent. With
subarray 0 holding every block and the others empty, the records of subarray 0
are the two regions of release 1.0 and alternate per started integration.

A record passes from CLOSING to READOUT when every write of its frames has been
acknowledged and no weight update is pending or running. A frame's completion (``frame_done``) counts against every
record that the frame belongs to, whether or not any of that record's tiles
was computed in that frame. A record returns to FREE after the weight packet of
its last group has been sent, its weights cleared and the record used.

The first frame of each group in an integration is marked first and written
without a read, per subarray. Per record and group, the number of accumulated
frames is kept and cleared after that group's data header has been sent. The
per-group frame counts and the weight counts live in RAM, which reset does not
clear, so both are cleared by a sweep after reset (``STATUS.SWEEP_BUSY``), and
a start waits for it.

6.2 Readout
-----------

Closed records are read out one at a time in the order in which they closed.
When one token or stop closes several records, they are read out in subarray
order. For each group g from 0 to G-1 of a record, the readout sends the data
packet and then the weight packet (4.2). It sends at full rate while
``m_axis_tready`` is high.

Readout reads of memory run ahead of the packets being sent, across headers,
weight packets, groups and records, so that only the read data buffer of
hx_lta paces them. hx_lta gives the readout a share of that buffer that
sustains 0.40 beats per cycle at a read latency of 256 cycles. A readout read
is issued only for a record in READOUT.

6.3 Walsh demodulation
----------------------

The receivers switch the phase of each antenna by 0 or 180 degrees in a Walsh
pattern of its own. When ``WALSH_CTRL.ENABLE`` is set in a frame's
configuration, every sample of antenna a in that frame is multiplied by a sign
w_a = +1 or -1 before it is correlated, so the products are

``V_ij = sum of w_i x_i conj(w_j x_j)``

over the samples that are not blanked and whose antennas are present. The two
polarizations of an antenna share its sign, so autocorrelations and the
cross-polarization products of one antenna do not change.

The sign is taken from the 128 Walsh functions of order 128 in natural
(Hadamard) order. Function m at step s (both 0 to 127) is -1 when the number of
ones in m AND s is odd and +1 otherwise, so function 0 is +1 at every step.
Antenna a uses function ``WALSH_INDEX`` a of its frame's configuration. The
sample at time k (0 to 255) of every channel of frame t has the phase

``phi = (256 t + k + OFFSET) mod 2^16``

its step is s = (phi >> p) mod 128 with p = STEP, and it is blanked when
phi mod 2^p is less than B = BLANK. A blanked sample is left out of every
product of every antenna. Legal values are p = 0 to 8 and B = 0 to 2^p - 1
(rule 7 of 5.3), so a step divides a frame, and every frame has exactly (256 /
2^p) * B blanked samples per channel whatever t and OFFSET are. The weight
factor of 4.2 follows:

``K = 4 * (256 - (256 / 2^p) * B) = 1024 - (B << (10 - p))``

The table below gives the values that the tests use.

====  =============  =====  ====================================
p     B              K      Step length at 1,024 channels
====  =============  =====  ====================================
0     0              1024   25.6 us
1     1              512    51.2 us
3     0, 1, 7        1024,  205 us
                     896,
                     128
8     0, 1, 255      1024,  6.55 ms
                     1020,
                     4
====  =============  =====  ====================================

The negation is exact at both widths, because it is applied to the 5-bit
multiplier operands: a 4-bit component of -8 becomes +8, and an 8-bit
component x = 16h + l (h the signed high nibble, l the unsigned low nibble)
becomes 16(-h) + (-l), with -h in -7 to 8 and -l in -15 to 0. A component of
-128 therefore becomes +128. The accumulator widths of release 1.0 still hold
(4.1).

ENABLE, STEP, BLANK, OFFSET and the indices of a frame are those of its own
configuration (old before t_c, new from t_c), and a frame's integration
carries ENABLE, STEP and BLANK in its headers (4.2). A flagged or absent
antenna contributes nothing, as without demodulation. With ENABLE clear no
sample is negated or blanked, K is 1,024, and the products and weights are
those of release 1.2.

6.4 Tied-array beams
--------------------

A tied-array beam is the weighted coherent sum of the antennas' voltages. Beam
b (0 to 3) in polarization p (0 X, 1 Y), at channel c and time k of a frame, is

``B_bp(c, k) = sum over present antennas a of W_b(2a + p, c) * d_a(k) * x_(2a+p)(c, k)``

with complex products (the sample is not conjugated). An antenna is present
when its bit is set in the frame's mask (the token's mask, 8.1), so an absent,
disabled or SK-flagged antenna adds nothing. d_a(k) is the Walsh factor of 6.3
of the frame's own configuration: 0 on a blanked spectrum, the sign w_a
otherwise, and 1 at every k when Walsh ENABLE is clear. c = 4g + i is the
channel's number on the chip (0 to 1,023), for channel i of group g.

The weight of beam b and signal s = 2a + p at channel c is formed from the
gain G_b(s) (8-bit two's complement real and imaginary parts, -128 to 127) and
the slope D_b(a) (16 bits, unsigned, in 2^-16 turns per channel) of the
frame's bank. With

``theta = (c * D_b(a)) mod 2^16``, ``j = theta >> 6``,

the phasor R(j) has real part round(127 cos(2 pi j / 1024)) and imaginary
part round(-127 sin(2 pi j / 1024)), rounded to the nearest integer (no value
falls on a tie), and the weight is

``W_b(s, c) = rnd(G_b(s) * R(j) / 128)``

where the complex product is exact and rnd rounds each part to the nearest
integer with ties away from zero: rnd(P / 128) = sign(P) * floor((abs(P) +
64) / 128). Each part of W lies in -254 to 254.

The sums are exact. For each component v of each beam, polarization and sample,
the output is

``y = sat(v)`` for shift S = 0, and ``y = sat(sign(v) * floor((abs(v) + 2^(S-1)) / 2^S))`` for S = 1 to 15

where S is the beam's SHIFT in the frame's configuration and sat clamps to
-127 to 127. Every component that sat changes counts once in the trailer of
its beam and in ``BEAM_SATURATED``. At 8 bits the samples are the 8-bit
components, and at 4 bits the 4-bit components, both with -8 and -128 allowed
(a negated -128 is +128 exactly, as in 6.3).

**Frames and passes.** hx_beam takes the frames in the order in which
hx_tsched takes them for compute, each with the configuration it carries
(enables, shifts, bank, width, Walsh fields, mask). A frame whose beam enables
are all zero gives no packet and takes no sequence number. For every other
frame hx_beam makes one pass, which starts when the previous pass has ended,
and reads every word of the frame once through its own port of the frame
buffer, where compute reads always have priority. At the start of a pass the
FIFO's free space is compared with the frame's packet (2 + 64E beats). If it
holds the whole packet, the space is reserved and the pass runs. Otherwise the
frame's packet is dropped: ``BEAM_DROPPED`` is counted, the ``BEAM_DROPPED``
interrupt cause is set, the sequence number advances, and the frame's slots
are released to hx_beam at once. The FIFO holds 516 beats, two packets of four
beams. A pass never waits for ``m_axis_beam``.

A pass takes at most the cycles in the table below from its start to its
release of the frame's slots (8.12), measured by the tests on every frame. A
pass produces at most one data beat per 16 cycles in the large build and per 8
cycles in the small build, on average over the pass, and beats can leave back
to back. A consumer that takes a beat at least that often never causes a drop,
even after a hold of the frame stream.

=======================  =============  =============  =============  =============
Figure                   Large, 4 bits  Large, 8 bits  Small, 4 bits  Small, 8 bits
=======================  =============  =============  =============  =============
Pass, cycles (at most)   4,864          10,496         2,688          6,272
=======================  =============  =============  =============  =============

A frame's slots return to FREE only when compute has released them and
hx_beam has finished or dropped the frame, so a pass can outlast the frame's
compute (a frame whose tiles are all skipped, or a small subarray) and hold its
slots for that time. Without subarrays a pass ends before the frame's compute
in every mode and width.

**Weight banks.** The gains and slopes are held in two banks. Every frame
carries the bank of its configuration from its opening. Bank k is *in use*
while a configuration that hx_ingest can open frames with names it (the
configuration in force, and also the new one while a swap commit is
pending), or while a frame whose configuration names it holds a slot (from
the frame's opening until its slots return to FREE, after hx_beam's pass).
Software writes only the shadow bank, the bank not in force in the values of
the last accepted START or COMMIT. A window write is refused (SLVERR, counted
as ``WINDOW_REFUSED``, no change) when the shadow bank is in use, that is while
a COMMIT with SWAP is between its acceptance and the first token at or after
its t_c, or while a frame of the shadow bank holds a slot. After a swap the
older bank becomes writable when the commit is no longer pending and the last
frame of that bank has returned its slots. It still holds the older weights, so
software writes a complete set before the next swap. A stop, a cancelled commit
or a swap never changes weights that a frame in flight still reads.

7 Reset, Ordering and Contention
================================

7.1 Reset
---------

``rst_n`` is synchronized by ``hx_reset_sync``, which asserts its output at
once when ``rst_n`` falls and releases it at the second rising edge of ``clk``
after ``rst_n`` rises. Every unit takes its own registered copy of that output,
and every tile engine registers its copy again inside the engine (one flop for
its control and drain, one per row of cells), so no reset flop drives the whole
block.

The ports are gated by the reset. Every valid and ready that the block drives
(``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_beam_tvalid``, every ``m_axi``
valid, ``m_axi_bready``,
``m_axi_rready``, every ``s_axil`` ready and valid) and ``irq`` are low
whenever ``rst_n`` is low, from time 0 and before any clock edge, and stay low
while the unit behind the port is still in reset. The gate is the OR of
``rst_n`` low, the synchronizer's output and the registered reset copy of that
unit, so ``rst_n`` is the one input that reaches outputs without a register. An
incoming valid or ready is gated the same way before it reaches the unit, so
the unit and the port agree on every transfer.

The reset latency is counted in rising edges of ``clk`` after ``rst_n`` rises.
The table below gives it for every port.

====================================  ========================  ==========================
Port                                  Unit behind it            First edge with a transfer
====================================  ========================  ==========================
``s_axis``                            hx_tpg, hx_ingest         4th
``m_axis``                            hx_readout                4th (no valid before a
                                                                start)
``m_axi``                             hx_lta                    4th (no valid before a
                                                                start)
``m_axis_beam``                       hx_beam                   4th (no valid before a
                                                                start)
``s_axil``                            hx_csr                    4th
``irq``                               hx_csr                    low until a cause is set
====================================  ========================  ==========================

Each unit's reset is released at the 3rd edge and each tile engine's at the
4th. A reset asserted in mid-traffic reaches every unit at the first edge after
``rst_n`` falls and every tile engine at the second; the ports are quiet from
the moment ``rst_n`` falls. Reset returns all control state to its defaults and
the block to stopped, clears the counters and registers, and abandons
outstanding AXI transactions, so the memory's responder must be reset with the
block. A packet in progress on ``s_axis`` at reset is lost. The first beat
after reset is taken as a header. The sweep (6.1) must finish before a start is
accepted.

7.2 Where requests meet
-----------------------

The outcome of every case in which two requests meet on one resource is listed
below.

=============================================  ============================================================
Case                                           Outcome
=============================================  ============================================================
Two packets for one antenna of one frame       The first good one is used, the second is ``DUPLICATE``
Packet for a frame at the moment it times out  The timeout applies first: the packet is ``LATE``
Third frame and a completion in one cycle      The completion closes its entry; the third frame then
                                               closes the older remaining entry if the window is full
Slot request with no FREE slot                 The frame is dropped (3.4)
Slot release and a slot request in one cycle   The request sees the slot still in COMPUTE
RMW of one address by consecutive frames       The later frame's read waits until the earlier frame's
                                               write of that burst has its response
RMW reads (ID 0) and readout reads (ID 1)      Both issue; they never touch one word at once, because a
                                               record is read only in READOUT
Token that opens a record that cannot open     The token is held until every record it opens can open
                                               (6.1)
Weight update and weight readout in one half   Both proceed on different storage rows; the banks arbitrate
                                               their ports, and neither result changes
Stop and a token in flight                     Tokens already issued are integrated; the stop ends the
                                               integration after them
Commit and a boundary                          Frames before t_c keep the old configuration, frames at
                                               or after it take the new one (5.3)
Register read and write in one cycle           The read returns the old value
Memory error response and record handover      The error is recorded in its record before the record
                                               leaves CLOSING, because CLOSING waits for every write
                                               response and every RMW read precedes its write (7.3)
Reset with a memory response outstanding       The response is abandoned with the transaction; no
                                               counter, flag or interrupt cause survives the reset
W1C and a new event on one bit                 The bit stays set, in ``IRQ_STATUS`` and in ``SK_STATUS``
CLEAR_COUNTERS and an event in one cycle       The event is not counted (5.4)
SK verdict and its frame's close in one cycle  The frame closes, and the verdict is applied to it in the
                                               token queue
Pending SK verdict and its frame's token       The token waits at the head of the queue until the verdict
                                               is written
START and STOP in one write                    STOP wins
Compute read and beam read of one macro        The compute read is served, the beam read is not granted in
in one cycle                                   that cycle and is offered again (8.12)
Compute release of a slot still owed to        The slot stays in COMPUTE until hx_beam releases it, and
hx_beam                                        returns to FREE in the cycle after the later release
Window write to the shadow bank while a        Refused (SLVERR, ``WINDOW_REFUSED``), weights unchanged
frame of that bank holds a slot
Window write after a swap COMMIT is accepted   Refused until the first token at or after t_c has been
and before it takes effect                     taken from the token queue by hx_dump and the older
                                               bank's frames have returned their slots
STOP cancelling a pending swap                 Frames already opened with either bank keep it and keep it
                                               in use until their slots are FREE. The swap stays in the
                                               values of the last accepted COMMIT, so the window reaches
                                               the older bank (refused while a frame of it holds a slot)
                                               and the next START without SWAP applies the newer bank
Reset                                          Bank 0 is in force and bank 1 is the shadow bank; the
                                               banks' contents are not reset
Window write and the COMMIT that swaps         Register writes are taken one at a time, so the write
                                               reaches the bank that was shadow before the COMMIT
Window read while hx_beam reads the same bank  The window read waits for the weight fill and returns the
                                               shadow bank's word
Beam FIFO without room at a pass start         The frame's packet is dropped whole and counted; frames
                                               later in the queue are judged at their own pass start
=============================================  ============================================================

7.3 Memory errors
-----------------

A response with bit 1 of ``m_axi_bresp`` or ``m_axi_rresp`` set (SLVERR 2 or
DECERR 3) is a memory error. OKAY and EXOKAY are not. The block neither retries
nor stops, and its data path is unchanged. An RMW read beat in error is
accumulated as returned and its burst is written as usual, a write response in
error acknowledges its write, and a readout beat in error is sent as returned.
Each error is counted once per write response or read beat in events 23 to 25
(5.4), and each count sets the interrupt cause ``MEM_ERROR`` (5.5).

The ERROR header bit (4.2) marks the packets whose data may be affected. The
table below gives the packets that carry it.

======================================  ==============================================================
Memory error                            Packets with ERROR set
======================================  ==============================================================
Write response or RMW read beat (ID 0)  Every data and weight packet of the record of that burst
                                        (its subarray and half)
Readout read beat (ID 1) of the data    The weight packet of group g and every later packet of the
of group g                              same record
======================================  ==============================================================

The ID 0 errors are kept as one flag per record. The flag is cleared when the
record opens and set by an error of any burst of that record's subarray in
that half. Every such error reaches the flag before the record leaves CLOSING
(7.2), so the flag is final before the first packet of the record is sent.
Saturation is kept in the same way per record and group.

A readout error takes effect when the errored beat is sent on ``m_axis``. A
header sent after that beat carries ERROR and a header sent before it does not,
however far the readout has read ahead. The readout error is cleared when the
next record's first header is sent. A group with FRAMES = 0 reads no memory and
cannot cause a readout error.

8 Unit Interfaces
=================

This section fixes the signals between units. All units take ``clk`` and a
synchronous active-high ``rst``, each unit its own registered copy of the
output of ``hx_reset_sync`` (7.1). Handshakes are valid/ready as in section 2.

8.1 Frame token (hx_ingest to hx_dump)
--------------------------------------

=========================  ==============  ====================================================
Signal                     Width           Meaning
=========================  ==============  ====================================================
``tok_valid/tok_ready``    1               Handshake
``tok_stop``               1               Stop marker: no frame, sent after the last token of
                                           a stop
``tok_t``                  32              t
``tok_group``              8               g
``tok_slot``               3               Frame buffer slot (READY), times 0 to 127 at 8 bits
``tok_slot2``              3               Second slot of an 8-bit frame (times 128 to 255);
                                           equal to ``tok_slot`` at 4 bits
``tok_mask``               ``NUM_ANT``     Valid bitmap: antennas present and passing the
                                           spectral-kurtosis window (3.7)
``tok_cfg``                ``HX_CFG_W``    Global configuration {groups, interval, width,
                                           mode}; the interval field is subarray 0's
``tok_blocks``             32              Block mask of subarray s in bits 8s+7:8s
``tok_intervals``          16              Interval of subarray s in bits 4s+3:4s
``tok_epochs``             4               Configuration epoch of subarray s in bit s (5.3)
``tok_walsh``              ``HX_WALSH_W``  Walsh fields of the frame's configuration
                                           {offset, blank, step, enable} (6.3)
``tok_beam``               ``HX_BEAM_W``   Beam fields of the frame's configuration {bank,
                                           shifts, enables}, as ``ACTIVE_BEAM_CTRL`` (6.4)
=========================  ==============  ====================================================

The subarray fields of a stop marker are don't care.

8.2 Frame command (hx_dump to hx_tsched)
----------------------------------------

The frame token fields ``slot``, ``slot2``, ``t``, ``group``, ``mask``,
``cfg``, ``blocks``, ``walsh`` and ``beam``, renamed ``frm_*``, plus ``frm_halves`` (4 bits, bit s the half of
subarray s's current record) and ``frm_firsts`` (4 bits, bit s set when the
frame is the first of its group in subarray s's record), with handshake
``frm_valid/frm_ready``. Bits of subarrays without blocks are zero. hx_tsched
acquires the frame's slots when it starts the frame. Mode, width and tile
table are taken from ``frm_cfg`` of each frame, and each tile's subarray from
``frm_blocks``: full-polarization tile (rb, cb) belongs to s when blocks rb and
cb are in M_s, and parallel-hand tile (RB, CB) of either half when blocks 2RB,
2RB+1, 2CB and 2CB+1 are. A tile of no subarray is skipped: no engine computes
it, and a round whose engines are all skipped may be left out. A frame in
which every tile is skipped cannot come from hx_dump, because every block
of a subarray has its diagonal tile, pairs stay whole in parallel hand and
a commit that leaves every mask empty is refused (rules 2 and 4 of 5.3).
hx_tsched and hx_lta still complete such a frame through ``frame_skip``
(section 8.6).

hx_tsched forms the phase of each chunk's first time from ``frm_t`` and OFFSET
and passes it with the frame's other Walsh fields to hx_opnet, which forms the
phase, step, blank and signs of every sample from them and from the entry of
the frame's first slot in the Walsh index table (8.4).

8.3 Frame buffer ownership and fill port (hx_ingest to hx_ftbuf)
----------------------------------------------------------------

A 4-bit frame owns one slot and an 8-bit frame owns two. Every ownership event
names the frame's slots together, with ``*_pair`` high for an 8-bit frame, and
the two slots of a pair change state in the same cycle. The signals are listed
below.

=========================================================  ==========  ==============================================
Signal                                                     Width       Meaning
=========================================================  ==========  ==============================================
``fill_start``, ``fill_start_slot``                        1, 3        FREE to FILL (a frame opens)
``fill_start_pair``, ``fill_start_slot2``                  1, 3        Second slot of an 8-bit frame, FREE to FILL
``fill_done``, ``fill_done_slot``                          1, 3        FILL to READY (its token enters the
                                                                       token queue)
``fill_done_pair``, ``fill_done_slot2``                    1, 3        Second slot, FILL to READY
``wr_valid``                                               1           Write two words
``wr_slot``, ``wr_ant``, ``wr_ch``, ``wr_pair``            3, 6, 2, 3  Slot (FILL), antenna, channel, word pair
``wr_data``                                                512         Word 2 * ``wr_pair`` in bits 255:0, word
                                                                       2 * ``wr_pair`` + 1 in bits 511:256
``slot_free``                                              6           Slots in FREE
``index_wr_valid``, ``index_wr_slot``                      1, 3        Write the Walsh index entry of a FILL slot
``index_wr_data``                                          7N          Index of antenna a in bits 7a+6:7a (N is
                                                                       ``NUM_ANT``)
=========================================================  ==========  ==============================================

hx_ftbuf keeps one Walsh index entry per slot (6 x 448 bits in the large
build, 6 x 224 in the small one) in flops. hx_ingest writes the entry of a
frame's slot, of its first slot for an 8-bit frame, in the cycle after the
``fill_start`` that opens the frame, with the indices of the configuration of
the frame's t. The slot is then in FILL, and a write to a slot in any other
state is an access error. A frame opened as dropped has no slot and writes no
entry. The entry is owned with the slot's data, so it is written only by the
FILL owner and read only by the COMPUTE owner.

A 256-bit frame buffer word holds one antenna, one channel and one chunk. At 4
bits a chunk is 16 times, and byte 2m+p holds time m, polarization p. At 8 bits
a chunk is 8 times, and bytes 4m to 4m+3 hold time m as X real, X imaginary,
Y real, Y imaginary. A slot holds 16 chunks per antenna and channel. 4-bit
chunk u (times 16u to 16u+15) is chunk u of the slot. 8-bit chunk k (times 8k
to 8k+7, k = 0 to 31) is chunk k mod 16 of ``tok_slot`` for k < 16 and of
``tok_slot2`` otherwise. An input beat therefore fills one word pair: at 4 bits
payload beat b writes pair b mod 8 of channel b / 8, and at 8 bits payload beat
b writes pair (b mod 16) mod 8 of channel b / 16 in ``tok_slot`` when b mod 16
is below 8 and in ``tok_slot2`` otherwise.

8.4 Frame buffer compute port (hx_tsched and hx_opnet to hx_ftbuf)
-------------------------------------------------------------------

===================================================  =====  ======================================================
Signal                                               Width  Meaning
===================================================  =====  ======================================================
``acquire``, ``acquire_slot``                        1, 3   READY to COMPUTE; must be the oldest READY frame
``acquire_pair``, ``acquire_slot2``                  1, 3   Second slot of an 8-bit frame, acquired together
``acquire_beam``                                     1      With ``acquire``: the frame enables a beam, so its
                                                            slots are owed to hx_beam (8.12)
``rd_valid``                                         1      Read four words
``rd_slot``                                          3      Slot (COMPUTE)
``rd_quad``                                          4      Antennas 4q to 4q+3
``rd_ch``                                            2      Channel
``rd_chunk``                                         4      Chunk of the slot (8.3)
``rd_data``                                          1024   Word of antenna 4q+i in bits 256i+255:256i,
                                                            ``HX_FTBUF_RD_LATENCY`` (2) cycles after ``rd_valid``
``rd_data_valid``                                    1      ``rd_valid`` delayed by the latency
``release_valid``, ``release_slot``                  1, 3   Compute's release (COMPUTE to FREE, or to FREE
                                                            after hx_beam's release when owed)
``release_pair``, ``release_slot2``                  1, 3   Second slot, released together
``index_rd_valid``, ``index_rd_slot``                1, 3   Read the Walsh index entry of a COMPUTE slot
``index_rd_data``                                    7N     The entry, ``HX_FTBUF_RD_LATENCY`` cycles after
                                                            ``index_rd_valid``, antenna a in bits 7a+6:7a
===================================================  =====  ======================================================

hx_opnet reads the index entry of a frame's first slot once, with the last
quad read of the frame's first chunk, and keeps a copy with each of its two chunk buffers,
so that every chunk carries the indices of its own frame. hx_tsched releases a
slot after its last chunk read, while the last chunk is still being consumed,
and the slot can then be reopened and its entry rewritten before the frame's
last sample is formed. A read of the entry of a slot that is not in COMPUTE is
an access error.

hx_ftbuf flags an access error (a checker fails) when an event, a data access
or an index table access names a slot that is not in the expected state, when only one slot of an 8-bit frame is named, or
when an acquire does not name the oldest READY frame.

8.5 Engine inputs and flow control (hx_tsched and hx_opnet to hx_tile)
----------------------------------------------------------------------

Per engine e: ``stage_en`` (``HX_NUM_STAGES`` bits), the lane operands
``row_re``, ``row_im``, ``col_re``, ``col_im`` (16 lanes of 5-bit signed, lane l
in bits 5l+4:5l), ``row_valid`` and ``col_valid`` (16 bits), and the unit tag
(``HX_UTAG_W``). Shared by all engines: ``first``, ``last`` and ``shift``
(``HX_SHIFT_W``). A sample pass moves one stage per enabled clock. Stage
enables are the registered sample valid delayed per stage, so every stage is
clocked exactly once per sample pass and nothing downstream of the head ever
holds a pass back.

At 8 bits each sample takes four passes, high by high, high by low, low by high
and low by low, with shifts ``HX_SHIFT_8``, ``HX_SHIFT_4``, ``HX_SHIFT_4`` and
``HX_SHIFT_0``. A high part is the signed upper nibble of the 8-bit component,
sign-extended to 5 bits. A low part is the unsigned lower nibble, zero-extended
to 5 bits (0 to 15). A unit then takes 1,024 cycles.

With demodulation enabled, hx_opnet negates both components of both
polarizations of every antenna whose sign is -1 in every pass of the sample,
and drives zero operands on every lane that is not held in every pass of a
blanked sample (6.3). The operand ranges are then -8 to 8 at 4 bits, -8 to 8
for a high part and -15 to 15 for a low part. A lane that is held (flagged
antenna or idle engine) keeps its operand register unchanged, blanked or not,
so the operands of held lanes still never toggle.

Flow control acts only at the head (hx_tsched), from registered state. hx_tile
returns ``drain_tail`` per engine, a registered flag that is high when the
engine's shadow bank holds at most ``HX_DRAIN_TAIL`` (24) cells that have not
yet left on the drain. hx_lta returns ``drain_room`` per engine, a registered
flag that is high when a reservation of ``HX_DRAIN_TAIL`` cells can be granted.
Each unit has one hold pass, 18 passes before its last one (pass 237 of 256
at 4 bits, 1,005 of 1,024 at 8 bits). The compute front end issues the hold
pass only in a cycle in which, for every engine active in that unit,
``drain_tail`` and ``drain_room`` are high, and in that cycle hx_tsched pulses
``drain_reserve`` for each such engine. Until then the head holds (a bubble)
and hx_opnet's reads stop by their own local handshake. From the hold pass to
the shadow load there are at least ``HX_DRAIN_TAIL`` cycles, which cover the
remaining drain at one cell per cycle plus the flags' registered delays, so the
shadow bank is empty when the last pass reaches it. hx_lta must raise
``drain_ready`` within two cycles of a reservation.

The unit tag fields are channel (1:0), memory tile index (7:2), group (15:8),
half (16, of the tile's subarray's record), first (17, of that record), frame_last
(18, the final unit of its frame on that engine), mode (19) and subarray
(21:20). frame_last is set on the final unit that the engine computes in the
frame, so skipped units after it do not delay it.

8.6 Drain and drain credits (hx_tile to hx_lta)
-----------------------------------------------

Per engine: ``drain_valid/drain_ready``, ``drain_re`` and ``drain_im`` (32-bit,
sign-extended sums), ``drain_cell`` (8 bits, row * 16 + col, in order 0 to 255),
``drain_tag`` and ``drain_last`` (cell 255). ``drain_ready`` is driven from a
flop in hx_lta. Per engine, ``drain_reserve`` (hx_tsched to hx_lta) and
``drain_room`` (hx_lta to hx_tsched) carry the reservation of 8.5. A
reservation covers the cells of the engine's drain in progress that hx_lta has
not yet accepted, which are at most ``HX_DRAIN_TAIL`` because ``drain_tail`` was
high, and hx_lta holds ``drain_ready`` high for each of them until the drain's
``drain_last`` cell is accepted. A reservation made while no drain is in
progress covers nothing. hx_tsched makes at most one reservation per engine and
unit, and ``drain_room`` may still read high in the cycle after a reservation.

An engine that computes no unit of a frame carries no frame_last for it. For
such an engine hx_tsched pulses ``frame_skip`` (per engine) once for the
frame, with ``frame_skip_units`` (2 bits per engine) holding the number of
units issued to that engine since reset, modulo 4, at the pulse. hx_lta counts
the frame as drained by that engine once it has accepted the ``drain_last``
cell of that many units (modulo 4), so the skip takes its place in the frame
order behind the engine's drains still in flight. hx_lta takes every skip
pulse, and holds as many uncounted skips per engine as its frame window lets
hx_tsched run ahead. Fewer than four units of an engine are ever issued and
not yet drained, so the count modulo 4 is unambiguous.

8.7 Integration control and readout
-----------------------------------

The signals between hx_lta, hx_dump, hx_readout and hx_csr are listed below.
``*_region`` signals name a half.

==============================  ============================  =========================================
Signal                          From, to                      Meaning
==============================  ============================  =========================================
``frame_done``                  hx_lta to hx_dump             One pulse per frame, in frame order,
                                                              after every write of it is acknowledged,
                                                              also for frames with skipped units
``sat_event``,                  hx_lta to hx_dump, hx_csr     A written beat newly saturated a
``sat_region``, ``sat_sub``,                                  component of the record of that half and
``sat_group``                                                 subarray, in that group
``rd_*``                        hx_readout to hx_lta          Reads on ID 1 (address, length, data,
                                                              last); no data ready
``rd_error``                    hx_lta to hx_readout          With each ``rd_*`` data beat: its
                                                              ``m_axi_rresp`` was SLVERR or DECERR
``err_valid``,                  hx_lta to hx_dump             Pulse: a write response or RMW read
``err_region``, ``err_sub``                                   beat of that half and subarray had an
                                                              error; never later than the
                                                              ``frame_done`` pulse of its frame
``mem_errors``                  hx_lta to hx_csr              Event pulses 23 to 25 (5.4)
``record_state``                hx_dump to hx_csr             State of record r in bits 2r+1:2r
``stop_done``                   hx_dump to hx_csr             Stop finished: every record FREE
``integration_sent``,           hx_readout to hx_csr          Pulse: the last weight packet of a record
``integration_sent_sub``                                      of that subarray was sent
==============================  ============================  =========================================

hx_dump hands closed records to hx_readout in READOUT order (6.2). The
signals are listed below.

==============================  =====  =====================================================
Signal                          Width  Meaning
==============================  =====  =====================================================
``record_valid/record_ready``   1      The oldest record in READOUT not yet taken
``record_sub``                  2      Its subarray
``record_region``               1      Its half
``record_index``                32     Its integration index I
``record_cfg``                  15     Its configuration, interval field n_s
``record_blocks``               8      Its block mask
``record_error``                1      Its ID 0 memory error flag, final when offered
``record_walsh``                29     Its Walsh fields {offset, blank, step, enable}, as
                                       ``tok_walsh`` of its frames
``record_done``                 1      Pulse: the oldest taken record not yet freed is done
                                       and returns FREE
``info_valid/info_ready``       1      Group information request
``info_sub``, ``info_region``,  2, 1,  Record and group asked for
``info_group``                  8
``info_clear``                  1      Clear that group's frame count and saturation flag
                                       at the transfer
``info_frames``                 11     Frame count, valid in the cycle of the transfer
``info_saturated``              1      Saturation flag, valid in the cycle of the transfer
==============================  =====  =====================================================

hx_readout may take a second record before the first is done, so that its
reads run ahead across records, and it never holds more than two. hx_dump
counts a record as taken from the transfer on, and records are done in the
order taken. A record can be taken in the cycle of another's ``record_done``. An information request with ``info_clear`` low changes nothing.

The signals between hx_dump, hx_readout and hx_wgt are listed below.

==============================  =========  ===============================================
Signal                          Width      Meaning
==============================  =========  ===============================================
``update_valid/update_ready``   1          Weight update of one frame (hx_dump to hx_wgt)
``update_group``                8          Group g of the frame
``update_mask``                 NUM_ANT    Antennas present in the frame
``update_blocks``               32         Block mask of subarray s in bits 8s+7:8s
``update_regions``              4          Half of subarray s's current record in bit s
``update_busy``                 1          hx_wgt to hx_dump: an update pass is running
``read_valid/read_ready``       1          Weight read of one group (hx_readout to hx_wgt)
``read_region``                 1          Half
``read_group``                  8          Group
``read_blocks``                 8          Block mask of the record
``weight_valid/weight_ready``   1          Weight beats (hx_wgt to hx_readout)
``weight_data``                 512        One beat of the weight payload (4.2)
``weight_last``                 1          Last beat of the read
``read_busy``                   1          hx_wgt to hx_readout: a read-and-clear is still
                                           clearing rows
``sweep_busy``                  1          hx_wgt to hx_dump: the reset sweep is running
==============================  =========  ===============================================

A weight update adds, for each block pair (bi <= bj) whose blocks are both in
the mask of one subarray s, one to count (i, j) of that pair's row of group g
in half h_s, for every i and j whose antennas 8bi+i and 8bj+j are both present.
Rows of block pairs of no subarray are not touched. A weight read returns the
squares of every block pair of ``read_blocks`` in full-polarization tile
order, four beats each (4.2), and clears those rows. An update and a read in
the same half touch different rows and may run at the same time.

8.8 Configuration and commit (hx_csr to hx_ingest)
--------------------------------------------------

hx_ingest keeps the configuration in force and resolves commits (5.3). The
signals are listed below.

=============================  ================  ===========================  ================================================
Signal                         Width             From, to                     Meaning
=============================  ================  ===========================  ================================================
``run_start``                  1                 hx_csr to hx_ingest          START accepted; apply ``cfg_shadow`` at once
``run_stop``                   1                 hx_csr to hx_ingest          STOP accepted
``commit``                     1                 hx_csr to hx_ingest          COMMIT accepted (running, none pending, legal)
``cfg_shadow``                 ``HX_CFG_W``      hx_csr to hx_ingest          Values a start or commit applies, held from
``ant_enable_shadow``          ``NUM_ANT``                                    the COMMIT until the next START or COMMIT
``commit_pending``             1                 hx_ingest to hx_csr          A commit waits for its first token at or
                                                                              after t_c
``commit_done``                1                 hx_ingest to hx_csr          Pulse: a commit took effect
``cfg_active``                 ``HX_CFG_W``      hx_ingest to hx_csr          Configuration of the newest token, or of
``ant_enable_active``          ``NUM_ANT``                                    the start before the first token
``sub_blocks_shadow``          32                hx_csr to hx_ingest          Subarray masks and intervals that a start or
``sub_intervals_shadow``       16                                             commit applies, held as ``cfg_shadow``
``commit_subs``                4                 hx_csr to hx_ingest          Subarrays named by the accepted COMMIT (all
                                                                              four when SUBARRAYS was 0)
``sub_blocks_active``          32                hx_ingest to hx_csr          Subarray masks and intervals of the newest
``sub_intervals_active``       16                                             token, or of the start before the first token
``sk_enable_shadow``           4                 hx_csr to hx_ingest          SK enables and windows that a start or commit
``sk_windows_shadow``          128                                            applies, held as ``cfg_shadow``; window s in
                                                                              bits 32s+31:32s as ``SK_WINDOW[s]``
``sk_enable_active``           4                 hx_ingest to hx_csr          SK enables and windows in force, changing
``sk_windows_active``          128                                            with ``sub_blocks_active``
``sk_flag``                    1                 hx_ingest to hx_csr          Pulse, registered: a verdict failed (event 27)
``sk_flag_ant``                ``HX_ANT_W``      hx_ingest to hx_csr          Antenna of that verdict, valid with ``sk_flag``
``walsh_shadow``               ``HX_WALSH_W``    hx_csr to hx_ingest, hx_tpg  Walsh fields and indices that a start or commit
``walsh_index_shadow``         7 x ``NUM_ANT``                                applies, held as ``cfg_shadow``
``walsh_active``               ``HX_WALSH_W``    hx_ingest to hx_csr          Walsh fields and indices in force, changing
``walsh_index_active``         7 x ``NUM_ANT``                                with ``cfg_active``
``commit_timed``               1                 hx_csr to hx_ingest          The COMMIT is timed, valid with ``commit``
``commit_time``                32                hx_csr to hx_ingest          Its t_c, ``COMMIT_TIME`` at the write, valid with
                                                                              ``commit``
``commit_ack``                 1                 hx_ingest to hx_csr          Pulse, registered: hx_ingest took or refused the
                                                                              commit, one to three cycles after ``commit``
``commit_late``                1                 hx_ingest to hx_csr          Valid with ``commit_ack``: refused by rule 11
``commit_tc``                  32                hx_ingest to hx_csr          t_c of the pending commit, valid while
                                                                              ``commit_pending``
``beam_shadow``                ``HX_BEAM_W``     hx_csr to hx_ingest          Beam fields that a start or commit applies,
                                                                              held as ``cfg_shadow``; BANK already chosen
                                                                              (flipped when SWAP was set)
``beam_active``                ``HX_BEAM_W``     hx_ingest to hx_csr          Beam fields in force, changing with
                                                                              ``cfg_active``
``bank_frames``                2                 hx_ingest to hx_csr          Registered: bit k high while a frame opened
                                                                              with bank k holds a slot that is not FREE
=============================  ================  ===========================  ================================================

hx_csr pulses ``commit`` once per COMMIT that it accepts, and gets exactly one
``commit_ack`` for it, unless a STOP or START is accepted before the ack, in
which case the commit is cancelled and no ack follows. hx_csr refuses every
COMMIT from its own acceptance up to and including the ack cycle as it refuses
one while pending,
and updates its copy of the values in force at the ack when ``commit_late`` is
low. The Walsh buses are ordered as in 8.1 and 8.3.

hx_csr refuses a COMMIT while ``commit_pending`` is high, and checks the rules
of 5.3 against its own copy of the values that the last accepted START or
COMMIT applied. ``run_start``, ``run_stop`` and ``commit`` are never high
together. The interval field of ``cfg_shadow`` is subarray 0's shadow interval,
and hx_ingest applies it only when subarray 0 is named.

8.9 Spectral-kurtosis pipeline (hx_ingest to hx_ingest_sk)
-----------------------------------------------------------

``hx_ingest_sk`` sits inside hx_ingest. It takes the payload beats that
hx_ingest writes to the frame buffer, one per cycle with no stall, and returns
one verdict per packet whose last beat set an arrival bit. Its signals are
listed below.

=====================  ================  =========  ============================================================
Signal                 Width             Direction  Meaning
=====================  ================  =========  ============================================================
``beat_valid``         1                 in         A payload beat of an accepted header whose frame is open, with
                                                    ``tkeep`` all ones (the frame buffer write condition)
``beat_data``          512               in         The beat, in the order of 3.2
``beat_index``         6                 in         Payload beat number b, 0 to 31 (4-bit) or 0 to 63 (8-bit)
``beat_wide``          1                 in         8-bit samples
``beat_end``           1                 in         The beat sets its packet's arrival bit (valid with
                                                    ``beat_valid``)
``judge``              1                 in         The packet is judged (3.7), valid with every beat
``lower``, ``upper``   16 each           in         L and U of the packet, valid with every beat
``verdict_valid``      1                 out        Registered pulse, exactly ``HX_SK_LATENCY`` cycles after
                                                    the cycle of ``beat_end``
``verdict_pass``       1                 out        The packet passes: ``judge`` low, or all eight pairs pass
``verdict_low``        8                 out        Bit 2c+p: pair (c, p) fails L * S1^2 <= 2^20 * S2
``verdict_high``       8                 out        Bit 2c+p: pair (c, p) fails 2^20 * S2 <= U * S1^2
``verdict_zero``       8                 out        Bit 2c+p: pair (c, p) has S1 = 0
=====================  ================  =========  ============================================================

Channel c of a packet is beats 8c to 8c+7 at 4 bits and 16c to 16c+15 at 8
bits. The sums of a channel restart at its first beat, so a packet cut short
leaves nothing behind for the next one, and a packet without ``beat_end``
gives no verdict. ``judge``, ``lower`` and ``upper`` may change in the cycle
after ``beat_end``, so the pipeline carries with each channel what it needs.
The three pair vectors are computed for every packet, judged or not, and are
valid with ``verdict_valid``. hx_ingest writes the valid bitmap from
``verdict_valid`` and ``verdict_pass`` in the cycle in which they are high,
with the slot and antenna that it kept at ``beat_end``.

8.10 Test pattern source (hx_tpg)
---------------------------------

hx_tpg sits between ``s_axis`` and hx_ingest. It passes ``s_axis`` through when
``tpg_enable`` is low and drives its own packets otherwise (5.6). hx_csr gives
it ``tpg_enable``, ``tpg_pattern``, ``tpg_width``, ``tpg_groups``,
``tpg_period``, ``tpg_seed``, ``tpg_t0`` and ``tpg_ant`` from the static
registers, ``walsh_shadow`` and ``walsh_index_shadow`` (8.8), and ``running``
(high from an accepted START until a STOP). hx_tpg returns the
``EXT_DISCARDED`` event pulse.

The interface between hx_tsched and hx_opnet is internal to that unit pair and
is described in its own section.

8.11 Beam frame hand-off (hx_tsched to hx_beam)
-----------------------------------------------

When hx_tsched takes a frame whose ``frm_beam`` enables at least one beam, it
pulses ``beam_frm_valid`` in the cycle of the frame's ``acquire`` (with
``acquire_beam`` high), also for a frame all of whose tiles are skipped. The
signals are registered in hx_tsched. There is no ready, because hx_beam
queues one entry per slot and every queued frame owns at least one slot.

==========================  ==============  ===================================================
Signal                      Width           Meaning
==========================  ==============  ===================================================
``beam_frm_valid``          1               Pulse: a frame that enables a beam is taken
``beam_frm_slot``           3               First slot (times 0 to 127 at 8 bits)
``beam_frm_slot2``          3               Second slot at 8 bits, equal to ``beam_frm_slot``
                                            at 4 bits
``beam_frm_t``              32              t
``beam_frm_group``          8               g
``beam_frm_mask``           ``NUM_ANT``     Antennas present (``frm_mask``)
``beam_frm_width``          1               Sample width (``frm_cfg`` WIDTH)
``beam_frm_walsh``          ``HX_WALSH_W``  Walsh fields (``frm_walsh``)
``beam_frm_beam``           ``HX_BEAM_W``   Beam fields (``frm_beam``)
==========================  ==============  ===================================================

8.12 Beam read port (hx_beam to hx_ftbuf)
-----------------------------------------

hx_beam reads one 256-bit word (one antenna, one channel, one chunk, 8.3) per
granted request. It works on one chunk pair (2m, 2m+1) of a slot and channel at
a time and offers one request for each chunk of the pair every cycle. The
request signals are registers of hx_beam. hx_ftbuf grants at most one of them
in the same cycle: a request is *free* when no compute read of that cycle
(``rd_valid``) reaches its macro, that is unless ``rd_slot`` equals
``beam_rd_slot``, ``rd_chunk[0]`` equals the request's parity and, in the large
build, ``rd_quad[3]`` equals bit 5 of the request's antenna. The preferred
request is granted when it is free, and the other one otherwise when it is
free. The grant depends only on registers of hx_beam and hx_opnet, and hx_beam
uses it only to advance its request registers and to mark the returning data.

==================================  =============  ==================================================
Signal                              Width          Meaning
==================================  =============  ==================================================
``beam_rd_req``                     2              Bit 0 requests chunk 2m, bit 1 chunk 2m+1
``beam_rd_slot``                    3              Slot of the pair (COMPUTE, owed)
``beam_rd_ch``                      2              Channel
``beam_rd_pair``                    3              m; the chunks are 2m and 2m+1 of the slot
``beam_rd_ant0``, ``beam_rd_ant1``  6, 6           Antenna of the chunk 2m and chunk 2m+1 requests
``beam_rd_prefer``                  1              1 prefers chunk 2m+1 when both are free
``beam_rd_grant``                   2              Combinational: the request granted this cycle
``beam_rd_data``                    256            The granted word, ``HX_FTBUF_RD_LATENCY`` (2)
                                                   cycles after the grant
``beam_rd_data_valid``              1              The grant delayed by the latency
``beam_index_rd_valid``             1              Read the Walsh index entry of an owed slot
``beam_index_rd_slot``              3              Its slot (the frame's first slot)
``beam_index_rd_data``              7N             The entry, ``HX_FTBUF_RD_LATENCY`` cycles later
``beam_done_valid``                 1              hx_beam releases a frame (pass finished or dropped)
``beam_done_slot``                  3              The frame's first slot
``beam_done_pair``                  1              High for an 8-bit frame, both slots together
``beam_done_slot2``                 3              Second slot of an 8-bit frame
``slot_owed``                       6              Slots owed to hx_beam
==================================  =============  ==================================================

A slot is *owed* from the ``acquire`` with ``acquire_beam`` high until
``beam_done_valid`` names it. A slot in COMPUTE that compute has released and
that is still owed stays in COMPUTE, and goes to FREE in the cycle after the
later of the two releases. A beam read, an index read or a release by hx_beam
of a slot that is not owed and in COMPUTE is an access error, as is a compute
read of a slot that compute has released. No macro serves a compute read and a
beam read in one cycle, and an owed slot never goes FREE.

8.13 Weight window port (hx_csr to hx_beam)
-------------------------------------------

hx_csr forwards each accepted ``BEAM_WINDOW`` access of an antenna that the
build has to hx_beam, which holds the two weight banks on single-port macros.
hx_csr has decided a refusal before it forwards a write, so hx_beam never
refuses. ``win_valid`` and the fields are held from hx_csr's registers until
``win_done``, and a new access starts at the earliest in the cycle after
``win_done``. hx_beam ignores ``win_valid`` and the fields in the cycle of
``win_done``, so a source may lower ``win_valid`` there. hx_beam gives its own
weight fill priority at the bank's port.

=====================  =====  ==========================================================
Signal                 Width  Meaning
=====================  =====  ==========================================================
``win_valid``          1      An access is offered
``win_write``          1      1 write, 0 read
``win_bank``           1      Bank (the shadow bank)
``win_beam``           2      b
``win_ant``            6      a
``win_word``           1      0 gains, 1 slope (``HX_BEAM_WORD_*``)
``win_wdata``          32     Write data, as the window word
``win_done``           1      Registered pulse: the access is done
``win_rdata``          32     Read data with ``win_done`` (zero for a write)
=====================  =====  ==========================================================

hx_beam's events reach hx_csr as ``beam_packet`` (pulse per packet whose last
beat is sent), ``beam_dropped`` (pulse per dropped packet) and
``beam_sat_count`` (``HX_BEAM_SAT_COUNT_W`` bits, the components that saturated
in one output beat, in the cycle the beat is written to the FIFO), all
registered.
