# ============================================================================
# beam_support.py : sessions and checks for tied-array beams
# ============================================================================

import os
import sys
from pathlib import Path

import numpy as np

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from hx_beam_model import (  # noqa: E402
    BEAM_EVENT_INDEX, PHASOR_ENTRIES, THETA_MASK, THETA_TO_INDEX, beam_frames, beam_power, expected_beam_counts,
    stream_errors,
)
from hx_model import BEAMS, CHANNELS, POLS, TIMES, T_MASK  # noqa: E402
from hx_regs import (  # noqa: E402
    BEAM_STATUS_SHADOW_BANK, BEAM_STATUS_SHADOW_BUSY, CTRL_START, CTRL_SWAP, RESP_OKAY,
)
from hx_top_config import STATUS_COMMIT_REFUSED, STATUS_CONFIG_ERROR  # noqa: E402
from test_top import check_all  # noqa: E402
from walsh_support import SEGMENT_GAP, WalshSession  # noqa: E402

GAIN_LIMIT = 128
SLOPE_SPAN = 1 << 16
PACKET_WAIT = 40_000


# ----------------------------------------------------------------------------
# Weights
# ----------------------------------------------------------------------------
class Weights:
    """Gains (beam, signal, re/im) and slopes (beam, antenna) of one bank."""

    def __init__(self, gains, slopes):
        self.gains = np.asarray(gains, dtype=np.int64)
        self.slopes = np.asarray(slopes, dtype=np.int64)
        assert self.gains.shape[0] == BEAMS and self.gains.shape[2] == 2
        assert self.gains.min() >= -GAIN_LIMIT and self.gains.max() < GAIN_LIMIT
        assert self.slopes.min() >= 0 and self.slopes.max() < SLOPE_SPAN

    def register_lists(self):
        """gains[b][s] = (re, im) and slopes[b][a] as the register helper takes them."""
        gains = [[(int(re), int(im)) for re, im in beam] for beam in self.gains]
        slopes = [[int(value) for value in beam] for beam in self.slopes]
        return gains, slopes

    def pair(self):
        return self.gains, self.slopes


def random_weights(rng, build):
    gains = rng.integers(-GAIN_LIMIT, GAIN_LIMIT, size=(BEAMS, build.signals, 2))
    slopes = rng.integers(0, SLOPE_SPAN, size=(BEAMS, build.num_ant))
    return Weights(gains, slopes)


def flat_weights(build, gain=(127, 0), slope=0):
    gains = np.broadcast_to(np.asarray(gain, dtype=np.int64), (BEAMS, build.signals, 2)).copy()
    slopes = np.full((BEAMS, build.num_ant), slope, dtype=np.int64)
    return Weights(gains, slopes)


def beam_config(config, enable, shifts):
    """config with the beam enables and one shift per beam (beam_ctrl fields)."""
    return config.with_beams(enable, tuple(int(s) for s in shifts))


# ----------------------------------------------------------------------------
# Point source
# ----------------------------------------------------------------------------
def ramp_phase(channel, slope):
    """Phase in turns that the weight of slope removes at channel: the phasor angle it uses."""
    theta = (int(channel) * int(slope)) & THETA_MASK
    return (theta >> THETA_TO_INDEX) / PHASOR_ENTRIES


def point_source(rng, build, group, slopes, bits, amplitude):
    """One common complex signal, turned per antenna by the phase ramp of slopes across channels.

    Antenna a at absolute channel c carries s(c, k) exp(+2 pi j phi) with phi
    the phase that a weight of slope slopes[a] takes away, so a beam with
    those slopes adds the antennas in phase.
    """
    limit = 1 << (bits - 1)
    shape = (CHANNELS, TIMES, POLS)
    common = rng.normal(0.0, 1.0, size=shape) + 1j * rng.normal(0.0, 1.0, size=shape)
    samples = np.zeros((build.num_ant, CHANNELS, TIMES, POLS, 2), dtype=np.int64)
    for antenna in range(build.num_ant):
        for channel in range(CHANNELS):
            turn = np.exp(2j * np.pi * ramp_phase(4 * group + channel, slopes[antenna]))
            value = amplitude * common[channel] * turn
            samples[antenna, channel, ..., 0] = np.clip(np.rint(value.real), -limit, limit - 1)
            samples[antenna, channel, ..., 1] = np.clip(np.rint(value.imag), -limit, limit - 1)
    return samples


