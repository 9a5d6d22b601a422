# ============================================================================
# hx_memory.py : AXI4 memory with latency, backpressure and traffic counts
# ============================================================================

import mmap
import random
from collections import deque

from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.memory import Memory

from hx_packets import DEFS

BEAT_BYTES = DEFS["HX_AXI_DATA_W"] // 8
STRB_ALL = (1 << DEFS["HX_AXI_STRB_W"]) - 1
CACHE_VALUE = 0b0011


class Traffic:
    """Byte counts per (direction, ID, range name) and rule violations."""

    def __init__(self, ranges):
        self.ranges = ranges
        self.bytes = {}
        self.data_beats = {}
        self.errors = []

    def name_of(self, address, length):
        for name, (low, high) in self.ranges.items():
            if low <= address and address + length <= high:
                return name
        return "outside"

    def add(self, direction, ident, address, length):
        key = (direction, ident, self.name_of(address, length))
        self.bytes[key] = self.bytes.get(key, 0) + length

    def total(self, direction, ident=None, name=None):
        return sum(v for (d, i, n), v in self.bytes.items()
                   if d == direction and (ident is None or i == ident) and (name is None or n == name))

    def clear(self):
        self.bytes.clear()
        self.data_beats.clear()


def check_burst(traffic, kind, request, prefix):
    def value(name, default=0):
        return int(getattr(request, prefix + name, default))

    address = value("addr")
    beats = value("len") + 1
    problems = []
    if value("size") != DEFS["HX_AXI_SIZE_64B"]:
        problems.append(f"size {value('size')}")
    if value("burst") != DEFS["HX_AXI_BURST_INCR"]:
        problems.append(f"burst {value('burst')}")
    if beats != DEFS["HX_RMW_BURST_BEATS"]:
        problems.append(f"{beats} beats")
    if address % BEAT_BYTES or (address % 4096) + beats * BEAT_BYTES > 4096:
        problems.append("alignment or 4 KB crossing")
    if hasattr(request, prefix + "cache") and value("cache") != CACHE_VALUE:
        problems.append(f"cache {value('cache')}")
    if hasattr(request, prefix + "lock") and value("lock") != 0:
        problems.append("lock")
    if hasattr(request, prefix + "prot") and value("prot") != 0:
        problems.append("prot")
    if problems:
        traffic.errors.append(f"{kind} 0x{address:08x}: " + ", ".join(problems))
    return address, beats


# ----------------------------------------------------------------------------
# Read and write halves
# ----------------------------------------------------------------------------
class _ReadPort(AxiRamRead):
    """Reads answered in order after a random latency, several in flight."""

    def __init__(self, owner, *args, **kwargs):
        self.owner = owner
        super().__init__(*args, **kwargs)

    async def _process_read(self):
        owner = self.owner
        pending = deque()
        cycle = 0
        last_due = 0
        clock = RisingEdge(self.clock)
        while True:
            await clock
            cycle += 1
            while not self.ar_channel.empty():
                request = self.ar_channel.recv_nowait()
                address, beats = check_burst(owner.traffic, "read", request, "ar")
                ident = int(request.arid)
                owner.traffic.add("read", ident, address, beats * BEAT_BYTES)
                last_due = max(last_due, cycle + owner.read_latency())
                pending.append([last_due, ident, address, beats, 0])
            if pending and pending[0][0] <= cycle and not self.r_channel.full():
                due, ident, address, beats, sent = pending[0]
                response = self.r_channel._transaction_obj()
                response.rid = ident
                response.rdata = int.from_bytes(self.mem_read(address + sent * BEAT_BYTES), "little")
                response.rresp = DEFS["HX_AXI_RESP_OKAY"]
                response.rlast = int(sent == beats - 1)
                self.r_channel.send_nowait(response)
                owner.traffic.data_beats[("read", ident)] = owner.traffic.data_beats.get(("read", ident), 0) + 1
                pending[0][4] += 1
                if pending[0][4] == beats:
                    pending.popleft()

    def mem_read(self, address):
        return self.mem[address:address + BEAT_BYTES]


