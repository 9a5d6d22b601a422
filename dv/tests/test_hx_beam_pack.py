# ============================================================================
# test_hx_beam_pack.py : cocotb tests of the beam packer
# ============================================================================

import json
import os
import random

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge
from unit_ports import NamedPorts

PACK_SOURCES = [
    "rtl/hx_reg_slice.v",
    "rtl/hx_fifo.v",
    "rtl/hx_ram_sp.v",
    "rtl/hx_ram_macro.v",
    "rtl/hx_ram_1r1w.v",
    "rtl/hx_beam_pack_requant.v",
    "rtl/hx_beam_pack.v",
]
REGFILE_MODELS = [
    "syn/macros/fakeregfile_128x64.v",
    "syn/macros/fakeregfile_64x64.v",
    "syn/macros/fakeregfile_32x46.v",
]
FOUR_BEAM_TESTS = ["test_requant_edges", "test_back_to_back", "test_random_backpressure",
                   "test_held_sink_drop", "test_reservation_boundary", "test_reset_with_packet"]


def _suite(name, parameters, tests, sources=(), defines=None, timeout_s=300):
    return {
        "name": name,
        "toplevel": "hx_beam_pack",
        "sources": PACK_SOURCES + list(sources),
        "includes": ["rtl"],
        "defines": defines or {},
        "parameters": parameters,
        "checkers": True,
        "timeout_s": timeout_s,
        "units": ["hx_beam_pack"],
        "tests": tests,
    }


SUITES = [
    _suite("hx_beam_pack_large", {"NUM_ANT": 64, "BEAMS": 4}, FOUR_BEAM_TESTS,
           sources=REGFILE_MODELS, defines={"HX_USE_MACROS": 1}, timeout_s=600),
    _suite("hx_beam_pack_small", {"NUM_ANT": 32, "BEAMS": 4}, FOUR_BEAM_TESTS),
    _suite("hx_beam_pack_two_beams", {"NUM_ANT": 32, "BEAMS": 2},
           ["test_absent_beams", "test_back_to_back"]),
]

# ----------------------------------------------------------------------------
# Figures from the interface specification (sections 4.3, 6.4) and the
# hx_beam datasheet (section 2.2)
# ----------------------------------------------------------------------------
CLOCK_NS = 2
MAGIC = 0x4858_4246
VERSION = 1
PACKET_TYPE = 2
COMPONENTS = 64
ACC_W = 23
OUT_MAX = 127
FIFO_BEATS = 516
BEATS_PER_BEAM = 64
ANSWER_MIN = 1
ANSWER_MAX = 4
# Cycles from the last data beat to its packet's trailer on an always-ready
# port: four requantization stages, the trailer, the RAM read, the landing
# queue and the output register (hx_beam datasheet 12.5, 12.6)
OUTPUT_LAG_MAX = 10
ACC_MIN = -(1 << (ACC_W - 1))
ACC_MAX = (1 << (ACC_W - 1)) - 1


def parameters():
    return json.loads(os.environ.get("HX_PARAMETERS", "{}"))


# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------
def requantize(sums, shift):
    """Output components and saturation flags of one beat (interface 6.4)."""
    values = np.asarray(sums, dtype=np.int64)
    if shift == 0:
        rounded = values
    else:
        rounded = np.sign(values) * ((np.abs(values) + (1 << (shift - 1))) >> shift)
    saturated = np.abs(rounded) > OUT_MAX
    return np.clip(rounded, -OUT_MAX, OUT_MAX), saturated


class Frame:
    """Fields of one pass request."""

    def __init__(self, rng, num_ant, enables=None, shifts=None):
        self.t = rng.getrandbits(32)
        self.group = rng.getrandbits(8)
        self.width = rng.getrandbits(1)
        self.walsh_enable = rng.getrandbits(1)
        self.step = rng.randrange(9)
        self.blank = rng.getrandbits(8)
        self.offset = rng.getrandbits(16)
        self.bank = rng.getrandbits(1)
        self.enables = rng.randrange(1, 16) if enables is None else enables
        self.shifts = [rng.randrange(16) for _ in range(4)] if shifts is None else list(shifts)
        self.mask = rng.getrandbits(num_ant)

    @property
    def walsh(self):
        return self.walsh_enable | (self.step << 1) | (self.blank << 5) | (self.offset << 13)

    @property
    def beam(self):
        value = self.enables | (self.bank << 20)
        for beam, shift in enumerate(self.shifts):
            value |= shift << (4 + 4 * beam)
        return value


