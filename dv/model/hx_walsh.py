# ============================================================================
# hx_walsh.py : Walsh signs, blanking and weight factor
# ============================================================================

import numpy as np

from hx_packets import DEFS

STEPS = DEFS["HX_WALSH_STEPS"]
MAX_STEP = DEFS["HX_WALSH_MAX_STEP"]
PHASE_MASK = (1 << DEFS["HX_WALSH_PHASE_W"]) - 1
TIMES = DEFS["HX_TIMES_PER_FRAME"]
T_MASK = (1 << DEFS["HX_T_W"]) - 1
WEIGHT_PER_FRAME = DEFS["HX_WEIGHT_PER_FRAME"]


# ----------------------------------------------------------------------------
# Sign table
# ----------------------------------------------------------------------------
def sylvester(order):
    """Hadamard matrix of a power-of-two order in Sylvester (natural) order."""
    matrix = np.ones((1, 1), dtype=np.int64)
    kernel = np.array([[1, 1], [1, -1]], dtype=np.int64)
    while matrix.shape[0] < order:
        matrix = np.kron(kernel, matrix)
    assert matrix.shape == (order, order)
    return matrix


# Row m, column s holds w_m(s)
SIGNS = sylvester(STEPS)
SIGNS.setflags(write=False)


def parity_sign(function, step):
    """w_m(s) by the rule of the specification: -1 when m AND s has odd parity."""
    return -1 if bin(function & step).count("1") % 2 else 1


# ----------------------------------------------------------------------------
# Timing of one frame
# ----------------------------------------------------------------------------
def phases(t, offset):
    """Phase of every time sample k of frame t."""
    base = ((t & T_MASK) * TIMES + (offset & PHASE_MASK)) & PHASE_MASK
    return (base + np.arange(TIMES, dtype=np.int64)) & PHASE_MASK


def steps(t, offset, step):
    return (phases(t, offset) >> step) % STEPS


def blanked(t, offset, step, blank):
    """True for the time samples of frame t that fall in the first B spectra of a step."""
    return (phases(t, offset) & ((1 << step) - 1)) < blank


def weight_factor(enable, step, blank):
    """Samples per frame that are not blanked, 4 channels of 256 less the blanked spectra."""
    if not enable:
        return WEIGHT_PER_FRAME
    return WEIGHT_PER_FRAME - (blank << (10 - step))


def legal(enable, step, blank):
    """Rule 7 of the commit table: only checked while the enable is set."""
    return not enable or (step <= MAX_STEP and blank < (1 << step))


# ----------------------------------------------------------------------------
# Demodulation
# ----------------------------------------------------------------------------
def antenna_signs(indices, t, offset, step):
    """Sign of every antenna at every time sample of frame t, as (antenna, time)."""
    functions = np.asarray(indices, dtype=np.int64)
    return SIGNS[functions[:, None], steps(t, offset, step)[None, :]]


def demodulate(samples, indices, t, enable, step, blank, offset):
    """Samples (antenna, channel, time, pol, re/im) as the engines take them.

    Every sample is multiplied by its antenna's sign and blanked spectra are
    zeroed. With the enable clear the samples are returned unchanged.
    """
    x = np.asarray(samples, dtype=np.int64)
    if not enable:
        return x
    factor = antenna_signs(indices, t, offset, step) * ~blanked(t, offset, step, blank)[None, :]
    return x * factor[:, None, :, None, None]
