# ============================================================================
# hx_beam_model.py : tied-array beams and beam packets
# ============================================================================

from dataclasses import dataclass, field as dataclass_field

import numpy as np

from hx_model import BEAMS, CHANNELS, POLS, T_MASK, TIMES
from hx_packets import DEFS, field, put
from hx_walsh import SIGNS, blanked, steps

PHASOR_ENTRIES = DEFS["HX_BEAM_PHASOR_ENTRIES"]
PHASOR_MAX = DEFS["HX_BEAM_PHASOR_MAX"]
THETA_MASK = (1 << DEFS["HX_BEAM_THETA_W"]) - 1
THETA_TO_INDEX = DEFS["HX_BEAM_THETA_W"] - DEFS["HX_BEAM_PHASOR_IDX_W"]
GAIN_SCALE = 128
OUT_MAX = DEFS["HX_BEAM_OUT_MAX"]
BLOCK_TIMES = TIMES // DEFS["HX_BEAM_BLOCKS_PER_CH"]
BEATS_PER_BEAM = DEFS["HX_BEAM_BEATS_PER_BEAM"]
BEAT_BYTES = DEFS["HX_BEAT_BYTES"]
BEAT_MASK = (1 << (8 * BEAT_BYTES)) - 1
SEQ_MASK = (1 << DEFS["HX_BEAM_SEQ_W"]) - 1
SAT_COUNT_W = DEFS["HX_BT_SAT_W"]
FIFO_BEATS = DEFS["HX_BEAM_FIFO_BEATS"]
GROUP_CHANNELS = CHANNELS

BEAM_EVENTS = ["BEAM_PACKET", "BEAM_DROPPED", "BEAM_SATURATED", "WINDOW_REFUSED"]
BEAM_EVENT_INDEX = {name: DEFS[f"HX_EV_{name}"] for name in BEAM_EVENTS}

# Header fields as (lsb, width)
HEADER_FIELDS = {
    "magic":    (DEFS["HX_BH_MAGIC_LSB"], 32),
    "version":  (DEFS["HX_BH_VERSION_LSB"], 8),
    "type":     (DEFS["HX_BH_TYPE_LSB"], 8),
    "width":    (DEFS["HX_BH_WIDTH_LSB"], 1),
    "walsh":    (DEFS["HX_BH_WALSH_LSB"], 1),
    "bank":     (DEFS["HX_BH_BANK_LSB"], 1),
    "step":     (DEFS["HX_BH_STEP_LSB"], DEFS["HX_BH_STEP_W"]),
    "blank":    (DEFS["HX_BH_BLANK_LSB"], DEFS["HX_BH_BLANK_W"]),
    "group":    (DEFS["HX_BH_GROUP_LSB"], DEFS["HX_BH_GROUP_W"]),
    "enable":   (DEFS["HX_BH_ENABLE_LSB"], DEFS["HX_BH_ENABLE_W"]),
    "t":        (DEFS["HX_BH_T_LSB"], DEFS["HX_BH_T_W"]),
    "shifts":   (DEFS["HX_BH_SHIFTS_LSB"], DEFS["HX_BH_SHIFTS_W"]),
    "beats":    (DEFS["HX_BH_BEATS_LSB"], DEFS["HX_BH_BEATS_W"]),
    "sequence": (DEFS["HX_BH_SEQ_LSB"], DEFS["HX_BH_SEQ_W"]),
    "mask":     (DEFS["HX_BH_MASK_LSB"], DEFS["HX_BH_MASK_W"]),
    "antennas": (DEFS["HX_BH_NUM_ANT_LSB"], DEFS["HX_BH_NUM_ANT_W"]),
}


# ----------------------------------------------------------------------------
# Phasor table and weights
# ----------------------------------------------------------------------------
def phasor_table():
    """R(j) as (entry, re/im), rounded to the nearest integer."""
    angle = 2.0 * np.pi * np.arange(PHASOR_ENTRIES) / PHASOR_ENTRIES
    exact = np.stack([PHASOR_MAX * np.cos(angle), -PHASOR_MAX * np.sin(angle)], axis=-1)
    distance = np.abs(exact - np.floor(exact) - 0.5)
    assert distance.min() > 1e-6, "a phasor part lies on a rounding tie"
    return np.rint(exact).astype(np.int64)


PHASORS = phasor_table()
PHASORS.setflags(write=False)


