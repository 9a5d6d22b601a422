.. ============================================================================
.. hx_tile.rst : tile engine datasheet
.. ============================================================================

=====================
Tile Engine (hx_tile)
=====================

1 Design
========

hx_tile forms the 16 by 16 complex products of one tile and accumulates them
over one unit of work (one tile-channel). Cell (r, c) adds x(row r) times
conj(x(col c)) for every sample pass in which both its row lane and its column
lane are valid. Row lane operand a and column lane operand b are 5-bit signed,
and the cell computes

* real part: ar * br + ai * bi
* imaginary part: ai * br - ar * bi

An 8-bit sample is processed as four passes of nibble products. The pass of the
two high nibbles is scaled by 2^8, the two mixed passes by 2^4 and the pass of
the two low nibbles by 1, as given by ``s_shift``. The accumulators are
``HX_ACC_W`` (25) bits per component, which holds 256 samples at 8 bits.

At the end of a unit the sums of all cells move to a shadow bank in one cycle,
and the next unit starts in the following sample without a bubble. The shadow
bank drains one cell per cycle, row-major, on a valid/ready port to hx_lta.

The tile dimension ``DIM`` is a parameter. The shipped builds use 16, and
smaller values serve reduced-size layout and fast tests. The unit is made of
``hx_tile`` (lane stage, stage control and clock gates), ``DIM`` x ``DIM``
instances of ``hx_tile_cell`` and one ``hx_tile_drain``.

2 Ports
=======

The ports are listed below. Widths name the include file constants.

=====================  ======  ==========================  ==================================================
Port                   Dir     Width                       Meaning
=====================  ======  ==========================  ==================================================
``clk``                in      1                           Block clock, ungated
``rst``                in      1                           Synchronous reset, active high
``stage_en``           in      ``HX_NUM_STAGES``           Clock enable per pipeline stage, from hx_tsched
``s_row_re``           in      ``DIM * HX_OPERAND_W``      Row lane real parts, lane l in bits 5l+4:5l
``s_row_im``           in      ``DIM * HX_OPERAND_W``      Row lane imaginary parts
``s_col_re``           in      ``DIM * HX_OPERAND_W``      Column lane real parts
``s_col_im``           in      ``DIM * HX_OPERAND_W``      Column lane imaginary parts
``s_row_valid``        in      ``DIM``                     Row lane carries a valid sample
``s_col_valid``        in      ``DIM``                     Column lane carries a valid sample
``s_first``            in      1                           First pass of the first sample of a unit
``s_last``             in      1                           Last pass of the last sample of a unit
``s_shift``            in      ``HX_SHIFT_W``              Scale of the pass (``HX_SHIFT_0/4/8``)
``s_tag``              in      ``HX_UTAG_W``               Unit tag, taken with the pass that carries
                                                           ``s_last``
``drain_tail``         out     1                           Registered: at most ``HX_DRAIN_TAIL`` (24) cells
                                                           of the drain are not yet accepted
``m_drain_valid``      out     1                           Drain cell valid
``m_drain_ready``      in      1                           Drain cell accepted
``m_drain_re``         out     ``HX_LTA_W``                Real sum, sign-extended from ``HX_ACC_W``
``m_drain_im``         out     ``HX_LTA_W``                Imaginary sum, sign-extended from ``HX_ACC_W``
``m_drain_cell``       out     2 * log2(``DIM``)           Cell index, row * ``DIM`` + col
``m_drain_tag``        out     ``HX_UTAG_W``               Unit tag
``m_drain_last``       out     1                           Final cell of the unit
=====================  ======  ==========================  ==================================================

The lane inputs, ``s_first``, ``s_last``, ``s_shift`` and ``s_tag`` are taken
only in a cycle with ``stage_en[HX_STAGE_LANE]`` high, and are ignored
otherwise.

3 Pipeline
==========

Each stage runs on its own clock, gated by an ``hx_clock_gate`` whose enable is
``stage_en`` of that stage. A sample pass therefore moves one stage per enabled
clock, and every stage is clocked exactly once per pass. The unit makes no
assumption about the delay between the enables of two stages. The stages are
listed below.

