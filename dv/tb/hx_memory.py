# ============================================================================
# hx_memory.py : AXI4 memory with latency, backpressure and traffic counts
# ============================================================================

import mmap
import random
from collections import deque
from dataclasses import dataclass
from types import SimpleNamespace

from cocotbext.axi.memory import Memory

from hx_packets import DEFS
from hx_ports import Input, Output

BEAT_BYTES = DEFS["HX_AXI_DATA_W"] // 8
STRB_ALL = (1 << DEFS["HX_AXI_STRB_W"]) - 1
CACHE_VALUE = 0b0011
RESP_OKAY = DEFS["HX_AXI_RESP_OKAY"]
RESP_EXOKAY = 1
RESP_SLVERR = 2
RESP_DECERR = 3
W_QUEUE_BEATS = 2 * DEFS["HX_RMW_BURST_BEATS"]
BURST_BYTES = DEFS["HX_RMW_BURST_BEATS"] * BEAT_BYTES
ID_RMW = DEFS["HX_AXI_ID_RMW"]
ID_READOUT = DEFS["HX_AXI_ID_READOUT"]
REQUEST_FIELDS = ("id", "addr", "len", "size", "burst", "lock", "cache", "prot")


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

    def count_beat(self, direction, ident):
        key = (direction, ident)
        self.data_beats[key] = self.data_beats.get(key, 0) + 1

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
# Error responses
# ----------------------------------------------------------------------------
@dataclass
class ErrorRule:
    """Error code for the write responses or read beats that match every field given.

    The ordinal of a response or beat counts from zero, since the last reset,
    per direction, ID and region (the range name of its address). A write
    response takes the address of its burst.
    """

    direction: str
    code: int = RESP_SLVERR
    ident: int = None
    span: tuple = None
    region: object = None
    ordinals: frozenset = None

    def matches(self, direction, ident, address, region, ordinal):
        return (direction == self.direction
                and (self.ident is None or ident == self.ident)
                and (self.span is None or self.span[0] <= address < self.span[1])
                and (self.region is None or region == self.region)
                and (self.ordinals is None or ordinal in self.ordinals))


@dataclass
class ErrorResponse:
    """One response other than OKAY taken by the block."""

    direction: str
    ident: int
    address: int
    region: object
    ordinal: int
    code: int
    cycle: int


