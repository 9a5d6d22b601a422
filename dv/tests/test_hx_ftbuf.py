# ============================================================================
# test_hx_ftbuf.py : frame buffer ownership, order, latency and data
# ============================================================================

import json
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from ingest_ref import D

FTBUF_SOURCES = [
    "rtl/hx_ram_macro.v",
    "rtl/hx_ram_sp.v",
    "rtl/hx_ftbuf.v",
    "dv/checkers/hx_ftbuf_checker.sv",
    "dv/checkers/hx_ingest_checker.sv",
    "dv/checkers/hx_input_binds.sv",
]

SUITES = [
    {
        "name": "ftbuf_large",
        "toplevel": "hx_ftbuf",
        "sources": FTBUF_SOURCES,
        "includes": ["rtl"],
        "defines": {"HX_BUILD_LARGE": 1},
        "parameters": {},
        "checkers": True,
        "timeout_s": 600,
        "units": ["hx_ftbuf"],
    },
    {
        "name": "ftbuf_small",
        "toplevel": "hx_ftbuf",
        "sources": FTBUF_SOURCES,
        "includes": ["rtl"],
        "defines": {"HX_BUILD_SMALL": 1},
        "parameters": {},
        "checkers": True,
        "timeout_s": 600,
        "units": ["hx_ftbuf"],
    },
]

FREE = D["HX_SLOT_FREE"]
FILL = D["HX_SLOT_FILL"]
READY = D["HX_SLOT_READY"]
COMPUTE = D["HX_SLOT_COMPUTE"]
NUM_SLOTS = D["HX_NUM_SLOTS"]
STATE_W = D["HX_SLOT_STATE_W"]
WORD_W = D["HX_FTBUF_WORD_W"]
LATENCY = D["HX_FTBUF_RD_LATENCY"]
READ_ANTS = D["HX_READ_ANTS"]
CHANNELS = D["HX_CH_PER_FRAME"]
CHUNKS = D["HX_CHUNKS_PER_CH"]
INDEX_BITS = D["HX_WALSH_INDEX_W"]

REQUESTS = ("fill_start", "fill_done", "acquire", "release_valid", "wr_valid", "rd_valid")


