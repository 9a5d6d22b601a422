# ============================================================================
# test_top_sk.py : top-level spectral-kurtosis flagging
# ============================================================================

import sys
import warnings
from pathlib import Path

import cocotb
import numpy as np

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from hx_model import ANT_PER_BLOCK, SK_WINDOW_RESET, SUBARRAYS, Config, InPacket, run_model, sk_verdict  # noqa: E402
from hx_packets import DEFS  # noqa: E402
from hx_regs import CTRL_START, CTRL_STOP, IRQ_BITS, RESP_OKAY  # noqa: E402
from hx_tpg_model import PATTERN_INDEPENDENT, TpgSettings  # noqa: E402
from sk_support import burst, gaussian, pair_of, place, tone  # noqa: E402
from test_top import Session, check_all, first_cycle_access, new_env  # noqa: E402
from test_top_tpg import LOOSE as TPG_LOOSE, PatternRun, WriteWatch  # noqa: E402
from top_flow_support import powered_env  # noqa: E402

LARGE_TESTS = [
    "test_sk_noise_4bit", "test_sk_noise_8bit", "test_sk_tone_burst_4bit", "test_sk_tone_burst_8bit",
    "test_sk_flagged_completes", "test_sk_pending_third_frame", "test_sk_pending_timeout",
    "test_sk_pending_stop", "test_sk_reset_pending", "test_sk_tpg",
]

