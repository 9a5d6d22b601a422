# ============================================================================
# test_hx_beam.py : tied-array beamformer unit against NumPy
# ============================================================================
"""Unit tests of hx_beam with a behavioral frame buffer port.

The harness answers the beam read port with the grant rule of the interface
(section 8.12) against a seeded pseudo-random pattern of compute reads. The
expected beams come from the definition of the interface (section 6.4),
computed here with NumPy: the phasor table from its formula, the Walsh signs
from a Sylvester Hadamard matrix and the sums with einsum. Both the exact
sums at hx_beam_pack's beat input and the packets on m_axis_beam are
compared.
"""

import json
import os
import random
import re
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, with_timeout
from unit_ports import NamedPorts
from hx_ports import Output

ROOT = Path(__file__).resolve().parent.parent.parent


# ----------------------------------------------------------------------------
# Suites
# ----------------------------------------------------------------------------
BEAM_SOURCES = [
    "rtl/hx_clock_gate.v",
    "rtl/hx_ram_macro.v",
    "rtl/hx_ram_sp.v",
    "rtl/hx_ram_1r1w.v",
    "rtl/hx_fifo.v",
    "rtl/hx_reg_slice.v",
    "rtl/hx_beam_phasor.v",
    "rtl/hx_beam_weights.v",
    "rtl/hx_beam_pack_requant.v",
    "rtl/hx_beam_pack.v",
    "rtl/hx_beam_reader.v",
    "rtl/hx_beam_mac.v",
    "rtl/hx_beam.v",
    "dv/tests/hx_beam_harness.v",
]

SUITES = [
    {
        "name": f"hx_beam_{build.lower()}",
        "toplevel": "hx_beam_harness",
        "sources": BEAM_SOURCES,
        "includes": ["rtl"],
        "defines": {f"HX_BUILD_{build}": 1},
        "parameters": {},
        "checkers": True,
        "timeout_s": 1200,
        "units": ["hx_beam"],
    }
    for build in ("LARGE", "SMALL")
] + [
    # A layout run with two beams, where enables of beams 2 and 3 are cleared
    {
        "name": "hx_beam_two_beams",
        "toplevel": "hx_beam_harness",
        "sources": BEAM_SOURCES,
        "includes": ["rtl"],
        "defines": {"HX_BUILD_SMALL": 1},
        "parameters": {"BEAMS": 2},
        "checkers": True,
        "timeout_s": 600,
        "units": ["hx_beam"],
        "tests": ["test_random_4bit", "test_high_beams"],
    }
]


# ----------------------------------------------------------------------------
# Specification constants
# ----------------------------------------------------------------------------
def _read_defines():
    values = {}
    pattern = re.compile(r"^`define\s+(HX_\w+)\s+(\d+)\s*$")
    for line in (ROOT / "rtl" / "hx_defs.vh").read_text().splitlines():
        match = pattern.match(line.strip())
        if match:
            values[match.group(1)] = int(match.group(2))
    return values


DEFS = _read_defines()
CHANNELS = DEFS["HX_CH_PER_FRAME"]
TIMES = DEFS["HX_TIMES_PER_FRAME"]
CHUNKS = DEFS["HX_CHUNKS_PER_CH"]
BEAMS = DEFS["HX_NUM_BEAMS"]
BLOCKS = DEFS["HX_BEAM_BLOCKS_PER_CH"]
ACC_W = DEFS["HX_BEAM_ACC_W"]
OUT_MAX = DEFS["HX_BEAM_OUT_MAX"]
PHASOR_ENTRIES = DEFS["HX_BEAM_PHASOR_ENTRIES"]
PHASOR_MAX = DEFS["HX_BEAM_PHASOR_MAX"]
THETA_MOD = 1 << DEFS["HX_BEAM_THETA_W"]
PHASE_MOD = 1 << DEFS["HX_WALSH_PHASE_W"]
WALSH_STEPS = DEFS["HX_WALSH_STEPS"]
INDEX_W = DEFS["HX_WALSH_INDEX_W"]
FIFO_BEATS = DEFS["HX_BEAM_FIFO_BEATS"]
BEATS_PER_BEAM = DEFS["HX_BEAM_BEATS_PER_BEAM"]
CLOCK_NS = 2

