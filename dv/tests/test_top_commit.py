# ============================================================================
# test_top_commit.py : top-level tests of the configuration commit
# ============================================================================

import sys
import warnings
from pathlib import Path

import cocotb

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from hx_model import InPacket  # noqa: E402
from hx_packets import DEFS  # noqa: E402
from hx_regs import CTRL_COMMIT, CTRL_START, CTRL_STOP, IRQ_BITS  # noqa: E402
from hx_top_config import (  # noqa: E402
    FRAME_PERIOD, FRAME_PERIOD8, FULL, IRQ_COMMIT_DONE, IRQ_COMMIT_REFUSED, PARALLEL, ConfigSession,
    check_all, full_rate_spacing, new_env, status_bits,
)
from test_top import check_traffic, frame_keys  # noqa: E402

# Every test runs at the full input rate, one frame per 12,288 cycles (49,152
# at 8 bits). The large build is split seven ways and the small build four ways
# to keep each suite under about a quarter of an hour of simulation.
LARGE_SHARES = [
    ["test_commit_mode_round_trip", "test_commit_interval_up_down"],
    ["test_commit_groups", "test_commit_enable_window", "test_commit_registers"],
    ["test_commit_width_8_to_4", "test_commit_width_4_to_8"],
    ["test_commit_readout_held", "test_commit_interval_step", "test_commit_stop_restart"],
    ["test_start_stuck_counter", "test_output_held_slots"],
    ["test_commit_interval_boundary", "test_commit_target2_mode"],
    ["test_commit_old_packet"],
]

