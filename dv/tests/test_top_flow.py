# ============================================================================
# test_top_flow.py : top-level flow control, clock gating and backpressure
# ============================================================================

import math
import sys
import warnings
from pathlib import Path

import cocotb

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from hx_model import CHANNELS  # noqa: E402
from hx_packets import DEFS  # noqa: E402
from hx_regs import IRQ_BITS  # noqa: E402
from test_top import Session, check_all, frame_keys  # noqa: E402
from top_flow_support import (  # noqa: E402
    differences, hold_channels, hold_responses, power_monitors, powered_env, read_event, snapshot,
    target1_errors, target3_errors,
)

LARGE_SHARES = [
    ["test_target3_parallel_hand"],
    ["test_target1_latency256_n0", "test_target1_latency256_n2"],
    ["test_memory_backpressure"],
]

SUITES = [
    {"name": f"top_flow_large_{share}", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_large.f"],
     "checkers": True, "timeout_s": 1800, "units": ["hx_xeng"], "tests": tests}
    for share, tests in zip("abc", LARGE_SHARES)
] + [
    {"name": "top_flow_small", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": 1800, "units": ["hx_xeng"]},
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "top_flow_large_a":  25,
    "top_flow_large_b": 202,
    "top_flow_large_c": 123,
    "top_flow_small":    78,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

warnings.filterwarnings("ignore", category=DeprecationWarning)

FRAME_PERIOD = 12_288
SAMPLES = DEFS["HX_TIMES_PER_FRAME"]
PAYLOAD_BEATS = DEFS["HX_PAYLOAD4_BEATS"]
FIXED_LATENCY = (256, 256)
IDLE_LEAD = 1_000
BACKPRESSURE_WATCHDOG = 900_000

# Measurement windows in frame periods. Both ends of the target 3 window lie
# in idle time, so its enable counts are whole frames at any length. At n = 2
# the target 1 window must still hold the readout of the first integration.
TARGET3_PERIODS = 2
TARGET1_PERIODS = {0: 2, 2: 5}


def spread(build):
    return FRAME_PERIOD // build.num_ant


def rounds(build, mode):
    return math.ceil(build.tiles[mode] / build.num_eng)


# ----------------------------------------------------------------------------
# Target 3
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_target3_parallel_hand(dut):
    """Target 3: parallel hand at full rate, two antennas missing, stage enables and quiet operands."""
    env = await powered_env(dut, 500, memory_pause=0.05, sink_pause=0.05)
    build = env.build
    monitors = power_monitors(dut, build.num_eng)
    mode = DEFS["HX_MODE_PARALLEL"]
    config = env.full_config(groups=1, interval=2)
    config.mode = mode
    missing = (5, build.num_ant - 3)
    present = [a for a in range(build.num_ant) if a not in missing]
    spacing = spread(build)

    # A frame with missing antennas closes by its timeout, placed halfway
    # between its last packet and the next frame's first.
    last_end = (len(present) - 1) * spacing + PAYLOAD_BEATS
    close_timeout = (last_end + FRAME_PERIOD) // 2
    session = Session(env, config, close_timeout=close_timeout)
    await session.configure()
    begin = await session.start() + 200
    # From t = 402 the frames close a partial integration in region 0 and open region 1
    count = TARGET3_PERIODS + 1
    for index, (t, group) in enumerate(frame_keys(402, count, 1)):
        session.frame(t, group, begin + index * FRAME_PERIOD, antennas=present, spacing=spacing)

    # Window of whole frame periods, both ends in the idle time before a frame closes
    window_start = begin + FRAME_PERIOD + close_timeout - IDLE_LEAD
    window = TARGET3_PERIODS * FRAME_PERIOD
    await env.until(window_start)
    before = snapshot(monitors)
    await env.until(window_start + window)
    after = snapshot(monitors)
    await session.finish()
    await check_all(session)

    deltas = differences(before, after)
    load = TARGET3_PERIODS * rounds(build, mode) * CHANNELS * SAMPLES
    errors, lowest, toggles = target3_errors(deltas, window, load, log=env.log.info)
    env.log.info(f"TARGET 3 ({build.name}): lowest clock-enable low fraction {100 * lowest[0]:.2f}% "
                 f"(engine {lowest[1]}, {lowest[2]} stage), multiplier operand toggles in idle or flagged "
                 f"cycles {toggles}, over {window} cycles in parallel hand at one frame per "
                 f"{FRAME_PERIOD} cycles with antennas {missing[0]} and {missing[1]} missing")
    for text in errors:
        env.log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# ----------------------------------------------------------------------------
# Target 1 at a fixed read latency of 256 cycles
# ----------------------------------------------------------------------------
async def target1_fixed_latency(dut, interval, offset):
    env = await powered_env(dut, offset, memory_pause=0.05, sink_pause=0.05)
    build = env.build
    regs = env.regs
    env.memory.latency_range = FIXED_LATENCY
    session = Session(env, env.full_config(groups=1, interval=interval))
    await session.configure()
    begin = await session.start() + 200
    spacing = spread(build)
    periods = TARGET1_PERIODS[interval]
    count = periods + 1
    for index, (t, group) in enumerate(frame_keys(400, count, 1)):
        session.frame(t, group, begin + index * FRAME_PERIOD, spacing=spacing)

    first_close = begin + FRAME_PERIOD - spacing + PAYLOAD_BEATS + 64
    await env.until(first_close)
    cycles0 = await regs.read("CYCLES")
    busy0 = [await regs.read(f"ENGINE_BUSY[{k}]") for k in range(build.num_eng)]
    await env.until(first_close + periods * FRAME_PERIOD)
    cycles1 = await regs.read("CYCLES")
    busy1 = [await regs.read(f"ENGINE_BUSY[{k}]") for k in range(build.num_eng)]
    await session.finish()
    await check_all(session)

    mode = DEFS["HX_MODE_FULL"]
    target = 100.0 * rounds(build, mode) * CHANNELS * SAMPLES / FRAME_PERIOD
    window = cycles1 - cycles0
    figures = [100.0 * (b1 - b0) / window for b0, b1 in zip(busy0, busy1)]
    counts = await env.read_counts()
    env.log.info(f"TARGET 1 ({build.name}, n = {interval}, read latency 256): engine busy "
                 f"{', '.join(f'{f:.2f}%' for f in figures)} over {window} cycles, computed load {target:.1f}%, "
                 f"dropped {counts['FRAME_DROPPED']}, late {counts['LATE']}, tready low {env.tready_low}")
    errors = target1_errors(env, counts, count, figures, target)
    for text in errors:
        env.log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


@cocotb.test()
async def test_target1_latency256_n0(dut):
    """Target 1 at read latency 256, n = 0: every readout runs beside accumulation."""
    await target1_fixed_latency(dut, 0, 510)


@cocotb.test()
async def test_target1_latency256_n2(dut):
    """Target 1 at read latency 256, n = 2."""
    await target1_fixed_latency(dut, 2, 520)


# ----------------------------------------------------------------------------
# Memory backpressure
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_memory_backpressure(dut):
    """AW and W held for long stretches and B held at full input rate: drops counted, nothing leaks."""
    env = await powered_env(dut, 530, memory_pause=0.0, sink_pause=0.05, watchdog=BACKPRESSURE_WATCHDOG)
    build = env.build
    env.memory.latency_range = FIXED_LATENCY
    spacing = spread(build)

    # A dropped frame never completes and closes when a third frame arrives.
    # Its timeout is set past that, at an offset that keeps 64 cycles clear
    # of every packet edge, so that the close is decided by the window alone.
    close_timeout = 2 * FRAME_PERIOD + 5_488
    session = Session(env, env.full_config(groups=2, interval=0), close_timeout=close_timeout)
    await session.configure()
    begin = await session.start() + 200
    held_frames = 8
    settle_frames = 2
    total = 12
    keys = frame_keys(300, total // 2, 2)
    for index, (t, group) in enumerate(keys):
        session.frame(t, group, begin + index * FRAME_PERIOD, spacing=spacing)

    release = begin + held_frames * FRAME_PERIOD
    write_channels = (env.memory.aw_channel, env.memory.w_channel)
    holds = cocotb.start_soon(hold_channels(env, write_channels, 20_000, 300, release))
    held_b = cocotb.start_soon(hold_responses(env, begin + 3 * FRAME_PERIOD, begin + 6 * FRAME_PERIOD))
    await env.until(release)
    await holds
    await held_b
    released_dropped = await read_event(env, "FRAME_DROPPED")
    settled = begin + (held_frames + settle_frames) * FRAME_PERIOD - IDLE_LEAD
    await env.until(settled)
    settled_dropped = await read_event(env, "FRAME_DROPPED")
    await env.wait_source()
    await env.cycles(2_000)
    final_dropped = await read_event(env, "FRAME_DROPPED")
    await session.finish(limit=400_000)

    # Drops are read from the headers, where a dropped frame shows as FRAMES 0
    accepted = {(p.header["index"], p.header["group"]) for p in env.sink.packets
                if p.is_data and p.header["frames"]}
    dropped = {key for key in keys if key not in accepted}
    env.log.info(f"memory backpressure ({build.name}): dropped {sorted(dropped)}; FRAME_DROPPED "
                 f"{released_dropped} at release, {settled_dropped} after {settle_frames} periods, "
                 f"{final_dropped} at the end")
    _, _, seen = await check_all(session, dropped_keys=dropped)

    errors = []
    if not dropped:
        errors.append("the held write channels dropped no frame")
    settled_index = held_frames + settle_frames
    late_drops = [key for key in dropped if keys.index(key) >= settled_index]
    if late_drops or final_dropped != settled_dropped:
        errors.append(f"frames dropped after the backpressure ended: {late_drops}, FRAME_DROPPED "
                      f"{settled_dropped} then {final_dropped}")
    if seen["DROPPED_PKT"] != len(dropped) * build.num_ant:
        errors.append(f"DROPPED_PKT {seen['DROPPED_PKT']}, expected {len(dropped) * build.num_ant}")
    status = await env.regs.status()
    if status.regions != (DEFS["HX_REGION_FREE"], DEFS["HX_REGION_FREE"]):
        errors.append(f"region states {status.regions} after the stop, both must be FREE")
    irq = await env.regs.read("IRQ_STATUS")
    if not irq & (1 << IRQ_BITS["STOPPED"]):
        errors.append(f"IRQ_STATUS 0x{irq:x} without the STOPPED cause")
    if not irq & (1 << IRQ_BITS["FRAME_DROPPED"]):
        errors.append(f"IRQ_STATUS 0x{irq:x} without the FRAME_DROPPED cause")
    for text in errors:
        env.log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
