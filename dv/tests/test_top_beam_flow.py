# ============================================================================
# test_top_beam_flow.py : beam passes at full rate, drops, holds, reset
# ============================================================================

import math
import sys
import warnings
from pathlib import Path

import cocotb

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from beam_flow_support import (  # noqa: E402
    ALL_BEAMS, BANK0_FRAMES, BANK1_FRAMES, IRQ_BEAM_DROPPED, SHADOW_BANK, SHADOW_BUSY, BeamSession, QueueProbe,
    WeightBanks, beam_counts, beam_session, beam_status_text, check_beam_run, first_cycle_access,
    monitor_values, random_weights, received_sequences, with_beams,
)
from hx_model import CHANNELS  # noqa: E402
from hx_packets import DEFS  # noqa: E402
from hx_regs import RESP_OKAY  # noqa: E402
from hx_top_config import FULL, PARALLEL, full_rate_spacing, period_of  # noqa: E402
from subarray_support import array_config, current_build, dropped_from_headers, expect  # noqa: E402
from test_top import FRAME_PERIOD, frame_keys, wait_for  # noqa: E402
from top_flow_support import differences, power_monitors, snapshot, target1_errors, target3_errors  # noqa: E402

LARGE_TESTS = [
    "test_target1_full_4bit", "test_finding31_parallel_4bit", "test_target1_full_8bit",
    "test_target1_parallel_8bit", "test_target3_beams", "test_one_block_subarray", "test_held_port",
    "test_reset_mid_pass",
]
SMALL_SHARES = [
    ["test_target1_full_4bit", "test_target1_parallel_4bit", "test_target3_beams"],
    ["test_target1_full_8bit", "test_target1_parallel_8bit"],
    ["test_held_port", "test_finding32_hold_recovery", "test_reset_mid_pass"],
    ["test_one_block_subarray"],
]
TIMEOUT_S = 2400

