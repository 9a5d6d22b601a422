.. ============================================================================
.. hx_output.rst : hx_dump, hx_wgt and hx_readout datasheet section
.. ============================================================================

==================================
Integration Control and Readout
==================================

1 Design
========

Three units close the data path. ``hx_dump`` takes frame tokens in order,
decides where integrations begin and end, owns the two memory regions and
passes each frame to ``hx_tsched`` with its region and first-frame mark.
``hx_wgt`` keeps one valid-sample count per region, channel group and antenna
pair. ``hx_readout`` reads a finished region through ``hx_lta`` and sends, for
every group, the data packet followed by that group's weight packet on
``m_axis``.

All three run on ``clk`` with the synchronous reset ``rst``. Every unit carries
the parameter ``NUM_ANT`` (64 for the large build, 32 for the small one).

2 Integration Control (hx_dump)
===============================

2.1 Tokens and boundaries
-------------------------

A token is taken into a one-entry register and handled in a short sequence:
the integration index ``t >> n`` is registered, the boundary decision is made,
the frame count of the token's group is read and written back, and the frame
command and weight update are offered. A token therefore takes seven cycles
at least, well inside the shortest frame period. The frame command carries
both slots of the token (``m_frm_slot`` and ``m_frm_slot2``) unchanged.

A token starts a new integration when no integration is open (after reset or
a stop marker), when its index differs from the open integration's index, when
its configuration differs from the open integration's configuration, or when
its epoch (``s_tok_epoch``) differs from the epoch of the token that started
the open integration. The epoch test is the one that separates an interval
increase whose first new index equals the last old one (n from 0 to 1 at
t_c = 2 gives tokens 2 and 3 the index 1 of the integration begun at t = 1).
The new integration takes the region after the one last started, region 0
first after reset, and the region record (index and configuration) is taken
from its first token. If that region is not FREE the token is held in its
register and ``token_held`` pulses once for it. While a token is held no
further token is taken, but requests from the readout are still served, so the
region in readout can finish and free the held token's region.

A stop marker closes the open integration, if any, and is not passed on.
``stop_done`` pulses once both regions are FREE after it, including the case in
which nothing was open.

2.2 Region states
-----------------

The region states are coded as ``HX_REGION_*`` and reported on
``region_state`` (region 1 in the upper bits). The transitions are listed
below.

===========  ==========  =====================================================
From         To          Condition
===========  ==========  =====================================================
FREE         ACCUM       A token starts an integration in the region
ACCUM        CLOSING     A token of a later integration, or a stop marker
CLOSING      READOUT     The region's turn, no frame of it in flight, and no
                         weight update pending or in progress
READOUT      FREE        ``hx_readout`` reports the region done
===========  ==========  =====================================================

Frames in flight are counted per region, up from the frame command and down
at ``frame_done``. Because frames complete in order and integrations alternate
between the regions, a ``frame_done`` belongs to the only region with frames
in flight, or to the older of the two when both have some. The older region is
the one not in ACCUM, or the region whose readout turn comes first when both
are closing. The readout turn alternates exactly as the integrations do.

2.3 Frame counts and saturation
-------------------------------

The frame count of every region and group (``HX_FRAME_COUNT_W`` bits) is kept
in one ``hx_ram_sp`` of 512 words, addressed by {region, group}. A frame is
marked first when its count reads zero, and the count is incremented when the
frame command is loaded. The readout fetches a group's count and saturation
flag before it formats the header, and the same access writes the count back
as zero and clears the flag. The region is in READOUT at that time, so no
frame or ``sat_event`` can reach the entry between the fetch and the header.
The 512 saturation flags are flops, set by ``sat_event`` and cleared by reset.
The flag of a request is selected in two registered steps, a 16-flag word
first and then the flag.

2.4 Memory error flags
----------------------

Each region has one memory error flag, a flop cleared when an integration
starts in the region and set by ``err_valid`` for ``err_region``. If both
happen in one cycle for the same region the set wins, although hx_lta cannot
report an error for a region that is starting. hx_lta reports every error of a
frame no later than that frame's ``frame_done``, and the region cannot leave
CLOSING before its last ``frame_done`` has been counted, so the flag is final
when the region enters READOUT. The flag of the region in readout is passed to
hx_readout as ``region_error`` with the rest of the region record.

