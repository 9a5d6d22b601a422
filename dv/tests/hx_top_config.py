# ============================================================================
# hx_top_config.py : sessions with 8-bit frames and commits
# ============================================================================

from hx_model import CHANNELS, POLS, TIMES, InPacket, commit_time
from hx_packets import DEFS
from hx_regs import ctrl_commit
from test_top import FRAME_PERIOD, Session, check_all, new_env  # noqa: F401

FRAME_PERIOD8 = 4 * FRAME_PERIOD
FULL = DEFS["HX_MODE_FULL"]
PARALLEL = DEFS["HX_MODE_PARALLEL"]

STATUS_COMMIT_PENDING = 1 << 3
STATUS_CONFIG_ERROR = 1 << 8
STATUS_COMMIT_REFUSED = 1 << 9
IRQ_COMMIT_DONE = 1 << 5
IRQ_COMMIT_REFUSED = 1 << 6


def period_of(bits):
    return FRAME_PERIOD if bits == 4 else FRAME_PERIOD8


def full_rate_spacing(build, bits):
    """Packet spacing that spreads one frame over its own frame period."""
    return period_of(bits) // build.num_ant


def random_samples(rng, build, bits, extremes=True):
    """Random frame; at 8 bits some samples sit at -128 in one or both components."""
    limit = 1 << (bits - 1)
    samples = rng.integers(-limit, limit, size=(build.num_ant, CHANNELS, TIMES, POLS, 2))
    if extremes:
        picks = rng.random(samples.shape[:-1]) < 0.05
        samples[picks] = -limit
        samples[..., 0][rng.random(samples.shape[:-1]) < 0.05] = -limit
        samples[..., 1][rng.random(samples.shape[:-1]) < 0.05] = -limit
    return samples


class ConfigSession(Session):
    """Session whose frames follow the configuration planned for their t."""

    def __init__(self, env, config, **kwargs):
        super().__init__(env, config, **kwargs)
        self.plan = [(None, config)]
        self.commit_log = []

    # ------------------------------------------------------------------------
    # Planned configuration per t
    # ------------------------------------------------------------------------
    def plan_commit(self, t_new, config):
        """Record the t_c that a commit made after t_new opened must take."""
        old = self.plan[-1][1]
        t_c = commit_time(t_new, old.interval, config.interval)
        self.plan.append((t_c, config))
        return t_c

    def replan(self, config):
        self.plan = [(None, config)]

    def config_for(self, t):
        chosen = self.plan[0][1]
        for t_c, config in self.plan[1:]:
            if t >= t_c:
                chosen = config
        return chosen

    # ------------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------------
    def frame(self, t, group, at, antennas=None, spacing=0, data=None, insert=None):
        env = self.env
        config = self.config_for(t)
        samples = random_samples(env.rng, env.build, config.bits) if data is None else data
        self.frames[(t, group)] = samples
        if antennas is None:
            antennas = [a for a in range(env.build.num_ant) if (config.enable >> a) & 1]
        order = list(env.rng.permutation(antennas))
        for index, antenna in enumerate(order):
            if insert is not None and index == insert[0]:
                self.send(insert[1], at + index * spacing)
            self.send(InPacket(int(antenna), group, t, samples[antenna], bits=config.bits),
                      at + index * spacing)
        return samples

    def frames_at_rate(self, keys, begin, period=None, spacing=None):
        """Frames one period apart, each spread over its period; returns the next free cycle."""
        at = begin
        for t, group in keys:
            bits = self.config_for(t).bits
            step = period_of(bits) if period is None else period
            gap = full_rate_spacing(self.env.build, bits) if spacing is None else spacing
            self.frame(t, group, at, spacing=gap)
            at += step
        return at

    # ------------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------------
    async def write_shadow(self, config):
        regs = self.env.regs
        await regs.write("CONFIG", config.register())
        await regs.write("ANT_ENABLE_LO", config.enable & 0xFFFF_FFFF)
        if self.env.build.num_ant > 32:
            await regs.write("ANT_ENABLE_HI", config.enable >> 32)
        if config.blocks is not None or any(config.intervals):
            for sub in range(DEFS["HX_NUM_SUB"]):
                await regs.write(f"SUB_CONFIG[{sub}]", config.sub_register(self.env.build, sub))

    async def commit(self, config, at=None, shadow=True, subarrays=0):
        """COMMIT of config naming subarrays (0: all), written at cycle at; the model gets its cycle."""
        env = self.env
        if shadow:
            await self.write_shadow(config)
        if at is not None:
            if env.cycle > at:
                raise AssertionError(f"commit planned for cycle {at}, testbench already at {env.cycle}")
            await env.until(at)
        await env.regs.write("CTRL", ctrl_commit(subarrays))
        cycle = env.cycle
        self.controls.append((cycle, "commit", config, subarrays))
        status = await env.regs.read("STATUS")
        self.commit_log.append((cycle, config, status))
        return cycle, status

    async def start_checked(self, config=None):
        """START, then fail at once if the block refused the configuration."""
        cycle = await self.start(config)
        status = await self.env.regs.read("STATUS")
        assert not status & STATUS_CONFIG_ERROR, (
            f"START with CONFIG 0x{self.config.register():08x} refused (CONFIG_ERROR, STATUS 0x{status:x})")
        assert status & 0x3 == 1, f"block not running after START, STATUS 0x{status:x}"
        return cycle


def status_bits(value):
    return {"pending": bool(value & STATUS_COMMIT_PENDING), "refused": bool(value & STATUS_COMMIT_REFUSED),
            "config_error": bool(value & STATUS_CONFIG_ERROR)}
