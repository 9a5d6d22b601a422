# ============================================================================
# test_top_memerr.py : top-level memory error responses
# ============================================================================

import sys
import warnings
from pathlib import Path

import cocotb

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from hx_memory import RESP_DECERR, RESP_EXOKAY, RESP_OKAY, RESP_SLVERR, ErrorRule  # noqa: E402
from hx_model import is_memory_error, mem_error_cause  # noqa: E402
from hx_packets import DEFS  # noqa: E402
from hx_regs import IRQ_BITS, RUN_STOPPED  # noqa: E402
from test_top import (  # noqa: E402
    BACK_TO_BACK, FRAME_PERIOD, Session, check_all, frame_keys, new_env, run_keys, wait_for,
)

LARGE_SHARES = [
    ["test_rmw_read_error", "test_write_response_error"],
    ["test_readout_read_error", "test_reset_with_error_outstanding", "test_readout_error_read_ahead"],
]

SUITES = [
    {"name": "memerr_small", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": 1800, "units": ["hx_xeng"]},
] + [
    {"name": f"memerr_large_{share}", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_large.f"],
     "checkers": True, "timeout_s": 1800, "units": ["hx_xeng"], "tests": tests}
    for share, tests in zip("ab", LARGE_SHARES)
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "memerr_large_a": 131,
    "memerr_large_b": 150,
    "memerr_small":   67,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

warnings.filterwarnings("ignore", category=DeprecationWarning)

MEM_ERROR = 1 << IRQ_BITS["MEM_ERROR"]
ERROR_COUNTS = ("MEM_WRITE_ERROR", "MEM_RMW_ERROR", "MEM_READ_ERROR")
ID_RMW = DEFS["HX_AXI_ID_RMW"]
ID_READOUT = DEFS["HX_AXI_ID_READOUT"]
BEAT_BYTES = DEFS["HX_BEAT_BYTES"]
BURST_BYTES = DEFS["HX_RMW_BURST_BEATS"] * BEAT_BYTES
IRQ_SETTLE = 4
READ_AHEAD_WAIT = 4_000
TYPE_NAMES = {DEFS["HX_OUT_TYPE_DATA"]: "data", DEFS["HX_OUT_TYPE_WEIGHT"]: "weight"}


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def group_sizes(env, config):
    size = env.build.group_bytes(config.mode)
    return size // BURST_BYTES, size // BEAT_BYTES


def flagged_packets(env):
    """(INDEX, GROUP, type) of every received packet with ERROR set."""
    return [(p.header["index"], p.header["group"], TYPE_NAMES[p.header["type"]])
            for p in env.sink.packets if p.header["error"]]


def every_packet(index, groups):
    return [(index, g, kind) for g in range(groups) for kind in ("data", "weight")]


async def check_irq(env, expected):
    """MEM_ERROR cause against the model, irq with the enable clear and set, then W1C."""
    regs = env.regs
    dut = env.dut
    errors = []
    status = await regs.read("IRQ_STATUS")
    if bool(status & MEM_ERROR) != bool(expected):
        errors.append(f"IRQ_STATUS 0x{status:x}, MEM_ERROR expected {expected}")
    await regs.write("IRQ_ENABLE", 0)
    await env.cycles(IRQ_SETTLE)
    if int(dut.irq.value):
        errors.append("irq high with IRQ_ENABLE clear")
    await regs.write("IRQ_ENABLE", MEM_ERROR)
    await env.cycles(IRQ_SETTLE)
    if int(dut.irq.value) != expected:
        errors.append(f"irq {int(dut.irq.value)} with MEM_ERROR enabled, expected {expected}")
    if expected:
        await regs.write("IRQ_STATUS", MEM_ERROR)
        await env.cycles(IRQ_SETTLE)
        status = await regs.read("IRQ_STATUS")
        if status & MEM_ERROR:
            errors.append(f"MEM_ERROR still set after its W1C, IRQ_STATUS 0x{status:x}")
        if int(dut.irq.value):
            errors.append("irq still high after MEM_ERROR was cleared")
    return errors


async def error_then_clean(env, session, error_keys, clean_keys, expected_taken, expected_flagged):
    """Run the keys with the error rules, check and clear the cause, run clean keys, check all.

    expected_taken is the number of error responses that the rules must have
    produced, so that a rule that matched nothing fails the test. Each test
    also has one EXOKAY rule, which must give exactly one EXOKAY.
    """
    memory = env.memory
    begin = await session.start() + 200
    await run_keys(session, error_keys, begin, BACK_TO_BACK)
    await session.finish()
    taken = [e for e in memory.error_log if is_memory_error(e.code)]
    exokay = [e for e in memory.error_log if e.code == RESP_EXOKAY]
    assert len(taken) == expected_taken and len(exokay) == 1, (
        f"{len(taken)} error responses and {len(exokay)} EXOKAY taken, the rules should give "
        f"{expected_taken} and 1: {memory.error_log}")
    _, model = session.model()
    model_counts = {name: model.error_counts[name] for name in ERROR_COUNTS}
    errors = await check_irq(env, mem_error_cause(model_counts))

    memory.clear_errors()
    begin = await session.start() + 200
    await run_keys(session, clean_keys, begin, BACK_TO_BACK)
    await session.finish()
    _, integration, seen = await check_all(session)
    errors += await check_irq(env, 0)
    flagged = flagged_packets(env)
    if flagged != expected_flagged:
        errors.append(f"packets with ERROR {flagged}, expected {expected_flagged}")
    counts = {name: seen[name] for name in ERROR_COUNTS}
    env.log.info(f"error responses {[(e.direction, e.ident, e.region, e.ordinal, e.code) for e in taken]}, "
                 f"counters {counts}, packets with ERROR {flagged}")
    assert not errors, "; ".join(errors)
    return integration, counts


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_rmw_read_error(dut):
    """SLVERR and DECERR on two RMW read beats of one burst; every packet of that integration flagged."""
    env = await new_env(dut, 200)
    config = env.full_config(groups=1, interval=1)
    _, beats = group_sizes(env, config)
    session = Session(env, config)
    await session.configure()

    # Integration 2 (t = 4, 5) in region 0 reads one group once; EXOKAY in integration 3 is no error
    first = int(env.rng.integers(0, beats // 8 - 1)) * 8 + 2
    env.memory.add_error(ErrorRule("read", RESP_SLVERR, ident=ID_RMW, region=0, ordinals=frozenset({first})))
    env.memory.add_error(ErrorRule("read", RESP_DECERR, ident=ID_RMW, region=0,
                                   ordinals=frozenset({first + 3})))
    env.memory.add_error(ErrorRule("read", RESP_EXOKAY, ident=ID_RMW, region=1, ordinals=frozenset({first})))
    _, counts = await error_then_clean(env, session, frame_keys(4, 4, 1), frame_keys(10, 2, 1), 2,
                                       every_packet(2, 1))
    assert counts == {"MEM_WRITE_ERROR": 0, "MEM_RMW_ERROR": 2, "MEM_READ_ERROR": 0}, counts


@cocotb.test()
async def test_write_response_error(dut):
    """Errors on a middle and on the last write response of the integration in region 1."""
    env = await new_env(dut, 210)
    config = env.full_config(groups=2, interval=0)
    bursts, _ = group_sizes(env, config)
    session = Session(env, config)
    await session.configure()

    # t = 8, 9, 10 take regions 0, 1, 0; the last response of t = 9 comes just before CLOSING ends
    # and EXOKAY in t = 8 is no error
    middle = int(env.rng.integers(0, 2 * bursts - 1))
    env.memory.add_error(ErrorRule("write", RESP_SLVERR, region=1, ordinals=frozenset({middle})))
    env.memory.add_error(ErrorRule("write", RESP_DECERR, region=1, ordinals=frozenset({2 * bursts - 1})))
    env.memory.add_error(ErrorRule("write", RESP_EXOKAY, region=0, ordinals=frozenset({middle})))
    _, counts = await error_then_clean(env, session, frame_keys(8, 3, 2), frame_keys(11, 1, 2), 2,
                                       every_packet(9, 2))
    assert counts == {"MEM_WRITE_ERROR": 2, "MEM_RMW_ERROR": 0, "MEM_READ_ERROR": 0}, counts


@cocotb.test()
async def test_readout_read_error(dut):
    """Readout read errors in group 0 of one integration and the last beat of the next."""
    env = await new_env(dut, 220)
    config = env.full_config(groups=2, interval=0)
    _, beats = group_sizes(env, config)
    session = Session(env, config)
    await session.configure()

    # Integration 12 in region 0, 13 in region 1, 14 in region 0 with EXOKAY only
    beat = int(env.rng.integers(0, beats))
    env.memory.add_error(ErrorRule("read", RESP_SLVERR, ident=ID_READOUT, region=0, ordinals=frozenset({beat})))
    env.memory.add_error(ErrorRule("read", RESP_DECERR, ident=ID_READOUT, region=1,
                                   ordinals=frozenset({2 * beats - 1})))
    env.memory.add_error(ErrorRule("read", RESP_EXOKAY, ident=ID_READOUT, region=0,
                                   ordinals=frozenset({2 * beats + beat})))
    expected = [(12, 0, "weight"), (12, 1, "data"), (12, 1, "weight"), (13, 1, "weight")]
    _, counts = await error_then_clean(env, session, frame_keys(12, 3, 2), frame_keys(15, 1, 2), 2, expected)
    assert counts == {"MEM_WRITE_ERROR": 0, "MEM_RMW_ERROR": 0, "MEM_READ_ERROR": 2}, counts


@cocotb.test()
async def test_reset_with_error_outstanding(dut):
    """Reset with error write responses and RMW read beats held; nothing survives and the next run is exact."""
    env = await new_env(dut, 230)
    memory = env.memory
    regs = env.regs
    config = env.full_config(groups=1, interval=1)
    session = Session(env, config)
    await session.configure()
    await regs.write("IRQ_ENABLE", MEM_ERROR)
    memory.add_error(ErrorRule("write", RESP_DECERR, region=0))
    memory.add_error(ErrorRule("read", RESP_SLVERR, ident=ID_RMW, region=0))
    begin = await session.start() + 200
    await run_keys(session, frame_keys(20, 2, 1), begin, BACK_TO_BACK)

    # Let errors of both kinds through, then hold B until a second-frame write waits, then R
    await wait_for(env, lambda: len(memory.errors_taken("read", ID_RMW)) >= 4, 4 * FRAME_PERIOD,
                   "first error RMW read beats")
    memory.hold_responses = True
    await wait_for(env, lambda: memory.responses, FRAME_PERIOD, "a held write response")
    memory.set_backpressure(0.0)
    memory.r_channel.pause = True
    await env.cycles(512)
    held = [r for r in memory.responses if r[2] != RESP_OKAY]
    in_flight = sum(r[3] - r[4] for r in memory.pending)
    assert held and in_flight, (
        f"{len(held)} error write responses and {in_flight} read beats outstanding at the reset")
    errors = []
    for name, direction, ident in (("MEM_WRITE_ERROR", "write", None), ("MEM_RMW_ERROR", "read", ID_RMW)):
        taken = len(memory.errors_taken(direction, ident))
        seen = await regs.read(f"COUNT[{DEFS['HX_EV_' + name]}]")
        if seen != taken:
            errors.append(f"COUNT {name} {seen} before the reset, {taken} error responses taken")
    if not await regs.read("IRQ_STATUS") & MEM_ERROR or not int(dut.irq.value):
        errors.append("MEM_ERROR cause or irq not set before the reset")
    env.log.info(f"reset with {len(held)} error write responses and {in_flight} read beats held, "
                 f"{len(memory.error_log)} errors taken")

    # Reset; the memory forgets its queues with the block
    memory.clear_errors()
    await env.reset()
    memory.hold_responses = False
    memory.r_channel.pause = False
    memory.set_backpressure(0.1)
    counts = await env.read_counts()
    left = {name: value for name, value in counts.items() if value}
    if left:
        errors.append(f"counters after reset {left}")
    for name in ("IRQ_STATUS", "IRQ_ENABLE"):
        value = await regs.read(name)
        if value:
            errors.append(f"{name} 0x{value:x} after reset")
    if int(dut.irq.value):
        errors.append("irq high after reset")
    if (await regs.status()).run != RUN_STOPPED:
        errors.append("block not stopped after reset")
    assert not errors, "; ".join(errors)

    # Clean run after the reset
    await regs.write("IRQ_ENABLE", MEM_ERROR)
    session = Session(env, config)
    await session.configure()
    begin = await session.start() + 200
    await run_keys(session, frame_keys(30, 2, 1), begin, BACK_TO_BACK)
    await session.finish()
    _, _, seen = await check_all(session)
    assert not memory.error_log and not any(seen[name] for name in ERROR_COUNTS)
    assert not flagged_packets(env), flagged_packets(env)
    assert not await regs.read("IRQ_STATUS") & MEM_ERROR and not int(dut.irq.value)


@cocotb.test()
async def test_readout_error_read_ahead(dut):
    """Output held after the first data packet while the readout may read the next group's first beat in error."""
    env = await new_env(dut, 240)
    memory = env.memory
    sink = env.sink
    config = env.full_config(groups=2, interval=0)
    _, beats = group_sizes(env, config)
    session = Session(env, config)
    await session.configure()
    memory.add_error(ErrorRule("read", RESP_SLVERR, ident=ID_READOUT, region=0, ordinals=frozenset({beats})))
    begin = await session.start() + 200
    await run_keys(session, frame_keys(40, 1, 2) + [(41, 0)], begin, BACK_TO_BACK)

    # Hold the output once group 0's data packet is in, while the readout reads on
    await wait_for(env, lambda: len(sink.packets) >= 1, 200_000, "first data packet", poll=2)
    sink.hold(True)
    held_at = env.cycle
    while not memory.error_log and env.cycle - held_at < READ_AHEAD_WAIT:
        await env.cycles(8)
    read_ahead = bool(memory.error_log)
    sent = len(sink.packets)
    sink.set_backpressure(0.1)
    await session.finish()

    _, _, seen = await check_all(session)
    flagged = flagged_packets(env)
    env.log.info(f"errored beat read while the output was held: {read_ahead}, {sent} packets sent by then, "
                 f"packets with ERROR {flagged}")
    assert seen["MEM_READ_ERROR"] == 1 and len(memory.error_log) == 1, memory.error_log
    assert flagged == [(40, 1, "weight")], flagged
