.. ===========================================================================
.. build.rst : build targets and what they check
.. ===========================================================================

==============
Build and Test
==============

1 Overview
==========

Every check is a make target run from the repository root. Each target
writes into its own folder under ``build/`` and stops with a non-zero status
on the first problem. A missing tool, file list or report is a failure, never
a pass. CI runs ``.ci/run``, which installs the Python packages (cocotb 2.1,
cocotbext-axi and NumPy) and then runs ``make ci``. The EDA tools (Verilator,
slang, Verible, Yosys, SymbiYosys and Icarus) must already be on ``PATH``.

The targets are listed below.

=============  =============================================  ================
Target         Check                                          In CI
=============  =============================================  ================
``lint``       Verilator ``-Wall`` and slang on each build,   yes
               Verible format of ``rtl/`` and checkers
``test``       cocotb suites under Verilator with assertions  yes
``elab``       Yosys structural check of each build           yes
``mutants``    mutant rows of the enabled units               yes
``model``      Murphi protocol models with rumur              no
``formal``     SymbiYosys proofs in ``dv/formal/``            no
``clean``      removes the target folders under ``build/``    no
=============  =============================================  ================

``make ci`` runs ``lint``, ``test``, ``elab`` and ``mutants`` in that order
and stops at the first failure.

2 Builds
========

The two shipped builds are described by ``rtl/hx_xeng_large.f`` and
``rtl/hx_xeng_small.f``. Each file list holds ``+incdir+rtl``, the build
define (``HX_BUILD_LARGE`` or ``HX_BUILD_SMALL``) and the RTL files relative
to the repository root. The checkers in ``dv/checkers.f`` and the macro
models in ``syn/macros/`` are never part of a shipped build. ``lint`` and
``elab`` fail while the top level ``rtl/hx_xeng.v`` is missing.

3 Lint
======