2.5 Sweep
---------

After reset the count RAM is swept to zero in 512 cycles. ``sweep_busy`` is
high until both this sweep and the ``hx_wgt`` sweep have finished, and no
token is handled before then.

3 Weights (hx_wgt)
==================

3.1 Storage
-----------

Each region has its own storage, so the updates of the accumulating region and
the reads of the region in readout never share a port. The storage of a region
is 16 banks of single-port macros. A bank word holds 3 counts of
``HX_FRAME_COUNT_W`` bits, and the 16 banks read together give a row of 48
counts, which is exactly three output beats. Pair m of a group sits in row
m / 48, bank (m mod 48) / 3, count m mod 3 of the word, with pairs in the
row-major order of the weight packet. Row r of group g is word g x R + r of
every bank, where R is the number of rows per group.

A bank is a stack of ``fakeram7_256x34`` macros from word 0, as many as the
words beyond a multiple of 2,048 need, followed by ``fakeram7_2048x39``
macros, so that the stack is exactly as deep as the bank. The small macros
come first so that the groups below 70 already have rows on both sides of
each kind of macro boundary, which keeps the tests of the boundaries short.
The figures are given below.

==============================  ===============  ===============
Figure                          Large            Small
==============================  ===============  ===============
Antenna pairs                   2,080            528
Rows per group (R)              44               11
Bank word                       33 bits          33 bits
Words per bank                  11,264           2,816
Macros per bank, 256x34         4                3
Macros per bank, 2048x39        5                1
Macros per region               144              64
Macros, both regions            288              128
Count bits per region           5,947,392        1,486,848
Macro bits per region           6,946,816        1,695,744
Sweep after reset               11,264 cycles    2,816 cycles
==============================  ===============  ===============

The last row of a large-build group holds 16 used counts, and its other
slots stay zero.

Each region registers its request (one-hot macro select, write enable and
the address within the macro, which is the row address less the 256x34 words
for a 2048x39 macro) once, and every bank registers its own copy, so the macro
pins of a bank are driven from flops next to it and no net fans out to more
than one bank. A bank selects the word of the macro it read with an AND-OR
select on the registered enables and registers it. A read therefore returns its
row four cycles after the request is decided. Write data comes from the update
sum, gated per region, and is zero for a clearing write and the sweep. The
largest flop arrays of the unit are the presence register (2,112 bits large,
528 small) and the row queue (2,112 bits).

3.2 Update
----------

An update adds one to every pair of the group whose two antennas are both set
in the frame's mask. In the cycle after the update is taken, the presence bit
of every pair (R x 48 bits) is formed from the mask by one AND gate per pair
and loaded into a shift register. A row is read every other cycle. When a
row returns, the 48 low bits of the shift register are added to its counts and
the register moves on by one row. The sum is written five cycles after the
read, so the write always falls between two reads. An update is busy for 2
cycles per row plus 4, which is 92 cycles in the large build and 26 in the
small one.
``s_update_ready`` is low while an update runs, so a token that comes sooner
waits in ``hx_dump``.

3.3 Read and clear
------------------

A read request names a region and group. Each row is read on one cycle and
written back as zero on the next. Rows enter a four-row queue whose room is
reserved before each read, and the output takes 16 counts per beat from the
queue head. Each count leaves as a 32-bit field holding the count times
``HX_WEIGHT_PER_FRAME``. Reads yield three beats per two cycles, more than the
output can take, so the weight packet runs at one beat per cycle.

4 Readout (hx_readout)
======================

4.1 Reads
---------

When the region whose turn it is enters READOUT, the unit latches its record
(index, configuration) and base address. A read issuer then walks the groups.
For each group it fetches the frame count and saturation flag from
``hx_dump`` and queues them, together with the PARTIAL bit, in a four-entry
group queue. A group with frames is read in 8-beat bursts (T x 16 bursts,
``HX_READOUT_BURST_BEATS``), starting at ``base + g x T x 8 KB``. A group
without frames is not read.

