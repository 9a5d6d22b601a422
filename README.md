# Holbrook-XENG

Holbrook-XENG (`hx_xeng`) is an FX-correlator X-engine for an array receiver
ASIC. It takes 4-bit complex samples of up to 64 dual-polarization antennas on
a 512-bit AXI4-Stream port, forms every visibility product of up to 1,024
channels with lockstep 16x16 tile engines, integrates them in external memory
over a 512-bit AXI4 master, and streams each finished integration with
per-baseline weights on a 512-bit AXI4-Stream port. Up to four tied-array
beams are formed from the same frames and leave on a second 512-bit
AXI4-Stream output. The RTL is Verilog-2005
for ASAP7 at one 480 MHz clock. The datasheet is in `doc/`, starting with
`doc/interface.rst`.

## Block diagram

```
 s_axis ─► hx_tpg ─► hx_ingest ─► hx_ftbuf (6 slots) ─► hx_opnet ─► hx_tile x E ─► hx_lta ◄─► m_axi
          (patterns)   │ token (SK)     ▲ acquire/release  ▲ hold pass   ▲ drain_tail  │ ▲ drain_room
                       ▼                │                  │             │             ▼ │
                    hx_dump ─ frame ─► hx_tsched ──────────┴─────────────┘ reserve ─► hx_lta
                       │                                                              │ frame done
                       ├─► hx_wgt (macros per block pair, two halves) ─ weights ─┐    ▼
                       └──────────────────────────────────────────────► hx_readout ─► m_axis
 hx_tsched ─ frame hand-off ─► hx_beam ◄─ beam reads (compute first) ─ hx_ftbuf
                                 └─ weight banks, 128 products, FIFO ─► m_axis_beam
 s_axil ─► hx_csr (shadow configuration, commit, counters, weight window, interrupt) ─► every unit
```

## Builds

| Build | File list | Antennas | Engines | Tiles (full polarization) |
|---|---|---|---|---|
| Large | `rtl/hx_xeng_large.f` | 64 | 4 | 36 |
| Small | `rtl/hx_xeng_small.f` | 32 | 1 | 10 |

## Features

Working on both builds (the `ID` register reads 0x4858_0104, release 1.4):

- Input packets of 4-bit and 8-bit samples with header, length and `tkeep`
  checks against the configuration of each packet's own frame, a two-frame
  window with timeout, forced and stop closes, late, duplicate and anchor
  rules, and a counter for every outcome. `s_axis_tready` never falls
  outside reset.
- A six-slot corner-turn frame buffer in which an 8-bit frame owns two
  slots, acquired and released together, with the ownership proved.
- Full-polarization and parallel-hand modes at 4 and 8 bits (four passes
  per 8-bit sample): lockstep 16x16 tile engines with a gated clock per
  pipeline stage, per-cell operand registers that hold whenever either lane
  is flagged, and flow control at the head only, from registered drain
  flags and drain reservations in hx_lta.
- Read-modify-write accumulation in external memory with 32-bit saturation,
  a hazard tracker, first frames written without a read, and buffers on the
  platform's 1R1W register-file macros.
- Two ping-pong regions, power-of-two intervals (n = 0 to 10) aligned in t,
  a data packet and a weight packet per channel group, and weights counted
  per baseline and per group in banked single-port macros.
- Configuration commits while running: mode, width, group count, interval
  and antenna enables change together at a commit time that keeps every
  integration 2^n frames long and aligned.
- A test-pattern source with a rotated common source of known correlation
  and independent per-antenna sources, in both sample widths.
- Memory error responses: every SLVERR or DECERR write response, RMW read
  beat and readout read beat is counted and sets an interrupt cause, and the
  output headers of its integration carry an ERROR bit. The data path goes
  on unchanged.
- Reset distributed as a registered copy per unit and per tile engine, with
  every port valid and ready and `irq` held low while `rst_n` is low, from
  power-on, and while the unit behind the port is in reset.