def beat_order(enables):
    """Beam of every data beat of a packet: channel, block, then beam."""
    beams = [beam for beam in range(4) if (enables >> beam) & 1]
    return [beam for _ in range(4) for _ in range(16) for beam in beams]


def random_sums(rng, shift):
    """64 exact sums, spread so that a beat with this shift has some saturation."""
    sums = []
    for _ in range(COMPONENTS):
        exponent = rng.randrange(0, ACC_W)
        if rng.random() < 0.5:
            exponent = min(ACC_W - 1, shift + rng.randrange(5, 9))
        sums.append(max(ACC_MIN, min(ACC_MAX, rng.randint(-(1 << exponent), 1 << exponent))))
    return sums


def edge_sums(shift):
    """Ties, the saturation edges and the range ends for one shift."""
    values = [0, 1, -1, ACC_MIN, ACC_MAX, ACC_MIN + 1]
    step = 1 << shift
    if shift:
        half = step >> 1
        for k in (0, 1, 2, 5, 126):
            values += [k * step + half, -(k * step + half)]
        values += [k * step + half - 1 for k in (0, 3)] + [-(k * step + half - 1) for k in (0, 3)]
    edge = OUT_MAX * step + (step >> 1)
    values += [edge, -edge, edge - 1, -(edge - 1), edge + 1, -(edge + 1)]
    values += [OUT_MAX * step, -OUT_MAX * step, (OUT_MAX + 1) * step, -(OUT_MAX + 1) * step]
    values = [max(ACC_MIN, min(ACC_MAX, value)) for value in values]
    values += [0] * (COMPONENTS - len(values))
    return values[:COMPONENTS]


def pack_sums(sums):
    word = 0
    for index, value in enumerate(sums):
        word |= (value & ((1 << ACC_W) - 1)) << (ACC_W * index)
    return word


