# ============================================================================
# test_top_beam_commit.py : beam commits, bank swaps and the weight window
# ============================================================================

import sys
import warnings
from pathlib import Path

import cocotb

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from beam_flow_support import (  # noqa: E402
    ALL_BEAMS, BANK0_FRAMES, BANK1_FRAMES, SHADOW_BANK, SHADOW_BUSY, WeightBanks, active_bank, beam_session,
    beam_status_text, check_beam_run, monitor_values, random_weights, window_words, with_beams,
)
from hx_regs import IRQ_BITS, RESP_OKAY, RESP_SLVERR  # noqa: E402
from hx_top_config import (  # noqa: E402
    IRQ_COMMIT_DONE, IRQ_COMMIT_REFUSED, STATUS_COMMIT_PENDING, STATUS_COMMIT_REFUSED,
)
from subarray_support import array_config, current_build, expect, lower_upper  # noqa: E402
from test_top import FRAME_PERIOD, frame_keys, wait_for  # noqa: E402
from walsh_commit_support import in_force, refusal_check  # noqa: E402

TESTS = [
    "test_finding29_swap_beams_off", "test_finding30_refused_in_flight", "test_finding30_across_stop",
    "test_finding33_commit_one_subarray", "test_timed_swap_under_traffic", "test_rule12_refusals",
    "test_start_swap_status_window",
]
SMALL_SHARES = [TESTS[:3], TESTS[3:]]
TIMEOUT_S = 1800