# ----------------------------------------------------------------------------
# Readout monitor
# ----------------------------------------------------------------------------
class ReadoutMonitor:
    """Readout reads (ID 1) checked against the RMW traffic (ID 0) of the same burst.

    Every burst of 512 bytes is one unit. A readout read of a burst is a
    fault while an RMW read of it has no write issued yet or an RMW write of
    it has no response yet, and the next ID 0 access after a readout read
    must be a write, because the next integration's first touch of a word
    is a first-frame write. The order of accesses per burst is kept for the
    per-record check at the end of a test.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.history = {}
        self.reads_open = {}
        self.writes_open = {}
        self.read_out = set()
        self.errors = []

    def _fault(self, text):
        if len(self.errors) < 20:
            self.errors.append(text)

    def _units(self, address, beats):
        if address % BURST_BYTES or beats * BEAT_BYTES != BURST_BYTES:
            self._fault(f"burst 0x{address:08x} of {beats} beats is not one aligned 512-byte unit")
        return address - address % BURST_BYTES

    def read(self, ident, address, beats, edge):
        unit = self._units(address, beats)
        if ident == ID_READOUT:
            if self.reads_open.get(unit) or self.writes_open.get(unit):
                self._fault(f"edge {edge}: readout read of 0x{unit:08x} while an RMW of it is outstanding "
                            f"({self.reads_open.get(unit, 0)} reads without write, "
                            f"{self.writes_open.get(unit, 0)} writes without response)")
            self.read_out.add(unit)
            self.history.setdefault(unit, []).append("O")
            return
        if unit in self.read_out:
            self._fault(f"edge {edge}: RMW read of 0x{unit:08x} after its readout read, "
                        f"where a first-frame write must come first")
        self.reads_open[unit] = self.reads_open.get(unit, 0) + 1
        self.history.setdefault(unit, []).append("R")

    def write(self, ident, address, beats, edge):
        unit = self._units(address, beats)
        if ident != ID_RMW:
            return
        self.read_out.discard(unit)
        if self.reads_open.get(unit):
            self.reads_open[unit] -= 1
        self.writes_open[unit] = self.writes_open.get(unit, 0) + 1
        self.history.setdefault(unit, []).append("W")

    def response(self, ident, address):
        unit = address - address % BURST_BYTES
        if ident == ID_RMW and self.writes_open.get(unit):
            self.writes_open[unit] -= 1


def credit_records(history, owners):
    """Per-record accounting of the accesses of every burst.

    owners maps a burst address to the records that take it, in readout
    order, with the record's frames in that group. The accesses of a burst
    are split at its readout reads, and the n-th part must be exactly the
    n-th owner's: a first-frame write, then a read and a write for each
    further frame, then one readout read. A record still open at the end
    has no readout read yet. Returns the faults and the bytes credited to
    each record as [RMW reads, readout reads, writes].
    """
    errors = []
    credited = {}
    for address in sorted(set(history) | set(owners)):
        events = history.get(address, [])
        taken = owners.get(address, [])
        cursor = 0
        for record, frames in taken:
            expected = ["W"] + ["R", "W"] * (frames - 1)
            if record.closed is not None:
                expected.append("O")
            part = events[cursor:cursor + len(expected)]
            cursor += len(part)
            if part != expected:
                if len(errors) < 20:
                    errors.append(f"burst 0x{address:08x} of record {record.number} (subarray {record.sub}, "
                                  f"index {record.index}): accesses {''.join(part)}, expected {''.join(expected)}")
                break
            entry = credited.setdefault(id(record), [record, 0, 0, 0])
            entry[1] += part.count("R") * BURST_BYTES
            entry[2] += part.count("O") * BURST_BYTES
            entry[3] += part.count("W") * BURST_BYTES
        else:
            if cursor < len(events) and len(errors) < 20:
                errors.append(f"burst 0x{address:08x}: accesses {''.join(events[cursor:])} belong to no record")
    return errors, {key: (value[0], tuple(value[1:])) for key, value in credited.items()}


# ----------------------------------------------------------------------------
# Channels
# ----------------------------------------------------------------------------
class Channel:
    """Pause flag of one channel: ready low on AR, AW and W, a valid gap on R and B."""

    def __init__(self, name):
        self.name = name
        self.pause = False


# ----------------------------------------------------------------------------
# Memory
# ----------------------------------------------------------------------------
class HxMemory(Memory):
    """AXI4 slave on the m_axi port, stepped once a cycle by the env.

    Reads are answered in order after a random latency with several in
    flight. Write data is applied as it arrives and each response follows
    after a random delay, in order. Error rules change only the response
    code: an error beat carries the stored data and an error write has
    written its data.
    """

    def __init__(self, dut, size, ranges, seed=0):
        super().__init__(size, mmap.mmap(-1, size))
        self.rng = random.Random(seed)
        self.traffic = Traffic(ranges)
        self.monitor = ReadoutMonitor()
        self.latency_range = (4, 64)
        self.delay_range = (2, 32)
        self.hold_responses = False
        self.fraction = 0.0
        self.responses_sent = 0
        self.error_rules = []
        self.ar_channel = Channel("ar")
        self.r_channel = Channel("r")
        self.aw_channel = Channel("aw")
        self.w_channel = Channel("w")
        self.b_channel = Channel("b")
        self.channels = (self.ar_channel, self.r_channel, self.aw_channel, self.w_channel,
                         self.b_channel)

        # Ports
        self.ar_fields = {name: Input(getattr(dut, "m_axi_ar" + name)) for name in REQUEST_FIELDS}
        self.aw_fields = {name: Input(getattr(dut, "m_axi_aw" + name)) for name in REQUEST_FIELDS}
        self.arvalid = Input(dut.m_axi_arvalid).read
        self.awvalid = Input(dut.m_axi_awvalid).read
        self.wvalid = Input(dut.m_axi_wvalid).read
        self.wdata = Input(dut.m_axi_wdata).read_bytes
        self.wstrb = Input(dut.m_axi_wstrb).read
        self.wlast = Input(dut.m_axi_wlast).read
        self.rready = Input(dut.m_axi_rready).read
        self.bready = Input(dut.m_axi_bready).read
        self.arready = Output(dut.m_axi_arready)
        self.awready = Output(dut.m_axi_awready)
        self.wready = Output(dut.m_axi_wready)
        self.rvalid = Output(dut.m_axi_rvalid)
        self.rid = Output(dut.m_axi_rid)
        self.rdata = Output(dut.m_axi_rdata)
        self.rresp = Output(dut.m_axi_rresp)
        self.rlast = Output(dut.m_axi_rlast)
        self.bvalid = Output(dut.m_axi_bvalid)
        self.bid = Output(dut.m_axi_bid)
        self.bresp = Output(dut.m_axi_bresp)
        self.rresp.set(RESP_OKAY)
        self.bresp.set(RESP_OKAY)
        self.reset()

    def reset(self):
        """Forget every request, beat and response, as the block's own reset does."""
        self.pending = deque()
        self.bursts = deque()
        self.write_beats = deque()
        self.responses = deque()
        self.read_due = 0
        self.write_due = 0
        self.r_taken = False
        self.b_taken = False
        self.ordinals = {}
        self.error_log = []
        self.monitor.reset()
        self.read_code = RESP_OKAY
        for port in (self.arready, self.awready, self.wready, self.rvalid, self.bvalid):
            port.set(0)

    # ------------------------------------------------------------------------
    # Random timing
    # ------------------------------------------------------------------------
    def read_latency(self):
        return self.rng.randint(*self.latency_range)

    def write_delay(self):
        return self.rng.randint(*self.delay_range)

    def set_backpressure(self, fraction):
        """Random ready low on AR, AW and W, and valid gaps on R and B, redrawn by the env."""
        self.fraction = fraction
        if not fraction:
            for channel in self.channels:
                channel.pause = False

    def draw(self):
        if self.fraction:
            for channel in self.channels:
                channel.pause = self.rng.random() < self.fraction

    # ------------------------------------------------------------------------
    # Error responses
    # ------------------------------------------------------------------------
    def add_error(self, rule):
        self.error_rules.append(rule)

    def clear_errors(self):
        self.error_rules.clear()

    def errors_taken(self, direction=None, ident=None):
        return [e for e in self.error_log
                if (direction is None or e.direction == direction) and (ident is None or e.ident == ident)]

    def _place(self, direction, ident, address):
        """Region and ordinal of the next response or beat; counts it."""
        region = self.traffic.name_of(address, BEAT_BYTES)
        key = (direction, ident, region)
        ordinal = self.ordinals.get(key, 0)
        self.ordinals[key] = ordinal + 1
        return region, ordinal

    def _code(self, direction, ident, address, region, ordinal):
        for rule in self.error_rules:
            if rule.matches(direction, ident, address, region, ordinal):
                return rule.code
        return RESP_OKAY

    # ------------------------------------------------------------------------
    # Cycle step
    # ------------------------------------------------------------------------
    def step(self, cycle, active):
        """Drive the inputs for edge cycle + 1, then take that edge's transfers.

        The block's m_axi outputs are registered, so the values read here,
        half a cycle ahead, are the ones sampled at that edge.
        """
        if not active:
            return
        self._drive_read(cycle)
        self._drive_write(cycle)
        self._drive_ready()
        self._take(cycle + 1)

    def _drive_read(self, cycle):
        if self.rvalid.value and not self.r_taken:
            return
        pending = self.pending
        if pending and pending[0][0] <= cycle and not self.r_channel.pause:
            _, ident, address, beats, sent = pending[0]
            offset = address + sent * BEAT_BYTES
            region, ordinal = self._place("read", ident, offset)
            self.read_code = self._code("read", ident, offset, region, ordinal)
            self.read_place = (offset, region, ordinal)
            self.rid.set(ident)
            self.rdata.set_bytes(self.mem[offset:offset + BEAT_BYTES])
            self.rresp.set(self.read_code)
            self.rlast.set(int(sent == beats - 1))
            self.rvalid.set(1)
        else:
            self.rvalid.set(0)

    def _drive_write(self, cycle):
        if not self.bvalid.value or self.b_taken:
            responses = self.responses
            if (responses and responses[0][0] <= cycle and not self.hold_responses
                    and not self.b_channel.pause):
                self.bid.set(responses[0][1])
                self.bresp.set(responses[0][2])
                self.bvalid.set(1)
            else:
                self.bvalid.set(0)

    def _drive_ready(self):
        self.arready.set(int(not self.ar_channel.pause))
        self.awready.set(int(not self.aw_channel.pause))
        self.wready.set(int(not self.w_channel.pause and len(self.write_beats) < W_QUEUE_BEATS))

    def _take(self, edge):
        traffic = self.traffic

        # R and B
        self.r_taken = self.rvalid.value and self.rready()
        if self.r_taken:
            head = self.pending[0]
            if self.read_code != RESP_OKAY:
                self.error_log.append(ErrorResponse("read", head[1], *self.read_place, self.read_code, edge))
            traffic.count_beat("read", head[1])
            head[4] += 1
            if head[4] == head[3]:
                self.pending.popleft()
        self.b_taken = self.bvalid.value and self.bready()
        if self.b_taken:
            _, ident, code, place = self.responses.popleft()
            self.monitor.response(ident, place[0])
            if code != RESP_OKAY:
                self.error_log.append(ErrorResponse("write", ident, *place, code, edge))
            self.responses_sent += 1

        # AR
        if self.arready.value and self.arvalid():
            request = self._request(self.ar_fields, "ar")
            address, beats = check_burst(traffic, "read", request, "ar")
            ident = request.arid
            traffic.add("read", ident, address, beats * BEAT_BYTES)
            self.monitor.read(ident, address, beats, edge)
            self.read_due = max(self.read_due, edge + self.read_latency())
            self.pending.append([self.read_due, ident, address, beats, 0])

        # AW and W
        if self.awready.value and self.awvalid():
            request = self._request(self.aw_fields, "aw")
            address, beats = check_burst(traffic, "write", request, "aw")
            ident = request.awid
            traffic.add("write", ident, address, beats * BEAT_BYTES)
            self.monitor.write(ident, address, beats, edge)
            self.bursts.append([ident, address, beats, 0])
        if self.wready.value and self.wvalid():
            self.write_beats.append((self.wdata(), self.wstrb(), self.wlast()))
        while self.bursts and self.write_beats:
            self._write_beat(edge)

    def _request(self, fields, prefix):
        return SimpleNamespace(**{prefix + name: port.read() for name, port in fields.items()})

    def _write_beat(self, edge):
        data, strobe, last = self.write_beats.popleft()
        burst = self.bursts[0]
        ident, address, beats, done = burst
        errors = self.traffic.errors
        if strobe != STRB_ALL:
            errors.append(f"write 0x{address:08x}: wstrb 0x{strobe:x}")
        if last != int(done == beats - 1):
            errors.append(f"write 0x{address:08x}: wlast on beat {done}")
        offset = address + done * BEAT_BYTES
        self.mem[offset:offset + BEAT_BYTES] = data
        self.traffic.count_beat("write", ident)
        burst[3] += 1
        if burst[3] == beats:
            self.bursts.popleft()
            self.write_due = max(self.write_due, edge + self.write_delay())
            region, ordinal = self._place("write", ident, address)
            code = self._code("write", ident, address, region, ordinal)
            self.responses.append((self.write_due, ident, code, (address, region, ordinal)))

    # ------------------------------------------------------------------------
    # Contents
    # ------------------------------------------------------------------------
    def fill_random(self, rng):
        self.mem[0:self.size] = rng.bytes(self.size)

    def peek_word(self, address):
        """One 8-byte cell word as (real, imaginary)."""
        raw = self.read(address, 8)
        return (int.from_bytes(raw[:4], "little", signed=True),
                int.from_bytes(raw[4:], "little", signed=True))

    def poke_word(self, address, real, imag):
        self.write(address, (real & 0xFFFFFFFF).to_bytes(4, "little") + (imag & 0xFFFFFFFF).to_bytes(4, "little"))
