# ============================================================================
# test_top_sk_commit.py : spectral-kurtosis commits and targets with SK on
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

import numpy as np  # noqa: E402
from hx_model import ANT_PER_BLOCK, CHANNELS, POLS, SQUARE, TIMES, sk_verdict  # noqa: E402
from hx_packets import DEFS  # noqa: E402
from hx_regs import IRQ_BITS  # noqa: E402
from hx_top_config import IRQ_COMMIT_DONE, PARALLEL  # noqa: E402
from sk_support import gaussian, tone  # noqa: E402
from subarray_support import (  # noqa: E402
    SUBARRAYS, array_session, check_array, current_build, expect, lower_upper,
)
from test_top import FRAME_PERIOD, Session, check_all, frame_keys  # noqa: E402
from top_flow_support import (  # noqa: E402
    differences, power_monitors, powered_env, snapshot, target1_errors, target3_errors,
)

TESTS = ["test_sk_window_commit", "test_sk_enable_commit", "test_sk_target1", "test_sk_target3"]
TIMEOUT_S = 1800

SUITES = [
    {"name": f"sk_commit_large_{test[len('test_sk_'):]}", "toplevel": "hx_xeng",
     "filelists": ["rtl/hx_xeng_large.f"], "checkers": True, "timeout_s": TIMEOUT_S,
     "units": ["hx_xeng"], "tests": [test]}
    for test in TESTS
] + [
    {"name": "sk_commit_small", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": TIMEOUT_S, "units": ["hx_xeng"], "tests": TESTS},
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "sk_commit_large_window_commit": 46,
    "sk_commit_large_enable_commit": 38,
    "sk_commit_large_target1":       80,
    "sk_commit_large_target3":       24,
    "sk_commit_small":               52,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

warnings.filterwarnings("ignore", category=DeprecationWarning)

PACKET_BEATS = 1 + DEFS["HX_PAYLOAD4_BEATS"]
FRAME_GAP = 300
SHADOW_AT = 300
COMMIT_AT = 900
IDLE_LEAD = 1_000
TARGET1_PERIODS = 8
TARGET3_PERIODS = 2

# Thresholds as unsigned Q4.12: K from 1.5 to 2.5 admits Gaussian noise and
# rejects a tone, K from 0.75 to 1.75 does the opposite
WINDOW_OLD = (0x1800, 0x2800)
WINDOW_NEW = (0x0C00, 0x1C00)

NOISE_SIGMA = 2.0
TONE_POINTS = np.array([(3, 4), (4, 3), (-3, 4), (-4, 3), (3, -4), (4, -3), (-3, -4), (-4, -3),
                        (5, 0), (-5, 0), (0, 5), (0, -5)])
REDRAWS = 50


# ----------------------------------------------------------------------------
# Payloads
# ----------------------------------------------------------------------------
def noise(rng):
    return gaussian(rng, 4, NOISE_SIGMA)


def constant_power(rng):
    """A tone of power 25 from a random first sample, so K is exactly 1."""
    return tone(4, *(int(v) for v in TONE_POINTS[rng.integers(len(TONE_POINTS))]))


def passes(samples, window):
    return sk_verdict(samples, window[0], window[1]).passed


def drawn(rng, builder, wanted):
    """A payload of the builder whose verdicts match wanted, a list of (window, pass)."""
    for _ in range(REDRAWS):
        samples = builder(rng)
        if all(passes(samples, window) == verdict for window, verdict in wanted):
            return samples
    raise AssertionError(f"no {builder.__name__} payload with verdicts {wanted} in {REDRAWS} draws")


def flipping_frame(rng, build, tones):
    """Noise passes the old window and fails the new, tones the other way round."""
    samples = np.zeros((build.num_ant, CHANNELS, TIMES, POLS, 2), dtype=np.int64)
    for antenna in range(build.num_ant):
        if antenna in tones:
            samples[antenna] = drawn(rng, constant_power, [(WINDOW_OLD, False), (WINDOW_NEW, True)])
        else:
            samples[antenna] = drawn(rng, noise, [(WINDOW_OLD, True), (WINDOW_NEW, False)])
    return samples


def tone_set(rng, build, share=4):
    return set(int(a) for a in rng.choice(build.num_ant, size=build.num_ant // share, replace=False))


def valid_antennas(samples, antennas, window):
    """Antennas whose packet of this frame passes window (None: not judged)."""
    return {a for a in antennas if window is None or passes(samples[a], window)}


def antennas_of(mask):
    return [a for b in range(8) if (mask >> b) & 1 for a in range(ANT_PER_BLOCK * b, ANT_PER_BLOCK * (b + 1))]


# ----------------------------------------------------------------------------
# Registers and output
# ----------------------------------------------------------------------------
async def write_sk(env, config):
    await env.regs.write("SK_ENABLE", config.sk_enable_register())
    for sub in range(SUBARRAYS):
        await env.regs.write(f"SK_WINDOW[{sub}]", config.sk_window_register(sub))


async def active_sk(env):
    enable = await env.regs.read("ACTIVE_SK_ENABLE")
    windows = [await env.regs.read(f"ACTIVE_SK_WINDOW[{sub}]") for sub in range(SUBARRAYS)]
    return enable, windows


def expected_sk(config):
    return config.sk_enable_register(), [config.sk_window_register(sub) for sub in range(SUBARRAYS)]


async def sk_status(env):
    low = await env.regs.read("SK_STATUS_LO")
    high = await env.regs.read("SK_STATUS_HI")
    return low | (high << 32)


def diagonal_counts(build, packet):
    """Weight of every antenna with itself in one weight packet: 1,024 per frame it was valid in."""
    weights = packet.weights()
    counts = {}
    for place, (bi, bj) in enumerate(build.block_pairs(packet.header["blocks"])):
        if bi != bj:
            continue
        square = weights[place * SQUARE:(place + 1) * SQUARE].reshape(ANT_PER_BLOCK, ANT_PER_BLOCK)
        for index in range(ANT_PER_BLOCK):
            counts[ANT_PER_BLOCK * bi + index] = int(square[index, index])
    return counts


def weight_packets(env, sub):
    return {p.header["index"]: p for p in env.sink.packets if not p.is_data and p.header["subarray"] == sub}


def check_frames_valid(env, errors, sub, index, antennas, frames):
    """Diagonal weights of one record against the valid sets of its frames."""
    build = env.build
    packets = weight_packets(env, sub)
    if index not in packets:
        expect(errors, env, False, f"subarray {sub}: no weight packet of index {index}")
        return
    seen = diagonal_counts(build, packets[index])
    if sorted(seen) != sorted(antennas):
        expect(errors, env, False, f"subarray {sub} index {index}: weights of antennas {sorted(seen)}")
        return
    want = {a: DEFS["HX_WEIGHT_PER_FRAME"] * sum(1 for valid in frames if a in valid) for a in antennas}
    wrong = [(a, seen[a], want[a]) for a in antennas if seen[a] != want[a]]
    expect(errors, env, not wrong,
           f"subarray {sub} index {index}: diagonal weights (antenna, seen, expected) {wrong[:6]}")


async def checked_last(check, errors):
    """The model comparison after the test's own checks, so that a failure reports both."""
    try:
        await check
    except AssertionError as error:
        errors.append(str(error))
    assert not errors, "; ".join(errors)


async def sk_session(dut, offset, masks, intervals, config_changes):
    env, session = await array_session(dut, offset, masks, intervals)
    session.config = session.config.copy(**config_changes)
    await write_sk(env, session.config)
    return env, session


# ----------------------------------------------------------------------------
# Finding 24: thresholds of one subarray committed under traffic
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_sk_window_commit(dut):
    """New thresholds for subarray 0 (n = 0) committed in frame 5, subarray 1 (n = 2) undisturbed."""
    build = current_build()
    lower, upper = lower_upper(build)
    old = dict(sk_enable=0b0011, sk_windows=(WINDOW_OLD, WINDOW_OLD, WINDOW_OLD, WINDOW_OLD))
    env, session = await sk_session(dut, 800, [lower, upper], [0, 2], old)
    regs = env.regs
    await regs.write("IRQ_ENABLE", IRQ_COMMIT_DONE)
    first = session.config

    # Subarray 1's shadow values change too, and the commit must leave them out
    shadow = first.copy(sk_enable=0b0001, sk_windows=(WINDOW_NEW, WINDOW_NEW, WINDOW_OLD, WINDOW_OLD))
    t_c = 6
    keys = frame_keys(4, 4, 1)
    period = build.num_ant * PACKET_BEATS + FRAME_GAP
    begin = await session.start_checked() + 200
    frames = {}
    for index, key in enumerate(keys):
        frames[key[0]] = flipping_frame(env.rng, build, tone_set(env.rng, build))
        session.frame(key[0], key[1], begin + index * period, data=frames[key[0]])

    # Shadow writes and COMMIT land while frame 5 arrives
    await env.until(begin + period + SHADOW_AT)
    written = env.cycle
    await write_sk(env, shadow)
    before = await active_sk(env)
    cycle, _ = await session.commit(shadow, at=begin + period + COMMIT_AT, shadow=False, subarrays=0b0001)
    await session.finish()
    ingest, integration = session.model()

    errors = []
    outcomes = [(c.outcome, c.t_c) for c in ingest.commits]
    expect(errors, env, outcomes == [("done", t_c)], f"model resolved the commit as {outcomes}, planned t_c {t_c}")
    shapes = sorted((r.sub, r.index, r.groups[0].frames) for r in integration.integrations())
    expect(errors, env, shapes == [(0, 4, 1), (0, 5, 1), (0, 6, 1), (0, 7, 1), (1, 1, 4)], f"records {shapes}")

    # Frames before t_c judged with the old window, from t_c with the new
    sub0 = antennas_of(lower)
    sub1 = antennas_of(upper)
    for t in (4, 5, 6, 7):
        window = WINDOW_OLD if t < t_c else WINDOW_NEW
        check_frames_valid(env, errors, 0, t, sub0, [valid_antennas(frames[t], sub0, window)])
    check_frames_valid(env, errors, 1, 1, sub1, [valid_antennas(frames[t], sub1, WINDOW_OLD) for t in (4, 5, 6, 7)])

    # The stimulus must tell the fault of the review apart: packets of frame 5
    # whose headers follow the shadow writes, in both subarrays
    after_write = [p for p in session.packets if p.t == 5 and p.start > written]
    expect(errors, env, any(p.antenna in sub0 for p in after_write) and any(p.antenna in sub1 for p in after_write),
           f"no packet of frame 5 in both subarrays after the shadow writes at cycle {written}")

    # Values in force before and after t_c, and the interrupt cause
    expect(errors, env, before == expected_sk(first), f"ACTIVE_SK before t_c {before}, expected {expected_sk(first)}")
    after = await active_sk(env)
    final = ingest.commits[0].config
    expect(errors, env, after == expected_sk(final), f"ACTIVE_SK after t_c {after}, expected {expected_sk(final)}")
    expect(errors, env, final.sk_windows[:2] == (WINDOW_NEW, WINDOW_OLD) and final.sk_enable == 0b0011,
           f"model in force after the commit: enable {final.sk_enable:#x}, windows {final.sk_windows}")
    irq = await regs.read("IRQ_STATUS")
    expect(errors, env, irq & IRQ_COMMIT_DONE, f"IRQ_STATUS 0x{irq:x} without COMMIT_DONE")
    status = await sk_status(env)
    expect(errors, env, status == ingest.sk_status(), f"SK_STATUS 0x{status:x}, expected 0x{ingest.sk_status():x}")
    env.log.info(f"SK window commit at cycle {cycle} (shadow written at {written}), t_c {t_c}: "
                 f"SK_FLAGGED expected {ingest.counts['SK_FLAGGED']}, SK_STATUS 0x{status:x}")
    await checked_last(check_array(session), errors)


# ----------------------------------------------------------------------------
# A commit of an SK enable alone
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_sk_enable_commit(dut):
    """SK enable of subarray 0 (n = 1) switched on alone from frame 4, t_c = 6; subarray 1 (n = 2) undisturbed."""
    build = current_build()
    lower, upper = lower_upper(build)
    old = dict(sk_enable=0b0010, sk_windows=(WINDOW_OLD, WINDOW_OLD, WINDOW_OLD, WINDOW_OLD))
    env, session = await sk_session(dut, 810, [lower, upper], [1, 2], old)
    regs = env.regs
    first = session.config
    shadow = first.copy(sk_enable=0b0001)
    t_c = 6
    keys = frame_keys(4, 4, 1)
    period = build.num_ant * PACKET_BEATS + FRAME_GAP
    begin = await session.start_checked() + 200
    frames = {}
    for index, key in enumerate(keys):
        frames[key[0]] = flipping_frame(env.rng, build, tone_set(env.rng, build))
        session.frame(key[0], key[1], begin + index * period, data=frames[key[0]])

    await env.until(begin + SHADOW_AT)
    written = env.cycle
    await write_sk(env, shadow)
    before = await active_sk(env)
    await session.commit(shadow, at=begin + COMMIT_AT, shadow=False, subarrays=0b0001)
    await session.finish()
    ingest, integration = session.model()

    errors = []
    outcomes = [(c.outcome, c.t_c) for c in ingest.commits]
    expect(errors, env, outcomes == [("done", t_c)], f"model resolved the commit as {outcomes}, planned t_c {t_c}")
    shapes = sorted((r.sub, r.index, r.groups[0].frames) for r in integration.integrations())
    expect(errors, env, shapes == [(0, 2, 2), (0, 3, 2), (1, 1, 4)], f"records {shapes}")

    # Subarray 0 unjudged before t_c and judged from it, subarray 1 judged throughout
    sub0 = antennas_of(lower)
    sub1 = antennas_of(upper)
    check_frames_valid(env, errors, 0, 2, sub0, [valid_antennas(frames[t], sub0, None) for t in (4, 5)])
    check_frames_valid(env, errors, 0, 3, sub0, [valid_antennas(frames[t], sub0, WINDOW_OLD) for t in (6, 7)])
    check_frames_valid(env, errors, 1, 1, sub1, [valid_antennas(frames[t], sub1, WINDOW_OLD) for t in (4, 5, 6, 7)])
    after_write = [p for p in session.packets if p.t == 4 and p.start > written and p.antenna in sub1]
    expect(errors, env, after_write, f"no packet of subarray 1 in frame 4 after the shadow write at {written}")

    expect(errors, env, before == expected_sk(first), f"ACTIVE_SK before t_c {before}, expected {expected_sk(first)}")
    after = await active_sk(env)
    final = ingest.commits[0].config
    expect(errors, env, after == expected_sk(final) and final.sk_enable == 0b0011,
           f"ACTIVE_SK after t_c {after}, model 0x{final.sk_enable:x} {expected_sk(final)}")
    status = await sk_status(env)
    expect(errors, env, status == ingest.sk_status(), f"SK_STATUS 0x{status:x}, expected 0x{ingest.sk_status():x}")
    env.log.info(f"SK enable commit, t_c {t_c}: SK_FLAGGED expected {ingest.counts['SK_FLAGGED']}, "
                 f"SK_STATUS 0x{status:x}")
    await checked_last(check_array(session), errors)


# ----------------------------------------------------------------------------
# Targets with SK on every antenna
# ----------------------------------------------------------------------------
def rounds(build, mode):
    return math.ceil(build.tiles[mode] / build.num_eng)


def judged_frame(rng, build, flagged):
    """Noise that passes the old window on every antenna but the flagged, which send tones."""
    samples = np.zeros((build.num_ant, CHANNELS, TIMES, POLS, 2), dtype=np.int64)
    for antenna in range(build.num_ant):
        if antenna in flagged:
            samples[antenna] = drawn(rng, constant_power, [(WINDOW_OLD, False)])
        else:
            samples[antenna] = drawn(rng, noise, [(WINDOW_OLD, True)])
    return samples


async def check_sk_flags(env, session, errors, planned):
    """SK_FLAGGED, SK_STATUS and the interrupt cause against the planned flags and the model."""
    ingest, _ = session.model()
    flagged = await env.regs.read(f"COUNT[{DEFS['HX_EV_SK_FLAGGED']}]")
    expect(errors, env, flagged == len(planned) == ingest.counts["SK_FLAGGED"],
           f"SK_FLAGGED {flagged}, planned {len(planned)}, model {ingest.counts['SK_FLAGGED']}")
    status = await sk_status(env)
    want = 0
    for _, antenna in planned:
        want |= 1 << antenna
    expect(errors, env, status == want == ingest.sk_status(), f"SK_STATUS 0x{status:x}, planned 0x{want:x}")
    irq = await env.regs.read("IRQ_STATUS")
    expect(errors, env, irq & (1 << IRQ_BITS["SK_FLAGGED"]), f"IRQ_STATUS 0x{irq:x} without SK_FLAGGED")


@cocotb.test()
async def test_sk_target1(dut):
    """Target 1 with SK on every antenna: 8 frame periods at full rate, two antennas flagged per frame."""
    env = await powered_env(dut, 820, memory_pause=0.05, sink_pause=0.05)
    build = env.build
    regs = env.regs
    env.memory.latency_range = (32, 256)
    config = env.full_config(groups=1, interval=2).copy(sk_enable=0b0001,
                                                        sk_windows=(WINDOW_OLD,) * SUBARRAYS)
    session = Session(env, config)
    await session.configure()
    await write_sk(env, config)
    begin = await session.start() + 200
    spacing = FRAME_PERIOD // build.num_ant
    count = TARGET1_PERIODS
    planned = []
    for index, (t, group) in enumerate(frame_keys(400, count, 1)):
        flagged = [int(a) for a in env.rng.choice(build.num_ant, size=2, replace=False)]
        planned += [(t, a) for a in flagged]
        session.frame(t, group, begin + index * FRAME_PERIOD, spacing=spacing,
                      data=judged_frame(env.rng, build, flagged))

    # The window starts in the idle time before the first frame closes, and
    # the last frame's compute ends before it does
    last_end = (build.num_ant - 1) * spacing + PACKET_BEATS
    window_start = begin + last_end - IDLE_LEAD
    await env.until(window_start)
    cycles0 = await regs.read("CYCLES")
    busy0 = [await regs.read(f"ENGINE_BUSY[{k}]") for k in range(build.num_eng)]
    await env.until(window_start + TARGET1_PERIODS * FRAME_PERIOD)
    cycles1 = await regs.read("CYCLES")
    busy1 = [await regs.read(f"ENGINE_BUSY[{k}]") for k in range(build.num_eng)]
    await session.finish()

    target = 100.0 * rounds(build, DEFS["HX_MODE_FULL"]) * CHANNELS * TIMES / FRAME_PERIOD
    window = cycles1 - cycles0
    figures = [100.0 * (b1 - b0) / window for b0, b1 in zip(busy0, busy1)]
    counts = await env.read_counts()
    env.log.info(f"TARGET 1 with SK ({build.name}): engine busy {', '.join(f'{f:.2f}%' for f in figures)} "
                 f"over {window} cycles, computed load {target:.1f}%, SK_FLAGGED {counts['SK_FLAGGED']}, "
                 f"dropped {counts['FRAME_DROPPED']}, late {counts['LATE']}, tready low {env.tready_low}")
    errors = []
    for text in target1_errors(env, counts, count, figures, target):
        expect(errors, env, False, text)
    await check_sk_flags(env, session, errors, planned)
    await checked_last(check_all(session), errors)


@cocotb.test()
async def test_sk_target3(dut):
    """Target 3: parallel hand at full rate with two antennas flagged by SK in every frame."""
    env = await powered_env(dut, 830, memory_pause=0.05, sink_pause=0.05)
    build = env.build
    monitors = power_monitors(dut, build.num_eng)
    config = env.full_config(groups=1, interval=2).copy(mode=PARALLEL, sk_enable=0b0001,
                                                        sk_windows=(WINDOW_OLD,) * SUBARRAYS)
    flagged = (5, build.num_ant - 3)
    spacing = FRAME_PERIOD // build.num_ant
    session = Session(env, config)
    await session.configure()
    await write_sk(env, config)
    begin = await session.start() + 200
    count = TARGET3_PERIODS
    planned = []
    for index, (t, group) in enumerate(frame_keys(400, count, 1)):
        planned += [(t, a) for a in flagged]
        session.frame(t, group, begin + index * FRAME_PERIOD, spacing=spacing,
                      data=judged_frame(env.rng, build, flagged))

    # Every antenna arrives, so a frame closes at its last packet. The window
    # starts in the idle time before the first frame closes, and the last
    # frame's compute ends before it does.
    last_end = (build.num_ant - 1) * spacing + PACKET_BEATS
    window_start = begin + last_end - IDLE_LEAD
    window = TARGET3_PERIODS * FRAME_PERIOD
    await env.until(window_start)
    before = snapshot(monitors)
    await env.until(window_start + window)
    after = snapshot(monitors)
    await session.finish()

    deltas = differences(before, after)
    load = TARGET3_PERIODS * rounds(build, PARALLEL) * CHANNELS * TIMES
    errors = []
    failures, lowest, toggles = target3_errors(deltas, window, load)
    for text in failures:
        expect(errors, env, False, text)
    env.log.info(f"TARGET 3 with SK ({build.name}): lowest clock-enable low fraction {100 * lowest[0]:.2f}% "
                 f"(engine {lowest[1]}, {lowest[2]} stage), operand toggles in idle or flagged cycles {toggles}, "
                 f"over {window} cycles with antennas {flagged[0]} and {flagged[1]} flagged by SK")
    await check_sk_flags(env, session, errors, planned)
    await checked_last(check_all(session), errors)
