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

2.1 Records
-----------

``hx_dump`` keeps eight integration records, one per subarray s and half h,
numbered r = 2s + h. Every subarray with blocks has one current record, which
takes every frame that the subarray has blocks in. Each record holds the
fields below. The state, configuration, mask, index, error flag and the
frames still in flight are flops. The frame counts of all records share one
``hx_ram_sp`` of 256 words of 88 bits, one word per group with the eleven-bit
count of record r in bits 11r+10:11r. The 2,048 saturation flags are flops.

=====================  =======  ================================================
Field                  Bits     Content
=====================  =======  ================================================
State                  2        FREE, ACCUM, CLOSING or READOUT (``HX_REGION_*``)
Configuration          15       Global fields of the first token, with the
                                subarray's own interval in the interval field
Block mask             8        The subarray's mask in the first token
Index                  32       I = t >> n_s of the first token
Error flag             1        Set by ``err_valid``, cleared at the open
Frames in flight       16       Set at the close, counted down by ``frame_done``
Frame count            11       Per group, in the count RAM
Saturation flag        1        Per group, set by ``sat_event``
=====================  =======  ================================================

The start time of an integration is I x 2^n_s and is not stored. Each
subarray also has a current-record flag, the half of its current record and
the epoch of the token that opened it. ``record_state`` carries the state of
record r in bits 2r+1:2r.

2.2 Token handling
------------------

A token is taken into a one-entry register and handled by the sequence below,
one state per cycle. ``m_frm_valid`` and ``m_update_valid`` rise nine cycles
after the token transfer, whether or not the token closes or opens records,
unless it is held or an information request is served first. Information
requests are served between tokens and while a token is held, at four cycles
each. The shortest frame period is 12,288 cycles, so a full-rate stream of four
subarrays at n = 0, which closes and opens four records with every token, uses
well under 1% of it.

===============  ==============================================================
State            Action
===============  ==============================================================
INDEX            t >> n_s for each subarray
COMPARE          Ends of the current records: no blocks, another epoch, index,
                 mask, interval or global field, or a stop marker
CLOSE            Ended records pass to CLOSING and join the readout queue in
                 subarray order. A stop marker ends here and is not passed on
EVALUATE         The half and the can-open flag of every record to be opened
DECIDE           Open every new record at once, or hold the token
COUNT_READ       Read the count word of the token's group
COUNT_WAIT       Register the RAM output
COUNT_WRITE      Mark first where a count is zero, add one to the count of each
                 current record, load the frame command and weight update
SEND             Wait for both transfers
===============  ==============================================================

Record (s, h) can open when it is FREE and every other record of half h that
is not FREE has the token's mode and a mask that shares no block with the
token's mask of s. A subarray that had a current record before the token opens
in the other half. Any other subarray takes half 0 if it can open there and
half 1 otherwise. The decision is registered in EVALUATE and acted on in
DECIDE. Records only move towards FREE in between, and no mask or mode changes
without an open, so a registered can-open flag is still true a cycle later.

A held token returns to the idle state, so the readout's information requests
still reach the count RAM. It then passes through EVALUATE and DECIDE again,
every third cycle when no request is waiting, and the choice of half is made
afresh each time. ``token_held`` pulses at the first hold of a token only. No
further token is taken while one is held.

2.3 Record states
-----------------

The transitions of a record are listed below.

===========  ==========  ======================================================
From         To          Condition
===========  ==========  ======================================================
FREE         ACCUM       A token opens the record (DECIDE)
ACCUM        CLOSING     A token or stop marker ends it (CLOSE)
CLOSING      READOUT     No frame of it in flight, and no weight update pending
                         or in progress
READOUT      FREE        ``record_done`` while it is the oldest taken record
===========  ==========  ======================================================

Frames are counted in flight from COUNT_WRITE to ``frame_done``. At the close
the record copies that count, less one if ``frame_done`` pulses in the same
cycle, and every later ``frame_done`` counts it down. Frames complete in
order and the last frame issued before a close always belongs to the closing
record, so the copy reaches zero exactly when the record's last frame is done.
This serves every record at once without a queue of frame memberships.

