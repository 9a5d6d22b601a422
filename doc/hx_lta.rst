..
   ===========================================================================
   hx_lta.rst : long-term accumulator microarchitecture and protocol models
   ===========================================================================

==================================
hx_lta Long-Term Accumulator
==================================

1 Design
========

hx_lta adds every drained tile cell into its 2x32-bit word in external memory.
Each engine's cells are packed into 512-bit beats and the beats into 8-beat
bursts (``HX_RMW_BURST_BEATS``). A burst is one read-modify-write: it is read on
ID 0 (``HX_AXI_ID_RMW``), added with saturation and written back on ID 0. A
burst of the first frame of its group in an integration (tag bit first) is
written without a read. Readout reads from hx_readout share the read address
channel on ID 1 (``HX_AXI_ID_READOUT``). Their data passes through the readout
ring of the read data buffer and bypasses the accumulator.

The datapath is shown below.

.. code-block:: text

   s_drain[e] --> packer e --> contribution buffer e --+
                      |                                |
                      v                                v
               completion arbiter --> issue queue --> compare --> issue --> tracker ring
                                                                  |           |  (write order)
                                                   RMW AR --+     |           v
   s_rd ------------------------------------------> AR arbiter -> m_axi_ar    add path: CB + RDB
                                                                               -> saturating add
   m_axi_r --> R register --+--> ID 0: RDB RMW ring ----------------------->   -> W FIFO -> m_axi_w
                            +--> ID 1: RDB readout ring --> m_rd               -> AW    -> m_axi_aw
   m_axi_b --> B register --> retire tracker head --> frame counters --> frame_done

Every burst passes through one in-order issue queue and then through the hazard
tracker, which is a ring of entries in allocation order. The add path walks the
same ring, so every write (address and data) leaves in allocation order. Because
write responses on one ID return in order, each response retires the oldest
entry.

2 Ports
=======

The ports are listed below. Widths are those of ``hx_defs.vh``.

==============================================  ========  ====================================================================================
Port                                            Dir       Meaning
==============================================  ========  ====================================================================================
``clk``, ``rst``                                in        Clock, synchronous active-high reset
``s_drain_valid/ready``                         in/out    Per engine, one cell a transfer
``s_drain_re``, ``s_drain_im``                  in        Per engine, ``HX_LTA_W`` sign-extended sums
``s_drain_cell``                                in        Per engine, cell 0 to 255, in order
``s_drain_tag``                                 in        Per engine, unit tag (``HX_UTAG_*`` fields)
``s_drain_last``                                in        Per engine, cell 255 of the unit
``drain_reserve``                               in        Per engine, reservation pulse from hx_tsched (3.2)
``drain_room``                                  out       Per engine, registered, a reservation can be granted (3.2)
``region0_base``, ``region1_base``              in        Region base addresses, 4 KB aligned, static
``frame_done``                                  out       One pulse per frame, in frame order, after every write of the frame has its response
``sat_event``                                   out       Pulse per written beat with a newly saturated component
``sat_region``, ``sat_group``                   out       Region and group of that beat, valid with ``sat_event``
``s_rd_valid/ready``                            in/out    Readout read request
``s_rd_addr``, ``s_rd_len``                     in        Burst-aligned byte address, AXI LEN
``m_rd_valid``, ``m_rd_data``, ``m_rd_last``    out       Readout read data, registered, no ready (the requester holds room)
``m_rd_error``                                  out       With ``m_rd_valid``, the beat's RRESP was SLVERR or DECERR (3.11)
``err_valid``, ``err_region``                   out       Pulse per retired burst whose write response or RMW read had an error, with its region (3.11)
``mem_errors``                                  out       Registered event pulses: bit 0 write response, bit 1 RMW read beat, bit 2 readout read beat in error
``idle``                                        out       Nothing buffered or in flight
``m_axi_*``                                               AXI4 master, all five channels
==============================================  ========  ====================================================================================

The AXI4 fields that do not carry data are constant. They are listed below.

==========================  =====================================================
Field                       Value
==========================  =====================================================
``arid``                    ``HX_AXI_ID_RMW`` (RMW read), ``HX_AXI_ID_READOUT``
``awid``                    ``HX_AXI_ID_RMW``
``arlen``                   ``HX_RMW_BURST_BEATS`` - 1 (RMW), ``s_rd_len`` (readout)
``awlen``                   ``HX_RMW_BURST_BEATS`` - 1
``arsize``, ``awsize``      ``HX_AXI_SIZE_64B``
``arburst``, ``awburst``    ``HX_AXI_BURST_INCR``
``arlock``, ``awlock``      0
``arcache``, ``awcache``    4'b0011
``arprot``, ``awprot``      0
``wstrb``                   all ones
``rready``, ``bready``      1 outside reset
==========================  =====================================================

3 Operation
===========

3.1 Packing
-----------

Each engine has its own packer and its own partition of the contribution
buffer (CB). An accepted cell is captured in the drain register and then placed
in lane ``cell[2:0]`` of the engine's beat register. When lane 7 has been
placed, the beat is written the next cycle to the engine's CB partition at
(slot, ``cell[5:3]``). The next cell may enter lane 0 in that same cycle,
because the RAM takes the write data before the edge.

A CB partition is a ring of 8 slots of 8 beats. A slot is allocated when the
first cell of a burst (``cell[5:0]`` = 0) is accepted, and it is freed when the
add path reads its last beat. Slots of one engine are freed in allocation order,
so head, tail and count registers are enough.

When the last beat of a burst has been written, the burst is complete and its
descriptor waits in the engine's completion register. A round-robin arbiter
moves one completion a cycle into the issue queue. The descriptor holds the
burst address, first, frame set, frame end (last burst of a unit with
frame_last), engine, slot, region and group.

The burst address is ``unit address + cell[7:6] * 512``. The unit address is
computed once per unit, at its cell 0, in a three-stage address pipeline per
engine:

1. g * T, where T is the tile count for the tag's mode and the build
   (``HX_LARGE_TILES_*`` when ``NUM_ENG`` is 4, ``HX_SMALL_TILES_*`` when it is 1),
   formed as a sum of two shifts of g;
2. the unit index ``(g * T + k) * 4 + c``;
3. base (``region0_base`` or ``region1_base`` by the tag's region) plus the unit
   index times ``HX_UNIT_BYTES``.

The result is ready long before the burst completes (64 cycles).

3.2 Drain acceptance and drain credits
--------------------------------------

``s_drain_ready[e]`` is the output of a register (``ready_reg``), gated only by
``rst``. The register is loaded every cycle with the acceptance state that will
hold after the edge. It is high when the engine's burst is open after the edge,
or when all of the following hold for the next burst:

1. the engine's CB partition has a free slot;
2. the engine's frame is not past the open frame (frame barrier, 3.8);
3. the engine's frame is less than the oldest unfinished frame plus 2 (frame
   window, 3.8).

The frame numbers of all engines are taken after the edge. The slot count and
the done frame are taken before it, which can only be more restrictive, so a
burst may be held back one cycle longer but is never let through early. ``ready_reg`` resets to one, so a cell presented in the first
cycle after reset is taken in that cycle. Once a burst is open, ready stays
high until its last cell is taken. A low ``s_drain_ready`` only delays the
drain, and the engine computes the next unit meanwhile.

A reservation (``drain_reserve[e]``, interface 8.6) needs no state in hx_lta.
``drain_room[e]`` is a register that is high after an edge exactly when no drain
is in progress on that engine (its next cell is cell 0) or the drain's last
burst (cells 192 to 255) is already open. A reservation made with room therefore
covers only cells of the open last burst, whose CB slot was taken when cell 192
was accepted, and ready stays high for each of them until cell 255 is taken.
A reservation made while no drain is in progress covers nothing. Between cells 1
and 192 room is low, which costs nothing, because hx_tile's ``drain_tail`` is low
then too. When memory backpressure fills a CB partition, the drain waits at the
first cell of a burst, ``drain_tail`` stays low and hx_tsched stops at the head.

3.3 Issue and hazard tracker
----------------------------

The issue queue is a FIFO of descriptors in flops, one entry per CB slot
(``NUM_ENG`` x 8). It cannot overflow, because every entry holds a slot.

The head of the queue is moved into the candidate register. The cycle after a
candidate is loaded, its burst address is compared with every valid tracker
entry in parallel and the result is registered. The compare is repeated every
cycle while the candidate waits. The candidate issues when all of the following
hold:

1. a registered compare result exists and shows no match;
2. the tracker has a free entry;
3. for an RMW burst, the RMW read address register is empty and the RMW ring of
   the read data buffer has 8 unreserved beats.

On issue the candidate gets the tracker entry at the tail pointer. An RMW burst
also loads the RMW read address register and reserves 8 beats of the read data
buffer. A first-frame burst needs neither, and its write follows in tracker
order (3.5). The next candidate is loaded in the issue cycle, so it is compared
against a tracker that already holds the new entry. The candidate therefore
issues at most every second cycle, which is eight times the required rate.

