# ============================================================================
# subarray_support.py : subarray model, session and memory helpers
# ============================================================================
"""Transaction model of subarrays and the top-level session that drives them.

The model follows the interface specification (sections 4.2, 5.2, 5.3, 6.1,
6.2 and 7.3): records per subarray and half, the three-step token handling,
output format version 2 and the weight squares by block pair. Ingest is the
release model's, with commits that name subarrays.
"""

import sys
from dataclasses import dataclass, field as dataclass_field
from pathlib import Path

import numpy as np

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from hx_model import (  # noqa: E402
    CELLS, CHANNELS, LTA_MAX, LTA_MIN, POLS, SAT, T_MASK, TIMES, WEIGHT_PER_FRAME, IngestModel, Token,
    at_or_after, frame_products, later,
)
from hx_packets import DEFS, WIDTH_CODE  # noqa: E402
from hx_regs import CTRL_COMMIT, RESP_OKAY  # noqa: E402

# ----------------------------------------------------------------------------
# Registers of the subarray extension
# ----------------------------------------------------------------------------
SUB_CONFIG_BASE   = 0x070
ACTIVE_SUB_BASE   = 0x080
SUB_SENT_BASE     = 0x090
RECORD_STATE      = 0x0A0
COMMIT_REFUSED_EV = 26
SUBARRAYS_LSB     = 4
NUM_SUB           = 4
ANT_PER_BLOCK     = 8
SQUARE            = ANT_PER_BLOCK * ANT_PER_BLOCK

STATUS_COMMIT_PENDING = 1 << 3
STATUS_CONFIG_ERROR   = 1 << 8
STATUS_COMMIT_REFUSED = 1 << 9
IRQ_COMMIT_DONE       = 1 << 5
IRQ_COMMIT_REFUSED    = 1 << 6
IRQ_MEM_ERROR         = 1 << 7
IRQ_SATURATION        = 1 << 3
IRQ_STOPPED           = 1 << 4

FULL     = 0
PARALLEL = 1
FREE, ACCUM, CLOSING, READOUT = range(4)

# Output header, format version 2, placed as in the specification's table
OUT_LAYOUT = {
    "magic":     (0, 32),
    "version":   (32, 8),
    "type":      (40, 8),
    "mode":      (48, 1),
    "width":     (49, 1),
    "saturated": (50, 1),
    "partial":   (51, 1),
    "error":     (52, 1),
    "interval":  (56, 4),
    "group":     (64, 16),
    "groups":    (80, 16),
    "index":     (96, 32),
    "start_t":   (128, 32),
    "frames":    (160, 16),
    "tiles":     (176, 16),
    "beats":     (192, 32),
    "antennas":  (224, 8),
    "subarray":  (232, 2),
    "blocks":    (240, 8),
}
OUT_MAGIC   = 0x4858_4F55
OUT_VERSION = 2


def make_header(fields):
    value = 0
    for name, (lsb, width) in OUT_LAYOUT.items():
        value |= (fields.get(name, 0) & ((1 << width) - 1)) << lsb
    return value


def read_header(value):
    return {name: (value >> lsb) & ((1 << width) - 1) for name, (lsb, width) in OUT_LAYOUT.items()}


def blocks_of(mask):
    return [b for b in range(8) if (mask >> b) & 1]


def mask_of(blocks):
    value = 0
    for b in blocks:
        value |= 1 << b
    return value


# ----------------------------------------------------------------------------
# Configuration
# ----------------------------------------------------------------------------
@dataclass
class ArrayConfig:
    """Global fields plus the block mask and interval of each subarray."""
    mode: int = 0
    bits: int = 4
    interval: int = 0
    groups: int = 1
    enable: int = 0
    masks: tuple = (0, 0, 0, 0)
    intervals: tuple = (0, 0, 0, 0)

    def __post_init__(self):
        self.masks = tuple(self.masks)
        self.intervals = tuple(self.intervals)
        self.interval = self.intervals[0]

    @property
    def width_code(self):
        return WIDTH_CODE[self.bits]

    def register(self):
        return self.mode | (self.width_code << 1) | (self.interval << 4) | (self.groups << 16)

    def copy(self, **changes):
        values = dict(mode=self.mode, bits=self.bits, interval=self.interval, groups=self.groups,
                      enable=self.enable, masks=self.masks, intervals=self.intervals)
        values.update(changes)
        return ArrayConfig(**values)

    def sub_register(self, s):
        return self.masks[s] | (self.intervals[s] << 8)

    @property
    def legal(self):
        return (1 <= self.groups <= DEFS["HX_MAX_GROUPS"]
                and all(n <= DEFS["HX_MAX_INTERVAL"] for n in self.intervals))

    def global_fields(self):
        return (self.mode, self.bits, self.groups)


def array_config(build, masks, intervals, mode=FULL, groups=1, enable=None):
    masks = tuple(masks) + (0,) * (NUM_SUB - len(masks))
    intervals = tuple(intervals) + (0,) * (NUM_SUB - len(intervals))
    return ArrayConfig(mode=mode, bits=4, interval=intervals[0], groups=groups,
                       enable=build.all_antennas if enable is None else enable,
                       masks=masks, intervals=intervals)


def num_blocks(build):
    return build.num_ant // ANT_PER_BLOCK


def all_blocks(build):
    return (1 << num_blocks(build)) - 1


