# ============================================================================
# test_hx_ingest_sk.py : spectral-kurtosis pipeline against NumPy
# ============================================================================

import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import sk_support as sk  # noqa: E402
from hx_model import CHANNELS, POLS, SK_LATENCY, SK_THRESH_MAX, sk_verdict  # noqa: E402
from hx_packets import BEAT_BYTES, DEFS, PAYLOAD_BEATS, payload_bytes  # noqa: E402

SUITES = [
    {
        "name": "ingest_sk",
        "toplevel": "hx_ingest_sk",
        "sources": ["rtl/hx_ingest_sk.v"],
        "includes": ["rtl"],
        "defines": {"HX_BUILD_SMALL": 1},
        "parameters": {},
        "checkers": True,
        "timeout_s": 600,
        "units": ["hx_ingest_sk"],
        "cost_s": 15,
    },
]

CLOCK_NS = 2
RESET_CYCLES = 4
DRAIN_CYCLES = SK_LATENCY + 16
BEATS_PER_CHANNEL = {4: DEFS["HX_BEATS4_PER_CH"], 8: DEFS["HX_BEATS8_PER_CH"]}
WIDE = {4: 0, 8: 1}
DATA_MASK = (1 << DEFS["HX_AXIS_W"]) - 1
SIGMA = {4: 2.0, 8: 30.0}
DEFAULT_WINDOW = (DEFS["HX_SK_LOWER_RESET"], DEFS["HX_SK_UPPER_RESET"])
EDGE_THRESHOLDS = (0x1800, 0x2000, 0x2800, 0x3C00)


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
@dataclass
class Packet:
    """One packet's payload beats as hx_ingest would write them."""
    name: str
    samples: object
    bits: int
    lower: int
    upper: int
    judge: int = 1
    sent: int = None
    end: bool = True
    gaps: dict = field(default_factory=dict)
    end_cycle: int = None

    def __post_init__(self):
        if self.sent is None:
            self.sent = PAYLOAD_BEATS[self.bits]

    def beats(self):
        data = payload_bytes(self.samples, self.bits)
        return [int.from_bytes(data[i:i + BEAT_BYTES], "little") for i in range(0, len(data), BEAT_BYTES)]

    def expected(self):
        return sk_verdict(self.samples, self.lower, self.upper, judged=bool(self.judge))


@dataclass
class Idle:
    cycles: int


@dataclass
class Reset:
    cycles: int


def noise(rng, bits):
    return sk.gaussian(rng, bits, SIGMA[bits])


def junk(rng):
    """Random values for inputs that are don't care while beat_valid is low."""
    return {
        "beat_data": int.from_bytes(rng.bytes(BEAT_BYTES), "little"),
        "beat_index": int(rng.integers(64)),
        "beat_wide": int(rng.integers(2)),
        "beat_end": int(rng.integers(2)),
        "judge": int(rng.integers(2)),
        "lower": int(rng.integers(SK_THRESH_MAX + 1)),
        "upper": int(rng.integers(SK_THRESH_MAX + 1)),
    }