# Beam packet header fields (interface, section 4.3): (lsb, width)
HEADER = {
    "magic": (0, 32), "version": (32, 8), "type": (40, 8), "width": (48, 1),
    "walsh": (49, 1), "bank": (50, 1), "step": (52, 4), "blank": (56, 8),
    "group": (64, 16), "enable": (80, 4), "t": (96, 32), "shifts": (128, 16),
    "beats": (144, 16), "sequence": (160, 32), "mask": (192, 64), "antennas": (256, 8),
}
BEAM_MAGIC = 0x48584246

# Longest pass from its start to the release of its slots (interface 6.4)
PASS_BUDGET = {(64, 0): 4864, (64, 1): 10496, (32, 0): 2688, (32, 1): 6272}


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def hadamard(order):
    """Sylvester Hadamard matrix in natural order: row m is Walsh function m."""
    matrix = np.array([[1]], dtype=np.int64)
    while matrix.shape[0] < order:
        matrix = np.kron(np.array([[1, 1], [1, -1]], dtype=np.int64), matrix)
    return matrix


HADAMARD = hadamard(WALSH_STEPS)

# Phasor table R(j), parts rounded to the nearest integer
_ANGLES = 2 * np.pi * np.arange(PHASOR_ENTRIES) / PHASOR_ENTRIES
PHASOR_RE = np.round(PHASOR_MAX * np.cos(_ANGLES)).astype(np.int64)
PHASOR_IM = np.round(-PHASOR_MAX * np.sin(_ANGLES)).astype(np.int64)


def round_half_away(value, shift):
    """sign(v) * floor((|v| + 2^(shift-1)) / 2^shift), elementwise."""
    if shift == 0:
        return value
    magnitude = (np.abs(value) + (1 << (shift - 1))) >> shift
    return np.sign(value) * magnitude


# ----------------------------------------------------------------------------
# Frames and the reference
# ----------------------------------------------------------------------------
class Frame:
    """One frame handed to hx_beam, with its samples and configuration."""

    def __init__(self, rng, num_ant, width, slot, slot2=None, t=0, group=0, enable=0xF,
                 shifts=(6, 6, 6, 6), bank=0, walsh=(0, 0, 0, 0), indices=None, mask=None,
                 samples=None):
        self.num_ant = num_ant
        self.width = width
        self.slot = slot
        self.slot2 = slot if slot2 is None else slot2
        self.t = t
        self.group = group
        self.enable = enable
        self.shifts = list(shifts)
        self.bank = bank
        self.walsh_enable, self.step, self.blank, self.offset = walsh
        self.indices = (np.array([rng.randrange(WALSH_STEPS) for _ in range(num_ant)])
                        if indices is None else np.asarray(indices))
        self.mask = (1 << num_ant) - 1 if mask is None else mask
        limit = 128 if width else 8
        if samples is None:
            shape = (num_ant, CHANNELS, TIMES, 2)
            nprng = np.random.default_rng(rng.randrange(1 << 30))
            samples = (nprng.integers(-limit, limit, shape), nprng.integers(-limit, limit, shape))
        self.x_re = np.asarray(samples[0], dtype=np.int64)
        self.x_im = np.asarray(samples[1], dtype=np.int64)

    def walsh_word(self):
        return self.walsh_enable | (self.step << 1) | (self.blank << 5) | (self.offset << 13)

    def beam_word(self):
        word = self.enable | (self.bank << 20)
        for beam, shift in enumerate(self.shifts):
            word |= shift << (4 + 4 * beam)
        return word

    def index_word(self):
        word = 0
        for antenna, index in enumerate(self.indices):
            word |= int(index) << (INDEX_W * antenna)
        return word

    def words(self):
        """(slot, antenna, channel, chunk, data) of every frame buffer word (8.3)."""
        for antenna in range(self.num_ant):
            for channel in range(CHANNELS):
                if self.width:
                    for chunk in range(2 * CHUNKS):
                        data = 0
                        for m in range(8):
                            time = 8 * chunk + m
                            for pol in range(2):
                                byte = 4 * m + 2 * pol
                                data |= (int(self.x_re[antenna, channel, time, pol]) & 0xFF) << (8 * byte)
                                data |= (int(self.x_im[antenna, channel, time, pol]) & 0xFF) << (8 * byte + 8)
                        slot = self.slot if chunk < CHUNKS else self.slot2
                        yield slot, antenna, channel, chunk % CHUNKS, data
                else:
                    for chunk in range(CHUNKS):
                        data = 0
                        for m in range(16):
                            time = 16 * chunk + m
                            for pol in range(2):
                                value = ((int(self.x_re[antenna, channel, time, pol]) & 0xF) << 4) | (
                                    int(self.x_im[antenna, channel, time, pol]) & 0xF)
                                data |= value << (8 * (2 * m + pol))
                        yield self.slot, antenna, channel, chunk, data

    def walsh_factor(self):
        """d_a(k) of interface 6.3 and 6.4, shape (antennas, times)."""
        if not self.walsh_enable:
            return np.ones((self.num_ant, TIMES), dtype=np.int64)
        phase = (TIMES * self.t + np.arange(TIMES) + self.offset) % PHASE_MOD
        step = (phase >> self.step) % WALSH_STEPS
        blanked = (phase % (1 << self.step)) < self.blank
        signs = HADAMARD[self.indices][:, step]
        return np.where(blanked[None, :], 0, signs)


