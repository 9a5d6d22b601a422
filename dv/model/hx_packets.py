# ============================================================================
# hx_packets.py : input packet builder and output packet parser
# ============================================================================

import re
from pathlib import Path

import numpy as np

DEFS_PATH = Path(__file__).resolve().parents[2] / "rtl" / "hx_defs.vh"
REGS_PATH = Path(__file__).resolve().parents[2] / "rtl" / "hx_regs.vh"


# ----------------------------------------------------------------------------
# Include file
# ----------------------------------------------------------------------------
def _literal(text, table):
    text = text.strip()
    if text.startswith("`"):
        return table[text[1:]]
    sized = re.fullmatch(r"(\d+)?'([bdh])([0-9a-fA-F_]+)", text)
    if sized:
        base = {"b": 2, "d": 10, "h": 16}[sized.group(2)]
        return int(sized.group(3).replace("_", ""), base)
    return int(text.replace("_", ""), 0)


def load_defs(path=DEFS_PATH):
    """Every plain `define of the include file, by its full name."""
    table = {}
    for line in Path(path).read_text().splitlines():
        text = line.split("//", 1)[0].strip()
        match = re.fullmatch(r"`define\s+(\w+)\s+(.+)", text)
        if not match:
            continue
        try:
            table[match.group(1)] = _literal(match.group(2), table)
        except (KeyError, ValueError):
            continue
    return table


DEFS = load_defs()
REG_DEFS = load_defs(REGS_PATH)


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def put(value, lsb, width, data):
    mask = (1 << width) - 1
    return (value & ~(mask << lsb)) | ((data & mask) << lsb)


# ----------------------------------------------------------------------------
# Input packets
# ----------------------------------------------------------------------------
BEAT_BYTES = DEFS["HX_BEAT_BYTES"]
KEEP_ALL = (1 << DEFS["HX_AXIS_KEEP_W"]) - 1
WIDTH_CODE = {4: DEFS["HX_WIDTH_4BIT"], 8: DEFS["HX_WIDTH_8BIT"]}
PAYLOAD_BYTES = {4: DEFS["HX_PAYLOAD4_BYTES"], 8: DEFS["HX_PAYLOAD8_BYTES"]}
PAYLOAD_BEATS = {4: DEFS["HX_PAYLOAD4_BEATS"], 8: DEFS["HX_PAYLOAD8_BEATS"]}

IN_FIELDS = {
    "magic":   ("HX_IN_MAGIC_LSB", "HX_IN_MAGIC_W"),
    "version": ("HX_IN_VERSION_LSB", "HX_IN_VERSION_W"),
    "width":   ("HX_IN_WIDTH_LSB", "HX_IN_WIDTH_W"),
    "antenna": ("HX_IN_ANT_LSB", "HX_IN_ANT_W"),
    "group":   ("HX_IN_GROUP_LSB", "HX_IN_GROUP_W"),
    "length":  ("HX_IN_LENGTH_LSB", "HX_IN_LENGTH_W"),
    "t":       ("HX_IN_T_LSB", "HX_IN_T_W"),
}


def payload_bytes(samples, bits):
    """Payload of one antenna: samples is (channel, time, polarization, re/im)."""
    samples = np.asarray(samples, dtype=np.int64)
    if bits == 4:
        nibble = (1 << DEFS["HX_NIBBLE_W"]) - 1
        packed = ((samples[..., 0] & nibble) << DEFS["HX_NIBBLE_W"]) | (samples[..., 1] & nibble)
        return packed.astype(np.uint8).reshape(-1).tobytes()
    return (samples & 0xFF).astype(np.uint8).reshape(-1).tobytes()


