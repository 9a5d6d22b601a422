.. ============================================================================
.. hx_regs.rst : register block and test pattern source datasheet
.. ============================================================================

===============================================
Registers and Test Patterns (hx_csr, hx_tpg)
===============================================

1 Design
========

``hx_csr`` is the AXI4-Lite slave of the block. It holds the shadow and static
registers of interface section 5.1, including the block mask, interval,
spectral-kurtosis (SK) enable and SK thresholds of each of the four subarrays
the Walsh settings and indices and the beam settings, runs the start, stop and
commit controls, checks the refusal rules 1 to 10 and 12 of section 5.3,
counts the events of section 5.4 and raises the interrupt of section 5.5. It
also decides which weight bank the ``BEAM_WINDOW`` reaches and forwards the
window accesses to hx_beam (section 8.13). The configuration in force is kept
by hx_ingest, which resolves commits and decides rule 11 of a timed COMMIT, so
``hx_csr`` passes a copy of the shadow registers and the named subarrays to it
and reads the values in force back for ``ACTIVE_CONFIG``, the ``ACTIVE_ANT``
registers, ``ACTIVE_SUB``, ``ACTIVE_SK_ENABLE``, ``ACTIVE_SK_WINDOW``, the
``ACTIVE_WALSH`` registers and ``ACTIVE_BEAM_CTRL``. The antennas that hx_ingest flags by SK are kept in
``SK_STATUS``. The refusal rules and the copy of the values that the last
accepted START or COMMIT applied are in ``hx_csr_rules``. The weight window is
in ``hx_csr_window``: the shadow bank and its busy condition, the refusal of
window writes with its event, the queue of window accesses and the registers
that drive the ``win_*`` ports. Both submodules are placed inside ``hx_csr``,
which keeps the register channels, the address decode and the read mux.
``ID`` is a constant that holds the block identifier and version 1.4 of the
block in its fields IDENT, MAJOR and MINOR (interface section 5.1).

``hx_tpg`` sits between ``s_axis`` and hx_ingest. With ``TPG_CTRL.ENABLE``
clear it is a wire. With ENABLE set it discards the external stream, counts
each discarded packet and sends its own packets in the input format, paced at
``TPG_PERIOD`` (interface section 5.6). When the Walsh values of the last
START enable demodulation, it negates the samples of each antenna on the
negative steps of its Walsh function (interface section 6.3).

The register addresses and fields come from one table, ``sw/regmap.tsv``.
``sw/gen_regs.py`` writes the C header ``sw/hx_xeng_regs.h`` and the Verilog
include ``rtl/hx_regs.vh`` from it, and both outputs are committed with the
generator. ``python3 sw/gen_regs.py --check`` fails when either is stale.

2 Ports
=======

2.1 hx_csr
----------

The ports of ``hx_csr`` beyond ``clk``, ``rst`` and the ``s_axil`` slave of
interface section 2.5 are listed below. Every output is driven from a flop or a
two-bit state compare.

=========================  =================  ===  ===============================================
Port                       Width              Dir  Meaning
=========================  =================  ===  ===============================================
``irq``                    1                  out  Interrupt (5.5)
``run_start``              1                  out  Pulse: START accepted
``run_stop``               1                  out  Pulse: STOP accepted
``running``                1                  out  High from the cycle after an accepted START to
                                                   the cycle of an accepted STOP
``commit``                 1                  out  Pulse: COMMIT accepted
``cfg_shadow``             ``HX_CFG_W``       out  Copy of ``CONFIG`` taken at an accepted START
``ant_enable_shadow``      ``NUM_ANT``        out  or COMMIT, valid with ``run_start``/``commit``
``sub_blocks_shadow``      32                 out  Copy of every ``SUB_CONFIG``, taken with
``sub_intervals_shadow``   16                 out  ``cfg_shadow``
``commit_subs``            4                  out  Subarrays named, all four for a START or
                                                   for SUBARRAYS of 0
``commit_pending``         1                  in   From hx_ingest, shown in ``STATUS``
``commit_done``            1                  in   Pulse from hx_ingest, sets cause 5
``cfg_active``             ``HX_CFG_W``       in   From hx_ingest, read as ``ACTIVE_CONFIG``
                                                   except INTERVAL
``ant_enable_active``      ``NUM_ANT``        in   From hx_ingest, read as ``ACTIVE_ANT_LO/HI``
``sub_blocks_active``      32                 in   From hx_ingest, read as ``ACTIVE_SUB``;
``sub_intervals_active``   16                 in   subarray 0's interval is also
                                                   ``ACTIVE_CONFIG.INTERVAL``
``sk_enable_shadow``       4                  out  Copy of ``SK_ENABLE`` and every
``sk_windows_shadow``      128                out  ``SK_WINDOW`` (window s in bits 32s+31:32s),
                                                   taken with ``cfg_shadow``
``sk_enable_active``       4                  in   From hx_ingest, read as ``ACTIVE_SK_ENABLE``
``sk_windows_active``      128                in   From hx_ingest, read as ``ACTIVE_SK_WINDOW``
``walsh_shadow``           ``HX_WALSH_W``     out  Copy of ``WALSH_CTRL`` and ``WALSH_OFFSET`` as
                                                   {offset, blank, step, enable}, taken with
                                                   ``cfg_shadow``
``walsh_index_shadow``     7 x ``NUM_ANT``    out  Copy of the ``WALSH_INDEX`` registers, antenna
                                                   a in bits 7a+6:7a, taken with ``cfg_shadow``
``walsh_active``           ``HX_WALSH_W``     in   From hx_ingest, read as ``ACTIVE_WALSH_CTRL``
                                                   and ``ACTIVE_WALSH_OFFSET``
``walsh_index_active``     7 x ``NUM_ANT``    in   From hx_ingest, read as ``ACTIVE_WALSH_INDEX``
``commit_timed``           1                  out  CTRL.TIMED of the accepted COMMIT, taken with
                                                   ``cfg_shadow`` (low after a START)
``commit_time``            32                 out  ``COMMIT_TIME`` in the cycle of the COMMIT
                                                   write, taken with ``cfg_shadow``
``commit_ack``             1                  in   Pulse from hx_ingest: the commit was taken
                                                   or refused