def weights(gains_re, gains_im, slopes, bank, channel):
    """W_b(2a + p, c) of interface 6.4: (re, im), shape (beams, antennas, 2)."""
    theta = (channel * slopes[bank].astype(np.int64)) % THETA_MOD
    j = theta >> 6
    r_re = PHASOR_RE[j][:, :, None]
    r_im = PHASOR_IM[j][:, :, None]
    g_re = gains_re[bank].astype(np.int64)
    g_im = gains_im[bank].astype(np.int64)
    p_re = g_re * r_re - g_im * r_im
    p_im = g_re * r_im + g_im * r_re
    return round_half_away(p_re, 7), round_half_away(p_im, 7)


def expected_sums(frame, gains_re, gains_im, slopes):
    """Exact beam sums (re, im), shape (beams, channels, 2, times)."""
    present = np.array([(frame.mask >> a) & 1 for a in range(frame.num_ant)], dtype=np.int64)
    factor = frame.walsh_factor() * present[:, None]
    x_re = frame.x_re * factor[:, None, :, None]
    x_im = frame.x_im * factor[:, None, :, None]
    sums_re = np.zeros((BEAMS, CHANNELS, 2, TIMES), dtype=np.int64)
    sums_im = np.zeros_like(sums_re)
    for channel in range(CHANNELS):
        w_re, w_im = weights(gains_re, gains_im, slopes, frame.bank, 4 * frame.group + channel)
        xr = x_re[:, channel]
        xi = x_im[:, channel]
        sums_re[:, channel] = (np.einsum("bap,akp->bpk", w_re, xr)
                               - np.einsum("bap,akp->bpk", w_im, xi))
        sums_im[:, channel] = (np.einsum("bap,akp->bpk", w_re, xi)
                               + np.einsum("bap,akp->bpk", w_im, xr))
    return sums_re, sums_im


def expected_beats(frame, sums):
    """(beam, components) of every data beat in packet order; component
    q = 2 (2m + p) + r is sample m, polarization p, part r."""
    sums_re, sums_im = sums
    beats = []
    for channel in range(CHANNELS):
        for block in range(BLOCKS):
            for beam in range(BEAMS):
                if not (frame.enable >> beam) & 1:
                    continue
                times = slice(16 * block, 16 * block + 16)
                parts = np.stack([sums_re[beam, channel, :, times], sums_im[beam, channel, :, times]])
                # parts[r, p, m] -> component 2 (2m + p) + r
                components = parts.transpose(2, 1, 0).reshape(-1)
                beats.append((beam, components))
    return beats


