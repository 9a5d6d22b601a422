# ============================================================================
# test_top_subarray.py : top-level subarray intervals, masks and refusals
# ============================================================================
"""Top-level tests of subarrays: intervals, masks, skips and commit refusals.

Every test checks each output packet bit-exact against the transaction model,
every event counter, SUB_SENT, the bursts of every record and the record
states after the stop. Test plan (simulated cycles on the large build, small
build in parentheses, as measured by ``dv/run_tests.py --suite 'subarray_*'``):

=================================  =============================================  ========  ================
Test                               Checks                                         Finding   Cycles
=================================  =============================================  ========  ================
test_model_subarrays               Model records against direct sums and the      none      0
                                   tile tables
test_two_intervals                 n = 0 and n = 3 on two halves of the blocks,   19        39,714 (28,404)
                                   records of one half read out while the other
                                   accumulates
test_four_intervals                Four subarrays at n = 0 to 3 (large)           19        38,401
test_four_n0_full_rate             Four subarrays at n = 0 with one group at      none      60,376
                                   full rate: no token held, no frame dropped
                                   (large)
test_parallel_hand_pairs           Parallel-hand subarrays of paired blocks, a    none      26,042 (19,610)
                                   COMMIT with an unpaired block refused
test_commit_refusals               Rules 1 to 6 (3 on the small build only), a    22        39,647 (32,476)
                                   START refused on rule 1, a COMMIT naming only
                                   an empty subarray (m = 0)
test_skipped_tiles                 Block 0 alone, then the last block alone:      none      17,649 (11,201)
                                   records close, engine busy of one tile, zero
                                   operand toggles
=================================  =============================================  ========  ================
"""

import sys
import warnings
from pathlib import Path

import cocotb

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

import numpy as np  # noqa: E402
from hx_model import CELLS, CHANNELS, POLS, TIMES, WEIGHT_PER_FRAME, Build, IntegrationModel, Token  # noqa: E402
from hx_top_config import (  # noqa: E402
    FULL, IRQ_COMMIT_DONE, IRQ_COMMIT_REFUSED, PARALLEL, STATUS_COMMIT_PENDING, STATUS_COMMIT_REFUSED,
)
from subarray_support import (  # noqa: E402
    SUBARRAYS, active_subs, array_config, array_session, check_array, current_build, expect, lower_upper,
    mask_of, record_states,
)
from test_top import base_seed, frame_keys, run_keys  # noqa: E402
from top_flow_support import STAGES, differences, power_monitors, read_event, snapshot  # noqa: E402

LARGE_TESTS = [
    "test_two_intervals", "test_four_intervals", "test_four_n0_full_rate", "test_parallel_hand_pairs",
    "test_commit_refusals", "test_skipped_tiles",
]
SMALL_TESTS = [
    "test_model_subarrays", "test_two_intervals", "test_parallel_hand_pairs", "test_commit_refusals",
    "test_skipped_tiles",
]
TIMEOUT_S = 1800