# ----------------------------------------------------------------------------
# Sessions
# ----------------------------------------------------------------------------
class BeamSession(WalshSession):
    """Session that also loads BEAM_CTRL, writes weight banks and swaps them at START.

    values_bank follows the bank in force in the values of the last accepted
    START, so the window reaches bank values_bank ^ 1. Every load is logged
    with its cycle, and a frame takes the last load of its bank before the
    frame's first packet.
    """

    def __init__(self, env, config, **kwargs):
        super().__init__(env, config, **kwargs)
        self.values_bank = 0
        self.loads = {0: [], 1: []}
        self.refused = 0

    async def configure(self):
        await super().configure()
        regs = self.env.regs
        value = self.config.beam_ctrl_register()
        response = await regs.write_resp("BEAM_CTRL", value)
        assert response == RESP_OKAY, f"write of BEAM_CTRL answered {response}"
        seen = await regs.read("BEAM_CTRL")
        assert seen == value, f"BEAM_CTRL reads 0x{seen:x}, wrote 0x{value:x}"

    async def beam_status(self):
        return await self.env.regs.read("BEAM_STATUS")

    async def load_weights(self, weights):
        """Write a whole set to the shadow bank; every write must be taken."""
        env = self.env
        bank = self.values_bank ^ 1
        status = await self.beam_status()
        assert bool(status & BEAM_STATUS_SHADOW_BANK) == bool(bank), (
            f"BEAM_STATUS 0x{status:x}: SHADOW_BANK should be {bank} after the STARTs so far")
        assert not status & BEAM_STATUS_SHADOW_BUSY, f"BEAM_STATUS 0x{status:x}: shadow bank busy while stopped"
        gains, slopes = weights.register_lists()
        refused = await env.regs.write_weights(gains, slopes, env.build.num_ant)
        assert refused == 0, f"{refused} weight window writes refused while the shadow bank was free"
        self.loads[bank].append((env.cycle, weights))
        return bank

    async def start_beams(self, config, swap=False):
        """START with config, swapping the banks if asked; checks the run and ACTIVE_BEAM_CTRL."""
        env = self.env
        config = config.with_beams(swap=int(swap))
        self.config = config
        self.replan(config)
        await self.configure()
        await env.regs.write("CTRL", CTRL_START | (CTRL_SWAP if swap else 0))
        cycle = env.cycle
        self.controls.append((cycle, "start", config))
        status = await env.regs.read("STATUS")
        assert not status & (STATUS_CONFIG_ERROR | STATUS_COMMIT_REFUSED), f"START refused, STATUS 0x{status:x}"
        assert status & 0x3 == 1, f"block not running after START, STATUS 0x{status:x}"
        self.values_bank ^= int(swap)
        want = config.copy(beam_bank=self.values_bank).active_beam_register()
        seen = await env.regs.read("ACTIVE_BEAM_CTRL")
        assert seen == want, f"ACTIVE_BEAM_CTRL 0x{seen:x} after START, expected 0x{want:x}"
        return cycle

    async def segment(self, config, keys, weights=None, data=None, antennas=None, gap=SEGMENT_GAP):
        """Optionally load weights and swap them in, START, send frames back to back, STOP and drain.

        data maps a key to its samples, or to None for random samples, and
        antennas is the list of antennas that send, the enabled ones when None.
        """
        if weights is not None:
            await self.load_weights(weights)
        begin = await self.start_beams(config, swap=weights is not None) + gap
        for t, group in keys:
            samples = None if data is None else data.get((t, group))
            self.frame(t, group, begin, antennas=antennas, data=samples)
        await self.finish()

    # ------------------------------------------------------------------------
    # Expected packets
    # ------------------------------------------------------------------------
    def first_packets(self):
        first = {}
        for packet in self.packets:
            key = (packet.t & T_MASK, packet.group)
            if packet.start is not None and (key not in first or packet.start < first[key]):
                first[key] = packet.start
        return first

    def weights_of(self, first):
        def lookup(token):
            bank = token.config.beam_bank
            opened = first[(token.t & T_MASK, token.group)]
            loads = [weights for cycle, weights in self.loads[bank] if cycle < opened]
            assert loads, f"frame {token.t}/{token.group} reads bank {bank}, which holds no weights yet"
            return loads[-1].pair()
        return lookup

    def weights_for(self, item):
        """(gains, slopes) that a token or an expected frame reads."""
        return self.weights_of(self.first_packets())(item)

    def beam_frames(self, ingest):
        return beam_frames(self.env.build, ingest.tokens, self.weights_of(self.first_packets()))


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
async def read_beam_counts(env):
    return {name: await env.regs.read(f"COUNT[{index}]") for name, index in BEAM_EVENT_INDEX.items()}


