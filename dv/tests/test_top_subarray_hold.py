# ============================================================================
# test_top_subarray_hold.py : subarray holds, commits, traffic and resets
# ============================================================================
"""Top-level subarray tests of record handover under held readout and traffic.

Each test compares every output packet, header beat included, with the
transaction model, and checks the event counters, SUB_SENT, the bursts of
every record and, after the stop, the record states. The cycles are those
simulated on the large build (small build in parentheses), as measured by
``dv/run_tests.py --suite 'subarray_*'``:

===================================  ==========================================  ========  =================
Test                                 Checks                                      Finding   Cycles
===================================  ==========================================  ========  =================
test_readout_held_commit_move        Subarray 0 moved to the upper blocks while  18        56,586 (52,404)
                                     its record in half 1 is in readout with
                                     ID 1 read data held past the next boundary
test_readout_held_no_commit          The same hold with one subarray and no      18        64,814 (52,392)
                                     commit
test_split_under_traffic             Subarray 0 split into two at full rate,     20        53,422 (46,724)
                                     output held: no token held, no drop
test_mode_change_opposite_halves     Mode change with the subarrays in opposite  none      87,684 (72,590)
                                     halves: token held until the readouts end,
                                     drops counted, every packet exact
test_saturation_error_one_subarray   Saturation of one subarray and a write      none      43,116 (30,588)
                                     response error of the other mark only their
                                     own records
test_target2_per_record              Target 2 credited per subarray and half,    21        67,312 (59,525)
                                     no traffic to skipped tiles
test_n0_latency256                   n = 0 at full rate, read latency 256, four  23        121,370 (113,449)
                                     integrations: no token held, no drop
test_stop_reset_mid_readout          STOP and reset in mid-readout of three      none      66,753 (40,362)
                                     subarrays, access in the first cycle after
                                     the reset, clean run after it
===================================  ==========================================  ========  =================
"""

import sys
import warnings
from pathlib import Path

import cocotb

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from hx_model import CELLS, CHANNELS, LTA_MAX, LTA_MIN, WORD_BYTES, frame_products  # noqa: E402
from hx_regs import IRQ_BITS  # noqa: E402
from hx_top_config import FULL, PARALLEL  # noqa: E402
from subarray_support import (  # noqa: E402
    LONG_TIMEOUT, READOUT, SUBARRAYS, ArraySession, HeldReads, OnceError, active_subs, array_config,
    array_session, check_array, credit_traffic, current_build, dropped_from_headers, expect, lower_upper,
    mask_of, record_states, tile_span, traffic_by_half, wait_event,
)
from test_top import first_cycle_access, frame_keys, run_keys, wait_for  # noqa: E402

LARGE_TESTS = [
    "test_readout_held_commit_move", "test_readout_held_no_commit", "test_split_under_traffic",
    "test_mode_change_opposite_halves", "test_saturation_error_one_subarray", "test_target2_per_record",
    "test_n0_latency256", "test_stop_reset_mid_readout",
]
SMALL_SHARES = [
    ["test_readout_held_commit_move", "test_readout_held_no_commit", "test_saturation_error_one_subarray",
     "test_target2_per_record"],
    ["test_split_under_traffic", "test_mode_change_opposite_halves"],
    ["test_n0_latency256", "test_stop_reset_mid_readout"],
]
TIMEOUT_S = 1800

