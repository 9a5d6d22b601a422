# ============================================================================
# test_hx_lta.py : unit tests of the long-term accumulator
# ============================================================================

import collections
import itertools
import json
import os
import random
import re

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (
    AxiARSink,
    AxiAWSink,
    AxiBSource,
    AxiRSource,
    AxiWSink,
)
from unit_ports import NamedPorts, Waiters

LTA_SOURCES = [
    "rtl/hx_fifo.v",
    "rtl/hx_ram_1r1w.v",
    "syn/macros/fakeregfile_64x64.v",
    "syn/macros/fakeregfile_128x64.v",
    "rtl/hx_lta_pack.v",
    "rtl/hx_lta_issue.v",
    "rtl/hx_lta_datapath.v",
    "rtl/hx_lta_axi.v",
    "rtl/hx_lta.v",
]

LTA_CHECKERS = [
    "dv/checkers/hx_handshake_checker.sv",
    "dv/checkers/hx_fifo_checker.sv",
    "dv/checkers/hx_common_binds.sv",
    "dv/checkers/hx_lta_checker.sv",
    "dv/checkers/hx_lta_internal_checker.sv",
    "dv/checkers/hx_lta_binds.sv",
]

SUITES = [
    {
        "name": "hx_lta_large",
        "toplevel": "hx_lta",
        "sources": LTA_SOURCES,
        "includes": ["rtl"],
        "defines": {"HX_USE_MACROS": 1},
        "parameters": {"NUM_ENG": 4},
        "checkers": LTA_CHECKERS,
        "timeout_s": 1800,
        "units": ["hx_lta"],
    },
    # One engine cannot race another engine (test_dt1_frame_race) and drains too
    # slowly to fill 144 read beats (test_reads_in_flight), so the small suite
    # leaves those two out
    {
        "name": "hx_lta_small",
        "toplevel": "hx_lta",
        "sources": LTA_SOURCES,
        "includes": ["rtl"],
        "defines": {"HX_BUILD_SMALL": 1, "HX_USE_MACROS": 1},
        "parameters": {"NUM_ENG": 1},
        "checkers": LTA_CHECKERS,
        "timeout_s": 900,
        "units": ["hx_lta"],
        "tests": [
            "test_random_rmw",
            "test_first_frames",
            "test_saturation",
            "test_hazard_one_group",
            "test_sustained_throughput",
            "test_readout_interleaved",
            "test_reset_mid_traffic",
            "test_backpressure_heavy",
            "test_dt2_hazard_held_responses",
            "test_dt3_late_response",
            "test_dt4_frame_window",
            "test_dt5_read_buffer_full",
            "test_dt6_read_beat_gaps",
            "test_dt7_readout_interleave",
            "test_reserve_every_position",
            "test_open_burst_last_slot",
            "test_reserve_no_drain",
            "test_room_ready_random",
            "test_long_write_stalls_held_responses",
            "test_memory_errors_random",
            "test_memory_errors_by_region",
            "test_memory_errors_reset",
            "test_skip_frames",
            "test_skip_behind_held_drain",
            "test_saturation_subarrays",
            "test_readout_share_rate",
            "test_unit_right_after_skip",
        ],
    },
]


# ----------------------------------------------------------------------------
# Shared definitions
# ----------------------------------------------------------------------------
def _find_defs():
    here = os.path.dirname(os.path.abspath(__file__))
    candidates = [os.environ.get("HX_RTL_ROOT", ""), os.path.join(here, "..", "..", "rtl")]
    for root in candidates:
        path = os.path.join(root, "hx_defs.vh")
        if root and os.path.isfile(path):
            return path
    raise FileNotFoundError("hx_defs.vh not found")


def _parse_defs(path):
    raw = {}
    for line in open(path):
        match = re.match(r"\s*`define\s+(\w+)\s+([^/]+?)\s*(//.*)?$", line)
        if match:
            raw[match.group(1)] = match.group(2)

    def value(text):
        text = text.strip()
        if text.startswith("`"):
            return value(raw[text[1:]])
        sized = re.match(r"(\d+)'([bdh])([0-9a-fA-F_]+)$", text)
        if sized:
            base = {"b": 2, "d": 10, "h": 16}[sized.group(2)]
            return int(sized.group(3).replace("_", ""), base)
        return int(text)

    defs = {}
    for name, text in raw.items():
        try:
            defs[name] = value(text)
        except (ValueError, KeyError):
            pass
    return defs


D = _parse_defs(_find_defs())

LTA_W = D["HX_LTA_W"]
SAT = -(1 << (LTA_W - 1))
LTA_MAX = (1 << (LTA_W - 1)) - 1
LTA_MASK = (1 << LTA_W) - 1
ACC_W = D["HX_ACC_W"]
CELLS = D["HX_CELLS_PER_TILE"]
CELLS_PER_BEAT = D["HX_CELLS_PER_BEAT"]
BEATS_PER_UNIT = D["HX_BEATS_PER_UNIT"]
BEAT_BYTES = D["HX_BEAT_BYTES"]
WORD_BYTES = D["HX_WORD_W"] // 8
BURST_BEATS = D["HX_RMW_BURST_BEATS"]
BURST_BYTES = BURST_BEATS * BEAT_BYTES
BURSTS_PER_UNIT = BEATS_PER_UNIT // BURST_BEATS
CELLS_PER_BURST = CELLS_PER_BEAT * BURST_BEATS
READOUT_BEATS = D["HX_READOUT_BURST_BEATS"]
CHANNELS = D["HX_CH_PER_FRAME"]
ID_RMW = D["HX_AXI_ID_RMW"]
ID_READOUT = D["HX_AXI_ID_READOUT"]
SIZE_64B = D["HX_AXI_SIZE_64B"]
BURST_INCR = D["HX_AXI_BURST_INCR"]
RESP_OKAY = D["HX_AXI_RESP_OKAY"]
# SLVERR and DECERR, the two codes with bit 1 set
RESP_ERRORS = (2, 3)
CELL_IDX_W = D["HX_CELL_IDX_W"]
UTAG_W = D["HX_UTAG_W"]
REGION_ALIGN = 1 << D["HX_REGION_ALIGN_W"]
PAGE_BYTES = 4096
# Read data buffer partitions of the microarchitecture (hx_lta datasheet, section 4)
RMW_PARTITION_BEATS = 176
READOUT_PARTITION_BEATS = 208
IN_FLIGHT_MIN = 144
DRAIN_TAIL = D["HX_DRAIN_TAIL"]
AXI_CACHE = 0b0011
MODE_FULL = D["HX_MODE_FULL"]
MODE_PARALLEL = D["HX_MODE_PARALLEL"]
GROUPS = D["HX_MAX_GROUPS"]

TILE_COUNTS = {
    D["HX_LARGE_NUM_ENG"]: {MODE_FULL: D["HX_LARGE_TILES_FULL"], MODE_PARALLEL: D["HX_LARGE_TILES_PAR"]},
    D["HX_SMALL_NUM_ENG"]: {MODE_FULL: D["HX_SMALL_TILES_FULL"], MODE_PARALLEL: D["HX_SMALL_TILES_PAR"]},
}


def make_tag(channel, tile, group, region, first, frame_last, mode, sub=0):
    return (
        (sub << D["HX_UTAG_SUB_LSB"])
        |
(channel << D["HX_UTAG_CH_LSB"])
        | (tile << D["HX_UTAG_TILE_LSB"])
        | (group << D["HX_UTAG_GROUP_LSB"])
        | (region << D["HX_UTAG_REGION_LSB"])
        | (int(first) << D["HX_UTAG_FIRST_LSB"])
        | (int(frame_last) << D["HX_UTAG_FRAME_LAST_LSB"])
        | (mode << D["HX_UTAG_MODE_LSB"])
    )


def to_signed(value, width=LTA_W):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def beat_to_words(beat):
    return np.frombuffer(beat.to_bytes(BEAT_BYTES, "little"), dtype="<i4").astype(np.int64)


def words_to_beat(words):
    return int.from_bytes(np.asarray(words, dtype=np.int64).astype("<i4").tobytes(), "little")


def word_to_beat_words(re_part, im_part):
    return np.stack([np.asarray(re_part, np.int64), np.asarray(im_part, np.int64)], axis=1).reshape(-1)


# ----------------------------------------------------------------------------
# Units and frames
# ----------------------------------------------------------------------------
class Unit:
    def __init__(self, tile, channel, group, region, first, frame_last, mode, re_part, im_part, sub=0):
        self.tile = tile
        self.sub = sub
        self.channel = channel
        self.group = group
        self.region = region
        self.first = first
        self.frame_last = frame_last
        self.mode = mode
        self.re = np.asarray(re_part, dtype=np.int64)
        self.im = np.asarray(im_part, dtype=np.int64)
        self.tag = make_tag(channel, tile, group, region, first, frame_last, mode, sub)
        self.re_words = (self.re & LTA_MASK).tolist()
        self.im_words = (self.im & LTA_MASK).tolist()
        self.frame = None
        self.engine = None
        self.base = None

    def burst_addrs(self):
        return [self.base + b * BURST_BYTES for b in range(BURSTS_PER_UNIT)]

    def beat_addrs(self):
        return [self.base + j * BEAT_BYTES for j in range(BEATS_PER_UNIT)]


def random_contribution(rng, size):
    return rng.integers(-(1 << (ACC_W - 1)), 1 << (ACC_W - 1), size=size, dtype=np.int64)


# ----------------------------------------------------------------------------
# Reference model
# ----------------------------------------------------------------------------
class Reference:
    """Expected memory contents from the drained units, in frame order."""

    def __init__(self, num_eng, seed, bases):
        self.num_eng = num_eng
        self.seed = seed
        self.bases = bases
        self.store = {}
        self.expected_writes = collections.defaultdict(list)
        self.sat_events = collections.Counter()
        self.unknown = set()
        self.frames = []

    def garbage(self, addr):
        return random.Random((self.seed * 0x9E3779B97F4A7C15) ^ addr).getrandbits(8 * BEAT_BYTES)

    def current(self, addr):
        if addr in self.store:
            return self.store[addr]
        return self.garbage(addr)

    def unit_base(self, unit):
        tiles = TILE_COUNTS[self.num_eng][unit.mode]
        assert 0 <= unit.tile < tiles
        cell_index = ((unit.group * tiles + unit.tile) * CHANNELS + unit.channel) * CELLS
        return self.bases[unit.region] + cell_index * WORD_BYTES

    def poke(self, addr, beat):
        self.store[addr] = beat
        self.unknown.discard(addr)

    def forget(self, addrs):
        for addr in addrs:
            self.store.pop(addr, None)
            self.unknown.add(addr)
        self.expected_writes.clear()

    def apply_frame(self, frame):
        touched = {}
        for unit in frame.units():
            unit.base = self.unit_base(unit)
            for j, addr in enumerate(unit.beat_addrs()):
                assert addr not in touched, "a frame writes an address twice"
                cells = slice(j * CELLS_PER_BEAT, (j + 1) * CELLS_PER_BEAT)
                contribution = word_to_beat_words(unit.re[cells], unit.im[cells])
                if unit.first:
                    new = contribution
                    newly = np.zeros_like(new, dtype=bool)
                else:
                    old = beat_to_words(self.current(addr))
                    total = old + contribution
                    stuck = old == SAT
                    over = (total > LTA_MAX) | (total < SAT + 1)
                    new = np.where(stuck | over, SAT, total)
                    newly = ~stuck & over
                beat = words_to_beat(new)
                self.store[addr] = beat
                self.unknown.discard(addr)
                self.expected_writes[addr].append(beat)
                touched[addr] = len(self.expected_writes[addr])
                if newly.any():
                    self.sat_events[(unit.region, unit.sub, unit.group)] += 1
        frame.touched = touched
        self.frames.append(frame)


class Frame:
    def __init__(self, per_engine, schedule=None):
        self.per_engine = per_engine
        self.touched = {}
        # Per engine, the unit or None (skipped) of every round and channel
        self.schedule = schedule

    def units(self):
        rounds = max(len(units) for units in self.per_engine)
        for index in range(rounds):
            for units in self.per_engine:
                if index < len(units):
                    yield units[index]


