# ============================================================================
# test_hx_compute.py : scheduler, operand network and engines against NumPy
# ============================================================================
"""Subsystem tests of hx_tsched, hx_opnet and hx_tile.

The frames are written into hx_ftbuf through its ingest port. Expected cell
sums come from NumPy einsum over the unflagged samples of each frame, with the
Walsh signs taken from a Sylvester Hadamard matrix.
"""

import random
import re
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge, SimTimeoutError, with_timeout
from unit_ports import NamedPorts

ROOT = Path(__file__).resolve().parent.parent.parent


# ----------------------------------------------------------------------------
# Suites
# ----------------------------------------------------------------------------
def _suite_sources():
    sources = [
        "rtl/hx_clock_gate.v",
        "rtl/hx_fifo.v",
        "rtl/hx_ram_macro.v",
        "rtl/hx_ram_sp.v",
        "rtl/hx_ftbuf.v",
        "rtl/hx_tsched_tiles.v",
        "rtl/hx_tsched.v",
        "rtl/hx_opnet_walsh.v",
        "rtl/hx_opnet.v",
        "rtl/hx_reset_copy.v",
        "rtl/hx_tile_cell.v",
        "rtl/hx_tile_drain.v",
        "rtl/hx_tile.v",
        "dv/tests/hx_compute_harness.v",
    ]
    # Checkers not yet in the common list are compiled with the suite
    listed = set()
    checker_list = ROOT / "dv" / "checkers.f"
    if checker_list.exists():
        for line in checker_list.read_text().splitlines():
            text = line.split("//", 1)[0].split("#", 1)[0].strip()
            if text:
                listed.add(text)
    for checker in (
        "dv/checkers/hx_ftbuf_checker.sv",
        "dv/checkers/hx_ingest_checker.sv",
        "dv/checkers/hx_input_binds.sv",
        "dv/checkers/hx_tile_checker.sv",
        "dv/checkers/hx_tile_binds.sv",
        "dv/checkers/hx_compute_checker.sv",
        "dv/checkers/hx_compute_binds.sv",
    ):
        if checker not in listed:
            sources.append(checker)
    return sources


SUITES = [
    {
        "name": f"hx_compute_{build.lower()}",
        "toplevel": "hx_compute_harness",
        "sources": _suite_sources(),
        "includes": ["rtl"],
        "defines": {f"HX_BUILD_{build}": 1},
        "parameters": {},
        "checkers": True,
        "timeout_s": 3600 if build == "LARGE" else 2400,
        "units": ["hx_tsched", "hx_opnet"],
    }
    for build in ("LARGE", "SMALL")
]

# Measured CPU seconds per suite, which order the runner's work
COST_S = {
    "hx_compute_large": 437,
    "hx_compute_small": 141,
}
for suite in SUITES:
    if suite["name"] in COST_S:
        suite["cost_s"] = COST_S[suite["name"]]

# The large model is built at -O1 although its limit asks for -O2, because
# the -O2 compile costs more CPU time than the faster run gives back
# (Verification, section 8.5)
for suite in SUITES:
    if suite["name"] == "hx_compute_large":
        suite["opt"] = "-O1"


# ----------------------------------------------------------------------------
# Specification constants
# ----------------------------------------------------------------------------
def _read_defines():
    values = {}
    pattern = re.compile(r"^`define\s+(HX_\w+)\s+(\d+)\s*$")
    for line in (ROOT / "rtl" / "hx_defs.vh").read_text().splitlines():
        match = pattern.match(line.strip())
        if match:
            values[match.group(1)] = int(match.group(2))
    return values


DEFS = _read_defines()
CHANNELS = DEFS["HX_CH_PER_FRAME"]
TIMES = DEFS["HX_TIMES_PER_FRAME"]
CHUNKS = DEFS["HX_CHUNKS_PER_CH"]
DIM = DEFS["HX_TILE_DIM"]
STAGES = DEFS["HX_NUM_STAGES"]
LANE_STAGE = DEFS["HX_STAGE_LANE"]
LTA_W = DEFS["HX_LTA_W"]
CELL_W = DEFS["HX_CELL_IDX_W"]
UTAG_W = DEFS["HX_UTAG_W"]
CFG_GROUPS_LSB = DEFS["HX_CFG_GROUPS_LSB"]
CFG_MODE_LSB = DEFS["HX_CFG_MODE_LSB"]
CFG_WIDTH_LSB = DEFS["HX_CFG_WIDTH_LSB"]
PASSES_8BIT = DEFS["HX_PASSES_8BIT"]
CHUNKS8 = DEFS["HX_CHUNKS8_PER_CH"]
READ_ANTS = DEFS["HX_READ_ANTS"]
SLOTS = DEFS["HX_NUM_SLOTS"]
WORD_W = DEFS["HX_FTBUF_WORD_W"]
TAG_FIELDS = {
    "ch": (DEFS["HX_UTAG_CH_LSB"], DEFS["HX_CH_W"]),
    "tile": (DEFS["HX_UTAG_TILE_LSB"], DEFS["HX_TILE_W"]),
    "group": (DEFS["HX_UTAG_GROUP_LSB"], DEFS["HX_GROUP_W"]),
    "region": (DEFS["HX_UTAG_REGION_LSB"], 1),
    "first": (DEFS["HX_UTAG_FIRST_LSB"], 1),
    "frame_last": (DEFS["HX_UTAG_FRAME_LAST_LSB"], 1),
    "mode": (DEFS["HX_UTAG_MODE_LSB"], 1),
    "sub": (DEFS["HX_UTAG_SUB_LSB"], DEFS["HX_SUB_W"]),
}
NUM_SUB = DEFS["HX_NUM_SUB"]
WALSH_ENABLE_LSB = DEFS["HX_WALSH_ENABLE_LSB"]
WALSH_STEP_LSB = DEFS["HX_WALSH_STEP_LSB"]
WALSH_BLANK_LSB = DEFS["HX_WALSH_BLANK_LSB"]
WALSH_OFFSET_LSB = DEFS["HX_WALSH_OFFSET_LSB"]
WALSH_INDEX_W = DEFS["HX_WALSH_INDEX_W"]
WALSH_STEPS = DEFS["HX_WALSH_STEPS"]
PHASE_MOD = 1 << DEFS["HX_WALSH_PHASE_W"]
MASK_BITS = DEFS["HX_SUB_MASKS_W"] // NUM_SUB
BEAM_ENABLE_LSB = DEFS["HX_BEAM_ENABLE_LSB"]
BEAM_SHIFT_LSB = DEFS["HX_BEAM_SHIFT_LSB"]
BEAM_SHIFT_W = DEFS["HX_BEAM_SHIFT_W"]
BEAM_BANK_LSB = DEFS["HX_BEAM_BANK_LSB"]
NUM_BEAMS = DEFS["HX_NUM_BEAMS"]
FULL, PARALLEL = 0, 1
CLOCK_NS = 2
# At full drain rate the head sees 2 cells more than HX_DRAIN_TAIL when the
# hold pass comes up (the hold lead plus the flag and output register), so it
# holds for 2 cycles per unit (datasheet, head flow control).
HOLD_SLACK = 2


def tile_table(num_ant, mode):
    """(row signals, column signals) of every tile, in memory tile order."""
    tiles = []
    if mode == FULL:
        blocks = 2 * num_ant // DIM
        for rb in range(blocks):
            for cb in range(rb, blocks):
                tiles.append(([DIM * rb + l for l in range(DIM)],
                              [DIM * cb + l for l in range(DIM)]))
    else:
        blocks = num_ant // DIM
        for pol in range(2):
            for rb in range(blocks):
                for cb in range(rb, blocks):
                    tiles.append(([2 * (DIM * rb + l) + pol for l in range(DIM)],
                                  [2 * (DIM * cb + l) + pol for l in range(DIM)]))
    return tiles