def expected_packet(frame, sequence, beats, num_ant, beams):
    """Beats of one packet, the per-beat saturation counts and the data beats."""
    enables = frame.enables & ((1 << beams) - 1)
    count = bin(enables).count("1")
    total = 2 + BEATS_PER_BEAM * count
    header = (MAGIC | VERSION << 32 | PACKET_TYPE << 40 | frame.width << 48
              | frame.walsh_enable << 49 | frame.bank << 50 | frame.step << 52
              | frame.blank << 56 | frame.group << 64 | enables << 80 | frame.t << 96
              | sum(shift << (4 * beam) for beam, shift in enumerate(frame.shifts)) << 128
              | total << 144 | sequence << 160 | frame.mask << 192 | num_ant << 256)
    words = [header]
    tallies = [0] * 4
    sat_counts = []
    for beam, sums in beats:
        values, saturated = requantize(sums, frame.shifts[beam])
        word = 0
        for index, value in enumerate(values):
            word |= (int(value) & 0xFF) << (8 * index)
        words.append(word)
        tallies[beam] += int(saturated.sum())
        sat_counts.append(int(saturated.sum()))
    trailer = sequence << 128
    for beam, tally in enumerate(tallies):
        trailer |= tally << (32 * beam)
    words.append(trailer)
    return words, sat_counts


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class PackBench:
    """Drives hx_beam_pack at the falling edge and records its outputs."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.ports = NamedPorts(dut)
        params = parameters()
        self.num_ant = params["NUM_ANT"]
        self.beams = params["BEAMS"]
        self.rng = random.Random(seed)
        self.ready = lambda: True
        self.cycle = 0
        self.packets = []
        self.current = []
        self.answers = []
        self.requests = 0
        self.last_transfer = 0
        self.sat_counts = []
        self.packet_events = 0
        self.drop_events = 0
        self.sequence = 0
        self.valid_in_reset = 0
        for name in ("rst", "pkt_request", "pkt_t", "pkt_group", "pkt_width", "pkt_walsh",
                     "pkt_beam", "pkt_mask", "beat_valid", "beat_beam", "beat_last",
                     "beat_sums", "m_axis_beam_tready"):
            self.ports.drive(name, 0)

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(self.monitor())
        await self.reset()

    async def reset(self, cycles=3):
        self.ports.drive("rst", 1)
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.ports.drive("rst", 0)
        self.current = []
        self.sequence = 0

    async def monitor(self):
        """Sink, answer and event recorder, one pass per falling edge."""
        ports = self.ports
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            in_reset = ports.read("rst")
            ready = int(self.ready())
            ports.drive("m_axis_beam_tready", ready)
            valid = ports.read("m_axis_beam_tvalid")
            if in_reset:
                self.valid_in_reset += valid
                continue
            if valid and ready:
                self.last_transfer = self.cycle
                self.current.append((ports.read("m_axis_beam_tdata"), ports.read("m_axis_beam_tlast")))
                if self.current[-1][1]:
                    self.packets.append(self.current)
                    self.current = []
            if ports.read("pkt_grant"):
                self.answers.append(("grant", self.cycle))
            if ports.read("pkt_drop"):
                self.answers.append(("drop", self.cycle))
            count = ports.read("beam_sat_count")
            if count:
                self.sat_counts.append(count)
            self.packet_events += ports.read("beam_packet")
            self.drop_events += ports.read("beam_dropped")

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def request(self, frame):
        """One request; returns the answer and its latency in cycles."""
        ports = self.ports
        ports.drive("pkt_t", frame.t)
        ports.drive("pkt_group", frame.group)
        ports.drive("pkt_width", frame.width)
        ports.drive("pkt_walsh", frame.walsh)
        ports.drive("pkt_beam", frame.beam)
        ports.drive("pkt_mask", frame.mask)
        ports.drive("pkt_request", 1)
        self.requests += 1
        latency = None
        for cycle in range(1, 2 * ANSWER_MAX + 1):
            await FallingEdge(self.dut.clk)
            ports.drive("pkt_request", 0)
            grant = ports.read("pkt_grant")
            drop = ports.read("pkt_drop")
            if grant or drop:
                assert not (grant and drop), "pkt_grant and pkt_drop together"
                latency = cycle
                kind = "grant" if grant else "drop"
                break
        assert latency is not None and ANSWER_MIN <= latency <= ANSWER_MAX, \
            f"answer after {latency} cycles"
        sequence = self.sequence
        self.sequence = (self.sequence + 1) & 0xFFFF_FFFF
        return kind, sequence

    async def send_beats(self, frame, gap=lambda: 0, edges=False):
        """The data beats of a granted packet; returns (beam, sums) per beat."""
        ports = self.ports
        order = beat_order(frame.enables & ((1 << self.beams) - 1))
        beats = []
        for index, beam in enumerate(order):
            for _ in range(gap()):
                ports.drive("beat_valid", 0)
                await FallingEdge(self.dut.clk)
            shift = frame.shifts[beam]
            sums = edge_sums(shift) if edges and index < 4 * len(set(order)) else \
                random_sums(self.rng, shift)
            ports.drive("beat_valid", 1)
            ports.drive("beat_beam", beam)
            ports.drive("beat_last", int(index == len(order) - 1))
            ports.drive("beat_sums", pack_sums(sums))
            beats.append((beam, sums))
            await FallingEdge(self.dut.clk)
        ports.drive("beat_valid", 0)
        ports.drive("beat_last", 0)
        return beats

    async def packet(self, frame, gap=lambda: 0, edges=False):
        """Request and, when granted, send one packet; returns its expectation or None."""
        kind, sequence = await self.request(frame)
        if kind == "drop":
            return None
        beats = await self.send_beats(frame, gap, edges)
        return expected_packet(frame, sequence, beats, self.num_ant, self.beams)

    async def drain(self, packets, limit):
        for _ in range(limit):
            if len(self.packets) >= packets:
                await self.cycles(4)
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"{len(self.packets)} of {packets} packets within {limit} cycles")

    def check_packets(self, expected):
        assert len(self.packets) == len(expected), \
            f"{len(self.packets)} packets received, {len(expected)} expected"
        for number, (received, (words, _)) in enumerate(zip(self.packets, expected)):
            assert len(received) == len(words), \
                f"packet {number}: {len(received)} beats, expected {len(words)}"
            for index, ((data, last), word) in enumerate(zip(received, words)):
                assert data == word, \
                    f"packet {number} beat {index}: {data:#x}, expected {word:#x}"
                assert last == int(index == len(words) - 1), f"packet {number} beat {index}: tlast {last}"
        nonzero = [count for _, counts in expected for count in counts if count]
        assert self.sat_counts == nonzero, \
            f"beam_sat_count gave {len(self.sat_counts)} nonzero beats, expected {len(nonzero)}"
        assert len(self.answers) == self.requests, \
            f"{len(self.answers)} answers to {self.requests} requests"
        assert self.packet_events == len(expected), \
            f"{self.packet_events} beam_packet pulses for {len(expected)} packets"


def seed_of(name):
    return f"{os.environ.get('HX_SEED', '1')}-{name}"


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_requant_edges(dut):
    """Ties at every shift from 0 to 15, the range ends and saturation of both signs."""
    bench = PackBench(dut, seed_of("edges"))
    await bench.start()
    expected = []
    for shifts in ([0, 1, 7, 15], [2, 3, 4, 5], [6, 8, 9, 10], [11, 12, 13, 14]):
        frame = Frame(bench.rng, bench.num_ant, enables=0xF, shifts=shifts)
        packet = await bench.packet(frame, edges=True)
        assert packet is not None, "a packet was dropped with a sink that never stalls"
        expected.append(packet)
    await bench.drain(len(expected), 2000)
    bench.check_packets(expected)
    assert sum(bench.sat_counts) > 0 and bench.drop_events == 0


@cocotb.test()
async def test_back_to_back(dut):
    """Packets with beats in every cycle and each request right after the last beat."""
    bench = PackBench(dut, seed_of("back"))
    await bench.start()
    expected = []
    full = (1 << bench.beams) - 1
    for enables in (full, 1, full & 0x6, full & 0xB, full):
        frame = Frame(bench.rng, bench.num_ant, enables=enables or 1)
        expected.append(await bench.packet(frame))
    last_input = bench.cycle
    await bench.drain(len(expected), 3000)
    assert all(expected), "a packet was dropped with a sink that never stalls"
    bench.check_packets(expected)
    assert bench.drop_events == 0

    # The port keeps up with a beat in every cycle: the trailer leaves within
    # the pipeline's latency of the last beat
    lag = bench.last_transfer - last_input
    dut._log.info("last trailer %d cycles after the last beat", lag)
    assert lag <= OUTPUT_LAG_MAX, f"last trailer {lag} cycles after the last beat"


@cocotb.test()
async def test_random_backpressure(dut):
    """Random beat gaps and a sink ready in half the cycles."""
    bench = PackBench(dut, seed_of("random"))
    await bench.start()
    bench.ready = lambda: bench.rng.random() < 0.5
    expected = []
    for _ in range(4):
        frame = Frame(bench.rng, bench.num_ant)
        packet = await bench.packet(frame, gap=lambda: bench.rng.choice((0, 0, 1, 3)))
        assert packet is not None, "a packet was dropped with a FIFO that had room"
        expected.append(packet)
        await bench.cycles(bench.rng.randrange(1, 40))
    await bench.drain(len(expected), 6000)
    bench.check_packets(expected)


@cocotb.test()
async def test_held_sink_drop(dut):
    """A held sink: two four-beam packets fill the FIFO, later ones are dropped."""
    bench = PackBench(dut, seed_of("held"))
    await bench.start()
    bench.ready = lambda: False
    expected = []
    answers = []
    for _ in range(4):
        frame = Frame(bench.rng, bench.num_ant, enables=0xF)
        packet = await bench.packet(frame)
        answers.append(packet is not None)
        if packet:
            expected.append(packet)
    one_beam = await bench.packet(Frame(bench.rng, bench.num_ant, enables=0x2))
    answers.append(one_beam is not None)
    assert answers == [True, True, False, False, False], f"answers {answers}"
    await bench.cycles(20)
    assert bench.drop_events == 3, f"{bench.drop_events} beam_dropped pulses for 3 drops"
    assert not bench.packets and not bench.current, "beats sent to a sink that is not ready"

    # Drain, then the sequence number shows the gap
    bench.ready = lambda: True
    await bench.drain(2, 1200)
    frame = Frame(bench.rng, bench.num_ant, enables=0x5)
    packet = await bench.packet(frame)
    assert packet is not None
    expected.append(packet)
    await bench.drain(3, 400)
    bench.check_packets(expected)
    sequences = [(received[0][0] >> 160) & 0xFFFF_FFFF for received in bench.packets]
    assert sequences == [0, 1, 5], f"sequence numbers {sequences}"

    # One-beam packets: seven fit (462 beats), the eighth does not
    bench.ready = lambda: False
    answers = []
    for _ in range(8):
        answers.append(await bench.packet(Frame(bench.rng, bench.num_ant, enables=0x8)) is not None)
    assert answers == [True] * 7 + [False], f"one-beam answers {answers}"


@cocotb.test()
async def test_reservation_boundary(dut):
    """A packet that fills the FIFO exactly is granted, one beat more is dropped."""
    bench = PackBench(dut, seed_of("boundary"))
    await bench.start()
    bench.ready = lambda: False
    expected = []
    for enables in (0xF, 0x7):
        expected.append(await bench.packet(Frame(bench.rng, bench.num_ant, enables=enables)))
    assert all(expected), "258 + 194 beats were not both granted"
    assert await bench.packet(Frame(bench.rng, bench.num_ant, enables=0x1)) is None, \
        "518 committed beats granted"

    # Two beats taken make room for exactly one more one-beam packet
    allowance = [2]

    def two_beats():
        if allowance[0] and bench.ports.read("m_axis_beam_tvalid"):
            allowance[0] -= 1
            return True
        return False

    bench.ready = two_beats
    await bench.cycles(12)
    bench.ready = lambda: False
    assert len(bench.current) == 2, f"{len(bench.current)} beats taken, 2 wanted"
    packet = await bench.packet(Frame(bench.rng, bench.num_ant, enables=0x4))
    assert packet is not None, "a packet that fills the 516 beats exactly was dropped"
    expected.append(packet)
    assert await bench.packet(Frame(bench.rng, bench.num_ant, enables=0x8)) is None, \
        "a packet granted in a full FIFO"

    bench.ready = lambda: True
    await bench.drain(3, 1500)
    bench.check_packets(expected)
    sequences = [(received[0][0] >> 160) & 0xFFFF_FFFF for received in bench.packets]
    assert sequences == [0, 1, 3], f"sequence numbers {sequences}"
    assert bench.drop_events == 2


@cocotb.test()
async def test_reset_with_packet(dut):
    """Reset with a packet in the FIFO and one in progress, then a request at once."""
    bench = PackBench(dut, seed_of("reset"))
    await bench.start()
    bench.ready = lambda: False
    assert await bench.packet(Frame(bench.rng, bench.num_ant, enables=0x3)) is not None
    frame = Frame(bench.rng, bench.num_ant, enables=0xF)
    kind, _ = await bench.request(frame)
    assert kind == "grant"
    ports = bench.ports
    for beam in beat_order(0xF)[:40]:
        ports.drive("beat_valid", 1)
        ports.drive("beat_beam", beam)
        ports.drive("beat_sums", pack_sums(random_sums(bench.rng, 3)))
        await FallingEdge(dut.clk)
    ports.drive("beat_valid", 0)
    assert ports.read("m_axis_beam_tvalid") == 1, "no beat offered before the reset"

    # Reset in mid-packet with the sink ready, so any beat offered in reset would be taken
    bench.ready = lambda: True
    await bench.reset()
    assert bench.valid_in_reset == 0, "m_axis_beam_tvalid during reset"
    assert ports.read("m_axis_beam_tvalid") == 0
    assert not bench.packets

    # A request in the first cycle after reset starts from sequence number zero
    bench.sat_counts = []
    bench.packet_events = 0
    frame = Frame(bench.rng, bench.num_ant, enables=0x9)
    packet = await bench.packet(frame)
    assert packet is not None
    await bench.drain(1, 600)
    bench.check_packets([packet])


@cocotb.test()
async def test_absent_beams(dut):
    """Beams at or above BEAMS are never enabled, down to a packet of two beats."""
    bench = PackBench(dut, seed_of("absent"))
    await bench.start()
    expected = []
    for enables in (0xF, 0xC, 0x6):
        frame = Frame(bench.rng, bench.num_ant, enables=enables)
        packet = await bench.packet(frame)
        assert packet is not None
        expected.append(packet)
    await bench.drain(len(expected), 2000)
    bench.check_packets(expected)
    lengths = [len(received) for received in bench.packets]
    present = [bin(enables & ((1 << bench.beams) - 1)).count("1") for enables in (0xF, 0xC, 0x6)]
    assert lengths == [2 + 64 * count for count in present], f"packet lengths {lengths}"
