# ============================================================================
# test_top_readout_clear.py : count clears queued behind a frame command
# ============================================================================

import sys
import warnings
from pathlib import Path

import cocotb

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from hx_packets import BEAT_BYTES, DEFS, parse_output_header  # noqa: E402
from hx_top_config import PARALLEL  # noqa: E402
from subarray_support import ArraySession, array_config, check_array, current_build, mask_of  # noqa: E402
from top_flow_support import powered_env  # noqa: E402

TIMEOUT_S = 1200

SUITES = [
    {"name": "subarray_large_queued_count_clear", "toplevel": "hx_xeng",
     "filelists": ["rtl/hx_xeng_large.f"], "checkers": True, "timeout_s": TIMEOUT_S,
     "units": ["hx_xeng"]},
    {"name": "subarray_small_queued_count_clear", "toplevel": "hx_xeng",
     "filelists": ["rtl/hx_xeng_small.f"], "checkers": True, "timeout_s": TIMEOUT_S,
     "units": ["hx_xeng"]},
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "subarray_large_queued_count_clear":  96,
    "subarray_small_queued_count_clear":  56,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

warnings.filterwarnings("ignore", category=DeprecationWarning)

INDEX_PERIOD  = 12_288
READ_LATENCY  = (12, 12)
WRITE_DELAY   = (4, 4)
GROUPS        = 3
OFFSETS       = range(40, 12, -1)
PACKET_BEATS  = 1 + DEFS["HX_PAYLOAD4_BEATS"]
LOWER_PAIR    = mask_of((0, 1))
UPPER_PAIR    = mask_of((2, 3))
ENABLED       = (1 << (4 * DEFS["HX_ANT_PER_BLOCK"])) - 1
DATA          = DEFS["HX_OUT_TYPE_DATA"]
WEIGHT        = DEFS["HX_OUT_TYPE_WEIGHT"]


# ----------------------------------------------------------------------------
# Header log
# ----------------------------------------------------------------------------
class HeaderLog:
    """Edge and fields of every header beat taken from m_axis.

    The hook takes over the step of the env's output sink.
    """

    def __init__(self, sink):
        self.entries = []
        original_step = sink.step

        def step(cycle, active):
            between = not sink.frame
            original_step(cycle, active)
            if between and sink.frame:
                value = int.from_bytes(sink.frame[:BEAT_BYTES], "little")
                self.entries.append((cycle + 1, parse_output_header(value)))

        sink.step = step

    def find(self, sub, index, group, kind):
        for cycle, fields in self.entries:
            if (fields["subarray"], fields["index"], fields["group"], fields["type"]) == (sub, index, group, kind):
                return cycle, fields
        return None, None

    async def wait(self, env, sub, index, group, kind, limit):
        begin = env.cycle
        while True:
            cycle, fields = self.find(sub, index, group, kind)
            if cycle is not None:
                return cycle, fields
            assert env.cycle - begin <= limit, (
                f"no header of subarray {sub}, index {index}, group {group}, type {kind} within {limit} cycles")
            await env.cycles(4)


# ----------------------------------------------------------------------------
# Clear queued behind a frame command
# ----------------------------------------------------------------------------
def send_index(session, t, at, last):
    """Groups 0 and 1 with group 0's last antenna after group 1, so both tokens leave together."""
    antennas = range(last)
    first = session.frame(t, 0, at, antennas=antennas)
    session.frame(t, 1, at)
    session.frame(t, 0, at, antennas=[last], data=first)
    return session.frame(t, 2, at, antennas=antennas)


@cocotb.test()
async def test_queued_count_clear(dut):
    """Last beat of group 2 40 to 13 cycles before the weight header of subarray 2, group 0, of t - 1."""
    build = current_build()

    # Only the antennas of blocks 0 to 3 are enabled, so both builds take the same packets per frame
    env = await powered_env(dut, 960, memory_pause=0.0, sink_pause=0.0)
    env.memory.latency_range = READ_LATENCY
    env.memory.delay_range = WRITE_DELAY
    config = array_config(build, [0, LOWER_PAIR, UPPER_PAIR], [0, 0, 0], mode=PARALLEL, groups=GROUPS,
                          enable=ENABLED)
    session = ArraySession(env, config, quorum=0)
    await session.configure()
    headers = HeaderLog(env.sink)
    begin = await session.start_checked() + 200
    last = ENABLED.bit_length() - 1

    # The engine is still on groups 0 and 1 when group 2's token arrives, so
    # hx_dump holds that frame command for thousands of cycles and serves no
    # information request. The last packet of group 2 is placed against the
    # data header of subarray 2, group 0, whose weight header follows its
    # payload at once. Index 0 has no readout to meet.
    planned = [None] + list(OFFSETS)
    for t, offset in enumerate(planned):
        at = begin + t * INDEX_PERIOD
        second = send_index(session, t, at, last)
        if offset is None:
            session.frame(t, 2, at, antennas=[last], data=second)
            continue
        cycle, fields = await headers.wait(env, 2, t - 1, 0, DATA, 2 * INDEX_PERIOD)
        weight_at = cycle + 1 + fields["beats"]
        session.frame(t, 2, weight_at - offset - PACKET_BEATS, antennas=[last], data=second)

    await session.finish()

    # Packets, counters and the accesses of every burst against the model
    await check_array(session)

    # Placement of every last beat, and how long group 1's weight header waited
    errors = []
    for t, offset in enumerate(planned):
        if offset is None:
            continue
        end = max(p.end for p in session.packets if p.t == t and p.group == 2)
        weight_0, _ = headers.find(2, t - 1, 0, WEIGHT)
        data_1, fields = headers.find(2, t - 1, 1, DATA)
        weight_1, _ = headers.find(2, t - 1, 1, WEIGHT)
        landed = weight_0 - end
        held = weight_1 - data_1 - 1 - fields["beats"]
        env.log.info(f"t = {t}: last beat of group 2 {landed} cycles before the weight header of group 0, "
                     f"weight header of group 1 held {held} cycles")
        if landed != offset:
            errors.append(f"t = {t}: last beat of group 2 {landed} cycles before the weight header, planned {offset}")
    assert not errors, "; ".join(errors)
