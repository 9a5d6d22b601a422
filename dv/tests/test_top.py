# ============================================================================
# test_top.py : top-level tests of hx_xeng
# ============================================================================

import itertools
import json
import math
import os
import sys
import warnings
import zlib
from pathlib import Path

import cocotb
import numpy as np

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

import test_model  # noqa: E402
from hx_env import MEMORY_BYTES, HxEnv  # noqa: E402
from hx_model import (  # noqa: E402
    CELLS, CHANNELS, EVENTS, LTA_MAX, LTA_MIN, Build, InPacket, error_kind, frame_products,
    is_memory_error, later, pair_weights, run_model, square_weights,
)
from hx_packets import DEFS, KEEP_ALL  # noqa: E402
from hx_regs import (  # noqa: E402
    CTRL_CLEAR_COUNTERS, CTRL_START, CTRL_STOP, ID_FIELDS, IRQ_BITS, RESP_OKAY, RESP_SLVERR,
    RUN_RUNNING, RUN_STOPPED, fields_of,
)

# Every large-build test runs in its own process on one shared model, so the
# runner can spread them over the cores. The tests of one share run on that
# share's seed. The cover points need every test in one process, so they are
# checked on the small build only.
LARGE_SHARES = [
    ["test_model_selfcheck", "test_random_initial_state", "test_random_g1_n0",
     "test_random_g2_n1", "test_random_g3_n2"],
    ["test_parallel_hand", "test_missing_late_duplicate", "test_third_frame_forces",
     "test_bad_packets", "test_one_frame_stop"],
    ["test_output_held", "test_output_held_interval1", "test_output_held_frames", "test_reset_in_traffic",
     "test_reset_in_readout", "test_time_wrap", "test_anchor_far_ahead", "test_restart_earlier_t"],
    ["test_saturation", "test_target1_throughput", "test_target2_traffic"],
    ["test_write_responses_held"],
    ["test_weight_macro_boundary"],
    ["test_weight_boundary_walk"],
]
TIMEOUT_S = 1800
# top_small runs all its tests in one process for the cover points, and took
# 1,237 s on the loaded shared machine
SMALL_TIMEOUT_S = 3000