``commit_late``            1                  in   With ``commit_ack``: refused by rule 11
``commit_tc``              32                 in   From hx_ingest, read as ``COMMIT_TC`` while
                                                   ``commit_pending`` is high
``sk_flag``                1                  in   Pulse from hx_ingest: a packet failed SK
``sk_flag_ant``            ``HX_ANT_W``       in   Antenna of that packet, sets its ``SK_STATUS``
                                                   bit
``beam_shadow``            ``HX_BEAM_W``      out  Copy of ``BEAM_CTRL`` with the bank that the
                                                   START or COMMIT applies, taken with
                                                   ``cfg_shadow``
``beam_active``            ``HX_BEAM_W``      in   From hx_ingest, read as ``ACTIVE_BEAM_CTRL``
``bank_frames``            2                  in   From hx_ingest: frames of bank k hold slots
``beam_sat_count``         7                  in   From hx_beam: components saturated in one
                                                   output beat, added to ``COUNT[30]``
``win_valid``              1                  out  Window access offered, held until ``win_done``
``win_write``              1                  out  1 write, 0 read
``win_bank``               1                  out  Shadow bank at the time of the access
``win_beam``, ``win_ant``  2, 6               out  Beam and antenna of the window word
``win_word``               1                  out  0 gains, 1 slope
``win_wdata``              32                 out  Write data, bits 31:16 zero for a slope
``win_done``               1                  in   From hx_beam: the access is done
``win_rdata``              32                 in   Read data with ``win_done``
``region0_base``,          32                 out  Static registers
``region1_base``
``close_timeout``          32                 out  Static register
``ahead_limit``            8                  out  ``WINDOW.AHEAD_LIMIT``
``quorum``                 7                  out  ``WINDOW.QUORUM``
``tpg_enable``             1                  out  ``TPG_CTRL.ENABLE``
``tpg_pattern``            1                  out  ``TPG_CTRL.PATTERN``
``tpg_width``              1                  out  ``TPG_CTRL.WIDTH``
``tpg_groups``             9                  out  ``TPG_CTRL.GROUPS``
``tpg_period``             32                 out  ``TPG_PERIOD``
``tpg_seed``               32                 out  ``TPG_SEED``
``tpg_t0``                 32                 out  ``TPG_T0``
``tpg_ant``                ``NUM_ANT``        out  ``TPG_ANT_HI``, ``TPG_ANT_LO``
``stop_done``              1                  in   From hx_dump
``sweep_busy``             1                  in   From hx_dump and hx_wgt
``record_state``           16                 in   Record states for ``RECORD_STATE`` and
                                                   ``STATUS``
``events``                 ``HX_NUM_EVENTS``  in   Event pulses, bit e is counter e; bits 30
                                                   and 31 are not used
``integration_sent_sub``   2                  in   Subarray of the ``INTEGRATION_SENT`` pulse
``engine_busy``            ``NUM_ENG``        in   Engine sample cycles
=========================  =================  ===  ===============================================

2.2 hx_tpg
----------

The ports of ``hx_tpg`` are listed below, besides ``clk`` and ``rst``.

=============================  ======  ===  ==================================================
Port                           Width   Dir  Meaning
=============================  ======  ===  ==================================================
``s_axis_tdata/tkeep/tlast``   512/64  in   External input stream
``s_axis_tvalid``              1       in
``s_axis_tready``              1       out  ``m_axis_tready`` when disabled, high when
                                            enabled, low in reset
``m_axis_tdata/tkeep/tlast``   512/64  out  Stream to hx_ingest
``m_axis_tvalid``              1       out  Low in reset
``m_axis_tready``              1       in   From hx_ingest
``tpg_*`` (eight ports)        as 2.1  in   Static settings from hx_csr (table above)
``running``                    1       in   From hx_csr
``walsh_shadow``,              as 2.1  in   Walsh copies from hx_csr, taken by the source in
``walsh_index_shadow``                      the first running cycle
``ext_discarded``              1       out  Event pulse, one cycle after the ``tlast`` beat
=============================  ======  ===  ==================================================

3 Register Block
================

3.1 Register access
-------------------

The write channel holds the address and the data in their own registers, and
the write takes effect in the cycle in which both are held, with its response
in the next cycle. Neither ready is raised again until the response has been
taken. The read channel decodes the address in the cycle it is accepted and
registers the value and response, so a read and a write of one register in one
cycle return the old value. Field masks are applied at the write, so a read
returns only defined bits. RWS registers answer SLVERR and keep their value
unless the run state is stopped.

3.2 Subarray registers
----------------------

``SUB_CONFIG[s]`` keeps all eight BLOCKS bits in both builds, so that a mask
naming a missing block can be refused. Subarray 0 resets to every block of the
build (0xFF large, 0x0F small) and the others to zero. The INTERVAL of
subarray 0 is stored once, in the INTERVAL field of ``CONFIG``, and a write to
either register changes it. ``ACTIVE_SUB[s]`` is read from
``sub_blocks_active`` and ``sub_intervals_active``, and
``ACTIVE_CONFIG.INTERVAL`` is taken from the same interval of subarray 0, so
the two always agree. ``RECORD_STATE`` shows ``record_state`` directly, and
the record fields of ``STATUS`` are its bits 3:0.

``SUB_SENT[s]`` counts the ``INTEGRATION_SENT`` pulses whose
``integration_sent_sub`` is s. The pulse and the subarray are registered
together, as every other event, and the counters are cleared by reset and by
CLEAR_COUNTERS.

3.3 Run control and commit
--------------------------

A START is accepted when stopped, with no sweep in progress, a legal shadow
(GROUPS 1 to 256, the INTERVAL of every subarray 0 to 10), masks that keep
rules 1 to 4 of interface section 5.3 with every subarray named, and Walsh
settings that keep rule 7. Both sample widths are legal. A COMMIT is taken into
account only while running and only when neither START nor STOP is set in the
same write. It is accepted when ``commit_pending`` is low, no earlier commit
waits for its ack, the shadow is legal and rules 1 to 10 and 12 hold. An
accepted START or COMMIT copies ``CONFIG``, the antenna enables, every
``SUB_CONFIG``, ``SK_ENABLE``, every ``SK_WINDOW``, ``WALSH_CTRL``,
``WALSH_OFFSET``, the ``WALSH_INDEX`` registers, ``BEAM_CTRL`` with its bank
(section 3.7) and ``COMMIT_TIME`` into the shadow outputs, and
CTRL.TIMED and the named set into ``commit_timed`` and ``commit_subs``, at the
same edge that raises ``run_start`` or ``commit``. The copy holds until the
next accepted START or COMMIT. The SK values are copied for all four
subarrays, and hx_ingest applies those of the named ones. CTRL.TIMED is bit 8
and is read only when byte lane 1 of the write is enabled.

