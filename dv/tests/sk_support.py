# ============================================================================
# sk_support.py : spectral-kurtosis payloads and windows
# ============================================================================

import sys
from bisect import bisect_left, bisect_right
from fractions import Fraction
from pathlib import Path

import numpy as np

MODEL = Path(__file__).resolve().parents[1] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from hx_model import CHANNELS, POLS, SK_SHIFT, SK_THRESH_MAX, TIMES, sk_sums  # noqa: E402

LIMIT = {4: 8, 8: 128}
SHAPE = (CHANNELS, TIMES, POLS, 2)
Q_ONE = 1 << 12
SEARCH_TRIES = 40_000
MAX_STEP_BITS = 12
TAIL_SAMPLES = 16
ADJUST_SAMPLES = 64


# ----------------------------------------------------------------------------
# Whole payloads
# ----------------------------------------------------------------------------
def clip(values, bits):
    return np.clip(np.rint(values), -LIMIT[bits], LIMIT[bits] - 1).astype(np.int64)


def gaussian(rng, bits, sigma):
    """Quantized complex Gaussian noise, sigma per component."""
    return clip(rng.normal(0.0, sigma, size=SHAPE), bits)


def uniform(rng, bits):
    return rng.integers(-LIMIT[bits], LIMIT[bits], size=SHAPE, dtype=np.int64)


def tone(bits, re=None, im=0):
    """Sample (re, im) turned by 90 degrees at every time, so K = 1 exactly."""
    re = LIMIT[bits] - 1 if re is None else re
    turns = [(re, im), (-im, re), (-re, -im), (im, -re)]
    for a, b in turns:
        assert -LIMIT[bits] <= a < LIMIT[bits] and -LIMIT[bits] <= b < LIMIT[bits], (re, im)
    samples = np.zeros(SHAPE, dtype=np.int64)
    for time in range(TIMES):
        samples[:, time, :] = turns[time % 4]
    return samples


def burst(rng, bits, sigma=1.0, count=2):
    """Weak noise with count samples per pair at the negative limit, for a large K."""
    samples = gaussian(rng, bits, sigma)
    for channel in range(CHANNELS):
        for pol in range(POLS):
            for time in rng.choice(TIMES, size=count, replace=False):
                samples[channel, time, pol] = (-LIMIT[bits], -LIMIT[bits])
    return samples


def extreme(bits):
    """Every component at -8 or -128: constant power, K = 1."""
    return np.full(SHAPE, -LIMIT[bits], dtype=np.int64)


def zeros():
    return np.zeros(SHAPE, dtype=np.int64)


def single(bits, channel=0, time=0, pol=0, value=None):
    """One nonzero sample; every other pair has S1 = 0."""
    samples = zeros()
    samples[channel, time, pol] = (-LIMIT[bits], -LIMIT[bits]) if value is None else value
    return samples


# ----------------------------------------------------------------------------
# One channel and polarization
# ----------------------------------------------------------------------------
def pair_of(samples, channel, pol):
    return np.array(samples[channel, :, pol], dtype=np.int64)


def place(samples, channel, pol, pair):
    """Copy of samples with pair (256 x re/im) at channel and polarization."""
    out = np.array(samples, dtype=np.int64)
    out[channel, :, pol] = pair
    return out


def pair_sums(pair):
    power = [int(re) * int(re) + int(im) * int(im) for re, im in np.asarray(pair)]
    return sum(power), sum(p * p for p in power)


def pair_k(pair):
    """K = 256 * S2 / S1^2 as a fraction (None for S1 = 0)."""
    s1, s2 = pair_sums(pair)
    return None if s1 == 0 else Fraction(TIMES * s2, s1 * s1)


def edge_value(pair):
    """The threshold that puts 2^20 * S2 exactly on it times S1^2, or None."""
    s1, s2 = pair_sums(pair)
    if s1 == 0 or (s2 << SK_SHIFT) % (s1 * s1):
        return None
    value = (s2 << SK_SHIFT) // (s1 * s1)
    return value if value <= SK_THRESH_MAX else None