def schedule(items, rng):
    """Per-cycle (rst_n, inputs, packet ending in that cycle) of a list of items."""
    cycles = []
    for item in items:
        if isinstance(item, Idle):
            for _ in range(item.cycles):
                cycles.append((1, dict(junk(rng), beat_valid=0), None))
            continue
        if isinstance(item, Reset):
            for _ in range(item.cycles):
                cycles.append((0, dict(junk(rng), beat_valid=0), None))
            continue
        words = item.beats()
        for index in range(item.sent):
            for _ in range(item.gaps.get(index, 0)):
                cycles.append((1, dict(junk(rng), beat_valid=0), None))
            last = item.end and index == item.sent - 1
            inputs = {
                "beat_valid": 1,
                "beat_data": words[index],
                "beat_index": index,
                "beat_wide": WIDE[item.bits],
                "beat_end": int(last),
                "judge": item.judge,
                "lower": item.lower,
                "upper": item.upper,
            }
            cycles.append((1, inputs, item if last else None))
    return cycles


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.errors = []
        self.verdicts = 0
        self.outcomes = {True: 0, False: 0}

        # Units inside the block take the active-high registered reset copy
        self.active_high = hasattr(dut, "rst")
        self.reset = dut.rst if self.active_high else dut.rst_n
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)

    def drive(self, rst_n, inputs):
        self.reset.value = 1 - rst_n if self.active_high else rst_n
        for name, value in inputs.items():
            getattr(self.dut, name).value = value

    def read(self):
        dut = self.dut
        return (int(dut.verdict_valid.value), int(dut.verdict_pass.value), int(dut.verdict_low.value),
                int(dut.verdict_high.value), int(dut.verdict_zero.value))

    def error(self, text):
        if len(self.errors) < 40:
            self.dut._log.error(text)
        self.errors.append(text)

    async def run(self, items):
        """Drive the items after a reset and check every cycle's verdict outputs."""
        cycles = schedule([Reset(RESET_CYCLES)] + items + [Idle(DRAIN_CYCLES)], self.rng)
        due = {}
        previous_reset = False
        for number, (rst_n, inputs, ending) in enumerate(cycles):
            await FallingEdge(self.dut.clk)
            self.drive(rst_n, inputs)
            valid, passed, low, high, zero = self.read()

            # Outputs read here are those of the edge before this cycle, so the
            # first cycle of a reset still shows a verdict written before it
            if not rst_n:
                if previous_reset and valid:
                    self.error(f"cycle {number}: verdict_valid high in reset")
                first_of_reset = not previous_reset
                previous_reset = True
                due = {}
                if first_of_reset:
                    continue
            previous_reset = not rst_n
            expected = due.pop(number, None)
            if expected is None and valid:
                self.error(f"cycle {number}: verdict_valid high with no verdict due")
            elif expected is not None:
                self.check(number, expected, valid, passed, low, high, zero)
            if ending is not None and rst_n:
                ending.end_cycle = number
                due[number + SK_LATENCY] = ending
        for number, packet in due.items():
            self.error(f"{packet.name}: verdict due in cycle {number} after the end of the run")

    def check(self, number, packet, valid, passed, low, high, zero):
        self.verdicts += 1
        want = packet.expected()
        self.outcomes[want.passed] += 1
        seen = (valid, passed, low, high, zero)
        wanted = (1, int(want.passed), want.low, want.high, want.zero)
        if seen != wanted:
            names = ("valid", "pass", "low", "high", "zero")
            diff = ", ".join(f"{n} {s:#x} expected {w:#x}" for n, s, w in zip(names, seen, wanted) if s != w)
            self.error(f"{packet.name} ({packet.bits}-bit, judge {packet.judge}, L {packet.lower:#06x}, "
                       f"U {packet.upper:#06x}, beat_end in cycle {packet.end_cycle}), cycle {number}: {diff}")

    def finish(self, minimum):
        self.dut._log.info(f"{self.verdicts} verdicts checked, {self.outcomes[True]} pass and "
                           f"{self.outcomes[False]} fail")
        assert self.verdicts >= minimum, f"{self.verdicts} verdicts checked, expected at least {minimum}"
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


def back_to_back(items):
    """Items with the one idle cycle of a header beat between packets."""
    out = []
    for item in items:
        out += [item, Idle(1)]
    return out


def count_ends(items):
    return sum(1 for item in items if isinstance(item, Packet) and item.end)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_quiet(dut):
    """Nothing but junk on the inputs: no verdict in or after reset."""
    bench = Bench(dut, 1)
    await bench.run([Idle(200), Reset(3), Idle(100)])
    bench.finish(0)


@cocotb.test()
async def test_noise_sets(dut):
    """Quantized Gaussian sets in a window with margin, and uniform sets in the reset window."""
    bench = Bench(dut, 2)
    rng = bench.rng
    items = []
    for bits in (4, 8):
        payloads = [noise(rng, bits) for _ in range(12)]
        lower, upper = sk.passing_window(payloads)
        for number, samples in enumerate(payloads):
            items.append(Packet(f"noise{bits} {number}", samples, bits, lower, upper))
        for number in range(6):
            items.append(Packet(f"uniform{bits} {number}", sk.uniform(rng, bits), bits, *DEFAULT_WINDOW))
        for number in range(4):
            samples = noise(rng, bits)
            items.append(Packet(f"noise{bits} reset window {number}", samples, bits, *DEFAULT_WINDOW))
    await bench.run(back_to_back(items))
    bench.finish(count_ends(items))


