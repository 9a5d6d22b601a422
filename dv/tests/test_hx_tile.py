# =============================================================================
# test_hx_tile.py : cocotb tests of the tile engine
# =============================================================================
import os
import random
import re
from collections import deque
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, SimTimeoutError, Timer, with_timeout
from cocotb.utils import get_sim_time
from unit_ports import Waiters

ROOT = Path(__file__).resolve().parents[2]

TILE_SOURCES = [
    "rtl/hx_reset_copy.v",
    "rtl/hx_clock_gate.v",
    "rtl/hx_tile_cell.v",
    "rtl/hx_tile_drain.v",
    "rtl/hx_tile.v",
]
TILE_CHECKERS = [
    "dv/checkers/hx_tile_checker.sv",
    "dv/checkers/hx_tile_binds.sv",
]

SUITES = [
    {
        "name": "hx_tile",
        "toplevel": "hx_tile",
        "sources": TILE_SOURCES,
        "includes": ["rtl"],
        "defines": {},
        "parameters": {"DIM": 16},
        "checkers": TILE_CHECKERS,
        "timeout_s": 600,
        "units": ["hx_tile"],
    },
    {
        "name": "hx_tile_fast",
        "toplevel": "hx_tile",
        "sources": TILE_SOURCES,
        "includes": ["rtl"],
        "defines": {},
        "parameters": {"DIM": 4},
        "checkers": TILE_CHECKERS,
        "timeout_s": 300,
        "units": ["hx_tile"],
    },
]


# -----------------------------------------------------------------------------
# Shared definitions
# -----------------------------------------------------------------------------
def read_defines(path):
    """Numeric `define values of the include file."""
    values = {}
    pattern = re.compile(r"^\s*`define\s+(HX_\w+)\s+(\S+)")
    for line in Path(path).read_text().splitlines():
        match = pattern.match(line)
        if not match:
            continue
        name, text = match.groups()
        sized = re.fullmatch(r"\d*'([bdh])([0-9a-fA-F_]+)", text)
        if sized:
            base = {"b": 2, "d": 10, "h": 16}[sized.group(1)]
            values[name] = int(sized.group(2).replace("_", ""), base)
        elif re.fullmatch(r"\d+", text):
            values[name] = int(text)
    return values


DEFS = read_defines(ROOT / "rtl" / "hx_defs.vh")
OPERAND_W = DEFS["HX_OPERAND_W"]
NIBBLE_W = DEFS["HX_NIBBLE_W"]
NUM_STAGES = DEFS["HX_NUM_STAGES"]
STAGE_LANE = DEFS["HX_STAGE_LANE"]
STAGE_COMBINE = DEFS["HX_STAGE_COMBINE"]
STAGE_ACCUMULATE = DEFS["HX_STAGE_ACCUMULATE"]
SHIFT_0 = DEFS["HX_SHIFT_0"]
SHIFT_4 = DEFS["HX_SHIFT_4"]
SHIFT_8 = DEFS["HX_SHIFT_8"]
ACC_W = DEFS["HX_ACC_W"]
TAG_W = DEFS["HX_UTAG_W"]
SAMPLES_PER_UNIT = DEFS["HX_TIMES_PER_FRAME"]
DRAIN_TAIL = DEFS["HX_DRAIN_TAIL"]
COUNT_W = 32

# The head decides a pass HEAD_DELAY cycles before it reaches the lane stage,
# so a unit's last pass reaches the accumulate stage HX_DRAIN_TAIL cycles
# after the reservation, as in hx_tsched and hx_opnet.
HEAD_DELAY = DRAIN_TAIL - (NUM_STAGES - 1)
# At full drain rate the head holds for at most 2 cycles per unit
HOLD_SLACK = 2
# Edges for which the engine stays in reset after rst falls, because it
# registers rst once before use
LOCAL_RESET_EDGES = 1

CLOCK_NS = 10
NIBBLE_MIN = -(1 << (NIBBLE_W - 1))
NIBBLE_MAX = (1 << (NIBBLE_W - 1)) - 1
BYTE_MIN = -(1 << (2 * NIBBLE_W - 1))
BYTE_MAX = (1 << (2 * NIBBLE_W - 1)) - 1
OPERAND_MASK = (1 << OPERAND_W) - 1


def test_seed(name):
    return int(os.environ.get("HX_SEED", "1")) * 7919 + sum(map(ord, name))