Read data has no ready, so each burst reserves 8 beats of a 512-beat data
queue before its request is raised, and the reservation is returned as beats
leave the queue. The queue covers one beat per cycle over a read latency of
about 500 cycles.

4.2 Packets
-----------

A sequencer takes one group entry at a time and sends the data header, the T x
128 payload beats (read data, or zeros for a group without frames), the weight
header and the weight beats, with ``tlast`` on the last beat of each packet.
The weight read of a group is requested when its data header is formatted, so
the weight beats are ready when the data packet ends. Both headers are built
from the region record and the group entry in one registered step. MODE,
WIDTH, INTERVAL, GROUPS, TILES and the data packet length all come from the
region record, so consecutive integrations with different configurations are
each sent with their own. START_T is formed once per region as the index
shifted left by n. The output passes through a full-throughput register slice,
so the stream runs at one beat per cycle while ``m_axis_tready`` is high.

The ERROR bit of both headers is set at the output, not when the headers are
built, from two registers. The region flag is latched with the region record.
The read error is set when the first data beat with ``rd_error`` leaves the
data queue for the output, and both are cleared when the next region record is
latched. Only the queue position of the first errored beat is kept, as a
pointer compared with a count of beats taken from the queue, so read-ahead of
later groups can never mark an earlier header.

After the last weight beat of the last group has left the port and the weight
read has finished, ``region_done`` and ``integration_sent`` pulse, and
``hx_dump`` returns the region to FREE.

5 Unit Interfaces
=================

The signals between the three units are listed below. Each is a valid/ready
handshake as in the interface specification, section 2, unless stated.

===========================  =====================  ============================================
Signal                       From, to               Meaning
===========================  =====================  ============================================
``update_valid/ready``       hx_dump to hx_wgt      Add one frame of ``update_group`` in
``update_region``,                                  ``update_region`` for the antennas in
``update_group``,                                   ``update_mask``
``update_mask``
``wgt_update_busy``          hx_wgt to hx_dump      An update is in progress
``wgt_sweep_busy``           hx_wgt to hx_dump      The weight sweep is in progress
``region_valid``             hx_dump to hx_readout  Level: the region of the current readout
``region_id``,                                      turn is in READOUT, with its index,
``region_index``,                                   configuration and memory error flag
``region_cfg``,
``region_error``
``region_done``              hx_readout to hx_dump  Pulse: every packet of the region is sent
``info_valid``,              hx_readout to hx_dump  Request for the count and flag of
``info_group``                                      ``info_group`` of the region in readout
``info_ready``,              hx_dump to hx_readout  Pulse that completes the request. The
``info_frames``,                                    count and flag are valid with it, and the
``info_saturated``                                  entry is cleared in the same cycle
``read_valid/ready``         hx_readout to hx_wgt   Read and clear the weights of
``read_region``,                                    ``read_group`` in ``read_region``
``read_group``
``weight_valid/ready``,      hx_wgt to hx_readout   Weight beats of the requested group,
``weight_data``,                                    ``weight_last`` on beat pairs / 16 - 1
``weight_last``
``read_busy``                hx_wgt to hx_readout   A read is in progress
===========================  =====================  ============================================

6 Verification
==============

``dv/tests/test_hx_output.py`` drives the three units together through
``dv/tests/hx_output_harness.v`` on both builds. Stand-ins for ``hx_tsched``
and ``hx_lta`` take frame commands with random backpressure and return
``frame_done`` in order after a random delay. A memory model answers reads in
order after a random latency of 20 to 350 cycles, and the output sink applies
random backpressure. Expected frame commands, headers, data words and weights
come from a Python model of the interface specification. Every test has a
cycle watchdog. The checkers in ``dv/checkers/hx_output_checker.sv`` are
bound to the three units.

The tests are listed below.

====================================  ====================================================
Test                                  Checks
====================================  ====================================================
``test_intervals``                    Boundaries at n = 0, 1, 2 with 1 to 3 groups, region
                                      alternation, ``integration_sent`` and ``stop_done``
``test_weights_per_group``            An antenna missing in one group changes only that
                                      group's weights; a saturation flag in one group
``test_zero_group``                   A group without frames is sent as zeros, PARTIAL set
``test_token_held``                   A token held at the handover under a slow port,
                                      ``token_held`` once, weights of both integrations
