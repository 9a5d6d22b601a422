# ============================================================================
# unit_ports.py : named port access for the unit testbenches
# ============================================================================

import sys
from pathlib import Path

TB = Path(__file__).resolve().parents[1] / "tb"
if str(TB) not in sys.path:
    sys.path.insert(0, str(TB))

from cocotb.triggers import Event  # noqa: E402
from hx_ports import Input  # noqa: E402


class NamedPorts:
    """Ports of a unit read and written by name, without a LogicArray per cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.readers = {}
        self.driven = {}

    def read(self, name):
        reader = self.readers.get(name)
        if reader is None:
            reader = self.readers[name] = Input(getattr(self.dut, name)).read
        return reader()

    def drive(self, name, value):
        """Write an input, skipping a write of the value it already holds."""
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value


class Waiters:
    """Conditions that coroutines wait on, checked by the bench's cycle loop.

    The loop calls wake() once per cycle, after the state behind the conditions
    has been updated, and each event is set at the first call at which its
    condition holds.
    """

    def __init__(self):
        self.pending = []

    def __bool__(self):
        return bool(self.pending)

    def add(self, condition):
        """Return an event that wake() sets once condition holds."""
        event = Event()
        self.pending.append((condition, event))
        return event

    def wake(self):
        pending, self.pending = self.pending, []
        for condition, event in pending:
            if condition():
                event.set()
            else:
                self.pending.append((condition, event))