@cocotb.test()
async def test_extreme_sets(dut):
    """Negative limits, one nonzero sample, all zero, tone and burst, against extreme windows."""
    bench = Bench(dut, 3)
    rng = bench.rng
    windows = [DEFAULT_WINDOW, (0, SK_THRESH_MAX), (0, 0), (SK_THRESH_MAX, SK_THRESH_MAX),
               (SK_THRESH_MAX, 0), (0x1000, 0x1000)]
    items = []
    for bits in (4, 8):
        sets = [
            ("negative limit", sk.extreme(bits)),
            ("one nonzero sample", sk.single(bits, int(rng.integers(CHANNELS)), int(rng.integers(256)),
                                             int(rng.integers(POLS)))),
            ("one nonzero sample (1, 0)", sk.single(bits, 3, 255, 1, (1, 0))),
            ("all zero", sk.zeros()),
            ("tone", sk.tone(bits)),
            ("burst", sk.burst(rng, bits)),
        ]
        for name, samples in sets:
            for lower, upper in windows:
                items.append(Packet(f"{name} {bits}", samples, bits, lower, upper))
    await bench.run(back_to_back(items))
    bench.finish(count_ends(items))


def edge_items(rng, bits):
    """An exact edge set on one pair of passing noise, with windows on and one step either side."""
    items = []
    base = [noise(rng, bits) for _ in range(4)]
    lower_margin, upper_margin = sk.passing_window(base, margin=0.2)
    for number, threshold in enumerate(EDGE_THRESHOLDS):
        pair = sk.edge_pair(bits, threshold, rng)
        channel, pol = divmod(int(rng.integers(CHANNELS * POLS)), POLS)
        samples = sk.place(base[number % len(base)], channel, pol, pair)
        tag = f"edge {threshold:#06x} on pair ({channel}, {pol}) {bits}"

        # Windows that keep the noise pairs inside
        for name, lower, upper in sk.edge_windows(threshold):
            if lower == 0:
                lower = min(lower_margin, threshold - 1)
            if upper == SK_THRESH_MAX:
                upper = max(upper_margin, threshold + 1)
            items.append(Packet(f"{tag}, {name}", samples, bits, lower, upper))

        # Sets one step off the edge
        for up in (True, False):
            moved = sk.nudged_pair(bits, pair, rng, up)
            assert moved is not None, f"no step {'up' if up else 'down'} from {tag}"
            stepped = sk.place(samples, channel, pol, moved)
            step = "above" if up else "below"
            items.append(Packet(f"{tag}, set one step {step}, lower edge", stepped, bits, threshold,
                                max(upper_margin, threshold + 1)))
            items.append(Packet(f"{tag}, set one step {step}, upper edge", stepped, bits,
                                min(lower_margin, threshold - 1), threshold))

    # Constant power at the negative limit lies on 0x1000 at both bounds
    extreme = sk.extreme(bits)
    for name, lower, upper in sk.edge_windows(0x1000):
        items.append(Packet(f"negative limit {bits}, {name}", extreme, bits, lower, upper))
    return items


@cocotb.test()
async def test_edges(dut):
    """2^20 * S2 exactly on L * S1^2 and on U * S1^2, and one step either side, at both widths."""
    bench = Bench(dut, 4)
    items = edge_items(bench.rng, 4) + edge_items(bench.rng, 8)
    await bench.run(back_to_back(items))
    bench.finish(count_ends(items))


@cocotb.test()
async def test_flag_one_pair(dut):
    """A tone or a burst on each pair in turn of passing noise: one bit of the vectors."""
    bench = Bench(dut, 5)
    rng = bench.rng
    items = []
    for bits in (4, 8):
        payloads = [noise(rng, bits) for _ in range(4)]
        lower, upper = sk.passing_window(payloads, margin=0.3)
        for channel in range(CHANNELS):
            for pol in range(POLS):
                base = payloads[(channel + pol) % len(payloads)]
                tone = sk.place(base, channel, pol, sk.pair_of(sk.tone(bits, 3, -2), 0, 0))
                burst = sk.place(base, channel, pol, sk.pair_of(sk.burst(rng, bits), 0, 0))
                items.append(Packet(f"tone on ({channel}, {pol}) {bits}", tone, bits, lower, upper))
                items.append(Packet(f"burst on ({channel}, {pol}) {bits}", burst, bits, lower, upper))
    await bench.run(back_to_back(items))
    bench.finish(count_ends(items))