class Tb:
    def __init__(self, dut, watchdog_cycles=100_000):
        self.dut = dut
        defines = json.loads(os.environ.get("HX_DEFINES", "{}"))
        self.num_ant = D["HX_SMALL_NUM_ANT"] if "HX_BUILD_SMALL" in defines else D["HX_LARGE_NUM_ANT"]
        self.rng = random.Random(int(os.environ.get("HX_SEED", "1")))
        self.cycle = 0
        self.errors = []
        self.read_log = []
        self.read_issue = []
        self.index_log = []
        self.index_issue = []
        self.beam_log = []
        self.beam_index_log = []
        # Reset from time zero, before any checker samples the random state
        dut.rst.value = 1
        cocotb.start_soon(self._clock())
        for name in REQUESTS:
            getattr(dut, name).value = 0
        for name in ("fill_start_slot", "fill_done_slot", "acquire_slot", "release_slot",
                     "fill_start_pair", "fill_done_pair", "acquire_pair", "release_pair",
                     "fill_start_slot2", "fill_done_slot2", "acquire_slot2", "release_slot2",
                     "wr_slot", "wr_ant", "wr_ch", "wr_pair", "wr_data", "rd_slot", "rd_quad",
                     "rd_ch", "rd_chunk", "index_wr_valid", "index_wr_slot", "index_wr_data",
                     "index_rd_valid", "index_rd_slot", "acquire_beam", "beam_rd_req",
                     "beam_rd_slot", "beam_rd_ch", "beam_rd_pair", "beam_rd_ant0",
                     "beam_rd_ant1", "beam_rd_prefer", "beam_index_rd_valid",
                     "beam_index_rd_slot", "beam_done_valid", "beam_done_slot",
                     "beam_done_pair", "beam_done_slot2"):
            getattr(dut, name).value = 0
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._watchdog(watchdog_cycles))

    async def _clock(self):
        # The first edge comes after reset is driven, so no checker samples
        # the random power-up state outside reset
        self.dut.clk.value = 0
        await Timer(1, unit="ns")
        await Clock(self.dut.clk, 2, unit="ns").start()

    async def _watchdog(self, cycles):
        await ClockCycles(self.dut.clk, cycles)
        raise AssertionError(f"cycle watchdog expired after {cycles} cycles")

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.rst.value):
                continue
            if int(dut.access_error.value):
                self.errors.append(self.cycle)
            if int(dut.rd_data_valid.value):
                self.read_log.append((self.cycle, dut.rd_data.value.to_unsigned()))
            self.index_log.append((self.cycle, dut.index_rd_data.value.to_unsigned()
                                   if dut.index_rd_data.value.is_resolvable else None))
            if int(dut.index_rd_valid.value):
                self.index_issue.append(self.cycle)
            if int(dut.beam_rd_data_valid.value):
                self.beam_log.append((self.cycle, dut.beam_rd_data.value.to_unsigned()))
            self.beam_index_log.append((self.cycle, dut.beam_index_rd_data.value.to_unsigned()
                                        if dut.beam_index_rd_data.value.is_resolvable else None))

    async def reset(self):
        self.dut.rst.value = 1
        await ClockCycles(self.dut.clk, 4)
        self.dut.rst.value = 0
        await RisingEdge(self.dut.clk)

    def states(self):
        word = self.dut.slot_state.value.to_unsigned()
        return [(word >> (s * STATE_W)) & ((1 << STATE_W) - 1) for s in range(NUM_SLOTS)]

    def drive(self, name, slot, pair=0, slot2=0):
        prefix = name.replace("_valid", "")
        getattr(self.dut, name).value = 1
        getattr(self.dut, prefix + "_slot").value = slot
        getattr(self.dut, prefix + "_pair").value = pair
        getattr(self.dut, prefix + "_slot2").value = slot2

    async def pulse(self, name, slot, pair=0, slot2=0):
        self.drive(name, slot, pair, slot2)
        await RisingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0
        await RisingEdge(self.dut.clk)

    async def expect_error(self, name, slot, pair=0, slot2=0):
        before = len(self.errors)
        states = self.states()
        await self.pulse(name, slot, pair, slot2)
        await ClockCycles(self.dut.clk, 1)
        assert len(self.errors) == before + 1, f"{name} of slot {slot} not flagged"
        assert self.states() == states, f"{name} of slot {slot} changed the states"

    async def expect_ok(self, name, slot, new_state, pair=0, slot2=0):
        before = len(self.errors)
        await self.pulse(name, slot, pair, slot2)
        await ClockCycles(self.dut.clk, 1)
        assert len(self.errors) == before, f"{name} of slot {slot} flagged"
        assert self.states()[slot] == new_state, f"{name} of slot {slot}: {self.states()}"
        if pair:
            assert self.states()[slot2] == new_state, f"{name} of slot {slot2}: {self.states()}"

    def entry(self, slot, salt=0):
        """Walsh index entry: one random 7-bit index per antenna."""
        return random.Random(hash(("index", slot, salt))).getrandbits(INDEX_BITS * self.num_ant)

    async def write_index(self, slot, data):
        self.dut.index_wr_valid.value = 1
        self.dut.index_wr_slot.value = slot
        self.dut.index_wr_data.value = data
        await RisingEdge(self.dut.clk)
        self.dut.index_wr_valid.value = 0

    async def read_index(self, slots):
        """Index reads in consecutive cycles; returns the monitor cycle of the first."""
        issued = len(self.index_issue)
        for slot in slots:
            self.dut.index_rd_valid.value = 1
            self.dut.index_rd_slot.value = slot
            await RisingEdge(self.dut.clk)
        self.dut.index_rd_valid.value = 0
        await ClockCycles(self.dut.clk, LATENCY + 2)
        cycles = self.index_issue[issued:]
        assert cycles == list(range(cycles[0], cycles[0] + len(slots))), cycles
        return cycles[0]

    def index_at(self, cycle):
        return dict(self.index_log)[cycle]

    def word(self, slot, ant, ch, chunk, salt=0):
        return random.Random(hash((slot, ant, ch, chunk, salt))).getrandbits(WORD_W)

    def drive_write(self, slot, ant, ch, pair, salt=0):
        dut = self.dut
        dut.wr_valid.value = 1
        dut.wr_slot.value = slot
        dut.wr_ant.value = ant
        dut.wr_ch.value = ch
        dut.wr_pair.value = pair
        low = self.word(slot, ant, ch, 2 * pair, salt)
        high = self.word(slot, ant, ch, 2 * pair + 1, salt)
        dut.wr_data.value = low | (high << WORD_W)

    def drive_read(self, slot, quad, ch, chunk):
        dut = self.dut
        dut.rd_valid.value = 1
        dut.rd_slot.value = slot
        dut.rd_quad.value = quad
        dut.rd_ch.value = ch
        dut.rd_chunk.value = chunk
        self.read_issue.append((self.cycle, slot, quad, ch, chunk))

    def write_steps(self, slot, salt=0):
        return [(slot, ant, ch, pair, salt) for ant in range(self.num_ant)
                for ch in range(CHANNELS) for pair in range(CHUNKS // 2)]

    def read_steps(self, slot):
        return [(slot, quad, ch, chunk) for quad in range(self.num_ant // READ_ANTS)
                for ch in range(CHANNELS) for chunk in range(CHUNKS)]

    async def fill(self, slot, salt=0):
        for step in self.write_steps(slot, salt):
            self.drive_write(*step)
            await RisingEdge(self.dut.clk)
        self.dut.wr_valid.value = 0

    def check_reads(self, salt_of_slot):
        """Every read returned LATENCY cycles after issue, with the written words."""
        assert len(self.read_log) == len(self.read_issue), \
            f"{len(self.read_log)} read results for {len(self.read_issue)} reads"
        for (issued, slot, quad, ch, chunk), (seen, data) in zip(self.read_issue, self.read_log):
            assert seen - issued == LATENCY + 1, f"read latency {seen - issued - 1}"
            for lane in range(READ_ANTS):
                ant = quad * READ_ANTS + lane
                want = self.word(slot, ant, ch, chunk, salt_of_slot[slot])
                got = (data >> (lane * WORD_W)) & ((1 << WORD_W) - 1)
                assert got == want, f"slot {slot} ant {ant} ch {ch} chunk {chunk}"
        self.read_log.clear()
        self.read_issue.clear()


@cocotb.test()
async def test_ownership_errors(dut):
    """Requests against the wrong owner are flagged and change nothing."""
    tb = Tb(dut)
    await tb.reset()
    assert tb.states() == [FREE] * NUM_SLOTS
    await tb.expect_error("fill_done", 0)
    await tb.expect_error("acquire", 0)
    await tb.expect_error("release_valid", 0)
    await tb.expect_ok("fill_start", 0, FILL)
    await tb.expect_error("fill_start", 0)
    await tb.expect_error("acquire", 0)
    await tb.expect_error("release_valid", 0)
    await tb.fill(0, salt=1)
    await tb.expect_ok("fill_done", 0, READY)
    await tb.expect_error("fill_done", 0)
    await tb.expect_error("release_valid", 0)

    # Reads outside COMPUTE return nothing
    tb.drive_read(0, 0, 0, 0)
    await RisingEdge(dut.clk)
    dut.rd_valid.value = 0
    await ClockCycles(dut.clk, 4)
    assert tb.read_log == [] and len(tb.errors) == 9
    tb.read_issue.clear()

    await tb.expect_ok("acquire", 0, COMPUTE)
    await tb.expect_error("acquire", 0)

    # Writes outside FILL are dropped: the slot keeps its words
    tb.drive_write(0, 1, 2, 3, salt=2)
    await RisingEdge(dut.clk)
    dut.wr_valid.value = 0
    await ClockCycles(dut.clk, 2)
    assert len(tb.errors) == 11
    for step in tb.read_steps(0):
        tb.drive_read(*step)
        await RisingEdge(dut.clk)
    dut.rd_valid.value = 0
    await ClockCycles(dut.clk, LATENCY + 2)
    tb.check_reads({0: 1})
    await tb.expect_ok("release_valid", 0, FREE)
    await tb.expect_error("release_valid", 0)

    # Slot numbers past the last slot
    await tb.expect_error("fill_start", NUM_SLOTS)
    await tb.expect_error("release_valid", NUM_SLOTS + 1)


@cocotb.test()
async def test_ready_order(dut):
    """READY slots are handed out in token order, only at the head."""
    tb = Tb(dut)
    await tb.reset()
    order = [4, 1, 5, 0]
    for slot in (0, 1, 4, 5):
        await tb.expect_ok("fill_start", slot, FILL)
    for slot in order:
        await tb.expect_ok("fill_done", slot, READY)
    for index, slot in enumerate(order):
        assert int(dut.ready_valid.value) == 1
        assert dut.ready_head.value.to_unsigned() == slot
        for other in order[index + 1:]:
            await tb.expect_error("acquire", other)
        await tb.expect_ok("acquire", slot, COMPUTE)
    assert int(dut.ready_valid.value) == 0
    # Release in another order, then refill
    for slot in (0, 5, 4, 1):
        await tb.expect_ok("release_valid", slot, FREE)
    await tb.expect_ok("fill_start", 2, FILL)
    await tb.expect_ok("fill_done", 2, READY)
    assert dut.ready_head.value.to_unsigned() == 2


@cocotb.test()
async def test_release_and_start_same_cycle(dut):
    """A slot request sees a slot released in the same cycle still in COMPUTE."""
    tb = Tb(dut)
    await tb.reset()
    await tb.expect_ok("fill_start", 3, FILL)
    await tb.expect_ok("fill_done", 3, READY)
    await tb.expect_ok("acquire", 3, COMPUTE)
    dut.release_valid.value = 1
    dut.release_slot.value = 3
    dut.fill_start.value = 1
    dut.fill_start_slot.value = 3
    await RisingEdge(dut.clk)
    dut.release_valid.value = 0
    dut.fill_start.value = 0
    await ClockCycles(dut.clk, 2)
    assert tb.states()[3] == FREE
    assert len(tb.errors) == 1


@cocotb.test()
async def test_full_rate(dut):
    """Writes every cycle on one slot while reads every cycle on another."""
    tb = Tb(dut, watchdog_cycles=200_000)
    await tb.reset()
    await tb.expect_ok("fill_start", 2, FILL)
    await tb.fill(2, salt=5)
    await tb.expect_ok("fill_done", 2, READY)
    await tb.expect_ok("acquire", 2, COMPUTE)
    await tb.expect_ok("fill_start", 4, FILL)

    writes = tb.write_steps(4, salt=6)
    reads = tb.read_steps(2)
    for index in range(max(len(writes), len(reads))):
        if index < len(writes):
            tb.drive_write(*writes[index])
        else:
            dut.wr_valid.value = 0
        if index < len(reads):
            tb.drive_read(*reads[index])
        else:
            dut.rd_valid.value = 0
        await RisingEdge(dut.clk)
    dut.wr_valid.value = 0
    dut.rd_valid.value = 0
    await ClockCycles(dut.clk, LATENCY + 2)
    tb.check_reads({2: 5})
    assert tb.errors == []

    # The slot written under the reads holds its words
    await tb.expect_ok("fill_done", 4, READY)
    await tb.expect_ok("release_valid", 2, FREE)
    await tb.expect_ok("acquire", 4, COMPUTE)
    for step in tb.read_steps(4):
        tb.drive_read(*step)
        await RisingEdge(dut.clk)
    dut.rd_valid.value = 0
    await ClockCycles(dut.clk, LATENCY + 2)
    tb.check_reads({4: 6})
    assert tb.errors == []


@cocotb.test()
async def test_reset_under_reads(dut):
    """Reset while a slot is read and another filled: all FREE, no read data after."""
    tb = Tb(dut)
    await tb.reset()
    await tb.expect_ok("fill_start", 1, FILL)
    await tb.fill(1, salt=3)
    await tb.expect_ok("fill_done", 1, READY)
    await tb.expect_ok("acquire", 1, COMPUTE)
    await tb.expect_ok("fill_start", 3, FILL)
    for index, step in enumerate(tb.read_steps(1)[:20]):
        tb.drive_read(*step)
        tb.drive_write(3, index, 0, 0, salt=4)
        await RisingEdge(dut.clk)
    dut.rst.value = 1
    dut.rd_valid.value = 0
    dut.wr_valid.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert tb.states() == [FREE] * NUM_SLOTS
    assert int(dut.rd_data_valid.value) == 0 and int(dut.access_error.value) == 0
    await RisingEdge(dut.clk)
    dut.rst.value = 0
    tb.read_log.clear()
    tb.read_issue.clear()
    # A request in the first cycle after reset is served
    dut.fill_start.value = 1
    dut.fill_start_slot.value = 1
    await RisingEdge(dut.clk)
    dut.fill_start.value = 0
    await ClockCycles(dut.clk, 4)
    assert tb.states()[1] == FILL and int(dut.ready_valid.value) == 0
    assert tb.read_log == []


@cocotb.test()
async def test_pair_ownership(dut):
    """An 8-bit frame owns two slots that move together and are named together."""
    tb = Tb(dut, watchdog_cycles=200_000)
    await tb.reset()

    # Fill start: two distinct FREE slots
    await tb.expect_error("fill_start", 2, pair=1, slot2=2)
    await tb.expect_error("fill_start", 2, pair=1, slot2=NUM_SLOTS)
    await tb.expect_ok("fill_start", 1, FILL, pair=1, slot2=4)
    await tb.expect_error("fill_start", 2, pair=1, slot2=4)
    await tb.expect_ok("fill_start", 0, FILL)
    assert tb.states() == [FILL, FILL, FREE, FREE, FILL, FREE]

    # Both halves written, the second slot with another salt
    await tb.fill(1, salt=7)
    await tb.fill(4, salt=8)

    # Fill done must name the whole frame
    await tb.expect_error("fill_done", 1)
    await tb.expect_error("fill_done", 4)
    await tb.expect_error("fill_done", 1, pair=1, slot2=0)
    await tb.expect_error("fill_done", 0, pair=1, slot2=1)
    await tb.expect_ok("fill_done", 1, READY, pair=1, slot2=4)
    await tb.expect_ok("fill_done", 0, READY)
    assert int(dut.ready_valid.value) == 1
    assert dut.ready_head.value.to_unsigned() == 1
    assert int(dut.ready_pair.value) == 1 and dut.ready_head2.value.to_unsigned() == 4

    # Acquire: the oldest frame with both its slots
    await tb.expect_error("acquire", 0)
    await tb.expect_error("acquire", 1)
    await tb.expect_error("acquire", 4, pair=1, slot2=1)
    await tb.expect_error("acquire", 1, pair=1, slot2=0)
    await tb.expect_ok("acquire", 1, COMPUTE, pair=1, slot2=4)
    assert dut.ready_head.value.to_unsigned() == 0 and int(dut.ready_pair.value) == 0

    # Reads of both slots return their own words
    for step in tb.read_steps(1)[:64] + tb.read_steps(4)[-64:]:
        tb.drive_read(*step)
        await RisingEdge(dut.clk)
    dut.rd_valid.value = 0
    await ClockCycles(dut.clk, LATENCY + 2)
    tb.check_reads({1: 7, 4: 8})

    # Release: never one slot alone
    await tb.expect_error("release_valid", 1)
    await tb.expect_error("release_valid", 4)
    await tb.expect_error("release_valid", 1, pair=1, slot2=0)
    await tb.expect_ok("release_valid", 4, FREE, pair=1, slot2=1)
    assert tb.states() == [READY, FREE, FREE, FREE, FREE, FREE]

    # Three pairs fill the buffer, then a slot is reused as a single frame
    await tb.expect_ok("acquire", 0, COMPUTE)
    await tb.expect_ok("fill_start", 2, FILL, pair=1, slot2=5)
    await tb.expect_ok("fill_start", 3, FILL, pair=1, slot2=1)
    await tb.expect_error("fill_start", 4, pair=1, slot2=0)
    await tb.expect_ok("release_valid", 0, FREE)
    await tb.expect_ok("fill_start", 4, FILL, pair=1, slot2=0)
    assert tb.states() == [FILL] * NUM_SLOTS
    assert int(dut.slot_free.value) == 0
    await tb.expect_error("fill_start", 0)
    for slot, slot2 in ((3, 1), (4, 0), (2, 5)):
        await tb.expect_ok("fill_done", slot, READY, pair=1, slot2=slot2)
    for slot, slot2 in ((3, 1), (4, 0), (2, 5)):
        assert dut.ready_head.value.to_unsigned() == slot
        await tb.expect_ok("acquire", slot, COMPUTE, pair=1, slot2=slot2)
    for slot, slot2 in ((4, 0), (1, 3), (2, 5)):
        await tb.expect_ok("release_valid", slot, FREE, pair=1, slot2=slot2)
    await tb.expect_ok("fill_start", 0, FILL)
    await tb.expect_error("release_valid", 0)
    assert tb.states() == [FILL] + [FREE] * (NUM_SLOTS - 1)


class OwnerModel:
    """Slot owners, pairs and the READY queue as the specification states them."""

    def __init__(self):
        self.state = [FREE] * NUM_SLOTS
        self.partner = [None] * NUM_SLOTS
        self.queue = []

    def frame_is(self, slot, pair, slot2, code):
        if slot >= NUM_SLOTS or self.state[slot] != code:
            return False
        if pair:
            return self.partner[slot] == slot2
        return self.partner[slot] is None

    def slots(self, slot, pair, slot2):
        return [slot, slot2] if pair else [slot]

    def front_request(self, name, slot, pair, slot2, old, new):
        """Apply fill_start, fill_done or acquire to new; None for any other request."""
        if name == "fill_start":
            good = (slot < NUM_SLOTS and old[slot] == FREE and
                    (not pair or (slot2 < NUM_SLOTS and slot2 != slot and old[slot2] == FREE)))
            if good:
                for s in self.slots(slot, pair, slot2):
                    new[s] = FILL
                self.partner[slot] = slot2 if pair else None
                if pair:
                    self.partner[slot2] = slot
            return good
        if name == "fill_done":
            good = self.frame_is(slot, pair, slot2, FILL)
            if good:
                for s in self.slots(slot, pair, slot2):
                    new[s] = READY
            return good
        if name == "acquire":
            good = (bool(self.queue) and self.queue[0] == slot and
                    self.frame_is(slot, pair, slot2, READY))
            if good:
                for s in self.slots(slot, pair, slot2):
                    new[s] = COMPUTE
            return good
        return None

    def advance_queue(self, requests):
        if requests.get("acquire", (0, 0, 0, False))[3]:
            self.queue.pop(0)
        if requests.get("fill_done", (0, 0, 0, False))[3]:
            self.queue.append(requests["fill_done"][0])

    def step(self, requests):
        """Apply one cycle of requests; return whether any was refused."""
        refused = False
        old = list(self.state)
        new = list(self.state)
        for name, (slot, pair, slot2) in requests.items():
            good = self.front_request(name, slot, pair, slot2, old, new)
            if good is None:
                good = self.frame_is(slot, pair, slot2, COMPUTE)
                if good:
                    for s in self.slots(slot, pair, slot2):
                        new[s] = FREE
            refused |= not good
            requests[name] = (slot, pair, slot2, good)
        self.advance_queue(requests)
        self.state = new
        return refused


@cocotb.test()
async def test_random_ownership(dut):
    """Random single and paired requests against an ownership model, cycle by cycle."""
    tb = Tb(dut, watchdog_cycles=50_000)
    await tb.reset()
    model = OwnerModel()
    rng = tb.rng
    names = ("fill_start", "fill_done", "acquire", "release_valid")
    states_of = {"fill_start": FREE, "fill_done": FILL, "acquire": READY,
                 "release_valid": COMPUTE}
    refusals = 0
    paired_steps = 0
    for cycle in range(6000):
        requests = {}
        for name in names:
            if rng.random() >= 0.3:
                continue
            candidates = [s for s in range(NUM_SLOTS) if model.state[s] == states_of[name]]
            if name == "acquire" and model.queue and rng.random() < 0.8:
                candidates = [model.queue[0]]
            if candidates and rng.random() < 0.85:
                slot = rng.choice(candidates)
                if name == "fill_start":
                    pair = int(rng.random() < 0.5)
                    others = [s for s in candidates if s != slot]
                    slot2 = rng.choice(others) if others else rng.randrange(NUM_SLOTS + 2)
                else:
                    pair = int(model.partner[slot] is not None)
                    slot2 = model.partner[slot] if pair else rng.randrange(NUM_SLOTS)
                    if rng.random() < 0.1:
                        pair ^= 1
            else:
                slot = rng.randrange(NUM_SLOTS + 2)
                pair = rng.randrange(2)
                slot2 = rng.randrange(NUM_SLOTS + 2)
            requests[name] = (slot, pair, slot2)
        await FallingEdge(dut.clk)
        for name in names:
            if name in requests:
                tb.drive(name, *requests[name])
            else:
                getattr(dut, name).value = 0
        await RisingEdge(dut.clk)
        refused = model.step(requests)
        refusals += refused
        paired_steps += sum(1 for value in requests.values() if value[1] and value[3])
        await ReadOnly()
        assert tb.states() == model.state, f"cycle {cycle}: {tb.states()} != {model.state}"
        assert int(dut.access_error.value) == int(refused), f"cycle {cycle}: access_error"
        assert int(dut.ready_valid.value) == int(bool(model.queue))
        if model.queue:
            head = model.queue[0]
            assert dut.ready_head.value.to_unsigned() == head
            assert int(dut.ready_pair.value) == int(model.partner[head] is not None)
            if model.partner[head] is not None:
                assert dut.ready_head2.value.to_unsigned() == model.partner[head]
    await FallingEdge(dut.clk)
    for name in names:
        getattr(dut, name).value = 0
    assert refusals > 100 and paired_steps > 500, (refusals, paired_steps)


# ----------------------------------------------------------------------------
# Walsh index table
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_index_table(dut):
    """Every slot's entry is written in FILL and read back in COMPUTE, two cycles after the read."""
    tb = Tb(dut)
    await tb.reset()
    for slot in range(NUM_SLOTS):
        await tb.expect_ok("fill_start", slot, FILL)
        await tb.write_index(slot, tb.entry(slot))
        await tb.expect_ok("fill_done", slot, READY)
    for slot in range(NUM_SLOTS):
        await tb.expect_ok("acquire", slot, COMPUTE)

    # Reads of consecutive slots in consecutive cycles: the output shows the
    # first entry exactly LATENCY cycles after its read and then each next one
    order = [3, 0, 5, 1, 4, 2]
    before = tb.index_log[-1][1]
    first = await tb.read_index(order)
    assert tb.index_at(first + LATENCY - 1) == before, "index data before the read latency"
    for offset, slot in enumerate(order):
        got = tb.index_at(first + LATENCY + offset)
        assert got == tb.entry(slot), f"entry of slot {slot}: {got:#x}"
    assert tb.errors == []

    # A slot released and reopened takes a new entry; the others keep theirs
    await tb.expect_ok("release_valid", 4, FREE)
    await tb.expect_ok("fill_start", 4, FILL)
    await tb.write_index(4, tb.entry(4, salt=1))
    await tb.expect_ok("fill_done", 4, READY)
    await tb.expect_ok("acquire", 4, COMPUTE)
    first = await tb.read_index([4, 2])
    assert tb.index_at(first + LATENCY) == tb.entry(4, salt=1)
    assert tb.index_at(first + LATENCY + 1) == tb.entry(2)
    assert tb.errors == []


@cocotb.test()
async def test_index_wrong_owner(dut):
    """Index writes outside FILL and reads outside COMPUTE are flagged and have no effect."""
    tb = Tb(dut)
    await tb.reset()
    await tb.expect_ok("fill_start", 2, FILL)
    await tb.write_index(2, tb.entry(2))
    await ClockCycles(dut.clk, 2)
    assert tb.errors == []

    async def refused_write(slot, data):
        before = len(tb.errors)
        await tb.write_index(slot, data)
        await ClockCycles(dut.clk, 2)
        assert len(tb.errors) == before + 1, f"index write to slot {slot} not flagged"

    async def refused_read(slot):
        before = len(tb.errors)
        held = tb.index_log[-1][1]
        first = await tb.read_index([slot])
        assert len(tb.errors) == before + 1, f"index read of slot {slot} not flagged"
        for cycle in range(first, first + LATENCY + 2):
            assert tb.index_at(cycle) == held, f"refused read of slot {slot} changed the output"

    # FREE and FILL slots are not read, FREE slots are not written
    await refused_read(2)
    await refused_read(0)
    await refused_write(0, tb.entry(0))
    await refused_write(NUM_SLOTS, tb.entry(0))

    # READY and COMPUTE entries cannot be written
    await tb.expect_ok("fill_done", 2, READY)
    await refused_read(2)
    await refused_write(2, tb.entry(2, salt=7))
    await tb.expect_ok("acquire", 2, COMPUTE)
    await refused_write(2, tb.entry(2, salt=8))
    await refused_read(NUM_SLOTS + 1)
    first = await tb.read_index([2])
    assert tb.index_at(first + LATENCY) == tb.entry(2), "entry changed by a refused write"

    # Once released, the entry is no longer readable
    await tb.expect_ok("release_valid", 2, FREE)
    await refused_read(2)


# ----------------------------------------------------------------------------
# Beam reader: owed slots, grant, data and index port
# ----------------------------------------------------------------------------
BEAM_INPUTS = ("beam_rd_req", "beam_rd_slot", "beam_rd_ch", "beam_rd_pair", "beam_rd_ant0",
               "beam_rd_ant1", "beam_rd_prefer")


def owed_slots(dut):
    word = dut.slot_owed.value.to_unsigned()
    return [s for s in range(NUM_SLOTS) if word >> s & 1]


async def take_frame(tb, slot, beam, pair=0, slot2=0, salt=None):
    """FREE to COMPUTE for one frame, its words and index entry written in FILL."""
    await tb.expect_ok("fill_start", slot, FILL, pair, slot2)
    if salt is not None:
        await tb.fill(slot, salt)
        if pair:
            await tb.fill(slot2, salt + 1)
    await tb.write_index(slot, tb.entry(slot, salt or 0))
    await tb.expect_ok("fill_done", slot, READY, pair, slot2)
    tb.dut.acquire_beam.value = beam
    await tb.expect_ok("acquire", slot, COMPUTE, pair, slot2)
    tb.dut.acquire_beam.value = 0


async def release_at_edge(tb, name, slot, pair=0, slot2=0):
    """Pulse a release and return the states seen just after its edge."""
    await FallingEdge(tb.dut.clk)
    tb.drive(name, slot, pair, slot2)
    await RisingEdge(tb.dut.clk)
    await ReadOnly()
    states = tb.states()
    owed = owed_slots(tb.dut)
    await FallingEdge(tb.dut.clk)
    getattr(tb.dut, name).value = 0
    return states, owed


async def release_both_at_edge(tb, slot, pair=0, slot2=0):
    await FallingEdge(tb.dut.clk)
    tb.drive("release_valid", slot, pair, slot2)
    tb.drive("beam_done_valid", slot, pair, slot2)
    await RisingEdge(tb.dut.clk)
    await ReadOnly()
    states = tb.states()
    await FallingEdge(tb.dut.clk)
    tb.dut.release_valid.value = 0
    tb.dut.beam_done_valid.value = 0
    return states


async def refused_compute_read(tb, slot):
    before = len(tb.errors)
    tb.drive_read(slot, 0, 0, 0)
    await RisingEdge(tb.dut.clk)
    tb.dut.rd_valid.value = 0
    await ClockCycles(tb.dut.clk, LATENCY + 2)
    assert len(tb.errors) == before + 1, f"compute read of released slot {slot} not flagged"
    assert tb.read_log == [], "a refused compute read returned data"
    tb.read_issue.clear()


async def beam_request(tb, slot, req=0b01, ant0=0, ant1=0, ch=0, pair=0, prefer=0):
    """One cycle of beam requests; returns the grant seen in that cycle."""
    dut = tb.dut
    await FallingEdge(dut.clk)
    dut.beam_rd_req.value = req
    dut.beam_rd_slot.value = slot
    dut.beam_rd_ch.value = ch
    dut.beam_rd_pair.value = pair
    dut.beam_rd_ant0.value = ant0
    dut.beam_rd_ant1.value = ant1
    dut.beam_rd_prefer.value = prefer
    await ReadOnly()
    grant = dut.beam_rd_grant.value.to_unsigned()
    await FallingEdge(dut.clk)
    dut.beam_rd_req.value = 0
    return grant


def drive_read_at_fall(tb, *step):
    """A compute read driven after a falling edge, logged as drive_read logs one
    driven in the cycle of the rising edge before it."""
    tb.drive_read(*step)
    issued, *fields = tb.read_issue[-1]
    tb.read_issue[-1] = (tb.cycle - 1, *fields)


async def refused_beam_access(tb, slot):
    """A beam read, an index read and a release of a slot that is not owed are flagged."""
    dut = tb.dut
    states = tb.states()
    before = len(tb.errors)
    words = len(tb.beam_log)
    grant = await beam_request(tb, slot, req=0b11)
    await ClockCycles(dut.clk, 2)
    assert grant == 0, f"beam read of slot {slot} granted although not owed"
    assert len(tb.errors) == before + 1, f"beam read of slot {slot} not flagged"
    held = tb.beam_index_log[-1][1]
    await FallingEdge(dut.clk)
    dut.beam_index_rd_valid.value = 1
    dut.beam_index_rd_slot.value = slot
    await FallingEdge(dut.clk)
    dut.beam_index_rd_valid.value = 0
    await ClockCycles(dut.clk, LATENCY + 2)
    assert len(tb.errors) == before + 2, f"beam index read of slot {slot} not flagged"
    assert tb.beam_index_log[-1][1] == held, "a refused beam index read changed the output"
    await release_at_edge(tb, "beam_done_valid", slot)
    await ClockCycles(dut.clk, 2)
    assert len(tb.errors) == before + 3, f"beam release of slot {slot} not flagged"
    assert tb.states() == states and len(tb.beam_log) == words


@cocotb.test()
async def test_owed_compute_first(dut):
    """Compute releases an owed slot first: it stays in COMPUTE until hx_beam releases it."""
    tb = Tb(dut)
    await tb.reset()
    await take_frame(tb, 2, beam=1, salt=11)
    assert owed_slots(dut) == [2] and tb.errors == []

    states, owed = await release_at_edge(tb, "release_valid", 2)
    assert states[2] == COMPUTE and owed == [2], f"compute release moved the owed slot: {states}"
    await ClockCycles(dut.clk, 20)
    assert tb.states()[2] == COMPUTE and tb.errors == []

    # Compute may no longer read the slot or its index entry, nor release it again
    await refused_compute_read(tb, 2)
    before = len(tb.errors)
    await tb.read_index([2])
    assert len(tb.errors) == before + 1, "compute index read after the release not flagged"
    await tb.expect_error("release_valid", 2)

    # hx_beam still reads it, and no request may fill it
    grant = await beam_request(tb, 2, req=0b01, ant0=5, ch=1, pair=3)
    await ClockCycles(dut.clk, LATENCY + 2)
    assert grant == 0b01
    assert tb.beam_log[-1][1] == tb.word(2, 5, 1, 6, 11)
    await tb.expect_error("fill_start", 2)

    # The later release frees it in the cycle after
    errors = len(tb.errors)
    states, owed = await release_at_edge(tb, "beam_done_valid", 2)
    assert states[2] == FREE and owed == [], f"slot not FREE after the later release: {states}"
    await ClockCycles(dut.clk, 2)
    assert len(tb.errors) == errors
    await refused_beam_access(tb, 2)


@cocotb.test()
async def test_owed_beam_first(dut):
    """hx_beam releases first: compute keeps the slot and frees it with its own release."""
    tb = Tb(dut)
    await tb.reset()
    await take_frame(tb, 0, beam=1, salt=12)
    states, owed = await release_at_edge(tb, "beam_done_valid", 0)
    assert states[0] == COMPUTE and owed == [], f"beam release moved the slot: {states}"
    await ClockCycles(dut.clk, 2)
    assert tb.errors == []

    # No longer owed: beam accesses are refused, compute reads go on
    await refused_beam_access(tb, 0)
    for step in tb.read_steps(0)[:32]:
        tb.drive_read(*step)
        await RisingEdge(dut.clk)
    dut.rd_valid.value = 0
    await ClockCycles(dut.clk, LATENCY + 2)
    tb.check_reads({0: 12})

    errors = len(tb.errors)
    states, _ = await release_at_edge(tb, "release_valid", 0)
    assert states[0] == FREE, f"slot not FREE after compute's release: {states}"
    await ClockCycles(dut.clk, 2)
    assert len(tb.errors) == errors


@cocotb.test()
async def test_owed_both_same_cycle(dut):
    """Both releases in one cycle free the slot in the next; a frame without beams is never owed."""
    tb = Tb(dut)
    await tb.reset()
    await take_frame(tb, 5, beam=1)
    states = await release_both_at_edge(tb, 5)
    assert states[5] == FREE
    await ClockCycles(dut.clk, 2)
    assert tb.errors == [] and owed_slots(dut) == []

    # Beams off: compute's release alone frees the slot, hx_beam may not touch it
    await take_frame(tb, 3, beam=0)
    assert owed_slots(dut) == []
    await refused_beam_access(tb, 3)
    states, _ = await release_at_edge(tb, "release_valid", 3)
    assert states[3] == FREE


@cocotb.test()
async def test_owed_pairs(dut):
    """The two slots of an owed 8-bit frame stay together and are released only together."""
    tb = Tb(dut)
    await tb.reset()
    await take_frame(tb, 1, beam=1, pair=1, slot2=4, salt=13)
    assert owed_slots(dut) == [1, 4]

    # Either release must name the whole frame
    await tb.expect_error("beam_done_valid", 1)
    await tb.expect_error("beam_done_valid", 4)
    await tb.expect_error("beam_done_valid", 1, pair=1, slot2=0)
    await tb.expect_ok("release_valid", 4, COMPUTE, pair=1, slot2=1)
    assert tb.states()[1] == COMPUTE and owed_slots(dut) == [1, 4]

    # The second slot is read by hx_beam after compute's release
    grant = await beam_request(tb, 4, req=0b10, ant1=3, ch=2, pair=7)
    await ClockCycles(dut.clk, LATENCY + 2)
    assert grant == 0b10 and tb.beam_log[-1][1] == tb.word(4, 3, 2, 15, 14)

    states, owed = await release_at_edge(tb, "beam_done_valid", 1, 1, 4)
    assert states[1] == FREE and states[4] == FREE and owed == []
    assert len(tb.errors) == 3

    # Released by hx_beam first, then by compute
    await take_frame(tb, 4, beam=1, pair=1, slot2=2)
    await tb.expect_ok("beam_done_valid", 4, COMPUTE, pair=1, slot2=2)
    assert tb.states()[2] == COMPUTE and owed_slots(dut) == []
    states, _ = await release_at_edge(tb, "release_valid", 2, 1, 4)
    assert states[2] == FREE and states[4] == FREE


def expected_grant(num_ant, req, prefer, rd_valid, same_slot, rd_chunk, rd_quad, ants):
    """Grant rule of the beam read port, from the interface specification."""
    free = []
    for parity in range(2):
        conflict = rd_valid and same_slot and (rd_chunk & 1) == parity
        if num_ant > 32:
            conflict = conflict and (rd_quad >> 3 & 1) == (ants[parity] >> 5 & 1)
        free.append(not conflict)
    offer = [bool(req >> parity & 1) and free[parity] for parity in range(2)]
    if offer[prefer]:
        return 1 << prefer
    if offer[1 - prefer]:
        return 1 << (1 - prefer)
    return 0


@cocotb.test()
async def test_grant_rule(dut):
    """Every conflict case of a compute read and the two beam requests, with the preference."""
    tb = Tb(dut)
    await tb.reset()
    await take_frame(tb, 1, beam=1, salt=21)
    await take_frame(tb, 3, beam=1, salt=22)
    highs = (0, 1) if tb.num_ant > 32 else (0,)
    quads = tb.num_ant // READ_ANTS
    cases = 0
    for rd_valid in (0, 1):
        for rd_slot in (1, 3):
            for rd_chunk in (4, 9):
                for quad_high in highs:
                    for high0 in highs:
                        for high1 in highs:
                            for req in range(4):
                                for prefer in (0, 1):
                                    rd_quad = (quad_high << 3) | tb.rng.randrange(min(quads, 8))
                                    ants = [(high0 << 5) | tb.rng.randrange(32),
                                            (high1 << 5) | tb.rng.randrange(32)]
                                    await FallingEdge(dut.clk)
                                    dut.rd_valid.value = rd_valid
                                    dut.rd_slot.value = rd_slot
                                    dut.rd_quad.value = rd_quad
                                    dut.rd_ch.value = 1
                                    dut.rd_chunk.value = rd_chunk
                                    if rd_valid:
                                        tb.read_issue.append((tb.cycle - 1, rd_slot, rd_quad,
                                                              1, rd_chunk))
                                    dut.beam_rd_req.value = req
                                    dut.beam_rd_slot.value = 1
                                    dut.beam_rd_ch.value = 2
                                    dut.beam_rd_pair.value = 5
                                    dut.beam_rd_ant0.value = ants[0]
                                    dut.beam_rd_ant1.value = ants[1]
                                    dut.beam_rd_prefer.value = prefer
                                    await ReadOnly()
                                    got = dut.beam_rd_grant.value.to_unsigned()
                                    want = expected_grant(tb.num_ant, req, prefer, rd_valid,
                                                          rd_slot == 1, rd_chunk, rd_quad, ants)
                                    assert got == want, (
                                        f"grant {got:02b}, expected {want:02b}: rd_valid "
                                        f"{rd_valid} slot {rd_slot} chunk {rd_chunk} quad "
                                        f"{rd_quad} req {req:02b} ants {ants} prefer {prefer}")
                                    cases += 1
    await FallingEdge(dut.clk)
    dut.rd_valid.value = 0
    dut.beam_rd_req.value = 0
    await ClockCycles(dut.clk, LATENCY + 2)
    tb.check_reads({1: 21, 3: 22})
    assert tb.errors == []
    assert cases == 2 * 2 * 2 * len(highs) ** 3 * 4 * 2


async def beam_pass(tb, slots, compute_slot, salts, width):
    """Read every word of a frame through the beam port, one chunk pair at a time.

    A compute stream reads compute_slot (possibly the same slot) in most
    cycles with random quads and chunks, so beam requests meet compute reads on
    every macro. Without compute_slot no compute read is made. Returns the
    words granted, in grant order, with their grant cycles.
    """
    dut = tb.dut
    rng = tb.rng
    chunks = 2 * CHUNKS if width == 8 else CHUNKS
    expected = []
    cycles = []
    compute_steps = tb.read_steps(compute_slot) if compute_slot is not None else []
    rng.shuffle(compute_steps)
    for ch in range(CHANNELS):
        for chunk_pair in range(chunks // 2):
            slot = slots[0] if chunk_pair < CHUNKS // 2 else slots[1]
            pair = chunk_pair % (CHUNKS // 2)
            queues = [list(range(tb.num_ant)), list(range(tb.num_ant))]
            while queues[0] or queues[1]:
                await FallingEdge(dut.clk)
                if compute_steps and rng.random() < 0.8:
                    drive_read_at_fall(tb, *compute_steps.pop())
                else:
                    dut.rd_valid.value = 0
                req = (int(bool(queues[0]))) | (int(bool(queues[1])) << 1)
                dut.beam_rd_req.value = req
                dut.beam_rd_slot.value = slot
                dut.beam_rd_ch.value = ch
                dut.beam_rd_pair.value = pair
                dut.beam_rd_ant0.value = queues[0][0] if queues[0] else 0
                dut.beam_rd_ant1.value = queues[1][0] if queues[1] else 0
                dut.beam_rd_prefer.value = rng.randrange(2)
                await ReadOnly()
                grant = dut.beam_rd_grant.value.to_unsigned()
                assert grant in (0, 1, 2), f"grant {grant:02b}"
                if grant:
                    parity = grant >> 1
                    ant = queues[parity].pop(0)
                    expected.append(tb.word(slot, ant, ch, 2 * pair + parity, salts[slot]))
                    cycles.append(tb.cycle)
    await FallingEdge(dut.clk)
    dut.beam_rd_req.value = 0
    dut.rd_valid.value = 0
    await ClockCycles(dut.clk, LATENCY + 2)
    return expected, cycles


def check_beam_words(tb, expected, cycles):
    assert len(tb.beam_log) == len(expected), \
        f"{len(tb.beam_log)} beam words for {len(expected)} grants"
    for index, ((seen, data), want, granted) in enumerate(zip(tb.beam_log, expected, cycles)):
        assert seen - granted == LATENCY, f"beam word {index}: latency {seen - granted}"
        assert data == want, f"beam word {index} differs from the word written"
    tb.beam_log.clear()


@cocotb.test()
async def test_beam_data_4bit(dut):
    """Every word of a 4-bit frame read back through the beam port under compute reads."""
    tb = Tb(dut, watchdog_cycles=200_000)
    await tb.reset()
    await take_frame(tb, 2, beam=1, salt=31)
    await take_frame(tb, 5, beam=0, salt=32)
    # Compute reads of the beam's own slot, then of another slot
    expected, cycles = await beam_pass(tb, (2, 2), 2, {2: 31}, 4)
    check_beam_words(tb, expected, cycles)
    tb.check_reads({2: 31, 5: 32})
    expected, cycles = await beam_pass(tb, (2, 2), 5, {2: 31}, 4)
    check_beam_words(tb, expected, cycles)
    tb.check_reads({2: 31, 5: 32})
    assert tb.errors == []


@cocotb.test()
async def test_beam_data_8bit(dut):
    """Every word of an 8-bit frame, chunks 0 to 15 in the first slot and 16 to 31 in the second."""
    tb = Tb(dut, watchdog_cycles=200_000)
    await tb.reset()
    await take_frame(tb, 3, beam=1, pair=1, slot2=0, salt=41)
    expected, cycles = await beam_pass(tb, (3, 0), 0, {3: 41, 0: 42}, 8)
    check_beam_words(tb, expected, cycles)
    tb.check_reads({0: 42})
    # After compute's release the beam pass runs alone
    await tb.expect_ok("release_valid", 3, COMPUTE, pair=1, slot2=0)
    expected, cycles = await beam_pass(tb, (3, 0), None, {3: 41, 0: 42}, 8)
    check_beam_words(tb, expected, cycles)
    assert tb.errors == []


@cocotb.test()
async def test_beam_index_port(dut):
    """The second index port reads owed slots only, two cycles after the read, beside compute's."""
    tb = Tb(dut)
    await tb.reset()
    await take_frame(tb, 0, beam=1, salt=51)
    await take_frame(tb, 4, beam=0, salt=52)
    await take_frame(tb, 2, beam=1, pair=1, slot2=5, salt=53)

    async def both_reads(beam_slot, compute_slot):
        issued = len(tb.beam_index_log)
        await FallingEdge(dut.clk)
        dut.beam_index_rd_valid.value = 1
        dut.beam_index_rd_slot.value = beam_slot
        dut.index_rd_valid.value = 1
        dut.index_rd_slot.value = compute_slot
        await RisingEdge(dut.clk)
        await ReadOnly()
        first = tb.cycle
        await FallingEdge(dut.clk)
        dut.beam_index_rd_valid.value = 0
        dut.index_rd_valid.value = 0
        await ClockCycles(dut.clk, LATENCY + 2)
        beam = dict(tb.beam_index_log)
        compute = dict(tb.index_log)
        assert len(tb.beam_index_log) > issued
        return beam[first + LATENCY - 1], compute[first + LATENCY - 1]

    beam, compute = await both_reads(0, 4)
    assert beam == tb.entry(0, 51) and compute == tb.entry(4, 52)
    beam, compute = await both_reads(2, 2)
    assert beam == tb.entry(2, 53) and compute == tb.entry(2, 53)
    assert tb.errors == []

    # After compute's release the entry stays readable by hx_beam and
    # cannot be rewritten
    await tb.expect_ok("release_valid", 0, COMPUTE)
    before = len(tb.errors)
    await tb.write_index(0, tb.entry(0, 99))
    await ClockCycles(dut.clk, 2)
    assert len(tb.errors) == before + 1, "index write to an owed slot not flagged"
    beam, _ = await both_reads(0, 4)
    assert beam == tb.entry(0, 51)

    # Not owed or not COMPUTE: refused
    await refused_beam_access(tb, 4)
    await tb.expect_ok("fill_start", 1, FILL)
    await refused_beam_access(tb, 1)
    await tb.expect_ok("beam_done_valid", 0, FREE)


@cocotb.test()
async def test_reset_with_owed(dut):
    """Reset with owed slots, one released by compute: all FREE, nothing owed, ports quiet."""
    tb = Tb(dut)
    await tb.reset()
    await take_frame(tb, 0, beam=1, salt=61)
    await take_frame(tb, 1, beam=1, pair=1, slot2=2, salt=62)
    await tb.expect_ok("release_valid", 0, COMPUTE)
    assert owed_slots(dut) == [0, 1, 2]

    # Reset with a beam read and a beam index read in flight
    await FallingEdge(dut.clk)
    dut.beam_rd_req.value = 0b11
    dut.beam_rd_slot.value = 1
    dut.beam_rd_ant0.value = 1
    dut.beam_rd_ant1.value = 2
    dut.beam_index_rd_valid.value = 1
    dut.beam_index_rd_slot.value = 1
    await RisingEdge(dut.clk)
    dut.rst.value = 1
    await FallingEdge(dut.clk)
    dut.beam_rd_req.value = 0
    dut.beam_index_rd_valid.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert tb.states() == [FREE] * NUM_SLOTS and owed_slots(dut) == []
    assert int(dut.beam_rd_data_valid.value) == 0 and int(dut.access_error.value) == 0
    await RisingEdge(dut.clk)
    dut.rst.value = 0
    tb.beam_log.clear()

    # First cycle after reset: a fill start is taken and a beam request is refused
    errors = len(tb.errors)
    await FallingEdge(dut.clk)
    dut.fill_start.value = 1
    dut.fill_start_slot.value = 1
    dut.beam_rd_req.value = 0b01
    dut.beam_rd_slot.value = 0
    await ReadOnly()
    assert dut.beam_rd_grant.value.to_unsigned() == 0
    await FallingEdge(dut.clk)
    dut.fill_start.value = 0
    dut.beam_rd_req.value = 0
    await ClockCycles(dut.clk, 3)
    assert tb.states()[1] == FILL and tb.beam_log == []
    assert len(tb.errors) == errors + 1, "beam request after reset not flagged"


class OwedModel(OwnerModel):
    """Owner model with the owed and released bits of the beam reader."""

    def __init__(self):
        super().__init__()
        self.owed = [False] * NUM_SLOTS
        self.released = [False] * NUM_SLOTS

    def step(self, requests, beam=False):
        """Apply one cycle of requests; return whether any was refused."""
        refused = False
        old = list(self.state)
        new = list(self.state)
        owed = list(self.owed)
        released = list(self.released)
        release_hit = set()
        done_hit = set()
        for name, (slot, pair, slot2) in requests.items():
            good = self.front_request(name, slot, pair, slot2, old, new)
            if name == "acquire":
                if good:
                    for s in self.slots(slot, pair, slot2):
                        owed[s] = beam
                        released[s] = False
            elif name == "release_valid":
                good = self.frame_is(slot, pair, slot2, COMPUTE) and not self.released[slot]
                if good:
                    release_hit.update(self.slots(slot, pair, slot2))
            elif good is None:
                good = self.frame_is(slot, pair, slot2, COMPUTE) and self.owed[slot]
                if good:
                    done_hit.update(self.slots(slot, pair, slot2))
            refused |= not good
            requests[name] = (slot, pair, slot2, good)
        for s in release_hit | done_hit:
            gone_compute = self.released[s] or s in release_hit
            gone_beam = not self.owed[s] or s in done_hit
            if gone_compute and gone_beam:
                new[s] = FREE
                owed[s] = False
                released[s] = False
            else:
                released[s] = gone_compute
                owed[s] = not gone_beam
        self.advance_queue(requests)
        self.state = new
        self.owed = owed
        self.released = released
        return refused


@cocotb.test()
async def test_random_owed(dut):
    """Random frames with and without beams, both releases in any order, against a model."""
    tb = Tb(dut, watchdog_cycles=50_000)
    await tb.reset()
    model = OwedModel()
    rng = tb.rng
    names = ("fill_start", "fill_done", "acquire", "release_valid", "beam_done_valid")
    states_of = {"fill_start": FREE, "fill_done": FILL, "acquire": READY,
                 "release_valid": COMPUTE, "beam_done_valid": COMPUTE}
    seen = {"compute_first": 0, "beam_first": 0, "together": 0, "refused": 0}
    for cycle in range(6000):
        requests = {}
        for name in names:
            if rng.random() >= 0.3:
                continue
            candidates = [s for s in range(NUM_SLOTS) if model.state[s] == states_of[name]]
            if name == "release_valid":
                candidates = [s for s in candidates if not model.released[s]]
            if name == "beam_done_valid":
                candidates = [s for s in candidates if model.owed[s]]
            if name == "acquire" and model.queue and rng.random() < 0.8:
                candidates = [model.queue[0]]
            if candidates and rng.random() < 0.9:
                slot = rng.choice(candidates)
                if name == "fill_start":
                    pair = int(rng.random() < 0.5)
                    others = [s for s in candidates if s != slot]
                    slot2 = rng.choice(others) if others else rng.randrange(NUM_SLOTS + 2)
                else:
                    pair = int(model.partner[slot] is not None)
                    slot2 = model.partner[slot] if pair else rng.randrange(NUM_SLOTS)
            else:
                slot = rng.randrange(NUM_SLOTS + 2)
                pair = rng.randrange(2)
                slot2 = rng.randrange(NUM_SLOTS + 2)
            requests[name] = (slot, pair, slot2)
        beam = int(rng.random() < 0.7)
        before_owed = list(model.owed)
        before_released = list(model.released)
        await FallingEdge(dut.clk)
        for name in names:
            if name in requests:
                tb.drive(name, *requests[name])
            else:
                getattr(dut, name).value = 0
        dut.acquire_beam.value = beam
        await RisingEdge(dut.clk)
        refused = model.step(requests, bool(beam))
        seen["refused"] += refused
        release = requests.get("release_valid", (0, 0, 0, False))
        done = requests.get("beam_done_valid", (0, 0, 0, False))
        if release[3] and done[3] and release[0] in (done[0], done[2]):
            seen["together"] += 1
        elif release[3] and before_owed[release[0]]:
            seen["compute_first"] += 1
        elif done[3] and not before_released[done[0]]:
            seen["beam_first"] += 1
        await ReadOnly()
        assert tb.states() == model.state, f"cycle {cycle}: {tb.states()} != {model.state}"
        owed = [s for s in range(NUM_SLOTS) if model.owed[s]]
        assert owed_slots(dut) == owed, f"cycle {cycle}: owed {owed_slots(dut)} != {owed}"
        assert int(dut.access_error.value) == int(refused), f"cycle {cycle}: access_error"
    await FallingEdge(dut.clk)
    for name in names:
        getattr(dut, name).value = 0
    dut.acquire_beam.value = 0
    assert min(seen.values()) > 0 and seen["refused"] > 100, seen
