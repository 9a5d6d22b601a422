# ============================================================================
# hx_model.py : transaction model of hx_xeng
# ============================================================================

from dataclasses import dataclass, field as dataclass_field

import numpy as np

from hx_packets import DEFS, KEEP_ALL, PAYLOAD_BEATS, PAYLOAD_BYTES, REG_DEFS, WIDTH_CODE, output_header
from hx_walsh import demodulate, weight_factor
from hx_walsh import legal as walsh_legal

T_MASK = (1 << DEFS["HX_T_W"]) - 1
HALF_RANGE = 1 << (DEFS["HX_T_W"] - 1)
LTA_MAX = (1 << (DEFS["HX_LTA_W"] - 1)) - 1
LTA_MIN = -LTA_MAX
SAT = DEFS["HX_SAT_VALUE"] - (1 << DEFS["HX_LTA_W"])
CHANNELS = DEFS["HX_CH_PER_FRAME"]
TIMES = DEFS["HX_TIMES_PER_FRAME"]
POLS = DEFS["HX_POLS"]
DIM = DEFS["HX_TILE_DIM"]
CELLS = DEFS["HX_CELLS_PER_TILE"]
WORD_BYTES = DEFS["HX_WORD_W"] // 8
UNIT_BYTES = DEFS["HX_UNIT_BYTES"]
CELLS_PER_BEAT = DEFS["HX_CELLS_PER_BEAT"]
WEIGHT_PER_FRAME = DEFS["HX_WEIGHT_PER_FRAME"]
BEAT_BYTES = DEFS["HX_BEAT_BYTES"]
BURST_BYTES = DEFS["HX_RMW_BURST_BEATS"] * BEAT_BYTES
ID_RMW = DEFS["HX_AXI_ID_RMW"]
ID_READOUT = DEFS["HX_AXI_ID_READOUT"]
SUBARRAYS = DEFS["HX_NUM_SUB"]
ANT_PER_BLOCK = DEFS["HX_ANT_PER_BLOCK"]
MAX_BLOCKS = DEFS["HX_MAX_BLOCKS"]
SQUARE = DEFS["HX_SQUARE_COUNTS"]
FULL = DEFS["HX_MODE_FULL"]
PARALLEL = DEFS["HX_MODE_PARALLEL"]
SK_SHIFT = DEFS["HX_SK_SHIFT"]
SK_PAIRS = DEFS["HX_SK_PAIRS"]
SK_THRESH_MAX = (1 << DEFS["HX_SK_THRESH_W"]) - 1
SK_WINDOW_RESET = (DEFS["HX_SK_LOWER_RESET"], DEFS["HX_SK_UPPER_RESET"])
SK_LATENCY = DEFS["HX_SK_LATENCY"]
BEAMS = DEFS["HX_NUM_BEAMS"]
BEAM_SHIFT_MASK = (1 << DEFS["HX_BEAM_SHIFT_W"]) - 1
ERROR_EVENTS = {"write": "MEM_WRITE_ERROR", "rmw": "MEM_RMW_ERROR", "readout": "MEM_READ_ERROR"}

EVENTS = [
    "PKT_ACCEPTED", "BAD_MAGIC", "BAD_VERSION", "BAD_WIDTH", "BAD_ANTENNA",
    "BAD_GROUP", "BAD_LENGTH", "BAD_KEEP", "TRUNCATED", "OVERLONG", "LATE",
    "DUPLICATE", "UNANCHORED", "DROPPED_PKT", "STOPPED_PKT", "FRAME_ACCEPTED",
    "FRAME_DROPPED", "FRAME_TIMEOUT", "FRAME_INCOMPLETE", "SATURATION",
    "INTEGRATION_SENT", "TOKEN_HELD", "EXT_DISCARDED", "MEM_WRITE_ERROR",
    "MEM_RMW_ERROR", "MEM_READ_ERROR", "COMMIT_REFUSED", "SK_FLAGGED",
]
assert all(DEFS[f"HX_EV_{name}"] == index for index, name in enumerate(EVENTS))


class Undetermined(Exception):
    """The specification leaves this outcome to the design's own timing."""


# ----------------------------------------------------------------------------
# Serial-number time
# ----------------------------------------------------------------------------
def later(t1, t0):
    return 0 < ((t1 - t0) & T_MASK) < HALF_RANGE


def key_later(k1, k0):
    return later(k1[0], k0[0]) or (k1[0] == k0[0] and k1[1] > k0[1])


def at_or_after(t, t0):
    return (t & T_MASK) == (t0 & T_MASK) or later(t, t0)


def commit_time(t_new, interval_old, interval_new):
    """First multiple of 2^max(n_old, n_new) later than t_new."""
    return commit_time_m(t_new, max(interval_old, interval_new))


def commit_time_m(t_new, shift):
    """First multiple of 2^m later than t_new."""
    return ((((t_new & T_MASK) >> shift) + 1) << shift) & T_MASK


def mask_blocks(mask):
    return [b for b in range(MAX_BLOCKS) if (mask >> b) & 1]