# -----------------------------------------------------------------------------
# Stimulus and reference
# -----------------------------------------------------------------------------
class Pass:
    """One sample pass as presented on the lane inputs."""

    def __init__(self, row, col, row_valid, col_valid, shift, first, last, tag):
        self.row = row
        self.col = col
        self.row_valid = row_valid
        self.col_valid = col_valid
        self.shift = shift
        self.first = first
        self.last = last
        self.tag = tag
        self.words = None


class Unit:
    """A tile-channel unit: its passes and the NumPy reference sums."""

    def __init__(self, tag, passes, expected):
        self.tag = tag
        self.passes = passes
        self.expected = expected


def reference(row, col, row_valid, col_valid):
    """Sum over samples of x(row) * conj(x(col)) over valid pairs only."""
    weighted_row = row * row_valid
    weighted_col = col * col_valid
    sums = np.einsum("tr,tc->rc", weighted_row, np.conj(weighted_col))
    return np.rint(sums.real).astype(np.int64), np.rint(sums.imag).astype(np.int64)


def random_masks(rng, samples, dim, mode):
    if mode == "all":
        row_valid = np.ones((samples, dim), dtype=bool)
        col_valid = np.ones((samples, dim), dtype=bool)
    elif mode == "fixed":
        row_valid = np.repeat(rng.random(dim)[None, :] < 0.7, samples, axis=0)
        col_valid = np.repeat(rng.random(dim)[None, :] < 0.7, samples, axis=0)
    else:
        row_valid = rng.random((samples, dim)) < 0.7
        col_valid = rng.random((samples, dim)) < 0.7
    return row_valid, col_valid


def random_complex(rng, shape, low, high, extreme_fraction=0.1):
    real = rng.integers(low, high + 1, size=shape)
    imag = rng.integers(low, high + 1, size=shape)
    extreme = rng.random(shape) < extreme_fraction
    real[extreme] = low
    imag[rng.random(shape) < extreme_fraction] = low
    return real + 1j * imag


def unit_4bit(rng, dim, samples, tag, masks="all", row=None, col=None):
    if row is None:
        row = random_complex(rng, (samples, dim), NIBBLE_MIN, NIBBLE_MAX)
    if col is None:
        col = random_complex(rng, (samples, dim), NIBBLE_MIN, NIBBLE_MAX)
    row_valid, col_valid = random_masks(rng, samples, dim, masks)
    passes = []
    for t in range(samples):
        passes.append(
            Pass(row[t], col[t], row_valid[t], col_valid[t], SHIFT_0, t == 0, t == samples - 1, tag)
        )
    return Unit(tag, passes, reference(row, col, row_valid, col_valid))


def split_byte(value):
    """Signed high nibble and unsigned low nibble of an 8-bit value."""
    high = np.floor_divide(value, 1 << NIBBLE_W)
    low = value - high * (1 << NIBBLE_W)
    return high, low


def unit_8bit(rng, dim, samples, tag, masks="all", row=None, col=None):
    if row is None:
        row = random_complex(rng, (samples, dim), BYTE_MIN, BYTE_MAX)
    if col is None:
        col = random_complex(rng, (samples, dim), BYTE_MIN, BYTE_MAX)
    row_valid, col_valid = random_masks(rng, samples, dim, masks)
    row_high_re, row_low_re = split_byte(row.real.astype(np.int64))
    row_high_im, row_low_im = split_byte(row.imag.astype(np.int64))
    col_high_re, col_low_re = split_byte(col.real.astype(np.int64))
    col_high_im, col_low_im = split_byte(col.imag.astype(np.int64))
    row_high = row_high_re + 1j * row_high_im
    row_low = row_low_re + 1j * row_low_im
    col_high = col_high_re + 1j * col_high_im
    col_low = col_low_re + 1j * col_low_im
    order = [
        (row_high, col_high, SHIFT_8),
        (row_high, col_low, SHIFT_4),
        (row_low, col_high, SHIFT_4),
        (row_low, col_low, SHIFT_0),
    ]
    passes = []
    for t in range(samples):
        for index, (row_part, col_part, shift) in enumerate(order):
            first = t == 0 and index == 0
            last = t == samples - 1 and index == len(order) - 1
            passes.append(
                Pass(row_part[t], col_part[t], row_valid[t], col_valid[t], shift, first, last, tag)
            )
    return Unit(tag, passes, reference(row, col, row_valid, col_valid))


def pack_lanes(values):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & OPERAND_MASK) << (lane * OPERAND_W)
    return word


