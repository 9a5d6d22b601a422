# ============================================================================
# hx_sink.py : output stream sink with backpressure and packet parser
# ============================================================================

import random

import cocotb
from cocotbext.axi import AxiStreamBus, AxiStreamSink

from hx_memory import random_pauses
from hx_packets import OutputPacket


class OutputSink:
    """Collects m_axis packets as OutputPacket objects with their end cycles."""

    def __init__(self, dut, env, seed=0):
        self.env = env
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.rng = random.Random(seed)
        self.packets = []
        self.task = cocotb.start_soon(self._collect())

    async def _collect(self):
        while True:
            frame = await self.sink.recv(compact=False)
            keep_ok = all(k == 1 for k in frame.tkeep)
            packet = OutputPacket(bytes(frame.tdata), keep_ok)
            packet.cycle = self.env.cycle
            self.packets.append(packet)

    def set_backpressure(self, fraction):
        if fraction:
            self.sink.set_pause_generator(random_pauses(random.Random(self.rng.random()), fraction))
        else:
            self.sink.clear_pause_generator()
            self.sink.pause = False

    def hold(self, held):
        """Hold tready low (True) or let it follow no pause pattern (False)."""
        self.sink.clear_pause_generator()
        self.sink.pause = held

    def clear(self):
        self.packets = []
