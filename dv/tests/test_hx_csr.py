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
        "sources": ["rtl/hx_csr_rules.v", "rtl/hx_csr.v"],
        "includes": ["rtl"],
        "defines": {f"HX_BUILD_{build.upper()}": 1},
        "parameters": {},
        "checkers": [],
        "timeout_s": 300,
        "units": ["hx_csr"],
    }
    for build in ("large", "small")
]

EVENTS = 32
# Events 30 and 31 are counted by hx_csr itself, from beam_sat_count and its
# own window refusals, so the events input drives only 0 to 29
UNIT_EVENTS = 30
NUM_SUB = 4
WATCHDOG_CYCLES = 200_000


def load_regmap():
    regs = {}
    for line in (ROOT / "sw" / "regmap.tsv").read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, offset, access, reset, _fields, _desc = line.split("\t")
        regs[name] = (int(offset, 16), access, reset)
    return regs


def field_layout(register):
    """Bit position and width of each field of a register, from its regmap entry."""
    for line in (ROOT / "sw" / "regmap.tsv").read_text().splitlines():
        if line.startswith(register + "\t"):
            fields = line.split("\t")[4]
            layout = {}
            for field in fields.split(","):
                name, place = field.split("@")
                lsb, width = place.split("+")
                layout[name] = (int(lsb), int(width))
            return layout
    raise KeyError(register)


REGS = load_regmap()

