# ============================================================================
# test_top_beam.py : top-level tied-array beam data tests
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

import sk_support  # noqa: E402
import test_model  # noqa: E402
from beam_support import (  # noqa: E402
    BeamSession, Weights, beam_config, check_beam_run, fail_on, flat_weights, point_source, power_errors,
    random_weights,
)
from hx_beam_model import beam_sums  # noqa: E402
from hx_model import BEAMS, CHANNELS, POLS, TIMES  # noqa: E402
from hx_packets import DEFS  # noqa: E402
from hx_tpg_model import PATTERN_COMMON, PatternSchedule, TpgSettings  # noqa: E402
from test_top import base_seed, new_env  # noqa: E402
from top_flow_support import write_tpg  # noqa: E402
from walsh_support import near_wrap, walsh_config  # noqa: E402

LARGE_TESTS = [
    "test_beam_random_4bit", "test_beam_random_8bit", "test_beam_point_source", "test_beam_extremes",
    "test_beam_saturation", "test_beam_flagged", "test_beam_walsh", "test_beam_channels", "test_beam_tpg",
]

SUITES = [
    {"name": f"beam_large_{test[len('test_beam_'):]}", "toplevel": "hx_xeng",
     "filelists": ["rtl/hx_xeng_large.f"], "checkers": True, "timeout_s": 1800,
     "units": ["hx_xeng"], "tests": [test]}
    for test in LARGE_TESTS
] + [
    {"name": "beam_small", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": 2400, "units": ["hx_xeng"]},
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

warnings.filterwarnings("ignore", category=DeprecationWarning)

FULL = DEFS["HX_MODE_FULL"]
PARALLEL = DEFS["HX_MODE_PARALLEL"]
ALL_BEAMS = (1 << BEAMS) - 1
LIMIT = {4: 8, 8: 128}

# Typical output near 30 for uniform samples and random gains
TYPICAL_OUTPUT = 30
UNIFORM_RMS = {4: 4.6, 8: 73.9}
GAIN_RMS = 104

# Point source at 8 bits, its coherent beam about 3 sigma inside the output range
POINT_AMPLITUDE = 36.0
POINT_OUTPUT = 40
POINT_RATIO = 8

# First frames of the 4-bit and 8-bit runs, each followed by frame t + 1
FLAGGED_TIMES = (0x0005_0000, 0x0005_0100)

# Longer than two 8-bit frames of traffic, so the timeout meets no packet
SHORT_TIMEOUT = 20_000
TIMEOUT_MARGIN = 500

# SK window that passes uniform noise (K near 1.4) and fails a tone (K = 1)
TONE_FAILS = (0x1100, 0xFFFF)

# Channel test: one block in subarray 0, so each of the 256 groups reads out as one tile
CHANNEL_GROUPS = 256
CHANNEL_KEYS = (63, 128, 254, 255)
CHANNEL_MEMORY = 1 << 27
CHANNEL_BASES = (0x0000_0000, 0x0800_0000)

TPG_SETTLE = 2
TPG_PERIOD = 12_288


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def typical_shift(build, bits, antennas=None):
    antennas = build.num_ant if antennas is None else antennas
    rms = math.sqrt(antennas) * GAIN_RMS * UNIFORM_RMS[bits]
    return max(0, round(math.log2(rms / TYPICAL_OUTPUT)))


def random_shifts(rng, build, bits):
    base = typical_shift(build, bits)
    return tuple(int(base + offset) for offset in rng.integers(-1, 2, BEAMS))


def extreme_samples(rng, build, bits):
    """Every component at the negative limit or the positive one.

    Times 0 to 15 of channel 0 hold (-limit, -limit) and of channel 1 the
    positive limit on every antenna, so that beam 0 of extreme_weights reaches
    its largest sums of both signs there.
    """
    limit = LIMIT[bits]
    picks = rng.random((build.num_ant, CHANNELS, TIMES, POLS, 2)) < 0.5
    samples = np.where(picks, -limit, limit - 1).astype(np.int64)
    samples[:, 0, :16] = -limit
    samples[:, 1, :16] = limit - 1
    return samples


def extreme_weights(rng, build):
    """Gain parts of -128 and 127 only, slopes of whole quarter and eighth turns and random ones."""
    gains = np.where(rng.random((BEAMS, build.signals, 2)) < 0.5, -128, 127)
    gains[0] = -128
    slopes = rng.integers(0, 1 << 16, size=(BEAMS, build.num_ant))
    slopes[0] = 0
    slopes[1, ::2] = 1 << 13
    return Weights(gains, slopes)


def largest_shift(build, bits):
    """Shift that keeps the largest sum of the build and width inside 127."""
    peak = build.num_ant * 181 * math.hypot(LIMIT[bits], LIMIT[bits])
    return math.ceil(math.log2(peak / 127))


def enabled(build, skip=()):
    return build.all_antennas & ~sum(1 << a for a in skip)


def sanity(errors, log):
    fail_on(errors, log)


# ----------------------------------------------------------------------------
# Model
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_beam_model_selfcheck(dut):
    """Beam model against direct arithmetic, packet layout and round trip."""
    assert test_model.run_beams(base_seed())


# ----------------------------------------------------------------------------
# Random data
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_beam_random_4bit(dut):
    """4 bits: four beams in full polarization, two in parallel hand, one beam on the same bank."""
    env = await new_env(dut, 700)
    build = env.build
    rng = env.rng
    base = env.full_config()
    session = BeamSession(env, base)

    full = beam_config(base.copy(interval=1), ALL_BEAMS, random_shifts(rng, build, 4))
    await session.segment(full, [(0x0000_1000, 0), (0x0000_1001, 0)], random_weights(rng, build))
    parallel = beam_config(base.copy(mode=PARALLEL), 0b1010, random_shifts(rng, build, 4))
    await session.segment(parallel, [(0x0000_2000, 0)], random_weights(rng, build))
    single = beam_config(base, 0b0100, random_shifts(rng, build, 4))
    await session.segment(single, [(0x0000_3000, 0)])
    _, _, frames = await check_beam_run(session, least_frames=4)
    banks = [frame.config.beam_bank for frame in frames]
    assert banks == [1, 1, 0, 0], f"stimulus: frames ran on banks {banks}"


@cocotb.test()
async def test_beam_random_8bit(dut):
    """8 bits with -128 in the samples: four beams in full polarization, two in parallel hand."""
    env = await new_env(dut, 710)
    build = env.build
    rng = env.rng
    base = env.full_config().copy(bits=8)
    session = BeamSession(env, base)
    full = beam_config(base, ALL_BEAMS, random_shifts(rng, build, 8))
    await session.segment(full, [(0x0001_0000, 0)], random_weights(rng, build))
    parallel = beam_config(base.copy(mode=PARALLEL), 0b0110, random_shifts(rng, build, 8))
    await session.segment(parallel, [(0x0001_0100, 0)], random_weights(rng, build))
    await check_beam_run(session, least_frames=2)


# ----------------------------------------------------------------------------
# Point source
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_beam_point_source(dut):
    """A common signal with a per-antenna phase ramp: the beam whose slopes match it is coherent."""
    env = await new_env(dut, 720)
    build = env.build
    rng = env.rng
    bits = 8
    base = env.full_config(groups=2).copy(bits=bits)
    session = BeamSession(env, base)

    # Beam 0 matches the ramp, beam 1 is random, beam 2 adds a random offset per antenna, beam 3 has none
    ramp = rng.integers(0, 1 << 16, size=build.num_ant)
    weights = flat_weights(build)
    weights.slopes[0] = ramp
    weights.slopes[1] = rng.integers(0, 1 << 16, size=build.num_ant)
    weights.slopes[2] = (ramp + rng.integers(4096, 61440, size=build.num_ant)) % (1 << 16)
    weights.slopes[3] = 0
    keys = [(0x0002_0000, 0), (0x0002_0000, 1)]
    data = {key: point_source(rng, build, key[1], ramp, bits, POINT_AMPLITUDE) for key in keys}
    shift = round(math.log2(build.num_ant * 126 * POINT_AMPLITUDE / POINT_OUTPUT))
    config = beam_config(base, ALL_BEAMS, (shift,) * BEAMS)
    await session.segment(config, keys, weights, data=data)
    _, _, frames = await check_beam_run(session, least_frames=2)
    # Channel 0 has theta = 0 for every slope, so every beam is coherent there
    errors = []
    for frame in frames:
        channels = [i for i in range(CHANNELS) if 4 * frame.group + i]
        errors += power_errors(frame, 0, POINT_RATIO, channels)
    sanity(errors, env.log)


# ----------------------------------------------------------------------------
# Extremes and saturation
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_beam_extremes(dut):
    """Samples of -8 and -128 with gain parts of -128 and 127, shifts up to the largest sum."""
    env = await new_env(dut, 730)
    build = env.build
    rng = env.rng
    session = BeamSession(env, env.full_config())
    for bits, t in ((4, 0x0003_0000), (8, 0x0003_0100)):
        base = env.full_config().copy(bits=bits)
        top = largest_shift(build, bits)
        config = beam_config(base, ALL_BEAMS, (top - 1, top, top - 3, 15))
        data = {(t, 0): extreme_samples(rng, build, bits)}
        await session.segment(config, [(t, 0)], extreme_weights(rng, build), data=data)
    _, _, frames = await check_beam_run(session, least_frames=2)

    # Beam 0 must come within 1 % of the bound, or the shifts test little
    errors = []
    for frame, bits in zip(frames, (4, 8)):
        sums = beam_sums(build, session.frames[(frame.t, frame.group)], frame.mask, frame.config, frame.t,
                         frame.group, *session.weights_for(frame))
        peak = int(np.abs(sums[0]).max())
        bound = build.num_ant * 181 * math.hypot(LIMIT[bits], LIMIT[bits])
        if peak < 0.99 * bound:
            errors.append(f"stimulus: largest sum of beam 0 at {bits} bits is {peak}, bound {bound:.0f}")
    sanity(errors, env.log)


@cocotb.test()
async def test_beam_saturation(dut):
    """Shifts 0 to 3 saturate every beam; the trailer counts and BEAM_SATURATED against the model."""
    env = await new_env(dut, 740)
    build = env.build
    rng = env.rng
    base = env.full_config()
    session = BeamSession(env, base)
    config = beam_config(base, ALL_BEAMS, (0, 1, 2, 3))
    await session.segment(config, [(0x0004_0000, 0)], random_weights(rng, build))
    _, _, frames = await check_beam_run(session, least_frames=1)
    errors = [f"stimulus: beam {beam} did not saturate" for beam in range(BEAMS) if not frames[0].saturated[beam]]
    total = frames[0].outputs.size
    if sum(frames[0].saturated) == total:
        errors.append("stimulus: every component saturated, so no value is checked")
    sanity(errors, env.log)


# ----------------------------------------------------------------------------
# Absent antennas
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_beam_flagged(dut):
    """Disabled, missing and SK-flagged antennas leave the beams and the header mask, at 4 and 8 bits."""
    env = await new_env(dut, 750)
    build = env.build
    rng = env.rng
    disabled = (2, build.num_ant - 3)
    missing = 5
    flagged = build.num_ant - 1
    session = BeamSession(env, env.full_config(), close_timeout=SHORT_TIMEOUT)
    for bits, t in zip((4, 8), FLAGGED_TIMES):
        base = env.full_config(enable=enabled(build, disabled)).copy(bits=bits)
        base = base.with_sk(0, 1, *TONE_FAILS)
        config = beam_config(base, 0b1011, random_shifts(rng, build, bits))

        # Frame t lacks one antenna and closes by timeout, both frames carry a tone that SK flags
        keys = [(t, 0), (t + 1, 0)]
        data = {}
        for key in keys:
            samples = rng.integers(-LIMIT[bits], LIMIT[bits], size=(build.num_ant, CHANNELS, TIMES, POLS, 2))
            samples[flagged] = sk_support.tone(bits)
            data[key] = samples
        await session.load_weights(random_weights(rng, build))
        begin = await session.start_beams(config, swap=True) + 200
        senders = [a for a in range(build.num_ant) if (config.enable >> a) & 1]
        session.frame(keys[0][0], 0, begin, antennas=[a for a in senders if a != missing], data=data[keys[0]])
        session.frame(keys[1][0], 0, begin, antennas=senders, data=data[keys[1]])
        await env.until(begin + SHORT_TIMEOUT + TIMEOUT_MARGIN)
        await session.finish()
    ingest, _, frames = await check_beam_run(session, least_frames=4)
    errors = []
    flags = sorted({(flag.key, flag.antenna) for flag in ingest.sk_flags})
    want_flags = sorted({((t + d) & 0xFFFF_FFFF, 0) for t in FLAGGED_TIMES for d in (0, 1)})
    if [key for key, _ in flags] != want_flags or any(a != flagged for _, a in flags):
        errors.append(f"stimulus: SK flags {flags}, meant antenna {flagged} in every frame")
    for frame in frames:
        left_out = (*disabled, flagged) + ((missing,) if frame.t in FLAGGED_TIMES else ())
        absent = [a for a in left_out if (frame.mask >> a) & 1]
        if absent or frame.mask == 0:
            errors.append(f"stimulus: frame {frame.t} mask 0x{frame.mask:x} holds antennas {absent}")
    if ingest.counts["FRAME_TIMEOUT"] != 2:
        errors.append(f"stimulus: {ingest.counts['FRAME_TIMEOUT']} frames timed out, meant 2")
    sanity(errors, env.log)


# ----------------------------------------------------------------------------
# Walsh demodulation
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_beam_walsh(dut):
    """Demodulation with p = 3, B = 1 and p = 8, B = 1: signs and blanked spectra in every beam."""
    env = await new_env(dut, 760)
    build = env.build
    rng = env.rng
    session = BeamSession(env, env.full_config())
    segments = ((3, 1, near_wrap(rng), [(0x0006_0000, 0), (0x0006_0001, 0)]), (8, 1, 0x0080, [(0x0006_0100, 0)]))
    for step, blank, offset, keys in segments:
        config = walsh_config(env, step, blank, offset, interval=1)
        config = beam_config(config, 0b1101, random_shifts(rng, build, 4))
        await session.segment(config, keys, random_weights(rng, build))
    _, _, frames = await check_beam_run(session, least_frames=3)
    errors = []
    for frame in frames:
        samples = session.frames[(frame.t, frame.group)]
        gains, slopes = session.weights_for(frame)
        with_walsh = beam_sums(build, samples, frame.mask, frame.config, frame.t, frame.group, gains, slopes)
        without = beam_sums(build, samples, frame.mask, frame.config.copy(walsh_enable=0), frame.t, frame.group,
                            gains, slopes)
        if np.array_equal(with_walsh, without):
            errors.append(f"stimulus: frame {frame.t} beams do not change with demodulation")
    sanity(errors, env.log)


# ----------------------------------------------------------------------------
# Absolute channel numbers
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_beam_channels(dut):
    """G = 256 with frames of groups 63, 128, 254 and 255 only, so channels reach 1,023.

    Subarray 0 holds block 0 alone, so each group reads out as one tile, and
    the antennas of block 2, in no subarray, still add to the beams.
    """
    env = await new_env(dut, 770, memory_bytes=CHANNEL_MEMORY)
    env.bases = CHANNEL_BASES
    build = env.build
    rng = env.rng
    antennas = list(range(8)) + [16, 17, 18, 19]
    base = env.full_config(groups=CHANNEL_GROUPS, enable=sum(1 << a for a in antennas))
    base = base.with_subarray(build, 0, 0b0001, 0)
    session = BeamSession(env, base)
    weights = random_weights(rng, build)
    config = beam_config(base, ALL_BEAMS, (typical_shift(build, 4, len(antennas)),) * BEAMS)
    keys = [(0x0007_0000, group) for group in CHANNEL_KEYS]
    await session.segment(config, keys, weights)
    _, integration, frames = await check_beam_run(session, least_frames=len(keys))
    errors = []
    if [frame.group for frame in frames] != list(CHANNEL_KEYS):
        errors.append(f"stimulus: beam frames of groups {[frame.group for frame in frames]}")
    if len(integration.integrations()) != 1:
        errors.append(f"stimulus: {len(integration.integrations())} integrations, meant one in half 0")
    sanity(errors, env.log)


# ----------------------------------------------------------------------------
# Test pattern source
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_beam_tpg(dut):
    """Common pattern with four beams: correlator and beams exact on the pattern's own samples."""
    env = await new_env(dut, 780)
    build = env.build
    rng = env.rng
    frames = 2
    settings = TpgSettings(pattern=PATTERN_COMMON, period=TPG_PERIOD, seed=0x0BEA_0001, t0=40,
                           antennas=build.all_antennas)
    base = env.full_config(interval=1)
    config = beam_config(base, ALL_BEAMS, random_shifts(rng, build, 4))
    session = BeamSession(env, config, close_timeout=100_000)
    await session.load_weights(random_weights(rng, build))
    await write_tpg(env, settings)
    started = await session.start_beams(config, swap=True)
    schedule = PatternSchedule(settings, build, started + TPG_SETTLE, frames)
    session.packets.extend(schedule.packets)
    await env.until(schedule.quiet_point(frames - 1))
    await session.stop()
    await env.wait_stopped(limit=400_000)
    await env.cycles(200)
    await check_beam_run(session, least_frames=frames, loose=("TOKEN_HELD", "EXT_DISCARDED"))