SUITES = [
    {"name": f"subarray_large_{test[len('test_'):]}", "toplevel": "hx_xeng",
     "filelists": ["rtl/hx_xeng_large.f"], "checkers": True, "timeout_s": TIMEOUT_S,
     "units": ["hx_xeng"], "tests": [test]}
    for test in LARGE_TESTS
] + [
    {"name": "subarray_small", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": TIMEOUT_S, "units": ["hx_xeng"], "tests": SMALL_TESTS},
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "subarray_large_two_intervals":        38,
    "subarray_large_four_n0_full_rate":    36,
    "subarray_large_parallel_hand_pairs":  20,
    "subarray_small":                      40,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

warnings.filterwarnings("ignore", category=DeprecationWarning)

FRAME_PERIOD = 12_288
BACK_TO_BACK = 0
HALF_PERIOD = FRAME_PERIOD // 2
SAMPLES = 256


# ----------------------------------------------------------------------------
# Model
# ----------------------------------------------------------------------------
def model_selfcheck(build, seed=1):
    """Records of the model against direct sums and counts, member tiles against the tile tables."""
    rng = np.random.default_rng(seed)
    lower, upper = lower_upper(build)
    config = array_config(build, [lower, upper], [0, 1], groups=1)
    model = IntegrationModel(build)
    frames = []
    for t in (2, 3):
        samples = rng.integers(-8, 8, size=(build.num_ant, CHANNELS, TIMES, POLS, 2))
        mask = build.all_antennas & ~(1 << int(rng.integers(build.num_ant)))
        frames.append((samples, mask))
        model.token(Token(t, 0, mask, config, samples, epoch=(1,) * SUBARRAYS))
    assert [(r.sub, r.index, r.half) for r in model.records] == [(0, 2, 0), (1, 1, 0), (0, 3, 1)]
    upper_record = model.records[1]
    (_, words, _), (_, weights, _) = model.packets(upper_record)

    # Visibilities and counts summed directly
    total = np.zeros((2 * build.num_ant, 2 * build.num_ant, CHANNELS))
    count = np.zeros((build.num_ant, build.num_ant), dtype=np.int64)
    for samples, mask in frames:
        present = np.array([(mask >> a) & 1 for a in range(build.num_ant)])
        z = (samples[..., 0] + 1j * samples[..., 1]) * present[:, None, None, None]
        x = z.transpose(0, 3, 1, 2).reshape(2 * build.num_ant, CHANNELS, TIMES)
        total = total + np.einsum("ict,jct->ijc", x, np.conj(x))
        count += np.outer(present, present)
    words = words.reshape(len(upper_record.tiles), CHANNELS, CELLS, 2)
    for place, tile in enumerate(upper_record.tiles):
        rows, cols = build.table(FULL)[tile]
        block = total[np.ix_(rows, cols)].transpose(2, 0, 1).reshape(CHANNELS, CELLS)
        assert np.array_equal(words[place, ..., 0], block.real) and np.array_equal(words[place, ..., 1], block.imag)
    squares = weights.reshape(-1, 8, 8)
    pairs = build.block_pairs(upper)
    assert len(squares) == len(pairs)
    for (bi, bj), square in zip(pairs, squares):
        assert np.array_equal(square, WEIGHT_PER_FRAME * count[8 * bi:8 * bi + 8, 8 * bj:8 * bj + 8])

    # Member tiles of every mask
    for mode in (FULL, PARALLEL):
        table = build.table(mode)
        for mask in range(1, build.all_blocks + 1):
            tiles = build.member_tiles(mode, mask)
            antennas = {a for b in range(8) if (mask >> b) & 1 for a in range(8 * b, 8 * b + 8)}
            for k, (rows, cols) in enumerate(table):
                inside = {int(v) // POLS for v in rows} | {int(v) // POLS for v in cols}
                assert (k in tiles) == inside.issubset(antennas), (mode, mask, k)
    return True


@cocotb.test()
async def test_model_subarrays(dut):
    """Subarray records of the model against direct complex sums and the tile tables of both builds."""
    for name in ("small", "large"):
        assert model_selfcheck(Build(name), base_seed())


# ----------------------------------------------------------------------------
# Intervals
# ----------------------------------------------------------------------------
async def watch_records(env, packets, seen, poll=128):
    """Record states sampled until the source is idle and packets are out, each distinct vector added to seen."""
    while env.source.busy or len(env.sink.packets) < packets:
        seen.add(tuple(await record_states(env)))
        await env.cycles(poll)


@cocotb.test()
async def test_two_intervals(dut):
    """n = 0 and n = 3 on the two halves of the blocks, t = 6 to 9 back to back."""
    env, session = await array_session(dut, 700, lower_upper(current_build()), [0, 3])
    begin = await session.start_checked() + 200
    await run_keys(session, frame_keys(6, 4, 1), begin, BACK_TO_BACK)
    # Sampled until the records of t = 6 and 7 are sent
    seen = set()
    await watch_records(env, 4, seen)
    await session.finish()
    _, integration, _ = await check_array(session)

    shapes = [(r.sub, r.index, r.half, r.groups[0].frames) for r in integration.integrations()]
    assert shapes == [(0, 6, 0, 1), (0, 7, 1, 1), (1, 0, 0, 2), (0, 8, 0, 1), (0, 9, 1, 1), (1, 1, 1, 2)], shapes

    # Record 0 read out while record 2 (subarray 1, same half) accumulates
    beside = [s for s in seen if s[0] in (2, 3) and s[2] == 1]
    env.log.info(f"record state vectors seen: {sorted(seen)}")
    assert beside, "no sample with subarray 0 closing or in readout beside subarray 1 accumulating in half 0"


@cocotb.test()
async def test_four_intervals(dut):
    """Four subarrays of two blocks each at n = 0, 1, 2 and 3, t = 6 to 9 back to back."""
    masks = [mask_of((2 * s, 2 * s + 1)) for s in range(4)]
    env, session = await array_session(dut, 710, masks, [0, 1, 2, 3])
    begin = await session.start_checked() + 200
    await run_keys(session, frame_keys(6, 4, 1), begin, BACK_TO_BACK)
    await session.finish()
    _, integration, _ = await check_array(session)
    indices = sorted((r.sub, r.index, r.groups[0].frames) for r in integration.records)
    assert indices == [(0, 6, 1), (0, 7, 1), (0, 8, 1), (0, 9, 1), (1, 3, 2), (1, 4, 2), (2, 1, 2), (2, 2, 2),
                       (3, 0, 2), (3, 1, 2)], indices


@cocotb.test()
async def test_four_n0_full_rate(dut):
    """Four subarrays at n = 0 with one group at full rate: no token held, no frame dropped."""
    masks = [mask_of((2 * s, 2 * s + 1)) for s in range(4)]
    env, session = await array_session(dut, 720, masks, [0, 0, 0, 0], memory_pause=0.05, sink_pause=0.05)
    build = env.build
    begin = await session.start_checked() + 200
    count = 4
    await run_keys(session, frame_keys(100, count, 1), begin, FRAME_PERIOD, spacing=FRAME_PERIOD // build.num_ant)
    await session.finish()
    _, integration, seen = await check_array(session, exact={"TOKEN_HELD": 0, "FRAME_DROPPED": 0})
    assert len(integration.records) == 4 * count
    env.log.info(f"four subarrays at n = 0, full rate: TOKEN_HELD {seen['TOKEN_HELD']}, "
                 f"FRAME_DROPPED {seen['FRAME_DROPPED']}, {len(env.sink.packets)} packets")


# ----------------------------------------------------------------------------
# Parallel hand
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_parallel_hand_pairs(dut):
    """Parallel hand on paired blocks at n = 0 and 1; a COMMIT that splits a pair is refused."""
    build = current_build()
    lower, upper = lower_upper(build)
    env, session = await array_session(dut, 730, [lower, upper], [0, 1], mode=PARALLEL)
    regs = env.regs
    await regs.write("IRQ_ENABLE", IRQ_COMMIT_REFUSED)
    begin = await session.start_checked() + 200
    await run_keys(session, frame_keys(2, 4, 1), begin, BACK_TO_BACK)
    for s, mask in enumerate((lower, upper)):
        assert build.member_tiles(PARALLEL, mask), f"subarray {s} holds no parallel-hand tile"

    # The top block of subarray 0 leaves it, so its pair is split
    unpaired = session.config.copy(blocks=(lower & ~(1 << (build.num_blocks // 2 - 1)), upper, 0, 0))
    before = await active_subs(env)
    cycle, status = await session.commit(unpaired, at=begin + HALF_PERIOD, subarrays=0b0001)
    errors = []
    expect(errors, env, status & STATUS_COMMIT_REFUSED and not status & STATUS_COMMIT_PENDING,
           f"unpaired COMMIT: STATUS 0x{status:x}, COMMIT_REFUSED expected without COMMIT_PENDING")
    expect(errors, env, await read_event(env, "COMMIT_REFUSED") == 1, "event 26 not counted once")
    expect(errors, env, await regs.read("IRQ_STATUS") & IRQ_COMMIT_REFUSED, "no COMMIT_REFUSED cause")
    expect(errors, env, int(dut.irq.value) == 1, "irq low with COMMIT_REFUSED enabled and set")
    expect(errors, env, await active_subs(env) == before, "a refused COMMIT changed ACTIVE_SUB")
    await session.write_shadow(session.config)
    await session.finish()
    ingest, _, _ = await check_array(session)
    assert [c.outcome for c in ingest.commits] == ["refused"] and ingest.commits[0].rules == (2,), (
        [(c.outcome, c.rules) for c in ingest.commits])
    assert not errors, "; ".join(errors)


# ----------------------------------------------------------------------------
# Refusals
# ----------------------------------------------------------------------------
async def refused_check(env, session, label, before, errors, count):
    regs = env.regs
    status = await regs.read("STATUS")
    expect(errors, env, status & STATUS_COMMIT_REFUSED, f"{label}: STATUS 0x{status:x} without COMMIT_REFUSED")
    expect(errors, env, not status & STATUS_COMMIT_PENDING, f"{label}: COMMIT_PENDING set")
    seen = await read_event(env, "COMMIT_REFUSED")
    expect(errors, env, seen == count, f"{label}: event 26 reads {seen}, expected {count}")
    irq = await regs.read("IRQ_STATUS")
    expect(errors, env, irq & IRQ_COMMIT_REFUSED, f"{label}: IRQ_STATUS 0x{irq:x} without COMMIT_REFUSED")
    expect(errors, env, not irq & IRQ_COMMIT_DONE, f"{label}: COMMIT_DONE set by a refused write")
    expect(errors, env, int(env.dut.irq.value) == 1, f"{label}: irq low with the cause enabled")
    now = await registers_in_force(env)
    expect(errors, env, now == before, f"{label}: configuration in force changed from {before} to {now}")
    await regs.write("IRQ_STATUS", IRQ_COMMIT_REFUSED)
    await env.cycles(4)
    expect(errors, env, int(env.dut.irq.value) == 0, f"{label}: irq high after the cause was cleared")


async def registers_in_force(env):
    regs = env.regs
    values = [await regs.read("ACTIVE_CONFIG"), await regs.read("ACTIVE_ANT_LO"), await regs.read("ACTIVE_ANT_HI")]
    return values + await active_subs(env)


@cocotb.test()
async def test_commit_refusals(dut):
    """Rules 1 to 6 of the COMMIT, a START refused on rule 1, and a COMMIT naming only an empty subarray."""
    build = current_build()
    blocks = build.num_blocks
    lower, upper = lower_upper(build)

    # Subarray 1 stops one block short, so the last block is in no subarray
    spare = blocks - 1
    sub1 = upper & ~(1 << spare)
    env, session = await array_session(dut, 740, [lower, sub1], [0, 1])
    regs = env.regs
    await regs.write("IRQ_ENABLE", IRQ_COMMIT_REFUSED | IRQ_COMMIT_DONE)
    good = session.config
    errors = []
    refused = 0

    # START with overlapping shadow masks
    overlap = good.copy(blocks=(lower, sub1, 1, 0))
    await session.start(overlap)
    await env.cycles(20)
    refused += 1
    status = await regs.read("STATUS")
    expect(errors, env, status & 0x3 == 0, f"START on overlapping masks left STATUS 0x{status:x}")
    await refused_check(env, session, "START rule 1", await registers_in_force(env), errors, refused)
    await session.start_checked(good)
    expect(errors, env, not await regs.read("STATUS") & STATUS_COMMIT_REFUSED,
           "accepted START did not clear COMMIT_REFUSED")

    # One COMMIT per rule, before any frame opens
    before = await registers_in_force(env)
    other = 0xFF << (8 * spare)
    cases = [
        ("rule 1", good.copy(blocks=(lower, sub1, 1, 0)), 0b0100, [1]),
        ("rule 2", good.copy(mode=PARALLEL, blocks=(lower, 1 << (blocks // 2), 0, 0)), 0b0011, [2]),
        ("rule 4", good.copy(blocks=(0, 0, 0, 0)), 0, [4]),
        ("rule 5", good.copy(groups=2), 0b0001, [5]),
        ("rule 6", good.copy(enable=good.enable & ~(1 << (8 * (blocks // 2)))), 0b0001, [6]),
    ]
    if blocks < 8:
        cases.insert(2, ("rule 3", good.copy(blocks=(lower, sub1, 1 << blocks, 0)), 0b0100, [3]))
    for label, shadow, named, rules in cases:
        await session.commit(shadow, subarrays=named)
        refused += 1
        await refused_check(env, session, f"COMMIT {label}", before, errors, refused)

    # A COMMIT naming only subarray 3 changes the enable of the spare block at once
    await session.write_shadow(good)
    begin = env.cycle + 200
    await run_keys(session, frame_keys(2, 3, 1), begin, FRAME_PERIOD)
    empty_named = good.copy(enable=good.enable & ~other)
    await session.commit(empty_named, at=begin + HALF_PERIOD, subarrays=0b1000)
    pending = await regs.read("STATUS") & STATUS_COMMIT_PENDING
    expect(errors, env, pending, "COMMIT naming subarray 3 after a frame opened is not pending")
    await env.until(begin + FRAME_PERIOD + HALF_PERIOD)
    expect(errors, env, await regs.read("ACTIVE_ANT_HI" if build.num_ant > 32 else "ACTIVE_ANT_LO")
           == ((empty_named.enable >> 32) if build.num_ant > 32 else empty_named.enable),
           "ACTIVE_ANT does not show the enable of the spare block cleared after t = 3")
    expect(errors, env, await regs.read("IRQ_STATUS") & IRQ_COMMIT_DONE, "no COMMIT_DONE after t = 3")
    expect(errors, env, not await regs.read("STATUS") & STATUS_COMMIT_REFUSED,
           "accepted COMMIT did not clear COMMIT_REFUSED")
    await session.finish()
    ingest, integration, seen = await check_array(session)

    outcomes = [(c.outcome, list(c.rules)) for c in ingest.commits]
    planned = [("refused", rules) for _, _, _, rules in cases] + [("done", [])]
    assert outcomes == planned, f"model resolved the commits as {outcomes}, the test planned {planned}"
    assert ingest.commits[-1].t_c == 3, f"t_c {ingest.commits[-1].t_c}, m = 0 gives 3"
    spare_packets = [p for p in session.packets if p.antenna // 8 == spare]
    assert [p.outcome for p in spare_packets if p.t == 3] == ["BAD_ANTENNA"] * 8
    frames = sorted((r.sub, r.index, r.groups[0].frames) for r in integration.records)
    assert frames == [(0, 2, 1), (0, 3, 1), (0, 4, 1), (1, 1, 2), (1, 2, 1)], frames
    assert seen["COMMIT_REFUSED"] == refused
    assert not errors, "; ".join(errors)


# ----------------------------------------------------------------------------
# Skipped tiles
# ----------------------------------------------------------------------------
async def busy_counts(env):
    return [await env.regs.read(f"ENGINE_BUSY[{k}]") for k in range(env.build.num_eng)]


@cocotb.test()
async def test_skipped_tiles(dut):
    """Block 0 alone, then the last block alone: one tile per frame, skipped engines quiet."""
    build = current_build()
    last = build.num_blocks - 1
    env, session = await array_session(dut, 750, [1], [0])
    monitors = power_monitors(dut, build.num_eng)
    errors = []
    count = 3
    for label, mask, first_t in (("block 0", 1, 10), ("last block", 1 << last, 20)):
        config = session.config.copy(blocks=(mask, 0, 0, 0))
        tiles = build.member_tiles(FULL, mask)
        assert len(tiles) == 1 and (mask != 1 or tiles == [0]) and (mask == 1 or tiles == [build.tiles[FULL] - 1])
        busy = await busy_counts(env)
        before = snapshot(monitors)
        begin = await session.start_checked(config) + 200
        await run_keys(session, frame_keys(first_t, count, 1), begin, BACK_TO_BACK)
        await session.finish()
        after = snapshot(monitors)
        spent = [b - a for a, b in zip(busy, await busy_counts(env))]
        deltas = differences(before, after)
        units = count * 4 * SAMPLES
        env.log.info(f"{label}: ENGINE_BUSY deltas {spent}, monitors {deltas}")
        expect(errors, env, sum(spent) == units, f"{label}: engine busy {spent}, one tile per frame gives {units}")
        expect(errors, env, sum(1 for s in spent if s) == 1, f"{label}: busy on engines {spent}, one tile expected")
        for engine, delta in enumerate(deltas):
            expect(errors, env, delta["quiet_toggles"] == 0,
                   f"{label}: engine {engine} toggled its operands {delta['quiet_toggles']} times while idle")
        for stage in STAGES:
            on = sum(d[f"{stage}_on"] for d in deltas)
            expect(errors, env, on == units, f"{label}: {stage} enables {on} cycles, one per sample gives {units}")
    await check_array(session)
    assert not errors, "; ".join(errors)