- Up to four independent subarrays of 8-antenna blocks (pairs of blocks in
  parallel hand), each with its own block mask, interval and integration
  boundaries, sharing frames, ingest, the frame buffer and compute. hx_dump
  keeps eight integration records (subarray by half) and opens a record only
  when it is FREE and meets no record of another mode or mask in its half.
  Tiles of no subarray are skipped (engine idle, no drain, no RMW). Commits
  name subarrays, and six refusal rules keep the masks legal. Output format
  version 2 adds the subarray and its block mask to every header and sends
  weights as one 8 by 8 square per block pair. After reset subarray 0 holds
  every block, so release 1.0 software sees release 1.0 behaviour apart
  from the output format.
- Spectral-kurtosis flagging at ingest (`hx_ingest_sk`): S1 and S2 of every
  channel and polarization of every packet at both widths, judged against
  per-subarray Q4.12 thresholds on K in exact 64-bit integers with no
  division, one beat per cycle and the verdict 24 cycles after the last beat.
  A flagged antenna is left out of that frame's products and weights as an
  absent one is, but still completes its frame. The thresholds and enable of
  each subarray are shadowed and applied with its commit at t_c. Flags are
  counted (`SK_FLAGGED`), kept per antenna in a sticky status register and
  raise an interrupt cause. SK is off after reset.
- Walsh phase-switch demodulation: every sample of an antenna is multiplied
  by its Walsh function (128 functions in natural order, a 7-bit index per
  antenna) at the phase of its spectrum, with a step of 2^p spectra (p = 0
  to 8), a 16-bit offset and the first B spectra of every step blanked for
  every antenna. The signs are applied to the 5-bit multiplier operands in
  hx_opnet, exact at both widths (-8 and -128 become +8 and +128), from a
  per-slot index table in hx_ftbuf copied once per chunk buffer, with no new
  bubble, engine cycle or memory traffic. Weights are the frame count times
  K = 1024 - (B << (10 - p)), formed by a pipelined multiply in hx_readout,
  and output format version 3 carries the enable, p and B in every header.
  The indices follow the rules of the antenna enables and the other fields
  are global. Demodulation is off after reset.
- Timed commits: software can give t_c (`COMMIT_TIME` with `CTRL.TIMED`),
  which is refused when it is not a multiple of 2^m or not later than the
  newest opened frame, so every chip and the receivers change at one frame.
  The t_c in force is readable (`COMMIT_TC`) while a commit is pending. The
  pattern source modulates its samples with the Walsh values of the last
  start, and Walsh commits are refused while it is selected.
- Tied-array beamformer (`hx_beam`): up to four beams in both
  polarizations from every frame that enables one, read once from the frame
  buffer as a second reader whose requests are granted only where no
  compute read uses the macro, so compute, memory traffic and the
  correlator's output are unchanged. Weights come from 8-bit gains per beam
  and signal and 16-bit delay slopes per beam and antenna through a
  1,024-point phasor, two per cycle into a double-buffered channel table.
  The 128 complex products per cycle are summed exactly over the present
  antennas with their Walsh signs and blanks, then shifted, rounded and
  saturated to 8+8 bits. One packet per frame leaves on `m_axis_beam`,
  whose FIFO is reserved whole at each pass start, so a held port drops
  whole packets (counted, with a sequence gap and an interrupt cause) and
  never holds a slot or compute. The gains and slopes sit in two banks on
  macros, written through a register window, swapped by a START or COMMIT
  with `CTRL.SWAP` (timed or not), and a write to a bank that a
  configuration or a frame in flight names is refused. Beams are off after
  reset.
- AXI4-Lite registers with run control, shadowed configuration, 32 event
  counters, per-subarray integration counters, engine busy counters and an
  interrupt. The C header
  `sw/hx_xeng_regs.h` is generated by `sw/gen_regs.py` from `sw/regmap.tsv`.


## Measured results

