# ============================================================================
# hx_sink.py : output and beam stream sinks
# ============================================================================

import random

from hx_packets import KEEP_ALL, OutputPacket
from hx_ports import Input, Output


class OutputSink:
    """Collects m_axis packets as OutputPacket objects with their end cycles."""

    def __init__(self, dut, env, seed=0):
        self.env = env
        self.rng = random.Random(seed)
        self.fraction = 0.0
        self.held = False
        self.pause = False
        self.packets = []
        self.tvalid = Input(dut.m_axis_tvalid).read
        self.tdata = Input(dut.m_axis_tdata).read_bytes
        self.tkeep = Input(dut.m_axis_tkeep).read
        self.tlast = Input(dut.m_axis_tlast).read
        self.tready = Output(dut.m_axis_tready)
        self.tready.set(0)
        self.frame = bytearray()
        self.keep_ok = True

    def set_backpressure(self, fraction):
        """Random tready low in this fraction of cycles, redrawn by the env."""
        self.fraction = fraction
        self.held = False
        if not fraction:
            self.pause = False

    def hold(self, held):
        """Hold tready low (True), or release it with no backpressure (False)."""
        self.fraction = 0.0
        self.held = held
        self.pause = held

    def draw(self):
        if self.fraction:
            self.pause = self.rng.random() < self.fraction

    def clear(self):
        """Drop the packets and any partial packet (used at reset)."""
        self.packets = []
        self.frame = bytearray()
        self.keep_ok = True
        self.tready.set(0)

    def step(self, cycle, active):
        """Drive tready for edge cycle + 1 and take that edge's beat.

        m_axis is registered in the block, so the beat read here, half a
        cycle ahead, is the one sampled at that edge.
        """
        ready = int(active and not self.pause)
        self.tready.set(ready)
        if not ready or not self.tvalid():
            return
        self.frame += self.tdata()
        if self.tkeep() != KEEP_ALL:
            self.keep_ok = False
        if self.tlast():
            packet = OutputPacket(bytes(self.frame), self.keep_ok)
            packet.cycle = cycle + 1
            self.packets.append(packet)
            self.frame = bytearray()
            self.keep_ok = True


class BeamSink:
    """Collects m_axis_beam packets as lists of 512-bit beats and checks the stream rules."""

    def __init__(self, dut, env):
        self.env = env
        self.every = 1
        self.packets = []
        self.ends = []
        self.beats = []
        self.errors = []
        self.stalled = None
        self.tvalid = Input(dut.m_axis_beam_tvalid).read
        self.tdata = Input(dut.m_axis_beam_tdata).read
        self.tkeep = Input(dut.m_axis_beam_tkeep).read
        self.tlast = Input(dut.m_axis_beam_tlast).read
        self.tready = Output(dut.m_axis_beam_tready)
        self.tready.set(0)

    def ready_every(self, every):
        if every < 0:
            raise ValueError(f"beam tready one edge in {every}")
        self.every = every

    def clear(self):
        """Drop the packets and any partial packet (used at reset)."""
        self.packets = []
        self.ends = []
        self.beats = []
        self.stalled = None
        self.tready.set(0)

    def _error(self, text):
        if len(self.errors) < 50:
            self.errors.append(text)

    def step(self, cycle, active):
        """Drive tready for edge cycle + 1 and take or check that edge's beat."""
        if not active:
            self.stalled = None
            self.tready.set(0)
            return
        every = self.every
        ready = int(every > 0 and (cycle + 1) % every == 0)
        self.tready.set(ready)
        valid = self.tvalid()
        stalled = self.stalled
        if stalled is not None:
            if not valid:
                self._error(f"m_axis_beam_tvalid dropped before tready at edge {cycle + 1}")
            elif (self.tdata(), self.tkeep(), self.tlast()) != stalled:
                self._error(f"m_axis_beam beat changed while stalled at edge {cycle + 1}")
            self.stalled = None
        if not valid:
            return
        keep = self.tkeep()
        if keep != KEEP_ALL:
            self._error(f"m_axis_beam_tkeep 0x{keep:x} at edge {cycle + 1}")
        if not ready:
            self.stalled = (self.tdata(), keep, self.tlast())
            return
        self.beats.append(self.tdata())
        if self.tlast():
            self.packets.append(self.beats)
            self.ends.append(cycle + 1)
            self.beats = []