==============  ========================  ===================================================
Stage           Registers                 Logic before the registers
==============  ========================  ===================================================
LANE            2 x ``DIM`` lanes, lane   None (input ports). This is the first register of
                valids, first, last,      the operand broadcast.
                shift, tag
OPERAND         Per cell: 4 operands,     Load enable: ``stage_en[HX_STAGE_OPERAND]`` and
                both-valid bit            both lane valids
MULTIPLY        Per cell: 4 products      Four 5 x 5 signed multiplies
                (10 bits), valid
COMBINE         Per cell: 2 terms         rr + ii and ir - ri (11 bits), shift by 0, 4 or 8,
                (19 bits)                 zero when the both-valid bit is low
ACCUMULATE      Per cell: 2               Reload on first, otherwise a 25-bit add. The same
                accumulators (25 bits)    sum is loaded into the shadow bank on last.
==============  ========================  ===================================================

The operand registers of a cell hold unless both of its lanes are valid in an
operand cycle. Holding only the flagged lane would not be enough, because the
other lane keeps changing. The multiplier inputs of a cell therefore never
toggle in a cycle in which either of its lanes is flagged or the stage is idle.
The both-valid bit travels with the pass, and a pass whose bit is low adds zero,
so an invalid first pass loads zero.

The first and last flags and the shift code are carried once for the whole
array in each stage, and the tag is carried with them. The accumulate stage
uses the first and last flags of the pass held in the combine registers.

3.1 Operand and sum widths
--------------------------

With Walsh demodulation a part can be negated before it reaches the engine,
so the operand ranges are symmetric. A 4-bit part and an 8-bit high part lie
in -8 to 8, because a negated -8 becomes +8. An 8-bit low part lies in 0 to 15,
or in -15 to 0 when negated. A high-by-low pass can meet a negated part on one
side and an unnegated part on the other, so its low operand is taken as -15 to
15. The ranges of every pass are listed below, with the combine value as
rr + ii or ir - ri before the shift.

==============  =================  ===========  =============  ================
Pass            Operands           Product      Combine        After shift
==============  =================  ===========  =============  ================
4 bits          -8..8 by -8..8     -64..64      -128..128      -128..128
High by high    -8..8 by -8..8     -64..64      -128..128      -32,768..32,768
High by low     -8..8 by -15..15   -120..120    -240..240      -3,840..3,840
Low by low      -15..15 by         -225..225    -450..450      -450..450
                -15..15
==============  =================  ===========  =============  ================

The widths of ``hx_tile_cell`` hold these ranges. The table below compares
them.

===============  ==========  ====================  ==========================
Value            Width       Holds                 Largest magnitude needed
===============  ==========  ====================  ==========================
Operand          5           -16..15               8 (4 bits, high), 15 (low)
Product          10          -512..511             225
Combine          11          -1,024..1,023         450, so 10 bits suffice
Shifted term     19          -262,144..262,143     32,768
Accumulator      25          -16,777,216..         8,388,608 (2^23)
                             16,777,215
===============  ==========  ====================  ==========================

The four passes of an 8-bit sample add up to the exact product of the signed
8-bit components, whose real and imaginary parts are at most 2 x 128 x 128 =
2^15 in magnitude, also for +128 after a negation. A unit of 256 samples
therefore stays within 2^23. Within a sample the running sum can exceed the
sample's product by the pass terms still to come, which add at most 32,768 +
2 x 3,840 + 450 = 40,898 in magnitude, so no partial sum of a unit reaches
255 x 2^15 + 40,898, well inside the 25-bit accumulator. Nothing in hx_tile
changes for demodulation.

4 Unit Transfer and Drain
=========================

A unit transfer happens in the accumulate cycle of the pass that carries last.
The shadow bank is loaded with accumulator plus contribution, and the tag is
taken with it, in that same cycle. The bank has its own clock gate, enabled
only by a transfer, and the drain logic runs on ``clk``.

A transfer is legal when the shadow bank is empty, or when its final cell moves
to the output register in the same cycle. hx_tile never stalls its stages, so
hx_tsched must keep this rule by holding the head before a unit's last pass
until ``drain_tail`` is high and hx_lta has reserved room (hx_compute datasheet,
section 5). ``drain_tail`` is a flop loaded from the next state of the drain
pointer and output register, so in every cycle it shows whether at most
``HX_DRAIN_TAIL`` cells were not yet accepted at the start of that cycle.