def refusal_rules(build, in_force, shadow, named, start=False):
    """Rules of 5.3 broken by a COMMIT naming named (or a START when start is set)."""
    after = [shadow.masks[s] if (start or (named >> s) & 1) else in_force.masks[s] for s in range(NUM_SUB)]
    broken = []
    for s in range(NUM_SUB):
        for u in range(s + 1, NUM_SUB):
            if after[s] & after[u]:
                broken.append(1)
    if shadow.mode == PARALLEL:
        for mask in after:
            for pair in range(4):
                both = (mask >> (2 * pair)) & 3
                if both in (1, 2):
                    broken.append(2)
    if any(mask >> num_blocks(build) for mask in after):
        broken.append(3)
    if not any(after):
        broken.append(4)
    if not start:
        others = [s for s in range(NUM_SUB) if not (named >> s) & 1 and in_force.masks[s]]
        if others and shadow.global_fields() != in_force.global_fields():
            broken.append(5)
        changed = shadow.enable ^ in_force.enable
        for s in others:
            for b in blocks_of(in_force.masks[s]):
                if (changed >> (ANT_PER_BLOCK * b)) & 0xFF:
                    broken.append(6)
    return sorted(set(broken))


def merged(in_force, shadow, named):
    """Configuration after a commit: named subarrays and globals from the shadow."""
    masks = [shadow.masks[s] if (named >> s) & 1 else in_force.masks[s] for s in range(NUM_SUB)]
    intervals = [shadow.intervals[s] if (named >> s) & 1 else in_force.intervals[s] for s in range(NUM_SUB)]
    return ArrayConfig(mode=shadow.mode, bits=shadow.bits, interval=intervals[0], groups=shadow.groups,
                       enable=shadow.enable, masks=masks, intervals=intervals)


def commit_shift(in_force, new, named):
    """m of 5.3: the largest interval of the named subarrays with blocks, old or new."""
    shifts = [0]
    for s in range(NUM_SUB):
        if not (named >> s) & 1:
            continue
        if in_force.masks[s]:
            shifts.append(in_force.intervals[s])
        if new.masks[s]:
            shifts.append(new.intervals[s])
    return max(shifts)


def first_multiple_after(t_new, shift):
    return ((((t_new & T_MASK) >> shift) + 1) << shift) & T_MASK


# ----------------------------------------------------------------------------
# Ingest with named commits
# ----------------------------------------------------------------------------
@dataclass
class ArrayCommit:
    cycle: int
    config: ArrayConfig
    outcome: str
    named: int = 0xF
    rules: list = dataclass_field(default_factory=list)
    t_new: int = None
    t_c: int = None
    done_cycle: int = None


