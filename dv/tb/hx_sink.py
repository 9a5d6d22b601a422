# ============================================================================
# hx_sink.py : output stream sink with backpressure and packet parser
# ============================================================================

import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink

from hx_packets import KEEP_ALL, OutputPacket


class _BeatSink(AxiStreamSink):
    """AxiStreamSink that samples tdata and tkeep once per beat.

    The stock receive loop reads both signals once per byte lane, which is
    64 reads of 512 bits per beat and dominates the run time of a readout.
    """

    async def _run(self):
        frame = None
        clock_edge_event = RisingEdge(self.clock)
        wake_event = self.wake_event.wait()
        bus = self.bus
        while True:
            pause_sample = bool(self.pause)
            await clock_edge_event
            tready_sample = bus.tready.value
            tvalid_sample = bus.tvalid.value
            if tready_sample and tvalid_sample:
                if frame is None:
                    frame = AxiStreamFrame(bytearray(), [], [], [], [])
                    frame.keep_ok = True
                frame.tdata.extend(int(bus.tdata.value).to_bytes(self.byte_lanes, "little"))
                if int(bus.tkeep.value) != KEEP_ALL:
                    frame.keep_ok = False
                if bus.tlast.value:
                    self.queue_occupancy_bytes += len(frame.tdata)
                    self.queue_occupancy_frames += 1
                    self.queue.put_nowait(frame)
                    self.active_event.set()
                    frame = None
            self.active = frame is not None
            paused = self.full() or pause_sample
            bus.tready.value = not paused
            if (not tvalid_sample or paused) and (pause_sample == bool(self.pause)):
                self.wake_event.clear()
                await wake_event


class OutputSink:
    """Collects m_axis packets as OutputPacket objects with their end cycles."""

    def __init__(self, dut, env, seed=0):
        self.env = env
        self.sink = _BeatSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk, dut.rst_n,
                              reset_active_level=False)
        self.rng = random.Random(seed)
        self.fraction = 0.0
        self.held = False
        self.packets = []
        self.task = cocotb.start_soon(self._collect())

    async def _collect(self):
        while True:
            frame = await self.sink.recv(compact=False)
            packet = OutputPacket(bytes(frame.tdata), frame.keep_ok)
            packet.cycle = self.env.cycle
            self.packets.append(packet)

    def set_backpressure(self, fraction):
        """Random tready low in this fraction of cycles, redrawn by the env."""
        self.fraction = fraction
        self.held = False
        if not fraction:
            self.sink.pause = False

    def hold(self, held):
        """Hold tready low (True), or release it with no backpressure (False)."""
        self.fraction = 0.0
        self.held = held
        self.sink.pause = held

    def draw(self):
        if self.fraction:
            self.sink.pause = self.rng.random() < self.fraction

    def clear(self):
        self.packets = []
