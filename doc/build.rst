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

===============  =============================================  ================
Target           Check                                          In CI
===============  =============================================  ================
``lint``         Verilator ``-Wall`` and slang on each build,   yes
                 Verible format of ``rtl/`` and checkers,
                 register headers
``test``         cocotb suites under Verilator with assertions  yes
                 and coverage
``coverage``     line, branch and cover point coverage of the   yes
                 data that the last ``test`` wrote
``elab``         Yosys structural check of each build           yes
``mutants``      mutant rows of the enabled units               yes
``model``        Murphi protocol models with rumur              no
``formal``       SymbiYosys proofs in ``dv/formal/``            yes
``synth``        OpenROAD flow synthesis and timing             no
                 (section 8)
``pnr``          OpenROAD flow layout of one block              no
                 (section 8)
``gate-test``    top-level test on the synthesized netlist      no
                 (section 9)
``gate-reset``   reset from X of the synthesized netlist        no
                 (section 9)
``clean``        removes the target folders under ``build/``    no
===============  =============================================  ================

``make ci`` runs ``lint``, ``test``, ``coverage``, ``mutants``, ``elab`` and
``formal``. ``elab`` and ``formal`` run side by side at nice 19 beside
``test``, so that they use the cores that the test stage leaves idle. When
the test stage ends they go back to normal priority, and what is left of
them runs beside ``coverage`` and ``mutants``, whose first rows then take a
core that a lone proof task would leave idle. Their output is printed after
the mutants. Every stage runs and prints its result and time, and ``make
ci`` fails at the end when any stage failed.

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

Before the RTL checks, ``python3 sw/gen_regs.py --check`` fails when
``sw/hx_xeng_regs.h`` or ``rtl/hx_regs.vh`` differs from what
``sw/regmap.tsv`` gives. A small C file that includes the header and reads
the ``ID`` fields from its macros is then compiled with
``cc -std=c99 -pedantic -Wall -Wextra -Werror``.

4 Tests
=======

``make test`` runs ``dv/run_tests.py --coverage --json
build/test/results.json``. Arguments are passed with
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
``opt``         per-cycle C++ flag (default from section 4.2)
``cost_s``      measured CPU seconds of the suite, which order the
                work (section 4.2, default 5% of ``timeout_s``)
==============  =====================================================

The parameters and defines of the running suite are passed to the tests in
the ``HX_PARAMETERS`` and ``HX_DEFINES`` environment variables as JSON, and
its name in ``HX_SUITE``.

4.2 Build and run
-----------------

Every distinct model is built once into ``build/test/models/<top>-<hash>/``
with ``--assert``, ``-Wno-fatal`` and ``--x-assign unique --x-initial
unique``. Each suite then runs in its own folder ``build/test/<suite>/`` from
that model. The simulation gets ``+verilator+seed+<seed>`` and
``+verilator+rand+reset+2``, so every variable starts from a random value
and no test relies on initial state. The seed is also the cocotb random
seed.

Only the signals that the tests read are public to VPI. The control file
``dv/hx_public.vlt`` makes every signal of the checker and monitor modules
public (``hx_*_checker`` and ``hx_*_monitor``), and the runner adds the
suite's toplevel and any module under ``dv/checkers`` that those patterns
miss. The cocotb default ``--public-flat-rw`` is removed, because it keeps
every signal of the design and blocks most of Verilator's optimization.
For ``hx_xeng`` the runner makes only the ports of the toplevel public,
which it reads from the module header, because the top-level tests reach
the design through its ports and the checkers and monitors alone. Its own
signals then stay open to Verilator's optimization, which takes about a
tenth or more off the CPU time of a top-level suite (Verification, section
8.9). A harness or unit toplevel keeps every signal public, because its
tests read internal signals.

Verilator writes a large model as per-cycle files (``OPT_FAST``) and
files that run once at start-up (``OPT_SLOW``), and a small one as a single
file that is compiled with the per-cycle flag. The start-up files are always
compiled at ``-O0``. The per-cycle flag of a model is chosen from the sum of
the limits of every suite that shares it, because a limit is the only
measure of run time known before the run. The classes are given in the
following table.

=====================  ========  ============================================
Sum of suite limits    Flag      Models of this release
=====================  ========  ============================================
3,600 s and more       ``-O2``   ``hx_xeng`` (both builds)
600 s to 3,599 s       ``-O1``   the harness models, ``hx_lta``,
                                 ``hx_dump``, ``hx_ftbuf`` and ``hx_tile``
                                 at ``DIM`` 16
below 600 s            ``-O0``   ``hx_fifo``, ``hx_reg_slice``,
                                 ``hx_ram_sp``, ``hx_reset_sync``,
                                 ``hx_clock_gate``, ``hx_csr`` and
                                 ``hx_tile`` at ``DIM`` 4
=====================  ========  ============================================

The large ``hx_compute_harness`` model, whose 3,600 s limit would give it
``-O2``, is the exception. Its suite sets ``opt`` to ``-O1``, because its ``-O2`` compile took 443 s more CPU time
than ``-O1`` and saved only 52 s in its run (Verification, section 8.5).

The classes follow single-test runs with ``dv/run_tests.py`` on the loaded
shared machine. ``test_random_g1_n0`` of the large build took 164 s of CPU
time at ``-O0``, 68 s at ``-O1`` and 42 s at ``-O2`` with the start-up files
at ``-O0``, and its ``-O2`` compile took 603 s of CPU time against 424 s at
``-O1``. The small builds of ``hx_output_harness`` and
``hx_compute_harness`` ran one test with 1.6 and 1.9 times the CPU time of
``-O1`` at ``-O0``, so only the models whose suites run for seconds are
built without optimization.

A suite can set the flag with ``opt``, and ``--opt`` sets it for every model
of a run. The Verilator runtime objects, which are the same for every model,
are compiled once at ``-O2`` and kept in ``build/verilator_runtime/``. The
later builds, including those of the mutant runs, copy them in. When
``ccache`` is on ``PATH`` (``.ci/run`` installs it), every compile goes
through it with its cache in ``build/ccache/``. This saves little within
``make test``, where no two models are alike, but a mutant copy compiles only
the files that its changed line alters. The first build that finds no
runtime objects for its flags compiles them alone while it holds a lock on
the cache, and builds that start meanwhile wait and copy them, because
otherwise every build that starts before the first one has finished
compiles a copy of its own.

Verilator 5.052 checks the enables of every assertion with two calls into
its runtime (``VerilatedContext::assertCtlGet``) on each evaluation, and
each call builds its bit mask in a loop. The small ``hx_xeng`` model holds
744 of these calls. Between Verilator and the C++ compile the runner
rewrites each of them into a call of the inline template in
``dv/hx_assert_ctl.h``, which reads the same state of the simulation
context with the mask as a constant. ``$assertoff``, ``$assertkill`` and
``+verilator+noassert`` therefore act as before, and every assertion is
still evaluated and stops the simulation on a failure. Only the lines that
hold a call are matched, which keeps the step under a second on the large
model (Verification, section 8.9). The header copies the
state layout of 5.052, so under any other Verilator release the runner
leaves the calls as Verilator wrote them and says so in the build log, and
the header stops a compile that includes it under another release. The build stops when a call is left in a form the rewrite
does not take, or when the sources of a model hold assertions and its C++
has no call, so that a Verilator that writes these checks differently is
noticed.

The CPU time of the ``sk_small`` suite of ``make test`` with and without
the rewrite is given in the following table. The suite's process was run
from the models of ``dv/run_tests.py --coverage``, one run after the other
on the shared 8-core machine at a load average of about 7. The testbench
column tells whether ``dv/tb`` had its per-cycle changes (new) or not (old).