def build_frame(rng, num_eng, group, region, first, mode, tiles_per_engine, contribution=None, channels=CHANNELS):
    """One frame of one group: each engine runs its rounds of four channels."""
    per_engine = []
    for engine in range(num_eng):
        units = []
        for round_index, tile in enumerate(tiles_per_engine[engine]):
            for channel in range(channels):
                last = round_index == len(tiles_per_engine[engine]) - 1 and channel == channels - 1
                if contribution is None:
                    re_part = random_contribution(rng, CELLS)
                    im_part = random_contribution(rng, CELLS)
                else:
                    re_part, im_part = contribution(engine, tile, channel)
                unit = Unit(tile, channel, group, region, first, last, mode, re_part, im_part)
                unit.engine = engine
                units.append(unit)
        per_engine.append(units)
    return Frame(per_engine)


def build_skip_frame(rng, num_eng, group, mode, rounds, halves, firsts, contribution=None):
    """One frame with skipped tiles. rounds[r][e] is (tile, subarray) or None for a skipped tile.

    Half and first of each unit are those of its subarray, and frame_last goes
    on the final unit that its engine computes.
    """
    per_engine = [[] for _ in range(num_eng)]
    schedule = [[] for _ in range(num_eng)]
    for engine in range(num_eng):
        members = [r for r, entries in enumerate(rounds) if entries[engine] is not None]
        for round_index, entries in enumerate(rounds):
            for channel in range(CHANNELS):
                if entries[engine] is None:
                    schedule[engine].append(None)
                    continue
                tile, sub = entries[engine]
                last = round_index == members[-1] and channel == CHANNELS - 1
                if contribution is None:
                    re_part = random_contribution(rng, CELLS)
                    im_part = random_contribution(rng, CELLS)
                else:
                    re_part, im_part = contribution(engine, tile, channel)
                unit = Unit(tile, channel, group, halves >> sub & 1, bool(firsts >> sub & 1), last,
                            mode, re_part, im_part, sub)
                unit.engine = engine
                per_engine[engine].append(unit)
                schedule[engine].append(unit)
    return Frame(per_engine, schedule)


def pick_tiles(rng, num_eng, mode, rounds):
    tiles = TILE_COUNTS[num_eng][mode]
    chosen = rng.choice(tiles, size=num_eng * rounds, replace=False)
    return [[int(chosen[r * num_eng + e]) for r in range(rounds)] for e in range(num_eng)]


# ----------------------------------------------------------------------------
# AXI4 memory with latency and backpressure
# ----------------------------------------------------------------------------
def pause_pattern(rng, probability, max_run):
    """Endless pause flags: runs of 1..max_run paused cycles at the given rate."""
    while True:
        if probability > 0 and rng.random() < probability:
            for _ in range(rng.randint(1, max_run)):
                yield True
        else:
            yield False


class MemoryConfig:
    def __init__(self, **kwargs):
        self.read_latency = (4, 40)
        self.write_latency = (2, 30)
        self.write_hold = 0
        self.write_hold_probability = 0.0
        self.ar_pause = (0.1, 4)
        self.aw_pause = (0.1, 4)
        self.w_pause = (0.1, 4)
        self.r_pause = (0.1, 4)
        self.b_pause = (0.1, 4)
        self.interleave = True
        # Error choices: write_error(burst address), read_error(ID, beat address)
        self.write_error = None
        self.read_error = None
        for key, value in kwargs.items():
            assert hasattr(self, key), key
            setattr(self, key, value)


def unpaused_memory(read_latency, write_latency):
    """Memory that never pauses a channel and serves the oldest ready read first."""
    return MemoryConfig(
        read_latency=read_latency,
        write_latency=write_latency,
        ar_pause=(0.0, 1),
        aw_pause=(0.0, 1),
        w_pause=(0.0, 1),
        r_pause=(0.0, 1),
        b_pause=(0.0, 1),
        interleave=False,
    )


class LtaMemory:
    """AXI4 responder on the cocotbext-axi channel models.

    Reads take their data when the address is accepted and writes land when
    their response is queued, the widest window AXI allows, so a read issued
    under an unacknowledged write sees stale data.
    """

    def __init__(self, dut, clk, rst, reference, rng, config):
        self.dut = dut
        self.clk = clk
        self.rst = rst
        self.reference = reference
        self.rng = rng
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.aw = AxiAWSink(bus.write.aw, clk, rst)
        self.w = AxiWSink(bus.write.w, clk, rst)
        self.b = AxiBSource(bus.write.b, clk, rst)
        self.ar = AxiARSink(bus.read.ar, clk, rst)
        self.r = AxiRSource(bus.read.r, clk, rst)
        self.mem = {}
        self.history = collections.defaultdict(list)
        self.cycle = 0
        self.tasks = []
        self.response_gate = None
        self.last_rid = ID_READOUT
        self.pauses = {}
        self.configure(config)
        self._clear()

    def configure(self, config):
        self.config = config
        for channel, setting in (
            (self.ar, config.ar_pause),
            (self.aw, config.aw_pause),
            (self.w, config.w_pause),
            (self.r, config.r_pause),
            (self.b, config.b_pause),
        ):
            self.set_pause(channel, pause_pattern(random.Random(self.rng.random()), *setting))

    def set_pause(self, channel, pattern):
        """Pause flags of one channel, one a cycle.

        The response loop steps every pattern, in place of one cocotbext-axi
        pause coroutine per channel, to save four coroutine wakeups a cycle.
        """
        channel.clear_pause_generator()
        self.pauses[channel] = iter(pattern)

    def _clear(self):
        self.read_queues = {ID_RMW: collections.deque(), ID_READOUT: collections.deque()}
        self.read_due = {ID_RMW: 0, ID_READOUT: 0}
        self.write_queue = collections.deque()
        self.write_due = 0

    def read_beat(self, addr):
        if addr not in self.mem:
            self.mem[addr] = self.reference.garbage(addr)
        return self.mem[addr]

    def poke(self, addr, beat):
        self.mem[addr] = beat

    def start(self):
        self.tasks = [
            cocotb.start_soon(self._read_requests()),
            cocotb.start_soon(self._write_requests()),
            cocotb.start_soon(self._responses()),
        ]

    def reset(self):
        for task in self.tasks:
            task.cancel()
        for channel in (self.aw, self.w, self.b, self.ar, self.r):
            channel.clear()
        self._clear()

    async def _read_requests(self):
        while True:
            request = await self.ar.recv()
            rid = int(request.arid)
            addr = int(request.araddr)
            beats = [self.read_beat(addr + n * BEAT_BYTES) for n in range(int(request.arlen) + 1)]
            resps = [self.read_resp(rid, addr + n * BEAT_BYTES) for n in range(len(beats))]
            low, high = self.config.read_latency
            due = max(self.cycle + self.rng.randint(low, high), self.read_due[rid])
            self.read_due[rid] = due
            self.read_queues[rid].append([due, rid, beats, resps])

    def read_resp(self, rid, addr):
        if self.config.read_error is not None and self.config.read_error(rid, addr):
            return self.rng.choice(RESP_ERRORS)
        return RESP_OKAY

    def write_resp(self, addr):
        if self.config.write_error is not None and self.config.write_error(addr):
            return self.rng.choice(RESP_ERRORS)
        return RESP_OKAY

    async def _write_requests(self):
        while True:
            request = await self.aw.recv()
            addr = int(request.awaddr)
            beats = []
            for _ in range(int(request.awlen) + 1):
                data = await self.w.recv()
                beats.append(int(data.wdata))
            low, high = self.config.write_latency
            delay = self.rng.randint(low, high)
            if self.rng.random() < self.config.write_hold_probability:
                delay += self.config.write_hold
            due = max(self.cycle + delay, self.write_due)
            self.write_due = due
            self.write_queue.append((due, int(request.awid), addr, beats))

    async def _responses(self):
        pauses = self.pauses
        while True:
            await RisingEdge(self.clk)
            self.cycle += 1
            for channel, pattern in pauses.items():
                channel.pause = next(pattern)

            # Write responses in order; the data lands here
            while self.write_queue and self.write_queue[0][0] <= self.cycle:
                if self.response_gate is not None and not self.response_gate(self.write_queue[0][2]):
                    break
                _, bid, addr, beats = self.write_queue.popleft()
                for n, beat in enumerate(beats):
                    self.mem[addr + n * BEAT_BYTES] = beat
                    self.history[addr + n * BEAT_BYTES].append(beat)
                response = self.b._transaction_obj()
                response.bid = bid
                response.bresp = self.write_resp(addr)
                self.b.send_nowait(response)

            # Read data, interleaved between IDs
            while self.r.count() < 2:
                ready = [q for q in self.read_queues.values() if q and q[0][0] <= self.cycle]
                if not ready:
                    break
                if self.config.interleave == "alternate":
                    queue = ready[0]
                    for candidate in ready:
                        if candidate[0][1] != self.last_rid:
                            queue = candidate
                    self.last_rid = queue[0][1]
                elif self.config.interleave:
                    queue = self.rng.choice(ready)
                else:
                    queue = min(ready, key=lambda q: q[0][0])
                burst = queue[0]
                beat = self.r._transaction_obj()
                beat.rid = burst[1]
                beat.rdata = burst[2].pop(0)
                beat.rresp = burst[3].pop(0)
                beat.rlast = int(not burst[2])
                self.r.send_nowait(beat)
                if not burst[2]:
                    queue.popleft()


# ----------------------------------------------------------------------------
# Drain driver
# ----------------------------------------------------------------------------
SKIPPED = object()