A compare result can only be stale in the safe direction. A response that
frees an entry between the compare and the issue makes the candidate wait one
more cycle, and no entry is allocated while a candidate waits.

A tracker entry holds the burst address (``HX_AXI_ADDR_W`` - 9 bits), first,
frame set, region, group, engine, slot and a written flag. The ring has three
pointers: tail (allocation), write (next entry for the add path) and head
(retirement). Every valid entry is compared, so no entry address is searched.
The compare covers the whole burst address, including the region base, so
bursts of different regions never match.

3.4 Read address and read data
------------------------------

The AR output register is loaded when it is empty or accepted. When the RMW read
address register and ``s_rd_valid`` are both pending, a round-robin arbiter
alternates between them. ``s_rd_ready`` is high in a cycle in which the readout
request is granted.

``m_axi_r*`` is captured in the R register. In the next cycle the beat is
written to the read data buffer (RDB), into one of two rings by its RID. Beats
of ``HX_AXI_ID_RMW`` go to the RMW ring (entries 0 to 175) and beats of
``HX_AXI_ID_READOUT`` to the readout ring (entries 176 to 255), which also keeps
each beat's RLAST in a flag register. Both rings keep bit 1 of each beat's
RRESP in a flag register beside the RAM (3.11). Reads return in issue order within an ID,
and each ring is consumed in the same order, so the RDB needs no tags.

Each ring has its own reservation, so neither ID can starve the other of
buffer space. An RMW read reserves 8 beats of the RMW ring at issue (3.3), and
a beat is released when the add path reads it. A readout request is granted
only when ``s_rd_len`` + 1 beats of the readout ring are unreserved, and a beat
is released when it is read out of the ring. A readout request longer than the
ring (208 beats) is never granted. hx_readout issues 8-beat bursts.

The RDB has one read port. The add path takes it for the select of an RMW beat,
and the readout ring takes it whenever the ring holds a beat. When both want it
in one cycle they alternate, and a first-frame beat, which reads no RDB beat,
never waits. A readout beat read from the RDB is registered from the macro
output and then registered again onto ``m_rd_valid``, ``m_rd_data`` and
``m_rd_last``.

3.5 Add path and write
----------------------

The add path walks the tracker ring from the write pointer. It starts the entry
there when the previous burst has been selected in full, the AW register is
empty and, for an RMW burst, all 8 beats of the burst are in the RDB. At the
start it loads the AW register, marks the entry written and advances the write
pointer. It then reads one beat a cycle while
the W FIFO has a credit, through three stages:

1. select: CB address (engine, slot, beat) and RDB read pointer go to the RAMs
   (an RMW beat waits here while the readout ring has the RDB read port, 3.4);
2. macro output: the engine's CB beat and the RDB beat are registered;
3. saturating add: 16 components are added (a first-frame beat takes the
   contribution alone) and the result is written into the W FIFO with WLAST on
   beat 7.

The CB slot is freed when its last beat is selected. The W FIFO holds 4 beats,
and a credit is counted for every beat in the macro output and add stages, so
the FIFO never overflows. The address is therefore issued only when all of the
burst's data is inside the unit. W beats follow within three cycles and never
wait for the memory.

Per component, the add is ``sum = old + contribution`` on 33 bits. An old value
of ``HX_SAT_VALUE`` is kept. A sum outside -2^31+1 to 2^31-1 gives
``HX_SAT_VALUE`` and marks the component newly saturated. ``sat_event`` is
registered from the add stage for every beat with at least one newly saturated
component, with ``sat_region``, ``sat_sub`` and ``sat_group`` from the burst
descriptor.

3.6 Write response and retirement
---------------------------------

``m_axi_b*`` is captured in the B register. In the next cycle the response
retires the tracker entry at the head pointer, which must be valid and written.
Retirement decrements the outstanding count of the entry's frame set.

3.7 Readout reads
-----------------

Readout reads do not enter the tracker. They read only a region in READOUT
(3.9), and every write to such a region has already been acknowledged, so no
readout read can meet an RMW burst. A counter of outstanding readout bursts
(incremented at AR issue, decremented at RLAST on ID 1) and the readout ring's
reservation feed ``idle``.

3.8 Frame completion
--------------------

Each engine counts its frames at the port: its frame number advances after the
last cell of a unit with frame_last. Frames are numbered modulo 4 (2 bits) and
use two counter sets, selected by frame bit 0. Each set holds:

1. an outstanding count, incremented when a burst of the frame enters the issue
   queue and decremented when it retires;
2. an end count, incremented when the last burst of a frame_last unit enters the
   issue queue.

Two more registers complete the scheme. The open frame is the oldest frame
whose end count has not reached ``NUM_ENG``. It advances when the end count
reaches ``NUM_ENG``, and only while it is less than the oldest unfinished frame
plus 2, so that a set still held by an older frame is never read as its own.
The done frame is the oldest frame without ``frame_done``. When its set has an
end count of ``NUM_ENG`` and an outstanding count of zero, ``frame_done`` pulses
(registered), the set's end count is cleared and the done frame advances.

Frame numbers are compared as differences from the done frame, modulo 4. An
engine's frame and the open frame are each 0 to 2 ahead of the done frame, so
the differences never wrap.

The frame barrier (3.2, rule 2) keeps every burst of frame f ahead of every
burst of frame f+1 in the issue queue. Without it, an engine that runs ahead can
issue the RMW read of frame f+1 for an address whose frame f burst, from
another engine, is not yet queued, and the update of frame f is lost (7.1).
The barrier never waits on an engine. hx_tile moves a unit to the shadow bank
only after every engine's previous drain has finished, so when one engine
presents frame f+1, every engine has already presented all of frame f. The
barrier then waits only for the last bursts of frame f to reach the issue queue
(drain register, lane, CB write, completion, arbitration and the open frame
update), about 10 cycles per frame. The frame window (3.2, rule 3) keeps a counter set from being reused
before its frame is done.

With subarrays the head of hx_tsched waits only on the engines active in a
unit, so an engine whose drain is held while it is idle in the next rounds no
longer holds the others. The barrier then makes the others wait at the first
cell of the next frame until the held drain ends, which stops them at the head
in turn. Section 3.12 adds the frames in which an engine has no unit.

3.9 Region handover
-------------------

hx_lta relies on the following rules of hx_dump and hx_readout and does not
check them:

1. readout reads only a region in READOUT;
2. a region becomes READOUT only after ``frame_done`` of every frame of its
   integration;
3. a region leaves READOUT for FREE only after its last readout read has
   returned its data, and only a FREE region is given to a new integration;
4. the two regions do not overlap.

With these rules a first-frame write never meets a readout read of the same
region, and RMW bursts and readout reads never share an address.

3.10 Reset and idle
-------------------

While ``rst`` is high every ready and valid output is low. Reset clears every
control register, pointer, counter and valid bit. RAM contents (CB and RDB) are
not reset, and nothing reads a RAM location before writing it. Outstanding AXI
transactions are abandoned, so the memory's responder must be reset with the
block. ``idle`` is high when no packer holds a cell, every CB partition, the
issue queue, the candidate register, the tracker, the RMW and AR address
registers, the R and B registers, both RDB rings, the readout output registers,
the W FIFO and the AW register are empty, and no readout beat is reserved or
outstanding.

3.11 Memory errors
------------------

A response with bit 1 set (SLVERR or DECERR) is an error. The data path ignores
it, so a burst with an errored RMW read is added and written as usual and an
errored write response retires its entry as usual. Three event flops are
loaded from the AXI inputs in the cycle of the handshake and drive
``mem_errors`` in the next cycle, one pulse per write response or read beat.

Each tracker entry has an error flag, cleared when the entry is allocated. The
add path carries the entry index of the burst it writes. When it reads an RMW
beat from the RDB it also reads that beat's error flag, and a registered pulse
then sets the entry's flag. The write response is captured in the B register
with bit 1 of BRESP. When the response retires the head entry, ``err_valid`` is
registered if the response or the entry's flag shows an error, with
``err_region`` and ``err_sub`` from the entry's descriptor. The pulse comes one cycle after the
retirement, while the ``frame_done`` that the retirement can cause comes two
cycles after it at the earliest, so hx_dump always sees a frame's errors first.
An RMW beat is read from the RDB before the burst's write data leaves, so its
flag is set long before the response arrives.

A readout beat carries its error flag through the readout ring and the two
output registers to ``m_rd_error``. hx_lta does not decide which packets an
error marks. hx_dump keeps the region flags and hx_readout the readout error.

3.12 Skipped units
------------------

With subarrays, a tile that belongs to no subarray is not computed, and an
engine may have no unit in a frame, or its last units may be skipped. hx_tsched
sets frame_last on the final unit that the engine computes, so a frame whose
last units are skipped ends as before. For an engine with no unit at all it
pulses ``frame_skip`` with the engine's count of issued units (interface 8.6).