=====================  ==========  ============  =========================
Small ``hx_xeng``      Testbench   CPU time (s)  Change
=====================  ==========  ============  =========================
without the rewrite    old         77.5          reference
without the rewrite    new         77.5          none
with the rewrite       old         66.3          -14%
with the rewrite       new         66.9, 64.7    -14% and -17%
=====================  ==========  ============  =========================

The rewrite saves about 14% of the suite's CPU time. The changes of the
per-cycle testbench code saved no measurable time, because cocotb's
scheduling of the two tasks resumed every cycle costs more than the port
models themselves, so they were not kept and ``dv/tb`` is the old one.

Builds and runs share one pool of workers, one per core as long as 1.5 GB of
memory is available per worker. The cores are those the process may run on
(``sched_getaffinity``, and the cgroup CPU quota where one is set), so a run
under ``taskset`` or in a small container sizes itself. A suite's run starts
as soon as its model is built. The C++ compilers of all builds take their
jobs from one make jobserver, so that all builds together run about one
compiler per core.

The work is ordered longest first, so that on two cores no long suite is
left to run alone at the end. Every ready build goes before every ready
suite, and the builds go in order of the summed cost of the suites that
wait for them, so the large ``hx_xeng`` model is built first. Ready suites
then go in order of their own cost. The cost of a suite is its ``cost_s``
key, the CPU seconds that ``make test`` measured for it, and 5% of its
limit when the key is missing, which is about the share that the suites
without a measured cost take. The keys are kept in the test modules and
change nothing but the order. They hold the CPU times of the eight-core
``.ci/run`` of the subarray RTL (commit ef1a774), taken before the cycle cuts
of Verification, section 8.4, so the suites cut there rank a little early.
The limits still decide the per-cycle C++ flag and the time-out alone.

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

With ``--json`` the runner deletes the file when it starts and writes it
when all suites have ended, so a run that stops early leaves none. Each
record holds the suite, the test, its status and message, how the suite
ended (``test`` when it ran to its end, otherwise ``timeout``, ``crash`` or
``build``), the seed, the digest of the RTL, checkers, testbench, model and
test module, the ``--rtl-root`` folder and the test's wall-clock seconds
from ``results.xml``. ``make mutants`` reads the file of ``make test``
(section 6).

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
``--opt=FLAG``         per-cycle C++ flag of every model (for example
                       ``--opt=-O0``)
``--json FILE``        writes the per-test results as JSON
                       (section 4.3)
``--coverage``         builds every model with coverage and keeps
                       each suite's coverage data (section 4.4)
=====================  ==============================================

4.4 Coverage data
-----------------

With ``--coverage`` every model is built with ``--coverage-line`` and
``--coverage-user`` and the control file ``dv/coverage.vlt``, which turns
line coverage off for the files under ``dv/`` and ``syn/``, so that only
``rtl/`` carries line and branch points while the cover properties of the
checkers stay. These models have a folder of their own, because the options
are part of the model's hash. Each suite writes
``build/test/<suite>/coverage.dat`` (``+verilator+coverage+file+``) when its
simulation ends, and ``coverage.json`` beside it with the tests that ran and a
hash of the RTL, the checkers and the suite's test sources. A run first
deletes both files of every suite it runs, so that a suite that crashes or
is killed at its limit leaves no data. The coverage models keep a runtime
object set of their own in ``build/verilator_runtime/``, with Verilator's
coverage objects added. Runs without ``--coverage``, such as those of
``make mutants``, build plain models.

``make coverage`` runs ``dv/coverage.py`` on these files. It fails unless
every suite of ``make test`` has data from a run of all its tests on the
present sources, so it must follow a full ``make test``. The figures, the
point mapping and the exclusions are described in Verification, section 11.

5 Elaboration Check
===================

``syn/elab.tcl`` reads each whole build with ``read_slang`` as synthesis reads
it: ``HX_USE_MACROS`` is defined, so that the RAM wrappers place every RAM
above 4,096 bits on macros, and the macros are black boxes. The models read
are those of the macros that ``MACROS`` in ``syn/config.mk`` names, the list
from which the flow takes its LEF and liberty files. ``make elab`` evaluates
the config for each build and passes the list to the script. A macro that a
build instantiates and ``MACROS`` lacks stops the check with its name, as it
would stop synthesis, and so does a name in ``MACROS`` without a model in
``syn/macros``. The script then runs ``hierarchy -check -top hx_xeng`` and
``proc``, and fails on:

- any latch other than the enable latch of ``hx_clock_gate``;
- any combinational loop, found by ``scc`` on the flattened design;
- any conflicting driver, undriven used net or loop reported by
  ``check -assert``;
- any input port other than ``rst_n`` with a combinational path to an
  output port (Interface, sections 2 and 7.1); flops, memories and the
  macros, which read synchronously, end a path. ``rst_n`` is excluded by
  name because it gates the port valids and readies without a register, and
  the log lists the outputs it reaches;
- any flop array above 4,096 bits.

``read_slang`` flattens the design, so the clock gate latch is recognised by
the ``hx_intended_latch`` attribute on its enable register.

After ``memory_collect`` every memory left is a flop array, since the macros
are black boxes. The script prints their number and the largest, fails if
one holds more than 4,096 bits, and writes the list to
``build/elab/<build>.mems``. An array that ``read_slang`` splits into single
registers, as it does for an array with a reset, is not a memory and is not
seen by this check. Run without ``HX_USE_MACROS``, the check finds 180 of
210 arrays above 4,096 bits in the small build (the wrappers' flop
branches), which shows that it can fail.

Each finding is printed, and the full log is in ``build/elab/<build>.log``.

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
``dv/mutants/seed.txt``, takes three rows per unit, of which two and one
are on control lines in alternate units, and gives each line the first
matching operator of ``dv/mutants/operators.txt``. A line is control when it holds an ``if``,
``case`` or ``?`` condition or assigns a valid, ready, enable, counter,
pointer or state signal, and data otherwise. A later draw keeps every row
and only adds rows for units below their share. A line is taken when a row
names it or holds its old text, so a row whose line has moved is not drawn
twice.

A draw with ``--changed-since <commit>`` takes only the lines that ``git
diff`` against that commit shows as changed or new, and the shuffle of each
unit and kind is salted with the commit as well. Its rows are listed by
commit and unit in ``dv/mutants/draws.txt``, and only those rows count
towards its share of a unit, so it adds to the rows of the plain draw and a
second run with the same arguments adds nothing. The rows of the subarray
RTL were drawn with the following command, four per unit, of which two are
on control lines.

.. code-block:: sh

   python3 dv/mutants/draw.py --changed-since cca93b7 --per-unit 4 \
       --units hx_dump hx_wgt hx_readout hx_tsched hx_csr

Commit cca93b7 is the last one before the subarray work.

After an RTL edit a row follows its line, and its line number is brought up
to date in the same change. Where the statement survives with new text, the
row's old and new text are rewritten so that the same operator is applied at
the same place, and a note in the table names the row. A row whose line is
removed leaves the table, and the next draw adds a row for its unit.