def pack_components(components, bits):
    word = 0
    for index, value in enumerate(components):
        word |= (int(value) & ((1 << bits) - 1)) << (bits * index)
    return word


def requantize(components, shift):
    """Output components of one beat and the number that saturated (6.4)."""
    rounded = round_half_away(np.asarray(components, dtype=np.int64), shift)
    clipped = np.clip(rounded, -OUT_MAX, OUT_MAX)
    return clipped, int(np.count_nonzero(clipped != rounded))


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_ant = len(dut.beam_frm_mask)
        parameters = json.loads(os.environ.get("HX_PARAMETERS", "{}"))
        self.built_beams = int(parameters.get("BEAMS", BEAMS))
        self.ports = NamedPorts(dut)
        self.outputs = {}
        self.cycle = 0
        self.ready_chance = 1.0
        self.beats = []
        self.stream = []
        self.requests = []
        self.dones = []
        self.grants = 0
        self.drops = 0
        self.drop_events = 0
        self.packet_events = 0
        self.sat_events = 0
        rng = np.random.default_rng(seed)
        shape = (2, BEAMS, self.num_ant, 2)
        self.gains_re = rng.integers(-128, 128, shape)
        self.gains_im = rng.integers(-128, 128, shape)
        self.slopes = rng.integers(0, 1 << 16, (2, BEAMS, self.num_ant))

    def drive(self, name, value):
        output = self.outputs.get(name)
        if output is None:
            output = self.outputs[name] = Output(getattr(self.dut, name))
        output.set(value)

    def read(self, name):
        return self.ports.read(name)

    async def start(self, compute=(192, 224, 16)):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        for name in ("beam_frm_valid", "load_valid", "load_index_valid", "win_valid",
                     "m_axis_beam_tready", "compute_seed_load"):
            self.drive(name, 0)
        await self.reset(compute)
        cocotb.start_soon(self.monitor())

    async def reset(self, compute):
        busy, same, run = compute
        self.drive("rst", 1)
        self.drive("compute_seed", self.rng.randrange(1 << 32))
        self.drive("compute_seed_load", 1)
        self.drive("compute_busy", busy)
        self.drive("compute_same", same)
        self.drive("compute_run", run)
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.drive("compute_seed_load", 0)
        self.drive("rst", 0)

    async def monitor(self):
        """Per-cycle record of the pass events, the beats and the stream."""
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            if self.read("tap_pkt_request"):
                self.requests.append(self.cycle)
            if self.read("tap_pkt_grant"):
                self.grants += 1
            if self.read("tap_pkt_drop"):
                self.drops += 1
            if self.read("beam_done_valid"):
                self.dones.append((self.cycle, self.read("beam_done_slot"),
                                   self.read("beam_done_pair"), self.read("beam_done_slot2")))
            if self.read("tap_beat_valid"):
                self.beats.append((self.read("tap_beat_beam"), self.read("tap_beat_last"),
                                   self.read("tap_beat_sums")))
            self.drop_events += self.read("beam_dropped")
            self.packet_events += self.read("beam_packet")
            self.sat_events += self.read("beam_sat_count")
            # The ready driven now and the beat shown now meet at the next edge
            ready = int(self.rng.random() < self.ready_chance)
            self.drive("m_axis_beam_tready", ready)
            if ready and self.read("m_axis_beam_tvalid"):
                self.stream.append((self.read("m_axis_beam_tdata"), self.read("m_axis_beam_tlast"),
                                    self.read("m_axis_beam_tkeep")))

    async def load(self, frame):
        """Write the frame's words and Walsh index entry into the frame store."""
        for slot, antenna, channel, chunk, data in frame.words():
            self.drive("load_valid", 1)
            self.drive("load_slot", slot)
            self.drive("load_ant", antenna)
            self.drive("load_ch", channel)
            self.drive("load_chunk", chunk)
            self.drive("load_data", data)
            await FallingEdge(self.dut.clk)
        self.drive("load_valid", 0)
        self.drive("load_index_valid", 1)
        self.drive("load_index_slot", frame.slot)
        self.drive("load_index_data", frame.index_word())
        await FallingEdge(self.dut.clk)
        self.drive("load_index_valid", 0)

    async def window(self, write, bank, beam, antenna, word, data=0):
        self.drive("win_valid", 1)
        self.drive("win_write", write)
        self.drive("win_bank", bank)
        self.drive("win_beam", beam)
        self.drive("win_ant", antenna)
        self.drive("win_word", word)
        self.drive("win_wdata", data)
        for _ in range(64):
            await FallingEdge(self.dut.clk)
            if self.read("win_done"):
                rdata = self.read("win_rdata")
                self.drive("win_valid", 0)
                await FallingEdge(self.dut.clk)
                return rdata
        raise AssertionError("win_done did not come within 64 cycles")

    async def write_weights(self, bank):
        """Write one bank's gains and slopes through the window (8.13)."""
        for beam in range(BEAMS):
            for antenna in range(self.num_ant):
                parts = [self.gains_re[bank, beam, antenna, 0], self.gains_im[bank, beam, antenna, 0],
                         self.gains_re[bank, beam, antenna, 1], self.gains_im[bank, beam, antenna, 1]]
                word = 0
                for index, part in enumerate(parts):
                    word |= (int(part) & 0xFF) << (8 * index)
                await self.window(1, bank, beam, antenna, 0, word)
                await self.window(1, bank, beam, antenna, 1, int(self.slopes[bank, beam, antenna]))

    async def handoff(self, frame):
        self.drive("beam_frm_valid", 1)
        self.drive("beam_frm_slot", frame.slot)
        self.drive("beam_frm_slot2", frame.slot2)
        self.drive("beam_frm_t", frame.t)
        self.drive("beam_frm_group", frame.group)
        self.drive("beam_frm_mask", frame.mask)
        self.drive("beam_frm_width", frame.width)
        self.drive("beam_frm_walsh", frame.walsh_word())
        self.drive("beam_frm_beam", frame.beam_word())
        await FallingEdge(self.dut.clk)
        self.drive("beam_frm_valid", 0)
        # Beams that the build lacks are not enabled (datasheet 3.1)
        frame.enable &= (1 << self.built_beams) - 1

    async def wait_until(self, condition, cycles, what):
        for _ in range(cycles):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"{what}: not within {cycles} cycles")

    def random_frame(self, width, slot, slot2=None, **fields):
        fields.setdefault("t", self.rng.randrange(1 << 32))
        fields.setdefault("group", self.rng.randrange(256))
        fields.setdefault("shifts", [self.rng.randrange(4, 9) for _ in range(BEAMS)])
        return Frame(self.rng, self.num_ant, width, slot, slot2, **fields)

    def check_pass_lengths(self, frames, first):
        """Pass start to release against the budget, and the released slots."""
        for position, frame in enumerate(frames):
            start = self.requests[first + position]
            cycle, slot, pair, slot2 = self.dones[first + position]
            assert slot == frame.slot and pair == frame.width, \
                f"frame {position}: released slot {slot} pair {pair}"
            if frame.width:
                assert slot2 == frame.slot2, f"frame {position}: released second slot {slot2}"
            budget = PASS_BUDGET[(self.num_ant, frame.width)]
            length = cycle - start
            cocotb.log.info(f"frame {position}: pass of {length} cycles (budget {budget})")
            assert length <= budget, f"frame {position}: pass of {length} cycles, budget {budget}"

    def check_beats(self, frame, sums, beats):
        expected = expected_beats(frame, sums)
        assert len(beats) == len(expected), f"{len(beats)} beats, expected {len(expected)}"
        for index, ((beam, last, word), (exp_beam, components)) in enumerate(zip(beats, expected)):
            assert beam == exp_beam, f"beat {index}: beam {beam}, expected {exp_beam}"
            assert last == (index == len(expected) - 1), f"beat {index}: last {last}"
            want = pack_components(components, ACC_W)
            if word != want:
                got = [field(word, ACC_W * q, ACC_W) for q in range(len(components))]
                got = [value - (1 << ACC_W) if value >> (ACC_W - 1) else value for value in got]
                bad = [q for q in range(len(components)) if got[q] != components[q]]
                raise AssertionError(f"beat {index} (beam {beam}): components {bad[:4]} are "
                                     f"{[got[q] for q in bad[:4]]}, expected "
                                     f"{[int(components[q]) for q in bad[:4]]}")

    def check_packet(self, frame, sums, packet, sequence):
        """Header, data beats and trailer of one packet on m_axis_beam (4.3)."""
        expected = expected_beats(frame, sums)
        enabled = bin(frame.enable).count("1")
        assert len(packet) == 2 + BEATS_PER_BEAM * enabled, f"packet of {len(packet)} beats"
        for index, (_, last, keep) in enumerate(packet):
            assert last == (index == len(packet) - 1), f"beat {index}: tlast {last}"
            assert keep == (1 << 64) - 1, f"beat {index}: tkeep {keep:x}"
        header = packet[0][0]
        values = {
            "magic": BEAM_MAGIC, "version": 1, "type": 2, "width": frame.width,
            "walsh": frame.walsh_enable, "bank": frame.bank, "step": frame.step,
            "blank": frame.blank, "group": frame.group, "enable": frame.enable, "t": frame.t,
            "shifts": sum(shift << (4 * beam) for beam, shift in enumerate(frame.shifts)),
            "beats": 2 + BEATS_PER_BEAM * enabled, "sequence": sequence, "mask": frame.mask,
            "antennas": self.num_ant,
        }
        for name, want in values.items():
            got = field(header, *HEADER[name])
            assert got == want, f"header {name} is {got:#x}, expected {want:#x}"
        saturated = [0] * BEAMS
        for index, (beam, components) in enumerate(expected):
            values, count = requantize(components, frame.shifts[beam])
            saturated[beam] += count
            want = pack_components(values, 8)
            got = packet[1 + index][0]
            assert got == want, f"data beat {index} (beam {beam}) differs"
        trailer = packet[-1][0]
        for beam in range(BEAMS):
            got = field(trailer, 32 * beam, 32)
            assert got == saturated[beam], f"trailer: beam {beam} saturated {got}, expected {saturated[beam]}"
        assert field(trailer, 128, 32) == sequence, "trailer sequence number"
        assert trailer >> 160 == 0 and field(trailer, 32 * BEAMS, 128 - 32 * BEAMS) == 0, "trailer spare bits"
        return sum(saturated)

    def packets(self):
        """The stream cut into packets at tlast."""
        packets, current = [], []
        for beat in self.stream:
            current.append(beat)
            if beat[1]:
                packets.append(current)
                current = []
        return packets

    def beats_of_passes(self):
        """Tap beats cut into passes at beat_last."""
        passes, current = [], []
        for beat in self.beats:
            current.append(beat)
            if beat[1]:
                passes.append(current)
                current = []
        return passes


