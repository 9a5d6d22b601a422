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
passes each frame to ``hx_tsched`` with its region, first-frame mark, time
index and Walsh fields. ``hx_wgt`` keeps one frame count per region, channel
group and antenna pair. ``hx_readout`` reads a finished region through
``hx_lta`` and sends, for every group, the data packet followed by that group's
weight packet on ``m_axis``, with every count multiplied by the record's
weight factor K.

All three run on ``clk`` with the synchronous reset ``rst``. Every unit carries
the parameter ``NUM_ANT`` (64 for the large build, 32 for the small one).

2 Integration Control (hx_dump)
===============================

2.1 Records
-----------

``hx_dump`` keeps eight integration records, one per subarray s and half h,
numbered r = 2s + h. Every subarray with blocks has one current record, which
takes every frame that the subarray has blocks in. Each record holds the
fields below. The state, configuration, mask, index, error flag, Walsh fields
and the frames still in flight are flops. The frame counts of all records share one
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
Walsh fields           29       {offset, blank, step, enable} of the first token
Frames in flight       16       Set at the close, counted down by ``frame_done``
Frame count            11       Per group, in the count RAM
Saturation flag        1        Per group, set by ``sat_event``
=====================  =======  ================================================

The start time of an integration is I x 2^n_s and is not stored. Each
subarray also has a current-record flag, the half of its current record and
the epoch of the token that opened it. ``record_state`` carries the state of
record r in bits 2r+1:2r.

The Walsh fields are taken from the token that opens a record and are not
compared when later tokens arrive. Every token of a record carries the same
fields, because a commit that changes a Walsh field is refused while a
subarray with blocks is not named, and each named subarray starts a new
record at t_c through its epoch.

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

The frame command carries the token's slots, group, mask, configuration and
block masks, and also its t (``m_frm_t``), Walsh fields (``m_frm_walsh``) and
beam fields (``m_frm_beam``), all driven from the token register.
``hx_tsched`` passes t and the Walsh fields on to ``hx_opnet``, which forms
the phase, step, blank and signs from them, and hands t and both field sets to
hx_beam. The beam fields play no part in the record rules.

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
before ``m_record_valid`` rises. The offer holds the record's subarray, half,
index, configuration, block mask, error flag and Walsh fields
(``m_record_walsh``). A record leaves CLOSING in close order,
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
interface specification, gives every expected frame command (slots, halves,
first marks, t and Walsh fields included), every record offer and its fields
(Walsh fields included), every count and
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
``test_walsh_fields``                 Four Walsh settings (one with the enable clear) over
                                      commits that restart one and then two subarrays, t
                                      across the 2^32 wrap, each record offered with the
                                      fields of its first token
``test_random_stream_a``, ``_b``      120 tokens each on fixed seeds with random commits,
                                      masks, intervals, modes, readout holds and stops.
                                      Commits that name all four subarrays also draw
                                      legal Walsh fields, from a generator of their own
====================================  ========================================================

``hx_dump_checker`` is bound to the unit. It asserts the legal state steps of
every record, that a record opens only when FREE and enters ACCUM only by an
open, that two records of one half that are not FREE never share a block or
differ in mode, that a record leaves READOUT only at ``record_done`` as the
oldest taken record, that no record is in READOUT with frames in flight, that
frame commands name ACCUM records whose Walsh fields are the frame's own,
that ``frame_done``, ``sat_event`` and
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
12    Record offered with the Walsh fields of the token       ``test_record_cycle``
      register in place of its own
13    ``m_frm_t`` driven with t >> n_0 in place of t          ``test_record_cycle``
====  ======================================================  ====================================

Bugs 12 and 13 were run on the large build against the bench of this release.
Bug 12 fails all 20 tests, because a stop marker carries random Walsh fields,
and bug 13 fails the 9 tests that run subarray 0 at an interval above zero.

Both suites were run with ``python3 dv/run_tests.py --suite 'hx_dump_*' -j 4``
and all 20 tests pass on each (40 in all), in under 1 s of simulation per
suite. ``hx_dump`` was linted alone with ``verilator --lint-only -Wall`` on both
builds and formatted with Verible. The record proof
(``dv/formal/hx_dump_records.sby``) was run with all four of its tasks
(shipped, cover, reduced and bounded), and all pass. Its harness leaves
``s_tok_walsh`` free and has no property of the Walsh fields. ``make elab``,
``make synth`` and the top-level tests were not run for this release. The small
suite builds the count RAM on the ``fakeram7_256x32`` simulation model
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
START_T (the index shifted left by n), the full frame count 2^n and the weight
factor K (4.4). The slot keeps the enable, step and blank count of the record's
Walsh fields, and the offset, which no header carries, is dropped. A tile of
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
format version 3. WALSH, STEP and BLANK are the record's enable, step and blank
count as configured, so STEP and BLANK are sent even when WALSH is clear. The
output passes through a full-throughput register slice, so the stream runs at
one beat per cycle while ``m_axis_tready`` is high.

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

4.4 Weight scaling
------------------

``hx_wgt`` sends each count times 1,024 in a 32-bit field. The readout takes
the 11-bit count from bits 20:10 of every field and multiplies it by the
record's K, an 11-bit value formed at setup as shown below, where p is the
step and B the blank count.

=================  =============================================
WALSH              K
=================  =============================================
Clear              1,024
Set                1,024 - ((B << 10) >> p)
=================  =============================================

The shift is written as (B << 10) >> p so that it never goes negative. For the
legal settings (p up to 8, B below 2^p) it equals B << (10 - p), and K lies
between 4 and 1,024. A product of K = 1,024 is the count shifted left by ten,
so with WALSH clear every weight is the one ``hx_wgt`` delivered.

