# ============================================================================
# hx_tpg_model.py : reference of the test pattern source
# ============================================================================

from dataclasses import dataclass

import numpy as np

from hx_model import CHANNELS, POLS, TIMES, InPacket
from hx_packets import DEFS, PAYLOAD_BEATS
from hx_walsh import antenna_signs

LANES = 16
LANE_STEP = 0x9E37_79B9
WORD_MASK = 0xFFFF_FFFF
START_DELAY = 4

# TPG_CTRL fields
CTRL_ENABLE = 1 << 0
CTRL_PATTERN = 1 << 1
CTRL_WIDTH = 1 << 2
CTRL_GROUPS_LSB = 16

PATTERN_COMMON = 0
PATTERN_INDEPENDENT = 1

REGISTERS = {
    "TPG_CTRL":   0x050,
    "TPG_PERIOD": 0x054,
    "TPG_SEED":   0x058,
    "TPG_T0":     0x05C,
    "TPG_ANT_LO": 0x060,
    "TPG_ANT_HI": 0x064,
}


# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
@dataclass
class TpgSettings:
    """Static pattern settings as written to the TPG_* registers."""
    enable: bool = True
    pattern: int = PATTERN_COMMON
    bits: int = 4
    groups: int = 1
    period: int = 12_288
    seed: int = 0x1234_5678
    t0: int = 0
    antennas: int = 0

    def ctrl(self):
        return ((CTRL_ENABLE if self.enable else 0) | (CTRL_PATTERN if self.pattern else 0)
                | (CTRL_WIDTH if self.bits == 8 else 0) | (self.groups << CTRL_GROUPS_LSB))

    def register_values(self, num_ant):
        values = {
            "TPG_CTRL": self.ctrl(),
            "TPG_PERIOD": self.period,
            "TPG_SEED": self.seed & WORD_MASK,
            "TPG_T0": self.t0 & WORD_MASK,
            "TPG_ANT_LO": self.antennas & WORD_MASK,
        }
        if num_ant > 32:
            values["TPG_ANT_HI"] = (self.antennas >> 32) & WORD_MASK
        return values


def reset_values(num_ant):
    """Register contents after reset."""
    return {
        "TPG_CTRL": 0x0001_0000,
        "TPG_PERIOD": 12_288,
        "TPG_SEED": 0x1234_5678,
        "TPG_T0": 0,
        "TPG_ANT_LO": WORD_MASK,
        "TPG_ANT_HI": WORD_MASK if num_ant > 32 else 0,
    }


# ----------------------------------------------------------------------------
# Payload
# ----------------------------------------------------------------------------
def lane_starts(seed, t, group, antenna, pattern):
    antenna_term = (antenna << 8) if pattern else 0
    return [((seed ^ t ^ (group << 16) ^ antenna_term ^ (((j + 1) * LANE_STEP) & WORD_MASK)) | 1)
            & WORD_MASK for j in range(LANES)]


def xorshift(x):
    x ^= (x << 13) & WORD_MASK
    x ^= x >> 17
    x ^= (x << 5) & WORD_MASK
    return x


def payload_words(seed, t, group, antenna, pattern, bits):
    """Lane values of every payload beat as (beat, lane) uint32."""
    beats = PAYLOAD_BEATS[bits]
    lanes = np.array(lane_starts(seed, t, group, antenna, pattern), dtype=np.uint32)
    words = np.empty((beats, LANES), dtype=np.uint32)
    for beat in range(beats):
        words[beat] = lanes
        lanes = lanes ^ (lanes << np.uint32(13))
        lanes = lanes ^ (lanes >> np.uint32(17))
        lanes = lanes ^ (lanes << np.uint32(5))
    return words


def payload_raw(seed, t, group, antenna, pattern, bits):
    """Payload bytes as the lanes give them, before clamping and rotation."""
    return payload_words(seed, t, group, antenna, pattern, bits).astype("<u4").tobytes()


def raw_samples(raw, bits):
    """Bytes in the order of interface section 3.2 to (channel, time, pol, re/im)."""
    data = np.frombuffer(raw, dtype=np.uint8).astype(np.int64)
    if bits == 4:
        data = data.reshape(CHANNELS, TIMES, POLS)
        real = data >> 4
        imag = data & 0xF
        samples = np.stack([real, imag], axis=-1)
        return np.where(samples > 7, samples - 16, samples)
    data = data.reshape(CHANNELS, TIMES, POLS, 2)
    return np.where(data > 127, data - 256, data)


def clamp(samples, bits):
    limit = 1 << (bits - 1)
    return np.where(samples == -limit, -limit + 1, samples)


def rotate(samples, quarter_turns):
    """Multiply by j^quarter_turns."""
    real = samples[..., 0]
    imag = samples[..., 1]
    turns = quarter_turns % 4
    if turns == 0:
        pair = (real, imag)
    elif turns == 1:
        pair = (-imag, real)
    elif turns == 2:
        pair = (-real, -imag)
    else:
        pair = (imag, -real)
    return np.stack(pair, axis=-1)


def modulate(samples, t, antenna, walsh):
    """Samples of antenna a in frame t times its Walsh sign at each time, both parts and polarizations.

    walsh is the configuration that the last START applied. Blanked spectra
    are sent as they are.
    """
    if walsh is None or not walsh.walsh_enable:
        return samples
    index = walsh.walsh_index[antenna] if walsh.walsh_index is not None else 0
    signs = antenna_signs([index], t & WORD_MASK, walsh.walsh_offset, walsh.walsh_step)[0]
    return samples * signs[None, :, None, None]


