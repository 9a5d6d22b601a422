# ============================================================================
# beam_flow_support.py : beam sessions, weight banks, pass monitor
# ============================================================================

import sys
from pathlib import Path

import cocotb
import numpy as np

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from hx_beam_model import beam_frames, parse_packet, stream_errors  # noqa: E402
from hx_model import BEAMS, POLS, T_MASK, InPacket, at_or_after  # noqa: E402
from hx_packets import DEFS  # noqa: E402
from hx_regs import (  # noqa: E402
    CTRL_START, CTRL_SWAP, CTRL_TIMED, ID_FIELDS, IRQ_BITS, RESP_OKAY, ctrl_commit,
)
from hx_top_config import ConfigSession  # noqa: E402
from subarray_support import check_array  # noqa: E402
from top_flow_support import powered_env  # noqa: E402
from walsh_commit_support import WalshSession  # noqa: E402

GAIN_LIMIT       = 1 << (DEFS["HX_BEAM_GAIN_W"] - 1)
SLOPE_LIMIT      = 1 << DEFS["HX_BEAM_SLOPE_W"]
ALL_BEAMS        = (1 << BEAMS) - 1
PACKET_BEATS_MAX = DEFS["HX_BEAM_PACKET_MAX"]
FIFO_BEATS       = DEFS["HX_BEAM_FIFO_BEATS"]
BANK_LSB         = DEFS["HX_BEAM_BANK_LSB"]
SLOPE_MASK       = SLOPE_LIMIT - 1
IRQ_BEAM_DROPPED = 1 << IRQ_BITS["BEAM_DROPPED"]
ID_VALUE         = (ID_FIELDS["IDENT"] << 16) | (ID_FIELDS["MAJOR"] << 8) | ID_FIELDS["MINOR"]

# Longest pass of a frame, from its start to the release of its slots
PASS_BUDGET = {
    ("large", 4): 4_864,
    ("large", 8): 10_496,
    ("small", 4): 2_688,
    ("small", 8): 6_272,
}

# BEAM_STATUS fields
SHADOW_BANK  = 1 << 0
SHADOW_BUSY  = 1 << 1
BANK0_FRAMES = 1 << 2
BANK1_FRAMES = 1 << 3

BEAM_COUNTERS = ("BEAM_PACKET", "BEAM_DROPPED", "BEAM_SATURATED", "WINDOW_REFUSED")
MONITOR_COUNTERS = (
    "handoffs", "passes", "pass_max_4", "pass_max_8", "pass_last", "pass_over_budget",
    "held_frames", "held_cycles", "grant_refused", "conflict_grants",
)


# ----------------------------------------------------------------------------
# Beam configuration
# ----------------------------------------------------------------------------
def with_beams(config, enable=ALL_BEAMS, shifts=(5, 6, 7, 8), swap=0):
    return config.with_beams(enable=enable, shift=shifts, swap=swap)


def beam_status_text(value):
    return (f"BEAM_STATUS 0x{value:x} (SHADOW_BANK {value & 1}, SHADOW_BUSY {(value >> 1) & 1}, "
            f"BANK0_FRAMES {(value >> 2) & 1}, BANK1_FRAMES {(value >> 3) & 1})")


def active_bank(value):
    return (value >> BANK_LSB) & 1


# ----------------------------------------------------------------------------
# Weight banks
# ----------------------------------------------------------------------------
def random_weights(rng, build, gain_limit=GAIN_LIMIT):
    """Random gains (beam, signal, re/im) and slopes (beam, antenna)."""
    gains = rng.integers(-gain_limit, gain_limit, size=(BEAMS, build.num_ant * POLS, 2))
    slopes = rng.integers(0, SLOPE_LIMIT, size=(BEAMS, build.num_ant))
    return gains.astype(np.int64), slopes.astype(np.int64)


class WeightBanks:
    """Weight sets that each bank has held, with the first t that each set serves.

    A bank is never written while a frame that names it is in flight, so the
    set that a frame reads is the newest one of its bank that was loaded for
    a t at or before its own.
    """

    def __init__(self, build):
        self.build = build
        self.sets = []

    def record(self, bank, weights, first_t=None):
        self.sets.append((bank, None if first_t is None else first_t & T_MASK, weights))

    def lookup(self, bank, t):
        chosen = None
        for set_bank, first_t, weights in self.sets:
            if set_bank == bank and (first_t is None or at_or_after(t, first_t)):
                chosen = weights
        if chosen is None:
            raise AssertionError(f"frame t {t} names bank {bank}, which no weight set was loaded into")
        return chosen

    def of_token(self, token):
        return self.lookup(token.config.beam_bank, token.t)

    async def load(self, env, bank, weights, first_t=None):
        """Write a whole set through the window, which must reach bank and accept every word."""
        status = await env.regs.read("BEAM_STATUS")
        assert status & SHADOW_BANK == bank, f"window expected on bank {bank}: {beam_status_text(status)}"
        gains, slopes = weights
        refused = await env.regs.write_weights(gains.tolist(), slopes.tolist(), self.build.num_ant)
        assert refused == 0, f"{refused} window writes refused while loading bank {bank}: {beam_status_text(status)}"
        self.record(bank, weights, first_t)


