# ============================================================================
# test_top_walsh.py : top-level Walsh demodulation data tests
# ============================================================================

import sys
import warnings
from pathlib import Path

import cocotb
import numpy as np

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from hx_model import ANT_PER_BLOCK, POLS, SK_WINDOW_RESET, SUBARRAYS, TIMES, frame_products  # noqa: E402
from hx_packets import DEFS  # noqa: E402
from hx_regs import walsh_expected  # noqa: E402
from test_model import visibility_matrix  # noqa: E402
from test_top import Session, check_all, new_env  # noqa: E402
from top_flow_support import (  # noqa: E402
    differences, power_monitors, powered_env, snapshot, target1_errors, target3_errors,
)
from walsh_support import (  # noqa: E402
    FRAME_PERIOD, SEGMENT_GAP, WalshSession, computed_load, constant_frame, data_packets,
    demodulation_errors, first_cycle_access, limit_on_negative_steps, near_wrap, received_matrix,
    received_weights, rounds, walsh_config, weight_packets,
)

LARGE_TESTS = [
    "test_walsh_full_4bit", "test_walsh_parallel_4bit", "test_walsh_8bit", "test_walsh_extremes",
    "test_walsh_crosstalk", "test_walsh_weights", "test_walsh_target1", "test_walsh_target3",
    "test_walsh_reset",
]