def unpack_payload(data, bits):
    """Inverse of payload_bytes, written from the byte table directly."""
    raw = np.frombuffer(bytes(data), dtype=np.uint8).astype(np.int64)
    channels = DEFS["HX_CH_PER_FRAME"]
    times = DEFS["HX_TIMES_PER_FRAME"]
    pols = DEFS["HX_POLS"]
    out = np.zeros((channels, times, pols, 2), dtype=np.int64)
    if bits == 4:
        per_channel = DEFS["HX_BEATS4_PER_CH"]
        per_beat = DEFS["HX_TIMES4_PER_BEAT"]
        for beat in range(PAYLOAD_BEATS[4]):
            channel = beat // per_channel
            for k in range(BEAT_BYTES):
                value = raw[beat * BEAT_BYTES + k]
                time = per_beat * (beat % per_channel) + k // 2
                real = value >> 4
                imag = value & 0xF
                out[channel, time, k % 2] = (real - 16 if real > 7 else real,
                                             imag - 16 if imag > 7 else imag)
    else:
        per_channel = DEFS["HX_BEATS8_PER_CH"]
        per_beat = DEFS["HX_TIMES8_PER_BEAT"]
        signed = np.where(raw > 127, raw - 256, raw)
        for beat in range(PAYLOAD_BEATS[8]):
            channel = beat // per_channel
            for m in range(BEAT_BYTES // 4):
                base = beat * BEAT_BYTES + 4 * m
                time = per_beat * (beat % per_channel) + m
                out[channel, time, 0] = signed[base:base + 2]
                out[channel, time, 1] = signed[base + 2:base + 4]
    return out


def header_beat(fields, table=IN_FIELDS):
    value = 0
    for name, data in fields.items():
        lsb, width = table[name]
        value = put(value, DEFS[lsb], DEFS[width], data)
    return value


def parse_input_header(value):
    return {name: field(value, DEFS[lsb], DEFS[width]) for name, (lsb, width) in IN_FIELDS.items()}


def input_packet(antenna, group, t, samples, bits=4, **changes):
    """Beats (tdata, tkeep, tlast) of one input packet.

    changes may override header fields (magic, version, width, antenna,
    group, length, t) and shape the stream: header_keep, header_last,
    payload_keep (beat index and keep value), payload_beats (beats sent,
    tlast on the last of them) and extra_beats (beats after the expected
    last one, tlast on the final one).
    """
    header = {
        "magic": DEFS["HX_IN_MAGIC"],
        "version": DEFS["HX_IN_VERSION"],
        "width": WIDTH_CODE[bits],
        "antenna": antenna,
        "group": group,
        "length": PAYLOAD_BYTES[bits],
        "t": t & 0xFFFFFFFF,
    }
    for name in IN_FIELDS:
        if name in changes:
            header[name] = changes[name]
    data = payload_bytes(samples, bits)
    words = [int.from_bytes(data[i:i + BEAT_BYTES], "little")
             for i in range(0, len(data), BEAT_BYTES)]

    if changes.get("header_last"):
        return [(header_beat(header), changes.get("header_keep", KEEP_ALL), 1)]

    count = changes.get("payload_beats", len(words))
    extra = changes.get("extra_beats", 0)
    payload = [words[i % len(words)] for i in range(count + extra)]
    beats = [(header_beat(header), changes.get("header_keep", KEEP_ALL), 0)]
    bad_beat, bad_keep = changes.get("payload_keep", (None, KEEP_ALL))
    for index, word in enumerate(payload):
        keep = bad_keep if index == bad_beat else KEEP_ALL
        beats.append((word, keep, int(index == len(payload) - 1)))
    return beats


# ----------------------------------------------------------------------------
# Output packets
# ----------------------------------------------------------------------------
OUT_FIELDS = {
    "magic":     ("HX_OUT_MAGIC_LSB", "HX_OUT_MAGIC_W"),
    "version":   ("HX_OUT_VERSION_LSB", "HX_OUT_VERSION_W"),
    "type":      ("HX_OUT_TYPE_LSB", "HX_OUT_TYPE_W"),
    "interval":  ("HX_OUT_INTERVAL_LSB", "HX_OUT_INTERVAL_W"),
    "group":     ("HX_OUT_GROUP_LSB", "HX_OUT_GROUP_W"),
    "groups":    ("HX_OUT_GCOUNT_LSB", "HX_OUT_GCOUNT_W"),
    "index":     ("HX_OUT_INDEX_LSB", "HX_OUT_INDEX_W"),
    "start_t":   ("HX_OUT_START_T_LSB", "HX_OUT_START_T_W"),
    "frames":    ("HX_OUT_FRAMES_LSB", "HX_OUT_FRAMES_W"),
    "tiles":     ("HX_OUT_TILES_LSB", "HX_OUT_TILES_W"),
    "beats":     ("HX_OUT_BEATS_LSB", "HX_OUT_BEATS_W"),
    "antennas":  ("HX_OUT_NUM_ANT_LSB", "HX_OUT_NUM_ANT_W"),
    "subarray":  ("HX_OUT_SUB_LSB", "HX_OUT_SUB_W"),
    "blocks":    ("HX_OUT_BLOCKS_LSB", "HX_OUT_BLOCKS_W"),
    "step":      ("HX_OUT_STEP_LSB", "HX_OUT_STEP_W"),
    "blank":     ("HX_OUT_BLANK_LSB", "HX_OUT_BLANK_W"),
}
OUT_BITS = {
    "mode":      "HX_OUT_MODE_LSB",
    "width":     "HX_OUT_WIDTH_LSB",
    "saturated": "HX_OUT_SAT_LSB",
    "partial":   "HX_OUT_PARTIAL_LSB",
    "error":     "HX_OUT_ERROR_LSB",
    "walsh":     "HX_OUT_WALSH_LSB",
}


def output_header(fields):
    value = header_beat({k: v for k, v in fields.items() if k in OUT_FIELDS}, OUT_FIELDS)
    for name, lsb in OUT_BITS.items():
        value = put(value, DEFS[lsb], 1, fields.get(name, 0))
    return value


def parse_output_header(value):
    fields = {name: field(value, DEFS[lsb], DEFS[width]) for name, (lsb, width) in OUT_FIELDS.items()}
    for name, lsb in OUT_BITS.items():
        fields[name] = field(value, DEFS[lsb], 1)
    return fields


class OutputPacket:
    """One received output packet, split into header and payload."""

    def __init__(self, data, keep_ok=True):
        data = bytes(data)
        self.beats = len(data) // BEAT_BYTES
        self.whole = len(data) % BEAT_BYTES == 0
        self.keep_ok = keep_ok
        self.header_value = int.from_bytes(data[:BEAT_BYTES], "little")
        self.header = parse_output_header(self.header_value)
        self.payload = data[BEAT_BYTES:]

    @property
    def is_data(self):
        return self.header["type"] == DEFS["HX_OUT_TYPE_DATA"]

    def words(self):
        """Data payload as (word, re/im) int32."""
        return np.frombuffer(self.payload, dtype="<i4").reshape(-1, 2)

    def weights(self):
        return np.frombuffer(self.payload, dtype="<u4")