Every figure below names the make target and the test that measured it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Engine busy at full rate, large build | 75.0% within 3 points | 75.00% on each engine; also 75.00% at a fixed 256-cycle read latency at n = 0 and n = 2 | `make test` (`top_large_target1_throughput`, `top_flow_large_b`) |
| Engine busy at full rate, small build | 83.3% within 3 points | 83.33%; also 83.33% at a 256-cycle read latency at n = 0 and n = 2 | `make test` (`top_small::test_target1_throughput`, `top_flow_small`) |
| Engine busy at the 8-bit full rate | 75.0% / 83.3% within 3 points | 74.99% on each engine (large), 83.33% (small), over 4 frame periods | `make test` (`width_*::test_width8_target1`) |
| Engine busy at full rate with SK enabled on every antenna | 75.0% / 83.3% within 3 points | 75.00% on each engine (large), 83.33% (small), 16 packets flagged, no backpressure, drop or late frame over 8 frames | `make test` (`sk_commit_*::test_sk_target1`) |
| Engine busy at full rate with Walsh demodulation and blanking | 75.0% / 83.3% within 3 points | 75.00% on each engine (large), 83.33% (small), no backpressure, drop or late frame over 8 frames | `make test` (`walsh_*::test_walsh_target1`) |
| Input backpressure, dropped or late frames over 8 frames | none | none over 8 frames at 4 bits, and none over the 5 frames of the 8-bit test | `make test` (target 1 tests above) |
| Memory traffic per cell, channel and frame | 8 bytes read, 8 written | exact at 4 and 8 bits, and across a mode commit | `make test` (`top_*::test_target2_traffic`, `width_*::test_width8_target2`, `commit_*::test_commit_target2_mode`) |
| Clock enables low in parallel hand at full rate | at least 50% of cycles | lowest stage 50.00% (small), 58.33% (large) | `make test` (`top_flow_*::test_target3_parallel_hand`) |
| Operand toggles in idle or flagged cycles | zero | 0 on both builds | `make test` (`top_flow_*::test_target3_parallel_hand`) |
| Target 3 with SK-flagged antennas | at least 50% low, zero toggles | lowest stage 58.33% (large), 50.00% (small), 0 toggles | `make test` (`sk_commit_*::test_sk_target3`) |
| Target 3 with Walsh demodulation on | at least 50% low, zero toggles | lowest stage 58.33% (large), 50.00% (small), 0 toggles | `make test` (`walsh_*::test_walsh_target3`) |
| Target 1 with four beams and the beam port ready one cycle in four, both modes and widths | busy within 3 points, no beam drop, no slot held past compute's release | busy within 0.01 points of the load in all eight cases (75.0% / 41.7% large, 83.3% / 50.0% small), no beam drop, `held_frames` 0 | `make test` (`beam_flow_*::test_target1_*`, `beam_flow_large_finding31_parallel_4bit`) |
| Target 3 with beams on | at least 50% low, zero toggles | unchanged, 0 toggles | `make test` (`beam_flow_*::test_target3_beams`) |
| Beam pass, start to the release of its slots | at most 4,864 / 10,496 cycles (large, 4 / 8 bits), 2,688 / 6,272 (small) | longest 4,426 / 8,487 (large), 2,225 / 4,255 (small), none over the budget in any test | `make test` (`beam_flow_*::test_target1_*`, from `u_beam_monitor`) |
| Beam packets | bit-exact against the model | every packet of every beam test, header, data and trailer, with the correlator's output bit-exact beside them | `make test` (`beam_*`, `beam_flow_*`, `beam_commit_*`) |
| SK verdicts of `hx_ingest_sk` | bit-exact against NumPy | 358 verdicts exact, each exactly 24 cycles after its last beat | `make test` (`ingest_sk`) |
| Visibilities and weights | bit-exact | bit-exact in every top-level test | `make test` (`top_*`, `width_*`, `commit_*`, `top_tpg_*`, `top_flow_*`, `sk_*`, `walsh_*`) |
| Slot ownership of hx_ftbuf, pairs included | proved | proved (k-induction, bitwuzla) | `make formal` |
| Hazard ordering of hx_lta | proved | bounded, depth 17 and 18 | `make formal` |
| Line and branch coverage of `rtl/*.v`, large build | 90% each | lines 99.97% (3,007 of 3,008), branches 99.6% (1,356 of 1,362), after 12 exclusions; the holes are in hx_readout (99.7% and 96.2%) | `make coverage` |
| Line and branch coverage of `rtl/*.v`, small build | 90% each | lines 99.8% (3,001 of 3,006), branches 99.3% (1,350 of 1,360), after 12 exclusions; the holes are in hx_readout (98.3% and 93.8%) | `make coverage` |
| Cover points of the test plan | every one hit | every one of 135 hit, 130 of them on both builds; rule 3 applies only to the small build, the two idle-engine points need the large build's four engines, and the two SK threshold-equality points are reached by the `ingest_sk` bench, which is built for the small build only | `make coverage` |
| Drain acceptance of hx_lta_pack (reserved cells and open bursts find ready high), skip inputs free | proved | proved (k-induction, depth 4) | `make formal` |
| Record rules of hx_dump (a record opens only when FREE, no two busy records of a half meet) | proved | proved at the large build's size (k-induction, depth 3), covers reached at a reduced size | `make formal` |
| Protocol models of hx_lta, of the drain reservation and of the subarray records | no error | no error (394, 643,288, 1,658,924 and 1,303,649 states; the pipeline model took 261 s of its 300 s limit) | `make model` |
| Small build synthesis at 480 MHz | no negative setup slack at the slow corner | WC setup +311.1 ps, 1,539,912 cells, 219 macros | `make synth BUILDS=small` |
| Large build synthesis at 480 MHz | no negative setup slack at the slow corner | WC setup +339.0 ps, 3,220,240 cells, 465 macros | `make synth BUILDS=large` |
| hx_beam layout, small build | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | not run (Known Issues) | `make pnr DESIGN=hx_beam` |
| hx_tile at DIM 4, ASAP7, 480 MHz | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | routed, 0 DRC, worst setup +881.7 ps (WC), worst hold +19.8 ps (BC), 37,036 cells | `make pnr DESIGN=hx_tile` |
| hx_lta, small build, ASAP7, 480 MHz | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | routed, 0 DRC, worst setup +25.9 ps (WC), worst hold +20.2 ps (BC), 61,775 cells, on the release 1.1 RTL, which hx_lta still has | `make pnr DESIGN=hx_lta` |
| Top-level tests on the small build's netlist | bit-exact | not finished on the netlist of the release RTL (Verilator's model build stopped after 94 minutes, Known Issues); release 1.3 below | `make gate-test` |
| Top-level tests on the release 1.3 small netlist | bit-exact | `test_random_g1_n0` (six packets), the two-subarray `test_commit_refusals` (ten packets), the SK `test_sk_tone_burst_4bit` (two packets flagged, `SK_STATUS`, cause and `irq`) and the Walsh `test_walsh_weights` (p = 3, B = 7, K = 128) passed | `make gate-test` |
| Reset from X, small build netlist in Icarus | every valid, ready and `irq` known on leaving reset | pass on the netlist of the release RTL: all 14 known, and every valid and ready low from the first sample in reset | `make gate-reset` |