class ArrayIngest(IngestModel):
    """Release ingest with a four-bit epoch and commits that name subarrays.

    The configuration in force for the refusal rules is the last accepted
    START or COMMIT (8.8), kept in csr_config.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.epoch = 0
        self.csr_config = None
        self.refused = 0

    def start(self, cycle, config):
        self.advance(cycle)
        rules = refusal_rules(self.build, config, config, 0xF, start=True)
        if self.running:
            return
        if rules or not config.legal:
            if rules:
                self.refused += 1
            return
        self._cancel(cycle)
        self.running = True
        self.config = config
        self.active = config
        self.epoch ^= 0xF
        self.previous = None
        self.newest_t = None
        self.newest_cycle = None
        self.hwm = None
        self.anchor = None
        self.candidate_t = None
        self.candidates = set()
        self.csr_config = config

    def commit(self, cycle, config, named=0):
        named = named or 0xF
        self.advance(cycle)
        record = ArrayCommit(cycle, config, None, named=named)
        self.commits.append(record)
        if not self.running:
            record.outcome = "ignored"
            return record
        record.rules = refusal_rules(self.build, self.csr_config, config, named)
        refused = self.pending is not None or bool(record.rules)
        if not config.legal:
            record.outcome = "illegal_refused" if refused else "illegal"
            self.refused += int(refused)
            return record
        if refused:
            record.outcome = "refused"
            self.refused += 1
            return record
        for done in self.commits[:-1]:
            if done.done_cycle is not None and abs(done.done_cycle - cycle) <= self.margin:
                raise AssertionError(f"COMMIT at cycle {cycle} too close to the token that completed a commit")
        new = merged(self.config, config, named)
        record.config = new
        self.csr_config = new
        if self.newest_t is None:
            record.outcome = "at_once"
            record.done_cycle = cycle
            self.config = new
            self.active = new
            self.epoch ^= named
            self.previous = None
            return record
        if self.newest_cycle is not None and abs(self.newest_cycle - cycle) <= self.margin:
            raise AssertionError(f"COMMIT at cycle {cycle} too close to the frame opened at {self.newest_cycle}")
        record.outcome = "pending"
        record.t_new = self.newest_t
        record.t_c = first_multiple_after(self.newest_t, commit_shift(self.config, new, named))
        self.pending = record
        return record

    def config_of(self, t):
        if self.pending is not None and at_or_after(t, self.pending.t_c):
            return self.pending.config, self.epoch ^ self.pending.named
        if self.previous is not None and later(self.previous[0], t):
            return self.previous[1], self.previous[2]
        return self.config, self.epoch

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
                pending.outcome = "done"
                pending.done_cycle = self.now
                self.previous = (pending.t_c, self.config, self.epoch)
                self.config = pending.config
                self.epoch ^= pending.named
                self.pending = None
            self.counts["FRAME_ACCEPTED"] += 1
            if oldest.bitmap != oldest.config.enable:
                self.counts["FRAME_INCOMPLETE"] += 1
            frame = np.zeros((self.build.num_ant, CHANNELS, TIMES, POLS, 2), dtype=np.int64)
            for antenna, samples in oldest.samples.items():
                frame[antenna] = samples
            self.active = oldest.config
            self.tokens.append(Token(oldest.key[0], oldest.key[1], oldest.bitmap,
                                     oldest.config, frame, epoch=oldest.epoch))


# ----------------------------------------------------------------------------
# Records, accumulation and packets
# ----------------------------------------------------------------------------
def sub_tiles(build, mode, mask):
    """Table indices of the tiles whose blocks all lie in mask."""
    tiles = []
    if mode == FULL:
        count = num_blocks(build)
        index = 0
        for rb in range(count):
            for cb in range(rb, count):
                if (mask >> rb) & 1 and (mask >> cb) & 1:
                    tiles.append(index)
                index += 1
    else:
        count = build.num_ant // DEFS["HX_TILE_DIM"]
        index = 0
        for _ in range(POLS):
            for rb in range(count):
                for cb in range(rb, count):
                    need = (3 << (2 * rb)) | (3 << (2 * cb))
                    if mask & need == need:
                        tiles.append(index)
                    index += 1
    assert index == build.tiles[mode]
    return tiles


def block_pairs(mask):
    chosen = blocks_of(mask)
    return [(bi, bj) for i, bi in enumerate(chosen) for bj in chosen[i:]]


def weight_squares(build, mask, present):
    """Counts of one frame, one 8 by 8 square per block pair of mask."""
    bits = np.array([(present >> a) & 1 for a in range(build.num_ant)], dtype=np.int64)
    squares = []
    for bi, bj in block_pairs(mask):
        rows = bits[ANT_PER_BLOCK * bi:ANT_PER_BLOCK * (bi + 1)]
        cols = bits[ANT_PER_BLOCK * bj:ANT_PER_BLOCK * (bj + 1)]
        squares.append(np.outer(rows, cols))
    if not squares:
        return np.zeros((0, ANT_PER_BLOCK, ANT_PER_BLOCK), dtype=np.int64)
    return np.stack(squares) * WEIGHT_PER_FRAME


class RecordGroup:
    def __init__(self, tiles, pairs):
        self.frames = 0
        self.words = np.zeros((tiles, CHANNELS, CELLS, 2), dtype=np.int64)
        self.weights = np.zeros((pairs, ANT_PER_BLOCK, ANT_PER_BLOCK), dtype=np.int64)
        self.saturated = False


class Record:
    def __init__(self, build, sub, half, config, index, epoch, order):
        self.sub = sub
        self.half = half
        self.config = config
        self.mask = config.masks[sub]
        self.interval = config.intervals[sub]
        self.index = index
        self.epoch = epoch
        self.opened = order
        self.closed = None
        self.tiles = sub_tiles(build, config.mode, self.mask)
        pairs = len(block_pairs(self.mask))
        self.groups = [RecordGroup(len(self.tiles), pairs) for _ in range(config.groups)]
        self.error_from = None
        self.keys = []

    @property
    def start_t(self):
        return (self.index << self.interval) & T_MASK

    def ends_with(self, token):
        config = token.config
        s = self.sub
        if not config.masks[s]:
            return True
        if (token.epoch >> s) & 1 != self.epoch:
            return True
        if ((token.t & T_MASK) >> config.intervals[s]) != self.index:
            return True
        return (config.masks[s] != self.mask or config.intervals[s] != self.interval
                or config.global_fields() != self.config.global_fields())

    def describe(self):
        return (f"subarray {self.sub} half {self.half} index {self.index} n {self.interval} "
                f"blocks 0x{self.mask:02x} frames {[g.frames for g in self.groups]}")


class ArrayIntegration:
    """hx_dump's records, hx_lta's accumulation and hx_readout's packets.

    The half of a subarray that had no record before the token is the
    lowest half with no record in it that is open, closed by this token, or
    named in busy_halves (records whose readout the test holds); every other
    closed record is taken as FREE. halves may fix the choice per record.
    """

    def __init__(self, build, halves=None):
        self.build = build
        self.current = [None] * NUM_SUB
        self.records = []
        self.closed = []
        self.order = 0
        self.pokes = {}
        self.saturation_beats = 0
        self.halves = dict(halves or {})
        self.previous_half = [None] * NUM_SUB

    def poke(self, key, sub, tile, channel, cell, real=None, imag=None):
        self.pokes.setdefault(key, []).append((sub, tile, channel, cell, real, imag))

    def _close(self, record):
        record.closed = self.order
        self.closed.append(record)
        self.current[record.sub] = None

    def _meets(self, half, mask, mode, closing):
        for record in [r for r in self.current if r is not None] + closing:
            if record.half == half and (record.mask & mask or record.config.mode != mode):
                return True
        return False

    def token(self, token):
        self.order += 1
        if token.stop:
            for s in range(NUM_SUB):
                if self.current[s] is not None:
                    self._close(self.current[s])
            return
        config = token.config
        closing = []
        had = [self.current[s] is not None for s in range(NUM_SUB)]
        for s in range(NUM_SUB):
            record = self.current[s]
            if record is not None and record.ends_with(token):
                closing.append(record)
                self.previous_half[s] = record.half
                self._close(record)
        for s in range(NUM_SUB):
            if not config.masks[s] or self.current[s] is not None:
                continue
            index = (token.t & T_MASK) >> config.intervals[s]
            fixed = self.halves.get((s, index))
            if fixed is not None:
                half = fixed
            elif had[s] and self.previous_half[s] is not None:
                half = self.previous_half[s] ^ 1
            else:
                half = next((h for h in (0, 1) if not self._meets(h, config.masks[s], config.mode, closing)), 0)
            record = Record(self.build, s, half, config, index, (token.epoch >> s) & 1, self.order)
            self.current[s] = record
            self.records.append(record)
        contribution = None
        for s in range(NUM_SUB):
            record = self.current[s]
            if record is None:
                continue
            if contribution is None:
                contribution = frame_products(self.build, config.mode, token.samples, token.mask)
            self._add(record, token, contribution[record.tiles])

    def _add(self, record, token, contribution):
        state = record.groups[token.group]
        record.keys.append((token.t & T_MASK, token.group))
        if state.frames == 0:
            state.words = contribution.copy()
        else:
            old = state.words
            total = old + contribution
            stuck = old == SAT
            overflow = (~stuck) & ((total > LTA_MAX) | (total < LTA_MIN))
            state.words = np.where(stuck | overflow, SAT, total)
            beats = overflow.reshape(-1, DEFS["HX_CELLS_PER_BEAT"] * 2).any(axis=1)
            self.saturation_beats += int(beats.sum())
            state.saturated |= bool(overflow.any())
        for sub, tile, channel, cell, real, imag in self.pokes.get((token.t & T_MASK, token.group), []):
            if sub != record.sub:
                continue
            place = record.tiles.index(tile)
            if real is not None:
                state.words[place, channel, cell, 0] = real
            if imag is not None:
                state.words[place, channel, cell, 1] = imag
        state.frames += 1
        state.weights += weight_squares(self.build, record.mask, token.mask)

    # ------------------------------------------------------------------------
    # Readout order and packets
    # ------------------------------------------------------------------------
    def readout_order(self):
        """Closed records by closing token, then subarray; open ones as a stop would close them."""
        done = sorted(self.closed, key=lambda r: (r.closed, r.sub))
        still = sorted([r for r in self.current if r is not None], key=lambda r: r.sub)
        return done + still

    def packets(self, record):
        build = self.build
        config = record.config
        out = []
        tiles = len(record.tiles)
        pairs = len(record.groups[0].weights) if record.groups else 0
        for group, state in enumerate(record.groups):
            fields = {
                "magic": OUT_MAGIC, "version": OUT_VERSION, "mode": config.mode,
                "width": config.width_code, "saturated": int(state.saturated),
                "partial": int(state.frames < (1 << record.interval)), "interval": record.interval,
                "group": group, "groups": config.groups, "index": record.index,
                "start_t": record.start_t, "frames": state.frames, "tiles": tiles,
                "antennas": build.num_ant, "subarray": record.sub, "blocks": record.mask,
            }
            flagged = record.error_from
            data_error = int(flagged is not None and 2 * group >= flagged)
            weight_error = int(flagged is not None and 2 * group + 1 >= flagged)
            words = state.words.reshape(-1, 2) if state.frames else np.zeros((tiles * CHANNELS * CELLS, 2),
                                                                                dtype=np.int64)
            out.append((make_header(dict(fields, type=0, beats=tiles * 128, error=data_error)), words, "data"))
            out.append((make_header(dict(fields, type=1, beats=4 * pairs, error=weight_error)),
                        state.weights.reshape(-1), "weight"))
        return out

    def expected_packets(self):
        expected = []
        for record in self.readout_order():
            for header, payload, kind in self.packets(record):
                expected.append((header, payload, kind, record))
        return expected

    # ------------------------------------------------------------------------
    # Memory traffic per record
    # ------------------------------------------------------------------------
    def record_traffic(self):
        """Bytes per (subarray, half): RMW reads, readout reads, writes."""
        size = CHANNELS * CELLS * DEFS["HX_WORD_W"] // 8
        traffic = {}
        for record in self.records:
            entry = traffic.setdefault((record.sub, record.half), [0, 0, 0])
            for state in record.groups:
                if not state.frames:
                    continue
                entry[0] += (state.frames - 1) * len(record.tiles) * size
                entry[1] += len(record.tiles) * size
                entry[2] += state.frames * len(record.tiles) * size
        return traffic


# ----------------------------------------------------------------------------
# Whole run
# ----------------------------------------------------------------------------
def run_array_model(build, packets, controls, close_timeout, ahead_limit, quorum, dropped_keys=(), pokes=(),
                    end_cycle=None, halves=None, margin=64):
    """controls: (cycle, "start", config), (cycle, "commit", (config, named)), (cycle, "stop", None)."""
    ingest = ArrayIngest(build, close_timeout, ahead_limit, quorum, margin, dropped_keys)
    events = [(p.start, 1, p) for p in packets] + [(c[0], 0, c) for c in controls]
    events.sort(key=lambda e: (e[0], e[1]))
    for cycle, kind, item in events:
        if kind == 1:
            ingest.packet(item)
        elif item[1] == "start":
            ingest.start(cycle, item[2])
        elif item[1] == "commit":
            ingest.commit(cycle, *item[2])
        else:
            ingest.stop(cycle)
    if end_cycle is not None:
        ingest.finish(end_cycle)
    integration = ArrayIntegration(build, halves)
    for poke in pokes:
        integration.poke(*poke)
    for token in ingest.tokens:
        integration.token(token)
    return ingest, integration


# ----------------------------------------------------------------------------
# Memory helpers
# ----------------------------------------------------------------------------
class HeldReads:
    """Memory hooks: readout read data (ID 1) held while held is set, and an address log.

    Read data of ID 0 passes held ID 1 bursts, which AXI allows between IDs.
    The hook takes over the memory's read driver and traffic count of one env.
    """

    def __init__(self, env):
        self.env = env
        self.memory = env.memory
        self.held = False
        self.log = []
        memory = self.memory
        original_add = memory.traffic.add
        original_drive = memory._drive_read

        def add(direction, ident, address, length):
            self.log.append((direction, int(ident), int(address), int(length), env.cycle))
            original_add(direction, ident, address, length)

        def drive(cycle):
            if self.held and not (memory.rvalid.value and not memory.r_taken):
                pending = memory.pending
                if pending and pending[0][4] == 0 and pending[0][1] == DEFS["HX_AXI_ID_READOUT"]:
                    for place, entry in enumerate(pending):
                        if entry[1] != DEFS["HX_AXI_ID_READOUT"]:
                            del pending[place]
                            pending.appendleft(entry)
                            break
                    else:
                        memory.rvalid.set(0)
                        return
            original_drive(cycle)

        memory.traffic.add = add
        memory._drive_read = drive


class OnceError:
    """Error code for the first response or beat of one direction and ID inside span."""

    def __init__(self, direction, ident, span, code=2):
        self.direction = direction
        self.ident = ident
        self.span = span
        self.code = code
        self.used = False
        self.address = None

    def matches(self, direction, ident, address, region, ordinal):
        if self.used or direction != self.direction or ident != self.ident:
            return False
        if not self.span[0] <= address < self.span[1]:
            return False
        self.used = True
        self.address = address
        return True


def tile_span(build, base, mode, groups, group, tile):
    size = CHANNELS * CELLS * DEFS["HX_WORD_W"] // 8
    start = base + (group * build.tiles[mode] + tile) * size
    return start, start + size


def credit_traffic(log, build, bases, config):
    """Bytes per (subarray, half) and kind from the address log, by tile owner."""
    size = CHANNELS * CELLS * DEFS["HX_WORD_W"] // 8
    total_tiles = build.tiles[config.mode]
    owner = {}
    for s in range(NUM_SUB):
        for tile in sub_tiles(build, config.mode, config.masks[s]):
            owner[tile] = s
    credit = {}
    stray = []
    for direction, ident, address, length, _ in log:
        half = None
        for h, base in enumerate(bases):
            if base <= address < base + config.groups * total_tiles * size:
                half = h
        if half is None:
            stray.append((direction, ident, hex(address)))
            continue
        tile = ((address - bases[half]) // size) % total_tiles
        sub = owner.get(tile)
        if sub is None:
            stray.append((direction, ident, hex(address), "skipped tile"))
            continue
        kind = 2 if direction == "write" else (0 if ident == DEFS["HX_AXI_ID_RMW"] else 1)
        credit.setdefault((sub, half), [0, 0, 0])[kind] += length
    return credit, stray


# ----------------------------------------------------------------------------
# Session
# ----------------------------------------------------------------------------
class ArraySession:
    """Stimulus with cycle stamps for subarray runs, checked against the model."""

    def __init__(self, env, config, close_timeout=24_576, quorum=1, ahead_limit=4):
        self.env = env
        self.config = config
        self.close_timeout = close_timeout
        self.quorum = quorum
        self.ahead_limit = ahead_limit
        self.packets = []
        self.controls = []
        self.frames = {}
        self.halves = {}
        self.pokes = []
        self.record_errors = []

    # Registers
    async def write_shadow(self, config):
        regs = self.env.regs
        await regs.write("CONFIG", config.register())
        await regs.write("ANT_ENABLE_LO", config.enable & 0xFFFF_FFFF)
        if self.env.build.num_ant > 32:
            await regs.write("ANT_ENABLE_HI", config.enable >> 32)
        for s in range(NUM_SUB):
            response = await write_register(self.env, SUB_CONFIG_BASE + 4 * s, config.sub_register(s))
            assert response == RESP_OKAY, f"write of SUB_CONFIG[{s}] answered {response}"

    async def configure(self):
        """Static registers, then every shadow register, each read back."""
        env = self.env
        env.ranges.clear()
        env.ranges.update(env.region_ranges(self.config))
        static = [("REGION0_BASE", env.bases[0]), ("REGION1_BASE", env.bases[1]),
                  ("CLOSE_TIMEOUT", self.close_timeout), ("WINDOW", self.ahead_limit | (self.quorum << 8))]
        for name, value in static:
            response = await env.regs.write_resp(name, value)
            assert response == RESP_OKAY, f"write of {name} answered {response}"
            seen = await env.regs.read(name)
            assert seen == value, f"{name} reads 0x{seen:x}, wrote 0x{value:x}"
        env.close_timeout = self.close_timeout
        env.ahead_limit = self.ahead_limit
        env.quorum = self.quorum
        await self.write_shadow(self.config)
        for s in range(NUM_SUB):
            seen, _ = await read_register(env, SUB_CONFIG_BASE + 4 * s)
            assert seen == self.config.sub_register(s), (
                f"SUB_CONFIG[{s}] reads 0x{seen:x}, wrote 0x{self.config.sub_register(s):x}")
        seen = await env.regs.read("CONFIG")
        assert seen == self.config.register(), f"CONFIG reads 0x{seen:x}, wrote 0x{self.config.register():x}"

    async def start(self, config=None):
        if config is not None:
            self.config = config
            await self.write_shadow(config)
        await self.env.regs.write("CTRL", 1)
        cycle = self.env.cycle
        self.controls.append((cycle, "start", self.config))
        return cycle

    async def start_checked(self, config=None):
        cycle = await self.start(config)
        status = await self.env.regs.read("STATUS")
        assert status & 0x3 == 1 and not status & (STATUS_CONFIG_ERROR | STATUS_COMMIT_REFUSED), (
            f"START refused or not running, STATUS 0x{status:x}")
        return cycle

    async def stop(self):
        await self.env.regs.write("CTRL", 2)
        cycle = self.env.cycle
        self.controls.append((cycle, "stop", None))
        return cycle

    async def commit(self, config, named=0, at=None, shadow=True):
        env = self.env
        if shadow:
            await self.write_shadow(config)
        if at is not None:
            assert env.cycle <= at, f"commit planned for cycle {at}, testbench already at {env.cycle}"
            await env.until(at)
        await env.regs.write("CTRL", CTRL_COMMIT | (named << SUBARRAYS_LSB))
        cycle = env.cycle
        self.controls.append((cycle, "commit", (config, named)))
        status = await env.regs.read("STATUS")
        return cycle, status

    # Stimulus
    def send(self, packet, at=0):
        self.env.source.send(packet, at)
        self.packets.append(packet)

    def frame(self, t, group, at, antennas=None, spacing=0, enable=None, data=None):
        from hx_model import InPacket
        env = self.env
        samples = env.random_frame() if data is None else data
        self.frames[(t, group)] = samples
        if antennas is None:
            enable = self.config.enable if enable is None else enable
            antennas = [a for a in range(env.build.num_ant) if (enable >> a) & 1]
        order = list(env.rng.permutation(antennas))
        for index, antenna in enumerate(order):
            self.send(InPacket(int(antenna), group, t, samples[antenna]), at + index * spacing)
        return samples

    def frames_at(self, keys, begin, period, spacing=0, **options):
        for index, (t, group) in enumerate(keys):
            self.frame(t, group, begin + index * period, spacing=spacing, **options)
        return begin + len(keys) * period

    async def finish(self, stop=True, limit=400_000):
        env = self.env
        await env.wait_source()
        await env.cycles(200)
        if stop:
            await self.stop()
        await env.wait_stopped(limit=limit)
        await env.cycles(200)

    def model(self, dropped_keys=()):
        """Ingest and records; record_errors marks the n-th record of (subarray, half) with ERROR."""
        ingest, integration = run_array_model(self.env.build, self.packets, self.controls, self.close_timeout,
                                              self.ahead_limit, self.quorum, dropped_keys, self.pokes,
                                              self.env.cycle, halves=self.halves)
        for sub, half, nth in self.record_errors:
            chosen = [r for r in integration.records if r.sub == sub and r.half == half]
            assert len(chosen) > nth, f"no record {nth} of subarray {sub} in half {half}"
            chosen[nth].error_from = 0
        return ingest, integration


# ----------------------------------------------------------------------------
# Register access outside the testbench's table
# ----------------------------------------------------------------------------
async def write_register(env, address, value):
    response = await env.regs.master.write(address, (value & 0xFFFF_FFFF).to_bytes(4, "little"))
    return int(response.resp)


async def read_register(env, address):
    response = await env.regs.master.read(address, 4)
    return int.from_bytes(response.data, "little"), int(response.resp)


async def read_count(env, index):
    value, _ = await read_register(env, 0x100 + 4 * index)
    return value


async def record_states(env):
    value, _ = await read_register(env, RECORD_STATE)
    return [(value >> (2 * r)) & 3 for r in range(2 * NUM_SUB)]


async def active_subs(env):
    return [(await read_register(env, ACTIVE_SUB_BASE + 4 * s))[0] for s in range(NUM_SUB)]


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def output_errors(env, integration, received=None):
    """Every packet against the model, header beat and payload exact."""
    received = env.sink.packets if received is None else received
    expected = integration.expected_packets()
    errors = []
    if len(received) != len(expected):
        errors.append(f"{len(received)} output packets, expected {len(expected)}")
    for number, (packet, (header, payload, kind, record)) in enumerate(zip(received, expected)):
        name = f"packet {number} ({kind}, {record.describe()})"
        if not packet.keep_ok or not packet.whole:
            errors.append(f"{name}: tkeep not all ones or partial beat")
        if packet.header_value != header:
            seen = read_header(packet.header_value)
            want = read_header(header)
            diff = {k: (seen[k], want[k]) for k in want if seen[k] != want[k]}
            errors.append(f"{name}: header fields (seen, expected) {diff or 'reserved bits'}")
        beats = 1 + read_header(header)["beats"]
        if packet.beats != beats:
            errors.append(f"{name}: {packet.beats} beats, expected {beats}")
            continue
        if kind == "data":
            words = np.frombuffer(packet.payload, dtype="<i4").reshape(-1, 2).astype(np.int64)
            if words.shape != payload.shape or not np.array_equal(words, payload):
                bad = np.flatnonzero((words != payload).any(axis=1)) if words.shape == payload.shape else []
                errors.append(f"{name}: {len(bad)} words differ, first {bad[:4]}")
        else:
            weights = np.frombuffer(packet.payload, dtype="<u4").astype(np.int64)
            if weights.shape != payload.shape or not np.array_equal(weights, payload):
                bad = np.flatnonzero(weights != payload) if weights.shape == payload.shape else []
                errors.append(f"{name}: weights differ at {len(bad)} counts, first {bad[:4]}")
    return errors


EVENT_NAMES = [
    "PKT_ACCEPTED", "BAD_MAGIC", "BAD_VERSION", "BAD_WIDTH", "BAD_ANTENNA", "BAD_GROUP", "BAD_LENGTH",
    "BAD_KEEP", "TRUNCATED", "OVERLONG", "LATE", "DUPLICATE", "UNANCHORED", "DROPPED_PKT", "STOPPED_PKT",
    "FRAME_ACCEPTED", "FRAME_DROPPED", "FRAME_TIMEOUT", "FRAME_INCOMPLETE", "SATURATION",
    "INTEGRATION_SENT", "TOKEN_HELD", "EXT_DISCARDED", "MEM_WRITE_ERROR", "MEM_RMW_ERROR",
    "MEM_READ_ERROR", "COMMIT_REFUSED",
]
assert all(DEFS[f"HX_EV_{name}"] == index for index, name in enumerate(EVENT_NAMES))


async def count_errors(env, ingest, integration, loose=(), exact=None):
    expected = {name: ingest.counts.get(name, 0) for name in EVENT_NAMES}
    expected["SATURATION"] = integration.saturation_beats
    expected["INTEGRATION_SENT"] = len(integration.records)
    for name in ("MEM_WRITE_ERROR", "MEM_RMW_ERROR", "MEM_READ_ERROR"):
        expected[name] = 0
    for error in env.memory.error_log:
        if error.code & 0b10:
            if error.direction == "write":
                expected["MEM_WRITE_ERROR"] += 1
            elif error.ident == DEFS["HX_AXI_ID_RMW"]:
                expected["MEM_RMW_ERROR"] += 1
            else:
                expected["MEM_READ_ERROR"] += 1
    expected.update(exact or {})
    names = EVENT_NAMES
    expected["COMMIT_REFUSED"] = ingest.refused
    seen = {}
    errors = []
    for index, name in enumerate(names):
        seen[name] = await read_count(env, index)
        if name in loose and name not in (exact or {}):
            continue
        if seen[name] != expected[name]:
            errors.append(f"COUNT {name}: {seen[name]}, expected {expected[name]}")
    return errors, seen


async def sent_errors(env, integration):
    errors = []
    for s in range(NUM_SUB):
        want = sum(1 for r in integration.records if r.sub == s)
        seen, _ = await read_register(env, SUB_SENT_BASE + 4 * s)
        if seen != want:
            errors.append(f"SUB_SENT[{s}] {seen}, expected {want}")
    return errors


def reference_packets(session, dropped_keys=()):
    """Expected packets of the team's transaction model (hx_model) for the same stimulus."""
    import hx_model

    def convert(config):
        return hx_model.Config(mode=config.mode, bits=config.bits, interval=config.intervals[0],
                               groups=config.groups, enable=config.enable, blocks=tuple(config.masks),
                               intervals=tuple(config.intervals[1:]))

    controls = []
    for control in session.controls:
        if control[1] == "commit":
            config, named = control[2]
            controls.append((control[0], "commit", convert(config), named))
        elif control[1] == "start":
            controls.append((control[0], "start", convert(control[2])))
        else:
            controls.append(control)
    pokes = [(key, tile, channel, cell, real, imag) for key, _, tile, channel, cell, real, imag in session.pokes]
    _, reference = hx_model.run_model(session.env.build, session.packets, controls, session.close_timeout,
                                      session.ahead_limit, session.quorum, dropped_keys, pokes,
                                      session.env.cycle, settled=True)
    for sub, half, nth in session.record_errors:
        chosen = [r for r in reference.records if r.sub == sub and r.half == half]
        chosen[nth].error_from = 0
    expected = []
    for record in reference.integrations():
        expected.extend(reference.packets(record))
    return expected, reference