A stop marker closes every current record. ``stop_done`` pulses once every
record is FREE after it, which is at once when nothing was open. The state
vector is sampled through one register, so the stop waits one cycle after its
closes before it looks.

2.4 Readout handover
--------------------

Closed records enter an eight-entry queue at their close, in subarray order
when one token closes several. The first entry not yet taken is offered on
``m_record_*`` once it is in READOUT, from registers loaded in the cycle
before ``m_record_valid`` rises. A record leaves CLOSING in close order,
because frames complete in order, so the head of the queue is always the
first to be ready. ``hx_readout`` may take a second record before the first is
done. ``record_done`` frees the queue head, which is the oldest taken record.

The information port serves any record and group. A request is read in
INFO_READ, the RAM output is registered in INFO_WAIT, the record's count is
selected in INFO_SELECT and ``s_info_ready`` pulses in INFO_WRITE with
``info_frames`` and ``info_saturated``. With ``s_info_clear`` high the count is
written back as zero and the saturation flag cleared in that cycle. With
``s_info_clear`` low nothing is written. The saturation flag is selected in
two registered steps, a 32-flag word and then the flag. For a record in
READOUT no ``sat_event`` can arrive, so the flag is stable across the steps.

2.5 Saturation and error flags
------------------------------

``sat_event`` sets the flag of record {``sat_sub``, ``sat_region``} and group
``sat_group``. ``err_valid`` sets the error flag of record {``err_sub``,
``err_region``}. The error flag is cleared when the record opens, and a report
in the cycle of the open sets it, although ``hx_lta`` cannot report for a
record that is opening. ``hx_lta`` reports every error of a frame no later than
that frame's ``frame_done``, so the flag is final when the record enters
READOUT, and it is passed on as ``m_record_error``.

2.6 Sweep
---------

After reset the count RAM is written to zero in 256 cycles. ``sweep_busy`` is
high until both this sweep and the ``hx_wgt`` sweep (``wgt_sweep_busy``) have
finished, and no token or information request is handled before then. The
saturation and error flags are reset directly.

2.7 Verification
----------------

``dv/tests/test_hx_dump.py`` drives ``hx_dump`` alone as the toplevel of the
suites ``hx_dump_large`` and ``hx_dump_small``. Stand-ins for ``hx_tsched``,
``hx_wgt``, ``hx_lta`` and ``hx_readout`` apply random backpressure to frame
commands and weight updates, pulse ``wgt_update_busy`` after updates, return
``frame_done`` in order after a random delay, report saturation and errors for
the records of a frame, and take records, fetch every group and pulse
``record_done``. A Python model of the record rules, written from the
interface specification, gives every expected frame command (slots, halves and
first marks included), every record offer and its fields, every count and
flag, and the number of ``token_held`` and ``stop_done`` pulses. The readout
stand-in never pulses ``record_done`` within 24 cycles of a token transfer or
of another ``record_done``, so the model and the design always see a freed
record on the same side of a decision. Every test has a cycle watchdog.

The tests are listed below.

====================================  ========================================================
Test                                  Checks
====================================  ========================================================
``test_record_cycle``                 Every state transition of both records of one
                                      subarray at n = 1 with two groups, first marks, counts
``test_epoch_interval_step``          Interval raised from 0 to 1 with an equal index
``test_epoch_same_config``            An epoch change alone starts a record
``test_step_order``                   A token ends subarray 0's record in half 0 and opens
                                      subarray 1 in half 0 at once
``test_new_subarray_half``            A new subarray takes half 0 when both are free, half 1
                                      when half 0 holds a meeting record, and waits when
                                      neither can open, then takes half 0 when it frees
``test_reopen_in_readout``            A token that would reopen a record in READOUT is held
                                      until ``record_done``, group 1 still unread
``test_reopen_in_readout_moved``      As above with a commit that moves the subarray
``test_split_opens_at_once``          A split of one subarray into two opens without a hold
``test_mode_change_opposite_halves``  A mode change with two subarrays in opposite halves
                                      waits for all three readouts
