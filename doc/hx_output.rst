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

The weight counts have two halves, like the memory area. A storage row holds
the 64 counts of one block pair (bi <= bj) of one group in one half, so no
storage word holds counts of two subarrays. Count (i, j), for antennas 8bi+i
and 8bj+j, is entry m = 8i + j of the row, and each count is
``HX_FRAME_COUNT_W`` (11) bits wide, so a row is 704 bits.

Each half has three banks, which hold entries 0 to 22, 23 to 45 and 46 to 63
of every row (253, 253 and 198 bits). A bank has one single-port RAM of 256
words by 256 bits per block pair (``hx_ram_sp``, which maps it to one
``fakeram7_256x256``), addressed by the group. The slice of the last bank is
padded to 256 bits, because the wrapper would otherwise build its RAMs from
six ``fakeram7_256x34`` each. Block pair p of group g is therefore word g of
macro p of the three banks, and neither a multiply nor a search is needed to
find a row. The figures are given below.

==============================  ===============  ===============
Figure                          Large            Small
==============================  ===============  ===============
Block pairs                     36               10
Macros per bank                 36               10
Macros per half (3 banks)       108              30
Macros, both halves             216              60
Count bits per half             6,488,064        1,802,240
Macro bits per half             7,077,888        1,966,080
Sweep after reset               256 cycles       256 cycles
==============================  ===============  ===============

Each half registers its request (one-hot macro select, write enable, sum flag
and group) once, and every bank registers its own copy, so the macro pins of a
bank are driven from flops next to it. A bank selects the word of the macro it
read with an AND-OR select on the registered read enables and registers it. A
read therefore returns its row four cycles after the request is decided. Write
data is the update sum, gated by the sum flag, and is zero for a clearing write
and the sweep.

After reset the sweep writes zero to word g of every macro of both halves at
once, for g = 0 to 255, and ``sweep_busy`` is high until it has finished. Note
that every macro is written in each of these 256 cycles. The largest flop array
of the unit is the row queue of the readout path (4 rows of 705 bits).

3.2 Port schedule
-----------------

The banks of a half are shared by the update pass and the read-and-clear on a
fixed four-cycle round, counted from reset. The slots are listed below.

=====  =========================================================
Cycle  Use
=====  =========================================================
0      Read of a row for the readout
1      Clearing write of the row read in cycle 0
2      Fetch of a row for the update
3      Write of the sum of the row fetched in the previous round
=====  =========================================================

An update and a readout in the same half therefore run at the same time on
different rows, and neither waits for the other. Each takes at most one row per
round, which is one output beat per cycle for the readout and four cycles per
block pair for the update. The interface guarantees that the rows differ,
because the records of one half that are not FREE have disjoint masks.
``hx_wgt_checker`` asserts that no row left to read in a half is among the rows
left to update there.

3.3 Update
----------

At the transfer of ``s_update_valid``, the unit registers the block pairs whose
two blocks are both in the mask of one subarray (``s_update_blocks`` bits
8s+7:8s) and, for each, the half of that subarray's record (bit s of
``s_update_regions``). Block pairs of no subarray are skipped and take no round.
One member pair is fetched per round, lowest first. When the row returns, the
unit adds one to count (i, j) where antennas 8bi+i and 8bj+j are both set in
``s_update_mask``, which is the outer product of the two blocks' eight mask
bits, and writes the sum five cycles after the fetch. An update is busy for
four cycles per member pair plus three to six, which is at most 150 cycles with
every block in use in the large build and 46 in the small one.
``s_update_ready`` is low while an update runs and during the sweep, so a
token that comes sooner waits in ``hx_dump``.

3.4 Read and clear
------------------

A read request names a half, a group and the record's block mask. The member
pairs are those with both blocks in the mask (mask bits of blocks the build
lacks are ignored), and they are read in full-polarization tile order, one row
per round, each row cleared in the next cycle. Rows enter a four-row queue
whose room is reserved before each read, together with a bit that marks the
last row. The output takes 16 counts per beat, beat q of a row holding entries
16q to 16q+15, and each count leaves as a 32-bit field holding the count times
``HX_WEIGHT_PER_FRAME``. ``m_weight_last`` is set on the fourth beat of the last
row. ``read_busy`` stays high until that beat is taken, by which time every
clearing write has been issued. A mask without a block pair gives no beats and
leaves the unit idle.

4 Readout (hx_readout)
======================

4.1 Records
-----------

The unit holds up to two records in two slots. A record is taken when the slot
after the last one taken is free and the setup pipeline is idle, so a second
record can be taken while the first is still being sent. In the two cycles
after a take, the slot is completed with the member tiles of the record's
block mask in the mode's table, the tile count T_s, the block pair count P_s,
START_T (the index shifted left by n) and the full frame count 2^n. A tile of
the full-polarization table is a member when its row and column blocks are both
in the mask, and a parallel-hand tile when the two 8-antenna blocks of its row
and of its column are all in it.