def edge_windows(value):
    """(name, lower, upper) on the edge at value and one step either side of each bound."""
    windows = [
        ("lower on edge", value, SK_THRESH_MAX),
        ("lower one step inside", value - 1, SK_THRESH_MAX),
        ("lower one step outside", value + 1, SK_THRESH_MAX),
        ("upper on edge", 0, value),
        ("upper one step inside", 0, value + 1),
        ("upper one step outside", 0, value - 1),
    ]
    return [(name, lower, upper) for name, lower, upper in windows if 0 <= lower and upper <= SK_THRESH_MAX]


class Powers:
    """Powers re^2 + im^2 that one sample of a width can take, with a sample for each."""

    def __init__(self, bits):
        self.bits = bits
        span = range(-LIMIT[bits], LIMIT[bits])
        self.sample = {}
        for re in span:
            for im in span:
                self.sample.setdefault(re * re + im * im, []).append((re, im))
        self.values = sorted(self.sample)
        self.allowed = set(self.values)
        self.index = {value: index for index, value in enumerate(self.values)}

    def below(self, value):
        index = bisect_right(self.values, value) - 1
        return self.values[index]

    def next_up(self, value):
        index = bisect_right(self.values, value)
        return self.values[index] if index < len(self.values) else None

    def next_down(self, value):
        index = bisect_left(self.values, value) - 1
        return self.values[index] if index >= 0 else None

    def pair(self, powers, rng):
        """Samples in a random order for a list of powers."""
        chosen = [self.sample[p][rng.integers(len(self.sample[p]))] for p in powers]
        order = rng.permutation(len(chosen))
        return np.array([chosen[i] for i in order], dtype=np.int64)