Every ``commit`` pulse is answered by one ``commit_ack`` from hx_ingest, one to
three cycles later, unless a STOP is accepted first (interface section 8.8).
From the cycle after the COMMIT write up to and including the ack cycle,
``ack_wait_reg`` is set and every COMMIT is refused as while pending. An ack
with ``commit_late`` low accepts the commit. It clears CONFIG_ERROR and
COMMIT_REFUSED and makes the held copy the values in force of
``hx_csr_rules``. An ack with ``commit_late`` high refuses it by rule 11. It
sets COMMIT_REFUSED, cause 6 and event 26 in the ack cycle, with the same
timing as a COMMIT refused at its write, and the values in force stay. An
accepted START clears the flags at its write, as in release 1.2.

The rules are checked in ``hx_csr_rules`` against its own copy of the masks,
global fields, antenna enables, Walsh settings and Walsh indices that the last
accepted START or COMMIT applied. The masks after the commit are the shadow
masks of the named subarrays and the applied masks of the others. With every
subarray named, rules 5, 6, 8, 9 and 12 cannot fire, so one rule block serves
the START and the COMMIT, and ``hx_csr`` masks rules 5, 6, 8, 9, 10 and 12 for
a START.
The copy in force is loaded from the held shadow copy, at the ack of a commit
and in the cycle of ``run_start`` for a START. The next write cannot reach the
rules before the cycle after that, because the write channel answers each write
before it takes the next. Rule 10 reads ``TPG_CTRL.ENABLE`` directly, which is
static while running.

The check is done in the write cycle. Rule 9 is the deepest: an XOR and a
7-bit OR per antenna, an AND with the kept blocks and an OR over the antennas,
two gate levels more than rule 6. The compare of all 477 Walsh bits in rule 10
is a reduction tree of about the same depth. Neither has an adder. The unit
has not been timed by ``make synth``, which does not take it as a design of
its own.

The decisions of ``hx_csr`` for a COMMIT are listed below. The cases of
interface section 5.3 that depend on frames and tokens are decided by
hx_ingest.

==========================================  ===========================================================
COMMIT written                              Decision of ``hx_csr``
==========================================  ===========================================================
Running, not pending, legal, rules kept     ``commit`` pulse with the new copy
Running, ``commit_pending`` high            Refused: STATUS.COMMIT_REFUSED (sticky), cause 6 and
(including its last high cycle)             event 26
Running, after an accepted COMMIT up to     Refused as while pending
and including its ack cycle
Running, a rule of 5.3 broken               Refused as while pending
Running, illegal shadow                     Refused: CONFIG_ERROR set, no cause, copy unchanged
Running, illegal and pending or a rule      Both refusals are flagged
Stopped or stopping                         Ignored, no flag
With START (CTRL bits 0 and 2)              The START is decided alone
With STOP (CTRL bits 1 and 2)               The STOP is decided alone
==========================================  ===========================================================

A START that breaks rule 1, 2, 3, 4 or 7 is refused with COMMIT_REFUSED, cause
6 and event 26, and one that is also illegal sets CONFIG_ERROR as well.

``STATUS.COMMIT_PENDING`` shows ``commit_pending`` directly. Two writes to
``CTRL`` take effect at least three cycles apart. ``COMMIT_DONE`` (cause 5) is
set one cycle after each ``commit_done`` pulse.

3.4 Counters and interrupt
--------------------------

The event inputs, ``engine_busy``, ``commit_done`` and the refusals are
registered once before they reach a 32-bit increment or an interrupt bit, so no
unit output drives an adder directly. Two own refusals can meet in one cycle, a
COMMIT written in the ack cycle and a late ack. ``COUNT[26]`` adds both and
event bit 26 from the units, which the top level ties low, and cause 6 is set
by any of them. CLEAR_COUNTERS clears every counter one cycle after its write.
``irq`` is registered from ``IRQ_STATUS & IRQ_ENABLE``.

Events 23 to 25 come from hx_lta's ``mem_errors`` and are counted like every
other event. Cause 7 (``MEM_ERROR``) is the OR of the three registered event
bits, so it is set in the same cycle as the counters increment. Cause 8
(``SK_FLAGGED``) is registered event bit 27, which the top level drives from
``sk_flag``.

Events 28 (``BEAM_PACKET``) and 29 (``BEAM_DROPPED``) come from hx_beam through
the top level, and cause 9 is registered event bit 29. Event bits 30 and 31 of
the input are not used. ``COUNT[30]`` adds the registered ``beam_sat_count``
in every cycle, up to 64 at a time, and ``COUNT[31]`` counts the window writes
that ``hx_csr`` refuses, one cycle after the write. A refused window write sets
no interrupt cause.

3.5 Spectral-kurtosis registers
-------------------------------

``SK_ENABLE`` keeps its four ENABLE bits and each ``SK_WINDOW[s]`` all 32 bits
(LOWER 15:0, UPPER 31:16), with the byte strobes applied as for the other RW
registers. They reset to 0 and 0x2800_1800. No SK value is checked for
legality or by a refusal rule, so a LOWER above its UPPER or an enable of an
empty subarray is accepted. ``ACTIVE_SK_ENABLE`` and ``ACTIVE_SK_WINDOW[s]``
show ``sk_enable_active`` and ``sk_windows_active`` directly.

``sk_flag`` and ``sk_flag_ant`` are registered once, as the event inputs are,
and the registered flag sets the bit of its antenna in ``SK_STATUS``. The bit,
``COUNT[27]`` and cause 8 therefore change at the same edge when the top level
drives event 27 from the same pulse. A write of ones to ``SK_STATUS_LO`` or
``SK_STATUS_HI`` clears the bits on the byte lanes written, and a set in the
same cycle wins. In the small build ``SK_STATUS_HI`` has no storage, reads zero
and ignores writes with OKAY. Reset returns ``SK_STATUS``, the SK registers and
their copy on the shadow outputs to their reset values.