def window_words(build, weights, beam, antenna):
    """Gains and slope words of one window entry, as the window holds them."""
    gains, slopes = weights
    value = 0
    for place, (signal, part) in enumerate(((2 * antenna, 0), (2 * antenna, 1),
                                            (2 * antenna + 1, 0), (2 * antenna + 1, 1))):
        value |= (int(gains[beam, signal, part]) & 0xFF) << (8 * place)
    return value, int(slopes[beam, antenna]) & SLOPE_MASK


# ----------------------------------------------------------------------------
# Session
# ----------------------------------------------------------------------------
class BeamSession(WalshSession):
    """Subarray session with BEAM_CTRL in the shadow and SWAP on starts and commits.

    Frames take samples at the width of the configuration planned for their t.
    """

    frame = ConfigSession.frame

    async def write_shadow(self, config):
        await super().write_shadow(config)
        response = await self.env.regs.write_resp("BEAM_CTRL", config.beam_ctrl_register())
        assert response == RESP_OKAY, f"write of BEAM_CTRL answered {response}"

    async def start(self, config=None):
        env = self.env
        if config is not None:
            await self.write_shadow(config)
            self.config = config
        await env.regs.write("CTRL", CTRL_START | (CTRL_SWAP if self.config.beam_swap else 0))
        cycle = env.cycle
        self.controls.append((cycle, "start", self.config))
        return cycle

    async def commit(self, config, at=None, shadow=True, subarrays=0, timed=None):
        """COMMIT of config naming subarrays, timed at t_c = timed when given, SWAP from the config."""
        env = self.env
        regs = env.regs
        if shadow:
            await self.write_shadow(config)
        if timed is not None:
            await regs.write("COMMIT_TIME", timed & T_MASK)
        if at is not None:
            if env.cycle > at:
                raise AssertionError(f"commit planned for cycle {at}, testbench already at {env.cycle}")
            await env.until(at)
        bits = ctrl_commit(subarrays) | (CTRL_TIMED if timed is not None else 0)
        await regs.write("CTRL", bits | (CTRL_SWAP if config.beam_swap else 0))
        cycle = env.cycle
        self.controls.append((cycle, "commit", config, subarrays, {"timed": timed, "tpg": self.tpg}))
        status = await regs.read("STATUS")
        self.commit_log.append((cycle, config, status))
        return cycle, status

    def partial_frame(self, t, group, at, antennas, spacing=0):
        """One frame from the given antennas only, in that order."""
        env = self.env
        config = self.config_for(t)
        samples = env.random_frame(config.bits)
        self.frames[(t & T_MASK, group)] = samples
        for index, antenna in enumerate(antennas):
            self.send(InPacket(int(antenna), group, t & T_MASK, samples[antenna], bits=config.bits),
                      at + index * spacing)
        return samples


async def beam_session(dut, offset, config, close_timeout=40_000, **env_args):
    env = await powered_env(dut, offset, **env_args)
    session = BeamSession(env, config, close_timeout=close_timeout)
    await session.configure()
    return env, session


# ----------------------------------------------------------------------------
# Beam monitor
# ----------------------------------------------------------------------------
def beam_monitor(dut):
    try:
        monitor = dut.u_beam_monitor
        for name in MONITOR_COUNTERS:
            getattr(monitor, name)
    except AttributeError as error:
        raise AssertionError(f"beam monitor u_beam_monitor not found in hx_xeng: {error}") from error
    return monitor


def monitor_values(dut):
    monitor = beam_monitor(dut)
    return {name: int(getattr(monitor, name).value) for name in MONITOR_COUNTERS}


class QueueProbe:
    """Largest number of frames handed to hx_beam and not yet released, sampled every few cycles."""

    def __init__(self, env, every=16):
        monitor = beam_monitor(env.dut)
        self.env = env
        self.every = every
        self.handoffs = monitor.handoffs
        self.passes = monitor.passes
        self.deepest = 0
        self.deepest_at = None
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        while True:
            await self.env.cycles(self.every)
            depth = int(self.handoffs.value) - int(self.passes.value)
            if depth > self.deepest:
                self.deepest = depth
                self.deepest_at = self.env.cycle

    def close(self):
        self.task.cancel()


def pass_lines(build, values, label):
    """One log line per width that ran a pass, against the budget of interface 6.4."""
    lines = []
    for bits in (4, 8):
        longest = values[f"pass_max_{bits}"]
        if longest:
            budget = PASS_BUDGET[(build.name, bits)]
            lines.append(f"BEAM PASS ({build.name}, {label}, {bits}-bit): longest pass {longest} cycles, "
                         f"budget {budget}, {100.0 * longest / budget:.1f}% of it; pass_over_budget "
                         f"{values['pass_over_budget']}, held_frames {values['held_frames']}, "
                         f"held_cycles {values['held_cycles']}")
    return lines


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
async def beam_counts(env):
    return {name: await env.regs.read(f"COUNT[{DEFS['HX_EV_' + name]}]") for name in BEAM_COUNTERS}