Verilator runs ``--lint-only -Wall`` with Verilog-2005 as the default
language and the waivers of ``lint/hx_xeng.vlt``. slang runs with the
options of ``lint/slang.f``, which select Verilog-2005 and turn every warning
of ``-Wextra`` into an error. Every waiver line must carry a ``//`` reason on
the same line, and ``lint`` fails otherwise. The format check runs
``verible-verilog-format --verify`` on every ``rtl/*.v`` and
``dv/checkers/*.sv`` with the default style.

4 Tests
=======

``make test`` runs ``dv/run_tests.py``. Arguments are passed with
``TEST_ARGS``, for example ``make test TEST_ARGS="--suite 'fifo*' -j 4"``.

4.1 Suites
----------

Each ``dv/tests/test_<name>.py`` module holds cocotb tests and a
``SUITE`` dictionary, or a ``SUITES`` list whose entries have a ``name``.
A suite is one process that runs a set of tests on one Verilator model.
Suites that give the same toplevel, sources, file lists, includes, defines,
parameters, checkers, ``build_args`` and ``opt`` share one model, so a new
test module that describes the same build costs no new build. The keys
are given in the following table.

==============  =====================================================
Key             Meaning
==============  =====================================================
``name``        suite name, unique (default: module name without
                ``test_``)
``toplevel``    top module of the build
``sources``     source files relative to the repository root
``filelists``   ``.f`` files with ``+incdir+``, ``+define+`` and paths
``includes``    include folders
``defines``     macro definitions
``parameters``  top-level parameter overrides
``checkers``    adds ``dv/checkers.f`` when true (default true)
``timeout_s``   wall-clock limit of the suite's run (default 600 s)
``units``       units the suite covers
``tests``       test function names or globs to run (default all)
``seed``        fixed seed (default a hash of the suite name)
``build_args``  extra Verilator arguments
``plusargs``    extra simulation plusargs
``opt``         C++ optimization flag (default ``-O1``)
==============  =====================================================

The parameters and defines of the running suite are passed to the tests in
the ``HX_PARAMETERS`` and ``HX_DEFINES`` environment variables as JSON, and
its name in ``HX_SUITE``.

4.2 Build and run
-----------------

Every distinct model is built once into ``build/test/models/<top>-<hash>/``
with ``--assert``, ``-Wno-fatal``, ``--x-assign unique --x-initial unique``
and ``-CFLAGS -O1``. Each suite then runs in its own folder
``build/test/<suite>/`` from that model. The simulation gets
``+verilator+seed+<seed>`` and ``+verilator+rand+reset+2``, so every
variable starts from a random value and no test relies on initial state.
The seed is also the cocotb random seed.

Only the signals that the tests read are public to VPI. The control file
``dv/hx_public.vlt`` makes every signal of the checker and monitor modules
public (``hx_*_checker`` and ``hx_*_monitor``), and the runner adds the
suite's toplevel and any module under ``dv/checkers`` that those patterns
miss. The cocotb default ``--public-flat-rw`` is removed, because it keeps
every signal of the design and blocks most of Verilator's optimization.

Builds and runs share one pool of workers, one per core as long as 1.5 GB of
memory is available per worker. The cores are those the process may run on
(``sched_getaffinity``, and the cgroup CPU quota where one is set), so a run
under ``taskset`` or in a small container sizes itself. A suite's run starts
as soon as its model is built, and the ready task with the longest limit
goes first. The C++ compilers of all builds take their jobs from one make
jobserver, so that all builds together run about one compiler per core. The
Verilator runtime objects, which are the same for every model, are compiled
once and kept in ``build/verilator_runtime/``. The later builds, including
those of the mutant runs, copy them in.

4.3 Results
-----------

One line is printed per test, a line per model build and a line per suite
with its wall-clock and CPU time. The run ends with the line
``N passed, N failed``, followed by the counts of time-outs and tests not
run when there were any, and ``, N skipped`` when tests were skipped. A
suite that fails to build, crashes or leaves no ``results.xml`` fails every
selected test. A test module that cannot be imported fails as
``<module>::<import>``. A run in which no test ran fails.

The limit ``timeout_s`` applies to a suite's run, not to its build, and a
model build has a limit of 2,400 s. A suite killed at its limit keeps the
result of every test that had finished, read from the cocotb log because
``results.xml`` is written only at the end. The test that was running is
reported as ``TIMEOUT`` and the tests after it as ``NOTRUN``, and both fail
the run. The closing line counts the passes that came from suites that timed
out. A suite that takes more than half of its limit is flagged
``NEAR LIMIT`` and listed in a warning at the end.

A test listed in ``dv/known_failures.txt`` as ``suite::test  reason`` is
reported as ``XFAIL`` with its reason when it fails and does not fail the
run. When it passes it is reported as ``XPASS``, so that the list can be
trimmed. Both are counted apart from the closing line.

The options of ``dv/run_tests.py`` are listed below.

=====================  ==============================================
Option                 Effect
=====================  ==============================================
``--suite NAME``       suite name or glob, repeatable
``--test NAME``        test name or glob, repeatable
``-j N``               builds and suite runs at once
``--list``             lists suites and tests without building
``--rtl-root DIR``     uses ``DIR`` in place of ``rtl/``
``--build-root DIR``   models and runs under ``DIR`` in place of
                       ``build/test``
``--make-jobs N``      C++ compile jobs of all builds together
``--json FILE``        writes the per-test results as JSON
=====================  ==============================================

5 Elaboration Check
===================

``syn/elab.tcl`` reads each whole build with ``read_slang``, runs
``hierarchy -check -top hx_xeng`` and ``proc``, and fails on:

- any latch other than the enable latch of ``hx_clock_gate``;
- any combinational loop, found by ``scc`` on the flattened design;
- any conflicting driver, undriven used net or loop reported by
  ``check -assert``.

``read_slang`` flattens the design, so the clock gate latch is recognised by
the ``hx_intended_latch`` attribute on its enable register. Each finding is
printed, and the full log is in ``build/elab/<build>.log``.

6 Mutants
=========

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate test bugs, one
changed line each, which are applied only to copies of ``rtl/``. Its columns
are given in the following table.

==========  ==========================================================
Column      Content
==========  ==========================================================
``id``      row name (``m01`` onwards)
``unit``    unit whose file holds the line
``file``    RTL file relative to the repository root
``line``    line number
``kind``    ``control`` or ``data``
``old``     the line before the fault, without indentation
``new``     the line with the fault
``test``    ``suite::test`` that must fail with the fault in place
``status``  ``active``, ``equivalent: <proof>`` or ``waived: <reason>``
==========  ==========================================================

``dv/mutants/draw.py`` draws the rows. It shuffles the candidate lines of
each unit with ``shuf``, whose random source is derived from
``dv/mutants/seed.txt``, takes three rows per unit with half of all rows on
control lines, and gives each line the first matching operator of
``dv/mutants/operators.txt``. A line is control when it holds an ``if``,
``case`` or ``?`` condition or assigns a valid, ready, enable, counter,
pointer or state signal, and data otherwise. A later draw keeps every row
and only adds rows for units below their share.

``make mutants`` runs ``dv/mutants/run.py`` for the units listed in
``dv/mutants/enabled.txt``. It first runs every named test on the unchanged
RTL and stops unless all pass. Each row is then applied to
``build/mutants/<id>/rtl`` after checking that the old text is on its line,
and its test is run against that copy. A row is killed when the test fails,
including by an assertion or by the testbench's cycle watchdog. A build
error, a simulation crash without results or a wall-clock time-out is not a
kill and fails the run. A surviving row fails the run unless its status
records an equivalence proof (eqy or mcy) or a waiver. At most two rows may
be waived, each with a reason.

7 Protocol Models and Formal
============================

``make model`` translates every ``dv/protocol/*.m`` with rumur, compiles
it with ``cc -O2 -mcx16 -lpthread``, runs it and fails unless the checker
exits with status 0 and reports ``No error found``. ``make formal`` runs
every ``dv/formal/*.sby`` with ``sby -f`` under ``build/formal/<name>/`` and
fails unless every task reports ``PASS``. sby runs from the repository root,
so the ``[files]`` section of a job names its files relative to the root. Both fail when their folder holds no
input.

8 Synthesis and Layout
======================

The blocks are synthesized, placed and routed with the OpenROAD flow scripts
on the ASAP7 PDK at one 480 MHz clock. One flow configuration
(``syn/config.mk``) and one constraint file (``syn/constraints.sdc``) serve
every block, and ``syn/report.py`` turns the flow reports into the figures
below. Both targets run outside CI and write under ``build/syn/``. They need
Yosys, OpenROAD and KLayout on ``PATH`` and the flow scripts in
``FLOW_HOME``.

8.1 Blocks
----------

A block past 40,000 cells is laid out at a reduced size. The blocks and the
way each is built are given in the following table.

===========  ===============================  =================================
``DESIGN``   Size                             Flow
===========  ===============================  =================================
``hx_tile``  ``DIM`` = ``TILE_DIM`` (4),      synthesis, layout (``make pnr``)
             16 MAC cells
``hx_lta``   whole                            synthesis (``make synth
                                              UNIT=hx_lta``), layout when
                                              under about 30,000 cells
``hx_xeng``  whole, small and large builds    synthesis and timing only
                                              (``make synth``)
===========  ===============================  =================================

``hx_tile`` takes its reduced size from the ``DIM`` parameter, so no
wrapper is needed. ``make synth`` runs the builds named in ``BUILDS`` (both
by default), and ``make pnr`` runs ``DESIGN`` (``hx_tile`` by default).
``NUM_CORES`` (default 4) sets the OpenROAD threads.

8.2 Constraints
---------------

Every block is constrained by the values in the following table. ASAP7 time
is in picoseconds.

========================  =========  ======================================
Constraint                Value      Applies to
========================  =========  ======================================
Clock period              2,083 ps   ``clk`` (480 MHz)
Clock uncertainty         50 ps      setup and hold
Clock transition          20 ps      ``clk``
Input delay, maximum      625 ps     every input except ``clk``
Input delay, minimum      40 ps      every input except ``clk``
Output delay, maximum     625 ps     every output
Output delay, minimum     -20 ps     every output (hold of the receiver)
Driving cell              BUFx2      every input except ``clk``
Output load               2 fF       every output
========================  =========  ======================================

The constraint file holds no timing exception. The synthesis figures leave
out paths that start at a reset source (``rst``, ``rst_n`` or
``hx_reset_sync``), because the reset nets are unbuffered before placement.
The layout figures time them in full.

8.3 Flow Settings
-----------------

The settings of ``syn/config.mk`` that differ from the flow defaults are
listed below.

========================  =================================  ==============================
Setting                   Value                              Reason
========================  =================================  ==============================
``SYNTH_HDL_FRONTEND``    ``slang``                          Verilog-2005 through slang
``SYNTH_ARGS``            ``-noabc``                         gates mapped once by the flow
``ADDER_MAP_FILE``        empty                              no adder cell mapping
``CORNER``, ``CORNERS``   ``WC``, ``WC BC``                  setup at slow, hold at both
``VERILOG_DEFINES``       ``HX_ASAP7``, ``HX_USE_MACROS``    ICG cell, SRAM macros
``ADDITIONAL_LEFS/LIBS``  six ``fakeram7`` macros            sizes of ``hx_ram_macro``
``MACRO_PLACE_HALO``      2 2                                platform macros
``GDS_ALLOW_EMPTY``       ``fake.*``                         macros have no layout
``HOLD_SLACK_MARGIN``     30 ps                              see below
========================  =================================  ==============================

Hold is repaired with 30 ps to spare. Without the margin, the first
``hx_tile`` layout met hold after global routing but missed it by 11.3 ps at
BC once the routed nets were extracted. The flow is started with
``TMPDIR=/tmp``, because Yosys abc can hang with a long temporary path and
``TERM`` unset.

8.4 Pass Criteria
-----------------

``syn/report.py`` prints the figures of a run and fails when a report it
reads is missing or cannot be parsed. A layout passes when every criterion
of the following table holds.

==========================  ===========================================
Figure                      Pass
==========================  ===========================================
Unrouted nets               0 (nets of two or more pins without wires)
Router DRC violations       0
Setup slack at WC and BC    not negative, extracted parasitics
Hold slack at WC and BC     not negative, extracted parasitics
==========================  ===========================================

After synthesis only the setup slack is judged, with ideal clocks and no
wires. Hold before clock tree synthesis is printed but not judged.

8.5 Results
-----------

The figures measured in this release are given in the following table. Slack is the
worst at the corner, in picoseconds, and each row names the target that
produced it. The ``hx_xeng`` and ``hx_lta`` rows were taken with
``SYNTH_MOCK_LARGE_MEMORIES=1``, which cuts every inferred array above
4,096 bits to one row, so they leave out the arrays listed in 8.6.

==========================================  ========  ==========  ========  ========  ========  ========  =====  ======
Target                                      Cells     Area (um²)  WC setup  WC hold   BC setup  BC hold   DRC    Result
==========================================  ========  ==========  ========  ========  ========  ========  =====  ======
``make pnr DESIGN=hx_tile``                 35,029    4,414.1     193.6     82.2      519.0     20.2      0      pass
``make pnr DESIGN=hx_tile``, no margin      31,478    4,155.3     251.0     37.4      545.1     -11.3     0      fail
``make synth BUILDS=small`` (mocked)        607,874   355,144.7   -4,161.6  n/j       -573.6    n/j       n/a    fail
``make synth UNIT=hx_lta`` (mocked)         71,554    10,507.3    537.3     n/j       664.9     n/j       n/a    pass
==========================================  ========  ==========  ========  ========  ========  ========  =====  ======

In the table, n/j marks hold before clock tree synthesis, which is not
judged. The second row is the same layout before ``HOLD_SLACK_MARGIN`` was
set. The layout area is standard-cell area, and the synthesis area includes
the SRAM macros (406 in the small build). Both layout runs routed every net.

8.6 Open Findings
-----------------

The following findings stand against the RTL and are not yet fixed.

* ``hx_wgt`` drives the address of each region RAM (176 ``fakeram7_256x34``
  macros per region in the small build) from one gate. After synthesis the
  worst WC path runs from ``wgt.read_clear_reg`` through 507 ps of address
  logic to ``addr_in[0]`` of every macro of ``g_region[1]``, at -4,161.6 ps
  before buffering, and all 3,168 failing endpoints at WC are ``hx_wgt``
  macro pins. A buffer tree over that many macros leaves little of the
  period, so the address and enables should be registered and copied next
  to each group of macros.
* ``hx_lta`` holds its read-data buffer (``u_datapath.u_rdb``, 192 x 512
  bits) and each pack buffer (``u_pack.u_cb``, 64 x 512 bits) in
  ``hx_lta_ram``, a two-port flop array that bypasses ``hx_ram_sp``. Both are
  above 4,096 bits, so ``make synth`` and ``make synth UNIT=hx_lta`` stop at
  the flow memory check. Even with the arrays cut, ``hx_lta`` is 71,554
  cells, above the size for a whole-unit layout.
* ``m_drain_valid`` and ``shadow_free`` of ``hx_tile`` are gated by ``rst``
  without a register. The worst setup path of the tile layout runs from
  port ``rst`` through the reset buffer tree to ``m_drain_valid``. It meets
  timing at ``DIM`` = 4, but the tree grows with the 16 times larger flop
  count at full size.

8.7 Not Run
-----------

The following checks were not run in this release and count as not passed:
``make synth`` of the large build, a layout of ``hx_lta``, and the
gate-level netlist test (one top-level test on the synthesized netlist, and
a reset from X in Icarus with every control output known).