3.6 Walsh registers and the commit time
---------------------------------------

``WALSH_CTRL`` keeps ENABLE (bit 0), STEP (7:4) and BLANK (15:8), and
``WALSH_OFFSET`` its 16 OFFSET bits. Each ``WALSH_INDEX[i]`` keeps seven bits
per byte for antennas 4i to 4i+3, and bit 7 of each byte reads zero. In the
small build ``WALSH_INDEX[8]`` to ``WALSH_INDEX[15]`` have no storage, read
zero and take writes with OKAY. ``COMMIT_TIME`` is a plain 32-bit RW register.
All of them reset to zero. The ``ACTIVE_WALSH`` registers show
``walsh_active`` and ``walsh_index_active`` in the layout of their shadow
registers, and ``COMMIT_TC`` shows ``commit_tc`` while ``commit_pending`` is
high and zero otherwise. The Walsh registers are 477 flops in the large build,
and the held copy and the copy in force as many again.

3.7 Beam registers and weight banks
-----------------------------------

``BEAM_CTRL`` keeps its 20 bits (ENABLE 3:0 and the four SHIFT fields) with the
byte strobes applied, and resets to zero. ``ACTIVE_BEAM_CTRL`` shows
``beam_active`` directly, including BANK in bit 20. The bank in force
(``applied_bank`` of ``hx_csr_rules``) is part of the copy of the values that
the last accepted START or COMMIT applied. It is 0 after reset and is loaded
from the BANK of ``beam_shadow`` with the rest of that copy, in the cycle of
``run_start`` or at an accepting ack. ``beam_shadow`` carries ``BEAM_CTRL`` and
the bank in force XOR CTRL.SWAP of the START or COMMIT, so a START without
SWAP applies the bank in force again and a COMMIT without SWAP never changes
it. CTRL.SWAP is bit 9 and is read only when byte lane 1 is enabled. A COMMIT
that is cancelled by a STOP or START before its ack, or refused by rule 11,
leaves the bank in force. A swap COMMIT cancelled after its ack stays in the
copy, as interface section 7.2 requires.

The shadow bank, which the window reaches, is the other bank. It is kept in
``hx_csr_window`` with the swap state of the last accepted COMMIT. It is *busy*
while a swap COMMIT is accepted and not yet ended, that is from its write
until its ack and then while ``commit_pending`` is high, or while
``bank_frames`` has the bit of the shadow bank set. A STOP or START accepted
before the end, or a late ack, ends the swap at once. ``BEAM_STATUS`` shows
SHADOW_BANK, this busy condition as SHADOW_BUSY and ``bank_frames`` directly.
Rule 12 compares the shadow ``BEAM_CTRL`` with the copy in force and reads
CTRL.SWAP of the write, and refuses when either differs while a subarray that
is not named has blocks in force.

3.8 Weight window
-----------------

A write to ``BEAM_WINDOW`` (0x800 to 0xFFF) is decided in the cycle in which
it takes effect. An antenna at or above ``NUM_ANT`` is answered OKAY at once
and ignored. Otherwise a busy shadow bank answers SLVERR at once and counts
event 31, and a free one forwards the write. ``hx_csr`` decodes the window
address and the antenna, and ``hx_csr_window`` decides the refusal or the
forward combinationally in the same cycle. A forwarded write keeps the write
channel (neither ``awready`` nor ``wready`` rises) until ``win_done``, and its
OKAY response follows ``win_done`` by one cycle. The byte enables are not
forwarded, because the banks store whole words and an unwritten byte would
otherwise be lost. A read of an antenna at or above ``NUM_ANT`` returns zero at
once, and any other window read keeps the read channel until ``win_done`` and
returns ``win_rdata``. Each side holds at most one access, and the port serves
them one at a time, a waiting write before a waiting read. An access is offered
from the cycle after it is decided, at the earliest two cycles after the
previous ``win_done``, and its bank, beam, antenna, word and data are registers
held until ``win_done``.

3.9 Rules chosen here
---------------------

The specification leaves the following open, and the unit behaves as stated.

* A COMMIT is legal only when the INTERVAL of every subarray is 10 or less,
  named or not, as for a START.
* Rule 3 cannot fire in the large build, whose eight blocks fill the mask.
* Event bit 26 from the units, which the top level ties low, is counted and
  sets cause 6 as an own refusal does.
* ``commit_subs`` is all four after an accepted START, and hx_ingest ignores
  it there.
* The ``STATUS`` fields of records 0 and 1 are named ``RECORD0_STATE`` and
  ``RECORD1_STATE`` in the register table, so the ``REGION0_STATE`` and
  ``REGION1_STATE`` macros of release 1.0 are gone from the C header.
* ``SK_STATUS`` is set by ``sk_flag`` alone, and ``COUNT[27]`` and cause 8 by
  event bit 27 alone, so the top level must drive both from one pulse.
* CLEAR_COUNTERS leaves ``SK_STATUS`` and ``IRQ_STATUS``, which are not
  counters.
* A refusal in the cycle of an accepting ack leaves COMMIT_REFUSED set, and a
  refusal before that cycle is cleared by the ack. CONFIG_ERROR behaves alike.
* An ack in a cycle after the one in which a STOP is accepted is ignored. An
  ack in the STOP's own cycle still takes or refuses the commit.
* A COMMIT written in the ack cycle and a late ack in the same cycle count
  twice in ``COUNT[26]``.
* CTRL.TIMED with START, or without COMMIT, does nothing, and ``commit_timed``
  is low after a START.
* Bits 31:16 of a slope word are cleared by ``hx_csr`` on the way to hx_beam
  and on the way back, so they read zero whatever the bank holds.
* A write to a window word of a missing antenna is answered OKAY even while the
  shadow bank is busy, and is not counted.
* A window read is never refused and reads the bank that is the shadow bank
  when the read is accepted, also while that bank is busy.
* A register write behind a forwarded window write waits in the write channel,
  so no COMMIT, START or STOP can meet a window write in progress.
