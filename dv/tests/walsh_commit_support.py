# ============================================================================
# walsh_commit_support.py : Walsh sessions, timed commits and probes
# ============================================================================

import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from hx_model import (  # noqa: E402
    ANT_PER_BLOCK, CHANNELS, IngestModel, InPacket, T_MASK, TIMES, commit_rules, named_set, start_rules,
)
from hx_packets import DEFS  # noqa: E402
from hx_ports import Input  # noqa: E402
from hx_regs import CTRL_TIMED, ctrl_commit, walsh_expected  # noqa: E402
from hx_top_config import (  # noqa: E402
    IRQ_COMMIT_DONE, IRQ_COMMIT_REFUSED, STATUS_COMMIT_PENDING, STATUS_COMMIT_REFUSED, STATUS_CONFIG_ERROR,
)
from hx_walsh import parity_sign  # noqa: E402
from subarray_support import ArraySession, active_subs, array_config, expect  # noqa: E402
from top_flow_support import powered_env, read_event  # noqa: E402

INDEX_MAX    = (1 << DEFS["HX_WALSH_INDEX_W"]) - 1
PACKET_BEATS = 1 + DEFS["HX_PAYLOAD4_BEATS"]


# ----------------------------------------------------------------------------
# Configuration
# ----------------------------------------------------------------------------
def block_antennas(mask):
    return [a for b in range(8) if (mask >> b) & 1 for a in range(ANT_PER_BLOCK * b, ANT_PER_BLOCK * (b + 1))]


def antenna_mask(antennas):
    value = 0
    for antenna in antennas:
        value |= 1 << antenna
    return value


def walsh_config(build, masks, intervals, enable_blocks=None, walsh=(0, 0, 0, 0), indices=None, groups=1):
    """Subarray configuration with only the antennas of enable_blocks enabled and the Walsh fields set.

    walsh is (enable, p, B, offset); indices one per antenna of the build.
    """
    if enable_blocks is None:
        enable_blocks = 0
        for mask in masks:
            enable_blocks |= mask
    config = array_config(build, masks, intervals, groups=groups,
                          enable=antenna_mask(block_antennas(enable_blocks)))
    enable, step, blank, offset = walsh
    return config.with_walsh(enable, step, blank, offset, tuple(indices) if indices is not None else None)


def random_indices(rng, build):
    return tuple(int(v) for v in rng.integers(0, INDEX_MAX + 1, size=build.num_ant))


def changed_indices(rng, indices, antennas):
    """Copy of indices with every antenna of antennas moved to another function."""
    out = list(indices)
    for antenna in antennas:
        out[antenna] = (out[antenna] + int(rng.integers(1, INDEX_MAX + 1))) & INDEX_MAX
    return tuple(out)


# ----------------------------------------------------------------------------
# Session
# ----------------------------------------------------------------------------
class WalshSession(ArraySession):
    """Subarray session that also writes the Walsh shadow registers and times commits."""

    def __init__(self, env, config, tpg=False, **kwargs):
        super().__init__(env, config, **kwargs)
        self.tpg = tpg

    async def write_shadow(self, config):
        await super().write_shadow(config)
        await self.env.write_walsh(config)

    async def commit(self, config, at=None, shadow=True, subarrays=0, timed=None):
        """COMMIT of config naming subarrays (0: all), timed at t_c = timed when given."""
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
        await regs.write("CTRL", ctrl_commit(subarrays) | (CTRL_TIMED if timed is not None else 0))
        cycle = env.cycle
        self.controls.append((cycle, "commit", config, subarrays, {"timed": timed, "tpg": self.tpg}))
        status = await regs.read("STATUS")
        self.commit_log.append((cycle, config, status))
        return cycle, status

    def send_frame(self, t, at, antennas=None, data=None, group=0):
        """One frame's packets back to back from cycle at, in antenna order."""
        env = self.env
        if antennas is None:
            antennas = [a for a in range(env.build.num_ant) if (self.config.enable >> a) & 1]
        samples = env.random_frame() if data is None else data
        self.frames[(t & T_MASK, group)] = samples
        for antenna in antennas:
            self.send(InPacket(int(antenna), group, t & T_MASK, samples[antenna]), at)
        return at + len(antennas) * PACKET_BEATS


async def walsh_session(dut, offset, config, close_timeout=40_000, ahead_limit=4, tpg=False, **env_args):
    env = await powered_env(dut, offset, **env_args)
    session = WalshSession(env, config, tpg=tpg, close_timeout=close_timeout, ahead_limit=ahead_limit)
    await session.configure()
    return env, session


# ----------------------------------------------------------------------------
# Registers in force
# ----------------------------------------------------------------------------
async def in_force(env):
    """Every register that shows the configuration in force."""
    regs = env.regs
    values = [await regs.read("ACTIVE_CONFIG"), await regs.read("ACTIVE_ANT_LO"), await regs.read("ACTIVE_ANT_HI")]
    values += await active_subs(env)
    ctrl, offset, indices = await regs.read_walsh(env.build, active=True)
    return values + [ctrl, offset] + list(indices)


