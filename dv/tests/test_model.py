#!/usr/bin/env python3
# ============================================================================
# test_model.py : self-check of the transaction model
# ============================================================================

import math
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))

from hx_model import (  # noqa: E402
    BEAMS, CELLS, CHANNELS, LTA_MAX, LTA_MIN, POLS, SAT, TIMES, Build, Config, IngestModel,
    InPacket, IntegrationModel, Token, Undetermined, commit_rules, commit_time, frame_products,
    merge_commit, pair_weights, run_model, sk_sums, sk_verdict,
)
from hx_packets import (  # noqa: E402
    DEFS, input_packet, output_header, parse_output_header, payload_bytes, unpack_payload,
)
from hx_walsh import SIGNS, blanked, legal, parity_sign, phases, steps, weight_factor  # noqa: E402
from hx_beam_model import (  # noqa: E402
    PHASORS, beam_frame, beam_frames, beam_sums, channel_weights, expected_beam_counts, frame_packet,
    group_weights, packet_errors, parse_packet, requantize, round_scaled, stream_errors,
)

# The runner collects nothing here; test_top runs these checks in its first test
SUITES = []


def random_frame(rng, build, bits=4):
    limit = 8 if bits == 4 else 128
    return rng.integers(-limit, limit, size=(build.num_ant, CHANNELS, TIMES, POLS, 2))


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def check_payload(rng):
    for bits in (4, 8):
        limit = 8 if bits == 4 else 128
        samples = rng.integers(-limit, limit, size=(CHANNELS, TIMES, POLS, 2))
        back = unpack_payload(payload_bytes(samples, bits), bits)
        assert np.array_equal(back, samples), f"payload round trip at {bits} bits"
    beats = input_packet(3, 1, 0x1234_5678, samples if bits == 4 else samples % 8, 4)
    assert len(beats) == 1 + DEFS["HX_PAYLOAD4_BEATS"]
    assert [b[2] for b in beats].count(1) == 1 and beats[-1][2] == 1
    header = beats[0][0]
    assert header & 0xFFFF_FFFF == DEFS["HX_IN_MAGIC"]
    assert (header >> DEFS["HX_IN_T_LSB"]) & 0xFFFF_FFFF == 0x1234_5678


def direct_cell(samples, mask, row_signal, col_signal, channel):
    """One visibility by plain complex arithmetic, for cross-checking einsum."""
    total = 0
    row_ant, row_pol = divmod(row_signal, POLS)
    col_ant, col_pol = divmod(col_signal, POLS)
    if not ((mask >> row_ant) & 1 and (mask >> col_ant) & 1):
        return 0
    for time in range(TIMES):
        a = complex(*samples[row_ant, channel, time, row_pol])
        b = complex(*samples[col_ant, channel, time, col_pol])
        total += a * b.conjugate()
    return total