def packet_samples(settings, t, group, antenna, walsh=None):
    """Samples of pattern packet (t, g, a) as (channel, time, pol, re/im).

    walsh is the configuration of the last START, whose Walsh values
    modulate the pattern when their enable is set.
    """
    raw = payload_raw(settings.seed, t & WORD_MASK, group, antenna, settings.pattern, settings.bits)
    samples = clamp(raw_samples(raw, settings.bits), settings.bits)
    if settings.pattern == PATTERN_COMMON:
        samples = rotate(samples, antenna)
    return modulate(samples, t, antenna, walsh)


# ----------------------------------------------------------------------------
# Schedule
# ----------------------------------------------------------------------------
class PatternSchedule:
    """Packets of pattern frames 0 to count-1, stamped with their cycles.

    first_cycle is the cycle of frame 0's first header beat. A packet is one
    header beat and its payload back to back, and a frame starts one period
    after the previous one or right after its last beat, whichever is later.
    walsh is the configuration of the START, for the modulation.
    """

    def __init__(self, settings, build, first_cycle, count, walsh=None):
        self.settings = settings
        self.build = build
        self.packets = []
        self.frame_starts = []
        self.frame_ends = []
        beats = PAYLOAD_BEATS[settings.bits]
        senders = [a for a in range(build.num_ant) if (settings.antennas >> a) & 1]
        start = first_cycle
        for frame in range(count):
            t = (settings.t0 + frame) & WORD_MASK
            cycle = start
            for group in range(settings.groups):
                for antenna in senders:
                    samples = packet_samples(settings, t, group, antenna, walsh)
                    packet = InPacket(antenna, group, t, samples, settings.bits)
                    packet.start = cycle
                    packet.end = cycle + beats
                    self.packets.append(packet)
                    cycle += beats + 1
            self.frame_starts.append(start)
            self.frame_ends.append(cycle - 1)
            start = max(start + settings.period, cycle)
        self.next_start = start

    @property
    def packets_per_frame(self):
        return len(self.packets) // max(1, len(self.frame_starts))

    def quiet_point(self, frame):
        """Middle of the idle cycles after frame's last beat."""
        following = self.frame_starts[frame + 1] if frame + 1 < len(self.frame_starts) else self.next_start
        return (self.frame_ends[frame] + following) // 2

    def gap(self, frame):
        following = self.frame_starts[frame + 1] if frame + 1 < len(self.frame_starts) else self.next_start
        return following - self.frame_ends[frame] - 1


# ----------------------------------------------------------------------------
# Known correlation of the common pattern
# ----------------------------------------------------------------------------
def signal_matrix_from_words(build, mode, words):
    """Data packet words to the full (channel, signal, signal) matrix, re and im."""
    dim = DEFS["HX_TILE_DIM"]
    signals = build.signals
    cells = words.reshape(-1, CHANNELS, dim, dim, 2)
    real = np.zeros((CHANNELS, signals, signals), dtype=np.int64)
    imag = np.zeros((CHANNELS, signals, signals), dtype=np.int64)
    filled = np.zeros((signals, signals), dtype=bool)
    for tile, (rows, cols) in enumerate(build.table(mode)):
        block = cells[tile]
        index = np.ix_(range(CHANNELS), rows, cols)
        transposed = np.ix_(range(CHANNELS), cols, rows)
        real[transposed] = block[..., 0].transpose(0, 2, 1)
        imag[transposed] = -block[..., 1].transpose(0, 2, 1)
        real[index] = block[..., 0]
        imag[index] = block[..., 1]
        filled[np.ix_(rows, cols)] = True
        filled[np.ix_(cols, rows)] = True
    return real, imag, filled


def rotation_errors(build, mode, words, present):
    """Check V(a,p; b,q) = j^((a-b) mod 4) C(p,q) over a received data payload.

    present lists the antennas that sent. The common correlation C is taken
    from the first present antenna, absent antennas must read zero, and C must
    have a nonzero autocorrelation so that the check cannot pass on zeros.
    """
    errors = []
    real, imag, filled = signal_matrix_from_words(build, mode, np.asarray(words, dtype=np.int64))
    if mode != DEFS["HX_MODE_FULL"]:
        raise ValueError("the rotation check needs the full-polarization tile table")
    if not filled.all():
        errors.append("tile table does not cover the signal matrix")
        return errors
    reference = present[0]
    ref_real = real[:, POLS * reference:POLS * reference + POLS, POLS * reference:POLS * reference + POLS]
    ref_imag = imag[:, POLS * reference:POLS * reference + POLS, POLS * reference:POLS * reference + POLS]
    autos = np.diagonal(ref_real, axis1=1, axis2=2)
    if not (autos > 0).all():
        errors.append(f"common autocorrelation not positive: {autos.tolist()}")
    if np.diagonal(ref_imag, axis1=1, axis2=2).any():
        errors.append("common autocorrelation has an imaginary part")
    common = np.stack([ref_real, ref_imag], axis=-1)
    absent = [a for a in range(build.num_ant) if a not in present]
    for a in absent:
        rows = slice(POLS * a, POLS * a + POLS)
        if real[:, rows, :].any() or imag[:, rows, :].any():
            errors.append(f"absent antenna {a} has nonzero products")
    bad = 0
    first = None
    for a in present:
        for b in present:
            expected = rotate(common, a - b)
            rows = slice(POLS * a, POLS * a + POLS)
            cols = slice(POLS * b, POLS * b + POLS)
            seen = np.stack([real[:, rows, cols], imag[:, rows, cols]], axis=-1)
            if not np.array_equal(seen, expected):
                bad += 1
                if first is None:
                    first = (a, b, seen[0].tolist(), expected[0].tolist())
    if bad:
        a, b, seen, expected = first
        errors.append(f"{bad} antenna pairs break the rotation rule, first ({a}, {b}): "
                      f"channel 0 seen {seen}, expected {expected}")
    return errors