@cocotb.test()
async def test_back_to_back_widths(dut):
    """Random widths, sets and windows, packets one header cycle apart."""
    bench = Bench(dut, 6)
    rng = bench.rng
    makers = [
        lambda bits: noise(rng, bits),
        lambda bits: sk.uniform(rng, bits),
        lambda bits: sk.burst(rng, bits),
        lambda bits: sk.tone(bits, int(rng.integers(1, 7)), int(rng.integers(-7, 7))),
        lambda bits: sk.single(bits, int(rng.integers(CHANNELS)), int(rng.integers(256)), int(rng.integers(POLS))),
    ]
    items = []
    for number in range(60):
        bits = int(rng.choice((4, 8)))
        samples = makers[int(rng.integers(len(makers)))](bits)
        lower = int(rng.integers(0x0800, 0x2000))
        upper = int(rng.integers(0x2000, 0x4000))
        items.append(Packet(f"random {number}", samples, bits, lower, upper, judge=int(rng.random() < 0.8)))
    await bench.run(back_to_back(items))
    bench.finish(count_ends(items))


@cocotb.test()
async def test_cut_short(dut):
    """Packets without beat_end give no verdict and leave nothing in the next packet's sums."""
    bench = Bench(dut, 7)
    rng = bench.rng
    items = []
    for bits in (4, 8):
        beats = PAYLOAD_BEATS[bits]
        per_channel = BEATS_PER_CHANNEL[bits]
        cuts = [1, per_channel - 1, per_channel, per_channel + 3, beats - 1, beats]
        for cut in cuts:
            # The cut packet carries large powers, so leftovers would move the next K
            cut_samples = sk.burst(rng, bits, sigma=SIGMA[bits])
            items.append(Packet(f"cut after {cut} beats {bits}", cut_samples, bits, 0, 0, sent=cut, end=False))
            items.append(Idle(1))
            good = noise(rng, bits)
            lower, upper = sk.passing_window([good], margin=0.02)
            items.append(Packet(f"good after a cut of {cut} {bits}", good, bits, lower, upper))
            items.append(Idle(1))

        # A cut packet directly followed by another width
        other = 12 - bits
        items.append(Packet(f"cut {bits} before {other}", sk.extreme(bits), bits, 0, 0, sent=beats // 2, end=False))
        items.append(Idle(1))
        good = noise(rng, other)
        items.append(Packet(f"good {other} after a cut {bits}", good, other, *sk.passing_window([good], margin=0.02)))
        items.append(Idle(1))
    await bench.run(items)
    bench.finish(count_ends(items))


@cocotb.test()
async def test_judge_low(dut):
    """judge low passes every packet, and the pair vectors are still reported."""
    bench = Bench(dut, 8)
    rng = bench.rng
    items = []
    for bits in (4, 8):
        for name, samples in (("zero", sk.zeros()), ("tone", sk.tone(bits)), ("burst", sk.burst(rng, bits)),
                              ("single", sk.single(bits, 1, 7, 0)), ("noise", noise(rng, bits))):
            items.append(Packet(f"judge low, {name} {bits}", samples, bits, *DEFAULT_WINDOW, judge=0))
            items.append(Packet(f"judge high, {name} {bits}", samples, bits, *DEFAULT_WINDOW, judge=1))
    await bench.run(back_to_back(items))
    bench.finish(count_ends(items))


@cocotb.test()
async def test_gaps(dut):
    """Idle cycles inside packets and long pauses between them."""
    bench = Bench(dut, 9)
    rng = bench.rng
    items = []
    for number in range(16):
        bits = 4 if number % 2 else 8
        beats = PAYLOAD_BEATS[bits]
        gaps = {int(index): int(rng.integers(1, 4)) for index in rng.choice(beats, size=6, replace=False)}
        samples = noise(rng, bits) if number % 3 else sk.burst(rng, bits)
        items.append(Packet(f"gaps {number}", samples, bits, *DEFAULT_WINDOW, gaps=gaps))
        items.append(Idle(int(rng.integers(1, 40))))
    await bench.run(items)
    bench.finish(count_ends(items))


@cocotb.test()
async def test_reset_pending(dut):
    """A reset between beat_end and its verdict discards the verdict."""
    bench = Bench(dut, 10)
    rng = bench.rng
    items = []
    for delay in (0, 1, SK_LATENCY // 2, SK_LATENCY - 2):
        for bits in (4, 8):
            lost = Packet(f"lost to a reset {delay} cycles later {bits}", sk.tone(bits), bits, *DEFAULT_WINDOW)
            items += [lost, Idle(delay), Reset(3), Idle(2)]
            good = noise(rng, bits)
            items.append(Packet(f"after a reset {bits}", good, bits, *sk.passing_window([good], margin=0.05)))
            items.append(Idle(1))
    await bench.run(items)
    bench.finish(8)