class DrainDriver:
    """Plays the engine drains, one cell per engine per cycle at most.

    A unit starts on every engine only once every engine has finished the
    previous one, as the engines share one shadow swap.
    """

    def __init__(self, bench, gap_probability=0.0, max_gap=3):
        self.bench = bench
        self.dut = bench.dut
        self.num_eng = bench.num_eng
        self.gap_probability = gap_probability
        self.max_gap = max_gap
        self.rng = random.Random(bench.rng.random())
        self.queue = collections.deque()
        self.streams = [collections.deque() for _ in range(self.num_eng)]
        self.current = [None] * self.num_eng
        self.cell = [0] * self.num_eng
        self.gap = [0] * self.num_eng
        self.valid = [False] * self.num_eng
        self.started = [0] * self.num_eng
        self.finished = [0] * self.num_eng
        self.lockstep = True
        self.hold = set()

        # Frame skips as hx_tsched pulses them: in frame order, once every
        # engine has at most three units of earlier frames not yet drained
        self.units_queued = [0] * self.num_eng
        self.units_finished = [0] * self.num_eng
        self.skip_queue = collections.deque()
        self.skip_spacing = 64
        self.skip_next_cycle = 0
        self.skip_driven = False
        self.skips_sent = 0

        # Reservations as hx_tsched makes them: at most one per unit, only with
        # room, covering the cells of the drain in progress not yet accepted
        self.positions = None
        self.reserve_probability = 1.0
        self.position = [0] * self.num_eng
        self.reserved = [True] * self.num_eng
        self.zero_owed = [False] * self.num_eng
        self.covered = [False] * self.num_eng
        self.reserve_bus = 0
        self.positions_hit = collections.Counter()
        self.reservations = 0
        self.refused_starts = [0] * self.num_eng
        dut = self.dut
        self.drain_handles = (dut.s_drain_valid, dut.s_drain_re, dut.s_drain_im,
                              dut.s_drain_cell, dut.s_drain_tag, dut.s_drain_last)
        self.driven = None

    def add_frame(self, frame):
        before = list(self.units_queued)
        skipped = 0
        for engine, units in enumerate(frame.per_engine):
            if frame.schedule is None:
                self.streams[engine].extend(units)
            else:
                # A skipped round is a marker that finishes as soon as it starts
                self.streams[engine].extend(unit if unit is not None else SKIPPED
                                            for unit in frame.schedule[engine])
            if not units:
                skipped |= 1 << engine
            self.units_queued[engine] += len(units)
        if skipped:
            self.skip_queue.append((before, skipped, len(self.bench.frames) - 1))

    def _skip_step(self):
        """Pulse the oldest frame's skips when hx_tsched could have taken that frame."""
        if self.skip_driven:
            self.dut.frame_skip.value = 0
            self.skip_driven = False
        if not self.skip_queue or self.bench.cycle < self.skip_next_cycle:
            return
        before, skipped, _ = self.skip_queue[0]
        if any(before[e] - self.units_finished[e] > 3 for e in range(self.num_eng)):
            return
        self.skip_queue.popleft()
        counts = 0
        for engine in range(self.num_eng):
            counts |= (before[engine] % 4) << (2 * engine)
        self.dut.frame_skip.value = skipped
        self.dut.frame_skip_units.value = counts
        self.skip_driven = True
        self.skips_sent += bin(skipped).count("1")
        self.skip_next_cycle = self.bench.cycle + self.skip_spacing

    def pending(self):
        return any(self.streams) or any(unit is not None for unit in self.current) or bool(self.skip_queue)

    def abort(self):
        self.streams = [collections.deque() for _ in range(self.num_eng)]
        self.current = [None] * self.num_eng
        self.valid = [False] * self.num_eng
        self.started = [0] * self.num_eng
        self.finished = [0] * self.num_eng
        self.reserved = [True] * self.num_eng
        self.zero_owed = [False] * self.num_eng
        self.covered = [False] * self.num_eng
        self.reserve_bus = 0
        self.dut.drain_reserve.value = 0
        self.units_queued = [0] * self.num_eng
        self.units_finished = [0] * self.num_eng
        self.skip_queue.clear()
        self.skip_driven = False
        self.skip_next_cycle = 0
        self.dut.frame_skip.value = 0
        self.dut.frame_skip_units.value = 0
        self._drive()

    def _next_position(self):
        if self.positions is None:
            return self.rng.randint(0, DRAIN_TAIL)
        return next(self.positions)

    def reserve_step(self, room):
        """Drive drain_reserve for this cycle from this cycle's drain_room."""
        bus = 0
        for engine in range(self.num_eng):
            if not (room >> engine) & 1:
                continue
            if self.rng.random() >= self.reserve_probability:
                continue
            unit = self.current[engine]
            in_progress = unit is not None and self.cell[engine] > 0
            remaining = CELLS - self.cell[engine] if in_progress else 0
            if in_progress and not self.reserved[engine] and 0 < remaining <= self.position[engine]:
                bus |= 1 << engine
                self.reserved[engine] = True
                self.covered[engine] = True
                self.positions_hit[remaining] += 1
            elif not in_progress and self.zero_owed[engine]:
                bus |= 1 << engine
                self.zero_owed[engine] = False
                self.positions_hit[0] += 1
        self.reservations += bin(bus).count("1")
        if bus != self.reserve_bus:
            self.dut.drain_reserve.value = bus
        self.reserve_bus = bus

    def _drive(self):
        valid = 0
        re_bus = 0
        im_bus = 0
        cell_bus = 0
        tag_bus = 0
        last_bus = 0
        for engine in range(self.num_eng):
            unit = self.current[engine]
            if unit is None:
                continue
            cell = self.cell[engine]
            if self.valid[engine]:
                valid |= 1 << engine
            re_bus |= unit.re_words[cell] << (engine * LTA_W)
            im_bus |= unit.im_words[cell] << (engine * LTA_W)
            cell_bus |= cell << (engine * CELL_IDX_W)
            tag_bus |= unit.tag << (engine * UTAG_W)
            last_bus |= int(cell == CELLS - 1) << engine

        # Unchanged buses are not written again
        values = (valid, re_bus, im_bus, cell_bus, tag_bus, last_bus)
        if values == self.driven:
            return
        for handle, value, old in zip(self.drain_handles, values, self.driven or (None,) * 6):
            if value != old:
                handle.value = value
        self.driven = values

    def _advance(self):
        for engine in range(self.num_eng):
            # Skipped rounds pass at once, as far as the lockstep lets them
            while (self.current[engine] is None and self.streams[engine]
                   and self.streams[engine][0] is SKIPPED
                   and (not self.lockstep or min(self.finished) >= self.started[engine])):
                self.streams[engine].popleft()
                self.started[engine] += 1
                self.finished[engine] += 1
            if self.current[engine] is None and self.streams[engine]:
                if not self.lockstep or min(self.finished) >= self.started[engine]:
                    head = self.streams[engine][0]
                    if head is SKIPPED:
                        continue
                    if self.skip_queue and head.frame > self.skip_queue[0][2]:
                        # hx_tsched issues no unit of a later frame before a skip
                        continue
                    self.current[engine] = self.streams[engine].popleft()
                    self.cell[engine] = 0
                    self.started[engine] += 1
                    self.gap[engine] = 0
                    self.position[engine] = self._next_position()
                    self.reserved[engine] = self.position[engine] == 0
            if self.current[engine] is not None and not self.valid[engine]:
                if engine in self.hold:
                    continue
                if self.gap[engine] > 0:
                    self.gap[engine] -= 1
                elif self.gap_probability and self.rng.random() < self.gap_probability:
                    self.gap[engine] = self.rng.randint(0, self.max_gap)
                else:
                    self.valid[engine] = True

    def prime(self):
        """Drive the first cells now, for an access in the first cycle after reset."""
        self._advance()
        for engine in range(self.num_eng):
            if self.current[engine] is not None:
                self.gap[engine] = 0
                self.valid[engine] = True
        self._drive()

    def sample(self, ready):
        """Called by the bench at every edge outside reset."""
        for engine in range(self.num_eng):
            if self.covered[engine] and not (ready >> engine) & 1:
                self.bench.fail(f"engine {engine}: s_drain_ready low for a reserved cell")
            open_burst = self.current[engine] is not None and self.cell[engine] % CELLS_PER_BURST != 0
            if open_burst and not (ready >> engine) & 1:
                self.bench.fail(f"engine {engine}: s_drain_ready low inside an open burst (cell {self.cell[engine]})")
            if self.valid[engine] and self.cell[engine] % CELLS_PER_BURST == 0 and not (ready >> engine) & 1:
                self.refused_starts[engine] += 1
            if self.valid[engine] and (ready >> engine) & 1:
                unit = self.current[engine]
                self.bench.on_drain(engine, unit, self.cell[engine])
                self.valid[engine] = False
                if self.cell[engine] == 0:
                    self.zero_owed[engine] = False
                if self.cell[engine] == CELLS - 1:
                    self.current[engine] = None
                    self.finished[engine] += 1
                    self.units_finished[engine] += 1
                    self.covered[engine] = False
                    self.zero_owed[engine] = self.position[engine] == 0
                else:
                    self.cell[engine] += 1
        self._advance()
        self._drive()
        self._skip_step()


# ----------------------------------------------------------------------------
# Readout requester
# ----------------------------------------------------------------------------
class ReadoutDriver:
    def __init__(self, bench, gap_probability=0.3):
        self.bench = bench
        self.dut = bench.dut
        self.rng = random.Random(bench.rng.random())
        self.gap_probability = gap_probability
        self.queue = collections.deque()
        self.active = None
        self.period = 0
        self.next_cycle = 0
        self.driven_valid = None

    def request(self, addr, beats):
        assert addr % (beats * BEAT_BYTES) == 0
        assert (addr % PAGE_BYTES) + beats * BEAT_BYTES <= PAGE_BYTES
        self.queue.append((addr, beats))

    def abort(self):
        self.queue.clear()
        self.active = None
        self.dut.s_rd_valid.value = 0
        self.driven_valid = 0

    def pending(self):
        return bool(self.queue) or self.active is not None

    def sample(self, ready):
        if self.active is not None and ready:
            self.bench.on_readout_request(*self.active)
            self.active = None
        paced = self.bench.cycle >= self.next_cycle
        if self.active is None and self.queue and paced and self.rng.random() >= self.gap_probability:
            self.active = self.queue.popleft()
            self.next_cycle = self.bench.cycle + self.period
        valid = int(self.active is not None)
        if valid != self.driven_valid:
            self.dut.s_rd_valid.value = valid
            self.driven_valid = valid
        if self.active is not None:
            self.dut.s_rd_addr.value = self.active[0]
            self.dut.s_rd_len.value = self.active[1] - 1


# ----------------------------------------------------------------------------
# Bench: clock, reset, monitors and checks
# ----------------------------------------------------------------------------
class TestFailure(AssertionError):
    pass


