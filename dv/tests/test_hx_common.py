# ============================================================================
# test_hx_common.py : common cell tests
# ============================================================================

import json
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

MACRO_MODELS = [
    "syn/macros/fakeram7_256x256.v",
    "syn/macros/fakeram7_64x256.v",
    "syn/macros/fakeram7_2048x39.v",
    "syn/macros/fakeram7_256x32.v",
    "syn/macros/fakeram7_256x34.v",
    "syn/macros/fakeram7_128x64.v",
]
FIFO_SOURCES = ["rtl/hx_fifo.v", "rtl/hx_ram_sp.v", "rtl/hx_ram_macro.v"]
FIFO_TESTS = ["test_fifo_*"]
RAM_TESTS = ["test_ram_*"]


def _suite(name, toplevel, sources, parameters, tests, defines=None, units=None):
    return {
        "name": name,
        "toplevel": toplevel,
        "sources": sources,
        "filelists": [],
        "includes": ["rtl"],
        "defines": defines or {},
        "parameters": parameters,
        "checkers": True,
        "timeout_s": 300,
        "units": units or [toplevel],
        "tests": tests,
    }


SUITES = [
    _suite("fifo_flops", "hx_fifo", FIFO_SOURCES,
           {"WIDTH": 8, "DEPTH": 8, "USE_RAM": 0}, FIFO_TESTS),
    _suite("fifo_ram", "hx_fifo", FIFO_SOURCES,
           {"WIDTH": 8, "DEPTH": 32, "USE_RAM": 1}, FIFO_TESTS),
    # 80-bit pairs over 128 words tile two 128x64 macros side by side
    _suite("fifo_ram_macros", "hx_fifo", FIFO_SOURCES + MACRO_MODELS,
           {"WIDTH": 40, "DEPTH": 256, "USE_RAM": 1}, FIFO_TESTS,
           defines={"HX_USE_MACROS": 1}, units=["hx_fifo", "hx_ram_sp"]),
    _suite("reg_slice", "hx_reg_slice", ["rtl/hx_reg_slice.v"],
           {"WIDTH": 16}, ["test_reg_slice_*"]),
    _suite("ram_sp", "hx_ram_sp", ["rtl/hx_ram_sp.v", "rtl/hx_ram_macro.v"],
           {"WIDTH": 16, "DEPTH": 64}, RAM_TESTS),
    # 32 x 1024 stacks four 256x32 macros in depth
    _suite("ram_sp_macros", "hx_ram_sp", ["rtl/hx_ram_sp.v", "rtl/hx_ram_macro.v"] + MACRO_MODELS,
           {"WIDTH": 32, "DEPTH": 1024}, RAM_TESTS, defines={"HX_USE_MACROS": 1}),
    _suite("reset_sync", "hx_reset_sync", ["rtl/hx_reset_sync.v"], {}, ["test_reset_sync_*"]),
    _suite("clock_gate", "hx_clock_gate", ["rtl/hx_clock_gate.v"], {}, ["test_clock_gate_*"]),
]

CLOCK_NS = 2


def parameters():
    return json.loads(os.environ.get("HX_PARAMETERS", "{}"))


async def start_clock(dut):
    Clock(dut.clk, CLOCK_NS, unit="ns").start()
    await FallingEdge(dut.clk)


async def reset(dut, cycles=3):
    dut.rst.value = 1
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    dut.rst.value = 0
    await FallingEdge(dut.clk)


# ----------------------------------------------------------------------------
# FIFO
# ----------------------------------------------------------------------------
class FifoBench:
    """Drives both sides at the falling edge and checks against a queue."""

    def __init__(self, dut):
        self.dut = dut
        params = parameters()
        self.width = params["WIDTH"]
        self.depth = params["DEPTH"]
        self.model = deque()
        self.pushes = 0
        self.pops = 0
        dut.s_valid.value = 0
        dut.s_data.value = 0
        dut.m_ready.value = 0
        dut.rst.value = 1

    def check(self):
        dut = self.dut
        expected_count = len(self.model)
        assert int(dut.count.value) == expected_count, \
            f"count {int(dut.count.value)}, expected {expected_count}"
        assert int(dut.m_valid.value) == (expected_count > 0), \
            f"m_valid {int(dut.m_valid.value)} with {expected_count} held"
        assert int(dut.s_ready.value) == (expected_count < self.depth), \
            f"s_ready {int(dut.s_ready.value)} with {expected_count} held"
        assert int(dut.full.value) == (expected_count == self.depth)
        assert int(dut.empty.value) == (expected_count == 0)
        if expected_count:
            assert int(dut.m_data.value) == self.model[0], \
                f"m_data {int(dut.m_data.value):#x}, expected {self.model[0]:#x}"

    async def cycle(self, push_wanted, pop_wanted):
        """One clock: check outputs, drive inputs, advance the model."""
        dut = self.dut
        self.check()
        data = random.getrandbits(self.width)
        dut.s_valid.value = int(push_wanted)
        dut.s_data.value = data
        dut.m_ready.value = int(pop_wanted)
        push = push_wanted and len(self.model) < self.depth
        pop = pop_wanted and len(self.model) > 0
        if pop:
            self.model.popleft()
            self.pops += 1
        if push:
            self.model.append(data)
            self.pushes += 1
        await FallingEdge(dut.clk)
        return push, pop

    async def reset(self):
        dut = self.dut
        dut.s_valid.value = 1
        dut.m_ready.value = 1
        dut.rst.value = 1
        await FallingEdge(dut.clk)
        assert int(dut.s_ready.value) == 0, "s_ready high in reset"
        assert int(dut.m_valid.value) == 0, "m_valid high in reset"
        await FallingEdge(dut.clk)
        dut.rst.value = 0
        dut.s_valid.value = 0
        dut.m_ready.value = 0
        self.model.clear()
        await FallingEdge(dut.clk)