def check_products(rng, build, bits=4):
    limit = 8 if bits == 4 else 128
    samples = random_frame(rng, build, bits)
    samples[0, 0, 0, 0] = (-limit, -limit)
    samples[1, 0, :, 1] = (-limit, 0)
    samples[2, 0, :, 0] = (0, -limit)
    samples[3, 0, :64] = -limit
    mask = build.all_antennas & ~(1 << 5)
    mode = DEFS["HX_MODE_FULL"]
    words = frame_products(build, mode, samples, mask)
    assert words.shape == (build.tiles[mode], CHANNELS, CELLS, 2)

    blocks = build.signals // DEFS["HX_TILE_DIM"]
    tiles = [(rb, cb) for rb in range(blocks) for cb in range(rb, blocks)]
    picks = [(int(rng.integers(len(tiles))), int(rng.integers(CHANNELS)), int(rng.integers(CELLS)))
             for _ in range(40)]

    # Cells on the forced rows of antennas 0 to 3, channel 0
    picks += [(0, 0, 0), (0, 0, 1 * DEFS["HX_TILE_DIM"] + 3), (0, 0, 3 * DEFS["HX_TILE_DIM"] + 4),
              (0, 0, 6 * DEFS["HX_TILE_DIM"] + 6), (0, 0, 7 * DEFS["HX_TILE_DIM"] + 2)]
    for tile, channel, cell in picks:
        rb, cb = tiles[tile]
        row = rb * DEFS["HX_TILE_DIM"] + cell // DEFS["HX_TILE_DIM"]
        col = cb * DEFS["HX_TILE_DIM"] + cell % DEFS["HX_TILE_DIM"]
        value = direct_cell(samples, mask, row, col, channel)
        assert words[tile, channel, cell, 0] == value.real, (tile, channel, cell)
        assert words[tile, channel, cell, 1] == value.imag, (tile, channel, cell)

    for tile in build.diagonal_tiles(mode):
        cells = words[tile].reshape(CHANNELS, DEFS["HX_TILE_DIM"], DEFS["HX_TILE_DIM"], 2)
        assert np.array_equal(cells[..., 0], cells[..., 0].transpose(0, 2, 1))
        assert np.array_equal(cells[..., 1], -cells[..., 1].transpose(0, 2, 1))
        assert not np.diagonal(cells[..., 1], axis1=1, axis2=2).any()

    parallel = DEFS["HX_MODE_PARALLEL"]
    words = frame_products(build, parallel, samples, mask)
    blocks = build.num_ant // DEFS["HX_TILE_DIM"]
    halves = [(pol, rb, cb) for pol in range(POLS) for rb in range(blocks) for cb in range(rb, blocks)]
    assert len(halves) == build.tiles[parallel]
    for _ in range(40):
        tile = int(rng.integers(len(halves)))
        channel = int(rng.integers(CHANNELS))
        cell = int(rng.integers(CELLS))
        pol, rb, cb = halves[tile]
        row = (rb * DEFS["HX_TILE_DIM"] + cell // DEFS["HX_TILE_DIM"]) * POLS + pol
        col = (cb * DEFS["HX_TILE_DIM"] + cell % DEFS["HX_TILE_DIM"]) * POLS + pol
        value = direct_cell(samples, mask, row, col, channel)
        assert words[tile, channel, cell, 0] == value.real, ("parallel", tile, channel, cell)
        assert words[tile, channel, cell, 1] == value.imag, ("parallel", tile, channel, cell)

    weights = pair_weights(build, mask)
    assert weights.shape == (build.num_ant, build.num_ant)
    assert weights[0, 0] == DEFS["HX_WEIGHT_PER_FRAME"]
    assert weights[0, 5] == 0 and weights[5, 0] == 0
    assert weights[1, 1] == DEFS["HX_WEIGHT_PER_FRAME"]


def check_saturation(build):
    model = IntegrationModel(build)
    config = Config(interval=1, groups=1, enable=build.all_antennas)
    frame = np.zeros((build.num_ant, CHANNELS, TIMES, POLS, 2), dtype=np.int64)
    frame[0, 0, 0, 0] = (3, 0)
    model.poke((0, 0), 0, 0, 0, real=LTA_MAX - 8, imag=LTA_MIN + 1)
    model.token(Token(0, 0, build.all_antennas, config, frame))
    model.token(Token(1, 0, build.all_antennas, config, frame))
    state = model.current[0].groups[0]
    assert state.words[0, 0, 0, 0] == SAT
    assert state.words[0, 0, 0, 1] == LTA_MIN + 1
    assert state.saturated and model.saturation_beats == 1
    model.token(Token(1, 0, build.all_antennas, config, -frame))
    assert state.words[0, 0, 0, 0] == SAT, "saturation must stick"
    assert model.saturation_beats == 1


def check_ingest(rng, build):
    enable = build.all_antennas
    config = Config(interval=0, groups=1, enable=enable)
    frame = random_frame(rng, build)
    packets = []
    cycle = 100
    for antenna in range(build.num_ant):
        if antenna == 2:
            continue
        packets.append(InPacket(antenna, 0, 50, frame[antenna], start=cycle, end=cycle + 32))
        cycle += 33
    late = InPacket(2, 0, 50, frame[2], start=9000, end=9032)
    packets.append(late)
    again = InPacket(4, 0, 51, frame[4], start=12000, end=12032)
    twice = InPacket(4, 0, 51, frame[4], start=12033, end=12065)
    packets += [again, twice]
    controls = [(10, "start", config), (14000, "stop", None)]
    ingest, integration = run_model(build, packets, controls, 5000, 4, 1)
    assert late.outcome == "LATE" and twice.outcome == "DUPLICATE"
    counts = ingest.counts
    assert counts["FRAME_TIMEOUT"] == 1 and counts["FRAME_INCOMPLETE"] == 2
    assert counts["FRAME_ACCEPTED"] == 2
    first = integration.integrations()[0].groups[0]
    assert first.weights[1, 2] == 0
    assert first.weights[0, 0] == DEFS["HX_WEIGHT_PER_FRAME"]

    # Anchor with a quorum of two
    stray = InPacket(1, 0, 50 + (1 << 20), frame[1], start=100, end=132)
    opener = InPacket(0, 0, 50, frame[0], start=200, end=232)
    follower = InPacket(1, 0, 50, frame[1], start=300, end=332)
    first_unanchored = InPacket(3, 0, 49, frame[3], start=50, end=82)
    controls = [(10, "start", config), (2000, "stop", None)]
    ingest, _ = run_model(build, [first_unanchored, stray, opener, follower], controls, 1000, 4, 2)
    assert first_unanchored.outcome == "UNANCHORED"
    assert stray.outcome == "UNANCHORED"
    assert opener.outcome == "UNANCHORED", opener.outcome
    assert follower.outcome == "PKT_ACCEPTED", follower.outcome


# ----------------------------------------------------------------------------
# 8-bit samples
# ----------------------------------------------------------------------------
def check_payload8_order():
    samples = np.zeros((CHANNELS, TIMES, POLS, 2), dtype=np.int64)
    samples[2, 37, 1] = (-128, 5)
    samples[0, 0, 0] = (127, -1)
    samples[3, 255, 0] = (-2, -128)
    beats = input_packet(1, 0, 9, samples, 8)
    assert len(beats) == 1 + DEFS["HX_PAYLOAD8_BEATS"] and beats[-1][2] == 1
    header = beats[0][0]
    assert (header >> DEFS["HX_IN_WIDTH_LSB"]) & 0xFF == DEFS["HX_WIDTH_8BIT"]
    assert (header >> DEFS["HX_IN_LENGTH_LSB"]) & 0xFFFF == 4096
    payload = b"".join(word.to_bytes(64, "little") for word, _, _ in beats[1:])

    # Beat 16c + time / 16, bytes 4 (time mod 16) + 2p + (0 real, 1 imaginary)
    expected = bytearray(4096)
    expected[(2 * 16 + 2) * 64 + 4 * 5 + 2] = 0x80
    expected[(2 * 16 + 2) * 64 + 4 * 5 + 3] = 0x05
    expected[0] = 0x7F
    expected[1] = 0xFF
    expected[(3 * 16 + 15) * 64 + 4 * 15] = 0xFE
    expected[(3 * 16 + 15) * 64 + 4 * 15 + 1] = 0x80
    assert payload == bytes(expected), "8-bit payload order"


def check_worst_case8(build):
    samples = np.full((build.num_ant, CHANNELS, TIMES, POLS, 2), -128, dtype=np.int64)
    words = frame_products(build, DEFS["HX_MODE_FULL"], samples, build.all_antennas)
    assert (words[..., 0] == 1 << 23).all() and not words[..., 1].any()

    # -128 + j127 on odd antennas gives the largest imaginary parts
    samples[1::2, ..., 1] = 127
    words = frame_products(build, DEFS["HX_MODE_FULL"], samples, build.all_antennas)
    extreme = (128 * 128 + 128 * 127) * TIMES
    assert words[..., 1].max() == extreme and words[..., 1].min() == -extreme
    assert np.abs(words).max() == 1 << 23


# ----------------------------------------------------------------------------
# Commit
# ----------------------------------------------------------------------------
def check_commit_time():
    cases = [((1, 0, 1), 2), ((5, 2, 1), 8), ((5, 0, 2), 8), ((4, 0, 0), 5), ((7, 1, 1), 8),
             ((8, 3, 0), 16), ((0xFFFF_FFFF, 0, 1), 0), ((0xFFFF_FBFF, 10, 0), 0xFFFF_FC00),
             ((1023, 0, 10), 1024), ((1024, 10, 10), 2048)]
    for args, t_c in cases:
        assert commit_time(*args) == t_c, (args, commit_time(*args), t_c)


def frame_packets(build, t, group, data, begin, antennas=None, bits=4, spacing=40):
    antennas = range(build.num_ant) if antennas is None else antennas
    packets = []
    for index, antenna in enumerate(antennas):
        start = begin + index * spacing
        packets.append(InPacket(antenna, group, t, data[antenna], bits=bits, start=start,
                                end=start + (32 if bits == 4 else 64)))
    return packets


def check_commit_interval_step(rng, build, mode_change):
    """n from 0 to 1 with frames 0 and 1 open: t_c = 2, and t = 2, 3 are a new integration."""
    old = Config(interval=0, groups=1, enable=build.all_antennas)
    new = old.copy(interval=1, mode=DEFS["HX_MODE_PARALLEL"] if mode_change else old.mode)
    last = build.num_ant - 1
    frames = [random_frame(rng, build) for _ in range(4)]
    packets = frame_packets(build, 0, 0, frames[0], 1000, range(last))
    packets += frame_packets(build, 1, 0, frames[1], 4000, range(last))
    packets += frame_packets(build, 0, 0, frames[0], 9000, [last])
    packets += frame_packets(build, 1, 0, frames[1], 9100, [last])
    packets += frame_packets(build, 2, 0, frames[2], 12000)
    packets += frame_packets(build, 3, 0, frames[3], 16000)
    controls = [(10, "start", old), (7000, "commit", new), (30000, "stop", None)]
    ingest, integration = run_model(build, packets, controls, 50_000, 4, 1)
    record = ingest.commits[0]
    assert (record.outcome, record.t_new, record.t_c) == ("done", 1, 2), record
    done = integration.integrations()
    assert [(i.index, i.config.interval, i.groups[0].frames) for i in done] == [(0, 0, 1), (1, 0, 1), (1, 1, 2)]
    assert done[2].config.mode == new.mode and done[1].config.mode == old.mode
    assert [i.region for i in done] == [0, 1, 0]
    headers = integration.packets(done[2])
    assert not (headers[0][0] >> DEFS["HX_OUT_PARTIAL_LSB"]) & 1
    merged = frame_products(build, new.mode, frames[2], build.all_antennas) \
        + frame_products(build, new.mode, frames[3], build.all_antennas)
    assert np.array_equal(done[2].groups[0].words, merged)
    assert ingest.counts["LATE"] == 0 and ingest.counts["FRAME_ACCEPTED"] == 4


def check_commit_interval_rules(rng, build):
    """Increase 0 to 2 at t_new = 1, decrease 2 to 1 at t_new = 5: t_c = 4 and 8."""
    first = Config(interval=0, groups=1, enable=build.all_antennas)
    wide = first.copy(interval=2)
    narrow = first.copy(interval=1)
    packets = []
    for index, t in enumerate(range(1, 11)):
        packets += frame_packets(build, t, 0, random_frame(rng, build), 1000 + 3000 * index)
    controls = [(10, "start", first), (1000 + 3000 + 1500, "commit", wide),
                (1000 + 3000 * 4 + 1500, "commit", narrow), (40000, "stop", None)]
    ingest, integration = run_model(build, packets, controls, 50_000, 4, 1)
    assert [(r.t_new, r.t_c, r.outcome) for r in ingest.commits] == [(2, 4, "done"), (5, 8, "done")]
    shape = [(i.index, i.config.interval, i.groups[0].frames) for i in integration.integrations()]
    assert shape == [(1, 0, 1), (2, 0, 1), (3, 0, 1), (1, 2, 4), (4, 1, 2), (5, 1, 1)], shape


def check_commit_enable(rng, build):
    """Enable change with one frame on each side of t_c in the window."""
    old = Config(interval=0, groups=1, enable=build.all_antennas)
    dropped = 3
    new = old.copy(enable=build.all_antennas & ~(1 << dropped))
    frames = [random_frame(rng, build) for _ in range(2)]
    others = [a for a in range(build.num_ant) if a != dropped]
    packets = frame_packets(build, 20, 0, frames[0], 1000, others)
    packets += frame_packets(build, 21, 0, frames[1], 5000, others)
    extra = frame_packets(build, 21, 0, frames[1], 9000, [dropped])
    late_one = frame_packets(build, 20, 0, frames[0], 9500, [dropped])
    controls = [(10, "start", old), (4000, "commit", new), (20000, "stop", None)]
    ingest, integration = run_model(build, packets + extra + late_one, controls, 50_000, 4, 1)
    assert ingest.commits[0].t_c == 21 and ingest.commits[0].outcome == "done"
    assert extra[0].outcome == "BAD_ANTENNA" and late_one[0].outcome == "PKT_ACCEPTED"
    assert ingest.closes["complete"] == 2 and ingest.counts["FRAME_INCOMPLETE"] == 0
    first, second = integration.integrations()
    assert first.groups[0].weights[dropped, dropped] == DEFS["HX_WEIGHT_PER_FRAME"]
    assert second.groups[0].weights[dropped, dropped] == 0 and second.config.enable == new.enable


def check_commit_width(rng, build):
    """8 to 4 bits at t_c = 2: each t is checked against its own width."""
    wide = Config(bits=8, interval=1, groups=1, enable=build.all_antennas)
    narrow = wide.copy(bits=4)
    packets = []
    packets += frame_packets(build, 0, 0, random_frame(rng, build, 8), 1000, bits=8, spacing=70)
    packets += frame_packets(build, 1, 0, random_frame(rng, build, 8), 6000, bits=8, spacing=70)
    packets += frame_packets(build, 2, 0, random_frame(rng, build), 14000)
    packets += frame_packets(build, 3, 0, random_frame(rng, build), 17000)
    wrong_new = InPacket(0, 0, 4, random_frame(rng, build, 8)[0], bits=8, start=20000, end=20064)
    wrong_old = InPacket(0, 0, 1, random_frame(rng, build)[0], bits=4, start=20100, end=20132)
    controls = [(10, "start", wide), (6000 + 500, "commit", narrow), (30000, "stop", None)]
    ingest, integration = run_model(build, packets + [wrong_new, wrong_old], controls, 50_000, 4, 1)
    assert ingest.commits[0].t_c == 2
    assert wrong_new.outcome == "BAD_WIDTH" and wrong_old.outcome == "BAD_WIDTH"
    shape = [(i.config.bits, i.index, i.groups[0].frames) for i in integration.integrations()]
    assert shape == [(8, 0, 2), (4, 1, 2)], shape
    out = integration.packets(integration.integrations()[0])
    assert (out[0][0] >> DEFS["HX_OUT_WIDTH_LSB"]) & 1 == DEFS["HX_WIDTH_8BIT"]


def check_commit_control(rng, build):
    """Refused, at once, ignored, cancelled by a stop, illegal."""
    base = Config(interval=2, groups=1, enable=build.all_antennas)
    other = base.copy(mode=DEFS["HX_MODE_PARALLEL"])
    packets = frame_packets(build, 100, 0, random_frame(rng, build), 1000)
    packets += frame_packets(build, 101, 0, random_frame(rng, build), 4000)
    packets += frame_packets(build, 10, 0, random_frame(rng, build), 20000)
    controls = [
        (5, "commit", other),
        (10, "start", base), (20, "commit", other), (2500, "commit", base.copy(groups=0)),
        (3000, "commit", base), (3500, "commit", other), (6000, "stop", None),
        (15000, "start", other), (25000, "commit", base), (30000, "stop", None),
    ]
    ingest, integration = run_model(build, packets, controls, 50_000, 4, 1)
    outcomes = ingest.commit_outcomes()
    assert outcomes == ["ignored", "at_once", "illegal", "cancelled", "refused", "cancelled"], outcomes
    assert ingest.commits[3].t_c == 104 and ingest.commits[5].t_c == 12
    modes = [(i.index, i.config.mode, i.config.interval) for i in integration.integrations()]
    parallel = DEFS["HX_MODE_PARALLEL"]
    assert modes == [(25, parallel, 2), (2, parallel, 2)], modes


def check_commit_older_packets(rng, build):
    """G from 3 to 2 at t_c = 42, then a commit pending at t_c = 44: t = 41 is older than
    every configuration kept and is late whatever its group or width, t = 42 keeps G = 2."""
    three = Config(interval=0, groups=3, enable=build.all_antennas)
    two = three.copy(groups=2)
    last = three.copy(groups=3, interval=2)
    packets = []
    keys = [(40, 0), (40, 1), (40, 2), (41, 0), (41, 1), (41, 2), (42, 0), (42, 1)]
    for index, (t, group) in enumerate(keys):
        packets += frame_packets(build, t, group, random_frame(rng, build), 1000 + 3000 * index)
    frame = random_frame(rng, build)
    old_group = InPacket(5, 2, 41, frame[5], start=26000, end=26032)
    old_width = InPacket(6, 0, 41, frame[6], width=DEFS["HX_WIDTH_8BIT"], start=26100, end=26132)
    old_last = InPacket(7, 2, 41, frame[7], header_last=True, start=26200, end=26200)
    old_magic = InPacket(8, 2, 41, frame[8], magic=0, start=26300, end=26332)
    own_group = InPacket(9, 2, 42, frame[9], start=26400, end=26432)
    stray = [old_group, old_width, old_last, old_magic, own_group]
    controls = [(10, "start", three), (1000 + 3000 * 5 + 2000, "commit", two),
                (1000 + 3000 * 7 + 2000, "commit", last), (30000, "stop", None)]
    ingest, _ = run_model(build, packets + stray, controls, 50_000, 4, 1)
    seen = [(r.outcome, r.t_c) for r in ingest.commits]
    assert seen == [("done", 42), ("cancelled", 44)], seen
    outcomes = [p.outcome for p in stray]
    assert outcomes == ["LATE", "LATE", "TRUNCATED", "BAD_MAGIC", "BAD_GROUP"], outcomes
    assert ingest.counts["FRAME_ACCEPTED"] == len(keys)


def check_memory_errors(rng, build):
    """Error responses placed by region ordinal: counts and the packets that carry ERROR."""
    config = Config(interval=0, groups=2, enable=build.all_antennas)
    spacing = 40 * build.num_ant
    packets = []
    for index, (t, group) in enumerate([(0, 0), (0, 1), (1, 0), (2, 0), (2, 1)]):
        packets += frame_packets(build, t, group, random_frame(rng, build), 1000 + index * spacing)
    controls = [(10, "start", config), (1000 + 6 * spacing, "stop", None)]
    size = build.group_bytes(config.mode)
    bursts = size // (DEFS["HX_RMW_BURST_BEATS"] * DEFS["HX_BEAT_BYTES"])
    beats = size // DEFS["HX_BEAT_BYTES"]

    # Region 0 holds t = 0 and t = 2, region 1 holds t = 1 with group 1 empty
    errors = [("write", 0, 2 * bursts), ("readout", 1, beats - 1), ("write", 1, 0)]
    _, integration = run_model(build, packets, controls, 50_000, 4, 1, memory_errors=errors)
    flags = [[(header >> DEFS["HX_OUT_ERROR_LSB"]) & 1 for header, _, _ in integration.packets(item)]
             for item in integration.integrations()]
    assert flags == [[0, 0, 0, 0], [1, 1, 1, 1], [1, 1, 1, 1]], flags
    counts = integration.error_counts
    assert (counts["MEM_WRITE_ERROR"], counts["MEM_RMW_ERROR"], counts["MEM_READ_ERROR"]) == (2, 0, 1)

    # A readout error marks the weight packet of its group and the packets after it
    _, integration = run_model(build, packets, controls, 50_000, 4, 1,
                               memory_errors=[("readout", 0, beats - 1), ("readout", 0, 3 * beats)])
    flags = [[(header >> DEFS["HX_OUT_ERROR_LSB"]) & 1 for header, _, _ in integration.packets(item)]
             for item in integration.integrations()]
    assert flags == [[0, 1, 1, 1], [0, 0, 0, 0], [0, 0, 0, 1]], flags

    # No RMW read at n = 0, and no write past the last burst of region 1
    for wrong in (("rmw", 0, 0), ("write", 1, bursts)):
        try:
            run_model(build, packets, controls, 50_000, 4, 1, memory_errors=[wrong])
        except AssertionError:
            continue
        raise AssertionError(f"error response {wrong} placed in an integration")


# ----------------------------------------------------------------------------
# Subarrays
# ----------------------------------------------------------------------------
FULL = DEFS["HX_MODE_FULL"]
PARALLEL = DEFS["HX_MODE_PARALLEL"]
ANT_PER_BLOCK = DEFS["HX_ANT_PER_BLOCK"]
WEIGHT = DEFS["HX_WEIGHT_PER_FRAME"]


def halves_of(build):
    low = (1 << (build.num_blocks // 2)) - 1
    return low, build.all_blocks & ~low


def split_config(build, low_interval=0, high_interval=0, groups=1):
    low, high = halves_of(build)
    return Config(interval=low_interval, groups=groups, enable=build.all_antennas,
                  blocks=(low, high, 0, 0), intervals=(high_interval, 0, 0))


def epochs(*bits):
    return tuple(bits) + (0,) * (4 - len(bits))


def check_membership(build):
    """Tiles and block pairs of a mask, against the tile coordinates."""
    rng = np.random.default_rng(7)
    blocks = build.num_blocks
    full = [(rb, cb) for rb in range(blocks) for cb in range(rb, blocks)]
    pairs16 = build.num_ant // DEFS["HX_TILE_DIM"]
    parallel = [(pol, rb, cb) for pol in range(POLS) for rb in range(pairs16) for cb in range(rb, pairs16)]
    for _ in range(20):
        mask = int(rng.integers(1, 1 << blocks))
        inside = {b for b in range(blocks) if (mask >> b) & 1}
        want = [k for k, (rb, cb) in enumerate(full) if rb in inside and cb in inside]
        assert build.member_tiles(FULL, mask) == want, (mask, build.member_tiles(FULL, mask), want)
        want = [k for k, (_, rb, cb) in enumerate(parallel)
                if {2 * rb, 2 * rb + 1, 2 * cb, 2 * cb + 1} <= inside]
        assert build.member_tiles(PARALLEL, mask) == want, ("parallel", mask)
        count = len(inside)
        assert build.block_pairs(mask) == [(i, j) for i in sorted(inside) for j in sorted(inside) if i <= j]
        assert len(build.block_pairs(mask)) == count * (count + 1) // 2
    counts = len(build.block_pairs(build.all_blocks)) * DEFS["HX_SQUARE_COUNTS"]
    assert counts == {"large": 2304, "small": 640}[build.name]
    assert counts // DEFS["HX_WEIGHTS_PER_BEAT"] == {"large": 144, "small": 40}[build.name]
    assert build.member_tiles(FULL, build.all_blocks) == list(range(build.tiles[FULL]))


def check_commit_refusals(build):
    """Each of the six rules, and the cases that keep them."""
    low, high = halves_of(build)
    force = split_config(build, 0, 2)
    sub1 = frozenset({1})
    every = frozenset(range(4))
    cases = [
        ("interval of subarray 1", force.with_subarray(build, 1, high, 3), sub1, []),
        ("overlap", force.with_subarray(build, 1, high | 1, 2), sub1, [1]),
        ("half a pair", force.copy(mode=PARALLEL, blocks=(low & ~1, high, 0, 0)), every, [2]),
        ("whole pairs", force.copy(mode=PARALLEL), every, []),
        ("every mask empty", force.copy(blocks=(0, 0, 0, 0)), every, [4]),
        ("global field", force.copy(groups=2), sub1, [5]),
        ("global field, all named", force.copy(groups=2), every, []),
        ("enable in subarray 0", force.copy(enable=build.all_antennas & ~1), sub1, [6]),
        ("enable in subarray 1", force.copy(enable=build.all_antennas & ~(1 << (build.num_ant - 1))), sub1, []),
    ]
    if build.num_blocks < 8:
        cases.append(("missing block", force.with_subarray(build, 2, 1 << build.num_blocks, 0),
                      frozenset({2}), [3]))
    for name, shadow, named, rules in cases:
        seen = commit_rules(build, force, shadow, named)
        assert seen == rules, (build.name, name, seen, rules)


def check_refusal_outcomes(rng, build):
    """A refused COMMIT and START change nothing and count event 26."""
    low, high = halves_of(build)
    config = split_config(build, 0, 1)
    data = random_frame(rng, build)
    packets = frame_packets(build, 4, 0, data, 1000)
    overlap = config.with_subarray(build, 1, high | low, 1)
    controls = [(5, "start", overlap), (10, "start", config), (3000, "commit", config.copy(groups=2), 0b10),
                (3500, "commit", overlap, 0b10), (6000, "stop", None)]
    ingest, integration = run_model(build, packets, controls, 50_000, 4, 1)
    assert ingest.starts == ["refused", "started"], ingest.starts
    assert ingest.commit_outcomes() == ["refused", "refused"]
    assert ingest.commits[0].rules == (5,) and ingest.commits[1].rules == (1,)
    assert ingest.counts["COMMIT_REFUSED"] == 3
    assert [(r.sub, r.half, r.blocks) for r in integration.integrations()] == [(0, 0, low), (1, 0, high)]


def check_commit_named(rng, build):
    """COMMIT naming subarray 1: t_c from its own intervals, subarray 0 undisturbed."""
    low, high = halves_of(build)
    config = split_config(build, 2, 0)
    new = config.with_subarray(build, 1, high, 1)
    packets = []
    for index, t in enumerate(range(8, 14)):
        packets += frame_packets(build, t, 0, random_frame(rng, build), 1000 + 3000 * index)
    controls = [(10, "start", config), (1000 + 3000 + 1500, "commit", new, 0b10), (40_000, "stop", None)]
    ingest, integration = run_model(build, packets, controls, 50_000, 4, 1)
    record = ingest.commits[0]
    assert (record.outcome, record.t_new, record.t_c) == ("done", 9, 10), record
    shape = [(r.sub, r.index, r.config.interval, r.groups[0].frames) for r in integration.integrations()]
    assert shape == [(1, 8, 0, 1), (1, 9, 0, 1), (0, 2, 2, 4), (1, 5, 1, 2), (0, 3, 2, 2), (1, 6, 1, 2)], shape
    assert [r.half for r in integration.integrations() if r.sub == 1] == [0, 1, 0, 1]


def check_commit_no_blocks(rng, build):
    """A COMMIT that names only an empty subarray has m = 0 (Design review, finding 22)."""
    low, _ = halves_of(build)
    config = Config(interval=3, groups=1, enable=build.all_antennas, blocks=(low, 0, 0, 0))
    outside = build.num_ant - 1
    new = config.copy(enable=build.all_antennas & ~(1 << outside))
    assert commit_rules(build, config, new, frozenset({2})) == []
    packets = []
    for index, t in enumerate(range(8, 13)):
        antennas = [a for a in range(build.num_ant) if t < 10 or a != outside]
        packets += frame_packets(build, t, 0, random_frame(rng, build), 1000 + 3000 * index, antennas)
    controls = [(10, "start", config), (1000 + 3000 + 1500, "commit", new, 0b100), (40_000, "stop", None)]
    ingest, integration = run_model(build, packets, controls, 50_000, 4, 1)
    record = ingest.commits[0]
    assert (record.outcome, record.t_c) == ("done", 10), (record.outcome, record.t_c)
    assert ingest.counts["FRAME_INCOMPLETE"] == 0 and ingest.counts["BAD_ANTENNA"] == 0
    shape = [(r.sub, r.index, r.groups[0].frames) for r in integration.integrations()]
    assert shape == [(0, 1, 5)], shape

    # The old interval of a named subarray that is emptied still counts
    split = split_config(build, 0, 2)
    emptied = split.with_subarray(build, 1, 0, 0)
    ingest = IngestModel(build, 50_000, 4, 1)
    ingest.start(10, split)
    ingest.newest_t, ingest.newest_cycle = 9, 20
    assert ingest.commit(1000, emptied, 0b10).t_c == 12


def independent_cell(frames, masks, row_signal, col_signal, channel):
    return sum(direct_cell(f, m, row_signal, col_signal, channel) for f, m in zip(frames, masks))


def check_two_intervals(rng, build):
    """Subarray 0 at n = 0 and subarray 1 at n = 3 share half 0 (Design review, finding 19)."""
    low, high = halves_of(build)
    config = split_config(build, 0, 3)
    model = IntegrationModel(build)
    frames, masks = [], []
    for t in range(9):
        data = random_frame(rng, build)
        mask = build.all_antennas & ~(1 << int(rng.integers(build.num_ant)))
        frames.append(data)
        masks.append(mask)
        model.token(Token(t, 0, mask, config, data, epoch=epochs(1, 1)))
    model.token(Token(0, 0, 0, config, None, stop=True))
    records = model.integrations()
    order = [(r.sub, r.index, r.half) for r in records]
    want = [(0, t, t % 2) for t in range(8)] + [(1, 0, 0), (0, 8, 0), (1, 1, 1)]
    assert order == want, order
    assert {r.number for r in records} == {0, 1, 2, 3}

    # Subarray 1's first record: eight frames, its own tiles and squares
    record = records[8]
    out = model.packets(record)
    data_header = parse_output_header(out[0][0])
    weight_header = parse_output_header(out[1][0])
    tiles = build.member_tiles(FULL, high)
    pairs = build.block_pairs(high)
    assert data_header["version"] == 3 and data_header["subarray"] == 1 and data_header["blocks"] == high
    assert (data_header["interval"], data_header["index"], data_header["start_t"]) == (3, 0, 0)
    assert data_header["frames"] == 8 and not data_header["partial"]
    assert data_header["tiles"] == len(tiles) and data_header["beats"] == 128 * len(tiles)
    assert weight_header["beats"] == 4 * len(pairs) and weight_header["type"] == 1
    words = out[0][1].reshape(len(tiles), CHANNELS, CELLS, 2)
    dim = DEFS["HX_TILE_DIM"]
    blocks = build.num_blocks
    coords = [(rb, cb) for rb in range(blocks) for cb in range(rb, blocks)]
    for _ in range(12):
        position = int(rng.integers(len(tiles)))
        channel = int(rng.integers(CHANNELS))
        cell = int(rng.integers(CELLS))
        rb, cb = coords[tiles[position]]
        value = independent_cell(frames[:8], masks[:8], rb * dim + cell // dim, cb * dim + cell % dim, channel)
        assert tuple(words[position, channel, cell]) == (value.real, value.imag), (position, channel, cell)
    weights = out[1][1]
    for index, (bi, bj) in enumerate(pairs):
        for i in range(ANT_PER_BLOCK):
            for j in range(ANT_PER_BLOCK):
                a, b = ANT_PER_BLOCK * bi + i, ANT_PER_BLOCK * bj + j
                count = sum(1 for m in masks[:8] if (m >> a) & 1 and (m >> b) & 1)
                assert weights[index * 64 + 8 * i + j] == WEIGHT * count, (bi, bj, i, j)

    # Subarray 0's records hold one frame each and only its own tiles
    first = model.packets(records[0])
    assert parse_output_header(first[0][0])["tiles"] == len(build.member_tiles(FULL, low))
    assert len(first[1][1]) == 64 * len(build.block_pairs(low))

    # Traffic per record, and every burst of a record in its own half
    bases = (0, 1 << 24)
    owners = model.burst_owners(bases)
    for address, taken in owners.items():
        subs = {record.sub for record, _ in taken}
        halves = {record.half for record, _ in taken}
        assert len(subs) == 1 and len(halves) == 1, address
    rmw, readout, written = model.record_traffic(record)
    size = len(tiles) * CHANNELS * CELLS * 8
    assert (rmw, readout, written) == (7 * size, size, 8 * size)


def check_reopen_in_readout(rng, build):
    """A record opens only when it is itself FREE (Design review, finding 18)."""
    low, high = halves_of(build)
    for move in (False, True):
        config = Config(interval=0, groups=2, enable=build.all_antennas, blocks=(low, 0, 0, 0))
        moved = config.copy(blocks=(high, 0, 0, 0)) if move else config
        model = IntegrationModel(build)
        for t in range(3):
            for group in range(2):
                model.token(Token(t, group, build.all_antennas, config, random_frame(rng, build),
                                  epoch=epochs(1)))
        in_readout = [r for r in model.records if r.index == 1][0]
        assert in_readout.half == 1 and in_readout.closed is not None
        blockers = model._blockers(0, 1, FULL, moved.masks(build)[0])
        assert in_readout in blockers, "the record being opened is not among the records it waits for"
        data = random_frame(rng, build)
        model.token(Token(3, 0, build.all_antennas, moved, data, epoch=epochs(0 if move else 1)))
        reopened = model.current[0]
        assert (reopened.half, reopened.index, reopened.blocks) == (1, 3, moved.masks(build)[0])
        assert in_readout.blocks == low and in_readout.index == 1
        assert reopened.groups[0].frames == 1 and reopened.groups[1].frames == 0
        fresh = frame_products(build, FULL, data, build.all_antennas)
        tiles = reopened.tiles
        assert np.array_equal(reopened.groups[0].words[tiles], fresh[tiles]), "new record added onto stale words"


def check_split_half(rng, build):
    """A subarray given blocks opens in the first half free at once (Design review, finding 20)."""
    low, high = halves_of(build)
    whole = Config(interval=0, groups=1, enable=build.all_antennas)
    split = split_config(build, 0, 0)
    model = IntegrationModel(build)
    model.token(Token(0, 0, build.all_antennas, whole, random_frame(rng, build), epoch=epochs(1)))
    closing = model.current[0]
    model.token(Token(1, 0, build.all_antennas, split, random_frame(rng, build), epoch=epochs(0, 1)))
    assert closing.closed == model.tokens
    assert [(r.sub, r.half) for r in model.current if r is not None] == [(0, 1), (1, 1)]

    # A later split while the old record may still be read out depends on timing
    model.token(Token(2, 0, build.all_antennas, split, random_frame(rng, build), epoch=epochs(0, 1)))
    rejoined = whole.copy()
    model.token(Token(3, 0, build.all_antennas, rejoined, random_frame(rng, build), epoch=epochs(1, 0)))
    assert model.current[0].half == 1 and model.current[1] is None
    again = IntegrationModel(build)
    for t, config, bits in ((0, whole, (1,)), (1, whole, (1,)), (2, split, (0, 1))):
        again.token(Token(t, 0, build.all_antennas, config, random_frame(rng, build), epoch=epochs(*bits)))
    assert [(r.sub, r.half) for r in again.current if r is not None] == [(0, 0), (1, 0)]

    # Half 0 blocked only by the record of an emptied subarray that may still be read out
    first = Config(interval=0, groups=1, enable=build.all_antennas, blocks=(low, 0, high, 0))
    emptied = first.copy(blocks=(low, 0, 0, 0))
    given = first.copy(blocks=(low, high, 0, 0))
    for settled in (False, True):
        model = IntegrationModel(build, settled=settled)
        for t, config, bits in ((0, first, (1, 1, 1)), (1, emptied, (1, 1, 0)), (2, given, (1, 0, 0))):
            token = Token(t, 0, build.all_antennas, config, random_frame(rng, build), epoch=epochs(*bits))
            try:
                model.token(token)
            except Undetermined:
                assert not settled and t == 2, (settled, t)
                break
        else:
            assert settled, "half choice after an unsettled readout must be left undetermined"
            assert (model.current[1].half, model.current[0].half) == (0, 0)


def check_eight_records(rng, build):
    """Four subarrays at n = 0 use all eight records; one token closes four, read in subarray order."""
    width = build.num_blocks // 4
    masks = tuple(((1 << width) - 1) << (width * s) for s in range(4))
    config = Config(interval=0, groups=1, enable=build.all_antennas, blocks=masks)
    model = IntegrationModel(build)
    for t in range(3):
        model.token(Token(t, 0, build.all_antennas, config, random_frame(rng, build), epoch=epochs(1, 1, 1, 1)))
    closed = [(r.sub, r.half, r.index) for r in model.closed]
    assert closed == [(s, 0, 0) for s in range(4)] + [(s, 1, 1) for s in range(4)], closed
    assert {r.number for r in model.records} == set(range(8))


def check_readout_monitor(rng, build):
    """The readout monitor and the per-record crediting catch a readout of an open record."""
    from hx_memory import ReadoutMonitor, credit_records

    unit = 512
    monitor = ReadoutMonitor()
    monitor.write(0, 0, 8, 1)
    monitor.response(0, 0)
    monitor.read(0, 0, 8, 2)
    monitor.read(1, 0, 8, 3)
    assert monitor.errors, "readout read with an RMW read outstanding passed"
    monitor.reset()
    monitor.write(0, unit, 8, 1)
    monitor.read(1, unit, 8, 2)
    assert monitor.errors, "readout read with a write response outstanding passed"
    monitor.reset()
    monitor.write(0, 0, 8, 1)
    monitor.response(0, 0)
    monitor.read(1, 0, 8, 2)
    monitor.read(0, 0, 8, 3)
    assert monitor.errors, "RMW read after a readout read passed"
    monitor.reset()
    monitor.write(0, 0, 8, 1)
    monitor.response(0, 0)
    monitor.read(1, 0, 8, 2)
    monitor.write(0, 0, 8, 3)
    monitor.response(0, 0)
    monitor.read(0, 0, 8, 4)
    assert not monitor.errors, monitor.errors

    config = Config(interval=1, groups=1, enable=build.all_antennas)
    model = IntegrationModel(build)
    for t in range(2):
        model.token(Token(t, 0, build.all_antennas, config, random_frame(rng, build), epoch=epochs(1)))
    model.token(Token(0, 0, 0, config, None, stop=True))
    owners = model.burst_owners((0, 1 << 24))
    assert len(owners) == build.group_bytes(FULL) // unit
    good = {address: list("WRWO") for address in owners}
    errors, credited = credit_records(good, owners)
    assert not errors and list(credited.values())[0][1] == model.record_traffic(model.closed[0])
    for wrong in ("WROW", "WORW", "WRW", "WRWOW"):
        history = dict(good)
        history[next(iter(owners))] = list(wrong)
        errors, _ = credit_records(history, owners)
        assert errors, f"accesses {wrong} passed the per-record check"


# ----------------------------------------------------------------------------
# Spectral kurtosis
# ----------------------------------------------------------------------------
def gaussian_payload(rng, bits, sigma, margin=False):
    """Quantized noise; with margin, redrawn until every pair lies in K = 1.6 to 2.4."""
    limit = 8 if bits == 4 else 128
    while True:
        values = np.rint(rng.normal(0.0, sigma, size=(CHANNELS, TIMES, POLS, 2)))
        samples = np.clip(values, -limit, limit - 1).astype(np.int64)
        if not margin or sk_verdict(samples, 0x1999, 0x2666).passed:
            return samples


def fraction_verdict(samples, lower, upper):
    """Failed pairs by the ratio K = 256 * S2 / S1^2 in fractions, for cross-checking sk_verdict."""
    failed = 0
    for channel in range(CHANNELS):
        for pol in range(POLS):
            x = [(int(re), int(im)) for re, im in samples[channel, :, pol]]
            power = [re * re + im * im for re, im in x]
            total = sum(power)
            if total == 0:
                failed |= 1 << (POLS * channel + pol)
                continue
            ratio = Fraction(TIMES * sum(p * p for p in power), total * total)
            if not Fraction(lower, 4096) <= ratio <= Fraction(upper, 4096):
                failed |= 1 << (POLS * channel + pol)
    return failed


def check_sk_compare(rng):
    assert TIMES == 256 and DEFS["HX_SK_SHIFT"] == 20
    cases = []
    for bits in (4, 8):
        limit = 8 if bits == 4 else 128
        cases.append((bits, gaussian_payload(rng, bits, 2.0 if bits == 4 else 30.0)))
        cases.append((bits, rng.integers(-limit, limit, size=(CHANNELS, TIMES, POLS, 2))))
        cases.append((bits, np.full((CHANNELS, TIMES, POLS, 2), -limit, dtype=np.int64)))
        single = np.zeros((CHANNELS, TIMES, POLS, 2), dtype=np.int64)
        single[2, 17, 1] = (-limit, 3)
        cases.append((bits, single))
    windows = [(0x1800, 0x2800), (0, 0xFFFF), (0x1000, 0x1000), (0xFFFF, 0), (0x1001, 0x0FFF), (0, 0)]
    for bits, samples in cases:
        for lower, upper in windows:
            verdict = sk_verdict(samples, lower, upper)
            assert verdict.failed_pairs == fraction_verdict(samples, lower, upper), (bits, lower, upper)
            assert verdict.passed == (verdict.failed_pairs == 0)
            assert sk_verdict(samples, lower, upper, judged=False).passed

    # Constant power: K = 1 exactly at the largest magnitudes, so 0x1000 is the edge
    extreme = np.full((CHANNELS, TIMES, POLS, 2), -128, dtype=np.int64)
    s1, s2 = sk_sums(extreme)
    assert int(s1[0, 0]) == 1 << 23 and int(s2[0, 0]) == 1 << 38
    assert sk_verdict(extreme, 0x1000, 0x1000).passed
    assert sk_verdict(extreme, 0x1001, 0xFFFF).low == 0xFF
    assert sk_verdict(extreme, 0, 0x0FFF).high == 0xFF
    single = cases[7][1]
    verdict = sk_verdict(single, 0, 0xFFFF)
    assert verdict.zero == 0xFF & ~(1 << 5) and verdict.high == 1 << 5 and verdict.low == 0


def sk_config(build, enable_bits, windows):
    low, high = halves_of(build)
    config = Config(interval=0, groups=1, enable=build.all_antennas, blocks=(low, high, 0, 0))
    return config.copy(sk_enable=enable_bits, sk_windows=tuple(windows))


def check_sk_ingest(rng, build):
    """Flagged packets leave the valid bitmap only; unjudged blocks and SK off pass."""
    low, high = halves_of(build)
    base = sk_config(build, 0b10, [(0x1800, 0x2800)] * 4)
    frame = np.stack([gaussian_payload(rng, 4, 2.0, True) for _ in range(build.num_ant)])
    tone = np.zeros((CHANNELS, TIMES, POLS, 2), dtype=np.int64)
    tone[..., 0] = 3
    flagged_ant = build.num_ant - 3
    quiet_ant = 2
    frame[flagged_ant] = tone
    frame[quiet_ant] = tone
    for antenna in range(build.num_ant):
        if antenna not in (flagged_ant, quiet_ant):
            assert sk_verdict(frame[antenna], 0x1800, 0x2800).passed
    packets = frame_packets(build, 5, 0, frame, 1000)
    again = InPacket(flagged_ant, 0, 6, frame[flagged_ant], start=1000 + 40 * build.num_ant, end=0)
    again.end = again.start + 32
    twice = InPacket(flagged_ant, 0, 6, frame[0], start=again.end + 1, end=again.end + 33)
    controls = [(10, "start", base), (20_000, "stop", None)]
    ingest, integration = run_model(build, packets + [again, twice], controls, 5000, 4, 1)
    token = ingest.tokens[0]
    assert token.arrival == build.all_antennas
    assert token.mask == build.all_antennas & ~(1 << flagged_ant)
    assert ingest.counts["SK_FLAGGED"] == 2 and ingest.counts["FRAME_INCOMPLETE"] == 1
    assert ingest.counts["PKT_ACCEPTED"] == build.num_ant + 1
    assert twice.outcome == "DUPLICATE" and twice.verdict is None
    assert packets[flagged_ant].verdict.low == 0xFF and packets[quiet_ant].verdict is None
    assert ingest.sk_status() == 1 << flagged_ant and ingest.sk_cause() == 1
    assert ingest.sk_status(since=again.end) == 0
    weights = integration.integrations()[0].groups[0].weights
    assert weights[flagged_ant].sum() == 0 and weights[0, 0] == DEFS["HX_WEIGHT_PER_FRAME"]

    # Block in no subarray: not judged
    outside = base.copy(blocks=(low, high & ~(high & -high), 0, 0))
    alone = (high & -high).bit_length() - 1
    antenna = alone * 8
    frame[antenna] = tone
    packets = frame_packets(build, 5, 0, frame, 1000)
    ingest, _ = run_model(build, packets, [(10, "start", outside), (20_000, "stop", None)], 5000, 4, 1)
    assert packets[antenna].verdict is None and (ingest.tokens[0].mask >> antenna) & 1

    # Every SK enable clear: valid bitmap equals arrival bitmap
    ingest, _ = run_model(build, packets, [(10, "start", base.copy(sk_enable=0)), (20_000, "stop", None)],
                          5000, 4, 1)
    assert all(t.stop or t.mask == t.arrival for t in ingest.tokens)
    assert ingest.counts["SK_FLAGGED"] == 0 and not ingest.sk_flags


def check_sk_commit(rng, build):
    """COMMIT naming subarray 1 with a new window: frames before t_c keep the old one."""
    low, high = halves_of(build)
    base = sk_config(build, 0b11, [(0x1800, 0x2800)] * 4)
    tone_window = base.with_sk(1, 1, 0x0F00, 0x1100).with_sk(0, 0, 0, 0)
    assert merge_commit(build, base, tone_window, frozenset({1})).sk_windows[0] == (0x1800, 0x2800)
    merged = merge_commit(build, base, tone_window, frozenset({1}))
    assert merged.sk_enable == 0b11 and merged.sk_windows[1] == (0x0F00, 0x1100)
    assert merge_commit(build, base, tone_window, frozenset({0, 1})).sk_enable == 0b10
    tone = np.zeros((CHANNELS, TIMES, POLS, 2), dtype=np.int64)
    tone[..., 1] = -5
    member = build.num_ant - 1
    outsider = 0
    packets = []
    for index, t in enumerate(range(8, 14)):
        frame = np.stack([gaussian_payload(rng, 4, 2.0, True) for _ in range(build.num_ant)])
        frame[member] = tone
        frame[outsider] = tone
        packets += frame_packets(build, t, 0, frame, 1000 + 3000 * index)
    controls = [(10, "start", base), (1000 + 3000 + 1500, "commit", tone_window, 0b10), (40_000, "stop", None)]
    ingest, integration = run_model(build, packets, controls, 50_000, 4, 1)
    record = ingest.commits[0]
    assert (record.outcome, record.t_c) == ("done", 10), record
    tokens = [t for t in ingest.tokens if not t.stop]
    for token in tokens:
        member_valid = (token.mask >> member) & 1
        assert member_valid == int(token.t >= 10), (token.t, hex(token.mask))
        assert not (token.mask >> outsider) & 1
        assert token.config.sk_windows[1] == ((0x0F00, 0x1100) if token.t >= 10 else (0x1800, 0x2800))
    # Noise in subarray 1 fails the tone window from t_c on
    high_antennas = bin(high).count("1") * 8
    assert ingest.counts["SK_FLAGGED"] == 2 + 6 + 4 * (high_antennas - 1)
    assert [r.sub for r in integration.integrations()].count(1) == 6


# ----------------------------------------------------------------------------
# Walsh demodulation
# ----------------------------------------------------------------------------
WALSH_K = {(0, 0): 1024, (1, 1): 512, (3, 0): 1024, (3, 1): 896, (3, 7): 128,
           (8, 0): 1024, (8, 1): 1020, (8, 255): 4}
PHASE_SPAN = 1 << DEFS["HX_WALSH_PHASE_W"]


def visibility_matrix(build, mode, words):
    """Products of one frame or record as (channel, row signal, column signal, re/im).

    Pairs that no tile of the mode holds, and the lower triangle, read -1 in
    a separate mask so that they cannot pass for zero.
    """
    size = build.signals
    matrix = np.zeros((CHANNELS, size, size, 2), dtype=np.int64)
    held = np.zeros((size, size), dtype=bool)
    dim = DEFS["HX_TILE_DIM"]
    for tile, (rows, cols) in enumerate(build.table(mode)):
        cells = np.asarray(words[tile]).reshape(CHANNELS, dim, dim, 2)
        matrix[:, rows[:, None], cols[None, :]] = cells
        held[rows[:, None], cols[None, :]] = True
    return matrix, held


def walsh_config(build, rng, step, blank, offset=None, enable=1):
    indices = tuple(int(i) for i in rng.integers(0, DEFS["HX_WALSH_STEPS"], build.num_ant))
    if offset is None:
        offset = int(rng.integers(0, PHASE_SPAN))
    return Config(groups=1, enable=build.all_antennas).with_walsh(enable, step, blank, offset, indices)


def direct_walsh_cell(samples, mask, config, t, row_signal, col_signal, channel):
    """One demodulated visibility from the parity rule and the phase formula, sample by sample."""
    row_ant, row_pol = divmod(row_signal, POLS)
    col_ant, col_pol = divmod(col_signal, POLS)
    if not ((mask >> row_ant) & 1 and (mask >> col_ant) & 1):
        return 0
    indices = config.walsh_index or (0,) * (max(row_ant, col_ant) + 1)
    p = config.walsh_step
    total = 0
    for time in range(TIMES):
        a = complex(*samples[row_ant, channel, time, row_pol])
        b = complex(*samples[col_ant, channel, time, col_pol])
        if config.walsh_enable:
            phase = (256 * t + time + config.walsh_offset) % PHASE_SPAN
            if phase % (1 << p) < config.walsh_blank:
                continue
            step = (phase >> p) % 128
            a *= parity_sign(indices[row_ant], step)
            b *= parity_sign(indices[col_ant], step)
        total += a * b.conjugate()
    return total


def check_walsh_signs():
    """The Sylvester matrix and the parity rule agree at every (m, s)."""
    order = DEFS["HX_WALSH_STEPS"]
    assert SIGNS.shape == (order, order)
    for function in range(order):
        for step in range(order):
            assert SIGNS[function, step] == parity_sign(function, step), (function, step)
    assert (SIGNS[0] == 1).all()
    assert np.array_equal(SIGNS @ SIGNS.T, order * np.eye(order, dtype=np.int64))


def check_walsh_timing(rng):
    """Phase, step and blanking against the formulas, across the offset and t wraps."""
    times = [0, 1, 255, 256, 0xFFFF_FFFF, 0xFFFF_FF00, int(rng.integers(0, 1 << 32))]
    offsets = [0, 1, 0xFFFF, 0xFFC0, 0x8000, int(rng.integers(0, PHASE_SPAN))]
    for (p, blank), k_factor in WALSH_K.items():
        for t in times:
            for offset in offsets:
                direct = [(256 * t + k + offset) % PHASE_SPAN for k in range(TIMES)]
                assert list(phases(t, offset)) == direct, (t, offset)
                assert list(steps(t, offset, p)) == [(phi >> p) % 128 for phi in direct]
                hidden = blanked(t, offset, p, blank)
                assert list(hidden) == [phi % (1 << p) < blank for phi in direct]
                assert int(hidden.sum()) == (TIMES >> p) * blank, (p, blank, t, offset)
        assert weight_factor(1, p, blank) == k_factor == CHANNELS * (TIMES - (TIMES >> p) * blank)
        assert weight_factor(0, p, blank) == WEIGHT
        assert legal(1, p, blank)
    for p, blank in ((0, 1), (3, 8), (8, 256), (9, 0), (15, 0)):
        assert not legal(1, p, blank), (p, blank)
        assert legal(0, p, blank)


def check_walsh_registers(rng, build):
    """Register and bus packing of the Walsh fields."""
    config = walsh_config(build, rng, 5, 17, 0xBEEF)
    assert config.walsh_ctrl_register() == 1 | (5 << 4) | (17 << 8)
    assert config.walsh_offset_register() == 0xBEEF
    assert config.walsh_bus() == 1 | (5 << 1) | (17 << 5) | (0xBEEF << 13)
    assert config.walsh_bus() < 1 << DEFS["HX_WALSH_W"]
    indices = config.walsh_indices(build)
    for register in range(16):
        value = config.walsh_index_register(build, register)
        for lane in range(4):
            antenna = 4 * register + lane
            want = indices[antenna] if antenna < build.num_ant else 0
            assert (value >> (8 * lane)) & 0xFF == want, (register, lane)
    assert Config().walsh_at_reset() and not config.walsh_at_reset()
    assert Config().walsh_indices(build) == (0,) * build.num_ant
    assert config.copy().walsh_fields() == config.walsh_fields()
    assert config.copy().walsh_index == config.walsh_index


def check_walsh_header():
    """WALSH in bit 53, STEP in 259:256 and BLANK in 271:264, version 3."""
    assert DEFS["HX_OUT_VERSION"] == 3
    for walsh, step, blank in ((1, 15, 255), (1, 8, 1), (0, 3, 7), (0, 0, 0)):
        value = output_header({"version": DEFS["HX_OUT_VERSION"], "walsh": walsh, "step": step, "blank": blank})
        assert (value >> 53) & 1 == walsh
        assert (value >> 256) & 0xF == step and (value >> 264) & 0xFF == blank
        assert value >> 272 == 0 and (value >> 260) & 0xF == 0
        fields = parse_output_header(value)
        assert (fields["walsh"], fields["step"], fields["blank"], fields["version"]) == (walsh, step, blank, 3)


def check_walsh_products(rng, build, bits):
    """Demodulated products against sample-by-sample arithmetic, both modes, missing antenna."""
    limit = 8 if bits == 4 else 128
    cases = list(WALSH_K)
    p, blank = cases[int(rng.integers(len(cases)))]
    config = walsh_config(build, rng, p, blank, 0xFFFF - int(rng.integers(0, 256)))
    t = 0xFFFF_FFFF
    samples = random_frame(rng, build, bits)
    samples[0, 0, :, 0] = (-limit, -limit)
    samples[1, 0, ::3, 1] = (-limit, 0)
    mask = build.all_antennas & ~(1 << 6)
    for mode in (FULL, PARALLEL):
        words = frame_products(build, mode, samples, mask, config, t)
        matrix, held = visibility_matrix(build, mode, words)
        pairs = [(int(rng.integers(build.signals)), int(rng.integers(build.signals))) for _ in range(24)]
        pairs += [(0, 0), (0, 2), (1, 2), (2, 3), (0, 12)]
        checked = 0
        for row, col in pairs:
            if not held[row, col]:
                continue
            channel = int(rng.integers(CHANNELS)) if (row, col) not in ((0, 0), (0, 2), (2, 3)) else 0
            value = direct_walsh_cell(samples, mask, config, t, row, col, channel)
            assert tuple(matrix[channel, row, col]) == (value.real, value.imag), (mode, p, blank, row, col)
            checked += 1
        assert checked >= 5, "too few cells held by the mode's tiles"

    # The enable alone decides: release 1.2 products whatever the other fields hold
    off = config.copy(walsh_enable=0)
    assert np.array_equal(frame_products(build, FULL, samples, mask, off, t),
                          frame_products(build, FULL, samples, mask))


def check_walsh_extremes(build):
    """All samples at the negative limit on antennas whose step is negative: unit sums of 2^23 at 8 bits."""
    config = Config(groups=1, enable=build.all_antennas).with_walsh(
        1, 8, 0, 0, tuple(a % DEFS["HX_WALSH_STEPS"] for a in range(build.num_ant)))
    t = 0x7F
    negative = [a for a in range(build.num_ant) if parity_sign(config.walsh_indices(build)[a], t % 128) < 0]
    assert negative and len(negative) < build.num_ant
    for bits in (4, 8):
        limit = 8 if bits == 4 else 128
        samples = np.full((build.num_ant, CHANNELS, TIMES, POLS, 2), limit - 1, dtype=np.int64)
        samples[negative] = -limit
        words = frame_products(build, FULL, samples, build.all_antennas, config, t)
        matrix, _ = visibility_matrix(build, FULL, words)
        first = POLS * negative[0]
        assert tuple(matrix[0, first, first]) == (2 * limit * limit * TIMES, 0)
        assert np.abs(words).max() == 2 * limit * limit * TIMES
        assert np.abs(words).max() <= 1 << 23
        # A negative antenna against a positive one changes sign
        positive = POLS * next(a for a in range(build.num_ant) if a not in negative)
        row, col = sorted((first, positive))
        plain, _ = visibility_matrix(build, FULL, frame_products(build, FULL, samples, build.all_antennas))
        assert (matrix[:, row, col] == -plain[:, row, col]).all() and plain[0, row, col].any()


def check_walsh_crosstalk(rng, build):
    """An unswitched constant over whole cycles: zero between different indices, autocorrelations kept."""
    constant = np.array([(3, -5), (-8, 7)], dtype=np.int64)
    samples = np.broadcast_to(constant, (build.num_ant, CHANNELS, TIMES, POLS, 2)).copy()
    for p, blank in ((0, 0), (1, 1)):
        config = walsh_config(build, rng, p, blank)
        indices = list(config.walsh_indices(build))
        indices[1] = indices[0]
        config = config.with_walsh(index=indices)
        for mode in (FULL, PARALLEL):
            matrix, held = visibility_matrix(build, mode, frame_products(build, mode, samples, build.all_antennas,
                                                                          config, 77))
            plain, _ = visibility_matrix(build, mode, frame_products(build, mode, samples, build.all_antennas))
            kept = TIMES - (TIMES >> p) * blank
            for row, col in zip(*np.nonzero(held)):
                row_ant, col_ant = row // POLS, col // POLS
                if row_ant == col_ant:
                    assert (matrix[:, row, col] == plain[:, row, col] * kept // TIMES).all()
                elif indices[row_ant] != indices[col_ant]:
                    assert not matrix[:, row, col].any(), (p, mode, row, col)
                else:
                    assert (matrix[:, row, col] == plain[:, row, col] * kept // TIMES).all()


def check_walsh_weights(rng, build):
    """Weights of count times K with missing antennas, and the header fields of the record."""
    config = walsh_config(build, rng, 3, 7).copy(interval=1)
    masks = (build.all_antennas & ~(1 << 2), build.all_antennas & ~(1 << (build.num_ant - 1)))
    model = IntegrationModel(build)
    for t, mask in zip((6, 7), masks):
        model.token(Token(t, 0, mask, config, random_frame(rng, build)))
    record = model.integrations()[0]
    weights = record.groups[0].weights
    present = np.array([[(m >> a) & 1 for a in range(build.num_ant)] for m in masks])
    assert np.array_equal(weights, WALSH_K[(3, 7)] * (present.T @ present))
    packets = model.packets(record)
    for header, _, _ in packets:
        fields = parse_output_header(header)
        assert (fields["walsh"], fields["step"], fields["blank"], fields["version"]) == (1, 3, 7, 3)
    assert packets[1][1][0] == 2 * WALSH_K[(3, 7)] and packets[1][1][2] == WALSH_K[(3, 7)]

    # Enable clear: K is 1,024, and STEP and BLANK are carried as configured
    model = IntegrationModel(build)
    model.token(Token(6, 0, build.all_antennas, config.copy(walsh_enable=0), random_frame(rng, build)))
    record = model.integrations()[0]
    assert (record.groups[0].weights == WEIGHT).all()
    fields = parse_output_header(model.packets(record)[0][0])
    assert (fields["walsh"], fields["step"], fields["blank"]) == (0, 3, 7)


def check_walsh_run(rng, build):
    """Ingest to records with demodulation across t = 2^32: each frame signed with its own t."""
    config = walsh_config(build, rng, 3, 1, 0xFFF0).copy(interval=1)
    frames = {t: random_frame(rng, build) for t in (0xFFFF_FFFE, 0xFFFF_FFFF, 0)}
    packets = []
    for index, (t, data) in enumerate(frames.items()):
        packets += frame_packets(build, t, 0, data, 1000 + 5000 * index)
    controls = [(10, "start", config), (30_000, "stop", None)]
    _, integration = run_model(build, packets, controls, 50_000, 4, 1)
    records = integration.integrations()
    assert [r.index for r in records] == [0x7FFF_FFFF, 0]
    expected = sum(frame_products(build, FULL, frames[t], build.all_antennas, config, t)
                   for t in (0xFFFF_FFFE, 0xFFFF_FFFF))
    assert np.array_equal(records[0].groups[0].words, expected)
    assert np.array_equal(records[1].groups[0].words,
                          frame_products(build, FULL, frames[0], build.all_antennas, config, 0))
    assert (records[0].groups[0].weights == 2 * WALSH_K[(3, 1)]).all()


def check_register_table():
    """The testbench's register addresses against the register map."""
    from hx_model import EVENTS
    from hx_regs import regmap_mismatches

    wrong = regmap_mismatches(EVENTS)
    assert not wrong, f"register addresses that differ from the register map: {wrong}"


# ----------------------------------------------------------------------------
# Tied-array beams
# ----------------------------------------------------------------------------
def nearest_away(value):
    """Nearest integer to a Fraction, ties away from zero."""
    magnitude = math.floor(abs(value) + Fraction(1, 2))
    return magnitude if value >= 0 else -magnitude


def complex_product(a, b):
    return a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0]


def direct_weight(gain, slope, channel):
    """W from the phasor definition, one weight in Python integers."""
    theta = (channel * slope) % (1 << 16)
    angle = 2 * math.pi * (theta >> 6) / 1024
    phasor = (round(127 * math.cos(angle)), round(-127 * math.sin(angle)))
    real, imag = complex_product(gain, phasor)
    return nearest_away(Fraction(real, 128)), nearest_away(Fraction(imag, 128))


def random_weights(rng, build):
    gains = rng.integers(-128, 128, size=(BEAMS, build.signals, 2))
    slopes = rng.integers(0, 1 << 16, size=(BEAMS, build.num_ant))
    return gains, slopes


def check_beam_phasors():
    """Phasor table against math.cos and math.sin, and the quarter turns."""
    for j in range(DEFS["HX_BEAM_PHASOR_ENTRIES"]):
        angle = 2 * math.pi * j / 1024
        want = (round(127 * math.cos(angle)), round(-127 * math.sin(angle)))
        assert tuple(int(v) for v in PHASORS[j]) == want, (j, PHASORS[j], want)
    quarters = {0: (127, 0), 256: (0, -127), 512: (-127, 0), 768: (0, 127)}
    for j, want in quarters.items():
        assert tuple(int(v) for v in PHASORS[j]) == want, (j, PHASORS[j])
    assert np.array_equal(PHASORS[1:, 0], PHASORS[:0:-1, 0])
    assert np.array_equal(PHASORS[1:, 1], -PHASORS[:0:-1, 1])


def check_beam_weights(rng, build):
    """Weights against the definition, ties of the rounding and the extreme gains."""
    assert [int(v) for v in round_scaled([64, -64, 63, -63, 192, -192, 0, 127 * 127, -128 * 127])] == \
        [1, -1, 0, 0, 2, -2, 0, 126, -127]
    gains, slopes = random_weights(rng, build)
    gains[0, :4] = [(-128, -128), (127, 127), (-128, 127), (127, -128)]
    for channel in (0, 1, 3, 511, 1020, 1023):
        weights = channel_weights(gains, slopes, channel)
        picks = [(0, signal) for signal in range(4)]
        picks += [(int(rng.integers(0, BEAMS)), int(rng.integers(0, build.signals))) for _ in range(24)]
        for beam, signal in picks:
            gain = tuple(int(v) for v in gains[beam, signal])
            want = direct_weight(gain, int(slopes[beam, signal // POLS]), channel)
            assert tuple(int(v) for v in weights[beam, signal]) == want, (channel, beam, signal)
        assert np.abs(weights).max() <= 254
    grouped = group_weights(gains, slopes, 255)
    for channel in range(CHANNELS):
        flat = channel_weights(gains, slopes, 1020 + channel).reshape(BEAMS, build.num_ant, POLS, 2)
        assert np.array_equal(grouped[:, :, channel], flat)


def direct_beam(samples, mask, config, t, group, gains, slopes, beam, channel, time, pol):
    """One beam value from integer arithmetic, the parity rule and the phase formula."""
    real = imag = 0
    indices = config.walsh_index or (0,) * samples.shape[0]
    for antenna in range(samples.shape[0]):
        if not (mask >> antenna) & 1:
            continue
        sign = 1
        if config.walsh_enable:
            phase = (256 * t + time + config.walsh_offset) % PHASE_SPAN
            if phase % (1 << config.walsh_step) < config.walsh_blank:
                continue
            sign = parity_sign(indices[antenna], (phase >> config.walsh_step) % 128)
        signal = POLS * antenna + pol
        weight = direct_weight(tuple(int(v) for v in gains[beam, signal]), int(slopes[beam, antenna]),
                               4 * group + channel)
        sample = tuple(sign * int(v) for v in samples[antenna, channel, time, pol])
        part_re, part_im = complex_product(weight, sample)
        real += part_re
        imag += part_im
    return real, imag


def direct_output(value, shift):
    """Shift with ties away from zero, then clamp to 127; second value 1 when clamped."""
    scaled = nearest_away(Fraction(value, 1 << shift))
    return max(-127, min(127, scaled)), int(abs(scaled) > 127)


def check_beam_requantize(rng):
    values = [0, 1, -1, 2, -2, 3, -3, 127, -127, 128, -128, 255, 256, -256, 257, 32767, -32768, 4_161_536,
              -4_161_536] + [int(v) for v in rng.integers(-1 << 22, 1 << 22, 200)]
    for shift in range(16):
        out, count = requantize(np.array(values), shift)
        want = [direct_output(value, shift) for value in values]
        assert [int(v) for v in out] == [w[0] for w in want], shift
        assert count == sum(w[1] for w in want), shift
    ties = requantize(np.array([2, -2, 6, -6, 1, -1, 3, -3]), 2)[0]
    assert [int(v) for v in ties] == [1, -1, 2, -2, 0, 0, 1, -1]


def check_beam_sums(rng, build, bits, walsh):
    """Beam sums of a frame against direct arithmetic at random points, absent antennas left out."""
    samples = random_frame(rng, build, bits)
    limit = 8 if bits == 4 else 128
    samples[0] = -limit
    gains, slopes = random_weights(rng, build)
    mask = build.all_antennas & ~((1 << 3) | (1 << (build.num_ant - 1)))
    config = Config(bits=bits, groups=256, enable=build.all_antennas).with_beams(0b1111, (0, 1, 7, 15))
    if walsh:
        config = walsh_config(build, rng, 3, 1).copy(bits=bits, groups=256).with_beams(0b1111, (0, 1, 7, 15))
    t, group = 0x89AB_CDEF, 255
    sums = beam_sums(build, samples, mask, config, t, group, gains, slopes)
    points = [(0, 0, 0, 0), (3, 3, 255, 1)]
    points += [(int(rng.integers(0, BEAMS)), int(rng.integers(0, CHANNELS)), int(rng.integers(0, TIMES)),
                int(rng.integers(0, POLS))) for _ in range(10)]
    for beam, channel, time, pol in points:
        want = direct_beam(samples, mask, config, t, group, gains, slopes, beam, channel, time, pol)
        assert tuple(int(v) for v in sums[beam, channel, time, pol]) == want, (beam, channel, time, pol)

    # Absent antennas add nothing, whatever they hold
    changed = samples.copy()
    changed[3] = rng.integers(-limit, limit, size=changed[3].shape)
    assert np.array_equal(sums, beam_sums(build, changed, mask, config, t, group, gains, slopes))
    if walsh:
        assert not np.array_equal(sums, beam_sums(build, samples, mask, config.copy(walsh_enable=0), t, group,
                                                  gains, slopes))


def check_beam_packet(rng, build):
    """Packet layout from the byte rule, the round trip and the mismatch report."""
    samples = random_frame(rng, build, 8)
    gains, slopes = random_weights(rng, build)
    config = Config(bits=8, groups=4, enable=build.all_antennas).with_beams(0b1010, (3, 9, 0, 12))
    config = config.copy(beam_bank=1)
    mask = build.all_antennas & ~0b100
    frame = beam_frame(build, samples, mask, config, 0xFFFF_FFFE, 3, gains, slopes, 0xFFFF_FFFF)
    beats = frame_packet(frame)
    enabled = [1, 3]
    assert len(beats) == 2 + 64 * len(enabled) == frame.beats
    header = beats[0]
    assert header & 0xFFFF_FFFF == 0x4858_4246
    assert (header >> 32) & 0xFF == 1 and (header >> 40) & 0xFF == 2
    assert (header >> 48) & 1 == 1 and (header >> 50) & 1 == 1 and (header >> 49) & 1 == 0
    assert (header >> 64) & 0xFFFF == 3 and (header >> 80) & 0xF == 0b1010
    assert (header >> 96) & 0xFFFF_FFFF == 0xFFFF_FFFE
    assert (header >> 128) & 0xFFFF == 0xC093
    assert (header >> 144) & 0xFFFF == 130 and (header >> 160) & 0xFFFF_FFFF == 0xFFFF_FFFF
    assert (header >> 192) & ((1 << 64) - 1) == mask and (header >> 256) & 0xFF == build.num_ant
    assert header >> 264 == 0
    for _ in range(20):
        channel, time, position = int(rng.integers(0, 4)), int(rng.integers(0, 256)), int(rng.integers(0, 2))
        beat = beats[1 + (16 * channel + time // 16) * len(enabled) + position]
        m = time % 16
        for pol in range(2):
            for part in range(2):
                byte = (beat >> (8 * (4 * m + 2 * pol + part))) & 0xFF
                assert byte == int(frame.outputs[position, channel, time, pol, part]) & 0xFF
    trailer = beats[-1]
    assert trailer & 0xFFFF_FFFF == 0 and (trailer >> 96) & 0xFFFF_FFFF == 0
    assert (trailer >> 32) & 0xFFFF_FFFF == frame.saturated[1] and (trailer >> 64) & 0xFFFF_FFFF == frame.saturated[3]
    assert (trailer >> 128) & 0xFFFF_FFFF == 0xFFFF_FFFF and trailer >> 160 == 0
    parsed = parse_packet(beats)
    assert np.array_equal(parsed.outputs, frame.outputs) and parsed.sequence == frame.sequence
    assert not packet_errors(beats, frame)
    broken = list(beats)
    broken[5] ^= 1 << 17
    errors = packet_errors(broken, frame)
    assert len(errors) == 1 and "beam 1 channel 0 time 32 pol Y re" in errors[0], errors
    assert packet_errors(beats[:-1], frame)
    assert packet_errors(beats[:1] + beats[2:] + beats[-1:], frame)
    wrong_header = [beats[0] ^ (1 << 300)] + beats[1:]
    assert packet_errors(wrong_header, frame)


def check_beam_configs(build):
    """BEAM_CTRL layout, rule 12, and the bank of STARTs, COMMITs and STOPs."""
    config = Config(groups=1, enable=build.all_antennas).with_beams(0b0101, (1, 2, 3, 15))
    assert config.beam_ctrl_register() == 0xF321_5
    assert config.copy(beam_bank=1).active_beam_register() == 0x1F_3215
    split = config.with_subarray(build, 0, 0b01, 0).with_subarray(build, 1, 0b10, 0)
    assert 12 in commit_rules(build, split, split.with_beams(enable=0b0001), frozenset({0}))
    assert 12 in commit_rules(build, split, split.with_beams(swap=1), frozenset({0}))
    assert 12 not in commit_rules(build, split, split.with_beams(enable=0b0001), frozenset({0, 1}))
    assert 12 not in commit_rules(build, split, split.with_beams(swap=1), frozenset(range(4)))
    assert 12 not in commit_rules(build, split, split, frozenset({0}))
    merged = merge_commit(build, config.copy(beam_bank=1), config.with_beams(0b0010, swap=1), frozenset(range(4)))
    assert (merged.beam_bank, merged.beam_enable, merged.beam_swap) == (0, 0b0010, 0)

    # Swap at START, a pending swap COMMIT cancelled by STOP, START without SWAP
    ingest = IngestModel(build, 50_000, 4, 1)
    ingest.start(10, config.with_beams(swap=1))
    assert ingest.config.beam_bank == 1 and ingest.config.beam_swap == 0
    ingest.packet(InPacket(0, 0, 5, np.zeros((CHANNELS, TIMES, POLS, 2), dtype=np.int64), start=200, end=233))
    record = ingest.commit(1000, config.with_beams(swap=1))
    assert record.outcome == "pending" and record.config.beam_bank == 0 and ingest.bank == 0
    assert ingest.config.beam_bank == 1
    ingest.stop(2000)
    ingest.start(3000, config)
    assert ingest.config.beam_bank == 0


def check_beam_frames(rng, build):
    """Frames that enable a beam get packets and sequence numbers in token order, with their own bank."""
    data = {t: random_frame(rng, build) for t in (4, 5, 6)}
    packets = []
    for index, t in enumerate(data):
        packets += frame_packets(build, t, 0, data[t], 1000 + 5000 * index)
    beams = Config(groups=1, enable=build.all_antennas).with_beams(0b0011, (6, 7, 0, 0))
    off = beams.with_beams(enable=0)
    controls = [(10, "start", beams.with_beams(swap=1)), (6500, "commit", off), (30_000, "stop", None),
                (31_000, "start", beams), (40_000, "stop", None)]
    more = frame_packets(build, 9, 0, data[4], 32_000)
    ingest, _ = run_model(build, packets + more, controls, 50_000, 4, 1)
    weights = {0: random_weights(rng, build), 1: random_weights(rng, build)}
    frames = beam_frames(build, ingest.tokens, lambda token: weights[token.config.beam_bank], 7)
    assert [(f.t, f.sequence, f.config.beam_bank) for f in frames] == [(4, 7, 1), (5, 8, 1), (9, 9, 1)]
    again = beam_frame(build, data[4], build.all_antennas, frames[0].config, 4, 0, *weights[1], 7)
    assert np.array_equal(frames[0].outputs, again.outputs)
    counts = expected_beam_counts(frames, dropped={8})
    assert counts["BEAM_PACKET"] == 2 and counts["BEAM_DROPPED"] == 1
    assert counts["BEAM_SATURATED"] == sum(frames[0].saturated) + sum(frames[2].saturated)
    assert not stream_errors([frame_packet(f) for f in frames], frames)
    assert stream_errors([frame_packet(f) for f in frames[:2]], frames)


def run_beams(seed=1):
    rng = np.random.default_rng(seed)
    check_beam_phasors()
    check_beam_requantize(rng)
    for name in ("small", "large"):
        build = Build(name)
        check_beam_weights(rng, build)
        check_beam_sums(rng, build, 4, False)
        check_beam_sums(rng, build, 8, True)
        check_beam_packet(rng, build)
        check_beam_configs(build)
        check_beam_frames(rng, build)
    return True


def run_all(seed=1):
    rng = np.random.default_rng(seed)
    check_register_table()
    check_payload(rng)
    check_payload8_order()
    check_commit_time()
    check_sk_compare(rng)
    check_walsh_signs()
    check_walsh_timing(rng)
    check_walsh_header()
    for name in ("small", "large"):
        build = Build(name)
        check_products(rng, build)
        check_products(rng, build, bits=8)
        check_worst_case8(build)
        check_saturation(build)
        check_ingest(rng, build)
        check_commit_interval_step(rng, build, False)
        check_commit_interval_step(rng, build, True)
        check_commit_interval_rules(rng, build)
        check_commit_enable(rng, build)
        check_commit_width(rng, build)
        check_commit_control(rng, build)
        check_commit_older_packets(rng, build)
        check_memory_errors(rng, build)
        check_membership(build)
        check_commit_refusals(build)
        check_refusal_outcomes(rng, build)
        check_commit_named(rng, build)
        check_commit_no_blocks(rng, build)
        check_two_intervals(rng, build)
        check_reopen_in_readout(rng, build)
        check_split_half(rng, build)
        check_eight_records(rng, build)
        check_readout_monitor(rng, build)
        check_sk_ingest(rng, build)
        check_sk_commit(rng, build)
        check_walsh_registers(rng, build)
        check_walsh_products(rng, build, 4)
        check_walsh_products(rng, build, 8)
        check_walsh_extremes(build)
        check_walsh_crosstalk(rng, build)
        check_walsh_weights(rng, build)
        check_walsh_run(rng, build)
    run_beams(seed)
    return True


if __name__ == "__main__":
    run_all()
    print("model self-check passed")