SUITES = [
    {"name": f"walsh_large_{test[len('test_walsh_'):]}", "toplevel": "hx_xeng",
     "filelists": ["rtl/hx_xeng_large.f"], "checkers": True, "timeout_s": 1800,
     "units": ["hx_xeng"], "tests": [test]}
    for test in LARGE_TESTS
] + [
    {"name": "walsh_small", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": 2400, "units": ["hx_xeng"]},
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "walsh_large_8bit":          41,
    "walsh_large_crosstalk":     13,
    "walsh_large_extremes":      19,
    "walsh_large_full_4bit":     21,
    "walsh_large_parallel_4bit": 16,
    "walsh_large_reset":         9,
    "walsh_large_target1":       41,
    "walsh_large_target3":       16,
    "walsh_large_weights":       6,
    "walsh_small":               52,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

warnings.filterwarnings("ignore", category=DeprecationWarning)

FULL = DEFS["HX_MODE_FULL"]
PARALLEL = DEFS["HX_MODE_PARALLEL"]
SHORT_TIMEOUT = 6_000
PAYLOAD_BEATS = DEFS["HX_PAYLOAD4_BEATS"]
TARGET1_FRAMES = 9
TARGET3_PERIODS = 2
IDLE_LEAD = 1_000

# An unswitched pickup of one value per polarization, -8 included
CROSSTALK = ((3, -5), (-8, 7))

# SK window that passes uniform 4-bit noise, so only a packet with an empty
# channel fails (a pair with S1 = 0 always fails)
WIDE_WINDOW = (0x0000, 0xFFFF)


def fail_on(errors, log):
    for text in errors[:40]:
        log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


async def check_walsh_run(session, **options):
    """Outputs, counters and records against the model, and a stimulus that demodulation changes."""
    ingest, integration, seen = await check_all(session, **options)
    fail_on(demodulation_errors(session.env.build, ingest), session.env.log)
    return ingest, integration, seen


# ----------------------------------------------------------------------------
# Random data
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_walsh_full_4bit(dut):
    """Full polarization at 4 bits: p = 0 across t = 2^32, p = 1 with B = 1, p = 3 with B = 1."""
    env = await new_env(dut, 600)
    session = WalshSession(env, env.full_config())

    # The phase passes 2^16 inside frame 0, which follows t = 2^32 - 1
    await session.segment(walsh_config(env, 0, 0, 0xFFC0), [(0xFFFF_FFFF, 0), (0, 0)])

    # t a multiple of 256 puts the offset's own wrap inside the frame
    await session.segment(walsh_config(env, 1, 1, near_wrap(env.rng)), [(0x0040_0000, 0)])
    await session.segment(walsh_config(env, 3, 1, near_wrap(env.rng)), [(0x0000_1200, 0)])
    _, integration, _ = await check_walsh_run(session)
    assert len(integration.integrations()) == 4


@cocotb.test()
async def test_walsh_parallel_4bit(dut):
    """Parallel hand at 4 bits: p = 3 with B = 0 and 7, p = 8 with B = 1, and the enable clear."""
    env = await new_env(dut, 610)
    session = WalshSession(env, env.full_config().copy(mode=PARALLEL))
    await session.segment(walsh_config(env, 3, 0, near_wrap(env.rng), mode=PARALLEL), [(0x00AB_CD00, 0)])
    await session.segment(walsh_config(env, 3, 7, near_wrap(env.rng), mode=PARALLEL), [(0xFFFF_FF00, 0)])
    await session.segment(walsh_config(env, 8, 1, near_wrap(env.rng), mode=PARALLEL), [(0x0000_0300, 0)])

    # Enable clear with every other field set: products and weights of release 1.2,
    # STEP and BLANK in the header as configured
    off = walsh_config(env, 3, 7, near_wrap(env.rng), mode=PARALLEL, enable=0)
    await session.segment(off, [(0x0000_0400, 0)])
    _, integration, _ = await check_walsh_run(session)
    last = integration.integrations()[-1]
    assert not last.config.walsh_enable
    header = env.sink.packets[-1].header
    assert (header["walsh"], header["step"], header["blank"]) == (0, 3, 7), header


@cocotb.test()
async def test_walsh_8bit(dut):
    """8-bit samples: full polarization at p = 8, B = 0 and p = 1, B = 1, parallel hand at p = 8, B = 255 (K = 4)."""
    env = await new_env(dut, 620)
    session = WalshSession(env, env.full_config().copy(bits=8))
    await session.segment(walsh_config(env, 8, 0, near_wrap(env.rng), bits=8), [(0x0000_5500, 0)])

    # A step lasts two samples and its first is blanked, so every sample kept has a step of its own
    await session.segment(walsh_config(env, 1, 1, near_wrap(env.rng), bits=8), [(0xFFFF_FF00, 0)])
    await session.segment(walsh_config(env, 8, 255, near_wrap(env.rng), mode=PARALLEL, bits=8),
                          [(0x0000_5600, 0)])
    await check_walsh_run(session)
    largest = int(weight_packets(env)[-1].weights().max())
    assert largest == 4, f"largest count {largest} with K = 4"


# ----------------------------------------------------------------------------
# Negation at the limits
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_walsh_extremes(dut):
    """Antennas on a negative step at -8 or -128 in every sample, so unit sums reach 2^15 and 2^23."""
    env = await new_env(dut, 630)
    build = env.build
    session = WalshSession(env, env.full_config())

    # OFFSET a multiple of 256 at p = 8 holds one step over each whole frame
    runs = ((4, FULL, (0x0000_017F, 0x0000_01AA)), (8, PARALLEL, (0x0000_0280,)))
    largest = {}
    for bits, mode, times in runs:
        config = walsh_config(env, 8, 0, 0xFF00, mode=mode, bits=bits)
        data = {}
        for t in times:
            data[(t, 0)], negative = limit_on_negative_steps(env.rng, build, config, t, bits)
            assert 0 < len(negative) < build.num_ant, f"frame {t}: {len(negative)} antennas on a negative step"
        await session.segment(config, [(t, 0) for t in times], data=data)
        largest[bits] = 2 * (1 << (bits - 1)) ** 2 * TIMES

    _, integration, _ = await check_walsh_run(session)
    for record, bits in zip(integration.integrations(), (4, 4, 8)):
        peak = int(np.abs(record.groups[0].words).max())
        assert peak == largest[bits], f"record {record.index}: largest expected unit sum {peak}"
    peaks = [int(np.abs(packet.words()).max()) for packet in data_packets(env)]
    assert peaks == [largest[4], largest[4], largest[8]], peaks


# ----------------------------------------------------------------------------
# Crosstalk
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_walsh_crosstalk(dut):
    """An unswitched constant over whole cycles: zero between different indices, same-antenna products kept."""
    env = await new_env(dut, 640)
    build = env.build
    session = WalshSession(env, env.full_config())
    samples = constant_frame(build, CROSSTALK)
    plain, _ = visibility_matrix(build, FULL, frame_products(build, FULL, samples, build.all_antennas))

    # One frame is two whole cycles at p = 0 and one at p = 1, whatever t and OFFSET
    runs = ((0, 0, 0x0000_0021), (1, 1, 0x0000_0022))
    indices = []
    for step, blank, t in runs:
        chosen = list(env.rng.integers(0, DEFS["HX_WALSH_STEPS"], build.num_ant))
        chosen[1] = chosen[0]
        chosen[build.num_ant - 1] = chosen[2]
        indices.append([int(i) for i in chosen])
        config = walsh_config(env, step, blank, near_wrap(env.rng), indices=indices[-1])
        await session.segment(config, [(t, 0)], data={(t, 0): samples})
    await check_walsh_run(session)

    errors = []
    zero = kept_pairs = 0
    for packet, (step, blank, _), chosen in zip(data_packets(env), runs, indices):
        matrix, held = received_matrix(env, packet)
        kept = TIMES - (TIMES >> step) * blank
        for row, col in zip(*np.nonzero(held)):
            row_ant, col_ant = row // POLS, col // POLS
            seen = matrix[:, row, col]
            if row_ant != col_ant and chosen[row_ant] != chosen[col_ant]:
                zero += 1
                if seen.any():
                    errors.append(f"p = {step}: antennas {row_ant} and {col_ant} (functions {chosen[row_ant]}, "
                                  f"{chosen[col_ant]}) give {seen[0].tolist()}, expected zero")
            else:
                kept_pairs += 1
                want = plain[:, row, col] * kept // TIMES
                if not np.array_equal(seen, want):
                    errors.append(f"p = {step}: signals {row} and {col} give {seen[0].tolist()}, "
                                  f"release 1.2 gives {want[0].tolist()} over the samples kept")
    env.log.info(f"crosstalk ({build.name}): {zero} products between different functions zero, "
                 f"{kept_pairs} same-antenna or same-function products kept")
    fail_on(errors, env.log)
    assert zero and kept_pairs


# ----------------------------------------------------------------------------
# Weights
# ----------------------------------------------------------------------------
def pair_block_config(env, config, antennas):
    """config with subarray 0 and the enabled antennas cut down to the blocks of the given antennas."""
    blocks = sorted({antenna // ANT_PER_BLOCK for antenna in antennas})
    mask = sum(1 << block for block in blocks)
    enable = sum(1 << antenna for block in blocks
                 for antenna in range(ANT_PER_BLOCK * block, ANT_PER_BLOCK * (block + 1)))
    return config.copy(enable=enable, blocks=(mask, 0, 0, 0))


@cocotb.test()
async def test_walsh_weights(dut):
    """Counts of K = 128 (p = 3, B = 7) with an antenna missing in one frame and SK-flagged in the other."""
    env = await new_env(dut, 650)
    build = env.build
    missing, flagged = (5, build.num_ant - 3)
    config = walsh_config(env, 3, 7, near_wrap(env.rng), interval=1)
    config = pair_block_config(env, config, (missing, flagged))
    config = config.copy(sk_enable=0b1, sk_windows=(WIDE_WINDOW,) + (SK_WINDOW_RESET,) * (SUBARRAYS - 1))
    enabled = [a for a in range(build.num_ant) if (config.enable >> a) & 1]
    session = WalshSession(env, config, close_timeout=SHORT_TIMEOUT)

    # Frame 4 closes by its timeout without antenna missing; in frame 5 one
    # channel of antenna flagged is empty and fails spectral kurtosis
    begin = await session.start_walsh(config) + SEGMENT_GAP
    session.frame(4, 0, begin, antennas=[a for a in enabled if a != missing])
    data = env.random_frame()
    data[flagged, 2, :, 1] = 0
    session.frame(5, 0, begin + SHORT_TIMEOUT + 2_000, antennas=enabled, data=data)
    await session.finish()
    _, _, seen = await check_walsh_run(session)
    assert seen["SK_FLAGGED"] == 1 and seen["FRAME_INCOMPLETE"] == 1 and seen["FRAME_TIMEOUT"] == 1, seen

    k_factor = config.walsh_weight()
    assert k_factor == 128
    present = np.zeros((2, build.num_ant), dtype=np.int64)
    present[:, enabled] = 1
    present[0, missing] = 0
    present[1, flagged] = 0
    expected = k_factor * (present.T @ present)
    packets = weight_packets(env)
    assert len(packets) == 1, f"{len(packets)} weight packets, one integration of one group"
    counts = received_weights(env, packets[0])
    filled = counts >= 0
    errors = [f"count of antennas {a} and {b}: {counts[a, b]}, expected {expected[a, b]}"
              for a, b in zip(*np.nonzero(filled & (counts != expected)))]
    for packet in env.sink.packets:
        fields = (packet.header["walsh"], packet.header["step"], packet.header["blank"], packet.header["version"])
        if fields != (1, 3, 7, 3):
            errors.append(f"header (WALSH, STEP, BLANK, VERSION) {fields}, expected (1, 3, 7, 3)")
    fail_on(errors, env.log)
    assert counts[missing, flagged] == 0 and counts[missing, missing] == k_factor


# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_walsh_target1(dut):
    """Target 1 with demodulation and blanking: full rate over 8 frame periods, busy within 3 points."""
    env = await new_env(dut, 660, memory_pause=0.05, sink_pause=0.05)
    build = env.build
    regs = env.regs
    env.memory.latency_range = (32, 256)
    config = walsh_config(env, 3, 1, near_wrap(env.rng), interval=2)
    session = WalshSession(env, config)
    begin = await session.start_walsh(config) + SEGMENT_GAP
    spacing = FRAME_PERIOD // build.num_ant
    for index in range(TARGET1_FRAMES):
        session.frame(400 + index, 0, begin + index * FRAME_PERIOD, spacing=spacing)

    first_close = begin + FRAME_PERIOD - spacing + PAYLOAD_BEATS + 64
    await env.until(first_close)
    cycles0 = await regs.read("CYCLES")
    busy0 = [await regs.read(f"ENGINE_BUSY[{k}]") for k in range(build.num_eng)]
    await env.until(first_close + 8 * FRAME_PERIOD)
    cycles1 = await regs.read("CYCLES")
    busy1 = [await regs.read(f"ENGINE_BUSY[{k}]") for k in range(build.num_eng)]
    await session.finish()
    await check_walsh_run(session)

    target = computed_load(build, FULL)
    window = cycles1 - cycles0
    figures = [100.0 * (b1 - b0) / window for b0, b1 in zip(busy0, busy1)]
    counts = await env.read_counts()
    env.log.info(f"TARGET 1 with demodulation ({build.name}, p = 3, B = 1): engine busy "
                 f"{', '.join(f'{f:.2f}%' for f in figures)} over {window} cycles, computed load {target:.1f}%, "
                 f"dropped {counts['FRAME_DROPPED']}, late {counts['LATE']}, tready low {env.tready_low}")
    errors = target1_errors(env, counts, TARGET1_FRAMES, figures, target)
    fail_on(errors, env.log)


@cocotb.test()
async def test_walsh_target3(dut):
    """Target 3 with demodulation: parallel hand at full rate, two antennas missing, enables and quiet operands."""
    env = await powered_env(dut, 670, memory_pause=0.05, sink_pause=0.05)
    build = env.build
    monitors = power_monitors(dut, build.num_eng)
    missing = (5, build.num_ant - 3)
    present = [a for a in range(build.num_ant) if a not in missing]
    spacing = FRAME_PERIOD // build.num_ant

    # The frames close by their timeout, halfway between a frame's last packet and the next one's first
    last_end = (len(present) - 1) * spacing + PAYLOAD_BEATS
    close_timeout = (last_end + FRAME_PERIOD) // 2
    config = walsh_config(env, 3, 1, near_wrap(env.rng), mode=PARALLEL, interval=2)
    session = WalshSession(env, config, close_timeout=close_timeout)
    begin = await session.start_walsh(config) + SEGMENT_GAP
    for index in range(TARGET3_PERIODS + 1):
        session.frame(402 + index, 0, begin + index * FRAME_PERIOD, antennas=present, spacing=spacing)

    window_start = begin + FRAME_PERIOD + close_timeout - IDLE_LEAD
    window = TARGET3_PERIODS * FRAME_PERIOD
    await env.until(window_start)
    before = snapshot(monitors)
    await env.until(window_start + window)
    after = snapshot(monitors)
    await session.finish()
    await check_walsh_run(session)

    deltas = differences(before, after)
    load = TARGET3_PERIODS * rounds(build, PARALLEL) * DEFS["HX_CH_PER_FRAME"] * TIMES
    errors, lowest, toggles = target3_errors(deltas, window, load)
    env.log.info(f"TARGET 3 with demodulation ({build.name}, p = 3, B = 1): lowest clock-enable low fraction "
                 f"{100 * lowest[0]:.2f}% (engine {lowest[1]}, {lowest[2]} stage), operand toggles in idle or "
                 f"flagged cycles {toggles}, over {window} cycles with antennas {missing[0]} and {missing[1]} missing")
    fail_on(errors, env.log)


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_walsh_reset(dut):
    """Reset in mid-frame with demodulation on, an access in the first cycle, then demodulation off."""
    env = await new_env(dut, 680)
    build = env.build
    config = walsh_config(env, 1, 1, near_wrap(env.rng))
    session = WalshSession(env, config)
    begin = await session.start_walsh(config) + SEGMENT_GAP
    session.frame(0x0000_0700, 0, begin)
    session.frame(0x0000_0701, 0, begin)

    # Frame 0x700 computes while frame 0x701 arrives
    arrival = build.num_ant * (PAYLOAD_BEATS + 1)
    await env.until(begin + arrival + arrival // 2)
    mid_packet = False
    for _ in range(arrival):
        if mid_packet:
            break
        mid_packet = int(dut.s_axis_tvalid.value) and not int(dut.s_axis_tlast.value)
        await env.cycles(1)
    else:
        assert False, "no packet arriving while the second frame is sent"
    await env.assert_reset()
    await env.cycles(5)
    errors = await first_cycle_access(env)
    errors += env.check_port_rules()

    # Every Walsh register and the commit times read zero
    for active in (False, True):
        seen = await env.regs.read_walsh(build, active=active)
        if seen != (0, 0, [0] * 16):
            errors.append(f"{'ACTIVE_' if active else ''}WALSH registers {seen} after reset")
    for name in ("COMMIT_TIME", "COMMIT_TC"):
        if await env.regs.read(name):
            errors.append(f"{name} not zero after reset")
    fail_on(errors, env.log)

    # Release 1.2 products, weights and a zero Walsh header, with no Walsh register written since the reset
    after = Session(env, env.full_config())
    await after.configure()
    begin = await after.start() + SEGMENT_GAP
    assert await env.regs.read_walsh(build, active=True) == walsh_expected(after.config, build)
    after.frame(0x0000_0702, 0, begin)
    await after.finish()
    _, integration, seen = await check_all(after, loose=("TOKEN_HELD", "STOPPED_PKT"))
    assert seen["STOPPED_PKT"] == 1
    assert all(record.config.walsh_at_reset() for record in integration.integrations())
    for packet in env.sink.packets:
        assert (packet.header["walsh"], packet.header["step"], packet.header["blank"]) == (0, 0, 0)