SUITES = [
    {"name": f"top_large_{test[len('test_'):]}", "toplevel": "hx_xeng",
     "filelists": ["rtl/hx_xeng_large.f"], "checkers": True, "timeout_s": TIMEOUT_S,
     "units": ["hx_xeng"], "tests": [test],
     "seed": zlib.crc32(f"top_large_{share}".encode()) & 0x7FFF_FFFF}
    for share, tests in zip("abcdefg", LARGE_SHARES) for test in tests
] + [
    {"name": "top_small", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": SMALL_TIMEOUT_S, "units": ["hx_xeng"]},
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "top_large_anchor_far_ahead":       32,
    "top_large_bad_packets":            33,
    "top_large_missing_late_duplicate": 35,
    "top_large_model_selfcheck":        13,
    "top_large_one_frame_stop":         11,
    "top_large_output_held":            111,
    "top_large_output_held_frames":     105,
    "top_large_output_held_interval1":  59,
    "top_large_parallel_hand":          19,
    "top_large_random_g1_n0":           22,
    "top_large_random_g2_n1":           42,
    "top_large_random_g3_n2":           43,
    "top_large_random_initial_state":   18,
    "top_large_reset_in_readout":       37,
    "top_large_reset_in_traffic":       18,
    "top_large_restart_earlier_t":      21,
    "top_large_saturation":             29,
    "top_large_target1_throughput":     97,
    "top_large_target2_traffic":        75,
    "top_large_third_frame_forces":     29,
    "top_large_time_wrap":              31,
    "top_large_weight_boundary_walk":   455,
    "top_large_weight_macro_boundary":  38,
    "top_large_write_responses_held":   32,
    "top_small":                        318,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

warnings.filterwarnings("ignore", category=DeprecationWarning)

FRAME_PERIOD = 12_288
BACK_TO_BACK = 0
SHORT_TIMEOUT = 6_000
WATCHDOG = 600_000
HELD_TAIL_BURSTS = 16
BURST_BYTES = DEFS["HX_RMW_BURST_BEATS"] * DEFS["HX_BEAT_BYTES"]

# Weight storage
BANK_FIRST = (0, 23, 46)
SQUARE_COUNTS = DEFS["HX_SQUARE_COUNTS"]
ANT_PER_BLOCK = DEFS["HX_ANT_PER_BLOCK"]
BOUNDARY_GROUPS = 3
BOUNDARY_TIMES = (9, 10)
BOUNDARY_DRAWS = 100
WALK_TIMES = (40, 41)
WALK_MISSING_SHARE = 3 / 8
WALK_DRAWS = 1000
WALK_PERIOD_MARGIN = 1024
REGION_ALIGN = 4096


# ----------------------------------------------------------------------------
# Cover points
# ----------------------------------------------------------------------------
OUTCOMES = [
    "PKT_ACCEPTED", "BAD_MAGIC", "BAD_VERSION", "BAD_WIDTH", "BAD_ANTENNA", "BAD_GROUP",
    "BAD_LENGTH", "BAD_KEEP", "TRUNCATED", "OVERLONG", "LATE", "DUPLICATE", "UNANCHORED",
    "DROPPED_PKT", "STOPPED_PKT",
]
COVER_POINTS = (
    [f"outcome {name}" for name in OUTCOMES]
    + [f"close {reason}" for reason in ("complete", "timeout", "forced", "stop")]
    + [f"interval {n}" for n in (0, 1, 2)] + [f"groups {g}" for g in (1, 2, 3)]
    + ["integration full", "integration partial", "group without frames", "group saturated",
       "region 0", "region 1", "index wrap", "token held", "frame dropped",
       "reset in traffic", "reset in readout", "write responses held"]
)
COVER = {}


def cover(name):
    COVER[name] = COVER.get(name, 0) + 1


def cover_session(session, ingest, integration, seen):
    for packet in session.packets:
        if packet.outcome:
            cover(f"outcome {packet.outcome}")
    for reason, count in ingest.closes.items():
        if count:
            cover(f"close {reason}")
    starts = []
    for item in integration.integrations():
        config = item.config
        cover(f"interval {config.interval}")
        cover(f"groups {config.groups}")
        cover(f"region {item.region}")
        starts.append(item.start_t)
        for state in item.groups:
            cover("integration full" if state.frames == 1 << config.interval else "integration partial")
            if state.frames == 0:
                cover("group without frames")
            if state.saturated:
                cover("group saturated")
    for earlier, following in zip(starts, starts[1:]):
        if following < earlier and later(following, earlier):
            cover("index wrap")
    if seen["TOKEN_HELD"]:
        cover("token held")
    if seen["FRAME_DROPPED"]:
        cover("frame dropped")


# ----------------------------------------------------------------------------
# Session helpers
# ----------------------------------------------------------------------------
def build_name():
    defines = json.loads(os.environ.get("HX_DEFINES", "{}"))
    if "HX_BUILD_SMALL" in defines:
        return "small"
    if "HX_BUILD_LARGE" in defines:
        return "large"
    return "small" if "small" in os.environ.get("HX_SUITE", "") else "large"


def base_seed():
    return int(os.environ.get("HX_SEED", "1"))


async def new_env(dut, offset, memory_pause=0.1, sink_pause=0.1, reset=True, watchdog=WATCHDOG,
                  memory_bytes=MEMORY_BYTES):
    env = HxEnv(dut, build_name(), base_seed() + offset, memory_bytes)
    env.memory.fill_random(env.rng)
    env.memory.set_backpressure(memory_pause)
    env.sink.set_backpressure(sink_pause)
    env.watchdog(watchdog)
    if reset:
        await env.reset()
    return env


class Session:
    """One run of the block: stimulus with cycle stamps, then the model."""

    def __init__(self, env, config, close_timeout=24_576, quorum=1, ahead_limit=4, settled=False):
        self.env = env
        self.settled = settled
        self.config = config
        self.close_timeout = close_timeout
        self.quorum = quorum
        self.ahead_limit = ahead_limit
        self.packets = []
        self.controls = []
        self.frames = {}

    async def configure(self):
        await self.env.configure(self.config, self.close_timeout, self.ahead_limit, self.quorum)

    async def start(self, config=None):
        if config is not None:
            self.config = config
        cycle = await self.env.start()
        self.controls.append((cycle, "start", self.config))
        return cycle

    async def stop(self):
        cycle = await self.env.stop()
        self.controls.append((cycle, "stop", None))
        return cycle

    def send(self, packet, at=0):
        self.env.source.send(packet, at)
        self.packets.append(packet)

    def frame(self, t, group, at, antennas=None, spacing=0, data=None, insert=None):
        """Queue one frame's packets in random antenna order from cycle at.

        insert is (position, packet): a packet sent after that many of the frame's own.
        """
        env = self.env
        samples = env.random_frame() if data is None else data
        self.frames[(t, group)] = samples
        if antennas is None:
            antennas = [a for a in range(env.build.num_ant) if (self.config.enable >> a) & 1]
        order = list(env.rng.permutation(antennas))
        for index, antenna in enumerate(order):
            if insert is not None and index == insert[0]:
                self.send(insert[1], at + index * spacing)
            self.send(InPacket(int(antenna), group, t, samples[antenna]), at + index * spacing)
        return samples

    def memory_errors(self):
        return [(error_kind(e.direction, e.ident), e.region, e.ordinal) for e in self.env.memory.error_log
                if is_memory_error(e.code)]

    def model(self, dropped_keys=(), pokes=()):
        return run_model(self.env.build, self.packets, self.controls, self.close_timeout,
                         self.ahead_limit, self.quorum, dropped_keys, pokes, self.env.cycle,
                         memory_errors=self.memory_errors(), settled=self.settled)

    async def finish(self, stop=True, limit=300_000):
        """Stop after the last packet and wait for the whole readout."""
        env = self.env
        await env.wait_source()
        await env.cycles(200)
        if stop:
            await self.stop()
        await env.wait_stopped(limit=limit)
        await env.cycles(200)


async def check_all(session, dropped_keys=(), pokes=(), loose=("TOKEN_HELD",), at_least=None,
                    diagonal=True):
    env = session.env
    ingest, integration = session.model(dropped_keys, pokes)
    errors = env.check_outputs(integration, diagonal=diagonal)
    count_errors, seen = await env.check_counts(ingest, integration, loose, at_least)
    record_errors, _ = env.check_records(integration)
    if "INTEGRATION_SENT" not in loose and not (at_least and "INTEGRATION_SENT" in at_least):
        record_errors += await env.check_sub_sent(integration)
    errors += count_errors + record_errors + env.check_port_rules()
    for text in errors[:40]:
        env.log.error(text)
    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"
    cover_session(session, ingest, integration, seen)
    return ingest, integration, seen


def check_traffic(env, integration, label):
    """Target 2: bytes per region and ID against the model's complete integrations."""
    build = env.build
    expected = integration.memory_traffic(build, env.bases)
    traffic = env.memory.traffic
    for region in (0, 1):
        rmw, readout, written = expected[region]
        seen = (traffic.total("read", 0, region), traffic.total("read", 1, region),
                traffic.total("write", 0, region))
        env.log.info(f"{label} ({build.name}) region {region}: RMW reads {seen[0]}, "
                     f"readout reads {seen[1]}, writes {seen[2]} bytes")
        assert seen == (rmw, readout, written), (
            f"region {region}: (RMW reads, readout reads, writes) {seen}, expected {(rmw, readout, written)}")
        assert seen[0] + seen[1] == seen[2]
    errors, table = env.check_records(integration)
    for record, seen, want in table:
        env.log.info(f"{label} ({build.name}) record {record.number} (subarray {record.sub}, half {record.half}, "
                     f"index {record.index}): (RMW reads, readout reads, writes) {seen} bytes, expected {want}")
    assert not errors, f"{len(errors)} records credited wrongly, first: {errors[0]}"
    assert sum(expected[0]) > 0, "no traffic expected, the test checks nothing"
    assert traffic.total("write", 1) == 0, "writes with ID 1"
    assert traffic.total("read", None, "outside") == 0 and traffic.total("write", None, "outside") == 0


def frame_keys(first_t, count_t, groups):
    return [((first_t + i) & 0xFFFF_FFFF, g) for i in range(count_t) for g in range(groups)]


async def run_keys(session, keys, begin, period=FRAME_PERIOD, spacing=0):
    for index, (t, group) in enumerate(keys):
        session.frame(t, group, begin + index * period, spacing=spacing)


async def wait_for(env, condition, limit, what, poll=8):
    """Wait until condition() holds, failing after limit cycles."""
    begin = env.cycle
    while not condition():
        if env.cycle - begin > limit:
            raise AssertionError(f"{what}: not reached within {limit} cycles")
        await env.cycles(poll)
    return env.cycle


async def wait_count(env, name, at_least, limit, what, poll=512):
    """Wait until event counter name reads at least at_least, failing after limit cycles."""
    register = f"COUNT[{EVENTS.index(name)}]"
    begin = env.cycle
    while (value := await env.regs.read(register)) < at_least:
        if env.cycle - begin > limit:
            raise AssertionError(f"{what}: {name} reads {value} after {limit} cycles, expected {at_least}")
        await env.cycles(poll)
    return value


# ----------------------------------------------------------------------------
# Model and registers
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_model_selfcheck(dut):
    """Model against direct complex arithmetic, packet round trips."""
    assert test_model.run_all(base_seed())


@cocotb.test()
async def test_random_initial_state(dut):
    """First reset from random flops and garbage memory, register defaults, one integration."""
    env = await new_env(dut, 1)
    build = env.build
    regs = env.regs
    defaults = {
        "ID": 0x4858_0104,
        "CONFIG": 0x0001_0000,
        "ACTIVE_CONFIG": 0x0001_0000,
        "ANT_ENABLE_LO": 0xFFFF_FFFF,
        "ANT_ENABLE_HI": 0xFFFF_FFFF if build.num_ant > 32 else 0,
        "ACTIVE_ANT_LO": 0xFFFF_FFFF,
        "ACTIVE_ANT_HI": 0xFFFF_FFFF if build.num_ant > 32 else 0,
        "REGION0_BASE": 0,
        "REGION1_BASE": 0x0800_0000,
        "CLOSE_TIMEOUT": 24_576,
        "WINDOW": 0x0000_0204,
        "IRQ_STATUS": 0,
        "IRQ_ENABLE": 0,
        "STATUS": 0,
        "CYCLES": 0,
    }
    modes = build.tiles
    defaults["BUILD"] = (build.num_ant | (build.num_eng << 8) | (DEFS["HX_NUM_SLOTS"] << 12)
                         | (modes[DEFS["HX_MODE_FULL"]] << 16) | (modes[DEFS["HX_MODE_PARALLEL"]] << 24))
    errors = []
    for name, value in defaults.items():
        seen = await regs.read(name)
        if seen != value:
            errors.append(f"{name} reads 0x{seen:x}, reset value 0x{value:x}")
    for sub in range(DEFS["HX_NUM_SUB"]):
        for name in ("SUB_CONFIG", "ACTIVE_SUB"):
            seen = await regs.read(f"{name}[{sub}]")
            if seen != (build.all_blocks if sub == 0 else 0):
                errors.append(f"{name}[{sub}] reads 0x{seen:x} after reset")
        if await regs.read(f"SUB_SENT[{sub}]"):
            errors.append(f"SUB_SENT[{sub}] not zero after reset")
    if await regs.read("RECORD_STATE"):
        errors.append("RECORD_STATE not zero after reset")
    for index in range(DEFS["HX_NUM_EVENTS"]):
        if await regs.read(f"COUNT[{index}]"):
            errors.append(f"COUNT[{index}] not zero after reset")
    for engine in range(4):
        if await regs.read(f"ENGINE_BUSY[{engine}]"):
            errors.append(f"ENGINE_BUSY[{engine}] not zero after reset")

    value, response = await regs.read_resp("ID")
    if response != RESP_OKAY:
        errors.append("ID read not OKAY")
    if fields_of("ID", value) != ID_FIELDS:
        errors.append(f"ID fields {fields_of('ID', value)}, release 1.4 has {ID_FIELDS}")
    # 0x800 and above are the weight window, so the unlisted address is below it
    response = await regs.master.read(0x7FC, 4)
    if int(response.resp) != RESP_SLVERR or int.from_bytes(response.data, "little"):
        errors.append("unlisted address must read zero with SLVERR")
    if await regs.write_resp("ID", 0x1234) != RESP_OKAY:
        errors.append("write to RO ID must be answered OKAY")
    if fields_of("ID", await regs.read("ID")) != ID_FIELDS:
        errors.append("ID fields changed by a write")
    assert not errors, "; ".join(errors)

    session = Session(env, env.full_config(groups=2, interval=0))
    await session.configure()
    begin = await session.start() + 200
    await run_keys(session, frame_keys(3, 1, 2), begin, BACK_TO_BACK)
    await env.cycles(100)
    status = await regs.status()
    assert status.run == RUN_RUNNING, f"run state {status.run} after START"
    if await regs.write_resp("CLOSE_TIMEOUT", 1000) != RESP_SLVERR:
        errors.append("RWS write while running must answer SLVERR")
    if await regs.read("CLOSE_TIMEOUT") != session.close_timeout:
        errors.append("RWS register changed while running")
    await session.finish()
    await check_all(session)
    assert not errors, "; ".join(errors)


# ----------------------------------------------------------------------------
# Random data
# ----------------------------------------------------------------------------
async def random_data(dut, groups, interval, first_t, count_t, offset):
    env = await new_env(dut, offset)
    session = Session(env, env.full_config(groups=groups, interval=interval))
    await session.configure()
    begin = await session.start() + 200
    await run_keys(session, frame_keys(first_t, count_t, groups), begin, BACK_TO_BACK)
    await session.finish()
    _, integration, _ = await check_all(session)
    env.log.info(f"{len(integration.integrations())} integrations, {len(env.sink.packets)} packets exact")


@cocotb.test()
async def test_random_g1_n0(dut):
    """One group, interval 0, three integrations of random data, so half 0 is used twice."""
    await random_data(dut, 1, 0, 5, 3, 10)


@cocotb.test()
async def test_random_g2_n1(dut):
    """Two groups, interval 1, a partial and a full integration."""
    await random_data(dut, 2, 1, 11, 3, 11)


@cocotb.test()
async def test_random_g3_n2(dut):
    """Three groups, interval 2, two partial integrations."""
    await random_data(dut, 3, 2, 7, 2, 12)


@cocotb.test()
async def test_parallel_hand(dut):
    """Parallel-hand mode, two groups, interval 1."""
    env = await new_env(dut, 13)
    config = env.full_config(groups=2, interval=1)
    config.mode = DEFS["HX_MODE_PARALLEL"]
    session = Session(env, config)
    await session.configure()
    begin = await session.start() + 200
    await env.cycles(50)
    status = await env.regs.status()
    assert not status.config_error, "START with parallel-hand mode refused (CONFIG_ERROR)"
    await run_keys(session, frame_keys(21, 2, 2), begin, BACK_TO_BACK)
    await session.finish()
    await check_all(session)


# ----------------------------------------------------------------------------
# Flags, late and duplicate packets
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_missing_late_duplicate(dut):
    """Missing antenna in one group, late straggler, duplicates in open and waiting frames."""
    env = await new_env(dut, 20)
    build = env.build
    session = Session(env, env.full_config(groups=2, interval=1), close_timeout=SHORT_TIMEOUT)
    await session.configure()
    begin = await session.start() + 200
    everyone = list(range(build.num_ant))
    missing = 7
    absent_b = 11
    repeat = 3
    frame_cycles = build.num_ant * (DEFS["HX_PAYLOAD4_BEATS"] + 1)
    period = FRAME_PERIOD

    # t0: group 1 misses one antenna, its packet comes after the timeout
    t0 = 40
    session.frame(t0, 0, begin)
    data = session.frame(t0, 1, begin + frame_cycles, [a for a in everyone if a != missing])
    session.send(InPacket(missing, 1, t0, data[missing]), begin + frame_cycles + SHORT_TIMEOUT + 2000)

    # t0+1: group 0 open with a gap, group 1 complete and waiting behind it
    second = begin + period
    data0 = session.frame(t0 + 1, 0, second, [a for a in everyone if a != absent_b])
    session.send(InPacket(repeat, 0, t0 + 1, data0[repeat]), second + frame_cycles)
    data1 = session.frame(t0 + 1, 1, second + frame_cycles + 100)
    session.send(InPacket(repeat, 1, t0 + 1, env.random_frame()[repeat]), second + 2 * frame_cycles + 200)
    session.send(InPacket(absent_b, 1, t0 + 1, data1[absent_b]), second + 2 * frame_cycles + 300)
    session.send(InPacket(absent_b, 0, t0 + 1, data0[absent_b]), second + SHORT_TIMEOUT + 2000)

    await session.finish()
    ingest, integration, seen = await check_all(session)
    outcomes = [p.outcome for p in session.packets]
    assert outcomes.count("LATE") == 2 and outcomes.count("DUPLICATE") == 3, outcomes
    assert seen["FRAME_TIMEOUT"] == 2 and seen["FRAME_INCOMPLETE"] == 2
    first = integration.integrations()[0]
    assert first.groups[0].weights[missing, missing] != first.groups[1].weights[missing, missing]


@cocotb.test()
async def test_third_frame_forces(dut):
    """A packet for a third frame closes the oldest open frame before its timeout."""
    env = await new_env(dut, 25)
    build = env.build
    session = Session(env, env.full_config(groups=1, interval=1), close_timeout=30_000)
    await session.configure()
    begin = await session.start() + 200
    missing = 13
    # Three frames fit the slots, so they are sent back to back. t = 62 waits
    # out the SK latency, so the verdict of the last packet of t = 61 still
    # finds that frame closed behind the open t = 60.
    frame_cycles = build.num_ant * (DEFS["HX_PAYLOAD4_BEATS"] + 1)
    data = session.frame(60, 0, begin, [a for a in range(build.num_ant) if a != missing])
    session.frame(61, 0, begin)
    session.frame(62, 0, begin + 2 * frame_cycles + DEFS["HX_SK_LATENCY"])
    straggler = InPacket(missing, 0, 60, data[missing])
    session.send(straggler, begin)
    await session.finish()
    ingest, _, seen = await check_all(session)
    assert ingest.closes["forced"] == 1 and seen["FRAME_TIMEOUT"] == 0
    assert straggler.outcome == "LATE"


# ----------------------------------------------------------------------------
# Bad packets
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_bad_packets(dut):
    """Every header and payload reason, retried antennas and a stopped packet."""
    env = await new_env(dut, 30)
    build = env.build
    disabled = 9
    config = env.full_config(groups=2, interval=0, enable=build.all_antennas & ~(1 << disabled))
    session = Session(env, config, close_timeout=SHORT_TIMEOUT)
    await session.configure()

    junk = env.random_frame()
    early = InPacket(1, 0, 100, junk[1])
    session.send(early, env.cycle + 10)
    await env.wait_source()
    await env.cycles(100)
    begin = await session.start() + 200

    eight_bit = DEFS["HX_WIDTH_8BIT"]
    bad_headers = [
        dict(magic=DEFS["HX_IN_MAGIC"] ^ 1),
        dict(version=DEFS["HX_IN_VERSION"] + 1),
        dict(width=eight_bit),
        dict(length=DEFS["HX_PAYLOAD8_BYTES"]),
        dict(header_keep=KEEP_ALL >> 1),
        dict(header_last=True),
    ]
    keys = frame_keys(100, 2, 2)
    for index, (t, group) in enumerate(keys):
        at = begin + index * FRAME_PERIOD
        cursor = at
        for number, change in enumerate(bad_headers):
            session.send(InPacket(number, group, t, junk[number], **change), cursor)
        session.send(InPacket(build.num_ant, group, t, junk[0]), cursor)
        session.send(InPacket(disabled, group, t, junk[disabled]), cursor)
        session.send(InPacket(2, config.groups, t, junk[2]), cursor)
        if index == 0:
            session.send(InPacket(4, group, t, junk[4], payload_keep=(5, KEEP_ALL ^ 0xF0)), cursor)
            session.send(InPacket(5, group, t, junk[5], payload_beats=20), cursor)
            session.send(InPacket(6, group, t, junk[6], extra_beats=3), cursor)
        if index == 3:
            antennas = [a for a in range(build.num_ant) if (config.enable >> a) & 1 and a != 8]
            data = session.frame(t, group, cursor + 50, antennas)
            session.send(InPacket(8, group, t, data[8], payload_beats=31), cursor + 60)
        else:
            session.frame(t, group, cursor + 50)
    await session.finish()
    await check_all(session)
    outcomes = [p.outcome for p in session.packets]
    assert early.outcome == "STOPPED_PKT"
    for name in ("BAD_MAGIC", "BAD_VERSION", "BAD_WIDTH", "BAD_LENGTH"):
        assert outcomes.count(name) == 4, (name, outcomes.count(name))
    assert outcomes.count("BAD_ANTENNA") == 8 and outcomes.count("BAD_GROUP") == 4
    assert outcomes.count("OVERLONG") == 1 and outcomes.count("TRUNCATED") == 6
    irq = await env.regs.read("IRQ_STATUS")
    assert irq & (1 << IRQ_BITS["BAD_PACKET"]), "BAD_PACKET interrupt cause not set"


# ----------------------------------------------------------------------------
# Stop, backpressure
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_one_frame_stop(dut):
    """One frame then STOP: the integration is read out and STOPPED is raised."""
    env = await new_env(dut, 40)
    regs = env.regs
    session = Session(env, env.full_config(groups=1, interval=2))
    await session.configure()
    enables = (1 << IRQ_BITS["STOPPED"]) | (1 << IRQ_BITS["INTEGRATION_SENT"])
    await regs.write("IRQ_ENABLE", enables)
    begin = await session.start() + 200
    session.frame(8, 0, begin)
    await session.finish()
    await check_all(session)
    irq = await regs.read("IRQ_STATUS")
    assert irq & enables == enables, f"IRQ_STATUS 0x{irq:x}"
    assert int(dut.irq.value) == 1, "irq low with enabled causes set"
    await regs.write("IRQ_STATUS", enables)
    await env.cycles(4)
    assert await regs.read("IRQ_STATUS") & enables == 0
    assert int(dut.irq.value) == 0, "irq still high after the causes were cleared"
    header = env.sink.packets[0].header
    assert header["frames"] == 1 and header["partial"] == 1

    # START and STOP together, then CLEAR_COUNTERS
    await regs.write("CTRL", CTRL_START | CTRL_STOP)
    await env.cycles(20)
    assert (await regs.status()).run == RUN_STOPPED, "START with STOP must leave the block stopped"
    assert any((await env.read_counts()).values())
    await regs.write("CTRL", CTRL_CLEAR_COUNTERS)
    counts = await env.read_counts()
    assert not any(counts.values()), f"counters after CLEAR_COUNTERS: {counts}"


@cocotb.test()
async def test_output_held(dut):
    """Output held for many frame periods at n = 0: drops counted, nothing corrupted."""
    env = await new_env(dut, 50, sink_pause=0.0)
    build = env.build
    session = Session(env, env.full_config(groups=1, interval=0), close_timeout=30_000)
    await session.configure()
    env.sink.hold(True)
    begin = await session.start() + 200
    count = 9
    keys = frame_keys(200, count, 1)
    await run_keys(session, keys, begin)
    await env.wait_source()
    env.sink.hold(False)
    await session.finish()

    indices = [p.header["index"] for p in env.sink.packets if p.is_data]
    dropped = {key for key in keys if key[0] not in indices}
    env.log.info(f"frames dropped while held: {sorted(k[0] for k in dropped)}")
    assert dropped, "holding the output dropped no frame"
    _, _, seen = await check_all(session, dropped_keys=dropped, loose=(), at_least={"TOKEN_HELD": 1})
    assert seen["DROPPED_PKT"] == len(dropped) * build.num_ant
    assert await env.regs.read("IRQ_STATUS") & (1 << IRQ_BITS["FRAME_DROPPED"])


@cocotb.test()
async def test_output_held_interval1(dut):
    """One group at n = 1, output held: the token of t = 4 waits for region 0's weight packet."""
    env = await new_env(dut, 55, sink_pause=0.0)
    session = Session(env, env.full_config(groups=1, interval=1))
    await session.configure()
    env.sink.hold(True)
    begin = await session.start() + 200
    await run_keys(session, frame_keys(0, 6, 1), begin, BACK_TO_BACK)

    # Release once frames 0 to 3 are written and the token of t = 4 is held,
    # so region 0 waits on the held port with its weight packet unsent
    written = 4 * env.build.group_bytes(session.config.mode)
    await wait_for(env, lambda: env.memory.traffic.total("write", 0) >= written, 5 * FRAME_PERIOD,
                   "writes of frames 0 to 3")
    await wait_count(env, "TOKEN_HELD", 1, 5 * FRAME_PERIOD, "the token of t = 4 at the region handover")
    status = await env.regs.status()
    assert not env.sink.packets, "a packet left while the output was held"
    assert status.regions[0] != DEFS["HX_REGION_FREE"], "region 0 free before its weight packet"
    env.sink.hold(False)
    await session.finish()
    _, integration, seen = await check_all(session, loose=(), at_least={"TOKEN_HELD": 1})
    assert [(i.index, i.region, [g.frames for g in i.groups]) for i in integration.integrations()] == [
        (0, 0, [2]), (1, 1, [2]), (2, 0, [2])]
    assert seen["FRAME_DROPPED"] == 0


def contiguous_drop(keys, frames_by_index, interval):
    """The one contiguous run of keys whose loss gives the FRAMES of every integration."""
    found = []
    for first in range(len(keys)):
        for last in range(first, len(keys)):
            dropped = set(keys[first:last + 1])
            counts = {}
            for key in keys:
                if key not in dropped:
                    index = key[0] >> interval
                    counts[index] = counts.get(index, 0) + 1
            if counts == frames_by_index:
                found.append(dropped)
    assert len(found) == 1, f"{len(found)} contiguous drop runs explain the headers {frames_by_index}"
    return found[0]


@cocotb.test()
async def test_output_held_frames(dut):
    """Output held at n = 2 past the slot count: an integration that lost frames reports fewer FRAMES."""
    env = await new_env(dut, 56, sink_pause=0.0, watchdog=1_000_000)
    interval = 2
    session = Session(env, env.full_config(groups=1, interval=interval), close_timeout=30_000)
    await session.configure()
    env.sink.hold(True)
    begin = await session.start() + 200

    # The first integration gets only its last frame (t = 203) and the second
    # all four, five frames that the slots hold at once
    keys = frame_keys(203, 17, 1)
    computed, held, after = keys[:5], keys[5:14], keys[14:]
    await run_keys(session, computed, begin, BACK_TO_BACK)
    written = len(computed) * env.build.group_bytes(session.config.mode)
    await wait_for(env, lambda: env.memory.traffic.total("write", 0) >= written, 8 * FRAME_PERIOD,
                   "writes of the first five frames")

    # The held token of t = 208 starts an integration, so t = 208 to 213
    # take the six slots and the first frame without one is t = 214, the
    # third of its integration. The frames queue for no compute, so they are
    # sent back to back. The drops run into the next integration (t = 216),
    # which ties the run to one place.
    await run_keys(session, held, env.cycle, BACK_TO_BACK)
    await env.wait_source()
    env.sink.hold(False)
    await run_keys(session, after, env.cycle + FRAME_PERIOD)
    await session.finish(limit=500_000)

    frames_by_index = {p.header["index"]: p.header["frames"] for p in env.sink.packets if p.is_data}
    dropped = contiguous_drop(keys, frames_by_index, interval)
    env.log.info(f"frames dropped while held: {sorted(k[0] for k in dropped)}, FRAMES per index {frames_by_index}")
    _, integration, seen = await check_all(session, dropped_keys=dropped, loose=(), at_least={"TOKEN_HELD": 1})
    shown = [i.index for i in integration.integrations()
             if 0 < i.groups[0].frames < 1 << interval and any(k[0] >> interval == i.index for k in dropped)]
    assert shown, "no integration sent with part of its frames dropped"
    assert min(k[0] for k in dropped) == 214, "a frame dropped before the six slots were taken"
    assert seen["FRAME_DROPPED"] == len(dropped)


# ----------------------------------------------------------------------------
# Reset and time wrap
# ----------------------------------------------------------------------------
async def first_cycle_access(env):
    """Drive a packet, a register read and an idle memory in the first cycle out of reset."""
    env.source.send(InPacket(0, 0, 5, env.random_frame()[0]), env.cycle + 1)
    read = cocotb.start_soon(env.regs.read_resp("ID"))
    address = cocotb.start_soon(env.transfer_edge("s_axil_arvalid", "s_axil_arready"))
    await env.release_reset()
    await env.cycles(40)
    value, response = await read
    packet = env.source.sent[-1]
    assert packet.start == env.release_edge + 4, (
        f"first beat taken {packet.start - env.release_edge} edges after reset release")
    assert address.done() and address.result() == env.release_edge + 4, (
        f"ID read address taken {address.result() - env.release_edge} edges after reset release"
        if address.done() else "ID read address not taken")
    assert value == 0x4858_0104 and response == RESP_OKAY, "ID read in the first cycle after reset"
    await env.wait_sweep()
    counts = await env.read_counts()
    assert counts["STOPPED_PKT"] == 1, counts


async def run_after_reset(env, offset_t):
    session = Session(env, env.full_config(groups=1, interval=1))
    await session.configure()
    begin = await session.start() + 200
    await run_keys(session, frame_keys(offset_t, 2, 1), begin, BACK_TO_BACK)
    await session.finish()
    _, _, seen = await check_all(session, loose=("TOKEN_HELD", "STOPPED_PKT"))
    assert seen["STOPPED_PKT"] == 1


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in the middle of a packet and of RMW traffic, then a clean integration."""
    env = await new_env(dut, 60)
    session = Session(env, env.full_config(groups=2, interval=2))
    await session.configure()
    begin = await session.start() + 200
    await run_keys(session, frame_keys(30, 2, 2), begin, BACK_TO_BACK)
    await env.until(begin + 1000)

    # Reset with a packet arriving and RMW traffic waiting at the memory port
    mid_packet = False
    for _ in range(FRAME_PERIOD):
        memory_busy = any(int(port.value) for port in (dut.m_axi_awvalid, dut.m_axi_wvalid, dut.m_axi_arvalid))
        if mid_packet and memory_busy:
            break
        mid_packet = int(dut.s_axis_tvalid.value) and not int(dut.s_axis_tlast.value)
        await env.cycles(1)
    else:
        assert False, "no RMW traffic while a packet was arriving"
    await env.assert_reset()
    await env.cycles(5)
    await first_cycle_access(env)
    assert not env.check_port_rules(), env.check_port_rules()
    await run_after_reset(env, 60)
    cover("reset in traffic")


@cocotb.test()
async def test_reset_in_readout(dut):
    """Reset during the weight packet, then an integration that must not see stale weights."""
    env = await new_env(dut, 70, sink_pause=0.5)
    session = Session(env, env.full_config(groups=2, interval=1))
    await session.configure()
    begin = await session.start() + 200
    await run_keys(session, frame_keys(20, 1, 2), begin, BACK_TO_BACK)
    await env.wait_source()
    await env.cycles(200)
    await session.stop()
    await env.wait_output(1)
    await env.assert_reset()
    await env.cycles(3)
    await first_cycle_access(env)
    await run_after_reset(env, 20)
    cover("reset in readout")


@cocotb.test()
async def test_time_wrap(dut):
    """t runs across 2^32 at interval 1."""
    env = await new_env(dut, 80)
    session = Session(env, env.full_config(groups=1, interval=1))
    await session.configure()
    begin = await session.start() + 200
    await run_keys(session, frame_keys(0xFFFF_FFFD, 4, 1), begin, BACK_TO_BACK)
    await session.finish()
    _, integration, seen = await check_all(session)
    assert [i.index for i in integration.integrations()] == [0x7FFF_FFFE, 0x7FFF_FFFF, 0]
    assert seen["LATE"] == 0


# ----------------------------------------------------------------------------
# Review cases
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_anchor_far_ahead(dut):
    """Quorum 2: the first frame opens on the second antenna, a stray t + 2^20 is discarded."""
    env = await new_env(dut, 90)
    build = env.build
    session = Session(env, env.full_config(groups=1, interval=1), close_timeout=SHORT_TIMEOUT, quorum=2)
    await session.configure()
    begin = await session.start() + 200
    stray = InPacket(5, 0, 51 + (1 << 20), env.random_frame()[5])
    session.frame(50, 0, begin)
    session.frame(51, 0, begin + FRAME_PERIOD, insert=(build.num_ant // 2, stray))
    session.frame(52, 0, begin + 2 * FRAME_PERIOD)
    await session.finish()
    _, _, seen = await check_all(session)
    assert stray.outcome == "UNANCHORED" and seen["UNANCHORED"] == 2
    assert seen["FRAME_ACCEPTED"] == 3 and seen["LATE"] == 0


@cocotb.test()
async def test_restart_earlier_t(dut):
    """A restart with an earlier t after a stop is not late."""
    env = await new_env(dut, 100)
    session = Session(env, env.full_config(groups=1, interval=0))
    await session.configure()
    begin = await session.start() + 200
    await run_keys(session, frame_keys(1000, 1, 1), begin, BACK_TO_BACK)
    await session.finish()
    begin = await session.start() + 200
    await run_keys(session, frame_keys(10, 1, 1), begin, BACK_TO_BACK)
    await session.finish()
    _, integration, seen = await check_all(session)
    assert seen["LATE"] == 0 and seen["FRAME_ACCEPTED"] == 2
    assert [(i.index, i.half) for i in integration.integrations()] == [(1000, 0), (10, 0)]


# ----------------------------------------------------------------------------
# Saturation
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_saturation(dut):
    """Near-limit words written after the first frame: both signs, boundary and autocorrelation."""
    env = await new_env(dut, 110)
    build = env.build
    config = env.full_config(groups=1, interval=2)
    mode = config.mode
    tiles = build.tiles[mode]
    session = Session(env, config)
    await session.configure()
    await env.regs.write("IRQ_ENABLE", 1 << IRQ_BITS["SATURATION"])
    begin = await session.start() + 200
    first_key = (8, 0)
    session.frame(*first_key, begin)
    await env.wait_source()
    size = build.group_bytes(mode)
    waited = 0
    while env.memory.traffic.total("write", name=0) < size or env.memory.responses_sent < size // 512:
        waited += 256
        assert waited < 4 * FRAME_PERIOD, "first frame not written to memory"
        await env.cycles(256)
    await env.cycles(500)

    second = env.random_frame()
    contribution = frame_products(build, mode, second, build.all_antennas)
    flat = contribution.reshape(-1, 2)
    cross_tile = 1
    choices = []
    positive = [i for i in range(CELLS * CHANNELS) if flat[cross_tile * CELLS * CHANNELS + i, 0] > 0]
    negative = [i for i in range(CELLS * CHANNELS) if flat[cross_tile * CELLS * CHANNELS + i, 1] < 0]
    for word, component, over in ((positive[0], 0, True), (positive[1], 0, False),
                                  (negative[0], 1, True), (negative[1], 1, False)):
        channel, cell = divmod(word, CELLS)
        value = int(contribution[cross_tile, channel, cell, component])
        if value > 0:
            poke = LTA_MAX - value + (1 if over else 0)
        else:
            poke = LTA_MIN - value - (1 if over else 0)
        choices.append((cross_tile, channel, cell, component, poke))
    diagonal = build.diagonal_tiles(mode)[0]
    auto_cell = 5 * DEFS["HX_TILE_DIM"] + 5
    value = int(contribution[diagonal, 0, auto_cell, 0])
    choices.append((diagonal, 0, auto_cell, 0, LTA_MAX - value + 1))

    pokes = []
    for tile, channel, cell, component, poke in choices:
        row, col = divmod(cell, DEFS["HX_TILE_DIM"])
        address = build.word_address(env.bases[0], tiles, 0, tile, channel, row, col) + 4 * component
        env.memory.write(address, (poke & 0xFFFF_FFFF).to_bytes(4, "little"))
        pokes.append((first_key, tile, channel, cell, poke if component == 0 else None,
                       poke if component == 1 else None))

    second_at = env.cycle + 200
    session.frame(9, 0, second_at, data=second)
    session.frame(10, 0, second_at + FRAME_PERIOD)
    await session.finish()
    _, integration, seen = await check_all(session, pokes=pokes, diagonal=False)
    assert seen["SATURATION"] >= 2, seen["SATURATION"]
    header = env.sink.packets[0].header
    assert header["saturated"] == 1
    assert await env.regs.read("IRQ_STATUS") & (1 << IRQ_BITS["SATURATION"])


# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_target1_throughput(dut):
    """Target 1: full rate over 8 frame periods, busy within 3 points of the computed load."""
    env = await new_env(dut, 120, memory_pause=0.05, sink_pause=0.05)
    build = env.build
    regs = env.regs
    env.memory.latency_range = (32, 256)
    session = Session(env, env.full_config(groups=1, interval=2))
    await session.configure()
    begin = await session.start() + 200
    spacing = FRAME_PERIOD // build.num_ant
    count = 9
    await run_keys(session, frame_keys(400, count, 1), begin, spacing=spacing)

    first_close = begin + FRAME_PERIOD - spacing + DEFS["HX_PAYLOAD4_BEATS"] + 64
    await env.until(first_close)
    cycles0 = await regs.read("CYCLES")
    busy0 = [await regs.read(f"ENGINE_BUSY[{k}]") for k in range(build.num_eng)]
    await env.until(first_close + 8 * FRAME_PERIOD)
    cycles1 = await regs.read("CYCLES")
    busy1 = [await regs.read(f"ENGINE_BUSY[{k}]") for k in range(build.num_eng)]
    await session.finish()
    await check_all(session)

    rounds = math.ceil(build.tiles[DEFS["HX_MODE_FULL"]] / build.num_eng)
    target = 100.0 * rounds * CHANNELS * DEFS["HX_TIMES_PER_FRAME"] / FRAME_PERIOD
    window = cycles1 - cycles0
    figures = [100.0 * (b1 - b0) / window for b0, b1 in zip(busy0, busy1)]
    env.log.info(f"target 1 ({build.name}): engine busy {', '.join(f'{f:.2f}%' for f in figures)} "
                 f"over {window} cycles, computed load {target:.1f}%")
    counts = await env.read_counts()
    assert counts["FRAME_DROPPED"] == 0 and counts["LATE"] == 0
    assert env.tready_low == 0
    for engine, figure in enumerate(figures):
        assert abs(figure - target) <= 3.0, f"engine {engine} busy {figure:.2f}%, load {target:.1f}%"


@cocotb.test()
async def test_target2_traffic(dut):
    """Target 2: 8 bytes each way per cell, channel and accepted frame, credited by region."""
    env = await new_env(dut, 130)
    runs = ((2, 0, 0, 2, (1, 1)), (1, 2, 4, 4, None))
    session = None
    for groups, interval, first_t, count_t, skip in runs:
        config = env.full_config(groups=groups, interval=interval)
        if session is None:
            session = Session(env, config)
        session.config = config
        await session.configure()
        begin = await session.start(config) + 200
        keys = [k for k in frame_keys(first_t, count_t, groups) if k != skip]
        await run_keys(session, keys, begin, BACK_TO_BACK)
        await session.finish()
    _, integration, _ = await check_all(session)

    check_traffic(env, integration, "target 2")


# ----------------------------------------------------------------------------
# Hazards and cover points
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_write_responses_held(dut):
    """Write responses of a frame's last bursts held past the next frame's RMW reads of its group."""
    # Only the tail of the first frame is held. With every response held, the
    # tracker retires one batch of bursts per hold and two large-build frames
    # take about half a million cycles.
    env = await new_env(dut, 140)
    memory = env.memory
    traffic = memory.traffic
    config = env.full_config(groups=1, interval=2)
    frame_bursts = env.build.group_bytes(config.mode) // BURST_BYTES
    normal = memory.delay_range
    held = FRAME_PERIOD + 1_000
    session = Session(env, config)
    await session.configure()
    begin = await session.start() + 200
    await run_keys(session, frame_keys(4, 2, 1), begin)

    # Hold from the tail of the first frame
    tail = (frame_bursts - HELD_TAIL_BURSTS) * BURST_BYTES
    await wait_for(env, lambda: traffic.total("write", 0) >= tail, 2 * FRAME_PERIOD, "tail of the first frame")
    memory.delay_range = (held, held + 200)
    held_from = traffic.total("write", 0) // BURST_BYTES
    assert held_from < frame_bursts and traffic.total("read", 0) == 0, (
        f"hold started late: {held_from} of {frame_bursts} bursts written, "
        f"{traffic.total('read', 0)} RMW read bytes")

    # Second frame reads while the held writes are outstanding
    first_read = await wait_for(env, lambda: traffic.total("read", 0) > 0, 3 * FRAME_PERIOD,
                                "RMW read of the second frame")
    memory.delay_range = normal
    written = traffic.total("write", 0) // BURST_BYTES
    outstanding = written - memory.responses_sent
    env.log.info(f"first RMW read at cycle {first_read}: {outstanding} writes outstanding, "
                 f"responses held from burst {held_from} of {frame_bursts}")
    assert written > held_from and outstanding > 0, (
        f"second frame read with no held write outstanding ({written} written, "
        f"{memory.responses_sent} acknowledged, held from {held_from})")

    await session.finish()
    _, _, seen = await check_all(session)
    assert seen["FRAME_DROPPED"] == 0
    cover("write responses held")


def group_squares(build, weights):
    """Squares of every block pair of one group, one row each in tile order."""
    return square_weights(build, weights, build.all_blocks).reshape(-1, SQUARE_COUNTS)


def bank_slices(squares):
    return np.split(squares, BANK_FIRST[1:], axis=1)


def mixed(counts):
    """Per row: some entries counted and some missing."""
    return counts.any(axis=1) & ~counts.all(axis=1)


def edges_mixed(squares):
    """Every square differs across both bank edges and holds counted and missing entries in each bank."""
    across = all((squares[:, edge - 1] != squares[:, edge]).all() for edge in BANK_FIRST[1:])
    return across and all(mixed(part).all() for part in bank_slices(squares))


def edge_patterns():
    """Presence patterns of one block that keep every square mixed at the bank edges."""
    bits = np.array([[(u >> i) & 1 for i in range(ANT_PER_BLOCK)] for u in range(1 << ANT_PER_BLOCK)])

    def fits(u, v):
        return edges_mixed(np.outer(bits[u], bits[v]).reshape(1, SQUARE_COUNTS))

    chosen = [u for u in range(len(bits)) if fits(u, u)]
    assert chosen and all(fits(u, v) for u in chosen for v in chosen), "no block pattern fits both bank edges"
    return chosen


@cocotb.test()
async def test_weight_macro_boundary(dut):
    """Groups 0 to 2 of both halves, every square mixed on both sides of each bank edge."""
    env = await new_env(dut, 150, sink_pause=0.0)
    build = env.build
    config = env.full_config(groups=BOUNDARY_GROUPS, interval=0)
    config.mode = DEFS["HX_MODE_PARALLEL"]
    session = Session(env, config)
    await session.configure()
    begin = await session.start() + 200

    # A diagonal square is mixed at entries 22|23 and 45|46 only with antenna
    # 6 of its block missing and 2, 5 and 7 present, so every block of every
    # frame takes one of those patterns, each block its own.
    patterns = edge_patterns()
    frame_cycles = build.num_ant * (DEFS["HX_PAYLOAD4_BEATS"] + 1)
    taken = set()
    keys = [(t, group) for t in BOUNDARY_TIMES for group in range(BOUNDARY_GROUPS)]
    for index, (t, group) in enumerate(keys):
        for _ in range(BOUNDARY_DRAWS):
            chosen = env.rng.choice(patterns, build.num_blocks, replace=False)
            mask = sum(int(u) << (ANT_PER_BLOCK * block) for block, u in enumerate(chosen))
            if mask not in taken:
                break
        assert mask not in taken, f"no new antenna set for group {group} at t = {t}"
        taken.add(mask)
        present = [a for a in range(build.num_ant) if (mask >> a) & 1]
        session.frame(t, group, begin + index * (frame_cycles + 100), present)
    await session.finish(limit=500_000)
    _, integration, seen = await check_all(session)

    # Both halves, every group mixed at the edges with its own pattern
    done = integration.integrations()
    assert [item.region for item in done] == [0, 1], f"halves {[item.region for item in done]}"
    zeros = set()
    for item in done:
        assert [state.frames for state in item.groups] == [1] * BOUNDARY_GROUPS, (
            f"half {item.region}: frames per group {[state.frames for state in item.groups]}")
        for group, state in enumerate(item.groups):
            squares = group_squares(build, state.weights)
            assert edges_mixed(squares), f"half {item.region} group {group}: a square is not mixed at a bank edge"
            zeros.add(tuple(np.flatnonzero(squares == 0)))
    assert len(zeros) == len(keys), "two frames share their weights"
    assert seen["INTEGRATION_SENT"] == 2 and seen["FRAME_DROPPED"] == 0
    assert len(env.sink.packets) == 2 * 2 * BOUNDARY_GROUPS


def draw_missing(env, taken):
    """Antennas to leave out of one walk frame.

    Each bank slice of every square must hold counted and missing entries and
    differ from that slice in every frame drawn before, so a row read from the
    wrong group word or half differs from the model.
    """
    build = env.build
    count = round(build.num_ant * WALK_MISSING_SHARE)
    for _ in range(WALK_DRAWS):
        missing = {int(a) for a in env.rng.choice(build.num_ant, count, replace=False)}
        mask = build.all_antennas & ~sum(1 << a for a in missing)
        slices = bank_slices(group_squares(build, pair_weights(build, mask)))
        if not all(mixed(part).all() for part in slices):
            continue
        if any((part == other).all(axis=1).any() for frame in taken for part, other in zip(slices, frame)):
            continue
        taken.append(slices)
        return missing
    raise AssertionError(f"no set of {count} antennas fits the walk after {len(taken)} frames")


@cocotb.test()
async def test_weight_boundary_walk(dut):
    """Group 0 and every power of two in both halves, so each bit of the weight word address is read."""
    probe = Build(build_name())
    mode = DEFS["HX_MODE_PARALLEL"]
    tiles = probe.tiles[mode]
    address_bits = (DEFS["HX_MAX_GROUPS"] - 1).bit_length()
    keys = [0] + [1 << bit for bit in range(address_bits)]
    groups = keys[-1] + 1

    # One frame per key and half, and a readout of every group of each half
    rounds = math.ceil(tiles / probe.num_eng)
    period = rounds * CHANNELS * DEFS["HX_TIMES_PER_FRAME"] + WALK_PERIOD_MARGIN
    squares = len(probe.block_pairs(probe.all_blocks)) * DEFS["HX_SQUARE_BEATS"]
    beats = probe.group_bytes(mode) // DEFS["HX_BEAT_BYTES"] + squares + 2
    limit = 3 * groups * beats
    region_bytes = -(-groups * probe.group_bytes(mode) // REGION_ALIGN) * REGION_ALIGN
    env = await new_env(dut, 160, sink_pause=0.0, memory_bytes=2 * region_bytes,
                        watchdog=2 * (2 * len(keys) * period + limit))
    build = env.build
    env.bases = (0, region_bytes)
    config = env.full_config(groups=groups, interval=0)
    config.mode = mode
    env.log.info(f"weight walk ({build.name}): groups {keys} of {groups} in both halves")

    session = Session(env, config)
    await session.configure()
    begin = await session.start() + 200
    everyone = range(build.num_ant)
    taken = []
    for region, t in enumerate(WALK_TIMES):
        for index, group in enumerate(keys):
            missing = draw_missing(env, taken)
            at = begin + (region * len(keys) + index) * period
            session.frame(t, group, at, [a for a in everyone if a not in missing])
    await session.finish(limit=limit)
    _, integration, seen = await check_all(session)

    # Both halves, each with frames in exactly the keys
    done = integration.integrations()
    assert [item.region for item in done] == [0, 1], f"halves {[item.region for item in done]}"
    frames = []
    for item in done:
        with_frames = [g for g, state in enumerate(item.groups) if state.frames]
        assert with_frames == keys, f"half {item.region}: groups with frames {with_frames}"
        frames += [bank_slices(group_squares(build, item.groups[g].weights)) for g in keys]

    # Every bank slice apart from every other frame's, and every two block
    # pairs told apart in every bank by some frame
    for first, second in itertools.combinations(frames, 2):
        assert not any((a == b).all(axis=1).any() for a, b in zip(first, second)), "two frames share a bank slice"
    pairs = len(build.block_pairs(build.all_blocks))
    for bank in range(len(BANK_FIRST)):
        for p, q in itertools.combinations(range(pairs), 2):
            assert any((frame[bank][p] != frame[bank][q]).any() for frame in frames), (
                f"block pairs {p} and {q} are alike in bank {bank} in every frame")
    assert seen["INTEGRATION_SENT"] == 2 and seen["FRAME_DROPPED"] == 0
    assert len(env.sink.packets) == 2 * 2 * groups


@cocotb.test()
async def test_cover_points(dut):
    """Every cover point of the test plan was hit by the tests before this one."""
    for name in COVER_POINTS:
        dut._log.info(f"cover {name:24s} {COVER.get(name, 0)}")
    missed = [name for name in COVER_POINTS if not COVER.get(name)]
    assert not missed, f"cover points not hit: {missed}"