Each packer keeps a 2-bit count of the units it has drained (the cells with
``s_drain_last`` accepted) and a queue of four skips, each holding its count.
The skip at the head is counted when the drained count equals its count and
the engine's frame is less than the done frame plus 2 (the frame window of 3.2).
It then advances the engine's frame number like the last cell of a frame_last
unit and pulses a skip into the issue block with the frame set it ends, which
adds one to that set's end count. Skips of several engines in one cycle are all
counted. A frame all of whose engines skip reaches an end count of
``NUM_ENG`` with no burst outstanding, so ``frame_done`` follows at once, in
frame order.

The skip takes its place behind the drains of earlier frames, which are
counted, and ahead of the units of later frames. No cell 0 of a unit is
accepted while a pending skip has the drained count, or in the cycle after
such a skip arrives, so a later unit can never be counted in the skipped frame.
The frame window alone does not ensure this. An engine whose last drain of
frame f was held (by memory backpressure) can present its next unit, of frame
f+2, in the cycle after that drain ends, because the head of hx_tsched does not
wait on an engine that is idle in a unit, and frame f+1, in which the engine
was idle, may already be inside the window. ``test_unit_right_after_skip``
builds this case, and ``a_no_cell_past_skip`` checks the rule in every test.
The frame barrier of 3.2 waits for a skipped engine only until its skip is
counted, so the other packers and the drain credits never wait on an engine
that has no unit. The skip itself is not held by the barrier, because it adds
no burst.

hx_tsched pulses a frame's skip when it starts the frame, after every unit of
the frame before was issued. At that point the frame before is no more than
two frames past the done frame, and a skip is counted as soon as its frame is
inside the window, so at most three skips of an engine are waiting. The queue
holds four, and ``a_skip_queue_room`` checks that no skip arrives at a full
queue. Frames with no unit on any engine do not wait at the head of
hx_tsched, so a run of more than four of them while a drain is held could fill
the queue. Such frames need every block mask empty, which the commit rules
refuse.

4 Sizes
=======

The sizes are listed below, with the arithmetic behind each. The rate is 0.5
beats per cycle each way, so one burst every 16 cycles, and each engine fills
one burst every 64 cycles.

=====================  =================  ============================================================
Resource               Size               Reason
=====================  =================  ============================================================
RDB RMW ring           176 beats          Reserved from issue to the select stage of each beat: issue
                       (22 bursts)        1, arbitration up to 2, read latency 256, R register 1, RDB
                                          write 1, rest of the burst 7, start 1, select 8, about 277
                                          cycles or 139 beats at 0.5 beats per cycle. 176 beats cover
                                          read latency up to about 350 cycles, and at least 144 beats
                                          are in flight
RDB readout ring       208 beats          Reserved from grant to the read out of the ring: AR
                       (26 bursts)        arbitration up to 2, AR register 1, read latency 256, R
                                          register 1, RDB write 1, port wait up to 2, ring read and
                                          macro output 2, about 265 cycles. The readout of one
                                          array at n = 0 moves 4,608 beats and, with the larger
                                          weight packets, 14 more per group in a frame period of
                                          12,288 cycles, and the ring is sized for 0.40 beats per
                                          cycle, 0.40 x 265 = 106 beats or 14 bursts (112 beats).
                                          208 beats fill the third row of macros and allow about
                                          0.78 beats per cycle. An 80-beat ring allowed only 0.3
                                          beats per cycle and failed target 1 at n = 0 in the large
                                          build (busy 62.7%)
RDB                    384 beats, 1R1W    Both rings. 0.375 beats per cycle of RMW reads and 0.40
                                          of readout reads over about 270 cycles need about 210
                                          beats
Tracker                32 entries         An entry lives about 290 cycles without write latency, or
                                          18 bursts. 32 entries leave about 200 cycles for the write
                                          response
CB partition           8 slots x 8 beats  A slot lives 64 cycles of filling plus about 290 cycles to
                       per engine, 1W1R   its last select, 5.5 slots. 8 slots leave about 150 cycles
                                          for hazard waits
Issue queue            ``NUM_ENG`` x 8    One entry per CB slot, cannot overflow
W FIFO                 4 beats            Three-stage credit loop plus one
Completion registers   1 per engine       Emptied in at most ``NUM_ENG`` cycles, refilled after 64
Frame counter sets     2                  At most two frames between queue entry and frame_done
Skip queue             4 per engine       At most three skips wait (3.12)
=====================  =================  ============================================================

The CB partitions and the RDB are 1R1W RAMs (one write port, one read port,
one-cycle read) behind ``hx_ram_1r1w``, because each takes a write and a read in
the same cycle at full rate. The CB is 256 beats in the large build and 64 in
the small build. The small build keeps the same RDB and tracker, which its RMW
rate of 0.125 beats per cycle does not need, because the readout rate does not
shrink with the build.

With ``HX_USE_MACROS`` defined (synthesis), ``hx_ram_1r1w`` maps every array
above 4,096 bits onto the platform's fakeregfile macros, choosing the macro
with the least total area of bits and then the fewest instances. Without it the
arrays are flops. The macro counts per build are listed below, as counted by
Yosys after ``hierarchy`` and ``flatten`` of hx_lta with ``HX_USE_MACROS``.

=====================  =========================  ==========  ==========
Array                  Macro                      Large       Small
=====================  =========================  ==========  ==========
CB partition           ``fakeregfile_64x64``      4 x 8       1 x 8
RDB (3 rows)           ``fakeregfile_128x64``     24          24
Total                                             56          32
=====================  =========================  ==========  ==========

The flop arrays that remain are all below 4,096 bits: the issue queue
(``NUM_ENG`` x 8 descriptors of 48 bits, 1,536 bits in the large build), the
tracker (32 addresses of 23 bits and 32 descriptors of 17 bits), the W FIFO
(4 x 513 bits) and the readout ring's RLAST flags (208 bits).

5 Pipeline Stages
=================

The register stages are listed below. Each fits 2.08 ns at the ASAP7 slow
corner. The saturating add and the tracker compare each have their own stage,
and no logic follows a macro output in its cycle except the engine select of the
CB and the row select of the RDB.

======================  ===================================================================
Stage                   Work in the cycle
======================  ===================================================================
D0 drain register       Accepted cell, tag and last captured
D1 lane                 Cell into lane ``cell[2:0]`` of the beat register, slot allocation
D2 CB write             Full beat written to the CB partition
D3 completion           Burst descriptor into the completion register
A1, A2, A3 address      g * T, unit index, base plus offset (once per unit)
Q issue queue           Round-robin push, head into the candidate register
C compare               Candidate address against every valid tracker entry, registered
I issue                 Tracker allocation, RMW AR register, RDB reservation
AR                      Round-robin AR output register
R0, R1 read data        R register, then RDB write into the ring of the RID
R2, R3, R4 readout      Readout ring read, macro output registered, ``m_rd`` register
L0 select               Add path start, AW register, CB and RDB read addresses
L1 macro output         CB beat (engine select) and RDB beat registered
L2 saturating add       33-bit adds, saturation, write into the W FIFO, ``sat_event``
W                       W FIFO head on ``m_axi_w*``
B0, B1 response         B register, then tracker retirement and counter update
F frame done            Completion test, registered ``frame_done``
======================  ===================================================================

6 Protocol Models
=================

Three Murphi models check the protocol, this pipeline and the drain
reservation, and a fourth checks the integration records of hx_dump (section
10). ``make model`` runs every model in ``dv/protocol`` with 2 threads
and a limit of 300 s each, and reports its state count and time. It installs
rumur with ``apt-get`` when rumur is missing, and fails when rumur still cannot
be found. ``dv/protocol/model.mk`` holds two targets that the top Makefile can
include: ``protocol-models`` runs the same models, and ``model-bugs`` applies
each deliberate test bug of ``dv/protocol/model_bugs.tsv`` to a copy of its
model and runs the copy. Each verifier is generated by rumur and compiled with
``cc -O2 -mcx16``. None of these targets runs in CI. A single model is run by
hand as follows.

.. code-block:: sh

   mkdir -p build/protocol
   rumur --threads 2 --output build/protocol/hx_lta_pipe.c dv/protocol/hx_lta_pipe.m
   cc -O2 -mcx16 -o build/protocol/hx_lta_pipe build/protocol/hx_lta_pipe.c -lpthread
   build/protocol/hx_lta_pipe

The verifier prints "No error found" and the state count, or an error with its
trace, and exits with 1 on an error.

Memory values are sums modulo 8. Memory starts with a garbage value, and the
contributions differ per frame, engine and beat, so a lost update, an update
counted twice, a first frame that adds to garbage and misplaced data all give a
wrong sum. Idle fields are undefined. A finished run restarts, so only a state
with no way forward counts as a deadlock (stuttering detection), and a liveness
property requires that the finished state can be reached from every state.

The message and pipeline models have no drain reservation, which the
reservation model (6.3) covers from the head of hx_tsched to the issue queue.
The pipeline model has the registered ready and the frame barrier of 3.2 and
9.1. Its RDB holds the RMW ring only, and readout data is checked as it leaves
the R register, so the readout ring and the shared RDB read port of 3.4 are not
modelled.

6.1 Message model
-----------------