SUITES = [
    {"name": f"sk_large_{test[len('test_sk_'):]}", "toplevel": "hx_xeng",
     "filelists": ["rtl/hx_xeng_large.f"], "checkers": True, "timeout_s": 1800,
     "units": ["hx_xeng"], "tests": [test]}
    for test in LARGE_TESTS
] + [
    {"name": "sk_small", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": 2400, "units": ["hx_xeng"]},
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "sk_large_flagged_completes":   8,
    "sk_large_noise_4bit":          6,
    "sk_large_noise_8bit":          34,
    "sk_large_pending_stop":        10,
    "sk_large_pending_third_frame": 15,
    "sk_large_pending_timeout":     9,
    "sk_large_reset_pending":       7,
    "sk_large_tone_burst_4bit":     7,
    "sk_large_tone_burst_8bit":     19,
    "sk_large_tpg":                 8,
    "sk_small":                     34,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

warnings.filterwarnings("ignore", category=DeprecationWarning)

SK_IRQ = 1 << IRQ_BITS["SK_FLAGGED"]
SK_LATENCY = DEFS["HX_SK_LATENCY"]
IRQ_SETTLE = 4
BEATS4 = DEFS["HX_PAYLOAD4_BEATS"] + 1

# A window wide enough for quantized Gaussian noise over 256 samples, K = 1.25 to 3.0
NOISE_WINDOW = (0x1400, 0x3000)

# Cycles between a packet's last beat and the close that meets its pending verdict
PENDING_GAP = 10
STOP_GAP_RANGE = (4, SK_LATENCY - 6)
TIMEOUT_SHORT = 3_000
CLOSE_SETTLE = 200

# The pattern's K lies between about 1.28 and 1.47, so the reset window fails
# every packet and a LOWER of 1.3125 fails some of them
TPG_SEED = 0x5C0F_0014
TPG_LOWER = 0x1500
TPG_TIMEOUT = 100_000


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
NOISE_SIGMA = {4: 2.5, 8: 30.0}
TONE_PHASES = {4: ((7, 0), (5, 5), (3, 6)), 8: ((127, 0), (90, 90), (60, 100))}


def noise_frame(rng, build, bits):
    return np.stack([gaussian(rng, bits, NOISE_SIGMA[bits]) for _ in range(build.num_ant)])


def tone_packet(rng, bits, channel, pol, base):
    """base with pair (channel, pol) replaced by a tone of constant power (K = 1) at a random phase."""
    re, im = TONE_PHASES[bits][int(rng.integers(0, len(TONE_PHASES[bits])))]
    return place(base, channel, pol, pair_of(tone(bits, re, im), channel, pol))


def burst_packet(rng, bits, channel, pol, base):
    """base with pair (channel, pol) replaced by weak noise with two samples at the negative limit."""
    return place(base, channel, pol, pair_of(burst(rng, bits), channel, pol))


# ----------------------------------------------------------------------------
# Sessions with SK values
# ----------------------------------------------------------------------------
class SkSession(Session):
    """Session that also writes SK_ENABLE and SK_WINDOW, and can run the model with a narrow margin."""

    def __init__(self, env, config, margin=64, **kwargs):
        super().__init__(env, config, **kwargs)
        self.margin = margin

    async def configure(self):
        await super().configure()
        regs = self.env.regs
        writes = [("SK_ENABLE", self.config.sk_enable_register())]
        writes += [(f"SK_WINDOW[{sub}]", self.config.sk_window_register(sub)) for sub in range(SUBARRAYS)]
        for name, value in writes:
            response = await regs.write_resp(name, value)
            assert response == RESP_OKAY, f"write of {name} answered {response}"
        for name, value in writes:
            seen = await regs.read(name)
            assert seen == value, f"{name} reads 0x{seen:x}, wrote 0x{value:x}"

    def model(self, dropped_keys=(), pokes=()):
        return run_model(self.env.build, self.packets, self.controls, self.close_timeout,
                         self.ahead_limit, self.quorum, dropped_keys, pokes, self.env.cycle,
                         margin=self.margin, memory_errors=self.memory_errors(), settled=self.settled)

    def send_frame(self, t, group, at, frame, antennas=None, bits=4):
        """Queue frame's packets in the order of antennas from cycle at; returns them by antenna."""
        if antennas is None:
            antennas = [a for a in range(self.env.build.num_ant) if (self.config.enable >> a) & 1]
        self.frames[(t, group)] = frame
        sent = {}
        for antenna in antennas:
            packet = InPacket(antenna, group, t, frame[antenna], bits=bits)
            self.send(packet, at)
            sent[antenna] = packet
        return sent


def sk_env_config(env, bits=4, groups=1, interval=0, enable=0b1, window=NOISE_WINDOW, pair_blocks=False):
    config = env.full_config(groups=groups, interval=interval)
    config = config.copy(bits=bits, sk_enable=enable, sk_windows=(window,) * SUBARRAYS)
    return on_pair_blocks(env.build, config) if pair_blocks else config


def on_pair_blocks(build, config):
    """config with subarray 0 and the enabled antennas cut down to the blocks of antenna_pair.

    A frame then computes three tiles rather than the whole array, which
    shortens a test of the ingest side by most of its cycles.
    """
    blocks = sorted({antenna // ANT_PER_BLOCK for antenna in antenna_pair(build)})
    mask = sum(1 << block for block in blocks)
    enable = sum(1 << antenna for block in blocks
                 for antenna in range(ANT_PER_BLOCK * block, ANT_PER_BLOCK * (block + 1)))
    return config.copy(enable=enable, blocks=(mask, 0, 0, 0))


def enabled_antennas(build, config):
    return [antenna for antenna in range(build.num_ant) if (config.enable >> antenna) & 1]


def fails(samples, window):
    return not sk_verdict(samples, *window).passed


def antenna_pair(build):
    """One antenna in SK_STATUS_LO and, on the large build, one in SK_STATUS_HI."""
    return (5, 41) if build.num_ant > 32 else (5, 21)


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def model_flags(session):
    """(t, group, antenna) of every packet that the model's SK verdict fails, in order."""
    ingest, _ = session.model()
    return [(flag.key[0], flag.key[1], flag.antenna) for flag in ingest.sk_flags]


def status_bits(flags):
    value = 0
    for _, _, antenna in flags:
        value |= 1 << antenna
    return value


async def read_sk_status(env):
    value = await env.regs.read("SK_STATUS_LO")
    if env.build.num_ant > 32:
        value |= await env.regs.read("SK_STATUS_HI") << 32
    return value


async def check_sk_registers(env, flags):
    """SK_STATUS, the SK_FLAGGED cause and irq against the flags of the model."""
    errors = []
    want = status_bits(flags)
    seen = await read_sk_status(env)
    if seen != want:
        errors.append(f"SK_STATUS 0x{seen:x}, expected 0x{want:x}")
    if env.build.num_ant <= 32:
        high = await env.regs.read("SK_STATUS_HI")
        if high:
            errors.append(f"SK_STATUS_HI 0x{high:x} on the small build")
    cause = await env.regs.read("IRQ_STATUS") & SK_IRQ
    if bool(cause) != bool(flags):
        errors.append(f"IRQ_STATUS.SK_FLAGGED {int(bool(cause))}, expected {int(bool(flags))}")
    return errors


async def clear_sk(env, flags):
    """W1C of SK_STATUS one antenna at a time, then of the cause, with irq enabled."""
    regs = env.regs
    dut = env.dut
    errors = []
    await regs.write("IRQ_ENABLE", SK_IRQ)
    await env.cycles(IRQ_SETTLE)
    if int(dut.irq.value) != int(bool(flags)):
        errors.append(f"irq {int(dut.irq.value)} with SK_FLAGGED enabled, expected {int(bool(flags))}")
    left = status_bits(flags)
    for antenna in sorted({a for _, _, a in flags}):
        name = "SK_STATUS_LO" if antenna < 32 else "SK_STATUS_HI"
        await regs.write(name, 1 << (antenna % 32))
        left &= ~(1 << antenna)
        seen = await read_sk_status(env)
        if seen != left:
            errors.append(f"SK_STATUS 0x{seen:x} after the W1C of antenna {antenna}, expected 0x{left:x}")
    if flags:
        if not await regs.read("IRQ_STATUS") & SK_IRQ:
            errors.append("SK_FLAGGED cause cleared by the W1C of SK_STATUS")
        await regs.write("IRQ_STATUS", SK_IRQ)
        await env.cycles(IRQ_SETTLE)
        if await regs.read("IRQ_STATUS") & SK_IRQ:
            errors.append("SK_FLAGGED cause still set after its W1C")
    if int(dut.irq.value):
        errors.append("irq high after SK_FLAGGED was cleared")
    await regs.write("IRQ_ENABLE", 0)
    return errors


def report(env, errors):
    for text in errors[:40]:
        env.log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


def weight_of(integration, antenna, group=0):
    return int(integration.integrations()[0].groups[group].weights[antenna, antenna])


# ----------------------------------------------------------------------------
# Noise, tone and burst
# ----------------------------------------------------------------------------
async def noise_run(dut, offset, bits, frames, pair_blocks=False):
    env = await new_env(dut, offset)
    session = SkSession(env, sk_env_config(env, bits=bits, interval=frames - 1, pair_blocks=pair_blocks))
    await session.configure()
    begin = await session.start() + 200
    for index in range(frames):
        session.send_frame(70 + index, 0, begin, noise_frame(env.rng, env.build, bits), bits=bits)
    await session.finish()
    flags = model_flags(session)
    assert not flags, f"stimulus: the model flags noise packets {flags[:8]}, the window must pass them"
    _, integration, seen = await check_all(session)
    errors = await check_sk_registers(env, [])
    if seen["SK_FLAGGED"] or seen["FRAME_INCOMPLETE"]:
        errors.append(f"SK_FLAGGED {seen['SK_FLAGGED']}, FRAME_INCOMPLETE {seen['FRAME_INCOMPLETE']}")
    if await env.regs.read("ACTIVE_SK_ENABLE") != 0b1:
        errors.append("ACTIVE_SK_ENABLE does not show subarray 0 enabled")
    report(env, errors)
    assert weight_of(integration, 0) == frames * DEFS["HX_WEIGHT_PER_FRAME"]


@cocotb.test()
async def test_sk_noise_4bit(dut):
    """Gaussian noise at 4 bits with a window that passes it: no flag, every word exact."""
    await noise_run(dut, 700, 4, 1, pair_blocks=True)


@cocotb.test()
async def test_sk_noise_8bit(dut):
    """Gaussian noise at 8 bits with a window that passes it: no flag, every word exact."""
    await noise_run(dut, 710, 8, 1)


async def tone_burst_run(dut, offset, bits):
    """Tone on antenna A in t0 and a burst on antenna B in t0 + 1, the rest noise."""
    env = await new_env(dut, offset)
    build = env.build
    tone_antenna, burst_antenna = antenna_pair(build)
    session = SkSession(env, sk_env_config(env, bits=bits, interval=1, pair_blocks=True))
    await session.configure()
    begin = await session.start() + 200
    first = noise_frame(env.rng, build, bits)
    first[tone_antenna] = tone_packet(env.rng, bits, channel=2, pol=1, base=first[tone_antenna])
    second = noise_frame(env.rng, build, bits)
    second[burst_antenna] = burst_packet(env.rng, bits, channel=1, pol=0, base=second[burst_antenna])
    session.send_frame(80, 0, begin, first, bits=bits)
    session.send_frame(81, 0, begin, second, bits=bits)
    await session.finish()

    flags = model_flags(session)
    assert flags == [(80, 0, tone_antenna), (81, 0, burst_antenna)], (
        f"stimulus: the model flags {flags}, meant the tone and the burst only")
    _, integration, seen = await check_all(session)
    errors = await check_sk_registers(env, flags)
    if seen["SK_FLAGGED"] != 2 or seen["FRAME_INCOMPLETE"]:
        errors.append(f"SK_FLAGGED {seen['SK_FLAGGED']}, FRAME_INCOMPLETE {seen['FRAME_INCOMPLETE']}")
    errors += await clear_sk(env, flags)
    report(env, errors)
    per_frame = DEFS["HX_WEIGHT_PER_FRAME"]
    assert weight_of(integration, tone_antenna) == per_frame
    assert weight_of(integration, burst_antenna) == per_frame
    assert weight_of(integration, 0) == 2 * per_frame


@cocotb.test()
async def test_sk_tone_burst_4bit(dut):
    """Tone and burst at 4 bits: only their antennas and frames flagged, SK_STATUS, cause and W1C."""
    await tone_burst_run(dut, 720, 4)


@cocotb.test()
async def test_sk_tone_burst_8bit(dut):
    """Tone and burst at 8 bits: only their antennas and frames flagged, SK_STATUS, cause and W1C."""
    await tone_burst_run(dut, 730, 8)


# ----------------------------------------------------------------------------
# Arrival and the window
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_sk_flagged_completes(dut):
    """A flagged packet completes its frame, and a second packet of its antenna is DUPLICATE."""
    env = await new_env(dut, 740)
    build = env.build
    session = SkSession(env, sk_env_config(env, interval=1, pair_blocks=True), close_timeout=TIMEOUT_SHORT * 4)
    await session.configure()
    begin = await session.start() + 200
    flagged, _ = antenna_pair(build)
    others = [a for a in enabled_antennas(build, session.config) if a != flagged]

    # t = 90: the flagged packet comes first and a clean copy of it follows as a duplicate
    first = noise_frame(env.rng, build, 4)
    first[flagged] = tone_packet(env.rng, 4, channel=0, pol=0, base=first[flagged])
    session.send_frame(90, 0, begin, first, antennas=[flagged])
    duplicate = InPacket(flagged, 0, 90, noise_frame(env.rng, build, 4)[flagged])
    session.send(duplicate, begin)
    session.send_frame(90, 0, begin, first, antennas=others)

    # t = 91: the flagged packet is the last one and completes the frame
    second = noise_frame(env.rng, build, 4)
    second[flagged] = tone_packet(env.rng, 4, channel=3, pol=1, base=second[flagged])
    session.send_frame(91, 0, begin, second, antennas=others + [flagged])
    await session.finish()

    flags = model_flags(session)
    assert flags == [(90, 0, flagged), (91, 0, flagged)], f"stimulus: the model flags {flags}"
    ingest, integration, seen = await check_all(session)
    errors = await check_sk_registers(env, flags)
    if duplicate.outcome != "DUPLICATE":
        errors.append(f"model: the second packet is {duplicate.outcome}")
    wanted = {"FRAME_TIMEOUT": 0, "FRAME_INCOMPLETE": 0, "DUPLICATE": 1, "SK_FLAGGED": 2, "FRAME_ACCEPTED": 2}
    got = {name: seen[name] for name in wanted}
    if got != wanted:
        errors.append(f"counters {got}, expected {wanted}")
    if ingest.closes["complete"] != 2:
        errors.append(f"model closes {ingest.closes}, both frames must complete")
    report(env, errors)
    assert weight_of(integration, flagged) == 0


async def pending_session(dut, offset, close_timeout, margin=64):
    env = await new_env(dut, offset)
    session = SkSession(env, sk_env_config(env, interval=0, pair_blocks=True), close_timeout=close_timeout,
                        margin=margin)
    await session.configure()
    return env, session


async def until_end(env, packet, limit=200_000):
    begin = env.cycle
    while packet.end is None:
        assert env.cycle - begin < limit, f"packet of antenna {packet.antenna} not sent within {limit} cycles"
        await env.cycles(1)
    return packet.end


async def until_start(env, packet, limit=200_000):
    begin = env.cycle
    while packet.start is None:
        assert env.cycle - begin < limit, f"packet of antenna {packet.antenna} not started within {limit} cycles"
        await env.cycles(1)
    return packet.start


async def pending_finish(env, session, flagged, stop=True):
    """Finish, compare with the model and check that its frame's verdicts reached the tokens."""
    await session.finish(stop=stop)
    flags = model_flags(session)
    assert flags == flagged, f"stimulus: the model flags {flags}, meant {flagged}"
    ingest, integration, seen = await check_all(session)
    errors = await check_sk_registers(env, flags)
    report(env, errors)
    return ingest, integration, seen


@cocotb.test()
async def test_sk_pending_third_frame(dut):
    """Verdicts pending when a third frame's packet closes their frame: one passes, one fails."""
    env, session = await pending_session(dut, 750, TIMEOUT_SHORT * 4)
    build = env.build
    passing, failing = antenna_pair(build)
    begin = await session.start() + 200
    everyone = enabled_antennas(build, session.config)

    # t = 100 and then 102 wait for one antenna while the next frame completes behind them, and that
    # antenna's packet is followed at once by the first packet of the frame after next
    frames = {t: noise_frame(env.rng, build, 4) for t in range(100, 105)}
    frames[102][failing] = tone_packet(env.rng, 4, channel=1, pol=1, base=frames[102][failing])
    waiting = {100: passing, 102: failing}
    results = []
    session.send_frame(100, 0, begin, frames[100], antennas=[a for a in everyone if a not in (0, passing)])
    for t0, late_antenna in waiting.items():
        session.send_frame(t0 + 1, 0, begin, frames[t0 + 1])
        last = session.send_frame(t0, 0, begin, frames[t0], antennas=[late_antenna])[late_antenna]
        third_antennas = [a for a in everyone if t0 + 2 not in waiting or a not in (0, waiting[t0 + 2])]
        third = session.send_frame(t0 + 2, 0, begin, frames[t0 + 2], antennas=third_antennas)
        results.append((last, third[min(third)]))
    await until_end(env, results[-1][1])
    for last, third in results:
        gap = third.start - last.end
        assert gap < SK_LATENCY, f"stimulus: third-frame header {gap} cycles after the pending packet"
    ingest, integration, seen = await pending_finish(env, session, [(102, 0, failing)])
    assert ingest.closes["forced"] == 2 and seen["FRAME_INCOMPLETE"] == 2, (ingest.closes, seen)
    index = {item.index: item for item in integration.integrations()}
    per_frame = DEFS["HX_WEIGHT_PER_FRAME"]
    assert index[100].groups[0].weights[passing, passing] == per_frame
    assert index[102].groups[0].weights[failing, failing] == 0


@cocotb.test()
async def test_sk_pending_timeout(dut):
    """Verdicts pending when the timeout closes their frame: one passes, one fails."""
    env, session = await pending_session(dut, 760, TIMEOUT_SHORT, margin=PENDING_GAP - 2)
    build = env.build
    passing, failing = antenna_pair(build)
    begin = await session.start() + 200
    everyone = enabled_antennas(build, session.config)

    # The last packet ends PENDING_GAP cycles before the frame's timeout
    for t0, late_antenna, tone in ((110, passing, False), (112, failing, True)):
        frame = noise_frame(env.rng, build, 4)
        if tone:
            frame[late_antenna] = tone_packet(env.rng, 4, channel=2, pol=0, base=frame[late_antenna])
        sent = session.send_frame(t0, 0, begin, frame, antennas=[a for a in everyone if a not in (0, late_antenna)])
        await until_end(env, sent[min(sent)])
        opened = sent[min(sent)].start
        at = opened + TIMEOUT_SHORT - PENDING_GAP - BEATS4
        last = session.send_frame(t0, 0, at, frame, antennas=[late_antenna])[late_antenna]
        await until_end(env, last)
        before = opened + TIMEOUT_SHORT - last.end
        assert PENDING_GAP - 1 <= before <= PENDING_GAP + 1, (
            f"stimulus: last beat {before} cycles before the timeout, meant {PENDING_GAP}")
        begin = opened + TIMEOUT_SHORT + CLOSE_SETTLE
    _, integration, seen = await pending_finish(env, session, [(112, 0, failing)])
    assert seen["FRAME_TIMEOUT"] == 2 and seen["FRAME_INCOMPLETE"] == 2, seen
    index = {item.index: item for item in integration.integrations()}
    per_frame = DEFS["HX_WEIGHT_PER_FRAME"]
    assert index[110].groups[0].weights[passing, passing] == per_frame
    assert index[112].groups[0].weights[failing, failing] == 0


@cocotb.test()
async def test_sk_pending_stop(dut):
    """A verdict pending when a STOP closes its frame, for a passing and a failing packet."""
    env, session = await pending_session(dut, 770, TIMEOUT_SHORT * 4)
    build = env.build
    passing, failing = antenna_pair(build)
    watch = WriteWatch(env)
    everyone = enabled_antennas(build, session.config)
    per_frame = DEFS["HX_WEIGHT_PER_FRAME"]
    try:
        for t0, late_antenna, tone in ((120, passing, False), (130, failing, True)):
            await session.configure()
            start_effect, latency = await watch.write_ctrl(CTRL_START)
            session.controls.append((start_effect, "start", session.config))
            frame = noise_frame(env.rng, build, 4)
            if tone:
                frame[late_antenna] = tone_packet(env.rng, 4, channel=3, pol=0, base=frame[late_antenna])
            session.send_frame(t0, 0, start_effect + 200, frame,
                               antennas=[a for a in everyone if a not in (0, late_antenna)])
            last = session.send_frame(t0, 0, start_effect + 200, frame, antennas=[late_antenna])[late_antenna]
            await until_start(env, last)
            end = last.start + BEATS4 - 1
            effect, _ = await watch.write_ctrl(CTRL_STOP, effect=end + PENDING_GAP, latency=latency)
            session.controls.append((effect, "stop", None))
            gap = effect - last.end
            assert STOP_GAP_RANGE[0] <= gap <= STOP_GAP_RANGE[1], (
                f"stimulus: STOP took effect {gap} cycles after the last beat")
            await env.wait_stopped()
            await env.cycles(200)
    finally:
        watch.close()
    _, integration, seen = await pending_finish(env, session, [(130, 0, failing)], stop=False)
    index = {item.index: item for item in integration.integrations()}
    assert index[120].groups[0].weights[passing, passing] == per_frame
    assert index[130].groups[0].weights[failing, failing] == 0
    assert seen["FRAME_INCOMPLETE"] == 2 and seen["FRAME_ACCEPTED"] == 2, seen


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_sk_reset_pending(dut):
    """Reset with a failing verdict pending and a packet arriving, then SK off: a tone passes."""
    env = await new_env(dut, 780)
    build = env.build
    regs = env.regs
    session = SkSession(env, sk_env_config(env, interval=0))
    await session.configure()
    await regs.write("IRQ_ENABLE", SK_IRQ)
    begin = await session.start() + 200
    flagged, other = antenna_pair(build)
    frame = noise_frame(env.rng, build, 4)
    frame[flagged] = tone_packet(env.rng, 4, channel=0, pol=1, base=frame[flagged])
    sent = session.send_frame(140, 0, begin, frame, antennas=[other, flagged, 0])
    await until_start(env, sent[0])
    assert sent[0].start == sent[flagged].end + 1, "stimulus: the next packet must follow at once"
    await env.until(sent[flagged].end + PENDING_GAP)
    assert int(dut.s_axis_tvalid.value) and sent[0].end is None, "stimulus: no packet arriving at the reset"
    await env.assert_reset()
    await env.cycles(5)
    await first_cycle_access(env)
    errors = env.check_port_rules()

    # Nothing of the pending verdict survives
    counts = await env.read_counts()
    left = {name: value for name, value in counts.items() if value and name != "STOPPED_PKT"}
    if left:
        errors.append(f"counters after reset {left}")
    reset_values = {"SK_ENABLE": 0, "ACTIVE_SK_ENABLE": 0, "SK_STATUS_LO": 0, "SK_STATUS_HI": 0,
                    "IRQ_STATUS": 0, "IRQ_ENABLE": 0}
    window = Config().sk_window_register(0)
    reset_values.update({f"SK_WINDOW[{sub}]": window for sub in range(SUBARRAYS)})
    reset_values.update({f"ACTIVE_SK_WINDOW[{sub}]": window for sub in range(SUBARRAYS)})
    for name, value in reset_values.items():
        seen = await regs.read(name)
        if seen != value:
            errors.append(f"{name} 0x{seen:x} after reset, expected 0x{value:x}")
    if await read_sk_status(env) or int(dut.irq.value):
        errors.append("SK_STATUS or irq set after reset by the discarded verdict")
    report(env, errors)

    # SK is off after reset: the tone passes with the SK registers left at reset
    config = on_pair_blocks(build, env.full_config(groups=1, interval=0))
    session = Session(env, config)
    await session.configure()
    begin = await session.start() + 200
    frame = noise_frame(env.rng, build, 4)
    frame[flagged] = tone_packet(env.rng, 4, channel=0, pol=1, base=frame[flagged])
    for antenna in enabled_antennas(build, config):
        session.send(InPacket(antenna, 0, 150, frame[antenna]), begin)
    session.frames[(150, 0)] = frame
    await session.finish()
    assert fails(frame[flagged], SK_WINDOW_RESET), "stimulus: the tone passes the reset window"
    _, integration, seen = await check_all(session, loose=("TOKEN_HELD", "STOPPED_PKT"))
    errors = await check_sk_registers(env, [])
    if seen["SK_FLAGGED"]:
        errors.append(f"SK_FLAGGED {seen['SK_FLAGGED']} with SK off")
    report(env, errors)
    assert weight_of(integration, flagged) == DEFS["HX_WEIGHT_PER_FRAME"]


# ----------------------------------------------------------------------------
# Test pattern source
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_sk_tpg(dut):
    """Independent pattern, one frame at the reset window and one at a lower bound inside its K spread."""
    env = await powered_env(dut, 790)
    build = env.build
    config = on_pair_blocks(build, env.full_config(groups=1, interval=0))
    senders = len(enabled_antennas(build, config))
    session = SkSession(env, config, close_timeout=TPG_TIMEOUT)
    accepted = 0
    for t0, lower in ((30, SK_WINDOW_RESET[0]), (40, TPG_LOWER)):
        settings = TpgSettings(pattern=PATTERN_INDEPENDENT, period=4_096, seed=TPG_SEED, t0=t0,
                               antennas=config.enable)
        session.config = config.with_sk(0, True, lower=lower)
        run = PatternRun(env, settings, session.config, 1)
        run.session = session
        await run.start()
        await run.finish()
        accepted += senders
    flags = model_flags(session)
    seen_accepted = sum(1 for p in session.packets if p.outcome == "PKT_ACCEPTED")
    assert seen_accepted == accepted, f"stimulus: {seen_accepted} of {accepted} pattern packets accepted"
    by_frame = [sum(1 for t, _, _ in flags if t == t0) for t0 in (30, 40)]
    assert by_frame[0] == senders and 0 < by_frame[1] < senders, (
        f"stimulus: the model flags {by_frame} packets of the two frames")
    _, _, seen = await check_all(session, loose=TPG_LOOSE)
    errors = await check_sk_registers(env, flags)
    if seen["SK_FLAGGED"] != len(flags):
        errors.append(f"SK_FLAGGED {seen['SK_FLAGGED']}, the model flags {len(flags)}")
    env.log.info(f"pattern packets flagged: {by_frame[0]} at the reset window, {by_frame[1]} at LOWER "
                 f"0x{TPG_LOWER:x}, of {senders} each")
    report(env, errors)
