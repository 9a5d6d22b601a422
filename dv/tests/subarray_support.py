# ============================================================================
# subarray_support.py : subarray session, memory hooks and checks
# ============================================================================

import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
for folder in ("model", "tb", "tests"):
    if str(DV / folder) not in sys.path:
        sys.path.insert(0, str(DV / folder))

from hx_model import CELLS, CHANNELS, ERROR_EVENTS, WORD_BYTES, Build, Config, run_model  # noqa: E402
from hx_packets import DEFS  # noqa: E402
from hx_regs import RESP_OKAY, record_states as decode_record_states  # noqa: E402
from hx_top_config import STATUS_COMMIT_REFUSED, STATUS_CONFIG_ERROR, ConfigSession  # noqa: E402
from test_top import Session, build_name, check_all  # noqa: E402
from top_flow_support import powered_env, read_event  # noqa: E402

SUBARRAYS    = DEFS["HX_NUM_SUB"]
READOUT      = DEFS["HX_REGION_READOUT"]
UNIT_BYTES   = CHANNELS * CELLS * WORD_BYTES
LONG_TIMEOUT = 40_000
ID_RMW       = DEFS["HX_AXI_ID_RMW"]
ID_READOUT   = DEFS["HX_AXI_ID_READOUT"]


# ----------------------------------------------------------------------------
# Configuration
# ----------------------------------------------------------------------------
def current_build():
    return Build(build_name())


def mask_of(blocks):
    value = 0
    for block in blocks:
        value |= 1 << block
    return value