The layout and the gate-level checks run outside CI. Both synthesis figures
are of the release RTL at commit db6a595, at full size. The worst setup
groups are the accumulator enables of `hx_beam_mac` (small build) and the SK
pipeline of `hx_ingest_sk` (large build), all with positive slack. OpenSTA
`check_setup`, run by hand on both netlists, found no unclocked register or
loop, and its unconstrained endpoints (33 small, 87 large) all lie on the
reset tree (Build and Test, section 8.5). The reset check from X is of the
small netlist of that RTL, and the gate-level test figures are of the release
1.3 netlist, because the model build of the new netlist did not finish
(Known Issues).
The layouts are of the release 1.1 RTL, which neither laid-out unit has
changed since. `hx_tile` is
laid out at a reduced size (`DIM` = 4, 37,036 cells after layout), because each tile
cell maps to 1,873 cells and `DIM` = 8 is already 128,597 cells. `hx_lta` is
laid out whole at the small build's size (one engine, as its port count
shows, 44,845 cells after synthesis, a little above the 40,000-cell guide,
because it has no reduced size). Both layouts use one config and one SDC, in which every port delay is
referred to a register clock pin inside the block (Build and Test, section
8.2). For `hx_lta` the config adds clock tree settings and allows the ASAP7
hold buffers, without which hold repair at its 2,300 or so register-file
write pins stopped at the flow's buffer limit (Build and Test, section
8.6). Synthesis keeps the hierarchy at `hx_tile_cell`, so the 256 cells of
a tile are mapped once. The gate-level checks simulate the whole
small-build netlist (Build and Test, section 9).

