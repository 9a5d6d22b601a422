# ============================================================================
# test_top_tpg.py : top-level tests of the test pattern source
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

from hx_model import Build, Config, InPacket, frame_products, pair_weights  # noqa: E402
from hx_packets import DEFS, PAYLOAD_BEATS, unpack_payload  # noqa: E402
from hx_regs import RESP_OKAY  # noqa: E402
from hx_tpg_model import (  # noqa: E402
    PATTERN_COMMON, PATTERN_INDEPENDENT, REGISTERS as TPG_REGISTERS, PatternSchedule, TpgSettings,
    clamp, packet_samples, payload_raw, payload_words, raw_samples, reset_values, rotation_errors,
    xorshift,
)
from test_top import Session, base_seed, check_all  # noqa: E402
from top_flow_support import powered_env, read_event, read_register, write_tpg  # noqa: E402

LARGE_SHARES = [
    ["test_tpg_model_selfcheck", "test_tpg_common", "test_tpg_independent", "test_tpg_antenna_enable"],
    ["test_tpg_8bit", "test_tpg_external_discarded", "test_tpg_reset_in_run"],
]

SUITES = [
    {"name": f"top_tpg_large_{share}", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_large.f"],
     "checkers": True, "timeout_s": 1800, "units": ["hx_xeng"], "tests": tests}
    for share, tests in zip("ab", LARGE_SHARES)
] + [
    {"name": "top_tpg_small", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": 1800, "units": ["hx_xeng"]},
]

warnings.filterwarnings("ignore", category=DeprecationWarning)

# The START write takes effect a cycle or two before its response returns,
# so frame 0 is stamped two cycles after the response. The model needs the
# stamps only to 64 cycles, and the tests keep every close and stop farther
# away than that.
FIRST_FRAME_AFTER_RESPONSE = 2
PERIOD = 4_096
PERIOD_TWO_GROUPS = 6_000
PERIOD_8BIT = 8_192
LONG_TIMEOUT = 100_000
LOOSE = ("TOKEN_HELD", "EXT_DISCARDED")


# ----------------------------------------------------------------------------
# Model self-check
# ----------------------------------------------------------------------------
def check_tpg_model(seed=1):
    rng = np.random.default_rng(seed)

    # xorshift and lane stepping
    assert xorshift(1) == 270_369
    settings = TpgSettings(seed=int(rng.integers(0, 1 << 32)), t0=77, pattern=PATTERN_INDEPENDENT)
    words = payload_words(settings.seed, 77, 3, 5, PATTERN_INDEPENDENT, 4)
    lane = int(words[0, 7])
    for beat in range(1, words.shape[0]):
        lane = xorshift(lane)
        assert lane == int(words[beat, 7]), f"lane 7 beat {beat}"
    start = (settings.seed ^ 77 ^ (3 << 16) ^ (5 << 8) ^ ((8 * 0x9E37_79B9) & 0xFFFF_FFFF)) | 1
    assert int(words[0, 7]) == start
    assert payload_words(settings.seed, 77, 3, 5, PATTERN_COMMON, 4)[0, 7] == start ^ (5 << 8) | 1

    # payload layout against the independent byte-table decoder
    for bits in (4, 8):
        raw = payload_raw(settings.seed, 12, 1, 2, PATTERN_INDEPENDENT, bits)
        assert len(raw) == PAYLOAD_BEATS[bits] * 64
        assert np.array_equal(raw_samples(raw, bits), unpack_payload(raw, bits)), f"{bits}-bit layout"
        limit = 1 << (bits - 1)
        decoded = raw_samples(raw, bits)
        assert (decoded == -limit).any(), "no negative limit drawn, clamp unexercised"
        samples = clamp(decoded, bits)
        assert samples.min() == -limit + 1 and samples.max() == limit - 1

    # common pattern: rotation rule holds on einsum products, independent one breaks it
    for name in ("small", "large"):
        build = Build(name)
        mode = DEFS["HX_MODE_FULL"]
        for bits in (4, 8):
            common = TpgSettings(pattern=PATTERN_COMMON, bits=bits, antennas=build.all_antennas)
            frame = np.stack([packet_samples(common, 9, 0, a) for a in range(build.num_ant)])
            assert np.array_equal(frame[5], np.stack([-frame[4][..., 1], frame[4][..., 0]], axis=-1))
            words = frame_products(build, mode, frame, build.all_antennas).reshape(-1, 2)
            errors = rotation_errors(build, mode, words, list(range(build.num_ant)))
            assert not errors, errors
            broken = words.copy()
            broken[300, 1] += 1
            assert rotation_errors(build, mode, broken, list(range(build.num_ant)))
        mask = build.all_antennas & ~(1 << 3)
        present = [a for a in range(build.num_ant) if (mask >> a) & 1]
        frame = np.stack([packet_samples(common, 9, 0, a) for a in range(build.num_ant)])
        words = frame_products(build, mode, frame, mask).reshape(-1, 2)
        assert not rotation_errors(build, mode, words, present)
        assert rotation_errors(build, mode, words, list(range(build.num_ant)))
        other = TpgSettings(pattern=PATTERN_INDEPENDENT, antennas=build.all_antennas)
        frame = np.stack([packet_samples(other, 9, 0, a) for a in range(build.num_ant)])
        words = frame_products(build, mode, frame, build.all_antennas).reshape(-1, 2)
        assert rotation_errors(build, mode, words, list(range(build.num_ant)))

    # pacing: period, or back to back when a frame is longer than the period
    build = Build("small")
    paced = PatternSchedule(TpgSettings(period=4_096, antennas=build.all_antennas), build, 100, 3)
    assert paced.frame_starts == [100, 4_196, 8_292]
    assert paced.frame_ends[0] == 100 + 32 * 33 - 1
    assert [p.start for p in paced.packets[:2]] == [100, 133]
    packed = PatternSchedule(TpgSettings(period=10, groups=2, antennas=0b101), build, 0, 2)
    assert packed.frame_starts == [0, 4 * 33]
    assert [(p.group, p.antenna) for p in packed.packets[:4]] == [(0, 0), (0, 2), (1, 0), (1, 2)]
    return True


@cocotb.test()
async def test_tpg_model_selfcheck(dut):
    """Pattern model: xorshift, payload layout, clamp, rotation rule, pacing."""
    assert check_tpg_model(base_seed())


# ----------------------------------------------------------------------------
# Pattern runs
# ----------------------------------------------------------------------------
class PatternRun:
    """One START to STOP of the pattern source with its schedule and samples."""

    def __init__(self, env, settings, config, frames, close_timeout=LONG_TIMEOUT):
        self.env = env
        self.settings = settings
        self.frames = frames
        self.session = Session(env, config, close_timeout=close_timeout)
        self.schedule = None
        self.accepted_samples = []

    async def start(self):
        env = self.env
        await self.session.configure()
        await write_tpg(env, self.settings)
        started = await self.session.start()
        self.schedule = PatternSchedule(self.settings, env.build, started + FIRST_FRAME_AFTER_RESPONSE,
                                        self.frames)
        self.session.packets.extend(self.schedule.packets)
        for frame in range(self.frames):
            assert self.schedule.gap(frame) >= 400, "stimulus: no quiet gap after a pattern frame"
        return started

    async def sample_accepted(self, frame):
        """PKT_ACCEPTED in the quiet gap after a frame, compared with the model later."""
        await self.env.until(self.schedule.quiet_point(frame))
        cycle = self.env.cycle
        self.accepted_samples.append((cycle, await read_event(self.env, "PKT_ACCEPTED")))

    async def finish(self, limit=400_000):
        env = self.env
        await env.until(self.schedule.quiet_point(self.frames - 1))
        await self.session.stop()
        await env.wait_stopped(limit=limit)
        await env.cycles(200)

    def pacing_errors(self):
        errors = []
        for cycle, value in self.accepted_samples:
            expected = sum(1 for p in self.schedule.packets if p.outcome == "PKT_ACCEPTED" and p.end < cycle)
            if value != expected:
                errors.append(f"PKT_ACCEPTED {value} at cycle {cycle}, pattern schedule gives {expected}")
        return errors


def data_packets(env):
    return [p for p in env.sink.packets if p.is_data]


def rotation_check(env, mode, present):
    errors = []
    checked = 0
    for packet in data_packets(env):
        if not packet.header["frames"]:
            continue
        checked += 1
        for text in rotation_errors(env.build, mode, packet.words().astype(np.int64), present):
            errors.append(f"integration {packet.header['index']} group {packet.header['group']}: {text}")
    if not checked:
        errors.append("no data packet with frames to check the rotation rule on")
    return errors


def report(env, errors):
    for text in errors[:40]:
        env.log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


async def single_run(dut, offset, settings, config, frames, sample_frames=()):
    env = await powered_env(dut, offset)
    settings.antennas = settings.antennas or env.build.all_antennas
    config.enable = env.build.all_antennas
    run = PatternRun(env, settings, config, frames)
    await run.start()
    for frame in sample_frames:
        await run.sample_accepted(frame)
    await run.finish()
    _, integration, seen = await check_all(run.session, loose=LOOSE)
    return env, run, integration, seen


def pattern_config(bits=4, groups=1, interval=1, enable=0):
    return Config(mode=DEFS["HX_MODE_FULL"], bits=bits, interval=interval, groups=groups, enable=enable)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_tpg_common(dut):
    """Common pattern, two groups, bit-exact, pacing and the rotation rule from the output alone."""
    settings = TpgSettings(pattern=PATTERN_COMMON, groups=2, period=PERIOD_TWO_GROUPS, seed=0x0BAD_F00D, t0=6)
    env, run, integration, seen = await single_run(
        dut, 400, settings, pattern_config(groups=2, interval=1), 2, sample_frames=(0, 1))
    errors = run.pacing_errors()
    errors += rotation_check(env, DEFS["HX_MODE_FULL"], list(range(env.build.num_ant)))
    discarded = await read_event(env, "EXT_DISCARDED")
    if discarded:
        errors.append(f"EXT_DISCARDED {discarded} with no external packet")
    if seen["FRAME_ACCEPTED"] != 4:
        errors.append(f"FRAME_ACCEPTED {seen['FRAME_ACCEPTED']}, expected 4")
    report(env, errors)
    env.log.info(f"common pattern: {len(env.sink.packets)} packets exact, rotation rule holds")


@cocotb.test()
async def test_tpg_independent(dut):
    """Independent pattern from an odd t0: a partial and a full integration, bit-exact."""
    settings = TpgSettings(pattern=PATTERN_INDEPENDENT, period=PERIOD, seed=0x5EED_0001, t0=11)
    env, run, integration, seen = await single_run(
        dut, 410, settings, pattern_config(interval=1), 3, sample_frames=(0,))
    errors = run.pacing_errors()
    indices = [i.index for i in integration.integrations()]
    if indices != [5, 6]:
        errors.append(f"model integrations {indices}, stimulus meant [5, 6]")
    report(env, errors)


@cocotb.test()
async def test_tpg_8bit(dut):
    """Common pattern at 8 bits, one integration of two frames, bit-exact and rotation rule."""
    settings = TpgSettings(pattern=PATTERN_COMMON, bits=8, period=PERIOD_8BIT, seed=0x0808_0808, t0=20)
    env, run, integration, seen = await single_run(
        dut, 420, settings, pattern_config(bits=8, interval=1), 2, sample_frames=(0,))
    errors = run.pacing_errors()
    errors += rotation_check(env, DEFS["HX_MODE_FULL"], list(range(env.build.num_ant)))
    widths = {p.header["width"] for p in env.sink.packets}
    if widths != {1}:
        errors.append(f"output WIDTH fields {widths}, expected 8-bit only")
    report(env, errors)


@cocotb.test()
async def test_tpg_antenna_enable(dut):
    """Two pattern antennas off: flagged in every frame, weights zero on their pairs."""
    env = await powered_env(dut, 430)
    build = env.build
    silent = (3, build.num_ant - 2)
    senders = build.all_antennas & ~sum(1 << a for a in silent)
    settings = TpgSettings(pattern=PATTERN_COMMON, period=PERIOD, seed=0x00C0_FFEE, t0=40, antennas=senders)
    run = PatternRun(env, settings, pattern_config(interval=2, enable=build.all_antennas), 3)
    await run.start()
    await run.sample_accepted(0)
    await run.finish()
    ingest, integration, seen = await check_all(run.session, loose=LOOSE)

    errors = run.pacing_errors()
    present = [a for a in range(build.num_ant) if (senders >> a) & 1]
    errors += rotation_check(env, DEFS["HX_MODE_FULL"], present)
    if seen["FRAME_INCOMPLETE"] != 3 or seen["FRAME_ACCEPTED"] != 3:
        errors.append(f"FRAME_INCOMPLETE {seen['FRAME_INCOMPLETE']}, FRAME_ACCEPTED {seen['FRAME_ACCEPTED']}, "
                      f"expected 3 and 3")
    expected = pair_weights(build, senders)
    for packet in env.sink.packets:
        if packet.is_data:
            continue
        weights = packet.weights().astype(np.int64)
        frames = packet.header["frames"]
        if not np.array_equal(weights, expected * frames):
            bad = np.flatnonzero(weights != expected * frames)
            errors.append(f"weights of integration {packet.header['index']} differ at {len(bad)} pairs")
    rows, cols = np.triu_indices(build.num_ant)
    silent_pairs = np.isin(rows, silent) | np.isin(cols, silent)
    if not silent_pairs.any() or expected[silent_pairs].any():
        errors.append("weight expectation does not zero the silent antennas")
    report(env, errors)


@cocotb.test()
async def test_tpg_external_discarded(dut):
    """Packets on s_axis during a pattern run are discarded at tlast and counted, tready high."""
    env = await powered_env(dut, 440)
    build = env.build
    settings = TpgSettings(pattern=PATTERN_INDEPENDENT, period=PERIOD, seed=0x0E87_0001, t0=60,
                           antennas=build.all_antennas)
    run = PatternRun(env, settings, pattern_config(interval=0, enable=build.all_antennas), 2)
    await run.start()

    # four good packets on keys of the pattern, one bad magic, then one long one
    burst_at = run.schedule.frame_starts[0] + 50
    external = []
    for antenna in (0, 1, build.num_ant - 1):
        external.append(InPacket(antenna, 0, 60, env.random_frame()[antenna]))
    external.append(InPacket(2, 0, 61, env.random_frame()[2], magic=0x1234_5678))
    long_packet = InPacket(4, 0, 61, env.random_frame()[4], extra_beats=600)
    external.append(long_packet)
    for packet in external:
        env.source.send(packet, burst_at)

    errors = []
    short_end = burst_at + 4 * (1 + DEFS["HX_PAYLOAD4_BEATS"])
    await env.until(short_end + 250)
    middle = await read_event(env, "EXT_DISCARDED")
    await env.wait_source()
    await env.cycles(100)
    after = await read_event(env, "EXT_DISCARDED")
    if long_packet.start is None or not (long_packet.start < short_end + 250 < long_packet.end):
        errors.append("stimulus: the long packet did not span the middle read")
    if middle != 4 or after != 5:
        errors.append(f"EXT_DISCARDED {middle} inside the long packet and {after} after it, expected 4 and 5")
    await run.finish()

    late = InPacket(5, 0, 62, env.random_frame()[5])
    env.source.send(late, env.cycle + 10)
    await env.wait_source()
    await env.cycles(100)
    _, _, seen = await check_all(run.session, loose=LOOSE)
    discarded = await read_event(env, "EXT_DISCARDED")
    if discarded != 6 or seen["STOPPED_PKT"]:
        errors.append(f"EXT_DISCARDED {discarded} and STOPPED_PKT {seen['STOPPED_PKT']} after a packet "
                      f"while stopped, expected 6 and 0")
    if env.tready_low:
        errors.append(f"s_axis_tready low in {env.tready_low} cycles")
    report(env, errors)


@cocotb.test()
async def test_tpg_reset_in_run(dut):
    """Reset inside a pattern frame, register read and packet in the first cycle, then a clean run."""
    env = await powered_env(dut, 450)
    build = env.build
    settings = TpgSettings(pattern=PATTERN_COMMON, period=PERIOD, seed=0x0000_FACE, t0=100,
                           antennas=build.all_antennas)
    run = PatternRun(env, settings, pattern_config(interval=1, enable=build.all_antennas), 3)
    await run.start()
    middle_of_frame = run.schedule.frame_starts[1] + (run.schedule.frame_ends[1] - run.schedule.frame_starts[1]) // 2
    await env.until(middle_of_frame)
    await env.assert_reset()
    await env.cycles(5)

    # register read and packet in the first cycle after reset
    stray = InPacket(0, 0, 5, env.random_frame()[0])
    env.source.send(stray, env.cycle + 1)
    read = cocotb.start_soon(read_register(env, TPG_REGISTERS["TPG_CTRL"]))
    await env.release_reset()
    await env.cycles(40)
    value, response = await read
    errors = []
    if stray.start != env.release_edge + 4:
        errors.append(f"first beat taken {stray.start - env.release_edge} edges after reset release")
    if response != RESP_OKAY or value != reset_values(build.num_ant)["TPG_CTRL"]:
        errors.append(f"TPG_CTRL read in the first cycle after reset: 0x{value:x} ({response})")
    await env.wait_sweep()
    for name, reset_value in reset_values(build.num_ant).items():
        seen, _ = await read_register(env, TPG_REGISTERS[name])
        if seen != reset_value:
            errors.append(f"{name} 0x{seen:x} after reset, reset value 0x{reset_value:x}")
    if await read_event(env, "STOPPED_PKT") != 1 or await read_event(env, "EXT_DISCARDED") != 0:
        errors.append("the packet after reset must reach ingest as STOPPED_PKT, the source being off")
    report(env, errors)

    # clean pattern run after reset
    again = PatternRun(env, TpgSettings(pattern=PATTERN_COMMON, period=PERIOD, seed=0x0000_FACE, t0=100,
                                        antennas=build.all_antennas),
                       pattern_config(interval=1, enable=build.all_antennas), 2)
    again.session.packets.append(stray)
    await again.start()
    await again.finish()
    _, _, seen = await check_all(again.session, loose=LOOSE)
    errors = rotation_check(env, DEFS["HX_MODE_FULL"], list(range(build.num_ant)))
    if seen["STOPPED_PKT"] != 1:
        errors.append(f"STOPPED_PKT {seen['STOPPED_PKT']}")
    report(env, errors)


if __name__ == "__main__":
    check_tpg_model()
    print("pattern model self-check passed")