def pack_bits(flags):
    word = 0
    for lane, flag in enumerate(flags):
        word |= int(bool(flag)) << lane
    return word


# -----------------------------------------------------------------------------
# Scheduler model and drain monitor
# -----------------------------------------------------------------------------
GAP = "gap"


class TileBench:
    """Plays the scheduler on the stage enables and collects the drain."""

    def __init__(self, dut, name):
        self.dut = dut
        self.dim = len(dut.s_row_valid)
        self.cells = self.dim * self.dim
        self.rng = random.Random(test_seed(name))
        self.np_rng = np.random.default_rng(test_seed(name))
        self.queue = deque()
        self.in_flight = [None] * (NUM_STAGES - 1)
        self.head_line = deque([None] * HEAD_DELAY)
        self.ready_probability = 1.0
        self.room_probability = 1.0
        self.hold_probability = 0.0
        self.ready_policy = None
        self.reserved = False
        self.reserves = 0
        self.loaded = 0
        self.reset_cycles = 0
        self.release_cycles = 0
        self.reset_elapsed = 0
        self.cycle = 0
        self.tail_holds = 0
        self.flight_holds = 0
        self.room_holds = 0
        self.random_holds = 0
        self.stage_counts = [0] * NUM_STAGES
        self.handshake_cycles = []
        self.current = []
        self.drained = []
        self.errors = []
        self.waiters = Waiters()
        self.stage_en_driven = None
        self.ready_driven = None
        self.lane_handles = (dut.s_row_re, dut.s_row_im, dut.s_col_re, dut.s_col_im,
                             dut.s_row_valid, dut.s_col_valid, dut.s_first, dut.s_last,
                             dut.s_shift, dut.s_tag)
        raw_valid = dut.m_drain_valid._handle
        raw_tail = dut.drain_tail._handle
        self.drain_valid = lambda: raw_valid.get_signal_val_long() & 1
        self.drain_tail = lambda: raw_tail.get_signal_val_long() & 1

    def next_tag(self):
        return self.rng.randrange(1, 1 << TAG_W)

    def enqueue(self, unit, gap_probability=0.0):
        for item in unit.passes:
            while gap_probability and self.rng.random() < gap_probability:
                self.queue.append(GAP)
            self.queue.append(item)

    def idle(self):
        return (not self.queue and all(item is None for item in self.in_flight)
                and all(item is None for item in self.head_line))

    def drive_junk(self):
        dut = self.dut
        lane_bits = self.dim * OPERAND_W
        dut.s_row_re.value = self.rng.getrandbits(lane_bits)
        dut.s_row_im.value = self.rng.getrandbits(lane_bits)
        dut.s_col_re.value = self.rng.getrandbits(lane_bits)
        dut.s_col_im.value = self.rng.getrandbits(lane_bits)
        dut.s_row_valid.value = self.rng.getrandbits(self.dim)
        dut.s_col_valid.value = self.rng.getrandbits(self.dim)
        dut.s_first.value = self.rng.getrandbits(1)
        dut.s_last.value = self.rng.getrandbits(1)
        dut.s_shift.value = self.rng.choice([SHIFT_0, SHIFT_4, SHIFT_8])
        dut.s_tag.value = self.rng.getrandbits(TAG_W)

    def drive_pass(self, item):
        if item.words is None:
            item.words = (
                pack_lanes(item.row.real), pack_lanes(item.row.imag),
                pack_lanes(item.col.real), pack_lanes(item.col.imag),
                pack_bits(item.row_valid), pack_bits(item.col_valid),
                int(item.first), int(item.last), item.shift, item.tag,
            )
        for handle, word in zip(self.lane_handles, item.words):
            handle.value = word

    def monitor(self, ready):
        dut = self.dut
        if not (self.drain_valid() and ready):
            return
        self.handshake_cycles.append(self.cycle)
        cell = int(dut.m_drain_cell.value)
        last = int(dut.m_drain_last.value)
        if cell != len(self.current):
            self.errors.append(f"cycle {self.cycle}: cell {cell}, expected {len(self.current)}")
        if last != (cell == self.cells - 1):
            self.errors.append(f"cycle {self.cycle}: last {last} on cell {cell}")
        self.current.append(
            (
                dut.m_drain_re.value.to_signed(),
                dut.m_drain_im.value.to_signed(),
                int(dut.m_drain_tag.value),
            )
        )
        if last:
            self.reserved = False
            sums_re = np.array([entry[0] for entry in self.current]).reshape(self.dim, self.dim)
            sums_im = np.array([entry[1] for entry in self.current]).reshape(self.dim, self.dim)
            tags = {entry[2] for entry in self.current}
            self.drained.append((tags, sums_re, sums_im))
            self.current = []

    def head(self):
        """Head decision: the next pass, a gap, or a hold before a last pass."""
        dut = self.dut
        if not self.queue:
            return None
        item = self.queue[0]
        if item is GAP:
            self.queue.popleft()
            return None
        if self.rng.random() < self.hold_probability:
            self.random_holds += 1
            return None
        if item.last:
            room = self.rng.random() < self.room_probability
            # Units of the compute path are 256 passes or more, so the
            # previous unit has always reached the shadow bank here. Short
            # test units wait for that explicitly.
            earlier = list(self.head_line) + self.in_flight
            if any(other is not None and other.last for other in earlier):
                self.flight_holds += 1
                return None
            if not self.drain_tail():
                self.tail_holds += 1
                return None
            if not room:
                self.room_holds += 1
                return None
            # The reservation covers the drain in progress (a unit in the bank
            # whose last cell is not yet accepted), from the next cycle
            self.reserves += 1
            if self.loaded > len(self.drained):
                self.reserved = True
        return self.queue.popleft()

    def move_in_flight(self):
        stage_en = [0] + [int(item is not None) for item in self.in_flight]
        self.in_flight = [None] + self.in_flight[:-1]
        self.drive_junk()
        word = pack_bits(stage_en)
        if word != self.stage_en_driven:
            self.dut.stage_en.value = word
            self.stage_en_driven = word

    def schedule(self):
        stage_en = [0] * NUM_STAGES
        self.head_line.append(self.head())
        entering = self.head_line.popleft()
        stage_en[STAGE_LANE] = int(entering is not None)
        for stage in range(1, NUM_STAGES):
            stage_en[stage] = int(self.in_flight[stage - 1] is not None)
        if entering is not None:
            self.drive_pass(entering)
        if self.in_flight[-1] is not None and self.in_flight[-1].last:
            self.loaded += 1
        self.in_flight = [entering] + self.in_flight[:-1]
        if not any(stage_en):
            self.drive_junk()
        for stage, enable in enumerate(stage_en):
            self.stage_counts[stage] += enable
        word = pack_bits(stage_en)
        if word != self.stage_en_driven:
            self.dut.stage_en.value = word
            self.stage_en_driven = word

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.ready_policy is not None:
                ready = self.ready_policy(self)
            else:
                ready = self.rng.random() < self.ready_probability
            ready = bool(ready) or self.reserved
            if ready != self.ready_driven:
                dut.m_drain_ready.value = int(ready)
                self.ready_driven = ready
            if self.reset_cycles or self.release_cycles:
                if self.reset_cycles:
                    self.reset_cycles -= 1
                    self.release_cycles = 0 if self.reset_cycles else LOCAL_RESET_EDGES
                    dut.rst.value = 1
                else:
                    self.release_cycles -= 1
                    dut.rst.value = 0
                if self.reset_elapsed < LOCAL_RESET_EDGES:
                    # The engine is not yet in its own reset, and the passes in
                    # flight move on as the scheduler's registered enables
                    # would move them
                    self.move_in_flight()
                else:
                    # The scheduler's registered enables may still be high in reset
                    self.in_flight = [None] * (NUM_STAGES - 1)
                    self.stage_en_driven = self.rng.getrandbits(NUM_STAGES)
                    dut.stage_en.value = self.stage_en_driven
                    self.drive_junk()
                await Timer(1, "ns")
                # The drain valid flop is cleared at the first edge of the
                # engine's own reset, one edge after rst
                if self.reset_elapsed > LOCAL_RESET_EDGES and self.drain_valid():
                    self.errors.append(f"cycle {self.cycle}: drain valid in reset")
                self.reset_elapsed += 1
            else:
                self.reset_elapsed = 0
                dut.rst.value = 0
                await Timer(1, "ns")
                self.monitor(ready)
                self.schedule()
            if self.waiters:
                self.waiters.wake()

    async def start(self, reset_cycles=4):
        # The assertions and toggle counters are part of every test
        try:
            self.dut.u_checker.toggle_counts
        except AttributeError as error:
            raise AssertionError("hx_tile_checker is not bound into hx_tile") from error
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.dut.rst.value = 1
        self.dut.stage_en.value = 0
        self.dut.m_drain_ready.value = 0
        self.drive_junk()
        self.reset_cycles = reset_cycles
        cocotb.start_soon(self.run())
        await self.wait_for(self.out_of_reset, 100)

    def out_of_reset(self):
        return not self.reset_cycles and not self.release_cycles

    def reset(self, cycles):
        """Reset the scheduler model and the engine, which follows one edge later; pending work is dropped."""
        self.reset_cycles = cycles
        self.queue.clear()
        self.head_line = deque([None] * HEAD_DELAY)
        self.reserved = False
        self.loaded = len(self.drained)
        self.current = []

    async def wait_for(self, condition, limit):
        """Return at the first rising edge at which condition holds."""
        if condition():
            return
        # The state behind every condition changes only in the falling-edge
        # loop, which checks the waiters, so the rising edge after the wakeup
        # is the first one at which the condition holds
        event = self.waiters.add(condition)
        try:
            await with_timeout(event.wait(), limit * CLOCK_NS, "ns")
        except SimTimeoutError as error:
            raise AssertionError(f"condition not reached within {limit} cycles") from error
        await RisingEdge(self.dut.clk)

    async def wait_drained(self, count, limit):
        await self.wait_for(lambda: len(self.drained) >= count and self.idle(), limit)

    def check_units(self, units, drained=None):
        drained = self.drained if drained is None else drained
        assert not self.errors, "\n".join(self.errors[:10])
        assert len(drained) == len(units), f"{len(drained)} units drained, {len(units)} expected"
        for number, (unit, (tags, sums_re, sums_im)) in enumerate(zip(units, drained)):
            assert tags == {unit.tag}, f"unit {number}: tags {tags}, expected {unit.tag}"
            expected_re, expected_im = unit.expected
            wrong = np.argwhere((sums_re != expected_re) | (sums_im != expected_im))
            if len(wrong):
                r, c = wrong[0]
                raise AssertionError(
                    f"unit {number}: {len(wrong)} cells wrong, first ({r}, {c}): "
                    f"got {sums_re[r, c]}{sums_im[r, c]:+d}j, "
                    f"expected {expected_re[r, c]}{expected_im[r, c]:+d}j"
                )

    def check_stage_counts(self, passes):
        assert self.stage_counts == [passes] * NUM_STAGES, (
            f"stage enable counts {self.stage_counts}, expected {passes} each"
        )

    def toggle_counts(self, name):
        word = getattr(self.dut.u_checker, name).value.to_unsigned()
        mask = (1 << COUNT_W) - 1
        counts = [(word >> (cell * COUNT_W)) & mask for cell in range(self.cells)]
        return np.array(counts, dtype=np.int64).reshape(self.dim, self.dim)