async def active_walsh_errors(env, config, label):
    seen = await env.regs.read_walsh(env.build, active=True)
    want = walsh_expected(config, env.build)
    if seen == want:
        return []
    ctrl, offset, indices = seen
    return [f"{label}: ACTIVE_WALSH_CTRL 0x{ctrl:x}, OFFSET 0x{offset:x}, INDEX {[hex(v) for v in indices]}; "
            f"expected 0x{want[0]:x}, 0x{want[1]:x}, {[hex(v) for v in want[2]]}"]


async def refusal_check(env, label, before, count, errors):
    """A refused COMMIT or START: flag, counter, cause and pin, nothing pending, nothing in force changed."""
    regs = env.regs
    status = await regs.read("STATUS")
    expect(errors, env, status & STATUS_COMMIT_REFUSED, f"{label}: STATUS 0x{status:x} without COMMIT_REFUSED")
    expect(errors, env, not status & STATUS_COMMIT_PENDING, f"{label}: COMMIT_PENDING set, STATUS 0x{status:x}")
    expect(errors, env, not status & STATUS_CONFIG_ERROR, f"{label}: CONFIG_ERROR set, STATUS 0x{status:x}")
    tc = await regs.read("COMMIT_TC")
    expect(errors, env, tc == 0, f"{label}: COMMIT_TC reads {tc} with no commit pending")
    seen = await read_event(env, "COMMIT_REFUSED")
    expect(errors, env, seen == count, f"{label}: event 26 reads {seen}, expected {count}")
    irq = await regs.read("IRQ_STATUS")
    expect(errors, env, irq & IRQ_COMMIT_REFUSED, f"{label}: IRQ_STATUS 0x{irq:x} without COMMIT_REFUSED")
    expect(errors, env, not irq & IRQ_COMMIT_DONE, f"{label}: COMMIT_DONE set by a refused write")
    expect(errors, env, int(env.dut.irq.value) == 1, f"{label}: irq low with the COMMIT_REFUSED cause enabled")
    now = await in_force(env)
    expect(errors, env, now == before, f"{label}: registers in force changed from {before} to {now}")
    await regs.write("IRQ_STATUS", IRQ_COMMIT_REFUSED)
    await env.cycles(4)
    expect(errors, env, int(env.dut.irq.value) == 0, f"{label}: irq high after the cause was cleared")


