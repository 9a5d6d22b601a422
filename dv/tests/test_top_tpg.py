# ============================================================================
# test_top_tpg.py : top-level tests of the test pattern source
# ============================================================================

import sys
import warnings
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from hx_model import Build, Config, InPacket, frame_products, pair_weights, square_weights  # noqa: E402
from hx_packets import DEFS, KEEP_ALL, PAYLOAD_BEATS, input_packet, parse_input_header, unpack_payload  # noqa: E402
from hx_ports import Input  # noqa: E402
from hx_regs import CTRL_START, CTRL_STOP, RESP_OKAY, RUN_STOPPED  # noqa: E402
from hx_tpg_model import (  # noqa: E402
    PATTERN_COMMON, PATTERN_INDEPENDENT, REGISTERS as TPG_REGISTERS, START_DELAY, PatternSchedule,
    TpgSettings,
    clamp, packet_samples, payload_raw, payload_words, raw_samples, reset_values, rotation_errors,
    xorshift,
)
from test_top import OUTCOMES, Session, base_seed, check_all  # noqa: E402
from top_flow_support import powered_env, read_event, read_register, write_tpg  # noqa: E402

LARGE_SHARES = [
    ["test_tpg_model_selfcheck", "test_tpg_common", "test_tpg_independent", "test_tpg_antenna_enable"],
    ["test_tpg_8bit", "test_tpg_external_discarded", "test_tpg_reset_in_run", "test_tpg_frame_timing"],
]

