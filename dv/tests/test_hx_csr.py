# ============================================================================
# test_hx_csr.py : register tests of hx_csr through AXI4-Lite
# ============================================================================
"""Register map, run control, counters and interrupt of hx_csr.

Expected values come from the register table sw/regmap.tsv and from the
specification (doc/interface.rst section 5), never from the design.
"""
import pathlib
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from cocotbext.axi.constants import AxiResp

ROOT = pathlib.Path(__file__).resolve().parents[2]

SUITES = [
    {
        "name": f"hx_csr_{build}",
        "toplevel": "hx_csr",
        "sources": ["rtl/hx_csr.v"],
        "includes": ["rtl"],
        "defines": {f"HX_BUILD_{build.upper()}": 1},
        "parameters": {},
        "checkers": [],
        "timeout_s": 300,
        "units": ["hx_csr"],
    }
    for build in ("large", "small")
]

EVENTS = 22
WATCHDOG_CYCLES = 200_000


def load_regmap():
    regs = {}
    for line in (ROOT / "sw" / "regmap.tsv").read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, offset, access, reset, _fields, _desc = line.split("\t")
        regs[name] = (int(offset, 16), access, reset)
    return regs


REGS = load_regmap()


def addr(name):
    return REGS[name][0]


class Env:
    def __init__(self, dut, master=True):
        self.dut = dut
        self.num_ant = int(dut.NUM_ANT.value)
        self.num_eng = int(dut.NUM_ENG.value)
        self.axil = None
        if master:
            self.attach_master()
        self.pulses = {"run_start": 0, "run_stop": 0}
        for name in ("stop_done", "sweep_busy", "region_state", "events", "engine_busy"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        cocotb.start_soon(self._count_pulses())
        cocotb.start_soon(self._watchdog())

    def attach_master(self):
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(self.dut, "s_axil"), self.dut.clk, self.dut.rst)

    async def _watchdog(self):
        await ClockCycles(self.dut.clk, WATCHDOG_CYCLES)
        raise AssertionError("cycle watchdog expired")

    async def _count_pulses(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            for name in self.pulses:
                if getattr(self.dut, name).value == 1:
                    self.pulses[name] += 1

    async def reset(self, cycles=5):
        self.dut.rst.value = 1
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst.value = 0
        await RisingEdge(self.dut.clk)

    async def read(self, name_or_addr):
        a = addr(name_or_addr) if isinstance(name_or_addr, str) else name_or_addr
        resp = await self.axil.read_dword(a)
        return resp

    async def read_resp(self, a):
        result = await self.axil.read(a, 4)
        return int.from_bytes(result.data, "little"), result.resp

    async def write(self, name_or_addr, value, strobe_bytes=None):
        a = addr(name_or_addr) if isinstance(name_or_addr, str) else name_or_addr
        data = value.to_bytes(4, "little")
        if strobe_bytes is None:
            result = await self.axil.write(a, data)
        else:
            lo, hi = strobe_bytes
            result = await self.axil.write(a + lo, data[lo:hi])
        return result.resp

    async def event(self, index, cycles=1):
        self.dut.events.value = 1 << index
        await ClockCycles(self.dut.clk, cycles)
        self.dut.events.value = 0
        await ClockCycles(self.dut.clk, 3)


def expected_reset(env, name):
    _off, _access, reset = REGS[name]
    if reset != "build":
        value = int(reset, 16)
        if name in ("ANT_ENABLE_LO", "ACTIVE_ANT_LO"):
            value &= (1 << min(env.num_ant, 32)) - 1
        return value
    if name == "BUILD":
        large = env.num_ant == 64
        full, par = (36, 20) if large else (10, 6)
        return env.num_ant | (env.num_eng << 8) | (6 << 12) | (full << 16) | (par << 24)
    if name in ("ANT_ENABLE_HI", "ACTIVE_ANT_HI"):
        return (1 << (env.num_ant - 32)) - 1 if env.num_ant > 32 else 0
    raise KeyError(name)


@cocotb.test()
async def reset_values(dut):
    """Every register reads its reset value, and an access right after reset works."""
    env = Env(dut, master=False)
    dut.rst.value = 1
    for name in ("arvalid", "awvalid", "wvalid", "rready", "bready"):
        getattr(dut, "s_axil_" + name).value = 0
    await ClockCycles(dut.clk, 4)
    await ReadOnly()
    assert dut.s_axil_arready.value == 0 and dut.s_axil_awready.value == 0
    assert dut.s_axil_wready.value == 0 and dut.s_axil_rvalid.value == 0
    assert dut.s_axil_bvalid.value == 0 and dut.irq.value == 0
    await RisingEdge(dut.clk)
    dut.rst.value = 0
    # Read ID in the first cycle after reset ends
    dut.s_axil_araddr.value = addr("ID")
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    await ReadOnly()
    assert dut.s_axil_arready.value == 1, "read address refused in the first cycle after reset"
    await RisingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    await ReadOnly()
    assert dut.s_axil_rvalid.value == 1
    assert int(dut.s_axil_rdata.value) == 0x48580100
    await RisingEdge(dut.clk)
    dut.s_axil_rready.value = 0
    await ClockCycles(dut.clk, 2)
    env.attach_master()
    for name in REGS:
        value = await env.read(name)
        assert value == expected_reset(env, name), f"{name}: read {value:#x}"


@cocotb.test()
async def read_write_masks(dut):
    """RW fields keep only their bits, byte strobes apply, static bases drop bits 11:0."""
    env = Env(dut)
    await env.reset()
    rng = random.Random(11)
    config_mask = 0x1 | 0x2 | (0xF << 4) | (0x1FF << 16)
    for _ in range(8):
        value = rng.getrandbits(32)
        assert await env.write("CONFIG", value) == AxiResp.OKAY
        assert await env.read("CONFIG") == value & config_mask
    await env.write("CONFIG", 0)
    await env.write("CONFIG", 0xFFFFFFFF, strobe_bytes=(2, 3))
    assert await env.read("CONFIG") == (0xFF << 16)
    for name in ("REGION0_BASE", "REGION1_BASE"):
        value = rng.getrandbits(32)
        assert await env.write(name, value) == AxiResp.OKAY
        assert await env.read(name) == value & 0xFFFFF000
    assert await env.write("CLOSE_TIMEOUT", 1234) == AxiResp.OKAY
    assert await env.read("CLOSE_TIMEOUT") == 1234
    assert await env.write("WINDOW", 0xFFFFFFFF) == AxiResp.OKAY
    assert await env.read("WINDOW") == 0x7FFF
    lo_mask = (1 << min(env.num_ant, 32)) - 1
    hi_mask = (1 << (env.num_ant - 32)) - 1 if env.num_ant > 32 else 0
    await env.write("ANT_ENABLE_LO", 0x12345678)
    await env.write("ANT_ENABLE_HI", 0x9ABCDEF0)
    assert await env.read("ANT_ENABLE_LO") == 0x12345678 & lo_mask
    assert await env.read("ANT_ENABLE_HI") == 0x9ABCDEF0 & hi_mask
    # Read-only registers ignore writes with OKAY
    assert await env.write("ID", 0) == AxiResp.OKAY
    assert await env.read("ID") == 0x48580100
    # Unmapped addresses answer SLVERR and read zero
    for a in (0x01C, 0x04C, 0x158, 0x194, 0xFFC):
        assert await env.write(a, 0xFFFFFFFF) == AxiResp.SLVERR
        value, resp = await env.read_resp(a)
        assert resp == AxiResp.SLVERR and value == 0, f"address {a:#x}"


@cocotb.test()
async def start_stop(dut):
    """Start applies the shadow, static writes are refused while running, stop ends on stop_done."""
    env = Env(dut)
    await env.reset()
    await env.write("IRQ_ENABLE", 0x1F)
    # Illegal configurations are refused with CONFIG_ERROR
    for bad in (0 << 16, 257 << 16, (1 << 16) | (11 << 4), (1 << 16) | 0x2):
        await env.write("CONFIG", bad)
        await env.write("CTRL", 0x1)
        status = await env.read("STATUS")
        assert status & 0x3 == 0 and status & 0x100, f"config {bad:#x} status {status:#x}"
    assert env.pulses["run_start"] == 0
    # A sweep in progress holds the start off
    dut.sweep_busy.value = 1
    await env.write("CONFIG", (3 << 16) | (2 << 4))
    await env.write("CTRL", 0x1)
    assert (await env.read("STATUS")) & 0x7 == 0x4
    dut.sweep_busy.value = 0
    await env.write("ANT_ENABLE_LO", 0x0000FFFF)
    await env.write("CTRL", 0x1)
    status = await env.read("STATUS")
    assert status & 0x3 == 1 and not status & 0x100
    assert env.pulses["run_start"] == 1
    assert await env.read("ACTIVE_CONFIG") == (3 << 16) | (2 << 4)
    assert await env.read("ACTIVE_ANT_LO") == 0x0000FFFF
    assert int(dut.cfg_active.value) == (3 << 6) | (2 << 2)
    # Shadow writes while running leave the active configuration alone
    await env.write("CONFIG", (5 << 16))
    assert await env.read("ACTIVE_CONFIG") == (3 << 16) | (2 << 4)
    # Static registers refuse writes while running
    before = await env.read("CLOSE_TIMEOUT")
    assert await env.write("CLOSE_TIMEOUT", before + 1) == AxiResp.SLVERR
    assert await env.read("CLOSE_TIMEOUT") == before
    # A second start is ignored
    await env.write("CTRL", 0x1)
    assert env.pulses["run_start"] == 1
    # Start and stop together: stop wins
    await env.write("CTRL", 0x3)
    assert env.pulses["run_stop"] == 1
    status = await env.read("STATUS")
    assert status & 0x3 == 2
    cycles_a = await env.read("CYCLES")
    cycles_b = await env.read("CYCLES")
    assert cycles_b > cycles_a
    dut.stop_done.value = 1
    await RisingEdge(dut.clk)
    dut.stop_done.value = 0
    await ClockCycles(dut.clk, 4)
    assert (await env.read("STATUS")) & 0x3 == 0
    assert (await env.read("IRQ_STATUS")) & 0x10
    await ReadOnly()
    assert dut.irq.value == 1
    await RisingEdge(dut.clk)
    await env.write("IRQ_STATUS", 0x10)
    await ClockCycles(dut.clk, 2)
    await ReadOnly()
    assert dut.irq.value == 0
    await RisingEdge(dut.clk)
    held = await env.read("CYCLES")
    assert await env.read("CYCLES") == held
    # Stop while stopped is ignored
    await env.write("CTRL", 0x2)
    assert env.pulses["run_stop"] == 1


@cocotb.test()
async def counters_and_interrupt(dut):
    """Every event counter counts its pulses, clears, and the interrupt causes follow the events."""
    env = Env(dut)
    await env.reset()
    rng = random.Random(5)
    expected = [0] * EVENTS
    for _ in range(60):
        index = rng.randrange(EVENTS)
        cycles = rng.randint(1, 3)
        await env.event(index, cycles)
        expected[index] += cycles
    names = [n for n in REGS if n.startswith("COUNT_")]
    assert len(names) == EVENTS
    for index, name in enumerate(sorted(names, key=addr)):
        assert await env.read(name) == expected[index], name
    # Simultaneous events in one cycle are each counted
    dut.events.value = (1 << EVENTS) - 1
    await RisingEdge(dut.clk)
    dut.events.value = 0
    await ClockCycles(dut.clk, 3)
    for index, name in enumerate(sorted(names, key=addr)):
        assert await env.read(name) == expected[index] + 1, name
    status = await env.read("IRQ_STATUS")
    assert status == 0xF, f"IRQ_STATUS {status:#x}"
    await env.write("IRQ_STATUS", 0x5)
    assert await env.read("IRQ_STATUS") == 0xA
    await env.write("CTRL", 0x8)
    await ClockCycles(dut.clk, 2)
    for name in names + ["CYCLES", "ENGINE_BUSY0"]:
        assert await env.read(name) == 0, name
    # Engine busy counters
    busy = [rng.randint(5, 40) for _ in range(env.num_eng)]
    for k, n in enumerate(busy):
        dut.engine_busy.value = 1 << k
        await ClockCycles(dut.clk, n)
    dut.engine_busy.value = 0
    await ClockCycles(dut.clk, 3)
    for k in range(4):
        value = await env.read(f"ENGINE_BUSY{k}")
        assert value == (busy[k] if k < env.num_eng else 0), f"engine {k}"
    # Region states show in STATUS
    dut.region_state.value = 0b1101
    assert (await env.read("STATUS")) >> 4 & 0xF == 0b1101


def field_bits(register):
    """Bit position of each field of a register, from its regmap entry."""
    for line in (ROOT / "sw" / "regmap.tsv").read_text().splitlines():
        if line.startswith(register + "\t"):
            fields = line.split("\t")[4]
            return {name: int(place.split("+")[0]) for name, place in
                    (field.split("@") for field in fields.split(","))}
    raise KeyError(register)


@cocotb.test()
async def irq_cause_per_event(dut):
    """Each event alone sets only its own interrupt cause, and irq follows it."""
    env = Env(dut)
    await env.reset()
    cause_bit = field_bits("IRQ_STATUS")
    counters = sorted((name for name in REGS if name.startswith("COUNT_")), key=addr)
    event = {name[len("COUNT_"):]: index for index, name in enumerate(counters)}

    # Events 1 to 9 share BAD_PACKET
    expected = [0] * EVENTS
    for index in range(event["BAD_MAGIC"], event["OVERLONG"] + 1):
        expected[index] = 1 << cause_bit["BAD_PACKET"]
    for name in ("FRAME_DROPPED", "SATURATION", "INTEGRATION_SENT"):
        expected[event[name]] = 1 << cause_bit[name]

    await env.write("IRQ_ENABLE", sum(1 << bit for bit in cause_bit.values()))
    for index in range(EVENTS):
        await env.event(index)
        status = await env.read("IRQ_STATUS")
        assert status == expected[index], f"event {index}: IRQ_STATUS {status:#x}"
        await ReadOnly()
        assert dut.irq.value == int(status != 0), f"event {index}: irq"
        await RisingEdge(dut.clk)
        if status:
            await env.write("IRQ_STATUS", status)
            assert await env.read("IRQ_STATUS") == 0, f"event {index}: cause not cleared"
