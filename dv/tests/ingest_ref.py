# ============================================================================
# ingest_ref.py : reference model of the ingest rules for unit tests
# ============================================================================
"""Packet outcomes, frame window, anchor, commit time and tokens of the input path.

The model takes whole packets with the cycle at which each was sent, and
applies the close timeout at packet granularity. Tests keep every packet well
clear of a timeout instant, because the unit's own pipeline latency is not part
of the rules. A commit is applied between two packets, so tests commit once
every packet sent before it has been decided. The SK verdict of an accepted
packet is applied at once, which gives the same tokens as a verdict written
later, because a token waits for its frame's verdict.
"""

import re
from collections import Counter
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]


# ----------------------------------------------------------------------------
# Include file
# ----------------------------------------------------------------------------
def read_defs(path=ROOT / "rtl" / "hx_defs.vh"):
    """Numeric HX_* macros of the include file, references resolved."""
    raw = {}
    for line in Path(path).read_text().splitlines():
        match = re.match(r"\s*`define\s+(HX_\w+)\s+(.+?)\s*(//.*)?$", line)
        if match:
            raw[match.group(1)] = match.group(2)

    def value(text):
        text = text.strip().replace("_", "") if "'" in text else text.strip()
        based = re.fullmatch(r"(\d+)'([bdh])([0-9a-fA-F]+)", text)
        if based:
            return int(based.group(3), {"b": 2, "d": 10, "h": 16}[based.group(2)])
        if text.startswith("`"):
            return defs[text[1:]]
        return int(text)

    defs = {}
    for name, text in raw.items():
        try:
            defs[name] = value(text)
        except (KeyError, ValueError):
            pass
    return defs


D = read_defs()
EVENT_NAMES = {D[name]: name[len("HX_EV_"):] for name in D if name.startswith("HX_EV_")}
T_MOD = 1 << D["HX_T_W"]
HALF = T_MOD >> 1


def t_later(t1, t0):
    """Serial-number rule: t1 is later than t0."""
    return 1 <= (t1 - t0) % T_MOD <= HALF - 1


def key_later(k1, k0):
    return t_later(k1[0], k0[0]) or (k1[0] == k0[0] and k1[1] > k0[1])


# ----------------------------------------------------------------------------
# Packets
# ----------------------------------------------------------------------------
BEAT_BYTES = D["HX_BEAT_BYTES"]
KEEP_ALL = (1 << D["HX_AXIS_KEEP_W"]) - 1


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def make_header(ant, group, t, width=0, length=None, magic=None, version=None):
    magic = D["HX_IN_MAGIC"] if magic is None else magic
    version = D["HX_IN_VERSION"] if version is None else version
    if length is None:
        length = D["HX_PAYLOAD8_BYTES"] if width else D["HX_PAYLOAD4_BYTES"]
    word = 0
    word |= magic << D["HX_IN_MAGIC_LSB"]
    word |= version << D["HX_IN_VERSION_LSB"]
    word |= width << D["HX_IN_WIDTH_LSB"]
    word |= ant << D["HX_IN_ANT_LSB"]
    word |= group << D["HX_IN_GROUP_LSB"]
    word |= length << D["HX_IN_LENGTH_LSB"]
    word |= (t % T_MOD) << D["HX_IN_T_LSB"]
    return word.to_bytes(BEAT_BYTES, "little")


class Packet:
    """One packet as beats of (64 bytes, keep mask, last)."""

    def __init__(self, beats):
        self.beats = beats

    @classmethod
    def build(cls, ant, group, t, payload, width=0, header_kw=None, payload_beats=None,
              keep=None, truncate=None, extra=0):
        header = make_header(ant, group, t, width, **(header_kw or {}))
        data = [payload[i:i + BEAT_BYTES] for i in range(0, len(payload), BEAT_BYTES)]
        if truncate is not None:
            data = data[:truncate]
        data = data + [bytes(BEAT_BYTES)] * extra
        beats = [[header, KEEP_ALL, False]] + [[d, KEEP_ALL, False] for d in data]
        for index, mask in (keep or {}).items():
            beats[index][1] = mask
        beats[-1][2] = True
        return cls([tuple(b) for b in beats])

    @property
    def header(self):
        return int.from_bytes(self.beats[0][0], "little")