def hadamard(order):
    """Sylvester Hadamard matrix in natural order: row m is Walsh function m."""
    matrix = np.array([[1]], dtype=np.int64)
    while matrix.shape[0] < order:
        matrix = np.kron(np.array([[1, 1], [1, -1]], dtype=np.int64), matrix)
    return matrix


HADAMARD = hadamard(WALSH_STEPS)


class Walsh:
    """Walsh fields of one frame's configuration (interface, section 6.3)."""

    def __init__(self, enable=0, step=0, blank=0, offset=0, indices=None):
        self.enable = enable
        self.step = step
        self.blank = blank
        self.offset = offset
        self.indices = indices

    def word(self):
        return ((self.enable << WALSH_ENABLE_LSB) | (self.step << WALSH_STEP_LSB)
                | (self.blank << WALSH_BLANK_LSB) | (self.offset << WALSH_OFFSET_LSB))

    def entry(self, num_ant):
        indices = self.indices or [0] * num_ant
        return sum(index << (WALSH_INDEX_W * ant) for ant, index in enumerate(indices))

    def weights(self, num_ant, t):
        """Factor of every antenna and time: the sign, or 0 for a blanked time."""
        if not self.enable:
            return np.ones((num_ant, TIMES), dtype=np.int64)
        k = np.arange(TIMES, dtype=np.int64)
        phase = (256 * t + k + self.offset) % PHASE_MOD
        steps = (phase >> self.step) % WALSH_STEPS
        kept = (phase % (1 << self.step)) >= self.blank
        indices = np.array(self.indices or [0] * num_ant)
        return HADAMARD[indices][:, steps] * kept[np.newaxis, :]


def random_walsh(rng, num_ant, step, blank, offset):
    return Walsh(1, step, blank, offset, [rng.randrange(WALSH_STEPS) for _ in range(num_ant)])


