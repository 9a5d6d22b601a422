# ============================================================================
# walsh_support.py : sessions and checks for Walsh demodulation
# ============================================================================

import math
import sys
from pathlib import Path

import cocotb
import numpy as np

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from hx_model import CHANNELS, POLS, SUBARRAYS, TIMES, InPacket, frame_products  # noqa: E402
from hx_packets import DEFS  # noqa: E402
from hx_regs import ID_FIELDS, RESP_OKAY, fields_of, walsh_expected, walsh_writes  # noqa: E402
from hx_top_config import STATUS_COMMIT_REFUSED, ConfigSession  # noqa: E402
from hx_walsh import antenna_signs  # noqa: E402
from test_model import visibility_matrix  # noqa: E402

STEPS = DEFS["HX_WALSH_STEPS"]
PHASE_SPAN = 1 << DEFS["HX_WALSH_PHASE_W"]
FRAME_PERIOD = 12_288
SEGMENT_GAP = 200
RELEASE_TO_TRANSFER = 4
ID_VALUE = (ID_FIELDS["IDENT"] << 16) | (ID_FIELDS["MAJOR"] << 8) | ID_FIELDS["MINOR"]


# ----------------------------------------------------------------------------
# Configurations
# ----------------------------------------------------------------------------
def random_indices(rng, build):
    return tuple(int(index) for index in rng.integers(0, STEPS, build.num_ant))


def near_wrap(rng, span=64):
    """An offset within span of the 2^16 wrap."""
    return PHASE_SPAN - 1 - int(rng.integers(0, span))


def walsh_config(env, step, blank, offset, indices=None, mode=None, bits=4, interval=0, groups=1, enable=1):
    config = env.full_config(groups=groups, interval=interval).copy(bits=bits)
    if mode is not None:
        config = config.copy(mode=mode)
    if indices is None:
        indices = random_indices(env.rng, env.build)
    return config.with_walsh(enable, step, blank, offset, indices)


# ----------------------------------------------------------------------------
# Sessions
# ----------------------------------------------------------------------------
class WalshSession(ConfigSession):
    """Session whose every START loads the Walsh and SK registers of its configuration."""

    async def configure(self):
        await super().configure()
        env = self.env
        writes = walsh_writes(self.config, env.build)
        writes.append(("SK_ENABLE", self.config.sk_enable_register()))
        writes += [(f"SK_WINDOW[{sub}]", self.config.sk_window_register(sub)) for sub in range(SUBARRAYS)]
        for name, value in writes:
            response = await env.regs.write_resp(name, value)
            assert response == RESP_OKAY, f"write of {name} answered {response}"
        for name, value in writes:
            seen = await env.regs.read(name)
            assert seen == value, f"{name} reads 0x{seen:x}, wrote 0x{value:x}"

    async def start_walsh(self, config):
        """START with config, then check that it runs and that the Walsh values are in force."""
        self.config = config
        self.replan(config)
        await self.configure()
        cycle = await self.start_checked(config)
        env = self.env
        status = await env.regs.read("STATUS")
        assert not status & STATUS_COMMIT_REFUSED, f"START refused by a rule, STATUS 0x{status:x}"
        seen = await env.regs.read_walsh(env.build, active=True)
        want = walsh_expected(config, env.build)
        assert seen == want, f"Walsh registers in force {seen}, applied {want}"
        return cycle

    async def segment(self, config, keys, data=None, antennas=None):
        """One START to STOP run: frames back to back, then the whole readout."""
        begin = await self.start_walsh(config) + SEGMENT_GAP
        for t, group in keys:
            frame = None if data is None else data.get((t, group))
            self.frame(t, group, begin, antennas=antennas, data=frame)
        await self.finish()


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def limit_on_negative_steps(rng, build, config, t, bits):
    """Random frame in which every antenna whose step in frame t is negative sits at the limit.

    The step must cover the whole frame (p = 8 with the offset a multiple of
    256), so that those antennas' unit sums reach their largest value.
    """
    limit = 1 << (bits - 1)
    signs = antenna_signs(config.walsh_indices(build), t, config.walsh_offset, config.walsh_step)
    assert (signs == signs[:, :1]).all(), "the step must not change inside the frame"
    negative = [a for a in range(build.num_ant) if signs[a, 0] < 0]
    samples = rng.integers(-limit, limit, size=(build.num_ant, CHANNELS, TIMES, POLS, 2))
    samples[negative] = -limit
    return samples, negative