``make mutants`` runs ``dv/mutants/run.py`` for the units listed in
``dv/mutants/enabled.txt``. It first needs a pass of every named test on
the unchanged RTL, and stops unless all pass. ``make test`` writes its
results to ``build/test/results.json``, and a named test that passed there
is not run again. Its record must show a pass in a suite that ran to its
end (no time-out or crash), on ``rtl/`` and not a copy, with the suite's
seed and with the digest of the RTL, checkers, testbench, model and test
module that ``dv/mutants/run.py`` computes from the files as they are. Every
other named test, a failed one or one missing from the file included, runs
here on the unchanged RTL, one model per suite. ``--no-reuse`` runs them
all, and ``--reuse FILE`` reads another report. Note that ``make test``
runs a test after the tests before it in its suite, on a model built with
coverage, while the baseline and the mutant copy run it alone from random
initial state. The seeds of the simulator and of each test are the same in
both, but the state that a test finds before its own reset is not.
Each row is then applied to ``build/mutants/<id>/rtl`` and its test is run
against that copy. Every model of the mutant run, the unchanged ones included, is
built with ``--opt=-O0``, because each runs one short test, and assertions
stay on. The compiles go through ``ccache`` where it is installed, so a
mutant copy recompiles only the files that its changed line alters. Rows
run as many at a time as the cores and memory allow (as in ``make test``).
The rows of the suites whose named tests took longest (in ``make test`` or
in the baseline) start first, and the rows of different
suites take turns, so that the first row of a suite builds the whole model
before the next row of that suite takes the unchanged objects from ccache. On a
shared machine ``-j`` and ``--make-jobs`` set the number of rows at once and
the compile jobs of each, and ``--rows`` runs chosen rows only, with the
baseline of their own tests. The fault
replaces the line that the row names, and that line must hold the row's old
text. Every row is checked before the baseline, and the run fails without
building anything when a row's line does not hold its old text. The result
is ``line moved`` where the text is found on other lines, which are printed
so that the row can be corrected, and ``line gone`` where it is found
nowhere. A moved row is not applied where its text was found, because the
same text can stand for two statements (the old text of m26 is on lines 126
and 142 of ``hx_readout.v``).
``prove.py`` applies the same check. A row is killed when the test fails,
including by an assertion or by the testbench's cycle watchdog. A build
error, a simulation crash without results or a wall-clock time-out is not a
kill and fails the run, and so does any error of the runner on a row (a
full disk while copying ``rtl/``, say), which is printed as the row's
``not judged`` result with its text. Once a row is killed, its copy of
``rtl/`` and its model are removed and its ``run_tests.log`` and
``report.json`` kept, because a model per row took 12 GB of disk at the end
of a run of 84 rows; the other results keep their folders. A surviving row fails the run unless its status
records an equivalence proof (eqy or mcy) or a waiver. At most two rows may
be waived, each with a reason. A row marked ``active`` may carry a note after
a colon.

``dv/mutants/eqy/prove.py`` proves the rows marked equivalent. It applies
each row to ``build/mutants/eqy/<id>/rtl`` and runs every
``dv/mutants/eqy/<id>_*.eqy`` with eqy, and a row passes only when every
file ends in ``PASS``.

6.1 Results
-----------

The table holds 101 rows over thirteen units (hx_ingest, hx_ingest_sk,
hx_ftbuf, hx_opnet, hx_tile, hx_tsched, hx_lta, hx_wgt, hx_dump, hx_readout,
hx_csr, hx_tpg and hx_beam), of which 52 are on control lines. Rows m01 to
m34 come from the plain draw and the later rows from the draws on changed
lines listed in ``dv/mutants/draws.txt``. Every unit is enabled. The
statuses in the table are given below.

=========================  =====  ==========================================
Status                     Rows   Rows by id
=========================  =====  ==========================================
active (killed when run)   94     every row not listed below
equivalent (eqy)           5      m15, m18, m46, m80, m95
waived                     2      m07, m109
=========================  =====  ==========================================

Release 1.4 changed the RTL of hx_ftbuf, hx_tsched, hx_ingest and hx_csr and
added hx_beam, so the 57 rows of these five units, the new rows m91 to m110
included, were run on the RTL of 6a43c9a with the following command.

.. code-block:: sh

   python3 dv/mutants/run.py --units hx_beam hx_ftbuf hx_tsched hx_ingest hx_csr \
       -j 2 --make-jobs 1

It ran at nice 10 without a ``make test`` report, so its 30 baseline tests in
6 suites ran first, and it took 22.5 minutes of wall time and 2,418 s of
CPU time (``/usr/bin/time``) beside other builds on the shared machine.
Its outcome is given in the following table. The rows of the other eight
units were not run in this release, and their last results are those of
release 1.3 below.

=========================  =====  ==========================================
Outcome                    Rows   Rows by id
=========================  =====  ==========================================
killed                     53     every row of the five units not listed
                                  below
survived, equivalent       2      m15, m95
survived, waived           1      m109
line removed               1      m102
=========================  =====  ==========================================

Rows m91 to m110 were committed with their tests before any of them was
run, and 17 were killed at their first run. Of the three that survived, m95
was proved equivalent (section 6.2). Row m109 changes the lint sink
``unused_bits`` of hx_csr, which nothing reads, but neither of its eqy
proofs finished (section 6.2), so the row is waived with that reason.
Row m102 changed ``slot_beam_read`` of hx_ftbuf, which had no reader, so it
could not change an output either. That wire was then removed from the RTL,
and the row left the table with its line. Six rows are killed by a bound assertion,
which stops the simulation: m99 by ``a_owed_agrees``, m100 by
``a_grant_allowed`` and m101 by ``a_beam_macros`` of ``hx_ftbuf_checker``,
m103 by ``assert_read_owned_slot``, m104 by
``assert_reserve_with_tail_and_room`` and m105 by
``assert_acquire_free_slot`` of ``hx_tsched_checker``. The assertions were
read from the simulation logs of a second run of each row on a copy of
``rtl/``. Whether the tests' own checks would also fail without the checkers
was not run.

The 49-row table of an earlier release was run in two parts, each with ``dv/mutants/run.py --rows ... -j 2
--make-jobs 1`` at nice 10 on two cores of a machine shared with other
builds, and neither part left a row unaccepted. Their times were measured
with ``/usr/bin/time`` and are given in the following table. The baselines
of ``hx_compute_small``, ``hx_csr_small``, ``hx_dump_small`` and
``hx_output_small`` ran in both parts, so a single run of the whole table
would take somewhat less.

==============  ================================  =========  =========
Rows            Baseline suites                   Wall time  CPU time
==============  ================================  =========  =========
m01 to m34      9 suites, 14 tests                7.0 min    810 s
m35 to m54      4 suites, 11 tests                6.4 min    666 s
whole table                                       13.4 min   1,476 s
==============  ================================  =========  =========

Rows m35 to m54 were committed with their tests before any of them was run.
Nineteen were killed at their first run, and m46 survived. Its line is the
reduction of the unused FIFO outputs of hx_readout into ``unused_queue``,
which nothing reads, and it was proved equivalent (section 6.2). Three kills stop the simulation in a bound checker (m38 in
``a_frame_record`` of ``hx_dump_checker``, m48 in
``assert_read_owned_slot`` of ``hx_compute_checker``, m50 in
``assert_transfer_into_free_shadow`` of ``hx_tile_checker``). Rows m42 and
m44 are killed by the cycle watchdog of the ``hx_output_small`` bench at
200,000 cycles, and their rows took 92 s and 54 s of wall time, the most of
the draw. The watchdogs of their tests were later set to 50,000 and 20,000
cycles (Verification, section 8.5). Note that m47 (hx_tsched with a frame that has no member tile)
can only be reached at unit level, because the commit rules refuse a
configuration with every mask empty.