# ID of release 1.4, IDENT "HX" (interface section 5.1)
ID_FIELDS = {"IDENT": 0x4858, "MAJOR": 1, "MINOR": 4}
ID_VALUE = 0x4858_0104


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
        self.pulses = {"run_start": 0, "run_stop": 0, "commit": 0}
        self.commit_values = []
        self.commit_subs = []
        self.commit_sk = []
        self.start_sk = []
        self.sk_shadow_moves = []
        self.cycle = 0
        self.write_effects = []
        # hx_ingest stand-in: every commit pulse is acknowledged after the
        # next delay of ack_delays (1 when empty) with the next flag of
        # late_acks (0 when empty), unless auto_ack is off
        self.auto_ack = True
        self.ack_delays = []
        self.late_acks = []
        self.acks = []
        self.commit_cycles = []
        self.commit_timing = []
        for name in ("stop_done", "sweep_busy", "record_state", "events", "engine_busy",
                     "commit_pending", "commit_done", "integration_sent_sub", "commit_ack",
                     "commit_late", "commit_tc"):
            getattr(dut, name).value = 0
        dut.walsh_active.value = 0
        dut.walsh_index_active.value = 0
        for name in ("beam_active", "bank_frames", "beam_sat_count", "win_done", "win_rdata"):
            getattr(dut, name).value = 0
        # hx_beam stand-in on the window port: both banks as a dictionary,
        # every access answered after the next delay of win_delays (2 when empty)
        self.banks = {}
        self.win_delays = []
        self.win_accesses = []
        self.win_answer = True
        # hx_ingest's configuration in force leaves reset at the CONFIG reset values
        dut.cfg_active.value = cfg_bits(int(REGS["CONFIG"][2], 16))
        dut.ant_enable_active.value = (1 << self.num_ant) - 1
        dut.sub_blocks_active.value = build_blocks(self.num_ant)
        dut.sub_intervals_active.value = 0
        dut.sk_enable_active.value = SK_ENABLE_RESET
        dut.sk_windows_active.value = sk_windows_value([SK_WINDOW_RESET] * NUM_SUB)
        dut.sk_flag.value = 0
        dut.sk_flag_ant.value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        cocotb.start_soon(self._count_pulses())
        cocotb.start_soon(self._ingest())
        cocotb.start_soon(self._watchdog())
        cocotb.start_soon(self._window())

    def attach_master(self):
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(self.dut, "s_axil"), self.dut.clk, self.dut.rst)

    async def _watchdog(self):
        await ClockCycles(self.dut.clk, WATCHDOG_CYCLES)
        raise AssertionError("cycle watchdog expired")

    async def _window(self):
        """Answers window accesses with win_done and win_rdata (section 8.13) and checks that
        the fields hold from win_valid until win_done."""
        dut = self.dut
        fields = ("win_write", "win_bank", "win_beam", "win_ant", "win_word", "win_wdata")
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.rst.value == 1 or dut.win_valid.value != 1 or not self.win_answer:
                continue
            held = tuple(int(getattr(dut, name).value) for name in fields)
            delay = self.win_delays.pop(0) if self.win_delays else 2
            for _ in range(delay):
                await RisingEdge(dut.clk)
                await ReadOnly()
                assert dut.win_valid.value == 1, "win_valid fell before win_done"
                now = tuple(int(getattr(dut, name).value) for name in fields)
                assert now == held, f"window fields moved from {held} to {now}"
            write, bank, beam, ant, word, wdata = held
            key = (bank, beam, ant, word)
            self.win_accesses.append((write, bank, beam, ant, word, wdata))
            await RisingEdge(dut.clk)
            if write:
                self.banks[key] = wdata
                dut.win_rdata.value = 0
            else:
                dut.win_rdata.value = self.banks.get(key, 0)
            dut.win_done.value = 1
            await RisingEdge(dut.clk)
            dut.win_done.value = 0
            dut.win_rdata.value = 0

    async def _ingest(self):
        """Takes or refuses each commit one to three cycles after its pulse (section 8.8)."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.rst.value == 1 or dut.commit.value != 1 or not self.auto_ack:
                continue
            delay = self.ack_delays.pop(0) if self.ack_delays else 1
            late = self.late_acks.pop(0) if self.late_acks else 0
            assert 1 <= delay <= 3, f"ack delay {delay} outside section 8.8"
            await ClockCycles(dut.clk, delay)
            await self.pulse_ack(late)

    async def pulse_ack(self, late):
        """Drives commit_ack for the cycle now starting."""
        self.dut.commit_ack.value = 1
        self.dut.commit_late.value = int(late)
        await RisingEdge(self.dut.clk)
        self.dut.commit_ack.value = 0
        self.dut.commit_late.value = 0

    async def _count_pulses(self):
        """Counts the control pulses, records write effect cycles and stands in
        for hx_ingest at a start (section 8.8: the shadow copy applies at once).
        Every change of the SK shadow ports outside a START or COMMIT pulse is
        recorded in sk_shadow_moves."""
        dut = self.dut
        aw_cycle = w_cycle = None
        apply = None
        sk_before = None
        while True:
            await RisingEdge(dut.clk)
            if apply is not None:
                (dut.cfg_active.value, dut.ant_enable_active.value, dut.sub_blocks_active.value,
                 dut.sub_intervals_active.value, dut.sk_enable_active.value,
                 dut.sk_windows_active.value, dut.walsh_active.value,
                 dut.walsh_index_active.value, dut.beam_active.value) = apply
                apply = None
            await ReadOnly()
            self.cycle += 1
            if dut.rst.value == 1:
                aw_cycle = w_cycle = None
                sk_before = None
                continue
            sk_now = (int(dut.sk_enable_shadow.value), int(dut.sk_windows_shadow.value))
            pulse = dut.run_start.value == 1 or dut.commit.value == 1
            if sk_before is not None and sk_now != sk_before and not pulse:
                self.sk_shadow_moves.append((self.cycle, sk_before, sk_now))
            sk_before = sk_now
            for name in self.pulses:
                if getattr(dut, name).value == 1:
                    self.pulses[name] += 1
            if dut.commit_ack.value == 1:
                self.acks.append((self.cycle, int(dut.commit_late.value)))
            if dut.commit.value == 1:
                self.commit_cycles.append(self.cycle)
                self.commit_timing.append((int(dut.commit_timed.value), int(dut.commit_time.value)))
                self.commit_values.append((int(dut.cfg_shadow.value), int(dut.ant_enable_shadow.value)))
                self.commit_subs.append((int(dut.commit_subs.value), int(dut.sub_blocks_shadow.value),
                                         int(dut.sub_intervals_shadow.value)))
                self.commit_sk.append(sk_now)
            if dut.s_axil_awvalid.value == 1 and dut.s_axil_awready.value == 1:
                aw_cycle = self.cycle
            if dut.s_axil_wvalid.value == 1 and dut.s_axil_wready.value == 1:
                w_cycle = self.cycle
            if aw_cycle is not None and w_cycle is not None:
                self.write_effects.append(max(aw_cycle, w_cycle) + 1)
                aw_cycle = w_cycle = None
            if dut.run_start.value == 1:
                self.start_sk.append(sk_now)
                apply = (int(dut.cfg_shadow.value), int(dut.ant_enable_shadow.value),
                         int(dut.sub_blocks_shadow.value), int(dut.sub_intervals_shadow.value),
                         sk_now[0], sk_now[1], int(dut.walsh_shadow.value),
                         int(dut.walsh_index_shadow.value), int(dut.beam_shadow.value))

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


def build_blocks(num_ant):
    """Every block of the build, 8 antennas each."""
    return (1 << (num_ant // 8)) - 1


def cfg_bits(config):
    """CONFIG register value as a frame configuration {groups, interval, width, mode}."""
    mode = config & 1
    width = (config >> 1) & 1
    interval = (config >> 4) & 0xF
    groups = (config >> 16) & 0x1FF
    return (groups << 6) | (interval << 2) | (width << 1) | mode


def config_value(cfg):
    return ((cfg >> 6) << 16) | (((cfg >> 2) & 0xF) << 4) | (((cfg >> 1) & 1) << 1) | (cfg & 1)


# Spectral-kurtosis reset values (section 5.1): every enable clear, LOWER
# 0x1800 (K = 1.5) and UPPER 0x2800 (K = 2.5)
SK_ENABLE_RESET = 0
SK_WINDOW_RESET = (0x2800 << 16) | 0x1800


def sk_windows_value(windows):
    """Window s in bits 32s+31:32s (section 8.8)."""
    return sum(w << (32 * s) for s, w in enumerate(windows))


def expected_reset(env, name):
    _off, _access, reset = REGS[name]
    if reset != "build":
        value = int(reset, 16)
        if name in ("ANT_ENABLE_LO", "ACTIVE_ANT_LO", "TPG_ANT_LO"):
            value &= (1 << min(env.num_ant, 32)) - 1
        return value
    if name == "BUILD":
        large = env.num_ant == 64
        full, par = (36, 20) if large else (10, 6)
        return env.num_ant | (env.num_eng << 8) | (6 << 12) | (full << 16) | (par << 24)
    if name in ("ANT_ENABLE_HI", "ACTIVE_ANT_HI", "TPG_ANT_HI"):
        return (1 << (env.num_ant - 32)) - 1 if env.num_ant > 32 else 0
    if name in ("SUB_CONFIG0", "ACTIVE_SUB0"):
        # Subarray 0 holds every block, interval 0 (section 5.1)
        return build_blocks(env.num_ant)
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
    assert int(dut.s_axil_rdata.value) == ID_VALUE
    await RisingEdge(dut.clk)
    dut.s_axil_rready.value = 0
    await ClockCycles(dut.clk, 2)
    env.attach_master()
    for name in REGS:
        if name.startswith("BEAM_WINDOW_"):
            continue  # window words are not reset (section 5.1)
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
    assert await env.read("ID") == ID_VALUE
    # Unmapped addresses answer SLVERR and read zero
    for a in (0x01C, 0x04C, 0x068, 0x06C, 0x0AC, 0x0DC, 0x194, 0x1FC, 0x280, 0x2FC, 0x7FC):
        assert await env.write(a, 0xFFFFFFFF) == AxiResp.SLVERR
        value, resp = await env.read_resp(a)
        assert resp == AxiResp.SLVERR and value == 0, f"address {a:#x}"


@cocotb.test()
async def id_fields(dut):
    """ID reads IDENT "HX" and release 1.4 by field, and ignores writes with OKAY."""
    env = Env(dut)
    await env.reset()
    layout = field_layout("ID")
    assert set(layout) == set(ID_FIELDS), f"ID fields in the regmap: {sorted(layout)}"
    covered = 0
    for lsb, width in layout.values():
        covered |= ((1 << width) - 1) << lsb
    assert covered == 0xFFFFFFFF, f"ID fields cover {covered:#x}"

    def fields(value):
        return {name: (value >> lsb) & ((1 << width) - 1) for name, (lsb, width) in layout.items()}

    # Register table against the release
    assert fields(int(REGS["ID"][2], 16)) == ID_FIELDS, f"regmap reset {REGS['ID'][2]}"

    seen = fields(await env.read("ID"))
    assert seen == ID_FIELDS, f"ID fields {seen}"

    # Writes of every byte lane
    rng = random.Random(7)
    for strobe in (None, (0, 1), (1, 2), (2, 3), (3, 4), (0, 2), (2, 4)):
        value = rng.getrandbits(32)
        assert await env.write("ID", value, strobe_bytes=strobe) == AxiResp.OKAY, f"strobe {strobe}"
        seen = fields(await env.read("ID"))
        assert seen == ID_FIELDS, f"after a write of {value:#x} on bytes {strobe}: {seen}"


@cocotb.test()
async def start_stop(dut):
    """Start applies the shadow, static writes are refused while running, stop ends on stop_done."""
    env = Env(dut)
    await env.reset()
    await env.write("IRQ_ENABLE", 0x1F)
    # Illegal configurations are refused with CONFIG_ERROR
    for bad in (0 << 16, 257 << 16, (1 << 16) | (11 << 4)):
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
    assert int(dut.cfg_shadow.value) == (3 << 6) | (2 << 2)
    hi_mask = (1 << (env.num_ant - 32)) - 1 if env.num_ant > 32 else 0
    assert int(dut.ant_enable_shadow.value) == 0x0000FFFF | (hi_mask << 32)
    assert dut.running.value == 1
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
    assert dut.running.value == 0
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
    # 8-bit samples are a legal configuration
    await env.write("CONFIG", (4 << 16) | 0x2 | 0x1)
    await env.write("CTRL", 0x1)
    status = await env.read("STATUS")
    assert status & 0x3 == 1 and not status & 0x100, f"8-bit start refused, status {status:#x}"
    assert env.pulses["run_start"] == 2
    assert await env.read("ACTIVE_CONFIG") == (4 << 16) | 0x3


@cocotb.test()
async def counters_and_interrupt(dut):
    """Every event counter counts its pulses, clears, and the interrupt causes follow the events."""
    env = Env(dut)
    await env.reset()
    rng = random.Random(5)
    expected = [0] * EVENTS
    for _ in range(60):
        index = rng.randrange(UNIT_EVENTS)
        cycles = rng.randint(1, 3)
        await env.event(index, cycles)
        expected[index] += cycles
    names = [n for n in REGS if n.startswith("COUNT_")]
    assert len(names) == EVENTS
    for index, name in enumerate(sorted(names, key=addr)):
        assert await env.read(name) == expected[index], name
    # Simultaneous events in one cycle are each counted; inputs 30 and 31 are not used
    dut.events.value = (1 << EVENTS) - 1
    await RisingEdge(dut.clk)
    dut.events.value = 0
    await ClockCycles(dut.clk, 3)
    for index, name in enumerate(sorted(names, key=addr)):
        assert await env.read(name) == expected[index] + (index < UNIT_EVENTS), name
    # Causes 0 to 3 and 6 to 9 (section 5.5); STOPPED and COMMIT_DONE have no event
    status = await env.read("IRQ_STATUS")
    assert status == 0x3CF, f"IRQ_STATUS {status:#x}"
    await env.write("IRQ_STATUS", 0x5)
    assert await env.read("IRQ_STATUS") == 0x3CA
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
    # Records 0 and 1 show in STATUS
    dut.record_state.value = 0xA5_0D
    assert (await env.read("STATUS")) >> 4 & 0xF == 0b1101


def field_bits(register):
    return {name: lsb for name, (lsb, _width) in field_layout(register).items()}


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
    for name in ("MEM_WRITE_ERROR", "MEM_RMW_ERROR", "MEM_READ_ERROR"):
        expected[event[name]] = 1 << cause_bit["MEM_ERROR"]
    expected[event["COMMIT_REFUSED"]] = 1 << cause_bit["COMMIT_REFUSED"]
    expected[event["SK_FLAGGED"]] = 1 << cause_bit["SK_FLAGGED"]
    expected[event["BEAM_DROPPED"]] = 1 << cause_bit["BEAM_DROPPED"]
    assert event["SK_FLAGGED"] == 27 and cause_bit["SK_FLAGGED"] == 8
    assert event["BEAM_DROPPED"] == 29 and cause_bit["BEAM_DROPPED"] == 9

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


# ----------------------------------------------------------------------------
# Commit (sections 5.2, 5.3, 5.5 and 8.8)
# ----------------------------------------------------------------------------
STATUS_PENDING = 1 << 3
STATUS_CONFIG_ERROR = 1 << 8
STATUS_REFUSED = 1 << 9
IRQ_COMMIT_DONE = 1 << 5
IRQ_COMMIT_REFUSED = 1 << 6


async def running_env(dut, config=(2 << 16) | (1 << 4), ants=0xF0F0):
    env = Env(dut)
    await env.reset()
    await env.write("IRQ_ENABLE", 0x7F)
    await env.write("CONFIG", config)
    await env.write("ANT_ENABLE_LO", ants)
    await env.write("CTRL", 0x1)
    assert (await env.read("STATUS")) & 0x3 == 1
    return env


@cocotb.test()
async def commit_accepted(dut):
    """An accepted COMMIT pulses commit once with a copy of the shadow that later writes leave alone."""
    env = await running_env(dut)
    new_config = (7 << 16) | (3 << 4) | 0x3
    await env.write("CONFIG", new_config)
    await env.write("ANT_ENABLE_LO", 0x00FF_00FF)
    await env.write("CTRL", 0x4)
    await ClockCycles(dut.clk, 2)
    mask = (1 << env.num_ant) - 1
    expected = (cfg_bits(new_config), (0x00FF_00FF | (mask >> 32 << 32)) & mask)
    assert env.pulses["commit"] == 1
    assert env.commit_values == [expected], f"commit carried {env.commit_values}"
    # Later shadow writes do not reach the copy
    await env.write("CONFIG", (9 << 16))
    await env.write("ANT_ENABLE_LO", 0x1)
    await env.write("CONFIG", (10 << 16) | 0x1)
    await env.write("ANT_ENABLE_LO", 0x3)
    assert (int(dut.cfg_shadow.value), int(dut.ant_enable_shadow.value)) == expected
    assert env.pulses["run_start"] == 1 and env.pulses["run_stop"] == 0
    # commit_done from hx_ingest sets its cause
    assert not (await env.read("IRQ_STATUS")) & IRQ_COMMIT_DONE
    dut.commit_done.value = 1
    await RisingEdge(dut.clk)
    dut.commit_done.value = 0
    await ClockCycles(dut.clk, 3)
    assert await env.read("IRQ_STATUS") == IRQ_COMMIT_DONE
    await ReadOnly()
    assert dut.irq.value == 1
    await RisingEdge(dut.clk)
    # ACTIVE registers read what hx_ingest reports
    rng = random.Random(21)
    for _ in range(4):
        cfg = rng.getrandbits(15)
        ants = rng.getrandbits(env.num_ant)
        dut.cfg_active.value = cfg
        dut.ant_enable_active.value = ants
        # hx_ingest reports subarray 0's interval in both places
        dut.sub_intervals_active.value = (cfg >> 2) & 0xF
        assert await env.read("ACTIVE_CONFIG") == config_value(cfg)
        assert await env.read("ACTIVE_ANT_LO") == ants & 0xFFFF_FFFF
        assert await env.read("ACTIVE_ANT_HI") == ants >> 32


@cocotb.test()
async def commit_refused_while_pending(dut):
    """COMMIT while pending is refused, sticky until the next accepted COMMIT or START."""
    env = await running_env(dut)
    dut.commit_pending.value = 1
    assert (await env.read("STATUS")) & STATUS_PENDING
    before = (int(dut.cfg_shadow.value), int(dut.ant_enable_shadow.value))
    await env.write("CONFIG", (5 << 16))
    await env.write("CTRL", 0x4)
    status = await env.read("STATUS")
    assert status & STATUS_REFUSED and not status & STATUS_CONFIG_ERROR, f"status {status:#x}"
    assert env.pulses["commit"] == 0
    assert (int(dut.cfg_shadow.value), int(dut.ant_enable_shadow.value)) == before
    assert await env.read("IRQ_STATUS") == IRQ_COMMIT_REFUSED
    # Sticky after the pending commit completes
    await env.write("IRQ_STATUS", IRQ_COMMIT_REFUSED)
    dut.commit_pending.value = 0
    assert (await env.read("STATUS")) & (STATUS_REFUSED | STATUS_PENDING) == STATUS_REFUSED
    assert await env.read("IRQ_STATUS") == 0
    # Cleared by the next accepted COMMIT
    await env.write("CTRL", 0x4)
    assert env.pulses["commit"] == 1
    assert not (await env.read("STATUS")) & STATUS_REFUSED
    # Refused again, then cleared by STOP and START
    dut.commit_pending.value = 1
    await env.write("CTRL", 0x4)
    assert (await env.read("STATUS")) & STATUS_REFUSED
    await env.write("CTRL", 0x2)
    dut.commit_pending.value = 0
    assert (await env.read("STATUS")) & STATUS_REFUSED, "STOP cleared COMMIT_REFUSED"
    dut.stop_done.value = 1
    await RisingEdge(dut.clk)
    dut.stop_done.value = 0
    await env.write("CTRL", 0x1)
    status = await env.read("STATUS")
    assert status & 0x3 == 1 and not status & STATUS_REFUSED, f"status {status:#x}"
    assert env.pulses["commit"] == 1


@cocotb.test()
async def commit_illegal_and_ignored(dut):
    """Illegal shadow, stopped, stopping, with START and with STOP (table of section 5.3)."""
    env = Env(dut)
    await env.reset()
    await env.write("IRQ_ENABLE", 0x7F)
    # Stopped: ignored, no flag
    await env.write("CTRL", 0x4)
    assert env.pulses["commit"] == 0
    assert (await env.read("STATUS")) & (STATUS_REFUSED | STATUS_CONFIG_ERROR) == 0
    # START with COMMIT while stopped: the start applies, the commit is ignored
    await env.write("CONFIG", (6 << 16))
    await env.write("CTRL", 0x5)
    assert env.pulses["run_start"] == 1 and env.pulses["commit"] == 0
    assert int(dut.cfg_shadow.value) == cfg_bits(6 << 16)
    # START with COMMIT while running: both ignored
    await env.write("CONFIG", (8 << 16))
    await env.write("CTRL", 0x5)
    assert env.pulses["run_start"] == 1 and env.pulses["commit"] == 0
    assert int(dut.cfg_shadow.value) == cfg_bits(6 << 16)
    # Illegal shadow: refused with CONFIG_ERROR, not COMMIT_REFUSED
    for bad in (0, 257 << 16, (1 << 16) | (11 << 4)):
        await env.write("CONFIG", bad)
        await env.write("CTRL", 0x4)
        status = await env.read("STATUS")
        assert status & STATUS_CONFIG_ERROR and not status & STATUS_REFUSED, f"{bad:#x}: {status:#x}"
        assert env.pulses["commit"] == 0
        assert int(dut.cfg_shadow.value) == cfg_bits(6 << 16)
    assert await env.read("IRQ_STATUS") == 0
    # Illegal while pending: both refusals are flagged
    dut.commit_pending.value = 1
    await env.write("CTRL", 0x4)
    status = await env.read("STATUS")
    assert status & STATUS_CONFIG_ERROR and status & STATUS_REFUSED, f"status {status:#x}"
    dut.commit_pending.value = 0
    # The next accepted COMMIT clears CONFIG_ERROR and COMMIT_REFUSED
    await env.write("CONFIG", (3 << 16) | (10 << 4))
    await env.write("CTRL", 0x4)
    status = await env.read("STATUS")
    assert not status & (STATUS_CONFIG_ERROR | STATUS_REFUSED), f"status {status:#x}"
    assert env.pulses["commit"] == 1
    assert int(dut.cfg_shadow.value) == cfg_bits((3 << 16) | (10 << 4))
    # COMMIT with STOP: the stop wins
    await env.write("CONFIG", (2 << 16))
    await env.write("CTRL", 0x6)
    assert env.pulses["run_stop"] == 1 and env.pulses["commit"] == 1
    assert (await env.read("STATUS")) & 0x3 == 2
    # Stopping: ignored
    await env.write("CTRL", 0x4)
    assert env.pulses["commit"] == 1
    assert (await env.read("STATUS")) & (STATUS_REFUSED | STATUS_CONFIG_ERROR) == 0
    assert int(dut.cfg_shadow.value) == cfg_bits((3 << 16) | (10 << 4))


async def commit_at_token(dut, env, pending_in_effect_cycle):
    """COMMIT whose write takes effect in the cycle in which commit_pending is
    last high (the pending commit's first token leaves) or first low."""
    count = len(env.write_effects)
    dut.commit_pending.value = 1

    async def follow():
        while len(env.write_effects) <= count:
            await RisingEdge(dut.clk)
        # The monitor counts a cycle at its end, so the cycle now running is
        # env.cycle + 1, and the entry appears at the start of the effect cycle.
        effect = env.write_effects[count]
        assert env.cycle + 1 == effect, f"effect cycle {effect} seen in cycle {env.cycle + 1}"
        if pending_in_effect_cycle:
            await RisingEdge(dut.clk)
        dut.commit_pending.value = 0
        return effect

    task = cocotb.start_soon(follow())
    await env.write("CTRL", 0x4)
    await task
    await ClockCycles(dut.clk, 2)


@cocotb.test()
async def commit_meets_token(dut):
    """A COMMIT in the cycle in which the pending commit's token leaves is refused."""
    env = await running_env(dut)
    await commit_at_token(dut, env, pending_in_effect_cycle=True)
    assert env.pulses["commit"] == 0
    assert (await env.read("STATUS")) & STATUS_REFUSED
    assert (await env.read("IRQ_STATUS")) & IRQ_COMMIT_REFUSED
    # One cycle later, commit_pending is low and the COMMIT is accepted
    await commit_at_token(dut, env, pending_in_effect_cycle=False)
    assert env.pulses["commit"] == 1
    assert not (await env.read("STATUS")) & STATUS_REFUSED



@cocotb.test()
async def irq_clear_meets_commit_done(dut):
    """A write-one-to-clear of COMMIT_DONE in the cycle in which the cause is set leaves it set."""
    env = await running_env(dut)
    await env.write("IRQ_STATUS", 0x7F)
    count = len(env.write_effects)

    async def drop_at_effect():
        # commit_done stays high up to the cycle before the clear takes effect,
        # so the registered set and the clear meet in the effect cycle
        while len(env.write_effects) <= count:
            await RisingEdge(dut.clk)
        assert env.cycle + 1 == env.write_effects[count]
        dut.commit_done.value = 0

    dut.commit_done.value = 1
    task = cocotb.start_soon(drop_at_effect())
    await env.write("IRQ_STATUS", IRQ_COMMIT_DONE)
    await task
    await ClockCycles(dut.clk, 3)
    assert await env.read("IRQ_STATUS") == IRQ_COMMIT_DONE, "clear won over the set in one cycle"
    # A clear alone then clears it
    await env.write("IRQ_STATUS", IRQ_COMMIT_DONE)
    assert await env.read("IRQ_STATUS") == 0


# ----------------------------------------------------------------------------
# Memory errors (sections 5.4 and 5.5)
# ----------------------------------------------------------------------------
MEM_ERROR_COUNTERS = {23: 0x15C, 24: 0x160, 25: 0x164}
IRQ_STATUS_ADDR = 0x040
IRQ_MEM_ERROR = 1 << 7


@cocotb.test()
async def mem_error_counters(dut):
    """Events 23 to 25 count at 0x15C to 0x164, set MEM_ERROR, and reset clears both."""
    env = Env(dut)
    await env.reset()
    await env.write("IRQ_ENABLE", IRQ_MEM_ERROR)
    rng = random.Random(23)
    expected = {index: 0 for index in MEM_ERROR_COUNTERS}
    for index in MEM_ERROR_COUNTERS:
        cycles = rng.randint(1, 4)
        await env.event(index, cycles)
        expected[index] += cycles
        assert await env.read(IRQ_STATUS_ADDR) == IRQ_MEM_ERROR, f"event {index}: IRQ_STATUS"
        await ReadOnly()
        assert dut.irq.value == 1, f"event {index}: irq low"
        await RisingEdge(dut.clk)
        await env.write(IRQ_STATUS_ADDR, IRQ_MEM_ERROR)
        assert await env.read(IRQ_STATUS_ADDR) == 0, f"event {index}: MEM_ERROR not cleared"

    # All three in one cycle count once each and set one cause
    dut.events.value = sum(1 << index for index in MEM_ERROR_COUNTERS)
    await RisingEdge(dut.clk)
    dut.events.value = 0
    await ClockCycles(dut.clk, 3)
    for index, offset in MEM_ERROR_COUNTERS.items():
        expected[index] += 1
        assert await env.read(offset) == expected[index], f"COUNT[{index}] at {offset:#x}"
    assert await env.read(IRQ_STATUS_ADDR) == IRQ_MEM_ERROR

    # A reset with the cause set leaves neither the counts nor the cause
    await env.reset()
    for index, offset in MEM_ERROR_COUNTERS.items():
        assert await env.read(offset) == 0, f"COUNT[{index}] after reset"
    assert await env.read(IRQ_STATUS_ADDR) == 0
    await ReadOnly()
    assert dut.irq.value == 0


# ----------------------------------------------------------------------------
# Subarrays (sections 5.1 to 5.5)
# ----------------------------------------------------------------------------
EVENT_INTEGRATION_SENT = 20
STATUS_RUN = 0x3


def sub_config(blocks, interval=0):
    return (interval << 8) | blocks


# Walsh fields (enable, step, blank, offset) after reset (section 5.1)
WALSH_RESET = (0, 0, 0, 0)


def walsh_ctrl(walsh):
    enable, step, blank, _offset = walsh
    return enable | (step << 4) | (blank << 8)


def walsh_bus(walsh):
    """Bus order {offset[15:0], blank[7:0], step[3:0], enable} (section 8.8)."""
    enable, step, blank, offset = walsh
    return enable | (step << 1) | (blank << 5) | (offset << 13)


def index_bus(index):
    """Antenna a in bits 7a+6:7a."""
    return sum(value << (7 * a) for a, value in enumerate(index))


def index_word(index, word):
    """WALSH_INDEX[word] as read: antenna 4i+j in bits 8j+6:8j."""
    return sum(index[4 * word + j] << (8 * j) for j in range(4) if 4 * word + j < len(index))


class RulesRef:
    """The refusal rules of section 5.3 on a copy of the values that the last
    accepted START or COMMIT applied."""

    def __init__(self, num_ant):
        self.num_blocks = num_ant // 8
        self.num_ant = num_ant
        self.blocks = [build_blocks(num_ant), 0, 0, 0]
        self.globals = (0, 0, 1)
        self.enable = (1 << num_ant) - 1
        self.walsh = WALSH_RESET
        self.index = [0] * num_ant

    def broken(self, named, shadow_blocks, mode, width, groups, enable, walsh=WALSH_RESET,
               index=None, tpg=0):
        index = [0] * self.num_ant if index is None else index
        result = [shadow_blocks[s] if named >> s & 1 else self.blocks[s] for s in range(NUM_SUB)]
        kept = [self.blocks[s] for s in range(NUM_SUB) if not named >> s & 1]
        rules = set()
        if any(result[s] & result[u] for s in range(NUM_SUB) for u in range(s + 1, NUM_SUB)):
            rules.add(1)
        if mode == 1 and any((r >> (2 * m) & 1) != (r >> (2 * m + 1) & 1)
                             for r in result for m in range(4)):
            rules.add(2)
        if any(r >> self.num_blocks for r in result):
            rules.add(3)
        if not any(result):
            rules.add(4)
        if (mode, width, groups) != self.globals and any(kept):
            rules.add(5)
        kept_blocks = 0
        for b in kept:
            kept_blocks |= b
        changed = enable ^ self.enable
        if any(changed >> a & 1 and kept_blocks >> (a // 8) & 1 for a in range(self.num_ant)):
            rules.add(6)
        # Walsh rules 7 to 10 on the fields as written
        w_enable, step, blank, _offset = walsh
        if w_enable and (step > 8 or blank >= 2 ** step):
            rules.add(7)
        if walsh != self.walsh and any(kept):
            rules.add(8)
        if any(index[a] != self.index[a] and kept_blocks >> (a // 8) & 1 for a in range(self.num_ant)):
            rules.add(9)
        if tpg and (walsh != self.walsh or list(index) != self.index):
            rules.add(10)
        return rules, result

    def apply(self, result, mode, width, groups, enable, walsh=WALSH_RESET, index=None):
        self.blocks = list(result)
        self.globals = (mode, width, groups)
        self.enable = enable
        self.walsh = walsh
        self.index = [0] * self.num_ant if index is None else list(index)


class SubEnv:
    """Register-level view of the shadow values, mirrored for the reference."""

    def __init__(self, env):
        self.env = env
        self.ref = RulesRef(env.num_ant)
        self.blocks = [build_blocks(env.num_ant), 0, 0, 0]
        self.intervals = [0, 0, 0, 0]
        self.mode, self.width, self.groups = 0, 0, 1
        self.enable = (1 << env.num_ant) - 1
        self.walsh = WALSH_RESET
        self.index = [0] * env.num_ant
        self.tpg = 0

    async def set_walsh(self, enable=None, step=None, blank=None, offset=None):
        old = self.walsh
        self.walsh = tuple(o if n is None else n for o, n in zip(old, (enable, step, blank, offset)))
        await self.env.write("WALSH_CTRL", walsh_ctrl(self.walsh))
        await self.env.write("WALSH_OFFSET", self.walsh[3])

    async def set_index(self, antenna, value):
        self.index[antenna] = value
        word = antenna // 4
        await self.env.write(f"WALSH_INDEX{word}", index_word(self.index, word))

    async def set_tpg(self, enable):
        self.tpg = enable
        assert await self.env.write("TPG_CTRL", (1 << 16) | enable) == AxiResp.OKAY

    async def set_sub(self, s, blocks, interval=0):
        self.blocks[s] = blocks
        self.intervals[s] = interval
        await self.env.write(f"SUB_CONFIG{s}", sub_config(blocks, interval))

    async def set_config(self, mode=None, width=None, groups=None):
        self.mode = self.mode if mode is None else mode
        self.width = self.width if width is None else width
        self.groups = self.groups if groups is None else groups
        await self.env.write("CONFIG", (self.groups << 16) | (self.intervals[0] << 4) |
                             (self.width << 1) | self.mode)

    async def set_enable(self, enable):
        self.enable = enable
        await self.env.write("ANT_ENABLE_LO", enable & 0xFFFF_FFFF)
        await self.env.write("ANT_ENABLE_HI", enable >> 32)

    def expected_rules(self, named):
        return self.ref.broken(named, self.blocks, self.mode, self.width, self.groups, self.enable,
                               self.walsh, self.index, self.tpg)

    async def control(self, bits, named_field, expect=None):
        """Writes CTRL and checks the outcome against the reference. Returns the
        set of broken rules."""
        env = self.env
        named = named_field if named_field else 0xF
        if bits & 0x1:
            named = 0xF
        rules, result = self.expected_rules(named)
        if bits & 0x1:
            # A START is held to rules 1 to 4 and 7 (section 5.2)
            rules = {r for r in rules if r <= 4 or r == 7}
        if expect is not None:
            assert rules == expect, f"test case breaks rules {rules}, meant {expect}"
        before_count = await env.read("COUNT_COMMIT_REFUSED")
        before_commits = env.pulses["commit"]
        before_starts = env.pulses["run_start"]
        await env.write("IRQ_STATUS", 0xFF)
        await env.write("CTRL", bits | (named_field << 4))
        await ClockCycles(env.dut.clk, 4)
        status = await env.read("STATUS")
        count = await env.read("COUNT_COMMIT_REFUSED")
        irq_status = await env.read("IRQ_STATUS")
        pulses = env.pulses["run_start"] - before_starts + env.pulses["commit"] - before_commits
        if rules:
            assert pulses == 0, f"refused control {bits:#x} still pulsed"
            assert status & STATUS_REFUSED, f"rules {rules}: STATUS {status:#x}"
            assert count == before_count + 1, f"rules {rules}: COUNT[26] {before_count} -> {count}"
            assert irq_status & IRQ_COMMIT_REFUSED, f"rules {rules}: IRQ_STATUS {irq_status:#x}"
        else:
            assert pulses == 1, f"accepted control {bits:#x} gave {pulses} pulses"
            assert not status & STATUS_REFUSED, f"STATUS {status:#x}"
            assert count == before_count
            assert not irq_status & IRQ_COMMIT_REFUSED
            self.ref.apply(result, self.mode, self.width, self.groups, self.enable, self.walsh,
                           self.index)
        return rules


async def sub_running(dut, blocks=(0b0011, 0b1100, 0, 0)):
    env = Env(dut)
    await env.reset()
    await env.write("IRQ_ENABLE", 0xFF)
    sub = SubEnv(env)
    for s, b in enumerate(blocks):
        await sub.set_sub(s, b)
    await sub.set_config(groups=2)
    assert await sub.control(0x1, 0, expect=set()) == set()
    assert (await env.read("STATUS")) & STATUS_RUN == 1
    return env, sub


@cocotb.test()
async def sub_registers(dut):
    """SUB_CONFIG fields, the INTERVAL alias with CONFIG, ACTIVE_SUB, ACTIVE_CONFIG and RECORD_STATE."""
    env = Env(dut)
    await env.reset()
    rng = random.Random(31)
    for s in range(NUM_SUB):
        value = rng.getrandbits(32)
        assert await env.write(f"SUB_CONFIG{s}", value) == AxiResp.OKAY
        assert await env.read(f"SUB_CONFIG{s}") == value & 0xFFF, f"SUB_CONFIG{s}"
    # All eight BLOCKS bits are stored in both builds
    await env.write("SUB_CONFIG2", 0xFF)
    assert await env.read("SUB_CONFIG2") == 0xFF

    # INTERVAL of subarray 0 and of CONFIG are one register
    await env.write("CONFIG", (3 << 16) | (7 << 4))
    assert (await env.read("SUB_CONFIG0")) >> 8 & 0xF == 7
    await env.write("SUB_CONFIG0", sub_config(0x5A, 9))
    assert await env.read("CONFIG") == (3 << 16) | (9 << 4)
    assert await env.read("SUB_CONFIG0") == sub_config(0x5A, 9)
    # A byte write of BLOCKS leaves the interval, a byte write of CONFIG bits
    # 23:16 leaves it too
    await env.write("SUB_CONFIG0", 0x0000_0033, strobe_bytes=(0, 1))
    assert await env.read("SUB_CONFIG0") == sub_config(0x33, 9)
    await env.write("CONFIG", 0x00FF_0000, strobe_bytes=(2, 3))
    assert (await env.read("SUB_CONFIG0")) >> 8 & 0xF == 9
    await env.write("SUB_CONFIG0", 0x0000_0200, strobe_bytes=(1, 2))
    assert await env.read("SUB_CONFIG0") == sub_config(0x33, 2)
    assert (await env.read("CONFIG")) >> 4 & 0xF == 2
    # Other subarrays have their own intervals
    await env.write("SUB_CONFIG1", sub_config(0x01, 4))
    assert (await env.read("CONFIG")) >> 4 & 0xF == 2
    assert await env.read("SUB_CONFIG1") == sub_config(0x01, 4)

    # Values in force come from hx_ingest
    for _ in range(4):
        blocks = rng.getrandbits(32)
        intervals = rng.getrandbits(16)
        dut.sub_blocks_active.value = blocks
        dut.sub_intervals_active.value = intervals
        for s in range(NUM_SUB):
            expected = ((intervals >> (4 * s) & 0xF) << 8) | (blocks >> (8 * s) & 0xFF)
            assert await env.read(f"ACTIVE_SUB{s}") == expected, f"ACTIVE_SUB{s}"
        # ACTIVE_CONFIG.INTERVAL is ACTIVE_SUB[0].INTERVAL
        assert (await env.read("ACTIVE_CONFIG")) >> 4 & 0xF == intervals & 0xF

    # Record states
    for _ in range(4):
        states = rng.getrandbits(16)
        dut.record_state.value = states
        assert await env.read("RECORD_STATE") == states
        fields = field_layout("STATUS")
        status = await env.read("STATUS")
        lsb0, _ = fields["RECORD0_STATE"]
        lsb1, _ = fields["RECORD1_STATE"]
        assert (status >> lsb0 & 3, status >> lsb1 & 3) == (states & 3, states >> 2 & 3)

    # Writes to the read-only subarray registers are ignored with OKAY
    for name in ("ACTIVE_SUB1", "SUB_SENT2", "RECORD_STATE"):
        before = await env.read(name)
        assert await env.write(name, 0xFFFF_FFFF) == AxiResp.OKAY
        assert await env.read(name) == before


@cocotb.test()
async def sub_sent_counters(dut):
    """SUB_SENT counts INTEGRATION_SENT by subarray, COUNT[20] counts all, CLEAR_COUNTERS clears."""
    env = Env(dut)
    await env.reset()
    rng = random.Random(41)
    expected = [0] * NUM_SUB
    total = 0
    for _ in range(40):
        s = rng.randrange(NUM_SUB)
        cycles = rng.randint(1, 3)
        dut.integration_sent_sub.value = s
        dut.events.value = 1 << EVENT_INTEGRATION_SENT
        await ClockCycles(dut.clk, cycles)
        dut.events.value = 0
        dut.integration_sent_sub.value = rng.randrange(NUM_SUB)
        await ClockCycles(dut.clk, rng.randint(1, 3))
        expected[s] += cycles
        total += cycles
    for s in range(NUM_SUB):
        assert await env.read(f"SUB_SENT{s}") == expected[s], f"SUB_SENT{s}"
    assert await env.read("COUNT_INTEGRATION_SENT") == total
    await env.write("CTRL", 0x8)
    await ClockCycles(dut.clk, 2)
    for s in range(NUM_SUB):
        assert await env.read(f"SUB_SENT{s}") == 0, f"SUB_SENT{s} after CLEAR_COUNTERS"
    # Reset clears them too
    dut.integration_sent_sub.value = 3
    await env.event(EVENT_INTEGRATION_SENT, 2)
    assert await env.read("SUB_SENT3") == 2
    await env.reset()
    assert await env.read("SUB_SENT3") == 0


@cocotb.test()
async def commit_rules(dut):
    """Each refusal rule 1 to 6 refuses a COMMIT with the flag, event 26 and the interrupt cause."""
    env, sub = await sub_running(dut)
    large = env.num_ant == 64

    # Rule 1: subarray 2 takes a block of subarray 0
    await sub.set_sub(2, 0b0001)
    assert await sub.control(0x4, 0b0100, expect={1}) == {1}
    await sub.set_sub(2, 0)

    # Rule 2: parallel hand with blocks 0 and 1 split
    await sub.set_config(mode=1)
    await sub.set_sub(0, 0b0001)
    await sub.control(0x4, 0, expect={2})
    await sub.set_sub(0, 0b0011)
    await sub.control(0x4, 0, expect=set())
    await sub.set_config(mode=0)
    await sub.control(0x4, 0, expect=set())

    # Rule 3: a missing block (only the small build lacks block 4)
    await sub.set_sub(2, 0x10)
    await sub.control(0x4, 0b0100, expect=({3} if not large else set()))
    await sub.set_sub(2, 0)
    if large:
        await sub.control(0x4, 0b0100, expect=set())

    # Rule 4: every mask empty
    for s in range(NUM_SUB):
        await sub.set_sub(s, 0)
    await sub.control(0x4, 0, expect={4})
    await sub.set_sub(0, 0b0011)
    await sub.set_sub(1, 0b1100)

    # Rule 5: a global field changes while unnamed subarray 1 has blocks
    await sub.set_config(groups=5)
    await sub.control(0x4, 0b0001, expect={5})
    await sub.control(0x4, 0b0011, expect=set())

    # Rule 6: an enable of subarray 1's block 2 changes, subarray 1 not named
    await sub.set_enable(sub.enable & ~(1 << 17))
    await sub.control(0x4, 0b0001, expect={6})
    await sub.control(0x4, 0b0010, expect=set())
    # An enable of subarray 0's own block is fine when 0 is named
    await sub.set_enable(sub.enable & ~(1 << 3))
    await sub.control(0x4, 0b0001, expect=set())

    # STATUS.COMMIT_REFUSED is cleared by the accepted commit, and
    # CONFIG_ERROR was never set by a rule
    status = await env.read("STATUS")
    assert not status & (STATUS_REFUSED | STATUS_CONFIG_ERROR), f"STATUS {status:#x}"


@cocotb.test()
async def commit_empty_named(dut):
    """A COMMIT naming only an empty subarray changes enables of blocks in no subarray."""
    env, sub = await sub_running(dut, blocks=(0b0011, 0b0100, 0, 0))
    count = len(env.commit_subs)
    # Antenna 25 is in block 3, which no subarray holds
    await sub.set_enable(sub.enable & ~(1 << 25))
    await sub.set_sub(3, 0, 6)
    await sub.control(0x4, 0b1000, expect=set())
    assert env.commit_subs[count:] == [(0b1000, 0b0011 | 0b0100 << 8, 6 << 12)], env.commit_subs
    # The same change inside subarray 1's block is refused by rule 6
    await sub.set_enable(sub.enable & ~(1 << 16))
    await sub.control(0x4, 0b1000, expect={6})


@cocotb.test()
async def commit_named_values(dut):
    """A COMMIT passes every shadow mask and interval with the named set, 0 naming all four."""
    env, sub = await sub_running(dut, blocks=(0b0001, 0b0010, 0, 0))
    rng = random.Random(53)
    await sub.set_sub(1, 0b0010, 3)
    await sub.set_sub(2, 0b0100, 5)
    await sub.set_sub(3, 0, 9)
    await sub.control(0x4, 0b0100, expect=set())
    blocks = 0b0001 | 0b0010 << 8 | 0b0100 << 16
    intervals = 3 << 4 | 5 << 8 | 9 << 12
    assert env.commit_subs[-1] == (0b0100, blocks, intervals), env.commit_subs[-1]
    # Later shadow writes do not reach the copy
    await sub.set_sub(3, 0b1000, 1)
    assert (int(dut.sub_blocks_shadow.value), int(dut.sub_intervals_shadow.value)) == (blocks, intervals)
    await sub.control(0x4, 0, expect=set())
    assert env.commit_subs[-1] == (0xF, blocks | 0b1000 << 24, 3 << 4 | 5 << 8 | 1 << 12)

    # Random commits against the reference
    accepted = refused = 0
    for _ in range(30):
        for s in range(NUM_SUB):
            if rng.random() < 0.4:
                await sub.set_sub(s, rng.choice((0, 0b0001, 0b0010, 0b0011, 0b0100, 0b1100,
                                                 0x30, 0xC0)), rng.randrange(11))
        if rng.random() < 0.3:
            await sub.set_config(mode=rng.randrange(2), groups=rng.choice((2, 3)))
        if rng.random() < 0.3:
            await sub.set_enable(sub.enable ^ (1 << rng.randrange(env.num_ant)))
        named = rng.randrange(16)
        if await sub.control(0x4, named):
            refused += 1
        else:
            accepted += 1
            want = 0xF if named == 0 else named
            assert env.commit_subs[-1][0] == want
    assert accepted and refused, f"{accepted} accepted, {refused} refused"


@cocotb.test()
async def start_rules(dut):
    """A START is refused on each mask rule 1 to 4, and on a rule and an illegal value both are flagged."""
    env = Env(dut)
    await env.reset()
    await env.write("IRQ_ENABLE", 0xFF)
    sub = SubEnv(env)
    large = env.num_ant == 64
    await sub.set_config(groups=2)

    await sub.set_sub(1, 0b0001)
    await sub.control(0x1, 0, expect={1})
    await sub.set_sub(1, 0)

    await sub.set_config(mode=1)
    await sub.set_sub(0, 0b0111)
    await sub.control(0x1, 0, expect={2})
    await sub.set_config(mode=0)

    await sub.set_sub(0, 0b1_0000 | 0b0011)
    if not large:
        await sub.control(0x1, 0, expect={3})

    await sub.set_sub(0, 0)
    await sub.control(0x1, 0, expect={4})
    status = await env.read("STATUS")
    assert status & STATUS_RUN == 0 and not status & STATUS_CONFIG_ERROR, f"STATUS {status:#x}"

    # An illegal interval of subarray 2 and an overlap: both flags
    await sub.set_sub(0, 0b0011)
    await sub.set_sub(2, 0b0010, 11)
    count = await env.read("COUNT_COMMIT_REFUSED")
    await env.write("CTRL", 0x1)
    status = await env.read("STATUS")
    assert status & STATUS_RUN == 0
    assert status & STATUS_CONFIG_ERROR and status & STATUS_REFUSED, f"STATUS {status:#x}"
    assert await env.read("COUNT_COMMIT_REFUSED") == count + 1

    # The legal start clears both flags
    await sub.set_sub(2, 0b0100, 10)
    await sub.control(0x1, 0, expect=set())
    status = await env.read("STATUS")
    assert status & STATUS_RUN == 1 and not status & (STATUS_CONFIG_ERROR | STATUS_REFUSED)
    assert (await env.read("ACTIVE_SUB2")) == sub_config(0b0100, 10)


# ----------------------------------------------------------------------------
# Spectral kurtosis (sections 3.7, 5.1 to 5.5, 7.2 and 8.8)
# ----------------------------------------------------------------------------
SK_ENABLE_MASK = 0xF
IRQ_SK_FLAGGED = 1 << 8
EVENT_SK_FLAGGED = 27
SK_WINDOW_NAMES = [f"SK_WINDOW{s}" for s in range(NUM_SUB)]
ACTIVE_SK_NAMES = [f"ACTIVE_SK_WINDOW{s}" for s in range(NUM_SUB)]
STROBES = (None, (0, 1), (1, 2), (2, 3), (3, 4), (0, 2), (2, 4), (1, 3))


def merge_bytes(old, value, strobe):
    """Register value after a write of value on the byte lanes of strobe."""
    if strobe is None:
        return value
    lo, hi = strobe
    lanes = sum(0xFF << (8 * b) for b in range(lo, hi))
    return (old & ~lanes) | (value & lanes)


def sk_shadow(dut):
    return int(dut.sk_enable_shadow.value), int(dut.sk_windows_shadow.value)


async def sk_flag(env, antennas, event=True, status=True):
    """Pulses sk_flag for one cycle per antenna, back to back, with events[27]
    beside it as the top level drives it."""
    dut = env.dut
    for a in antennas:
        dut.sk_flag.value = int(status)
        dut.sk_flag_ant.value = a
        dut.events.value = (1 << EVENT_SK_FLAGGED) if event else 0
        await RisingEdge(dut.clk)
    dut.sk_flag.value = 0
    dut.sk_flag_ant.value = 0
    dut.events.value = 0
    await ClockCycles(dut.clk, 3)


async def sk_status(env):
    return (await env.read("SK_STATUS_HI")) << 32 | await env.read("SK_STATUS_LO")


@cocotb.test()
async def sk_registers(dut):
    """SK_ENABLE and SK_WINDOW reset, RW with byte strobes, stay off the shadow ports, and ACTIVE reads hx_ingest."""
    env = Env(dut)
    await env.reset()
    for name in ["SK_ENABLE", "ACTIVE_SK_ENABLE", "SK_STATUS_LO", "SK_STATUS_HI"]:
        assert await env.read(name) == 0, name
    for name in SK_WINDOW_NAMES + ACTIVE_SK_NAMES:
        assert await env.read(name) == SK_WINDOW_RESET, name
    assert sk_shadow(dut) == (0, sk_windows_value([SK_WINDOW_RESET] * NUM_SUB))

    # Full writes keep ENABLE 3:0 and all 32 window bits
    rng = random.Random(61)
    enable = 0
    windows = [SK_WINDOW_RESET] * NUM_SUB
    for _ in range(6):
        value = rng.getrandbits(32)
        assert await env.write("SK_ENABLE", value) == AxiResp.OKAY
        enable = value & SK_ENABLE_MASK
        assert await env.read("SK_ENABLE") == enable
        for s in rng.sample(range(NUM_SUB), NUM_SUB):
            value = rng.getrandbits(32)
            assert await env.write(SK_WINDOW_NAMES[s], value) == AxiResp.OKAY
            windows[s] = value
        for s in range(NUM_SUB):
            assert await env.read(SK_WINDOW_NAMES[s]) == windows[s], SK_WINDOW_NAMES[s]

    # Byte strobes
    for strobe in STROBES:
        value = rng.getrandbits(32)
        await env.write("SK_ENABLE", value, strobe_bytes=strobe)
        enable = merge_bytes(enable, value, strobe) & SK_ENABLE_MASK
        assert await env.read("SK_ENABLE") == enable, f"SK_ENABLE strobe {strobe}"
        s = rng.randrange(NUM_SUB)
        value = rng.getrandbits(32)
        await env.write(SK_WINDOW_NAMES[s], value, strobe_bytes=strobe)
        windows[s] = merge_bytes(windows[s], value, strobe)
        for u in range(NUM_SUB):
            assert await env.read(SK_WINDOW_NAMES[u]) == windows[u], f"strobe {strobe} on {s}"

    # Stopped, so nothing reached the copy
    assert sk_shadow(dut) == (0, sk_windows_value([SK_WINDOW_RESET] * NUM_SUB))
    assert env.sk_shadow_moves == [], env.sk_shadow_moves

    # Values in force come from hx_ingest
    for _ in range(6):
        active_enable = rng.getrandbits(4)
        active_windows = [rng.getrandbits(32) for _ in range(NUM_SUB)]
        dut.sk_enable_active.value = active_enable
        dut.sk_windows_active.value = sk_windows_value(active_windows)
        assert await env.read("ACTIVE_SK_ENABLE") == active_enable
        for s in range(NUM_SUB):
            assert await env.read(ACTIVE_SK_NAMES[s]) == active_windows[s], ACTIVE_SK_NAMES[s]
        # The shadow registers are not the values in force
        assert await env.read("SK_ENABLE") == enable
        assert [await env.read(n) for n in SK_WINDOW_NAMES] == windows

    # Writes to the read-only registers are ignored with OKAY
    for name in ["ACTIVE_SK_ENABLE"] + ACTIVE_SK_NAMES:
        before = await env.read(name)
        assert await env.write(name, before ^ 0xFFFF_FFFF) == AxiResp.OKAY, name
        assert await env.read(name) == before, name


@cocotb.test()
async def sk_shadow_copy(dut):
    """The SK shadow ports take the registers only at an accepted START or COMMIT and hold through later writes."""
    env = Env(dut)
    await env.reset()
    await env.write("IRQ_ENABLE", 0x1FF)
    rng = random.Random(67)
    sub = SubEnv(env)
    await sub.set_sub(0, 0b0011)
    await sub.set_sub(1, 0b1100)
    await sub.set_config(groups=2)
    reset_copy = (0, sk_windows_value([SK_WINDOW_RESET] * NUM_SUB))

    async def program():
        enable = rng.getrandbits(4)
        windows = [rng.getrandbits(32) for _ in range(NUM_SUB)]
        await env.write("SK_ENABLE", enable)
        for s in range(NUM_SUB):
            await env.write(SK_WINDOW_NAMES[s], windows[s])
        return enable, sk_windows_value(windows)

    # Writes while stopped wait for the START
    first = await program()
    await ClockCycles(dut.clk, 4)
    assert sk_shadow(dut) == reset_copy
    await sub.control(0x1, 0, expect=set())
    assert env.start_sk == [first], env.start_sk
    assert sk_shadow(dut) == first
    # The stand-in for hx_ingest applied the start, so ACTIVE reads the copy
    assert await env.read("ACTIVE_SK_ENABLE") == first[0]
    for s in range(NUM_SUB):
        assert await env.read(ACTIVE_SK_NAMES[s]) == first[1] >> (32 * s) & 0xFFFF_FFFF

    # Writes while running wait for the COMMIT
    second = await program()
    await ClockCycles(dut.clk, 4)
    assert sk_shadow(dut) == first
    await sub.control(0x4, 0b0010, expect=set())
    assert env.commit_sk == [second], env.commit_sk
    assert env.commit_subs[-1][0] == 0b0010
    assert sk_shadow(dut) == second
    assert await env.read("ACTIVE_SK_ENABLE") == first[0], "ACTIVE follows hx_ingest, not the commit"

    # Later writes leave the pending commit's copy
    dut.commit_pending.value = 1
    third = await program()
    await ClockCycles(dut.clk, 4)
    assert sk_shadow(dut) == second
    # A COMMIT refused while pending leaves it too
    await env.write("CTRL", 0x4)
    assert (await env.read("STATUS")) & STATUS_REFUSED
    assert sk_shadow(dut) == second and len(env.commit_sk) == 1
    dut.commit_pending.value = 0

    # A COMMIT refused by a rule or for an illegal value leaves it
    await sub.set_sub(2, 0b0001)
    await sub.control(0x4, 0b0100, expect={1})
    assert sk_shadow(dut) == second
    await sub.set_sub(2, 0)
    await env.write("CONFIG", 0)
    await env.write("CTRL", 0x4)
    assert (await env.read("STATUS")) & STATUS_CONFIG_ERROR
    assert sk_shadow(dut) == second and len(env.commit_sk) == 1
    await sub.set_config(groups=2)

    # The next accepted COMMIT carries the newest shadow values
    await sub.control(0x4, 0, expect=set())
    assert env.commit_sk[-1] == third
    assert sk_shadow(dut) == third

    # STOP leaves the copy, and the next START carries the newest values
    await env.write("CTRL", 0x2)
    fourth = await program()
    await ClockCycles(dut.clk, 4)
    assert sk_shadow(dut) == third
    dut.stop_done.value = 1
    await RisingEdge(dut.clk)
    dut.stop_done.value = 0
    await ClockCycles(dut.clk, 2)
    # START written with COMMIT: the START applies and the COMMIT is ignored
    await sub.control(0x5, 0, expect=set())
    assert env.start_sk[-1] == fourth and len(env.commit_sk) == 2
    assert sk_shadow(dut) == fourth

    assert env.sk_shadow_moves == [], f"SK shadow ports moved without a pulse: {env.sk_shadow_moves}"


@cocotb.test()
async def sk_values_not_checked(dut):
    """No SK value is refused or checked for legality, and an SK-only COMMIT of one subarray is ordinary."""
    env = Env(dut)
    await env.reset()
    await env.write("IRQ_ENABLE", 0x1FF)
    sub = SubEnv(env)
    await sub.set_sub(0, 0b0011)
    await sub.set_sub(1, 0b0100)
    await sub.set_config(groups=3)

    # LOWER above UPPER, all ones, all zeros, enables of empty subarrays
    cases = [
        (0xF, [0x0000_FFFF, 0xFFFF_FFFF, 0, 0x1800_2800]),
        (0b1100, [0, 0, 0xFFFF_0000, 0x0001_0001]),
        (0, [SK_WINDOW_RESET] * NUM_SUB),
    ]
    enable, windows = cases[0]
    await env.write("SK_ENABLE", enable)
    for s in range(NUM_SUB):
        await env.write(SK_WINDOW_NAMES[s], windows[s])
    await sub.control(0x1, 0, expect=set())
    status = await env.read("STATUS")
    assert status & STATUS_RUN == 1 and not status & (STATUS_CONFIG_ERROR | STATUS_REFUSED)
    assert env.start_sk[-1] == (enable, sk_windows_value(windows))

    # SK values alone, naming one subarray while the other keeps its blocks
    # (rules 5 and 6 look at the global fields and antenna enables only)
    for named in (0b0001, 0b0010, 0b1000):
        for enable, windows in cases[1:]:
            await env.write("SK_ENABLE", enable)
            for s in range(NUM_SUB):
                await env.write(SK_WINDOW_NAMES[s], windows[s])
            await sub.control(0x4, named, expect=set())
            assert env.commit_sk[-1] == (enable, sk_windows_value(windows))
            assert env.commit_subs[-1][0] == named
    status = await env.read("STATUS")
    assert not status & (STATUS_CONFIG_ERROR | STATUS_REFUSED), f"STATUS {status:#x}"
    assert await env.read("COUNT_COMMIT_REFUSED") == 0
    assert env.sk_shadow_moves == [], env.sk_shadow_moves


@cocotb.test()
async def sk_status_flags(dut):
    """SK_STATUS takes a bit per flagged antenna, back to back, clears by writing one, HI zero in the small build."""
    env = Env(dut)
    await env.reset()
    rng = random.Random(71)
    ants = env.num_ant
    full = (1 << ants) - 1

    # Every antenna once, then a random order with repeats and back-to-back pulses
    expected = 0
    for a in range(ants):
        await sk_flag(env, [a])
        expected |= 1 << a
        assert await sk_status(env) == expected, f"antenna {a}"
    assert expected == full
    assert await env.write("SK_STATUS_LO", 0xFFFF_FFFF) == AxiResp.OKAY
    # RW1C in both builds, without storage in the small build
    assert await env.write("SK_STATUS_HI", 0xFFFF_FFFF) == AxiResp.OKAY
    expected = 0
    assert await sk_status(env) == expected
    for _ in range(6):
        flagged = [rng.randrange(ants) for _ in range(rng.randint(1, 6))]
        await sk_flag(env, flagged)
        for a in flagged:
            expected |= 1 << a
        assert await sk_status(env) == expected, f"after {flagged}"
        # Clear a random set of bits by writing one, in one half or both
        clear = rng.getrandbits(64) & full
        await env.write("SK_STATUS_LO", clear & 0xFFFF_FFFF)
        if rng.random() < 0.5:
            await env.write("SK_STATUS_HI", clear >> 32)
        else:
            clear &= 0xFFFF_FFFF
        expected &= ~clear
        assert await sk_status(env) == expected, f"after clearing {clear:#x}"

    # Both halves in one run (antennas 0, 31 and, in the large build, 32 and 63)
    edge = [a for a in (0, 31, 32, 63) if a < ants]
    await sk_flag(env, edge)
    for a in edge:
        expected |= 1 << a
    assert await env.read("SK_STATUS_LO") == expected & 0xFFFF_FFFF
    assert await env.read("SK_STATUS_HI") == expected >> 32
    if ants <= 32:
        assert expected >> 32 == 0

    # Byte strobes of a clear: ones on the lanes not written do nothing
    await sk_flag(env, range(min(ants, 32)))
    expected |= 0xFFFF_FFFF & full
    await env.write("SK_STATUS_LO", 0xFFFF_FFFF, strobe_bytes=(1, 2))
    expected &= ~0x0000_FF00
    assert await env.read("SK_STATUS_LO") == expected & 0xFFFF_FFFF
    await env.write("SK_STATUS_LO", 0)
    assert await env.read("SK_STATUS_LO") == expected & 0xFFFF_FFFF, "a zero cleared a bit"

    # sk_flag sets the status alone, events[27] counts and sets the cause alone
    await env.write("SK_STATUS_LO", 0xFFFF_FFFF)
    await env.write("SK_STATUS_HI", 0xFFFF_FFFF)
    await env.write("CTRL", 0x8)
    await env.write("IRQ_STATUS", 0x1FF)
    assert await env.read("COUNT_SK_FLAGGED") == 0
    assert await env.read("IRQ_STATUS") == 0
    await sk_flag(env, [5], event=False)
    assert await sk_status(env) == 1 << 5
    assert await env.read("COUNT_SK_FLAGGED") == 0
    assert await env.read("IRQ_STATUS") == 0
    await sk_flag(env, [9], status=False)
    assert await sk_status(env) == 1 << 5
    assert await env.read("COUNT_SK_FLAGGED") == 1
    assert await env.read("IRQ_STATUS") == IRQ_SK_FLAGGED


@cocotb.test()
async def sk_set_meets_clear(dut):
    """A flag and a write of one to its SK_STATUS bit, or event 27 and a clear of cause 8, in one cycle leave the bit set."""
    env = Env(dut)
    await env.reset()
    high = env.num_ant - 1
    other = high - 1
    half, shift = ("SK_STATUS_HI", 32) if high >= 32 else ("SK_STATUS_LO", 0)

    async def held_until_effect(register, value, antenna):
        """Holds sk_flag and events[27] up to the cycle before the write takes
        effect. hx_csr registers both inputs once, as it does every event, so
        the set and the clear meet in the effect cycle."""
        count = len(env.write_effects)

        async def drop():
            while len(env.write_effects) <= count:
                await RisingEdge(dut.clk)
            dut.sk_flag.value = 0
            dut.events.value = 0

        dut.sk_flag.value = 1
        dut.sk_flag_ant.value = antenna
        dut.events.value = 1 << EVENT_SK_FLAGGED
        task = cocotb.start_soon(drop())
        await env.write(register, value)
        await task
        await ClockCycles(dut.clk, 3)

    # One write clears the bits of two antennas while the flag of one meets
    # it: that bit stays and the other is cleared
    await sk_flag(env, [other, high])
    assert await sk_status(env) == (1 << high) | (1 << other)
    await held_until_effect(half, ((1 << high) | (1 << other)) >> shift, high)
    status = await sk_status(env)
    assert status == 1 << high, f"SK_STATUS {status:#x}: clear won over the flag in one cycle"
    # A clear alone then clears it
    await env.write(half, 1 << (high - shift))
    assert await sk_status(env) == 0

    # Cause 8 the same way, with cause 0 cleared in the same write
    await env.write("IRQ_ENABLE", IRQ_SK_FLAGGED)
    await env.event(EVENT_INTEGRATION_SENT)
    await env.event(EVENT_SK_FLAGGED)
    assert await env.read("IRQ_STATUS") == IRQ_SK_FLAGGED | 1
    await held_until_effect("IRQ_STATUS", IRQ_SK_FLAGGED | 1, 3)
    assert await env.read("IRQ_STATUS") == IRQ_SK_FLAGGED, "cause 8 cleared in its set cycle"
    await ReadOnly()
    assert dut.irq.value == 1
    await RisingEdge(dut.clk)
    await env.write("IRQ_STATUS", IRQ_SK_FLAGGED)
    assert await env.read("IRQ_STATUS") == 0


@cocotb.test()
async def sk_interrupt_and_counter(dut):
    """Event 27 counts in COUNT[27], sets cause 8, drives irq only when enabled, and CLEAR_COUNTERS leaves SK_STATUS."""
    env = Env(dut)
    await env.reset()
    rng = random.Random(73)
    total = 0
    flagged = 0
    for _ in range(20):
        ants = [rng.randrange(env.num_ant) for _ in range(rng.randint(1, 4))]
        await sk_flag(env, ants)
        total += len(ants)
        for a in ants:
            flagged |= 1 << a
    assert await env.read("COUNT_SK_FLAGGED") == total
    assert await env.read(0x100 + 4 * EVENT_SK_FLAGGED) == total
    for index in range(EVENTS):
        if index != EVENT_SK_FLAGGED:
            assert await env.read(0x100 + 4 * index) == 0, f"COUNT[{index}]"

    # Cause set, irq low while disabled
    assert await env.read("IRQ_STATUS") == IRQ_SK_FLAGGED
    await ReadOnly()
    assert dut.irq.value == 0, "irq with cause 8 disabled"
    await RisingEdge(dut.clk)
    await env.write("IRQ_ENABLE", 0xFF)
    await ClockCycles(dut.clk, 2)
    await ReadOnly()
    assert dut.irq.value == 0, "irq from cause 8 with only causes 0 to 7 enabled"
    await RisingEdge(dut.clk)
    await env.write("IRQ_ENABLE", IRQ_SK_FLAGGED)
    assert await env.read("IRQ_ENABLE") == IRQ_SK_FLAGGED
    await ClockCycles(dut.clk, 2)
    await ReadOnly()
    assert dut.irq.value == 1, "irq low with cause 8 set and enabled"
    await RisingEdge(dut.clk)
    # IRQ_ENABLE bit 8 by byte lane 1 only
    await env.write("IRQ_ENABLE", 0, strobe_bytes=(0, 1))
    assert await env.read("IRQ_ENABLE") == IRQ_SK_FLAGGED
    await env.write("IRQ_ENABLE", 0, strobe_bytes=(1, 2))
    assert await env.read("IRQ_ENABLE") == 0
    await ClockCycles(dut.clk, 2)
    await ReadOnly()
    assert dut.irq.value == 0
    await RisingEdge(dut.clk)
    await env.write("IRQ_ENABLE", 0xFFFF_FFFF)
    assert await env.read("IRQ_ENABLE") == 0x3FF
    await env.write("IRQ_STATUS", IRQ_SK_FLAGGED)
    assert await env.read("IRQ_STATUS") == 0
    await ClockCycles(dut.clk, 2)
    await ReadOnly()
    assert dut.irq.value == 0
    await RisingEdge(dut.clk)

    # CLEAR_COUNTERS clears the count, not SK_STATUS and not the cause
    await sk_flag(env, [0])
    flagged |= 1
    await env.write("CTRL", 0x8)
    await ClockCycles(dut.clk, 2)
    assert await env.read("COUNT_SK_FLAGGED") == 0
    assert await sk_status(env) == flagged
    assert await env.read("IRQ_STATUS") == IRQ_SK_FLAGGED
    # Counting resumes, also with a flag in every cycle
    dut.events.value = 1 << EVENT_SK_FLAGGED
    await ClockCycles(dut.clk, 7)
    dut.events.value = 0
    await ClockCycles(dut.clk, 3)
    assert await env.read("COUNT_SK_FLAGGED") == 7


@cocotb.test()
async def sk_reset(dut):
    """Reset returns every SK register, the shadow ports, SK_STATUS, COUNT[27] and cause 8 to their reset values."""
    env = Env(dut)
    await env.reset()
    await env.write("IRQ_ENABLE", 0x1FF)
    await env.write("SK_ENABLE", 0xA)
    for s in range(NUM_SUB):
        await env.write(SK_WINDOW_NAMES[s], 0x1111_1111 * (s + 1))
    await env.write("CTRL", 0x1)
    assert sk_shadow(dut) == (0xA, sk_windows_value([0x1111_1111 * (s + 1) for s in range(NUM_SUB)]))
    await sk_flag(env, [a for a in (3, 30, 40, 62) if a < env.num_ant])
    assert await sk_status(env) != 0
    assert await env.read("COUNT_SK_FLAGGED") != 0
    await ReadOnly()
    assert dut.irq.value == 1
    await RisingEdge(dut.clk)

    # hx_ingest's values in force return to theirs too
    dut.rst.value = 1
    dut.sk_enable_active.value = SK_ENABLE_RESET
    dut.sk_windows_active.value = sk_windows_value([SK_WINDOW_RESET] * NUM_SUB)
    await ClockCycles(dut.clk, 2)
    await ReadOnly()
    assert sk_shadow(dut) == (0, sk_windows_value([SK_WINDOW_RESET] * NUM_SUB)), "shadow ports in reset"
    assert dut.irq.value == 0
    await RisingEdge(dut.clk)
    dut.rst.value = 0
    await RisingEdge(dut.clk)
    for name in ("SK_ENABLE", "ACTIVE_SK_ENABLE", "SK_STATUS_LO", "SK_STATUS_HI",
                 "COUNT_SK_FLAGGED", "IRQ_STATUS", "IRQ_ENABLE"):
        assert await env.read(name) == 0, name
    for name in SK_WINDOW_NAMES + ACTIVE_SK_NAMES:
        assert await env.read(name) == SK_WINDOW_RESET, name


# ----------------------------------------------------------------------------
# Walsh registers, rules 7 to 10 and timed commits (sections 5.1 to 5.3, 8.8)
# ----------------------------------------------------------------------------
CTRL_TIMED = 1 << 8
IRQ_ALL = 0x1FF


def index_words(num_ant):
    return num_ant // 4


@cocotb.test()
async def walsh_registers(dut):
    """WALSH_CTRL, WALSH_OFFSET, WALSH_INDEX, COMMIT_TIME fields; ACTIVE copies and COMMIT_TC from hx_ingest."""
    env = Env(dut)
    await env.reset()
    rng = random.Random(81)
    for _ in range(6):
        value = rng.getrandbits(32)
        assert await env.write("WALSH_CTRL", value) == AxiResp.OKAY
        assert await env.read("WALSH_CTRL") == value & 0xFFF1
        assert await env.write("WALSH_OFFSET", value) == AxiResp.OKAY
        assert await env.read("WALSH_OFFSET") == value & 0xFFFF
        assert await env.write("COMMIT_TIME", value) == AxiResp.OKAY
        assert await env.read("COMMIT_TIME") == value

    # Bit 7 of each byte is not stored; words past the build read zero and
    # take writes with OKAY
    words = index_words(env.num_ant)
    stored = [0] * 16
    for word in range(16):
        value = rng.getrandbits(32)
        assert await env.write(f"WALSH_INDEX{word}", value) == AxiResp.OKAY, f"WALSH_INDEX{word}"
        if word < words:
            stored[word] = value & 0x7F7F7F7F
    for word in range(16):
        assert await env.read(f"WALSH_INDEX{word}") == stored[word], f"WALSH_INDEX{word}"
    for strobe in STROBES:
        word = rng.randrange(16)
        value = rng.getrandbits(32)
        await env.write(f"WALSH_INDEX{word}", value, strobe_bytes=strobe)
        if word < words:
            stored[word] = merge_bytes(stored[word], value, strobe) & 0x7F7F7F7F
        assert await env.read(f"WALSH_INDEX{word}") == stored[word], f"WALSH_INDEX{word} {strobe}"

    # Values in force come from hx_ingest
    for _ in range(4):
        fields = (rng.getrandbits(1), rng.getrandbits(4), rng.getrandbits(8), rng.getrandbits(16))
        index = [rng.getrandbits(7) for _ in range(env.num_ant)]
        dut.walsh_active.value = walsh_bus(fields)
        dut.walsh_index_active.value = index_bus(index)
        assert await env.read("ACTIVE_WALSH_CTRL") == walsh_ctrl(fields)
        assert await env.read("ACTIVE_WALSH_OFFSET") == fields[3]
        for word in range(16):
            want = index_word(index, word) if word < words else 0
            assert await env.read(f"ACTIVE_WALSH_INDEX{word}") == want, f"ACTIVE_WALSH_INDEX{word}"

    # COMMIT_TC shows commit_tc only while a commit is pending
    dut.commit_tc.value = 0x8765_4321
    assert await env.read("COMMIT_TC") == 0
    dut.commit_pending.value = 1
    assert await env.read("COMMIT_TC") == 0x8765_4321
    dut.commit_pending.value = 0
    assert await env.read("COMMIT_TC") == 0

    # Read-only registers ignore writes with OKAY
    for name in ("ACTIVE_WALSH_CTRL", "ACTIVE_WALSH_OFFSET", "ACTIVE_WALSH_INDEX0",
                 "ACTIVE_WALSH_INDEX15", "COMMIT_TC"):
        before = await env.read(name)
        assert await env.write(name, 0xFFFF_FFFF) == AxiResp.OKAY, name
        assert await env.read(name) == before, name

    # Reset clears the shadow registers and COMMIT_TIME
    await env.reset()
    for name in ["WALSH_CTRL", "WALSH_OFFSET", "COMMIT_TIME"] + [f"WALSH_INDEX{w}" for w in range(16)]:
        assert await env.read(name) == 0, f"{name} after reset"


def walsh_ports(dut):
    return int(dut.walsh_shadow.value), int(dut.walsh_index_shadow.value)


@cocotb.test()
async def walsh_shadow_copy(dut):
    """The Walsh ports take the registers at an accepted START or COMMIT only; commit_timed and commit_time go with commit."""
    env = Env(dut)
    await env.reset()
    await env.write("IRQ_ENABLE", IRQ_ALL)
    rng = random.Random(83)
    sub = SubEnv(env)
    await sub.set_sub(0, 0b0011)
    await sub.set_sub(1, 0b1100)
    await sub.set_config(groups=2)
    assert walsh_ports(dut) == (0, 0)

    async def program(enable=1):
        step = rng.randrange(9)
        await sub.set_walsh(enable, step, rng.randrange(2 ** step), rng.getrandbits(16))
        for word in range(index_words(env.num_ant)):
            for j in range(4):
                sub.index[4 * word + j] = rng.getrandbits(7)
            await env.write(f"WALSH_INDEX{word}", index_word(sub.index, word) | 0x8080_8080)
        return walsh_bus(sub.walsh), index_bus(sub.index)

    first = await program()
    await ClockCycles(dut.clk, 4)
    assert walsh_ports(dut) == (0, 0), "ports moved before the START"
    await sub.control(0x1, 0, expect=set())
    assert walsh_ports(dut) == first
    assert await env.read("ACTIVE_WALSH_CTRL") == walsh_ctrl(sub.walsh)

    # Writes while running wait for a COMMIT naming all four
    second = await program()
    await ClockCycles(dut.clk, 4)
    assert walsh_ports(dut) == first
    await env.write("COMMIT_TIME", 0x0000_1230)
    await sub.control(0x4, 0, expect=set())
    assert walsh_ports(dut) == second
    assert env.commit_timing[-1] == (0, 0x0000_1230), "untimed COMMIT carried commit_timed"

    # A refused COMMIT leaves the ports
    third = await program(enable=0)
    await sub.set_sub(2, 0b0001)
    await sub.control(0x4, 0, expect={1})
    assert walsh_ports(dut) == second
    await sub.set_sub(2, 0)

    # A timed COMMIT carries COMMIT_TIME as written in the cycle of its write
    await env.write("COMMIT_TIME", 0xCAFE_0040)
    commits = len(env.commit_cycles)
    await sub.control(0x4 | CTRL_TIMED, 0, expect=set())
    assert len(env.commit_cycles) == commits + 1
    assert env.commit_timing[-1] == (1, 0xCAFE_0040)
    assert walsh_ports(dut) == third
    await env.write("COMMIT_TIME", 0x1111_2222)
    await ClockCycles(dut.clk, 2)
    assert int(dut.commit_time.value) == 0xCAFE_0040, "COMMIT_TIME reached the held commit time"

    # TIMED without COMMIT does nothing; with START the start applies untimed
    await env.write("CTRL", CTRL_TIMED)
    await ClockCycles(dut.clk, 4)
    assert len(env.commit_cycles) == commits + 1 and env.pulses["run_stop"] == 0
    await env.write("CTRL", 0x2)
    dut.stop_done.value = 1
    await RisingEdge(dut.clk)
    dut.stop_done.value = 0
    fourth = await program()
    starts = env.pulses["run_start"]
    await sub.control(0x1 | CTRL_TIMED, 0, expect=set())
    assert env.pulses["run_start"] == starts + 1
    assert walsh_ports(dut) == fourth
    assert int(dut.commit_timed.value) == 0, "a START left commit_timed set"

    # Reset returns the copies to zero
    await env.write("COMMIT_TIME", 0x77)
    await sub.control(0x4 | CTRL_TIMED, 0, expect=set())
    assert int(dut.commit_timed.value) == 1
    await env.reset()
    await ReadOnly()
    assert walsh_ports(dut) == (0, 0), "Walsh ports after reset"
    assert (int(dut.commit_timed.value), int(dut.commit_time.value)) == (0, 0), "commit time after reset"


@cocotb.test()
async def walsh_rules(dut):
    """Rules 7, 8 and 9 refuse a COMMIT, rule 7 a START, each with the outcome of a refusal."""
    env, sub = await sub_running(dut)
    large = env.num_ant == 64

    # Rule 7: illegal STEP or BLANK while ENABLE is set, whatever is named
    for step, blank in ((9, 0), (15, 0), (0, 1), (1, 2), (3, 8), (7, 128)):
        await sub.set_walsh(1, step, blank, 0)
        await sub.control(0x4, 0, expect={7})
    for step, blank in ((0, 0), (1, 1), (3, 7), (8, 255)):
        await sub.set_walsh(1, step, blank, 0x1234)
        await sub.control(0x4, 0, expect=set())
    # With ENABLE clear the other fields are not checked for legality
    await sub.set_walsh(0, 12, 255, 0xFFFF)
    await sub.control(0x4, 0, expect=set())

    # Rule 8: a global Walsh field changes while unnamed subarray 1 has blocks
    for fields in ((1, 0, 0, 0xFFFF), (0, 11, 255, 0xFFFF), (0, 12, 254, 0xFFFF), (0, 12, 255, 0xFFFE)):
        await sub.set_walsh(*fields)
        await sub.control(0x4, 0b0001, expect={8})
        await sub.control(0x4, 0b0011, expect=set())

    # Rule 9: an index of subarray 1's block 2 changes, subarray 1 not named
    await sub.set_index(17, 9)
    await sub.control(0x4, 0b0001, expect={9})
    await sub.control(0x4, 0b0010, expect=set())
    await sub.set_index(23, 127)
    await sub.control(0x4, 0b0001, expect={9})
    await sub.control(0x4, 0b0011, expect=set())
    # Indices of the named subarray's blocks and of blocks in no subarray
    await sub.set_index(0, 5)
    await sub.set_index(15, 64)
    await sub.control(0x4, 0b0001, expect=set())
    if large:
        await sub.set_index(47, 33)
        await sub.control(0x4, 0b0001, expect=set())
    # Rules 8 and 9 together
    await sub.set_index(16, 1)
    await sub.set_walsh(offset=0x0101)
    await sub.control(0x4, 0b0001, expect={8, 9})
    await sub.control(0x4, 0, expect=set())

    # Rule 7 refuses a START; the legal START clears the flag
    await env.write("CTRL", 0x2)
    dut.stop_done.value = 1
    await RisingEdge(dut.clk)
    dut.stop_done.value = 0
    await sub.set_walsh(1, 2, 4, 0)
    await sub.control(0x1, 0, expect={7})
    assert (await env.read("STATUS")) & STATUS_RUN == 0
    await sub.set_walsh(1, 2, 3, 0)
    await sub.control(0x1, 0, expect=set())
    status = await env.read("STATUS")
    assert status & STATUS_RUN == 1 and not status & (STATUS_REFUSED | STATUS_CONFIG_ERROR), f"{status:#x}"

    # Random commits against the reference
    rng = random.Random(89)
    accepted = refused = 0
    for _ in range(40):
        if rng.random() < 0.3:
            step = rng.choice((0, 1, 3, 8, 9))
            blank = rng.randrange(2 ** min(step, 8)) if rng.random() < 0.8 else rng.choice((1, 7, 255))
            await sub.set_walsh(rng.randrange(2), step, blank, rng.choice((0, 0xFFFF)))
        if rng.random() < 0.5:
            await sub.set_index(rng.randrange(env.num_ant), rng.getrandbits(7))
        if rng.random() < 0.2:
            await sub.set_sub(rng.randrange(NUM_SUB), rng.choice((0, 0b0001, 0b0010, 0b0011, 0b1100)))
        if await sub.control(0x4, rng.choice((0, 0, 1, 2, 3, 4, 8, 15, rng.randrange(16)))):
            refused += 1
        else:
            accepted += 1
    assert accepted and refused, f"{accepted} accepted, {refused} refused"


@cocotb.test()
async def walsh_rule_tpg(dut):
    """Rule 10: a Walsh change is refused while TPG_CTRL.ENABLE is set, ENABLE clear or not; a START is not held to it."""
    env = Env(dut)
    await env.reset()
    await env.write("IRQ_ENABLE", IRQ_ALL)
    sub = SubEnv(env)
    await sub.set_config(groups=2)
    await sub.set_tpg(1)
    await sub.set_walsh(1, 3, 1, 0x00F0)
    await sub.set_index(3, 6)
    await sub.control(0x1, 0, expect=set())

    # Every field and an index of every subarray, named or not
    cases = [dict(enable=0), dict(step=4), dict(blank=2), dict(offset=0x00F1)]
    for change in cases:
        saved = sub.walsh
        await sub.set_walsh(**change)
        await sub.control(0x4, 0, expect={10})
        sub.walsh = saved
        await sub.set_walsh()
    for antenna in (3, env.num_ant - 1):
        await sub.set_index(antenna, 5)
        await sub.control(0x4, 0, expect={10})
        await sub.set_index(antenna, 6 if antenna == 3 else 0)
    # Other fields still commit
    await sub.set_config(groups=3)
    await sub.control(0x4, 0, expect=set())

    # With Walsh ENABLE clear in force the fields are still compared
    await env.write("CTRL", 0x2)
    dut.stop_done.value = 1
    await RisingEdge(dut.clk)
    dut.stop_done.value = 0
    await sub.set_walsh(0, 0, 0, 0)
    await sub.control(0x1, 0, expect=set())
    await sub.set_index(1, 1)
    await sub.control(0x4, 0, expect={10})
    await sub.set_index(1, 0)

    # Without the pattern source the same change commits
    await env.write("CTRL", 0x2)
    dut.stop_done.value = 1
    await RisingEdge(dut.clk)
    dut.stop_done.value = 0
    await sub.set_tpg(0)
    await sub.control(0x1, 0, expect=set())
    await sub.set_index(1, 1)
    await sub.control(0x4, 0, expect=set())


class IrqWatch:
    """Cycles in which irq rises."""

    def __init__(self, env):
        self.env = env
        self.rises = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        level = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            now = int(dut.irq.value)
            if now and not level:
                self.rises.append(self.env.cycle)
            level = now


async def stopped_then_running(env, sub):
    await env.write("CTRL", 0x2)
    env.dut.stop_done.value = 1
    await RisingEdge(env.dut.clk)
    env.dut.stop_done.value = 0
    await sub.control(0x1, 0, expect=set())


@cocotb.test()
async def timed_commit_late(dut):
    """A late ack refuses the commit in its own cycle, keeps the values in force and clears no flag."""
    env, sub = await sub_running(dut)
    watch = IrqWatch(env)
    await env.write("IRQ_ENABLE", 1 << 6)

    # Reference timing: a COMMIT refused at its write raises irq three cycles later
    dut.commit_pending.value = 1
    count = len(env.write_effects)
    await env.write("CTRL", 0x4)
    dut.commit_pending.value = 0
    await ClockCycles(dut.clk, 6)
    write_delay = watch.rises[-1] - env.write_effects[count]
    await env.write("IRQ_STATUS", IRQ_ALL)
    await env.write("CTRL", 0x4)
    assert not (await env.read("STATUS")) & STATUS_REFUSED

    # An index change of subarray 1, named, timed and refused late
    for delay in (1, 2, 3):
        await sub.set_index(17, 40 + delay)
        count = await env.read("COUNT_COMMIT_REFUSED")
        acks = len(env.acks)
        env.ack_delays.append(delay)
        env.late_acks.append(1)
        await env.write("COMMIT_TIME", 64 * delay)
        await env.write("CTRL", 0x4 | CTRL_TIMED)
        await ClockCycles(dut.clk, 6)
        ack_cycle, late = env.acks[acks]
        assert late == 1 and ack_cycle - env.commit_cycles[-1] == delay
        assert watch.rises[-1] - ack_cycle == write_delay, f"delay {delay}: refusal not in the ack cycle"
        status = await env.read("STATUS")
        assert status & STATUS_REFUSED and not status & STATUS_CONFIG_ERROR, f"STATUS {status:#x}"
        assert await env.read("COUNT_COMMIT_REFUSED") == count + 1
        assert await env.read("IRQ_STATUS") == IRQ_COMMIT_REFUSED
        await env.write("IRQ_STATUS", IRQ_ALL)
        # The index is not in force, so a COMMIT naming only subarray 0 breaks rule 9
        await sub.control(0x4, 0b0001, expect={9})
        await env.write("IRQ_STATUS", IRQ_ALL)

    # CONFIG_ERROR and COMMIT_REFUSED stay through a late ack and clear at an accepting one
    await env.write("CONFIG", 0)
    await env.write("CTRL", 0x4)
    await sub.set_config(groups=2)
    status = await env.read("STATUS")
    assert status & STATUS_CONFIG_ERROR and status & STATUS_REFUSED, f"STATUS {status:#x}"
    env.late_acks.append(1)
    await env.write("CTRL", 0x4 | CTRL_TIMED)
    await ClockCycles(dut.clk, 4)
    status = await env.read("STATUS")
    assert status & STATUS_CONFIG_ERROR and status & STATUS_REFUSED, f"late ack cleared a flag: {status:#x}"
    env.late_acks.append(0)
    await env.write("CTRL", 0x4 | CTRL_TIMED)
    await ClockCycles(dut.clk, 4)
    status = await env.read("STATUS")
    assert not status & (STATUS_CONFIG_ERROR | STATUS_REFUSED), f"STATUS {status:#x}"
    sub.ref.apply(sub.expected_rules(0xF)[1], sub.mode, sub.width, sub.groups, sub.enable, sub.walsh,
                  sub.index)
    await sub.set_index(17, 0)
    await sub.control(0x4, 0b0001, expect={9})
    await sub.control(0x4, 0, expect=set())


async def writes_together(env, *writes):
    """Starts the writes at once and returns their effect cycles."""
    count = len(env.write_effects)
    tasks = [cocotb.start_soon(env.write(name, value)) for name, value in writes]
    for task in tasks:
        await task
    return env.write_effects[count:count + len(writes)]


async def ack_in_cycle(env, effect_index, late, offset=0, pending=False):
    """Drives the ack offset cycles after write effect_index takes effect, then
    commit_pending from the next cycle when pending is set."""
    while len(env.write_effects) <= effect_index:
        await RisingEdge(env.dut.clk)
    assert env.cycle + 1 == env.write_effects[effect_index]
    if offset:
        await ClockCycles(env.dut.clk, offset)
    await env.pulse_ack(late)
    if pending:
        env.dut.commit_pending.value = 1


@cocotb.test()
async def commit_until_ack(dut):
    """COMMITs are refused from acceptance up to and including the ack cycle, and accepted after it
    unless the commit is then pending; a refusal and a late ack in one cycle count twice."""
    env, sub = await sub_running(dut)
    env.auto_ack = False
    dut.commit_tc.value = 0x40
    relations = set()
    for timed, late in ((0, 0), (1, 1), (1, 0)):
        for delay in (1, 2, 3):
            label = f"timed {timed} late {late} delay {delay}"
            count = await env.read("COUNT_COMMIT_REFUSED")
            commits = len(env.commit_cycles)
            first = len(env.write_effects)
            pending = bool(timed and not late)
            task = cocotb.start_soon(ack_in_cycle(env, first, late, 1 + delay, pending))
            effects = await writes_together(env, ("CTRL", 0x4 | (CTRL_TIMED if timed else 0)),
                                            ("CTRL", 0x4))
            await task
            await ClockCycles(dut.clk, 2)
            ack_cycle = env.acks[-1][0]
            assert ack_cycle - env.commit_cycles[commits] == delay, f"{label}: stimulus ack timing"
            relation = (effects[1] > ack_cycle) - (effects[1] < ack_cycle)
            relations.add(relation)
            second_accepted = relation > 0 and not pending
            assert len(env.commit_cycles) == commits + 1 + second_accepted, \
                f"{label}: second COMMIT {effects[1] - ack_cycle:+d} cycles from the ack"
            if second_accepted:
                await env.pulse_ack(0)
            await ClockCycles(dut.clk, 4)
            refusals = int(not second_accepted) + late
            assert await env.read("COUNT_COMMIT_REFUSED") == count + refusals, label
            # An accepting ack clears a refusal flagged before it, not one in its own cycle
            flagged = not second_accepted and not (relation < 0 and not late)
            status = await env.read("STATUS")
            assert bool(status & STATUS_REFUSED) == flagged, f"{label}: STATUS {status:#x}"
            assert (await env.read("COMMIT_TC") == 0x40) == pending, f"{label}: COMMIT_TC"
            dut.commit_pending.value = 0
            if pending:
                sub.ref.apply(sub.expected_rules(0xF)[1], sub.mode, sub.width, sub.groups, sub.enable,
                              sub.walsh, sub.index)
    assert relations == {-1, 0, 1}, f"second COMMIT only at {relations} relative to the ack"
    env.auto_ack = True
    await sub.control(0x4, 0, expect=set())


@cocotb.test()
async def commit_ack_after_stop(dut):
    """An ack after an accepted STOP is ignored; a STOP in the ack cycle leaves it counted."""
    env, sub = await sub_running(dut)
    env.auto_ack = False
    await env.write("IRQ_ENABLE", IRQ_ALL)

    for late in (1, 0):
        # CONFIG_ERROR set beforehand, so an accepted ack would clear it
        await env.write("CONFIG", 0)
        await env.write("CTRL", 0x4)
        await sub.set_config(groups=2)
        count = await env.read("COUNT_COMMIT_REFUSED")
        await env.write("IRQ_STATUS", IRQ_ALL)
        first = len(env.write_effects)
        task = cocotb.start_soon(ack_in_cycle(env, first + 1, late, 1))
        effects = await writes_together(env, ("CTRL", 0x4 | CTRL_TIMED), ("CTRL", 0x2))
        await task
        await ClockCycles(dut.clk, 4)
        delay = env.acks[-1][0] - env.commit_cycles[-1]
        assert 1 <= delay <= 3, f"stimulus: ack {delay} cycles after commit, effects {effects}"
        assert env.acks[-1][0] > effects[1], "the ack was not after the STOP"
        status = await env.read("STATUS")
        assert status & STATUS_CONFIG_ERROR, f"late {late}: ignored ack cleared CONFIG_ERROR ({status:#x})"
        assert not status & STATUS_REFUSED, f"late {late}: ignored ack refused ({status:#x})"
        assert await env.read("COUNT_COMMIT_REFUSED") == count
        dut.stop_done.value = 1
        await RisingEdge(dut.clk)
        dut.stop_done.value = 0
        await sub.control(0x1, 0, expect=set())

    # After a STOP the next START clears the wait: a COMMIT is accepted at once
    env.auto_ack = True
    commits = len(env.commit_cycles)
    await sub.control(0x4, 0, expect=set())
    assert len(env.commit_cycles) == commits + 1


@cocotb.test()
async def commit_ack_held_values(dut):
    """At the ack the held copy takes force, not shadow registers written after the COMMIT."""
    env, sub = await sub_running(dut)
    env.auto_ack = False
    await sub.set_index(2, 11)
    first = len(env.write_effects)
    # The ack comes three cycles after the commit pulse, after the index write
    task = cocotb.start_soon(ack_in_cycle(env, first, 0, 4))
    effects = await writes_together(env, ("CTRL", 0x4 | (0b0001 << 4)), ("WALSH_INDEX4", 0x00000055))
    await task
    await ClockCycles(dut.clk, 4)
    ack_cycle = env.acks[-1][0]
    assert ack_cycle - env.commit_cycles[-1] == 3
    assert effects[1] <= ack_cycle, f"stimulus: index write at {effects[1]}, ack at {ack_cycle}"
    env.auto_ack = True
    # Subarray 0's commit took antenna 2 only; antenna 16 (subarray 1) is still 0 in force
    sub.ref.apply(sub.expected_rules(0b0001)[1], sub.mode, sub.width, sub.groups, sub.enable, sub.walsh,
                  sub.index)
    sub.index[16] = 0x55
    await sub.control(0x4, 0b0001, expect={9})
    await sub.control(0x4, 0b0011, expect=set())


# ----------------------------------------------------------------------------
# Beam registers, weight banks and the window (sections 5.1 to 5.5, 6.4, 8.13)
# ----------------------------------------------------------------------------
CTRL_SWAP = 1 << 9
BEAM_CTRL_MASK = 0xFFFFF
BANK_LSB = 20
SHADOW_BANK = 1 << 0
SHADOW_BUSY = 1 << 1
EVENT_BEAM_PACKET = 28
EVENT_BEAM_DROPPED = 29
EVENT_BEAM_SATURATED = 30
EVENT_WINDOW_REFUSED = 31
IRQ_BEAM_DROPPED = 1 << 9
WINDOW_BASE = 0x800


def window_address(beam, ant, word):
    return WINDOW_BASE + 0x200 * beam + 8 * ant + 4 * word


def window_stored(word, value):
    """What the bank keeps of a window word: a slope word keeps bits 15:0."""
    return value & 0xFFFF if word else value & 0xFFFF_FFFF


async def beam_status(env):
    return await env.read("BEAM_STATUS")


async def window_write(env, beam, ant, word, value):
    return await env.write(window_address(beam, ant, word), value)


async def refused_writes(env):
    return await env.read(0x100 + 4 * EVENT_WINDOW_REFUSED)


async def stop_and_finish(env):
    await env.write("CTRL", 0x2)
    env.dut.stop_done.value = 1
    await RisingEdge(env.dut.clk)
    env.dut.stop_done.value = 0
    await ClockCycles(env.dut.clk, 2)
    assert (await env.read("STATUS")) & 0x3 == 0


@cocotb.test()
async def beam_registers(dut):
    """BEAM_CTRL keeps bits 19:0 by byte, ACTIVE_BEAM_CTRL shows beam_active, a START applies BEAM_CTRL with bank 0."""
    env = Env(dut)
    await env.reset()
    assert await beam_status(env) == SHADOW_BANK
    rng = random.Random(41)
    for _ in range(6):
        value = rng.getrandbits(32)
        assert await env.write("BEAM_CTRL", value) == AxiResp.OKAY
        assert await env.read("BEAM_CTRL") == value & BEAM_CTRL_MASK
    await env.write("BEAM_CTRL", 0)
    await env.write("BEAM_CTRL", 0xFFFF_FFFF, strobe_bytes=(1, 2))
    assert await env.read("BEAM_CTRL") == 0xFF00
    for _ in range(4):
        active = rng.getrandbits(21)
        dut.beam_active.value = active
        assert await env.read("ACTIVE_BEAM_CTRL") == active
        assert await env.write("ACTIVE_BEAM_CTRL", 0) == AxiResp.OKAY
    dut.beam_active.value = 0

    ctrl = 0xA5C3F
    await env.write("BEAM_CTRL", ctrl)
    await env.write("CTRL", 0x1)
    assert int(dut.beam_shadow.value) == ctrl
    assert await env.read("ACTIVE_BEAM_CTRL") == ctrl
    assert await beam_status(env) == SHADOW_BANK
    # Later writes do not reach the applied copy
    await env.write("BEAM_CTRL", 0x12345)
    assert int(dut.beam_shadow.value) == ctrl


@cocotb.test()
async def swap_at_start(dut):
    """A START with SWAP applies the other bank, a START without SWAP keeps the bank in force."""
    env = Env(dut)
    await env.reset()
    await env.write("BEAM_CTRL", 0x00031)
    await env.write("CTRL", 0x1 | CTRL_SWAP)
    assert int(dut.beam_shadow.value) == (1 << BANK_LSB) | 0x00031
    assert await env.read("ACTIVE_BEAM_CTRL") == (1 << BANK_LSB) | 0x00031
    assert await beam_status(env) == 0, "shadow bank after a swap at START"
    await stop_and_finish(env)
    await env.write("CTRL", 0x1)
    assert int(dut.beam_shadow.value) >> BANK_LSB == 1
    assert await beam_status(env) == 0
    await stop_and_finish(env)
    await env.write("CTRL", 0x1 | CTRL_SWAP)
    assert int(dut.beam_shadow.value) >> BANK_LSB == 0
    assert await beam_status(env) == SHADOW_BANK


@cocotb.test()
async def swap_at_commit(dut):
    """Untimed and timed swap COMMITs: the bank flips at the ack, the shadow bank is busy until the commit is no longer pending."""
    env = await running_env(dut)
    env.auto_ack = False
    await env.write("BEAM_CTRL", 0x00F0F)
    refusals = 0

    # Untimed: pulse, ack, pending
    await env.write("CTRL", 0x4 | CTRL_SWAP)
    assert env.pulses["commit"] == 1
    assert int(dut.beam_shadow.value) == (1 << BANK_LSB) | 0x00F0F
    assert await beam_status(env) == SHADOW_BANK | SHADOW_BUSY
    assert await window_write(env, 0, 0, 0, 0x11) == AxiResp.SLVERR
    refusals += 1
    await env.pulse_ack(0)
    dut.commit_pending.value = 1
    await ClockCycles(dut.clk, 2)
    assert await beam_status(env) == SHADOW_BUSY, "bank 1 in force and bank 0 busy while pending"
    assert await window_write(env, 1, 2, 1, 0x22) == AxiResp.SLVERR
    refusals += 1
    dut.commit_pending.value = 0
    await ClockCycles(dut.clk, 2)
    assert await beam_status(env) == 0
    assert env.win_accesses == []
    assert await window_write(env, 1, 2, 1, 0x1_2233) == AxiResp.OKAY
    assert env.win_accesses[-1] == (1, 0, 1, 2, 1, 0x2233), env.win_accesses
    assert await refused_writes(env) == refusals

    # Timed, acked late by rule 11: nothing changes and the bank is free again
    await env.write("COMMIT_TIME", 0x40)
    await env.write("CTRL", 0x4 | CTRL_TIMED | CTRL_SWAP)
    assert int(dut.commit_timed.value) == 1
    assert int(dut.beam_shadow.value) >> BANK_LSB == 0
    assert await beam_status(env) == SHADOW_BUSY
    await env.pulse_ack(1)
    await ClockCycles(dut.clk, 2)
    assert await beam_status(env) == 0, "refused swap left the bank busy or flipped"
    assert await window_write(env, 0, 0, 0, 0x33) == AxiResp.OKAY

    # Timed and accepted: bank 0 in force again
    await env.write("CTRL", 0x4 | CTRL_TIMED | CTRL_SWAP)
    await ClockCycles(dut.clk, 2)
    await env.pulse_ack(0)
    dut.commit_pending.value = 1
    await ClockCycles(dut.clk, 2)
    assert await beam_status(env) == SHADOW_BANK | SHADOW_BUSY
    assert await window_write(env, 0, 0, 0, 0x44) == AxiResp.SLVERR
    refusals += 1
    dut.commit_pending.value = 0
    await ClockCycles(dut.clk, 2)
    assert await beam_status(env) == SHADOW_BANK
    assert await refused_writes(env) == refusals

    # A COMMIT without SWAP never changes the bank, whatever the window got
    await env.write("BEAM_CTRL", 0x00001)
    await env.write("CTRL", 0x4)
    assert int(dut.beam_shadow.value) == 0x00001
    await env.pulse_ack(0)
    await ClockCycles(dut.clk, 2)
    assert await beam_status(env) == SHADOW_BANK


@cocotb.test()
async def swap_with_beams_off(dut):
    """A swap COMMIT with every beam off is taken like any commit, and the next COMMIT is accepted once it is no longer pending."""
    env = await running_env(dut)
    env.auto_ack = False
    await env.write("BEAM_CTRL", 0)
    await env.write("CTRL", 0x4 | CTRL_SWAP)
    assert env.pulses["commit"] == 1
    await env.pulse_ack(0)
    dut.commit_pending.value = 1
    await ClockCycles(dut.clk, 4)
    dut.commit_pending.value = 0
    await ClockCycles(dut.clk, 2)
    assert await beam_status(env) == 0
    await env.write("CTRL", 0x4)
    assert env.pulses["commit"] == 2
    assert not (await env.read("STATUS")) & STATUS_REFUSED


@cocotb.test()
async def beam_rule_12(dut):
    """Rule 12 refuses a BEAM_CTRL change or a SWAP that leaves a subarray with blocks unnamed; a window write never does."""
    env, _sub = await sub_running(dut)
    dut.sub_blocks_active.value = 0b1100 << 8 | 0b0011

    async def commit(bits, named):
        commits = env.pulses["commit"]
        refused = await env.read("COUNT_COMMIT_REFUSED")
        await env.write("IRQ_STATUS", 0x3FF)
        await env.write("CTRL", 0x4 | bits | (named << 4))
        await ClockCycles(dut.clk, 4)
        taken = env.pulses["commit"] - commits
        counted = await env.read("COUNT_COMMIT_REFUSED") - refused
        status = await env.read("STATUS")
        assert taken + counted == 1, f"commit {bits:#x} named {named:#b}: {taken} taken, {counted} refused"
        if counted:
            assert status & STATUS_REFUSED and (await env.read("IRQ_STATUS")) & IRQ_COMMIT_REFUSED
        return bool(taken)

    # BEAM_CTRL changed, subarray 1 not named
    await env.write("BEAM_CTRL", 0x00011)
    assert not await commit(0, 0b0001)
    assert not await commit(0, 0b0010)
    assert await commit(0, 0b0011)
    assert int(dut.beam_shadow.value) == 0x00011
    # SWAP with BEAM_CTRL unchanged
    assert not await commit(CTRL_SWAP, 0b0001)
    assert await commit(CTRL_SWAP, 0)
    assert int(dut.beam_shadow.value) == (1 << BANK_LSB) | 0x00011
    assert await beam_status(env) == 0

    # A window write, then a commit naming subarray 1 only: accepted, bank unchanged
    assert await window_write(env, 0, 1, 0, 0x7F01_7F01) == AxiResp.OKAY
    assert env.win_accesses[-1][:2] == (1, 0)
    await env.write("SUB_CONFIG1", sub_config(0b1100, 3))
    assert await commit(0, 0b0010)
    assert int(dut.beam_shadow.value) == (1 << BANK_LSB) | 0x00011
    assert await beam_status(env) == 0

    # A START is not held to rule 12
    await stop_and_finish(env)
    await env.write("BEAM_CTRL", 0x00022)
    starts = env.pulses["run_start"]
    await env.write("CTRL", 0x1 | CTRL_SWAP)
    assert env.pulses["run_start"] == starts + 1
    assert int(dut.beam_shadow.value) == 0x00022


@cocotb.test()
async def window_refused_by_frames(dut):
    """A window write is refused while a frame of the shadow bank holds a slot, never for frames of the bank in force; reads are never refused."""
    env = await running_env(dut)
    assert await window_write(env, 2, 5, 0, 0xDEAD_BEEF) == AxiResp.OKAY
    dut.bank_frames.value = 0b10
    await ClockCycles(dut.clk, 1)
    assert await beam_status(env) == SHADOW_BANK | SHADOW_BUSY | (1 << 3)
    assert await window_write(env, 2, 5, 0, 0x1234_5678) == AxiResp.SLVERR
    assert await window_write(env, 3, 0, 1, 0x1234) == AxiResp.SLVERR
    assert await refused_writes(env) == 2
    assert await env.read(window_address(2, 5, 0)) == 0xDEAD_BEEF
    assert len([a for a in env.win_accesses if a[0]]) == 1
    dut.bank_frames.value = 0b01
    await ClockCycles(dut.clk, 1)
    assert await beam_status(env) == SHADOW_BANK | (1 << 2)
    assert await window_write(env, 2, 5, 0, 0x1234_5678) == AxiResp.OKAY
    assert await env.read(window_address(2, 5, 0)) == 0x1234_5678
    assert await refused_writes(env) == 2
    # Refusals set no interrupt cause
    assert await env.read("IRQ_STATUS") == 0


@cocotb.test()
async def window_across_stop(dut):
    """A STOP that cancels a pending swap: the swap stays applied, the older bank stays refused while its frames hold slots; a STOP before the ack leaves the bank."""
    env = await running_env(dut)
    env.auto_ack = False
    await env.write("CTRL", 0x4 | CTRL_SWAP)
    await env.pulse_ack(0)
    dut.commit_pending.value = 1
    dut.bank_frames.value = 0b11
    await ClockCycles(dut.clk, 2)
    await env.write("CTRL", 0x2)
    await ClockCycles(dut.clk, 2)
    status = await beam_status(env)
    assert status & (SHADOW_BANK | SHADOW_BUSY) == SHADOW_BUSY, f"BEAM_STATUS {status:#x}"
    assert await window_write(env, 0, 0, 0, 0x55) == AxiResp.SLVERR
    # The STOP ends the swap itself, even while commit_pending is still seen high
    dut.bank_frames.value = 0b10
    await ClockCycles(dut.clk, 1)
    assert await window_write(env, 0, 0, 0, 0x55) == AxiResp.OKAY
    assert env.win_accesses[-1] == (1, 0, 0, 0, 0, 0x55), "window write did not reach the older bank"
    dut.commit_pending.value = 0
    dut.stop_done.value = 1
    await RisingEdge(dut.clk)
    dut.stop_done.value = 0
    dut.bank_frames.value = 0
    await env.write("CTRL", 0x1)
    assert int(dut.beam_shadow.value) >> BANK_LSB == 1, "START without SWAP left the newer bank"

    # STOP before the ack: the commit never applies and its swap with it
    await env.write("CTRL", 0x4 | CTRL_SWAP)
    assert await beam_status(env) == SHADOW_BUSY
    await env.write("CTRL", 0x2)
    await env.pulse_ack(0)
    await ClockCycles(dut.clk, 2)
    assert await beam_status(env) == 0
    assert await window_write(env, 1, 1, 1, 0x66) == AxiResp.OKAY
    assert env.win_accesses[-1][:2] == (1, 0)
    assert await refused_writes(env) == 1


@cocotb.test()
async def beam_counters(dut):
    """Counters 28 and 29 count their events, 30 adds beam_sat_count each cycle, 31 counts refused window writes; cause 9 follows event 29."""
    env = await running_env(dut)
    await env.write("IRQ_ENABLE", 0x3FF)
    await env.event(EVENT_BEAM_PACKET, 3)
    assert await env.read("IRQ_STATUS") == 0
    await env.event(EVENT_BEAM_DROPPED, 2)
    assert await env.read("IRQ_STATUS") == IRQ_BEAM_DROPPED
    await ReadOnly()
    assert dut.irq.value == 1
    await RisingEdge(dut.clk)
    rng = random.Random(3)
    counts = [64, 1, 0, 37, 64, 64, 5] + [rng.randrange(65) for _ in range(20)]
    for count in counts:
        dut.beam_sat_count.value = count
        await RisingEdge(dut.clk)
    dut.beam_sat_count.value = 0
    dut.bank_frames.value = 0b10
    for _ in range(3):
        assert await window_write(env, 0, 0, 0, 0) == AxiResp.SLVERR
    dut.bank_frames.value = 0
    await ClockCycles(dut.clk, 3)
    assert await env.read("COUNT_BEAM_PACKET") == 3
    assert await env.read("COUNT_BEAM_DROPPED") == 2
    assert await env.read("COUNT_BEAM_SATURATED") == sum(counts)
    assert await env.read("COUNT_WINDOW_REFUSED") == 3
    # Inputs 30 and 31 are not counted
    await env.event(EVENT_BEAM_SATURATED, 4)
    await env.event(EVENT_WINDOW_REFUSED, 4)
    assert await env.read("COUNT_BEAM_SATURATED") == sum(counts)
    assert await env.read("COUNT_WINDOW_REFUSED") == 3
    await env.write("CTRL", 0x8)
    await ClockCycles(dut.clk, 2)
    for name in ("COUNT_BEAM_PACKET", "COUNT_BEAM_DROPPED", "COUNT_BEAM_SATURATED", "COUNT_WINDOW_REFUSED"):
        assert await env.read(name) == 0, name


@cocotb.test()
async def window_forwarding(dut):
    """Window writes reach the shadow bank with their beam, antenna and word, reads return the bank word, one access at a time."""
    env = await running_env(dut)
    rng = random.Random(17)
    stored = {}
    for _ in range(40):
        beam, ant, word = rng.randrange(4), rng.randrange(env.num_ant), rng.randrange(2)
        data = rng.getrandbits(32)
        env.win_delays.append(rng.randint(1, 6))
        count = len(env.win_accesses)
        assert await window_write(env, beam, ant, word, data) == AxiResp.OKAY
        assert env.win_accesses[count:] == [(1, 1, beam, ant, word, window_stored(word, data))]
        stored[(beam, ant, word)] = window_stored(word, data)
    for (beam, ant, word), data in stored.items():
        env.win_delays.append(rng.randint(1, 6))
        value, resp = await env.read_resp(window_address(beam, ant, word))
        assert resp == AxiResp.OKAY and value == data, f"beam {beam} antenna {ant} word {word}: {value:#x}"

    # A read and a write issued together are both served, one after the other
    count = len(env.win_accesses)
    write = cocotb.start_soon(window_write(env, 3, env.num_ant - 1, 0, 0x0102_0304))
    read = cocotb.start_soon(env.read_resp(window_address(1, 0, 1)))
    assert await write == AxiResp.OKAY
    value, resp = await read
    assert resp == AxiResp.OKAY and value == stored.get((1, 0, 1), 0)
    assert len(env.win_accesses) == count + 2

    # A register write behind a window write waits for it
    env.win_delays.append(20)
    write = cocotb.start_soon(window_write(env, 0, 0, 0, 0xAA))
    config = cocotb.start_soon(env.write("BEAM_CTRL", 0x00077))
    assert await write == AxiResp.OKAY
    assert await config == AxiResp.OKAY
    assert await env.read("BEAM_CTRL") == 0x00077


@cocotb.test()
async def window_absent_antennas(dut):
    """Window words of antennas the build lacks read zero and ignore writes with OKAY, without reaching hx_beam."""
    env = await running_env(dut)
    count = len(env.win_accesses)
    for ant in range(env.num_ant, 64):
        for word in (0, 1):
            assert await window_write(env, ant % 4, ant, word, 0xFFFF_FFFF) == AxiResp.OKAY
            value, resp = await env.read_resp(window_address(ant % 4, ant, word))
            assert resp == AxiResp.OKAY and value == 0
    assert len(env.win_accesses) == count
    # The last antenna of the build is forwarded
    assert await window_write(env, 3, env.num_ant - 1, 1, 0x1_ABCD) == AxiResp.OKAY
    assert env.win_accesses[count:] == [(1, 1, 3, env.num_ant - 1, 1, 0xABCD)]
    # Even a busy shadow bank does not refuse a missing antenna
    if env.num_ant < 64:
        dut.bank_frames.value = 0b10
        await ClockCycles(dut.clk, 1)
        assert await window_write(env, 0, 63, 0, 1) == AxiResp.OKAY
        assert await refused_writes(env) == 0
