# ============================================================================
# test_hx_beam_weights.py : cocotb tests of the beam weight banks and table
# ============================================================================

import json
import os
import random

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge
from unit_ports import NamedPorts

WEIGHT_SOURCES = [
    "rtl/hx_ram_macro.v",
    "rtl/hx_ram_sp.v",
    "rtl/hx_ram_1r1w.v",
    "rtl/hx_beam_phasor.v",
    "rtl/hx_beam_weights.v",
]
MACRO_MODELS = [
    "syn/macros/fakeram7_256x256.v",
    "syn/macros/fakeram7_64x256.v",
    "syn/macros/fakeram7_2048x39.v",
    "syn/macros/fakeram7_256x32.v",
    "syn/macros/fakeram7_256x34.v",
    "syn/macros/fakeram7_128x64.v",
    "syn/macros/fakeregfile_128x64.v",
    "syn/macros/fakeregfile_64x64.v",
    "syn/macros/fakeregfile_32x46.v",
]


def _suite(name, parameters, sources=(), defines=None, timeout_s=300):
    return {
        "name": name,
        "toplevel": "hx_beam_weights",
        "sources": WEIGHT_SOURCES + list(sources),
        "includes": ["rtl"],
        "defines": defines or {},
        "parameters": parameters,
        "checkers": True,
        "timeout_s": timeout_s,
        "units": ["hx_beam_weights", "hx_beam_phasor"],
    }


SUITES = [
    _suite("hx_beam_weights_large", {"NUM_ANT": 64, "BEAMS": 4}, sources=MACRO_MODELS,
           defines={"HX_USE_MACROS": 1}, timeout_s=600),
    _suite("hx_beam_weights_small", {"NUM_ANT": 32, "BEAMS": 4}),
    _suite("hx_beam_weights_three_beams", {"NUM_ANT": 32, "BEAMS": 3}),
]

# ----------------------------------------------------------------------------
# Figures from the interface specification (sections 6.4, 8.13) and the
# hx_beam datasheet (section 2.1)
# ----------------------------------------------------------------------------
CLOCK_NS = 2
PHASOR_ENTRIES = 1024
PHASOR_AMPLITUDE = 127
THETA_MODULUS = 1 << 16
PHASOR_SHIFT = 6
WEIGHT_W = 9
ENTRY_W = 36
FILL_LATENCY = 16
TABLE_LATENCY = 2
WORD_GAINS = 0
WORD_SLOPE = 1
WINDOW_LIMIT = 1000
# From the offer to win_done when the bank is free (hx_beam datasheet 12.1)
WINDOW_IDLE_CYCLES = 2


def parameters():
    return json.loads(os.environ.get("HX_PARAMETERS", "{}"))


# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------
ANGLES = 2.0 * np.pi * np.arange(PHASOR_ENTRIES) / PHASOR_ENTRIES
PHASOR_REAL = np.rint(PHASOR_AMPLITUDE * np.cos(ANGLES)).astype(np.int64)
PHASOR_IMAG = np.rint(-PHASOR_AMPLITUDE * np.sin(ANGLES)).astype(np.int64)