def round_scaled(product):
    """rnd(P / 128) for every element, ties away from zero."""
    product = np.asarray(product, dtype=np.int64)
    return np.sign(product) * ((np.abs(product) + GAIN_SCALE // 2) // GAIN_SCALE)


def phase_index(channel, slopes):
    theta = (int(channel) * np.asarray(slopes, dtype=np.int64)) & THETA_MASK
    return theta >> THETA_TO_INDEX


def channel_weights(gains, slopes, channel):
    """W_b(s, c) as (beam, signal, re/im) for one absolute channel number.

    gains is (beam, signal, re/im) and slopes (beam, antenna), signal s = 2a + p.
    """
    gains = np.asarray(gains, dtype=np.int64)
    rotation = PHASORS[phase_index(channel, slopes)]
    rotation = np.repeat(rotation, POLS, axis=1)
    real = gains[..., 0] * rotation[..., 0] - gains[..., 1] * rotation[..., 1]
    imag = gains[..., 0] * rotation[..., 1] + gains[..., 1] * rotation[..., 0]
    return np.stack([round_scaled(real), round_scaled(imag)], axis=-1)


def group_weights(gains, slopes, group):
    """Weights of the four channels of a group as (beam, antenna, channel, pol, re/im)."""
    per_channel = [channel_weights(gains, slopes, GROUP_CHANNELS * group + i) for i in range(CHANNELS)]
    stacked = np.stack(per_channel, axis=2)
    beams, signals = stacked.shape[:2]
    return stacked.reshape(beams, signals // POLS, POLS, CHANNELS, 2).transpose(0, 1, 3, 2, 4)


# ----------------------------------------------------------------------------
# Walsh factor and sums
# ----------------------------------------------------------------------------
def walsh_factor(config, build, t):
    """d_a(k) of frame t as (antenna, time): the sign, zero when blanked, one with ENABLE clear."""
    if not config.walsh_enable:
        return np.ones((build.num_ant, TIMES), dtype=np.int64)
    indices = np.asarray(config.walsh_indices(build), dtype=np.int64)
    signs = SIGNS[indices[:, None], steps(t, config.walsh_offset, config.walsh_step)[None, :]]
    keep = ~blanked(t, config.walsh_offset, config.walsh_step, config.walsh_blank)
    return signs * keep[None, :]


def present_antennas(build, mask):
    return np.array([(mask >> a) & 1 for a in range(build.num_ant)], dtype=np.int64)


def beam_sums(build, samples, mask, config, t, group, gains, slopes):
    """Exact sums v of every beam as (beam, channel, time, pol, re/im).

    samples is (antenna, channel, time, pol, re/im) as the frame holds them.
    """
    x = np.asarray(samples, dtype=np.int64)
    factor = walsh_factor(config, build, t) * present_antennas(build, mask)[:, None]
    x = x * factor[:, None, :, None, None]
    weights = group_weights(gains, slopes, group)
    w_re, w_im = weights[..., 0], weights[..., 1]
    x_re, x_im = x[..., 0], x[..., 1]
    real = np.einsum("baip,aitp->bitp", w_re, x_re) - np.einsum("baip,aitp->bitp", w_im, x_im)
    imag = np.einsum("baip,aitp->bitp", w_re, x_im) + np.einsum("baip,aitp->bitp", w_im, x_re)
    return np.stack([real, imag], axis=-1)


def requantize(sums, shift):
    """Rounded, shifted and saturated components, and the count that saturation changed."""
    v = np.asarray(sums, dtype=np.int64)
    if shift:
        scaled = np.sign(v) * ((np.abs(v) + (1 << (shift - 1))) >> shift)
    else:
        scaled = v
    out = np.clip(scaled, -OUT_MAX, OUT_MAX)
    return out, int(np.count_nonzero(out != scaled))


# ----------------------------------------------------------------------------
# Frames
# ----------------------------------------------------------------------------
@dataclass
class BeamFrame:
    """Expected beam packet of one frame.

    outputs holds every enabled beam in ascending order as (beam, channel,
    time, pol, re/im), and saturated the trailer count of every beam.
    """
    t: int
    group: int
    mask: int
    config: object = dataclass_field(repr=False)
    sequence: int
    num_ant: int
    outputs: object = dataclass_field(repr=False)
    saturated: tuple

    @property
    def beams(self):
        return self.config.beam_list()

    @property
    def beats(self):
        return packet_beats(len(self.beams))


def packet_beats(enabled):
    return 2 + BEATS_PER_BEAM * enabled


def beam_frame(build, samples, mask, config, t, group, gains, slopes, sequence):
    sums = beam_sums(build, samples, mask, config, t, group, gains, slopes)
    outputs = []
    saturated = [0] * BEAMS
    for beam in config.beam_list():
        out, count = requantize(sums[beam], config.beam_shift[beam])
        outputs.append(out)
        saturated[beam] = count
    stacked = np.stack(outputs) if outputs else np.zeros((0, CHANNELS, TIMES, POLS, 2), dtype=np.int64)
    return BeamFrame(t & T_MASK, group, mask & build.all_antennas, config, sequence & SEQ_MASK,
                     build.num_ant, stacked, tuple(saturated))


def beam_frames(build, tokens, weights_of, first_sequence=0):
    """Expected packets of the tokens that enable a beam, in token order.

    weights_of(token) gives the (gains, slopes) of the bank that the
    token's configuration names, as that bank held them for the frame.
    Every frame that enables a beam takes a sequence number.
    """
    frames = []
    sequence = first_sequence
    for token in tokens:
        if token.stop or not token.config.beam_enable:
            continue
        gains, slopes = weights_of(token)
        frames.append(beam_frame(build, token.samples, token.mask, token.config, token.t, token.group,
                                 gains, slopes, sequence))
        sequence += 1
    return frames


# ----------------------------------------------------------------------------
# Packets
# ----------------------------------------------------------------------------
def header_fields(frame):
    config = frame.config
    shifts = 0
    for beam in range(BEAMS):
        shifts |= (config.beam_shift[beam] & 0xF) << (4 * beam)
    return {
        "magic": DEFS["HX_BEAM_MAGIC"],
        "version": DEFS["HX_BEAM_VERSION"],
        "type": DEFS["HX_BEAM_TYPE"],
        "width": config.width_code,
        "walsh": config.walsh_enable,
        "bank": config.beam_bank,
        "step": config.walsh_step,
        "blank": config.walsh_blank,
        "group": frame.group,
        "enable": config.beam_enable,
        "t": frame.t,
        "shifts": shifts,
        "beats": frame.beats,
        "sequence": frame.sequence,
        "mask": frame.mask,
        "antennas": frame.num_ant,
    }


def header_value(fields):
    value = 0
    for name, (lsb, width) in HEADER_FIELDS.items():
        value = put(value, lsb, width, fields[name])
    return value


def parse_header(value):
    fields = {name: field(value, lsb, width) for name, (lsb, width) in HEADER_FIELDS.items()}
    used = header_value(fields)
    fields["reserved"] = value & ~used & BEAT_MASK
    return fields


def data_beat(samples):
    """One beat from 16 samples as (time, pol, re/im), bytes 4m + 2p + r."""
    raw = (np.asarray(samples, dtype=np.int64) & 0xFF).astype(np.uint8).reshape(-1)
    return int.from_bytes(raw.tobytes(), "little")


def unpack_beat(value):
    raw = np.frombuffer(int(value).to_bytes(BEAT_BYTES, "little"), dtype=np.int8).astype(np.int64)
    return raw.reshape(BLOCK_TIMES, POLS, 2)


def trailer_value(saturated, sequence):
    value = 0
    for beam, count in enumerate(saturated):
        value = put(value, SAT_COUNT_W * beam, SAT_COUNT_W, count)
    return put(value, DEFS["HX_BT_SEQ_LSB"], DEFS["HX_BEAM_SEQ_W"], sequence)


def frame_packet(frame):
    """Beats of the expected packet: header, data in (channel, block, beam) order, trailer."""
    beats = [header_value(header_fields(frame))]
    for channel in range(CHANNELS):
        for block in range(TIMES // BLOCK_TIMES):
            times = slice(BLOCK_TIMES * block, BLOCK_TIMES * (block + 1))
            for position in range(len(frame.beams)):
                beats.append(data_beat(frame.outputs[position, channel, times]))
    beats.append(trailer_value(frame.saturated, frame.sequence))
    return beats


@dataclass
class ParsedPacket:
    header: dict
    outputs: object = dataclass_field(repr=False)
    saturated: tuple
    sequence: int
    trailer_reserved: int
    beats: int


def parse_packet(beats):
    """Received beats back to (header, outputs (beam, channel, time, pol, re/im), trailer)."""
    beats = [int(value) for value in beats]
    header = parse_header(beats[0])
    enabled = bin(header["enable"]).count("1")
    data = beats[1:-1]
    outputs = None
    if enabled and len(data) == BEATS_PER_BEAM * enabled:
        outputs = np.zeros((enabled, CHANNELS, TIMES, POLS, 2), dtype=np.int64)
        index = 0
        for channel in range(CHANNELS):
            for block in range(TIMES // BLOCK_TIMES):
                for position in range(enabled):
                    outputs[position, channel, BLOCK_TIMES * block:BLOCK_TIMES * (block + 1)] = \
                        unpack_beat(data[index])
                    index += 1
    trailer = beats[-1] if len(beats) > 1 else 0
    saturated = tuple(field(trailer, SAT_COUNT_W * beam, SAT_COUNT_W) for beam in range(BEAMS))
    sequence = field(trailer, DEFS["HX_BT_SEQ_LSB"], DEFS["HX_BEAM_SEQ_W"])
    used = trailer_value(saturated, sequence)
    return ParsedPacket(header, outputs, saturated, sequence, trailer & ~used & BEAT_MASK, len(beats))


def describe_outputs(seen, want, beams):
    """First differing component, named by beam, channel, time and part."""
    bad = np.argwhere(seen != want)
    position, channel, time, pol, part = (int(i) for i in bad[0])
    return (f"{len(bad)} components differ, first beam {beams[position]} channel {channel} time {time} "
            f"pol {'XY'[pol]} {'re' if part == 0 else 'im'}: seen {int(seen[tuple(bad[0])])}, "
            f"expected {int(want[tuple(bad[0])])}")


def packet_errors(beats, frame, label="beam packet"):
    """Mismatches of one received packet (list of beat values) against its frame."""
    errors = []
    name = f"{label} (t {frame.t}, group {frame.group}, sequence {frame.sequence})"
    if len(beats) != frame.beats:
        errors.append(f"{name}: {len(beats)} beats, expected {frame.beats}")
        if len(beats) < 2:
            return errors
    parsed = parse_packet(beats)
    want = header_fields(frame)
    diff = {k: (parsed.header[k], want[k]) for k in want if parsed.header[k] != want[k]}
    if diff:
        shown = {k: (hex(a), hex(b)) if k in ("mask", "magic") else (a, b) for k, (a, b) in diff.items()}
        errors.append(f"{name}: header fields (seen, expected) {shown}")
    if parsed.header["reserved"]:
        errors.append(f"{name}: header bits outside the fields set: 0x{parsed.header['reserved']:x}")
    if parsed.header["enable"] != frame.config.beam_enable:
        return errors
    if parsed.outputs is None:
        errors.append(f"{name}: data beats do not match the enabled beams")
    elif not np.array_equal(parsed.outputs, frame.outputs):
        errors.append(f"{name}: {describe_outputs(parsed.outputs, frame.outputs, frame.beams)}")
    if parsed.saturated != frame.saturated:
        errors.append(f"{name}: trailer saturation counts {parsed.saturated}, expected {frame.saturated}")
    if parsed.sequence != frame.sequence:
        errors.append(f"{name}: trailer sequence {parsed.sequence}, expected {frame.sequence}")
    if parsed.trailer_reserved:
        errors.append(f"{name}: trailer bits outside the fields set: 0x{parsed.trailer_reserved:x}")
    return errors


def stream_errors(received, frames, label="beam packet"):
    """Every received packet against the expected frames, in order."""
    errors = []
    if len(received) != len(frames):
        errors.append(f"{len(received)} beam packets, expected {len(frames)}")
    for number, (beats, frame) in enumerate(zip(received, frames)):
        errors.extend(packet_errors(beats, frame, f"{label} {number}"))
    return errors


def expected_beam_counts(frames, dropped=()):
    """BEAM_PACKET, BEAM_DROPPED and BEAM_SATURATED; dropped holds the sequence numbers not sent."""
    sent = [frame for frame in frames if frame.sequence not in dropped]
    return {
        "BEAM_PACKET": len(sent),
        "BEAM_DROPPED": len(frames) - len(sent),
        "BEAM_SATURATED": sum(sum(frame.saturated) for frame in sent),
    }


def beam_power(frame, channels=None):
    """Mean power of every enabled beam over both polarizations and the given channels of the group."""
    out = frame.outputs.astype(np.float64)
    if channels is not None:
        out = out[:, list(channels)]
    return {beam: float((out[position] ** 2).sum(axis=-1).mean()) for position, beam in enumerate(frame.beams)}