# ----------------------------------------------------------------------------
# Builds and tile tables
# ----------------------------------------------------------------------------
class Build:
    def __init__(self, name):
        self.name = name
        prefix = "HX_LARGE" if name == "large" else "HX_SMALL"
        self.num_ant = DEFS[f"{prefix}_NUM_ANT"]
        self.num_eng = DEFS[f"{prefix}_NUM_ENG"]
        self.signals = self.num_ant * POLS
        self.tiles = {DEFS["HX_MODE_FULL"]: DEFS[f"{prefix}_TILES_FULL"],
                      DEFS["HX_MODE_PARALLEL"]: DEFS[f"{prefix}_TILES_PAR"]}
        self.pairs = self.num_ant * (self.num_ant + 1) // 2
        self.all_antennas = (1 << self.num_ant) - 1
        self.num_blocks = self.num_ant // ANT_PER_BLOCK
        self.all_blocks = (1 << self.num_blocks) - 1
        self._tables = {mode: self._table(mode) for mode in self.tiles}
        self._tile_blocks = {mode: self._blocks_of(mode) for mode in self.tiles}
        for mode, count in self.tiles.items():
            assert len(self._tables[mode]) == count

    def _table(self, mode):
        tiles = []
        if mode == DEFS["HX_MODE_FULL"]:
            blocks = self.signals // DIM
            for rb in range(blocks):
                for cb in range(rb, blocks):
                    tiles.append((np.arange(DIM) + DIM * rb, np.arange(DIM) + DIM * cb))
        else:
            blocks = self.num_ant // DIM
            for pol in range(POLS):
                for rb in range(blocks):
                    for cb in range(rb, blocks):
                        rows = (np.arange(DIM) + DIM * rb) * POLS + pol
                        cols = (np.arange(DIM) + DIM * cb) * POLS + pol
                        tiles.append((rows, cols))
        return tiles

    def _blocks_of(self, mode):
        """Mask of the 8-antenna blocks that each tile of the table needs."""
        masks = []
        for rows, cols in self._tables[mode]:
            antennas = np.concatenate([rows, cols]) // POLS
            masks.append(sum(1 << int(b) for b in set(antennas // ANT_PER_BLOCK)))
        return masks

    def table(self, mode):
        return self._tables[mode]

    def member_tiles(self, mode, blocks):
        """Memory tile indices of the tiles whose blocks all lie in the mask, in table order."""
        return [k for k, need in enumerate(self._tile_blocks[mode]) if need & blocks == need]

    def block_pairs(self, blocks):
        """Block pairs (bi <= bj) of the mask in full-polarization tile order."""
        present = [b for b in mask_blocks(blocks) if b < self.num_blocks]
        return [(bi, bj) for bi in present for bj in present if bi <= bj]

    def diagonal_tiles(self, mode):
        return [k for k, (rows, cols) in enumerate(self._tables[mode]) if rows[0] == cols[0]]

    def group_bytes(self, mode):
        return self.tiles[mode] * CHANNELS * CELLS * WORD_BYTES

    def word_address(self, base, groups_tiles, group, tile, channel, row, col):
        return base + ((((group * groups_tiles + tile) * CHANNELS + channel) * CELLS)
                       + DIM * row + col) * WORD_BYTES


@dataclass
class Config:
    """Shadow or active configuration: CONFIG, antenna enables, SUB_CONFIG, SK and Walsh.

    interval is subarray 0's (the INTERVAL field of CONFIG and SUB_CONFIG[0]
    are one register). blocks holds the four block masks, None for the reset
    value (subarray 0 on every block of the build), and intervals those of
    subarrays 1 to 3. sk_enable holds SK_ENABLE (bit s for subarray s) and
    sk_windows the (lower, upper) thresholds of each subarray. walsh_index
    holds one Walsh index per antenna of the build, None for all zero.

    beam_enable and beam_shift are the BEAM_CTRL fields and beam_bank the
    weight bank in force. beam_swap is CTRL.SWAP of the START or COMMIT that
    applies these values, and the model keeps it clear in a configuration in
    force, whose bank already holds the swap.
    """
    mode: int = DEFS["HX_MODE_FULL"]
    bits: int = 4
    interval: int = 0
    groups: int = 1
    enable: int = 0
    blocks: tuple = None
    intervals: tuple = (0, 0, 0)
    sk_enable: int = 0
    sk_windows: tuple = (SK_WINDOW_RESET,) * SUBARRAYS
    walsh_enable: int = 0
    walsh_step: int = 0
    walsh_blank: int = 0
    walsh_offset: int = 0
    walsh_index: tuple = None
    beam_enable: int = 0
    beam_shift: tuple = (0,) * BEAMS
    beam_bank: int = 0
    beam_swap: int = 0

    @property
    def width_code(self):
        return WIDTH_CODE[self.bits]

    def register(self):
        return (self.mode | (self.width_code << 1) | (self.interval << 4) | (self.groups << 16))

    def masks(self, build):
        return tuple(self.blocks) if self.blocks is not None else (build.all_blocks, 0, 0, 0)

    def sub_interval(self, sub):
        return self.interval if sub == 0 else self.intervals[sub - 1]

    def sub_register(self, build, sub):
        return self.masks(build)[sub] | (self.sub_interval(sub) << 8)

    def same_global(self, other):
        return (self.mode, self.bits, self.groups) == (other.mode, other.bits, other.groups)

    @property
    def legal(self):
        intervals = (self.interval,) + tuple(self.intervals)
        return (1 <= self.groups <= DEFS["HX_MAX_GROUPS"]
                and all(n <= DEFS["HX_MAX_INTERVAL"] for n in intervals))

    def copy(self, **changes):
        values = dict(mode=self.mode, bits=self.bits, interval=self.interval, groups=self.groups,
                      enable=self.enable, blocks=self.blocks, intervals=tuple(self.intervals),
                      sk_enable=self.sk_enable, sk_windows=tuple(self.sk_windows),
                      walsh_enable=self.walsh_enable, walsh_step=self.walsh_step,
                      walsh_blank=self.walsh_blank, walsh_offset=self.walsh_offset,
                      walsh_index=None if self.walsh_index is None else tuple(self.walsh_index),
                      beam_enable=self.beam_enable, beam_shift=tuple(self.beam_shift),
                      beam_bank=self.beam_bank, beam_swap=self.beam_swap)
        values.update(changes)
        return Config(**values)

    # Walsh demodulation
    def walsh_indices(self, build):
        if self.walsh_index is None:
            return (0,) * build.num_ant
        assert len(self.walsh_index) == build.num_ant, "one Walsh index per antenna of the build"
        return tuple(int(index) for index in self.walsh_index)

    def walsh_fields(self):
        """The global Walsh fields (enable, step, blank, offset)."""
        return (self.walsh_enable, self.walsh_step, self.walsh_blank, self.walsh_offset)

    def walsh_at_reset(self):
        return not any(self.walsh_fields()) and not any(self.walsh_index or ())

    def walsh_ctrl_register(self):
        return ((self.walsh_enable << REG_DEFS["HX_WALSH_CTRL_ENABLE_LSB"])
                | (self.walsh_step << REG_DEFS["HX_WALSH_CTRL_STEP_LSB"])
                | (self.walsh_blank << REG_DEFS["HX_WALSH_CTRL_BLANK_LSB"]))

    def walsh_offset_register(self):
        return self.walsh_offset & ((1 << DEFS["HX_WALSH_OFFSET_W"]) - 1)

    def walsh_index_register(self, build, register):
        """WALSH_INDEX[register]: antenna 4i+j in bits 8j+6:8j, zero past the build's antennas."""
        indices = self.walsh_indices(build)
        value = 0
        for lane in range(4):
            antenna = 4 * register + lane
            if antenna < build.num_ant:
                value |= (indices[antenna] & ((1 << DEFS["HX_WALSH_INDEX_W"]) - 1)) << (8 * lane)
        return value

    def walsh_bus(self):
        """Global fields packed as tok_walsh and record_walsh carry them."""
        return ((self.walsh_enable << DEFS["HX_WALSH_ENABLE_LSB"])
                | (self.walsh_step << DEFS["HX_WALSH_STEP_LSB"])
                | (self.walsh_blank << DEFS["HX_WALSH_BLANK_LSB"])
                | (self.walsh_offset << DEFS["HX_WALSH_OFFSET_LSB"]))

    def walsh_weight(self):
        """K, the weight of one frame in which both antennas are present."""
        return weight_factor(self.walsh_enable, self.walsh_step, self.walsh_blank)

    def with_walsh(self, enable=None, step=None, blank=None, offset=None, index=None):
        """Copy with the given Walsh fields changed; index is a tuple per antenna."""
        return self.copy(walsh_enable=self.walsh_enable if enable is None else enable,
                         walsh_step=self.walsh_step if step is None else step,
                         walsh_blank=self.walsh_blank if blank is None else blank,
                         walsh_offset=self.walsh_offset if offset is None else offset,
                         walsh_index=self.walsh_index if index is None else tuple(index))

    # Spectral kurtosis
    def sk_enable_register(self):
        return self.sk_enable & ((1 << SUBARRAYS) - 1)

    def sk_window_register(self, sub):
        lower, upper = self.sk_windows[sub]
        return (lower << DEFS["HX_SK_LOWER_LSB"]) | (upper << DEFS["HX_SK_UPPER_LSB"])

    def sk_at_reset(self):
        """True when SK_ENABLE and every SK_WINDOW hold their reset values."""
        return self.sk_enable == 0 and tuple(self.sk_windows) == (SK_WINDOW_RESET,) * SUBARRAYS

    def with_sk(self, sub, enable, lower=None, upper=None):
        """Copy with subarray sub's SK enable and, where given, its thresholds."""
        windows = list(self.sk_windows)
        old_lower, old_upper = windows[sub]
        windows[sub] = (old_lower if lower is None else lower, old_upper if upper is None else upper)
        bit = 1 << sub
        enables = (self.sk_enable | bit) if enable else (self.sk_enable & ~bit)
        return self.copy(sk_enable=enables, sk_windows=tuple(windows))

    def sk_rule(self, build, antenna):
        """(subarray, lower, upper) that judge antenna's packets, or None when they pass unjudged."""
        block = antenna // ANT_PER_BLOCK
        for sub, mask in enumerate(self.masks(build)):
            if (mask >> block) & 1:
                if not (self.sk_enable >> sub) & 1:
                    return None
                lower, upper = self.sk_windows[sub]
                return sub, lower, upper
        return None

    # Tied-array beams
    def beam_ctrl_register(self):
        value = self.beam_enable & ((1 << BEAMS) - 1)
        for beam, shift in enumerate(self.beam_shift):
            value |= (shift & BEAM_SHIFT_MASK) << (DEFS["HX_BEAM_SHIFT_LSB"] + DEFS["HX_BEAM_SHIFT_W"] * beam)
        return value

    def active_beam_register(self):
        """ACTIVE_BEAM_CTRL: BEAM_CTRL fields with the bank in force."""
        return self.beam_ctrl_register() | (self.beam_bank << DEFS["HX_BEAM_BANK_LSB"])

    def beam_list(self):
        """Enabled beams in ascending order."""
        return [beam for beam in range(BEAMS) if (self.beam_enable >> beam) & 1]

    def with_beams(self, enable=None, shift=None, swap=None):
        """Copy with the given beam enables, shifts (one per beam) or swap bit."""
        return self.copy(beam_enable=self.beam_enable if enable is None else enable,
                         beam_shift=self.beam_shift if shift is None else tuple(int(s) for s in shift),
                         beam_swap=self.beam_swap if swap is None else int(swap))

    def with_subarray(self, build, sub, blocks, interval):
        """Copy with subarray sub set to blocks and interval."""
        masks = list(self.masks(build))
        masks[sub] = blocks
        if sub == 0:
            return self.copy(blocks=tuple(masks), interval=interval)
        intervals = list(self.intervals)
        intervals[sub - 1] = interval
        return self.copy(blocks=tuple(masks), intervals=tuple(intervals))


def named_set(bits):
    """Subarrays named by CTRL.SUBARRAYS; 0 names all four."""
    bits &= (1 << SUBARRAYS) - 1
    return frozenset(range(SUBARRAYS)) if not bits else frozenset(s for s in range(SUBARRAYS) if (bits >> s) & 1)


def merge_commit(build, in_force, shadow, named):
    """Configuration after a commit of shadow naming the subarrays in named."""
    merged = in_force
    for sub in range(SUBARRAYS):
        source = shadow if sub in named else in_force
        merged = merged.with_subarray(build, sub, source.masks(build)[sub], source.sub_interval(sub))
        lower, upper = source.sk_windows[sub]
        merged = merged.with_sk(sub, (source.sk_enable >> sub) & 1, lower, upper)
    return merged.copy(mode=shadow.mode, bits=shadow.bits, groups=shadow.groups, enable=shadow.enable,
                       walsh_enable=shadow.walsh_enable, walsh_step=shadow.walsh_step,
                       walsh_blank=shadow.walsh_blank, walsh_offset=shadow.walsh_offset,
                       walsh_index=shadow.walsh_index, beam_enable=shadow.beam_enable,
                       beam_shift=tuple(shadow.beam_shift), beam_bank=in_force.beam_bank ^ shadow.beam_swap,
                       beam_swap=0)


def mask_rules(build, mode, masks):
    """Rules 1 to 4 of the commit table broken by the masks R_s."""
    broken = []
    if any(masks[s] & masks[u] for s in range(SUBARRAYS) for u in range(s + 1, SUBARRAYS)):
        broken.append(1)
    if mode == PARALLEL:
        for mask in masks:
            for pair in range(MAX_BLOCKS // 2):
                if (mask >> (2 * pair)) & 0b11 in (0b01, 0b10):
                    broken.append(2)
                    break
            if 2 in broken:
                break
    if any(mask & ~build.all_blocks & 0xFF for mask in masks):
        broken.append(3)
    if not any(masks):
        broken.append(4)
    return broken


def walsh_step_illegal(config):
    """Rule 7: demodulation enabled with a step above 8 or a blank count of 2^STEP or more."""
    return not walsh_legal(config.walsh_enable, config.walsh_step, config.walsh_blank)


def start_rules(build, shadow):
    """Rules 1 to 4 and 7 that a START of shadow breaks."""
    broken = mask_rules(build, shadow.mode, shadow.masks(build))
    if walsh_step_illegal(shadow):
        broken.append(7)
    return broken


def commit_rules(build, in_force, shadow, named, tpg=False):
    """Rules 1 to 10 and 12 of the commit table that a COMMIT of shadow, naming named, breaks.

    tpg is TPG_CTRL.ENABLE at the COMMIT. Rule 11 is hx_ingest's and is
    decided in IngestModel.commit.
    """
    old = in_force.masks(build)
    new = [shadow.masks(build)[s] if s in named else old[s] for s in range(SUBARRAYS)]
    broken = mask_rules(build, shadow.mode, new)
    others = [s for s in range(SUBARRAYS) if s not in named and old[s]]
    if others and not shadow.same_global(in_force):
        broken.append(5)
    changed = (shadow.enable ^ in_force.enable) & build.all_antennas
    guarded = 0
    for sub in others:
        for block in mask_blocks(old[sub]):
            guarded |= ((1 << ANT_PER_BLOCK) - 1) << (ANT_PER_BLOCK * block)
    if changed & guarded:
        broken.append(6)

    # Walsh rules compare the fields as written, whether ENABLE is set or not
    if walsh_step_illegal(shadow):
        broken.append(7)
    globals_changed = shadow.walsh_fields() != in_force.walsh_fields()
    if others and globals_changed:
        broken.append(8)
    old_indices = in_force.walsh_indices(build)
    new_indices = shadow.walsh_indices(build)
    moved = [a for a in range(build.num_ant) if old_indices[a] != new_indices[a]]
    if any((guarded >> a) & 1 for a in moved):
        broken.append(9)
    if tpg and (globals_changed or moved):
        broken.append(10)
    beams_changed = shadow.beam_ctrl_register() != in_force.beam_ctrl_register()
    if others and (beams_changed or shadow.beam_swap):
        broken.append(12)
    return broken


def commit_shift(build, in_force, shadow, named):
    """m of the commit time: largest interval among the named subarrays with blocks, old and new."""
    intervals = [0]
    for sub in named:
        if in_force.masks(build)[sub]:
            intervals.append(in_force.sub_interval(sub))
        if shadow.masks(build)[sub]:
            intervals.append(shadow.sub_interval(sub))
    return max(intervals)


# ----------------------------------------------------------------------------
# Products of one frame
# ----------------------------------------------------------------------------
def signal_matrix(samples):
    """(antenna, channel, time, pol, re/im) to real and imaginary (signal, channel, time)."""
    x = np.asarray(samples, dtype=np.int64)
    x = x.transpose(0, 3, 1, 2, 4).reshape(-1, x.shape[1], x.shape[2], 2)
    return x[..., 0], x[..., 1]


def frame_products(build, mode, samples, mask, config=None, t=0):
    """Tile words of one frame as (tile, channel, cell, re/im), absent antennas flagged.

    With a config whose Walsh enable is set, the samples of frame t are
    demodulated first.
    """
    present = np.array([(mask >> a) & 1 for a in range(build.num_ant)], dtype=np.int64)
    if config is not None:
        samples = demodulate(samples, config.walsh_indices(build), t, *config.walsh_fields())
    x_re, x_im = signal_matrix(samples)
    signal_present = np.repeat(present, POLS)[:, None, None]
    x_re = x_re * signal_present
    x_im = x_im * signal_present
    v_re = np.einsum("ict,jct->cij", x_re, x_re) + np.einsum("ict,jct->cij", x_im, x_im)
    v_im = np.einsum("ict,jct->cij", x_im, x_re) - np.einsum("ict,jct->cij", x_re, x_im)
    words = []
    for rows, cols in build.table(mode):
        block = np.stack([v_re[:, rows][:, :, cols], v_im[:, rows][:, :, cols]], axis=-1)
        words.append(block.reshape(CHANNELS, CELLS, 2))
    return np.stack(words)


def pair_weights(build, mask, factor=WEIGHT_PER_FRAME):
    """Weight of every antenna pair of one frame as an antenna by antenna matrix.

    factor is K of the frame's configuration (1,024 without blanking).
    """
    present = np.array([(mask >> a) & 1 for a in range(build.num_ant)], dtype=np.int64)
    return np.outer(present, present) * factor


def square_weights(build, weights, blocks):
    """Weight packet payload: the 8 by 8 square of every block pair of the mask, row-major."""
    squares = []
    for bi, bj in build.block_pairs(blocks):
        rows = slice(ANT_PER_BLOCK * bi, ANT_PER_BLOCK * (bi + 1))
        cols = slice(ANT_PER_BLOCK * bj, ANT_PER_BLOCK * (bj + 1))
        squares.append(np.asarray(weights)[rows, cols].reshape(SQUARE))
    if not squares:
        return np.zeros(0, dtype=np.int64)
    return np.concatenate(squares)


# ----------------------------------------------------------------------------
# Spectral kurtosis
# ----------------------------------------------------------------------------
def sk_sums(samples):
    """S1 and S2 of one packet's samples (channel, time, pol, re/im) as (channel, pol) int64."""
    x = np.asarray(samples, dtype=np.int64)
    power = x[..., 0] * x[..., 0] + x[..., 1] * x[..., 1]
    return power.sum(axis=1), (power * power).sum(axis=1)


@dataclass
class SkVerdict:
    """Verdict of one packet; bit 2c+p of each vector names pair (c, p)."""
    passed: bool
    judged: bool
    low: int
    high: int
    zero: int
    s1: object = dataclass_field(default=None, repr=False)
    s2: object = dataclass_field(default=None, repr=False)

    @property
    def failed_pairs(self):
        return self.low | self.high | self.zero


def sk_verdict(samples, lower, upper, judged=True):
    """Compare every pair in Python integers, because the products reach 2^62 at 8 bits."""
    s1, s2 = sk_sums(samples)
    low = high = zero = 0
    for channel in range(CHANNELS):
        for pol in range(POLS):
            bit = 1 << (POLS * channel + pol)
            total = int(s1[channel, pol])
            scaled = int(s2[channel, pol]) << SK_SHIFT
            square = total * total
            if lower * square > scaled:
                low |= bit
            if scaled > upper * square:
                high |= bit
            if total == 0:
                zero |= bit
    passed = not judged or not (low | high | zero)
    return SkVerdict(passed, judged, low, high, zero, s1, s2)


@dataclass
class SkFlag:
    """One failed verdict: the cycle of its packet's last beat, antenna and frame key."""
    end: int
    antenna: int
    key: tuple
    verdict: SkVerdict = dataclass_field(repr=False)


def sk_status(flags, since=None):
    """SK_STATUS bits (antenna a in bit a) of the flags whose packet ended after since."""
    status = 0
    for flag in flags:
        if since is None or flag.end > since:
            status |= 1 << flag.antenna
    return status


# ----------------------------------------------------------------------------
# Ingest
# ----------------------------------------------------------------------------
@dataclass
class InPacket:
    """One input packet as sent, with the cycles of its first and last beats."""
    antenna: int
    group: int
    t: int
    samples: object = dataclass_field(default=None, repr=False)
    bits: int = 4
    magic: int = DEFS["HX_IN_MAGIC"]
    version: int = DEFS["HX_IN_VERSION"]
    width: int = None
    length: int = None
    header_keep: int = KEEP_ALL
    header_last: bool = False
    payload_keep: tuple = (None, KEEP_ALL)
    payload_beats: int = None
    extra_beats: int = 0
    start: int = None
    end: int = None
    outcome: str = None
    verdict: SkVerdict = None

    def __post_init__(self):
        if self.width is None:
            self.width = WIDTH_CODE[self.bits]
        if self.length is None:
            self.length = PAYLOAD_BYTES[self.bits]
        if self.payload_beats is None:
            self.payload_beats = PAYLOAD_BEATS[self.bits]

    def builder_args(self):
        args = {"magic": self.magic, "version": self.version, "width": self.width,
                "length": self.length, "header_keep": self.header_keep,
                "header_last": self.header_last, "payload_keep": self.payload_keep,
                "payload_beats": self.payload_beats, "extra_beats": self.extra_beats}
        return args


@dataclass
class Token:
    t: int
    group: int
    mask: int
    config: Config
    samples: object = dataclass_field(repr=False)
    stop: bool = False
    epoch: tuple = (0,) * SUBARRAYS
    arrival: int = None


@dataclass
class Entry:
    key: tuple
    opened: int
    dropped: bool
    bitmap: int = 0
    valid: int = 0
    closed: bool = False
    samples: dict = dataclass_field(default_factory=dict)
    config: Config = None
    epoch: tuple = (0,) * SUBARRAYS


@dataclass
class Commit:
    """One COMMIT write as the model resolved it."""
    cycle: int
    config: Config
    outcome: str
    named: frozenset = frozenset(range(SUBARRAYS))
    rules: tuple = ()
    config_error: bool = False
    t_new: int = None
    t_c: int = None
    done_cycle: int = None
    timed: int = None
    tpg: bool = False
    flags: tuple = None


class IngestModel:
    """Header checks, frame window, anchor and tokens, driven by cycle stamps.

    Timeouts are decided from the packet cycles. Any packet event closer than
    margin cycles to a timeout or a stop makes the outcome depend on the
    design's pipeline, and Undetermined is raised instead of a guess. The same
    margin applies between a COMMIT and a header that moves the newest t, and
    between a COMMIT and the token that completes a pending one.

    bitmap is a frame's arrival bitmap and valid its valid bitmap, which the
    token carries as its mask. bank is the weight bank in force in the values
    of the last accepted START or COMMIT, which a STOP does not undo. The SK
    verdict of an accepted packet is applied at its last beat. The design writes it HX_SK_LATENCY edges later
    and holds the frame's token until then, so tokens, masks and counts come
    out the same.
    """

    def __init__(self, build, close_timeout, ahead_limit, quorum, margin=64, dropped_keys=()):
        self.build = build
        self.close_timeout = close_timeout
        self.ahead_limit = ahead_limit
        self.quorum = quorum
        self.margin = margin
        self.dropped_keys = set(dropped_keys)
        self.counts = {name: 0 for name in EVENTS}
        self.closes = {"complete": 0, "timeout": 0, "forced": 0, "stop": 0}
        self.tokens = []
        self.running = False
        self.config = None
        self.window = []
        self.hwm = None
        self.anchor = None
        self.candidate_t = None
        self.candidates = set()
        self.now = 0
        self.epoch = (0,) * SUBARRAYS
        self.starts = []
        self.pending = None
        self.newest_t = None
        self.newest_cycle = None
        self.commits = []
        self.active = None
        self.previous = None
        self.newest_tc = None
        self.floor = None
        self.sk_flags = []
        self.commit_refused = False
        self.config_error = False
        self.bank = 0

    # Control
    def start(self, cycle, config):
        """START with the shadow values config; returns the outcome."""
        self.advance(cycle)
        if self.running:
            self.starts.append("ignored")
            return "ignored"
        broken = start_rules(self.build, config)
        if broken:
            self.counts["COMMIT_REFUSED"] += 1
            self.commit_refused = True
        if not config.legal:
            self.config_error = True
        if broken or not config.legal:
            self.starts.append("refused")
            return "refused"
        self.commit_refused = False
        self.config_error = False
        self._cancel(cycle)
        self.bank = self.bank ^ config.beam_swap
        config = config.copy(beam_bank=self.bank, beam_swap=0)
        self.running = True
        self.config = config
        self.active = config
        self.epoch = tuple(e ^ 1 for e in self.epoch)
        self.previous = None
        self.newest_tc = None
        self.floor = None
        self.newest_t = None
        self.newest_cycle = None
        self.hwm = None
        self.anchor = None
        self.candidate_t = None
        self.candidates = set()
        self.starts.append("started")
        return "started"

    def stop(self, cycle):
        self.advance(cycle)
        self._check_clear(cycle, "stop")
        self._cancel(cycle)
        for entry in list(self._ordered()):
            if not entry.closed:
                entry.closed = True
                self.closes["stop"] += 1
        self._emit()
        self.tokens.append(Token(0, 0, 0, self.config, None, stop=True, epoch=self.epoch))
        self.running = False

    def _cancel(self, cycle):
        if self.pending is not None:
            self.pending.outcome = "cancelled"
            self.pending.done_cycle = cycle
            self.pending = None

    def _toggled(self, named):
        return tuple(e ^ int(s in named) for s, e in enumerate(self.epoch))

    def commit(self, cycle, config, subarrays=0, timed=None, tpg=False):
        """COMMIT written in this cycle with the shadow values config and CTRL.SUBARRAYS.

        timed is COMMIT_TIME for a COMMIT written with CTRL.TIMED, None
        otherwise, and tpg is TPG_CTRL.ENABLE. The STATUS flags after the
        write are kept in the record as (COMMIT_REFUSED, CONFIG_ERROR).
        """
        self.advance(cycle)
        named = named_set(subarrays)
        record = Commit(cycle, config, None, named, timed=None if timed is None else timed & T_MASK, tpg=tpg)
        self.commits.append(record)
        try:
            self._decide(record, cycle, config, named)
        finally:
            record.flags = (self.commit_refused, self.config_error)
        return record

    def _refuse(self, record):
        record.outcome = "refused"
        self.counts["COMMIT_REFUSED"] += 1
        self.commit_refused = True

    def _decide(self, record, cycle, config, named):
        if not self.running:
            record.outcome = "ignored"
            return
        record.rules = tuple(commit_rules(self.build, self.config, config, named, record.tpg))
        record.config_error = not config.legal
        if record.config_error:
            self.config_error = True
        if self.pending is not None or record.rules:
            self._refuse(record)
            return
        if record.config_error:
            record.outcome = "illegal"
            return
        for done in self.commits[:-1]:
            if done.done_cycle is not None and abs(done.done_cycle - cycle) <= self.margin:
                raise Undetermined(f"COMMIT at cycle {cycle} meets the token that completed a commit")
        if self.newest_cycle is not None and abs(self.newest_cycle - cycle) <= self.margin:
            raise Undetermined(f"COMMIT at cycle {cycle} meets the frame opened at {self.newest_cycle}")
        shift = commit_shift(self.build, self.config, config, named)
        record.t_new = self.newest_t

        # Rule 11, decided by hx_ingest when it takes a timed commit
        if record.timed is not None:
            aligned = not record.timed & ((1 << shift) - 1)
            if not aligned or (self.newest_t is not None and not later(record.timed, self.newest_t)):
                record.rules = (11,)
                self._refuse(record)
                return
        self.commit_refused = False
        self.config_error = False
        merged = merge_commit(self.build, self.config, config, named)
        record.config = merged
        self.bank = merged.beam_bank
        if self.newest_t is None and record.timed is None:
            record.outcome = "at_once"
            record.done_cycle = cycle
            self.config = merged
            self.active = merged
            self.epoch = self._toggled(named)
            self.previous = None
            self.newest_tc = None
            self.floor = None
            return
        record.outcome = "pending"
        record.t_c = record.timed if record.timed is not None else commit_time_m(self.newest_t, shift)
        self.floor = self.newest_tc
        self.newest_tc = record.t_c
        self.pending = record

    def commit_tc(self, cycle):
        """COMMIT_TC in a cycle of the run, from the commits as resolved: t_c while pending, else zero."""
        for record in self.commits:
            if record.outcome in ("pending", "done", "cancelled") and record.cycle < cycle \
                    and (record.done_cycle is None or cycle <= record.done_cycle):
                return record.t_c
        return 0

    def older_than_kept(self, t):
        """t is before the t_c of the commit before the newest accepted one in this run."""
        return self.floor is not None and not at_or_after(t & T_MASK, self.floor)

    def config_of(self, t):
        """Configuration and epochs that a frame of time index t takes, for t at or after floor."""
        if self.pending is not None and at_or_after(t, self.pending.t_c):
            return self.pending.config, self._toggled(self.pending.named)
        if self.previous is not None and later(self.previous[0], t):
            return self.previous[1], self.previous[2]
        return self.config, self.epoch

    def commit_outcomes(self):
        return [record.outcome for record in self.commits]

    # Time
    def _deadline(self, entry):
        return entry.opened + self.close_timeout

    def _check_clear(self, cycle, what):
        for entry in self.window:
            if not entry.closed and abs(self._deadline(entry) - cycle) <= self.margin:
                raise Undetermined(f"{what} at cycle {cycle} meets the timeout of {entry.key}")

    def advance(self, cycle):
        while True:
            due = [e for e in self.window if not e.closed and self._deadline(e) < cycle]
            if not due:
                break
            entry = min(due, key=self._deadline)
            entry.closed = True
            self.counts["FRAME_TIMEOUT"] += 1
            self.closes["timeout"] += 1
            self._emit()
        self.now = cycle

    def finish(self, cycle):
        self.advance(cycle)

    # Window
    def _ordered(self):
        if len(self.window) < 2:
            return list(self.window)
        first, second = self.window
        return [second, first] if key_later(first.key, second.key) else [first, second]

    def _emit(self):
        while self.window:
            oldest = self._ordered()[0]
            if not oldest.closed:
                break
            self.window.remove(oldest)
            self.hwm = oldest.key
            if oldest.dropped:
                continue
            pending = self.pending
            if pending is not None and at_or_after(oldest.key[0], pending.t_c):
                for record in self.commits:
                    if record is not pending and record.outcome == "refused" \
                            and abs(record.cycle - self.now) <= self.margin:
                        raise Undetermined(f"COMMIT at cycle {record.cycle} meets the completing token")
                pending.outcome = "done"
                pending.done_cycle = self.now
                self.previous = (pending.t_c, self.config, self.epoch)
                self.config = pending.config
                self.epoch = self._toggled(pending.named)
                self.pending = None
            self.counts["FRAME_ACCEPTED"] += 1
            if oldest.bitmap != oldest.config.enable:
                self.counts["FRAME_INCOMPLETE"] += 1
            frame = np.zeros((self.build.num_ant, CHANNELS, TIMES, POLS, 2), dtype=np.int64)
            for antenna, samples in oldest.samples.items():
                frame[antenna] = samples
            self.active = oldest.config
            self.tokens.append(Token(oldest.key[0], oldest.key[1], oldest.valid,
                                     oldest.config, frame, epoch=oldest.epoch, arrival=oldest.bitmap))

    def _anchored(self, packet):
        if self.anchor is not None and not later(packet.t, (self.anchor + self.ahead_limit) & T_MASK):
            return True
        if self.candidate_t != packet.t:
            self.candidate_t = packet.t
            self.candidates = set()
        self.candidates.add(packet.antenna)
        if len(self.candidates) >= self.quorum:
            return True
        return False

    def _header_outcome(self, packet):
        config, _ = self.config_of(packet.t)
        if not self.running:
            return "STOPPED_PKT"
        if packet.magic != DEFS["HX_IN_MAGIC"]:
            return "BAD_MAGIC"
        if packet.version != DEFS["HX_IN_VERSION"]:
            return "BAD_VERSION"

        # A t older than every configuration kept skips the four configuration checks
        old = self.older_than_kept(packet.t)
        if not old:
            if packet.width != config.width_code:
                return "BAD_WIDTH"
            if packet.antenna >= self.build.num_ant or not (config.enable >> packet.antenna) & 1:
                return "BAD_ANTENNA"
            if packet.group >= config.groups:
                return "BAD_GROUP"
            if packet.length != PAYLOAD_BYTES[config.bits]:
                return "BAD_LENGTH"
        if packet.header_keep != KEEP_ALL:
            return "BAD_KEEP"
        if packet.header_last:
            return "TRUNCATED"
        if old:
            key = (packet.t & T_MASK, packet.group)
            if self.hwm is None or key_later(key, self.hwm):
                raise AssertionError(f"packet {packet.antenna}/{packet.t}/{packet.group}, older than the "
                                     f"configurations kept, is not behind the high-water mark {self.hwm}")
            return "LATE"
        return None

    def _frame_outcome(self, packet):
        key = (packet.t & T_MASK, packet.group)
        if self.hwm is not None and not key_later(key, self.hwm):
            return "LATE", None
        for entry in self.window:
            if entry.key == key:
                if entry.dropped:
                    return "DROPPED_PKT", None
                if (entry.bitmap >> packet.antenna) & 1:
                    return "DUPLICATE", None
                if entry.closed:
                    return "LATE", None
                return None, entry

        if not self._anchored(packet):
            return "UNANCHORED", None
        if self.anchor is None or later(key[0], self.anchor):
            self.anchor = key[0]

        if len(self.window) == 2:
            if all(key_later(e.key, key) for e in self.window):
                return "LATE", None
            older = self._ordered()[0]
            if not older.closed:
                older.closed = True
                self.closes["forced"] += 1
            self._emit()
        if self.newest_t is None or later(key[0], self.newest_t):
            for record in self.commits:
                if record.outcome in ("pending", "done", "at_once") and abs(record.cycle - self.now) <= self.margin:
                    raise Undetermined(f"frame {key} opens near the COMMIT at cycle {record.cycle}")
            self.newest_t = key[0]
            self.newest_cycle = self.now
        config, epoch = self.config_of(key[0])
        entry = Entry(key, self.now, key in self.dropped_keys, config=config, epoch=epoch)
        self.window.append(entry)
        if entry.dropped:
            self.counts["FRAME_DROPPED"] += 1
            return "DROPPED_PKT", None
        return None, entry

    def _payload_outcome(self, packet, config):
        expected = PAYLOAD_BEATS[config.bits]
        sent = packet.payload_beats
        bad_beat = packet.payload_keep[0]
        if bad_beat is not None and bad_beat < min(sent, expected) and packet.payload_keep[1] != KEEP_ALL:
            return "BAD_KEEP"
        if sent < expected:
            return "TRUNCATED"
        if sent > expected or packet.extra_beats:
            return "OVERLONG"
        return None

    def packet(self, packet):
        """Decide one packet; its start and end cycles must be set."""
        self.advance(packet.start)
        self._check_clear(packet.start, f"packet {packet.antenna}/{packet.t}/{packet.group}")
        outcome = self._header_outcome(packet)
        entry = None
        if outcome is None:
            outcome, entry = self._frame_outcome(packet)
        if outcome is None:
            self.advance(packet.end)
            self._check_clear(packet.end, f"end of packet {packet.antenna}/{packet.t}")
            if entry.closed or entry not in self.window:
                raise Undetermined(f"frame {entry.key} closed during a packet")
            outcome = self._payload_outcome(packet, entry.config)
            if outcome is None:
                outcome = "PKT_ACCEPTED"
                entry.bitmap |= 1 << packet.antenna
                entry.samples[packet.antenna] = np.asarray(packet.samples, dtype=np.int64)
                self._judge(packet, entry)
                if entry.bitmap == entry.config.enable:
                    entry.closed = True
                    self.closes["complete"] += 1
                    self._emit()
        packet.outcome = outcome
        self.counts[outcome] += 1
        return outcome

    def _judge(self, packet, entry):
        rule = entry.config.sk_rule(self.build, packet.antenna)
        if rule is None:
            entry.valid |= 1 << packet.antenna
            return
        _, lower, upper = rule
        packet.verdict = sk_verdict(packet.samples, lower, upper)
        if packet.verdict.passed:
            entry.valid |= 1 << packet.antenna
            return
        self.counts["SK_FLAGGED"] += 1
        self.sk_flags.append(SkFlag(packet.end, packet.antenna, entry.key, packet.verdict))

    def sk_status(self, since=None):
        """SK_STATUS expected after a clear at cycle since (None: since reset)."""
        return sk_status(self.sk_flags, since)

    def sk_cause(self, since=None):
        """IRQ_STATUS.SK_FLAGGED expected after a clear at cycle since."""
        return int(bool(self.sk_status(since)))


# ----------------------------------------------------------------------------
# Integration, long-term accumulation and readout
# ----------------------------------------------------------------------------
class GroupState:
    def __init__(self, build, mode):
        self.frames = 0
        self.words = np.zeros((build.tiles[mode], CHANNELS, CELLS, 2), dtype=np.int64)
        self.weights = np.zeros((build.num_ant, build.num_ant), dtype=np.int64)
        self.saturated = False


class Record:
    """One subarray's integration in one half."""

    def __init__(self, build, sub, half, config, blocks, index, epoch, opened):
        self.build = build
        self.sub = sub
        self.half = half
        self.config = config
        self.blocks = blocks
        self.index = index
        self.epoch = epoch
        self.opened = opened
        self.closed = None
        self.tiles = build.member_tiles(config.mode, blocks)
        self.pairs = build.block_pairs(blocks)
        self.groups = [GroupState(build, config.mode) for _ in range(config.groups)]
        self.error_from = None

    @property
    def region(self):
        return self.half

    @property
    def number(self):
        return 2 * self.sub + self.half

    @property
    def start_t(self):
        return (self.index << self.config.interval) & T_MASK

    def group_bytes(self):
        return len(self.tiles) * CHANNELS * CELLS * WORD_BYTES

    def bursts(self, base, group):
        """Byte addresses of the bursts that this record's tiles take in one group."""
        tiles_total = self.build.tiles[self.config.mode]
        per_unit = CELLS * WORD_BYTES // BURST_BYTES
        return [base + ((group * tiles_total + tile) * CHANNELS + channel) * CELLS * WORD_BYTES
                + burst * BURST_BYTES
                for tile in self.tiles for channel in range(CHANNELS) for burst in range(per_unit)]


Integration = Record


class IntegrationModel:
    """Records, first frames, saturating RMW, weights and packets, token by token.

    A subarray without a current record opens in the lowest half in which it
    can open at once, which depends on how far the readout of records closed
    by earlier tokens has got. With settled set the model takes every record
    closed by an earlier token as FREE when the next token arrives (the test
    spaces its commits to make it so), otherwise a choice that depends on
    them raises Undetermined.
    """

    def __init__(self, build, settled=False):
        self.build = build
        self.settled = settled
        self.current = [None] * SUBARRAYS
        self.records = []
        self.closed = []
        self.tokens = 0
        self.freed = 0
        self.pokes = {}
        self.saturation_beats = 0
        self.error_counts = {name: 0 for name in ERROR_EVENTS.values()}

    def poke(self, key, tile, channel, cell, real=None, imag=None):
        """Overwrite one word just after frame key was written."""
        self.pokes.setdefault(key, []).append((tile, channel, cell, real, imag))

    # ------------------------------------------------------------------------
    # Token handling
    # ------------------------------------------------------------------------
    def _close(self, sub):
        record = self.current[sub]
        record.closed = self.tokens
        self.closed.append(record)
        self.current[sub] = None

    def _ends(self, record, token, sub):
        config = token.config
        masks = config.masks(self.build)
        interval = config.sub_interval(sub)
        return (not masks[sub]
                or token.epoch[sub] != record.epoch
                or ((token.t & T_MASK) >> interval) != record.index
                or masks[sub] != record.blocks
                or interval != record.config.interval
                or not config.same_global(record.config))

    def _last(self, sub, half):
        found = [r for r in self.records if r.sub == sub and r.half == half]
        return found[-1] if found else None

    def _blockers(self, sub, half, mode, mask):
        """Records that must be FREE before record (sub, half) can open for this token."""
        own = self._last(sub, half)
        found = [own] if own is not None else []
        for other in range(SUBARRAYS):
            last = self._last(other, half)
            if other != sub and last is not None and (last.config.mode != mode or last.blocks & mask):
                found.append(last)
        return found

    def _half_state(self, blockers, required=()):
        """'yes', 'maybe' or 'no': whether the record can open when the token passes.

        Records in required must be FREE for the token to pass at all.
        """
        state = "yes"
        for record in blockers:
            if record.closed is not None and record.closed <= self.freed or record in required:
                continue
            if record.closed is None or record.closed == self.tokens:
                return "no"
            if not self.settled:
                state = "maybe"
        return state

    def token(self, token):
        self.tokens += 1
        if token.stop:
            for sub in range(SUBARRAYS):
                if self.current[sub] is not None:
                    self._close(sub)

            # The block is stopped only when every record is FREE, and a START needs it stopped
            self.freed = self.tokens
            return
        build = self.build
        config = token.config
        masks = config.masks(build)

        # Step 1: close what the token ends
        had = [self.current[sub] is not None for sub in range(SUBARRAYS)]
        before = list(self.current)
        for sub in range(SUBARRAYS):
            if self.current[sub] is not None and self._ends(self.current[sub], token, sub):
                self._close(sub)

        # Step 2: halves of the new records
        openings = []
        held_now = False
        choosers = []
        required = []
        for sub in range(SUBARRAYS):
            if not masks[sub] or self.current[sub] is not None:
                continue
            if had[sub]:
                half = before[sub].half ^ 1
                openings.append((sub, half))
                blockers = self._blockers(sub, half, config.mode, masks[sub])
                held_now |= any(r.closed == self.tokens for r in blockers)
                required.extend(blockers)
            else:
                choosers.append(sub)
        for sub in choosers:
            blockers = [self._blockers(sub, half, config.mode, masks[sub]) for half in (0, 1)]
            states = [self._half_state(found, required) for found in blockers]
            if held_now and any(r.closed == self.tokens for found in blockers for r in found):
                states = ["maybe" if state == "no" else state for state in states]
            if states[0] == "yes":
                openings.append((sub, 0))
            elif states[0] == "no" and states[1] == "yes":
                openings.append((sub, 1))
            else:
                raise Undetermined(f"half of subarray {sub} at token {token.t}/{token.group} "
                                   f"depends on readout timing (halves {states})")

        # Step 3: open, mark first frames, count
        for sub, half in openings:
            interval = config.sub_interval(sub)
            record = Record(build, sub, half, config.copy(interval=interval), masks[sub],
                            (token.t & T_MASK) >> interval, token.epoch[sub], self.tokens)
            self.records.append(record)
            self.current[sub] = record
        contribution = None
        for sub in range(SUBARRAYS):
            record = self.current[sub]
            if record is None:
                continue
            if contribution is None:
                contribution = frame_products(build, config.mode, token.samples, token.mask, config, token.t)
            self._accumulate(record, token, contribution)

    def _accumulate(self, record, token, contribution):
        if token.config.walsh_fields()[:3] != record.config.walsh_fields()[:3]:
            raise AssertionError(f"Walsh fields of frame {token.t}/{token.group} differ from those of "
                                 f"its integration {record.index} of subarray {record.sub}")
        state = record.groups[token.group]
        tiles = record.tiles
        if state.frames == 0:
            state.words[tiles] = contribution[tiles]
        else:
            old = state.words[tiles]
            total = old + contribution[tiles]
            stuck = old == SAT
            overflow = (~stuck) & ((total > LTA_MAX) | (total < LTA_MIN))
            state.words[tiles] = np.where(stuck | overflow, SAT, total)
            beats = overflow.reshape(-1, CELLS_PER_BEAT * 2).any(axis=1)
            self.saturation_beats += int(beats.sum())
            state.saturated |= bool(overflow.any())
        for tile, channel, cell, real, imag in self.pokes.get((token.t & T_MASK, token.group), []):
            if tile not in tiles:
                continue
            if real is not None:
                state.words[tile, channel, cell, 0] = real
            if imag is not None:
                state.words[tile, channel, cell, 1] = imag
        state.frames += 1
        state.weights += pair_weights(self.build, token.mask, token.config.walsh_weight())

    def integrations(self):
        """Closed records in readout order, then the records still open."""
        return list(self.closed) + [r for r in self.current if r is not None]

    # ------------------------------------------------------------------------
    # Memory error responses
    # ------------------------------------------------------------------------
    def memory_spans(self):
        """Response and beat ordinals of each record and group, per kind and half.

        The ordinals since reset of one kind in one half run through the
        records of that half in order only while one subarray at a time has
        records there, so errors are placed only in that case.
        """
        spans = {}
        ends = {}
        halves = {}
        for record in self.integrations():
            halves.setdefault(record.half, set()).add(record.sub)
        if any(len(subs) > 1 for subs in halves.values()):
            raise Undetermined("error responses placed by ordinal need one subarray per half")
        by_open = sorted(self.integrations(), key=lambda r: r.opened)
        for kind in ("write", "rmw", "readout"):
            order = self.integrations() if kind == "readout" else by_open
            for record in order:
                size = record.group_bytes()
                for group, state in enumerate(record.groups):
                    if not state.frames:
                        continue
                    length = {
                        "write": state.frames * size // BURST_BYTES,
                        "rmw": (state.frames - 1) * size // BEAT_BYTES,
                        "readout": size // BEAT_BYTES,
                    }[kind]
                    key = (kind, record.half)
                    first = ends.get(key, 0)
                    ends[key] = first + length
                    spans.setdefault(key, []).append((first, first + length, record, group))
        return spans

    def memory_errors(self, errors):
        """Apply error responses (kind, half, ordinal): counts, then the ERROR bit.

        A write response or RMW read beat error marks every packet of its
        record. A readout read error is seen only after the data packet's
        header has left, so it marks the weight packet of its group and every
        later packet of the record.
        """
        for kind, _, _ in errors:
            self.error_counts[ERROR_EVENTS[kind]] += 1
        if not errors:
            return []
        spans = self.memory_spans()
        unplaced = []
        for kind, half, ordinal in errors:
            owner = [s for s in spans.get((kind, half), []) if s[0] <= ordinal < s[1]]
            if not owner:
                unplaced.append((kind, half, ordinal))
                continue
            _, _, record, group = owner[0]
            first = 0 if kind != "readout" else 2 * group + 1
            if record.error_from is None or first < record.error_from:
                record.error_from = first
        return unplaced

    # ------------------------------------------------------------------------
    # Output packets
    # ------------------------------------------------------------------------
    def packets(self, record):
        """Expected (header value, payload array, kind) of one record, in order."""
        build = self.build
        config = record.config
        tiles = len(record.tiles)
        flagged = record.error_from
        data_beats = tiles * CHANNELS * CELLS // CELLS_PER_BEAT
        weight_beats = len(record.pairs) * DEFS["HX_SQUARE_BEATS"]
        out = []
        for group, state in enumerate(record.groups):
            fields = {
                "magic": DEFS["HX_OUT_MAGIC"],
                "version": DEFS["HX_OUT_VERSION"],
                "mode": config.mode,
                "width": config.width_code,
                "saturated": int(state.saturated),
                "partial": int(state.frames < (1 << config.interval)),
                "interval": config.interval,
                "group": group,
                "groups": config.groups,
                "index": record.index,
                "start_t": record.start_t,
                "frames": state.frames,
                "tiles": tiles,
                "antennas": build.num_ant,
                "subarray": record.sub,
                "blocks": record.blocks,
                "walsh": config.walsh_enable,
                "step": config.walsh_step,
                "blank": config.walsh_blank,
            }
            if state.frames:
                words = state.words[record.tiles].reshape(-1, 2)
            else:
                words = np.zeros((tiles * CHANNELS * CELLS, 2), dtype=np.int64)
            data_error = int(flagged is not None and 2 * group >= flagged)
            weight_error = int(flagged is not None and 2 * group + 1 >= flagged)
            out.append((output_header(dict(fields, type=DEFS["HX_OUT_TYPE_DATA"], beats=data_beats,
                                           error=data_error)),
                        words, "data"))
            out.append((output_header(dict(fields, type=DEFS["HX_OUT_TYPE_WEIGHT"], beats=weight_beats,
                                           error=weight_error)),
                        square_weights(build, state.weights, record.blocks), "weight"))
        return out

    # ------------------------------------------------------------------------
    # Memory traffic
    # ------------------------------------------------------------------------
    def record_traffic(self, record):
        """Expected bytes of one record: (RMW reads, readout reads, writes)."""
        size = record.group_bytes()
        rmw = readout = written = 0
        for state in record.groups:
            if state.frames:
                rmw += (state.frames - 1) * size
                readout += size
                written += state.frames * size
        return rmw, readout, written

    def memory_traffic(self, build, bases):
        """Expected bytes per half: (RMW reads, readout reads, writes)."""
        traffic = {half: [0, 0, 0] for half in range(len(bases))}
        for record in self.integrations():
            for index, value in enumerate(self.record_traffic(record)):
                traffic[record.half][index] += value
        return traffic

    def burst_owners(self, bases):
        """Per burst address, the records that take it in readout order, with their frame counts."""
        owners = {}
        for record in self.integrations():
            for group, state in enumerate(record.groups):
                if not state.frames:
                    continue
                for address in record.bursts(bases[record.half], group):
                    owners.setdefault(address, []).append((record, state.frames))
        return owners


def expected_counts(ingest, integration_model):
    counts = dict(ingest.counts)
    counts["SATURATION"] = integration_model.saturation_beats
    counts["INTEGRATION_SENT"] = len(integration_model.integrations())
    counts.update(integration_model.error_counts)
    return counts


def is_memory_error(code):
    """SLVERR and DECERR have bit 1 set; OKAY and EXOKAY are not errors."""
    return bool(code & 0b10)


def error_kind(direction, ident):
    if direction == "write":
        return "write"
    return "rmw" if ident == ID_RMW else "readout"


def mem_error_cause(counts):
    """IRQ_STATUS.MEM_ERROR from the counts of events 23 to 25 since the cause was last cleared."""
    return int(any(counts[name] for name in ERROR_EVENTS.values()))


def run_model(build, packets, controls, close_timeout, ahead_limit, quorum, dropped_keys=(), pokes=(),
              end_cycle=None, margin=64, memory_errors=(), settled=False):
    """Run ingest and integration over packets and controls in cycle order.

    controls holds (cycle, "start", config), (cycle, "commit", config),
    (cycle, "commit", config, subarrays) with the CTRL.SUBARRAYS bits or
    (cycle, "commit", config, subarrays, options) with the keyword
    arguments of IngestModel.commit (timed, tpg), and (cycle, "stop", None). memory_errors holds (kind, region, ordinal) of the
    error responses taken since reset; one that no integration's traffic
    explains raises AssertionError.
    Returns the ingest model, the integration model and the packet list.
    """
    ingest = IngestModel(build, close_timeout, ahead_limit, quorum, margin, dropped_keys)
    events = [(p.start, 1, p) for p in packets] + [(c[0], 0, c) for c in controls]
    events.sort(key=lambda e: (e[0], e[1]))
    for cycle, kind, item in events:
        if kind == 1:
            ingest.packet(item)
        elif item[1] == "start":
            ingest.start(cycle, item[2])
        elif item[1] == "commit":
            options = item[4] if len(item) > 4 else {}
            ingest.commit(cycle, item[2], item[3] if len(item) > 3 else 0, **options)
        else:
            ingest.stop(cycle)
    if end_cycle is not None:
        ingest.finish(end_cycle)
    integration = IntegrationModel(build, settled)
    for key, tile, channel, cell, real, imag in pokes:
        integration.poke(key, tile, channel, cell, real, imag)
    for token in ingest.tokens:
        integration.token(token)
    unplaced = integration.memory_errors(memory_errors)
    if unplaced:
        raise AssertionError(f"error responses outside the expected memory traffic: {unplaced[:4]}")
    return ingest, integration