def _powers_with_sum(table, count, total):
    """count allowed powers that add up to total, or None.

    The last TAIL_SAMPLES take 0, 1 or 2 each, so they can absorb any small
    remainder that the gaps between allowed powers leave.
    """
    head = count - TAIL_SAMPLES
    remaining = total - TAIL_SAMPLES
    powers = []
    for slot in range(head):
        value = table.below(max(remaining, 0) // (head - slot))
        powers.append(value)
        remaining -= value
    remaining += TAIL_SAMPLES
    if not 0 <= remaining <= 2 * TAIL_SAMPLES:
        return None
    twos = remaining - TAIL_SAMPLES if remaining > TAIL_SAMPLES else 0
    ones = remaining - 2 * twos
    return powers + [2] * twos + [1] * ones + [0] * (TAIL_SAMPLES - twos - ones)


def _coarse(table, count, total, target, slack, rng):
    """count powers adding up to total whose squares add up to within slack of target."""
    powers = _powers_with_sum(table, count, total)
    if powers is None:
        return None, None
    error = target - sum(p * p for p in powers)
    for _ in range(SEARCH_TRIES):
        if abs(error) <= slack:
            return powers, error
        i, j = (int(v) for v in rng.integers(count, size=2))
        if i == j:
            continue

        # Raise the larger of the two to spread the powers, the smaller to even them
        if (error > 0) == (powers[i] < powers[j]):
            i, j = j, i
        index = table.index[powers[i]] + (1 << int(rng.integers(MAX_STEP_BITS)))
        if index >= len(table.values):
            continue
        up = table.values[index]
        down = powers[j] - (up - powers[i])
        if down < 0 or down not in table.allowed:
            continue
        gain = up * up + down * down - powers[i] ** 2 - powers[j] ** 2
        if abs(error - gain) < abs(error):
            powers[i], powers[j] = up, down
            error -= gain
    return None, None


def _exact(table, total, target, rng):
    """256 powers with the given sums, or None.

    Couples of samples at powers (1, 1) or (2, 0) have the same sum and
    squares differing by 2, so they take up the last error of the coarse part.
    """
    couples = ADJUST_SAMPLES // 2
    middle = couples // 2
    rest = total - ADJUST_SAMPLES
    if rest <= 0:
        return None
    powers, error = _coarse(table, TIMES - ADJUST_SAMPLES, rest, target - ADJUST_SAMPLES - 2 * middle,
                            2 * middle, rng)
    if powers is None:
        return None
    spread = middle + error // 2
    return powers + [2, 0] * spread + [1, 1] * (couples - spread)


def edge_pair(bits, threshold, rng, shift=None):
    """Pair with 2^20 * S2 == threshold * S1^2 and S1 = 2^shift, the largest that fits if not given.

    Raises ValueError when no such set was found.
    """
    table = Powers(bits)
    biggest = table.values[-1]
    shifts = [shift] if shift is not None else range((TIMES * biggest).bit_length() - 1, 0, -1)
    for k in shifts:
        total = 1 << k
        scaled = threshold << (2 * k)
        if scaled % (1 << SK_SHIFT):
            continue
        target = scaled >> SK_SHIFT
        coarse = TIMES - ADJUST_SAMPLES
        rest = total - ADJUST_SAMPLES
        if target % 2 or rest <= 0 or target - 2 * ADJUST_SAMPLES < rest * rest // coarse + 1:
            continue
        if target > rest * biggest:
            continue
        powers = _exact(table, total, target, rng)
        if powers is not None:
            pair = table.pair(powers, rng)
            assert edge_value(pair) == threshold
            return pair
    raise ValueError(f"no {bits}-bit set on the edge {threshold:#06x}")


def nudged_pair(bits, pair, rng, up=True):
    """Pair with the same S1 and S2 moved by the least step (2) up or down, or None."""
    table = Powers(bits)
    powers = [int(re) * int(re) + int(im) * int(im) for re, im in pair]
    for i in rng.permutation(TIMES):
        for j in rng.permutation(TIMES):
            if i == j:
                continue
            wanted = powers[i] == powers[j] if up else powers[j] == powers[i] + 2
            if not wanted:
                continue
            raised, lowered = powers[i] + 1, powers[j] - 1
            if raised in table.allowed and lowered in table.allowed:
                moved = list(powers)
                moved[i], moved[j] = raised, lowered
                new = np.array(pair, dtype=np.int64)
                for index in (i, j):
                    new[index] = table.sample[moved[index]][0]
                return new
    return None


# ----------------------------------------------------------------------------
# Windows
# ----------------------------------------------------------------------------
def k_range(payloads):
    """Smallest and largest K of every pair of the payloads, as fractions."""
    ratios = []
    for samples in payloads:
        s1, s2 = sk_sums(samples)
        for total, square in zip(s1.ravel().tolist(), s2.ravel().tolist()):
            if total == 0:
                raise ValueError("a pair with S1 = 0 fails every window")
            ratios.append(Fraction(TIMES * square, total * total))
    return min(ratios), max(ratios)


def passing_window(payloads, margin=0.25):
    """(lower, upper) that passes every pair of the payloads with margin in K on each side."""
    low, high = k_range(payloads)
    lower = int((low - Fraction(margin)) * Q_ONE)
    upper = -int(-(high + Fraction(margin)) * Q_ONE)
    if lower < 0 or upper > SK_THRESH_MAX:
        raise ValueError(f"K from {float(low):.3f} to {float(high):.3f} leaves no margin of {margin}")
    return lower, upper


# ----------------------------------------------------------------------------
# Frames
# ----------------------------------------------------------------------------
def noise_inside(rng, bits, sigma, window, tries=100):
    """Gaussian payload redrawn until every pair passes window (lower, upper)."""
    lower, upper = window
    for _ in range(tries):
        samples = gaussian(rng, bits, sigma)
        s1, s2 = sk_sums(samples)
        if all(total and lower * total * total <= (square << SK_SHIFT) <= upper * total * total
               for total, square in zip(s1.ravel().tolist(), s2.ravel().tolist())):
            return samples
    raise ValueError(f"no {bits}-bit noise of sigma {sigma} inside {window} in {tries} draws")


def flagged_frame(rng, antennas, bits, sigma, window, flags=None):
    """(antenna, channel, time, pol, re/im) noise inside window, with chosen pairs replaced.

    flags maps an antenna to a list of (channel, pol, kind), kind "tone" or
    "burst" or a 256 x re/im pair of its own.
    """
    frame = np.stack([noise_inside(rng, bits, sigma, window) for _ in range(antennas)])
    for antenna, pairs in (flags or {}).items():
        for channel, pol, kind in pairs:
            if isinstance(kind, str):
                source = tone(bits, 3, -2) if kind == "tone" else burst(rng, bits)
                kind = pair_of(source, 0, 0)
            frame[antenna] = place(frame[antenna], channel, pol, kind)
    return frame