def lower_upper(build):
    lower = mask_of(range(build.num_blocks // 2))
    return lower, build.all_blocks & ~lower


def array_config(build, masks, intervals, mode=DEFS["HX_MODE_FULL"], groups=1, enable=None):
    """Model configuration from per-subarray masks and intervals, missing ones empty."""
    masks = tuple(masks) + (0,) * (SUBARRAYS - len(masks))
    intervals = tuple(intervals) + (0,) * (SUBARRAYS - len(intervals))
    return Config(mode=mode, bits=4, interval=intervals[0], groups=groups,
                  enable=build.all_antennas if enable is None else enable,
                  blocks=masks, intervals=intervals[1:])


# ----------------------------------------------------------------------------
# Registers
# ----------------------------------------------------------------------------
async def record_states(env):
    return decode_record_states(await env.regs.read("RECORD_STATE"))


async def active_subs(env):
    return [await env.regs.read(f"ACTIVE_SUB[{sub}]") for sub in range(SUBARRAYS)]


async def wait_event(env, name, count, limit, poll=128):
    """Wait until an event counter reaches count, failing after limit cycles."""
    begin = env.cycle
    while await read_event(env, name) < count:
        assert env.cycle - begin <= limit, f"{name} below {count} after {limit} cycles"
        await env.cycles(poll)
    return env.cycle


# ----------------------------------------------------------------------------
# Memory hooks
# ----------------------------------------------------------------------------
class HeldReads:
    """Memory hooks: readout read data (ID 1) held while held is set, and an address log.

    Read data of ID 0 passes held ID 1 bursts, which AXI allows between IDs.
    The hook takes over the memory's read driver and traffic count of one env.
    """

    def __init__(self, env):
        self.env = env
        self.memory = env.memory
        self.held = False
        self.log = []
        memory = self.memory
        original_add = memory.traffic.add
        original_drive = memory._drive_read

        def add(direction, ident, address, length):
            self.log.append((direction, int(ident), int(address), int(length), env.cycle))
            original_add(direction, ident, address, length)

        def drive(cycle):
            if self.held and not (memory.rvalid.value and not memory.r_taken):
                pending = memory.pending
                if pending and pending[0][4] == 0 and pending[0][1] == ID_READOUT:
                    for place, entry in enumerate(pending):
                        if entry[1] != ID_READOUT:
                            del pending[place]
                            pending.appendleft(entry)
                            break
                    else:
                        memory.rvalid.set(0)
                        return
            original_drive(cycle)

        memory.traffic.add = add
        memory._drive_read = drive


class OnceError:
    """Error code for the first response or beat of one direction and ID inside span."""

    def __init__(self, direction, ident, span, code=2):
        self.direction = direction
        self.ident = ident
        self.span = span
        self.code = code
        self.used = False
        self.address = None

    def matches(self, direction, ident, address, region, ordinal):
        if self.used or direction != self.direction or ident != self.ident:
            return False
        if not self.span[0] <= address < self.span[1]:
            return False
        self.used = True
        self.address = address
        return True


def tile_span(build, base, mode, group, tile):
    start = build.word_address(base, build.tiles[mode], group, tile, 0, 0, 0)
    return start, start + UNIT_BYTES


def credit_traffic(log, build, bases, config):
    """Bytes per (subarray, half) and kind from the address log, by tile owner."""
    total_tiles = build.tiles[config.mode]
    owner = {}
    for sub, mask in enumerate(config.masks(build)):
        for tile in build.member_tiles(config.mode, mask):
            owner[tile] = sub
    credit = {}
    stray = []
    for direction, ident, address, length, _ in log:
        half = None
        for index, base in enumerate(bases):
            if base <= address < base + config.groups * total_tiles * UNIT_BYTES:
                half = index
        if half is None:
            stray.append((direction, ident, hex(address)))
            continue
        tile = ((address - bases[half]) // UNIT_BYTES) % total_tiles
        sub = owner.get(tile)
        if sub is None:
            stray.append((direction, ident, hex(address), "skipped tile"))
            continue
        kind = 2 if direction == "write" else (0 if ident == ID_RMW else 1)
        credit.setdefault((sub, half), [0, 0, 0])[kind] += length
    return credit, stray


def traffic_by_half(integration):
    """Model bytes per (subarray, half): RMW reads, readout reads, writes."""
    traffic = {}
    for record in integration.integrations():
        entry = traffic.setdefault((record.sub, record.half), [0, 0, 0])
        for kind, value in enumerate(integration.record_traffic(record)):
            entry[kind] += value
    return traffic


# ----------------------------------------------------------------------------
# Session
# ----------------------------------------------------------------------------
class ArraySession(ConfigSession):
    """Session that writes every SUB_CONFIG with its shadow values.

    Frames take random 4-bit samples as in the release session, and every
    record closed by an earlier token is taken as FREE at the next token.
    """

    frame = Session.frame

    def __init__(self, env, config, close_timeout=24_576, quorum=1, ahead_limit=4):
        super().__init__(env, config, close_timeout=close_timeout, quorum=quorum, ahead_limit=ahead_limit,
                         settled=True)
        self.pokes = []
        self.record_errors = []

    async def write_shadow(self, config):
        regs = self.env.regs
        await regs.write("CONFIG", config.register())
        await regs.write("ANT_ENABLE_LO", config.enable & 0xFFFF_FFFF)
        if self.env.build.num_ant > 32:
            await regs.write("ANT_ENABLE_HI", config.enable >> 32)
        for sub in range(SUBARRAYS):
            response = await regs.write_resp(f"SUB_CONFIG[{sub}]", config.sub_register(self.env.build, sub))
            assert response == RESP_OKAY, f"write of SUB_CONFIG[{sub}] answered {response}"

    async def configure(self):
        """Static registers, then every shadow register, each read back."""
        env = self.env
        regs = env.regs
        env.ranges.clear()
        env.ranges.update(env.region_ranges(self.config))
        static = [("REGION0_BASE", env.bases[0]), ("REGION1_BASE", env.bases[1]),
                  ("CLOSE_TIMEOUT", self.close_timeout), ("WINDOW", self.ahead_limit | (self.quorum << 8))]
        for name, value in static:
            response = await regs.write_resp(name, value)
            assert response == RESP_OKAY, f"write of {name} answered {response}"
            seen = await regs.read(name)
            assert seen == value, f"{name} reads 0x{seen:x}, wrote 0x{value:x}"
        env.close_timeout = self.close_timeout
        env.ahead_limit = self.ahead_limit
        env.quorum = self.quorum
        await self.write_shadow(self.config)
        for sub in range(SUBARRAYS):
            seen = await regs.read(f"SUB_CONFIG[{sub}]")
            wrote = self.config.sub_register(env.build, sub)
            assert seen == wrote, f"SUB_CONFIG[{sub}] reads 0x{seen:x}, wrote 0x{wrote:x}"
        seen = await regs.read("CONFIG")
        assert seen == self.config.register(), f"CONFIG reads 0x{seen:x}, wrote 0x{self.config.register():x}"

    async def start(self, config=None):
        if config is not None:
            await self.write_shadow(config)
        return await super().start(config)

    async def start_checked(self, config=None):
        cycle = await self.start(config)
        status = await self.env.regs.read("STATUS")
        assert status & 0x3 == 1 and not status & (STATUS_CONFIG_ERROR | STATUS_COMMIT_REFUSED), (
            f"START refused or not running, STATUS 0x{status:x}")
        return cycle

    async def finish(self, stop=True, limit=400_000):
        await super().finish(stop, limit)

    def model(self, dropped_keys=(), pokes=()):
        """Ingest and records, with ERROR on the records that record_errors names.

        The model places an ID 0 error by its ordinal in the half, which two
        subarrays in one half interleave. A test that plants such an error
        therefore names its record as (subarray, half, n-th record there).
        """
        if not self.record_errors:
            return super().model(dropped_keys, self.pokes)
        ingest, integration = run_model(self.env.build, self.packets, self.controls, self.close_timeout,
                                        self.ahead_limit, self.quorum, dropped_keys, self.pokes,
                                        self.env.cycle, settled=True)
        for kind, _, _ in self.memory_errors():
            integration.error_counts[ERROR_EVENTS[kind]] += 1
        for sub, half, nth in self.record_errors:
            chosen = [r for r in integration.records if r.sub == sub and r.half == half]
            assert len(chosen) > nth, f"no record {nth} of subarray {sub} in half {half}"
            chosen[nth].error_from = 0
        return ingest, integration


async def array_session(dut, offset, masks, intervals, mode=DEFS["HX_MODE_FULL"], groups=1,
                        close_timeout=LONG_TIMEOUT, **env_args):
    env = await powered_env(dut, offset, **env_args)
    config = array_config(env.build, masks, intervals, mode=mode, groups=groups)
    session = ArraySession(env, config, close_timeout=close_timeout)
    await session.configure()
    return env, session


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def describe(record):
    return (f"subarray {record.sub} half {record.half} index {record.index} n {record.config.interval} "
            f"blocks 0x{record.blocks:02x} frames {[g.frames for g in record.groups]}")


async def check_array(session, dropped_keys=(), loose=("TOKEN_HELD",), exact=None):
    """Outputs, counters, SUB_SENT and record traffic against the model, then the record states.

    exact gives counter values that the test itself requires, in place of
    the model's.
    """
    env = session.env
    exact = exact or {}
    ingest, integration, seen = await check_all(session, dropped_keys, loose=tuple(loose) + tuple(exact))
    errors = [f"COUNT {name}: {seen[name]}, expected {value}" for name, value in exact.items()
              if seen[name] != value]
    states = await record_states(env)
    if any(states):
        errors.append(f"RECORD_STATE {states} after the stop, every record must be FREE")
    for text in errors:
        env.log.error(text)
    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"
    env.log.info(f"cycle {env.cycle}: {len(integration.records)} records, {len(env.sink.packets)} packets exact: "
                 + "; ".join(describe(r) for r in integration.integrations()))
    return ingest, integration, seen


def dropped_from_headers(env, keys, sub, interval=0):
    """Keys whose frame no header of subarray sub (at interval 0 and one key per index) shows."""
    shown = set()
    for packet in env.sink.packets:
        fields = packet.header
        if packet.is_data and fields["subarray"] == sub and fields["frames"]:
            shown.add((fields["start_t"], fields["group"]))
    assert interval == 0
    return {key for key in keys if key not in shown}


def expect(errors, env, condition, text):
    if not condition:
        env.log.error(text)
        errors.append(text)