class LtaBench:
    def __init__(self, dut, seed, memory_config=None, gap_probability=0.2, readout_gap=0.3, max_cycles=200000):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.num_eng = len(dut.s_drain_valid)
        self.max_cycles = max_cycles
        self.ports = NamedPorts(dut)
        self.signal = self.ports.read
        region0 = 0x4000_0000 + self.rng.randrange(0, 64) * REGION_ALIGN
        region1 = 0x8000_0000 + self.rng.randrange(0, 64) * REGION_ALIGN
        self.bases = (region0, region1)
        self.reference = Reference(self.num_eng, seed, self.bases)
        self.memory = LtaMemory(dut, dut.clk, dut.rst, self.reference, self.rng, memory_config or MemoryConfig())
        self.drains = DrainDriver(self, gap_probability)
        self.readout = ReadoutDriver(self, readout_gap)
        self.cycle = 0
        self.in_reset = True
        self.waiters = Waiters()
        self._reset_state()

    def _reset_state(self):
        self.frames = []
        self.frames_done = 0
        self.units_drained = [0] * self.num_eng
        self.frame_of_engine = [0] * self.num_eng
        self.expected_reads = collections.Counter()
        self.expected_writes = collections.Counter()
        self.reads_seen = collections.Counter()
        self.writes_seen = collections.Counter()
        self.pending_writes = collections.deque()
        self.acked = collections.Counter()
        self.w_beats = 0
        self.w_total = 0
        self.aw_total = 0
        self.w_bursts = collections.deque()
        self.readout_expect = collections.deque()
        self.readout_ar = collections.deque()
        self.readout_outstanding = 0
        self.sat_seen = collections.Counter()
        self.rmw_reads = collections.deque()
        self.rmw_read_beats = 0
        self.rmw_read_beats_max = 0
        self.readout_read_beats = 0
        self.readout_read_beats_max = 0
        self.readout_beats_out = 0
        self.r_beat = 0
        self.reads_done = collections.Counter()
        self.accept_cycles = collections.defaultdict(list)
        self.frame_done_cycles = []
        self.b_cycles = collections.defaultdict(list)
        self.ar_cycles = collections.defaultdict(list)
        self.cells_accepted = 0
        self.frame_cells = collections.Counter()
        self.ready_low = []
        self.drain_valid_cycles = 0
        self.open_cells = 0
        self.busy_before = False
        # Memory errors: bursts by frame, events due next cycle, reports owed
        self.burst_frames = collections.defaultdict(list)
        self.events_due = 0
        self.events_seen = [0, 0, 0]
        self.error_responses = [0, 0, 0]
        self.errored_bursts = [set(), set()]
        self.errored_by_sub = collections.defaultdict(set)
        self.owed_reports = []
        self.region_reports = [0, 0]
        self.sub_reports = collections.Counter()
        self.rd_errors_seen = 0

    # Frames
    def add_frame(self, frame):
        self.reference.apply_frame(frame)
        for units in frame.per_engine:
            for unit in units:
                unit.frame = len(self.frames)
                for addr in unit.burst_addrs():
                    self.burst_frames[addr].append((unit.frame, unit.region, unit.first, unit.sub))
        self.frames.append(frame)
        self.drains.add_frame(frame)

    def on_drain(self, engine, unit, cell):
        self.cells_accepted += 1
        self.open_cells += 1
        self.accept_cycles[(engine, unit.frame)].append(self.cycle)
        self.frame_cells[unit.frame] += 1
        if cell == 0:
            for addr in unit.burst_addrs():
                if not unit.first:
                    self.expected_reads[addr] += 1
                self.expected_writes[addr] += 1
        if cell == CELLS - 1:
            self.units_drained[engine] += 1

    def on_readout_request(self, addr, beats):
        self.readout_ar.append((addr, beats))
        self.readout_outstanding += beats
        read_error = self.memory.config.read_error
        for n in range(beats):
            beat_addr = addr + n * BEAT_BYTES
            errored = read_error is not None and read_error(ID_READOUT, beat_addr)
            self.readout_expect.append((self.reference.current(beat_addr), n == beats - 1, beat_addr, errored))

    def fail(self, message):
        raise TestFailure(f"cycle {self.cycle}: {message}")

    # Clock, reset and per-cycle loop
    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.dut.rst.value = 1
        self.dut.region0_base.value = self.bases[0]
        self.dut.region1_base.value = self.bases[1]
        self.dut.frame_skip.value = 0
        self.dut.frame_skip_units.value = 0
        self.drains.abort()
        self.readout.abort()
        cocotb.start_soon(self._cycle_loop())
        cocotb.start_soon(self._reserve_loop())
        for _ in range(5):
            await RisingEdge(self.dut.clk)
        self.memory.start()
        await self.release_reset()

    async def release_reset(self, prime=False):
        """Release reset; with prime, drive the first requests in the first cycle after it."""
        if prime:
            self.drains.prime()
            self.readout.sample(0)
        self.dut.rst.value = 0
        await RisingEdge(self.dut.clk)

    async def reset_in_traffic(self, cycles):
        self.dut.rst.value = 1
        await RisingEdge(self.dut.clk)
        self.memory.reset()
        self.drains.abort()
        self.readout.abort()
        aborted = set()
        for frame in self.frames[self.frames_done:]:
            aborted.update(frame.touched)
        self.reference.forget(aborted)
        self.memory.history.clear()
        self._reset_state()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.memory.start()

    async def _cycle_loop(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if self.cycle > self.max_cycles:
                self.fail(f"watchdog: test ran past {self.max_cycles} cycles")
            was_in_reset = self.in_reset
            self.in_reset = bool(self.signal("rst"))
            if was_in_reset and not self.in_reset:
                self.reset_release_cycle = self.cycle
            if self.in_reset:
                self._check_reset_quiet()
            else:
                self._monitor()
                self.drains.sample(self.signal("s_drain_ready"))
                self.readout.sample(self.signal("s_rd_ready"))
                self.busy_before = self.open_cells > 0 or self.readout_outstanding > 0
            if self.waiters:
                self.waiters.wake()

    async def _reserve_loop(self):
        while True:
            await FallingEdge(self.dut.clk)
            if self.signal("rst"):
                self.dut.drain_reserve.value = 0
                self.drains.reserve_bus = 0
                continue
            self.drains.reserve_step(self.signal("drain_room"))

    def _check_reset_quiet(self):
        for name in (
            "s_drain_ready",
            "s_rd_ready",
            "m_rd_valid",
            "frame_done",
            "sat_event",
            "err_valid",
            "mem_errors",
            "m_axi_awvalid",
            "m_axi_wvalid",
            "m_axi_arvalid",
            "m_axi_bready",
            "m_axi_rready",
        ):
            if self.signal(name):
                self.fail(f"{name} high during reset")

    def _owe_report(self, addr, frame, region, kind, sub=0):
        self.error_responses[kind] += 1
        self.due |= 1 << kind
        self.errored_bursts[region].add((addr, frame))
        self.errored_by_sub[(region, sub)].add((addr, frame))
        self.owed_reports.append((frame, region, sub))

    def _monitor(self):
        if not self.signal("m_axi_rready") or not self.signal("m_axi_bready"):
            self.fail("RREADY and BREADY must stay high outside reset")
        self.due = 0

        # Idle must be low while anything accepted is unfinished
        if self.busy_before and self.signal("idle"):
            self.fail(f"idle high with work in flight (frames {self.frames_done}/{len(self.frames)}, open cells {self.open_cells}, readout beats {self.readout_outstanding}, writes {sum(self.writes_seen.values())}/{sum(self.expected_writes.values())}, acked {sum(self.acked.values())})")

        # Drain stall accounting
        valid = self.signal("s_drain_valid")
        ready = self.signal("s_drain_ready")
        if valid:
            self.drain_valid_cycles += 1
            if (valid & ~ready) & ((1 << self.num_eng) - 1):
                self.ready_low.append(self.cycle)

        # Write responses before anything else of this edge
        if self.signal("m_axi_bvalid") and self.signal("m_axi_bready"):
            if not self.pending_writes:
                self.fail("write response without an outstanding write")
            addr = self.pending_writes.popleft()
            if self.signal("m_axi_bid") != ID_RMW:
                self.fail("write response on the readout ID")
            if self.signal("m_axi_bresp") & 2:
                frame, region, _, sub = self.burst_frames[addr][self.acked[addr]]
                self._owe_report(addr, frame, region, 0, sub)
            self.acked[addr] += 1
            self.b_cycles[addr].append(self.cycle)

        # Read address
        if self.signal("m_axi_arvalid") and self.signal("m_axi_arready"):
            arid = self.signal("m_axi_arid")
            addr = self.signal("m_axi_araddr")
            beats = self.signal("m_axi_arlen") + 1
            self._check_common("ar", addr, beats)
            if arid == ID_RMW:
                if beats != BURST_BEATS or addr % BURST_BYTES:
                    self.fail(f"RMW read {addr:#x} of {beats} beats is not one aligned burst")
                for pending in self.pending_writes:
                    if pending == addr:
                        self.fail(f"RMW read of {addr:#x} while its write is unacknowledged")
                self.reads_seen[addr] += 1
                if self.reads_seen[addr] > self.expected_reads[addr]:
                    self.fail(f"unexpected RMW read of {addr:#x}")
                self.rmw_reads.append(addr)
                self.ar_cycles[addr].append(self.cycle)
                self.rmw_read_beats += beats
                self.rmw_read_beats_max = max(self.rmw_read_beats_max, self.rmw_read_beats)
                if self.rmw_read_beats > RMW_PARTITION_BEATS:
                    self.fail(f"{self.rmw_read_beats} RMW read beats outstanding, more than its partition holds")
            elif arid == ID_READOUT:
                if not self.readout_ar:
                    self.fail("readout read without a request")
                want = self.readout_ar.popleft()
                if want != (addr, beats):
                    self.fail(f"readout read {addr:#x}/{beats} but request was {want[0]:#x}/{want[1]}")
                for pending in self.pending_writes:
                    if pending < addr + beats * BEAT_BYTES and addr < pending + BURST_BYTES:
                        self.fail(f"readout read of {addr:#x} under an unacknowledged write")
                self.readout_read_beats += beats
                self.readout_read_beats_max = max(self.readout_read_beats_max, self.readout_read_beats)
                if self.readout_read_beats > READOUT_PARTITION_BEATS:
                    self.fail(f"{self.readout_read_beats} readout beats outstanding, more than its partition holds")
            else:
                self.fail(f"read on unknown ID {arid}")

        # Write address
        if self.signal("m_axi_awvalid") and self.signal("m_axi_awready"):
            addr = self.signal("m_axi_awaddr")
            beats = self.signal("m_axi_awlen") + 1
            self._check_common("aw", addr, beats)
            if self.signal("m_axi_awid") != ID_RMW:
                self.fail("write on the readout ID")
            if beats != BURST_BEATS or addr % BURST_BYTES:
                self.fail(f"write {addr:#x} of {beats} beats is not one aligned burst")
            self.writes_seen[addr] += 1
            if self.writes_seen[addr] > self.expected_writes[addr]:
                self.fail(f"unexpected write of {addr:#x}")
            if self.reads_seen[addr] > self.reads_done[addr]:
                self.fail(f"write of {addr:#x} issued before its read data returned")
            self.pending_writes.append(addr)
            self.w_bursts.append(beats)
            self.aw_total += 1

        # Write data
        if self.signal("m_axi_wvalid") and self.signal("m_axi_wready"):
            if self.signal("m_axi_wstrb") != (1 << BEAT_BYTES) - 1:
                self.fail("WSTRB not all ones")
            self.w_beats += 1
            self.w_total += 1
            if self.w_total > (self.aw_total + 1) * BURST_BEATS:
                self.fail("write data leads its address by more than one burst")
            last = self.signal("m_axi_wlast")
            if last != int(self.w_beats == BURST_BEATS):
                self.fail("WLAST not on the last beat of the burst")
            if last:
                self.w_beats = 0

        # RMW read data, in order on ID 0
        if self.signal("m_axi_rvalid") and self.signal("m_axi_rid") == ID_RMW:
            if not self.rmw_reads:
                self.fail("RMW read data without a read")
            if self.signal("m_axi_rresp") & 2:
                addr = self.rmw_reads[0]
                later = [entry for entry in self.burst_frames[addr] if not entry[2]]
                frame, region, _, sub = later[self.reads_done[addr]]
                self._owe_report(addr, frame, region, 1, sub)
            self.r_beat += 1
            self.rmw_read_beats -= 1
            if self.signal("m_axi_rlast") != int(self.r_beat == BURST_BEATS):
                self.fail("RLAST misplaced in an RMW read")
            if self.r_beat == BURST_BEATS:
                self.reads_done[self.rmw_reads.popleft()] += 1
                self.r_beat = 0

        if self.signal("m_axi_rvalid") and self.signal("m_axi_rid") == ID_READOUT:
            self.readout_read_beats -= 1
            if self.signal("m_axi_rresp") & 2:
                self.error_responses[2] += 1
                self.due |= 4

        # Readout data out
        if self.signal("m_rd_valid"):
            if not self.readout_expect:
                self.fail("readout data without a request")
            data, last, addr, errored = self.readout_expect.popleft()
            if self.signal("m_rd_data") != data:
                self.fail(f"readout data of {addr:#x} differs from the reference")
            if self.signal("m_rd_error") != int(errored):
                self.fail(f"readout beat of {addr:#x} has rd_error {self.signal('m_rd_error')}, its response {int(errored)}")
            self.rd_errors_seen += int(errored)
            if self.signal("m_rd_last") != int(last):
                self.fail(f"readout last flag wrong at {addr:#x}")
            self.readout_outstanding -= 1
            self.readout_beats_out += 1

        # Saturation events
        if self.signal("sat_event"):
            self.sat_seen[(self.signal("sat_region"), self.signal("sat_sub"), self.signal("sat_group"))] += 1

        # Memory error events, one cycle after their responses
        events = self.signal("mem_errors")
        if events != self.events_due:
            self.fail(f"mem_errors {events:03b}, expected {self.events_due:03b} from the last cycle's responses")
        for bit in range(3):
            self.events_seen[bit] += (events >> bit) & 1
        self.events_due = self.due

        # Region reports settle the errors seen before them
        if self.signal("err_valid"):
            region = self.signal("err_region")
            sub = self.signal("err_sub")
            self.region_reports[region] += 1
            self.sub_reports[(region, sub)] += 1
            if self.sub_reports[(region, sub)] > len(self.errored_by_sub[(region, sub)]):
                self.fail(f"err_valid for half {region} and subarray {sub} beyond its "
                          f"{len(self.errored_by_sub[(region, sub)])} errored bursts")
            self.owed_reports = [entry for entry in self.owed_reports if entry[1:] != (region, sub)]

        # Frame completion
        if self.signal("frame_done"):
            self.frame_done_cycles.append(self.cycle)
            late = [entry for entry in self.owed_reports if entry[0] <= self.frames_done]
            if late:
                self.fail(f"frame_done for frame {self.frames_done} before the error report of region {late[0][1]}")
            self._check_frame_done()


    def _check_common(self, channel, addr, beats):
        fields = {
            "size": (f"m_axi_{channel}size", SIZE_64B),
            "burst": (f"m_axi_{channel}burst", BURST_INCR),
            "lock": (f"m_axi_{channel}lock", 0),
            "cache": (f"m_axi_{channel}cache", AXI_CACHE),
            "prot": (f"m_axi_{channel}prot", 0),
        }
        for field, (name, want) in fields.items():
            value = self.signal(name)
            if value != want:
                self.fail(f"{channel.upper()}{field.upper()} is {value}, not {want}")
        if addr % BEAT_BYTES:
            self.fail(f"{channel.upper()} address {addr:#x} not beat aligned")
        if addr % PAGE_BYTES + beats * BEAT_BYTES > PAGE_BYTES:
            self.fail(f"{channel.upper()} burst at {addr:#x} crosses 4 KB")

    def _check_frame_done(self):
        index = self.frames_done
        if index >= len(self.frames):
            self.fail("frame_done with no frame outstanding")
        frame = self.frames[index]
        for engine in range(self.num_eng):
            owed = sum(len(earlier.per_engine[engine]) for earlier in self.frames[: index + 1])
            if self.units_drained[engine] < owed:
                self.fail(f"frame_done for frame {index} before engine {engine} drained its units")
        for addr, touches in frame.touched.items():
            burst = addr - addr % BURST_BYTES
            history = self.memory.history.get(addr, [])
            if len(history) < touches:
                self.fail(f"frame_done for frame {index} before the write of {addr:#x} was acknowledged")
            expected = self.reference.expected_writes[addr]
            for n in range(touches):
                if history[n] != expected[n]:
                    self.fail(f"frame {index}: write {n} of {addr:#x} differs from the reference")
            if self.acked[burst] < self.expected_touches(burst, index):
                self.fail(f"frame_done for frame {index} before the response of burst {burst:#x}")
        self.open_cells -= self.frame_cells[index]
        self.frames_done += 1

    def expected_touches(self, burst, index):
        return sum(1 for frame in self.frames[: index + 1] if burst in frame.touched)

    # Waiting and final checks
    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_until(self, condition):
        """Return at the first edge where condition holds, checked by the cycle loop."""
        if condition():
            return
        await self.waiters.add(condition).wait()

    async def wait_frames(self, count):
        await self.wait_until(lambda: self.frames_done >= count)

    async def wait_drained(self):
        await self.wait_until(lambda: not self.drains.pending())

    async def wait_readout(self):
        await self.wait_until(lambda: not (self.readout.pending() or self.readout_outstanding))

    async def wait_idle(self, limit=2000):
        await self.wait_frames(len(self.frames))
        await self.wait_readout()
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if self.signal("idle"):
                return
        self.fail("idle did not rise after all work finished")

    def check_memory(self):
        mismatches = []
        for addr, beat in self.memory.mem.items():
            if addr in self.reference.unknown:
                continue
            if beat != self.reference.current(addr):
                mismatches.append(addr)
        if mismatches:
            self.fail(f"{len(mismatches)} memory beats differ from the reference, first {min(mismatches):#x}")
        for addr in self.reference.store:
            if addr not in self.memory.mem and addr not in self.reference.unknown:
                self.fail(f"beat {addr:#x} never written")

    def check_traffic(self):
        if self.reads_seen != +self.expected_reads:
            missing = self.expected_reads - self.reads_seen
            self.fail(f"RMW reads differ from one per non-first burst, e.g. {list(missing)[:3]}")
        if self.writes_seen != +self.expected_writes:
            self.fail("writes differ from one per burst")
        if self.sat_seen != self.reference.sat_events:
            self.fail(f"saturation events {dict(self.sat_seen)} expected {dict(self.reference.sat_events)}")

    async def finish(self, readback=True):
        await self.wait_drained()
        await self.wait_idle()
        self.check_memory()
        self.check_traffic()
        if readback:
            await self.readback()
            self.check_memory()

    async def readback(self, limit=64):
        """Read written bursts back through the readout port."""
        bursts = sorted({addr - addr % BURST_BYTES for addr in self.reference.store if addr not in self.reference.unknown})
        self.rng.shuffle(bursts)
        for addr in bursts[:limit]:
            self.readout.request(addr, READOUT_BEATS)
        await self.wait_idle()

    def window_reads(self, count, beats=READOUT_BEATS):
        """Readout requests in a window no RMW traffic touches."""
        window = self.bases[1] + 0x0400_0000
        for _ in range(count):
            self.readout.request(window + self.rng.randrange(0, 512) * beats * BEAT_BYTES, beats)


# ----------------------------------------------------------------------------
# Stream helpers
# ----------------------------------------------------------------------------
def integration_frames(bench, groups, interval, integrations, rounds, modes=None, start_region=0):
    """Frames of several integrations, as hx_dump marks them."""
    frames = []
    rng = bench.np_rng
    for index in range(integrations):
        region = (start_region + index) % 2
        mode = bench.rng.choice(modes or [MODE_FULL, MODE_PARALLEL])
        tiles = pick_tiles(rng, bench.num_eng, mode, rounds)
        for frame_index in range(1 << interval):
            for group in groups:
                first = frame_index == 0
                frames.append((index, build_frame(rng, bench.num_eng, group, region, first, mode, tiles)))
    return frames


async def run_integrations(bench, frames, readout_previous=True):
    """Drain frames in order; read a finished integration back while the next accumulates."""
    started = {}
    ends = {}
    for position, (index, frame) in enumerate(frames):
        ends[index] = position
    for position, (index, frame) in enumerate(frames):
        if index not in started:
            # The region of integration index - 2 must be read out first
            if index - 2 in started:
                await bench.wait_until(lambda: started[index - 2])
            started[index] = False
        bench.add_frame(frame)
        if position == ends[index] and readout_previous:
            cocotb.start_soon(_read_integration(bench, started, index, position, frames))
    await bench.wait_drained()


async def _read_integration(bench, started, index, position, frames):
    await bench.wait_frames(position + 1)
    addrs = set()
    for other_index, frame in frames:
        if other_index == index:
            addrs.update(addr - addr % BURST_BYTES for addr in frame.touched)
    for addr in sorted(addrs):
        bench.readout.request(addr, READOUT_BEATS)
    await bench.wait_readout()
    started[index] = True


def seed_of(name):
    return (int(cocotb.RANDOM_SEED) * 1000003 + sum(map(ord, name))) & 0xFFFFFFFF


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_random_rmw(dut):
    """Random RMW streams over several integrations with memory backpressure."""
    bench = LtaBench(dut, seed_of("random_rmw"), gap_probability=0.2, max_cycles=200000)
    await bench.start()
    frames = integration_frames(bench, groups=[3, 7], interval=1, integrations=3, rounds=2)
    await run_integrations(bench, frames)
    await bench.finish()


@cocotb.test()
async def test_first_frames(dut):
    """First frames write without reading over random memory contents."""
    bench = LtaBench(dut, seed_of("first_frames"), gap_probability=0.1, max_cycles=60000)
    await bench.start()
    rng = bench.np_rng
    for group, region in ((0, 0), (5, 1), (GROUPS - 1, 0)):
        mode = bench.rng.choice([MODE_FULL, MODE_PARALLEL])
        tiles = pick_tiles(rng, bench.num_eng, mode, 1)
        bench.add_frame(build_frame(rng, bench.num_eng, group, region, True, mode, tiles))
    await bench.finish()
    if sum(bench.reads_seen.values()):
        bench.fail("a first frame was read")


def _saturation_beats(bench, frame, values_by_cell):
    """Set chosen cells of a frame's units to near-limit values in memory and reference."""
    for unit in frame.units():
        for beat_index, addr in enumerate(unit.beat_addrs()):
            words = beat_to_words(bench.reference.current(addr))
            changed = False
            for cell in range(beat_index * CELLS_PER_BEAT, (beat_index + 1) * CELLS_PER_BEAT):
                if (unit.engine, unit.channel, cell) in values_by_cell:
                    re_part, im_part = values_by_cell[(unit.engine, unit.channel, cell)]
                    offset = 2 * (cell % CELLS_PER_BEAT)
                    words[offset] = re_part
                    words[offset + 1] = im_part
                    changed = True
            if changed:
                beat = words_to_beat(words)
                bench.reference.poke(addr, beat)
                bench.memory.poke(addr, beat)


@cocotb.test()
async def test_saturation(dut):
    """Saturation at both signs, a real autocorrelation and a stuck component."""
    bench = LtaBench(dut, seed_of("saturation"), gap_probability=0.1, max_cycles=80000)
    await bench.start()
    rng = bench.np_rng
    num_eng = bench.num_eng
    tiles = [[engine] for engine in range(num_eng)]
    group = 9
    top = 1 << (ACC_W - 1)

    # Diagonal cells carry autocorrelations: real part only, positive
    def contribution(engine, tile, channel):
        re_part = random_contribution(rng, CELLS)
        im_part = random_contribution(rng, CELLS)
        for row in range(16):
            re_part[17 * row] = top - 1 - row
            im_part[17 * row] = 0
        re_part[1] = top - 1
        im_part[1] = -top
        re_part[2] = -top
        im_part[2] = top - 1
        re_part[3] = top - 1
        im_part[3] = top - 1
        re_part[4] = top - 1
        im_part[4] = -(top - 1)
        re_part[5] = top - 1
        im_part[5] = -top
        return re_part, im_part

    bench.add_frame(build_frame(rng, num_eng, group, 0, True, MODE_FULL, tiles, contribution))
    await bench.wait_idle()

    limits = {}
    for engine in range(num_eng):
        for channel in range(CHANNELS):
            for row in range(16):
                limits[(engine, channel, 17 * row)] = (LTA_MAX - row * 1000, 0)
            limits[(engine, channel, 1)] = (LTA_MAX - 5, SAT + 5)
            limits[(engine, channel, 2)] = (SAT + 1, LTA_MAX)
            limits[(engine, channel, 3)] = (SAT, SAT)
            limits[(engine, channel, 4)] = (LTA_MAX - (top - 1), SAT + 1 + (top - 1))
            limits[(engine, channel, 5)] = (LTA_MAX - (top - 2), SAT + top)
            limits[(engine, channel, 64)] = (LTA_MAX - top + 1, SAT + top)
    first_frame = bench.frames[0]
    _saturation_beats(bench, first_frame, limits)

    for _ in range(3):
        bench.add_frame(build_frame(rng, num_eng, group, 0, False, MODE_FULL, tiles, contribution))
    await bench.finish()
    if not bench.sat_seen:
        bench.fail("no saturation event seen")
    for engine in range(num_eng):
        for channel in range(CHANNELS):
            unit = first_frame.per_engine[engine][channel]
            words = beat_to_words(bench.memory.mem[unit.base])
            if words[0] != SAT or words[1] != 0:
                bench.fail("autocorrelation cell did not saturate cleanly")
            if words[6] != SAT or words[7] != SAT:
                bench.fail("component at the reserved value changed")


@cocotb.test()
async def test_hazard_one_group(dut):
    """One tile-channel set every frame with write responses held past a frame."""
    frame_cycles = CHANNELS * CELLS
    config = MemoryConfig(
        write_latency=(2, 20),
        write_hold=frame_cycles + frame_cycles // 2,
        write_hold_probability=0.3,
        read_latency=(4, 64),
    )
    bench = LtaBench(dut, seed_of("hazard_one_group"), memory_config=config, gap_probability=0.05, max_cycles=150000)
    await bench.start()
    rng = bench.np_rng
    # One channel per engine keeps a frame within the tracker, so only the compare orders it
    tiles = pick_tiles(rng, bench.num_eng, MODE_FULL, 1)
    for index in range(8):
        bench.add_frame(build_frame(rng, bench.num_eng, 0, 0, index == 0, MODE_FULL, tiles, channels=1))
    await bench.finish()


@cocotb.test()
async def test_sustained_throughput(dut):
    """Half a beat per cycle each way plus readout at a quarter beat, read latency 256."""
    config = unpaused_memory(read_latency=(256, 256), write_latency=(8, 32))
    bench = LtaBench(dut, seed_of("sustained_throughput"), memory_config=config, gap_probability=0.0, readout_gap=0.0, max_cycles=60000)
    await bench.start()
    rng = bench.np_rng
    num_eng = bench.num_eng
    groups = 8
    tiles = pick_tiles(rng, num_eng, MODE_FULL, 1)

    # Readout at the n = 0 rate: one 8-beat burst every 32 cycles
    readout_period = READOUT_BEATS * 4
    bench.readout.period = readout_period
    start_cycle = bench.cycle
    for index in range(2 * groups):
        bench.add_frame(build_frame(rng, num_eng, index % groups, 0, index < groups, MODE_FULL, tiles))
    frame_cycles = 2 * groups * CHANNELS * CELLS
    bench.window_reads(frame_cycles // readout_period + 8)
    await bench.wait_drained()
    end_cycle = bench.cycle
    readout_beats = bench.readout_beats_out
    bench.readout.period = 0
    await bench.finish(readback=False)

    # The buffer fills over the first read latency, so the steady state starts after it
    steady_start = start_cycle + 2 * config.read_latency[1]
    steady_end = end_cycle - 4
    stalls = [cycle for cycle in bench.ready_low if steady_start <= cycle <= steady_end]
    total = len(bench.ready_low)
    cells = sum(len(units) for frame in bench.frames for units in frame.per_engine) * CELLS
    cycles = end_cycle - start_cycle
    dut._log.info(
        "throughput: %d cells in %d cycles, s_drain_ready low %d cycles (%d in steady state), "
        "%d readout beats, at most %d readout beats outstanding",
        cells,
        cycles,
        total,
        len(stalls),
        readout_beats,
        bench.readout_read_beats_max,
    )
    if stalls:
        bench.fail(f"s_drain_ready low in {len(stalls)} steady-state cycles, first at {stalls[0]}")

    # Readout kept its pace over the run, less the first read latency
    wanted = (cycles - config.read_latency[1] - 2 * readout_period) // readout_period * READOUT_BEATS
    if readout_beats < wanted:
        bench.fail(f"readout delivered {readout_beats} beats, fewer than the {wanted} its pace asks")


@cocotb.test()
async def test_readout_interleaved(dut):
    """Readout reads mixed with RMW traffic, one region accumulating, one read."""
    bench = LtaBench(dut, seed_of("readout_interleaved"), gap_probability=0.2, readout_gap=0.1, max_cycles=120000)
    await bench.start()
    bench.window_reads(40)
    frames = integration_frames(bench, groups=[1], interval=1, integrations=3, rounds=1)
    await run_integrations(bench, frames)
    bench.window_reads(20)
    for beats in (1, 2, 4):
        bench.window_reads(3, beats)
    await bench.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset under traffic, then an access in the first cycle and a clean frame."""
    bench = LtaBench(dut, seed_of("reset_mid_traffic"), gap_probability=0.1, max_cycles=100000)
    await bench.start()
    rng = bench.np_rng
    tiles = pick_tiles(rng, bench.num_eng, MODE_FULL, 1)
    for index in range(3):
        bench.add_frame(build_frame(rng, bench.num_eng, 2, 0, index == 0, MODE_FULL, tiles))
    bench.window_reads(10)
    await bench.wait_cycles(1500 + bench.rng.randrange(0, 500))

    await bench.reset_in_traffic(4)
    bench.add_frame(build_frame(rng, bench.num_eng, 2, 0, True, MODE_FULL, tiles))
    bench.window_reads(2)
    await bench.release_reset(prime=True)
    bench.add_frame(build_frame(rng, bench.num_eng, 2, 0, False, MODE_FULL, tiles))
    await bench.finish()

    # The cells driven in the first cycle after reset are taken in that cycle
    for engine in range(bench.num_eng):
        if bench.accept_cycles[(engine, 0)][0] != bench.reset_release_cycle:
            bench.fail(f"engine {engine}: first cell after reset not taken in the first cycle")


@cocotb.test()
async def test_backpressure_heavy(dut):
    """Long stalls on every channel, read latency up to 256 and slow responses."""
    config = MemoryConfig(
        read_latency=(1, 256),
        write_latency=(1, 300),
        ar_pause=(0.3, 16),
        aw_pause=(0.3, 16),
        w_pause=(0.3, 16),
        r_pause=(0.3, 8),
        b_pause=(0.3, 16),
    )
    bench = LtaBench(dut, seed_of("backpressure_heavy"), memory_config=config, gap_probability=0.1, max_cycles=200000)
    await bench.start()
    bench.window_reads(30)
    frames = integration_frames(bench, groups=[0, 1], interval=0, integrations=3, rounds=1)
    await run_integrations(bench, frames)
    await bench.finish()


# ----------------------------------------------------------------------------
# Directed tests from the counterexamples and deliberate bugs (hx_lta
# datasheet, section 8)
# ----------------------------------------------------------------------------
def _single_engine():
    top = getattr(cocotb, "top", None)
    if top is not None:
        return len(top.s_drain_valid) == 1
    return json.loads(os.environ.get("HX_PARAMETERS", "{}")).get("NUM_ENG") == 1


_SINGLE_ENGINE = _single_engine()


@cocotb.skipif(_SINGLE_ENGINE, reason="a frame race needs two engines or more")
@cocotb.test()
async def test_dt1_frame_race(dut):
    """DT1: one engine lags a whole frame; the others wait at the frame barrier."""
    bench = LtaBench(dut, seed_of("dt1_frame_race"), gap_probability=0.0, max_cycles=40000)
    await bench.start()
    rng = bench.np_rng
    num_eng = bench.num_eng
    tiles0 = pick_tiles(rng, num_eng, MODE_FULL, 1)
    tiles1 = [list(tiles) for tiles in tiles0]
    tiles1[0], tiles1[1] = tiles0[1], tiles0[0]
    bench.drains.lockstep = False
    bench.drains.hold = {0}
    frame0 = build_frame(rng, num_eng, 4, 0, True, MODE_FULL, tiles0)
    frame1 = build_frame(rng, num_eng, 4, 0, False, MODE_FULL, tiles1)
    bench.add_frame(frame0)
    bench.add_frame(frame1)

    # Engines 1 and up drain frame 0 and present frame 1
    while bench.drains.started[1] <= len(frame0.per_engine[1]):
        await RisingEdge(dut.clk)
    await bench.wait_cycles(300)
    bench.drains.hold = set()
    await bench.finish()

    engine0_last = bench.accept_cycles[(0, 0)][-1]
    for engine in range(1, num_eng):
        first_of_frame1 = bench.accept_cycles[(engine, 1)][0]
        if first_of_frame1 <= engine0_last:
            bench.fail(f"engine {engine} entered frame 1 at {first_of_frame1} before engine 0 left frame 0")
    shared = frame0.per_engine[0][0].burst_addrs()[0]
    if bench.ar_cycles[shared][0] <= bench.b_cycles[shared][0]:
        bench.fail("frame 1 read the shared burst before frame 0's write response")


@cocotb.test()
async def test_dt2_hazard_held_responses(dut):
    """DT2: every write response of frame 0 held past 1,000 cycles; frame 1 reads wait."""
    config = MemoryConfig(write_latency=(1100, 1200), b_pause=(0.0, 1))
    bench = LtaBench(dut, seed_of("dt2_hazard"), memory_config=config, gap_probability=0.05, max_cycles=60000)
    await bench.start()
    rng = bench.np_rng
    tiles = pick_tiles(rng, bench.num_eng, MODE_FULL, 1)
    frame0 = build_frame(rng, bench.num_eng, 11, 1, True, MODE_FULL, tiles, channels=1)
    bench.add_frame(frame0)
    bench.add_frame(build_frame(rng, bench.num_eng, 11, 1, False, MODE_FULL, tiles, channels=1))
    await bench.finish()
    for unit in frame0.units():
        for addr in unit.burst_addrs():
            if bench.ar_cycles[addr][0] <= bench.b_cycles[addr][0]:
                bench.fail(f"read of {addr:#x} before the response of its earlier write")


@cocotb.test()
async def test_dt3_late_response(dut):
    """DT3: the response of one engine's last burst is held; frame_done waits for it."""
    bench = LtaBench(dut, seed_of("dt3_late_response"), gap_probability=0.05, max_cycles=60000)
    await bench.start()
    rng = bench.np_rng
    tiles = pick_tiles(rng, bench.num_eng, MODE_FULL, 1)
    frame0 = build_frame(rng, bench.num_eng, 6, 0, True, MODE_FULL, tiles)
    bench.add_frame(frame0)
    bench.add_frame(build_frame(rng, bench.num_eng, 6, 0, False, MODE_FULL, tiles))
    held = frame0.per_engine[0][-1].burst_addrs()[-1]
    release = {"open": False}
    bench.memory.response_gate = lambda addr: addr != held or release["open"]
    while not bench.writes_seen[held] or min(bench.drains.finished) < len(frame0.per_engine[0]):
        await RisingEdge(dut.clk)
    await bench.wait_cycles(500)
    if bench.frames_done:
        bench.fail("frame_done while the response of its last burst is held")
    release["open"] = True
    await bench.finish()
    if bench.frame_done_cycles[0] <= bench.b_cycles[held][0]:
        bench.fail("frame_done before the held response")


@cocotb.test()
async def test_dt4_frame_window(dut):
    """DT4: frame 0 responses held until frame 2 is presented; frame 2 waits for frame_done."""
    bench = LtaBench(dut, seed_of("dt4_frame_window"), gap_probability=0.0, max_cycles=60000)
    await bench.start()
    rng = bench.np_rng
    num_eng = bench.num_eng
    tiles = pick_tiles(rng, num_eng, MODE_FULL, 2)
    tiles_a = [[pair[0]] for pair in tiles]
    tiles_b = [[pair[1]] for pair in tiles]
    frame0 = build_frame(rng, num_eng, 3, 0, True, MODE_FULL, tiles_a, channels=1)
    frame1 = build_frame(rng, num_eng, 3, 0, True, MODE_FULL, tiles_b, channels=1)
    frame2 = build_frame(rng, num_eng, 3, 0, False, MODE_FULL, tiles_a, channels=1)
    for frame in (frame0, frame1, frame2):
        bench.add_frame(frame)
    held = {addr for unit in frame0.units() for addr in unit.burst_addrs()}
    release = {"open": False}
    bench.memory.response_gate = lambda addr: addr not in held or release["open"]

    # Every engine presents frame 2 and must be held there
    while min(bench.drains.started) < 3:
        await RisingEdge(dut.clk)
    await bench.wait_cycles(300)
    if any(bench.accept_cycles[(engine, 2)] for engine in range(num_eng)):
        bench.fail("a cell of frame 2 was taken before frame 0 was done")
    release["open"] = True
    await bench.finish()
    first_of_frame2 = min(bench.accept_cycles[(engine, 2)][0] for engine in range(num_eng))
    # The window opens at the edge that ends frame 0, so a cell may pass with the pulse
    if first_of_frame2 < bench.frame_done_cycles[0]:
        bench.fail("frame 2 entered before frame_done of frame 0")


@cocotb.test()
async def test_dt5_read_buffer_full(dut):
    """DT5: read latency 400 with the W channel stalled; reads stay within the buffer."""
    config = MemoryConfig(
        read_latency=(400, 400),
        write_latency=(2, 20),
        ar_pause=(0.0, 1),
        r_pause=(0.0, 1),
    )
    bench = LtaBench(dut, seed_of("dt5_read_buffer_full"), memory_config=config, gap_probability=0.0, max_cycles=80000)
    await bench.start()
    stall = itertools.chain(itertools.repeat(True, 3000), pause_pattern(random.Random(1), 0.1, 4))
    bench.memory.set_pause(bench.memory.w, stall)
    rng = bench.np_rng
    tiles = pick_tiles(rng, bench.num_eng, MODE_FULL, 1)
    for group in range(3):
        bench.add_frame(build_frame(rng, bench.num_eng, 20 + group, 0, False, MODE_FULL, tiles))
    await bench.finish()
    dut._log.info("most RMW read beats outstanding: %d", bench.rmw_read_beats_max)


@cocotb.skipif(_SINGLE_ENGINE, reason="one engine drains 0.125 beats a cycle, too few to fill 144 beats")
@cocotb.test()
async def test_reads_in_flight(dut):
    """At least 144 RMW read beats in flight at read latency 400 with no backpressure."""
    config = unpaused_memory(read_latency=(400, 400), write_latency=(2, 20))
    bench = LtaBench(dut, seed_of("reads_in_flight"), memory_config=config, gap_probability=0.0, max_cycles=60000)
    await bench.start()
    rng = bench.np_rng
    tiles = pick_tiles(rng, bench.num_eng, MODE_FULL, 1)
    for group in range(4):
        bench.add_frame(build_frame(rng, bench.num_eng, 40 + group, 1, False, MODE_FULL, tiles))
    await bench.finish(readback=False)
    dut._log.info("most RMW read beats outstanding: %d", bench.rmw_read_beats_max)
    if bench.rmw_read_beats_max < IN_FLIGHT_MIN:
        bench.fail(f"only {bench.rmw_read_beats_max} read beats in flight, fewer than {IN_FLIGHT_MIN}")


@cocotb.test()
async def test_dt6_read_beat_gaps(dut):
    """DT6: RMW read beats arrive with gaps; each write waits for its eighth beat."""
    config = MemoryConfig(r_pause=(0.8, 5), read_latency=(4, 60))
    bench = LtaBench(dut, seed_of("dt6_read_beat_gaps"), memory_config=config, gap_probability=0.05, max_cycles=80000)
    await bench.start()
    rng = bench.np_rng
    tiles = pick_tiles(rng, bench.num_eng, MODE_FULL, 1)
    for index in range(3):
        bench.add_frame(build_frame(rng, bench.num_eng, 30, 0, index == 0, MODE_FULL, tiles))
    await bench.finish()


@cocotb.test()
async def test_dt7_readout_interleave(dut):
    """DT7: readout and RMW read beats interleaved beat by beat."""
    config = MemoryConfig(interleave="alternate", read_latency=(20, 60), r_pause=(0.0, 1))
    bench = LtaBench(dut, seed_of("dt7_readout_interleave"), memory_config=config, gap_probability=0.0, readout_gap=0.0, max_cycles=60000)
    await bench.start()
    rng = bench.np_rng
    tiles = pick_tiles(rng, bench.num_eng, MODE_FULL, 1)
    bench.add_frame(build_frame(rng, bench.num_eng, 12, 1, True, MODE_FULL, tiles))
    await bench.wait_idle()
    bench.window_reads(60)
    for index in range(2):
        bench.add_frame(build_frame(rng, bench.num_eng, 12, 1, False, MODE_FULL, tiles))
    await bench.finish()


# ----------------------------------------------------------------------------
# Drain credits (interface 8.6)
# ----------------------------------------------------------------------------
def _stall_pattern(rng, run, gap):
    """Long low-ready runs separated by short open gaps."""
    while True:
        for _ in range(rng.randint(run // 2, run)):
            yield True
        for _ in range(rng.randint(1, gap)):
            yield False


@cocotb.test()
async def test_reserve_every_position(dut):
    """A reservation at every position of a drain's tail, with the CB often full."""
    config = MemoryConfig(write_latency=(2, 200))
    bench = LtaBench(dut, seed_of("reserve_every_position"), memory_config=config, gap_probability=0.1, max_cycles=200000)
    positions = list(range(DRAIN_TAIL + 1))
    bench.drains.positions = itertools.cycle(positions)
    await bench.start()

    # Write stalls long enough to fill the CB partitions
    bench.memory.set_pause(bench.memory.aw, _stall_pattern(random.Random(bench.rng.random()), 500, 150))
    bench.memory.set_pause(bench.memory.w, _stall_pattern(random.Random(bench.rng.random()), 500, 150))
    rng = bench.np_rng
    tiles = pick_tiles(rng, bench.num_eng, MODE_FULL, 2)
    # Every engine draws its positions from the same cycle, so the count is
    # of units over all engines, with two spare units per engine
    units = 0
    index = 0
    while units < len(positions) + 2 * bench.num_eng:
        bench.add_frame(build_frame(rng, bench.num_eng, 5, 1, index == 0, MODE_FULL, tiles))
        units += 2 * CHANNELS * bench.num_eng
        index += 1
    await bench.finish()
    missing = [p for p in positions if not bench.drains.positions_hit[p]]
    dut._log.info("reservations %d, by position %s", bench.drains.reservations, dict(sorted(bench.drains.positions_hit.items())))
    if missing:
        bench.fail(f"no reservation made at positions {missing}")
    if not bench.ready_low:
        bench.fail("the CB never filled, so no reservation met a full partition")


@cocotb.test()
async def test_open_burst_last_slot(dut):
    """A burst that takes the last free CB slot keeps ready high to its last cell."""
    bench = LtaBench(dut, seed_of("open_burst_last_slot"), gap_probability=0.0, max_cycles=120000)
    bench.drains.positions = itertools.repeat(DRAIN_TAIL)
    await bench.start()

    # Stop the write channels until every partition has been full for a while
    stop = 6000
    bench.memory.set_pause(bench.memory.aw, itertools.chain(itertools.repeat(True, stop), itertools.repeat(False)))
    bench.memory.set_pause(bench.memory.w, itertools.chain(itertools.repeat(True, stop), itertools.repeat(False)))
    rng = bench.np_rng
    tiles = pick_tiles(rng, bench.num_eng, MODE_FULL, 1)
    for index in range(3):
        bench.add_frame(build_frame(rng, bench.num_eng, 3, 0, index == 0, MODE_FULL, tiles))
    await bench.finish()
    dut._log.info("refused burst starts per engine %s", bench.drains.refused_starts)
    if not all(bench.drains.refused_starts):
        bench.fail("a CB partition never filled, so no burst took the last free slot")


@cocotb.test()
async def test_reserve_no_drain(dut):
    """A reservation with no drain in progress covers nothing: the next drain may wait."""
    bench = LtaBench(dut, seed_of("reserve_no_drain"), gap_probability=0.0, max_cycles=80000)
    bench.drains.positions = itertools.repeat(0)
    await bench.start()

    # Stop the write channels so that the CB partitions fill
    bench.memory.set_pause(bench.memory.aw, itertools.chain(itertools.repeat(True, 4000), itertools.repeat(False)))
    bench.memory.set_pause(bench.memory.w, itertools.chain(itertools.repeat(True, 4000), itertools.repeat(False)))
    rng = bench.np_rng
    tiles = pick_tiles(rng, bench.num_eng, MODE_FULL, 1)
    bench.add_frame(build_frame(rng, bench.num_eng, 8, 0, True, MODE_FULL, tiles))
    bench.add_frame(build_frame(rng, bench.num_eng, 9, 0, True, MODE_FULL, tiles))
    await bench.wait_cycles(3000)
    zero_reservations = bench.drains.positions_hit[0]
    waiting = [cycle for cycle in bench.ready_low if cycle > bench.cycle - 500]
    await bench.finish()
    if not zero_reservations:
        bench.fail("no reservation was made between drains")
    if not waiting:
        bench.fail("no drain waited while the write channels were stopped")


@cocotb.test()
async def test_room_ready_random(dut):
    """Random reservation timing, drain gaps, held engines and memory backpressure."""
    config = MemoryConfig(
        read_latency=(1, 200),
        write_latency=(1, 400),
        ar_pause=(0.2, 20),
        aw_pause=(0.3, 30),
        w_pause=(0.3, 30),
        r_pause=(0.2, 8),
        b_pause=(0.3, 30),
    )
    bench = LtaBench(dut, seed_of("room_ready_random"), memory_config=config, gap_probability=0.3, max_cycles=200000)
    bench.drains.reserve_probability = 0.5
    await bench.start()
    bench.window_reads(20)
    frames = integration_frames(bench, groups=[0, 1], interval=1, integrations=2, rounds=1)
    await run_integrations(bench, frames)
    await bench.finish()
    if bench.drains.reservations < bench.num_eng:
        bench.fail("too few reservations to exercise the credit rule")


@cocotb.test()
async def test_long_write_stalls_held_responses(dut):
    """AWREADY and WREADY low for long stretches with write responses held; frames keep coming."""
    config = MemoryConfig(write_latency=(800, 1500), b_pause=(0.2, 50))
    bench = LtaBench(dut, seed_of("long_write_stalls"), memory_config=config, gap_probability=0.05, max_cycles=250000)
    await bench.start()
    stall_rng = random.Random(bench.rng.random())
    bench.memory.set_pause(bench.memory.aw, _stall_pattern(stall_rng, 2000, 200))
    bench.memory.set_pause(bench.memory.w, _stall_pattern(random.Random(bench.rng.random()), 2000, 200))
    rng = bench.np_rng
    tiles = pick_tiles(rng, bench.num_eng, MODE_FULL, 1)

    # One group, so that consecutive frames meet on the same addresses
    for index in range(3):
        bench.add_frame(build_frame(rng, bench.num_eng, 1, 0, index == 0, MODE_FULL, tiles, channels=2))
    await bench.wait_drained()
    await bench.wait_frames(len(bench.frames))

    # Recovery: open write channels, prompt responses, then one more frame
    bench.memory.set_pause(bench.memory.aw, itertools.repeat(False))
    bench.memory.set_pause(bench.memory.w, itertools.repeat(False))
    bench.memory.configure(MemoryConfig())
    bench.add_frame(build_frame(rng, bench.num_eng, 1, 0, False, MODE_FULL, tiles, channels=2))
    await bench.finish()
    if not bench.ready_low:
        bench.fail("the stalls never held a drain back")


# ----------------------------------------------------------------------------
# Memory error responses
# ----------------------------------------------------------------------------
def _readout_error_rule(seed, rate):
    """Readout beats that err, fixed by address so that the bench can expect them."""

    def rule(addr):
        return random.Random((seed << 40) ^ addr).random() < rate

    return rule


def _error_config(bench, write_rate, rmw_rate, readout_rate, write_region=None, rmw_region=None):
    """Random SLVERR and DECERR responses, optionally only in one region."""
    rng = random.Random(bench.rng.random())
    readout_rule = _readout_error_rule(bench.seed, readout_rate)

    def region_of(addr):
        return int(addr >= bench.bases[1])

    def write_error(addr):
        if write_region is not None and region_of(addr) != write_region:
            return False
        return rng.random() < write_rate

    def read_error(rid, addr):
        if rid == ID_READOUT:
            return readout_rule(addr)
        if rmw_region is not None and region_of(addr) != rmw_region:
            return False
        return rng.random() < rmw_rate

    bench.memory.config.write_error = write_error
    bench.memory.config.read_error = read_error


def _check_error_totals(bench, kinds):
    names = ("write response", "RMW read beat", "readout read beat")
    for kind in range(3):
        if bench.events_seen[kind] != bench.error_responses[kind]:
            bench.fail(f"{bench.events_seen[kind]} {names[kind]} error events for {bench.error_responses[kind]} errored responses")
        if kind in kinds and not bench.error_responses[kind]:
            bench.fail(f"no errored {names[kind]} was sent, the test proves nothing")
    if bench.owed_reports:
        bench.fail(f"{len(bench.owed_reports)} errors never reported to their region")


@cocotb.test()
async def test_memory_errors_random(dut):
    """SLVERR and DECERR on all three response kinds; data, events, reports and rd_error."""
    bench = LtaBench(dut, seed_of("memory_errors_random"), gap_probability=0.2, max_cycles=200000)
    await bench.start()
    _error_config(bench, write_rate=0.15, rmw_rate=0.02, readout_rate=0.03)
    frames = integration_frames(bench, groups=[3, 7], interval=1, integrations=3, rounds=2)
    await run_integrations(bench, frames)
    await bench.finish()
    _check_error_totals(bench, kinds=(0, 1, 2))
    if not bench.rd_errors_seen:
        bench.fail("no readout beat carried rd_error")
    for region in range(2):
        if bench.errored_bursts[region] and not bench.region_reports[region]:
            bench.fail(f"region {region} had errors and no report")
    dut._log.info(
        "memory errors: %s responses, %s region reports, %d readout beats with rd_error",
        bench.error_responses,
        bench.region_reports,
        bench.rd_errors_seen,
    )


@cocotb.test()
async def test_memory_errors_by_region(dut):
    """Every write response of region 1 and some RMW beats of region 0 err; reports name the right region."""
    bench = LtaBench(dut, seed_of("memory_errors_by_region"), gap_probability=0.1, max_cycles=200000)
    await bench.start()
    _error_config(bench, write_rate=1.0, rmw_rate=0.05, readout_rate=0.0, write_region=1, rmw_region=0)
    frames = integration_frames(bench, groups=[1, 6], interval=1, integrations=4, rounds=1)
    await run_integrations(bench, frames)
    await bench.finish()
    _check_error_totals(bench, kinds=(0, 1))
    for region in range(2):
        if not bench.region_reports[region]:
            bench.fail(f"no error report for region {region}")


@cocotb.test()
async def test_memory_errors_reset(dut):
    """Reset with errored responses outstanding leaves no event or report behind."""
    bench = LtaBench(dut, seed_of("memory_errors_reset"), gap_probability=0.1, max_cycles=100000)
    await bench.start()
    _error_config(bench, write_rate=0.5, rmw_rate=0.2, readout_rate=0.2)
    rng = bench.np_rng
    tiles = pick_tiles(rng, bench.num_eng, MODE_FULL, 1)
    for index in range(3):
        bench.add_frame(build_frame(rng, bench.num_eng, 2, 1, index == 0, MODE_FULL, tiles))
    bench.window_reads(10)
    await bench.wait_until(lambda: bench.error_responses[0] and bench.error_responses[1])
    await bench.wait_cycles(bench.rng.randrange(0, 50))

    await bench.reset_in_traffic(4)
    bench.memory.config.write_error = None
    bench.memory.config.read_error = None
    bench.add_frame(build_frame(rng, bench.num_eng, 2, 1, True, MODE_FULL, tiles))
    bench.add_frame(build_frame(rng, bench.num_eng, 2, 1, False, MODE_FULL, tiles))
    bench.window_reads(4)
    await bench.release_reset(prime=True)
    await bench.finish()
    if any(bench.events_seen) or any(bench.region_reports):
        bench.fail(f"error events {bench.events_seen} or reports {bench.region_reports} after a clean reset")


# ----------------------------------------------------------------------------
# Subarrays and skipped units
# ----------------------------------------------------------------------------
def random_rounds(rng, num_eng, mode, count, skip_probability, subs=4):
    """Rounds of a frame over the first tiles of the table, some skipped, each with a subarray."""
    tiles = TILE_COUNTS[num_eng][mode]
    rounds = []
    for round_index in range(count):
        entries = []
        for engine in range(num_eng):
            tile = (round_index * num_eng + engine) % tiles
            if rng.random() < skip_probability:
                entries.append(None)
            else:
                entries.append((tile, rng.randrange(subs)))
        rounds.append(entries)
    return rounds


def skipped_engine_rounds(num_eng, engine, count, sub=0):
    """Rounds in which one engine never has a unit."""
    return [[None if e == engine else (r * num_eng + e, sub) for e in range(num_eng)]
            for r in range(count)]


def no_unit_rounds(num_eng):
    return [[None] * num_eng]


@cocotb.test()
async def test_skip_frames(dut):
    """Frames with skipped units, last units skipped, engines and frames without a unit, four subarrays."""
    bench = LtaBench(dut, seed_of("skip_frames"), gap_probability=0.2, max_cycles=150000)
    await bench.start()
    rng = bench.np_rng
    choose = random.Random(bench.seed)
    num_eng = bench.num_eng
    group = 4
    halves_of = [0, 0, 0, 0]
    for index in range(10):
        kind = index % 5
        if kind == 0:
            rounds = random_rounds(choose, num_eng, MODE_FULL, 2, 0.3)
        elif kind == 1:
            # Every unit of the last round skipped
            rounds = random_rounds(choose, num_eng, MODE_FULL, 2, 0.2) + [[None] * num_eng]
            rounds = [r for r in rounds if any(r)] or no_unit_rounds(num_eng)
        elif kind == 2:
            rounds = no_unit_rounds(num_eng)
        elif kind == 3:
            rounds = skipped_engine_rounds(num_eng, choose.randrange(num_eng), 2, sub=3)
        else:
            rounds = random_rounds(choose, num_eng, MODE_FULL, 1, 0.5)
        firsts = 0b1111 if index == 0 else 0
        for sub in range(4):
            if choose.random() < 0.2:
                halves_of[sub] ^= 1
                firsts |= 1 << sub
        halves = sum(half << sub for sub, half in enumerate(halves_of))
        bench.add_frame(build_skip_frame(rng, num_eng, group, MODE_FULL, rounds, halves, firsts))

    # Units right behind frames without a unit, so the first cell of a later
    # unit meets the skip at the port
    full = [[(e, 2) for e in range(num_eng)]]
    halves = sum(half << sub for sub, half in enumerate(halves_of))
    for rounds in (full, None, full, None, None, full):
        rounds = rounds or no_unit_rounds(num_eng)
        bench.add_frame(build_skip_frame(rng, num_eng, group, MODE_FULL, rounds, halves, 0))
    await bench.finish()
    if not bench.drains.skips_sent:
        bench.fail("no skip was sent, the test proves nothing")
    subs = {unit.sub for frame in bench.frames for unit in frame.units()}
    if subs != {0, 1, 2, 3}:
        bench.fail(f"units of subarrays {subs} only")
    dut._log.info("skip frames: %d skips over %d frames", bench.drains.skips_sent, len(bench.frames))


@cocotb.test()
async def test_skip_behind_held_drain(dut):
    """An engine skipped for several frames while another engine's drain is held; frame_done waits for the held drain."""
    bench = LtaBench(dut, seed_of("skip_behind_held_drain"), gap_probability=0.0, max_cycles=100000)
    await bench.start()
    rng = bench.np_rng
    num_eng = bench.num_eng
    held = 0
    group = 6
    full = [[(r * num_eng + e, 1) for e in range(num_eng)] for r in range(1)]
    bench.add_frame(build_skip_frame(rng, num_eng, group, MODE_FULL, full, 0b0010, 0b0010))
    if num_eng > 1:
        # Engine 1 has no unit in the next three frames, engine 0 has one each
        quiet = skipped_engine_rounds(num_eng, 1, 1, sub=1)
    else:
        quiet = no_unit_rounds(num_eng)
    for _ in range(3):
        bench.add_frame(build_skip_frame(rng, num_eng, group, MODE_FULL, quiet, 0b0010, 0))
    bench.add_frame(build_skip_frame(rng, num_eng, group, MODE_FULL, full, 0b0010, 0))

    # Hold engine 0 before the last cell of its last drain of frame 0, so
    # that the skips of frame 1 are sent behind it
    await bench.wait_until(lambda: bench.drains.units_finished[held] == CHANNELS - 1
                           and bench.drains.cell[held] >= CELLS - 3)
    bench.drains.hold.add(held)
    hold_cycles = 3000
    await bench.wait_cycles(hold_cycles)
    if bench.frames_done:
        bench.fail(f"{bench.frames_done} frames done while the drain of frame 0 is held")
    if not bench.drains.skips_sent:
        bench.fail("no skip sent while the drain was held")
    release = bench.cycle
    bench.drains.hold.discard(held)
    await bench.finish(readback=False)
    if bench.frame_done_cycles[0] < release:
        bench.fail("frame 0 done before its held drain was released")
    if bench.frame_done_cycles != sorted(bench.frame_done_cycles):
        bench.fail("frame_done out of order")
    dut._log.info("held drain: %d skips sent, frame_done at %s, released at %d",
                  bench.drains.skips_sent, bench.frame_done_cycles, release)


@cocotb.test()
async def test_saturation_subarrays(dut):
    """Saturation and memory errors are reported with the unit's subarray."""
    bench = LtaBench(dut, seed_of("saturation_subarrays"), gap_probability=0.1, max_cycles=120000)
    await bench.start()
    rng = bench.np_rng
    num_eng = bench.num_eng
    group = 11
    top = 1 << (ACC_W - 1)
    if num_eng > 1:
        rounds = [[(0, 2), None, (2, 1), (3, 3)]]
    else:
        rounds = [[(0, 3)], [(1, 2)]]

    def contribution(engine, tile, channel):
        re_part = random_contribution(rng, CELLS)
        im_part = random_contribution(rng, CELLS)
        re_part[9] = top - 1
        im_part[9] = -top
        return re_part, im_part

    bench.add_frame(build_skip_frame(rng, num_eng, group, MODE_FULL, rounds, 0b1010, 0b1111,
                                     contribution))
    await bench.wait_idle()
    limits = {}
    for engine in range(num_eng):
        for channel in range(CHANNELS):
            limits[(engine, channel, 9)] = (LTA_MAX - 3, SAT + 3)
    _saturation_beats(bench, bench.frames[0], limits)

    _error_config(bench, write_rate=0.2, rmw_rate=0.02, readout_rate=0.0)
    for _ in range(2):
        bench.add_frame(build_skip_frame(rng, num_eng, group, MODE_FULL, rounds, 0b1010, 0,
                                         contribution))
    await bench.finish(readback=False)
    subs = {sub for _, sub, _ in bench.sat_seen}
    wanted = {sub for entries in rounds for entry in entries if entry for sub in [entry[1]]}
    if subs != wanted:
        bench.fail(f"saturation reported for subarrays {subs}, expected {wanted}")
    reported = {sub for _, sub in bench.sub_reports}
    if not reported:
        bench.fail("no memory error was reported, the test proves nothing")
    if not reported <= wanted:
        bench.fail(f"errors reported for subarrays {reported}, units only in {wanted}")
    if bench.owed_reports:
        bench.fail(f"{len(bench.owed_reports)} errors never reported with their half and subarray")
    dut._log.info("saturation by subarray %s, error reports %s", dict(bench.sat_seen), dict(bench.sub_reports))


@cocotb.test()
async def test_readout_share_rate(dut):
    """Readout reads alone, then under full RMW traffic, read latency fixed at 256: at least 0.40 beats per cycle."""
    config = unpaused_memory(read_latency=(256, 256), write_latency=(8, 32))
    bench = LtaBench(dut, seed_of("readout_share_rate"), memory_config=config, gap_probability=0.0,
                     readout_gap=0.0, max_cycles=40000)
    await bench.start()
    rng = bench.np_rng
    num_eng = bench.num_eng
    rates = []
    write_rates = []
    for with_rmw in (False, True):
        if with_rmw:
            # RMW reads on every burst, so the add path takes the RDB read port
            tiles = pick_tiles(rng, num_eng, MODE_FULL, 1)
            for index in range(3):
                bench.add_frame(build_frame(rng, num_eng, index, 0, False, MODE_FULL, tiles))
            await bench.wait_until(lambda: bench.w_total > 0)
        bench.window_reads(160)
        start_beats = bench.readout_beats_out
        await bench.wait_cycles(config.read_latency[1] + 40)
        first = bench.cycle
        first_beats = bench.readout_beats_out
        first_writes = bench.w_total
        await bench.wait_cycles(1200)
        rate = (bench.readout_beats_out - first_beats) / (bench.cycle - first)
        rates.append(rate)
        write_rates.append((bench.w_total - first_writes) / (bench.cycle - first))
        if bench.readout_beats_out == start_beats:
            bench.fail("no readout beat delivered")
        await bench.finish(readback=False)
    dut._log.info("readout share: %.3f beats per cycle alone, %.3f with RMW writes at %.3f beats per "
                  "cycle, read latency 256", rates[0], rates[1], write_rates[1])
    if write_rates[1] == 0:
        bench.fail("no RMW write in the window, the second measurement proves nothing")
    for rate in rates:
        if rate < 0.40:
            bench.fail(f"readout rate {rate:.3f} beats per cycle, below 0.40")


@cocotb.test()
async def test_unit_right_after_skip(dut):
    """An engine's last drain of frame 0 is held past the skip of frame 1, and its frame 2 unit follows at once."""
    bench = LtaBench(dut, seed_of("unit_right_after_skip"), gap_probability=0.0, max_cycles=60000)
    await bench.start()
    rng = bench.np_rng
    num_eng = bench.num_eng
    held = 0
    group = 12
    # Engines run free here, as in hx_tile, where an engine without a unit in
    # a round does not hold the others
    bench.drains.lockstep = False
    full = [[(e, 0) for e in range(num_eng)]]
    bench.add_frame(build_skip_frame(rng, num_eng, group, MODE_FULL, full, 0, 1))
    bench.add_frame(build_skip_frame(rng, num_eng, group, MODE_FULL,
                                     skipped_engine_rounds(num_eng, held, 1), 0, 0))
    bench.add_frame(build_skip_frame(rng, num_eng, group, MODE_FULL, full, 0, 0))

    await bench.wait_until(lambda: bench.drains.units_finished[held] == CHANNELS - 1
                           and bench.drains.cell[held] >= CELLS - 2)
    bench.drains.hold.add(held)
    await bench.wait_until(lambda: bench.drains.skips_sent > 0)
    await bench.wait_cycles(200)
    if bench.frames_done:
        bench.fail("frame 0 done while its last drain is held")
    bench.drains.hold.discard(held)
    await bench.finish(readback=False)
    engine_cells = bench.accept_cycles[(held, 2)]
    last_of_frame0 = max(bench.accept_cycles[(held, 0)])
    dut._log.info("unit after skip: last cell of frame 0 at %d, first cell of frame 2 at %d",
                  last_of_frame0, min(engine_cells))