In a two-core ``.ci/run`` of an earlier commit, with the 33 rows of that
time, ``make mutants`` took 7.0 minutes of wall time. Its 41 builds took
483 s of CPU time and their tests 248 s, and ccache served 398 of the 844
compiles of the whole run. In the eight-core ``.ci/run`` it took 3.7
minutes. The 49-row table was not timed in ``.ci/run``. The 61 rows of
release 1.2 took 14.7 minutes in the two-core ``.ci/run`` of 88ff095. The
84 rows of release 1.3 (79 killed, 4 equivalent, 1 waived) took 8.9 minutes
(533 s) in the two-core ``.ci/run`` of 640e52f, with all 35 baseline passes
taken from ``make test``, and 2.8 minutes in the eight-core run of df5e288
(README, CI time).

6.2 Equivalence Proofs
----------------------

The proofs were run with ``dv/mutants/eqy/prove.py`` at nice 10, with
``-j 2`` and one proof at a time on the shared machine unless stated below. Their results and the partition
counts of m07 are given in the following table.

=====  =======  ==========  ======================  =========  =============
Row    Build    Partitions  Result                  Wall time  RTL
=====  =======  ==========  ======================  =========  =============
m15    large    5,192       PASS                    39.8 min   694cd83
m15    small    1,427       PASS                    10.8 min   694cd83
m18    large    708         PASS                    15.6 min   c948c8f
m18    small    708         PASS                    12.0 min   c948c8f
m46    large    2,019       PASS                    25.0 min   694cd83
m46    small    1,977       PASS                    21.6 min   694cd83
m95    small    390         PASS                    7.6 min    6a43c9a
m95    large    390         PASS                    5.6 min    6a43c9a
m109   small    2,989       stopped, 1,971 proved   41.5 min   6a43c9a
m109   large    3,238       stopped, 316 proved     19.0 min   6a43c9a
m07    small    20,592      not rerun               none       ff37888
m07    large    44,255      not rerun               none       ff37888
=====  =======  ==========  ======================  =========  =============

hx_lta_pack, hx_ram_1r1w and their include files are the same at c948c8f
and 694cd83, so the m18 proofs hold for 694cd83. The m46 files run
``proc -norom`` before ``prep``, because smtbmc cannot take the ROM that
``proc`` otherwise makes of the ``pairs_of`` case table. The subarray RTL more than doubles
the partitions of m15, which were 2,341 (large) and 634 (small) at ff37888.

The m95 files cut both copies of hx_beam_reader to the fan-in cone of
``phase1_reg``, made its only output, because the faulted line is the next
state of that register and the copies are otherwise the same text. The whole
module splits into 6,920 partitions in the small build, which would take
about two hours at the rate of these proofs. The cut is checked by a
``select -assert-count`` on the register, so a renamed register stops the
proof. As a check that the cut can fail, the small file was run by hand
against a copy whose line subtracts ``walsh_offset`` in place of adding it,
and eqy reported the ``phase1_reg`` partition not equivalent. That run was
stopped once the partition failed. The m95 proofs were run with ``-j 1``
beside the mutant run. The m109
files take the whole of hx_csr, because its line drives only the lint sink
``unused_bits``, which nothing reads, so no register cone is left to cut to.
The small proof ran with ``-j 2`` and the large one with ``eqy -j 1`` on the
copy that ``prove.py`` had made. Both were stopped for time with no
partition failed, so m109 is not proved and is waived instead.

The proofs of m15, m18 and m46 were not rerun on the release 1.4 RTL,
although hx_tsched, the unit of m15, changed.

The proof of m07 was not rerun, because at the rate of the m15 proof its
small build alone would take about five hours. Its partition counts were
taken on the RTL of ff37888 with ``eqy -m``, which partitions the design and
stops. The eqy runs of m07 have never finished, so the row stays waived.

7 Protocol Models and Formal
============================

``make model`` translates every ``dv/protocol/*.m`` with rumur for 2 threads
(``MODEL_THREADS``), compiles it with ``cc -O2 -mcx16 -lpthread``, runs it
with a limit of 300 s (``MODEL_TIMEOUT``) and fails unless the checker exits
with status 0 and reports ``No error found``. It prints each model's state
count and time. When rumur is missing it runs ``apt-get update`` and
``apt-get install -y rumur`` first, with the output in
``build/model-install.log``, and it still fails if rumur cannot be found
afterwards. ``make formal`` runs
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
``hx_lta``   whole, small build (one          synthesis (``make synth
             engine)                          UNIT=hx_lta``), layout
                                              (``make pnr DESIGN=hx_lta``)
``hx_beam``  ``NUM_ANT`` = 32 (small          synthesis (``make synth
             build), ``BEAMS`` = ``BEAMS``    UNIT=hx_beam``), layout
             (4)                              (``make pnr DESIGN=hx_beam``)
``hx_xeng``  whole, small and large builds    synthesis and timing only
                                              (``make synth``)
===========  ===============================  =================================

``hx_tile`` takes its reduced size from the ``DIM`` parameter, so no
wrapper is needed. A tile cell maps to 1,873 cells, and ``DIM`` = 8
synthesizes to 128,597 cells (``make synth UNIT=hx_tile TILE_DIM=8``), so
``DIM`` = 4 is the largest square tile under 40,000 cells. ``make synth``
runs the whole block in the builds named in ``BUILDS`` (both by default).
``make synth UNIT=<design>`` runs one unit, and ``make pnr`` runs ``DESIGN``
(``hx_tile`` by default). Both take the unit in the build named by ``BUILD``,
which is ``small`` unless given on the command line and does not follow
``BUILDS``, so ``hx_lta`` and ``hx_beam`` are built as the table gives them.
``BUILD=large`` gives ``hx_lta`` four engines and ``hx_beam`` 64 antennas.
``hx_tile`` does not depend on the build. ``NUM_CORES`` (default 4) sets the
OpenROAD threads.

``hx_beam`` is taken alone, with the files ``rtl/hx_beam*.v`` and the common
wrappers, at the antenna count of ``BUILD``. The make variable ``BEAMS``
(default 4) is passed to the block's ``BEAMS`` parameter, which sets the
beams that the tree builds. A full-size block that synthesizes to more than
40,000 cells is laid out at a reduced ``BEAMS`` (``make pnr DESIGN=hx_beam
BEAMS=2``), so the synthesis cell count of ``make synth UNIT=hx_beam``
decides the value. No ``hx_beam`` run has been made yet.

Each run writes its logs, reports and results under
``build/syn/*/asap7/<name>/base`` and its own log to
``build/syn/<name>.log``. The name is the ``DESIGN_NICKNAME`` of
``syn/config.mk``, and it holds every make variable that changes the
netlist, as given in the following table. The flow synthesizes again only
when a source file is newer than the netlist, not when a define or a top
parameter changes, so runs that differ in these variables must not share a
folder. ``make synth`` and ``make pnr`` take the name from the config, so a
layout uses the netlist of its own build, ``BEAMS`` and ``DIM``. Runs with
another ``BEAMS`` write a folder of their own (``hx_beam_small_beams4`` and
``hx_beam_small_beams2``), and both results are kept.

===========  ====================================  ========================
``DESIGN``   Results folder                        Default
===========  ====================================  ========================
``hx_tile``  ``hx_tile_dim<TILE_DIM>``             ``hx_tile_dim4``
``hx_lta``   ``hx_lta_<BUILD>``                    ``hx_lta_small``
``hx_beam``  ``hx_beam_<BUILD>_beams<BEAMS>``      ``hx_beam_small_beams4``
``hx_xeng``  ``hx_xeng_<build>``, one per build    ``hx_xeng_large``,
             of ``BUILDS``                         ``hx_xeng_small``
===========  ====================================  ========================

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

