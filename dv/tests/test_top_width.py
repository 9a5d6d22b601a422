# ============================================================================
# test_top_width.py : top-level tests of 8-bit samples
# ============================================================================

import math
import sys
import warnings
from pathlib import Path

import cocotb
import numpy as np

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from hx_model import CELLS, CHANNELS, LTA_MAX, LTA_MIN, SAT, TIMES, frame_products  # noqa: E402
from hx_packets import DEFS  # noqa: E402
from hx_regs import IRQ_BITS  # noqa: E402
from hx_top_config import (  # noqa: E402
    FRAME_PERIOD8, PARALLEL, ConfigSession, check_all, full_rate_spacing, new_env, random_samples,
)
from test_top import check_traffic, frame_keys  # noqa: E402

# An 8-bit frame keeps a large-build engine busy for 36,864 cycles, and the
# large build simulates about a thousand cycles a second, so the large-build
# tests are split three ways with target 1 alone in its own suite.
LARGE_SHARES = [
    ["test_width8_full", "test_width8_parallel", "test_width8_worst_case"],
    ["test_width8_target2", "test_width8_saturation"],
    ["test_width8_target1"],
]

# Target 1 alone runs about 290,000 cycles
LARGE_TIMEOUTS_S = (1500, 1500, 2400)

SUITES = [
    {"name": f"width_large_{share}", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_large.f"],
     "checkers": True, "timeout_s": timeout, "units": ["hx_xeng"], "tests": tests}
    for share, tests, timeout in zip("abc", LARGE_SHARES, LARGE_TIMEOUTS_S)
] + [
    {"name": "width_small", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": 2400, "units": ["hx_xeng"]},
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "width_large_a": 221,
    "width_large_b": 158,
    "width_large_c": 286,
    "width_small":   266,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

warnings.filterwarnings("ignore", category=DeprecationWarning)

WATCHDOG8 = 800_000

# A frame spread over its 49,152-cycle period must not time out while it arrives
CLOSE_TIMEOUT8 = 60_000
TARGET1_WATCHDOG = 900_000

# Four 8-bit periods are 196,608 cycles, twice the window of the 4-bit
# target 1 tests
TARGET1_PERIODS8 = 4


def config8(env, groups=1, interval=0, mode=None):
    config = env.full_config(groups=groups, interval=interval)
    config.bits = 8
    if mode is not None:
        config.mode = mode
    return config


async def width_session(dut, offset, config_changes, watchdog=WATCHDOG8, **env_args):
    env = await new_env(dut, offset, watchdog=watchdog, **env_args)
    session = ConfigSession(env, config8(env, **config_changes), close_timeout=CLOSE_TIMEOUT8)
    await session.configure()
    begin = await session.start_checked() + 200
    return env, session, begin


# ----------------------------------------------------------------------------
# Random data
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_width8_full(dut):
    """Full polarization at 8 bits, -128 in both components, one full integration of one frame."""
    env, session, begin = await width_session(dut, 200, dict(groups=1, interval=0))
    session.frames_at_rate(frame_keys(6, 1, 1), begin, period=0, spacing=0)
    await session.finish()
    _, integration, _ = await check_all(session)
    assert [i.groups[0].frames for i in integration.integrations()] == [1]
    extremes = sum(int((s == -128).sum()) for s in session.frames.values())
    assert extremes, "no -128 component in the stimulus"


@cocotb.test()
async def test_width8_parallel(dut):
    """Parallel hand at 8 bits, one group, one full integration."""
    env, session, begin = await width_session(dut, 201, dict(groups=1, interval=1, mode=PARALLEL))
    session.frames_at_rate(frame_keys(10, 2, 1), begin, period=0, spacing=0)
    await session.finish()
    _, integration, _ = await check_all(session)
    assert [g.frames for g in integration.integrations()[0].groups] == [2]


@cocotb.test()
async def test_width8_worst_case(dut):
    """Every sample -128 - j128, then odd antennas at -128 + j127: accumulator extremes."""
    env, session, begin = await width_session(dut, 202, dict(groups=1, interval=0))
    build = env.build
    worst = np.full((build.num_ant, CHANNELS, TIMES, 2, 2), -128, dtype=np.int64)
    turned = worst.copy()
    turned[1::2, ..., 1] = 127
    session.frame(2, 0, begin, data=worst)
    session.frame(3, 0, begin, data=turned)

    # The stimulus must reach 2^23 in every real part and +-8,355,840 in imaginary parts
    first = frame_products(build, session.config.mode, worst, build.all_antennas)
    second = frame_products(build, session.config.mode, turned, build.all_antennas)
    assert (first[..., 0] == 1 << 23).all()
    assert second[..., 1].max() == 255 * 128 * TIMES and second[..., 1].min() == -255 * 128 * TIMES

    await session.finish()
    await check_all(session)


# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_width8_target1(dut):
    """Target 1 at 8 bits: one frame per 49,152 cycles, busy within 3 points of the load over 4 periods."""
    env, session, begin = await width_session(dut, 210, dict(groups=1, interval=2),
                                              watchdog=TARGET1_WATCHDOG, memory_pause=0.05,
                                              sink_pause=0.05)
    build = env.build
    regs = env.regs
    env.memory.latency_range = (32, 256)
    spacing = full_rate_spacing(build, 8)
    session.frames_at_rate(frame_keys(400, TARGET1_PERIODS8 + 1, 1), begin)

    first_close = begin + FRAME_PERIOD8 - spacing + DEFS["HX_PAYLOAD8_BEATS"] + 64
    await env.until(first_close)
    cycles0 = await regs.read("CYCLES")
    busy0 = [await regs.read(f"ENGINE_BUSY[{k}]") for k in range(build.num_eng)]
    await env.until(first_close + TARGET1_PERIODS8 * FRAME_PERIOD8)
    cycles1 = await regs.read("CYCLES")
    busy1 = [await regs.read(f"ENGINE_BUSY[{k}]") for k in range(build.num_eng)]
    await session.finish()
    await check_all(session)

    rounds = math.ceil(build.tiles[DEFS["HX_MODE_FULL"]] / build.num_eng)
    passes = DEFS["HX_PASSES_8BIT"]
    target = 100.0 * rounds * CHANNELS * TIMES * passes / FRAME_PERIOD8
    window = cycles1 - cycles0
    figures = [100.0 * (b1 - b0) / window for b0, b1 in zip(busy0, busy1)]
    env.log.info(f"target 1 at 8 bits ({build.name}): engine busy "
                 f"{', '.join(f'{f:.2f}%' for f in figures)} over {window} cycles, load {target:.1f}%")
    counts = await env.read_counts()
    assert counts["FRAME_DROPPED"] == 0 and counts["LATE"] == 0, counts
    assert env.tready_low == 0
    for engine, figure in enumerate(figures):
        assert abs(figure - target) <= 3.0, f"engine {engine} busy {figure:.2f}%, load {target:.1f}%"


@cocotb.test()
async def test_width8_target2(dut):
    """Target 2 at 8 bits: 8 bytes each way per cell, channel and accepted frame."""
    env, session, begin = await width_session(dut, 211, dict(groups=2, interval=1))
    keys = [k for k in frame_keys(2, 2, 2) if k != (3, 1)]
    session.frames_at_rate(keys, begin, period=0, spacing=0)
    await session.finish()
    _, integration, _ = await check_all(session)

    check_traffic(env, integration, "target 2 at 8 bits")


# ----------------------------------------------------------------------------
# Saturation
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_width8_saturation(dut):
    """Interval 10 at 8 bits: near-limit words after the first frame, both signs, sticky."""
    env, session, begin = await width_session(dut, 220, dict(groups=1, interval=10))
    build = env.build
    mode = session.config.mode
    tiles = build.tiles[mode]
    await env.regs.write("IRQ_ENABLE", 1 << IRQ_BITS["SATURATION"])
    first_t = 5 << 10
    first_key = (first_t, 0)
    session.frame(*first_key, begin)
    await env.wait_source()
    size = build.group_bytes(mode)
    waited = 0
    while env.memory.traffic.total("write", name=0) < size or env.memory.responses_sent < size // 512:
        waited += 256
        assert waited < 2 * FRAME_PERIOD8, "first frame not written to memory"
        await env.cycles(256)
    await env.cycles(500)

    # The third frame is the second with imaginary parts negated, so every
    # saturated component gets a positive addend that would pull a wrapped
    # or cleared value back into range.
    second = random_samples(env.rng, build, 8, extremes=False)
    second[second == -128] = -127
    third = second.copy()
    third[..., 1] = -third[..., 1]
    contribution = frame_products(build, mode, second, build.all_antennas)
    following = frame_products(build, mode, third, build.all_antennas)

    cross_tile = 1
    per_tile = CELLS * CHANNELS
    flat = contribution.reshape(-1, 2)[cross_tile * per_tile:(cross_tile + 1) * per_tile]
    positive = [i for i in range(per_tile) if flat[i, 0] > 0]
    negative = [i for i in range(per_tile) if flat[i, 1] < 0]
    choices = []
    for word, component, over in ((positive[0], 0, True), (positive[1], 0, False),
                                  (negative[0], 1, True), (negative[1], 1, False)):
        channel, cell = divmod(word, CELLS)
        value = int(contribution[cross_tile, channel, cell, component])
        if value > 0:
            poke = LTA_MAX - value + (1 if over else 0)
        else:
            poke = LTA_MIN - value - (1 if over else 0)
        choices.append((cross_tile, channel, cell, component, poke, over))
    diagonal = build.diagonal_tiles(mode)[0]
    auto_cell = 5 * DEFS["HX_TILE_DIM"] + 5
    value = int(contribution[diagonal, 0, auto_cell, 0])
    choices.append((diagonal, 0, auto_cell, 0, LTA_MAX - value + 1, True))

    # Two more real parts end the integration exactly on 2^31 - 1 and one past it
    limit_words = []
    for word, past in ((positive[2], 0), (positive[3], 1)):
        channel, cell = divmod(word, CELLS)
        total = int(contribution[cross_tile, channel, cell, 0]) + int(following[cross_tile, channel, cell, 0])
        choices.append((cross_tile, channel, cell, 0, LTA_MAX - total + past, bool(past)))
        limit_words.append((cross_tile, channel, cell, past))

    pokes = []
    for tile, channel, cell, component, poke, _ in choices:
        row, col = divmod(cell, DEFS["HX_TILE_DIM"])
        address = build.word_address(env.bases[0], tiles, 0, tile, channel, row, col) + 4 * component
        env.memory.write(address, (poke & 0xFFFF_FFFF).to_bytes(4, "little"))
        pokes.append((first_key, tile, channel, cell, poke if component == 0 else None,
                       poke if component == 1 else None))

    second_at = env.cycle + 200
    session.frame(first_t + 1, 0, second_at, data=second)
    session.frame(first_t + 2, 0, second_at, data=third)
    await session.finish()
    _, integration, seen = await check_all(session, pokes=pokes, diagonal=False)

    # The exact negative limit must survive the second frame and leave it on the third
    words = integration.integrations()[0].groups[0].words
    for tile, channel, cell, component, _, over in choices:
        expected = int(words[tile, channel, cell, component])
        if over:
            assert expected == SAT, "stimulus does not saturate"
            assert following[tile, channel, cell, component] > 0, "third frame would not expose a wrap"
    tile, channel, cell, component, _, _ = choices[3]
    assert words[tile, channel, cell, component] == LTA_MIN + following[tile, channel, cell, component]
    for tile, channel, cell, past in limit_words:
        assert words[tile, channel, cell, 0] == (SAT if past else LTA_MAX), "stimulus misses the positive limit"
    assert seen["SATURATION"] >= 2, seen["SATURATION"]
    header = env.sink.packets[0].header
    assert header["saturated"] == 1 and header["frames"] == 3 and header["partial"] == 1
    assert await env.regs.read("IRQ_STATUS") & (1 << IRQ_BITS["SATURATION"])
