# ============================================================================
# hx_ports.py : raw signal access for the per-cycle port models
# ============================================================================

# The port models read and write through the simulator handle, because a
# LogicArray per signal and cycle costs more than the models themselves.
# Verilator has no X or Z to lose.

# GPI action that writes at once. A deposit is inertial in Verilator and
# lands only after the next evaluation, which would cost each falling edge a
# second evaluation of the model.
NO_DELAY = 3


class Input:
    """One signal that the testbench reads."""

    def __init__(self, signal):
        handle = signal._handle
        width = len(signal)
        if width > 32:
            text = handle.get_signal_val_binstr
            size = (width + 7) // 8
            self.read = lambda: int(text(), 2)
            self.read_bytes = lambda: int(text(), 2).to_bytes(size, "little")
        elif width == 1:
            self.read = handle.get_signal_val_long
        else:
            number = handle.get_signal_val_long
            mask = (1 << width) - 1
            self.read = lambda: number() & mask


class Output:
    """One signal that the testbench drives; a write that changes nothing is skipped."""

    def __init__(self, signal):
        handle = signal._handle
        width = len(signal)
        self.value = None
        if width > 32:
            text = handle.set_signal_val_binstr
            layout = f"0{width}b"
            self._put = lambda value: text(NO_DELAY, format(value, layout))
        else:
            number = handle.set_signal_val_int
            self._put = lambda value: number(NO_DELAY, value)

    def set(self, value):
        if value != self.value:
            self.value = value
            self._put(value)

    def set_bytes(self, data):
        self.set(int.from_bytes(data, "little"))