# ----------------------------------------------------------------------------
# Model
# ----------------------------------------------------------------------------
def t_at_or_after(t, t0):
    return t == t0 or t_later(t, t0)


# ----------------------------------------------------------------------------
# Spectral kurtosis
# ----------------------------------------------------------------------------
SK_WINDOW_RESET = (D["HX_SK_UPPER_RESET"] << 16) | D["HX_SK_LOWER_RESET"]
SK_WINDOWS_RESET = sum(SK_WINDOW_RESET << (32 * s) for s in range(D["HX_NUM_SUB"]))


def sk_fails(payload, wide, window):
    """True when the packet fails the window, by the integer rule of the specification."""
    lower, upper = window & 0xFFFF, window >> 16
    raw = np.frombuffer(payload, dtype=np.uint8)
    if wide:
        fields = raw.view(np.int8).astype(np.int64).reshape(4, 256, 2, 2)
        real, imag = fields[..., 0], fields[..., 1]
    else:
        fields = raw.astype(np.int64).reshape(4, 256, 2)
        real = ((fields >> 4) ^ 8) - 8
        imag = ((fields & 15) ^ 8) - 8
    power = real * real + imag * imag
    s1 = power.sum(axis=1)
    s2 = (power * power).sum(axis=1)
    for channel in range(4):
        for pol in range(2):
            sum1, sum2 = int(s1[channel, pol]), int(s2[channel, pol])
            if sum1 == 0 or not lower * sum1 * sum1 <= sum2 << 20 <= upper * sum1 * sum1:
                return True
    return False


NUM_SUB = D["HX_NUM_SUB"]
BLOCK_BITS = D["HX_MAX_BLOCKS"]
INTERVAL_BITS = D["HX_INTERVAL_W"]
ALL_SUBS = (1 << NUM_SUB) - 1