async def watchdog(body, cycles):
    """Cycle watchdog: the test fails if the body has not finished in time."""
    await with_timeout(body, cycles * CLOCK_NS, "ns")


def suite_seed(salt):
    return (cocotb.RANDOM_SEED * 1000003 + salt) & 0x7FFFFFFF


def random_mask(rng, num_ant, absent):
    mask = (1 << num_ant) - 1
    for antenna in rng.sample(range(num_ant), absent):
        mask &= ~(1 << antenna)
    return mask


async def run_frames(bench, frames, cycles):
    """Load, hand off and finish frames, then check beats, packets and passes."""
    for frame in frames:
        await bench.load(frame)
    first_request = len(bench.requests)
    first_pass = len(bench.beats_of_passes())
    first_packet = len(bench.packets())
    for frame in frames:
        await bench.handoff(frame)
    await bench.wait_until(lambda: len(bench.dones) >= first_request + len(frames), cycles, "slot release")
    await bench.wait_until(lambda: len(bench.packets()) >= first_packet + len(frames), 4096, "packets")
    passes = iter(bench.beats_of_passes()[first_pass:])
    packets = bench.packets()[first_packet:]
    bench.check_pass_lengths(frames, first_request)
    for position, frame in enumerate(frames):
        sums = expected_sums(frame, bench.gains_re, bench.gains_im, bench.slopes)
        # A frame without enabled beams in the build sends no data beat
        beats = next(passes, []) if frame.enable else []
        bench.check_beats(frame, sums, beats)
        bench.check_packet(frame, sums, packets[position], first_request + position)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_random_4bit(dut):
    """Two queued 4-bit frames, both banks, Walsh with blanking, absent antennas
    including the first and the last."""
    bench = Bench(dut, suite_seed(1))
    await bench.start(compute=(192, 224, 16))
    bench.ready_chance = 0.5

    async def body():
        await bench.write_weights(0)
        await bench.write_weights(1)
        rng = bench.rng
        frames = [
            # The first and last antenna absent: the first word of each chunk
            # loads zero into its set, and the last still ends the chunk
            bench.random_frame(0, 2, bank=0, walsh=(1, 3, 1, 0xFFF0),
                               mask=random_mask(rng, bench.num_ant, 5) & ~1 & ~(1 << (bench.num_ant - 1))),
            bench.random_frame(0, 4, bank=1, walsh=(1, 0, 0, 0x1234), enable=0xB,
                               mask=random_mask(rng, bench.num_ant, 3)),
        ]
        await run_frames(bench, frames, 2 * 11000)

    await watchdog(body(), 200000)


