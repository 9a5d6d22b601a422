# ============================================================================
# unit_ports.py : named port access for the unit testbenches
# ============================================================================

import sys
from pathlib import Path

TB = Path(__file__).resolve().parents[1] / "tb"
if str(TB) not in sys.path:
    sys.path.insert(0, str(TB))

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