def expected_frames(env, ingest, banks):
    return beam_frames(env.build, ingest.tokens, banks.of_token)


async def drain_beams(env, limit=8 * PASS_BUDGET[("small", 8)], poll=64):
    """Wait until every frame handed to hx_beam is released and m_axis_beam is idle.

    The block counts as stopped once its records are FREE, which a pass that
    outlasts its frame's compute can follow by up to a pass.
    """
    monitor = beam_monitor(env.dut)
    valid = env.dut.m_axis_beam_tvalid
    begin = env.cycle
    quiet = 0
    while quiet < 2:
        idle = int(monitor.handoffs.value) == int(monitor.passes.value) and not int(valid.value)
        quiet = quiet + 1 if idle else 0
        if env.cycle - begin > limit:
            raise AssertionError(f"beam path not idle {limit} cycles after the stop: {monitor_values(env.dut)}, "
                                 f"m_axis_beam_tvalid {int(valid.value)}")
        await env.cycles(poll)


async def beam_errors(env, frames, dropped=(), refused=0, label="", packets=None):
    """Received beam packets, beam counters and the pass monitor against the expected frames.

    dropped holds the sequence numbers of the frames whose packets the test
    expects dropped, refused the count of refused window writes.
    """
    build = env.build
    dropped = set(dropped)
    sent = [frame for frame in frames if frame.sequence not in dropped]
    received = env.beam_packets if packets is None else packets
    errors = stream_errors(received, sent)
    counts = await beam_counts(env)
    want = {"BEAM_PACKET": len(sent), "BEAM_DROPPED": len(dropped),
            "BEAM_SATURATED": sum(sum(frame.saturated) for frame in sent), "WINDOW_REFUSED": refused}
    for name, value in want.items():
        if counts[name] != value:
            errors.append(f"COUNT {name}: {counts[name]}, expected {value}")
    values = monitor_values(env.dut)
    if values["pass_over_budget"]:
        errors.append(f"{values['pass_over_budget']} passes over the budget of interface 6.4")
    if values["handoffs"] != len(frames) or values["passes"] != len(frames):
        errors.append(f"beam monitor: {values['handoffs']} hand-offs and {values['passes']} releases, "
                      f"expected {len(frames)} frames that enable a beam")
    for line in pass_lines(build, values, label or "run"):
        env.log.info(line)
    return errors, values, counts


async def check_beam_run(session, banks, dropped=(), refused=0, dropped_keys=(), loose=("TOKEN_HELD",),
                         exact=None, label="", errors=None):
    """Correlator output and counters, then the beam packets, counters and monitor.

    Beam mismatches fail at once, or are added to errors when a list is given,
    so that a test can report its own checks beside them.
    """
    env = session.env
    await drain_beams(env)
    ingest, integration, seen = await check_array(session, dropped_keys=dropped_keys, loose=loose, exact=exact)
    frames = expected_frames(env, ingest, banks)
    found, values, counts = await beam_errors(env, frames, dropped, refused, label)
    for text in found[:40]:
        env.log.error(text)
    if errors is None:
        assert not found, f"{len(found)} beam mismatches, first: {found[0]}"
    else:
        errors.extend(found)
    if not found:
        env.log.info(f"{label or 'beams'} ({env.build.name}): {len(env.beam_packets)} beam packets exact, "
                     f"counters {counts}")
    return ingest, integration, seen, frames, values


def received_sequences(env):
    return [parse_packet(beats).sequence for beats in env.beam_packets if len(beats) >= 2]


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
async def first_cycle_access(env):
    """A packet and an ID read offered for the first edge after reset; both must be taken at the 4th edge."""
    env.source.send(InPacket(0, 0, 5, env.random_frame()[0]), env.cycle + 1)
    read = cocotb.start_soon(env.regs.read_resp("ID"))
    address = cocotb.start_soon(env.transfer_edge("s_axil_arvalid", "s_axil_arready"))
    await env.release_reset()
    await env.cycles(40)
    value, response = await read
    errors = []
    packet = env.source.sent[-1]
    if packet.start != env.release_edge + 4:
        errors.append(f"first beat taken {packet.start - env.release_edge} edges after reset release")
    if not address.done() or address.result() != env.release_edge + 4:
        errors.append(f"ID read address taken {address.result() - env.release_edge} edges after reset release"
                      if address.done() else "ID read address not taken")
    if value != ID_VALUE or response != RESP_OKAY:
        errors.append(f"ID read in the first cycle after reset: 0x{value:x} ({response}), expected 0x{ID_VALUE:x}")
    return errors