``dv/protocol/hx_lta_msg.m`` has hx_dump, hx_lta and the memory exchange
messages over in-order channels: AR (both IDs), R per ID, W and B. The sizes are
3 integrations of 2 frames of one group, 2 regions and one burst per region.
The third integration reuses region 0 after its readout. The memory serves reads
in order within an ID and in any order across IDs and channels, and applies a
write when it sends its response. A message that the receiving state does not
expect is an error: read data with no read outstanding, a write response whose
oldest entry is not written or is another burst, and a ``frame_done`` out of
order or for a region that does not own the frame.

The model checks: one tracker entry per address; each write response carries
the exact partial sum; readout data is the exact integration sum; writes go only
to a region in ACCUM or CLOSING that owns the burst; RMW reads only to such a
region and readout reads only to a region in READOUT; at most one region in
READOUT; and the liveness property.

6.2 Pipeline model
------------------

``dv/protocol/hx_lta_pipe.m`` is this pipeline cycle by cycle, with every table of
sections 3 and 4: packers and CB rings, completion registers and arbiter, issue
queue, candidate and compare registers, tracker ring with its three pointers,
RMW and AR address registers with round-robin arbitration, R register and RDB
with its reservation, add path with select, macro output and add stages, W FIFO
with credits, AW register, B register, frame counter sets and done frame.
Drain ready is a register per engine, loaded with the open burst or, for the
next burst, a free slot, the frame barrier and the frame window. The frame
numbers are taken after the edge and the slot count and done frame before it,
as in 3.2. Every register is computed from the values before the edge. Each cycle,
every engine's drain valid and one memory event are chosen freely. The memory
events are AR ready, an R beat of ID 0, an R beat of ID 1, AW ready, W ready, a
write response and the readout request. The memory takes a read's data when it
accepts the address and applies a write when it sends the response, which gives
a hazard the widest window to show.

The sizes are 2 engines, 3 frames of one group (one first frame), one unit of one
2-beat burst per engine and frame, 2 CB slots per engine, 2 tracker entries, an
RDB of one burst, a W FIFO of 2 beats, 3 addresses and one 2-beat readout read.
Frame 0 puts engine e on address e. Frames 1 and 2 either do the same or swap the
engines' addresses, chosen at the start, so that a burst can collide with a
burst of the other engine.

The model checks: one tracker entry per address; no RMW read address while a
write to it is outstanding; the tracker count equals its valid entries; CB
writes only to allocated slots and slots freed in order; no read of a freed
slot or of an empty RDB; no RMW read data without an outstanding read and no
RDB overflow; W FIFO, issue queue and memory queues never overflow; every write
response finds the oldest entry written and the memory holding the exact
partial sum; readout data and RLAST exact; no counter set used by two frames;
``frame_done`` only when every write of its frame is acknowledged; the exact sums
in memory at the end; and the liveness property.

6.3 Reservation model
---------------------

``dv/protocol/hx_drain_reserve.m`` follows the drain reservation of interface
8.5 and 8.6 cycle by cycle. It holds the consumer of hx_opnet with its hold
pass and ``drain_reserve``, the engine stages from the chunk buffer read to the
accumulate stage, and per engine the shadow bank flags, read pointer, output
register and ``drain_tail`` of hx_tile_drain. Per engine it also holds the
packer of 3.1 and 3.2: ``ready_reg``, ``room_reg``, the next cell, the open
burst, the frame number, the slot ring, the drain register, the lane stage, the
CB write register and the completion register. Behind them come the
round-robin completion arbiter, one queue in push order that stands for the
issue queue and the tracker, the two frame counter sets and the done frame.
Every register is computed from the values before the edge, with the stalls
and bypasses of the RTL and no others.

The sizes are the smallest at which reservations of two engines meet, and they
are listed below. The model keeps three relations of the design: the tail equals
the head lead plus the stages from chunk buffer read to accumulate, the tail is
shorter than a burst, and a unit is longer than the tail.

==============================  ======  ===================================
Quantity                        Model   Design
==============================  ======  ===================================
Engines                         2       4 (large build), 1 (small build)
Cells per unit                  8       256
Cells per beat, beats a burst   2, 2    8, 8
Head lead (passes)              1       18
Chunk read to accumulate        2       6
``HX_DRAIN_TAIL`` (cells)       3       24
Passes per unit                 8       256 (4 bits), 1,024 (8 bits)
CB slots per engine             2       8
Tracker entries                 2       32
Frames in flight                2       2
==============================  ======  ===================================

Each cycle the environment chooses whether the consumer waits for chunk data
before a unit's first pass, whether the add path selects the oldest burst not
yet selected (which frees its CB slot) and whether a write response retires the
oldest selected burst. At each unit boundary it chooses the engines of the next
unit (both, engine 0 alone or engine 1 alone) and whether the unit ends the
frame. A drain always runs at full rate, because hx_tile offers a cell whenever
its output register is free.

The model checks the following:

1. a cell covered by a reservation never sees ready low, with the requester
   rules (a reservation only with tail and room, at most ``HX_DRAIN_TAIL``
   cells left, once per drain);
2. ready never falls inside an open burst;
3. a shadow load never meets an occupied shadow bank, except in the cycle in
   which its final cell leaves;
4. no burst of frame f+1 enters the issue queue before the last burst of
   frame f of every engine;
5. no burst opens without a free CB slot, no completion overwrites a pending
   one, and no counter set is used by two frames;
6. no deadlock, and from every state a ``frame_done`` can still be reached
   (liveness), so no frame is stuck while the memory keeps answering.

The following were decided for the model:

1. Frames are kept relative to the done frame. The RTL compares frame numbers
   only as differences from the done frame, so when a frame is done every frame
   number steps back by one and the two counter sets swap. No behaviour is
   lost, and the state count falls.
2. The candidate, compare, hazard wait, reads, RDB, add path stages and write
   channels are left out. They only delay the select and the response, and the
   model lets both happen in any cycle after the push, in order.
3. A consumer wait between the hold pass and the last pass only delays the
   shadow load. It added no state when tried (1,658,924 states either way), so
   it is left out to save time.
4. Frames that end on one engine in an earlier unit than on the other are left
   out. With them the run took more than five minutes (over 3.3 million states
   before the liveness check).

6.4 Results
-----------

The results measured by ``make model`` are listed below. The runs used 2
threads on a machine shared with other jobs.

==================  ==========  ==========  ========
Model               States      Time        Result
==================  ==========  ==========  ========
hx_lta_msg          394         below 1 s   No error
hx_lta_pipe         643,288     233 s       No error
hx_drain_reserve    1,658,924   153 s       No error
==================  ==========  ==========  ========

Most of the time is spent on the liveness property. Another run of the
pipeline model took 193 s, so on a loaded machine it has little margin to the
limit. Its state count rose from 531,418 with the registered ready. Its
liveness target is the next frame completion or the restart of a finished
run, which is equivalent to reaching the finished state, because frames
complete in order and a run restarts only when all are done. With the
finished state itself as the target the liveness check proved about 1,000
states a second and still had 561,000 to go after about 4 minutes, so that run
was stopped. The results of
``model-bugs`` are listed below. These are deliberate test bugs, applied to
copies only.

====================  ================================================  =========================================
Bug                   Change                                            Result
====================  ================================================  =========================================
msg_no_hazard         Issue ignores the tracker                         Caught: one tracker entry per address
msg_early_readout     CLOSING passes to READOUT without frame_done      Caught: write to a region that does not
                                                                        own the burst
pipe_no_compare       Issue ignores the compare result                  Caught: one tracker entry per address
pipe_stale_compare    New candidate compared in the issue cycle         Missed, see 7.2
pipe_no_barrier       No frame barrier                                  Caught: update lost
pipe_no_window        No frame window                                   Caught: counter set still in use
pipe_early_done       frame_done without zero outstanding count         Caught: frame_done before every write
                                                                        was acknowledged
pipe_no_reserve       RMW read issued without RDB reservation           Caught: read data buffer overflow
pipe_partial_start    Add path starts on the first RDB beat             Caught: add path read an empty RDB
rsv_ready_in_burst    ``ready_next`` without the open-burst term        Caught: ready low for a covered cell
                                                                        (7.1)
rsv_no_hold           The head never holds                              Caught: reservation with more than the
                                                                        tail left
rsv_head_room_only    The head waits on room only                       Caught: shadow load into an occupied
                                                                        shadow bank
rsv_head_tail_only    The head waits on ``drain_tail`` only             Missed, see 7.1
rsv_no_barrier        No frame barrier                                  Caught: burst of a later frame queued
                                                                        ahead of an earlier frame
rsv_no_window         No frame window                                   Caught: counter set still in use
rsv_late_hold         Hold pass one pass later                          Missed, see 7.1
rsv_late_room         ``room_reg`` loaded from the next cell before     Missed, see 7.1
                      the edge
rsv_no_select         The add path never selects, so no CB slot is      Caught: deadlock
                      freed
====================  ================================================  =========================================

6.5 What the models leave out
-----------------------------

The models leave out the following:

