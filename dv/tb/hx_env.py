# ============================================================================
# hx_env.py : top-level testbench of hx_xeng
# ============================================================================

import logging

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer

from hx_memory import HxMemory, credit_records
from hx_model import CHANNELS, EVENTS, POLS, TIMES, Build, Config, expected_counts
from hx_packets import DEFS, parse_output_header
from hx_ports import Input, Output
from hx_regs import CTRL_START, CTRL_STOP, RUN_STOPPED, Registers, walsh_writes
from hx_sink import BeamSink, OutputSink
from hx_source import PacketSource

CLOCK_NS = 2
MEMORY_BYTES = 1 << 22
REGION_BASES = (0x0000_0000, 0x0020_0000)
RELEASE_EDGES = 3
TIMER_MARGIN = 2
PAUSE_STRIDE = 4

QUIET_IN_RESET = (
    "s_axis_tready", "m_axis_tvalid", "m_axis_beam_tvalid", "m_axi_awvalid", "m_axi_wvalid",
    "m_axi_arvalid", "m_axi_bready", "m_axi_rready", "s_axil_awready", "s_axil_wready",
    "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid", "irq",
)


class WatchdogExpired(AssertionError):
    pass


class ReadoutFault(AssertionError):
    pass


class BeamStreamFault(AssertionError):
    pass