# ----------------------------------------------------------------------------
# Model self-check
# ----------------------------------------------------------------------------
def check_commit_model(build):
    """Rules 7 to 11, timed commits and the pattern modulation of the model on small cases."""
    from hx_model import Build, frame_products
    from hx_tpg_model import PATTERN_COMMON, TpgSettings, packet_samples
    from hx_walsh import blanked

    assert isinstance(build, Build)
    lower = 0b01
    upper = 0b10
    base = walsh_config(build, [lower, upper], [0, 1], walsh=(1, 3, 1, 0x00F0),
                        indices=tuple(a % 128 for a in range(build.num_ant)))

    # Rule 7 at START and COMMIT, checked only with the enable set
    for step, blank, broken in ((0, 1, True), (3, 8, True), (9, 0, True), (8, 255, False), (1, 1, False),
                                (0, 0, False)):
        shadow = base.with_walsh(step=step, blank=blank)
        assert (7 in start_rules(build, shadow)) == broken, (step, blank)
        assert (7 in commit_rules(build, base, shadow, named_set(0))) == broken, (step, blank)
        assert 7 not in commit_rules(build, base, shadow.with_walsh(enable=0), named_set(0))

    # Rules 8 and 9 follow the unnamed subarrays, rule 10 the pattern source
    moved_lower = base.with_walsh(index=changed_indices(np.random.default_rng(1), base.walsh_index, [2]))
    moved_upper = base.with_walsh(index=changed_indices(np.random.default_rng(2), base.walsh_index, [9]))
    moved_spare = base.with_walsh(index=changed_indices(np.random.default_rng(3), base.walsh_index, [17]))
    offset = base.with_walsh(offset=base.walsh_offset + 1)
    cases = [
        (moved_lower, 0b0001, False, []),
        (moved_upper, 0b0001, False, [9]),
        (moved_upper, 0b0011, False, []),
        (moved_spare, 0b0001, False, []),
        (offset, 0b0001, False, [8]),
        (offset, 0, False, []),
        (base.with_walsh(enable=0), 0b0010, False, [8]),
        (moved_lower, 0, True, [10]),
        (offset, 0b0001, True, [8, 10]),
        (base, 0, True, []),
        (base.with_walsh(step=0, blank=1), 0b0001, True, [7, 8, 10]),
    ]
    for shadow, named, tpg, rules in cases:
        seen = commit_rules(build, base, shadow, named_set(named), tpg)
        assert seen == rules, (named, tpg, seen, rules)

    # Timed commits: pending before any frame, rule 11 at and before t_new and off the grid
    model = IngestModel(build, 40_000, 32, 1)
    assert model.start(0, base) == "started"
    shadow = base.with_walsh(index=changed_indices(np.random.default_rng(4), base.walsh_index, [1]))
    odd = model.commit(100, shadow, 0b0011, timed=5)
    assert odd.outcome == "refused" and odd.rules == (11,) and odd.flags == (True, False), odd
    early = model.commit(200, shadow, 0b0011, timed=6)
    assert early.outcome == "pending" and early.t_c == 6 and early.flags == (False, False), early
    assert model.commit_tc(201) == 6 and model.commit_tc(200) == 0
    assert model.config_of(5)[0].walsh_index == base.walsh_index
    assert model.config_of(6)[0].walsh_index == shadow.walsh_index
    model.stop(300)
    assert early.outcome == "cancelled" and model.commit_tc(400) == 0

    model = IngestModel(build, 40_000, 32, 1)
    model.start(0, base)
    frame = np.zeros((build.num_ant, CHANNELS, TIMES, 2, 2), dtype=np.int64)
    at = 1_000
    for t in (10, 11, 12):
        for antenna in block_antennas(lower | upper):
            packet = InPacket(antenna, 0, t, frame[antenna])
            packet.start, packet.end = at, at + PACKET_BEATS - 1
            model.packet(packet)
            at += PACKET_BEATS
    at += 500
    for timed in (12, 10, (12 + (1 << 31)) & T_MASK, 13):
        record = model.commit(at, shadow, 0b0011, timed=timed)
        assert record.outcome == "refused" and record.rules == (11,), (timed, record)
        at += 500
    record = model.commit(at, shadow, 0b0011, timed=14)
    assert record.outcome == "pending" and record.t_c == 14 and record.t_new == 12
    assert model.commit(at + 500, base, 0b0011).outcome == "refused"
    untimed = IngestModel(build, 40_000, 32, 1)
    untimed.start(0, base)
    untimed.newest_t, untimed.newest_cycle = 11, 0
    assert untimed.commit(1_000, shadow, 0b0011).t_c == 12
    assert untimed.commit_tc(1_001) == 12

    # Pattern modulation, undone by the demodulation of the model but for blanked spectra
    settings = TpgSettings(pattern=PATTERN_COMMON, antennas=build.all_antennas)
    t = 0x1234_5677
    plain = np.stack([packet_samples(settings, t, 0, a) for a in range(build.num_ant)])
    sent = np.stack([packet_samples(settings, t, 0, a, base) for a in range(build.num_ant)])
    for antenna in (0, 5, build.num_ant - 1):
        index = base.walsh_index[antenna]
        for k in (0, 77, 255):
            phase = (256 * t + k + base.walsh_offset) & 0xFFFF
            sign = parity_sign(index, (phase >> base.walsh_step) % 128)
            assert np.array_equal(sent[antenna, :, k], sign * plain[antenna, :, k]), (antenna, k)
    assert np.abs(sent).max() <= 7
    kept = plain * ~blanked(t, base.walsh_offset, base.walsh_step, base.walsh_blank)[None, None, :, None, None]
    mode = DEFS["HX_MODE_FULL"]
    assert np.array_equal(frame_products(build, mode, sent, build.all_antennas, base, t),
                          frame_products(build, mode, kept, build.all_antennas))
    assert not np.array_equal(frame_products(build, mode, sent, build.all_antennas),
                              frame_products(build, mode, plain, build.all_antennas))
    return True


# ----------------------------------------------------------------------------
# Frame buffer and drain probe
# ----------------------------------------------------------------------------
class DrainProbe:
    """Slot and hold-pass events read each cycle from the checkers bound into hx_tsched and hx_ingest.

    drain_reserve pulses once per unit at its hold pass, so the count of
    pulses places the head. The signals are inputs of the bound checkers,
    which are public.
    """

    def __init__(self, env):
        dut = env.dut
        try:
            scheduler = dut.tsched.u_checker
            ingest = dut.ingest.u_ingest_checker
            ports = (scheduler.drain_reserve, scheduler.release_valid, scheduler.release_slot,
                     scheduler.acquire, scheduler.acquire_slot, ingest.fill_start, ingest.fill_start_slot)
        except AttributeError as error:
            raise AssertionError(f"checkers bound into hx_tsched and hx_ingest not found: {error}") from error
        self.env = env
        (self.reserve, self.release, self.release_slot, self.acquire, self.acquire_slot, self.fill,
         self.fill_slot) = (Input(port).read for port in ports)
        self.reserves = 0
        self.reserve_engines = set()
        self.last_reserve = 0
        self.events = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        falling = FallingEdge(self.env.dut.clk)
        while True:
            await falling
            edge = self.env.cycle + 1
            reserve = self.reserve()
            if reserve:
                self.reserves += bin(reserve).count("1")
                self.reserve_engines.update(e for e in range(self.env.build.num_eng) if (reserve >> e) & 1)
                self.last_reserve = edge
            if self.release():
                self.events.append(("release", edge, self.release_slot(), self.reserves))
            if self.acquire():
                self.events.append(("acquire", edge, self.acquire_slot(), self.reserves))
            if self.fill():
                self.events.append(("fill", edge, self.fill_slot(), self.reserves))

    def since(self, kind, cycle):
        return [e for e in self.events if e[0] == kind and e[1] > cycle]

    def close(self):
        self.task.cancel()