SUITES = [
    {"name": f"subarray_large_{test[len('test_'):]}", "toplevel": "hx_xeng",
     "filelists": ["rtl/hx_xeng_large.f"], "checkers": True, "timeout_s": TIMEOUT_S,
     "units": ["hx_xeng"], "tests": [test]}
    for test in LARGE_TESTS
] + [
    {"name": f"subarray_small_hold_{share}", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": TIMEOUT_S, "units": ["hx_xeng"], "tests": tests}
    for share, tests in zip("abc", SMALL_SHARES)
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "subarray_large_readout_held_commit_move":       37,
    "subarray_large_readout_held_no_commit":         40,
    "subarray_large_split_under_traffic":            42,
    "subarray_large_mode_change_opposite_halves":    56,
    "subarray_large_saturation_error_one_subarray":  32,
    "subarray_large_n0_latency256":                  59,
    "subarray_small_hold_a":                         48,
    "subarray_small_hold_b":                         34,
    "subarray_small_hold_c":                         42,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

warnings.filterwarnings("ignore", category=DeprecationWarning)

FRAME_PERIOD = 12_288
HALF_PERIOD = FRAME_PERIOD // 2
BURST_PERIOD = 4_096
BACK_TO_BACK = 0
FIXED_LATENCY = (256, 256)
IRQ_SATURATION = 1 << IRQ_BITS["SATURATION"]
IRQ_STOPPED = 1 << IRQ_BITS["STOPPED"]
IRQ_MEM_ERROR = 1 << IRQ_BITS["MEM_ERROR"]
TARGET2_PERIOD = 8_192
DROP_MARGIN = 2_048


# ----------------------------------------------------------------------------
# Readout held across a boundary
# ----------------------------------------------------------------------------
async def readout_held(dut, offset, move):
    """Subarray 0 on the lower blocks at n = 0 with two groups, t = 0 to 4.

    ID 1 read data is held once the packets of t = 0 are out, so the record
    of t = 1 (half 1) stays in READOUT while the token of t = 3 needs half 1.
    With move set, a COMMIT written after t = 2 opens gives subarray 0 the
    upper blocks from t_c = 3, which meet nothing in half 1.
    """
    build = current_build()
    lower, upper = lower_upper(build)
    env, session = await array_session(dut, offset, [lower], [0], groups=2)
    held = HeldReads(env)
    begin = await session.start_checked() + 200
    keys = frame_keys(0, 5, 2)
    await run_keys(session, keys, begin, BURST_PERIOD)
    errors = []

    await wait_for(env, lambda: len(env.sink.packets) >= 4, 6 * BURST_PERIOD, "packets of t = 0")
    held.held = True
    held_at = env.cycle
    if move:
        moved = session.config.copy(blocks=(upper, 0, 0, 0))
        await session.commit(moved, at=begin + 5 * BURST_PERIOD + BURST_PERIOD // 2, subarrays=0b0001)

    # Hold until two bursts after the token of t = 3 could have left
    release = begin + 9 * BURST_PERIOD
    await env.until(begin + 7 * BURST_PERIOD + BURST_PERIOD // 2)
    states = await record_states(env)
    waiting = await env.read_counts()
    expect(errors, env, states[1] == READOUT, f"record 1 (subarray 0, half 1) not in READOUT under the hold: {states}")
    expect(errors, env, waiting["TOKEN_HELD"] >= 1, "token of t = 3 not held while record 1 is read out")
    sent = [p.header for p in env.sink.packets]
    expect(errors, env, not any(h["index"] == 1 and h["group"] == 1 for h in sent),
           "group 1 of t = 1 sent while its reads were held")
    await env.until(release)
    held.held = False
    env.log.info(f"ID 1 read data held from cycle {held_at} to {release}, record states then {states}")
    await session.finish()

    dropped = dropped_from_headers(env, keys, 0)
    ingest, integration, seen = await check_array(session, dropped_keys=dropped)
    if move:
        expect(errors, env, [c.outcome for c in ingest.commits] == ["done"] and ingest.commits[0].t_c == 3,
               f"commit resolved as {[(c.outcome, c.t_c) for c in ingest.commits]}, planned done at t_c = 3")
        after = [r for r in integration.records if r.index >= 3]
        expect(errors, env, all(r.blocks == upper for r in after), "records from t = 3 do not hold the upper blocks")
        expect(errors, env, (await active_subs(env))[0] == upper, "ACTIVE_SUB[0] does not show the moved mask")
    expect(errors, env, seen["TOKEN_HELD"] >= 1, f"TOKEN_HELD {seen['TOKEN_HELD']}")
    env.log.info(f"dropped keys {sorted(dropped)}, TOKEN_HELD {seen['TOKEN_HELD']}")
    assert not errors, "; ".join(errors)


@cocotb.test()
async def test_readout_held_commit_move(dut):
    """A COMMIT moves subarray 0 while its old record is read out with ID 1 reads held past t_c."""
    await readout_held(dut, 800, move=True)


@cocotb.test()
async def test_readout_held_no_commit(dut):
    """One subarray, no commit: the token of t = 3 waits for the held record of t = 1."""
    await readout_held(dut, 810, move=False)


# ----------------------------------------------------------------------------
# Split and mode change
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_split_under_traffic(dut):
    """Every block at n = 1 split into lower and upper at n = 3 at full rate, output held throughout."""
    build = current_build()
    lower, upper = lower_upper(build)
    env, session = await array_session(dut, 820, [build.all_blocks], [1], sink_pause=0.0)
    env.sink.hold(True)
    begin = await session.start_checked() + 200
    keys = frame_keys(6, 4, 1)
    await run_keys(session, keys, begin, FRAME_PERIOD)
    split = session.config.copy(blocks=(lower, upper, 0, 0), interval=3, intervals=(3, 0, 0))
    await session.commit(split, at=begin + HALF_PERIOD, subarrays=0b0011)

    # The old record of t = 6 and 7 stays in READOUT on the held port
    await env.until(begin + 3 * FRAME_PERIOD + HALF_PERIOD)
    states = await record_states(env)
    counts = await env.read_counts()
    env.sink.hold(False)
    env.log.info(f"record states with the output held after t = 9: {states}, counters {counts}")
    await session.finish()
    ingest, integration, _ = await check_array(session, exact={"TOKEN_HELD": 0, "FRAME_DROPPED": 0})
    assert [(c.outcome, c.t_c) for c in ingest.commits] == [("done", 8)], [(c.outcome, c.t_c) for c in ingest.commits]
    shapes = [(r.sub, r.index, r.half, r.groups[0].frames) for r in integration.integrations()]
    assert shapes == [(0, 3, 0, 2), (0, 1, 1, 2), (1, 1, 1, 2)], shapes
    assert states[0] == READOUT, f"record 0 not in READOUT while the output was held: {states}"


@cocotb.test()
async def test_mode_change_opposite_halves(dut):
    """Lower at n = 0 and upper at n = 1 to parallel hand at t_c = 2, output held until a frame is dropped."""
    build = current_build()
    lower, upper = lower_upper(build)
    env, session = await array_session(dut, 830, [lower, upper], [0, 1], sink_pause=0.0)
    env.sink.hold(True)
    begin = await session.start_checked() + 200
    keys = frame_keys(0, 9, 1)
    await run_keys(session, keys[:3], begin, FRAME_PERIOD)
    parallel = session.config.copy(mode=PARALLEL)
    await session.commit(parallel, at=begin + FRAME_PERIOD + HALF_PERIOD, subarrays=0)

    # Frames behind the held token are sent back to back, so the slots fill sooner
    await run_keys(session, keys[3:], begin + 3 * FRAME_PERIOD, BACK_TO_BACK)
    await env.until(begin + 3 * FRAME_PERIOD)
    states = await record_states(env)
    held = (await env.read_counts())["TOKEN_HELD"]
    await wait_event(env, "FRAME_DROPPED", 1, 9 * FRAME_PERIOD)
    await env.cycles(DROP_MARGIN)
    env.sink.hold(False)
    await session.finish(limit=600_000)

    dropped = dropped_from_headers(env, keys, 0)
    ingest, integration, seen = await check_array(session, dropped_keys=dropped)
    env.log.info(f"record states at t = 2: {states}; dropped {sorted(dropped)}; TOKEN_HELD {seen['TOKEN_HELD']}")
    assert [(c.outcome, c.t_c) for c in ingest.commits] == [("done", 2)]
    assert held >= 1, f"token of t = 2 not held while both halves read out (record states {states})"
    assert dropped and seen["FRAME_DROPPED"] == len(dropped), f"dropped {sorted(dropped)}, FRAME_DROPPED {seen}"
    assert seen["DROPPED_PKT"] == len(dropped) * build.num_ant
    assert (2, 0) not in dropped, "the held token's own frame was lost"
    modes = {r.config.mode for r in integration.records if r.index >= 2 and r.sub == 0}
    assert modes == {PARALLEL}, modes


# ----------------------------------------------------------------------------
# Saturation and memory errors
# ----------------------------------------------------------------------------
def cross_tile(build, mask):
    table = build.table(FULL)
    for tile in build.member_tiles(FULL, mask):
        rows, cols = table[tile]
        if rows[0] != cols[0]:
            return tile
    raise AssertionError(f"no cross tile in mask 0x{mask:x}")


@cocotb.test()
async def test_saturation_error_one_subarray(dut):
    """Upper subarray saturates, lower takes a write response error; only their own records are marked."""
    build = current_build()
    lower, upper = lower_upper(build)
    env, session = await array_session(dut, 840, [lower, upper], [1, 1])
    regs = env.regs
    await regs.write("IRQ_ENABLE", IRQ_SATURATION | IRQ_MEM_ERROR)
    mode = FULL

    # The first write response of lower's first tile in half 0 errors
    first_lower = build.member_tiles(mode, lower)[0]
    rule = OnceError("write", 0, tile_span(build, env.bases[0], mode, 0, first_lower))
    env.memory.add_error(rule)

    begin = await session.start_checked() + 200
    session.frame(0, 0, begin)
    size = sum(len(build.member_tiles(mode, m)) for m in (lower, upper)) * CHANNELS * CELLS * WORD_BYTES
    await wait_for(env, lambda: env.memory.traffic.total("write", name=0) >= size
                   and env.memory.responses_sent >= size // 512, 4 * FRAME_PERIOD, "first frame written")
    await env.cycles(500)

    # Near-limit words in upper's cross tile, from the second frame's products
    second = env.random_frame()
    contribution = frame_products(build, mode, second, build.all_antennas)
    tile = cross_tile(build, upper)
    flat = contribution[tile].reshape(-1, 2)
    positive = [i for i in range(CHANNELS * CELLS) if flat[i, 0] > 0][:2]
    negative = [i for i in range(CHANNELS * CELLS) if flat[i, 1] < 0][:2]
    for word, component, over in ((positive[0], 0, True), (positive[1], 0, False),
                                  (negative[0], 1, True), (negative[1], 1, False)):
        channel, cell = divmod(word, CELLS)
        value = int(contribution[tile, channel, cell, component])
        poke = (LTA_MAX - value + int(over)) if value > 0 else (LTA_MIN - value - int(over))
        start = tile_span(build, env.bases[0], mode, 0, tile)[0]
        address = start + (channel * CELLS + cell) * WORD_BYTES + 4 * component
        env.memory.write(address, (poke & 0xFFFF_FFFF).to_bytes(4, "little"))
        session.pokes.append(((0, 0), tile, channel, cell, poke if component == 0 else None,
                              poke if component == 1 else None))

    at = env.cycle + 200
    session.frame(1, 0, at, data=second)
    await run_keys(session, frame_keys(2, 2, 1), at, BACK_TO_BACK)
    await session.finish()
    assert rule.used, "no write response reached the error span"
    session.record_errors.append((0, 0, 0))
    _, integration, seen = await check_array(session)

    marks = {(r.sub, r.index): (p.header["saturated"], p.header["error"])
             for r in integration.records for p in env.sink.packets
             if p.header["subarray"] == r.sub and p.header["index"] == r.index}
    env.log.info(f"(saturated, error) per record: {marks}")
    assert marks == {(0, 0): (0, 1), (1, 0): (1, 0), (0, 1): (0, 0), (1, 1): (0, 0)}, marks
    assert seen["MEM_WRITE_ERROR"] == 1 and seen["SATURATION"] >= 1
    irq = await regs.read("IRQ_STATUS")
    assert irq & IRQ_SATURATION and irq & IRQ_MEM_ERROR, f"IRQ_STATUS 0x{irq:x}"


# ----------------------------------------------------------------------------
# Target 2 per record
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_target2_per_record(dut):
    """Lower at n = 0 and upper at n = 1, two groups, one key missing: bytes per subarray and half."""
    build = current_build()
    lower, upper = lower_upper(build)
    env, session = await array_session(dut, 850, [lower, upper], [0, 1], groups=2)
    held = HeldReads(env)
    begin = await session.start_checked() + 200

    # Seven keys back to back would outrun the six slots, so they are paced
    keys = [k for k in frame_keys(1, 4, 2) if k != (2, 1)]
    await run_keys(session, keys, begin, TARGET2_PERIOD)
    await session.finish()
    _, integration, _ = await check_array(session)

    credit, stray = credit_traffic(held.log, build, env.bases, session.config)
    expected = traffic_by_half(integration)
    for (sub, half), values in sorted(expected.items()):
        env.log.info(f"target 2 ({build.name}) subarray {sub} half {half}: (RMW reads, readout reads, writes) "
                     f"{tuple(credit.get((sub, half), [0, 0, 0]))} bytes, model {tuple(values)}")
    assert not stray, f"traffic outside every subarray's tiles: {stray[:4]}"
    assert credit == expected, f"traffic per (subarray, half) {credit}, model {expected}"
    for (sub, half), (rmw, readout, written) in credit.items():
        assert rmw + readout == written, f"subarray {sub} half {half}: reads {rmw + readout}, writes {written}"
    assert len(expected) == 4 and all(sum(v) for v in expected.values())


# ----------------------------------------------------------------------------
# n = 0 at read latency 256
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_n0_latency256(dut):
    """Every block at n = 0, two groups at full rate, read latency 256: no token held, no drop."""
    build = current_build()
    env, session = await array_session(dut, 860, [build.all_blocks], [0], groups=2,
                                       memory_pause=0.05, sink_pause=0.05)
    env.memory.latency_range = FIXED_LATENCY
    begin = await session.start_checked() + 200
    keys = frame_keys(40, 4, 2)
    await run_keys(session, keys, begin, FRAME_PERIOD, spacing=FRAME_PERIOD // build.num_ant)
    await session.finish()
    _, integration, seen = await check_array(session, exact={"TOKEN_HELD": 0, "FRAME_DROPPED": 0})
    assert len(integration.records) == 4
    env.log.info(f"n = 0, latency 256 ({build.name}): TOKEN_HELD {seen['TOKEN_HELD']}, "
                 f"FRAME_DROPPED {seen['FRAME_DROPPED']}, {len(env.sink.packets)} packets exact")


# ----------------------------------------------------------------------------
# Stop and reset in mid-readout
# ----------------------------------------------------------------------------
def three_masks(build):
    blocks = build.num_blocks
    quarter = blocks // 4
    return [mask_of(range(quarter)), mask_of(range(quarter, 2 * quarter)), mask_of(range(2 * quarter, blocks))]


@cocotb.test()
async def test_stop_reset_mid_readout(dut):
    """STOP while three subarrays read out, then reset in mid-readout, then a clean run."""
    build = current_build()
    masks = three_masks(build)
    env, session = await array_session(dut, 870, masks, [0, 1, 0], sink_pause=0.5)
    regs = env.regs
    await regs.write("IRQ_ENABLE", IRQ_STOPPED)
    begin = await session.start_checked() + 200
    await run_keys(session, frame_keys(0, 3, 1), begin, BACK_TO_BACK)
    await env.wait_source()
    await wait_for(env, lambda: len(env.sink.packets) >= 1, 4 * FRAME_PERIOD, "first packet")
    stopped_at = await session.stop()
    states = await record_states(env)
    await env.wait_stopped()
    await env.cycles(200)
    env.log.info(f"STOP at cycle {stopped_at} with record states {states}")
    assert sum(1 for s in states if s) >= 2, f"fewer than two records busy at the STOP: {states}"
    await check_array(session)
    assert await regs.read("IRQ_STATUS") & IRQ_STOPPED, "STOPPED cause not set"

    # Second run, reset while its records are read out
    begin = await session.start_checked() + 200
    await run_keys(session, frame_keys(20, 3, 1), begin, BACK_TO_BACK)
    await env.wait_source()
    await session.stop()
    sent_before = len(env.sink.packets)
    await wait_for(env, lambda: len(env.sink.packets) >= sent_before + 2, 8 * FRAME_PERIOD, "second run packets")
    states = await record_states(env)
    env.log.info(f"reset with record states {states}")
    await env.assert_reset()
    await env.cycles(3)
    await first_cycle_access(env)
    errors = []
    expect(errors, env, await record_states(env) == (0,) * 8, "records not FREE after reset")
    defaults = [build.all_blocks] + [0] * (SUBARRAYS - 1)
    for s in range(SUBARRAYS):
        value = await env.regs.read(f"SUB_CONFIG[{s}]")
        expect(errors, env, value == defaults[s], f"SUB_CONFIG[{s}] 0x{value:x} after reset, 0x{defaults[s]:x}")
        sent = await env.regs.read(f"SUB_SENT[{s}]")
        expect(errors, env, sent == 0, f"SUB_SENT[{s}] {sent} after reset")
    expect(errors, env, await active_subs(env) == defaults, "ACTIVE_SUB not at reset values")

    # Clean run on the same masks after the reset
    env.sink.set_backpressure(0.1)
    clean = ArraySession(env, array_config(build, masks, [0, 1, 0]), close_timeout=LONG_TIMEOUT)
    await clean.configure()
    begin = await clean.start_checked() + 200
    await run_keys(clean, frame_keys(20, 2, 1), begin, BACK_TO_BACK)
    await clean.finish()
    await check_array(clean, loose=("TOKEN_HELD", "STOPPED_PKT"))
    assert not errors, "; ".join(errors)