``test_stop_close_order``             Four subarrays, one token and one stop closing several
                                      records, offers in subarray order, a stop with nothing
                                      open
``test_frames_per_record``            Two intervals, frames held and released one by one,
                                      a record offered only after its fourth frame is done
``test_saturation_and_errors``        Flags of named records and groups in both halves, and
                                      random reports
``test_info_clear``                   Requests without clear change nothing
``test_first_marks``                  First marks per subarray and group, two intervals
``test_sweep``                        Stale counts cleared after reset, ``sweep_busy`` held
                                      by a 600-cycle weight sweep, no frame before its end
``test_reset_held_token``             Reset while a token is held, then a clean start
``test_full_rate_four_subarrays``     Four subarrays at n = 0 with one group, a token every
                                      200 cycles, no hold, token transfer to frame command
                                      transfer within 40 cycles (10 measured on both builds)
``test_random_stream_a``, ``_b``      120 tokens each on fixed seeds with random commits,
                                      masks, intervals, modes, readout holds and stops
====================================  ========================================================

``hx_dump_checker`` is bound to the unit. It asserts the legal state steps of
every record, that a record opens only when FREE and enters ACCUM only by an
open, that two records of one half that are not FREE never share a block or
differ in mode, that a record leaves READOUT only at ``record_done`` as the
oldest taken record, that no record is in READOUT with frames in flight, that
frame commands name ACCUM records, that ``frame_done``, ``sat_event`` and
``err_valid`` arrive only where they can belong, that offers name READOUT
records, and that every valid, ready and pulse is low in reset.
``hx_handshake_checker`` is bound to the frame command, the weight update and
the record offer, and the common binds put ``hx_ram_sp_checker`` on the count
RAM. The checker keeps its own copies of last-cycle values
because ``$past`` inside its per-record generate loop returned another
instance's signal in Verilator 5.052.

The table below lists deliberate test bugs. Each was applied to a copy of
``rtl/`` outside the repository and run with ``--rtl-root`` on the large
build against the committed bench. They are deliberate test bugs, not switches
in the product. A failing assertion stops the simulation, so every later test
of the suite then fails as well.

====  ======================================================  ====================================
Bug   Change in the copy                                      First failing test or assertion
====  ======================================================  ====================================
1     Open without the record's own FREE test                 ``a_open_free``
2     New subarray prefers half 1                             ``test_record_cycle``
3     CLOSING to READOUT without waiting for frames           ``a_readout_written``
4     Error flag never cleared at an open                     ``test_saturation_and_errors``
5     Saturation flags of half 1 set in half 0                ``test_saturation_and_errors``
6     Mode left out of the can-open test                      ``a_one_mode``
7     Epoch left out of the end test                          ``test_epoch_same_config``
8     Closes of one token queued in reverse slot order        ``test_record_cycle``
9     ``token_held`` at every evaluation of a held token      ``test_record_cycle``
10    First mark read from the half 0 record                  ``test_record_cycle``
11    Count written back as zero without ``s_info_clear``     ``test_info_clear``
====  ======================================================  ====================================

Both suites were run with ``python3 dv/run_tests.py --suite 'hx_dump_*' -j 2``
and all 19 tests pass on each (38 in all), in about 4 s of simulation per
suite. ``hx_dump`` was linted alone with ``verilator --lint-only -Wall`` on both
builds and formatted with Verible. The lint of the whole design, ``make
elab``, ``make synth`` and the top-level tests were not run, because
``hx_xeng`` still wires the release 1.0 ports of the unit. The small suite
builds the count RAM on the ``fakeram7_256x32`` simulation model
(``HX_USE_MACROS``) and the large suite on flops.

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
``test_read_ahead_records``         Two one-tile records of two groups with the read port
                                    always ready and a fixed 256-cycle latency. The last
                                    read is issued less than 256 cycles after the first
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
tests above other than ``test_read_ahead_records``, and all 28 pass (42 s
and 12 s of simulation). With that test added, both suites were run again with
all 15 tests, and all 30 pass (53 s and 11 s). Both units and the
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