* SHADOW_BUSY is high from the cycle after an accepted swap COMMIT. In the
  write cycle itself no window write can be decided, because the write channel
  takes one write at a time.

4 Test Pattern Source
=====================

4.1 Pipeline
------------

The source decides one beat per cycle from its sequence registers and puts it
into one output register. The stages are listed below.

=====  ==============================  ==========================================================
Stage  Registers                       Work
=====  ==============================  ==========================================================
0      ``t_reg``, ``group_reg``,       Next packet and beat. A header decision builds the header
       ``ant_reg``, ``beat_reg``,      and the 16 lane seeds from ``t_reg``, ``group_reg`` and
       ``wait_reg``                    ``ant_reg``
1      ``lanes_reg``, ``turn_reg``     Lane state of the next payload beat, quarter turn and
                                       width of the packet
2      ``out_data_reg``,               Beat towards hx_ingest. A payload beat is the limited and
       ``out_valid_reg``               turned ``lanes_reg``, and ``lanes_reg`` steps at the same
                                       edge
=====  ==============================  ==========================================================

The next enabled antenna above ``ant_reg`` is searched in a register stage of
its own (``next_ant_reg``), which is correct because ``ant_reg`` holds for at
least 33 cycles. ``TPG_PERIOD - 1``, ``GROUPS - 1`` and a flag that any packet
is sent are also registered from the static settings. The longest stage paths are
the 32-bit decrement of ``wait_reg`` and the 32-bit increment of ``t_reg``,
about 1.1 ns each at the slow corner. The lane seed is four XOR levels, and the
limit and turn of a sample are a compare, an 8-bit negate and a 4:1 select.
Timing has not been measured by ``make synth`` for this unit.

4.2 Sequence and pacing
-----------------------

``running`` delayed by two flops allows frame 0, so its first header reaches the
output in the fourth cycle after the START write takes effect. Each header
decision of a frame's first packet loads ``wait_reg`` with ``TPG_PERIOD - 1``
(0 for a period of 0), and the next frame may start when it has counted down to
zero and the previous packet has ended. Within a frame the next header follows
the last payload beat in the next cycle. While the source is off (not running
or not selected), ``t_reg`` is loaded with ``TPG_T0`` and the group and antenna
with their first values, so every START begins at frame 0.

The source never looks at ``m_axis_tready`` while selected, because hx_ingest
is ready in every cycle outside reset. The bound checker fails a test if a
pattern beat meets a low ready.

4.3 Stop, select and reset
--------------------------

A header decided in the cycle of a STOP's write would reach hx_ingest in the
cycle of ``run_stop`` and be counted ``STOPPED_PKT``. The output therefore
withdraws a header in any cycle in which ``running`` is low, and the sequence
drops that packet before its first payload beat. A packet whose header went out
runs to its end. ``select_reg`` follows ENABLE only while no pattern beat is in
flight, so a write to ``TPG_CTRL`` after a quick stop cannot cut a pattern
packet. The width and the quarter turn are also taken per packet.

In reset ``m_axis_tvalid`` and ``s_axis_tready`` are low. Reset clears
``select_reg`` and hx_csr clears ENABLE, so after reset the unit passes
``s_axis`` through from the first cycle until software sets ENABLE and starts
the block.

4.4 Walsh modulation
--------------------

The source takes ``walsh_shadow`` and ``walsh_index_shadow`` in every cycle in
which the source was off in the cycle before, which makes the first running
cycle after a START the last one taken. It then keeps ENABLE, STEP, OFFSET and
the indices for the whole run, and BLANK is not used. Because hx_csr refuses a
COMMIT that changes a Walsh value while ``TPG_CTRL.ENABLE`` is set, the copy
held by hx_csr and the copy in the source are the same while the source runs.

The sign of a packet's beat is formed in two register stages ahead of the
output stage, so no path is longer than the lane path. The stages are listed
below.

=====  ===================================  =======================================================
Stage  Registers                            Work
=====  ===================================  =======================================================
A      ``next_index_reg``,                  Index of ``ant_reg`` (0 with ENABLE clear) and the phase
       ``next_base_reg``                    of time 0 of ``t_reg``, ``256 t + OFFSET`` mod 2^16,
                                            every cycle
B      ``packet_index_reg``,                Taken from stage A at a header decision, with the
       ``packet_base_reg``, ``phase_reg``   phase of the first time of the next beat
C      ``signs_reg``                        32 signs, one per time of the beat, each the parity of
                                            the index AND bits 6:0 of (phase + m) >> STEP
=====  ===================================  =======================================================

``ant_reg`` and ``t_reg`` move to the next packet at each header decision and
then hold for at least 33 cycles, and the first header of a run comes two
cycles after the copy is taken, so stage A is always valid at the header. In a
header cycle stage C reads stage A, and in a payload cycle it reads stage B.
``phase_reg`` steps by 32 (4 bits) or 16 (8 bits) per beat and returns to the
packet base at each channel. Byte k of a 4-bit beat and the pair in bytes 2k
and 2k+1 of an 8-bit beat both take sign bit k/2. A
negative sign adds a half turn to the quarter turn of the sample, so the
negation is the select of the existing 4:1 turn and adds no level to the lane
path. With an index of 0 every sign is positive, which is also how ENABLE clear
is applied.

5 Verification
==============

5.1 Testbenches
---------------

``test_hx_csr.py`` drives ``hx_csr`` alone with the cocotbext-axi AXI4-Lite
master. A monitor counts the control pulses, records the cycle in which each
write takes effect from the port handshakes, and stands in for hx_ingest at a
start (``cfg_active``, ``ant_enable_active``, the subarray values and the SK
values in force take the shadow copy in the cycle after ``run_start``). The
monitor also records every change of ``sk_enable_shadow`` or
``sk_windows_shadow`` in a cycle without ``run_start`` or ``commit``, and the SK
tests require that record to be empty. The subarray and Walsh tests
keep a reference of the refusal rules 1 to 10, written from interface section
5.3, on their own copy of the applied values, and check every COMMIT and START
against it.
The meeting of a COMMIT with the last pending cycle is placed exactly by
lowering ``commit_pending`` in or after the write's effect cycle. The monitor
also stands in for hx_ingest's side of interface section 8.8. It answers each
``commit`` pulse with ``commit_ack`` one to three cycles later, with
``commit_late`` as the test asks. The timed-commit tests drive the ack
themselves in a cycle counted from a write's effect cycle, issue two writes at
once so that the second reaches the ack cycle, and fail when the ack falls
outside one to three cycles after ``commit`` or when the intended order of
write and ack was not reached. A second coroutine stands in for hx_beam on the
window port. It keeps both banks as a dictionary, answers every access with
``win_done`` after a delay that the test may set (two cycles otherwise),
records every access, and fails the test when ``win_valid`` falls or a field
moves before ``win_done``. The beam tests compute the expected window words,
banks and counts from interface sections 5.1, 5.3, 6.4 and 7.2, never from the
design.