1. packing of 8 cells into a beat (one drain transfer is one beat in the
   pipeline model), units of more than one burst and frames of more than one
   unit per engine;
2. 4 engines, 8-beat bursts and the full sizes of section 4;
3. two memory handshakes in one cycle (one memory event a cycle);
4. saturation, ``sat_event`` and the address computation (values are modular
   sums, addresses are small numbers);
5. reset, ``idle``, response codes and readout bursts other than one;
6. in the pipeline model, region states (the message model has them) and any
   readout read of an address that RMW traffic uses;
7. in the pipeline model, the readout ring of the RDB and its shared read port;
8. in the reservation model, data, addresses and the hazard, the 8-bit pass
   count (its longer unit acts as a wait before the next unit), consumer waits
   inside a unit, and frames that end on one engine before the other.

7 Findings and Decisions
========================

7.1 Findings
------------

The pipeline model found one fault in the first version of this
microarchitecture, which had no frame barrier. Engine 1 drains its frame 0 and
frame 1 bursts while engine 0 has drained nothing. Engine 1's frame 1 burst is
on address 0, which is engine 0's frame 0 burst (addresses swapped). The
tracker is empty, so the RMW read of address 0 issues and returns garbage.
Engine 0's first-frame burst then waits for that entry and overwrites address 0
after it, so frame 1's update is lost. The fix is the frame barrier (3.8).

The message model needed no change to the protocol. In its first version
``frame_done`` was a queued message and the queue overflowed. It is a pulse that
hx_dump takes in the same cycle, and the model was corrected to match.

The reservation model found no fault in the design. Its runs showed the
following:

1. ``drain_room`` never holds the head on its own. Both flags are loaded at the
   same edge from the same drain position, and ``HX_DRAIN_TAIL`` is shorter
   than a burst, so ``drain_tail`` high during a drain means that its last
   burst is open, which is exactly when room is high. The copy
   rsv_head_tail_only, whose head ignores room, passes every check. Room keeps
   the rule safe if the tail is ever made as long as a burst, but no test can
   detect a fault in it.
2. The shadow load has slack. The head lead allows two cycles of ready latency
   (hx_compute datasheet, section 5), but ready is already high for every
   covered cell, because room is granted only inside an open last burst. The
   final cell therefore leaves the shadow bank at least two cycles before the
   load, and the copies rsv_late_hold (hold pass one pass later) and
   rsv_late_room (room one cycle late) pass.
3. The frame barrier decides only when a unit leaves out an engine. A first
   version of the model, with both engines in every unit, did not catch the
   copy without the barrier, because the head hold keeps the engines within a
   tail of each other. With units of one engine, rsv_no_barrier queues a burst
   of frame f+1 ahead of the last burst of frame f.
4. The deliberate test bug ready_in_burst (9.5) is caught at the model's size
   but not at the design's. In the model the tail is 3 cells of a 4-cell
   burst, so a reservation can fall inside the burst that took the last CB
   slot, where the copy drops ready. In the design that burst has waited for a
   free slot long before its last 24 cells. The bug is now caught by the proof
   of 9.4 and by ``test_open_burst_last_slot``.

The counterexamples of the reservation model map onto unit tests as follows:
rsv_ready_in_burst onto ``test_open_burst_last_slot``, rsv_no_barrier onto
DT1, rsv_no_window onto DT4, and rsv_no_hold and rsv_head_room_only onto the
head tests of the hx_compute suites (hx_compute datasheet, section 10).

7.2 Limits of the checks
------------------------

The deliberate bug pipe_stale_compare (a candidate that takes the compare
result of the cycle in which the burst ahead of it is allocated) is not caught.
It needs two adjacent bursts in the issue queue on one address, both issuing on
consecutive cycles. In the model such a pair is the last burst of one frame and
the first of the next, and the first of the two never waits in the candidate
register long enough for the second to queue behind it (a first-frame burst has
nothing to wait for, and a later frame is held back by the frame window). In
real frames the last and first bursts of two frames are on different channels,
so adjacent bursts never share an address. The design keeps the rule of 3.3 anyway.
The formal proof of hx_lta (no read issued to an address with an unacknowledged
write) is the place where this rule can be checked.

The RDB reservation is only needed when the tracker holds more bursts than the
RDB, which is the case at the sizes of section 4 (32 entries, 24 bursts) and in
the pipeline model (2 entries, one burst).

7.3 Decisions
-------------

The following were decided for this microarchitecture:

1. A burst enters the issue queue when its last beat is in the CB, and its read
   is issued only then. This keeps one descriptor per burst and costs CB space
   that is sized for it.
2. The CB is split per engine into rings, so slots are freed in order without a
   free list and four engines write without arbitration.
3. The sum is formed when the burst is written, from the CB and the RDB, so the
   RDB and the CB each take one write and one read per beat and can be 1W1R RAMs.
4. The tracker ring is also the write order queue. First-frame bursts take their
   entry when they leave the issue queue, before their write address is issued.
5. A compare result is used only if no entry was allocated since it was taken.
6. All engines pass a frame barrier, so bursts of one address enter the queue in
   frame order whatever the address mapping of each engine.
7. Two frame counter sets and a window of two frames.
8. The write address is issued when all of the burst's data is inside the unit.
9. AR arbitration is round robin between RMW reads and readout reads.
10. RRESP and BRESP bit 1 is counted and reported (3.11) but never changes the
    data path. Errors reach hx_dump once per retired burst, which is the first
    point at which both the region and every error of the burst are known.
11. In the models, a read takes the memory's data when its address is accepted
    and a write takes effect when its response is sent.

8 Directed Test Cases
=====================

Each counterexample and each caught deliberate bug gives a directed test of the
hx_lta unit. They are listed below.

=====  ==================================================================================
Test   Scenario and expected outcome
=====  ==================================================================================
DT1    Frame race (7.1). ``NUM_ENG`` 4. Engine 0 holds its drain valid low through frame 0
       while engines 1 to 3 drain frame 0 and present frame 1. Engine 1's frame 1 unit has
       the tile index of engine 0's frame 0 unit. ``s_drain_ready[1]`` stays low at the
       first cell of frame 1 until engine 0's last frame 0 burst is queued, no RMW read of
       that address appears before the write response of engine 0's burst, and memory
       holds the exact sums.
DT2    Hazard (msg_no_hazard, pipe_no_compare). One group, frames 0 and 1 on the same
       units, the write response of each frame 0 burst held for more than 1,000 cycles.
       No read of a burst address appears between its write and that write's response.
DT3    Early frame_done (pipe_early_done, msg_early_readout). The write response of the
       last burst of a frame is held while the other engines finish the frame.
       ``frame_done`` pulses only after that response, once per frame, in order.
DT4    Frame window (pipe_no_window). Three frames of one group, responses of frame 0
       held until frame 2 is presented. ``s_drain_ready`` falls at the first cell of
       frame 2 until ``frame_done`` of frame 0, and all three frames are exact.
DT5    RDB full (pipe_no_reserve). R data held back (read latency 400 cycles) with the W
       channel stalled. At most 176 RMW read beats are ever outstanding, RREADY stays
       high and no data is lost.
DT6    Partial burst (pipe_partial_start). R beats of RMW bursts arrive with gaps of one
       to five cycles. AW of a burst is issued only after its eighth R beat, and its W
       beats carry the exact sums.
DT7    Readout interleave. A readout read of 8 beats is issued while RMW reads are
       outstanding, and the memory interleaves R beats of IDs 0 and 1 beat by beat.
       ``m_rd`` returns exactly the readout beats with ``m_rd_last`` on the last, and the
       RMW sums are exact.
=====  ==================================================================================

9 Implementation Notes
======================

The RTL (``rtl/hx_lta.v`` and ``rtl/hx_lta_*.v``) follows sections 3 to 5 with the
changes below. Each was found by the unit tests of ``dv/tests/test_hx_lta.py``.

9.1 Frame barrier
-----------------

Rule 2 of 3.2 compares the engine's frame with the slowest engine's frame at the
port, not with the open frame, and the open frame register is removed. With the
open frame, all engines stop at the first cell of every frame until the last
bursts of the previous frame reach the issue queue. test_sustained_throughput
measured 105 cycles of low ``s_drain_ready`` over 16 frames at 4 engines, so
0.5 beats per cycle was not sustained.

With the new rule, an engine takes its first cell of frame f+1 only once every
engine has taken its last cell of frame f. Those cells reach the issue queue
within 3 register stages and at most ``NUM_ENG`` - 1 cycles of arbitration,
while the first burst of frame f+1 needs 64 cells, so bursts of one address
still enter the queue in frame order. The Murphi models do not cover this rule,
because one transfer is a whole beat there and this margin does not exist.
DT1 checks it in simulation, and the formal harness of 9.4 assumes it. The
expected outcome of DT1 becomes: no engine takes a cell of frame 1 before
engine 0 has taken its last cell of frame 0.

9.2 Idle
--------

``idle`` is also low while either counter set has a nonzero end count or
``frame_done`` is pending. Otherwise it rises one or two cycles before the last
``frame_done``, while the frame is still unreported.

