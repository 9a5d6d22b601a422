#!/usr/bin/env python3
# ============================================================================
# test_model.py : self-check of the transaction model
# ============================================================================

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from hx_model import (  # noqa: E402
    CELLS, CHANNELS, LTA_MAX, LTA_MIN, POLS, SAT, TIMES, Build, Config,
    InPacket, IntegrationModel, Token, frame_products, pair_weights, run_model,
)
from hx_packets import DEFS, input_packet, payload_bytes, unpack_payload  # noqa: E402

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


def check_products(rng, build):
    samples = random_frame(rng, build)
    samples[0, 0, 0, 0] = (-8, -8)
    mask = build.all_antennas & ~(1 << 5)
    mode = DEFS["HX_MODE_FULL"]
    words = frame_products(build, mode, samples, mask)
    assert words.shape == (build.tiles[mode], CHANNELS, CELLS, 2)

    blocks = build.signals // DEFS["HX_TILE_DIM"]
    tiles = [(rb, cb) for rb in range(blocks) for cb in range(rb, blocks)]
    for _ in range(40):
        tile = int(rng.integers(len(tiles)))
        channel = int(rng.integers(CHANNELS))
        cell = int(rng.integers(CELLS))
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
    assert weights.shape == (build.pairs,)
    assert weights[0] == DEFS["HX_WEIGHT_PER_FRAME"]
    assert weights[5] == 0
    assert weights[build.num_ant] == DEFS["HX_WEIGHT_PER_FRAME"]


def check_saturation(build):
    model = IntegrationModel(build)
    config = Config(interval=1, groups=1, enable=build.all_antennas)
    frame = np.zeros((build.num_ant, CHANNELS, TIMES, POLS, 2), dtype=np.int64)
    frame[0, 0, 0, 0] = (3, 0)
    model.poke((0, 0), 0, 0, 0, real=LTA_MAX - 8, imag=LTA_MIN + 1)
    model.token(Token(0, 0, build.all_antennas, config, frame))
    model.token(Token(1, 0, build.all_antennas, config, frame))
    state = model.current.groups[0]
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
    assert first.weights[build.num_ant + 1] == 0
    assert first.weights[0] == DEFS["HX_WEIGHT_PER_FRAME"]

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


def run_all(seed=1):
    rng = np.random.default_rng(seed)
    check_payload(rng)
    for name in ("small", "large"):
        build = Build(name)
        check_products(rng, build)
        check_saturation(build)
        check_ingest(rng, build)
    return True


if __name__ == "__main__":
    run_all()
    print("model self-check passed")