def tile_blocks(num_ant, mode):
    """8-antenna blocks that each tile's signals come from, in memory tile order."""
    blocks = []
    for rows, cols in tile_table(num_ant, mode):
        blocks.append({signal // 2 // 8 for signal in rows + cols})
    return blocks


# ----------------------------------------------------------------------------
# Frames
# ----------------------------------------------------------------------------
class Frame:
    """One frame: samples, mask and command fields, with its expected sums."""

    def __init__(self, rng, num_ant, group, mode=FULL, mask=None, region=0, first=1, width=4,
                 blocks=None, halves=None, firsts=None, t=0, walsh=None, extremes=0.0, beam=0):
        self.num_ant = num_ant
        self.beam = beam
        self.t = t
        self.walsh = walsh if walsh is not None else Walsh()
        self.width = width
        self.group = group
        self.mode = mode
        # One subarray of every block unless given; half and first per subarray
        every = (1 << (num_ant // 8)) - 1
        self.blocks = list(blocks) if blocks is not None else [every, 0, 0, 0]
        self.halves = halves if halves is not None else region
        self.firsts = firsts if firsts is not None else first
        self.mask = mask if mask is not None else [1] * num_ant
        shape = (num_ant, CHANNELS, TIMES, 2)
        low = -(1 << (width - 1))
        self.real = rng.integers(low, -low, size=shape)
        self.imag = rng.integers(low, -low, size=shape)
        # Full-scale corners in every channel
        self.real[0, :, 0, 0] = low
        self.imag[0, :, 0, 0] = low
        self.real[num_ant - 1, :, TIMES - 1, 1] = low
        self.imag[num_ant - 1, :, TIMES - 1, 1] = -low - 1
        # The negative limit in a share of all parts
        if extremes:
            self.real[rng.random(shape) < extremes] = low
            self.imag[rng.random(shape) < extremes] = low
        self.slot = None
        self.slot2 = None

    def subarray_of(self, tile):
        """Subarray whose mask holds every block of the tile, or None (skipped)."""
        needed = tile_blocks(self.num_ant, self.mode)[tile]
        for sub in range(NUM_SUB):
            if all(self.blocks[sub] >> block & 1 for block in needed):
                return sub
        return None

    def member_tiles(self):
        tiles = len(tile_table(self.num_ant, self.mode))
        return [tile for tile in range(tiles) if self.subarray_of(tile) is not None]

    def engine_tiles(self, num_eng, engine):
        return [tile for tile in self.member_tiles() if tile % num_eng == engine]

    def busy_rounds(self, num_eng):
        """Rounds with at least one member tile."""
        return len({tile // num_eng for tile in self.member_tiles()})

    def walked_rounds(self, num_eng):
        """Rounds read from the slot: those with a member, or the first when none has."""
        return max(1, self.busy_rounds(num_eng))

    def blocks_word(self):
        return sum(mask << (MASK_BITS * sub) for sub, mask in enumerate(self.blocks))

    @property
    def passes(self):
        return PASSES_8BIT if self.width == 8 else 1

    @property
    def chunks(self):
        return CHUNKS8 if self.width == 8 else CHUNKS

    def words(self, ant, ch):
        """The chunk words of one antenna and channel as one integer.

        4 bits: byte 2t+p is time t, polarization p, real in bits 7:4.
        8 bits: bytes 4t to 4t+3 are X real, X imaginary, Y real, Y imaginary.
        """
        if self.width == 8:
            data = np.stack([self.real[ant, ch] & 0xFF, self.imag[ant, ch] & 0xFF], axis=-1)
        else:
            data = ((self.real[ant, ch] & 0xF) << 4) | (self.imag[ant, ch] & 0xF)
        return int.from_bytes(data.astype(np.uint8).reshape(-1).tobytes(), "little")

    def expected(self):
        """Map of (tile, channel) to the 16x16 complex sums."""
        weights = self.walsh.weights(self.num_ant, self.t)
        signals = (self.real + 1j * self.imag).astype(np.complex128)
        signals = signals * weights[:, np.newaxis, :, np.newaxis]
        signals = signals.transpose(0, 3, 1, 2).reshape(2 * self.num_ant, CHANNELS, TIMES)
        present = np.array([self.mask[s // 2] for s in range(2 * self.num_ant)])
        result = {}
        members = self.member_tiles()
        for index, (rows, cols) in enumerate(tile_table(self.num_ant, self.mode)):
            if index not in members:
                continue
            weight = np.outer(present[rows], present[cols])
            for ch in range(CHANNELS):
                sums = np.einsum("it,jt->ij", signals[rows, ch], np.conj(signals[cols, ch]))
                result[(index, ch)] = np.rint(sums * weight).astype(np.complex128)
        return result

    def cfg(self):
        return ((1 << CFG_GROUPS_LSB) | (self.mode << CFG_MODE_LSB)
                | (int(self.width == 8) << CFG_WIDTH_LSB))


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------
class ComputeBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.num_ant = len(dut.s_frm_mask)
        self.num_eng = len(dut.drain_valid)
        self.rng = np.random.default_rng(seed)
        self.random = random.Random(seed)
        self.ready_probability = 1.0
        self.room_probability = 1.0
        self.ready_policy = None
        self.pending = {}
        self.frames = {}
        self.done = Event()
        self.errors = []
        self.cycle = 0
        self.stage_counts = [[0] * STAGES for _ in range(self.num_eng)]
        self.busy_first = [None] * self.num_eng
        self.busy_last = [None] * self.num_eng
        self.acquires = []
        self.releases = []
        self.acquired_pairs = []
        self.released_pairs = []
        self.partial = [dict() for _ in range(self.num_eng)]
        self.units = []
        self.free_slots = list(range(SLOTS))
        self.slot_freed = Event()
        self.commanded = 0
        self.total_frames = None
        self.ports = NamedPorts(dut)
        self.read = self.ports.read
        self.fire_hooks = []
        self.skips = []
        self.room_override = None
        # Stand-in for hx_beam: each handed-off frame is released a number of
        # cycles after its hand-off, or after compute's release
        self.handoffs = []
        self.beam_release = lambda handoff: ("handoff", 1)
        self.beam_waiting = []
        self.owed = {}
        self.beam_done_driven = False
        self.beam_done_count = 0

    def units_per_engine(self, mode):
        tiles = len(tile_table(self.num_ant, mode))
        rounds = -(-tiles // self.num_eng)
        return rounds * CHANNELS

    async def start(self):
        dut = self.dut
        dut.rst.value = 1
        dut.s_frm_valid.value = 0
        dut.load_valid.value = 0
        dut.load_start.value = 0
        dut.load_done.value = 0
        dut.load_pair8.value = 0
        dut.load_index_valid.value = 0
        dut.s_frm_beam.value = 0
        dut.beam_done_valid.value = 0
        dut.ready_offer.value = (1 << self.num_eng) - 1
        dut.room_offer.value = (1 << self.num_eng) - 1
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst.value = 0
        cocotb.start_soon(self.monitor())

    def clear(self):
        """Forget all expectations and counts, for a reset in mid-traffic."""
        self.pending = {}
        self.frames = {}
        self.partial = [dict() for _ in range(self.num_eng)]
        self.stage_counts = [[0] * STAGES for _ in range(self.num_eng)]
        self.busy_first = [None] * self.num_eng
        self.busy_last = [None] * self.num_eng
        self.acquires = []
        self.releases = []
        self.acquired_pairs = []
        self.released_pairs = []
        self.free_slots = list(range(SLOTS))
        self.commanded = 0
        self.total_frames = None
        self.units = []
        self.skips = []
        self.handoffs = []
        self.beam_waiting = []
        self.owed = {}
        self.done.clear()

    # Frame buffer and frame commands
    async def load_words(self, frame):
        """Write a frame into its slot, FREE to FILL to READY."""
        dut = self.dut
        pair8 = int(frame.width == 8)
        dut.load_slot.value = frame.slot
        dut.load_slot2.value = frame.slot2
        dut.load_pair8.value = pair8
        dut.load_start.value = 1
        await RisingEdge(dut.clk)
        dut.load_start.value = 0
        dut.load_index_slot.value = frame.slot
        dut.load_index_data.value = frame.walsh.entry(self.num_ant)
        dut.load_index_valid.value = 1
        await RisingEdge(dut.clk)
        dut.load_index_valid.value = 0
        pair_mask = (1 << (2 * WORD_W)) - 1
        handles = (dut.load_write_slot, dut.load_valid, dut.load_ant, dut.load_ch,
                   dut.load_pair, dut.load_data)
        driven = [None] * len(handles)
        for ant in range(self.num_ant):
            for ch in range(CHANNELS):
                words = frame.words(ant, ch)
                for pair in range(frame.chunks // 2):
                    # 8-bit chunks 16 to 31 are chunks 0 to 15 of the second slot
                    upper = pair >= CHUNKS // 2
                    levels = (frame.slot2 if upper else frame.slot, 1, ant, ch,
                              pair % (CHUNKS // 2),
                              (words >> (2 * WORD_W * pair)) & pair_mask)
                    for index, level in enumerate(levels):
                        if level != driven[index]:
                            handles[index].value = level
                            driven[index] = level
                    await RisingEdge(dut.clk)
        dut.load_valid.value = 0
        dut.load_done.value = 1
        await RisingEdge(dut.clk)
        dut.load_done.value = 0

    async def load(self, frame, slots=None):
        """Fill the oldest free slots, or the given ones once they are free."""
        dut = self.dut
        needed = 2 if frame.width == 8 else 1
        if slots is None:
            while len(self.free_slots) < needed:
                self.slot_freed.clear()
                await self.slot_freed.wait()
                await RisingEdge(dut.clk)
            slots = self.free_slots[:needed]
        else:
            assert len(slots) == needed, f"{len(slots)} slots for a {frame.width}-bit frame"
            while not all(slot in self.free_slots for slot in slots):
                self.slot_freed.clear()
                await self.slot_freed.wait()
                await RisingEdge(dut.clk)
        for slot in slots:
            self.free_slots.remove(slot)
        frame.slot = slots[0]
        frame.slot2 = slots[-1]
        await self.load_words(frame)

    def expect(self, frame):
        for (tile, ch), sums in frame.expected().items():
            self.pending[(frame.group, tile, ch)] = sums
        self.frames[frame.group] = frame
        self.commanded += 1

    async def command(self, frame):
        dut = self.dut
        self.expect(frame)
        dut.s_frm_slot.value = frame.slot
        dut.s_frm_slot2.value = frame.slot2
        dut.s_frm_group.value = frame.group
        dut.s_frm_mask.value = sum(bit << a for a, bit in enumerate(frame.mask))
        dut.s_frm_cfg.value = frame.cfg()
        dut.s_frm_blocks.value = frame.blocks_word()
        dut.s_frm_halves.value = frame.halves
        dut.s_frm_firsts.value = frame.firsts
        dut.s_frm_t.value = frame.t
        dut.s_frm_walsh.value = frame.walsh.word()
        dut.s_frm_beam.value = frame.beam
        dut.s_frm_valid.value = 1
        while True:
            await ReadOnly()
            ready = int(dut.s_frm_ready.value)
            await RisingEdge(dut.clk)
            if ready:
                break
        dut.s_frm_valid.value = 0

    async def send(self, frames, load_all_first=True):
        if load_all_first:
            for frame in frames:
                await self.load(frame)
            for frame in frames:
                await self.command(frame)
        else:
            for frame in frames:
                await self.load(frame)
                await self.command(frame)

    async def send_watched(self, frames):
        """Load and command frames under a cycle watchdog."""
        limit = sum(self.num_ant * CHANNELS * f.passes + 2 * SLOTS * TIMES * f.passes
                    for f in frames) + 20000
        try:
            await with_timeout(self.send(frames), limit * CLOCK_NS, "ns")
        except SimTimeoutError as error:
            raise AssertionError(f"watchdog: frames not taken after {limit} cycles") from error

    # Monitor of drains, stage enables and slots
    async def monitor(self):
        dut = self.dut
        read = self.read
        mask32 = (1 << LTA_W) - 1
        cell_mask = (1 << CELL_W) - 1
        tag_mask = (1 << UTAG_W) - 1
        everyone = (1 << self.num_eng) - 1
        offered = {"ready": everyone, "room": everyone}
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            ready = everyone
            if self.ready_policy is not None:
                ready = self.ready_policy(self)
            elif self.ready_probability < 1.0:
                ready = 0
                for engine in range(self.num_eng):
                    if self.random.random() < self.ready_probability:
                        ready |= 1 << engine
            if ready != offered["ready"]:
                dut.ready_offer.value = ready
                offered["ready"] = ready
            if self.room_override is not None:
                if self.room_override != offered["room"]:
                    dut.room_offer.value = self.room_override
                    offered["room"] = self.room_override
            elif self.room_probability < 1.0:
                room = 0
                for engine in range(self.num_eng):
                    if self.random.random() < self.room_probability:
                        room |= 1 << engine
                if room != offered["room"]:
                    dut.room_offer.value = room
                    offered["room"] = room
            self.drive_beam_done()
            await ReadOnly()

            if read("acquire_beam") != read("beam_frm_valid") or \
                    (read("acquire_beam") and not read("acquire")):
                self.errors.append(f"cycle {self.cycle}: acquire_beam without its hand-off")
            if read("beam_frm_valid"):
                handoff = {name: read("beam_frm_" + name) for name in (
                    "slot", "slot2", "t", "group", "mask", "width", "walsh", "beam")}
                handoff["acquired"] = bool(read("acquire"))
                handoff["acquire_slot"] = read("acquire_slot")
                self.handoffs.append(handoff)
                slots = {handoff["slot"], handoff["slot2"]}
                kind, delay = self.beam_release(handoff)
                entry = {"slots": slots, "handoff": handoff, "released": False,
                         "due": self.cycle + delay if kind == "handoff" else None,
                         "after_release": delay if kind == "release" else None}
                for slot in slots:
                    self.owed[slot] = entry
                self.beam_waiting.append(entry)

            if read("acquire"):
                self.acquires.append((self.cycle, read("acquire_slot")))
                self.acquired_pairs.append((read("acquire_slot"), read("acquire_pair"),
                                            read("acquire_slot2")))
            if read("release_valid"):
                slot = read("release_slot")
                self.releases.append((self.cycle, slot))
                self.released_pairs.append((slot, read("release_pair"), read("release_slot2")))
                entry = self.owed.get(slot)
                if entry is None:
                    self.free_slots.append(slot)
                    if read("release_pair"):
                        self.free_slots.append(read("release_slot2"))
                    self.slot_freed.set()
                else:
                    # Owed to hx_beam: FREE only after the later release
                    entry["released"] = True
                    if entry["after_release"] is not None:
                        entry["due"] = self.cycle + entry["after_release"]

            skip = read("frame_skip")
            if skip:
                counts = read("frame_skip_units")
                for engine in range(self.num_eng):
                    if skip >> engine & 1:
                        self.skips.append((engine, counts >> (2 * engine) & 3))

            fire = read("drain_valid") & read("drain_ready")
            if fire:
                re_bus = read("drain_re")
                im_bus = read("drain_im")
                cell_bus = read("drain_cell")
                tag_bus = read("drain_tag")
                last_bus = read("drain_last")
                for hook in self.fire_hooks:
                    hook(fire, last_bus)
                # Raw words here; signs and the unit check follow in unit_done
                for engine in range(self.num_eng):
                    if not fire >> engine & 1:
                        continue
                    cell = (cell_bus >> (engine * CELL_W)) & cell_mask
                    self.partial[engine][cell] = ((re_bus >> (engine * LTA_W)) & mask32,
                                                  (im_bus >> (engine * LTA_W)) & mask32,
                                                  (tag_bus >> (engine * UTAG_W)) & tag_mask)
                    if last_bus >> engine & 1:
                        self.unit_done(engine)

    def drive_beam_done(self):
        """Pulse beam_done for the oldest handed-off frame once it is due.

        Runs before the cycle's ReadOnly, so a pulse driven here is taken at
        the next edge, as a release seen after ReadOnly is.
        """
        dut = self.dut
        if self.beam_done_driven:
            dut.beam_done_valid.value = 0
            self.beam_done_driven = False
        if not self.beam_waiting:
            return
        entry = self.beam_waiting[0]
        if entry["due"] is None or self.cycle < entry["due"]:
            return
        self.beam_waiting.pop(0)
        handoff = entry["handoff"]
        dut.beam_done_valid.value = 1
        dut.beam_done_slot.value = handoff["slot"]
        dut.beam_done_pair.value = int(handoff["slot2"] != handoff["slot"])
        dut.beam_done_slot2.value = handoff["slot2"]
        self.beam_done_driven = True
        self.beam_done_count += 1
        for slot in entry["slots"]:
            del self.owed[slot]
        # Otherwise compute still holds the frame, and its release frees the slots
        if entry["released"]:
            self.free_slots.extend(sorted(entry["slots"]))
            self.slot_freed.set()

    def unit_done(self, engine):
        cells = self.partial[engine]
        self.partial[engine] = {}
        if sorted(cells) != list(range(DIM * DIM)):
            self.errors.append(f"engine {engine}: unit with {len(cells)} cells")
            return
        tags = {tag for _, _, tag in cells.values()}
        if len(tags) != 1:
            self.errors.append(f"engine {engine}: tag changes within a unit")
            return
        tag = tags.pop()
        fields = {name: (tag >> lsb) & ((1 << width) - 1)
                  for name, (lsb, width) in TAG_FIELDS.items()}
        key = (fields["group"], fields["tile"], fields["ch"])
        self.units.append((engine, fields))
        if key not in self.pending:
            self.errors.append(f"engine {engine}: unexpected or repeated unit {key}")
            return
        expected = self.pending.pop(key)
        frame = self.frames[fields["group"]]
        words = np.array([cells[index][:2] for index in range(DIM * DIM)], dtype=np.int64)
        words = np.where(words >> (LTA_W - 1), words - (1 << LTA_W), words)
        got = (words[:, 0] + 1j * words[:, 1]).reshape(DIM, DIM)
        if not np.array_equal(got, expected):
            bad = np.argwhere(got != expected)
            r, c = bad[0]
            self.errors.append(
                f"unit {key} on engine {engine}: {len(bad)} cells differ, "
                f"cell ({r},{c}) {got[r, c]} expected {expected[r, c]}")
        sub = frame.subarray_of(fields["tile"])
        final_round = max(tile // self.num_eng for tile in frame.engine_tiles(self.num_eng, engine))
        expect_fields = {
            "region": frame.halves >> sub & 1,
            "first": frame.firsts >> sub & 1,
            "sub": sub,
            "mode": frame.mode,
            "frame_last": int(fields["tile"] // self.num_eng == final_round
                              and fields["ch"] == CHANNELS - 1),
        }
        for name, value in expect_fields.items():
            if fields[name] != value:
                self.errors.append(f"unit {key}: tag {name} {fields[name]} expected {value}")
        if fields["tile"] % self.num_eng != engine:
            self.errors.append(f"unit {key} ran on engine {engine}")
        rows, cols = tile_table(self.num_ant, frame.mode)[fields["tile"]]
        if rows == cols:
            self.check_diagonal(key, got)
        if not self.pending and self.commanded == self.total_frames:
            self.done.set()

    def read_counters(self):
        dut = self.dut
        counts = int(dut.stage_counts.value)
        first = int(dut.busy_first.value)
        last = int(dut.busy_last.value)
        for engine in range(self.num_eng):
            self.stage_counts[engine] = [
                (counts >> (32 * (engine * STAGES + stage))) & 0xFFFFFFFF
                for stage in range(STAGES)]
            self.busy_first[engine] = (first >> (32 * engine)) & 0xFFFFFFFF
            self.busy_last[engine] = (last >> (32 * engine)) & 0xFFFFFFFF

    def check_diagonal(self, key, got):
        if not np.array_equal(got, np.conj(got.T)):
            self.errors.append(f"diagonal unit {key}: lower half is not the conjugate")
        if np.any(np.diag(got).imag != 0):
            self.errors.append(f"diagonal unit {key}: autocorrelation with imaginary part")

    async def finish(self, frames, backpressure=1.0):
        """Wait for every unit, under a cycle watchdog, and check the counts."""
        self.total_frames = len(frames)
        if not self.pending and self.commanded == self.total_frames:
            self.done.set()
        per_frame = max(self.units_per_engine(f.mode) * f.passes for f in frames) * TIMES
        limit = int(len(frames) * per_frame / backpressure) * 2 + 20000
        try:
            await with_timeout(self.done.wait(), limit * CLOCK_NS, "ns")
        except SimTimeoutError as error:
            raise AssertionError(
                f"watchdog: {len(self.pending)} units missing after {limit} cycles") from error
        for _ in range(50):
            await RisingEdge(self.dut.clk)
        assert not self.errors, "\n".join(self.errors[:20])
        assert not self.pending

        self.read_counters()
        toggles = int(self.dut.toggle_counts.value)
        reserves = int(self.dut.reserve_counts.value)
        for engine in range(self.num_eng):
            units = sum(len(f.engine_tiles(self.num_eng, engine)) * CHANNELS for f in frames)
            busy = sum(len(f.engine_tiles(self.num_eng, engine)) * CHANNELS * TIMES * f.passes
                       for f in frames)
            counts = self.stage_counts[engine]
            assert counts[LANE_STAGE] == busy, \
                f"engine {engine} busy {counts[LANE_STAGE]} cycles, expected {busy}"
            assert counts == [busy] * STAGES, f"engine {engine} stage enables {counts}"
            drained = sum(1 for unit_engine, _ in self.units if unit_engine == engine)
            assert drained == units, f"engine {engine}: {drained} drains, expected {units}"
            reserved = (reserves >> (32 * engine)) & 0xFFFFFFFF
            assert reserved == units, f"engine {engine}: {reserved} reservations, expected {units}"
            toggled = (toggles >> (32 * engine)) & 0xFFFFFFFF
            if units == 0:
                assert toggled == 0, f"engine {engine} has no unit but its operands changed {toggled} times"

        # A skip per frame for each engine without a unit, with the units
        # issued to it before, modulo 4
        expected_skips = []
        issued = [0] * self.num_eng
        for frame in frames:
            for engine in range(self.num_eng):
                units = len(frame.engine_tiles(self.num_eng, engine)) * CHANNELS
                if units == 0:
                    expected_skips.append((engine, issued[engine] % 4))
                issued[engine] += units
        assert self.skips == expected_skips, f"skips {self.skips}, expected {expected_skips}"

        dut = self.dut
        assert int(dut.slot_errors.value) == 0, "frame buffer ownership error"
        quads = self.num_ant // READ_ANTS
        reads = sum(f.walked_rounds(self.num_eng) * CHANNELS * f.chunks * quads for f in frames)
        assert int(dut.read_count.value) == reads, \
            f"{int(dut.read_count.value)} reads, expected {reads}"
        assert [slot for _, slot in self.acquires] == [f.slot for f in frames]
        assert [slot for _, slot in self.releases] == [f.slot for f in frames]
        for (acquired, _), (released, _) in zip(self.acquires, self.releases):
            assert acquired < released
        assert not int(dut.drain_valid.value)
        # One reservation per unit, made in the cycle the head moves on
        units = sum(f.busy_rounds(self.num_eng) * CHANNELS for f in frames)
        assert int(dut.reserve_count.value) == units, \
            f"{int(dut.reserve_count.value)} reservations, expected {units}"
        assert int(dut.drain_tail.value) == (1 << self.num_eng) - 1, "a drain did not finish"
        assert not int(dut.head_hold.value), "head still holding after the last unit"

    def head_bubble_bound(self, frames):
        """Most hold cycles at full drain rate: HOLD_SLACK per unit."""
        return HOLD_SLACK * sum(self.units_per_engine(f.mode) for f in frames)


async def new_bench(dut, seed):
    bench = ComputeBench(dut, seed)
    await bench.start()
    return bench


def random_mask(rng, num_ant, flagged):
    mask = [1] * num_ant
    for ant in rng.sample(range(num_ant), flagged):
        mask[ant] = 0
    return mask


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_single_frame(dut):
    """One frame with every antenna, drained completely after the stream ends."""
    bench = await new_bench(dut, 1)
    frames = [Frame(bench.rng, bench.num_ant, group=3, region=1, first=1)]
    await bench.send_watched(frames)
    await bench.finish(frames)
    engine = 0
    busy = bench.busy_last[engine] - bench.busy_first[engine] + 1
    holds = int(dut.hold_count.value)
    assert holds <= bench.head_bubble_bound(frames), f"{holds} hold cycles at full rate"
    assert busy <= bench.units_per_engine(FULL) * TIMES + holds, f"busy span {busy}"


@cocotb.test()
async def test_flagged_antennas(dut):
    """Frames with flagged antennas: flagged products are zero, others exact."""
    bench = await new_bench(dut, 2)
    num_ant = bench.num_ant
    frames = [
        Frame(bench.rng, num_ant, group=1, mask=random_mask(bench.random, num_ant, 5), first=0),
        Frame(bench.rng, num_ant, group=2, mask=[1 if a == 0 else 0 for a in range(num_ant)]),
    ]
    await bench.send_watched(frames)
    await bench.finish(frames)


@cocotb.test()
async def test_back_to_back(dut):
    """Three queued frames run with no bubble between units, rounds or frames."""
    bench = await new_bench(dut, 3)
    frames = [Frame(bench.rng, bench.num_ant, group=g, region=g % 2) for g in range(3)]
    await bench.send_watched(frames)
    await bench.finish(frames)
    per_frame = bench.units_per_engine(FULL) * TIMES
    holds = int(dut.hold_count.value)
    assert holds <= bench.head_bubble_bound(frames), f"{holds} hold cycles at full rate"
    for engine in range(bench.num_eng):
        span = bench.busy_last[engine] - bench.busy_first[engine] + 1
        assert span <= 3 * per_frame + holds, \
            f"engine {engine}: busy span {span}, expected {3 * per_frame} plus {holds} holds"


@cocotb.test()
async def test_drain_backpressure(dut):
    """Random drain ready holds the head, and the sums stay exact."""
    bench = await new_bench(dut, 4)
    bench.ready_probability = 0.6
    num_ant = bench.num_ant
    frames = [
        Frame(bench.rng, num_ant, group=5, mask=random_mask(bench.random, num_ant, 3)),
        Frame(bench.rng, num_ant, group=6),
    ]
    await bench.send_watched(frames)
    await bench.finish(frames, backpressure=0.5)
    assert int(dut.hold_count.value) > bench.head_bubble_bound(frames), "the head never held"


@cocotb.test()
async def test_parallel_hand(dut):
    """Parallel-hand frames between full-polarization frames."""
    bench = await new_bench(dut, 5)
    num_ant = bench.num_ant
    frames = [
        Frame(bench.rng, num_ant, group=7, mode=PARALLEL,
              mask=random_mask(bench.random, num_ant, 2)),
        Frame(bench.rng, num_ant, group=8, mode=FULL),
        Frame(bench.rng, num_ant, group=9, mode=PARALLEL),
    ]
    await bench.send_watched(frames)
    await bench.finish(frames)
    per_engine = sum(bench.units_per_engine(f.mode) for f in frames) * TIMES
    span = bench.busy_last[0] - bench.busy_first[0] + 1
    holds = int(dut.hold_count.value)
    assert holds <= bench.head_bubble_bound(frames), f"{holds} hold cycles at full rate"
    assert span <= per_engine + holds, f"busy span {span}, expected {per_engine} plus {holds}"


@cocotb.test()
async def test_slot_reuse(dut):
    """More frames than slots: 8-bit pairs of both modes and a 4-bit frame reuse released slots."""
    bench = await new_bench(dut, 6)
    num_ant = bench.num_ant

    # Five parallel-hand frames, then an 8-bit pair, a full-polarization frame
    # and a full-polarization 8-bit pair, which can only find slots that
    # earlier frames released
    frames = [Frame(bench.rng, num_ant, group=10 + g, mode=PARALLEL) for g in range(SLOTS - 1)]
    parallel_pair = Frame(bench.rng, num_ant, group=20, mode=PARALLEL, width=8)
    frames.append(parallel_pair)
    frames.append(Frame(bench.rng, num_ant, group=21, mode=FULL))
    full_pair = Frame(bench.rng, num_ant, group=22, mode=FULL, width=8)
    frames.append(full_pair)

    # The full-polarization pair takes the slots of the parallel-hand pair with
    # their roles swapped. It waits for them during the full-polarization 4-bit
    # frame, which is longer than its fill, so no compute cycle is lost.
    async def send_all():
        await bench.send(frames[:-1], load_all_first=False)
        await bench.load(full_pair, slots=(parallel_pair.slot2, parallel_pair.slot))
        await bench.command(full_pair)

    cocotb.start_soon(send_all())
    await bench.finish(frames)
    per_engine = sum(bench.units_per_engine(f.mode) * f.passes for f in frames) * TIMES
    span = bench.busy_last[0] - bench.busy_first[0] + 1
    holds = int(dut.hold_count.value)
    assert span <= per_engine + holds, f"busy span {span}, expected {per_engine} plus {holds}"

    # Slot pairs as the design acquired and released them
    expected = [(f.slot, int(f.width == 8), f.slot2) for f in frames]
    assert bench.acquired_pairs == expected, f"acquired {bench.acquired_pairs}, expected {expected}"
    assert bench.released_pairs == expected, f"released {bench.released_pairs}, expected {expected}"

    # Slots per frame in load order
    held = []
    reused_by = []
    for slot, _, slot2 in bench.acquired_pairs:
        slots = [slot, slot2] if slot2 != slot else [slot]
        reused_by.append(sum(s in held for s in slots))
        held.extend(slots)
    kinds = [(f.mode, f.width) for f in frames]
    assert len(set(held)) < len(held), f"no slot was used twice: {held}"
    assert reused_by[kinds.index((PARALLEL, 8))] >= 1, f"no 8-bit frame reused a slot: {held}"
    assert reused_by[kinds.index((FULL, 4))] == 1, f"no full-polarization frame reused a slot: {held}"
    assert reused_by[kinds.index((FULL, 8))] == 2, \
        f"the full-polarization 8-bit pair did not take two released slots: {held}"

    # Stimulus check. Every other pair of this suite sits in consecutive slots
    # (modulo six), where a design that ignored frm_slot2 would still pass.
    assert (full_pair.slot2 - full_pair.slot) % SLOTS != 1, \
        f"full-polarization pair in consecutive slots {full_pair.slot} and {full_pair.slot2}"
    assert (full_pair.slot, full_pair.slot2) == (parallel_pair.slot2, parallel_pair.slot)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset while engines compute and drain, then a new frame from the first cycle after."""
    bench = await new_bench(dut, 7)
    num_ant = bench.num_ant
    frames = [Frame(bench.rng, num_ant, group=20), Frame(bench.rng, num_ant, group=21)]
    await bench.send_watched(frames)
    for _ in range(3 * TIMES * 2):
        await RisingEdge(dut.clk)
    assert bench.units, "no unit finished before the reset"

    dut.rst.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk)
    bench.clear()
    await ReadOnly()
    assert not int(dut.drain_valid.value), "drain valid during reset"
    await RisingEdge(dut.clk)

    # The frame buffer takes the slot and the scheduler is ready in the
    # first cycle after reset
    after = Frame(bench.rng, num_ant, group=22, mask=random_mask(bench.random, num_ant, 1))
    dut.rst.value = 0
    cocotb.start_soon(bench.send_watched([after]))
    await ReadOnly()
    assert int(dut.load_start.value), "slot not started in the first cycle after reset"
    assert int(dut.s_frm_ready.value), "frame command refused in the first cycle after reset"
    await bench.finish([after])


@cocotb.test()
async def test_random_traffic(dut):
    """Random modes, masks, gaps between frames and drain backpressure."""
    bench = await new_bench(dut, 8)
    bench.ready_probability = 0.8
    num_ant = bench.num_ant
    frames = []
    for index in range(4):
        mode = bench.random.choice((FULL, PARALLEL))
        flagged = bench.random.randrange(0, num_ant // 4)
        frames.append(Frame(bench.rng, num_ant, group=30 + index, mode=mode,
                            mask=random_mask(bench.random, num_ant, flagged),
                            region=bench.random.randrange(2), first=bench.random.randrange(2)))

    async def gapped():
        for frame in frames:
            await bench.load(frame)
            for _ in range(bench.random.randrange(0, 3000)):
                await RisingEdge(dut.clk)
            await bench.command(frame)

    cocotb.start_soon(gapped())
    await bench.finish(frames, backpressure=0.5)


@cocotb.test()
async def test_room_withheld(dut):
    """hx_lta withholds room at random: the head waits, nothing is lost."""
    bench = await new_bench(dut, 9)
    # Room of each engine at random; the head needs it for all of them at once
    bench.room_probability = 0.3
    bench.ready_probability = 0.9
    frames = [Frame(bench.rng, bench.num_ant, group=40), Frame(bench.rng, bench.num_ant, group=41)]
    await bench.send_watched(frames)
    await bench.finish(frames, backpressure=0.3)
    assert int(dut.hold_count.value) > bench.head_bubble_bound(frames), "the head never held"


@cocotb.test()
async def test_drain_held_every_position(dut):
    """Ready of engine 0 drops at cell d of its drain d, for every d (every 8th d in the large build)."""
    bench = await new_bench(dut, 10)
    cells = DIM * DIM
    # The large build sweeps every 8th cell to keep the suite short, because
    # its four engines simulate about four times slower
    step = 8 if bench.num_eng > 1 else 1
    drains = cells // step
    frames_needed = -(-drains // bench.units_per_engine(FULL))
    drop_cycles = 40
    state = {"drain": 0, "cell": 0, "low": 0}
    everyone = (1 << bench.num_eng) - 1

    def policy(bench_now):
        if state["low"]:
            state["low"] -= 1
            return everyone & ~1
        if state["cell"] == (state["drain"] * step) % cells and bench_now.read("drain_valid") & 1 \
                and not state.get("dropped"):
            state["dropped"] = True
            state["low"] = drop_cycles - 1
            return everyone & ~1
        return everyone

    def count_cells(fire, last):
        if fire & 1:
            state["cell"] += 1
            if last & 1:
                state["drain"] += 1
                state["cell"] = 0
                state["dropped"] = False

    bench.fire_hooks.append(count_cells)
    bench.ready_policy = policy
    frames = [Frame(bench.rng, bench.num_ant, group=50 + g) for g in range(frames_needed)]
    cocotb.start_soon(bench.send(frames, load_all_first=False))
    await bench.finish(frames, backpressure=0.5)
    assert state["drain"] >= drains, f"only {state['drain']} drains swept"
    assert int(dut.hold_count.value) > bench.head_bubble_bound(frames), "the head never held"


@cocotb.test()
async def test_last_unit_no_more_work(dut):
    """A frame followed by nothing: every drain completes, nothing is left holding."""
    bench = await new_bench(dut, 11)
    bench.ready_probability = 0.3
    frames = [Frame(bench.rng, bench.num_ant, group=60, mode=PARALLEL)]
    await bench.send_watched(frames)
    await bench.finish(frames, backpressure=0.2)
    for _ in range(500):
        await RisingEdge(dut.clk)
    assert not int(dut.drain_valid.value), "drain valid with no work"
    assert int(dut.drain_tail.value) == (1 << bench.num_eng) - 1
    assert not int(dut.head_hold.value)


@cocotb.test()
async def test_8bit_both_modes(dut):
    """8-bit frames in both modes, with -128 in both parts and a flagged antenna."""
    bench = await new_bench(dut, 12)
    bench.ready_probability = 0.9
    num_ant = bench.num_ant
    frames = [
        Frame(bench.rng, num_ant, group=70, mode=PARALLEL, width=8,
              mask=random_mask(bench.random, num_ant, 1)),
        Frame(bench.rng, num_ant, group=71, mode=FULL, width=8),
    ]
    await bench.send_watched(frames)
    await bench.finish(frames, backpressure=0.8)


@cocotb.test()
async def test_width_mode_change(dut):
    """Consecutive frames change width and mode, each taken from its own configuration."""
    bench = await new_bench(dut, 13)
    num_ant = bench.num_ant
    frames = [
        Frame(bench.rng, num_ant, group=80, mode=FULL, width=4),
        Frame(bench.rng, num_ant, group=81, mode=PARALLEL, width=8),
        Frame(bench.rng, num_ant, group=82, mode=PARALLEL, width=4),
        Frame(bench.rng, num_ant, group=83, mode=FULL, width=8),
    ]
    await bench.send_watched(frames)
    await bench.finish(frames)
    per_engine = sum(bench.units_per_engine(f.mode) * f.passes for f in frames) * TIMES
    span = bench.busy_last[0] - bench.busy_first[0] + 1
    holds = int(dut.hold_count.value)
    assert holds <= bench.head_bubble_bound(frames), f"{holds} hold cycles at full rate"
    assert span <= per_engine + holds, f"busy span {span}, expected {per_engine} plus {holds}"


# ----------------------------------------------------------------------------
# Subarrays and skipped tiles
# ----------------------------------------------------------------------------
async def run_timed(bench, frames, engine):
    """Busy span of one engine, against the rounds that have a member and the holds.

    Rounds without a member are left out, so they add no cycle between the
    units of consecutive frames.
    """
    await bench.send_watched(frames)
    await bench.finish(frames)
    span = bench.busy_last[engine] - bench.busy_first[engine] + 1
    rounds = sum(f.busy_rounds(bench.num_eng) * CHANNELS * TIMES * f.passes for f in frames)
    holds = int(bench.dut.hold_count.value)
    assert holds <= bench.head_bubble_bound(frames), f"{holds} hold cycles at full rate"
    assert span <= rounds + holds, f"engine {engine}: busy span {span}, expected {rounds} plus {holds} holds"


@cocotb.test()
async def test_skip_block0_alone(dut):
    """Subarray 2 holds block 0 alone: tile 0 only, on engine 0, in round 0."""
    bench = await new_bench(dut, 14)
    blocks = [0, 0, 1, 0]
    frames = [Frame(bench.rng, bench.num_ant, group=90 + g, blocks=blocks,
                    halves=0b0100 if g else 0, firsts=0b0100 if g == 0 else 0) for g in range(3)]
    assert frames[0].member_tiles() == [0]
    await run_timed(bench, frames, 0)


@cocotb.test()
async def test_skip_last_tile_only(dut):
    """The only member tile is the last of the table, so every round before it is left out."""
    bench = await new_bench(dut, 15)
    last = bench.num_ant // 8 - 1
    tiles = len(tile_table(bench.num_ant, FULL))
    frames = [Frame(bench.rng, bench.num_ant, group=95 + g, blocks=[0, 1 << last, 0, 0],
                    halves=0b0010, firsts=0b0010) for g in range(2)]
    assert frames[0].member_tiles() == [tiles - 1]
    await run_timed(bench, frames, (tiles - 1) % bench.num_eng)


@cocotb.test()
async def test_four_subarrays(dut):
    """Four subarrays of adjacent blocks, each with its own half and first bit."""
    bench = await new_bench(dut, 16)
    count = bench.num_ant // 8
    per_sub = count // NUM_SUB
    blocks = [((1 << per_sub) - 1) << (per_sub * sub) for sub in range(NUM_SUB)]
    frames = []
    for g in range(2):
        frames.append(Frame(bench.rng, bench.num_ant, group=100 + g, blocks=blocks,
                            mask=random_mask(bench.random, bench.num_ant, 2),
                            halves=bench.random.randrange(16), firsts=bench.random.randrange(16)))
    subs = {frames[0].subarray_of(tile) for tile in frames[0].member_tiles()}
    assert subs == set(range(NUM_SUB))
    await bench.send_watched(frames)
    await bench.finish(frames)
    seen = {fields["sub"] for _, fields in bench.units}
    assert seen == set(range(NUM_SUB)), f"units of subarrays {seen}"


@cocotb.test()
async def test_parallel_subarrays(dut):
    """Parallel-hand subarrays of paired blocks, with a block pair in no subarray (large)."""
    bench = await new_bench(dut, 17)
    if bench.num_ant == 64:
        blocks = [0b00000011, 0b00111100, 0, 0]
    else:
        blocks = [0b0011, 0, 0, 0b1100]
    frames = [
        Frame(bench.rng, bench.num_ant, group=110, mode=PARALLEL, blocks=blocks,
              halves=0b1010, firsts=0b1001),
        Frame(bench.rng, bench.num_ant, group=111, mode=PARALLEL, blocks=blocks, width=8,
              halves=0b0101, firsts=0b0110),
    ]
    await bench.send_watched(frames)
    await bench.finish(frames)


@cocotb.test()
async def test_engine_without_unit(dut):
    """Engines without a unit in a frame get a skip with their unit count, frames of every kind mixed."""
    bench = await new_bench(dut, 18)
    last = bench.num_ant // 8 - 1
    every = (1 << (last + 1)) - 1
    frames = [
        Frame(bench.rng, bench.num_ant, group=120, blocks=[1, 0, 0, 0]),
        Frame(bench.rng, bench.num_ant, group=121, blocks=[0, 0, 0, 1 << last], halves=0b1000),
        # Every mask empty: refused by the commit rules, but the slot must
        # still be read and released
        Frame(bench.rng, bench.num_ant, group=122, blocks=[0, 0, 0, 0], halves=0, firsts=0),
        Frame(bench.rng, bench.num_ant, group=123, blocks=[0, every, 0, 0], halves=0b0010,
              firsts=0b0010),
        Frame(bench.rng, bench.num_ant, group=124, blocks=[0b11, 0, 0, 0]),
    ]
    bench.ready_probability = 0.7
    await bench.send_watched(frames)
    await bench.finish(frames, backpressure=0.6)
    # Every engine is skipped in some frame. A tile is four units, so every
    # count is 0 modulo 4 here, and the check against the reference is what
    # tells a wrong count.
    assert {engine for engine, _ in bench.skips} == set(range(bench.num_eng)), \
        f"skips {bench.skips}"


# ----------------------------------------------------------------------------
# Walsh demodulation
# ----------------------------------------------------------------------------
def negated_limits(frame):
    """Present, unblanked samples at the negative limit on a negative step."""
    weights = frame.walsh.weights(frame.num_ant, frame.t)
    low = -(1 << (frame.width - 1))
    present = np.array(frame.mask, dtype=bool)[:, np.newaxis, np.newaxis, np.newaxis]
    negative = (weights < 0)[:, np.newaxis, :, np.newaxis]
    limit = (frame.real == low) | (frame.imag == low)
    return int(np.count_nonzero(limit & negative & present))


def blanked_times(frame):
    weights = frame.walsh.weights(frame.num_ant, frame.t)
    return int(np.count_nonzero(np.all(weights == 0, axis=0)))


def pair_blocks(num_ant, pairs):
    """Block mask of the given parallel-hand block pairs."""
    return sum(0b11 << (2 * pair) for pair in pairs if 2 * pair < num_ant // 8)


@cocotb.test()
async def test_walsh_4bit_steps(dut):
    """4-bit frames at p = 0, 1, 3 and 8, phases across the 2^16 wrap and t across 2^32."""
    bench = await new_bench(dut, 19)
    num_ant = bench.num_ant
    every = (1 << (num_ant // 8)) - 1
    pick = bench.random
    settings = [
        # mode, blocks, t, p, B, offset, flagged
        (FULL, every, 0xFFFF_FFFE, 0, 0, 0x01F3, 2),
        (PARALLEL, pair_blocks(num_ant, [0]), 0xFFFF_FFFF, 1, 1, 0x00C0, 0),
        (FULL, 0b0110, 0, 3, 7, 0xFFF9, 3),
        (PARALLEL, every, 0x45, 8, 255, 0xFF80, 1),
        (FULL, 0b1100, 2, 3, 1, 0xFFFE, 0),
        (FULL, 0b0001, 0x0001_0000, 3, 0, 0x8001, 0),
    ]
    frames = []
    for index, (mode, blocks, t, step, blank, offset, flagged) in enumerate(settings):
        frames.append(Frame(bench.rng, num_ant, group=130 + index, mode=mode,
                            mask=random_mask(pick, num_ant, flagged), blocks=[blocks, 0, 0, 0],
                            t=t, walsh=random_walsh(pick, num_ant, step, blank, offset),
                            extremes=0.1))
    assert all(negated_limits(f) for f in frames), "a frame has no -8 on a negative step"
    assert blanked_times(frames[2]) == (TIMES >> 3) * 7
    assert blanked_times(frames[3]) == 255
    await bench.send_watched(frames)
    await bench.finish(frames)


@cocotb.test()
async def test_walsh_8bit_steps(dut):
    """8-bit frames at p = 0, 1, 3 and 8 in both modes with -128 on negative steps."""
    bench = await new_bench(dut, 20)
    num_ant = bench.num_ant
    pick = bench.random
    settings = [
        (FULL, 0b0001, 0xFFFF_FFFF, 8, 1, 0xFF01, 0),
        (PARALLEL, pair_blocks(num_ant, [0]), 0, 3, 0, 0xFFFE, 2),
        (FULL, 0b1001, 0x8000_0001, 0, 0, 0xFFFF, 1),
        (PARALLEL, pair_blocks(num_ant, [1]), 3, 1, 1, 0x7FFF, 0),
        (FULL, 0b0100, 4, 8, 0, 0xFFC0, 0),
    ]
    frames = []
    for index, (mode, blocks, t, step, blank, offset, flagged) in enumerate(settings):
        frames.append(Frame(bench.rng, num_ant, group=140 + index, mode=mode, width=8,
                            mask=random_mask(pick, num_ant, flagged), blocks=[blocks, 0, 0, 0],
                            t=t, walsh=random_walsh(pick, num_ant, step, blank, offset),
                            extremes=0.1))
    assert all(negated_limits(f) for f in frames), "a frame has no -128 on a negative step"
    # Five 8-bit frames need ten slots, so each is commanded once loaded
    cocotb.start_soon(bench.send(frames, load_all_first=False))
    await bench.finish(frames)


@cocotb.test()
async def test_walsh_off_equals_plain(dut):
    """With the enable clear, indices, p, B and offset change nothing (release 1.2 products)."""
    bench = await new_bench(dut, 21)
    num_ant = bench.num_ant
    pick = bench.random
    frames = []
    for index, (mode, width, blocks) in enumerate(
            ((FULL, 4, 0b0011), (PARALLEL, 8, pair_blocks(num_ant, [0])), (FULL, 8, 0b1000))):
        walsh = random_walsh(pick, num_ant, 3, 5, pick.randrange(PHASE_MOD))
        walsh.enable = 0
        frames.append(Frame(bench.rng, num_ant, group=150 + index, mode=mode, width=width,
                            mask=random_mask(pick, num_ant, 2), blocks=[blocks, 0, 0, 0],
                            t=pick.randrange(1 << 32), walsh=walsh, extremes=0.1))
    for frame in frames:
        assert np.all(frame.walsh.weights(num_ant, frame.t) == 1)
    await bench.send_watched(frames)
    await bench.finish(frames)


@cocotb.test()
async def test_walsh_slot_reopened(dut):
    """A frame's slot is reopened with new indices while its last unit holds on drain room."""
    bench = await new_bench(dut, 22)
    num_ant = bench.num_ant
    pick = bench.random
    old = random_walsh(pick, num_ant, 0, 0, 0xFFF0)
    new = Walsh(1, 0, 0, old.offset, [index ^ pick.randrange(1, WALSH_STEPS) for index in old.indices])
    first = Frame(bench.rng, num_ant, group=160, blocks=[1, 0, 0, 0], t=7, walsh=old)
    second = Frame(bench.rng, num_ant, group=161, blocks=[1, 0, 0, 0], t=8, walsh=new)
    frames = [first, second]
    last_unit = (first.group, 0, CHANNELS - 1)

    # Stimulus check: with the new entry some antennas of block 0, but not
    # all, change sign at the first frame's last time, so a sign formed from
    # the new entry there changes cross products
    ants = slice(0, DIM // 2)
    changed = old.weights(num_ant, first.t)[ants, -1] != new.weights(num_ant, first.t)[ants, -1]
    assert 0 < np.count_nonzero(changed) < DIM // 2, f"sign changes at the last time: {changed}"

    bench.total_frames = len(frames)
    await bench.load(first)
    await bench.command(first)

    # Withhold room once the unit before the last has reserved, so the head
    # holds at the hold pass of the frame's last unit
    while (int(dut.reserve_counts.value) & 0xFFFFFFFF) < CHANNELS - 1:
        await RisingEdge(dut.clk)
    bench.room_override = 0

    # The slot is released after the last read; reopen it with the new entry
    await bench.load(second, slots=(first.slot,))
    await ReadOnly()
    assert int(dut.head_hold.value), "the head no longer holds the first frame's last unit"
    assert last_unit in bench.pending, "the first frame's last unit finished before the reopen"
    await RisingEdge(dut.clk)
    await bench.command(second)
    for _ in range(100):
        await RisingEdge(dut.clk)
    assert last_unit in bench.pending
    bench.room_override = (1 << bench.num_eng) - 1
    await bench.finish(frames)
    assert second.slot == first.slot


# ----------------------------------------------------------------------------
# Beam frame hand-off
# ----------------------------------------------------------------------------
def beam_word(enables, shifts=(0, 0, 0, 0), bank=0):
    """Beam fields {bank, shifts, enables} of a frame command (interface 8.1)."""
    word = enables << BEAM_ENABLE_LSB | bank << BEAM_BANK_LSB
    for beam, shift in enumerate(shifts):
        word |= shift << (BEAM_SHIFT_LSB + BEAM_SHIFT_W * beam)
    return word


@cocotb.test()
async def test_beam_handoff(dut):
    """Frames that enable a beam are handed off with their acquire; frames with beams off are not."""
    bench = await new_bench(dut, 23)
    num_ant = bench.num_ant
    pick = bench.random
    block0 = [1, 0, 0, 0]

    def shifts():
        return [pick.randrange(16) for _ in range(NUM_BEAMS)]

    frames = [
        Frame(bench.rng, num_ant, group=170, blocks=block0, t=0xFFFF_FFF0,
              mask=random_mask(pick, num_ant, 3), walsh=random_walsh(pick, num_ant, 2, 1, 0x1234),
              beam=beam_word(0b0101, shifts(), 1)),
        # Shifts and bank set, every enable clear: no hand-off
        Frame(bench.rng, num_ant, group=171, blocks=block0, t=0x10,
              beam=beam_word(0, (15, 15, 15, 15), 1)),
        Frame(bench.rng, num_ant, group=172, mode=PARALLEL, width=8,
              blocks=[pair_blocks(num_ant, [0]), 0, 0, 0], t=0x8000_0000,
              mask=random_mask(pick, num_ant, 1), beam=beam_word(0b1000, shifts(), 0)),
        # Every tile skipped: acquired, handed off and released as usual
        Frame(bench.rng, num_ant, group=173, blocks=[0, 0, 0, 0], halves=0, firsts=0, t=0x11,
              beam=beam_word(0b1111, shifts(), 1)),
        Frame(bench.rng, num_ant, group=174, blocks=block0, t=0x12,
              walsh=random_walsh(pick, num_ant, 8, 255, 0xFF00), beam=beam_word(0b0010)),
    ]
    beamed = [f for f in frames if f.beam & ((1 << NUM_BEAMS) - 1)]
    assert len(beamed) == 4

    # hx_beam releases the first frame long before compute, the 8-bit frame
    # and the skipped frame well after compute's release, and the last frame
    # soon after it
    plan = {0: ("handoff", 40), 1: ("release", 3000), 2: ("release", 1500), 3: ("release", 1)}

    def release(handoff):
        # A hand-off beyond the plan is released at once and fails the check below
        return plan.get(len(bench.handoffs) - 1, ("handoff", 1))

    bench.beam_release = release
    cocotb.start_soon(bench.send(frames, load_all_first=False))
    await bench.finish(frames)
    while bench.beam_waiting:
        await RisingEdge(dut.clk)
    for _ in range(5):
        await RisingEdge(dut.clk)

    expected = [{
        "slot": f.slot, "slot2": f.slot2, "t": f.t, "group": f.group,
        "mask": sum(bit << a for a, bit in enumerate(f.mask)), "width": int(f.width == 8),
        "walsh": f.walsh.word(), "beam": f.beam, "acquired": True, "acquire_slot": f.slot,
    } for f in beamed]
    assert bench.handoffs == expected, f"hand-offs {bench.handoffs}, expected {expected}"
    assert beamed[1].slot2 != beamed[1].slot
    assert bench.beam_done_count == len(beamed)
    assert int(dut.slot_owed.value) == 0, "a slot is still owed"
    assert int(dut.slot_errors.value) == 0, "frame buffer ownership error"
    assert sorted(bench.free_slots) == list(range(SLOTS))