9.3 RAMs and directed tests
---------------------------

The CB partitions and the RDB use ``hx_ram_1r1w`` (section 4). Its macro
models in ``syn/macros`` write through ``wmask_in`` and return an unknown word
after a cycle without ``ren_in``, so a caller that relies on a held read word
fails in simulation. The unit test suites define ``HX_USE_MACROS`` and run on
these models. The top-level builds use the flop arrays.

DT2 and the hazard test use frames of one channel per engine (16 bursts at 4
engines). A frame larger than the tracker is ordered by in-order retirement
alone, and a deliberate test bug that ignores the compare result (applied to a
copy) then passed both tests. In DT4 the first cell of frame 2 may be taken in
the cycle of frame 0's ``frame_done`` pulse, because the window opens at the
edge that ends frame 0.

9.4 Formal harness
------------------

``dv/formal/hx_lta_hazard.sby`` checks ``hx_lta_issue`` alone at 2 engines, 2
CB slots per engine, 2 tracker entries, an RDB of 2 bursts and 2-bit burst
addresses. The packer rules (frame barrier, frame window, completions held until
taken) and the memory (a response only for an issued write, write data only
after its read) are assumptions. For two chosen pushes I before J on one
address it asserts that J's RMW read is issued only after I's write response
and carries J's address, that writes leave in push order, that at most one completion enters the queue a
cycle, and that ``frame_done`` of I's frame follows I's write response and
every engine's last burst of the frame. The same properties are concurrent
assertions in simulation: ``a_no_read_under_write``, ``a_frame_done_inputs``
and ``a_frame_done_acknowledged`` of ``dv/checkers/hx_lta_checker.sv`` over the
whole unit, and ``a_one_push``, ``a_read_in_push_order`` and
``a_write_in_push_order`` of ``hx_lta_issue_checker``. A copy whose RMW read
address register takes the burst address with bit 0 inverted failed
``a_read_in_push_order`` in ``hx_lta_small::test_random_rmw``.

The completion register of ``hx_lta_pack`` loads at every completed burst
without looking at its own valid, which is safe only because the issue arbiter
takes it within ``NUM_ENG`` cycles and a burst takes at least 64 cycles. An
``hx_handshake_checker`` bound to its ``m_cmp`` port fails if a completion
ever replaces one that is still held. Both lta suites pass with it. Two copies
with planted faults (completions refused for 128 of every 256 cycles, with and
without a payload load at every beat) were stopped first by
``a_write_drained`` and ``a_write_in_push_order``, so this checker has not
been seen to fire.

The drain credits and the readout ring do not touch ``hx_lta_issue``, whose
read data reservation now counts the RMW ring, so the harness is unchanged.
Both tasks are bounded. ``make formal`` runs them. The results of a run of
``make formal`` with this revision are listed below, as wall-clock times on a
machine shared with simulations.

===========  =======  =====  ======  ==========
Task         Engines  Depth  Result  Time
===========  =======  =====  ======  ==========
two_engines  2        17     PASS    72 s
one_engine   1        18     PASS    116 s
===========  =======  =====  ======  ==========

Two unbounded attempts did not close. PDR at one engine had proved one of its
six assertions after 15 minutes and was stopped. k-induction at depth 20 with
9 strengthening invariants (ordered harness counters, the picks seen exactly
when pushed, the tracker count equal to pending entries plus writes not yet
retired, and the frame counters) failed its induction step in 20 s on the
hazard assertion, from a state in which the tracker no longer holds I's
unacknowledged burst. Closing it needs invariants that place I and J in the
queue, the candidate register or the tracker, which were not written. Neither
attempt is part of the file.

``dv/formal/hx_lta_pack.sby`` proves the drain acceptance of ``hx_lta_pack`` at
the large build's sizes (8 CB slots, 256 cells) by k-induction at depth 4. The
harness presents the cells of each drain in order from 0 to 255, holds a
waiting cell, and makes a reservation only with ``drain_room`` high. The done
frame, the slowest engine's frame, completion ready and slot frees are free
inputs. It proves the following:

1. every cell covered by a reservation finds ``s_drain_ready`` high;
2. a covered cell lies in the last burst of its drain (cells 193 to 255);
3. a burst once open is never refused (``s_drain_ready`` high from its second
   cell to its last);
4. the next cell, the open burst flag and ``drain_room`` agree with the cells
   taken at the port.

Rules 1 and 2 are ``a_covered_ready`` and ``a_covered_last_burst`` of
``hx_lta_checker``, and rules 3 and 4 are ``a_open_burst_ready``,
``a_cell_tracked``, ``a_open_tracked`` and ``a_room_exact`` of
``hx_lta_pack_checker``, which the proof binds with its formal assertions. The
proof took less than 1 s in ``make formal``. No tile drain is needed for the
assumptions, because the harness counts the cells itself.

``dv/formal/bugs.py`` applies each deliberate test bug of
``dv/formal/formal_bugs.tsv`` to a copy of the RTL under ``build/formal-bugs``
and runs the proof on the copy. Its results are listed below.

========================  ==========================================  ==================================================
Bug                       Change                                      Result
========================  ==========================================  ==================================================
pack_ready_in_burst       ``ready_next`` without the open-burst term  Caught at step 3, ``f_open_burst_ready``
pack_room_at_burst_start  Room granted from cell 192, the first cell  Not proved: the induction step fails on
                          of the last burst                           ``f_room_exact``, and no trace from reset
                                                                      reaches cell 192 within the depth
========================  ==========================================  ==================================================

The trace of pack_ready_in_burst drops ready inside a burst through the free
frame inputs, with a done frame that steps back, which hx_lta never produces.
It fails the proof because the rule of 3.2 holds for any frame inputs. The
slot path of the same bug is shown in simulation by
``test_open_burst_last_slot`` (9.5).

The deliberate test bugs below were applied to copies of the RTL only. The
formal runs used task two_engines, and the simulation runs the named tests of
the large build.

==================  ================================================  ==============================================
Bug                 Change                                            Caught by
==================  ================================================  ==============================================
no_compare          Issue ignores the compare result                  Formal (step 8), test_hazard_one_group and
                                                                      DT2 (read under an unacknowledged write)
skip_first_compare  A new candidate counts as compared with no match  Formal (step 6)
early_done          ``frame_done`` without a zero outstanding count   Formal (step 5), DT3 and test_random_rmw
no_barrier          Rule 2 of 3.2 removed                             DT1 (memory differs from the reference)
==================  ================================================  ==============================================

9.5 Drain credits and the read data buffer rings
------------------------------------------------

The testbench plays hx_tsched's side of interface 8.5. For every unit it picks
a position, the number of cells of the drain still to be accepted (1 to
``HX_DRAIN_TAIL``), and pulses ``drain_reserve`` once when the drain reaches it
in a cycle with ``drain_room`` high. Position 0 stands for a reservation after
the drain's last cell and before the first cell of the next drain, which covers
nothing. The testbench fails when ``s_drain_ready`` is low in any cycle between
a reservation and the last cell of its drain. The bound checker asserts the
same (``a_covered_ready``), the requester rules (reservation only with room,
at most ``HX_DRAIN_TAIL`` cells left, once per drain), that room is granted
during a drain only with its last burst open, and that no CB partition and no
RDB ring overflows. The tests added for the credits and the rings are listed
below.

=======================================  ==============================================================
Test                                     Scenario and expected outcome
=======================================  ==============================================================
test_reserve_every_position              Positions 0 to 24 in turn, write channels stalled in runs of
                                         up to 500 cycles so that the CB partitions fill. Every
                                         position is reserved at least once, some drain waits, no
                                         covered cell sees ready low and memory holds the exact sums
test_reserve_no_drain                    Every reservation at position 0 while AW and W are stopped
                                         for 4,000 cycles. Drains still wait on the full CB, and all
                                         sums are exact after the channels open
test_room_ready_random                   Random positions, half of the reservations withheld, drain
                                         gaps and backpressure on every channel, two integrations
                                         with readout
test_long_write_stalls_held_responses    One group over 3 frames of 2 units per engine, AWREADY and
                                         WREADY low in runs of up to 2,000 cycles, write responses
                                         held 800 to 1,500 cycles. No write is lost or repeated, the
                                         sums are exact, and a further frame after the stalls
                                         completes
test_open_burst_last_slot                AW and W stopped for 6,000 cycles while three frames drain
                                         at full rate, so every engine's bursts fill its CB partition.
                                         Every partition refuses a burst start, ready never falls
                                         inside an open burst, and the sums are exact
test_sustained_throughput                Read latency fixed at 256 cycles, RMW traffic at 0.5 beats a
                                         cycle (large build) and readout reads at 0.25 beats a cycle.
                                         ``s_drain_ready`` never falls in the steady state, and the
                                         readout keeps its pace
=======================================  ==============================================================

The testbench also fails when more RMW read beats are outstanding than the RMW
ring holds (176) or more readout beats than the readout ring holds (208).

The deliberate test bugs below were applied to copies of the RTL under a
temporary folder, never to the repository, and run against the named tests of
the large build.

