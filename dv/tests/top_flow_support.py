# ============================================================================
# top_flow_support.py : pattern registers, channel holds, power counters
# ============================================================================

import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from cocotb.triggers import Timer  # noqa: E402
from hx_packets import DEFS  # noqa: E402
from hx_regs import RESP_OKAY  # noqa: E402
from hx_tpg_model import REGISTERS as TPG_REGISTERS  # noqa: E402
from test_top import new_env  # noqa: E402

STAGES = ("lane", "operand", "multiply", "combine", "accumulate")
assert len(STAGES) == DEFS["HX_NUM_STAGES"]


# ----------------------------------------------------------------------------
# Power-on
# ----------------------------------------------------------------------------
async def powered_env(dut, offset, **options):
    """new_env after a falling edge on rst_n.

    Flops and inputs start random, and when rst_n starts at 0 the first reset
    has no falling edge, so the reset synchronizer is not asserted before the
    first clock edge and its checker stops the simulation. rst_n is therefore
    driven high and then low, a nanosecond each, before the clock starts.
    """
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    return await new_env(dut, offset, **options)


# ----------------------------------------------------------------------------
# Registers outside the testbench's table
# ----------------------------------------------------------------------------
async def write_register(env, address, value):
    response = await env.regs.master.write(address, (value & 0xFFFF_FFFF).to_bytes(4, "little"))
    return int(response.resp)


async def read_register(env, address):
    response = await env.regs.master.read(address, 4)
    return int.from_bytes(response.data, "little"), int(response.resp)


async def write_tpg(env, settings):
    """Write the pattern settings while stopped and read every one back."""
    values = settings.register_values(env.build.num_ant)
    for name, value in values.items():
        response = await write_register(env, TPG_REGISTERS[name], value)
        assert response == RESP_OKAY, f"write of {name} answered {response} while stopped"
    for name, value in values.items():
        seen, response = await read_register(env, TPG_REGISTERS[name])
        assert response == RESP_OKAY and seen == value, f"{name} reads 0x{seen:x} ({response}), wrote 0x{value:x}"


async def read_event(env, name):
    return await env.regs.read(f"COUNT[{DEFS['HX_EV_' + name]}]")


# ----------------------------------------------------------------------------
# Memory channel holds
# ----------------------------------------------------------------------------
async def hold_channels(env, channels, held, free, until):
    """Hold the channels' ready low for held cycles, then free for free cycles, until a cycle.

    The memory's random backpressure must be off, because its redraw would
    overwrite the pause flags.
    """
    assert not env.memory.fraction, "random memory backpressure would undo the hold"
    try:
        while env.cycle < until:
            for channel in channels:
                channel.pause = True
            await env.cycles(max(1, min(held, until - env.cycle)))
            for channel in channels:
                channel.pause = False
            if env.cycle >= until:
                break
            await env.cycles(max(1, min(free, until - env.cycle)))
    finally:
        for channel in channels:
            channel.pause = False


async def hold_responses(env, begin, end):
    """Hold every write response from cycle begin to cycle end."""
    await env.until(begin)
    env.memory.hold_responses = True
    await env.until(end)
    env.memory.hold_responses = False


# ----------------------------------------------------------------------------
# Power monitor of every engine
# ----------------------------------------------------------------------------
MONITOR_COUNTERS = ("cycles",) + tuple(f"{stage}_on" for stage in STAGES) + ("quiet_toggles",)


def power_monitors(dut, engines):
    """Handles of the monitor bound into each engine; a missing one fails the test."""
    monitors = []
    for engine in range(engines):
        try:
            monitor = dut.g_engine[engine].engine.power_monitor
            for name in MONITOR_COUNTERS:
                getattr(monitor, name)
        except (AttributeError, IndexError, KeyError) as error:
            raise AssertionError(
                f"power monitor of engine {engine} not found "
                f"(g_engine[{engine}].engine.power_monitor): {error}") from error
        monitors.append(monitor)
    return monitors


def snapshot(monitors):
    return [{name: int(getattr(monitor, name).value) for name in MONITOR_COUNTERS} for monitor in monitors]


def differences(before, after):
    return [{name: (b[name] - a[name]) & 0xFFFF_FFFF for name in MONITOR_COUNTERS}
            for a, b in zip(before, after)]


# ----------------------------------------------------------------------------
# Target 1 judgement
# ----------------------------------------------------------------------------
def target1_errors(env, counts, sent, figures, target):
    """Failures of target 1: a frame dropped, late or timed out, a frame not
    accepted, s_axis_tready low, or an engine's busy figure more than 3 points
    from the computed load."""
    errors = []
    if counts["FRAME_DROPPED"] or counts["LATE"] or counts["FRAME_TIMEOUT"]:
        errors.append(f"FRAME_DROPPED {counts['FRAME_DROPPED']}, LATE {counts['LATE']}, "
                      f"FRAME_TIMEOUT {counts['FRAME_TIMEOUT']}, all must be 0")
    if counts["FRAME_ACCEPTED"] != sent:
        errors.append(f"FRAME_ACCEPTED {counts['FRAME_ACCEPTED']}, sent {sent}")
    if env.tready_low:
        errors.append(f"s_axis_tready low in {env.tready_low} cycles")
    for engine, figure in enumerate(figures):
        if abs(figure - target) > 3.0:
            errors.append(f"engine {engine} busy {figure:.2f}%, load {target:.1f}%")
    return errors


# ----------------------------------------------------------------------------
# Target 3 judgement
# ----------------------------------------------------------------------------
def target3_errors(deltas, window, load, log=None):
    """Failures of target 3 over a window of monitor differences, with the
    lowest enable-low fraction (fraction, engine, stage) and the operand
    toggles. Every stage enable must be low in at least half the window and
    high once per sample, and no operand may toggle in an idle or flagged
    cycle. log, when given, takes one line per engine and stage."""
    errors = []
    lowest = None
    toggles = 0
    for engine, delta in enumerate(deltas):
        if delta["cycles"] != window:
            errors.append(f"engine {engine}: monitor counted {delta['cycles']} cycles in a window of {window}")
        toggles += delta["quiet_toggles"]
        for stage in STAGES:
            on = delta[f"{stage}_on"]
            low = 1.0 - on / window
            if lowest is None or low < lowest[0]:
                lowest = (low, engine, stage)
            if log is not None:
                log(f"engine {engine} {stage:10s} enable high {on} of {window} cycles, low {100 * low:.2f}%")
            if low < 0.5:
                errors.append(f"engine {engine} {stage}: enable low in {100 * low:.2f}% of cycles, target 50%")
            if on != load:
                errors.append(f"engine {engine} {stage}: enable high in {on} cycles, one per sample gives {load}")
    if toggles:
        errors.append(f"{toggles} operand toggles in idle or flagged cycles, target 0")
    return errors, lowest, toggles