Every port delay is referred to the clock arrival at one register clock
pin inside the block (``-reference_pin``), the first register on the net of
``clk`` itself rather than one behind a clock gate. A neighbouring block's
launching and capturing flops sit behind a clock tree of about the same
insertion delay as this block's, so a delay taken from the ideal edge at the
clock port would make every input miss hold by the insertion delay once the
clock is propagated. With the reference pin the port delays move with the
block's own insertion delay at each corner. Before clock tree synthesis the
clock is ideal and the reference pin's arrival is 0, so the synthesis
figures take the port delays from the clock edge as before (checked in
OpenSTA on a three-flop netlist). The SDC stops with an error when it finds
no such register.

The constraint file holds no timing exception. The synthesis figures leave
out paths that start at a reset source (``rst``, ``rst_n``,
``hx_reset_sync`` or an ``hx_reset_copy`` flop), because the reset nets are
unbuffered before placement. The layout figures time them in full.

Every data input must carry a minimum and a maximum input delay, and every
output a minimum and a maximum output delay. ``syn/report.py`` checks this
for each run against the port list of the timer and the SDC that the flow
wrote for the stage (``1_synth.sdc`` or ``6_final.sdc``), and a port without
both delays fails the run.

8.3 Flow Settings
-----------------

The settings of ``syn/config.mk`` that differ from the flow defaults are
listed below.

========================  =====================================  ==============================
Setting                   Value                                  Reason
========================  =====================================  ==============================
``SYNTH_HDL_FRONTEND``    ``slang`` for ``hx_lta`` and           Verilog-2005 through slang
                          ``hx_beam``
``SYNTH_HDL_FRONTEND``    empty for ``hx_tile`` and ``hx_xeng``  cell module mapped once
``SYNTH_HIERARCHICAL``    1 for ``hx_tile`` and ``hx_xeng``      cell module mapped once
``SYNTH_ARGS``            ``-noabc``                             gates mapped once by the flow
``ADDER_MAP_FILE``        empty                                  no adder cell mapping
``CORNER``, ``CORNERS``   ``WC``, ``WC BC``                      setup at slow, hold at both
``VERILOG_DEFINES``       ``HX_ASAP7``, ``HX_USE_MACROS``        ICG cell, SRAM macros
``VERILOG_TOP_PARAMS``    ``NUM_ANT`` of ``BUILD`` (32 small)    antennas of the build, beams
                          and ``BEAMS $(BEAMS)`` for             of a reduced layout
                          ``hx_beam``
``DESIGN_NICKNAME``       design with ``DIM``, build or          one results folder per
                          ``BEAMS`` (section 8.1)                netlist
``ADDITIONAL_LEFS/LIBS``  ``fakeram7`` and ``fakeregfile``       sizes of ``hx_ram_macro``
``MACRO_PLACE_HALO``      2 2                                    platform macros
``GDS_ALLOW_EMPTY``       ``fake.*``                             macros have no layout
``HOLD_SLACK_MARGIN``     30 ps                                  see below
``CTS_ARGS``              for ``hx_lta``, the flow's two flags   macro clock nearer the flops'
                          with ``-distance_between_buffers 5``   (section 8.6)
                          and ``-sink_buffer_max_cap_derate
                          0.1``
``DONT_USE_CELLS``        for ``hx_lta``, the platform's list    hold buffers for the
                          without ``HB*xp67``                    register-file write pins
                                                                 (section 8.6)
========================  =====================================  ==============================

``hx_tile`` and ``hx_xeng`` are read with the Yosys Verilog frontend and
synthesized hierarchically, with ``hx_tile_cell`` kept as a module by its
``keep_hierarchy`` attribute. slang elaborates with ``--keep-hierarchy`` and
gives every instance a module of its own, so abc would map each of the 256
cells of a tile (1,024 in the large build) separately. A flat synthesis of
the tile at ``DIM`` = 16 through slang did not finish abc within 50 minutes.
The Yosys frontend maps the cell module once, and the other modules above
the platform keep size are kept as well. ``hx_lta`` is still read by slang.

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
Port delays                 minimum and maximum on every port but ``clk``
==========================  ===========================================

After synthesis only the setup slack and the port delays are judged, with
ideal clocks and no wires. Hold before clock tree synthesis is printed but
not judged.

8.5 Results
-----------

The figures measured are given in the following table. The synthesis rows
are of the release RTL as it stands at commit db6a595, both builds at full
size (``make synth`` on copies of main whose RTL and ``hx_xeng`` flow
settings are those of db6a595). The layouts are of the release 1.1 RTL,
which hx_tile and hx_lta have kept since. Slack is the worst at the corner,
in picoseconds, and each row names the target that produced it. No array was
cut with ``SYNTH_MOCK_LARGE_MEMORIES``.

=========================================  =========  ============  ========  ========  ========  ========  =====  ======
Target                                     Cells      Area (um²)    WC setup  WC hold   BC setup  BC hold   DRC    Result
=========================================  =========  ============  ========  ========  ========  ========  =====  ======
``make pnr DESIGN=hx_tile``                37,036     4,702.4       881.7     69.7      1,127.2   19.8      0      pass
``make pnr DESIGN=hx_lta``                 61,775     7,709.9       25.9      64.7      444.1     20.2      0      pass
``make synth BUILDS=small``                1,539,912  539,511.4     311.1     n/j       989.6     n/j       n/a    pass
``make synth BUILDS=large``                3,220,240  1,328,684.4   339.0     n/j       970.7     n/j       n/a    pass
=========================================  =========  ============  ========  ========  ========  ========  =====  ======

In the table, n/j marks hold before clock tree synthesis, which is not
judged (the worst is -7.9 ps at WC and -46.2 ps at BC in both builds). Every
row is of the constraints of section 8.2, with the port delays referred to a
register clock pin, and every port had both delays (1,176 data inputs and
1,889 outputs in each build). The large build's synthesis took 59 minutes
with 6 threads beside unit test runs, and the small build's 47 minutes with
6 threads beside a ``.ci/run``, most of each in ABC's mapping of the
flattened top level, which holds hx_beam. Every ``hx_xeng`` build holds its
tiles at ``DIM`` = 16.

The ten worst setup path groups of each build at WC are given in the two
tables below, the small build first. A group holds the paths between one
start register (or port) and one end register, with bit and array indices
merged. The groups are formed by ``syn/report.py`` from the 20,000 worst
endpoints. The accumulator enables of ``hx_beam_mac`` (``sum_present_reg``
and ``sum_first_reg``, each driving every accumulator flop) lead the small
build and follow the SK pipeline of ``hx_ingest_sk`` in the large build. The
worst group of each build is above +300 ps, so no path needed a fix in the
RTL.

=====  ========================================  ============================================  ==========  =====
Rank   Start                                     End                                           Slack (ps)  Paths
=====  ========================================  ============================================  ==========  =====
1      ``beam.u_mac.sum_present_reg``            ``beam.u_mac`` imaginary accumulators         311.1       4,015
2      ``beam.u_mac.sum_present_reg``            ``beam.u_mac`` real accumulators              311.1       4,003
3      ``beam.u_mac.sum_first_reg``              ``beam.u_mac`` imaginary accumulators         319.3       1,873
4      ``beam.u_mac.sum_first_reg``              ``beam.u_mac`` real accumulators              326.6       1,885
5      ``ingest.u_sk.beat_s2_reg``               ``ingest.u_sk.s2_reg``                        331.0       31
6      ``ingest.u_sk.power_reg``                 ``ingest.u_sk.entry2_reg``                    350.1       332
7      ``ingest.u_sk.hold_upper_reg``            ``ingest.u_sk.upper_part_reg``                390.6       38
8      ``ingest.in_data_reg``                    ``ingest.u_window.lookup_anchor_diff_reg``    399.6       10
9      ``beam.u_mac.sum_present_reg``            ``beam.u_mac.sum_present_reg``                412.9       1
10     ``ingest.u_sk.square_reg``                ``ingest.u_sk.lower_part_reg``                417.3       23
=====  ========================================  ============================================  ==========  =====

