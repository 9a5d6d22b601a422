# ============================================================================
# test_top_subarray_cover.py : subarray holds that no other test reaches
# ============================================================================
"""Top-level subarray holds that no other test reaches.

In the first test a split gives the upper blocks to an empty subarray while
the records of both halves are still in READOUT behind a held output port.
The new subarray meets a record in each half, so its token waits, and it
must take half 0, the half that frees first. In the second a commit moves a
block between two running subarrays, and the subarray that gains it waits
for the record of the other that still holds it. Every packet is compared
with the transaction model.
"""

import sys
import warnings
from pathlib import Path

import cocotb

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from hx_packets import DEFS  # noqa: E402
from subarray_support import (  # noqa: E402
    READOUT, array_session, check_array, current_build, expect, lower_upper, record_states, wait_event,
)
from test_top import frame_keys, run_keys  # noqa: E402

TIMEOUT_S = 1200
FREE = DEFS["HX_REGION_FREE"]

SUITES = [
    {"name": "subarray_large_cover", "toplevel": "hx_xeng",
     "filelists": ["rtl/hx_xeng_large.f"], "checkers": True, "timeout_s": TIMEOUT_S,
     "units": ["hx_xeng"]},
    {"name": "subarray_small_cover", "toplevel": "hx_xeng", "filelists": ["rtl/hx_xeng_small.f"],
     "checkers": True, "timeout_s": TIMEOUT_S, "units": ["hx_xeng"]},
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "subarray_large_cover":  40,
    "subarray_small_cover":  21,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

warnings.filterwarnings("ignore", category=DeprecationWarning)

FRAME_SPACING = 6_144
COMMIT_AT = FRAME_SPACING + FRAME_SPACING // 2
HOLD_MARGIN = 2_048


@cocotb.test()
async def test_split_held_both_halves(dut):
    """Every block at n = 0 split at t_c = 4 while the records of t = 2 and 3 are held in READOUT."""
    build = current_build()
    lower, upper = lower_upper(build)
    env, session = await array_session(dut, 900, [build.all_blocks], [0], sink_pause=0.0)
    env.sink.hold(True)
    begin = await session.start_checked() + 200
    await run_keys(session, frame_keys(2, 3, 1), begin, FRAME_SPACING)

    # t = 3 has opened and t = 4 has not, so t_c = 4
    split = session.config.copy(blocks=(lower, upper, 0, 0))
    await session.commit(split, at=begin + COMMIT_AT, subarrays=0b0011)

    # Token of t = 4 waits: subarray 0 for its own record in half 0, and
    # subarray 1 for the records of every block in both halves.
    # The record of t = 3 may still be CLOSING.
    await wait_event(env, "TOKEN_HELD", 1, 5 * FRAME_SPACING)
    await env.cycles(HOLD_MARGIN)
    states = await record_states(env)
    waiting = await env.read_counts()
    env.sink.hold(False)
    errors = []
    expect(errors, env, states[0] == READOUT and states[1] != FREE,
           f"record of t = 2 not in READOUT or record of t = 3 FREE on the held port: {states}")
    expect(errors, env, not any(states[2:]), f"a record of subarray 1 to 3 opened under the hold: {states}")
    expect(errors, env, waiting["TOKEN_HELD"] == 1, f"TOKEN_HELD {waiting['TOKEN_HELD']} under the hold, 1 expected")
    env.log.info(f"record states with the output held: {states}, counters {waiting}")

    await session.finish()
    ingest, integration, seen = await check_array(session, exact={"FRAME_DROPPED": 0})
    assert [(c.outcome, c.t_c) for c in ingest.commits] == [("done", 4)], [(c.outcome, c.t_c) for c in ingest.commits]
    shapes = [(r.sub, r.index, r.half, r.blocks) for r in integration.integrations()]
    planned = [(0, 2, 0, build.all_blocks), (0, 3, 1, build.all_blocks), (0, 4, 0, lower), (1, 4, 0, upper)]
    assert shapes == planned, f"model records {shapes}, planned {planned}"
    expect(errors, env, seen["TOKEN_HELD"] == 1, f"TOKEN_HELD {seen['TOKEN_HELD']}, 1 expected")
    assert not errors, "; ".join(errors)


@cocotb.test()
async def test_block_moved_held(dut):
    """A block moved from subarray 1 at n = 1 to subarray 0 at n = 0 waits for the record it leaves."""
    build = current_build()
    lower, upper = lower_upper(build)
    moved = upper & -upper
    env, session = await array_session(dut, 910, [lower, upper], [0, 1], sink_pause=0.0)
    begin = await session.start_checked() + 200
    await run_keys(session, frame_keys(2, 3, 1), begin, FRAME_SPACING)

    # Subarray 0 opens in half 0 at t_c = 4, where subarray 1's record of t = 2
    # and 3, closed by the same token, still holds the moved block
    shifted = session.config.copy(blocks=(lower | moved, upper & ~moved, 0, 0))
    await session.commit(shifted, at=begin + COMMIT_AT, subarrays=0b0011)
    await session.finish()
    ingest, integration, seen = await check_array(session, exact={"FRAME_DROPPED": 0})
    assert [(c.outcome, c.t_c) for c in ingest.commits] == [("done", 4)], [(c.outcome, c.t_c) for c in ingest.commits]
    shapes = sorted((r.sub, r.index, r.half, r.blocks) for r in integration.integrations())
    planned = [(0, 2, 0, lower), (0, 3, 1, lower), (0, 4, 0, lower | moved), (1, 1, 0, upper),
               (1, 2, 1, upper & ~moved)]
    assert shapes == planned, f"model records {shapes}, planned {planned}"
    assert seen["TOKEN_HELD"] == 1, f"TOKEN_HELD {seen['TOKEN_HELD']}, the token of t = 4 must wait once"