SUITES = [
    {"name": f"beam_flow_large_{test[len('test_'):]}", "toplevel": "hx_xeng",
     "filelists": ["rtl/hx_xeng_large.f"], "checkers": True, "timeout_s": TIMEOUT_S,
     "units": ["hx_xeng"], "tests": [test]}
    for test in LARGE_TESTS
] + [
    {"name": f"beam_flow_small_{share}", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": TIMEOUT_S, "units": ["hx_xeng"], "tests": tests}
    for share, tests in zip("abcd", SMALL_SHARES)
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "beam_flow_large_target1_full_4bit":       51,
    "beam_flow_large_finding31_parallel_4bit": 35,
    "beam_flow_large_target1_full_8bit":       136,
    "beam_flow_large_target1_parallel_8bit":   108,
    "beam_flow_large_target3_beams":           42,
    "beam_flow_large_one_block_subarray":      32,
    "beam_flow_large_held_port":               64,
    "beam_flow_large_reset_mid_pass":          26,
    "beam_flow_small_a":                       33,
    "beam_flow_small_b":                       56,
    "beam_flow_small_c":                       40,
    "beam_flow_small_d":                       11,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

warnings.filterwarnings("ignore", category=DeprecationWarning)

SAMPLES = DEFS["HX_TIMES_PER_FRAME"]
PAYLOAD_BEATS = {4: DEFS["HX_PAYLOAD4_BEATS"], 8: DEFS["HX_PAYLOAD8_BEATS"]}
PASSES = {4: 1, 8: DEFS["HX_PASSES_8BIT"]}
SHIFTS = {4: (5, 6, 7, 8), 8: (9, 10, 11, 12)}
CLOSE_TIMEOUT = {4: 24_576, 8: 60_000}
WATCHDOG = {4: 600_000, 8: 900_000}
TARGET1_PERIODS = 2
TARGET3_PERIODS = 2
IDLE_LEAD = 1_000
PORT_QUARTER = 4
PORT_EIGHTH = 8
HELD = 0


def rounds(build, mode):
    return math.ceil(build.tiles[mode] / build.num_eng)


def whole_array(build, mode=FULL, bits=4, interval=1, beams=ALL_BEAMS, swap=1):
    config = array_config(build, [build.all_blocks], [interval], mode=mode).copy(bits=bits)
    return with_beams(config, enable=beams, shifts=SHIFTS[bits], swap=swap)


async def loaded_session(dut, offset, config, **env_args):
    """Session with a random weight set in bank 1, which the START with SWAP puts in force."""
    bits = config.bits
    env_args.setdefault("watchdog", WATCHDOG[bits])
    env, session = await beam_session(dut, offset, config, close_timeout=CLOSE_TIMEOUT[bits], **env_args)
    banks = WeightBanks(env.build)
    await banks.load(env, 1, random_weights(env.rng, env.build))
    return env, session, banks


# ----------------------------------------------------------------------------
# Target 1 with four beams
# ----------------------------------------------------------------------------
async def target1_beams(dut, offset, mode, bits):
    """Full rate with four beams and the beam port ready one cycle in four."""
    name = {FULL: "full polarization", PARALLEL: "parallel hand"}[mode]
    env, session, banks = await loaded_session(dut, offset, whole_array(current_build(), mode, bits),
                                               memory_pause=0.05, sink_pause=0.05)
    build = env.build
    regs = env.regs
    env.memory.latency_range = (32, 256)
    env.beam_ready_every(PORT_QUARTER)
    begin = await session.start_checked() + 200
    period = period_of(bits)
    spacing = full_rate_spacing(build, bits)
    count = TARGET1_PERIODS + 1
    session.frames_at_rate(frame_keys(400, count, 1), begin)

    first_close = begin + period - spacing + PAYLOAD_BEATS[bits] + 64
    await env.until(first_close)
    cycles0 = await regs.read("CYCLES")
    busy0 = [await regs.read(f"ENGINE_BUSY[{k}]") for k in range(build.num_eng)]
    await env.until(first_close + TARGET1_PERIODS * period)
    cycles1 = await regs.read("CYCLES")
    busy1 = [await regs.read(f"ENGINE_BUSY[{k}]") for k in range(build.num_eng)]
    await session.finish(limit=4 * period + 200_000)

    counts = await env.read_counts()
    found = []
    _, _, _, frames, values = await check_beam_run(session, banks, exact={"FRAME_DROPPED": 0}, label=name,
                                                   errors=found)

    target = 100.0 * rounds(build, mode) * CHANNELS * SAMPLES * PASSES[bits] / period
    window = cycles1 - cycles0
    figures = [100.0 * (b1 - b0) / window for b0, b1 in zip(busy0, busy1)]
    env.log.info(f"TARGET 1 WITH BEAMS ({build.name}, {name}, {bits}-bit): engine busy "
                 f"{', '.join(f'{f:.2f}%' for f in figures)} over {window} cycles, computed load {target:.1f}%, "
                 f"{len(frames)} beam packets, port ready one cycle in {PORT_QUARTER}, dropped "
                 f"{counts['FRAME_DROPPED']}, late {counts['LATE']}, tready low {env.tready_low}")
    errors = target1_errors(env, counts, count, figures, target) + found
    if len(frames) != count:
        errors.append(f"{len(frames)} frames enabled a beam, {count} sent")
    if values["held_frames"]:
        errors.append(f"{values['held_frames']} frames held their slot past compute's release "
                      f"({values['held_cycles']} cycles)")
    for text in errors:
        env.log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


@cocotb.test()
async def test_target1_full_4bit(dut):
    """Target 1 in full polarization at 4 bits with four beams, port ready one cycle in four."""
    await target1_beams(dut, 1100, FULL, 4)


@cocotb.test()
async def test_finding31_parallel_4bit(dut):
    """Finding 31: large build, parallel hand, 4 bits, four beams at full rate, no slot held past compute."""
    await target1_beams(dut, 1110, PARALLEL, 4)


@cocotb.test()
async def test_target1_parallel_4bit(dut):
    """Target 1 in parallel hand at 4 bits with four beams, port ready one cycle in four."""
    await target1_beams(dut, 1110, PARALLEL, 4)


@cocotb.test()
async def test_target1_full_8bit(dut):
    """Target 1 in full polarization at 8 bits with four beams, port ready one cycle in four."""
    await target1_beams(dut, 1120, FULL, 8)


@cocotb.test()
async def test_target1_parallel_8bit(dut):
    """Target 1 in parallel hand at 8 bits with four beams, port ready one cycle in four."""
    await target1_beams(dut, 1130, PARALLEL, 8)


# ----------------------------------------------------------------------------
# Target 3 with beams
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_target3_beams(dut):
    """Target 3 in parallel hand with four beams: stage enables low half the time, quiet operands."""
    build = current_build()
    config = whole_array(build, PARALLEL, 4, interval=2)
    env, session, banks = await loaded_session(dut, 1140, config, memory_pause=0.05, sink_pause=0.05)
    monitors = power_monitors(dut, build.num_eng)
    env.beam_ready_every(PORT_QUARTER)
    missing = (5, build.num_ant - 3)
    present = [a for a in range(build.num_ant) if a not in missing]
    spacing = FRAME_PERIOD // build.num_ant

    # Frames with two antennas missing close by the timeout, halfway to the next frame
    last_end = (len(present) - 1) * spacing + PAYLOAD_BEATS[4]
    session.close_timeout = (last_end + FRAME_PERIOD) // 2
    response = await env.regs.write_resp("CLOSE_TIMEOUT", session.close_timeout)
    assert response == RESP_OKAY, f"write of CLOSE_TIMEOUT answered {response} while stopped"
    begin = await session.start_checked() + 200
    count = TARGET3_PERIODS + 1
    for index, (t, group) in enumerate(frame_keys(402, count, 1)):
        session.frame(t, group, begin + index * FRAME_PERIOD, antennas=present, spacing=spacing)

    window_start = begin + FRAME_PERIOD + session.close_timeout - IDLE_LEAD
    window = TARGET3_PERIODS * FRAME_PERIOD
    await env.until(window_start)
    before = snapshot(monitors)
    await env.until(window_start + window)
    after = snapshot(monitors)
    await session.finish()
    found = []
    _, _, _, frames, _ = await check_beam_run(session, banks, label="target 3, parallel hand", errors=found)

    deltas = differences(before, after)
    load = TARGET3_PERIODS * rounds(build, PARALLEL) * CHANNELS * SAMPLES
    errors, lowest, toggles = target3_errors(deltas, window, load, log=env.log.info)
    errors += found
    env.log.info(f"TARGET 3 WITH BEAMS ({build.name}): lowest clock-enable low fraction {100 * lowest[0]:.2f}% "
                 f"(engine {lowest[1]}, {lowest[2]} stage), operand toggles in idle or flagged cycles {toggles}, "
                 f"{len(frames)} beam packets, antennas {missing[0]} and {missing[1]} missing")
    if len(frames) != count:
        errors.append(f"{len(frames)} beam packets expected, {count} frames sent")
    for text in errors:
        env.log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# ----------------------------------------------------------------------------
# One-block subarray
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_one_block_subarray(dut):
    """Subarray 0 of block 0 alone at full rate: passes outlast compute and hold slots, nothing dropped."""
    build = current_build()
    config = with_beams(array_config(build, [0b1], [0]), swap=1)
    env, session, banks = await loaded_session(dut, 1150, config, memory_pause=0.05, sink_pause=0.05)
    env.beam_ready_every(PORT_QUARTER)
    begin = await session.start_checked() + 200
    count = 4
    session.frames_at_rate(frame_keys(30, count, 1), begin)
    await session.finish()
    errors = []
    _, _, _, frames, values = await check_beam_run(
        session, banks, exact={"FRAME_DROPPED": 0}, label="one-block subarray", errors=errors)
    expect(errors, env, len(frames) == count, f"{len(frames)} beam packets expected, {count} frames sent")
    expect(errors, env, values["held_frames"] > 0,
           "no frame held its slot past compute, although a pass outlasts a one-block compute")
    env.log.info(f"one-block subarray ({build.name}): held_frames {values['held_frames']}, "
                 f"held_cycles {values['held_cycles']}")
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# ----------------------------------------------------------------------------
# Held beam port
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_held_port(dut):
    """Beam port held for four frames: two packets wait, two are dropped whole, the rest follow."""
    build = current_build()
    env, session, banks = await loaded_session(dut, 1160, whole_array(build), memory_pause=0.05,
                                               sink_pause=0.05)
    regs = env.regs
    await regs.write("IRQ_ENABLE", IRQ_BEAM_DROPPED)
    env.beam_ready_every(HELD)
    begin = await session.start_checked() + 200
    spacing = full_rate_spacing(build, 4)
    count = 5
    session.frames_at_rate(frame_keys(60, count, 1), begin)

    # The FIFO takes the packets of frames 0 and 1, so the passes of frames
    # 2 and 3 find no room. The port is freed halfway between frame 3's pass
    # start and frame 4's, which leaves frame 4 the whole FIFO.
    last_packet = (build.num_ant - 1) * spacing + PAYLOAD_BEATS[4] + 1
    release = begin + 3 * FRAME_PERIOD + last_packet + FRAME_PERIOD // 2
    await env.until(release)
    errors = []
    held_counts = await beam_counts(env)
    expect(errors, env, not env.beam_packets, f"{len(env.beam_packets)} beam packets taken from a held port")
    expect(errors, env, held_counts["BEAM_DROPPED"] == 2,
           f"BEAM_DROPPED {held_counts['BEAM_DROPPED']} with the port held over four frames, expected 2")
    irq = await regs.read("IRQ_STATUS")
    expect(errors, env, irq & IRQ_BEAM_DROPPED, f"IRQ_STATUS 0x{irq:x} without the BEAM_DROPPED cause")
    expect(errors, env, int(dut.irq.value) == 1, "irq low with the BEAM_DROPPED cause enabled")
    env.beam_ready_every(1)
    await session.finish()

    sequences = received_sequences(env)
    env.log.info(f"held port ({build.name}): sequence numbers received {sequences}, counters while held "
                 f"{held_counts}")
    expect(errors, env, sequences == [0, 1, 4], f"sequence numbers {sequences}, expected [0, 1, 4]")
    await check_beam_run(session, banks, dropped={2, 3}, exact={"FRAME_DROPPED": 0}, label="held port",
                         errors=errors)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# ----------------------------------------------------------------------------
# Finding 32
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_finding32_hold_recovery(dut):
    """Finding 32: one-block subarray, memory responses held, queued passes back to back at one beat in 8."""
    build = current_build()
    config = with_beams(array_config(build, [0b1], [0]), swap=1)
    env, session, banks = await loaded_session(dut, 1170, config, memory_pause=0.0, sink_pause=0.05)
    memory = env.memory
    env.beam_ready_every(PORT_EIGHTH)
    probe = QueueProbe(env)
    begin = await session.start_checked() + 200
    count = 8
    keys = frame_keys(80, count, 1)
    session.frames_at_rate(keys, begin)

    # Read data and write responses held from frame 1 to the middle of frame
    # 5. At n = 0 each frame needs the other half's record read out, so the
    # tokens of frames 2 to 4 wait and are then taken in quick succession.
    held = (memory.r_channel, memory.b_channel)
    await env.until(begin + FRAME_PERIOD)
    for channel in held:
        channel.pause = True
    await env.until(begin + 5 * FRAME_PERIOD + FRAME_PERIOD // 2)
    for channel in held:
        channel.pause = False
    released = env.cycle
    await session.finish()
    probe.close()

    dropped_keys = dropped_from_headers(env, keys, 0)
    errors = []
    _, _, seen, frames, values = await check_beam_run(session, banks, dropped_keys=dropped_keys,
                                                      label="finding 32", errors=errors)
    env.log.info(f"finding 32 ({build.name}): responses released at cycle {released}, deepest beam queue "
                 f"{probe.deepest} frames at cycle {probe.deepest_at}, TOKEN_HELD {seen['TOKEN_HELD']}, "
                 f"frames dropped at ingest {sorted(dropped_keys)}, held_frames {values['held_frames']}")
    expect(errors, env, probe.deepest >= 2,
           f"at most {probe.deepest} frames waited for a pass, the hold did not queue passes back to back")
    expect(errors, env, len(frames) == count - len(dropped_keys), f"{len(frames)} beam frames expected")
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# ----------------------------------------------------------------------------
# Reset in mid-pass
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_mid_pass(dut):
    """Reset while a pass runs and the FIFO holds beats, access in the first cycle after it, clean run."""
    build = current_build()
    env, session, banks = await loaded_session(dut, 1180, whole_array(build), sink_pause=0.05)
    regs = env.regs
    env.beam_ready_every(PORT_QUARTER)
    begin = await session.start_checked() + 200
    session.frames_at_rate(frame_keys(10, 2, 1), begin, period=0, spacing=0)

    monitor = env.dut.u_beam_monitor
    await wait_for(env, lambda: int(monitor.handoffs.value) > int(monitor.passes.value)
                   and int(dut.m_axis_beam_tvalid.value) == 1, 3 * FRAME_PERIOD, "a pass in progress", poll=4)
    await env.cycles(200)
    in_pass = monitor_values(dut)
    env.log.info(f"reset at cycle {env.cycle} with the beam monitor at {in_pass}")
    await env.assert_reset()
    await env.cycles(3)
    errors = await first_cycle_access(env)
    await env.wait_sweep()
    for text in env.check_port_rules():
        errors.append(text)

    # Beam registers and counters at their reset values
    expected = {"BEAM_CTRL": 0, "ACTIVE_BEAM_CTRL": 0, "BEAM_STATUS": SHADOW_BANK}
    for name, value in expected.items():
        seen = await regs.read(name)
        expect(errors, env, seen == value, f"{name} reads 0x{seen:x} after reset, expected 0x{value:x}")
    counts = await beam_counts(env)
    expect(errors, env, not any(counts.values()), f"beam counters after reset: {counts}")
    after = monitor_values(dut)
    expect(errors, env, after["handoffs"] == 0 and after["passes"] == 0, f"beam monitor after reset: {after}")
    expect(errors, env, int(dut.m_axis_beam_tvalid.value) == 0, "m_axis_beam_tvalid high after reset")
    baseline = len(env.beam_packets)

    # Clean run with a new weight set, sequence numbers from zero
    clean = BeamSession(env, whole_array(build), close_timeout=CLOSE_TIMEOUT[4])
    await clean.configure()
    clean_banks = WeightBanks(build)
    await clean_banks.load(env, 1, random_weights(env.rng, build))
    begin = await clean.start_checked() + 200
    clean.frames_at_rate(frame_keys(20, 2, 1), begin, period=0, spacing=0)
    await clean.finish()
    if baseline:
        errors.append(f"{baseline} beam packets on m_axis_beam between the reset and the next START")
    await check_beam_run(clean, clean_banks, loose=("TOKEN_HELD", "STOPPED_PKT"), label="after reset",
                         errors=errors)
    status = await regs.read("BEAM_STATUS")
    expect(errors, env, not status & (SHADOW_BUSY | BANK0_FRAMES | BANK1_FRAMES),
           f"after the clean run's stop: {beam_status_text(status)}")
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