async def watchdog(body, cycles):
    """Cycle watchdog: the test fails if the body has not finished in time."""
    await with_timeout(body, cycles * CLOCK_NS, "ns")


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_random_operands(dut):
    """Random 4-bit operands with -8 in both parts, all lanes valid."""
    bench = TileBench(dut, "random_operands")

    async def body():
        await bench.start()
        bench.ready_probability = 0.8
        units = []
        for _ in range(8):
            samples = bench.rng.randint(1, 12)
            units.append(unit_4bit(bench.np_rng, bench.dim, samples, bench.next_tag()))
        extreme = np.full((6, bench.dim), NIBBLE_MIN + 1j * NIBBLE_MIN)
        units.append(unit_4bit(bench.np_rng, bench.dim, 6, bench.next_tag(), row=extreme, col=extreme))
        for unit in units:
            bench.enqueue(unit)
        await bench.wait_drained(len(units), 20 * bench.cells * len(units) + 1000)
        bench.check_units(units)
        bench.check_stage_counts(sum(len(unit.passes) for unit in units))

    await watchdog(body(), 40 * bench.cells * 9 + 5000)


@cocotb.test()
async def test_flagged_lanes(dut):
    """Random row and column valid masks, per sample and per unit."""
    bench = TileBench(dut, "flagged_lanes")

    async def body():
        await bench.start()
        bench.ready_probability = 0.7
        units = []
        for number in range(10):
            masks = "fixed" if number % 2 else "random"
            samples = bench.rng.randint(1, 10)
            units.append(unit_4bit(bench.np_rng, bench.dim, samples, bench.next_tag(), masks))
        for unit in units:
            bench.enqueue(unit)
        await bench.wait_drained(len(units), 20 * bench.cells * len(units) + 1000)
        bench.check_units(units)

    await watchdog(body(), 40 * bench.cells * 10 + 5000)