@cocotb.test()
async def test_random_8bit(dut):
    """An 8-bit frame over two slots, beams 0 and 2, compute reading every cycle."""
    bench = Bench(dut, suite_seed(2))
    await bench.start(compute=(256, 256, 32))

    async def body():
        await bench.write_weights(1)
        frame = bench.random_frame(1, 5, 1, bank=1, enable=0x5, walsh=(1, 1, 1, 0xFF80),
                                   mask=random_mask(bench.rng, bench.num_ant, 4) & ~1)
        await run_frames(bench, [frame], 12000)

    await watchdog(body(), 200000)


@cocotb.test()
async def test_extremes(dut):
    """Samples of -8 and -128 with the largest weights, negated by Walsh, with
    saturation and the smallest and largest shifts."""
    bench = Bench(dut, suite_seed(3))
    await bench.start(compute=(256, 256, 16))

    async def body():
        num_ant = bench.num_ant
        bench.gains_re[0] = -128
        bench.gains_im[0] = -128
        bench.slopes[0] = 0
        bench.slopes[0, 1] = 1 << 10
        await bench.write_weights(0)
        shape = (num_ant, CHANNELS, TIMES, 2)
        frames = []
        for width, limit, slots in ((0, 8, (0, 0)), (1, 128, (3, 1))):
            samples = (np.full(shape, -limit), np.full(shape, -limit))
            # Half the antennas on Walsh function 1, negative on odd steps
            indices = [antenna % 2 for antenna in range(num_ant)]
            frames.append(Frame(bench.rng, num_ant, width, slots[0], slots[1], t=7, group=3,
                                shifts=(0, 15, 8, 12), walsh=(1, 0, 0, 0), indices=indices,
                                samples=samples))
        await run_frames(bench, frames, 20000)

    await watchdog(body(), 300000)