SUITES = [
    {"name": f"beam_commit_large_{test[len('test_'):]}", "toplevel": "hx_xeng",
     "filelists": ["rtl/hx_xeng_large.f"], "checkers": True, "timeout_s": TIMEOUT_S,
     "units": ["hx_xeng"], "tests": [test]}
    for test in TESTS
] + [
    {"name": f"beam_commit_small_{share}", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": TIMEOUT_S, "units": ["hx_xeng"], "tests": tests}
    for share, tests in zip("ab", SMALL_SHARES)
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "beam_commit_large_finding29_swap_beams_off":      67,
    "beam_commit_large_finding30_refused_in_flight":   60,
    "beam_commit_large_finding30_across_stop":         63,
    "beam_commit_large_finding33_commit_one_subarray": 61,
    "beam_commit_large_timed_swap_under_traffic":      86,
    "beam_commit_large_rule12_refusals":               50,
    "beam_commit_large_start_swap_status_window":      34,
    "beam_commit_small_a":                             44,
    "beam_commit_small_b":                             50,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

warnings.filterwarnings("ignore", category=DeprecationWarning)

HALF_PERIOD = FRAME_PERIOD // 2
BACK_TO_BACK = 0
STATUS_POLL = 8
DRAIN_LIMIT = 8 * FRAME_PERIOD
IRQ_BEAM_DROPPED = 1 << IRQ_BITS["BEAM_DROPPED"]
PROBE_WORD = (1, 3, 0)


def whole_array(build, interval=0, beams=ALL_BEAMS, swap=0):
    return with_beams(array_config(build, [build.all_blocks], [interval]), enable=beams, swap=swap)


async def swapped_start(dut, offset, config, **env_args):
    """Set A in bank 1, START with SWAP so that A is in force, then set B in bank 0.

    Returns the session, the banks and the cycle of the START.
    """
    env, session = await beam_session(dut, offset, config.with_beams(swap=1), **env_args)
    build = env.build
    banks = WeightBanks(build)
    await banks.load(env, 1, random_weights(env.rng, build))
    start = await session.start_checked()
    seen = await env.regs.read("ACTIVE_BEAM_CTRL")
    want = session.config.copy(beam_bank=1).active_beam_register()
    assert seen == want, f"ACTIVE_BEAM_CTRL 0x{seen:x} after START with SWAP, expected 0x{want:x}"
    await banks.load(env, 0, random_weights(env.rng, build))
    return env, session, banks, start


async def try_window(env, errors, label, expected, beam=PROBE_WORD[0], antenna=PROBE_WORD[1], word=PROBE_WORD[2]):
    """One window write of an arbitrary word; returns 1 when it was refused."""
    response = await env.regs.write_window(beam, antenna, word, 0x5A5A_A5A5)
    expect(errors, env, response == expected,
           f"{label}: window write answered {response}, expected {expected}")
    return int(response == RESP_SLVERR)


async def status_errors(env, errors, label, want):
    """BEAM_STATUS bits named in want (mask, value) against the register."""
    status = await env.regs.read("BEAM_STATUS")
    mask, value = want
    expect(errors, env, status & mask == value, f"{label}: {beam_status_text(status)}, expected bits "
           f"0x{value:x} under mask 0x{mask:x}")
    return status


async def wait_status(env, condition, what, limit=DRAIN_LIMIT):
    """Poll BEAM_STATUS until condition(value) holds; returns the value."""
    begin = env.cycle
    while True:
        status = await env.regs.read("BEAM_STATUS")
        if condition(status):
            return status
        if env.cycle - begin > limit:
            raise AssertionError(f"{what}: not reached within {limit} cycles, {beam_status_text(status)}")
        await env.cycles(STATUS_POLL)


async def wait_not_pending(env, limit=3 * FRAME_PERIOD):
    begin = env.cycle
    while (await env.regs.read("STATUS")) & STATUS_COMMIT_PENDING:
        if env.cycle - begin > limit:
            raise AssertionError(f"COMMIT_PENDING still set after {limit} cycles")
        await env.cycles(STATUS_POLL)
    return env.cycle


async def read_back(env, errors, label, weights, points):
    """Window words at (beam, antenna) points against a weight set."""
    for beam, antenna in points:
        gains, slope = window_words(env.build, weights, beam, antenna)
        seen = await env.regs.read_window(beam, antenna, 0)
        expect(errors, env, seen == gains, f"{label}: gains of beam {beam} antenna {antenna} read 0x{seen:x}, "
               f"expected 0x{gains:x}")
        seen = await env.regs.read_window(beam, antenna, 1)
        expect(errors, env, seen == slope, f"{label}: slope of beam {beam} antenna {antenna} read 0x{seen:x}, "
               f"expected 0x{slope:x}")


def sample_points(rng, build, count=6):
    return [(int(rng.integers(0, 4)), int(rng.integers(0, build.num_ant))) for _ in range(count)]


def commit_outcomes(ingest):
    return [(c.outcome, c.t_c, tuple(c.rules)) for c in ingest.commits]


# ----------------------------------------------------------------------------
# Finding 29
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_finding29_swap_beams_off(dut):
    """Finding 29: a swap COMMIT with every beam off completes like any commit, and the next one is taken."""
    build = current_build()
    config = whole_array(build, beams=0)
    env, session = await beam_session(dut, 1200, config)
    regs = env.regs
    banks = WeightBanks(build)
    weights = random_weights(env.rng, build)
    await banks.load(env, 1, weights)
    begin = await session.start_checked() + 200
    keys = frame_keys(10, 5, 1)
    session.frames_at_rate(keys, begin, period=FRAME_PERIOD, spacing=BACK_TO_BACK)
    errors = []

    # Swap with beams off, t_c = 11
    swap = config.with_beams(swap=1)
    _, status = await session.commit(swap, at=begin + HALF_PERIOD)
    expect(errors, env, status & STATUS_COMMIT_PENDING, f"swap COMMIT not pending, STATUS 0x{status:x}")
    done = await wait_not_pending(env)
    env.log.info(f"swap COMMIT with every beam off done at cycle {done}")
    expect(errors, env, done < begin + 2 * FRAME_PERIOD, f"swap COMMIT still pending after t = 11 left, cycle {done}")
    seen = await regs.read("ACTIVE_BEAM_CTRL")
    want = config.copy(beam_bank=1).active_beam_register()
    expect(errors, env, seen == want, f"ACTIVE_BEAM_CTRL 0x{seen:x} after the swap, expected 0x{want:x}")
    await status_errors(env, errors, "after the swap", (SHADOW_BANK | SHADOW_BUSY, 0))
    irq = await regs.read("IRQ_STATUS")
    expect(errors, env, irq & IRQ_COMMIT_DONE, f"IRQ_STATUS 0x{irq:x} without COMMIT_DONE after the swap")

    # Bank 0 is free once frame 10 has gone, so the window takes a word
    await env.until(begin + 2 * FRAME_PERIOD + 1_000)
    spare = random_weights(env.rng, build)
    value, _ = window_words(build, spare, 2, 5)
    response = await regs.write_window(2, 5, 0, value)
    expect(errors, env, response == RESP_OKAY, f"window write to bank 0 after the swap answered {response}")
    seen = await regs.read_window(2, 5, 0)
    expect(errors, env, seen == value, f"bank 0 word reads 0x{seen:x}, wrote 0x{value:x}")

    # The next COMMIT turns the beams on from t = 13
    beams_on = config.with_beams(enable=ALL_BEAMS, shift=(5, 6, 7, 8), swap=0)
    _, status = await session.commit(beams_on, at=begin + 2 * FRAME_PERIOD + HALF_PERIOD)
    expect(errors, env, status & STATUS_COMMIT_PENDING and not status & STATUS_COMMIT_REFUSED,
           f"COMMIT after the swap not taken, STATUS 0x{status:x}")
    await session.finish()

    ingest, _, _, frames, _ = await check_beam_run(session, banks, label="finding 29", errors=errors)
    outcomes = commit_outcomes(ingest)
    env.log.info(f"finding 29 ({build.name}): commits {outcomes}, beam packets of t {[f.t for f in frames]}")
    expect(errors, env, [(o, t) for o, t, _ in outcomes] == [("done", 11), ("done", 13)],
           f"commits resolved as {outcomes}, planned done at 11 and 13")
    expect(errors, env, [f.t for f in frames] == [13, 14] and all(f.config.beam_bank == 1 for f in frames),
           f"beam frames {[(f.t, f.config.beam_bank) for f in frames]}, expected t 13 and 14 on bank 1")
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# ----------------------------------------------------------------------------
# Finding 30
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_finding30_refused_in_flight(dut):
    """Finding 30: window refused while the swap is pending and while bank 1 frames hold slots after it."""
    build = current_build()
    env, session, banks, start = await swapped_start(dut, 1210, whole_array(build))
    errors = []
    refused = 0

    # Timed swap at t_c = 23 before any frame, then five frames back to back
    _, status = await session.commit(whole_array(build, swap=1), timed=23)
    expect(errors, env, status & STATUS_COMMIT_PENDING, f"timed swap not pending, STATUS 0x{status:x}")
    await status_errors(env, errors, "swap pending", (SHADOW_BANK | SHADOW_BUSY, SHADOW_BANK | SHADOW_BUSY))
    refused += await try_window(env, errors, "swap pending", RESP_SLVERR)
    begin = env.cycle + 200
    session.frames_at_rate(frame_keys(20, 5, 1), begin, period=BACK_TO_BACK, spacing=BACK_TO_BACK)

    # The token of t = 23 leaves with t = 20 to 22 still waiting for compute
    done = await wait_not_pending(env, limit=6 * FRAME_PERIOD)
    status = await status_errors(env, errors, "swap done", (SHADOW_BANK | SHADOW_BUSY | BANK1_FRAMES,
                                                             SHADOW_BANK | SHADOW_BUSY | BANK1_FRAMES))
    refused += await try_window(env, errors, "swap done, bank 1 frames in flight", RESP_SLVERR)
    env.log.info(f"swap done at cycle {done}, {beam_status_text(status)}, monitor {monitor_values(dut)}")

    # Refused until the last bank 1 frame returns its slot
    while True:
        status = await env.regs.read("BEAM_STATUS")
        if not status & BANK1_FRAMES:
            break
        expect(errors, env, status & SHADOW_BUSY, f"bank 1 frames in flight: {beam_status_text(status)}")
        refused += await try_window(env, errors, "bank 1 frames in flight", RESP_SLVERR)
        await env.cycles(512)
    freed = env.cycle
    expect(errors, env, status & BANK0_FRAMES and not status & SHADOW_BUSY,
           f"bank 1 free while bank 0 frames run: {beam_status_text(status)}")

    # A new set in bank 1 while the bank 0 frames are read
    replacement = random_weights(env.rng, build)
    await banks.load(env, 1, replacement, first_t=40)
    await read_back(env, errors, "bank 1 after the reload", replacement, sample_points(env.rng, build))
    await session.finish()

    ingest, _, _, frames, _ = await check_beam_run(session, banks, refused=refused, label="finding 30", errors=errors)
    banks_of = [(f.t, f.config.beam_bank) for f in frames]
    env.log.info(f"finding 30 ({build.name}): bank 1 free at cycle {freed}, {refused} refused writes, "
                 f"frames {banks_of}, commits {commit_outcomes(ingest)}")
    expect(errors, env, banks_of == [(20, 1), (21, 1), (22, 1), (23, 0), (24, 0)], f"frame banks {banks_of}")
    expect(errors, env, refused >= 3, f"only {refused} writes refused")
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


@cocotb.test()
async def test_finding30_across_stop(dut):
    """Finding 30: STOP cancels a pending swap with both banks in flight, bank 1 refused until its frames leave."""
    build = current_build()
    config = whole_array(build)
    env, session, banks, start = await swapped_start(dut, 1220, config)
    regs = env.regs
    errors = []
    refused = 0

    # Frames 30 and 31 whole, 32 half sent, so that it stays open until the stop
    _, status = await session.commit(whole_array(build, swap=1), timed=32)
    expect(errors, env, status & STATUS_COMMIT_PENDING, f"timed swap not pending, STATUS 0x{status:x}")
    begin = env.cycle + 200
    session.frames_at_rate(frame_keys(30, 2, 1), begin, period=BACK_TO_BACK, spacing=BACK_TO_BACK)
    session.partial_frame(32, 0, begin, list(range(0, build.num_ant, 2)))

    # Stop while frame 31's pass runs
    monitor = dut.u_beam_monitor
    await env.wait_source()
    await wait_for(env, lambda: int(monitor.handoffs.value) == 2 and int(monitor.passes.value) == 1,
                   4 * FRAME_PERIOD, "frame 31 in its pass", poll=4)
    await env.cycles(100)
    stop = await session.stop()
    status = await regs.read("STATUS")
    expect(errors, env, not status & STATUS_COMMIT_PENDING, f"swap still pending after STOP, STATUS 0x{status:x}")
    status = await status_errors(env, errors, "after STOP", (SHADOW_BANK | SHADOW_BUSY | BANK1_FRAMES,
                                                             SHADOW_BANK | SHADOW_BUSY | BANK1_FRAMES))
    refused += await try_window(env, errors, "after STOP, bank 1 frames in flight", RESP_SLVERR)
    env.log.info(f"STOP at cycle {stop}: {beam_status_text(status)}")

    # Bank 1 is writable once its frames are gone, even with frame 32 still on bank 0
    while True:
        status = await regs.read("BEAM_STATUS")
        if not status & BANK1_FRAMES:
            break
        refused += await try_window(env, errors, "after STOP, bank 1 frames in flight", RESP_SLVERR)
        await env.cycles(512)
    expect(errors, env, status & BANK0_FRAMES, f"frame 32 gone before bank 1 was free: {beam_status_text(status)}")
    expect(errors, env, not status & SHADOW_BUSY, f"bank 1 free of frames after STOP: {beam_status_text(status)}")
    replacement = random_weights(env.rng, build)
    await banks.load(env, 1, replacement, first_t=40)
    await env.wait_stopped()
    await env.cycles(200)
    active = await regs.read("ACTIVE_BEAM_CTRL")
    expect(errors, env, active_bank(active) == 0, f"ACTIVE_BEAM_CTRL 0x{active:x} after the cancelled swap's "
           f"last token, expected bank 0 of frame 32")

    # The next START without SWAP applies the newer bank
    begin = await session.start_checked(config.with_beams(swap=0)) + 200
    active = await regs.read("ACTIVE_BEAM_CTRL")
    expect(errors, env, active_bank(active) == 0, f"ACTIVE_BEAM_CTRL 0x{active:x} after START, expected bank 0")
    await status_errors(env, errors, "after the new START", (SHADOW_BANK | SHADOW_BUSY, SHADOW_BANK))
    await read_back(env, errors, "bank 1 after the new START", replacement, sample_points(env.rng, build))
    session.frames_at_rate(frame_keys(40, 1, 1), begin, period=BACK_TO_BACK, spacing=BACK_TO_BACK)
    await session.finish()

    ingest, _, _, frames, _ = await check_beam_run(session, banks, refused=refused, label="finding 30, stop", errors=errors)
    banks_of = [(f.t, f.config.beam_bank, bin(f.mask).count("1")) for f in frames]
    env.log.info(f"finding 30 across STOP ({build.name}): {refused} refused writes, frames (t, bank, antennas) "
                 f"{banks_of}, commits {commit_outcomes(ingest)}")
    half = build.num_ant // 2
    expect(errors, env, banks_of == [(30, 1, build.num_ant), (31, 1, build.num_ant), (32, 0, half),
                                     (40, 0, build.num_ant)], f"frames (t, bank, antennas) {banks_of}")
    expect(errors, env, [c[0] for c in commit_outcomes(ingest)] == ["cancelled"],
           f"commits {commit_outcomes(ingest)}, expected one cancelled")
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# ----------------------------------------------------------------------------
# Finding 33
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_finding33_commit_one_subarray(dut):
    """Finding 33: after a window write, a COMMIT naming subarray 1 only is taken and leaves the bank alone."""
    build = current_build()
    lower, upper = lower_upper(build)
    config = with_beams(array_config(build, [lower, upper], [1, 1]))
    env, session, banks, start = await swapped_start(dut, 1230, config)
    regs = env.regs
    await regs.write("IRQ_ENABLE", IRQ_COMMIT_REFUSED)
    begin = start + 200
    keys = frame_keys(0, 5, 1)
    session.frames_at_rate(keys, begin, period=FRAME_PERIOD, spacing=BACK_TO_BACK)
    errors = []

    # Window write just ahead of an interval change of subarray 1 alone
    await env.until(begin + FRAME_PERIOD + HALF_PERIOD - 2_000)
    gains, slopes = banks.lookup(0, 0)
    value, _ = window_words(build, (gains, slopes), 0, 0)
    response = await regs.write_window(0, 0, 0, value)
    expect(errors, env, response == RESP_OKAY, f"window write to bank 0 answered {response}")
    longer = config.with_subarray(build, 1, upper, 2).with_beams(swap=0)
    _, status = await session.commit(longer, at=begin + FRAME_PERIOD + HALF_PERIOD, subarrays=0b0010)
    expect(errors, env, status & STATUS_COMMIT_PENDING and not status & STATUS_COMMIT_REFUSED,
           f"COMMIT naming subarray 1 not taken, STATUS 0x{status:x}")
    await wait_not_pending(env, limit=4 * FRAME_PERIOD)
    active = await regs.read("ACTIVE_BEAM_CTRL")
    expect(errors, env, active_bank(active) == 1, f"ACTIVE_BEAM_CTRL 0x{active:x} after the commit, bank 1 expected")
    sub = await regs.read("ACTIVE_SUB[1]")
    expect(errors, env, sub == longer.sub_register(build, 1), f"ACTIVE_SUB[1] 0x{sub:x} after the commit")
    await session.finish()

    ingest, _, _, frames, _ = await check_beam_run(session, banks, label="finding 33", errors=errors)
    banks_of = [(f.t, f.config.beam_bank) for f in frames]
    env.log.info(f"finding 33 ({build.name}): commits {commit_outcomes(ingest)}, frames {banks_of}")
    expect(errors, env, [(o, t) for o, t, _ in commit_outcomes(ingest)] == [("done", 4)],
           f"commit resolved as {commit_outcomes(ingest)}, planned done at t_c = 4")
    expect(errors, env, banks_of == [(t, 1) for t, _ in keys], f"frame banks {banks_of}, every one on bank 1")
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# ----------------------------------------------------------------------------
# Timed swap under traffic
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_timed_swap_under_traffic(dut):
    """Timed swap at t_c = 52 with beams 0 and 2 from then on, frames at full rate across it."""
    build = current_build()
    config = whole_array(build)
    env, session, banks, start = await swapped_start(dut, 1240, config, memory_pause=0.05, sink_pause=0.05)
    regs = env.regs
    env.beam_ready_every(2)
    errors = []
    refused = 0

    swap = config.with_beams(enable=0b0101, shift=(4, 5, 6, 7), swap=1)
    _, status = await session.commit(swap, timed=52)
    expect(errors, env, status & STATUS_COMMIT_PENDING, f"timed swap not pending, STATUS 0x{status:x}")
    tc = await regs.read("COMMIT_TC")
    expect(errors, env, tc == 52, f"COMMIT_TC {tc}, expected 52")
    refused += await try_window(env, errors, "swap pending", RESP_SLVERR)
    begin = env.cycle + 200
    keys = frame_keys(50, 5, 1)
    session.frames_at_rate(keys, begin)
    await session.finish()

    active = await regs.read("ACTIVE_BEAM_CTRL")
    want = swap.copy(beam_bank=0).active_beam_register()
    expect(errors, env, active == want, f"ACTIVE_BEAM_CTRL 0x{active:x}, expected 0x{want:x}")
    irq = await regs.read("IRQ_STATUS")
    expect(errors, env, irq & IRQ_COMMIT_DONE, f"IRQ_STATUS 0x{irq:x} without COMMIT_DONE")
    ingest, _, _, frames, _ = await check_beam_run(session, banks, refused=refused, label="timed swap", errors=errors)
    shape = [(f.t, f.config.beam_bank, f.config.beam_enable) for f in frames]
    env.log.info(f"timed swap ({build.name}): frames (t, bank, enables) {shape}, commits {commit_outcomes(ingest)}")
    expect(errors, env, shape == [(50, 1, 15), (51, 1, 15), (52, 0, 5), (53, 0, 5), (54, 0, 5)],
           f"frames (t, bank, enables) {shape}")
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# ----------------------------------------------------------------------------
# Rule 12
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_rule12_refusals(dut):
    """Rule 12: a swap or a BEAM_CTRL change naming subarray 0 alone is refused; naming both is taken."""
    build = current_build()
    lower, upper = lower_upper(build)
    config = with_beams(array_config(build, [lower, upper], [0, 0]))
    env, session, banks, start = await swapped_start(dut, 1250, config)
    regs = env.regs
    await regs.write("IRQ_ENABLE", IRQ_COMMIT_REFUSED)
    begin = start + 200
    keys = frame_keys(0, 4, 1)
    session.frames_at_rate(keys, begin, period=FRAME_PERIOD, spacing=BACK_TO_BACK)
    errors = []

    # Refused with subarray 1 not named
    before = await in_force(env)
    active = await regs.read("ACTIVE_BEAM_CTRL")
    await session.commit(config.with_beams(swap=1), at=begin + HALF_PERIOD, subarrays=0b0001)
    await refusal_check(env, "swap naming subarray 0", before, 1, errors)
    changed = config.with_beams(enable=0b0011, swap=0)
    await session.commit(changed, at=begin + HALF_PERIOD + 2_000, subarrays=0b0001)
    await refusal_check(env, "BEAM_CTRL change naming subarray 0", before, 2, errors)
    seen = await regs.read("ACTIVE_BEAM_CTRL")
    expect(errors, env, seen == active, f"ACTIVE_BEAM_CTRL 0x{seen:x} after refusals, was 0x{active:x}")
    await status_errors(env, errors, "after refusals", (SHADOW_BANK | SHADOW_BUSY, 0))

    # Taken with both subarrays named, from t_c = 2
    both = config.with_beams(enable=0b0011, swap=1)
    _, status = await session.commit(both, at=begin + FRAME_PERIOD + HALF_PERIOD, subarrays=0b0011)
    expect(errors, env, status & STATUS_COMMIT_PENDING and not status & STATUS_COMMIT_REFUSED,
           f"COMMIT naming both subarrays not taken, STATUS 0x{status:x}")
    await session.finish()

    ingest, _, _, frames, _ = await check_beam_run(session, banks, label="rule 12", errors=errors)
    outcomes = commit_outcomes(ingest)
    shape = [(f.t, f.config.beam_bank, f.config.beam_enable) for f in frames]
    env.log.info(f"rule 12 ({build.name}): commits {outcomes}, frames (t, bank, enables) {shape}")
    expect(errors, env, outcomes == [("refused", None, (12,)), ("refused", None, (12,)), ("done", 2, ())],
           f"commits resolved as {outcomes}")
    expect(errors, env, shape == [(0, 1, 15), (1, 1, 15), (2, 0, 3), (3, 0, 3)], f"frames {shape}")
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# ----------------------------------------------------------------------------
# START with SWAP, status and window
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_start_swap_status_window(dut):
    """Reset values, window read-back of the shadow bank, START with SWAP, BEAM_STATUS while frames run."""
    build = current_build()
    config = whole_array(build)
    env, session = await beam_session(dut, 1260, config.with_beams(swap=1))
    regs = env.regs
    errors = []

    # Reset values
    for name, value in (("BEAM_STATUS", SHADOW_BANK), ("ACTIVE_BEAM_CTRL", 0)):
        seen = await regs.read(name)
        expect(errors, env, seen == value, f"{name} reads 0x{seen:x} after reset, expected 0x{value:x}")
    seen = await regs.read("BEAM_CTRL")
    expect(errors, env, seen == config.beam_ctrl_register(), f"BEAM_CTRL reads 0x{seen:x}")

    # Bank 1 through the window; slope bits 31:16 are not stored
    banks = WeightBanks(build)
    first = random_weights(env.rng, build)
    await banks.load(env, 1, first)
    await read_back(env, errors, "bank 1", first, sample_points(env.rng, build))
    beam, antenna = 3, build.num_ant - 1
    _, slope = window_words(build, first, beam, antenna)
    response = await regs.write_window(beam, antenna, 1, 0xABCD_0000 | slope)
    seen = await regs.read_window(beam, antenna, 1)
    expect(errors, env, response == RESP_OKAY and seen == slope,
           f"slope word with bits 31:16 set: answered {response}, reads 0x{seen:x}, expected 0x{slope:x}")

    # Antennas the small build lacks read zero and take writes
    if build.num_ant < 64:
        for beam, antenna, word in ((0, 32, 0), (1, 40, 1), (3, 63, 0), (2, 63, 1)):
            response = await regs.write_window(beam, antenna, word, 0xFFFF_FFFF)
            seen = await regs.read_window(beam, antenna, word)
            expect(errors, env, response == RESP_OKAY and seen == 0,
                   f"window word of beam {beam} antenna {antenna} word {word}: answered {response}, reads 0x{seen:x}")
        await read_back(env, errors, "bank 1 after writes past the build", first, sample_points(env.rng, build))

    # START with SWAP puts bank 1 in force, and bank 0 is then the window's
    begin = await session.start_checked() + 200
    seen = await regs.read("ACTIVE_BEAM_CTRL")
    want = config.copy(beam_bank=1).active_beam_register()
    expect(errors, env, seen == want, f"ACTIVE_BEAM_CTRL 0x{seen:x} after START with SWAP, expected 0x{want:x}")
    await status_errors(env, errors, "after START with SWAP", (0xF, 0))
    second = random_weights(env.rng, build)
    await banks.load(env, 0, second)
    await read_back(env, errors, "bank 0", second, sample_points(env.rng, build))

    # BANK1_FRAMES while a frame holds a slot, and bank 0 stays writable
    session.frames_at_rate(frame_keys(7, 2, 1), begin, period=BACK_TO_BACK, spacing=BACK_TO_BACK)
    status = await wait_status(env, lambda value: value & BANK1_FRAMES, "BANK1_FRAMES with a frame in flight")
    expect(errors, env, status & 0xF == BANK1_FRAMES, f"frames of bank 1 in flight: {beam_status_text(status)}")
    value, _ = window_words(build, second, *PROBE_WORD[:2])
    response = await regs.write_window(*PROBE_WORD, value)
    expect(errors, env, response == RESP_OKAY, f"bank 0 write with bank 1 frames in flight answered {response}")
    await session.finish()
    await status_errors(env, errors, "stopped", (0xF, 0))
    await read_back(env, errors, "bank 0 after the run", second, sample_points(env.rng, build))
    _, _, _, frames, _ = await check_beam_run(session, banks, label="START with SWAP", errors=errors)
    expect(errors, env, [f.config.beam_bank for f in frames] == [1, 1], "frames not on bank 1")
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