The shadow bank is built from ``DIM`` register groups, one per row, of
2 x ``DIM`` x ``HX_ACC_W`` bits (800 bits at ``DIM`` = 16), all behind the
transfer clock gate. It is not put behind ``hx_ram_sp``, because every
accumulator is copied into it in the one transfer cycle, which a RAM cannot
do.

The drain reads the bank through a ``DIM * DIM``:1 select into an output
register, so the wide select has a full cycle of its own. The timing of one unit
is given below for cycle T, the accumulate cycle of the last pass.

============================  =================  =======================================
Event                         Cycle              Condition
============================  =================  =======================================
Shadow bank loaded            end of T
Cell 0 on the drain port      T + 2              ``m_drain_valid`` rises
Cell n on the drain port      T + 2 + n          ``m_drain_ready`` held high
Final cell leaves the bank    T + ``DIM*DIM``    A transfer is legal again in this cycle
============================  =================  =======================================

With ``m_drain_ready`` held high, a unit drains in exactly ``DIM * DIM``
cycles. A unit followed by no further samples still reaches the shadow bank and drains, because its passes
move through the stages on their own enables.

5 Reset
=======

Every stage clock also runs while ``rst`` is high, so the stage flags and
valid bits clear without help from hx_tsched, whatever ``stage_en`` is during
reset. Reset empties the shadow bank and the output register. Operand,
product, accumulator and shadow data are not reset. The first pass of the next
unit reloads the accumulators.

The engine registers ``rst`` before use, in one flop for the stage control
and the drain and one flop per row of cells, so it enters and leaves reset
one edge after ``rst``. ``m_drain_valid`` comes straight from its flop, which
the local reset clears, so it is low from the third cycle of ``rst`` on. In
the first two cycles it can still show its old value, while hx_lta is in
reset as well. ``drain_tail`` is high in reset, because the bank is empty
after it. A unit started in the second cycle after ``rst`` falls is processed
normally.

6 Size
======

The register counts below follow from the RTL at ``DIM`` = 16. They are not
synthesis results, and no make target has measured the stage timing yet.

================================  =========
Group                             Registers
================================  =========
Cell array (256 x 150)            38,400
Lane stage                        376
Stage flags, shift and tag        70
Shadow bank (16 row groups), tag  12,820
Drain pointer, output, tail flag  91
Total                             51,757
================================  =========

The array also contains 1,024 multipliers of 5 x 5 bits and 512 adders each of
11 and 25 bits. The drain select is 50 bits wide over 256 cells.

7 Verification
==============

The checker ``hx_tile_checker`` is bound into every ``hx_tile``. It follows the
lane valids and the last flag from the ports, independent of the engine
registers, and checks the properties listed below.

=================================  ==============================================================
Property                           Rule
=================================  ==============================================================
Stage order                        Between stages s-1 and s at most one pass waits, a stage is
                                   enabled only with a pass waiting, and a waiting pass moves
                                   in the next cycle, so every stage is clocked once per pass
Shadow transfer                    A transfer happens only while at most one cell of the previous
                                   unit remains after this cycle's handshake
``drain_tail``                     High exactly when at most ``HX_DRAIN_TAIL`` transferred cells
                                   were not yet accepted at the start of the cycle
Drain handshake                    Valid held until ready, payload stable while stalled
Cell order                         Cells 0 to ``DIM*DIM``-1 in order, last on the final cell only
Sign extension                     Upper bits of both drain sums equal bit ``HX_ACC_W``-1
Reset                              ``m_drain_valid`` low from the second cycle of the local reset
Operand isolation                  The operand registers of a cell change only after an operand
                                   cycle with both of its lanes valid, in reset as well
=================================  ==============================================================

The checker also keeps two counters per cell, readable by the tests: all
toggles of the cell's multiplier input bits, and those toggles that follow a
cycle in which the cell could not load.

The checker does not see hx_tsched, so the rule that a transfer needs a free
bank is checked here and its cause in the compute front end. The test model
issues a unit's last pass only when no earlier last pass is still between its
head and the accumulate stage. Units of the compute path are 256 passes or
more, so this always holds there, and test units of 1 to 12 passes need it.

