# ============================================================================
# test_hx_tpg.py : test pattern source with its registers
# ============================================================================
"""hx_tpg driven through the registers of hx_csr.

Expected packets come from the reference below, written from the interface
specification (sections 3.1, 3.2 and 5.6), never from the design.
"""
import pathlib
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from cocotbext.axi.constants import AxiResp

ROOT = pathlib.Path(__file__).resolve().parents[2]

SUITES = [
    {
        "name": f"tpg_{build}",
        "toplevel": "hx_tpg_harness",
        "sources": ["rtl/hx_csr_rules.v", "rtl/hx_csr_window.v", "rtl/hx_csr.v", "rtl/hx_tpg.v", "dv/tests/hx_tpg_harness.v"],
        "includes": ["rtl"],
        "defines": {f"HX_BUILD_{build.upper()}": 1},
        "parameters": {},
        "checkers": True,
        "timeout_s": 600,
        "units": ["hx_tpg"],
    }
    for build in ("large", "small")
]

WATCHDOG_CYCLES = 400_000


# ----------------------------------------------------------------------------
# Reference packets
# ----------------------------------------------------------------------------
MASK32 = 0xFFFF_FFFF
GOLDEN = 0x9E37_79B9
LANES = 16
IN_MAGIC = 0x4858_4E47
PAYLOAD_BEATS = {0: 32, 1: 64}
PAYLOAD_BYTES = {0: 2048, 1: 4096}
J_POWERS = [(1, 0), (0, 1), (-1, 0), (0, -1)]


def xorshift32(x):
    x ^= (x << 13) & MASK32
    x ^= x >> 17
    x ^= (x << 5) & MASK32
    return x


def lane_seeds(seed, t, group, antenna, pattern):
    base = seed ^ t ^ (group << 16) ^ ((antenna << 8) if pattern else 0)
    return [((base ^ (((j + 1) * GOLDEN) & MASK32)) | 1) & MASK32 for j in range(LANES)]


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def header(t, group, antenna, width):
    return (IN_MAGIC | (1 << 32) | (width << 40) | (antenna << 48) | (group << 64)
            | (PAYLOAD_BYTES[width] << 80) | ((t & MASK32) << 96))


