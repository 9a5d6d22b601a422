# ============================================================================
# test_hx_output.py : weight storage and readout tests
# ============================================================================

import json
import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, SimTimeoutError, Timer, with_timeout
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink
from unit_ports import NamedPorts, Waiters

OUTPUT_SOURCES = [
    "rtl/hx_wgt_bank.v",
    "rtl/hx_wgt.v",
    "rtl/hx_readout.v",
    "rtl/hx_fifo.v",
    "rtl/hx_ram_sp.v",
    "rtl/hx_ram_macro.v",
    "rtl/hx_reg_slice.v",
    "dv/tests/hx_output_harness.v",
    "dv/checkers/hx_output_checker.sv",
    "dv/checkers/hx_output_binds.sv",
]

SUITES = [
    {
        "name": "hx_output_large",
        "toplevel": "hx_output_harness",
        "sources": OUTPUT_SOURCES,
        "includes": ["rtl"],
        "defines": {"HX_BUILD_LARGE": 1},
        "parameters": {},
        "checkers": ["dv/checkers/hx_output_checker.sv", "dv/checkers/hx_output_binds.sv"],
        "timeout_s": 900,
        "units": ["hx_wgt", "hx_readout"],
    },
    {
        "name": "hx_output_small",
        "toplevel": "hx_output_harness",
        "sources": OUTPUT_SOURCES,
        "includes": ["rtl"],
        "defines": {"HX_BUILD_SMALL": 1},
        "parameters": {},
        "checkers": ["dv/checkers/hx_output_checker.sv", "dv/checkers/hx_output_binds.sv"],
        "timeout_s": 600,
        "units": ["hx_wgt", "hx_readout"],
    },
]

# ----------------------------------------------------------------------------
# Figures from the interface specification (sections 1.1, 4.1, 4.2, 6.2)
# ----------------------------------------------------------------------------
LARGE = {"ants": 64, "blocks": 8}
SMALL = {"ants": 32, "blocks": 4}

OUT_MAGIC = 0x48584F55
OUT_VERSION = 3
BEATS_PER_TILE = 128
TILE_BYTES = 8192
BEAT_BYTES = 64
BURST_BEATS = 8
WEIGHT_PER_FRAME = 1024
REGION_BASES = (0x0010_0000, 0x0800_0000)
CLOCK_NS = 2
SHARE_RATE = 0.40
SHARE_LATENCY = 256


def build():
    defines = json.loads(os.environ.get("HX_DEFINES", "{}"))
    return SMALL if "HX_BUILD_SMALL" in defines else LARGE


def make_cfg(mode=0, width=0, interval=0, groups=1):
    return mode | (width << 1) | (interval << 2) | (groups << 6)


def make_walsh(enable=0, step=0, blank=0, offset=0):
    """Walsh fields as the record carries them: {offset, blank, step, enable}."""
    return enable | (step << 1) | (blank << 5) | (offset << 13)


def walsh_factor(enable, step, blank):
    """Samples of a frame left after blanking (interface 6.3): 4 channels of
    256 spectra less (256 / 2^p) * B blanked spectra each, 1,024 when off."""
    if not enable:
        return WEIGHT_PER_FRAME
    steps_per_frame = 256 // (1 << step)
    return 4 * (256 - steps_per_frame * blank)


def cfg_fields(cfg):
    return {
        "mode": cfg & 1,
        "width": (cfg >> 1) & 1,
        "interval": (cfg >> 2) & 0xF,
        "groups": (cfg >> 6) & 0x1FF,
    }


def block_mask(*blocks):
    return sum(1 << block for block in blocks)


def half_table(blocks):
    return [(row, column) for row in range(blocks) for column in range(row, blocks)]


