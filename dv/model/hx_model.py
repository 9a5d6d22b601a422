# ============================================================================
# hx_model.py : transaction model of hx_xeng
# ============================================================================

from dataclasses import dataclass, field as dataclass_field

import numpy as np

from hx_packets import DEFS, KEEP_ALL, PAYLOAD_BEATS, PAYLOAD_BYTES, WIDTH_CODE, output_header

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
ERROR_EVENTS = {"write": "MEM_WRITE_ERROR", "rmw": "MEM_RMW_ERROR", "readout": "MEM_READ_ERROR"}

EVENTS = [
    "PKT_ACCEPTED", "BAD_MAGIC", "BAD_VERSION", "BAD_WIDTH", "BAD_ANTENNA",
    "BAD_GROUP", "BAD_LENGTH", "BAD_KEEP", "TRUNCATED", "OVERLONG", "LATE",
    "DUPLICATE", "UNANCHORED", "DROPPED_PKT", "STOPPED_PKT", "FRAME_ACCEPTED",
    "FRAME_DROPPED", "FRAME_TIMEOUT", "FRAME_INCOMPLETE", "SATURATION",
    "INTEGRATION_SENT", "TOKEN_HELD", "EXT_DISCARDED", "MEM_WRITE_ERROR",
    "MEM_RMW_ERROR", "MEM_READ_ERROR",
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
    shift = max(interval_old, interval_new)
    return ((((t_new & T_MASK) >> shift) + 1) << shift) & T_MASK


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
        self._tables = {mode: self._table(mode) for mode in self.tiles}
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

    def table(self, mode):
        return self._tables[mode]

    def diagonal_tiles(self, mode):
        return [k for k, (rows, cols) in enumerate(self._tables[mode]) if rows[0] == cols[0]]

    def group_bytes(self, mode):
        return self.tiles[mode] * CHANNELS * CELLS * WORD_BYTES

    def word_address(self, base, groups_tiles, group, tile, channel, row, col):
        return base + ((((group * groups_tiles + tile) * CHANNELS + channel) * CELLS)
                       + DIM * row + col) * WORD_BYTES


@dataclass
class Config:
    """Shadow or active configuration (CONFIG register and antenna enables)."""
    mode: int = DEFS["HX_MODE_FULL"]
    bits: int = 4
    interval: int = 0
    groups: int = 1
    enable: int = 0

    @property
    def width_code(self):
        return WIDTH_CODE[self.bits]

    def register(self):
        return (self.mode | (self.width_code << 1) | (self.interval << 4) | (self.groups << 16))

    @property
    def legal(self):
        return 1 <= self.groups <= DEFS["HX_MAX_GROUPS"] and self.interval <= DEFS["HX_MAX_INTERVAL"]

    def copy(self, **changes):
        values = dict(mode=self.mode, bits=self.bits, interval=self.interval, groups=self.groups,
                      enable=self.enable)
        values.update(changes)
        return Config(**values)


# ----------------------------------------------------------------------------
# Products of one frame
# ----------------------------------------------------------------------------
def signal_matrix(samples):
    """(antenna, channel, time, pol, re/im) to real and imaginary (signal, channel, time)."""
    x = np.asarray(samples, dtype=np.int64)
    x = x.transpose(0, 3, 1, 2, 4).reshape(-1, x.shape[1], x.shape[2], 2)
    return x[..., 0], x[..., 1]


def frame_products(build, mode, samples, mask):
    """Tile words of one frame as (tile, channel, cell, re/im), absent antennas flagged."""
    present = np.array([(mask >> a) & 1 for a in range(build.num_ant)], dtype=np.int64)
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


def pair_weights(build, mask):
    present = np.array([(mask >> a) & 1 for a in range(build.num_ant)], dtype=np.int64)
    both = np.outer(present, present)
    rows, cols = np.triu_indices(build.num_ant)
    return both[rows, cols] * WEIGHT_PER_FRAME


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
    epoch: int = 0


@dataclass
class Entry:
    key: tuple
    opened: int
    dropped: bool
    bitmap: int = 0
    closed: bool = False
    samples: dict = dataclass_field(default_factory=dict)
    config: Config = None
    epoch: int = 0


@dataclass
class Commit:
    """One COMMIT write as the model resolved it."""
    cycle: int
    config: Config
    outcome: str
    t_new: int = None
    t_c: int = None
    done_cycle: int = None


class IngestModel:
    """Header checks, frame window, anchor and tokens, driven by cycle stamps.

    Timeouts are decided from the packet cycles. Any packet event closer than
    margin cycles to a timeout or a stop makes the outcome depend on the
    design's pipeline, and Undetermined is raised instead of a guess. The same
    margin applies between a COMMIT and a header that moves the newest t, and
    between a COMMIT and the token that completes a pending one.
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
        self.epoch = 0
        self.pending = None
        self.newest_t = None
        self.newest_cycle = None
        self.commits = []
        self.active = None
        self.previous = None

    # Control
    def start(self, cycle, config):
        self.advance(cycle)
        self._cancel(cycle)
        self.running = True
        self.config = config
        self.active = config
        self.epoch ^= 1
        self.previous = None
        self.newest_t = None
        self.newest_cycle = None
        self.hwm = None
        self.anchor = None
        self.candidate_t = None
        self.candidates = set()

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

    def commit(self, cycle, config):
        """COMMIT written in this cycle with the shadow values config."""
        self.advance(cycle)
        record = Commit(cycle, config, None)
        self.commits.append(record)
        if not self.running:
            record.outcome = "ignored"
            return record
        if self.pending is not None:
            record.outcome = "refused"
            return record
        if not config.legal:
            record.outcome = "illegal"
            return record
        for done in self.commits[:-1]:
            if done.done_cycle is not None and abs(done.done_cycle - cycle) <= self.margin:
                raise Undetermined(f"COMMIT at cycle {cycle} meets the token that completed a commit")
        if self.newest_t is None:
            record.outcome = "at_once"
            record.done_cycle = cycle
            self.config = config
            self.active = config
            self.epoch ^= 1
            self.previous = None
            return record
        if self.newest_cycle is not None and abs(self.newest_cycle - cycle) <= self.margin:
            raise Undetermined(f"COMMIT at cycle {cycle} meets the frame opened at {self.newest_cycle}")
        record.outcome = "pending"
        record.t_new = self.newest_t
        record.t_c = commit_time(self.newest_t, self.config.interval, config.interval)
        self.pending = record
        return record

    def config_of(self, t):
        """Configuration and epoch that a frame of time index t takes."""
        if self.pending is not None and at_or_after(t, self.pending.t_c):
            return self.pending.config, self.epoch ^ 1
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
                self.epoch ^= 1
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
                if entry.bitmap == entry.config.enable:
                    entry.closed = True
                    self.closes["complete"] += 1
                    self._emit()
        packet.outcome = outcome
        self.counts[outcome] += 1
        return outcome


# ----------------------------------------------------------------------------
# Integration, long-term accumulation and readout
# ----------------------------------------------------------------------------
class GroupState:
    def __init__(self, build, mode):
        self.frames = 0
        self.words = np.zeros((build.tiles[mode], CHANNELS, CELLS, 2), dtype=np.int64)
        self.weights = np.zeros(build.pairs, dtype=np.int64)
        self.saturated = False


class Integration:
    def __init__(self, build, config, index, region, epoch=0):
        self.build = build
        self.config = config
        self.index = index
        self.region = region
        self.epoch = epoch
        self.groups = [GroupState(build, config.mode) for _ in range(config.groups)]
        self.error_from = None

    @property
    def start_t(self):
        return (self.index << self.config.interval) & T_MASK


class IntegrationModel:
    """Boundaries, regions, first frames, saturating RMW, weights and packets."""

    def __init__(self, build, first_region=0):
        self.build = build
        self.next_region = first_region
        self.current = None
        self.finished = []
        self.pokes = {}
        self.saturation_beats = 0
        self.error_counts = {name: 0 for name in ERROR_EVENTS.values()}

    def poke(self, key, tile, channel, cell, real=None, imag=None):
        """Overwrite one word just after frame key was written."""
        self.pokes.setdefault(key, []).append((tile, channel, cell, real, imag))

    def _end(self):
        if self.current is not None:
            self.finished.append(self.current)
            self.current = None

    def token(self, token):
        if token.stop:
            self._end()
            return
        config = token.config
        index = (token.t & T_MASK) >> config.interval
        if self.current is None or self.current.index != index or self.current.epoch != token.epoch:
            self._end()
            self.current = Integration(self.build, config, index, self.next_region, token.epoch)
            self.next_region ^= 1
        state = self.current.groups[token.group]
        contribution = frame_products(self.build, config.mode, token.samples, token.mask)
        if state.frames == 0:
            state.words = contribution.copy()
        else:
            old = state.words
            total = old + contribution
            stuck = old == SAT
            overflow = (~stuck) & ((total > LTA_MAX) | (total < LTA_MIN))
            state.words = np.where(stuck | overflow, SAT, total)
            beats = overflow.reshape(-1, CELLS_PER_BEAT * 2).any(axis=1)
            self.saturation_beats += int(beats.sum())
            state.saturated |= bool(overflow.any())
        for tile, channel, cell, real, imag in self.pokes.get((token.t & T_MASK, token.group), []):
            if real is not None:
                state.words[tile, channel, cell, 0] = real
            if imag is not None:
                state.words[tile, channel, cell, 1] = imag
        state.frames += 1
        state.weights += pair_weights(self.build, token.mask)

    def integrations(self):
        done = list(self.finished)
        if self.current is not None:
            done.append(self.current)
        return done

    # ------------------------------------------------------------------------
    # Memory error responses
    # ------------------------------------------------------------------------
    def memory_spans(self):
        """Response and beat ordinals of each integration and group, per kind and region.

        Each region is used by one integration at a time, and an integration's
        RMW reads, writes and readout reads of a region all end before the
        next integration in that region starts, so the ordinals since reset
        of one kind in one region run through the integrations in order.
        The readout reads the groups with frames in group order.
        """
        spans = {}
        ends = {}
        for integration in self.integrations():
            size = self.build.group_bytes(integration.config.mode)
            for group, state in enumerate(integration.groups):
                if not state.frames:
                    continue
                lengths = {
                    "write": state.frames * size // BURST_BYTES,
                    "rmw": (state.frames - 1) * size // BEAT_BYTES,
                    "readout": size // BEAT_BYTES,
                }
                for kind, length in lengths.items():
                    key = (kind, integration.region)
                    first = ends.get(key, 0)
                    ends[key] = first + length
                    spans.setdefault(key, []).append((first, first + length, integration, group))
        return spans

    def memory_errors(self, errors):
        """Apply error responses (kind, region, ordinal): counts, then the ERROR bit.

        A write response or RMW read beat error marks every packet of its
        integration. A readout read error is seen only after the data
        packet's header has left, so it marks the weight packet of its group
        and every later packet of the integration.
        """
        spans = self.memory_spans()
        unplaced = []
        for kind, region, ordinal in errors:
            self.error_counts[ERROR_EVENTS[kind]] += 1
            owner = [s for s in spans.get((kind, region), []) if s[0] <= ordinal < s[1]]
            if not owner:
                unplaced.append((kind, region, ordinal))
                continue
            _, _, integration, group = owner[0]
            first = 0 if kind != "readout" else 2 * group + 1
            if integration.error_from is None or first < integration.error_from:
                integration.error_from = first
        return unplaced

    def packets(self, integration):
        """Expected (header value, payload array, kind) of one integration, in order."""
        build = self.build
        config = integration.config
        tiles = build.tiles[config.mode]
        flagged = integration.error_from
        out = []
        for group, state in enumerate(integration.groups):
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
                "index": integration.index,
                "start_t": integration.start_t,
                "frames": state.frames,
                "tiles": tiles,
                "antennas": build.num_ant,
            }
            data_beats = tiles * CHANNELS * CELLS // CELLS_PER_BEAT
            weight_beats = build.pairs // DEFS["HX_WEIGHTS_PER_BEAT"]
            words = state.words.reshape(-1, 2) if state.frames else np.zeros((tiles * CHANNELS * CELLS, 2), dtype=np.int64)
            data_error = int(flagged is not None and 2 * group >= flagged)
            weight_error = int(flagged is not None and 2 * group + 1 >= flagged)
            out.append((output_header(dict(fields, type=DEFS["HX_OUT_TYPE_DATA"], beats=data_beats,
                                           error=data_error)),
                        words, "data"))
            out.append((output_header(dict(fields, type=DEFS["HX_OUT_TYPE_WEIGHT"], beats=weight_beats,
                                           error=weight_error)),
                        state.weights, "weight"))
        return out

    def memory_traffic(self, build, bases):
        """Expected bytes per region: (RMW reads, readout reads, writes)."""
        traffic = {region: [0, 0, 0] for region in range(len(bases))}
        for integration in self.integrations():
            size = build.group_bytes(integration.config.mode)
            for state in integration.groups:
                if state.frames == 0:
                    continue
                entry = traffic[integration.region]
                entry[0] += (state.frames - 1) * size
                entry[1] += size
                entry[2] += state.frames * size
        return traffic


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
              end_cycle=None, margin=64, first_region=0, memory_errors=()):
    """Run ingest and integration over packets and controls in cycle order.

    controls holds (cycle, "start", config), (cycle, "commit", config) and
    (cycle, "stop", None). memory_errors holds (kind, region, ordinal) of the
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
            ingest.commit(cycle, item[2])
        else:
            ingest.stop(cycle)
    if end_cycle is not None:
        ingest.finish(end_cycle)
    integration = IntegrationModel(build, first_region)
    for key, tile, channel, cell, real, imag in pokes:
        integration.poke(key, tile, channel, cell, real, imag)
    for token in ingest.tokens:
        integration.token(token)
    unplaced = integration.memory_errors(memory_errors)
    if unplaced:
        raise AssertionError(f"error responses outside the expected memory traffic: {unplaced[:4]}")
    return ingest, integration