class HxEnv:
    """Clock, reset, watchdog and the five port models around hx_xeng."""

    def __init__(self, dut, build_name, seed, memory_bytes=MEMORY_BYTES):
        self.dut = dut
        self.build = Build(build_name)
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.log = dut._log
        self.cycle = 0
        self.watchdog_limit = None
        self.release_edge = None
        self.reset_low = True
        self.reset_low_since = -1
        self.errors = []
        self.tready_low = 0
        self.tready_edges = []
        self.irq_high_cycles = 0
        self.reset_request = None
        self.reset_request_cycle = 0
        self.reset_applied = Event()
        self.rising = RisingEdge(dut.clk)

        logging.getLogger(f"cocotb.{dut._name}.s_axil").setLevel(logging.WARNING)
        self.rst_n = Output(dut.rst_n)
        self.rst_n.set(0)
        self.ranges = {}
        self.bases = REGION_BASES
        self.memory = HxMemory(dut, memory_bytes, self.ranges, seed)
        self.source = PacketSource(dut, self)
        self.regs = Registers(dut)
        self.sink = OutputSink(dut, self, seed)
        self.beam_sink = BeamSink(dut, self)
        # The clock edge is written at once. With the default inertial write
        # the edge lands only after an evaluation that has nothing to do,
        # which doubles the evaluations per cycle.
        self.clock = Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi", set_action=Immediate)
        self.clock.start(start_high=False)
        self.counter = cocotb.start_soon(self._count())
        self.ticker = cocotb.start_soon(self._tick())

    # ------------------------------------------------------------------------
    # Cycle loop
    # ------------------------------------------------------------------------
    def in_reset(self):
        return self.reset_low or self.release_edge is None or self.cycle <= self.release_edge + RELEASE_EDGES

    async def _count(self):
        while True:
            await self.rising
            self.cycle += 1

    async def _tick(self):
        """Every port model, once a cycle at the falling edge.

        Inputs written here are in place before the falling edge is
        evaluated, so a cycle costs two evaluations of the model. Edge
        numbers are those of _count: the work for rising edge k is done at
        the falling edge that follows it, with the outputs read at the
        previous falling edge, which every registered output keeps until k.
        """
        falling = FallingEdge(self.dut.clk)
        source = self.source
        memory = self.memory
        sink = self.sink
        beam_sink = self.beam_sink
        tready = Input(self.dut.s_axis_tready).read
        rready = Input(self.dut.m_axi_rready).read
        bready = Input(self.dut.m_axi_bready).read
        irq = Input(self.dut.irq).read
        quiet = [(name, Input(getattr(self.dut, name)).read) for name in QUIET_IN_RESET]
        ready = 0
        ports_ready = True
        irq_high = 0
        quiet_seen = ()
        while True:
            await falling
            cycle = self.cycle
            if self.reset_request is not None and self.reset_request_cycle < cycle:
                self._apply_reset(self.reset_request)
            in_reset = self.in_reset()
            source.step(cycle, in_reset, ready)

            # Checks on the outputs at edge cycle
            if in_reset:
                if self.reset_low and cycle > self.reset_low_since + 1:
                    for name, value in quiet_seen:
                        if value:
                            self._error(f"{name} high in reset at cycle {cycle}")
                if not self.reset_low and self.release_edge is not None:
                    self.tready_edges.append(ready)
                    if ready and cycle <= self.release_edge + RELEASE_EDGES:
                        self._error(f"s_axis_tready high {cycle - self.release_edge} edges after reset release")
            else:
                if not ready:
                    self.tready_low += 1
                if not ports_ready:
                    self._error(f"m_axi rready or bready low at cycle {cycle}")
                if irq_high:
                    self.irq_high_cycles += 1

            if not cycle % PAUSE_STRIDE:
                memory.draw()
                sink.draw()
            memory.step(cycle, self.rst_n.value)
            sink.step(cycle, self.rst_n.value)
            beam_sink.step(cycle, self.rst_n.value)
            if memory.monitor.errors:
                raise ReadoutFault(f"readout monitor: {memory.monitor.errors[0]}")
            if beam_sink.errors:
                raise BeamStreamFault(f"m_axis_beam: {beam_sink.errors[0]}")

            # Outputs at edge cycle + 1
            ready = tready()
            ports_ready = rready() and bready()
            irq_high = irq()
            quiet_seen = [(name, read()) for name, read in quiet] if self.reset_low else ()

            if self.watchdog_limit is not None and cycle > self.watchdog_limit:
                raise WatchdogExpired(f"watchdog: cycle {cycle} reached")

    def _error(self, text):
        if len(self.errors) < 50:
            self.errors.append(text)

    def watchdog(self, cycles):
        self.watchdog_limit = self.cycle + cycles

    async def cycles(self, count):
        await self.until(self.cycle + count)

    async def until(self, cycle):
        """Return at rising edge cycle, or at once if it has passed.

        A long wait sleeps on one timer up to two edges short of the target,
        because ClockCycles resumes its task at every edge. The last edges
        are counted one by one against _count, so the timer's place relative
        to an edge does not matter.
        """
        remaining = cycle - self.cycle
        if remaining > TIMER_MARGIN:
            await Timer((remaining - TIMER_MARGIN) * CLOCK_NS, unit="ns")
        while self.cycle < cycle:
            await self.rising

    # ------------------------------------------------------------------------
    # Reset
    # ------------------------------------------------------------------------
    def _apply_reset(self, level):
        self.rst_n.set(level)
        if level:
            self.reset_low = False
            self.release_edge = self.cycle
        else:
            if not self.reset_low:
                self.reset_low = True
                self.reset_low_since = self.cycle
            self.source.flush()
            self.sink.clear()
            self.beam_sink.clear()
            self.memory.reset()
        self.reset_request = None
        self.reset_applied.set()

    async def _request_reset(self, level):
        self.reset_applied.clear()
        self.reset_request = level
        self.reset_request_cycle = self.cycle
        await self.reset_applied.wait()

    async def assert_reset(self):
        """rst_n falls just after the next edge."""
        await self._request_reset(0)

    async def release_reset(self):
        """rst_n rises just after the next edge, which becomes release_edge."""
        await self._request_reset(1)

    async def reset(self, low_cycles=8, wait_sweep=True):
        await self.assert_reset()
        await self.cycles(low_cycles)
        await self.release_reset()
        await self.cycles(RELEASE_EDGES + 1)
        if wait_sweep:
            await self.wait_sweep()

    async def transfer_edge(self, valid_name, ready_name):
        """Rising edge of the next transfer on one handshake, read at falling edges."""
        valid = Input(getattr(self.dut, valid_name)).read
        ready = Input(getattr(self.dut, ready_name)).read
        falling = FallingEdge(self.dut.clk)
        while True:
            await falling
            if valid() and ready():
                return self.cycle + 1

    async def wait_sweep(self, limit=200_000):
        begin = self.cycle
        while (await self.regs.status()).sweep_busy:
            if self.cycle - begin > limit:
                raise AssertionError(f"SWEEP_BUSY still set after {limit} cycles")
            await self.cycles(256)

    # ------------------------------------------------------------------------
    # Configuration and control
    # ------------------------------------------------------------------------
    def region_ranges(self, config):
        size = config.groups * self.build.group_bytes(config.mode)
        return {region: (base, base + size) for region, base in enumerate(self.bases)}

    async def configure(self, config, close_timeout=24_576, ahead_limit=4, quorum=1):
        self.ranges.clear()
        self.ranges.update(self.region_ranges(config))
        regs = self.regs
        checks = [
            ("REGION0_BASE", self.bases[0]),
            ("REGION1_BASE", self.bases[1]),
            ("CLOSE_TIMEOUT", close_timeout),
            ("WINDOW", ahead_limit | (quorum << 8)),
            ("CONFIG", config.register()),
            ("ANT_ENABLE_LO", config.enable & 0xFFFF_FFFF),
        ]
        if self.build.num_ant > 32:
            checks.append(("ANT_ENABLE_HI", config.enable >> 32))
        if config.blocks is not None or any(config.intervals):
            checks += [(f"SUB_CONFIG[{sub}]", config.sub_register(self.build, sub)) for sub in range(4)]
        if not config.walsh_at_reset():
            checks += walsh_writes(config, self.build)
        for name, value in checks:
            response = await regs.write_resp(name, value)
            assert response == 0, f"write of {name} answered {response}"
        for name, value in checks:
            read = await regs.read(name)
            assert read == value, f"{name} reads 0x{read:x}, wrote 0x{value:x}"
        self.close_timeout = close_timeout
        self.ahead_limit = ahead_limit
        self.quorum = quorum

    async def write_walsh(self, config):
        """Shadow Walsh registers of config, each answered OKAY, ahead of a START or COMMIT."""
        for name, response in (await self.regs.write_resp_all(walsh_writes(config, self.build))).items():
            assert response == 0, f"write of {name} answered {response}"

    async def start(self):
        await self.regs.write("CTRL", CTRL_START)
        return self.cycle

    async def stop(self):
        await self.regs.write("CTRL", CTRL_STOP)
        return self.cycle

    async def wait_stopped(self, limit=300_000, poll=512):
        begin = self.cycle
        while True:
            status = await self.regs.status()
            if status.run == RUN_STOPPED:
                return
            if self.cycle - begin > limit:
                counts = {k: v for k, v in (await self.read_counts()).items() if v}
                raise AssertionError(
                    f"block not stopped {limit} cycles after STOP: STATUS 0x{status.value:x}, "
                    f"{len(self.sink.packets)} output packets, counters {counts}")
            await self.cycles(poll)

    async def wait_source(self, poll=64):
        while self.source.busy:
            await self.cycles(poll)

    @property
    def beam_packets(self):
        """Beam packets since the last reset, each a list of 512-bit beats."""
        return self.beam_sink.packets

    def beam_ready_every(self, every):
        """m_axis_beam_tready high at one edge in every (1 always, the default; 0 held low)."""
        self.beam_sink.ready_every(every)

    async def wait_output(self, count, limit=2_000_000):
        begin = self.cycle
        while len(self.sink.packets) < count:
            if self.cycle - begin > limit:
                raise AssertionError(f"{len(self.sink.packets)} of {count} output packets after {limit} cycles")
            await self.cycles(256)

    # ------------------------------------------------------------------------
    # Stimulus helpers
    # ------------------------------------------------------------------------
    def random_frame(self, bits=4):
        limit = 1 << (bits - 1)
        return self.rng.integers(-limit, limit, size=(self.build.num_ant, CHANNELS, TIMES, POLS, 2))

    def full_config(self, groups=1, interval=0, enable=None):
        return Config(mode=DEFS["HX_MODE_FULL"], bits=4, interval=interval, groups=groups,
                      enable=self.build.all_antennas if enable is None else enable)

    # ------------------------------------------------------------------------
    # Checks
    # ------------------------------------------------------------------------
    async def read_counts(self):
        return dict(zip(EVENTS, await self.regs.counts()))

    async def check_counts(self, ingest, integration, loose=(), at_least=None):
        """Counters against the model; loose names are skipped, at_least gives minimums."""
        expected = expected_counts(ingest, integration)
        seen = await self.read_counts()
        errors = []
        for name in EVENTS:
            if name in loose:
                continue
            if at_least and name in at_least:
                if seen[name] < at_least[name]:
                    errors.append(f"COUNT {name}: {seen[name]}, expected at least {at_least[name]}")
                continue
            if seen[name] != expected[name]:
                errors.append(f"COUNT {name}: {seen[name]}, expected {expected[name]}")
        return errors, seen

    def check_outputs(self, integration_model, packets=None, diagonal=True):
        """Every output packet against the model, header beat and payload exact."""
        received = self.sink.packets if packets is None else packets
        expected = []
        for integration in integration_model.integrations():
            expected.extend(integration_model.packets(integration))
        errors = []
        if len(received) != len(expected):
            errors.append(f"{len(received)} output packets, expected {len(expected)}")
        for number, (packet, (header, payload, kind)) in enumerate(zip(received, expected)):
            name = f"packet {number} ({kind})"
            if not packet.keep_ok or not packet.whole:
                errors.append(f"{name}: tkeep not all ones or partial beat")
            if packet.header_value != header:
                want = parse_output_header(header)
                diff = {k: (packet.header[k], want[k]) for k in want if packet.header[k] != want[k]}
                if not diff:
                    diff = {"reserved bits": hex(packet.header_value ^ header)}
                errors.append(f"{name}: header fields (seen, expected) {diff}")
            if packet.beats != 1 + want_beats(header):
                errors.append(f"{name}: {packet.beats} beats, header says {1 + want_beats(header)}")
                continue
            if kind == "data":
                words = packet.words().astype(np.int64)
                if words.shape != payload.shape or not np.array_equal(words, payload):
                    errors.append(f"{name}: {describe_word_mismatch(words, payload)}")
                elif diagonal:
                    errors.extend(f"{name}: {text}" for text in self.diagonal_errors(words, packet.header))
            else:
                weights = packet.weights().astype(np.int64)
                if weights.shape != payload.shape or not np.array_equal(weights, payload):
                    bad = np.flatnonzero(weights != payload) if weights.shape == payload.shape else []
                    errors.append(f"{name}: weights differ at {len(bad)} pairs, first {bad[:4]}")
        return errors

    def diagonal_errors(self, words, header):
        """Diagonal tiles read back: conjugate halves and real autocorrelations."""
        mode = header["mode"]
        dim = DEFS["HX_TILE_DIM"]
        cells = words.reshape(-1, CHANNELS, dim, dim, 2)
        members = self.build.member_tiles(mode, header["blocks"])
        errors = []
        for tile in self.build.diagonal_tiles(mode):
            if tile not in members:
                continue
            block = cells[members.index(tile)]
            if not np.array_equal(block[..., 0], block[..., 0].transpose(0, 2, 1)):
                errors.append(f"tile {tile}: real part not symmetric")
            if not np.array_equal(block[..., 1], -block[..., 1].transpose(0, 2, 1)):
                errors.append(f"tile {tile}: imaginary part not antisymmetric")
            if np.diagonal(block[..., 1], axis1=1, axis2=2).any():
                errors.append(f"tile {tile}: autocorrelation with imaginary part")
        return errors

    async def check_sub_sent(self, integration_model):
        """SUB_SENT of every subarray against the model's records."""
        errors = []
        for sub in range(DEFS["HX_NUM_SUB"]):
            expected = sum(1 for record in integration_model.integrations() if record.sub == sub)
            seen = await self.regs.read(f"SUB_SENT[{sub}]")
            if seen != expected:
                errors.append(f"SUB_SENT[{sub}]: {seen}, expected {expected}")
        return errors

    def check_records(self, integration_model):
        """Every burst's accesses against the records that take it, and bytes per record.

        Returns the faults and, per record, (record, seen bytes, expected bytes)
        as (RMW reads, readout reads, writes).
        """
        owners = integration_model.burst_owners(self.bases)
        errors, credited = credit_records(self.memory.monitor.history, owners)
        table = []
        for record in integration_model.integrations():
            seen = credited.get(id(record), (record, (0, 0, 0)))[1]
            expected = integration_model.record_traffic(record)
            if record.closed is None:
                expected = (expected[0], 0, expected[2])
            table.append((record, seen, expected))
            if seen != expected and len(errors) < 40:
                errors.append(f"record {record.number} (subarray {record.sub}, index {record.index}): "
                              f"(RMW reads, readout reads, writes) {seen} bytes, expected {expected}")
        return errors, table

    def check_port_rules(self):
        errors = list(self.errors) + list(self.memory.traffic.errors) + list(self.memory.monitor.errors)
        errors += self.beam_sink.errors
        if self.tready_low:
            errors.append(f"s_axis_tready low in {self.tready_low} cycles outside reset")
        return errors


def want_beats(header):
    return parse_output_header(header)["beats"]


def describe_word_mismatch(words, payload):
    if words.shape != payload.shape:
        return f"payload shape {words.shape}, expected {payload.shape}"
    bad = np.flatnonzero((words != payload).any(axis=1))
    first = int(bad[0])
    unit, cell = divmod(first, DEFS["HX_CELLS_PER_TILE"])
    tile, channel = divmod(unit, CHANNELS)
    return (f"{len(bad)} words differ, first word {first} (tile {tile}, channel {channel}, "
            f"cell {cell}): seen {tuple(words[first])}, expected {tuple(payload[first])}")
