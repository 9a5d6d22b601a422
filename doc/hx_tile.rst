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
``shadow_free``        out     1                           A unit may move into the shadow bank this cycle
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

4 Unit Transfer and Drain
=========================

A unit transfer happens in the accumulate cycle of the pass that carries last.
The shadow bank is loaded with accumulator plus contribution, and the tag is
taken with it, in that same cycle. The bank has its own clock gate, enabled
only by a transfer, and the drain logic runs on ``clk``.

``shadow_free`` is high when the shadow bank is empty, or when its final cell
moves to the output register in this cycle. hx_tsched uses it combinationally,
so ``m_drain_ready`` reaches it through one AND-OR gate. A transfer while
``shadow_free`` is low is a protocol error, and hx_tsched prevents it by
freezing every engine.

The drain reads the bank through a ``DIM * DIM``:1 select into an output
register, so the wide select has a full cycle of its own. The timing of one unit
is given below for cycle T, the accumulate cycle of the last pass.

============================  =================  =======================================
Event                         Cycle              Condition
============================  =================  =======================================
Shadow bank loaded            end of T
Cell 0 on the drain port      T + 2              ``m_drain_valid`` rises
Cell n on the drain port      T + 2 + n          ``m_drain_ready`` held high
``shadow_free`` high again    T + ``DIM*DIM``    ``m_drain_ready`` high in that cycle
============================  =================  =======================================

With ``m_drain_ready`` held high, a unit drains in exactly ``DIM * DIM``
cycles. Units of ``DIM * DIM`` passes or more then follow each other with no
freeze, and the drain port stays valid without a gap. A unit followed by no
further samples still reaches the shadow bank and drains, because its passes
move through the stages on their own enables.

5 Reset
=======

Every stage clock also runs while ``rst`` is high, so the stage flags and
valid bits clear without help from hx_tsched, whatever ``stage_en`` is during
reset. Reset empties the shadow bank and the output register. Operand,
product, accumulator and shadow data are not reset. The first pass of the next
unit reloads the accumulators.

While ``rst`` is high, ``m_drain_valid`` and ``shadow_free`` are low, including
in the first cycle of reset. A unit started in the first cycle after reset is
processed normally.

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
Shadow bank and tag               12,820
Drain pointer and output          90
Total                             51,756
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
                                   unless every stage is frozen
Shadow transfer                    A transfer happens only while at most one cell of the previous
                                   unit remains after this cycle's handshake
``shadow_free``                    Equal to the condition above in every cycle outside reset
Drain handshake                    Valid held until ready, payload stable while stalled
Cell order                         Cells 0 to ``DIM*DIM``-1 in order, last on the final cell only
Sign extension                     Upper bits of both drain sums equal bit ``HX_ACC_W``-1
Reset                              ``m_drain_valid`` and ``shadow_free`` low while ``rst`` is high
Operand isolation                  The operand registers of a cell change only after an operand
                                   cycle with both of its lanes valid, in reset as well
=================================  ==============================================================

The checker also keeps two counters per cell, readable by the tests: all
toggles of the cell's multiplier input bits, and those toggles that follow a
cycle in which the cell could not load.

The tests are in ``dv/tests/test_hx_tile.py`` and run with ``DIM`` = 16 (suite
``hx_tile``) and ``DIM`` = 4 (suite ``hx_tile_fast``). A small model of
hx_tsched drives the stage enables as a delay line of sample passes, freezes
every stage when a last pass waits for the accumulate stage while
``shadow_free`` is low, and adds random freezes of its own. Outside the enabled
cycles the lane inputs carry random values. Expected sums come from NumPy
``einsum`` over the original samples. Every test has a cycle watchdog.

==============================  ===========================================================
Test                            Case
==============================  ===========================================================
test_random_operands            Random 4-bit operands with -8 in both parts, and a unit of
                                -8 - 8j only
test_flagged_lanes              Random row and column valid masks, per pass and per unit
test_back_to_back_backpressure  Units back to back with random drain backpressure. Freezes
                                on the shadow bank must occur.
test_full_rate_no_bubble        Units of ``DIM*DIM`` passes with ready held high, with no
                                freeze and a drain without a gap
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
                                reset, and a clean unit in the first cycle after reset
==============================  ===========================================================