def cross_check(session, integration, dropped_keys=()):
    """The subarray model against the team's model packet by packet, then every burst per record.

    The burst check is the testbench's readout monitor history credited to
    the team model's records (a first-frame write, a read and a write per
    further frame, one readout read).
    """
    theirs, reference = reference_packets(session, dropped_keys)
    ours = integration.expected_packets()
    errors = []
    if len(theirs) != len(ours):
        errors.append(f"model cross-check: {len(ours)} packets here, {len(theirs)} in hx_model")
    for number, ((header, payload, kind, record), (other_header, other_payload, other_kind)) in enumerate(
            zip(ours, theirs)):
        if header != other_header or kind != other_kind:
            mine, other = read_header(header), read_header(other_header)
            diff = {k: (mine[k], other[k]) for k in mine if mine[k] != other[k]}
            errors.append(f"model cross-check packet {number}: header fields (here, hx_model) {diff}")
        elif not np.array_equal(np.asarray(payload).reshape(-1), np.asarray(other_payload).reshape(-1)):
            errors.append(f"model cross-check packet {number} ({kind}): payloads differ")
    burst_errors, _ = session.env.check_records(reference)
    return errors + [f"record traffic: {text}" for text in burst_errors]


async def check_array(session, dropped_keys=(), loose=("TOKEN_HELD",), exact=None, stopped=True):
    """Outputs, counters, SUB_SENT, record states and port rules against the model.

    The expected packets are also compared with the team's transaction model,
    so a disagreement between the two models fails the test as well.
    """
    env = session.env
    ingest, integration = session.model(dropped_keys)
    errors = cross_check(session, integration, dropped_keys)
    errors += output_errors(env, integration)
    more, seen = await count_errors(env, ingest, integration, loose, exact)
    errors += more
    errors += await sent_errors(env, integration)
    if stopped:
        states = await record_states(env)
        if any(states):
            errors.append(f"RECORD_STATE {states} after the stop, every record must be FREE")
    errors += env.check_port_rules()
    for text in errors[:40]:
        env.log.error(text)
    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"
    env.log.info(f"cycle {env.cycle}: {len(integration.records)} records, {len(env.sink.packets)} packets exact: "
                 + "; ".join(r.describe() for r in integration.readout_order()))
    return ingest, integration, seen


