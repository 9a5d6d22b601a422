# ============================================================================
# hx_source.py : input packet driver with cycle stamps
# ============================================================================

from collections import deque

from hx_packets import input_packet
from hx_ports import Output


class PacketSource:
    """Drives s_axis one beat per cycle and stamps each packet's beats.

    Every queued packet may carry a cycle before which its first beat is not
    driven. Cycle numbers are the env's edge count, so a stamp is the edge
    at which the beat was taken.
    """

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.tdata = Output(dut.s_axis_tdata)
        self.tkeep = Output(dut.s_axis_tkeep)
        self.tlast = Output(dut.s_axis_tlast)
        self.tvalid = Output(dut.s_axis_tvalid)
        self.queue = deque()
        self.current = None
        self.index = 0
        self.sent = []
        self.stall_cycles = 0
        self.beats = 0
        self.idle()

    def idle(self):
        self.tvalid.set(0)
        self.tlast.set(0)
        self.tkeep.set(0)
        self.tdata.set(0)

    def send(self, packet, not_before=0):
        """Queue an hx_model InPacket; its start and end are filled when it is sent."""
        beats = input_packet(packet.antenna, packet.group, packet.t, packet.samples,
                             packet.bits, **packet.builder_args())
        self.queue.append((not_before, beats, packet))

    def send_raw(self, beats, packet=None, not_before=0):
        self.queue.append((not_before, beats, packet))

    def flush(self):
        """Forget queued packets and any packet in progress (used at reset)."""
        self.queue.clear()
        self.current = None
        self.index = 0
        self.dut_valid = False
        self.idle()

    @property
    def busy(self):
        return bool(self.queue) or self.current is not None

    def step(self, cycle, in_reset, ready):
        if self.current is not None and self.dut_valid:
            if ready:
                not_before, beats, packet = self.current
                self.beats += 1
                if packet is not None:
                    if self.index == 0:
                        packet.start = cycle
                    if self.index == len(beats) - 1:
                        packet.end = cycle
                self.index += 1
                if self.index == len(beats):
                    self.sent.append(packet)
                    self.current = None
                    self.index = 0
            elif not in_reset:
                self.stall_cycles += 1

        if self.current is None and self.queue and self.queue[0][0] <= cycle:
            self.current = self.queue.popleft()
            self.index = 0
        if self.current is not None:
            data, keep, last = self.current[1][self.index]
            self.tdata.set(data)
            self.tkeep.set(keep)
            self.tlast.set(last)
            self.tvalid.set(1)
            self.dut_valid = True
        elif self.dut_valid:
            self.tvalid.set(0)
            self.dut_valid = False

    dut_valid = False