=====  ========================================  ============================================  ==========  =====
Rank   Start                                     End                                           Slack (ps)  Paths
=====  ========================================  ============================================  ==========  =====
1      ``ingest.u_sk.power_reg``                 ``ingest.u_sk.entry2_reg``                    339.0       342
2      ``ingest.u_sk.beat_s2_reg``               ``ingest.u_sk.s2_reg``                        351.6       33
3      ``beam.u_mac.sum_present_reg``            ``beam.u_mac`` imaginary accumulators         352.2       3,110
4      ``beam.u_mac.sum_present_reg``            ``beam.u_mac`` real accumulators              360.6       3,163
5      ``beam.u_mac.sum_first_reg``              ``beam.u_mac`` imaginary accumulators         378.4       2,778
6      ``beam.u_mac.sum_first_reg``              ``beam.u_mac`` real accumulators              378.4       2,725
7      ``tpg.wait_reg``                          ``tpg.t_reg``                                 398.8       30
8      ``lta.u_datapath.l1_old_reg``             ``lta.u_datapath.u_wfifo`` flops              400.7       1,652
9      ``ingest.write_data_reg``                 ``ingest.u_sk.power_reg``                     407.5       283
10     ``lta.u_datapath.l1_contribution_reg``    ``lta.u_datapath.sat_event_reg``              435.4       1
=====  ========================================  ============================================  ==========  =====

OpenSTA ``check_setup -verbose -unconstrained_endpoints -no_clock
-multiple_clock -loops -generated_clocks`` was run by hand on both netlists,
in the flow's ``run`` step (``RUN_SCRIPT``) with the design and constraints
of ``make synth`` and the false path from the reset sources that its report
script sets. It found no unclocked register, no loop, no multiple clock and
no generated clock fault in either build. Every unconstrained endpoint lies
on the reset tree that the false path takes out of timing: the D pins of the
engine reset copies (17 per engine), the D pins of the unit copies of
``hx_reset_copy`` (12 small, 15 large, hx_beam among them), the second flop
of ``hx_reset_sync``, and the outputs ``s_axis_tready``, ``m_axi_rready``
and ``m_axi_bready``, which are high outside reset and so depend on the
reset alone. That makes 33 endpoints in the small build and 87 in the large
build. The reset is asserted asynchronously and released through the
synchronizer (Interface, section 7.1), and before placement only data pins
are timed.

The ``hx_tile`` layout is at ``DIM`` = 4, with the per-row reset copies of
``hx_reset_copy``, and its unit tag is 22 bits wide. It routed every net
with no DRC violation, at 49.2% utilization, and checked 121 data inputs and
93 outputs for both port delays. The run took 1 hour 52 minutes with 6
threads on a machine shared with other builds, of which detailed routing
took 63 minutes and peaked at 10.9 GB.

The ``hx_lta`` layout (``make pnr DESIGN=hx_lta``, small build, one engine)
is of the release 1.1 RTL, on a copy of main at a5b4919, with the config of
the release 1.0 layout. It routed every net with no DRC violation at 44.1%
utilization, and checked 730 data inputs and 1,229 outputs for both port
delays. These are the ports of the one-engine unit, since Yosys
(``read_slang`` of the unit's files at a5b4919 and at the present RTL, run
by hand) counts 730 data inputs and 1,229 outputs besides ``clk`` with
``HX_BUILD_SMALL``, and 1,030 and 1,235 with ``HX_BUILD_LARGE``. Its worst setup path at WC (+25.9 ps) runs from the input
``s_rd_len`` to the output ``s_rd_ready``, a path through the unit between
two port delays, and its worst hold path at BC (+20.2 ps) from the AXI
unit's last-beat flop to the readout ring. The run took 3 hours 31 minutes
with 4 threads on a machine shared with test runs, 1 hour 57 minutes of it
in detailed routing, whose memory peaked at 22.5 GB (22,458,996 kB as the
flow reports it). The RTL of hx_lta, its submodules and ``hx_ram_1r1w`` has
not changed since, and the spectral-kurtosis changes of ``hx_defs.vh`` touch
only defines that hx_lta does not read, so the layout was not run again.

The release 1.0 RTL's layout of ``hx_lta`` had 62,400 cells and 7,693.8 um²
at 44.3% utilization, WC setup +132.2 ps, WC hold +79.9 ps, BC setup
+488.8 ps and BC hold +19.9 ps. It passed at the third attempt, with the
clock tree and cell settings of section 8.3, after two attempts had stopped
in clock tree synthesis (section 8.6), and took 2 hours 17 minutes with 6
threads. The layout area is standard-cell area, and the synthesis area
includes the macros.

The macros of each build are given in the following table.

======================  =====  =====  ===========================================
Macro                   Small  Large  Unit
======================  =====  =====  ===========================================
``fakeram7_256x256``    48     96     ``hx_ftbuf`` slots
``fakeram7_256x256``    4      4      ``hx_readout`` data buffer
``fakeram7_256x256``    60     216    ``hx_wgt``, one per block pair, bank and half
``fakeram7_256x32``     3      3      ``hx_dump`` counts
``fakeram7_256x32``     0      2      ``hx_beam_weights`` gain banks
``fakeregfile_128x64``  24     24     ``hx_lta`` read data buffer
``fakeregfile_64x64``   8      32     ``hx_lta`` contribution buffers
``fakeregfile_64x64``   72     72     ``hx_beam_pack`` output FIFO
``fakeregfile_32x46``   0      16     ``hx_beam_weights`` channel tables
Total                   219    465
======================  =====  =====  ===========================================

The counts are those of the instances in the two netlists of the table
above. In the small build the gain banks and channel tables of
``hx_beam_weights`` are 4,096 bits or less and stay in flops.

8.6 Timing Fixes and Findings
-----------------------------

Synthesis is timed with ideal clocks, no wires and no buffering, so a net
with a large fanout is slow in these figures. ``hx_tile`` at ``DIM`` = 16
failed by 591.2 ps at WC when one combine-stage flop drove the accumulator
select of all 256 cells (1,792 gate inputs). Each cell now registers the
first flag in its combine stage and the shift in its multiply stage, so
the tile flops drive only cell flop inputs. The cell latency and the tile
port timing are unchanged.

Yosys evaluates a constant function again at every call, and slowly. The
pair table of ``hx_wgt`` first named the two antennas of each pair by two
such functions with a loop over the antennas, called once per pair (4,160
calls in the large build), and the large build's synthesis had not left
elaboration after 20 minutes. The pairs now come from nested row and column
generate loops with a closed-form index, and ``hx_wgt`` alone elaborates in
5 s where it took over five minutes.

The row and column of a tile table entry come from one pair of functions in
``rtl/hx_tile_order.vh``, included by ``hx_tsched_tiles``, ``hx_wgt`` and
``hx_readout``. Their loop runs once over the rows, not over every entry, and
they are called once per table entry or block pair, not per antenna pair.
Read with ``read_verilog`` and ``hierarchy -top hx_wgt`` on the large
build's ``hx_wgt`` file set, the unit elaborates in 3.4 to 4.3 s, against
11.9 to 14.3 s with the earlier per-module copies.

Note that Yosys merges flops with the same inputs (``opt_merge``), so copies
of a register written in the RTL to split a fanout are merged back into one
flop. A copy survives only inside a module kept with ``keep_hierarchy``, as
the per-cell registers of ``hx_tile_cell`` do.