====================  ==================================================  ==============================================
Bug                   Change                                              Caught by
====================  ==================================================  ==============================================
ready_in_burst        ``ready_next`` without the open-burst term          test_open_burst_last_slot on the small build
                                                                          (ready low inside an open burst, cell 194)
                                                                          and ``a_open_burst_ready``, see below
ready_drop_full       Ready falls after the last lane of a beat while     test_reserve_every_position (ready low for a
                      the partition is full                               reserved cell) and ``a_covered_ready``
readout_no_reserve    Readout grant without readout ring room             test_sustained_throughput (more readout beats
                                                                          outstanding than the ring held, run with
                                                                          the earlier 80-beat ring) and
                                                                          ``a_readout_reserved``
port_conflict         Add path selects while the readout ring reads       ``a_port_shared`` in test_sustained_throughput
                                                                          and test_dt7_readout_interleave
====================  ==================================================  ==============================================

The bug ready_in_burst is not visible at the cells a reservation covers.
Inside a burst the slot count can only fall and the frame rules only loosen, so
rules 1 to 3 of 3.2, once met at the first cell of a burst, stay met until its
last cell, except in the burst that takes the last free slot. That burst drops
ready from its second cell on and keeps it low until a slot is freed, well
before the tail of 24 cells in which a reservation can be made. The copy
therefore behaves like the design for every covered cell and only delays
uncovered cells. It breaks the rule that an open burst is never refused, which
the testbench and ``a_open_burst_ready`` now check in every test, and
``test_open_burst_last_slot`` makes every CB partition fill. The earlier tests
missed it because neither check existed then.

9.6 What was run
----------------

The unit runs made when the drain reservation was added are listed below.
At that revision the top level did not yet connect ``drain_reserve`` and
``drain_room``, so the top-level suites and ``make lint`` on the whole design
were not run to completion, and synthesis, layout and the Murphi models were
not run. The results of the released block, the layout of hx_lta among them,
are given in the README and in Build and Test, section 8.5.

=============================================================  ======================================
Run                                                            Result
=============================================================  ======================================
``dv/run_tests.py --suite hx_lta_large``                       20 passed, 0 failed
``dv/run_tests.py --suite hx_lta_small``                       18 passed, 0 failed
``sby -f dv/formal/hx_lta_hazard.sby``                         Both tasks PASS (9.4)
``verilator --lint-only -Wall`` of hx_lta alone, both builds,  Clean except one width warning on
with and without ``HX_USE_MACROS``                             ``ALL_ENGINES`` in ``hx_lta_issue``
                                                               when ``NUM_ENG`` is set by ``-G``
``slang`` of hx_lta alone, both builds, with macros            Clean
``verible-verilog-format --verify`` of the unit's files        Clean
Yosys ``hierarchy`` and ``flatten`` with ``HX_USE_MACROS``     Macro counts of section 4
Deliberate test bugs of 9.5                                    As listed there
=============================================================  ======================================

For the subarrays (3.12) the unit suites were run again with the tests below.
The testbench plays hx_tsched's side of interface 8.6. It pulses the skips of a
frame in frame order, once no engine has more than three units of earlier
frames not yet drained, at least 64 cycles apart, and starts no unit of a later
frame before them. A skipped round is a marker that lets the other engines'
units of that round start. ``frame_done`` is checked against the units each
engine drained, and saturation and error reports against the half, subarray
and group of their bursts.

=================================  ==============================================================
Test                               Scenario and expected outcome
=================================  ==============================================================
test_skip_frames                   Sixteen frames with skipped units at random, frames whose last
                                   round is skipped on every engine, frames with no unit, an
                                   engine without a unit and units right behind frames with no
                                   unit, over four subarrays whose halves change. Memory, traffic
                                   and every ``frame_done`` are exact
test_skip_behind_held_drain        Engine 0's last drain of frame 0 held for 3,000 cycles while
                                   engine 1 (all engines in the small build) has no unit in the
                                   next three frames. No ``frame_done`` while it is held, at
                                   least one skip sent meanwhile, all frames done in order after
                                   the release
test_unit_right_after_skip         Engines run free. Engine 0's last drain of frame 0 is held
                                   until the skip of frame 1, in which it has no unit, is sent,
                                   and its frame 2 unit follows its release at once
test_saturation_subarrays          Near-limit values after a first frame of units of subarrays 1
                                   to 3 (a skipped unit in the large build), and write and RMW
                                   errors at random. ``sat_sub`` and ``err_sub`` name the
                                   subarrays of the bursts
test_readout_share_rate            Read latency fixed at 256 cycles, readout requests back to
                                   back, alone and then beside RMW traffic with a read on every
                                   burst. The readout rate over 1,200 cycles must reach 0.40
                                   beats per cycle
=================================  ==============================================================

The results are listed below. The rates are those logged by
``test_readout_share_rate`` (``make test`` runs it in both suites).

=====================================================  ======================================================
Run                                                    Result
=====================================================  ======================================================
``dv/run_tests.py --suite hx_lta_large``               29 passed, 0 failed
``dv/run_tests.py --suite hx_lta_small``               27 passed, 0 failed
Readout rate, large build                              0.797 beats per cycle alone, 0.576 beside RMW writes
                                                       of 0.402 beats per cycle
Readout rate, small build                              0.797 beats per cycle alone, 0.758 beside RMW writes
                                                       of 0.127 beats per cycle
``make formal``                                        Every job PASS: ``hx_ftbuf_own``, both tasks of
                                                       ``hx_lta_hazard`` at their depths, ``hx_lta_pack``
``dv/mutants/run.py --units hx_lta``                   m16 and m17 killed, m18 survives as an equivalent row
                                                       (its eqy proof is of an earlier RTL, not run again)
=====================================================  ======================================================

The deliberate test bugs below were applied to copies of ``rtl/`` outside the
repository and run with ``--rtl-root`` on the small build. They are
deliberate test bugs, not switches in the product.

==================================================  ============================================================
Change in the copy                                  Caught by
==================================================  ============================================================
``skip_hold`` left out of ``ready_next``            ``a_no_cell_past_skip`` in test_unit_right_after_skip. The
                                                    other skip tests pass with it, because the frame window
                                                    holds the later cell there
Skips not added to the end counts                   test_skip_frames (cycle watchdog at 150,000 cycles)
``sat_sub`` tied to 0                               test_saturation_subarrays (events of subarray 0)
==================================================  ============================================================

In the large build the frame barrier holds engine 0's frame 2 unit until the
other engines have finished frame 1 (its first cell came about 1,000 cycles
after the release), so test_unit_right_after_skip is not expected to catch the
first fault there, and the copy was not run on that build. The Murphi models of section 6 and the
hazard proof were not extended to skips. The hazard proof ties the new skip
inputs of ``hx_lta_issue`` low, and the drain acceptance proof of
``hx_lta_pack`` leaves ``frame_skip`` and ``frame_skip_units`` free (9.4).

9.7 Memory errors
-----------------

The memory model of ``test_hx_lta.py`` can answer any write response or read
beat with SLVERR or DECERR, chosen by rule. The bench expects from the bus
alone one ``mem_errors`` pulse per errored response one cycle later, a report
of the burst's region before the ``frame_done`` of the burst's frame, never
more reports for a region than it has errored bursts, and ``m_rd_error`` equal
to the response of each readout beat. The tests are listed below.

=================================  =========================================================
Test                               Stimulus
=================================  =========================================================
``test_memory_errors_random``      Write responses, RMW beats and readout beats in error at
                                   random over three integrations in both regions
``test_memory_errors_by_region``   Every write response of region 1 and some RMW beats of
                                   region 0 in error, so each region's reports can only come
                                   from one kind of error
``test_memory_errors_reset``       Reset with errored responses outstanding, then clean
                                   traffic with no event and no report
=================================  =========================================================

Both suites pass with these tests (``hx_lta_large`` 23 tests, ``hx_lta_small``
21). Two deliberate test bugs were applied to copies of ``rtl/`` and run with
``--rtl-root`` on the small build. They are deliberate test bugs, not switches
in the product.

=============================================  ==================================
Change in the copy                             Failing test
=============================================  ==================================
``err_valid`` from the write response only     ``test_memory_errors_by_region``
Event 24 from bit 0 of RRESP                   ``test_memory_errors_random``
=============================================  ==================================

The formal harness leaves the new error inputs of ``hx_lta_issue`` free. The
job ``dv/formal/hx_lta_hazard.sby`` was run again with ``sby`` and both tasks
pass at their depths (17 and 18). The rest of ``make formal`` was not run.

The protocol models and the formal proofs were run later for the drain
reservation, with the results of 6.4 and 9.4. For that change the unit suites
were run again with the new checks and ``test_open_burst_last_slot``:
``hx_lta_large`` passed 21 tests and ``hx_lta_small`` 19.

10 Protocol Model of the Integration Records
============================================