@cocotb.test()
async def test_high_beams(dut):
    """Frames that enable only beams 2 and 3, then beam 1 alone. A build with
    two beams sends the first as a header and a trailer and releases its slot
    at the grant."""
    bench = Bench(dut, suite_seed(6))
    await bench.start(compute=(192, 224, 16))

    async def body():
        await bench.write_weights(0)
        frames = [bench.random_frame(0, 3, enable=0xC), bench.random_frame(0, 4, enable=0x2)]
        await run_frames(bench, frames, 2 * 11000)

    await watchdog(body(), 200000)


@cocotb.test()
async def test_drop_when_held(dut):
    """With the sink held, six frames are handed off back to back, two packets
    fill the FIFO and the four later frames are dropped at their pass starts,
    released at once and counted. A seventh frame wraps the queue pointers."""
    bench = Bench(dut, suite_seed(4))
    await bench.start(compute=(192, 192, 16))
    bench.ready_chance = 0.0

    async def body():
        await bench.write_weights(0)
        frames = [bench.random_frame(0, slot) for slot in range(6)]
        # The dropped frames read nothing, so only the two sent are loaded
        for frame in frames[:2]:
            await bench.load(frame)
        for frame in frames:
            await bench.handoff(frame)
        await bench.wait_until(lambda: len(bench.dones) >= 6, 3 * 6000, "six releases")
        assert bench.grants == 2 and bench.drops == 4, f"{bench.grants} grants, {bench.drops} drops"
        assert bench.drop_events == 4, f"{bench.drop_events} drop events"
        for position in range(2, 6):
            # A dropped frame is released within a few cycles of its pass start
            cycle, slot, _, _ = bench.dones[position]
            assert cycle - bench.requests[position] <= 8, f"frame {position} not released at once"
            assert slot == frames[position].slot, f"frame {position} released slot {slot}"
        assert len(bench.beats_of_passes()) == 2

        bench.ready_chance = 1.0
        await bench.wait_until(lambda: len(bench.packets()) >= 2, 2000, "held packets")
        later = bench.random_frame(0, 2)
        await bench.load(later)
        await bench.handoff(later)
        await bench.wait_until(lambda: len(bench.packets()) >= 3, 6000, "packet after the drops")
        # The packet event follows its last beat by a register
        for _ in range(4):
            await FallingEdge(dut.clk)
        packets = bench.packets()
        passes = bench.beats_of_passes()
        for position, (frame, sequence) in enumerate(((frames[0], 0), (frames[1], 1), (later, 6))):
            sums = expected_sums(frame, bench.gains_re, bench.gains_im, bench.slopes)
            bench.check_beats(frame, sums, passes[position])
            bench.check_packet(frame, sums, packets[position], sequence)
        assert bench.packet_events == 3, f"{bench.packet_events} packet events"
        bench.check_pass_lengths([later], 6)

    await watchdog(body(), 200000)