Records are read and sent in the order taken. When the last packet of a record
has left ``m_axis``, its weight read has finished and its last group clear has
been sent to ``hx_dump``, the slot is freed, and ``record_done``,
``integration_sent`` and ``integration_sent_sub`` pulse in the next cycle.

4.2 Reads
---------

A read issuer walks the groups of the oldest record that it has not finished.
For each group it asks ``hx_dump`` for the frame count and saturation flag with
``m_info_clear`` low and queues them, with the PARTIAL bit, in a four-entry
group queue. A group with frames is then read in 8-beat bursts, 16 per member
tile, from ``base + (g x T + k) x 8 KB`` in table order. A group without frames
is not read. After the last group of a record the issuer moves to the next
record held, without waiting for that record's packets, so reads continue
across headers, weight packets, groups and records.

Read data has no ready, so each burst reserves 8 beats of a 512-beat data queue
before its request is raised, and the reservation is returned as beats leave
the queue. Reads are then paced only by ``m_rd_ready``, that is by the readout
share of the read data buffer in ``hx_lta``, and by this queue when the output
is held. The issuer spends two cycles per tile and the information request per
group outside the burst issue, which is far below the 20 cycles per burst of a
0.40-beat share.

4.3 Packets
-----------

A sequencer takes one group entry at a time and sends the data header, the
T_s x 128 payload beats (read data, or zeros for a group without frames), the
weight header and the 4 x P_s weight beats, with ``tlast`` on the last beat of
each packet. The weight read of a group is requested, with the record's half,
group and block mask, when its data header is formatted, so the weight beats
are queued before the data packet ends. Both headers are built from the record
slot and the group entry in one registered step, with the fields of output
format version 2. The output passes through a full-throughput register slice,
so the stream runs at one beat per cycle while ``m_axis_tready`` is high.

The frame count of a group is cleared by a second information request with
``m_info_clear`` high, raised when the group's weight header enters the output.
The data header has left the port by then, because at least 128 beats lie
between them and the register slice holds two. Clear requests take precedence
over the issuer's requests on the information port. Each request is
registered and held until its transfer, and a weight header waits while the
clear of the previous group is still queued.

The ERROR bit of both headers is set at the output from two flags. The record
flag is taken with the record. The read error is set when a data beat with
``rd_error`` leaves the data queue for the output, and it is cleared when the
next record's first data header is sent, which does not carry it. The error
bit of every queued beat is kept in a 512-entry flop queue beside the data
queue, so beats of two records in the queue are told apart.

4.4 Tests
---------

``dv/tests/test_hx_output.py`` drives ``hx_wgt`` and ``hx_readout`` through
``dv/tests/hx_output_harness.v`` on both builds, with the record, information
and update ports of ``hx_dump`` driven from Python. A memory model answers
reads in order after a random latency of 20 to 300 cycles unless a test says
otherwise. Expected headers, data words and weights come from a NumPy model of
the interface specification (sections 4.2 and 8.7), which keeps the counts by
half, block pair and group and forms each square with ``einsum``. The bench
also fails a run on a read outside the member tiles of the records held, a
clear before its group's data header, a group cleared other than once, and
more than two records held. The tests are listed below.

==================================  ====================================================
Test                                Checks
==================================  ====================================================
``test_weights_one_subarray``       One subarray of every block, random masks, squares by
                                    block pair, diagonal squares symmetric
``test_weights_per_group``          An antenna missing in one group changes only that
                                    group's weights, parallel hand, SATURATED per group
``test_weights_subarrays``          Four subarrays (block 0 alone, the last block alone)
                                    in both halves, member tiles and squares only
``test_read_and_clear``             A record read twice gives zeros the second time, and
                                    another subarray keeps its counts
``test_update_during_readout``      Updates of one subarray in the half whose other
                                    subarray is read, under output backpressure
``test_headers``                    Every header field, parallel hand and 8-bit, PARTIAL,
                                    n = 3 and 10, START_T across the 2^32 wrap
``test_zero_group``                 A group without frames is zeros and is not read
``test_full_rate``                  No idle output cycle inside a record with the sink
                                    always ready and a read latency of 300 to 340
``test_read_ahead_rate``            Read rate across three records with a 112-beat share
                                    and a fixed 256-cycle latency, at least 0.40
``test_errors``                     Record flag on every packet, and a read error from
                                    the next weight packet to the end of its record only
``test_integration_sent``           One pulse per record with its subarray, in order
``test_reset_in_readout``           Reset in a data packet, then a record taken and an
                                    update offered in the first cycle after it
