# ============================================================================
# test_top_walsh_commit.py : Walsh commits, timed commits and refusals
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

from hx_model import CHANNELS, POLS, T_MASK, TIMES, Build, commit_time_m, frame_products  # noqa: E402
from hx_packets import DEFS  # noqa: E402
from hx_top_config import (  # noqa: E402
    IRQ_COMMIT_DONE, IRQ_COMMIT_REFUSED, STATUS_COMMIT_PENDING, STATUS_COMMIT_REFUSED,
)
from hx_tpg_model import PATTERN_COMMON, PatternSchedule, TpgSettings, rotate  # noqa: E402
from hx_walsh import antenna_signs, demodulate  # noqa: E402
from subarray_support import check_array, current_build, expect  # noqa: E402
from top_flow_support import read_event, write_tpg  # noqa: E402
from walsh_commit_support import (  # noqa: E402
    DrainProbe, active_walsh_errors, block_antennas, changed_indices, check_commit_model,
    in_force, random_indices, refusal_check, walsh_config, walsh_session,
)

LARGE_TESTS = [
    "test_reopen_held_drain", "test_timed_index_commit", "test_timed_global_commit", "test_timed_refusals",
    "test_tpg_walsh", "test_walsh_refusals",
]
TIMEOUT_S = 1800