@cocotb.test()
async def test_reset_mid_pass(dut):
    """Reset in the middle of a pass abandons it, and a frame handed off in
    the first cycle after reset gives a correct packet."""
    bench = Bench(dut, suite_seed(5))
    await bench.start(compute=(192, 224, 16))

    async def body():
        await bench.write_weights(0)
        first = bench.random_frame(0, 1)
        second = bench.random_frame(0, 3, walsh=(1, 8, 255, 0x00FF),
                                    mask=random_mask(bench.rng, bench.num_ant, 2))
        await bench.load(first)
        await bench.load(second)
        await bench.handoff(first)
        await bench.wait_until(lambda: len(bench.beats) >= 6, 4000, "beats of the first pass")

        await bench.reset((192, 224, 16))
        dones = len(bench.dones)
        beats = len(bench.beats)
        stream = len(bench.stream)
        await bench.handoff(second)
        await bench.wait_until(lambda: len(bench.dones) > dones, 6000, "release after reset")
        await bench.wait_until(lambda: len(bench.stream) >= stream + 2 + 4 * BEATS_PER_BEAM, 2000,
                               "packet after reset")
        sums = expected_sums(second, bench.gains_re, bench.gains_im, bench.slopes)
        bench.check_beats(second, sums, bench.beats[beats:])
        cut = bench.stream[stream:]
        # Beats of the abandoned packet never appear after the reset
        assert field(cut[0][0], *HEADER["magic"]) == BEAM_MAGIC, "stream after reset starts mid-packet"
        bench.check_packet(second, sums, cut, 0)

    await watchdog(body(), 200000)