def source_pairs(raw, width):
    """(re, im) of every sample of one beat in byte order, negative limit raised."""
    if width == 0:
        pairs = [(signed(b >> 4, 4), signed(b & 0xF, 4)) for b in raw]
        low = -7
    else:
        pairs = [(signed(raw[2 * k], 8), signed(raw[2 * k + 1], 8)) for k in range(len(raw) // 2)]
        low = -127
    return [(max(re, low), max(im, low)) for re, im in pairs]


def times_j(pair, power):
    re, im = pair
    c, d = J_POWERS[power % 4]
    return (re * c - im * d, re * d + im * c)


def pack(pairs, width):
    out = bytearray()
    for re, im in pairs:
        if width == 0:
            out.append(((re & 0xF) << 4) | (im & 0xF))
        else:
            out += bytes([re & 0xFF, im & 0xFF])
    return bytes(out)


def ref_packet(seed, t, group, antenna, pattern, width):
    """Beats of pattern packet (t, g, a) as integers, header first."""
    lanes = lane_seeds(seed, t & MASK32, group, antenna, pattern)
    beats = [header(t, group, antenna, width)]
    for _ in range(PAYLOAD_BEATS[width]):
        raw = b"".join(x.to_bytes(4, "little") for x in lanes)
        pairs = source_pairs(raw, width)
        if not pattern:
            pairs = [times_j(p, antenna) for p in pairs]
        beats.append(int.from_bytes(pack(pairs, width), "little"))
        lanes = [xorshift32(x) for x in lanes]
    return beats


# Walsh functions of order 128 in natural order, built by Sylvester's
# construction rather than the parity rule (section 6.3)
HADAMARD = np.array([[1]], dtype=np.int64)
for _ in range(7):
    HADAMARD = np.kron(HADAMARD, np.array([[1, 1], [1, -1]], dtype=np.int64))


def walsh_signs(walsh, antenna, t):
    """Sign of times 0 to 255 of frame t for antenna a, or None when off."""
    if walsh is None or not walsh["enable"]:
        return None
    k = np.arange(256)
    phase = (256 * t + k + walsh["offset"]) % 2 ** 16
    step = (phase >> walsh["step"]) % 128
    return HADAMARD[walsh["index"][antenna], step]


def ref_packet_walsh(seed, t, group, antenna, pattern, width, walsh):
    """ref_packet with every sample at time k negated on a negative Walsh step."""
    beats = ref_packet(seed, t, group, antenna, pattern, width)
    signs = walsh_signs(walsh, antenna, t & MASK32)
    if signs is None:
        return beats
    out = [beats[0]]
    per_channel = 8 if width == 0 else 16
    for b, value in enumerate(beats[1:]):
        pairs = source_pairs_raw(value.to_bytes(64, "little"), width)
        first = (32 if width == 0 else 16) * (b % per_channel)
        turned = [(re * signs[first + i // 2], im * signs[first + i // 2]) for i, (re, im) in enumerate(pairs)]
        out.append(int.from_bytes(pack(turned, width), "little"))
    return out


def source_pairs_raw(raw, width):
    """(re, im) of every sample of one beat in byte order, as sent."""
    if width == 0:
        return [(signed(b >> 4, 4), signed(b & 0xF, 4)) for b in raw]
    return [(signed(raw[2 * k], 8), signed(raw[2 * k + 1], 8)) for k in range(len(raw) // 2)]


def frame_order(groups, antennas):
    return [(g, a) for g in range(groups) for a in sorted(antennas)]


def payload_samples(beats, width):
    """Complex samples [channel, time, polarization] of a payload (section 3.2)."""
    data = np.zeros((4, 256, 2), dtype=np.complex128)
    per_channel = 8 if width == 0 else 16
    for b, value in enumerate(beats):
        raw = value.to_bytes(64, "little")
        channel = b // per_channel
        if width == 0:
            first = 32 * (b % per_channel)
            for k, byte in enumerate(raw):
                data[channel, first + k // 2, k % 2] = complex(signed(byte >> 4, 4), signed(byte & 0xF, 4))
        else:
            first = 16 * (b % per_channel)
            for m in range(16):
                for pol in range(2):
                    data[channel, first + m, pol] = complex(
                        signed(raw[4 * m + 2 * pol], 8), signed(raw[4 * m + 2 * pol + 1], 8))
    return data


# ----------------------------------------------------------------------------
# Environment
# ----------------------------------------------------------------------------
def load_regmap():
    regs = {}
    for line in (ROOT / "sw" / "regmap.tsv").read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, offset, _access, _reset, _fields, _desc = line.split("\t")
        regs[name] = int(offset, 16)
    return regs


REGS = load_regmap()


class Packet:
    def __init__(self, cycle):
        self.cycle = cycle
        self.beats = []
        self.last_cycle = None


class Env:
    def __init__(self, dut):
        self.dut = dut
        self.num_ant = int(dut.NUM_ANT.value)
        self.cycle = 0
        self.packets = []
        self.open_packet = None
        self.run_rises = []
        self.run_falls = []
        self.write_effects = []
        self.quiet_errors = []
        self.aw_cycle = None
        self.w_cycle = None
        dut.rst.value = 0
        dut.stop_done.value = 0
        dut.m_axis_tready.value = 1
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tlast.value = 0
        dut.s_axis_tkeep.value = (1 << 64) - 1
        dut.s_axis_tdata.value = 0
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst)
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._watchdog())

    async def _watchdog(self):
        await ClockCycles(self.dut.clk, WATCHDOG_CYCLES)
        raise AssertionError("cycle watchdog expired")

    async def _monitor(self):
        dut = self.dut
        running = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if dut.rst.value == 1:
                if dut.m_axis_tvalid.value != 0 or dut.s_axis_tready.value != 0:
                    self.quiet_errors.append(self.cycle)
                self.open_packet = None
                running = 0
                continue
            now = int(dut.running.value)
            if now != running:
                (self.run_rises if now else self.run_falls).append(self.cycle)
                running = now
            # A write takes effect in the cycle after both halves are accepted
            if dut.s_axil_awvalid.value == 1 and dut.s_axil_awready.value == 1:
                self.aw_cycle = self.cycle
            if dut.s_axil_wvalid.value == 1 and dut.s_axil_wready.value == 1:
                self.w_cycle = self.cycle
            if self.aw_cycle is not None and self.w_cycle is not None:
                self.write_effects.append(max(self.aw_cycle, self.w_cycle) + 1)
                self.aw_cycle = self.w_cycle = None
            if dut.m_axis_tvalid.value == 1 and dut.m_axis_tready.value == 1:
                if self.open_packet is None:
                    self.open_packet = Packet(self.cycle)
                    self.packets.append(self.open_packet)
                assert int(dut.m_axis_tkeep.value) == (1 << 64) - 1, f"cycle {self.cycle}: tkeep"
                self.open_packet.beats.append(int(dut.m_axis_tdata.value))
                if dut.m_axis_tlast.value == 1:
                    self.open_packet.last_cycle = self.cycle
                    self.open_packet = None

    async def write(self, name, value):
        result = await self.axil.write(REGS[name], (value & MASK32).to_bytes(4, "little"))
        return result.resp

    async def read(self, name):
        return await self.axil.read_dword(REGS[name])

    async def setup(self, enable=1, pattern=0, width=0, groups=1, period=12288, seed=0x12345678,
                    t0=0, antennas=None):
        antennas = range(self.num_ant) if antennas is None else antennas
        mask = sum(1 << a for a in antennas)
        ctrl = enable | (pattern << 1) | (width << 2) | (groups << 16)
        for name, value in (("TPG_CTRL", ctrl), ("TPG_PERIOD", period), ("TPG_SEED", seed),
                            ("TPG_T0", t0), ("TPG_ANT_LO", mask & MASK32),
                            ("TPG_ANT_HI", mask >> 32)):
            assert await self.write(name, value) == AxiResp.OKAY, name

    async def set_walsh(self, walsh):
        """Walsh shadow registers: ENABLE, STEP, BLANK, OFFSET and the indices."""
        ctrl = walsh["enable"] | (walsh["step"] << 4) | (walsh["blank"] << 8)
        assert await self.write("WALSH_CTRL", ctrl) == AxiResp.OKAY
        assert await self.write("WALSH_OFFSET", walsh["offset"]) == AxiResp.OKAY
        index = walsh["index"]
        for word in range(self.num_ant // 4):
            value = sum(index[4 * word + j] << (8 * j) for j in range(4))
            assert await self.write(f"WALSH_INDEX{word}", value) == AxiResp.OKAY

    async def start(self):
        """START; returns the cycle in which the write takes effect."""
        count = len(self.write_effects)
        await self.write("CTRL", 0x1)
        await RisingEdge(self.dut.clk)
        return self.write_effects[count]

    async def stop(self):
        count = len(self.write_effects)
        await self.write("CTRL", 0x2)
        await RisingEdge(self.dut.clk)
        return self.write_effects[count]

    async def finish_stop(self):
        await ClockCycles(self.dut.clk, 80)
        self.dut.stop_done.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.stop_done.value = 0
        await ClockCycles(self.dut.clk, 2)
        assert (await self.read("STATUS")) & 0x3 == 0

    async def reset(self, cycles=4):
        self.dut.rst.value = 1
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst.value = 0
        await RisingEdge(self.dut.clk)

    async def wait_packets(self, count, limit=200_000):
        for _ in range(limit):
            if len(self.packets) >= count and self.packets[count - 1].last_cycle is not None:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"only {len(self.packets)} of {count} packets arrived")


def expected_stream(cfg, frames):
    """(t, g, a, beats) of every packet of the first frames after a start."""
    out = []
    for f in range(frames):
        t = (cfg["t0"] + f) & MASK32
        for g, a in frame_order(cfg["groups"], cfg["antennas"]):
            out.append((t, g, a, ref_packet_walsh(cfg["seed"], t, g, a, cfg["pattern"], cfg["width"],
                                                  cfg.get("walsh"))))
    return out


def check_packets(got, expected, label):
    assert len(got) >= len(expected), f"{label}: {len(got)} packets, expected {len(expected)}"
    for index, ((t, g, a, beats), packet) in enumerate(zip(expected, got)):
        assert len(packet.beats) == len(beats), f"{label}: packet {index} has {len(packet.beats)} beats"
        for b, (want, have) in enumerate(zip(beats, packet.beats)):
            assert want == have, (f"{label}: packet {index} (t {t}, g {g}, a {a}) beat {b}: "
                                  f"{have:#0130x} expected {want:#0130x}")


def check_pacing(packets, cfg, frames, start_effect, label):
    """Section 5.6: frame 0 in the fourth cycle after the START takes effect,
    packets of a frame back to back, frames TPG_PERIOD apart or later."""
    per_frame = cfg["groups"] * len(cfg["antennas"])
    period = cfg["period"]
    due = start_effect + 4
    for f in range(frames):
        first = packets[f * per_frame]
        if f > 0:
            previous = packets[f * per_frame - 1]
            due = max(packets[(f - 1) * per_frame].cycle + period, previous.last_cycle + 1)
        assert first.cycle == due, f"{label}: frame {f} starts in cycle {first.cycle}, expected {due}"
        for k in range(1, per_frame):
            packet = packets[f * per_frame + k]
            before = packets[f * per_frame + k - 1]
            assert packet.cycle == before.last_cycle + 1, f"{label}: frame {f} packet {k} not back to back"


def config(env, **kwargs):
    cfg = dict(pattern=0, width=0, groups=1, period=12288, seed=0x12345678, t0=0,
               antennas=list(range(env.num_ant)))
    cfg.update(kwargs)
    return cfg


async def run_frames(env, cfg, frames, label):
    await env.setup(pattern=cfg["pattern"], width=cfg["width"], groups=cfg["groups"],
                    period=cfg["period"], seed=cfg["seed"], t0=cfg["t0"], antennas=cfg["antennas"])
    first = len(env.packets)
    effect = await env.start()
    count = frames * cfg["groups"] * len(cfg["antennas"])
    await env.wait_packets(first + count)
    got = env.packets[first:first + count]
    check_packets(got, expected_stream(cfg, frames), label)
    check_pacing(got, cfg, frames, effect, label)
    await env.stop()
    await env.finish_stop()
    return got


def spread_antennas(num_ant):
    """Antennas with every value of a mod 4, a gap, and the highest antenna."""
    return [0, 1, 2, 3, 5, 10, num_ant - 1]


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def patterns_bit_exact(dut):
    """Both patterns at both widths, bit-exact, with the quarter-turn property."""
    env = Env(dut)
    await env.reset()
    antennas = spread_antennas(env.num_ant)
    for pattern in (0, 1):
        for width in (0, 1):
            beats = PAYLOAD_BEATS[width] + 1
            cfg = config(env, pattern=pattern, width=width, groups=2, seed=0x9E01_0000 + 17 * width + pattern,
                         t0=0xFFFF_FFFF, antennas=antennas, period=2 * len(antennas) * beats + 13)
            label = f"pattern {pattern} width {width}"
            got = await run_frames(env, cfg, 2, label)
            if pattern == 0:
                # V(a,p; b,q) = j^((a-b) mod 4) times the common correlation of p and q
                per_group = len(antennas)
                x = np.array([payload_samples(p.beats[1:], width) for p in got[:per_group]])
                common = payload_samples(ref_packet(cfg["seed"], cfg["t0"], 0, 0, 0, width)[1:], width)
                base = np.einsum("ctp,ctq->cpq", common, common.conj())
                vis = np.einsum("actp,bctq->abcpq", x, x.conj())
                for i, a in enumerate(antennas):
                    for k, b in enumerate(antennas):
                        want = (1j ** ((a - b) % 4)) * base
                        assert np.array_equal(vis[i, k], np.round(want)), f"{label}: visibility {a},{b}"
            else:
                # Independent sources differ between antennas
                assert got[0].beats[1:] != got[1].beats[1:], f"{label}: antennas share a source"


@cocotb.test()
async def pacing(dut):
    """Frames TPG_PERIOD apart, back to back when the period is shorter than a frame."""
    env = Env(dut)
    await env.reset()
    antennas = [1, 2]
    frame_cycles = 2 * len(antennas) * 33
    for period in (0, 1, frame_cycles - 1, frame_cycles, frame_cycles + 1, frame_cycles + 57):
        cfg = config(env, groups=2, antennas=antennas, period=period, t0=100 + period, seed=period)
        await run_frames(env, cfg, 4, f"period {period}")
    # 8-bit frames at a period shorter than the frame
    cfg = config(env, width=1, groups=1, antennas=[0, 7], period=100, t0=5)
    await run_frames(env, cfg, 3, "8-bit period 100")


@cocotb.test()
async def antenna_enables(dut):
    """Only antennas enabled in TPG_ANT send, and nothing without antennas or groups."""
    env = Env(dut)
    await env.reset()
    rng = random.Random(3)
    top = env.num_ant - 1
    for antennas in ([top], [0], sorted(rng.sample(range(env.num_ant), 5))):
        cfg = config(env, groups=3, antennas=antennas, period=400 * len(antennas), t0=rng.getrandbits(32),
                     seed=rng.getrandbits(32), pattern=rng.randrange(2))
        await run_frames(env, cfg, 2, f"antennas {antennas}")
    if env.num_ant > 32:
        cfg = config(env, groups=1, antennas=[32, 33, 62, 63], period=300, t0=7)
        await run_frames(env, cfg, 2, "upper antennas")
    # No antenna, then no group: nothing is sent
    for groups, antennas in ((2, []), (0, [0, 1])):
        await env.setup(groups=groups, antennas=antennas, period=50)
        before = len(env.packets)
        await env.start()
        await ClockCycles(dut.clk, 600)
        assert len(env.packets) == before, f"groups {groups} antennas {antennas}: packets sent"
        await env.stop()
        await env.finish_stop()


async def drive_external(dut, packets, gap_rng=None, abandon_at=None):
    """Drive packets on s_axis; returns the beats that were accepted."""
    sent = []
    for beats in packets:
        for b, value in enumerate(beats):
            dut.s_axis_tdata.value = value
            dut.s_axis_tlast.value = int(b == len(beats) - 1)
            dut.s_axis_tvalid.value = 1
            while True:
                await RisingEdge(dut.clk)
                if dut.s_axis_tready.value == 1:
                    break
            sent.append((value, int(b == len(beats) - 1)))
            if gap_rng is not None and gap_rng.random() < 0.3:
                dut.s_axis_tvalid.value = 0
                await ClockCycles(dut.clk, gap_rng.randint(1, 3))
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tlast.value = 0
    return sent


@cocotb.test()
async def external_discarded(dut):
    """External packets pass unchanged when disabled and are discarded and counted when enabled."""
    env = Env(dut)
    await env.reset()
    rng = random.Random(8)
    external = [[rng.getrandbits(512) for _ in range(rng.randint(1, 6))] for _ in range(7)]

    # Disabled: ingest sees s_axis unchanged
    await env.setup(enable=0)
    before = len(env.packets)
    await drive_external(dut, external, gap_rng=rng)
    await ClockCycles(dut.clk, 4)
    got = env.packets[before:]
    assert [p.beats for p in got] == external, "pass-through changed the packets"
    assert await env.read("COUNT_EXT_DISCARDED") == 0

    # Enabled while stopped: every packet discarded, counted at its tlast beat
    await env.setup(enable=1, groups=1, antennas=[0, 1], period=300)
    await ClockCycles(dut.clk, 2)
    before = len(env.packets)
    await drive_external(dut, external, gap_rng=rng)
    await ClockCycles(dut.clk, 4)
    assert len(env.packets) == before, "external packet reached ingest"
    assert await env.read("COUNT_EXT_DISCARDED") == len(external)

    # Enabled and running: only pattern packets reach ingest
    cfg = config(env, groups=1, antennas=[0, 1], period=300, t0=9)
    await env.setup(groups=1, antennas=[0, 1], period=300, t0=9)
    first = len(env.packets)
    await env.start()
    more = [[rng.getrandbits(512) for _ in range(rng.randint(1, 40))] for _ in range(20)]
    await drive_external(dut, more, gap_rng=rng)
    await env.wait_packets(first + 8)
    check_packets(env.packets[first:first + 8], expected_stream(cfg, 4), "with external traffic")
    assert await env.read("COUNT_EXT_DISCARDED") == len(external) + len(more)
    # A tlast without valid is not a packet end
    dut.s_axis_tlast.value = 1
    await ClockCycles(dut.clk, 5)
    dut.s_axis_tlast.value = 0
    assert await env.read("COUNT_EXT_DISCARDED") == len(external) + len(more)
    await env.stop()
    await env.finish_stop()


@cocotb.test()
async def stop_completes_packet(dut):
    """A STOP lets the packet in progress finish and no header follows the STOP's cycle."""
    env = Env(dut)
    await env.reset()
    antennas = [2, 3]
    cfg = config(env, groups=1, antennas=antennas, period=0, t0=40)
    per_packet = 33
    cases = set()
    for delay in range(per_packet + 4):
        await env.setup(groups=1, antennas=antennas, period=0, t0=40)
        first = len(env.packets)
        effect = await env.start()
        await ClockCycles(dut.clk, 20 + delay)
        stop_effect = await env.stop()
        await ClockCycles(dut.clk, 100)
        got = env.packets[first:]
        # Every header up to the STOP's cycle, none after
        schedule = [effect + 4 + per_packet * k for k in range(50)]
        expected_count = sum(1 for cycle in schedule if cycle <= stop_effect)
        label = f"stop delay {delay}"
        assert len(got) == expected_count, f"{label}: {len(got)} packets, expected {expected_count}"
        check_packets(got, expected_stream(cfg, 20)[:expected_count], label)
        assert all(p.last_cycle is not None for p in got), f"{label}: packet cut"
        assert env.run_falls[-1] == stop_effect + 1, f"{label}: running fell in cycle {env.run_falls[-1]}"
        cases.add((stop_effect - effect - 4) % per_packet)
        await env.finish_stop()
    # The sweep must include a STOP in the cycle just before a header and in a header's cycle
    assert per_packet - 1 in cases and 0 in cases, f"stop offsets covered: {sorted(cases)}"
    # After a stop the next start begins again at frame 0
    await run_frames(env, cfg, 2, "restart")


@cocotb.test()
async def reset_mid_run(dut):
    """Reset in a pattern packet: quiet in reset, pass-through and idle after it until a START."""
    env = Env(dut)
    await env.reset()
    cfg = config(env, width=1, groups=1, antennas=[0, 1, 2], period=0, t0=3)
    await env.setup(width=1, groups=1, antennas=[0, 1, 2], period=0, t0=3)
    first = len(env.packets)
    await env.start()
    await ClockCycles(dut.clk, 100)
    assert env.open_packet is not None, "no pattern packet in progress at the reset"

    dut.rst.value = 1
    await ClockCycles(dut.clk, 3)
    # First cycle after reset: an external beat and a register read
    dut.rst.value = 0
    value = 0x5A5A_0000_1234
    dut.s_axis_tdata.value = value
    dut.s_axis_tlast.value = 1
    dut.s_axis_tvalid.value = 1
    dut.s_axil_araddr.value = REGS["TPG_CTRL"]
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    before = len(env.packets)
    await ReadOnly()
    assert dut.s_axis_tready.value == 1, "s_axis_tready low in the first cycle after reset"
    assert dut.s_axil_arready.value == 1, "read refused in the first cycle after reset"
    await RisingEdge(dut.clk)
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tlast.value = 0
    dut.s_axil_arvalid.value = 0
    await ReadOnly()
    assert dut.s_axil_rvalid.value == 1 and int(dut.s_axil_rdata.value) == 0x0001_0000
    await RisingEdge(dut.clk)
    dut.s_axil_rready.value = 0
    env.axil.read_if.r_channel.clear()
    assert not env.quiet_errors, f"port active in reset, cycles {env.quiet_errors}"
    assert [p.beats for p in env.packets[before:]] == [[value]], "external beat not passed after reset"
    partial = env.packets[first:before]
    check_packets(partial[:-1], expected_stream(cfg, 1)[:len(partial) - 1], "before reset")

    # Idle until a START with ENABLE set
    await ClockCycles(dut.clk, 300)
    assert len(env.packets) == before + 1, "source sent after reset without a start"
    await env.setup(enable=1, width=1, groups=1, antennas=[0, 1, 2], period=0, t0=3)
    await ClockCycles(dut.clk, 300)
    assert len(env.packets) == before + 1, "source sent while stopped"
    await run_frames(env, cfg, 2, "after reset")


@cocotb.test()
async def registers(dut):
    """TPG registers: reset values, field masks, static writes refused while running."""
    env = Env(dut)
    await env.reset()
    lo = (1 << min(env.num_ant, 32)) - 1
    hi = (1 << (env.num_ant - 32)) - 1 if env.num_ant > 32 else 0
    resets = {"TPG_CTRL": 0x0001_0000, "TPG_PERIOD": 12288, "TPG_SEED": 0x1234_5678, "TPG_T0": 0,
              "TPG_ANT_LO": lo, "TPG_ANT_HI": hi}
    for name, value in resets.items():
        assert await env.read(name) == value, name
    masks = {"TPG_CTRL": 0x01FF_0007, "TPG_PERIOD": MASK32, "TPG_SEED": MASK32, "TPG_T0": MASK32,
             "TPG_ANT_LO": lo, "TPG_ANT_HI": hi}
    for name, mask in masks.items():
        assert await env.write(name, MASK32) == AxiResp.OKAY
        assert await env.read(name) == mask, name
    await env.setup(groups=1, antennas=[0], period=500)
    await env.start()
    for name in masks:
        before = await env.read(name)
        assert await env.write(name, before ^ 1) == AxiResp.SLVERR, name
        assert await env.read(name) == before, name
    await env.stop()
    await env.finish_stop()


@cocotb.test()
async def restart_during_packet(dut):
    """A START while the packet of the last run is still being completed starts frame 0 after it."""
    env = Env(dut)
    await env.reset()
    cfg = config(env, width=1, groups=1, antennas=[4, 9], period=0, t0=0x100)
    await env.setup(width=1, groups=1, antennas=[4, 9], period=0, t0=0x100)
    first = len(env.packets)
    await env.start()
    await ClockCycles(dut.clk, 70)
    assert env.open_packet is not None, "no packet in progress at the stop"
    stop_effect = await env.stop()
    dut.stop_done.value = 1
    await RisingEdge(dut.clk)
    dut.stop_done.value = 0
    restart = len(env.packets)
    start_effect = await env.start()
    in_progress = env.packets[restart - 1]
    assert in_progress.last_cycle is None or in_progress.last_cycle > start_effect, \
        "the packet ended before the START, so the case was not reached"
    await env.wait_packets(restart + 2)
    before = env.packets[first:restart]
    assert all(p.cycle <= stop_effect for p in before)
    check_packets(before, expected_stream(cfg, 2)[:len(before)], "before the stop")
    again = env.packets[restart:restart + 2]
    check_packets(again, expected_stream(cfg, 1), "after the restart")
    due = max(start_effect + 4, in_progress.last_cycle + 1)
    assert again[0].cycle == due, f"frame 0 in cycle {again[0].cycle}, expected {due}"
    await env.stop()
    await env.finish_stop()


# ----------------------------------------------------------------------------
# Walsh modulation (sections 5.6 and 6.3)
# ----------------------------------------------------------------------------
STATUS_REFUSED = 1 << 9


def walsh_setting(num_ant, rng, enable=1, step=0, blank=0, offset=0):
    index = [rng.getrandbits(7) for _ in range(num_ant)]
    index[0] = 0
    index[1] = 127
    return dict(enable=enable, step=step, blank=blank, offset=offset, index=index)


def negated_samples(cfg, frames):
    """Samples of the expected stream that the modulation negates."""
    count = 0
    for f in range(frames):
        t = (cfg["t0"] + f) & MASK32
        for a in cfg["antennas"]:
            signs = walsh_signs(cfg["walsh"], a, t)
            count += 0 if signs is None else int(np.sum(signs < 0))
    return count


@cocotb.test()
async def walsh_modulation(dut):
    """Samples negated on negative Walsh steps at several STEP, BLANK and OFFSET values, both
    widths and patterns, with phi wrapping inside a frame and between frames."""
    env = Env(dut)
    await env.reset()
    rng = random.Random(97)
    antennas = spread_antennas(env.num_ant)
    # (pattern, width, step, blank, offset, t0): t0 + 1 is a multiple of 256 in
    # every case, so phi wraps from one frame to the next
    cases = [
        (0, 0, 0, 0, 0x0080, 0x0000_00FF),
        (1, 0, 3, 7, 0xFFFF, 0x0000_01FF),
        (0, 1, 5, 1, 0x1234, 0xFFFF_FFFF),
        (1, 1, 8, 255, 0x7F80, 0x0000_02FF),
        (0, 0, 1, 1, 0xFFE1, 0x1234_56FF),
        (1, 0, 7, 0, 0x00C0, 0x0000_FFFF),
    ]
    for pattern, width, step, blank, offset, t0 in cases:
        label = f"pattern {pattern} width {width} step {step} offset {offset:#x}"
        walsh = walsh_setting(env.num_ant, rng, 1, step, blank, offset)
        await env.set_walsh(walsh)
        beats = PAYLOAD_BEATS[width] + 1
        cfg = config(env, pattern=pattern, width=width, groups=2, seed=rng.getrandbits(32), t0=t0,
                     antennas=antennas, period=2 * len(antennas) * beats + 5, walsh=walsh)
        assert negated_samples(cfg, 2) > 0, f"{label}: case negates nothing"
        got = await run_frames(env, cfg, 2, label)
        if pattern == 0:
            # Removing the modulation restores the quarter-turn correlations
            per_group = len(antennas)
            x = np.array([payload_samples(p.beats[1:], width) for p in got[:per_group]])
            for i, a in enumerate(antennas):
                x[i] *= walsh_signs(walsh, a, t0)[None, :, None]
            common = payload_samples(ref_packet(cfg["seed"], t0, 0, 0, 0, width)[1:], width)
            base = np.einsum("ctp,ctq->cpq", common, common.conj())
            vis = np.einsum("actp,bctq->abcpq", x, x.conj())
            for i, a in enumerate(antennas):
                for k, b in enumerate(antennas):
                    want = (1j ** ((a - b) % 4)) * base
                    assert np.array_equal(vis[i, k], np.round(want)), f"{label}: visibility {a},{b}"

    # ENABLE clear: no sample negated whatever the other fields hold
    walsh = walsh_setting(env.num_ant, rng, 0, 3, 7, 0x5555)
    await env.set_walsh(walsh)
    cfg = config(env, width=1, groups=1, antennas=antennas, t0=0xFF, period=0, walsh=None)
    await run_frames(env, cfg, 2, "walsh enable clear")


@cocotb.test()
async def walsh_start_values(dut):
    """The source keeps the Walsh values of the last START: a COMMIT changing them is refused,
    and a START during the last packet of a run sends that packet with the old values."""
    env = Env(dut)
    await env.reset()
    rng = random.Random(101)
    antennas = [4, 9]
    old = walsh_setting(env.num_ant, rng, 1, 0, 0, 0x00FE)
    old["index"][4] = 0x55
    old["index"][9] = 0x2A
    cfg = config(env, width=1, groups=1, antennas=antennas, period=0, t0=0x1FF, walsh=old)
    await env.set_walsh(old)
    await env.setup(width=1, groups=1, antennas=antennas, period=0, t0=0x1FF)
    first = len(env.packets)
    await env.start()

    # A Walsh change committed under the pattern source is refused (rule 10 of 5.3)
    word = sum(old["index"][4 + j] << (8 * j) for j in range(4))
    await env.write("WALSH_INDEX1", word ^ 0x11)
    await env.write("CTRL", 0x4)
    await ClockCycles(dut.clk, 4)
    assert (await env.read("STATUS")) & STATUS_REFUSED, "Walsh COMMIT under the pattern source accepted"
    await env.write("WALSH_INDEX1", word)
    await env.write("CTRL", 0x4)
    await ClockCycles(dut.clk, 4)
    assert not (await env.read("STATUS")) & STATUS_REFUSED, "COMMIT without a Walsh change refused"

    await env.wait_packets(first + 6)
    check_packets(env.packets[first:first + 6], expected_stream(cfg, 3), "across the commits")

    # New values written and a START while the old run's packet completes
    new = walsh_setting(env.num_ant, rng, 1, 2, 3, 0x0F00)
    new["index"][4] = 0x03
    new["index"][9] = 0x7C
    await env.set_walsh(new)
    while env.open_packet is None or len(env.open_packet.beats) < 20:
        await RisingEdge(dut.clk)
    stop_effect = await env.stop()
    dut.stop_done.value = 1
    await RisingEdge(dut.clk)
    dut.stop_done.value = 0
    restart = len(env.packets)
    start_effect = await env.start()
    in_progress = env.packets[restart - 1]
    assert in_progress.last_cycle is None or in_progress.last_cycle > start_effect, \
        "the packet ended before the START, so the case was not reached"
    await env.wait_packets(restart + 4)
    before = env.packets[first:restart]
    assert all(p.cycle <= stop_effect for p in before)
    check_packets(before, expected_stream(cfg, len(before) // 2 + 1)[:len(before)], "old run")
    cfg_new = dict(cfg, walsh=new)
    check_packets(env.packets[restart:restart + 4], expected_stream(cfg_new, 2), "new run")
    await env.stop()
    await env.finish_stop()