The ``hx_lta`` layout of the small build stopped twice in clock tree
synthesis when hold repair reached the flow's buffer limit (``RSZ-0060``),
and passed at the third attempt. The figures of hold repair after clock
tree synthesis in the three attempts are given in the following table.

==========================  =======================  ============================  ============================
Figure                      First attempt            Second attempt                Third attempt
==========================  =======================  ============================  ============================
Port delays referred to     ideal clock edge at      a register clock pin (8.2)    a register clock pin
                            ``clk``
Clock tree and cells        flow defaults            flow defaults                 section 8.3
Endpoints below the margin  9,368                    9,872                         9,649
Worst hold before repair    -422.3 ps,               -198.8 ps, write data of a    -135.3 ps, write data of a
                            ``m_axi_rdata``          ``u_rdb`` macro               ``u_rdb`` macro
                            register
Hold buffers                10,071 at the stop       10,070 at the stop            2,724, and 146 after global
                                                                                   routing
Setup before repair         met                      met (``RSZ-0098``)            met (``RSZ-0098``)
Result                      stopped                  stopped                       routed, pass (8.5)
==========================  =======================  ============================  ============================

The first attempt took the minimum input delay from the ideal clock edge,
so every input that reaches a flop directly missed hold by about the
insertion delay of the register tree (six buffers to 7,363 sinks). Referring
the port delays to a register clock pin removed that. After the second
attempt the timer was run by hand on the placed database, with clock tree
synthesis as the flow runs it and no repair. The worst hold path from an
input was then -68.5 ps (BC), the skew between two leaves of the register
tree plus the 50 ps uncertainty, which a buffer or two repairs.

What remained after the second attempt was the write side of the 32
register-file macros (``fakeregfile_128x64`` in ``u_rdb`` and
``fakeregfile_64x64`` in the pack buffers). Their clock pins are 25 fF each, and the flow builds them a
tree of their own. Its leaf buffers drive two to four of these pins and
take 194 ps to 262 ps at BC, so the macros' clock arrives about 150 ps
after that of the flops that write them. With the macros' 50 ps hold time
and the 50 ps uncertainty, their write pins miss hold by up to about
200 ps at BC, the write data pins (``wdata_in``) first (worst -183.9 ps at BC and -102.3 ps at WC
in the hand run, with setup met by +125.9 ps at WC). Closing it needs tens
of fast-corner buffers per pin, far past the buffer limit. Two clock tree
settings were tried by hand on the same placement: a cluster diameter of
20 um for the macro sinks made it worse (-210.3 ps), two sinks per cluster
gave -192.8 ps, and one sink per cluster stopped OpenROAD 26Q2 with a
segmentation fault.

Before the third attempt the placement of the second attempt's
configuration was made again, and clock tree synthesis with repair was run by hand on it
(``clock_tree_synthesis`` and ``repair_timing`` with the flow's margins) for
the settings of the following table. Buffers every 5 um to 15 um and a
sink buffer derate of 0.1 narrowed the macros' clock arrivals (242 ps to
432 ps with the defaults, 371 ps to 447 ps with 5 um) and brought them
near the flops'. That alone still stopped at the buffer limit, because
each of about 2,300 write pins needs 50 ps of hold time and 50 ps of
uncertainty beyond the clock-to-output time of its flop, which takes
several of the smallest allowed buffer (``BUFx2``, about 15 ps to 20 ps at
BC). The ASAP7 hold buffers
(``HB1xp67`` to ``HB4xp67``) give about twice the delay, but the platform
lists every fractional-drive cell as unused. With them allowed, repair
finished within the limit.

============================================  ==================  ===============  ================
Hand run on one placement                     Worst hold before   Hold buffers     Worst hold after
                                              repair (BC)                          repair (BC)
============================================  ==================  ===============  ================
Flow defaults                                 -183.9 ps           10,070, stopped  -140.8 ps
Distance 10 um, derate 0.1                    -100.6 ps           10,070, stopped  -99.2 ps
Distance 5 um, derate 0.1                     -78.2 ps            10,070, stopped  -71.7 ps
Distance 15 um, derate 0.1, ``HB`` allowed    -88.9 ps            9,906            -37.4 ps
Distance 10 um, derate 0.1, ``HB`` allowed    -79.2 ps            9,751            +30.0 ps
Distance 5 um, derate 0.1, ``HB`` allowed     -47.6 ps            9,386            +30.0 ps
============================================  ==================  ===============  ================

The last row was taken into ``syn/config.mk`` for ``hx_lta`` only, and the
third attempt ran the whole flow from synthesis with it. The list of unused
cells applies to every step, so the flow also used the hold buffers as
ordinary buffers. The synthesized netlist holds 3,615 of them, the port
buffers of placement are ``HB3xp67`` (699 inputs and 1,117 outputs), and the
final netlist holds 10,850, of which 2,870 were inserted by hold repair.
No variable of the flow allows a cell for hold repair alone (the
platform's ``HOLD_BUF_CELL`` is read by none of the flow's scripts).
The register tree has 16 buffer levels (6 with the defaults), and the
macros' tree 7. Hold repair after clock tree synthesis needed 2,724
buffers where the hand run on the earlier placement needed 9,386, and the
cause of that difference was not examined.

8.7 Not Run
-----------

The following check was not run on the present RTL and counts as not
passed: any layout of the tile at ``DIM`` = 16.

9 Gate-Level Checks
===================

The small build's synthesized netlist
(``build/syn/results/asap7/hx_xeng_small/base/1_2_yosys.v``, written by
``make synth BUILDS=small``) is simulated by the two targets in the
following table. Both run outside CI and fail when the netlist, the ASAP7
cell models under ``$FLOW_HOME/platforms/asap7/verilog/stdcell`` or the
simulator is missing. The macros are simulated by the project's models in
``syn/macros/``, and no checker is bound.

==================  ===============================================  =========
Target              Check                                            Simulator
==================  ===============================================  =========
``gate-test``       four top-level tests on the netlist (9.1),       Verilator
                    every output packet bit-exact against the model
``gate-reset``      reset from X, every control output known         Icarus
==================  ===============================================  =========

9.1 Top-Level Test
------------------

``dv/gate/run_gate.py`` builds the netlist with the PDK models of the
combinational cells into one Verilator model, compiled by ``GATE_JOBS``
C++ jobs (2 unless set, ``make gate-test GATE_JOBS=4``), and runs the four
tests in the following table on it, one after the other. Each run uses the cocotb
top-level testbench and the seed of the RTL suite named in the table, so the
RTL and the netlist see the same stimulus. The target fails unless all four
tests pass.

==========================================  ==================  ===========================================
Test                                        Seed of suite       Stimulus
==========================================  ==================  ===========================================
``test_top.test_random_g1_n0``              ``top_small``       one group at n = 0, four frames and their
                                                                readout
``test_top_subarray.test_commit_refusals``  ``subarray_small``  two subarrays at n = 0 (blocks 0 and 1)
                                                                and n = 1 (block 2), a refused START, one
                                                                refused COMMIT for each of rules 1 to 6,
                                                                then three frames and an accepted COMMIT
                                                                that names only the empty subarray 3
``test_top_sk.test_sk_tone_burst_4bit``     ``sk_small``        spectral kurtosis on, two frames of 4-bit
                                                                noise in one integration, with a tone on
                                                                antenna 5 in the first and a burst on
                                                                antenna 21 in the second
``test_top_walsh.test_walsh_weights``       ``walsh_small``     Walsh demodulation at p = 3 with B = 7
                                                                (K = 128), an antenna missing in one frame
                                                                and one flagged by spectral kurtosis in
                                                                the other
==========================================  ==================  ===========================================