def constant_frame(build, constant):
    """The same sample on every antenna, channel and time, per polarization."""
    values = np.asarray(constant, dtype=np.int64)
    return np.broadcast_to(values, (build.num_ant, CHANNELS, TIMES, POLS, 2)).copy()


# ----------------------------------------------------------------------------
# Output checks
# ----------------------------------------------------------------------------
def data_packets(env):
    return [packet for packet in env.sink.packets if packet.is_data]


def weight_packets(env):
    return [packet for packet in env.sink.packets if not packet.is_data]


def received_matrix(env, packet):
    """Products of one received data packet of a record holding every block."""
    build = env.build
    mode = packet.header["mode"]
    members = build.member_tiles(mode, packet.header["blocks"])
    assert members == list(range(build.tiles[mode])), "the packet must hold every tile"
    words = packet.words().astype(np.int64).reshape(len(members), CHANNELS, -1, 2)
    return visibility_matrix(build, mode, words)


def received_weights(env, packet):
    """Weight packet as an antenna by antenna matrix, over the blocks of its record."""
    build = env.build
    counts = packet.weights().astype(np.int64)
    square = DEFS["HX_SQUARE_COUNTS"]
    per_block = DEFS["HX_ANT_PER_BLOCK"]
    matrix = np.full((build.num_ant, build.num_ant), -1, dtype=np.int64)
    for index, (bi, bj) in enumerate(build.block_pairs(packet.header["blocks"])):
        block = counts[index * square:(index + 1) * square].reshape(per_block, per_block)
        matrix[per_block * bi:per_block * (bi + 1), per_block * bj:per_block * (bj + 1)] = block
    return matrix


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
async def first_cycle_access(env):
    """A packet and an ID read in the first cycle out of reset, both taken at the 4th edge."""
    env.source.send(InPacket(0, 0, 5, env.random_frame()[0]), env.cycle + 1)
    read = cocotb.start_soon(env.regs.read_resp("ID"))
    address = cocotb.start_soon(env.transfer_edge("s_axil_arvalid", "s_axil_arready"))
    await env.release_reset()
    await env.cycles(40)
    value, response = await read
    packet = env.source.sent[-1]
    errors = []
    if packet.start != env.release_edge + RELEASE_TO_TRANSFER:
        errors.append(f"first beat taken {packet.start - env.release_edge} edges after reset release")
    if not address.done():
        errors.append("ID read address not taken")
    elif address.result() != env.release_edge + RELEASE_TO_TRANSFER:
        errors.append(f"ID read address taken {address.result() - env.release_edge} edges after reset release")
    if response != RESP_OKAY or fields_of("ID", value) != ID_FIELDS:
        errors.append(f"ID read in the first cycle after reset gave 0x{value:08x} ({response}), "
                      f"release {ID_FIELDS['MAJOR']}.{ID_FIELDS['MINOR']} is 0x{ID_VALUE:08x}")
    await env.wait_sweep()
    counts = await env.read_counts()
    if counts["STOPPED_PKT"] != 1:
        errors.append(f"STOPPED_PKT {counts['STOPPED_PKT']} after the packet at reset release, expected 1")
    return errors


# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
def rounds(build, mode):
    return math.ceil(build.tiles[mode] / build.num_eng)


def computed_load(build, mode):
    """Engine busy percentage of one 4-bit frame per frame period."""
    return 100.0 * rounds(build, mode) * CHANNELS * TIMES / FRAME_PERIOD


# ----------------------------------------------------------------------------
# Stimulus sanity
# ----------------------------------------------------------------------------
def demodulation_errors(build, ingest):
    """Tokens with demodulation on whose products equal those without it, so the run would prove nothing."""
    errors = []
    enabled = 0
    for token in ingest.tokens:
        if token.stop or not token.config.walsh_enable:
            continue
        enabled += 1
        signed = frame_products(build, token.config.mode, token.samples, token.mask, token.config, token.t)
        plain = frame_products(build, token.config.mode, token.samples, token.mask)
        if np.array_equal(signed, plain):
            errors.append(f"frame {token.t}/{token.group}: demodulation leaves every product unchanged")
    if not enabled:
        errors.append("no frame ran with demodulation enabled")
    return errors