def tile_table(blocks, mode):
    """Tiles of the mode's table as the 8-antenna blocks of their rows and columns."""
    if mode == 0:
        return [((row,), (column,)) for row, column in half_table(blocks)]
    half = [((2 * row, 2 * row + 1), (2 * column, 2 * column + 1))
            for row, column in half_table(blocks // 2)]
    return half + half


def member_tiles(blocks, mode, mask):
    return [k for k, (rows, columns) in enumerate(tile_table(blocks, mode))
            if all((mask >> block) & 1 for block in rows + columns)]


def member_pairs(blocks, mask):
    return [(row, column) for row, column in half_table(blocks)
            if (mask >> row) & 1 and (mask >> column) & 1]


class OutputSink(AxiStreamSink):
    """AxiStreamSink that samples TDATA and TKEEP once a beat.

    The stock receive loop reads both buses once per byte lane, 128 reads of
    a 512-bit bus a beat, which was most of this suite's run time. The loop
    below is the stock one with a single read of each bus per beat.
    """

    async def _run(self):
        frame = None
        self.active = False
        bus = self.bus
        data_handle = bus.tdata._handle
        keep_handle = bus.tkeep._handle
        lanes = self.byte_lanes
        clock_edge_event = RisingEdge(self.clock)
        wake_event = self.wake_event.wait()

        while True:
            pause_sample = bool(self.pause)

            await clock_edge_event

            tready_sample = bus.tready.value
            tvalid_sample = bus.tvalid.value

            if tready_sample and tvalid_sample:
                if not frame:
                    frame = AxiStreamFrame(bytearray(), [], [], [], [])
                    frame.sim_time_start = get_sim_time()
                    self.active = True

                data = int(data_handle.get_signal_val_binstr(), 2)
                keep = int(keep_handle.get_signal_val_binstr(), 2)
                frame.tdata.extend(data.to_bytes(lanes, "little"))
                frame.tkeep.extend((keep >> offset) & 1 for offset in range(lanes))

                if bus.tlast.value:
                    frame.sim_time_end = get_sim_time()
                    self.queue_occupancy_bytes += len(frame)
                    self.queue_occupancy_frames += 1
                    self.queue.put_nowait(frame)
                    self.active_event.set()
                    frame = None
            else:
                self.active = bool(frame)

            paused = self.full() or pause_sample
            bus.tready.value = not paused
            if (not tvalid_sample or paused) and (pause_sample == bool(self.pause)):
                self.wake_event.clear()
                await wake_event


def memory_words(addr, count):
    """Contents of the memory model: a fixed hash of the word address."""
    index = (np.arange(count, dtype=np.uint64) + np.uint64(addr // 8))
    value = index * np.uint64(0x9E3779B97F4A7C15)
    value ^= value >> np.uint64(29)
    value *= np.uint64(0xBF58476D1CE4E5B9)
    value ^= value >> np.uint64(32)
    return value


def memory_bytes(addr, length):
    return memory_words(addr, length // 8).astype("<u8").tobytes()


# ----------------------------------------------------------------------------
# Reference model of the weight counts and the packets
# ----------------------------------------------------------------------------
class Record:
    """A closed record as hx_dump offers it, with its per-group table."""

    count = 0

    def __init__(self, sub, region, index, cfg, blocks, frames, saturated=None, error=False,
                 walsh=(0, 0, 0, 0)):
        self.sub = sub
        self.walsh = tuple(walsh)
        self.walsh_bus = make_walsh(*self.walsh)
        self.region = region
        self.index = index
        self.cfg = cfg
        self.fields = cfg_fields(cfg)
        self.blocks = blocks
        self.frames = list(frames)
        self.saturated = list(saturated or [False] * len(self.frames))
        self.error = error
        assert len(self.frames) == self.fields["groups"]
        self.cleared = [0] * len(self.frames)
        self.expected = None
        Record.count += 1
        self.number = Record.count


class Model:
    """Weight counts by half, block pair and group (interface 4.2 and 8.7)."""

    def __init__(self, build_figures):
        self.ants = build_figures["ants"]
        self.blocks = build_figures["blocks"]
        self.pairs = half_table(self.blocks)
        self.reset()

    def reset(self):
        self.counts = np.zeros((2, len(self.pairs), 256, 8, 8), dtype=np.int64)

    def update(self, group, mask, sub_blocks, regions):
        present = np.array([(mask >> ant) & 1 for ant in range(self.ants)], dtype=np.int64)
        for pair, (row, column) in enumerate(self.pairs):
            owners = [sub for sub in range(4)
                      if (sub_blocks[sub] >> row) & 1 and (sub_blocks[sub] >> column) & 1]
            assert len(owners) <= 1, "test masks overlap"
            if owners:
                half = (regions >> owners[0]) & 1
                rows = present[8 * row:8 * row + 8]
                columns = present[8 * column:8 * column + 8]
                self.counts[half, pair, group] += np.einsum("i,j->ij", rows, columns)

    def read_clear(self, half, group, mask):
        squares = []
        for pair, (row, column) in enumerate(self.pairs):
            if (mask >> row) & 1 and (mask >> column) & 1:
                squares.append(self.counts[half, pair, group].copy())
                self.counts[half, pair, group] = 0
        return squares

    def packets(self, record, read_error=None):
        """Expected packets of a record as (header fields, payload bytes).

        ERROR is set on every packet of a record offered with its error flag,
        and from the weight packet of the first group whose data held an
        errored read beat (read_error of the beat address) on.
        """
        fields = record.fields
        mode = fields["mode"]
        table = tile_table(self.blocks, mode)
        tiles = member_tiles(self.blocks, mode, record.blocks)
        pairs = member_pairs(self.blocks, record.blocks)
        base = REGION_BASES[record.region]
        n = fields["interval"]
        enable, step, blank, _ = record.walsh
        factor = walsh_factor(enable, step, blank)
        result = []
        read_failed = False
        for group in range(fields["groups"]):
            frames = record.frames[group]
            common = {
                "magic": OUT_MAGIC, "version": OUT_VERSION, "mode": mode,
                "width": fields["width"], "saturated": int(record.saturated[group]),
                "partial": int(frames < (1 << n)), "interval": n, "group": group,
                "groups": fields["groups"], "index": record.index,
                "start_t": (record.index << n) & 0xFFFFFFFF, "frames": frames,
                "tiles": len(tiles), "antennas": self.ants, "subarray": record.sub,
                "blocks": record.blocks, "error": int(record.error or read_failed),
                "walsh": enable, "step": step, "blank": blank,
            }
            addresses = [base + (group * len(table) + k) * TILE_BYTES for k in tiles]
            if frames:
                payload = b"".join(memory_bytes(addr, TILE_BYTES) for addr in addresses)
            else:
                payload = bytes(len(tiles) * TILE_BYTES)
            result.append((dict(common, type=0, beats=len(tiles) * BEATS_PER_TILE), payload))
            if frames and read_error is not None:
                if any(read_error(addr + beat * BEAT_BYTES)
                       for addr in addresses for beat in range(BEATS_PER_TILE)):
                    read_failed = True
                    common["error"] = 1
            squares = self.read_clear(record.region, group, record.blocks)
            weights = b"".join((square * factor).astype("<u4").tobytes()
                               for square in squares)
            result.append((dict(common, type=1, beats=4 * len(pairs)), weights))
        return result


def parse_header(beat):
    value = int.from_bytes(beat, "little")

    def field(lsb, width):
        return (value >> lsb) & ((1 << width) - 1)

    fields = {
        "magic": field(0, 32), "version": field(32, 8), "type": field(40, 8),
        "mode": field(48, 1), "width": field(49, 1), "saturated": field(50, 1),
        "partial": field(51, 1), "error": field(52, 1), "interval": field(56, 4),
        "group": field(64, 16), "groups": field(80, 16), "index": field(96, 32),
        "start_t": field(128, 32), "frames": field(160, 16), "tiles": field(176, 16),
        "beats": field(192, 32), "antennas": field(224, 8), "subarray": field(232, 2),
        "blocks": field(240, 8), "walsh": field(53, 1), "step": field(256, 4),
        "blank": field(264, 8),
    }
    # Bits the specification leaves zero
    known = 0
    for lsb, width in ((0, 48), (48, 6), (56, 4), (64, 170), (240, 8), (256, 4), (264, 8)):
        known |= ((1 << width) - 1) << lsb
    fields["stray"] = value & ~known
    return fields


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, seed=0, read_latency=(20, 300), out_pause=0.0, info_pause=0.4,
                 rd_ready=0.7, share=None):
        self.dut = dut
        self.build = build()
        self.ants = self.build["ants"]
        self.blocks = self.build["blocks"]
        self.rng = random.Random(seed)
        self.model = Model(self.build)
        self.read_latency = read_latency
        self.info_pause = info_pause
        self.rd_ready = rd_ready
        # Readout share of the read data buffer in beats, with a fixed latency
        self.share = share
        self.cycle = 0
        self.errors = []
        self.ports = NamedPorts(dut)
        self.read = self.ports.read
        self.drive = self.ports.drive
        self.waiters = Waiters()
        self.sink = OutputSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk, dut.rst)
        self.sink.log.setLevel("WARNING")
        self.out_pause = out_pause
        self.read_error = None
        self.clear_state()

    def clear_state(self):
        self.updates = []
        self.current_update = None
        self.offers = []
        self.current_offer = None
        self.held = []
        self.read_beats = []
        self.outstanding = 0
        self.read_log = []
        self.rd_errors_sent = 0
        self.info_requests = []
        self.headers_sent = set()
        self.packet_beat = 0
        self.sent_subs = []
        self.done_pulses = 0
        self.overlap_busy = 0
        self.updates_taken = 0
        self.update_settle = 0

    async def wait_until(self, condition, limit=None, what="condition"):
        """Return at the first edge where condition holds, checked by the environment loop."""
        if condition():
            return
        event = self.waiters.add(condition)
        if limit is None:
            await event.wait()
            return
        try:
            await with_timeout(event.wait(), limit * CLOCK_NS, "ns")
        except SimTimeoutError as error:
            raise AssertionError(f"{what} not reached within {limit} cycles") from error

    async def start(self, watchdog_cycles):
        dut = self.dut
        dut.clk.value = 0
        dut.rst.value = 1
        dut.region0_base.value = REGION_BASES[0]
        dut.region1_base.value = REGION_BASES[1]
        for name in ("s_update_valid", "s_update_group", "s_update_mask", "s_update_blocks",
                     "s_update_regions", "s_record_valid", "s_record_sub", "s_record_region",
                     "s_record_index", "s_record_cfg", "s_record_blocks", "s_record_error",
                     "s_record_walsh", "m_info_ready", "info_frames", "info_saturated", "m_rd_ready",
                     "s_rd_valid", "s_rd_data", "s_rd_last", "s_rd_error"):
            getattr(dut, name).value = 0
        await Timer(CLOCK_NS // 2, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        cocotb.start_soon(self.watchdog(watchdog_cycles))
        cocotb.start_soon(self.environment())
        await self.reset()
        await self.wait_until(lambda: not self.read("sweep_busy"), 1000, "end of the sweep")

    async def watchdog(self, limit):
        # One timer of the whole limit, because the clock period is fixed
        await Timer(limit * CLOCK_NS, unit="ns")
        raise AssertionError(f"cycle watchdog: test ran past {limit} cycles")

    async def reset(self, cycles=4):
        """Reset the units; the weight counts start clean and every pending transfer is dropped."""
        dut = self.dut
        dut.rst.value = 1
        await ClockCycles(dut.clk, cycles)
        self.model.reset()
        self.clear_state()
        self.sink.clear()
        dut.rst.value = 0

    # Stimulus
    def update(self, group, mask, sub_blocks, regions):
        """Queue a weight update: sub_blocks holds the four masks, regions the halves."""
        self.updates.append((group, mask, list(sub_blocks), regions))

    def offer(self, record, read_error=None):
        self.offers.append((record, read_error))

    async def wait_updates(self, limit=20_000):
        await self.wait_until(lambda: not self.updates and self.current_update is None
                              and not self.update_settle, limit, "weight updates")

    # Environment: hx_dump and hx_lta stand-ins and the output monitor
    async def environment(self):
        dut = self.dut
        rng = self.rng
        read = self.read
        drive = self.drive
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.out_pause > 0:
                self.sink.pause = rng.random() < self.out_pause
            if read("rst"):
                for name in ("s_update_valid", "s_record_valid", "m_info_ready", "m_rd_ready",
                             "s_rd_valid", "s_rd_error"):
                    drive(name, 0)
                if self.waiters:
                    self.waiters.wake()
                continue
            self.monitor_step()
            self.update_step()
            self.record_step()
            self.info_step()
            self.memory_step()
            if self.waiters:
                self.waiters.wake()

    def update_step(self):
        read = self.read
        drive = self.drive
        if self.current_update is not None and read("s_update_ready"):
            group, mask, sub_blocks, regions = self.current_update
            self.model.update(group, mask, sub_blocks, regions)
            self.updates_taken += 1
            self.current_update = None
            # update_busy rises in the cycle after the transfer
            self.update_settle = 2
        if read("update_busy"):
            self.update_settle = 1
        elif self.update_settle:
            self.update_settle -= 1
        if self.current_update is None and self.updates and self.rng.random() < 0.5:
            self.current_update = self.updates.pop(0)
            group, mask, sub_blocks, regions = self.current_update
            drive("s_update_group", group)
            drive("s_update_mask", mask)
            drive("s_update_blocks", sum(blocks << (8 * sub) for sub, blocks in enumerate(sub_blocks)))
            drive("s_update_regions", regions)
        drive("s_update_valid", int(self.current_update is not None))

    def record_step(self):
        read = self.read
        drive = self.drive
        if self.current_offer is not None and read("s_record_ready"):
            record, read_error = self.current_offer
            record.expected = self.model.packets(record, read_error)
            self.held.append(record)
            self.current_offer = None
        if len(self.held) > 2:
            self.errors.append(f"{len(self.held)} records held")
        if self.current_offer is None and self.offers and self.rng.random() < 0.5:
            self.current_offer = self.offers.pop(0)
            record = self.current_offer[0]
            self.read_error = self.current_offer[1] or self.read_error
            drive("s_record_sub", record.sub)
            drive("s_record_region", record.region)
            drive("s_record_index", record.index)
            drive("s_record_cfg", record.cfg)
            drive("s_record_blocks", record.blocks)
            drive("s_record_error", int(record.error))
            drive("s_record_walsh", record.walsh_bus)
        drive("s_record_valid", int(self.current_offer is not None))

    def find_record(self, sub, region):
        for record in self.held:
            if record.sub == sub and record.region == region:
                return record
        return None

    def info_step(self):
        read = self.read
        drive = self.drive
        # The answer must be on the port in the cycle of the transfer, so ready
        # is raised only for a request seen pending in the cycle before.
        valid = read("m_info_valid")
        transfer = valid and self.ports.driven.get("m_info_ready")
        if transfer:
            sub, region = read("m_info_sub"), read("m_info_region")
            group, clear = read("m_info_group"), read("m_info_clear")
            record = self.find_record(sub, region)
            self.info_requests.append((self.cycle, sub, region, group, clear))
            if record is None or group >= len(record.frames):
                self.errors.append(f"information request for a record not held: "
                                   f"sub {sub} half {region} group {group}")
            elif clear:
                if (record.number, group) not in self.headers_sent:
                    self.errors.append(f"group {group} of sub {sub} cleared before its data header")
                record.cleared[group] += 1
        pending = valid and not transfer
        if pending:
            record = self.find_record(read("m_info_sub"), read("m_info_region"))
            group = read("m_info_group")
            if record is not None and group < len(record.frames):
                drive("info_frames", record.frames[group])
                drive("info_saturated", int(record.saturated[group]))
        drive("m_info_ready", int(pending and self.rng.random() >= self.info_pause))

    def allowed_read(self, addr):
        for record in self.held:
            table = tile_table(self.blocks, record.fields["mode"])
            tiles = member_tiles(self.blocks, record.fields["mode"], record.blocks)
            base = REGION_BASES[record.region]
            for group, frames in enumerate(record.frames):
                if not frames:
                    continue
                for k in tiles:
                    start = base + (group * len(table) + k) * TILE_BYTES
                    if start <= addr < start + TILE_BYTES:
                        return True
        return False

    def memory_step(self):
        read = self.read
        drive = self.drive
        if read("m_rd_valid") and self.ports.driven.get("m_rd_ready"):
            addr = read("m_rd_addr")
            length = read("m_rd_len") + 1
            if length != BURST_BEATS or addr % (BURST_BEATS * BEAT_BYTES):
                self.errors.append(f"read {addr:#x} of {length} beats is not an aligned burst")
            if not self.allowed_read(addr):
                self.errors.append(f"read {addr:#x} outside the member tiles of the held records")
            self.read_log.append((self.cycle, addr))
            if self.share is not None:
                start = self.cycle + SHARE_LATENCY
                self.outstanding += length
            else:
                start = self.cycle + self.rng.randint(*self.read_latency)
            if self.read_beats:
                start = max(start, self.read_beats[-1][0] + 1)
            for beat in range(length):
                self.read_beats.append((start + beat, addr + beat * BEAT_BYTES, beat == length - 1))
        if self.share is not None:
            ready = self.outstanding + BURST_BEATS <= self.share
        else:
            ready = self.rng.random() < self.rd_ready
        drive("m_rd_ready", int(ready))
        if self.read_beats and self.read_beats[0][0] <= self.cycle:
            _, addr, last = self.read_beats.pop(0)
            if self.share is not None:
                self.outstanding -= 1
            data = int.from_bytes(memory_bytes(addr, BEAT_BYTES), "little")
            errored = int(self.read_error is not None and self.read_error(addr))
            self.rd_errors_sent += errored
            drive("s_rd_valid", 1)
            drive("s_rd_data", data)
            drive("s_rd_last", int(last))
            drive("s_rd_error", errored)
        else:
            drive("s_rd_valid", 0)
            drive("s_rd_last", 0)
            drive("s_rd_error", 0)

    def monitor_step(self):
        read = self.read
        dut = self.dut
        if read("m_axis_tvalid") and read("m_axis_tready"):
            if self.packet_beat == 0 and self.held:
                beat = int(dut.m_axis_tdata.value)
                if (beat >> 40) & 0xFF == 0:
                    self.headers_sent.add((self.held[0].number, (beat >> 64) & 0xFFFF))
            self.packet_beat = 0 if read("m_axis_tlast") else self.packet_beat + 1
        if read("integration_sent"):
            self.sent_subs.append(read("integration_sent_sub"))
        if read("record_done"):
            self.done_pulses += 1
            if not self.held:
                self.errors.append("record_done with no record held")
            else:
                record = self.held.pop(0)
                if record.cleared != [1] * len(record.frames):
                    self.errors.append(f"record {record.number} clears per group {record.cleared}")
        if read("update_busy") and read("weight_read_busy"):
            self.overlap_busy += 1

    # Output checks
    async def expect(self, records, timeout_cycles=200_000):
        for record in records:
            await self.wait_until(lambda: record.expected is not None, timeout_cycles,
                                  f"record {record.number} taken")
            for packet, (fields, payload) in enumerate(record.expected):
                frame = await self.receive(timeout_cycles)
                data = bytes(frame.tdata)
                where = f"record {record.number} (sub {record.sub}) packet {packet}"
                assert len(data) == BEAT_BYTES * (1 + fields["beats"]), (
                    f"{where}: {len(data) // BEAT_BYTES} beats, want {1 + fields['beats']}")
                assert frame.tkeep is None or all(keep == 1 for keep in frame.tkeep), (
                    f"{where}: tkeep not all ones")
                header = parse_header(data[:BEAT_BYTES])
                stray = header.pop("stray")
                assert stray == 0, f"{where}: nonzero reserved header bits {stray:#x}"
                assert header == fields, f"{where}: header {header}, want {fields}"
                if data[BEAT_BYTES:] != payload:
                    got = np.frombuffer(data[BEAT_BYTES:], dtype="<u4")
                    want = np.frombuffer(payload, dtype="<u4")
                    first = int(np.nonzero(got != want)[0][0])
                    raise AssertionError(
                        f"{where}: payload differs at 32-bit word {first}: "
                        f"{got[first]:#x}, want {want[first]:#x}")
        await self.wait_until(lambda: not self.held, timeout_cycles, "records done")
        assert not self.errors, "; ".join(self.errors[:5])

    async def receive(self, timeout_cycles):
        await self.wait_until(lambda: not self.sink.empty(), timeout_cycles, "an output packet")
        return self.sink.recv_nowait()


def random_mask(rng, ants):
    """A mask of random density, from nearly empty to nearly full."""
    density = rng.random()
    return sum(1 << ant for ant in range(ants) if rng.random() < density)


def all_blocks():
    return (1 << build()["blocks"]) - 1


def split_masks():
    """Four subarrays: block 0 alone, two middle sets and the last block alone."""
    if build()["blocks"] == 8:
        return [block_mask(0), block_mask(1, 2, 3), block_mask(4, 5, 6), block_mask(7)]
    return [block_mask(0), block_mask(1), block_mask(2), block_mask(3)]


# ----------------------------------------------------------------------------
# Weights
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_weights_one_subarray(dut):
    """One subarray of every block: squares by block pair, diagonals symmetric."""
    bench = Bench(dut, seed=1)
    # About five times the 10,940 cycles of the large build, so that a readout
    # that stops fails here in a quarter of the usual limit
    await bench.start(watchdog_cycles=50_000)
    rng = bench.rng
    blocks = all_blocks()
    subs = [blocks, 0, 0, 0]
    for frame in range(3):
        for group in range(2):
            bench.update(group, random_mask(rng, bench.ants), subs, 0b0000)
    await bench.wait_updates()
    record = Record(0, 0, 7, make_cfg(mode=0, interval=2, groups=2), blocks, [3, 3])
    bench.offer(record)
    await bench.expect([record])
    for fields, payload in record.expected[1::2]:
        squares = np.frombuffer(payload, dtype="<u4").reshape(-1, 8, 8)
        assert len(squares) == len(half_table(bench.blocks))
        for (row, column), square in zip(half_table(bench.blocks), squares):
            if row == column:
                assert (square == square.T).all(), f"diagonal square {row} not symmetric"
    assert bench.sent_subs == [0]


@cocotb.test()
async def test_weights_per_group(dut):
    """One antenna missing in one group changes only that group's weights."""
    bench = Bench(dut, seed=2, out_pause=0.2)
    await bench.start(watchdog_cycles=200_000)
    full = (1 << bench.ants) - 1
    missing = full & ~(1 << 5)
    subs = [all_blocks(), 0, 0, 0]
    for step in range(4):
        bench.update(0, full, subs, 0b0001)
        bench.update(1, missing if step in (1, 2) else full, subs, 0b0001)
        bench.update(2, full, subs, 0b0001)
    await bench.wait_updates()
    record = Record(0, 1, 2, make_cfg(mode=1, interval=2, groups=3), all_blocks(), [4, 4, 4],
                    saturated=[False, False, True])
    bench.offer(record)
    await bench.expect([record])
    square = np.frombuffer(record.expected[3][1], dtype="<u4").reshape(-1, 8, 8)[0]
    assert square[5, 5] == 2 * WEIGHT_PER_FRAME and square[0, 0] == 4 * WEIGHT_PER_FRAME
    assert square[5, 0] == 2 * WEIGHT_PER_FRAME and square[0, 5] == 2 * WEIGHT_PER_FRAME


@cocotb.test()
async def test_weights_subarrays(dut):
    """Four subarrays, block 0 alone and the last block alone, each in its own half."""
    bench = Bench(dut, seed=3, out_pause=0.1)
    await bench.start(watchdog_cycles=300_000)
    rng = bench.rng
    masks = split_masks()
    regions = 0b0110
    for frame in range(2):
        for group in range(2):
            bench.update(group, random_mask(rng, bench.ants), masks, regions)
    await bench.wait_updates()
    records = []
    for sub in (0, 1, 2, 3):
        records.append(Record(sub, (regions >> sub) & 1, 100 + sub,
                              make_cfg(mode=0, interval=1, groups=2), masks[sub], [2, 2]))
    for record in records:
        bench.offer(record)
    await bench.expect(records)
    assert bench.sent_subs == [0, 1, 2, 3], f"INTEGRATION_SENT subarrays {bench.sent_subs}"
    for record in records:
        assert record.expected[0][0]["tiles"] == len(member_tiles(bench.blocks, 0, record.blocks))


@cocotb.test()
async def test_read_and_clear(dut):
    """A record read twice gives its counts once, then zeros."""
    bench = Bench(dut, seed=4)
    await bench.start(watchdog_cycles=200_000)
    masks = split_masks()
    subs = [masks[0] | masks[1], 0, 0, masks[3]]
    for group in range(2):
        bench.update(group, random_mask(bench.rng, bench.ants), subs, 0b1000)
    await bench.wait_updates()
    first = Record(0, 0, 1, make_cfg(mode=0, interval=0, groups=2), subs[0], [1, 1])
    again = Record(0, 0, 1, make_cfg(mode=0, interval=0, groups=2), subs[0], [1, 0])
    # The same record reopens only after it is done
    bench.offer(first)
    await bench.expect([first])
    bench.offer(again)
    await bench.expect([again])
    assert any(np.frombuffer(payload, dtype="<u4").any() for _, payload in first.expected[1::2])
    for _, payload in again.expected[1::2]:
        assert not np.frombuffer(payload, dtype="<u4").any()
    # Subarray 3 kept its counts in half 1
    last = Record(3, 1, 1, make_cfg(mode=0, interval=0, groups=2), subs[3], [1, 1])
    bench.offer(last)
    await bench.expect([last])
    assert any(np.frombuffer(payload, dtype="<u4").any() for _, payload in last.expected[1::2])


@cocotb.test()
async def test_update_during_readout(dut):
    """Updates of one subarray while another subarray's record of the same half is read."""
    bench = Bench(dut, seed=5, out_pause=0.5)
    await bench.start(watchdog_cycles=400_000)
    rng = bench.rng
    masks = split_masks()
    subs = [masks[0] | masks[1], masks[2] | masks[3], 0, 0]
    for group in range(3):
        bench.update(group, random_mask(rng, bench.ants), subs, 0b00)
    await bench.wait_updates()
    record = Record(0, 0, 4, make_cfg(mode=0, interval=0, groups=3), subs[0], [1, 1, 1])
    bench.offer(record)
    await bench.wait_until(lambda: record.expected is not None, 10_000, "record taken")
    # Subarray 1 keeps accumulating in half 0, and subarray 0 in half 1
    for frame in range(12):
        for group in range(3):
            bench.update(group, random_mask(rng, bench.ants), subs, 0b01)
    await bench.expect([record])
    await bench.wait_updates(100_000)
    assert bench.overlap_busy > 0, "no update ran during a weight read"
    later = [Record(1, 0, 4, make_cfg(mode=0, interval=0, groups=3), subs[1], [13, 13, 13]),
             Record(0, 1, 5, make_cfg(mode=0, interval=0, groups=3), subs[0], [12, 12, 12])]
    for item in later:
        bench.offer(item)
    await bench.expect(later)


# ----------------------------------------------------------------------------
# Packets
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_headers(dut):
    """Version 3 headers: every field, parallel hand, 8-bit, wrap of START_T."""
    bench = Bench(dut, seed=6)
    await bench.start(watchdog_cycles=300_000)
    blocks = block_mask(2, 3) if bench.blocks == 4 else block_mask(4, 5, 6, 7)
    subs = [0, 0, blocks, 0]
    for frame in range(5):
        bench.update(1, random_mask(bench.rng, bench.ants), subs, 0b0100)
    await bench.wait_updates()
    records = [
        Record(2, 1, 0x1FFF_FFFF, make_cfg(mode=1, width=1, interval=3, groups=2), blocks, [0, 5],
               saturated=[False, True]),
        Record(2, 0, 0xFFFF_FFFF, make_cfg(mode=0, width=0, interval=10, groups=1), blocks,
               [1024]),
    ]
    for record in records:
        bench.offer(record)
    await bench.expect(records)
    header = records[0].expected[2][0]
    assert header["start_t"] == 0xFFFF_FFF8 and header["partial"] == 1
    assert header["saturated"] == 1 and header["tiles"] == (2 if bench.blocks == 4 else 6)
    assert records[1].expected[0][0]["partial"] == 0
    assert bench.sent_subs == [2, 2]


@cocotb.test()
async def test_zero_group(dut):
    """A group without frames is sent as zeros without reading memory."""
    bench = Bench(dut, seed=7)
    # About seven times the 2,939 cycles of the large build, so that a readout
    # that stops fails here in a tenth of the usual limit
    await bench.start(watchdog_cycles=20_000)
    masks = split_masks()
    record = Record(1, 1, 50, make_cfg(mode=0, interval=1, groups=3), masks[1], [2, 0, 1])
    bench.offer(record)
    await bench.expect([record])
    table = len(tile_table(bench.blocks, 0))
    group_bytes = table * TILE_BYTES
    groups_read = sorted({(addr - REGION_BASES[1]) // group_bytes for _, addr in bench.read_log})
    assert groups_read == [0, 2], f"groups read {groups_read}"
    tiles = len(member_tiles(bench.blocks, 0, masks[1]))
    assert len(bench.read_log) == 2 * tiles * BEATS_PER_TILE // BURST_BEATS


async def expect_full_rate(dut, bench, record):
    """Offers the record and checks that no idle cycle falls inside it after
    its first two beats while tready is high."""
    bench.offer(record)
    await bench.wait_until(lambda: record.expected is not None, 1000, "record taken")
    total = sum(1 + fields["beats"] for fields, _ in record.expected)
    gaps = 0
    beats = 0
    while beats < total:
        await RisingEdge(dut.clk)
        if int(dut.m_axis_tvalid.value):
            beats += 1
        elif beats >= 2:
            gaps += 1
    await bench.expect([record])
    assert gaps == 0, f"{gaps} idle cycles inside the record"


@cocotb.test()
async def test_full_rate(dut):
    """No gap on the output stream inside a record while tready is high."""
    bench = Bench(dut, seed=8, read_latency=(300, 340), rd_ready=1.0)
    await bench.start(watchdog_cycles=200_000)
    blocks = all_blocks()
    record = Record(0, 0, 9, make_cfg(mode=1, interval=0, groups=2), blocks, [1, 1])
    await expect_full_rate(dut, bench, record)


@cocotb.test()
async def test_read_ahead_rate(dut):
    """Readout reads across headers, weights, groups and records with a 0.40-beat share."""
    share = -(-int(SHARE_RATE * (SHARE_LATENCY + 24)) // BURST_BEATS) * BURST_BEATS
    bench = Bench(dut, seed=9, share=share, info_pause=0.0)
    await bench.start(watchdog_cycles=200_000)
    masks = split_masks()
    sets = [masks[0] | masks[1], masks[2] | masks[3], masks[0] | masks[1]]
    records = [Record(sub, sub & 1, 20 + sub, make_cfg(mode=0, interval=0, groups=2), mask,
                      [1, 1]) for sub, mask in enumerate(sets)]
    for record in records:
        bench.offer(record)
    await bench.expect(records)
    first = bench.read_log[0][0]
    last = bench.read_log[-1][0]
    beats = len(bench.read_log) * BURST_BEATS
    # Every read after the first that fills the share waits only on the share
    rate = (beats - share) / (last - first)
    bound = share / (SHARE_LATENCY + BURST_BEATS)
    dut._log.info("readout read rate %.4f beats per cycle over %d beats (share %d beats, "
                  "port bound %.4f)", rate, beats, share, bound)
    assert rate >= SHARE_RATE, f"read rate {rate:.4f} below {SHARE_RATE}"


@cocotb.test()
async def test_read_ahead_records(dut):
    """Reads of the next group and record are issued before any read data returns."""
    bench = Bench(dut, seed=15, read_latency=(SHARE_LATENCY, SHARE_LATENCY), info_pause=0.0, rd_ready=1.0)
    await bench.start(watchdog_cycles=100_000)
    masks = split_masks()

    # Two one-tile records of two groups fill the 512-beat data queue exactly
    records = [Record(0, 0, 30, make_cfg(mode=0, interval=0, groups=2), masks[0], [1, 1]),
               Record(3, 1, 31, make_cfg(mode=0, interval=0, groups=2), masks[-1], [1, 1])]
    for record in records:
        bench.offer(record)
    await bench.expect(records)

    bursts = 2 * len(records) * BEATS_PER_TILE // BURST_BEATS
    assert len(bench.read_log) == bursts, f"{len(bench.read_log)} reads, {bursts} planned"
    cycles = [cycle for cycle, _ in bench.read_log]
    gap, after = max((cycles[i + 1] - cycles[i], i) for i in range(len(cycles) - 1))
    dut._log.info("longest gap between readout reads %d cycles, after read %d of %d", gap, after, bursts)
    assert cycles[-1] - cycles[0] < SHARE_LATENCY, \
        f"last read {cycles[-1] - cycles[0]} cycles after the first, read latency {SHARE_LATENCY}"


# ----------------------------------------------------------------------------
# Walsh weight factor
# ----------------------------------------------------------------------------
# K of the settings in the table of interface section 6.3, typed from there
FACTOR_TABLE = {(0, 0): 1024, (1, 1): 512, (3, 0): 1024, (3, 1): 896, (3, 7): 128,
                (8, 0): 1024, (8, 1): 1020, (8, 255): 4}


def check_factor_table():
    """The bench's K against the table of section 6.3, before any simulation."""
    for (step, blank), factor in FACTOR_TABLE.items():
        assert walsh_factor(1, step, blank) == factor, (step, blank)
        assert walsh_factor(0, step, blank) == WEIGHT_PER_FRAME


@cocotb.test()
async def test_weight_factors(dut):
    """Weights times K at every (p, B) of the table and with the enable clear, under backpressure."""
    check_factor_table()
    bench = Bench(dut, seed=16, out_pause=0.5, info_pause=0.3, rd_ready=0.6)
    await bench.start(watchdog_cycles=600_000)
    rng = bench.rng
    masks = split_masks()
    settings = [(1, step, blank) for step, blank in FACTOR_TABLE]
    # Enable clear with fields that would blank: K stays 1,024, the header shows them
    settings += [(0, 3, 7), (0, 8, 255), (0, 0, 0)]
    offsets = [0xFFFF, 0x0000, 0xFF00, 0x00FF, 0x8000, 0x7FFF]
    records = []
    factors = set()
    for number, (enable, step, blank) in enumerate(settings):
        sub = number % 4
        region = (number // 4) % 2
        subs = [0, 0, 0, 0]
        subs[sub] = masks[sub]
        await bench.wait_until(lambda: bench.find_record(sub, region) is None, 200_000,
                               "the earlier record of that subarray and half")
        frames = [rng.randint(1, 4), rng.randint(0, 4)]
        for group in range(2):
            for _ in range(frames[group]):
                bench.update(group, random_mask(rng, bench.ants), subs, region << sub)
        await bench.wait_updates()
        walsh = (enable, step, blank, offsets[number % len(offsets)])
        record = Record(sub, region, 40 + number, make_cfg(mode=0, interval=2, groups=2),
                        masks[sub], frames, walsh=walsh)
        bench.offer(record)
        records.append(record)
        factors.add(walsh_factor(enable, step, blank))
        await bench.wait_until(lambda: record.expected is not None, 200_000, "record taken")
    await bench.expect(records)
    assert factors == {1024, 512, 896, 128, 1020, 4}, sorted(factors)
    for record in records:
        enable, step, blank, _ = record.walsh
        for fields, _ in record.expected:
            assert (fields["walsh"], fields["step"], fields["blank"]) == (enable, step, blank)
        weights = np.concatenate([np.frombuffer(payload, dtype="<u4")
                                  for _, payload in record.expected[1::2]])
        assert weights.any(), f"record {record.number}: every weight is zero"


@cocotb.test()
async def test_weight_factor_counts(dut):
    """Counts up to 1,024 frames times K = 1020 and K = 4: the full range of both operands."""
    bench = Bench(dut, seed=17, out_pause=0.3)
    await bench.start(watchdog_cycles=400_000)
    rng = bench.rng
    masks = split_masks()
    subs = [masks[0], 0, 0, masks[3]]
    last = bench.blocks - 1
    # Antenna 8b + i of each block present with probability (i + 1) / 8, so the
    # counts spread from a few to 1,024
    def mask():
        value = 0
        for block in (0, last):
            for ant in range(8):
                if ant == 7 or rng.random() < (ant + 1) / 8:
                    value |= 1 << (8 * block + ant)
        return value

    for _ in range(1024):
        bench.update(0, mask(), subs, 0b1000)
    await bench.wait_updates(limit=200_000)
    records = [Record(0, 0, 3, make_cfg(mode=0, interval=10, groups=1), masks[0], [1024],
                      walsh=(1, 8, 1, 0x1234)),
               Record(3, 1, 3, make_cfg(mode=0, interval=10, groups=1), masks[3], [1024],
                      walsh=(1, 8, 255, 0xFFFF))]
    for record in records:
        bench.offer(record)
    await bench.expect(records)
    top = np.frombuffer(records[0].expected[1][1], dtype="<u4").max()
    assert top == 1024 * 1020, f"largest weight {top}, want 1,024 frames times 1,020"


@cocotb.test()
async def test_full_rate_scaled(dut):
    """No gap on the output stream inside a record with K = 4 while tready is high."""
    bench = Bench(dut, seed=18, read_latency=(300, 340), rd_ready=1.0)
    await bench.start(watchdog_cycles=200_000)
    blocks = all_blocks()
    subs = [blocks, 0, 0, 0]
    for group in range(2):
        bench.update(group, random_mask(bench.rng, bench.ants), subs, 0)
    await bench.wait_updates()
    record = Record(0, 0, 9, make_cfg(mode=1, interval=0, groups=2), blocks, [1, 1],
                    walsh=(1, 8, 255, 0))
    await expect_full_rate(dut, bench, record)


# ----------------------------------------------------------------------------
# Errors, events, reset and backpressure
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_errors(dut):
    """ERROR per record: the record flag, and read errors from the next weight packet on."""
    bench = Bench(dut, seed=10, read_latency=(20, 60), out_pause=0.3)
    await bench.start(watchdog_cycles=300_000)
    masks = split_masks()
    table = len(tile_table(bench.blocks, 0))
    first_tile = member_tiles(bench.blocks, 0, masks[1])[0]
    errored = {REGION_BASES[0] + (1 * table + first_tile) * TILE_BYTES + 5 * BEAT_BYTES}

    def read_error(addr):
        return addr in errored

    records = [
        Record(0, 1, 1, make_cfg(mode=0, interval=0, groups=2), masks[0], [1, 1], error=True),
        Record(1, 0, 1, make_cfg(mode=0, interval=0, groups=3), masks[1], [1, 1, 1]),
        Record(2, 0, 1, make_cfg(mode=0, interval=0, groups=2), masks[2], [1, 1]),
    ]
    bench.offer(records[0])
    bench.offer(records[1], read_error)
    bench.offer(records[2])
    await bench.expect(records)
    flags = [[fields["error"] for fields, _ in record.expected] for record in records]
    assert flags[0] == [1] * 4 and flags[1] == [0, 0, 0, 1, 1, 1] and flags[2] == [0] * 4, flags
    assert bench.rd_errors_sent == 1


@cocotb.test()
async def test_integration_sent(dut):
    """One INTEGRATION_SENT per record with its subarray, in the order offered."""
    bench = Bench(dut, seed=11)
    await bench.start(watchdog_cycles=200_000)
    masks = split_masks()
    order = [3, 1, 2, 0, 3]
    records = [Record(sub, number & 1, number, make_cfg(mode=0, interval=0, groups=1),
                      masks[sub], [1]) for number, sub in enumerate(order)]
    for record in records:
        bench.offer(record)
    await bench.expect(records)
    await ClockCycles(dut.clk, 5)
    assert bench.sent_subs == order, f"subarrays {bench.sent_subs}"
    assert bench.done_pulses == len(order)


async def wait_beat_type(dut, packet_type, skip=0):
    """Wait for an output header of the given type, after skip of them."""
    seen = 0
    while True:
        await RisingEdge(dut.clk)
        if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value):
            beat = int(dut.m_axis_tdata.value)
            if (beat & 0xFFFFFFFF) == OUT_MAGIC and (beat >> 40) & 0xFF == packet_type:
                if seen == skip:
                    return
                seen += 1


@cocotb.test()
async def test_reset_in_readout(dut):
    """Reset during a data packet, then a record and an update in the first cycle after it."""
    bench = Bench(dut, seed=12, out_pause=0.5)
    await bench.start(watchdog_cycles=300_000)
    masks = split_masks()
    subs = [masks[0] | masks[1], 0, 0, 0]
    for group in range(2):
        bench.update(group, 0x5A5A5A5A, subs, 0)
    await bench.wait_updates()
    bench.offer(Record(0, 0, 3, make_cfg(mode=0, interval=1, groups=2), subs[0], [2, 2]))
    await wait_beat_type(dut, 0, skip=1)
    await ClockCycles(dut.clk, 20)
    await bench.reset()
    # The record and update are offered from the first cycle after the reset
    record = Record(0, 0, 4, make_cfg(mode=0, interval=1, groups=2), subs[0], [1, 2])
    bench.current_offer = (record, None)
    bench.drive("s_record_sub", 0)
    bench.drive("s_record_region", 0)
    bench.drive("s_record_index", 4)
    bench.drive("s_record_cfg", record.cfg)
    bench.drive("s_record_blocks", record.blocks)
    bench.drive("s_record_error", 0)
    bench.drive("s_record_walsh", record.walsh_bus)
    bench.drive("s_record_valid", 1)
    bench.update(1, 0x3, [0, masks[2], 0, 0], 0)
    taken = bench.cycle
    await bench.wait_until(lambda: record.expected is not None, 100, "record taken")
    assert bench.cycle - taken <= 2, f"record taken {bench.cycle - taken} cycles after reset"
    # The update waits for the sweep, and the readout's weight read behind it
    await bench.expect([record])


@cocotb.test()
async def test_reset_in_update(dut):
    """Reset during a weight update pass, then weights from clean counts."""
    bench = Bench(dut, seed=13)
    await bench.start(watchdog_cycles=200_000)
    subs = [all_blocks(), 0, 0, 0]
    bench.update(0, (1 << bench.ants) - 1, subs, 0)
    await bench.wait_until(lambda: bench.read("update_busy"), 1000, "update busy")
    await ClockCycles(dut.clk, 10)
    assert bench.read("update_busy"), "update pass ended before the reset"
    await bench.reset()
    await bench.wait_until(lambda: not bench.read("sweep_busy"), 1000, "end of the sweep")
    for frame in range(2):
        bench.update(0, random_mask(bench.rng, bench.ants), subs, 0)
    await bench.wait_updates()
    record = Record(0, 0, 8, make_cfg(mode=1, interval=1, groups=1), subs[0], [2])
    bench.offer(record)
    await bench.expect([record])


@cocotb.test()
async def test_backpressure(dut):
    """Random output, information and read backpressure over records of every subarray."""
    bench = Bench(dut, seed=14, out_pause=0.7, info_pause=0.7, rd_ready=0.4)
    await bench.start(watchdog_cycles=400_000)
    rng = bench.rng
    masks = split_masks()
    records = []
    for number in range(6):
        sub = rng.randrange(4)
        region = rng.randrange(2)
        frames = [rng.randrange(3) for _ in range(2)]
        subs = [0, 0, 0, 0]
        subs[sub] = masks[sub]
        # A record's rows change only after its readout
        await bench.wait_until(lambda: bench.find_record(sub, region) is None, 200_000,
                               "the earlier record of that subarray and half")
        for group in range(2):
            for _ in range(frames[group]):
                bench.update(group, random_mask(rng, bench.ants), subs, region << sub)
        await bench.wait_updates()
        record = Record(sub, region, number, make_cfg(mode=0, interval=1, groups=2), masks[sub],
                        frames)
        bench.offer(record)
        records.append(record)
        await bench.wait_until(lambda: record.expected is not None, 200_000, "record taken")
    await bench.expect(records)