async def wait_beam_packets(env, count, limit=PACKET_WAIT, poll=256):
    begin = env.cycle
    while len(env.beam_packets) < count and env.cycle - begin < limit:
        await env.cycles(poll)
    await env.cycles(poll)


async def beam_errors(session, ingest, dropped=(), window_refused=0):
    """Every beam packet and the beam counters against the model."""
    env = session.env
    frames = session.beam_frames(ingest)
    await wait_beam_packets(env, len(frames) - len(dropped))
    sent = [frame for frame in frames if frame.sequence not in dropped]
    errors = stream_errors(env.beam_packets, sent)
    want = expected_beam_counts(frames, dropped)
    want["WINDOW_REFUSED"] = window_refused
    seen = await read_beam_counts(env)
    for name, value in want.items():
        if seen[name] != value:
            errors.append(f"COUNT {name}: {seen[name]}, expected {value}")
    return errors, frames


def monitor_errors(env, frames):
    """Passes of hx_beam_monitor: one per frame that enables a beam, none over the pass budget."""
    # The netlist of make gate-test has no bound monitors, so there the
    # packets alone are checked, and the log says so
    if os.environ.get("HX_SUITE", "").startswith("gate_"):
        env.log.info("beam monitor not bound in the netlist: pass count and budget not checked")
        return []
    try:
        monitor = env.dut.u_beam_monitor
        passes = int(monitor.passes.value)
        over = int(monitor.pass_over_budget.value)
        longest = (int(monitor.pass_max_4.value), int(monitor.pass_max_8.value))
    except AttributeError as error:
        return [f"beam monitor not readable: {error}"]
    errors = []
    if passes != len(frames):
        errors.append(f"beam monitor: {passes} passes, {len(frames)} frames enabled a beam")
    if over:
        errors.append(f"beam monitor: {over} passes over the budget, longest 4-bit {longest[0]}, 8-bit {longest[1]}")
    env.log.info(f"beam passes {passes}, longest 4-bit {longest[0]} cycles, 8-bit {longest[1]} cycles")
    return errors


def fail_on(errors, log):
    for text in errors[:40]:
        log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


async def check_beam_run(session, dropped=(), window_refused=0, least_frames=1, **options):
    """Correlator outputs and counters, then every beam packet, the beam counters and the passes.

    Fails when fewer than least_frames frames enabled a beam, because such a
    run would check nothing of the beams.
    """
    env = session.env
    ingest, integration, seen = await check_all(session, **options)
    errors, frames = await beam_errors(session, ingest, dropped, window_refused)
    errors += monitor_errors(env, frames)
    if len(frames) < least_frames:
        errors.append(f"{len(frames)} frames enabled a beam, the test needs at least {least_frames}")
    fail_on(errors, env.log)
    env.log.info(f"{len(frames)} beam packets exact, {sum(sum(f.saturated) for f in frames)} saturated "
                 f"components, correlator output exact")
    return ingest, integration, frames


def power_errors(frame, steered, ratio, channels=None):
    """The steered beam's mean power over the channels must exceed every other beam's by ratio."""
    power = beam_power(frame, channels)
    errors = []
    for beam, value in power.items():
        if beam != steered and not power[steered] > ratio * value:
            errors.append(f"frame {frame.t}/{frame.group}: beam {steered} power {power[steered]:.1f} is not "
                          f"{ratio} times beam {beam} power {value:.1f}")
    return errors