SUITES = [
    {"name": f"top_tpg_large_{share}", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_large.f"],
     "checkers": True, "timeout_s": 1800, "units": ["hx_xeng"], "tests": tests}
    for share, tests in zip("ab", LARGE_SHARES)
] + [
    {"name": "top_tpg_small", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": 1800, "units": ["hx_xeng"]},
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "top_tpg_large_a": 103,
    "top_tpg_large_b": 115,
    "top_tpg_small":   67,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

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
SHORT_PERIOD = 100
LOOSE = ("TOKEN_HELD", "EXT_DISCARDED")
STREAM_TDATA_LSB = DEFS["HX_AXIS_KEEP_W"] + 1
RESTART_POLL_LIMIT = 2_000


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


class WriteWatch:
    """Cycle in which each s_axil write takes effect, read at the port.

    A write takes effect in the cycle after its address and data have both
    been accepted. The handshakes are read at the falling edge, half a cycle
    before the rising edge that samples them.
    """

    def __init__(self, env):
        self.env = env
        self.effects = []
        self.ports = [Input(getattr(env.dut, f"s_axil_{name}")).read
                      for name in ("awvalid", "awready", "wvalid", "wready")]
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        falling = FallingEdge(self.env.dut.clk)
        awvalid, awready, wvalid, wready = self.ports
        address_edge = None
        data_edge = None
        while True:
            await falling
            edge = self.env.cycle + 1
            if address_edge is None and awvalid() and awready():
                address_edge = edge
            if data_edge is None and wvalid() and wready():
                data_edge = edge
            if address_edge is not None and data_edge is not None:
                self.effects.append(max(address_edge, data_edge) + 1)
                address_edge = None
                data_edge = None

    async def write_ctrl(self, bits, effect=None, latency=None):
        """CTRL write, placed so that it takes effect in cycle effect; returns the measured cycle."""
        env = self.env
        if effect is not None:
            assert env.cycle < effect - latency, f"testbench at cycle {env.cycle}, write due at {effect - latency}"
            await env.until(effect - latency)
        else:
            await env.cycles(1)
        called = env.cycle
        count = len(self.effects)
        await env.regs.write("CTRL", bits)
        assert len(self.effects) == count + 1, "CTRL write not seen at the port"
        return self.effects[-1], self.effects[-1] - called

    def close(self):
        self.task.cancel()


class StreamWatch:
    """Beats that hx_tpg hands to hx_ingest, each with its transfer edge.

    The pattern packets never reach a port of the block, so they are read
    from the checkers bound into hx_tpg, whose inputs are its output port.
    """

    def __init__(self, env):
        self.env = env
        try:
            framing = env.dut.tpg.u_tpg_checker
            stream = env.dut.tpg.u_tpg_stream_checker
            ports = (framing.m_axis_tvalid, framing.m_axis_tready, stream.data)
        except AttributeError as error:
            raise AssertionError(f"checkers bound into hx_tpg not found: {error}") from error
        self.valid, self.ready, self.data = (Input(port).read for port in ports)
        self.beats = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        falling = FallingEdge(self.env.dut.clk)
        while True:
            await falling
            if self.valid() and self.ready():
                word = self.data()
                self.beats.append((self.env.cycle + 1, word >> STREAM_TDATA_LSB, (word >> 1) & KEEP_ALL,
                                   word & 1))

    def packets(self):
        """Beats split at tlast; an unfinished packet comes last."""
        packets = []
        current = []
        for beat in self.beats:
            current.append(beat)
            if beat[3]:
                packets.append(current)
                current = []
        if current:
            packets.append(current)
        return packets

    def close(self):
        self.task.cancel()


def stream_errors(seen, expected, label):
    """Watched packets against the model's: header edge, key, every beat and the last edge."""
    errors = []
    if len(seen) != len(expected):
        errors.append(f"{label}: {len(seen)} packets at the ingest port, pattern schedule gives {len(expected)}")
    for index, (beats, packet) in enumerate(zip(seen, expected)):
        name = f"{label}, packet {index} (t {packet.t}, group {packet.group}, antenna {packet.antenna})"
        header = parse_input_header(beats[0][1])
        if beats[0][0] != packet.start:
            errors.append(f"{name}: header at edge {beats[0][0]}, pattern schedule gives {packet.start}")
        key = (header["t"], header["group"], header["antenna"])
        if key != (packet.t, packet.group, packet.antenna):
            errors.append(f"{name}: header carries t {key[0]}, group {key[1]}, antenna {key[2]}")
        edges = [beat[0] for beat in beats]
        if edges != list(range(edges[0], edges[0] + len(edges))):
            errors.append(f"{name}: idle cycle inside the packet")
        if edges[-1] != packet.end:
            errors.append(f"{name}: last beat at edge {edges[-1]}, pattern schedule gives {packet.end}")
        wanted = input_packet(packet.antenna, packet.group, packet.t, packet.samples, packet.bits)
        taken = [beat[1:] for beat in beats]
        if taken != wanted:
            differ = next((b for b, (x, y) in enumerate(zip(taken, wanted)) if x != y), min(len(taken), len(wanted)))
            errors.append(f"{name}: {len(taken)} beats, model {len(wanted)}, first difference at beat {differ}")
    return errors


async def outcome_total(env):
    counts = await env.read_counts()
    return sum(counts[name] for name in OUTCOMES)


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
    """Common pattern at 8 bits, one frame at n = 0, bit-exact and rotation rule."""
    settings = TpgSettings(pattern=PATTERN_COMMON, bits=8, period=PERIOD_8BIT, seed=0x0808_0808, t0=20)
    env, run, integration, seen = await single_run(
        dut, 420, settings, pattern_config(bits=8, interval=0), 1, sample_frames=(0,))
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
    matrix = pair_weights(build, senders)
    expected = square_weights(build, matrix, build.all_blocks)
    for packet in env.sink.packets:
        if packet.is_data:
            continue
        weights = packet.weights().astype(np.int64)
        frames = packet.header["frames"]
        if not np.array_equal(weights, expected * frames):
            bad = np.flatnonzero(weights != expected * frames)
            errors.append(f"weights of integration {packet.header['index']} differ at {len(bad)} pairs")
    rows, cols = np.indices(matrix.shape)
    silent_pairs = np.isin(rows, silent) | np.isin(cols, silent)
    if not silent_pairs.any() or matrix[silent_pairs].any():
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
                       pattern_config(interval=1, enable=build.all_antennas), 1)
    again.session.packets.append(stray)
    await again.start()
    await again.finish()
    _, _, seen = await check_all(again.session, loose=LOOSE)
    errors = rotation_check(env, DEFS["HX_MODE_FULL"], list(range(build.num_ant)))
    if seen["STOPPED_PKT"] != 1:
        errors.append(f"STOPPED_PKT {seen['STOPPED_PKT']}")
    report(env, errors)


@cocotb.test()
async def test_tpg_frame_timing(dut):
    """First pattern header 4 cycles after START, frames longer than their period back to back."""
    env = await powered_env(dut, 460)
    build = env.build

    # Group 1 is rejected as BAD_GROUP, so each frame ends in packets that no
    # frame waits for, and a STOP inside them cuts no accepted packet
    settings = TpgSettings(pattern=PATTERN_COMMON, groups=2, period=SHORT_PERIOD, seed=0x7111_0001, t0=30,
                           antennas=build.all_antennas)
    config = pattern_config(groups=1, interval=1, enable=build.all_antennas)
    session = Session(env, config, close_timeout=LONG_TIMEOUT)
    await session.configure()
    await write_tpg(env, settings)
    watch = WriteWatch(env)
    per_packet = PAYLOAD_BEATS[4] + 1
    errors = []

    # Bit-exact run, stopped in the middle of frame 1's rejected packets
    started, latency = await watch.write_ctrl(CTRL_START)
    session.controls.append((started, "start", config))
    schedule = PatternSchedule(settings, build, started + START_DELAY, 3)
    if schedule.frame_starts[1] != schedule.frame_ends[0] + 1:
        errors.append("stimulus: frame 1 does not follow frame 0 straight after")
    frame_packets = schedule.packets_per_frame
    target = schedule.packets[frame_packets + frame_packets * 3 // 4].start + per_packet // 2
    stopped, _ = await watch.write_ctrl(CTRL_STOP, target, latency)
    assert stopped == target, f"stimulus: STOP took effect in cycle {stopped}, planned for {target}"
    session.controls.append((stopped, "stop", None))
    session.packets.extend(p for p in schedule.packets if p.start <= stopped)
    await env.wait_stopped()
    await env.cycles(200)
    _, integration, seen = await check_all(session, loose=LOOSE)
    rejected = sum(1 for p in session.packets if p.group == 1)
    if [i.index for i in integration.integrations()] != [15] or seen["BAD_GROUP"] != rejected:
        errors.append(f"model integrations {[i.index for i in integration.integrations()]}, BAD_GROUP "
                      f"{seen['BAD_GROUP']}: stimulus meant one integration and {rejected} group 1 packets")

    # STOP on either side of a header: packets up to the STOP cycle reach
    # ingest. The first two probes open a frame that the STOP closes. For
    # the last two the block is set for 8 bits, so no pattern packet is
    # accepted and no frame is left to compute and read out after the STOP.
    rejecting = Session(env, pattern_config(bits=8, groups=1, interval=1, enable=build.all_antennas),
                        close_timeout=LONG_TIMEOUT)
    probes = [
        ("in the cycle before the third header of frame 0", lambda s: s.packets[2].start - 1, session),
        ("with the third header of frame 0", lambda s: s.packets[2].start, session),
        ("in the cycle before the first header of frame 1", lambda s: s.frame_starts[1] - 1, rejecting),
        ("with the first header of frame 1", lambda s: s.frame_starts[1], rejecting),
    ]
    configured = session
    for name, place, probe_session in probes:
        if probe_session is not configured:
            await probe_session.configure()
            configured = probe_session
        before = await outcome_total(env)
        accepted_before = await read_event(env, "PKT_ACCEPTED")
        started, latency = await watch.write_ctrl(CTRL_START)
        schedule = PatternSchedule(settings, build, started + START_DELAY, 2)
        target = place(schedule)
        stopped, _ = await watch.write_ctrl(CTRL_STOP, target, latency)
        assert stopped == target, f"stimulus: STOP took effect in cycle {stopped}, planned for {target}"
        await env.wait_stopped()
        await env.cycles(200)
        expected = sum(1 for p in schedule.packets if p.start <= stopped)
        reached = await outcome_total(env) - before
        accepted = await read_event(env, "PKT_ACCEPTED") - accepted_before
        env.log.info(f"STOP {stopped - started} cycles after START, {name}: {reached} packets reached ingest, "
                     f"{accepted} accepted")
        if probe_session is session and not accepted:
            errors.append(f"stimulus: the probe {name} opened no frame")
        if probe_session is rejecting and accepted:
            errors.append(f"stimulus: {accepted} of {reached} probe packets accepted with the block set for 8 bits")
        if reached != expected:
            errors.append(f"STOP {stopped - started} cycles after START, {name}: {reached} packets reached "
                          f"ingest, pattern schedule gives {expected}")
    watch.close()
    errors += env.check_port_rules()
    report(env, errors)


@cocotb.test()
async def test_tpg_start_latency(dut):
    """First pattern header 5 edges after the START write is accepted, read at the ingest port."""
    env = await powered_env(dut, 470)
    build = env.build

    # The block expects 8-bit packets, so every 4-bit pattern packet is
    # rejected as BAD_WIDTH, no frame opens and each STOP ends at once
    settings = TpgSettings(pattern=PATTERN_INDEPENDENT, period=PERIOD, seed=0x1A7E_0001, t0=0x200,
                           antennas=build.all_antennas)
    config = pattern_config(bits=8, groups=1, interval=0, enable=build.all_antennas)
    session = Session(env, config, close_timeout=LONG_TIMEOUT)
    await session.configure()
    await write_tpg(env, settings)
    watch = WriteWatch(env)
    stream = StreamWatch(env)
    errors = []

    # STOP a cycle before the third header, then in its cycle
    for offset in (-1, 0):
        first = len(stream.packets())
        before = await outcome_total(env)
        started, latency = await watch.write_ctrl(CTRL_START)
        schedule = PatternSchedule(settings, build, started + START_DELAY, 1)
        target = schedule.packets[2].start + offset
        stopped, _ = await watch.write_ctrl(CTRL_STOP, target, latency)
        assert stopped == target, f"stimulus: STOP took effect in cycle {stopped}, planned for {target}"
        sent = [p for p in schedule.packets if p.start <= stopped]
        await env.wait_stopped(poll=64)
        await env.cycles(100)

        # The write is accepted in the edge before it takes effect
        label = f"run with the STOP {offset} from the third header"
        run_packets = stream.packets()[first:]
        accepted = started - 1
        if run_packets:
            delay = run_packets[0][0][0] - accepted
            env.log.info(f"{label}: first header {delay} edges after the START write was accepted")
            if delay != 1 + START_DELAY:
                errors.append(f"{label}: first header {delay} edges after the START write was accepted "
                              f"in edge {accepted}, specification gives {1 + START_DELAY}")
        errors += stream_errors(run_packets, sent, label)
        reached = await outcome_total(env) - before
        if reached != len(sent):
            errors.append(f"{label}: {reached} packets reached ingest, pattern schedule gives {len(sent)}")
    stream.close()
    watch.close()
    errors += env.check_port_rules()
    report(env, errors)


@cocotb.test()
async def test_tpg_restart_in_packet(dut):
    """START while the packet of the last run is still being sent: frame 0 follows its last beat."""
    env = await powered_env(dut, 480)
    build = env.build

    # 8-bit pattern packets into a 4-bit configuration: each is BAD_WIDTH, so
    # the STOP finishes well inside the 65 beats of the packet it cut
    settings = TpgSettings(pattern=PATTERN_COMMON, bits=8, period=PERIOD, seed=0x2E57_0001, t0=0x300,
                           antennas=build.all_antennas)
    config = pattern_config(bits=4, groups=1, interval=0, enable=build.all_antennas)
    session = Session(env, config, close_timeout=LONG_TIMEOUT)
    await session.configure()
    await write_tpg(env, settings)
    watch = WriteWatch(env)
    stream = StreamWatch(env)
    errors = []

    # First run, stopped just after the second header
    started, latency = await watch.write_ctrl(CTRL_START)
    session.controls.append((started, "start", config))
    first = PatternSchedule(settings, build, started + START_DELAY, 1)
    cut = first.packets[1]
    target = cut.start + 1
    stopped, _ = await watch.write_ctrl(CTRL_STOP, target, latency)
    assert stopped == target, f"stimulus: STOP took effect in cycle {stopped}, planned for {target}"
    session.controls.append((stopped, "stop", None))
    sent = first.packets[:2]

    # Restart as soon as STATUS reads stopped
    polls = 0
    while (await env.regs.status()).run != RUN_STOPPED:
        polls += 1
        assert env.cycle - stopped < RESTART_POLL_LIMIT, f"block not stopped {RESTART_POLL_LIMIT} cycles after STOP"
    restarted, _ = await watch.write_ctrl(CTRL_START)
    env.log.info(f"STOP in edge {stopped}, stopped after {polls + 1} STATUS reads, START in edge {restarted}, "
                 f"cut packet ends in edge {cut.end}")
    assert restarted + START_DELAY <= cut.end, (
        f"stimulus: START took effect in edge {restarted}, too late to meet the packet ending in {cut.end}")
    session.controls.append((restarted, "start", config))
    again = PatternSchedule(settings, build, max(restarted + START_DELAY, cut.end + 1), 1)

    # Second run, stopped a cycle before its third header
    target = again.packets[2].start - 1
    stopped, _ = await watch.write_ctrl(CTRL_STOP, target, latency)
    assert stopped == target, f"stimulus: STOP took effect in cycle {stopped}, planned for {target}"
    session.controls.append((stopped, "stop", None))
    sent += again.packets[:2]
    session.packets.extend(sent)
    await env.wait_stopped(poll=64)
    await env.cycles(100)
    stream.close()
    watch.close()

    errors += stream_errors(stream.packets(), sent, "restart inside a packet")
    _, _, seen = await check_all(session, loose=LOOSE)
    if seen["BAD_WIDTH"] != 4:
        errors.append(f"BAD_WIDTH {seen['BAD_WIDTH']}, stimulus meant 4")
    report(env, errors)


@cocotb.test()
async def test_tpg_header_at_stop(dut):
    """Pattern header sent in the cycle in which the STOP takes effect: counted as STOPPED_PKT."""
    env = await powered_env(dut, 490)
    build = env.build
    settings = TpgSettings(pattern=PATTERN_INDEPENDENT, period=PERIOD, seed=0x5709_0001, t0=0x400,
                           antennas=build.all_antennas)
    config = pattern_config(bits=8, groups=1, interval=0, enable=build.all_antennas)
    session = Session(env, config, close_timeout=LONG_TIMEOUT)
    await session.configure()
    await write_tpg(env, settings)
    watch = WriteWatch(env)
    stream = StreamWatch(env)

    started, latency = await watch.write_ctrl(CTRL_START)
    session.controls.append((started, "start", config))
    schedule = PatternSchedule(settings, build, started + START_DELAY, 1)
    target = schedule.packets[1].start
    stopped, _ = await watch.write_ctrl(CTRL_STOP, target, latency)
    assert stopped == target, f"stimulus: STOP took effect in cycle {stopped}, planned for {target}"
    session.controls.append((stopped, "stop", None))
    sent = schedule.packets[:2]
    session.packets.extend(sent)
    await env.wait_stopped(poll=64)
    await env.cycles(100)
    stream.close()
    watch.close()

    errors = stream_errors(stream.packets(), sent, "STOP with the second header")
    report(env, errors)
    _, _, seen = await check_all(session, loose=LOOSE)
    assert seen["STOPPED_PKT"] == 1 and seen["BAD_WIDTH"] == 1, "stimulus meant one packet of each outcome"


@cocotb.test()
async def test_tpg_passthrough_header_at_stop(dut):
    """Source off: an s_axis header taken in the cycle in which the STOP takes effect is STOPPED_PKT."""
    env = await powered_env(dut, 500)
    build = env.build
    config = pattern_config(bits=4, groups=1, interval=0, enable=build.all_antennas)
    session = Session(env, config, close_timeout=LONG_TIMEOUT)
    await session.configure()
    watch = WriteWatch(env)

    # Antenna 0 opens frame 5, antenna 1's header meets the STOP
    started, latency = await watch.write_ctrl(CTRL_START)
    session.controls.append((started, "start", config))
    data = env.random_frame()
    opener = InPacket(0, 0, 5, data[0])
    session.send(opener, started + 20)
    target = started + 200
    late = InPacket(1, 0, 5, data[1])
    session.send(late, target - 1)
    stopped, _ = await watch.write_ctrl(CTRL_STOP, target, latency)
    assert stopped == target, f"stimulus: STOP took effect in cycle {stopped}, planned for {target}"
    session.controls.append((stopped, "stop", None))
    await env.wait_source()
    assert late.start == stopped, f"stimulus: header taken in edge {late.start}, STOP in edge {stopped}"
    await env.wait_stopped()
    await env.cycles(200)
    watch.close()

    _, _, seen = await check_all(session, loose=LOOSE)
    assert seen["STOPPED_PKT"] == 1 and seen["PKT_ACCEPTED"] == 1, "stimulus meant one packet of each outcome"


if __name__ == "__main__":
    check_tpg_model()
    print("pattern model self-check passed")