``test_hx_tpg.py`` drives ``hx_tpg_harness`` (``hx_csr`` and ``hx_tpg``), sets
the source up through the registers and checks every beat on ``m_axis``
against a reference written from interface sections 3.1, 3.2, 5.6 and 6.3 in
the test module. The Walsh signs of the reference are rows of a Sylvester
Hadamard matrix built with NumPy kron, not the parity rule of the design. The
common pattern is also checked against the visibility rule of 5.6 with NumPy
einsum, after the test removes the modulation. Pacing is checked cycle by cycle from the write effect
cycle of the START. ``hx_tpg_checker`` is bound to every ``hx_tpg`` instance.
It requires quiet ports in reset, ``s_axis_tready`` high while selected, every
pattern beat taken, all ``tkeep`` bits, headers only while running, no gap in a
packet, the packet length of the width, and no payload component at -8 or
-128.

The tests are listed below.

==================================  ==================================================================
Test                                Checks
==================================  ==================================================================
``reset_values``                    Every register after reset, a read in the first cycle after reset
``read_write_masks``                Field masks, byte enables, bases, unmapped addresses
``id_fields``                       ``ID`` fields by name against release 1.4, writes on every byte
                                    lane ignored with OKAY
``start_stop``                      Refused and accepted STARTs (8-bit accepted), static writes while
                                    running, START with STOP, stop on ``stop_done``, ``running``
``counters_and_interrupt``          All 32 counters (inputs 30 and 31 not counted), simultaneous
                                    events, clear, busy counters, records 0 and 1 in ``STATUS``
``irq_cause_per_event``             Each event sets only its own cause
``mem_error_counters``              Events 23 to 25 at 0x15C to 0x164, cause 7 and ``irq``, W1C,
                                    all three in one cycle, reset clears counts and cause
``commit_accepted``                 Commit pulse and copy, later shadow writes, cause 5, ``ACTIVE_*``
``commit_refused_while_pending``    Refusal, sticky bit, cause 6, cleared by COMMIT and by START
``commit_illegal_and_ignored``      CONFIG_ERROR, stopped, stopping, with START, with STOP, pending
                                    and illegal together
``commit_meets_token``              COMMIT in the last pending cycle refused, one cycle later accepted
``irq_clear_meets_commit_done``     A clear of cause 5 in the cycle it is set leaves it set
``sub_registers``                   ``SUB_CONFIG`` fields, the INTERVAL alias in both directions
                                    and under byte strobes, ``ACTIVE_SUB``,
                                    ``ACTIVE_CONFIG.INTERVAL``, ``RECORD_STATE`` and ``STATUS``
``sub_sent_counters``               ``SUB_SENT`` per subarray, ``COUNT[20]``, CLEAR_COUNTERS, reset
``commit_rules``                    Rules 1 to 6 each refusing a COMMIT (rule 3 on the small build
                                    only) with flag, ``COUNT[26]`` and cause 6, and the legal
                                    variant of each accepted
``commit_empty_named``              A COMMIT naming only an empty subarray changes an enable of a
                                    block in no subarray, and is refused inside another's block
``commit_named_values``             Shadow copy and ``commit_subs`` for a named set and for
                                    SUBARRAYS of 0, then 30 random COMMITs against the reference
``start_rules``                     START refused on rules 1, 2, 4 and (small) 3, an illegal
                                    interval with an overlap flags both, a legal START clears them
``sk_registers``                    SK reset values, ENABLE mask, all window bits, every byte strobe,
                                    shadow outputs unchanged while stopped, ``ACTIVE_SK_*`` from
                                    the inputs, writes to them ignored with OKAY
``sk_shadow_copy``                  SK copy taken at START, at a COMMIT naming one subarray and at
                                    a COMMIT naming all, held through later writes, a refusal while
                                    pending, a rule refusal, CONFIG_ERROR and STOP, START with COMMIT
``sk_values_not_checked``           LOWER above UPPER, all ones, all zeros and enables of empty
                                    subarrays accepted at START and in SK-only COMMITs of one
                                    subarray while another keeps its blocks
``sk_status_flags``                 Every antenna in turn, random back-to-back flags, random clears of
                                    one or both halves, antennas 0 and 31 (and 32 and 63, large),
                                    a clear on one byte lane, a zero write, ``sk_flag`` and event
                                    27 each alone
``sk_set_meets_clear``              A flag meeting the clear of its ``SK_STATUS`` bit, and event 27
                                    meeting the clear of cause 8, leave the bit set while the other
                                    bit of the same write is cleared
``sk_interrupt_and_counter``        ``COUNT[27]``, no other counter, cause 8 with ``irq`` disabled,
                                    enabled and enabled by byte lane, CLEAR_COUNTERS clears
                                    ``COUNT[27]`` and leaves ``SK_STATUS`` and cause 8
``sk_reset``                        Reset returns SK registers, shadow outputs, ``SK_STATUS``,
                                    ``COUNT[27]``, cause 8 and ``irq`` to their reset values
``patterns_bit_exact``              Both patterns at both widths, two groups, seven antennas with
                                    every a mod 4, t across 2^32, visibility rule