The weight beats pass through two pipeline stages between ``hx_wgt`` and the
output multiplexer. The table below lists them.

=========  ====================================================  =========
Stage      Registers                                             Bits
=========  ====================================================  =========
Operand    16 counts, K of the slot being sent, last flag        188
Product    16 products of 22 bits, last flag                     353
=========  ====================================================  =========

The 16 multipliers of 11 by 11 bits sit between the two stages, so the
multiply has a stage of its own and ends in the product register. Each stage
loads when the stage after it is empty or is being emptied in the same cycle,
and the product stage empties when the sequencer sends a weight beat. The
pipeline therefore moves one beat per cycle while ``m_axis_tready`` is high and
fills with the first two weight beats of a group while its data packet is
being sent, so the weight header is followed by weight beats without a gap.
The ready of the weight stream is the ready of the operand stage. Every beat in
the pipeline belongs to the record being sent, because the weight read of the
next record is requested only after the last weight beat of the current one
has left the product stage, so the operand stage takes K from the slot that
the sequencer is sending. The timing of the multiply stage has not been
measured with ``make synth``.

4.5 Tests
---------

``dv/tests/test_hx_output.py`` drives ``hx_wgt`` and ``hx_readout`` through
``dv/tests/hx_output_harness.v`` on both builds, with the record, information
and update ports of ``hx_dump`` driven from Python. A memory model answers
reads in order after a random latency of 20 to 300 cycles unless a test says
otherwise. Expected headers, data words and weights come from a NumPy model of
the interface specification (sections 4.2 and 8.7), which keeps the counts by
half, block pair and group, forms each square with ``einsum`` and multiplies it
by K. The bench computes K as 4 x (256 - (256 / 2^p) x B), the form of section
6.3 of the specification in spectra per frame, and checks that form against
the table of test settings in that section before the first record. The bench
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
``test_headers``                    Every header field of version 3, parallel hand and
                                    8-bit, PARTIAL, n = 3 and 10, START_T across the
                                    2^32 wrap
``test_zero_group``                 A group without frames is zeros and is not read
``test_full_rate``                  No idle output cycle inside a record with the sink
                                    always ready and a read latency of 300 to 340
``test_full_rate_scaled``           As ``test_full_rate`` with WALSH set, p = 8 and
                                    B = 255 (K = 4)
``test_weight_factors``             Eleven records, one per (p, B) of the table of 6.3
                                    (K = 1,024, 512, 896, 128, 1,020 and 4) and three with
                                    WALSH clear and STEP and BLANK set or zero, offsets
                                    near the wrap, under output, information and read
                                    backpressure. Headers carry the fields as configured
``test_weight_factor_counts``       1,024 updates, counts from a few to 1,024, times
                                    K = 1,020 and K = 4, the largest weight 1,024 x 1,020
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

The readout checker also follows the weight pipeline from the port pair alone.
It keeps the Walsh fields of each record taken, in the order taken, and a queue
of the beats accepted from ``hx_wgt``. Its assertions are listed below.

=========================  ===========================================================
Assertion                  Rule
=========================  ===========================================================
``a_weight_shape``         Every field from ``hx_wgt`` is an 11-bit count times 1,024
``a_weight_not_invented``  No weight beat leaves ``m_axis`` that was not taken in
``a_weight_in_flight``     At most four beats lie between the two ports (two stages
                           and the output slice)
``a_weight_value``         Each weight beat on ``m_axis`` is the oldest beat taken in,
                           every count times the K of the record, with its last flag
``a_weight_drained``       No beat is left in flight at ``record_done``
``a_header_record``        A header leaves only while a record is held
``a_header_version``       Every header has the magic and version 3
``a_header_walsh``         WALSH, STEP and BLANK of every header are those of the
                           record being sent
=========================  ===========================================================

Two cover points belong to the pipeline. ``c_weight_scaled`` is a weight beat
sent for a record with K below 1,024, and ``c_weight_stalled`` is four beats
in flight while ``m_axis_tready`` is low. Both output suites were run with
``dv/run_tests.py --coverage``, as ``make test`` runs them, and the hits are
listed below.

====================  =====  =====
Cover point           Large  Small
====================  =====  =====
``c_weight_scaled``   416    128
``c_weight_stalled``  744    108
====================  =====  =====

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

Both suites (``hx_output_large`` and ``hx_output_small``) were run with
``python3 dv/run_tests.py --suite 'hx_output*' -j 4`` and all 18 tests pass on
each build (36 in all), in 21 s and 4 s of simulation. ``hx_readout`` was
linted alone with ``verilator --lint-only -Wall`` on both builds and formatted
with Verible. ``make elab`` and ``make synth`` were not run, so neither the
timing of the pair select (a 36-bit lowest-set-bit pick followed by an AND-OR
of the block masks in one stage, in both units) nor that of the multiply stage
has been measured.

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
14    K taken as 1,024 whatever the enable                    ``a_weight_value``
15    STEP taken from the low bits of the blank count         ``a_header_walsh``
16    Product stage loads only when empty                     ``a_weight_value`` (a duplicated beat)
17    Operand stage loads while the product stage is held     ``a_weight_in_flight`` (a lost beat)
18    Last flag of the product stage taken from the input     ``a_weight_value``
19    K taken from the other record slot                      ``a_weight_value``
====  ======================================================  ==================================

Bugs 14 to 19 were run on the small build against the bench of this release.
Each stops the simulation at its assertion, in the first test with weights
(``test_weights_one_subarray``, or ``test_weight_factors`` for bugs 14 and 15).