SUITES = [
    {"name": f"walsh_commit_large_{test[len('test_'):]}", "toplevel": "hx_xeng",
     "filelists": ["rtl/hx_xeng_large.f"], "checkers": True, "timeout_s": TIMEOUT_S,
     "units": ["hx_xeng"], "tests": [test]}
    for test in LARGE_TESTS
] + [
    {"name": "walsh_commit_small", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": TIMEOUT_S, "units": ["hx_xeng"],
     "tests": ["test_walsh_commit_model"] + LARGE_TESTS},
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "walsh_commit_large_reopen_held_drain":   5,
    "walsh_commit_large_timed_index_commit":  9,
    "walsh_commit_large_timed_global_commit": 10,
    "walsh_commit_large_timed_refusals":      11,
    "walsh_commit_large_tpg_walsh":           5,
    "walsh_commit_large_walsh_refusals":      7,
    "walsh_commit_small":                     19,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

warnings.filterwarnings("ignore", category=DeprecationWarning)

BLOCK0       = 0b01
BLOCK1       = 0b10
FULL         = DEFS["HX_MODE_FULL"]
LONG_TIMEOUT = 40_000

# The START write takes effect a cycle or two before its response returns
FIRST_FRAME_AFTER_RESPONSE = 2

# Held drain credits
POOL         = DEFS["HX_NUM_SLOTS"]
UNITS        = CHANNELS
CHUNK_TIMES  = DEFS["HX_CHUNK_TIMES"]
QUIET        = 600
STEP_GAP     = 16
STEP_LIMIT   = 40_000
REOPEN_LIMIT = 3_000
MOST_FRAMES  = 20
OPEN_MARGIN  = 100
DONE_LIMIT   = 60_000


# ----------------------------------------------------------------------------
# Shared checks
# ----------------------------------------------------------------------------
def outcomes(ingest):
    return [(c.outcome, c.t_c if c.outcome in ("pending", "done", "cancelled") else None, list(c.rules))
            for c in ingest.commits]


def token_indices(ingest, build):
    return {token.t: token.config.walsh_indices(build) for token in ingest.tokens if not token.stop}


def token_walsh(ingest):
    return {token.t: token.config.walsh_fields() for token in ingest.tokens if not token.stop}


async def finish_checked(session, errors):
    """Stop, read out, then the model comparison, so that a failure reports both."""
    await session.finish()
    try:
        ingest, integration, seen = await check_array(session)
    except AssertionError as error:
        errors.append(str(error))
        assert not errors, "; ".join(errors)
    return ingest, integration, seen


async def pending_state(env):
    status = await env.regs.read("STATUS")
    return bool(status & STATUS_COMMIT_PENDING), await env.regs.read("COMMIT_TC")


async def wait_commit_done(env, limit, poll=256):
    """Cycle by which COMMIT_PENDING has cleared, failing after limit cycles."""
    begin = env.cycle
    while (await env.regs.read("STATUS")) & STATUS_COMMIT_PENDING:
        assert env.cycle - begin < limit, f"COMMIT_PENDING still set {limit} cycles after the hold ended"
        await env.cycles(poll)
    return env.cycle


# ----------------------------------------------------------------------------
# Model
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_walsh_commit_model(dut):
    """Rules 7 to 11, timed commits and the pattern modulation of the model, both builds."""
    for name in ("small", "large"):
        assert check_commit_model(Build(name))


# ----------------------------------------------------------------------------
# Finding 25: an index entry rewritten under a held last unit
# ----------------------------------------------------------------------------
class Freezer:
    """Read and write address and write data channels of the memory held or let through."""

    def __init__(self, env):
        memory = env.memory
        assert not memory.fraction, "random memory backpressure would undo the hold"
        self.channels = (memory.ar_channel, memory.aw_channel, memory.w_channel)

    def hold(self, held):
        for channel in self.channels:
            channel.pause = held


async def until_quiet(env, probe, cycles):
    """Wait until no hold pass has been passed for cycles."""
    while env.cycle - probe.last_reserve < cycles:
        await env.cycles(cycles - (env.cycle - probe.last_reserve))


async def single_step(env, probe, freezer):
    """Let the memory take one cycle at a time until the head passes one more hold pass."""
    count = probe.reserves
    begin = env.cycle
    while probe.reserves == count:
        freezer.hold(False)
        await env.cycles(1)
        freezer.hold(True)
        await env.cycles(STEP_GAP)
        assert env.cycle - begin < STEP_LIMIT, f"no hold pass passed in {STEP_LIMIT} cycles of single steps"


@cocotb.test()
async def test_reopen_held_drain(dut):
    """Antenna 1 from index 1 to 3 while a frame's last unit holds on drain credits and its slot reopens."""
    build = current_build()
    old = tuple(a % 128 for a in range(build.num_ant))
    new = old[:1] + (3,) + old[2:]
    config = walsh_config(build, [BLOCK0], [4], walsh=(1, 4, 0, 0), indices=old)
    env, session = await walsh_session(dut, 900, config, ahead_limit=32, memory_pause=0.0, sink_pause=0.05)
    probe = DrainProbe(env)
    freezer = Freezer(env)
    errors = []

    # Six frames fill every slot while the memory is held
    t0 = 64
    begin = await session.start_checked() + 200
    freezer.hold(True)
    sent = 0
    at = begin
    for _ in range(POOL):
        at = session.send_frame(t0 + sent, at)
        sent += 1
    await env.wait_source()

    # Step the memory until the head holds at the last unit's hold pass of a frame whose slot is released
    victim = None
    while victim is None:
        await until_quiet(env, probe, QUIET)
        done, unit = divmod(probe.reserves, UNITS)
        acquired = [e for e in probe.events if e[0] == "acquire"]
        released = [e for e in probe.events if e[0] == "release"]
        if (unit == UNITS - 1 and len(released) > done and len(acquired) > done
                and released[done][2] == acquired[done][2]):
            victim = done
            break
        assert done < MOST_FRAMES, f"no held last unit with its slot released in {MOST_FRAMES} frames"
        await single_step(env, probe, freezer)
        while sent < probe.reserves // UNITS + POOL:
            session.send_frame(t0 + sent, env.cycle + 1)
            sent += 1
    held_at = env.cycle
    hold_count = probe.reserves
    slot = released[victim][2]
    victim_t = t0 + victim
    env.log.info(f"frame t {victim_t} holds its last unit at cycle {held_at} with slot {slot} released "
                 f"at {released[victim][1]}, {sent} frames sent")

    # Commit the new index, then open the next frame in the released slot
    shadow = config.with_walsh(index=new)
    cycle, status = await session.commit(shadow, subarrays=0b0001)
    t_c = commit_time_m(t0 + sent - 1, 4)
    pending, tc = await pending_state(env)
    expect(errors, env, pending and tc == t_c, f"after the COMMIT: pending {pending}, COMMIT_TC {tc}, t_c {t_c}")
    await env.cycles(OPEN_MARGIN)
    session.send_frame(t_c, env.cycle + 1)
    begin = env.cycle
    while not probe.since("fill", cycle):
        assert env.cycle - begin < REOPEN_LIMIT, f"frame {t_c} not opened within {REOPEN_LIMIT} cycles"
        await env.cycles(8)
    fill = probe.since("fill", cycle)[0]
    env.log.info(f"frame t {t_c} opened in slot {fill[2]} at cycle {fill[1]}, hold passes {fill[3]} "
                 f"(held at {hold_count})")
    assert fill[2] == slot and fill[3] == hold_count, (
        f"stimulus: frame {t_c} opened in slot {fill[2]} after {fill[3]} hold passes, "
        f"the held frame {victim_t} had slot {slot} and {hold_count}")
    freezer.hold(False)
    env.memory.set_backpressure(0.05)

    # The queued frames compute first, then the token of frame t_c leaves
    done = await wait_commit_done(env, DONE_LIMIT)
    errors += await active_walsh_errors(env, shadow, f"after t_c (cycle {done})")
    pending, tc = await pending_state(env)
    expect(errors, env, not pending and tc == 0, f"after t_c: pending {pending}, COMMIT_TC {tc}")
    ingest, integration, _ = await finish_checked(session, errors)

    expect(errors, env, outcomes(ingest) == [("done", t_c, [])], f"model resolved the commit as {outcomes(ingest)}")
    indices = token_indices(ingest, build)
    expect(errors, env, indices[victim_t][1] == 1 and indices[t_c][1] == 3,
           f"model indices of antenna 1: {indices[victim_t][1]} at t {victim_t}, {indices[t_c][1]} at t {t_c}")

    # The held frame's products must tell the fault apart: its last chunk signed with the new entry
    right = demodulate(session.frames[(victim_t, 0)], old, victim_t, *config.walsh_fields())
    wrong = right.copy()
    signs = antenna_signs([1, 3], victim_t, config.walsh_offset, config.walsh_step)
    last = slice(TIMES - CHUNK_TIMES, TIMES)
    wrong[1, CHANNELS - 1, last] *= (signs[0] * signs[1])[last, None, None]
    expect(errors, env, not np.array_equal(frame_products(build, FULL, right, config.enable),
                                           frame_products(build, FULL, wrong, config.enable)),
           f"stimulus: the last chunk of frame {victim_t} signed with index 3 gives the same products")
    assert not errors, "; ".join(errors)


# ----------------------------------------------------------------------------
# Finding 26: commits at a programmed t_c
# ----------------------------------------------------------------------------
TIMED_PERIOD = 2_500
COMMIT_DELAY = 1_200


@cocotb.test()
async def test_timed_index_commit(dut):
    """Subarray 0 (n = 1) takes new indices at a programmed t_c of 12 while subarray 1 (n = 2) integrates."""
    build = current_build()
    rng = np.random.default_rng(910)
    old = random_indices(rng, build)
    config = walsh_config(build, [BLOCK0, BLOCK1], [1, 2], walsh=(1, 3, 1, 0xFFF0), indices=old)
    env, session = await walsh_session(dut, 910, config)
    regs = env.regs
    await regs.write("IRQ_ENABLE", IRQ_COMMIT_DONE)
    errors = []

    # Frames 8 to 15, the COMMIT while frame 9 is the newest, so an untimed one would resolve to 10
    begin = await session.start_checked() + 200
    for index, t in enumerate(range(8, 16)):
        session.send_frame(t, begin + index * TIMED_PERIOD)
    shadow = config.with_walsh(index=changed_indices(rng, old, block_antennas(BLOCK0)))
    t_c = 12
    await session.commit(shadow, at=begin + TIMED_PERIOD + COMMIT_DELAY, subarrays=0b0001, timed=t_c)
    pending, tc = await pending_state(env)
    expect(errors, env, pending and tc == t_c, f"after the COMMIT: pending {pending}, COMMIT_TC {tc}")

    # Still pending after frames 10 and 11
    await env.until(begin + 3 * TIMED_PERIOD + COMMIT_DELAY)
    pending, tc = await pending_state(env)
    expect(errors, env, pending and tc == t_c, f"after frame 11: pending {pending}, COMMIT_TC {tc}")
    errors += await active_walsh_errors(env, config, "after frame 11")
    irq = await regs.read("IRQ_STATUS")
    expect(errors, env, not irq & IRQ_COMMIT_DONE, f"COMMIT_DONE before t_c, IRQ_STATUS 0x{irq:x}")

    await env.until(begin + 4 * TIMED_PERIOD + COMMIT_DELAY)
    pending, tc = await pending_state(env)
    expect(errors, env, not pending and tc == 0, f"after frame 12: pending {pending}, COMMIT_TC {tc}")
    errors += await active_walsh_errors(env, shadow, "after frame 12")
    irq = await regs.read("IRQ_STATUS")
    expect(errors, env, irq & IRQ_COMMIT_DONE, f"no COMMIT_DONE after t_c, IRQ_STATUS 0x{irq:x}")
    ingest, integration, _ = await finish_checked(session, errors)

    expect(errors, env, outcomes(ingest) == [("done", t_c, [])], f"model resolved the commit as {outcomes(ingest)}")
    shapes = sorted((r.sub, r.index, r.groups[0].frames) for r in integration.integrations())
    expect(errors, env, shapes == [(0, 4, 2), (0, 5, 2), (0, 6, 2), (0, 7, 2), (1, 2, 4), (1, 3, 4)],
           f"records {shapes}")
    indices = token_indices(ingest, build)
    moved = [t for t in range(8, 16) if indices[t] != old]
    expect(errors, env, moved == [12, 13, 14, 15], f"model frames with the new indices {moved}")
    assert not errors, "; ".join(errors)


@cocotb.test()
async def test_timed_global_commit(dut):
    """Demodulation on for both subarrays at t_c 22, timed before any frame; new p, B and offset at t_c 26."""
    build = current_build()
    rng = np.random.default_rng(920)
    config = walsh_config(build, [BLOCK0, BLOCK1], [0, 1])
    env, session = await walsh_session(dut, 920, config)
    errors = []
    started = await session.start_checked()

    # Pending from the COMMIT on, although no frame has opened
    first = config.with_walsh(1, 2, 1, 0xFFFE, random_indices(rng, build))
    cycle, _ = await session.commit(first, subarrays=0, timed=22)
    pending, tc = await pending_state(env)
    expect(errors, env, pending and tc == 22, f"COMMIT {cycle - started} cycles after START: "
                                              f"pending {pending}, COMMIT_TC {tc}")
    errors += await active_walsh_errors(env, config, "before any frame")

    begin = env.cycle + 300
    for index, t in enumerate(range(20, 28)):
        session.send_frame(t, begin + index * TIMED_PERIOD)
    await env.until(begin + TIMED_PERIOD + COMMIT_DELAY)
    pending, tc = await pending_state(env)
    expect(errors, env, pending and tc == 22, f"after frame 21: pending {pending}, COMMIT_TC {tc}")
    errors += await active_walsh_errors(env, config, "after frame 21")
    await env.until(begin + 2 * TIMED_PERIOD + COMMIT_DELAY)
    pending, tc = await pending_state(env)
    expect(errors, env, not pending and tc == 0, f"after frame 22: pending {pending}, COMMIT_TC {tc}")
    errors += await active_walsh_errors(env, first, "after frame 22")

    # Under traffic, after frame 23 opened, where an untimed COMMIT would resolve to 24
    second = first.with_walsh(step=8, blank=1, offset=0x00C0)
    await session.commit(second, at=begin + 3 * TIMED_PERIOD + COMMIT_DELAY, subarrays=0, timed=26)
    pending, tc = await pending_state(env)
    expect(errors, env, pending and tc == 26, f"COMMIT after frame 23: pending {pending}, COMMIT_TC {tc}")
    await env.until(begin + 5 * TIMED_PERIOD + COMMIT_DELAY)
    pending, tc = await pending_state(env)
    expect(errors, env, pending and tc == 26, f"after frame 25: pending {pending}, COMMIT_TC {tc}")
    errors += await active_walsh_errors(env, first, "after frame 25")
    await env.until(begin + 6 * TIMED_PERIOD + COMMIT_DELAY)
    errors += await active_walsh_errors(env, second, "after frame 26")
    ingest, integration, _ = await finish_checked(session, errors)

    expect(errors, env, outcomes(ingest) == [("done", 22, []), ("done", 26, [])],
           f"model resolved the commits as {outcomes(ingest)}")
    fields = token_walsh(ingest)
    planned = [(0, 0, 0, 0)] * 2 + [(1, 2, 1, 0xFFFE)] * 4 + [(1, 8, 1, 0x00C0)] * 2
    expect(errors, env, [fields[t] for t in range(20, 28)] == planned, f"model Walsh fields {fields}")
    headers = sorted({(p.header["subarray"], p.header["index"], p.header["walsh"], p.header["step"])
                      for p in env.sink.packets})
    expect(errors, env, headers == [(0, t, int(t >= 22), 2 if t < 26 else 8) if t >= 22 else (0, t, 0, 0)
                                    for t in range(20, 28)]
           + [(1, 10, 0, 0), (1, 11, 1, 2), (1, 12, 1, 2), (1, 13, 1, 8)],
           f"(subarray, index, WALSH, STEP) of the output headers {headers}")
    assert not errors, "; ".join(errors)


@cocotb.test()
async def test_timed_refusals(dut):
    """Timed t_c off the 2^m grid, at t_new, before it and half the range away refused; then timed and untimed."""
    build = current_build()
    rng = np.random.default_rng(930)
    old = random_indices(rng, build)
    config = walsh_config(build, [BLOCK0], [2], walsh=(1, 1, 1, 0x0100), indices=old)
    env, session = await walsh_session(dut, 930, config)
    regs = env.regs
    await regs.write("IRQ_ENABLE", IRQ_COMMIT_REFUSED)
    errors = []
    refused = 0
    await session.start_checked()
    shadow = config.with_walsh(offset=0x0180, index=changed_indices(rng, old, [0, 5]))

    # Before any frame only the grid applies
    before = await in_force(env)
    await session.commit(shadow, subarrays=0b0001, timed=42)
    refused += 1
    await refusal_check(env, "t_c 42 off the grid of 4, no frame opened", before, refused, errors)

    # Frames 42 to 44, then t_c at t_new, before it, half the range away and off the grid
    begin = env.cycle + 300
    for index, t in enumerate(range(42, 45)):
        session.send_frame(t, begin + index * TIMED_PERIOD)
    await env.until(begin + 2 * TIMED_PERIOD + COMMIT_DELAY)
    before = await in_force(env)
    for t_c, label in ((44, "at t_new 44"), (40, "before t_new"), ((44 + (1 << 31)) & T_MASK, "2^31 after t_new"),
                       (46, "off the grid of 4")):
        await session.commit(shadow, subarrays=0b0001, timed=t_c)
        refused += 1
        await refusal_check(env, f"t_c {t_c} {label}", before, refused, errors)

    # Accepted at 48, then a COMMIT while it is pending leaves it alone
    await session.commit(shadow, subarrays=0b0001, timed=48)
    status = await regs.read("STATUS")
    expect(errors, env, not status & STATUS_COMMIT_REFUSED, f"accepted timed COMMIT left STATUS 0x{status:x}")
    await session.commit(config, subarrays=0b0001)
    refused += 1
    pending, tc = await pending_state(env)
    count = await read_event(env, "COMMIT_REFUSED")
    expect(errors, env, pending and tc == 48 and count == refused,
           f"COMMIT while pending: pending {pending}, COMMIT_TC {tc}, event 26 {count} (expected {refused})")
    await regs.write("IRQ_STATUS", IRQ_COMMIT_REFUSED)

    # Frames 45 to 49; an untimed COMMIT after frame 49 resolves to 52 as in release 1.2
    begin = env.cycle + 300
    for index, t in enumerate(range(45, 54)):
        session.send_frame(t, begin + index * TIMED_PERIOD)
    await env.until(begin + 4 * TIMED_PERIOD + COMMIT_DELAY)
    errors += await active_walsh_errors(env, shadow, "after frame 48")
    final = shadow.with_walsh(step=3, blank=7)
    await session.commit(final, subarrays=0b0001)
    pending, tc = await pending_state(env)
    expect(errors, env, pending and tc == 52, f"untimed COMMIT after frame 49: pending {pending}, COMMIT_TC {tc}")
    await env.until(begin + 7 * TIMED_PERIOD + COMMIT_DELAY)
    errors += await active_walsh_errors(env, final, "after frame 52")
    ingest, integration, _ = await finish_checked(session, errors)

    planned = [("refused", None, [11])] * 5 + [("done", 48, []), ("refused", None, []), ("done", 52, [])]
    expect(errors, env, outcomes(ingest) == planned, f"model resolved the commits as {outcomes(ingest)}")
    assert not errors, "; ".join(errors)


# ----------------------------------------------------------------------------
# Finding 27: the pattern source with demodulation
# ----------------------------------------------------------------------------
TPG_PERIOD = 2_048
TPG_FRAMES = 4


def tile_rotation_errors(words, antennas):
    """Common pattern on tile 0: V(a,p; b,q) = j^(a-b) C(p,q), with C from the first antenna."""
    cells = np.asarray(words, dtype=np.int64).reshape(-1, CHANNELS, DEFS["HX_TILE_DIM"], DEFS["HX_TILE_DIM"], 2)[0]
    reference = antennas[0]
    signals = slice(POLS * reference, POLS * reference + POLS)
    common = cells[:, signals, signals]
    errors = []
    if not (np.diagonal(common[..., 0], axis1=1, axis2=2) > 0).all():
        errors.append("common autocorrelation not positive")
    for a in antennas:
        for b in antennas:
            seen = cells[:, POLS * a:POLS * a + POLS, POLS * b:POLS * b + POLS]
            if not np.array_equal(seen, rotate(common, a - b)):
                errors.append(f"antennas ({a}, {b}) break the rotation rule")
    return errors


@cocotb.test()
async def test_tpg_walsh(dut):
    """Pattern source with demodulation and blanking (p = 3, B = 2); Walsh commits refused under it."""
    build = current_build()
    rng = np.random.default_rng(940)
    old = random_indices(rng, build)
    old = old[:3] + (5,) + old[4:]
    config = walsh_config(build, [BLOCK0], [1], walsh=(1, 3, 2, 0x1234), indices=old)
    env, session = await walsh_session(dut, 940, config, close_timeout=LONG_TIMEOUT, tpg=True)
    regs = env.regs
    await regs.write("IRQ_ENABLE", IRQ_COMMIT_REFUSED)
    errors = []
    settings = TpgSettings(pattern=PATTERN_COMMON, groups=1, period=TPG_PERIOD, seed=0x7A1D_0027, t0=100,
                           antennas=config.enable)
    await write_tpg(env, settings)
    started = await session.start()
    schedule = PatternSchedule(settings, build, started + FIRST_FRAME_AFTER_RESPONSE, TPG_FRAMES, walsh=config)
    session.packets.extend(schedule.packets)
    for frame in range(TPG_FRAMES):
        assert schedule.gap(frame) >= 800, "stimulus: no quiet gap after a pattern frame"

    # Antenna 3 from index 5 to 6, then the offset alone: both refused
    refused = 0
    await env.until(schedule.quiet_point(0))
    before = await in_force(env)
    moved = config.with_walsh(index=old[:3] + (6,) + old[4:])
    await session.commit(moved, subarrays=0)
    refused += 1
    await refusal_check(env, "index of antenna 3 under the pattern source", before, refused, errors)
    await env.until(schedule.quiet_point(1) - 300)
    await session.commit(config.with_walsh(offset=0x1235), subarrays=0)
    refused += 1
    await refusal_check(env, "offset under the pattern source", before, refused, errors)

    # A COMMIT that leaves every Walsh value as it is goes through
    await env.until(schedule.quiet_point(1) + 100)
    await session.commit(config, subarrays=0)
    pending, tc = await pending_state(env)
    expect(errors, env, pending and tc == 102, f"COMMIT without a Walsh change: pending {pending}, COMMIT_TC {tc}")
    await env.until(schedule.quiet_point(TPG_FRAMES - 1))
    ingest, integration, _ = await finish_checked(session, errors)

    expect(errors, env, outcomes(ingest) == [("refused", None, [10]), ("refused", None, [10]), ("done", 102, [])],
           f"model resolved the commits as {outcomes(ingest)}")
    checked = 0
    for packet in env.sink.packets:
        if packet.is_data and packet.header["frames"]:
            checked += 1
            for text in tile_rotation_errors(packet.words(), block_antennas(BLOCK0)):
                errors.append(f"integration {packet.header['index']}: {text}")
    expect(errors, env, checked == 2, f"{checked} data packets with frames, expected 2")
    assert not errors, "; ".join(errors[:10])


# ----------------------------------------------------------------------------
# Finding 28 and the other Walsh refusals
# ----------------------------------------------------------------------------
REFUSAL_PERIOD = 2_000


@cocotb.test()
async def test_walsh_refusals(dut):
    """START on rule 7; COMMIT on rule 7 (p = 0 with B = 1, B = 2^p, p = 9), rule 8 and rule 9."""
    build = current_build()
    rng = np.random.default_rng(950)
    old = random_indices(rng, build)
    config = walsh_config(build, [BLOCK0, BLOCK1], [0, 0], walsh=(1, 2, 1, 5), indices=old)
    env, session = await walsh_session(dut, 950, config)
    regs = env.regs
    await regs.write("IRQ_ENABLE", IRQ_COMMIT_REFUSED)
    errors = []
    refused = 0

    # STARTs refused on rule 7
    before = await in_force(env)
    for step, blank in ((9, 0), (0, 1)):
        await session.start(config.with_walsh(step=step, blank=blank))
        await env.cycles(20)
        refused += 1
        status = await regs.read("STATUS")
        expect(errors, env, status & 0x3 == 0, f"START with p {step}, B {blank} left STATUS 0x{status:x}")
        await refusal_check(env, f"START p {step} B {blank}", before, refused, errors)
    await session.start_checked(config)
    status = await regs.read("STATUS")
    expect(errors, env, not status & STATUS_COMMIT_REFUSED, f"accepted START left STATUS 0x{status:x}")

    # COMMITs refused after frame 4 has opened
    begin = env.cycle + 300
    session.send_frame(4, begin)
    await env.until(begin + COMMIT_DELAY)
    before = await in_force(env)
    cases = [
        ("p 0 with B 1", config.with_walsh(step=0, blank=1), 0),
        ("B 8 at p 3", config.with_walsh(step=3, blank=8), 0),
        ("p 9", config.with_walsh(step=9, blank=0), 0),
        ("index of antenna 9 in unnamed subarray 1", config.with_walsh(index=changed_indices(rng, old, [9])), 0b0001),
        ("offset with subarray 1 unnamed", config.with_walsh(offset=6), 0b0001),
        ("enable with subarray 1 unnamed", config.with_walsh(enable=0), 0b0001),
    ]
    for label, shadow, named in cases:
        await session.commit(shadow, subarrays=named)
        refused += 1
        await refusal_check(env, f"COMMIT {label}", before, refused, errors)

    # An index of subarray 0's own block goes through with subarray 1 unnamed
    own = config.with_walsh(index=changed_indices(rng, old, [2]))
    await session.commit(own, subarrays=0b0001)
    pending, tc = await pending_state(env)
    expect(errors, env, pending and tc == 5, f"COMMIT of antenna 2's index: pending {pending}, COMMIT_TC {tc}")
    begin = env.cycle + 300
    for index, t in enumerate((5, 6)):
        session.send_frame(t, begin + index * REFUSAL_PERIOD)

    # Rule 7 applies only with the enable set: p = 9 and B = 3 with it clear are taken
    await env.until(begin + REFUSAL_PERIOD + COMMIT_DELAY)
    off = own.with_walsh(enable=0, step=9, blank=3)
    await session.commit(off, subarrays=0)
    pending, tc = await pending_state(env)
    expect(errors, env, pending and tc == 7, f"COMMIT with the enable clear: pending {pending}, COMMIT_TC {tc}")
    begin = env.cycle + 300
    for index, t in enumerate((7, 8)):
        session.send_frame(t, begin + index * REFUSAL_PERIOD)
    await env.until(begin + REFUSAL_PERIOD + COMMIT_DELAY)
    errors += await active_walsh_errors(env, off, "after the COMMIT with the enable clear")
    ingest, integration, seen = await finish_checked(session, errors)

    planned = [("refused", None, [7])] * 3 + [("refused", None, [9]), ("refused", None, [8]),
                                               ("refused", None, [8]), ("done", 5, []), ("done", 7, [])]
    expect(errors, env, outcomes(ingest) == planned, f"model resolved the commits as {outcomes(ingest)}")
    expect(errors, env, ingest.starts == ["refused", "refused", "started"], f"model STARTs {ingest.starts}")
    expect(errors, env, seen["COMMIT_REFUSED"] == refused, f"event 26 {seen['COMMIT_REFUSED']}, planned {refused}")
    fields = token_walsh(ingest)
    expect(errors, env, [fields[t][0] for t in (4, 5, 6, 7, 8)] == [1, 1, 1, 0, 0], f"model Walsh fields {fields}")
    assert not errors, "; ".join(errors)