def round_128(value):
    """rnd(P / 128), ties away from zero."""
    return np.sign(value) * ((np.abs(value) + 64) // 128)


def signed8(value):
    value &= 0xFF
    return value - 256 if value & 0x80 else value


def expected_table(gains, slopes, channel, beams):
    """Weights [beam, antenna, pol] as (real, imaginary), from interface 6.4."""
    num_ant = gains.shape[1]
    table = np.zeros((4, num_ant, 2, 2), dtype=np.int64)
    for beam in range(beams):
        index = ((channel * slopes[beam].astype(np.int64)) % THETA_MODULUS) >> PHASOR_SHIFT
        real = PHASOR_REAL[index]
        imag = PHASOR_IMAG[index]
        for pol in range(2):
            gain_real = gains[beam, :, pol, 0]
            gain_imag = gains[beam, :, pol, 1]
            table[beam, :, pol, 0] = round_128(gain_real * real - gain_imag * imag)
            table[beam, :, pol, 1] = round_128(gain_real * imag + gain_imag * real)
    return table


def unpack_entry(word):
    """One antenna's 144-bit read as weights [beam, pol] of (real, imaginary)."""
    weights = np.zeros((4, 2, 2), dtype=np.int64)
    for beam in range(4):
        for pol in range(2):
            for part in range(2):
                shift = ENTRY_W * beam + 18 * pol + WEIGHT_W * part
                value = (word >> shift) & ((1 << WEIGHT_W) - 1)
                weights[beam, pol, part] = value - (1 << WEIGHT_W) if value >> (WEIGHT_W - 1) else value
    return weights


def gains_word(parts):
    """Window word of one entry's gains: X re, X im, Y re, Y im from bit 0."""
    word = 0
    for index, value in enumerate(parts):
        word |= (int(value) & 0xFF) << (8 * index)
    return word


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class WeightBench:
    """Drives hx_beam_weights at the falling edge."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.ports = NamedPorts(dut)
        params = parameters()
        self.num_ant = params["NUM_ANT"]
        self.beams = params["BEAMS"]
        self.entries = self.beams * self.num_ant
        self.rng = random.Random(seed)
        # Model of both banks: gains [bank, beam, antenna, pol, part], slopes [bank, beam, antenna]
        self.gains = np.zeros((2, 4, self.num_ant, 2, 2), dtype=np.int64)
        self.slopes = np.zeros((2, 4, self.num_ant), dtype=np.int64)
        for name in ("rst", "win_valid", "win_write", "win_bank", "win_beam", "win_ant",
                     "win_word", "win_wdata", "fill_start", "fill_bank", "fill_channel",
                     "fill_buffer", "table_rd_valid", "table_rd_buffer", "table_rd_ant"):
            self.ports.drive(name, 0)

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        await self.reset()

    async def reset(self, cycles=3):
        self.ports.drive("rst", 1)
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.ports.drive("rst", 0)

    async def window(self, write, bank, beam, ant, word, wdata=0):
        """One window access; returns (rdata, cycles from offer to win_done)."""
        ports = self.ports
        ports.drive("win_valid", 1)
        ports.drive("win_write", int(write))
        ports.drive("win_bank", bank)
        ports.drive("win_beam", beam)
        ports.drive("win_ant", ant)
        ports.drive("win_word", word)
        ports.drive("win_wdata", wdata)
        for cycle in range(1, WINDOW_LIMIT + 1):
            await FallingEdge(self.dut.clk)
            if ports.read("win_done"):
                rdata = ports.read("win_rdata")
                # The next access may start in the cycle after win_done
                ports.drive("win_valid", 0)
                await FallingEdge(self.dut.clk)
                if write and beam < self.beams:
                    if word == WORD_GAINS:
                        for pol in range(2):
                            for part in range(2):
                                self.gains[bank, beam, ant, pol, part] = signed8(wdata >> (16 * pol + 8 * part))
                    else:
                        self.slopes[bank, beam, ant] = wdata & 0xFFFF
                return rdata, cycle
        raise AssertionError(f"no win_done within {WINDOW_LIMIT} cycles")

    def expected_read(self, bank, beam, ant, word):
        if beam >= self.beams:
            return 0
        if word == WORD_SLOPE:
            return int(self.slopes[bank, beam, ant])
        parts = [self.gains[bank, beam, ant, pol, part] for pol in range(2) for part in range(2)]
        return gains_word(parts)

    def random_gain_part(self):
        return self.rng.choice((-128, 127, -127, 0, self.rng.randint(-128, 127),
                                self.rng.randint(-128, 127)))

    def random_slope(self):
        return self.rng.choice((0xFFFF, 0, 1, 0x8000, self.rng.getrandbits(16),
                                self.rng.getrandbits(16)))

    async def load_bank(self, bank):
        """Random gains and slopes, with the extremes, in every entry of one bank."""
        for beam in range(4):
            for ant in range(self.num_ant):
                parts = [self.random_gain_part() for _ in range(4)]
                # Upper bits of a slope write are not stored
                slope = self.random_slope() | (self.rng.getrandbits(16) << 16)
                await self.window(True, bank, beam, ant, WORD_GAINS, gains_word(parts))
                await self.window(True, bank, beam, ant, WORD_SLOPE, slope)

    async def fill(self, bank, channel, buffer):
        """One fill; returns the cycles from fill_start to fill_done."""
        ports = self.ports
        assert ports.read("fill_busy") == 0, "fill started while a fill is busy"
        ports.drive("fill_start", 1)
        ports.drive("fill_bank", bank)
        ports.drive("fill_channel", channel)
        ports.drive("fill_buffer", buffer)
        await FallingEdge(self.dut.clk)
        ports.drive("fill_start", 0)
        limit = self.entries + FILL_LATENCY + 1
        for cycle in range(1, limit + 8):
            busy = ports.read("fill_busy")
            done = ports.read("fill_done")
            if done:
                assert busy == 0, "fill_busy high with fill_done"
                return cycle
            assert busy == 1, f"fill_busy low in cycle {cycle} of a fill"
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"no fill_done within {limit + 8} cycles of fill_start")

    async def read_table(self, buffer):
        """Weights [beam, antenna, pol, part] of one buffer, read one antenna per cycle."""
        ports = self.ports
        words = []
        for step in range(self.num_ant + TABLE_LATENCY):
            if step < self.num_ant:
                ports.drive("table_rd_valid", 1)
                ports.drive("table_rd_buffer", buffer)
                ports.drive("table_rd_ant", step)
            else:
                ports.drive("table_rd_valid", 0)
            await FallingEdge(self.dut.clk)
            if step + 1 >= TABLE_LATENCY:
                words.append(ports.read("table_rd_data"))
        table = np.zeros((4, self.num_ant, 2, 2), dtype=np.int64)
        for ant, word in enumerate(words[:self.num_ant]):
            table[:, ant] = unpack_entry(word)
        return table

    def check_table(self, table, bank, channel, label):
        expected = expected_table(self.gains[bank], self.slopes[bank], channel, self.beams)
        if not np.array_equal(table, expected):
            beam, ant, pol, part = np.argwhere(table != expected)[0]
            raise AssertionError(
                f"{label}: bank {bank} channel {channel} beam {beam} antenna {ant} pol {pol} "
                f"part {part}: {table[beam, ant, pol, part]}, expected {expected[beam, ant, pol, part]} "
                f"(gains {self.gains[bank, beam, ant, pol]}, slope {self.slopes[bank, beam, ant]:#x})")


def seed_of(name):
    return f"{os.environ.get('HX_SEED', '1')}-{name}"


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_fill_random(dut):
    """Random gains and slopes with the extremes, fills of channels 0, 1023 and random ones."""
    bench = WeightBench(dut, seed_of("fill"))
    await bench.start()
    await bench.load_bank(0)
    await bench.load_bank(1)

    # Extremes in fixed entries: -128 parts with slope 0xFFFF at channel 1023
    for bank in range(2):
        await bench.window(True, bank, 0, 0, WORD_GAINS, gains_word([-128, -128, -128, -128]))
        await bench.window(True, bank, 0, 0, WORD_SLOPE, 0xFFFF)
        await bench.window(True, bank, bench.beams - 1, bench.num_ant - 1, WORD_GAINS,
                           gains_word([-128, 127, 127, -128]))
        await bench.window(True, bank, bench.beams - 1, bench.num_ant - 1, WORD_SLOPE, 0xFFFF)

    cases = [(0, 1023, 0), (1, 0, 1), (1, 1023, 0), (0, bench.rng.randrange(1024), 1),
             (1, bench.rng.randrange(1024), 1)]
    for bank, channel, buffer in cases:
        cycles = await bench.fill(bank, channel, buffer)
        dut._log.info("fill of %d entries: fill_done %d cycles after fill_start", bench.entries, cycles)
        assert cycles <= bench.entries + FILL_LATENCY, \
            f"fill_done {cycles} cycles after fill_start for {bench.entries} entries"
        table = await bench.read_table(buffer)
        bench.check_table(table, bank, channel, "fill")

    # One buffer is read while the other is filled
    await bench.fill(0, 5, 0)
    task = cocotb.start_soon(bench.fill(1, 777, 1))
    bench.check_table(await bench.read_table(0), 0, 5, "buffer 0 read during a fill of buffer 1")
    bench.check_table(await bench.read_table(0), 0, 5, "buffer 0 read again")
    await task
    bench.check_table(await bench.read_table(1), 1, 777, "buffer 1")


@cocotb.test()
async def test_phasor_sweep(dut):
    """Every phasor entry, read through gains of -128 and -128j at channel 1."""
    bench = WeightBench(dut, seed_of("sweep"))
    await bench.start()
    entries = [(beam, ant) for beam in range(bench.beams) for ant in range(bench.num_ant)]
    for beam, ant in entries:
        await bench.window(True, 0, beam, ant, WORD_GAINS, gains_word([-128, 0, 0, -128]))
    seen = set()
    for base in range(0, PHASOR_ENTRIES, len(entries)):
        for offset, (beam, ant) in enumerate(entries):
            index = (base + offset) % PHASOR_ENTRIES
            seen.add(index)
            await bench.window(True, 0, beam, ant, WORD_SLOPE, index << PHASOR_SHIFT)
        await bench.fill(0, 1, 0)
        bench.check_table(await bench.read_table(0), 0, 1, f"phasor entries from {base}")
    assert len(seen) == PHASOR_ENTRIES


@cocotb.test()
async def test_window_readback(dut):
    """Window writes read back from both banks, slopes with bits 31:16 zero."""
    bench = WeightBench(dut, seed_of("window"))
    await bench.start()
    await bench.load_bank(0)
    await bench.load_bank(1)
    order = [(bank, beam, ant, word) for bank in range(2) for beam in range(4)
             for ant in range(bench.num_ant) for word in (WORD_GAINS, WORD_SLOPE)]
    bench.rng.shuffle(order)
    for bank, beam, ant, word in order[:200]:
        rdata, cycles = await bench.window(False, bank, beam, ant, word)
        expected = bench.expected_read(bank, beam, ant, word)
        assert rdata == expected, \
            f"bank {bank} beam {beam} antenna {ant} word {word}: {rdata:#010x}, expected {expected:#010x}"
        assert cycles == WINDOW_IDLE_CYCLES, f"idle window read took {cycles} cycles"
    rdata, _ = await bench.window(True, 0, 1, 2, WORD_GAINS, 0x1234_5678)
    assert rdata == 0, f"win_rdata {rdata:#x} with a write"


@cocotb.test()
async def test_fill_window_contention(dut):
    """A window access to the filled bank waits for the fill; one to the other bank does not."""
    bench = WeightBench(dut, seed_of("contention"))
    await bench.start()
    await bench.load_bank(0)
    await bench.load_bank(1)
    results = {}

    async def window_during_fill(bank, delay):
        for _ in range(delay):
            await FallingEdge(dut.clk)
        beam = bench.rng.randrange(bench.beams)
        ant = bench.rng.randrange(bench.num_ant)
        rdata, cycles = await bench.window(False, bank, beam, ant, WORD_SLOPE)
        results[bank] = (rdata, cycles, bench.expected_read(bank, beam, ant, WORD_SLOPE))

    # Offered in the fill_start cycle, during the reads, at the last read and after it
    delays = (0, 3, bench.entries - 1, bench.entries + 1)
    for fill_bank in range(2):
        for window_bank in range(2):
            for delay in delays:
                results.clear()
                task = cocotb.start_soon(window_during_fill(window_bank, delay))
                channel = bench.rng.randrange(1024)
                await bench.fill(fill_bank, channel, window_bank)
                await task
                rdata, cycles, expected = results[window_bank]
                assert rdata == expected, \
                    f"window read during a fill: {rdata:#x}, expected {expected:#x}"
                # The fill reads its bank in the cycles 1 to entries after fill_start
                waits = window_bank == fill_bank and 1 <= delay <= bench.entries
                if waits:
                    assert cycles == bench.entries - delay + 1 + WINDOW_IDLE_CYCLES, \
                        f"window read of the filled bank at {delay} done after {cycles} cycles"
                else:
                    assert cycles == WINDOW_IDLE_CYCLES, f"window read at {delay} took {cycles} cycles"
                bench.check_table(await bench.read_table(window_bank), fill_bank, channel,
                                  "contention")

    # A window write to the other bank during a fill reaches the bank
    task = cocotb.start_soon(bench.window(True, 1, 0, 3, WORD_GAINS, gains_word([1, 2, 3, 4])))
    await bench.fill(0, 99, 0)
    await task
    bench.check_table(await bench.read_table(0), 0, 99, "fill beside a window write")
    await bench.fill(1, 99, 1)
    bench.check_table(await bench.read_table(1), 1, 99, "after the window write")


@cocotb.test()
async def test_reset_mid_fill(dut):
    """Reset during a fill ends it; the banks keep their contents."""
    bench = WeightBench(dut, seed_of("reset"))
    await bench.start()
    await bench.load_bank(1)
    ports = bench.ports
    ports.drive("fill_start", 1)
    ports.drive("fill_bank", 1)
    ports.drive("fill_channel", 300)
    ports.drive("fill_buffer", 0)
    await FallingEdge(dut.clk)
    ports.drive("fill_start", 0)
    for _ in range(bench.entries // 2):
        await FallingEdge(dut.clk)
    assert ports.read("fill_busy") == 1
    await bench.reset()
    for _ in range(FILL_LATENCY + 4):
        assert ports.read("fill_done") == 0, "fill_done after a reset"
        assert ports.read("fill_busy") == 0, "fill_busy after a reset"
        await FallingEdge(dut.clk)

    # An access in the first cycle after a reset
    await bench.reset()
    rdata, _ = await bench.window(False, 1, 0, 1, WORD_SLOPE)
    assert rdata == bench.expected_read(1, 0, 1, WORD_SLOPE)
    await bench.reset()
    await bench.fill(1, 300, 0)
    bench.check_table(await bench.read_table(0), 1, 300, "fill after a reset")