## Running

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall`, slang and the Verible format check on both builds, and a check and C compile of the generated register headers |
| `make test` | Every cocotb suite under `dv/tests` with Verilator, with line and cover point coverage kept per suite |
| `make coverage` | Merges the coverage of the last `make test` per build and fails below 90% line or branch coverage of `rtl/*.v` or on a cover point never hit |
| `make elab` | Yosys reads both builds and checks for latches, loops, driver faults, input-to-output paths and flop arrays above 4,096 bits |
| `make mutants` | The mutant rows of the units listed in `dv/mutants/enabled.txt` |
| `make model` | The Murphi protocol models in `dv/protocol` (outside CI) |
| `make formal` | The SymbiYosys proofs in `dv/formal` |
| `make synth`, `make pnr` | Synthesis and layout with the OpenROAD flow (outside CI) |
| `make gate-test`, `make gate-reset` | A release test, a two-subarray test, an SK test, a Walsh test and a beam test on the small build's netlist in Verilator, and its reset from X in Icarus (outside CI) |

The test command, which `.ci/run` calls after installing its tools, is:

```
make ci
```

`make test` builds each distinct Verilator model once and runs every suite
in its own process from it, as many at a time as the cores and memory allow
(Build and Test, section 4.2). Each large-build top-level test is a suite of
its own on one shared model.

## CI time

CI has a limit of 120 minutes, and `.ci/run` must finish within 90 minutes
on 2 cores. With coverage, `.ci/run` aims at 30 minutes on 8 cores.
`.ci/run` installs ccache with the other system packages and runs `make ci`,
which runs lint, then the tests with `make elab` and `make formal` beside
them at nice 19, then `make coverage` and the mutants, beside what is left
of `make elab` and `make formal`, whose output is printed last. Every stage
prints its result and wall-clock time, and `make ci` fails at the end when
any stage failed. The runner builds the models first and then runs the
suites, each in order of measured cost (Build and Test, section 4.2).

The latest run is `.ci/run` of commit db6a595 (the release RTL with the
mends of the frame count clear and of older packets, their tests and the
mutant table) on a clean clone with an empty `HOME`, on the 8-core machine
beside the small build's synthesis. Its lint passed in 27 s, `make test`
passed in 914 s with 804 passed and 0 failed, `make coverage` passed (lines
4,379 of 4,380 and branches 2,245 of 2,251 large, 4,373 of 4,378 and 2,239
of 2,249 small, every cover point hit), and `make elab` passed on both
builds with no flop array above 4,096 bits. `make mutants` passed in 243 s
(101 rows, 94 killed, 5 equivalent, 2 waived), `make formal` passed, and
`make ci` passed in 1,189 s (19.8 minutes). The earlier release 1.4 run of
48e1edd on the idle machine took 2,125 s. The two-core time of release 1.4
was not measured (Known Issues).

The runs below are `.ci/run` on clean clones of main with an empty `HOME`
(`env -i PATH=$PATH HOME=<empty folder> bash .ci/run`) on an 8-core,
24 GB machine. The two-core release 1.3 run is of commit 640e52f, whose
RTL, tests and checks are those of the release, restricted with `taskset -c
0,1` while the other six cores were idle. It passed, and `.ci/run` took 50.4
minutes in all (01:26:49 to 02:17:12 UTC), of which `make ci` took 3,018 s,
within the 90-minute limit by 39.6 minutes. The apt and pip steps took 5 s,
because the packages were already installed on the machine. Its 128 suites
took 3,482 s and its 29 model builds 1,281 s of CPU time, and `make formal`
ended about a minute after the tests. Its mutant stage took all 35 baseline
passes from the results of `make test`, and the mutant folders held 730 MB
at its end. The eight-core release 1.3 run is of commit 411d109, which
adds to 640e52f the assertion `a_frame_walsh` of `hx_dump_checker` and the
hx_ingest test of a commit cancelled in its wait cycle (655 tests in place
of 653), on all 8 cores of the idle machine, and passed in 13.4 minutes. Its
coverage and mutant results are those of the two-core run. A later run of
3e9cc3c, in which two hx_ingest tests share their decision-cycle stimulus
and only documents changed otherwise, passed in 13.6 minutes with the same
655 tests. Earlier
eight-core runs of df5e288 and 0c4d127, with the same RTL, passed in 13.7
and 14.1 minutes on the idle machine. A run of
623fa20, with the same RTL, passed in 15.9 minutes beside `make synth
BUILDS=large` and the build of the gate-level model. The release 1.2 run is of commit 88ff095, whose RTL, tests
and scripts are those of the release, restricted with `taskset -c 0,1`
while the other six cores were idle. It passed, and `.ci/run` took 85.8
minutes in all (16:09:21 to 17:35:11), of which `make ci` took 5,144 s, within
the 90-minute limit by 4.2 minutes (Known Issues). The apt and pip steps
took 6 s, because the packages were already installed on the machine. Its
111 suites took 6,690 s and its 29 model builds 1,499 s on the two cores, so
the test stage is bound by CPU time, and its mutant stage took all 27
baseline passes from the results of `make test`. The eight-core release 1.2
run is of commit afa3c57, whose RTL, tests and scripts are those of 88ff095
(only documents changed), on all 8 cores of the idle machine, and took 23.9
minutes in all. The release 1.1 run is of commit 69e3899 on two cores, with
the synthesis of both builds, the gate-level model build and the hx_lta
layout on cores 2 to 7 beside it. The release 1.0 run is of commit f151675
on two cores, with a layout on cores 2 to 7.

| Stage | Release 1.3 (640e52f), 2 cores, idle | Release 1.3 (411d109), 8 cores, idle | Release 1.2 (88ff095), 2 cores, idle | Release 1.2 (afa3c57), 8 cores, idle | Release 1.1 (69e3899), 2 cores, shared | Release 1.0 (f151675), 2 cores, shared |
|---|---|---|---|---|---|---|
| `make lint` | 19 s, passed | 20 s, passed | 17 s, passed | 23 s, passed | 34 s, passed | 24 s, passed |
| `make test` | 41.0 min, 653 passed, 0 failed | 10.1 min, 655 passed, 0 failed | 68.2 min, 566 passed, 0 failed | 18.4 min, 566 passed, 0 failed | 85.3 min, 496 passed, 0 failed | 79.7 min, 397 passed, 0 failed |
| `make elab` (beside the tests, nice 19) | 2,451 s, passed | 612 s, passed | 4,089 s, passed | 1,110 s, passed | 4,816 s, passed | 3,419 s, passed |
| `make formal` (beside the tests, nice 19) | 2,517 s, passed | 665 s, passed | 4,238 s, passed | 1,198 s, passed | 497 s, passed | 1,483 s, passed |
| `make coverage` | 6 s, passed | 3 s, passed | 8 s, passed | 4 s, passed | 7 s, passed | 5 s, passed |
| `make mutants` | 8.9 min, 79 killed, 4 equivalent, 1 waived (84 rows) | 2.9 min, the same rows | 14.7 min, 57 killed, 3 equivalent, 1 waived (61 rows) | 3.4 min, the same rows | 11.4 min, 45 killed, 3 equivalent, 1 waived (49 rows) | 6.9 min, 29 killed, 2 equivalent, 2 waived |
| `.ci/run` in all | **50.4 min** (`make ci` 50.3), passed | **13.4 min** (`make ci` 13.3), passed | **85.8 min** (`make ci` 85.7), passed | **23.9 min** (`make ci` 23.8), passed | **100.8 min**, passed, limit missed | **89.3 min**, passed |