def build_blocks(num_ant):
    """Mask of every block of the build."""
    return (1 << (num_ant // D["HX_ANT_PER_BLOCK"])) - 1


def walsh_fields(enable=0, step=0, blank=0, offset=0):
    """Global Walsh fields as carried by tokens, {offset, blank, step, enable}."""
    return (enable << D["HX_WALSH_ENABLE_LSB"] | step << D["HX_WALSH_STEP_LSB"] |
            blank << D["HX_WALSH_BLANK_LSB"] | offset << D["HX_WALSH_OFFSET_LSB"])


def walsh_indices(indices):
    """Index bus of per-antenna Walsh indices, antenna a in bits 7a+6:7a."""
    width = D["HX_WALSH_INDEX_W"]
    return sum((index & ((1 << width) - 1)) << (width * a) for a, index in enumerate(indices))


def beam_fields(enables=0, shifts=(0, 0, 0, 0), bank=0):
    """Beam fields as carried by tokens, {bank, shift[3] .. shift[0], enables}."""
    value = enables << D["HX_BEAM_ENABLE_LSB"] | bank << D["HX_BEAM_BANK_LSB"]
    for beam, shift in enumerate(shifts):
        value |= shift << (D["HX_BEAM_SHIFT_LSB"] + D["HX_BEAM_SHIFT_W"] * beam)
    return value


def beam_bank(beam):
    return beam >> D["HX_BEAM_BANK_LSB"] & 1


class Config:
    """One set of shadowed values: mode, width, groups, enables, the masks,
    intervals, SK enables and SK windows of the subarrays, the Walsh
    fields and indices, and the beam fields. After reset subarray 0 holds every block and takes
    the interval, the others are empty, and every SK enable and Walsh value
    is clear (section 5.1)."""

    def __init__(self, num_ant, groups=1, wide=0, mode=0, interval=0, ant_enable=None,
                 blocks=None, intervals=None, sk_enable=0, sk_windows=SK_WINDOWS_RESET,
                 walsh=0, walsh_index=0, beam=0):
        self.groups = groups
        self.wide = wide
        self.mode = mode
        self.blocks = list(blocks) if blocks is not None else [build_blocks(num_ant), 0, 0, 0]
        self.intervals = list(intervals) if intervals is not None else [interval, 0, 0, 0]
        self.interval = self.intervals[0]
        self.sk_enable = sk_enable
        self.sk_windows = sk_windows
        self.walsh = walsh
        self.walsh_index = walsh_index
        self.beam = beam
        self.enabled = set(range(num_ant)) if ant_enable is None else {
            a for a in range(num_ant) if (ant_enable >> a) & 1}
        self.cfg = ((groups << D["HX_CFG_GROUPS_LSB"]) |
                    (self.interval << D["HX_CFG_INTERVAL_LSB"]) |
                    (wide << D["HX_CFG_WIDTH_LSB"]) | (mode << D["HX_CFG_MODE_LSB"]))

    @property
    def blocks_word(self):
        return sum(b << (BLOCK_BITS * s) for s, b in enumerate(self.blocks))

    @property
    def intervals_word(self):
        return sum(n << (INTERVAL_BITS * s) for s, n in enumerate(self.intervals))

    def merged(self, shadow, named, num_ant):
        """The values after a commit naming the subarrays in bit mask named:
        global fields (the Walsh and beam values among them) from the shadow, named
        subarrays from the shadow, the others unchanged."""
        blocks = [shadow.blocks[s] if named >> s & 1 else self.blocks[s] for s in range(NUM_SUB)]
        intervals = [shadow.intervals[s] if named >> s & 1 else self.intervals[s]
                     for s in range(NUM_SUB)]
        sk_enable = 0
        sk_windows = 0
        for s in range(NUM_SUB):
            side = shadow if named >> s & 1 else self
            sk_enable |= side.sk_enable & 1 << s
            sk_windows |= side.sk_windows & 0xFFFFFFFF << (32 * s)
        return Config(num_ant, shadow.groups, shadow.wide, shadow.mode,
                      ant_enable=shadow.enable_mask, blocks=blocks, intervals=intervals,
                      sk_enable=sk_enable, sk_windows=sk_windows, walsh=shadow.walsh,
                      walsh_index=shadow.walsh_index, beam=shadow.beam)

    def sk_window(self, ant):
        """SK window that judges antenna ant, or None when its packets pass unjudged."""
        block = ant // D["HX_ANT_PER_BLOCK"]
        for s in range(NUM_SUB):
            if self.blocks[s] >> block & 1:
                if self.sk_enable >> s & 1:
                    return self.sk_windows >> (32 * s) & 0xFFFFFFFF
                return None
        return None

    @property
    def enable_mask(self):
        return sum(1 << a for a in self.enabled)

    @property
    def slots(self):
        return 2 if self.wide else 1

    @property
    def beats(self):
        return D["HX_PAYLOAD8_BEATS"] if self.wide else D["HX_PAYLOAD4_BEATS"]

    @property
    def length(self):
        return D["HX_PAYLOAD8_BYTES"] if self.wide else D["HX_PAYLOAD4_BYTES"]


class Entry:
    def __init__(self, key, dropped, cycle, config, epoch):
        self.key = key
        self.dropped = dropped
        self.closed = False
        self.bitmap = set()
        self.valid = set()
        self.opened = cycle
        self.config = config
        self.epoch = epoch


class IngestRef:
    def __init__(self, num_ant, groups=1, wide=0, mode=0, interval=0, ant_enable=None,
                 close_timeout=24576, ahead_limit=4, quorum=2, num_slots=None, blocks=None,
                 intervals=None, walsh=0, walsh_index=0, beam=0):
        self.num_ant = num_ant
        self.shadow = Config(num_ant, groups, wide, mode, interval, ant_enable, blocks, intervals,
                             walsh=walsh, walsh_index=walsh_index, beam=beam)
        self.close_timeout = close_timeout
        self.ahead_limit = ahead_limit
        self.quorum = quorum
        self.free_slots = D["HX_NUM_SLOTS"] if num_slots is None else num_slots
        self.running = False
        self.hwm = None
        self.anchor = None
        self.candidate = None
        self.window = []
        self.tokens = []
        self.events = Counter()
        self.frame_data = {}
        self.frame_wide = {}
        self.outcomes = []
        self.last_accepted = None
        self.sk_flags = []
        # Configuration on both sides of the commit time, kept back to floor
        reset = Config(num_ant)
        self.low = reset
        self.high = reset
        self.epoch_low = 0
        self.epoch_high = 0
        self.commit_t = None
        self.floor = None
        self.pending = False
        self.commits_done = 0
        self.acks = 0
        self.refusals = []
        self.frame_index = {}
        self.active = reset

    # Configuration
    @property
    def cfg(self):
        return self.shadow.cfg

    @property
    def enable_mask(self):
        return self.shadow.enable_mask

    def set_shadow(self, **kw):
        """New shadow values; the Walsh and beam registers keep theirs unless given."""
        kw.setdefault("walsh", self.shadow.walsh)
        kw.setdefault("walsh_index", self.shadow.walsh_index)
        kw.setdefault("beam", self.shadow.beam)
        self.shadow = Config(self.num_ant, **kw)
        return self.shadow

    def config_of(self, t):
        """Configuration and epoch of the frames at t (at or after floor)."""
        if self.commit_t is not None and t_at_or_after(t, self.commit_t):
            return self.high, self.epoch_high
        return self.low, self.epoch_low

    def older_than_kept(self, t):
        """t is before the t_c of the commit before the newest accepted one."""
        return self.floor is not None and not t_at_or_after(t, self.floor)

    def commit_span(self, named):
        """m of section 5.3: the largest interval among the named subarrays,
        old and new, of the masks that hold a block; 0 when none does."""
        counted = [0]
        for s in range(NUM_SUB):
            if named >> s & 1:
                if self.high.blocks[s]:
                    counted.append(self.high.intervals[s])
                if self.shadow.blocks[s]:
                    counted.append(self.shadow.intervals[s])
        return max(counted)

    def commit(self, named=ALL_SUBS):
        """COMMIT accepted by hx_csr, naming the subarrays in bit mask named;
        ignored while stopped or pending."""
        if not self.running or self.pending:
            return None
        self.acks += 1
        new = self.high.merged(self.shadow, named, self.num_ant)
        if self.anchor is None:
            self.low = self.high = new
            self.epoch_high ^= named
            self.epoch_low = self.epoch_high
            self.commit_t = None
            self.floor = None
            self.commits_done += 1
            self.active = new
            return None
        m = self.commit_span(named)
        self.floor = self.commit_t
        self.commit_t = (((self.anchor >> m) + 1) << m) % T_MOD
        self.low, self.epoch_low = self.high, self.epoch_high
        self.high = new
        self.epoch_high ^= named
        self.pending = True
        return self.commit_t

    def commit_timed(self, time, named=ALL_SUBS):
        """Timed COMMIT with t_c = time. Returns None when ignored (stopped or
        pending), "multiple" or "late" for a rule 11 refusal, else "accepted".
        An accepted one is pending even when no frame has opened."""
        if not self.running or self.pending:
            return None
        self.acks += 1
        time %= T_MOD
        m = self.commit_span(named)
        if time & ((1 << m) - 1):
            self.refusals.append("multiple")
            return "multiple"
        if self.anchor is not None and not t_later(time, self.anchor):
            self.refusals.append("late")
            return "late"
        new = self.high.merged(self.shadow, named, self.num_ant)
        self.floor = self.commit_t
        self.commit_t = time
        self.low, self.epoch_low = self.high, self.epoch_high
        self.high = new
        self.epoch_high ^= named
        self.pending = True
        return "accepted"

    # Control
    def start(self):
        self.running = True
        self.hwm = None
        self.anchor = None
        self.candidate = None
        self.low = self.high = self.shadow
        self.epoch_high ^= ALL_SUBS
        self.epoch_low = self.epoch_high
        self.commit_t = None
        self.floor = None
        self.pending = False
        self.active = self.shadow

    def stop(self, cycle=None):
        # A stop closes the frames at once, so a packet still arriving is late
        last = self.last_accepted
        if cycle is not None and last is not None and cycle < last["end"]:
            entry = last["entry"]
            entry.bitmap.discard(last["ant"])
            entry.valid.discard(last["ant"])
            if last["flagged"]:
                self.sk_flags.pop()
            del self.frame_data[entry.key][last["ant"]]
            self.events["PKT_ACCEPTED"] -= 1
            self.events["LATE"] += 1
            self.outcomes[-1] = "LATE"
        self.last_accepted = None
        self.pending = False
        for entry in self.window:
            entry.closed = True
        self.retire()
        self.tokens.append({"stop": 1})
        self.running = False

    def reset(self):
        self.__init__(self.num_ant, close_timeout=self.close_timeout,
                      ahead_limit=self.ahead_limit, quorum=self.quorum)

    def release(self, count=1):
        self.free_slots += count

    # Time
    def advance(self, cycle):
        for entry in self.window:
            if not entry.closed and cycle - entry.opened >= self.close_timeout:
                entry.closed = True
                self.events["FRAME_TIMEOUT"] += 1
        self.retire()

    def retire(self):
        while self.window and self.window[0].closed:
            entry = self.window.pop(0)
            self.hwm = entry.key
            if entry.dropped:
                continue
            mask = sum(1 << a for a in entry.valid)
            self.tokens.append({"stop": 0, "t": entry.key[0], "group": entry.key[1],
                                "mask": mask, "cfg": entry.config.cfg,
                                "blocks": entry.config.blocks_word,
                                "intervals": entry.config.intervals_word, "epochs": entry.epoch,
                                "walsh": entry.config.walsh, "beam": entry.config.beam})
            self.events["FRAME_ACCEPTED"] += 1
            if not entry.config.enabled <= entry.bitmap:
                self.events["FRAME_INCOMPLETE"] += 1
            self.active = entry.config
            if self.pending and entry.epoch == self.epoch_high:
                self.pending = False
                self.commits_done += 1

    # Packets
    def packet(self, packet, cycle):
        self.advance(cycle)
        outcome = self._outcome(packet, cycle)
        self.events[outcome] += 1
        self.outcomes.append(outcome)
        self.retire()
        return outcome

    def _outcome(self, packet, cycle):
        header_data, header_keep, header_last = packet.beats[0]
        word = packet.header
        if not self.running:
            return "STOPPED_PKT"
        if field(word, D["HX_IN_MAGIC_LSB"], D["HX_IN_MAGIC_W"]) != D["HX_IN_MAGIC"]:
            return "BAD_MAGIC"
        if field(word, D["HX_IN_VERSION_LSB"], D["HX_IN_VERSION_W"]) != D["HX_IN_VERSION"]:
            return "BAD_VERSION"
        t = field(word, D["HX_IN_T_LSB"], D["HX_IN_T_W"])
        ant = field(word, D["HX_IN_ANT_LSB"], D["HX_IN_ANT_W"])
        group = field(word, D["HX_IN_GROUP_LSB"], D["HX_IN_GROUP_W"])

        # A t older than every configuration kept skips the four configuration
        # checks and is late, because such a t is always behind the high-water mark
        old = self.older_than_kept(t)
        config, epoch = self.config_of(t)
        if not old:
            if field(word, D["HX_IN_WIDTH_LSB"], D["HX_IN_WIDTH_W"]) != config.wide:
                return "BAD_WIDTH"
            if ant >= self.num_ant or ant not in config.enabled:
                return "BAD_ANTENNA"
            if group >= config.groups:
                return "BAD_GROUP"
            if field(word, D["HX_IN_LENGTH_LSB"], D["HX_IN_LENGTH_W"]) != config.length:
                return "BAD_LENGTH"
        if header_keep != KEEP_ALL:
            return "BAD_KEEP"
        if header_last:
            return "TRUNCATED"
        key = (t, group)
        if old:
            if self.hwm is None or key_later(key, self.hwm):
                raise AssertionError(f"packet of t = {t}, older than the configurations kept, "
                                     f"is not behind the high-water mark {self.hwm}")
            return "LATE"

        # Frame checks
        if self.hwm is not None and not key_later(key, self.hwm):
            return "LATE"
        entry = next((e for e in self.window if e.key == key), None)
        if entry is not None:
            if entry.dropped:
                return "DROPPED_PKT"
            if ant in entry.bitmap:
                return "DUPLICATE"
            if entry.closed:
                return "LATE"
        else:
            if not self._anchored(t, ant):
                return "UNANCHORED"
            if len(self.window) == 2:
                if not key_later(key, self.window[0].key):
                    return "LATE"
                self.window[0].closed = True
                self.retire()
            if self.anchor is None or t_later(t, self.anchor):
                self.anchor = t
            dropped = self.free_slots < config.slots
            if dropped:
                self.events["FRAME_DROPPED"] += 1
            else:
                self.free_slots -= config.slots
            entry = Entry(key, dropped, cycle, config, epoch)
            if not dropped:
                self.frame_index[key] = config.walsh_index
            position = len([e for e in self.window if key_later(key, e.key)])
            self.window.insert(position, entry)
            if dropped:
                return "DROPPED_PKT"

        # Payload checks, with beat i at cycle + 1 + i. A frame that times out
        # under the packet makes it late from its next beat on.
        beats = packet.beats[1:]
        expected = entry.config.beats
        close_at = entry.opened + self.close_timeout
        for index, (data, keep, last) in enumerate(beats):
            if cycle + 1 + index >= close_at:
                return "LATE"
            if keep != KEEP_ALL:
                return "BAD_KEEP"
            if last and index != expected - 1:
                return "TRUNCATED"
            if not last and index == expected - 1:
                return "OVERLONG"
            if last:
                break
        entry.bitmap.add(ant)
        payload = b"".join(b[0] for b in beats)
        self.frame_data.setdefault(key, {})[ant] = payload
        self.frame_wide[key] = entry.config.wide

        # SK verdict with the values of the frame's own configuration
        window = entry.config.sk_window(ant)
        flagged = window is not None and sk_fails(payload, entry.config.wide, window)
        if flagged:
            self.sk_flags.append(ant)
        else:
            entry.valid.add(ant)
        self.last_accepted = {"entry": entry, "ant": ant, "end": cycle + len(packet.beats),
                              "flagged": flagged}
        if entry.config.enabled <= entry.bitmap:
            entry.closed = True
        return "PKT_ACCEPTED"

    def _anchored(self, t, ant):
        if self.anchor is not None:
            difference = (t - self.anchor) % T_MOD
            if difference == 0 or difference >= HALF or difference <= self.ahead_limit:
                return True
        if self.candidate is not None and self.candidate[0] == t:
            self.candidate[1].add(ant)
        else:
            self.candidate = (t, {ant})
        if len(self.candidate[1]) >= self.quorum:
            self.candidate = None
            return True
        return False

    # Frame buffer words
    @staticmethod
    def slot_word(payload, ch, chunk, wide=0, second=0):
        """256-bit word of one antenna, channel and slot chunk, as an integer.

        At 8 bits, 8-bit chunk k = 16 * second + chunk holds times 8k to 8k+7
        and comes from payload beat 16 * ch + k / 2.
        """
        half = D["HX_FTBUF_WORD_W"] // 8
        if wide:
            k = D["HX_CHUNKS_PER_CH"] * second + chunk
            beat = ch * D["HX_BEATS8_PER_CH"] + k // 2
            start = beat * BEAT_BYTES + (k % 2) * half
        else:
            beat = ch * D["HX_BEATS4_PER_CH"] + chunk // 2
            start = beat * BEAT_BYTES + (chunk % 2) * half
        return int.from_bytes(payload[start:start + half], "little")