SUITES = [
    {"name": f"commit_large_{share}", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_large.f"],
     "checkers": True, "timeout_s": 1800, "units": ["hx_xeng"], "tests": tests}
    for share, tests in zip("abcdefg", LARGE_SHARES)
] + [
    {"name": f"commit_small_{share}", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": 1800, "units": ["hx_xeng"], "tests": tests}
    for share, tests in (("a", LARGE_SHARES[0] + LARGE_SHARES[1] + LARGE_SHARES[2]),
                         ("b", LARGE_SHARES[3] + LARGE_SHARES[4]),
                         ("c", LARGE_SHARES[5]),
                         ("d", LARGE_SHARES[6]))
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "commit_large_a": 144,
    "commit_large_b": 136,
    "commit_large_c": 167,
    "commit_large_d": 168,
    "commit_large_e": 165,
    "commit_large_f": 129,
    "commit_large_g": 39,
    "commit_small_a": 128,
    "commit_small_b": 109,
    "commit_small_c": 41,
    "commit_small_d": 13,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

warnings.filterwarnings("ignore", category=DeprecationWarning)

P = FRAME_PERIOD
HALF = FRAME_PERIOD // 2
LONG_TIMEOUT = 40_000
LONG_TIMEOUT8 = 60_000
WATCHDOG = 800_000


async def commit_session(dut, offset, config_changes=None, close_timeout=LONG_TIMEOUT, quorum=1,
                         watchdog=WATCHDOG, **env_args):
    env = await new_env(dut, offset, watchdog=watchdog, **env_args)
    config = env.full_config()
    for name, value in (config_changes or {}).items():
        setattr(config, name, value)
    session = ConfigSession(env, config, close_timeout=close_timeout, quorum=quorum)
    await session.configure()
    begin = await session.start_checked() + 200
    return env, session, begin


def shapes(integration):
    return [(i.index, i.config.mode, i.config.bits, i.config.interval, i.config.groups,
             [g.frames for g in i.groups]) for i in integration.integrations()]


def check_commits(ingest, session, expected):
    """Model outcome and t_c of every COMMIT, then COMMIT_PENDING right after each."""
    seen = [(r.outcome, r.t_c) for r in ingest.commits]
    assert seen == expected, f"model resolved the commits as {seen}, the test planned {expected}"
    for record, (cycle, _, status) in zip(ingest.commits, session.commit_log):
        bits = status_bits(status)
        if record.outcome in ("done", "cancelled", "refused") and (record.t_c is not None or record.outcome == "refused"):
            assert bits["pending"], f"COMMIT at cycle {cycle} ({record.outcome}): COMMIT_PENDING clear, STATUS 0x{status:x}"
        elif record.outcome in ("ignored", "at_once"):
            assert not bits["pending"], f"COMMIT at cycle {cycle} ({record.outcome}): COMMIT_PENDING set"


# ----------------------------------------------------------------------------
# Mode, interval and group count
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_commit_mode_round_trip(dut):
    """Full polarization to parallel hand and back, each at a dump boundary of n = 1."""
    env, session, begin = await commit_session(dut, 300, dict(interval=1))
    full = session.config
    parallel = full.copy(mode=PARALLEL)
    assert session.plan_commit(1, parallel) == 2
    assert session.plan_commit(4, full) == 6
    session.frames_at_rate(frame_keys(1, 6, 1), begin)
    await session.commit(parallel, at=begin + HALF)
    await session.commit(full, at=begin + 3 * P + HALF)
    await session.finish()
    ingest, integration, _ = await check_all(session)
    check_commits(ingest, session, [("done", 2), ("done", 6)])
    assert [(s[0], s[1], s[5]) for s in shapes(integration)] == [
        (0, FULL, [1]), (1, PARALLEL, [2]), (2, PARALLEL, [2]), (3, FULL, [1])]


@cocotb.test()
async def test_commit_interval_up_down(dut):
    """n from 0 to 2 at t_new = 2 (t_c = 4), then 2 to 1 at t_new = 5 (t_c = 8, not 6)."""
    env, session, begin = await commit_session(dut, 301, dict(interval=0))
    first = session.config
    wide = first.copy(interval=2)
    narrow = first.copy(interval=1)
    assert session.plan_commit(2, wide) == 4
    assert session.plan_commit(5, narrow) == 8
    session.frames_at_rate(frame_keys(2, 7, 1), begin)
    await session.commit(wide, at=begin + HALF)
    await session.commit(narrow, at=begin + 3 * P + HALF)
    await session.finish()
    ingest, integration, _ = await check_all(session)
    check_commits(ingest, session, [("done", 4), ("done", 8)])
    assert [(s[0], s[3], s[5]) for s in shapes(integration)] == [
        (2, 0, [1]), (3, 0, [1]), (1, 2, [4]), (4, 1, [1])]


@cocotb.test()
async def test_commit_groups(dut):
    """Group count 1 to 2 and back, with packets for a group outside their own t's count."""
    env, session, begin = await commit_session(dut, 302, dict(interval=1, groups=1))
    one = session.config
    two = one.copy(groups=2)
    assert session.plan_commit(1, two) == 2
    assert session.plan_commit(3, one) == 4
    keys = [(1, 0), (2, 0), (2, 1), (3, 0), (3, 1), (4, 0)]
    junk = env.random_frame()
    outside_old = InPacket(4, 1, 1, junk[4])
    outside_new = InPacket(5, 1, 4, junk[5])

    # Each stray packet follows the last packet of the frame before it in the queue
    session.frames_at_rate(keys[:1], begin)
    session.send(outside_old, begin + HALF + 300)
    session.frames_at_rate(keys[1:], begin + P)
    session.send(outside_new, begin + 5 * P + HALF)
    await session.commit(two, at=begin + HALF)
    await session.commit(one, at=begin + 3 * P + HALF)
    await session.finish()
    ingest, integration, _ = await check_all(session)
    check_commits(ingest, session, [("done", 2), ("done", 4)])
    assert outside_old.outcome == "BAD_GROUP" and outside_new.outcome == "BAD_GROUP"
    assert [(s[0], s[4], s[5]) for s in shapes(integration)] == [(0, 1, [1]), (1, 2, [2, 2]), (2, 1, [1])]


@cocotb.test()
async def test_commit_interval_boundary(dut):
    """n 0 to 1 and back with t_new on a boundary (t_c = 6, then 10), 0 to 1 just before one (t_c = 12)."""
    env, session, begin = await commit_session(dut, 304, dict(interval=0))
    narrow = session.config
    wide = narrow.copy(interval=1)
    assert session.plan_commit(4, wide) == 6
    assert session.plan_commit(8, narrow) == 10
    assert session.plan_commit(11, wide) == 12
    session.frames_at_rate(frame_keys(4, 9, 1), begin)
    await session.commit(wide, at=begin + HALF)
    await session.commit(narrow, at=begin + 4 * P + HALF)
    await session.commit(wide, at=begin + 7 * P + HALF)
    await session.finish()
    ingest, integration, _ = await check_all(session)
    check_commits(ingest, session, [("done", 6), ("done", 10), ("done", 12)])
    assert [(s[0], s[3], s[5]) for s in shapes(integration)] == [
        (4, 0, [1]), (5, 0, [1]), (3, 1, [2]), (4, 1, [2]), (10, 0, [1]), (11, 0, [1]), (6, 1, [1])]
    assert ingest.counts["LATE"] == 0


@cocotb.test()
async def test_commit_target2_mode(dut):
    """Target 2 across a mode commit at n = 1: bytes per region with both layouts in region 0."""
    env, session, begin = await commit_session(dut, 305, dict(interval=1))
    full = session.config
    parallel = full.copy(mode=PARALLEL)
    assert session.plan_commit(0, parallel) == 2
    session.frames_at_rate(frame_keys(0, 5, 1), begin)
    await session.commit(parallel, at=begin + HALF)
    await session.finish()
    ingest, integration, _ = await check_all(session)
    check_commits(ingest, session, [("done", 2)])
    assert [(s[0], s[1], s[5]) for s in shapes(integration)] == [
        (0, FULL, [2]), (1, PARALLEL, [2]), (2, PARALLEL, [1])]
    assert [i.region for i in integration.integrations()] == [0, 1, 0]
    check_traffic(env, integration, "target 2 across a mode commit")


@cocotb.test()
async def test_commit_old_packet(dut):
    """G from 3 to 2 at t_c1 = 62, a second commit pending at 63, then a packet of t = 61, group 2: LATE."""
    env, session, begin = await commit_session(dut, 306, dict(interval=0, groups=3))
    regs = env.regs
    three = session.config
    two = three.copy(groups=2)
    parallel = two.copy(mode=PARALLEL)
    assert session.plan_commit(61, two) == 62
    assert session.plan_commit(62, parallel) == 63
    session.frames_at_rate(frame_keys(60, 2, 3) + frame_keys(62, 1, 2), begin)
    old = InPacket(5, 2, 61, env.random_frame()[5])
    session.send(old, begin + 7 * P + HALF + 1_000)
    await session.commit(two, at=begin + 5 * P + HALF)
    await session.commit(parallel, at=begin + 7 * P + HALF)
    await session.finish()

    late = await regs.read(f"COUNT[{DEFS['HX_EV_LATE']}]")
    bad_group = await regs.read(f"COUNT[{DEFS['HX_EV_BAD_GROUP']}]")
    irq = await regs.read("IRQ_STATUS")
    assert (late, bad_group) == (1, 0), f"LATE counts {late} and BAD_GROUP {bad_group}, planned 1 and 0"
    assert not irq & (1 << IRQ_BITS["BAD_PACKET"]), f"BAD_PACKET cause set, IRQ_STATUS 0x{irq:x}"

    ingest, integration, _ = await check_all(session)
    check_commits(ingest, session, [("done", 62), ("cancelled", 63)])
    assert old.outcome == "LATE", f"model outcome {old.outcome}"
    assert [(s[0], s[4], s[5]) for s in shapes(integration)] == [(60, 3, [1, 1, 1]), (61, 3, [1, 1, 1]),
                                                                 (62, 2, [1, 1])]


# ----------------------------------------------------------------------------
# Antenna enables across t_c
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_commit_enable_window(dut):
    """Enable change with frame t_c - 1 open and frame t_c closed-waiting in the window."""
    env, session, begin = await commit_session(dut, 303, dict(interval=0))
    build = env.build
    old = session.config
    missing = 2
    removed = 3
    new = old.copy(enable=old.enable & ~(1 << removed))
    assert session.plan_commit(20, new) == 21
    spacing = full_rate_spacing(build, 4)
    data20 = session.frame(20, 0, begin, [a for a in range(build.num_ant) if a != missing], spacing)
    data21 = session.frame(21, 0, begin + P, spacing=spacing)
    refused = InPacket(removed, 0, 21, data21[removed])
    completing = InPacket(missing, 0, 20, data20[missing])
    session.send(refused, begin + 2 * P)
    session.send(completing, begin + 2 * P + 100)
    session.frames_at_rate(frame_keys(22, 1, 1), begin + 2 * P + 300)
    await session.commit(new, at=begin + HALF)
    await env.until(begin + 2 * P + 2_000)
    active = await env.regs.read("ACTIVE_ANT_LO")
    if build.num_ant > 32:
        active |= await env.regs.read("ACTIVE_ANT_HI") << 32
    await session.finish()
    ingest, integration, _ = await check_all(session)
    check_commits(ingest, session, [("done", 21)])
    assert active == new.enable, f"ACTIVE_ANT 0x{active:x} after frame 21 left, expected 0x{new.enable:x}"
    assert refused.outcome == "BAD_ANTENNA" and completing.outcome == "PKT_ACCEPTED"
    assert ingest.closes["complete"] == 3 and ingest.counts["FRAME_INCOMPLETE"] == 0
    assert [i.config.enable for i in integration.integrations()] == [old.enable] + [new.enable] * 2


# ----------------------------------------------------------------------------
# Sample width
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_commit_width_8_to_4(dut):
    """8 to 4 bits at full rate: four 4-bit frames arrive while the 8-bit frame computes."""
    env, session, begin = await commit_session(dut, 310, dict(interval=1, bits=8), close_timeout=LONG_TIMEOUT8)
    narrow = session.config.copy(bits=4)
    assert session.plan_commit(1, narrow) == 2
    session.frames_at_rate(frame_keys(1, 5, 1), begin)
    await session.commit(narrow, at=begin + FRAME_PERIOD8 // 2)
    await session.finish()
    ingest, integration, seen = await check_all(session)
    check_commits(ingest, session, [("done", 2)])
    assert seen["FRAME_DROPPED"] == 0 and seen["FRAME_ACCEPTED"] == 5
    assert [(s[0], s[2], s[5]) for s in shapes(integration)] == [(0, 8, [1]), (1, 4, [2]), (2, 4, [2])]


@cocotb.test()
async def test_commit_width_4_to_8(dut):
    """4 to 8 bits at full rate, t_c = 2 at n = 1."""
    env, session, begin = await commit_session(dut, 311, dict(interval=1, bits=4), close_timeout=LONG_TIMEOUT8)
    wide = session.config.copy(bits=8)
    assert session.plan_commit(1, wide) == 2
    session.frames_at_rate(frame_keys(0, 3, 1), begin)
    await session.commit(wide, at=begin + P + HALF)
    await session.finish()
    ingest, integration, seen = await check_all(session)
    check_commits(ingest, session, [("done", 2)])
    assert seen["FRAME_DROPPED"] == 0
    assert [(s[0], s[2], s[5]) for s in shapes(integration)] == [(0, 4, [2]), (1, 8, [1])]


# ----------------------------------------------------------------------------
# Region handover, interval step, stop and start
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_commit_readout_held(dut):
    """Commit while the previous integration is read out slowly: a token waits for its region."""
    env, session, begin = await commit_session(dut, 320, dict(interval=0), sink_pause=0.0)
    parallel = session.config.copy(mode=PARALLEL)
    assert session.plan_commit(1, parallel) == 2
    env.sink.hold(True)
    session.frames_at_rate(frame_keys(0, 4, 1), begin)
    await session.commit(parallel, at=begin + P + HALF)
    await env.until(begin + 3 * P + HALF)
    env.sink.set_backpressure(0.5)
    await session.finish()
    ingest, integration, seen = await check_all(session, loose=(), at_least={"TOKEN_HELD": 1})
    check_commits(ingest, session, [("done", 2)])
    assert seen["FRAME_DROPPED"] == 0
    assert [s[1] for s in shapes(integration)] == [FULL, FULL, PARALLEL, PARALLEL]


async def interval_step_run(session, begin, new):
    """Frames 0 and 1 both open at the COMMIT, so t_new = 1 and t_c = 2."""
    env = session.env
    build = env.build
    last = build.num_ant - 1
    spacing = full_rate_spacing(build, 4)
    others = list(range(last))
    data0 = session.frame(0, 0, begin, others, spacing)
    data1 = session.frame(1, 0, begin + P, others, spacing)
    session.send(InPacket(last, 0, 0, data0[last]), begin + 2 * P)
    session.send(InPacket(last, 0, 1, data1[last]), begin + 2 * P + 50)
    session.frames_at_rate(frame_keys(2, 2, 1), begin + 2 * P + 300)
    await session.commit(new, at=begin + P + HALF)
    await session.finish()


@cocotb.test()
async def test_commit_interval_step(dut):
    """n from 0 to 1 with t_c = 2^n = 2, then the same with a mode change: separate integrations."""
    env, session, begin = await commit_session(dut, 321, dict(interval=0))
    first = session.config
    plain = first.copy(interval=1)
    assert session.plan_commit(1, plain) == 2
    await interval_step_run(session, begin, plain)

    session.config = first
    session.replan(first)
    moved = first.copy(interval=1, mode=PARALLEL)
    assert session.plan_commit(1, moved) == 2
    await session.configure()
    begin = await session.start_checked(first) + 200
    await interval_step_run(session, begin, moved)

    ingest, integration, _ = await check_all(session)
    check_commits(ingest, session, [("done", 2), ("done", 2)])
    assert [(s[0], s[1], s[3], s[5]) for s in shapes(integration)] == [
        (0, FULL, 0, [1]), (1, FULL, 0, [1]), (1, FULL, 1, [2]),
        (0, FULL, 0, [1]), (1, FULL, 0, [1]), (1, PARALLEL, 1, [2])]
    assert ingest.counts["LATE"] == 0


@cocotb.test()
async def test_commit_stop_restart(dut):
    """COMMIT, STOP before t_c, START at an earlier t: the shadow applies and a new COMMIT is taken."""
    env, session, begin = await commit_session(dut, 322, dict(interval=2))
    regs = env.regs
    full = session.config
    moved = full.copy(mode=PARALLEL, interval=1)
    assert session.plan_commit(100, moved) == 104
    session.frames_at_rate(frame_keys(100, 1, 1), begin)
    await session.commit(moved, at=begin + HALF)
    await session.finish()
    after_stop = status_bits(await regs.read("STATUS"))

    session.replan(moved)
    begin = await session.start_checked(moved) + 200
    active = await regs.read("ACTIVE_CONFIG")
    assert session.plan_commit(10, full.copy(interval=1)) == 12
    session.frames_at_rate(frame_keys(10, 3, 1), begin)
    await session.commit(full.copy(interval=1), at=begin + HALF)
    await session.finish()
    ingest, integration, _ = await check_all(session)

    check_commits(ingest, session, [("cancelled", 104), ("done", 12)])
    assert not after_stop["pending"], "COMMIT_PENDING still set after the STOP"
    assert active == moved.register(), f"ACTIVE_CONFIG 0x{active:x} after START, shadow 0x{moved.register():x}"
    second_status = status_bits(session.commit_log[1][2])
    assert not second_status["refused"], "COMMIT after the restart refused"
    assert [(s[0], s[1], s[3], s[5]) for s in shapes(integration)] == [
        (25, FULL, 2, [1]), (5, PARALLEL, 1, [2]), (6, FULL, 1, [1])]


# ----------------------------------------------------------------------------
# Anchor and output hold
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_start_stuck_counter(dut):
    """The first packet after START has t 2^30 ahead: real frames open, none late."""
    env, session, begin = await commit_session(dut, 330, dict(interval=1), close_timeout=30_000, quorum=2)
    first_t = 700
    stuck = InPacket(9, 0, first_t + (1 << 30), env.random_frame()[9])
    session.send(stuck, begin - 100)
    session.frames_at_rate(frame_keys(first_t, 2, 1), begin)
    await session.finish()
    ingest, _, seen = await check_all(session)
    assert stuck.outcome == "UNANCHORED"
    assert seen["LATE"] == 0 and seen["FRAME_ACCEPTED"] == 2 and seen["FRAME_DROPPED"] == 0


@cocotb.test()
async def test_output_held_slots(dut):
    """Output held for 9 frame periods at full rate: drops start when all six slots are taken."""
    env, session, begin = await commit_session(dut, 331, dict(interval=0), sink_pause=0.0,
                                               watchdog=500_000)
    first_t = 200
    count = 14
    held_periods = 9
    keys = frame_keys(first_t, count, 1)
    env.sink.hold(True)
    session.frames_at_rate(keys, begin)
    await env.until(begin + held_periods * P)
    env.sink.hold(False)
    await session.finish(limit=500_000)

    indices = {p.header["index"] for p in env.sink.packets if p.is_data}
    dropped = sorted(key[0] for key in keys if key[0] not in indices)
    env.log.info(f"frames dropped while held: {dropped}")

    # Two frames computed, then six held in the slots; the ninth is the first without one
    first_drop = first_t + 8
    assert dropped and dropped[0] == first_drop, f"first dropped frame {dropped[:1]}, expected {first_drop}"
    assert dropped == list(range(first_drop, dropped[-1] + 1)), f"dropped frames not contiguous: {dropped}"
    assert dropped[-1] >= first_t + held_periods - 1, "frames sent during the hold were accepted"
    assert dropped[-1] < first_t + count - 3, "frames after the release still dropped"
    await check_all(session, dropped_keys={(t, 0) for t in dropped}, loose=(), at_least={"TOKEN_HELD": 1})


# ----------------------------------------------------------------------------
# Registers
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_commit_registers(dut):
    """COMMIT_PENDING, COMMIT_REFUSED, ACTIVE_CONFIG and the two interrupt causes."""
    env = await new_env(dut, 340, watchdog=WATCHDOG)
    regs = env.regs
    base = env.full_config(interval=0)
    session = ConfigSession(env, base, close_timeout=LONG_TIMEOUT)
    await session.configure()
    errors = []

    def expect(condition, text):
        if not condition:
            env.log.error(text)
            errors.append(text)

    # Stopped: ignored
    stopped_change = base.copy(groups=2)
    _, status = await session.commit(stopped_change)
    expect(not status_bits(status)["pending"], "COMMIT while stopped set COMMIT_PENDING")
    expect(await regs.read("ACTIVE_CONFIG") == 0x0001_0000, "COMMIT while stopped changed ACTIVE_CONFIG")
    expect(not await regs.read("IRQ_STATUS") & IRQ_COMMIT_DONE, "COMMIT while stopped set COMMIT_DONE")

    # Before any frame: at once
    await session.write_shadow(base)
    await regs.write("IRQ_ENABLE", IRQ_COMMIT_DONE | IRQ_COMMIT_REFUSED)
    begin = await session.start_checked(base) + 200
    early = base.copy(mode=PARALLEL)
    _, status = await session.commit(early)
    expect(not status_bits(status)["pending"], "COMMIT before the first frame left COMMIT_PENDING set")
    expect(await regs.read("ACTIVE_CONFIG") == early.register(), "COMMIT before the first frame not applied")
    expect(await regs.read("IRQ_STATUS") & IRQ_COMMIT_DONE, "COMMIT before the first frame: no COMMIT_DONE")
    await regs.write("IRQ_STATUS", IRQ_COMMIT_DONE | IRQ_COMMIT_REFUSED)

    # Pending, refused, done
    session.replan(early)
    later_config = early.copy(mode=FULL)
    ignored_config = early.copy(interval=1)
    assert session.plan_commit(30, later_config) == 31
    session.frames_at_rate(frame_keys(30, 4, 1), begin)
    await session.commit(later_config, at=begin + HALF)
    expect(await regs.read("ACTIVE_CONFIG") == early.register(), "ACTIVE_CONFIG changed before t_c")
    _, status = await session.commit(ignored_config)
    bits = status_bits(status)
    expect(bits["refused"] and bits["pending"], f"second COMMIT while pending: STATUS 0x{status:x}")
    expect(await regs.read("IRQ_STATUS") & IRQ_COMMIT_REFUSED, "refused COMMIT: no COMMIT_REFUSED cause")
    expect(int(dut.irq.value) == 1, "irq low with COMMIT_REFUSED enabled and set")
    expect(not await regs.read("IRQ_STATUS") & IRQ_COMMIT_DONE, "COMMIT_DONE before t_c")

    await env.until(begin + 2 * P - 3 * full_rate_spacing(env.build, 4))
    bits = status_bits(await regs.read("STATUS"))
    expect(bits["pending"], "COMMIT_PENDING cleared before frame 31 closed")
    await env.until(begin + 2 * P + 1_500)
    bits = status_bits(await regs.read("STATUS"))
    expect(not bits["pending"], "COMMIT_PENDING still set after frame 31 left")
    expect(bits["refused"], "COMMIT_REFUSED not sticky")
    expect(await regs.read("ACTIVE_CONFIG") == later_config.register(), "ACTIVE_CONFIG not the new one after t_c")
    expect(await regs.read("IRQ_STATUS") & IRQ_COMMIT_DONE, "no COMMIT_DONE after t_c")

    # Illegal, then accepted again
    _, status = await session.commit(later_config.copy(groups=0))
    bits = status_bits(status)
    expect(bits["config_error"] and not bits["pending"], f"COMMIT with GROUPS 0: STATUS 0x{status:x}")
    expect(await regs.read("ACTIVE_CONFIG") == later_config.register(), "illegal COMMIT changed ACTIVE_CONFIG")
    last_config = later_config.copy(mode=PARALLEL)
    assert session.plan_commit(32, last_config) == 33
    _, status = await session.commit(last_config, at=begin + 2 * P + HALF)
    bits = status_bits(status)
    expect(bits["pending"] and not bits["refused"] and not bits["config_error"],
           f"accepted COMMIT must clear COMMIT_REFUSED and CONFIG_ERROR: STATUS 0x{status:x}")
    await session.finish()

    # COMMIT with START, COMMIT with STOP
    together = base.copy(interval=1)
    await session.write_shadow(together)
    await regs.write("CTRL", CTRL_START | CTRL_COMMIT)
    session.controls.append((env.cycle, "start", together))
    await env.cycles(50)
    bits = status_bits(await regs.read("STATUS"))
    expect(not bits["pending"], "COMMIT written with START left COMMIT_PENDING set")
    expect(await regs.read("ACTIVE_CONFIG") == together.register(), "START with COMMIT did not apply the shadow")
    await regs.write("CTRL", CTRL_STOP | CTRL_COMMIT)
    session.controls.append((env.cycle, "stop", None))
    await env.wait_stopped()
    expect(not status_bits(await regs.read("STATUS"))["pending"], "COMMIT written with STOP left it pending")

    ingest, integration, _ = await check_all(session)
    check_commits(ingest, session, [("ignored", None), ("at_once", None), ("done", 31), ("refused", None),
                                    ("illegal", None), ("done", 33)])
    assert [(s[0], s[1]) for s in shapes(integration)] == [
        (30, PARALLEL), (31, FULL), (32, FULL), (33, PARALLEL)]
    assert not errors, "; ".join(errors)
