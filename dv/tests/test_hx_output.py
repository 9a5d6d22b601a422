# ============================================================================
# test_hx_output.py : integration control, weights and readout tests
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
    "rtl/hx_dump.v",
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
        "timeout_s": 4200,
        "units": ["hx_dump", "hx_wgt", "hx_readout"],
    },
    {
        "name": "hx_output_small",
        "toplevel": "hx_output_harness",
        "sources": OUTPUT_SOURCES,
        "includes": ["rtl"],
        "defines": {"HX_BUILD_SMALL": 1},
        "parameters": {},
        "checkers": ["dv/checkers/hx_output_checker.sv", "dv/checkers/hx_output_binds.sv"],
        "timeout_s": 2400,
        "units": ["hx_dump", "hx_wgt", "hx_readout"],
    },
]

# ----------------------------------------------------------------------------
# Figures from the interface specification (sections 1.1, 4.1, 4.2)
# ----------------------------------------------------------------------------
LARGE = {"ants": 64, "tiles": {0: 36, 1: 20}}
SMALL = {"ants": 32, "tiles": {0: 10, 1: 6}}

OUT_MAGIC = 0x48584F55
OUT_VERSION = 1
BEATS_PER_TILE = 128
BEAT_BYTES = 64
WEIGHT_PER_FRAME = 1024
REGION_BASES = (0x0010_0000, 0x0800_0000)
CLOCK_NS = 2


def build():
    defines = json.loads(os.environ.get("HX_DEFINES", "{}"))
    return SMALL if "HX_BUILD_SMALL" in defines else LARGE


def pair_list(ants):
    return [(i, j) for i in range(ants) for j in range(i, ants)]


def make_cfg(mode=0, width=0, interval=0, groups=1):
    return mode | (width << 1) | (interval << 2) | (groups << 6)


def cfg_fields(cfg):
    return {
        "mode": cfg & 1,
        "width": (cfg >> 1) & 1,
        "interval": (cfg >> 2) & 0xF,
        "groups": (cfg >> 6) & 0x1FF,
    }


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
# Reference model of hx_dump, hx_wgt and hx_readout
# ----------------------------------------------------------------------------
class Integration:
    def __init__(self, region, index, cfg, epoch, first_t):
        self.region = region
        self.index = index
        self.cfg = cfg
        self.epoch = epoch
        self.fields = cfg_fields(cfg)
        groups = self.fields["groups"]
        self.frames = [0] * groups
        self.saturated = [False] * groups
        self.weights = {}
        self.first_t = first_t
        self.mem_error = False