The subarray test was chosen because it is the shortest of the small
build's subarray tests that carries traffic in two subarrays at different
intervals. It closes five records (three of subarray 0 and two of subarray
1), and every output packet, event counter, ``SUB_SENT`` and the burst
traffic of every record are checked against the model, as in the RTL suite.

The SK test is the shortest of the ``sk_small`` tests in which the SK
verdict flags packets and the unflagged packets of the same integration are
compared bit-exact. Subarray 0 holds blocks 0 and 2 (antennas 0 to 7 and 16
to 23), so each of its two frames has 16 input packets and computes three
tiles. The model flags two of the 32 packets (the tone and the burst), which
must be left out of the integration, and ``SK_STATUS``, the ``SK_FLAGGED``
cause, ``irq`` and their W1C are checked against the model. In the
``sk_small`` suite of the two-core CI run of 88ff095 it took 17,823 ns of
simulated time, against 17,871 ns for ``test_sk_flagged_completes``, which
checks neither a burst nor the W1C of ``SK_STATUS``.

Verilator turns the UDP tables of the PDK flop and clock gate
models into several kilobytes of C++ per instance, so the sequential cells
are simulated by the behavioral models in ``dv/gate/asap7_seq_models.v``.
The script stops when the netlist holds a sequential cell that has no model
there. Verilator also writes the code of a module once per instance, so
every netlist module used four times or more (the tile cell) is built as a
hierarchical block.

The same tests run on the RTL when the script is given the small build's
file list in place of the netlist
(``python3 dv/gate/run_gate.py --rtl rtl/hx_xeng_small.f``). The file list is
read as ``dv/run_tests.py`` reads it, no checker is bound, and only the
ports of ``hx_xeng`` are public, as on the netlist, so a test that reads an
internal signal fails on the RTL before it reaches a netlist. The memories
are the behavioral models of the RTL wrappers, as in the test suites, and
not the macro models. The model and the runs are placed in
``build/gate/rtl``, and those of the netlist in ``build/gate/netlist``.

9.2 Reset from X
----------------

``dv/gate/hx_xeng_reset_x_tb.v`` runs the netlist in Icarus with the PDK
models of every cell, so each flop and each macro word starts at X and
nothing is initialized at random. ``rst_n`` is held low from time 0 for 32
cycles and then released for 256 cycles with idle inputs (no valid offered,
every ready high). The outputs are sampled at each falling clock edge and
checked as given in the following table.

==========================================  ====================================
Outputs                                     Rule
==========================================  ====================================
``s_axis_tready``, ``m_axis_tvalid``,       0 at every sample while ``rst_n``
``m_axis_beam_tvalid``, ``m_axi_awvalid``,  is low, 0 or 1 at every sample
``m_axi_wvalid``, ``m_axi_bready``,         after it rises
``m_axi_arvalid``, ``m_axi_rready``,
``s_axil_awready``,
``s_axil_wready``, ``s_axil_bvalid``,
``s_axil_arready``, ``s_axil_rvalid``
``irq``                                     0 or 1 at the last sample in reset
                                            and at every sample after it
==========================================  ====================================

9.3 Results
-----------

``gate-reset`` passed on the small build's netlist of the release RTL
(1,539,912 cells, 219 macros, from ``make synth BUILDS=small`` on a copy of
main at 0fdf3d1, whose RTL is that of db6a595). Every valid and ready was 0
from the first sample in reset, ``irq`` was 0 from the first sample, and all
14 outputs of section 9.2 stayed known
for the 256 cycles after release. The target took 4 minutes 56 s, compile
and run, on an otherwise idle machine, and Icarus peaked at 16.0 GB while it
compiled the netlist.

``gate-test`` did not finish on that netlist. It was started with six
compile jobs (``GATE_JOBS=6``) on the otherwise idle machine and stopped by
hand after 94 minutes, while Verilator was still converting the top-level
model, which had taken 90 minutes of CPU time and 10 GB at that point (two
Verilator processes held about 21 GB together). No test ran, so the
gate-level test figures below are of the release 1.3 netlist (Known
Issues).

The results on the small build's netlist of the release 1.3 RTL (944,946
cells, 147 macros, from ``make synth BUILDS=small`` on a copy of main at
dcce3f9, whose RTL is that of the release, with the tests of the release) are
given in the following table.

==================  ========================================================
Target              Result
==================  ========================================================
``gate-test``       pass. ``test_top.test_random_g1_n0`` (three
                    integrations, six packets exact, 35,116 cycles) ran in
                    21 s, ``test_top_subarray.test_commit_refusals`` (two
                    subarrays at n = 0 and n = 1, five records and ten
                    packets exact, the refused START and COMMIT, 32,479
                    cycles) in 17 s,
                    ``test_top_sk.test_sk_tone_burst_4bit`` (the tone and
                    the burst flagged, ``SK_STATUS``, the cause, ``irq``
                    and their W1C against the model, one integration
                    exact, 8,911 cycles) in 9 s, and
                    ``test_top_walsh.test_walsh_weights`` (demodulation
                    and blanking, weights times K = 128, 14,426 cycles)
                    in 10 s. The whole target took about 41 minutes,
                    nearly all of it the model build with 3 compile jobs
                    (``GATE_JOBS=3``), beside the large build's synthesis
                    and a ``.ci/run``.
``gate-reset``      pass. Every valid and ready was 0 from the first
                    sample in reset, ``irq`` was 0 from the first sample,
                    and all 13 outputs stayed known for the 256 cycles
                    after release. The target took about 2 minutes 35 s,
                    compile and run.
==================  ========================================================

The SK test ran for 17,823 ns of simulated time on the netlist, as it did
in the ``sk_small`` suite of the RTL. On the release 1.2 netlist (904,620
cells) the first three tests passed with the same cycle counts. On the
release 1.1 netlist (803,792
cells) the first two tests passed with 35,113 and 32,476 cycles, and
``gate-reset`` passed in the same way.

On the release 1.0 netlist (762,686 cells) ``gate-test`` ran
``test_top.test_random_g1_n0`` alone, with four integrations in about
48,000 cycles and 35 s, and ``gate-reset`` passed in the same way.

Before the netlist existed, the two tests were run on the RTL of commit c948c8f with
``run_gate.py --rtl rtl/hx_xeng_small.f`` (2 compile jobs, at ``nice -n 10``
beside other work). The model took about 2 minutes to build and peaked at
about 330 MB. The results are given in the following table.

==========================================  ==============================================  ==========  ========
Test                                        Result                                          Cycles      Run time
==========================================  ==============================================  ==========  ========
``test_top.test_random_g1_n0``              pass, three integrations and six packets        35,113      5 s
                                            exact
``test_top_subarray.test_commit_refusals``  pass, five records (three of subarray 0, two    32,476      4 s
                                            of subarray 1) and ten packets exact
==========================================  ==============================================  ==========  ========

The subarray test took exactly as many cycles as the small-build figure in
the test plan of ``dv/tests/test_top_subarray.py``, whose suite seed it
takes, and the netlist runs took the same cycle counts. The netlist ran
8 to 12 times slower than the RTL here, so most of a test's run time on the
RTL is in the testbench.

The failure paths of the script were exercised as follows. A copy of the
RTL with a deliberate test bug (START takes n = 0 for subarray 1) was run in
the same way, and ``test_commit_refusals`` failed with 12 output packets
where the model gave 10. A hand-written stand-in netlist with no logic and
one parameterized module used four times went through the netlist path,
which renamed that module, built it as a hierarchical block and reported
both tests failed. A stand-in that holds a scan flop (``SDFHx1``) stopped the
script before the build, because that cell has no behavioral model.