def dropped_from_headers(env, keys, sub, interval=0):
    """Keys whose frame no header of subarray sub (at interval 0 and one key per index) shows."""
    shown = set()
    for packet in env.sink.packets:
        fields = read_header(packet.header_value)
        if fields["type"] == 0 and fields["subarray"] == sub and fields["frames"]:
            shown.add((fields["start_t"], fields["group"]))
    assert interval == 0
    return {key for key in keys if key not in shown}


def expect(errors, env, condition, text):
    if not condition:
        env.log.error(text)
        errors.append(text)


# ----------------------------------------------------------------------------
# Model self-check
# ----------------------------------------------------------------------------
def selfcheck(build, seed=1):
    """Record words and weights against direct sums, sub_tiles against the tile tables."""
    rng = np.random.default_rng(seed)
    lower = mask_of(range(num_blocks(build) // 2))
    upper = all_blocks(build) & ~lower
    config = array_config(build, [lower, upper], [0, 1], groups=1)
    ours = ArrayIntegration(build)
    frames = []
    for t in (2, 3):
        samples = rng.integers(-8, 8, size=(build.num_ant, CHANNELS, TIMES, POLS, 2))
        mask = build.all_antennas & ~(1 << int(rng.integers(build.num_ant)))
        frames.append((samples, mask))
        ours.token(Token(t, 0, mask, config, samples, epoch=0xF))
    assert [(r.sub, r.index, r.half) for r in ours.records] == [(0, 2, 0), (1, 1, 0), (0, 3, 1)]
    upper_record = ours.records[1]
    x = np.zeros((2 * build.num_ant, CHANNELS, TIMES), dtype=np.complex128)
    total = np.zeros((2 * build.num_ant, 2 * build.num_ant, CHANNELS))
    for samples, mask in frames:
        present = np.array([(mask >> a) & 1 for a in range(build.num_ant)])
        z = (samples[..., 0] + 1j * samples[..., 1]) * present[:, None, None, None]
        x = z.transpose(0, 3, 1, 2).reshape(2 * build.num_ant, CHANNELS, TIMES)
        total = total + np.einsum("ict,jct->ijc", x, np.conj(x))
    for place, tile in enumerate(upper_record.tiles):
        rows, cols = build.table(FULL)[tile]
        block = total[np.ix_(rows, cols)].transpose(2, 0, 1).reshape(CHANNELS, CELLS)
        words = upper_record.groups[0].words[place]
        assert np.array_equal(words[..., 0], block.real) and np.array_equal(words[..., 1], block.imag)
    count = np.zeros((build.num_ant, build.num_ant), dtype=np.int64)
    for _, mask in frames:
        present = np.array([(mask >> a) & 1 for a in range(build.num_ant)])
        count += np.outer(present, present)
    for (bi, bj), square in zip(block_pairs(upper), upper_record.groups[0].weights):
        assert np.array_equal(square, WEIGHT_PER_FRAME * count[8 * bi:8 * bi + 8, 8 * bj:8 * bj + 8])
    for mode in (FULL, PARALLEL):
        table = build.table(mode)
        for mask in range(1, all_blocks(build) + 1):
            tiles = sub_tiles(build, mode, mask)
            antennas = {a for b in blocks_of(mask) for a in range(8 * b, 8 * b + 8)}
            for k, (rows, cols) in enumerate(table):
                inside = {int(v) // POLS for v in rows} | {int(v) // POLS for v in cols}
                assert (k in tiles) == inside.issubset(antennas), (mode, mask, k)
    return True