``test_frame_done_counting``          The region stays CLOSING until its last frame is done
``test_stop``                         Stop with and without an open integration
``test_time_wrap``                    t across the 2^32 wrap, INDEX and START_T
``test_reset_in_weights``             Reset during a weight packet, then a new integration
``test_full_rate``                    No idle output cycle inside an integration with the
                                      sink always ready and a read latency of 300 to 340
``test_epoch_interval_step``          n from 0 to 1 at t_c = 2, first without and then with
                                      a mode change: two integrations of index 1, the new
                                      one sent in full
``test_epoch_same_config``            An epoch change alone, at an equal index and
                                      configuration, starts a new integration
``test_config_sequence``              Six consecutive integrations with other group
                                      counts, modes, widths and intervals, random masks
                                      and dropped frames
``test_weights_storage``              Random masks per group on groups whose rows cross a
                                      macro boundary (5, 11, 17, 23 large; 23, 46, 69
                                      small)
``test_reset_in_update``              Reset during a weight update pass, then a new
                                      integration
``test_token_held_records``           Held tokens at the handover across configuration
                                      changes under a slow port
``test_error_region_flag``            Region error reports in two of five integrations,
                                      ERROR on every packet of those two only
``test_error_report_at_frame_done``  Every report in the same cycle as its frame's
                                      ``frame_done``, one frame per integration
``test_error_read_beats``             Errored read beats in groups 1 and 2 under a slow
                                      port, ERROR from the weight packet of group 1 on,
                                      then a clean one-group integration in that region
``test_error_reset``                  Reset while an errored integration is in readout,
                                      then a clean integration in the same region
====================================  ====================================================

Every header field, data word and weight is compared in every test. Random
initial RAM contents come from the simulator's random initialization, so every
test also checks the sweep. ``hx_wgt_bank_checker`` asserts that the macro
enables of a bank are one-hot or zero and known, and that the read select
follows them.

The table below lists deliberate test bugs. Each was applied to a copy of
``rtl/`` outside the repository and run with ``--rtl-root`` on the small
build. They are deliberate test bugs, not switches in the product.

====  ======================================================  ==================================
Bug   Change in the copy                                      Failing test
====  ======================================================  ==================================
1     Epoch left out of the boundary decision in hx_dump      ``test_epoch_same_config``
2     hx_wgt sweep never started after reset                  ``test_weights_per_group``
3     Presence register shifted one cycle early               ``test_weights_per_group``
4     First 2048x39 row of a bank decoded as a 256x34 row     ``test_weights_storage``
5     Saturation flag taken from bit 0 of the selected word   ``test_weights_per_group``
6     ``m_frm_slot2`` driven from ``tok_slot``                ``test_config_sequence``
====  ======================================================  ==================================

Both suites (``hx_output_large`` and ``hx_output_small``) were run with the
15 tests above, and all 30 pass. The machine was heavily loaded during these
runs (load average 45 to 65 on 8 cores), so ``hx_output_small`` took 902 s and
``hx_output_large`` 2,058 s, compile included, against the suite limit of
900 s. The results were therefore taken with the limit raised for the run
only, and the limit in the test module is unchanged. The suite times on an
idle machine were not measured. ``test_weights_storage`` is the longest test
of the small build (349 s of the 650 s of simulation in that run), because
it reads out 70 groups.

The four memory error tests were added later and both suites were run again
with all 19 tests, which pass. Two deliberate test bugs of the error path were
applied to copies of ``rtl/`` in the same way. The table below lists them.

====  ======================================================  ==================================
Bug   Change in the copy                                      Failing test
====  ======================================================  ==================================
7     ERROR set when an errored read beat enters the queue    ``test_error_read_beats``
8     Region error flag never cleared at a start              ``test_error_region_flag``
====  ======================================================  ==================================

The three units and the harness were linted with ``verilator --lint-only
-Wall`` on both builds, with and without ``HX_USE_MACROS``, and formatted with
Verible. The lint of the whole design, ``make elab`` and ``make synth`` were
not run, so the timing of the new weight storage and of the pipelined selects
has not been measured.