The tests are in ``dv/tests/test_hx_tile.py`` and run with ``DIM`` = 16 (suite
``hx_tile``) and ``DIM`` = 4 (suite ``hx_tile_fast``). A small model of hx_tsched and hx_lta
drives the stage enables. Its head decides each pass 20 cycles before the lane
stage (24 before the accumulate stage, as in the compute front end), holds a
unit's last pass until ``drain_tail`` and a random room flag are high, then
reserves, and forces ``m_drain_ready`` high from the next cycle to the end of
that drain. It also adds random bubbles at the head. Outside the enabled
cycles the lane inputs carry random values. Expected sums come from NumPy
``einsum`` over the original samples. Every test has a cycle watchdog.

==============================  ===========================================================
Test                            Case
==============================  ===========================================================
test_random_operands            Random 4-bit operands with -8 in both parts, and a unit of
                                -8 - 8j only
test_flagged_lanes              Random row and column valid masks, per pass and per unit
test_back_to_back_backpressure  Units back to back with random drain ready and room. The
                                head must wait for the drain tail and for room.
test_full_rate_no_bubble        Units of ``DIM*DIM`` passes with ready held high. The head
                                holds at most 2 cycles per unit, and the drain has no gap
                                other than those holds.
test_stall                      Gaps in the sample stream, inside and between units
test_last_unit_drains           One unit and no further work, drained completely
test_8bit_passes                8-bit samples split into signed high and unsigned low
                                nibbles against the exact 8-bit products, and a full unit
                                of -128 - 128j (2^23 per component)
test_diagonal_unit              Row and column from one vector. The tile must be Hermitian
                                with zero imaginary autocorrelations.
test_operand_toggles_flagged    Cells with a flagged lane show zero operand toggles while
                                the flagged lanes carry changing data
test_reset_mid_unit             Reset during a unit and a drain, random stage enables in
                                reset, and a clean unit in the first cycle after the local reset
test_drain_held_every_position  ``DIM*DIM`` + 1 full units. Ready of drain d drops for 30
                                cycles at its cell d, for every d, while the next unit
                                computes. All sums exact and no shadow assertion fails.
test_power_monitor              Stage enable counts and cycles of the power monitor
                                against the testbench, and zero quiet toggles
==============================  ===========================================================

The deliberate test bug below was applied to a copy of the RTL, outside the
project, to confirm that the drain tail check can fail. It is invisible at
``DIM`` = 4, where a whole unit is within ``HX_DRAIN_TAIL`` cells, and was
caught at ``DIM`` = 16.

================================================  ==========================================  ============================
Deliberate test bug                               Test                                        Caught by
================================================  ==========================================  ============================
``drain_tail`` high with up to 32 cells left      ``hx_tile::test_random_operands``           ``assert_drain_tail_exact``
================================================  ==========================================  ============================

Both suites were run with ``dv/run_tests.py`` on the final RTL, and all 12
tests of each pass (``hx_tile`` and ``hx_tile_fast``).

8 Power Monitor
===============

``hx_tile_power_monitor`` is bound into every ``hx_tile`` as ``power_monitor``
(at the top level ``g_engine[e].engine.power_monitor``). Its counters are 32
bits wide, cleared while ``rst`` is high and counting from the first cycle
after reset. The tests read them once, at the end. They are listed below.

=================  ==============================================================
Counter            Cycles or events counted
=================  ==============================================================
``cycles``         Every cycle
``lane_on``        ``stage_en[HX_STAGE_LANE]`` high
``operand_on``     ``stage_en[HX_STAGE_OPERAND]`` high
``multiply_on``    ``stage_en[HX_STAGE_MULTIPLY]`` high
``combine_on``     ``stage_en[HX_STAGE_COMBINE]`` high
``accumulate_on``  ``stage_en[HX_STAGE_ACCUMULATE]`` high
``quiet_toggles``  Bit changes of the four multiplier operand registers of every
                   cell, made by a clock edge at which that cell did not load
                   a product (engine idle, or either lane of the cell flagged)
=================  ==============================================================

Target 3 takes the enable fraction from ``lane_on`` over ``cycles`` and
requires ``quiet_toggles`` to stay zero.