class _WritePort(AxiRamWrite):
    """Writes applied as data arrives, responses sent after a random delay."""

    def __init__(self, owner, *args, **kwargs):
        self.owner = owner
        super().__init__(*args, **kwargs)
        self.w_channel.queue_occupancy_limit = 2 * DEFS["HX_RMW_BURST_BEATS"]

    async def _process_write(self):
        owner = self.owner
        bursts = deque()
        responses = deque()
        cycle = 0
        last_due = 0
        clock = RisingEdge(self.clock)
        while True:
            await clock
            cycle += 1
            while not self.aw_channel.empty():
                request = self.aw_channel.recv_nowait()
                address, beats = check_burst(owner.traffic, "write", request, "aw")
                ident = int(request.awid)
                owner.traffic.add("write", ident, address, beats * BEAT_BYTES)
                bursts.append([ident, address, beats, 0])
            while bursts and not self.w_channel.empty():
                beat = self.w_channel.recv_nowait()
                ident, address, beats, done = bursts[0]
                strobe = int(beat.wstrb)
                if strobe != STRB_ALL:
                    owner.traffic.errors.append(f"write 0x{address:08x}: wstrb 0x{strobe:x}")
                if int(beat.wlast) != int(done == beats - 1):
                    owner.traffic.errors.append(f"write 0x{address:08x}: wlast on beat {done}")
                offset = address + done * BEAT_BYTES
                self.mem[offset:offset + BEAT_BYTES] = int(beat.wdata).to_bytes(BEAT_BYTES, "little")
                owner.traffic.data_beats[("write", ident)] = owner.traffic.data_beats.get(("write", ident), 0) + 1
                bursts[0][3] += 1
                if bursts[0][3] == beats:
                    bursts.popleft()
                    last_due = max(last_due, cycle + owner.write_delay())
                    responses.append((last_due, ident))
            if responses and responses[0][0] <= cycle and not self.b_channel.full() and not owner.hold_responses:
                due, ident = responses.popleft()
                response = self.b_channel._transaction_obj()
                response.bid = ident
                response.bresp = DEFS["HX_AXI_RESP_OKAY"]
                self.b_channel.send_nowait(response)
                owner.responses_sent += 1


# ----------------------------------------------------------------------------
# Memory
# ----------------------------------------------------------------------------
class HxMemory(Memory):
    """AxiRam halves on the m_axi port, reset with the block."""

    def __init__(self, dut, size, ranges, seed=0):
        super().__init__(size, mmap.mmap(-1, size))
        self.rng = random.Random(seed)
        self.traffic = Traffic(ranges)
        self.latency_range = (4, 64)
        self.delay_range = (2, 32)
        self.hold_responses = False
        self.fraction = 0.0
        self.responses_sent = 0
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.write_if = _WritePort(self, bus.write, dut.clk, dut.rst_n, False, mem=self.mem)
        self.read_if = _ReadPort(self, bus.read, dut.clk, dut.rst_n, False, mem=self.mem)

    def read_latency(self):
        return self.rng.randint(*self.latency_range)

    def write_delay(self):
        return self.rng.randint(*self.delay_range)

    def set_backpressure(self, fraction):
        """Random ready low on AR, AW and W, and valid gaps on R and B, redrawn by the env."""
        self.fraction = fraction
        if not fraction:
            for channel in self.channels():
                channel.pause = False

    def channels(self):
        return (self.read_if.ar_channel, self.read_if.r_channel, self.write_if.aw_channel,
                self.write_if.w_channel, self.write_if.b_channel)

    def draw(self):
        if self.fraction:
            for channel in self.channels():
                channel.pause = self.rng.random() < self.fraction

    def fill_random(self, rng):
        self.mem[0:self.size] = rng.bytes(self.size)

    def peek_word(self, address):
        """One 8-byte cell word as (real, imaginary)."""
        raw = self.read(address, 8)
        return (int.from_bytes(raw[:4], "little", signed=True),
                int.from_bytes(raw[4:], "little", signed=True))

    def poke_word(self, address, real, imag):
        self.write(address, (real & 0xFFFFFFFF).to_bytes(4, "little") + (imag & 0xFFFFFFFF).to_bytes(4, "little"))