async def fifo_start(dut):
    bench = FifoBench(dut)
    await start_clock(dut)
    await bench.reset()
    return bench


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_fifo_random(dut):
    """Random pushes and pops with bursty stalls on both sides."""
    bench = await fifo_start(dut)
    for phase in range(12):
        push_rate = random.choice([0.1, 0.5, 0.9, 1.0])
        pop_rate = random.choice([0.1, 0.5, 0.9, 1.0])
        for _ in range(400):
            await bench.cycle(random.random() < push_rate, random.random() < pop_rate)
    bench.check()
    assert bench.pushes > 1000 and bench.pops > 1000, \
        f"too little traffic ({bench.pushes} pushes, {bench.pops} pops)"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_fifo_fill_drain(dut):
    """Fill to full with the output stalled, then drain to empty."""
    bench = await fifo_start(dut)
    for _ in range(bench.depth + 4):
        await bench.cycle(True, False)
    assert len(bench.model) == bench.depth
    bench.check()
    for _ in range(bench.depth + 4):
        await bench.cycle(False, True)
    assert len(bench.model) == 0
    bench.check()
    for _ in range(3):
        await bench.cycle(True, False)
        await bench.cycle(False, True)
    bench.check()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_fifo_full_throughput(dut):
    """Held half full, a push and a pop go through in every cycle."""
    bench = await fifo_start(dut)
    for _ in range(bench.depth // 2):
        await bench.cycle(True, False)
    cycles = 2000
    transfers = 0
    for _ in range(cycles):
        push, pop = await bench.cycle(True, True)
        transfers += int(push and pop)
    assert transfers == cycles, f"{transfers} transfers in {cycles} cycles"
    bench.check()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_fifo_reset_in_traffic(dut):
    """Reset in mid-traffic empties the FIFO, and traffic resumes at once."""
    bench = await fifo_start(dut)
    for _ in range(6):
        for _ in range(random.randint(20, 120)):
            await bench.cycle(random.random() < 0.7, random.random() < 0.4)
        assert len(bench.model) > 0, "reset would not hit a busy FIFO"
        await bench.reset()
        bench.check()
        await bench.cycle(True, True)
        bench.check()


# ----------------------------------------------------------------------------
# Register slice
# ----------------------------------------------------------------------------
@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_reg_slice_random(dut):
    """Random valid and ready: words leave in order, none lost or repeated."""
    width = parameters()["WIDTH"]
    dut.rst.value = 1
    dut.s_valid.value = 0
    dut.s_data.value = 0
    dut.m_ready.value = 0
    await start_clock(dut)
    await reset(dut)

    sent = deque()
    received = 0
    pending = None
    for phase in range(10):
        valid_rate = random.choice([0.2, 0.6, 1.0])
        ready_rate = random.choice([0.2, 0.6, 1.0])
        for _ in range(400):
            # Inputs for the coming edge, valid held until accepted
            if pending is None and random.random() < valid_rate:
                pending = random.getrandbits(width)
            dut.s_valid.value = int(pending is not None)
            if pending is not None:
                dut.s_data.value = pending
            ready = random.random() < ready_rate
            dut.m_ready.value = int(ready)

            # Transfers at the coming edge
            if int(dut.m_valid.value) and ready:
                assert sent, "output word with nothing sent"
                expected = sent.popleft()
                assert int(dut.m_data.value) == expected, \
                    f"m_data {int(dut.m_data.value):#x}, expected {expected:#x}"
                received += 1
            if pending is not None and int(dut.s_ready.value):
                sent.append(pending)
                pending = None
            await FallingEdge(dut.clk)

    # Drain
    dut.s_valid.value = 0
    dut.m_ready.value = 1
    for _ in range(4):
        if int(dut.m_valid.value):
            assert sent, "output word with nothing sent"
            assert int(dut.m_data.value) == sent.popleft()
            received += 1
        await FallingEdge(dut.clk)
    assert not sent, f"{len(sent)} words lost"
    assert received > 1000, f"only {received} words passed"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_reg_slice_throughput(dut):
    """With both sides always ready a word passes in every cycle."""
    dut.rst.value = 1
    dut.s_valid.value = 0
    dut.s_data.value = 0
    dut.m_ready.value = 1
    await start_clock(dut)
    await reset(dut)
    dut.s_valid.value = 1
    transfers = 0
    cycles = 500
    for index in range(cycles):
        assert int(dut.s_ready.value) == 1, "s_ready fell with the output free"
        dut.s_data.value = index
        await FallingEdge(dut.clk)
        assert int(dut.m_valid.value) == 1, "bubble on the output"
        assert int(dut.m_data.value) == index
        transfers += 1
    assert transfers == cycles


# ----------------------------------------------------------------------------
# Single-port RAM
# ----------------------------------------------------------------------------
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ram_random(dut):
    """Random reads and writes, read-first, one cycle of read latency."""
    params = parameters()
    width = params["WIDTH"]
    depth = params["DEPTH"]
    dut.en.value = 0
    dut.we.value = 0
    dut.addr.value = 0
    dut.wdata.value = 0
    await start_clock(dut)

    # Contents start random, so only written words are compared
    model = {}
    expected = None
    checked = 0
    hot = [random.randrange(depth) for _ in range(8)]
    for _ in range(6000):
        if expected is not None:
            assert int(dut.rdata.value) == expected[1], \
                f"addr {expected[0]}: rdata {int(dut.rdata.value):#x}, expected {expected[1]:#x}"
            checked += 1
        expected = None

        enable = random.random() < 0.8
        write = random.random() < 0.5
        address = random.choice(hot) if random.random() < 0.3 else random.randrange(depth)
        data = random.getrandbits(width)
        dut.en.value = int(enable)
        dut.we.value = int(write)
        dut.addr.value = address
        dut.wdata.value = data
        if enable:
            if address in model:
                expected = (address, model[address])
            if write:
                model[address] = data
        await FallingEdge(dut.clk)
    assert checked > 1500, f"only {checked} reads compared"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_ram_every_word(dut):
    """Every address holds its own word, written and read back in order."""
    params = parameters()
    width = params["WIDTH"]
    depth = params["DEPTH"]
    dut.en.value = 0
    dut.we.value = 0
    await start_clock(dut)
    words = [random.getrandbits(width) for _ in range(depth)]
    dut.en.value = 1
    dut.we.value = 1
    for address, word in enumerate(words):
        dut.addr.value = address
        dut.wdata.value = word
        await FallingEdge(dut.clk)
    dut.we.value = 0
    for address in range(depth):
        dut.addr.value = address
        await FallingEdge(dut.clk)
        assert int(dut.rdata.value) == words[address], f"addr {address}"


# ----------------------------------------------------------------------------
# Reset synchronizer
# ----------------------------------------------------------------------------
@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_reset_sync_timing(dut):
    """rst rises with rst_n at any phase and falls on the second edge after release."""
    dut.rst_n.value = 1
    Clock(dut.clk, CLOCK_NS, unit="ns").start()
    for trial in range(40):
        await RisingEdge(dut.clk)
        await Timer(random.randint(1, 19) * CLOCK_NS * 50, unit="ps")
        dut.rst_n.value = 0
        await Timer(1, unit="ps")
        assert int(dut.rst.value) == 1, "rst did not assert with rst_n"

        for _ in range(random.randint(0, 3)):
            await RisingEdge(dut.clk)
        await Timer(random.randint(1, 19) * CLOCK_NS * 50, unit="ps")
        dut.rst_n.value = 1

        edges = 0
        while True:
            await RisingEdge(dut.clk)
            edges += 1
            await Timer(1, unit="ps")
            if int(dut.rst.value) == 0:
                break
            assert edges < 5, "rst never released"
        assert edges == 2, f"rst released after {edges} edges"
        for _ in range(random.randint(1, 4)):
            await RisingEdge(dut.clk)
            await Timer(1, unit="ps")
            assert int(dut.rst.value) == 0, "rst asserted without rst_n"


# ----------------------------------------------------------------------------
# Clock gate
# ----------------------------------------------------------------------------
@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_clock_gate_pulses(dut):
    """gclk pulses exactly in cycles whose enable was set before the edge."""
    gated_edges = 0

    async def count_edges():
        nonlocal gated_edges
        while True:
            await RisingEdge(dut.gclk)
            gated_edges += 1

    dut.en.value = 0
    dut.test_en.value = 0
    await start_clock(dut)
    cocotb.start_soon(count_edges())

    expected = 0
    for _ in range(1000):
        enable = random.random() < 0.5
        test_enable = random.random() < 0.1
        dut.en.value = int(enable)
        dut.test_en.value = int(test_enable)
        expected += int(enable or test_enable)

        # A change while clk is high must not reach gclk
        await RisingEdge(dut.clk)
        await Timer(CLOCK_NS * 250, unit="ps")
        dut.en.value = int(not enable)
        await FallingEdge(dut.clk)
    dut.en.value = 0
    dut.test_en.value = 0
    await Timer(2 * CLOCK_NS, unit="ns")
    assert gated_edges == expected, f"{gated_edges} gated edges, expected {expected}"