``pacing``                          Periods 0, 1, frame length -1, 0, +1, +57, 8-bit frames
``antenna_enables``                 Single antennas, random sets, upper antennas, no antenna, GROUPS 0
``external_discarded``              Pass-through, discard while stopped and running, counting
``stop_completes_packet``           STOP at 37 offsets (including the cycle before a header and a
                                    header's own cycle), restart at frame 0
``restart_during_packet``           START while the last packet of the stopped run is still sent
``reset_mid_run``                   Reset inside an 8-bit packet, quiet ports, external beat and
                                    register read in the first cycle after reset, idle until START
``registers``                       TPG reset values, masks, static refusal while running
``walsh_registers``                 ``WALSH_CTRL``, ``WALSH_OFFSET`` and ``COMMIT_TIME`` masks, every
                                    ``WALSH_INDEX`` with bit 7 dropped and words past the build
                                    zero, byte strobes, ``ACTIVE_WALSH_*`` from the inputs,
                                    ``COMMIT_TC`` only while pending, RO writes, reset
``walsh_shadow_copy``               Walsh ports at START and COMMIT only, held through writes and a
                                    refusal, ``commit_timed`` and ``commit_time`` of a timed and an
                                    untimed COMMIT, TIMED alone and with START
``walsh_rules``                     Rule 7 at six illegal and four legal settings and not with
                                    ENABLE clear, rule 8 per field, rule 9 inside and outside the
                                    unnamed subarray's blocks, rules 8 and 9 together, rule 7 on a
                                    START, then 40 random COMMITs against the reference
``walsh_rule_tpg``                  Rule 10 for every field and an index with ENABLE set and clear,
                                    a START under the pattern source not held to it, a non-Walsh
                                    COMMIT accepted, the same change accepted without the source
``timed_commit_late``               Late acks at delays 1 to 3: refusal timed as at a write, values
                                    in force kept (rule 9 then refuses), CONFIG_ERROR and
                                    COMMIT_REFUSED kept by a late ack and cleared by an accepting one
``commit_until_ack``                A second COMMIT before, in and after the ack cycle for untimed,
                                    timed late and timed pending commits, ``COUNT[26]`` counting a
                                    refusal and a late ack in one cycle twice, ``COMMIT_TC``
``commit_ack_after_stop``           An ack after an accepted STOP, late or not, changes no flag and
                                    no count
``commit_ack_held_values``          An index written between the COMMIT and its ack does not take
                                    force at the ack
``walsh_modulation``                Six cases over both patterns and widths, STEP 0, 1, 3, 5, 7 and
                                    8, BLANK up to 255, offsets wrapping phi inside a frame and at
                                    the t that is a multiple of 256, t across 2^32, indices 0 and
                                    127, the visibility rule after demodulation, and ENABLE clear
``walsh_start_values``              A Walsh COMMIT under the source refused and a non-Walsh COMMIT
                                    accepted with the modulation unchanged, then new values and a
                                    START during the old run's last packet
``beam_registers``                  ``BEAM_CTRL`` mask and byte strobes, ``ACTIVE_BEAM_CTRL`` from
                                    ``beam_active``, ``BEAM_STATUS`` reset, the START copy held
``swap_at_start``                   START with and without SWAP, bank of ``beam_shadow`` and
                                    SHADOW_BANK
``swap_at_commit``                  Untimed swap busy from the write through ack and pending, bank
                                    flipped at the ack, a timed swap refused late and one accepted,
                                    a COMMIT without SWAP keeping the bank, ``COUNT[31]``
``swap_with_beams_off``             A swap COMMIT with every beam off acked as usual, the next
                                    COMMIT accepted
``beam_rule_12``                    Rule 12 for a ``BEAM_CTRL`` change and for SWAP with a subarray
                                    not named, a window write then a COMMIT naming subarray 1 only
                                    accepted with the bank unchanged, a START not held to rule 12
``window_refused_by_frames``        Refusal by ``bank_frames`` of the shadow bank only,
                                    ``BEAM_STATUS`` frame bits, reads never refused, no cause
``window_across_stop``              A STOP cancelling a pending swap with frames of both banks: the
                                    swap kept, the older bank refused until its frames are gone,
                                    the STOP ending the swap while ``commit_pending`` is still high,
                                    the next START keeping the newer bank; a STOP before the ack
``beam_counters``                   Counters 28 and 29, ``COUNT[30]`` adding up to 64 per cycle,
                                    ``COUNT[31]``, inputs 30 and 31 ignored, cause 9, clear
``window_forwarding``               40 random writes with their fields and bank, slope bits 31:16
                                    dropped, read-back, a read and a write at once, a register
                                    write waiting behind a window write
``window_absent_antennas``          Antennas 32 to 63 of the small build OKAY, read zero and not
                                    forwarded, also with the shadow bank busy; the last antenna of
                                    the build forwarded
==================================  ==================================================================

5.2 Results
-----------

The suites were run with ``python3 dv/run_tests.py``, the runner of
``make test``, on both builds with the bound checkers enabled. The results are
listed below.

================  =====  ======
Suite             Tests  Passed
================  =====  ======
``hx_csr_large``  43     43
``hx_csr_small``  43     43
``tpg_large``     10     10
``tpg_small``     10     10
================  =====  ======

The rows are from ``python3 dv/run_tests.py -j 2 --suite hx_csr_small
--suite hx_csr_large --suite tpg_small --suite tpg_large`` on the revision
that moved the weight window into ``hx_csr_window``, and ``make lint`` passed
on that revision in both builds. ``tpg_*`` has no bound checker on
``hx_csr``, and ``hx_csr`` has no bound checker of its own. No top-level test
was run on that revision.

On the earlier revision that added the beam registers and the weight window,
the same suites passed with the same counts, ``python3 sw/gen_regs.py
--check`` passed, and Verilator ``-Wall`` and slang passed on ``hx_csr`` and
``hx_csr_rules`` alone in both builds. The window port was not run against
hx_beam itself in these suites.

The test reference of the modulated pattern and the transaction model's
pattern source (``dv/model/hx_tpg_model.py``), written separately, gave the
same samples on 24 random packets over both patterns and widths, STEP 0 to 8
and random offsets, compared once by a script outside the suites. The results
of the released block are given in the README and in Build and Test, section
8.5.

5.3 Deliberate test bugs
------------------------

Each of the deliberate test bugs below was applied to a copy of ``rtl/`` outside
the repository (for c18 to c35 and t13 to t17, an untracked copy under
``build/``) and run with ``--rtl-root`` against the named test on the small
build, c21 on the large build. They are not part of the product.

=====  ============================================================  ========================================================
Bug    Change                                                        Caught by
=====  ============================================================  ========================================================
t1     Quarter turn of a mod 4 = 1 and 3 swapped (4-bit)             ``patterns_bit_exact``
t2     8-bit real part not raised from -128                          ``patterns_bit_exact``
t3     Antenna term left out of the independent lane seed            ``patterns_bit_exact``
t4     ``wait_reg`` loaded with ``TPG_PERIOD`` instead of minus one  ``pacing``
t5     Antenna search includes the current antenna                   ``antenna_enables``
t6     Header at the STOP not withdrawn                              ``stop_completes_packet`` (checker ``a_header_running``)
t7     ``ext_discarded`` on every beat instead of ``tlast``          ``external_discarded``
t8     ``s_axis_tready`` not held low in reset                       ``reset_mid_run`` (checker ``a_reset_quiet``)
t9     Frame 0 one cycle early (one delay flop)                      ``pacing``
t10    ``t_reg`` not reloaded with ``TPG_T0`` while off              ``stop_completes_packet``
t11    Select follows ENABLE only while running                      ``external_discarded``
t12    Packet in progress dropped when the source turns off          ``restart_during_packet`` (checker ``a_no_gap``)
c1     COMMIT accepted while pending                                 ``commit_refused_while_pending``
c2     COMMIT written with START not ignored                         ``commit_illegal_and_ignored``
c3     Shadow copy also taken at every ``CONFIG`` write              ``commit_accepted``
c4     Cause 5 set by the refusal instead of ``commit_done``         ``commit_accepted``
c5     COMMIT_REFUSED not cleared by an accepted COMMIT              ``commit_refused_while_pending``
c6     Illegal COMMIT does not set CONFIG_ERROR                      ``commit_illegal_and_ignored``
c7     ``ACTIVE_CONFIG.INTERVAL`` placed one bit high                ``commit_accepted``
c8     Refusal while pending not flagged for an illegal shadow       ``commit_illegal_and_ignored``
c9     Cause 7 set by event 23 only                                  ``irq_cause_per_event``, ``mem_error_counters``
c10    ``ID`` MINOR reads 2                                          ``id_fields``
c11    Write to ``ID`` answered SLVERR                               ``id_fields``
c12    Rule 5 never raised                                           ``commit_rules``
c13    Rule 6 checks the antennas outside the unnamed subarrays      ``commit_empty_named``
c14    ``SUB_CONFIG0`` write leaves ``CONFIG.INTERVAL``              ``sub_registers``
c15    ``SUB_SENT`` always counts subarray 0                         ``sub_sent_counters``
c16    START not refused by the mask rules                           ``start_rules``
c17    SUBARRAYS of 0 names no subarray                              ``commit_named_values``
c18    ``SK_WINDOW`` write ignores the byte strobes                  ``sk_registers``
c19    SK enable copy follows every ``SK_ENABLE`` write              ``sk_shadow_copy``
c20    ``SK_STATUS`` clear wins over a set in one cycle              ``sk_set_meets_clear``
c21    ``SK_STATUS_HI`` also cleared by a write of ``SK_STATUS_LO``  ``sk_status_flags`` (large)
c22    Cause 8 set by ``sk_flag`` instead of event 27                ``sk_status_flags``
c23    ``ACTIVE_SK_WINDOW`` reads the shadow register                ``sk_registers``
c24    Shadow illegal when window 0 has LOWER above UPPER            ``sk_values_not_checked``
c25    SK window copy kept through reset                             ``sk_reset``
c26    ``SK_STATUS`` bit a set by a flag of antenna a + 1            ``sk_status_flags``
c27    Window 0 copied for every subarray                            ``sk_shadow_copy``
c28    ``IRQ_ENABLE`` bit 8 not stored                               ``sk_interrupt_and_counter``
t13    Sign of time k/2 XOR 1 taken for byte k                       ``walsh_modulation``, ``walsh_start_values``
t14    4-bit phase returns to the packet base one beat late          ``walsh_modulation``
t15    Packet STEP one higher than the START's                       ``walsh_modulation``, ``walsh_start_values``
t16    Phase base of a packet one spectrum late                      ``walsh_modulation``, ``walsh_start_values``
t17    4-bit real part not raised from -8                            ``patterns_bit_exact`` (checker ``a_component_range``)
c29    Values in force loaded at the ``commit`` pulse, not the ack   ``timed_commit_late``
c30    Ack taken without a commit waiting for it                     ``commit_ack_after_stop``
c31    Live ``WALSH_INDEX`` registers loaded at the ack              ``commit_ack_held_values``
c32    COMMIT in the ack cycle accepted                              ``commit_until_ack``
c33    A refusal and a late ack in one cycle counted once            ``commit_until_ack``
c34    Rule 7 compares BLANK with 2^(STEP+1)                         ``walsh_rules``
c35    A START held to rule 10                                       ``walsh_rule_tpg``
c36    Shadow busy read from the frames of the bank in force         ``window_refused_by_frames``, ``window_across_stop``,
                                                                     ``beam_counters``
c37    A STOP does not end a pending swap                            ``window_across_stop``
c38    Bank of ``beam_shadow`` not flipped by SWAP                   ``swap_at_start``, ``swap_at_commit``,
                                                                     ``swap_with_beams_off``, ``beam_rule_12``,
                                                                     ``window_across_stop``
c39    ``COUNT[30]`` adds one per cycle instead of the count         ``beam_counters``
=====  ============================================================  ========================================================

Every one of them made its test fail with an assertion of the test, not a
build error. Bugs c12 to c17 were run on the revision that added the subarray
registers, c18 to c28 on the revision that added the SK registers, and c29 to
c35 and t13 to t17 on the revision that added the Walsh registers and timed
commits, and c36 to c39 on the revision that added the beam registers. c37
first survived, because the stand-in lowered ``commit_pending`` at the STOP,
so ``window_across_stop`` now keeps it high across the STOP. The removal of
rule 10 kept in
``dv/findings/finding27_walsh_commit_under_tpg.patch`` made ``walsh_rule_tpg``
(``hx_csr_small``) and ``walsh_start_values`` (``tpg_small``) fail. Bug c3
first survived, because with one shadow write after the commit the wrong copy
still held the committed value.
``commit_accepted`` now writes the shadow registers twice.