class Model:
    """Transaction model written from the interface specification, 5.3, 6.1 and 4.2."""

    def __init__(self, ants):
        self.ants = ants
        self.pairs = pair_list(ants)
        self.reset()

    def reset(self):
        self.open = None
        self.next_region = 0
        self.integrations = []
        self.commands = []
        self.command_sat = []
        self.command_error = []

    def token(self, tok):
        if tok.get("stop"):
            self.open = None
            return
        fields = cfg_fields(tok["cfg"])
        index = tok["t"] >> fields["interval"]
        epoch = tok.get("epoch", 0)
        if (self.open is None or self.open.index != index or self.open.cfg != tok["cfg"]
                or self.open.epoch != epoch):
            self.open = Integration(self.next_region, index, tok["cfg"], epoch, tok["t"])
            self.next_region ^= 1
            self.integrations.append(self.open)
        integ = self.open
        group = tok["group"]
        first = integ.frames[group] == 0
        integ.frames[group] += 1
        if tok.get("sat"):
            integ.saturated[group] = True
        if tok.get("mem_error"):
            integ.mem_error = True
        counts = integ.weights.setdefault(group, np.zeros(len(self.pairs), dtype=np.int64))
        mask = tok["mask"]
        present = np.array([(mask >> i) & 1 for i in range(self.ants)], dtype=np.int64)
        counts += np.array([present[i] & present[j] for i, j in self.pairs], dtype=np.int64)
        self.commands.append({
            "slot": tok["slot"], "slot2": tok["slot2"], "group": group, "mask": mask,
            "cfg": tok["cfg"],
            "region": integ.region, "first": int(first),
        })
        self.command_sat.append(bool(tok.get("sat")))
        self.command_error.append(bool(tok.get("mem_error")))

    def packets(self, integ, tiles_of_mode, read_error=None):
        """Expected packets of one integration as (header fields, payload bytes).

        ERROR is set on every packet of an integration with a memory error of
        its region, and from the weight packet of the first group whose data
        had a read beat in error (read_error of its beat address) on.
        """
        fields = integ.fields
        tiles = tiles_of_mode[fields["mode"]]
        base = REGION_BASES[integ.region]
        n = fields["interval"]
        group_bytes = tiles * BEATS_PER_TILE * BEAT_BYTES
        result = []
        read_failed = False
        for group in range(fields["groups"]):
            frames = integ.frames[group]
            common = {
                "magic": OUT_MAGIC, "version": OUT_VERSION, "mode": fields["mode"],
                "width": fields["width"], "saturated": int(integ.saturated[group]),
                "partial": int(frames < (1 << n)), "interval": n, "group": group,
                "groups": fields["groups"], "index": integ.index,
                "start_t": (integ.index << n) & 0xFFFFFFFF, "frames": frames,
                "tiles": tiles, "antennas": self.ants,
                "error": int(integ.mem_error or read_failed),
            }
            group_addr = base + group * group_bytes
            if frames:
                payload = memory_bytes(group_addr, group_bytes)
            else:
                payload = bytes(group_bytes)
            result.append((dict(common, type=0, beats=tiles * BEATS_PER_TILE), payload))
            if frames and read_error is not None:
                if any(read_error(group_addr + beat * BEAT_BYTES) for beat in range(tiles * BEATS_PER_TILE)):
                    read_failed = True
                    common["error"] = 1
            counts = integ.weights.get(group, np.zeros(len(self.pairs), dtype=np.int64))
            weights = (counts * WEIGHT_PER_FRAME).astype("<u4").tobytes()
            result.append((dict(common, type=1, beats=len(self.pairs) // 16), weights))
        return result


def parse_header(beat):
    value = int.from_bytes(beat, "little")

    def field(lsb, width):
        return (value >> lsb) & ((1 << width) - 1)

    fields = {
        "magic": field(0, 32), "version": field(32, 8), "type": field(40, 8),
        "mode": field(48, 1), "width": field(49, 1), "saturated": field(50, 1),
        "partial": field(51, 1), "error": field(52, 1), "interval": field(56, 4), "group": field(64, 16),
        "groups": field(80, 16), "index": field(96, 32), "start_t": field(128, 32),
        "frames": field(160, 16), "tiles": field(176, 16), "beats": field(192, 32),
        "antennas": field(224, 8),
    }
    # Bits the specification leaves zero
    known = 0
    for lsb, width in ((0, 48), (48, 5), (56, 4), (64, 168)):
        known |= ((1 << width) - 1) << lsb
    fields["stray"] = value & ~known
    return fields


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, seed=0, frame_delay=(20, 200), read_latency=(20, 350),
                 out_pause=0.0, frm_pause=0.2):
        self.dut = dut
        self.build = build()
        self.ants = self.build["ants"]
        self.rng = random.Random(seed)
        self.model = Model(self.ants)
        self.frame_delay = frame_delay
        self.read_latency = read_latency
        self.frm_pause = frm_pause
        self.cycle = 0
        self.tokens = []
        self.frames_seen = []
        self.sat_pending = []
        self.done_queue = []
        self.last_done = 0
        self.done_allowance = None
        self.read_queue = []
        self.read_beats = []
        self.token_held_pulses = 0
        self.stop_done_pulses = 0
        self.sent_pulses = 0
        self.region_log = []
        self.errors = []
        # Memory error stand-ins: region reports and errored read beats
        self.err_pending = []
        self.err_late = 0.5
        self.frames_done = 0
        self.read_error = None
        self.rd_errors_sent = 0
        self.epoch = 0
        self.ports = NamedPorts(dut)
        self.read = self.ports.read
        self.drive = self.ports.drive
        self.waiters = Waiters()
        self.current_token = None
        self.sink = OutputSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk, dut.rst)
        self.sink.log.setLevel("WARNING")
        self.out_pause = 0.0
        self.set_out_pause(out_pause)

    def set_out_pause(self, probability):
        """Pause the output sink at random, stepped by the environment loop."""
        self.out_pause = probability
        if probability <= 0:
            self.sink.pause = False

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
        dut.s_tok_valid.value = 0
        dut.s_tok_stop.value = 0
        dut.s_tok_t.value = 0
        dut.s_tok_group.value = 0
        dut.s_tok_slot.value = 0
        dut.s_tok_slot2.value = 0
        dut.s_tok_epoch.value = 0
        dut.s_tok_mask.value = 0
        dut.s_tok_cfg.value = 0
        dut.m_frm_ready.value = 0
        dut.frame_done.value = 0
        dut.sat_event.value = 0
        dut.sat_region.value = 0
        dut.sat_group.value = 0
        dut.m_rd_ready.value = 0
        dut.s_rd_valid.value = 0
        dut.s_rd_data.value = 0
        dut.s_rd_last.value = 0
        dut.s_rd_error.value = 0
        dut.err_valid.value = 0
        dut.err_region.value = 0
        await Timer(CLOCK_NS // 2, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        cocotb.start_soon(self.watchdog(watchdog_cycles))
        cocotb.start_soon(self.environment())
        await self.reset()

    async def watchdog(self, limit):
        # One timer of the whole limit, because the clock period is fixed
        await Timer(limit * CLOCK_NS, unit="ns")
        raise AssertionError(f"cycle watchdog: test ran past {limit} cycles")

    async def reset(self, cycles=4):
        dut = self.dut
        dut.rst.value = 1
        await ClockCycles(dut.clk, cycles)
        self.model.reset()
        self.done_queue.clear()
        self.read_queue.clear()
        self.read_beats.clear()
        self.sat_pending.clear()
        self.err_pending.clear()
        self.frames_done = 0
        self.tokens.clear()
        self.frames_seen.clear()
        dut.rst.value = 0
        await RisingEdge(dut.clk)
        await self.wait_until(lambda: not self.read("sweep_busy"))

    # Token source, one token at a time with random gaps
    def token_step(self, in_reset):
        read = self.read
        drive = self.drive
        if in_reset:
            self.current_token = None
            drive("s_tok_valid", 0)
            return
        if self.current_token is not None and read("s_tok_ready"):
            self.current_token = None
            drive("s_tok_valid", 0)
        if self.current_token is None and self.tokens and self.rng.random() < 0.5:
            current = self.current_token = self.tokens.pop(0)
            self.model.token(current)
            drive("s_tok_stop", int(bool(current.get("stop"))))
            drive("s_tok_t", current.get("t", 0))
            drive("s_tok_group", current.get("group", 0))
            drive("s_tok_slot", current.get("slot", 0))
            drive("s_tok_slot2", current.get("slot2", 0))
            drive("s_tok_epoch", current.get("epoch", 0))
            drive("s_tok_mask", current.get("mask", 0))
            drive("s_tok_cfg", current.get("cfg", 0))
            drive("s_tok_valid", 1)

    def send(self, t, group, cfg, mask=None, slot=None, sat=False, epoch=None, mem_error=False):
        if mask is None:
            mask = (1 << self.ants) - 1
        if slot is None:
            slot = self.rng.randrange(6)
        # An 8-bit frame owns a second slot, a 4-bit frame names its own slot twice
        if cfg_fields(cfg)["width"]:
            slot2 = self.rng.choice([other for other in range(6) if other != slot])
        else:
            slot2 = slot
        if epoch is None:
            epoch = self.epoch
        self.tokens.append({"t": t & 0xFFFFFFFF, "group": group, "cfg": cfg, "mask": mask,
                            "slot": slot, "slot2": slot2, "sat": sat, "epoch": epoch,
                            "mem_error": mem_error})

    def commit(self):
        """Toggle the configuration epoch, as a start or an applied commit does."""
        self.epoch ^= 1

    def stop(self):
        self.tokens.append({"stop": True})

    # Compute stand-in, memory behind the read port, and event monitors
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
                self.token_step(True)
                drive("frame_done", 0)
                drive("sat_event", 0)
                drive("err_valid", 0)
                drive("s_rd_valid", 0)
                drive("s_rd_error", 0)
                drive("m_frm_ready", 0)
                drive("m_rd_ready", 0)
                if self.waiters:
                    self.waiters.wake()
                continue
            self.token_step(False)

            # Frame commands
            if read("m_frm_valid") and read("m_frm_ready"):
                command = {
                    "slot": read("m_frm_slot"), "slot2": read("m_frm_slot2"),
                    "group": read("m_frm_group"),
                    "mask": read("m_frm_mask"), "cfg": read("m_frm_cfg"),
                    "region": read("m_frm_region"), "first": read("m_frm_first"),
                }
                position = len(self.frames_seen)
                self.frames_seen.append(command)
                if position < len(self.model.commands):
                    expected = self.model.commands[position]
                    if command != expected:
                        self.errors.append(f"frame {position}: got {command}, want {expected}")
                else:
                    self.errors.append(f"unexpected frame command {command}")
                due = max(self.last_done + 1, self.cycle + rng.randint(*self.frame_delay))
                self.last_done = due
                self.done_queue.append(due)
                if position < len(self.model.command_sat) and self.model.command_sat[position]:
                    self.sat_pending.append((command["region"], command["group"]))
                # A memory error report lands at or before its frame's frame_done
                if position < len(self.model.command_error) and self.model.command_error[position]:
                    when = due if rng.random() < self.err_late else rng.randint(self.cycle + 1, due)
                    self.err_pending.append((when, position, command["region"]))
            drive("m_frm_ready", int(rng.random() >= self.frm_pause))

            # Frame completion in order
            fire = (self.done_allowance != 0 and self.done_queue
                    and self.done_queue[0] <= self.cycle)
            if fire:
                self.done_queue.pop(0)
                if self.done_allowance is not None:
                    self.done_allowance -= 1
            drive("frame_done", int(bool(fire)))

            # Error reports, the one of a frame done now first
            report = None
            for entry in self.err_pending:
                if fire and entry[1] == self.frames_done:
                    report = entry
                    break
            if report is None:
                ripe = [entry for entry in self.err_pending if entry[0] <= self.cycle]
                report = min(ripe) if ripe else None
            if report is not None:
                self.err_pending.remove(report)
                drive("err_valid", 1)
                drive("err_region", report[2])
            else:
                drive("err_valid", 0)
            if fire:
                self.frames_done += 1

            # Saturation events for flagged tokens
            if self.sat_pending:
                region, group = self.sat_pending.pop(0)
                drive("sat_event", 1)
                drive("sat_region", region)
                drive("sat_group", group)
            else:
                drive("sat_event", 0)

            # Read requests, returned in order after a random latency
            if read("m_rd_valid") and read("m_rd_ready"):
                addr = read("m_rd_addr")
                length = read("m_rd_len") + 1
                if addr % (length * BEAT_BYTES) != 0:
                    self.errors.append(f"read address {addr:#x} not burst aligned")
                start = self.cycle + rng.randint(*self.read_latency)
                if self.read_beats:
                    start = max(start, self.read_beats[-1][0] + 1)
                for beat in range(length):
                    self.read_beats.append((start + beat, addr + beat * BEAT_BYTES,
                                            beat == length - 1))
            drive("m_rd_ready", int(rng.random() < 0.7))
            if self.read_beats and self.read_beats[0][0] <= self.cycle:
                _, addr, last = self.read_beats.pop(0)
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

            # Events and region states
            self.token_held_pulses += read("token_held")
            self.stop_done_pulses += read("stop_done")
            self.sent_pulses += read("integration_sent")
            state = read("region_state")
            if not self.region_log or self.region_log[-1][1] != state:
                self.region_log.append((self.cycle, state))
            if self.waiters:
                self.waiters.wake()

    # Output checks
    async def expect_integrations(self, integrations, timeout_cycles=400_000, read_error=None):
        tiles = self.build["tiles"]
        for number, integ in enumerate(integrations):
            for packet, (fields, payload) in enumerate(self.model.packets(integ, tiles, read_error)):
                frame = await self.receive(timeout_cycles)
                data = bytes(frame.tdata)
                where = f"integration {number} (index {integ.index}) packet {packet}"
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
        assert not self.errors, "; ".join(self.errors[:5])

    async def receive(self, timeout_cycles):
        await self.wait_until(lambda: not self.sink.empty(), timeout_cycles, "an output packet")
        return self.sink.recv_nowait()

    async def idle(self, cycles):
        await ClockCycles(self.dut.clk, cycles)

    async def wait_tokens(self):
        await self.wait_until(lambda: not self.tokens)

    async def wait_all_free(self, limit=400_000):
        await self.wait_until(lambda: self.read("region_state") == 0 and not self.tokens,
                              limit, "regions FREE")
        # Let the stop_done pulse that follows the last FREE pass
        await ClockCycles(self.dut.clk, 10)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_intervals(dut):
    """Boundaries at intervals 1, 2 and 4 with one to three groups."""
    bench = Bench(dut, seed=1, out_pause=0.3)
    await bench.start(watchdog_cycles=900_000)
    t = 40
    for interval, groups in ((0, 1), (1, 2), (2, 3)):
        cfg = make_cfg(mode=1, interval=interval, groups=groups)
        span = 1 << interval
        t = (t + span - 1) // span * span
        for _ in range(2):
            for step in range(span):
                for group in range(groups):
                    bench.send(t + step, group, cfg)
            t += span
    bench.stop()
    await bench.wait_tokens()
    await bench.expect_integrations(bench.model.integrations)
    await bench.wait_all_free()
    regions = [integ.region for integ in bench.model.integrations]
    assert regions == [k % 2 for k in range(len(regions))], f"regions {regions}"
    assert bench.sent_pulses == len(regions), f"{bench.sent_pulses} INTEGRATION_SENT pulses"
    assert bench.stop_done_pulses == 1, f"{bench.stop_done_pulses} stop_done pulses"
    assert len(bench.frames_seen) == len(bench.model.commands)


@cocotb.test()
async def test_weights_per_group(dut):
    """One antenna missing in one group only changes only that group's weights."""
    bench = Bench(dut, seed=2, out_pause=0.2)
    await bench.start(watchdog_cycles=900_000)
    full = (1 << bench.ants) - 1
    missing = full & ~(1 << 5)
    cfg = make_cfg(mode=1, interval=2, groups=3)
    for step in range(4):
        bench.send(8 + step, 0, cfg, mask=full)
        bench.send(8 + step, 1, cfg, mask=missing if step in (1, 2) else full)
        bench.send(8 + step, 2, cfg, mask=full, sat=(step == 3))
    bench.stop()
    await bench.wait_tokens()
    await bench.expect_integrations(bench.model.integrations)
    integ = bench.model.integrations[0]
    pairs = bench.model.pairs
    with_five = [k for k, (i, j) in enumerate(pairs) if 5 in (i, j)]
    assert all(integ.weights[1][k] == 2 for k in with_five)
    assert all(integ.weights[0][k] == 4 for k in with_five)
    assert integ.saturated == [False, False, True]
    await bench.wait_all_free()


@cocotb.test()
async def test_zero_group(dut):
    """A group without frames is sent as zeros without reading memory."""
    bench = Bench(dut, seed=3)
    await bench.start(watchdog_cycles=900_000)
    cfg = make_cfg(mode=0, interval=1, groups=3)
    for step in range(2):
        bench.send(100 + step, 0, cfg)
        bench.send(100 + step, 2, cfg)
    bench.stop()
    await bench.wait_tokens()
    await bench.expect_integrations(bench.model.integrations)
    assert bench.model.integrations[0].frames == [2, 0, 2]
    await bench.wait_all_free()


@cocotb.test()
async def test_token_held(dut):
    """A token held at the region handover under a slow output port."""
    bench = Bench(dut, seed=4, out_pause=0.9)
    await bench.start(watchdog_cycles=1_500_000)
    cfg = make_cfg(mode=1, interval=0, groups=1)
    masks = [(1 << bench.ants) - 1, 0b1011, 0x0F0F0F0F]
    for step, mask in enumerate(masks):
        bench.send(500 + step, 0, cfg, mask=mask)
    bench.stop()
    await bench.wait_tokens()
    await bench.expect_integrations(bench.model.integrations, timeout_cycles=1_000_000)
    assert bench.token_held_pulses == 1, f"{bench.token_held_pulses} TOKEN_HELD pulses"
    await bench.wait_all_free()


@cocotb.test()
async def test_frame_done_counting(dut):
    """A region stays CLOSING until every frame of it is done."""
    bench = Bench(dut, seed=5)
    await bench.start(watchdog_cycles=900_000)
    bench.done_allowance = 0
    cfg = make_cfg(mode=1, interval=1, groups=2)
    for step in range(2):
        for group in range(2):
            bench.send(20 + step, group, cfg)
    bench.stop()
    await bench.wait_tokens()
    await bench.idle(400)
    closing = 2
    assert int(dut.region_state.value) == closing, f"state {int(dut.region_state.value):#x}"
    assert bench.sink.empty()
    # Release all but the last frame
    assert len(bench.done_queue) == 4, f"{len(bench.done_queue)} frames sent"
    bench.done_allowance = 3
    await bench.idle(300)
    assert bench.done_allowance == 0 and len(bench.done_queue) == 1
    assert int(dut.region_state.value) == closing, "left CLOSING before the last frame_done"
    assert bench.sink.empty()
    bench.done_allowance = None
    await bench.expect_integrations(bench.model.integrations)
    await bench.wait_all_free()
    assert bench.stop_done_pulses == 1


@cocotb.test()
async def test_stop(dut):
    """Stop with nothing open, and stop ending an open integration."""
    bench = Bench(dut, seed=6)
    await bench.start(watchdog_cycles=900_000)
    bench.stop()
    await bench.wait_tokens()
    await bench.idle(50)
    assert bench.stop_done_pulses == 1, "no stop_done without an open integration"
    cfg = make_cfg(mode=1, interval=2, groups=1)
    bench.send(64, 0, cfg)
    bench.send(65, 0, cfg)
    bench.stop()
    await bench.wait_tokens()
    await bench.idle(20)
    assert bench.stop_done_pulses == 1, "stop_done before the readout"
    await bench.expect_integrations(bench.model.integrations)
    await bench.wait_all_free()
    await bench.idle(10)
    assert bench.stop_done_pulses == 2
    # The next token starts a new integration in the other region
    bench.send(66, 0, cfg)
    bench.stop()
    await bench.wait_tokens()
    await bench.expect_integrations(bench.model.integrations[1:])
    assert bench.model.integrations[1].region == 1
    assert bench.model.integrations[1].index == bench.model.integrations[0].index
    await bench.wait_all_free()


@cocotb.test()
async def test_time_wrap(dut):
    """t runs across the 2^32 wrap."""
    bench = Bench(dut, seed=7)
    await bench.start(watchdog_cycles=900_000)
    cfg = make_cfg(mode=1, interval=1, groups=1)
    for t in (0xFFFFFFFC, 0xFFFFFFFD, 0xFFFFFFFE, 0xFFFFFFFF, 0, 1):
        bench.send(t, 0, cfg)
    bench.stop()
    await bench.wait_tokens()
    indices = [integ.index for integ in bench.model.integrations]
    assert indices == [0x7FFFFFFE, 0x7FFFFFFF, 0], indices
    await bench.expect_integrations(bench.model.integrations)
    await bench.wait_all_free()


@cocotb.test()
async def test_reset_in_weights(dut):
    """Reset during a weight packet, then a new integration from clean counts."""
    bench = Bench(dut, seed=8, out_pause=0.5)
    await bench.start(watchdog_cycles=900_000)
    cfg = make_cfg(mode=1, interval=1, groups=2)
    for step in range(2):
        for group in range(2):
            bench.send(30 + step, group, cfg, mask=0x5A5A5A5A)
    bench.stop()
    await bench.wait_tokens()
    # Wait for the weight header of group 0
    while True:
        await RisingEdge(dut.clk)
        if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value):
            beat = int(dut.m_axis_tdata.value)
            if (beat & 0xFFFFFFFF) == OUT_MAGIC and (beat >> 40) & 0xFF == 1:
                break
    await ClockCycles(dut.clk, 5)
    await bench.reset()
    bench.sink.clear()
    assert int(dut.region_state.value) == 0
    cfg = make_cfg(mode=1, interval=1, groups=2)
    for step in range(2):
        for group in range(2):
            bench.send(30 + step, group, cfg, mask=0x3 if group else 0x1)
    bench.stop()
    await bench.wait_tokens()
    await bench.expect_integrations(bench.model.integrations)
    await bench.wait_all_free()


@cocotb.test()
async def test_full_rate(dut):
    """No gap on the output stream inside an integration while tready is high."""
    bench = Bench(dut, seed=9, read_latency=(300, 340), frm_pause=0.0)
    await bench.start(watchdog_cycles=900_000)
    cfg = make_cfg(mode=1, interval=0, groups=2)
    bench.send(7, 0, cfg)
    bench.send(7, 1, cfg)
    bench.stop()
    await bench.wait_tokens()
    gaps = 0
    beats = 0
    started = False
    total = 2 * (1 + bench.build["tiles"][1] * BEATS_PER_TILE + 1 + len(bench.model.pairs) // 16)
    while beats < total:
        await RisingEdge(dut.clk)
        valid = int(dut.m_axis_tvalid.value)
        if valid:
            beats += 1
            # Count from the first data beat, after the read latency
            started = started or beats >= 2
        elif started:
            gaps += 1
    await bench.expect_integrations(bench.model.integrations)
    assert gaps == 0, f"{gaps} idle cycles inside the integration"
    await bench.wait_all_free()


# ----------------------------------------------------------------------------
# Configuration epoch, region records and weight storage
# ----------------------------------------------------------------------------
def random_mask(rng, ants):
    """A mask of random density, from nearly empty to nearly full."""
    density = rng.random()
    return sum(1 << ant for ant in range(ants) if rng.random() < density)


def commit_time(t_new, n_old, n_new):
    """First multiple of 2^max(n_old, n_new) later than t_new (interface 5.3)."""
    m = max(n_old, n_new)
    return ((t_new >> m) + 1) << m


@cocotb.test()
async def test_epoch_interval_step(dut):
    """Interval 0 to 1 at t_c = 2, without and then with a mode change."""
    bench = Bench(dut, seed=10, out_pause=0.2)
    await bench.start(watchdog_cycles=2_000_000)
    groups = 2
    for new_mode in (1, 0):
        first = len(bench.model.integrations)
        old = make_cfg(mode=1, interval=0, groups=groups)
        new = make_cfg(mode=new_mode, interval=1, groups=groups)
        for t in (0, 1):
            for group in range(groups):
                bench.send(t, group, old)
        assert commit_time(1, 0, 1) == 2
        bench.commit()
        for t in (2, 3):
            for group in range(groups):
                bench.send(t, group, new, mask=random_mask(bench.rng, bench.ants))
        bench.stop()
        await bench.wait_tokens()
        integrations = bench.model.integrations[first:]
        shape = [(integ.index, integ.fields["interval"]) for integ in integrations]
        assert shape == [(0, 0), (1, 0), (1, 1)], f"integrations {shape}"
        assert integrations[2].frames == [2] * groups
        await bench.expect_integrations(integrations, timeout_cycles=600_000)
        await bench.wait_all_free()
        # The next start toggles the epoch again
        bench.commit()
    assert bench.sent_pulses == 6, f"{bench.sent_pulses} INTEGRATION_SENT pulses"


@cocotb.test()
async def test_epoch_same_config(dut):
    """An epoch change alone starts a new integration, even at an equal index."""
    bench = Bench(dut, seed=11)
    await bench.start(watchdog_cycles=900_000)
    cfg = make_cfg(mode=1, interval=1, groups=1)
    bench.send(4, 0, cfg, mask=0x3)
    bench.commit()
    bench.send(5, 0, cfg, mask=0x7)
    bench.send(6, 0, cfg, mask=0xF)
    bench.stop()
    await bench.wait_tokens()
    shape = [(integ.index, integ.region, integ.frames) for integ in bench.model.integrations]
    assert shape == [(2, 0, [1]), (2, 1, [1]), (3, 0, [1])], f"integrations {shape}"
    await bench.expect_integrations(bench.model.integrations)
    await bench.wait_all_free()


@cocotb.test()
async def test_config_sequence(dut):
    """Consecutive integrations with other group counts, modes, widths and intervals."""
    bench = Bench(dut, seed=12, out_pause=0.1)
    await bench.start(watchdog_cycles=3_000_000)
    rng = bench.rng
    sequence = [(0, 0, 0, 2), (1, 1, 1, 3), (1, 0, 2, 1), (0, 1, 0, 1), (1, 1, 0, 4),
                (1, 0, 1, 2)]
    t_last = 37
    n_old = 0
    for number, (mode, width, interval, groups) in enumerate(sequence):
        cfg = make_cfg(mode=mode, width=width, interval=interval, groups=groups)
        t = commit_time(t_last, n_old, interval)
        if number:
            bench.commit()
        for step in range(1 << interval):
            for group in range(groups):
                # Every integration keeps its first frame, and later ones may drop
                if step and rng.random() < 0.25:
                    continue
                bench.send(t + step, group, cfg, mask=random_mask(rng, bench.ants))
        t_last = t + (1 << interval) - 1
        n_old = interval
    bench.stop()
    await bench.wait_tokens()
    shape = [(integ.fields["mode"], integ.fields["width"], integ.fields["interval"],
              integ.fields["groups"]) for integ in bench.model.integrations]
    assert shape == [tuple(item) for item in sequence], f"integrations {shape}"
    await bench.expect_integrations(bench.model.integrations, timeout_cycles=600_000)
    await bench.wait_all_free()
    assert bench.sent_pulses == len(sequence)


@cocotb.test()
async def test_weights_storage(dut):
    """Random masks per group, on groups whose rows cross macro boundaries."""
    bench = Bench(dut, seed=13)
    await bench.start(watchdog_cycles=3_000_000)
    rng = bench.rng
    # Rows per group are 44 (large) or 11 (small), and a bank holds 256-row
    # macros from row 0 (four large, three small) and 2048-row macros above.
    # The groups below have rows on both sides of a macro boundary: 5, 11, 17
    # and 23 (large) at rows 256, 512, 768 and 1024; 23, 46 and 69 (small) at
    # rows 256, 512 and 768.
    if bench.ants == 64:
        groups, used = 24, [0, 5, 11, 17, 23]
    else:
        groups, used = 70, [0, 23, 46, 69]
    cfg = make_cfg(mode=1, interval=2, groups=groups)
    for step in range(4):
        for group in used:
            bench.send(64 + step, group, cfg, mask=random_mask(rng, bench.ants))
    bench.stop()
    await bench.wait_tokens()
    integ = bench.model.integrations[0]
    assert all(integ.frames[group] == 4 for group in used)
    await bench.expect_integrations(bench.model.integrations, timeout_cycles=600_000)
    await bench.wait_all_free()


@cocotb.test()
async def test_reset_in_update(dut):
    """Reset during a weight update pass, then weights from clean counts."""
    bench = Bench(dut, seed=14, frm_pause=0.0)
    await bench.start(watchdog_cycles=900_000)
    cfg = make_cfg(mode=1, interval=1, groups=2)
    bench.send(50, 0, cfg)
    bench.send(50, 1, cfg)
    await bench.wait_tokens()
    while not int(dut.u_wgt.update_busy.value):
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 10)
    assert int(dut.u_wgt.update_busy.value), "update pass ended before the reset"
    await bench.reset()
    assert int(dut.region_state.value) == 0
    for step in range(2):
        for group in range(2):
            bench.send(52 + step, group, cfg, mask=random_mask(bench.rng, bench.ants))
    bench.stop()
    await bench.wait_tokens()
    await bench.expect_integrations(bench.model.integrations)
    await bench.wait_all_free()


@cocotb.test()
async def test_token_held_records(dut):
    """Held tokens across configuration changes keep each region's record."""
    bench = Bench(dut, seed=15, out_pause=0.85)
    await bench.start(watchdog_cycles=3_000_000)
    rng = bench.rng
    sequence = [(1, 0, 0, 2), (1, 1, 0, 1), (1, 0, 1, 3), (1, 1, 0, 2)]
    t_last = 899
    n_old = 0
    for number, (mode, width, interval, groups) in enumerate(sequence):
        cfg = make_cfg(mode=mode, width=width, interval=interval, groups=groups)
        t = commit_time(t_last, n_old, interval)
        if number:
            bench.commit()
        for step in range(1 << interval):
            for group in range(groups):
                bench.send(t + step, group, cfg, mask=random_mask(rng, bench.ants))
        t_last = t + (1 << interval) - 1
        n_old = interval
    bench.stop()
    await bench.wait_tokens()
    await bench.expect_integrations(bench.model.integrations, timeout_cycles=1_500_000)
    assert bench.token_held_pulses >= 1, "no token was held at a handover"
    await bench.wait_all_free()


# ----------------------------------------------------------------------------
# Memory errors
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_error_region_flag(dut):
    """Region error reports mark every packet of their integration only."""
    bench = Bench(dut, seed=21, out_pause=0.2)
    await bench.start(watchdog_cycles=1_500_000)
    cfg = make_cfg(mode=1, interval=1, groups=2)
    # Integrations 0 and 3 report an error on one frame each, the first on
    # its last frame; 1, 2 and 4 reuse the same regions clean
    errored = {(0, 1, 1), (3, 0, 0)}
    for index in range(5):
        for step in range(2):
            for group in range(2):
                bench.send(60 + 2 * index + step, group, cfg, mem_error=(index, step, group) in errored)
    bench.stop()
    await bench.wait_tokens()
    await bench.expect_integrations(bench.model.integrations)
    await bench.wait_all_free()
    flags = [integ.mem_error for integ in bench.model.integrations]
    assert flags == [True, False, False, True, False], f"model error flags {flags}"
    assert not bench.err_pending, f"{len(bench.err_pending)} error reports never driven"


@cocotb.test()
async def test_error_report_at_frame_done(dut):
    """Reports in the same cycle as the last frame_done of their region still count."""
    bench = Bench(dut, seed=22, frame_delay=(20, 40))
    bench.err_late = 1.0
    await bench.start(watchdog_cycles=900_000)
    cfg = make_cfg(mode=1, interval=0, groups=1)
    for index in range(4):
        bench.send(200 + index, 0, cfg, mem_error=index in (0, 1))
    bench.stop()
    await bench.wait_tokens()
    await bench.expect_integrations(bench.model.integrations)
    await bench.wait_all_free()


def _group_beat_addr(region, mode, group, beat):
    tiles = build()["tiles"][mode]
    return REGION_BASES[region] + group * tiles * BEATS_PER_TILE * BEAT_BYTES + beat * BEAT_BYTES


@cocotb.test()
async def test_error_read_beats(dut):
    """An errored read beat marks its group's weight packet and every later packet."""
    bench = Bench(dut, seed=23, read_latency=(20, 60), out_pause=0.6)
    await bench.start(watchdog_cycles=3_000_000)
    # Region 0 only, so that the third integration reads the same
    # addresses clean with a single group
    errored = {_group_beat_addr(0, 1, 1, 5), _group_beat_addr(0, 1, 2, 100)}
    bench.read_error = lambda addr: addr in errored
    three = make_cfg(mode=1, interval=0, groups=3)
    one = make_cfg(mode=1, interval=0, groups=1)
    for group in range(3):
        bench.send(300, group, three)
    bench.send(301, 0, three)
    bench.send(302, 0, one)
    bench.stop()
    await bench.wait_tokens()
    await bench.expect_integrations(bench.model.integrations, timeout_cycles=1_500_000,
                                    read_error=bench.read_error)
    await bench.wait_all_free()
    assert bench.rd_errors_sent == 2, f"{bench.rd_errors_sent} errored read beats sent"
    regions = [integ.region for integ in bench.model.integrations]
    assert regions == [0, 1, 0], f"regions {regions}"


@cocotb.test()
async def test_error_reset(dut):
    """A reset clears the region flags and the read error of an integration in readout."""
    bench = Bench(dut, seed=24, out_pause=0.5)
    await bench.start(watchdog_cycles=2_000_000)
    errored = {_group_beat_addr(0, 1, 0, 3)}
    bench.read_error = lambda addr: addr in errored
    cfg = make_cfg(mode=1, interval=0, groups=2)
    bench.send(400, 0, cfg, mem_error=True)
    bench.send(400, 1, cfg)
    bench.send(401, 0, cfg, mem_error=True)
    bench.stop()
    await bench.wait_until(lambda: bench.rd_errors_sent > 0 and not bench.sink.empty(), 400_000,
                           "an errored beat in readout")
    await bench.reset()
    bench.sink.clear()
    bench.read_error = None
    bench.send(402, 0, cfg)
    bench.send(402, 1, cfg)
    bench.stop()
    await bench.wait_tokens()
    await bench.expect_integrations(bench.model.integrations)
    await bench.wait_all_free()