@cocotb.test()
async def test_back_to_back_backpressure(dut):
    """Units back to back with random drain backpressure and room hold the head."""
    bench = TileBench(dut, "back_to_back_backpressure")

    async def body():
        await bench.start()
        bench.ready_probability = 0.5
        bench.room_probability = 0.7
        bench.hold_probability = 0.05
        units = []
        for _ in range(10):
            samples = bench.rng.randint(1, max(2, bench.cells // 2))
            units.append(unit_4bit(bench.np_rng, bench.dim, samples, bench.next_tag(), "random"))
        for unit in units:
            bench.enqueue(unit)
        await bench.wait_drained(len(units), 40 * bench.cells * len(units) + 2000)
        bench.check_units(units)
        # A tile of DIM*DIM <= HX_DRAIN_TAIL cells always has its tail flag high
        if bench.cells > DRAIN_TAIL:
            assert bench.tail_holds > 0, "the head never waited for a drain tail"
        assert bench.room_holds > 0, "the head never waited for room"
        assert bench.random_holds > 0, "no bubble at the head occurred"

    await watchdog(body(), 80 * bench.cells * 10 + 5000)


@cocotb.test()
async def test_full_rate_no_bubble(dut):
    """With ready held high, full-length units hold the head at most HOLD_SLACK cycles each."""
    bench = TileBench(dut, "full_rate_no_bubble")

    async def body():
        await bench.start()
        bench.ready_probability = 1.0
        samples = bench.cells
        units = [unit_4bit(bench.np_rng, bench.dim, samples, bench.next_tag()) for _ in range(3)]
        for unit in units:
            bench.enqueue(unit)
        await bench.wait_drained(len(units), 3 * samples * len(units) + 1000)
        bench.check_units(units)
        assert bench.tail_holds <= HOLD_SLACK * len(units), f"{bench.tail_holds} holds at full rate"
        cycles = bench.handshake_cycles
        span = cycles[-1] - cycles[0] + 1
        assert span <= len(units) * bench.cells + bench.tail_holds + bench.flight_holds, (
            f"{len(units) * bench.cells} cells drained over {span} cycles"
        )

    await watchdog(body(), 6 * bench.cells * 3 + 5000)


@cocotb.test()
async def test_stall(dut):
    """Gaps in the sample stream inside and between units."""
    bench = TileBench(dut, "stall")

    async def body():
        await bench.start()
        bench.ready_probability = 0.9
        bench.hold_probability = 0.1
        units = []
        for _ in range(6):
            samples = bench.rng.randint(2, 12)
            units.append(unit_4bit(bench.np_rng, bench.dim, samples, bench.next_tag(), "random"))
        for unit in units:
            bench.enqueue(unit, gap_probability=0.4)
            bench.queue.extend([GAP] * bench.rng.randint(0, 8))
        await bench.wait_drained(len(units), 40 * bench.cells * len(units) + 2000)
        bench.check_units(units)
        bench.check_stage_counts(sum(len(unit.passes) for unit in units))

    await watchdog(body(), 80 * bench.cells * 6 + 5000)


@cocotb.test()
async def test_last_unit_drains(dut):
    """A unit followed by no further samples reaches the drain completely."""
    bench = TileBench(dut, "last_unit_drains")

    async def body():
        await bench.start()
        bench.ready_probability = 0.6
        unit = unit_4bit(bench.np_rng, bench.dim, 5, bench.next_tag(), "random")
        bench.enqueue(unit)
        await bench.wait_drained(1, 20 * bench.cells + 200)
        bench.check_units([unit])
        bench.check_stage_counts(len(unit.passes))
        for _ in range(20):
            await RisingEdge(dut.clk)
        assert not int(dut.m_drain_valid.value), "drain still valid after the unit"
        assert int(dut.drain_tail.value), "drain tail flag low after the unit"

    await watchdog(body(), 40 * bench.cells + 2000)


@cocotb.test()
async def test_8bit_passes(dut):
    """8-bit samples as four nibble passes against the exact 8-bit products."""
    bench = TileBench(dut, "8bit_passes")

    async def body():
        await bench.start()
        bench.ready_probability = 0.8
        bench.hold_probability = 0.02
        units = []
        for number in range(3):
            samples = bench.rng.randint(1, 6)
            masks = "all" if number == 0 else "random"
            units.append(unit_8bit(bench.np_rng, bench.dim, samples, bench.next_tag(), masks))
        worst = np.full((SAMPLES_PER_UNIT, bench.dim), BYTE_MIN + 1j * BYTE_MIN)
        units.append(unit_8bit(bench.np_rng, bench.dim, SAMPLES_PER_UNIT, bench.next_tag(), row=worst, col=worst))
        for unit in units:
            bench.enqueue(unit, gap_probability=0.1)
        passes = sum(len(unit.passes) for unit in units)
        await bench.wait_drained(len(units), 3 * passes + 40 * bench.cells * len(units) + 2000)
        bench.check_units(units)
        assert units[-1].expected[0][0, 0] == SAMPLES_PER_UNIT * 2 * BYTE_MIN * BYTE_MIN

    await watchdog(body(), 6 * 4 * SAMPLES_PER_UNIT + 80 * bench.cells * 4 + 10000)


@cocotb.test()
async def test_diagonal_unit(dut):
    """Row and column operands from one vector give a Hermitian tile."""
    bench = TileBench(dut, "diagonal_unit")

    async def body():
        await bench.start()
        bench.ready_probability = 0.8
        samples = 9
        signals = random_complex(bench.np_rng, (samples, bench.dim), NIBBLE_MIN, NIBBLE_MAX)
        unit = unit_4bit(bench.np_rng, bench.dim, samples, bench.next_tag(), row=signals, col=signals)
        bench.enqueue(unit)
        await bench.wait_drained(1, 20 * bench.cells + 500)
        bench.check_units([unit])
        _, sums_re, sums_im = bench.drained[0]
        assert np.array_equal(sums_re, sums_re.T), "real part not symmetric"
        assert np.array_equal(sums_im, -sums_im.T), "imaginary part not antisymmetric"
        assert not np.any(np.diag(sums_im)), "autocorrelation with imaginary part"

    await watchdog(body(), 40 * bench.cells + 2000)


@cocotb.test()
async def test_operand_toggles_flagged(dut):
    """Multiplier operands of cells with a flagged lane never toggle."""
    bench = TileBench(dut, "operand_toggles_flagged")

    async def body():
        await bench.start()
        bench.ready_probability = 0.7
        bench.hold_probability = 0.1
        row_flags = np.array([bench.rng.random() < 0.3 for _ in range(bench.dim)])
        col_flags = np.array([bench.rng.random() < 0.3 for _ in range(bench.dim)])
        row_flags[0] = True
        col_flags[-1] = True
        row_flags[1] = False
        col_flags[0] = False
        units = []
        for _ in range(3):
            samples = bench.rng.randint(4, 10)
            unit = unit_4bit(bench.np_rng, bench.dim, samples, bench.next_tag())
            for item in unit.passes:
                item.row_valid = ~row_flags
                item.col_valid = ~col_flags
            rows = np.array([item.row for item in unit.passes])
            cols = np.array([item.col for item in unit.passes])
            valid_rows = np.repeat(~row_flags[None, :], samples, axis=0)
            valid_cols = np.repeat(~col_flags[None, :], samples, axis=0)
            unit.expected = reference(rows, cols, valid_rows, valid_cols)
            units.append(unit)
        before = bench.toggle_counts("toggle_counts")
        for unit in units:
            bench.enqueue(unit, gap_probability=0.3)
        await bench.wait_drained(len(units), 40 * bench.cells * len(units) + 2000)
        bench.check_units(units)
        toggles = bench.toggle_counts("toggle_counts") - before
        idle_toggles = bench.toggle_counts("idle_toggle_counts")
        flagged = row_flags[:, None] | col_flags[None, :]
        assert not np.any(toggles[flagged]), (
            f"operands toggled on flagged cells {np.argwhere(flagged & (toggles != 0))[:4].tolist()}"
        )
        assert np.all(toggles[~flagged] > 0), "a valid cell never loaded its operands"
        assert not np.any(idle_toggles), "operands toggled in an idle or flagged cycle"

    await watchdog(body(), 80 * bench.cells * 3 + 5000)


@cocotb.test()
async def test_reset_mid_unit(dut):
    """Reset during a unit and a drain, then a clean unit in the next cycle."""
    bench = TileBench(dut, "reset_mid_unit")

    async def body():
        await bench.start()
        bench.ready_probability = 0.5
        early = unit_4bit(bench.np_rng, bench.dim, 3, bench.next_tag())
        interrupted = unit_4bit(bench.np_rng, bench.dim, 40, bench.next_tag(), "random")
        clean = unit_4bit(bench.np_rng, bench.dim, 7, bench.next_tag(), "random")
        bench.enqueue(early)
        bench.enqueue(interrupted)
        await bench.wait_for(lambda: len(bench.current) > 0 or len(bench.drained) > 0, 40 * bench.cells)
        await bench.wait_for(lambda: len(bench.queue) < 30, 200)
        before_reset = list(bench.drained)
        bench.reset(3)
        await bench.wait_for(bench.out_of_reset, 20)
        bench.enqueue(clean)
        await bench.wait_drained(len(before_reset) + 1, 20 * bench.cells + 500)
        bench.check_units([early] * len(before_reset) + [clean])

    await watchdog(body(), 80 * bench.cells + 5000)


@cocotb.test()
async def test_drain_held_every_position(dut):
    """Drain d has ready low for 30 cycles from its cell d, for d = 0 to DIM*DIM-1."""
    bench = TileBench(dut, "drain_held_every_position")
    drop_cycles = 30
    state = {"low": 0, "dropped": set()}

    def policy(bench_now):
        if state["low"]:
            state["low"] -= 1
            return False
        drain = len(bench_now.drained)
        if (drain < bench_now.cells and drain not in state["dropped"]
                and len(bench_now.current) == drain and int(bench_now.dut.m_drain_valid.value)):
            state["dropped"].add(drain)
            state["low"] = drop_cycles - 1
            return False
        return True

    async def body():
        await bench.start()
        bench.ready_policy = policy
        samples = bench.cells
        units = [unit_4bit(bench.np_rng, bench.dim, samples, bench.next_tag())]
        bench.enqueue(units[0])
        for drain in range(bench.cells):
            # The next unit computes while drain d is held
            await bench.wait_for(lambda: len(bench.drained) > drain or bench.current,
                                 4 * samples + 200)
            units.append(unit_4bit(bench.np_rng, bench.dim, samples, bench.next_tag(), "random"))
            bench.enqueue(units[-1])
            await bench.wait_for(lambda: len(bench.drained) > drain, 4 * samples + 200)
        await bench.wait_drained(len(units), 4 * samples + 200)
        bench.check_units(units)
        assert state["dropped"] == set(range(bench.cells)), "a drop position was missed"
        if bench.cells > DRAIN_TAIL:
            assert bench.tail_holds > 0, "the head never waited for a drain tail"

    await watchdog(body(), bench.cells * (4 * bench.cells + 500) + 5000)


@cocotb.test()
async def test_power_monitor(dut):
    """The bound power monitor counts enabled cycles and no quiet operand toggles."""
    bench = TileBench(dut, "power_monitor")

    async def body():
        await bench.start()
        monitor = dut.power_monitor
        await FallingEdge(dut.clk)
        await Timer(1, "ns")
        start_cycles = monitor.cycles.value.to_unsigned()
        start_time = get_sim_time("ns")
        bench.ready_probability = 0.7
        bench.hold_probability = 0.1
        units = []
        for number in range(4):
            samples = bench.rng.randint(4, 12)
            masks = "fixed" if number % 2 else "random"
            units.append(unit_4bit(bench.np_rng, bench.dim, samples, bench.next_tag(), masks))
        for unit in units:
            bench.enqueue(unit, gap_probability=0.3)
        await bench.wait_drained(len(units), 40 * bench.cells * len(units) + 2000)
        for _ in range(10):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        await Timer(1, "ns")
        bench.check_units(units)
        passes = sum(len(unit.passes) for unit in units)
        counts = [monitor.lane_on, monitor.operand_on, monitor.multiply_on,
                  monitor.combine_on, monitor.accumulate_on]
        counts = [value.value.to_unsigned() for value in counts]
        assert counts == [passes] * NUM_STAGES, f"stage enable counts {counts}, {passes} passes"
        elapsed = monitor.cycles.value.to_unsigned() - start_cycles
        clocks = round((get_sim_time("ns") - start_time) / CLOCK_NS)
        assert elapsed == clocks, f"monitor counted {elapsed} cycles, testbench {clocks}"
        assert monitor.quiet_toggles.value.to_unsigned() == 0, "operands toggled without a product"
        # Every enabled cycle is also a cycle of the counter
        assert counts[0] < elapsed

    await watchdog(body(), 80 * bench.cells * 4 + 5000)