``dv/protocol/hx_subarray.m`` is a message-level model of the integration
records of hx_dump with subarrays (Architecture, sections 11.3 and 11.8). It
was written before the RTL of the records. ``make model`` runs it with the
models of section 6, with the same rules, and ``model-bugs`` runs its
deliberate test bugs.

10.1 What is modelled
---------------------

Tokens reach hx_dump in order. Each carries the global mode and, per
subarray, a block mask, an epoch and a choice of whether its integration index
changed. The index itself is not modelled. A token is one of the following:

1. a token of the current configuration, with a later integration chosen
   freely for every subarray that has blocks;
2. the token at the commit time of a commit that names one or both
   subarrays. The named subarrays take any new masks from their own blocks and
   the blocks of no subarray, the masks stay disjoint and at least one is not
   empty, and the mode changes only when every subarray with blocks is named
   (Architecture, section 11.4). The subarray not named can end its
   integration on the same token;
3. a stop, which closes every record and is followed at once by a start with
   any accepted configuration.

hx_dump holds one record per subarray and half, each FREE, ACCUM, CLOSING or
READOUT, and handles a token in the three steps of Architecture, section 11.3.
Step 1 closes every record that the token ends. Step 2 holds the token until
every record that it opens is itself FREE and no other record of its half
that is not FREE has a different mode or a meeting mask. A subarray with a
current record opens in the other half. A subarray without one takes the
first half that lets it open, half 0 when both do. Step 3 opens the records
and passes the frame on to hx_lta, where it belongs to the current record of
every subarray with blocks.

Up to two frames are in flight in hx_lta. Their RMW writes can land at any time
while they are in flight, and frames complete in order, each against every
record that it belongs to. A CLOSING record passes to READOUT when none of
its frames is in flight. Closed records queue for hx_readout in close order,
by subarray number within one token. The readout takes the oldest record once
it is in READOUT, reads the words of that record for as long as it likes and
then returns it FREE. A word is a block pair of a half in one mode's layout.

The sizes are listed below.

=============================  ======  ========================
Quantity                       Model   Design
=============================  ======  ========================
Subarrays                      2       4
Halves                         2       2
Blocks                         3       8 (large), 4 (small)
Modes                          2       2
Frames in flight in hx_lta     2       6 slots
Readout queue                  4       8 records
=============================  ======  ========================

10.2 Checks
-----------

The model checks the following:

1. no two records that are not FREE share a word, so in one half their masks
   are disjoint and their mode is the same;
2. no RMW write of a frame in flight reaches a record that does not own the
   frame (a record in READOUT or FREE, or one that has been opened again), and
   a frame is completed only against the records that own it;
3. while the readout holds a record, that record is in READOUT and has not
   been opened again, and none of its words belongs to a record in ACCUM or
   CLOSING;
4. a record is opened only when it is FREE (design review, finding 18), a
   frame is given only to records in ACCUM, and each subarray has at most one
   record in ACCUM, which is its current record;
5. a new subarray waits only when neither half lets it open (finding 20);
6. every token is passed on.

Property 6 is checked as a deadlock. While a token is held no token arrives,
and every other rule completes a frame or frees a record, so a hold that never
ends stops in a state with no rule enabled, and rumur reports that state as a
deadlock. A run with a readout that never ends was reported as a deadlock, as
expected. No liveness property is used, because it doubles the run time.

10.3 Decisions
--------------

The following were decided for the model where the architecture leaves the
choice open:

1. A new subarray that cannot open in either half at its token waits for the
   first half that lets it open, checked again whenever a record returns to
   FREE, and takes half 0 when both become free together. Once chosen, the
   half stays, which is safe because a held token opens nothing else.
2. Records that one token opens never conflict with each other, because the
   token's masks are disjoint and its mode is one. Step 2 therefore looks only
   at records that are already not FREE.
3. A CLOSING record passes to READOUT in the same step as the completion of
   its last frame in flight, or at its close when none is in flight.
4. Epochs are kept relative to the current record, whose epoch is always 0, so
   a named subarray's token carries 1. A subarray with no record has no epoch.
5. The readout takes the head of its queue only, so a later record in READOUT
   waits for an earlier one still in CLOSING. Because frames complete in order,
   the earlier record is always ready first.
6. The RMW writes of a frame and the readout's reads of a record are checked
   in every state while they are outstanding, rather than as single events.
   This covers every time at which they can land and keeps the state count
   down.

10.4 Results
------------

The runs below used 2 threads. The first was ``make -f dv/protocol/model.mk
protocol-models MODEL_NAMES=hx_subarray`` on a machine shared with other
jobs, where an earlier ``make model`` had stopped before this model because
hx_lta_pipe passed its 300 s limit (section 6.4 notes its small margin). The
second was ``make model`` on an idle machine, in which every model passed
(hx_lta_pipe in 261 s).

===========================  ==========  ==========  ========
Run                          States      Time        Result
===========================  ==========  ==========  ========
``protocol-models``, shared  1,303,649   124 s       No error
``make model``, idle         1,303,649   92 s        No error
===========================  ==========  ==========  ========

The model found no error in the rules of Architecture, section 11.3. The
results of ``model-bugs`` for this model are listed below. These are
deliberate test bugs, applied to copies only. They were run with the target
on a table holding only these rows.

===========================  ============================================  ==============================================
Bug                          Change                                        Result
===========================  ============================================  ==============================================
sub_reopen_busy              Step 2 without "the record itself is FREE"    Caught: record opened while not FREE
sub_reopen_busy_unasserted   The same, with that assertion removed         Caught: RMW write reaches a record that does
                                                                           not own its frame
sub_new_half0                A new subarray always opens in half 0         Caught: a new subarray waits although a half
                                                                           lets it open
sub_new_half0_no_hold_check  The same, without check 5                     Missed, see below
sub_no_mode_check            Step 2 without the mode comparison            Caught: two records share a word
sub_early_readout            CLOSING passes to READOUT with frames in      Caught: RMW write reaches a record that does
                             flight                                        not own its frame
sub_empty_keeps_record       Step 1 does not close a subarray left         Missed, see below
                             without blocks
sub_done_first_record        Frame completion counted against subarray     Caught: pending frame count out of range
                             0 only
===========================  ============================================  ==============================================

The copy sub_reopen_busy_unasserted reaches the fault of finding 18 in two
tokens. A start gives subarray 0 every block in mode 1, and a stop and start
with the same blocks in mode 0 follows while the first frame is in flight.
The new record takes half 0, where the record just closed is still CLOSING,
and the old frame's writes then reach the new integration.

The copy with every new subarray in half 0 breaks no safety check and never
deadlocks, so finding 20 costs a long hold and not an error. Its trace is a
split: subarray 0 holds every block in mode 1 in half 0, and a commit naming
both gives blocks 0 and 1 to subarray 0 and block 2 to subarray 1 in mode 0.
Subarray 0 opens in half 1 at once, but subarray 1 waits for the readout of
the closed record in half 0 although half 1 would let it open, and the token is
held for that whole readout. Only check 5 sees this.

The copy sub_empty_keeps_record cannot fail. Only a named subarray can lose its
blocks, and a named subarray's epoch changes, so step 1 closes its record on
the epoch alone. The model keeps the close on an empty mask as the
architecture states it.

10.5 Directed test cases
------------------------

The model gives the top-level tests below. Their expected values come from the
transaction model.

=====  ==================================================================================
Test   Scenario and expected outcome
=====  ==================================================================================
SR1    Reopen while closing (sub_reopen_busy). Start with subarray 0 on every block, then
       stop and start again with the same blocks and another mode while the first frame's
       write responses are held. The new integration opens in half 1, and no write of the
       first frame reaches it.
SR2    Split without a hold (sub_new_half0, finding 20). Subarray 0 on every block with
       readout reads held, then a commit naming both subarrays that splits the blocks,
       with and without a mode change. Subarray 1 opens in the half that is free, the
       token is not held and no frame is dropped.
SR3    Mode change across halves (sub_no_mode_check). Two subarrays in opposite halves,
       then a commit naming both that changes the mode, with readout reads held. No
       record opens in a half that holds a record of the other mode until that record is
       FREE, and no readout read reaches a word of an accumulating record.
SR4    Early readout (sub_early_readout). A subarray's boundary while the write
       responses of its last frame are held. The record's first readout read follows the
       last write response.
=====  ==================================================================================

10.6 What the model leaves out
------------------------------

The model leaves out the following:

1. block 0 never joins subarray 1, so subarray 1 holds at most two blocks.
   With every assignment of blocks and a liveness property the run had
   explored 4.4 million states at five minutes and had not finished, and
   without stops while running it finished at 3,156,553 states in 226 s,
   too close to the limit;
2. a stop without a start straight after it (the block idling after a stop);
3. the integration index, intervals, commit times, groups, frame counts,
   first-frame marks, weights and error flags;
4. the parallel-hand pairing of blocks, so a mode changes only the layout;
5. more than two frames in flight, hx_ingest, the frame buffer and dropped
   frames;
6. the words of a record one at a time (all words of a frame or a readout are
   checked together while outstanding);
7. a liveness property (property 6 is checked as a deadlock, see 10.2).