``test_reset_in_update``            Reset in an update pass, then weights from the sweep
``test_backpressure``               Output, information and read backpressure over six
                                    records of random subarrays and halves
==================================  ====================================================

The checkers in ``dv/checkers/hx_output_checker.sv`` are bound to both units.
They assert the row separation of 3.2, the room of the row queue and of the
read data queue, quiet ports in reset and during the sweep, one-hot bank
enables outside the sweep, and the burst shape of every read. Handshake
checkers cover the weight stream, the output, the read requests, the
information requests and the weight requests.

The readout read rate was measured by ``test_read_ahead_rate`` (``make test``)
with a behavioural read port that admits a burst while at most 104 beats are
outstanding, so that 112 beats (0.40 beats per cycle over 256 cycles and 24
cycles of loop stages) are in flight, and returns the data 256 cycles after
the request. The rate is counted from the first read to the last, leaving out
the first 112 beats. The results are listed below against the port's bound of
112 / 264 = 0.424 beats per cycle.

=====  ========================================  ==================
Build  Records x groups x tiles                  Beats per cycle
=====  ========================================  ==================
Large  3 x 2 x 10 (7,680 beats)                  0.4187
Small  3 x 2 x 3 (2,304 beats)                   0.4093
=====  ========================================  ==================

Both suites (``hx_output_large`` and ``hx_output_small``) were run with the 14
tests above, and all 28 pass (42 s and 12 s of simulation). Both units and the
harness were linted with ``verilator --lint-only -Wall`` on both builds, with
and without ``HX_USE_MACROS``, and formatted with Verible. ``make elab``,
``make synth`` and the whole-design lint were not run, so the timing of the
pair select (a 36-bit lowest-set-bit pick followed by an AND-OR of the block
masks in one stage, in both units) has not been measured.

The table below lists deliberate test bugs. Each was applied to a copy of
``rtl/`` outside the repository and run with ``--rtl-root`` on the small
build. They are deliberate test bugs, not switches in the product.

====  ======================================================  ==================================
Bug   Change in the copy                                      Failing test
====  ======================================================  ==================================
9     Update sum written to the other half                    ``test_update_during_readout``
10    Clearing write of a weight row issued as a read         ``test_read_and_clear``
11    Full-polarization tile taken on its row block alone     ``test_weights_subarrays``
12    Reads of a record start only once the sequencer idles   ``test_read_ahead_rate`` (0.3907)
13    Read error never cleared at the next record             ``test_errors``
====  ======================================================  ==================================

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

=====================================  ====================================================
Test                                   Checks
=====================================  ====================================================
``test_intervals``                     Boundaries at n = 0, 1, 2 with 1 to 3 groups, region
                                       alternation, ``integration_sent`` and ``stop_done``
``test_weights_per_group``             An antenna missing in one group changes only that
                                       group's weights; a saturation flag in one group
``test_zero_group``                    A group without frames is sent as zeros, PARTIAL set
``test_token_held``                    A token held at the handover under a slow port,
                                       ``token_held`` once, weights of both integrations
``test_frame_done_counting``           The region stays CLOSING until its last frame is done
``test_stop``                          Stop with and without an open integration
``test_time_wrap``                     t across the 2^32 wrap, INDEX and START_T
``test_reset_in_weights``              Reset during a weight packet, then a new integration
``test_full_rate``                     No idle output cycle inside an integration with the
                                       sink always ready and a read latency of 300 to 340
``test_epoch_interval_step``           n from 0 to 1 at t_c = 2, first without and then with
                                       a mode change: two integrations of index 1, the new
                                       one sent in full
``test_epoch_same_config``             An epoch change alone, at an equal index and
                                       configuration, starts a new integration
``test_config_sequence``               Six consecutive integrations with other group
                                       counts, modes, widths and intervals, random masks
                                       and dropped frames
``test_weights_storage``               Random masks per group on groups whose rows cross a
                                       macro boundary (5, 11, 17, 23 large; 23, 46, 69
                                       small)
``test_reset_in_update``               Reset during a weight update pass, then a new
                                       integration
``test_token_held_records``            Held tokens at the handover across configuration
                                       changes under a slow port
``test_error_region_flag``             Region error reports in two of five integrations,
                                       ERROR on every packet of those two only
``test_error_report_at_frame_done``    Every report in the same cycle as its frame's
                                       ``frame_done``, one frame per integration
``test_error_read_beats``              Errored read beats in groups 1 and 2 under a slow
                                       port, ERROR from the weight packet of group 1 on,
                                       then a clean one-group integration in that region
``test_error_reset``                   Reset while an errored integration is in readout,
                                       then a clean integration in the same region
=====================================  ====================================================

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
