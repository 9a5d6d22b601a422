# ============================================================================
# test_hx_dump.py : integration record and boundary tests
# ============================================================================

import json
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, SimTimeoutError, Timer, with_timeout
from unit_ports import NamedPorts, Waiters

DUMP_SOURCES = [
    "rtl/hx_dump.v",
    "rtl/hx_ram_sp.v",
    "rtl/hx_ram_macro.v",
    "syn/macros/fakeram7_256x32.v",
    "dv/checkers/hx_handshake_checker.sv",
    "dv/checkers/hx_fifo_checker.sv",
    "dv/checkers/hx_reg_slice_checker.sv",
    "dv/checkers/hx_ram_sp_checker.sv",
    "dv/checkers/hx_reset_sync_checker.sv",
    "dv/checkers/hx_clock_gate_checker.sv",
    "dv/checkers/hx_common_binds.sv",
    "dv/checkers/hx_dump_checker.sv",
    "dv/checkers/hx_dump_binds.sv",
]

# The common checker list also binds the other units' checkers, so this unit
# bench names its own and leaves that list out. The small build runs the count
# RAM on its macro models, the large build on flops.
SUITES = [
    {
        "name": "hx_dump_large",
        "toplevel": "hx_dump",
        "sources": DUMP_SOURCES,
        "includes": ["rtl"],
        "defines": {"HX_BUILD_LARGE": 1},
        "parameters": {},
        "checkers": False,
        "timeout_s": 900,
        "units": ["hx_dump"],
    },
    {
        "name": "hx_dump_small",
        "toplevel": "hx_dump",
        "sources": DUMP_SOURCES,
        "includes": ["rtl"],
        "defines": {"HX_BUILD_SMALL": 1, "HX_USE_MACROS": 1},
        "parameters": {},
        "checkers": False,
        "timeout_s": 900,
        "units": ["hx_dump"],
    },
]

# ----------------------------------------------------------------------------
# Figures from the interface specification (sections 1.1, 1.2, 6.1, 8.1)
# ----------------------------------------------------------------------------
CLOCK_NS = 2
SUBS = 4
BEAM_W = 21
COUNT_MASK = (1 << 11) - 1
FREE, ACCUM, CLOSING, READOUT = 0, 1, 2, 3
# A record_done is never driven this soon after a token is taken, so that the
# reference sees it on the same side of the token's decision as the design.
DECISION_CYCLES = 24


def build():
    defines = json.loads(os.environ.get("HX_DEFINES", "{}"))
    if "HX_BUILD_SMALL" in defines:
        return {"ants": 32, "blocks": 4}
    return {"ants": 64, "blocks": 8}


def make_cfg(mode=0, width=0, interval=0, groups=1):
    return mode | (width << 1) | (interval << 2) | (groups << 6)


def make_walsh(enable=0, step=0, blank=0, offset=0):
    """Walsh fields of a token: {offset, blank, step, enable} (interface 8.1)."""
    return enable | (step << 1) | (blank << 5) | (offset << 13)


def low_blocks(count):
    return (1 << count) - 1


class Config:
    """Configuration in force: global fields and per-subarray mask, interval, epoch."""

    def __init__(self, blocks, mode=0, width=0, groups=1, intervals=(0, 0, 0, 0)):
        self.mode = mode
        self.width = width
        self.groups = groups
        self.blocks = list(blocks) + [0] * (SUBS - len(blocks))
        self.intervals = list(intervals) + [0] * (SUBS - len(intervals))
        self.epochs = [0] * SUBS
        self.walsh = 0

    def commit(self, names=None, blocks=None, intervals=None, mode=None, groups=None,
               walsh=None):
        """Apply a commit; named subarrays toggle their epoch (a start names all)."""
        names = range(SUBS) if names is None else names
        for sub in names:
            if blocks is not None and sub < len(blocks):
                self.blocks[sub] = blocks[sub]
            if intervals is not None and sub < len(intervals):
                self.intervals[sub] = intervals[sub]
            self.epochs[sub] ^= 1
        if mode is not None:
            self.mode = mode
        if groups is not None:
            self.groups = groups
        if walsh is not None:
            self.walsh = make_walsh(*walsh)

    def token(self, t, group, mask, slot=0, slot2=None):
        return {
            "stop": 0,
            "t": t & 0xFFFFFFFF,
            "group": group,
            "slot": slot,
            "slot2": slot if slot2 is None else slot2,
            "mask": mask,
            "cfg": make_cfg(self.mode, self.width, self.intervals[0], self.groups),
            "blocks": sum(self.blocks[s] << (8 * s) for s in range(SUBS)),
            "intervals": sum(self.intervals[s] << (4 * s) for s in range(SUBS)),
            "epochs": sum(self.epochs[s] << s for s in range(SUBS)),
            "walsh": self.walsh,
        }


def token_fields(token):
    cfg = token["cfg"]
    return {
        "mode": cfg & 1,
        "global": cfg & ~(0xF << 2),
        "groups": (cfg >> 6) & 0x1FF,
        "blocks": [(token["blocks"] >> (8 * s)) & 0xFF for s in range(SUBS)],
        "intervals": [(token["intervals"] >> (4 * s)) & 0xF for s in range(SUBS)],
        "epochs": [(token["epochs"] >> s) & 1 for s in range(SUBS)],
    }


# ----------------------------------------------------------------------------
# Reference model of the records (interface sections 6.1, 6.2, 7.3, 8.7)
# ----------------------------------------------------------------------------
class Record:
    def __init__(self):
        self.state = FREE
        self.cfg = 0
        self.blocks = 0
        self.index = 0
        self.mode = 0
        self.error = False
        self.walsh = 0
        self.counts = {}
        self.saturated = set()
        self.last_frame = -1


class Model:
    def __init__(self):
        self.reset()

    def reset(self):
        self.records = [Record() for _ in range(2 * SUBS)]
        self.current = [None] * SUBS
        self.epochs = [0] * SUBS
        self.close_order = []
        self.taken = 0
        self.pending = None
        self.frames_issued = 0
        self.frames_done = 0
        self.holds = 0
        self.expected_frames = deque()
        self.stop_waiting = False
        self.stop_done = 0
        self.opened = []

    def all_free(self):
        return all(record.state == FREE for record in self.records)

    def token(self, token):
        """Step 1 at once, steps 2 and 3 now or when a record frees."""
        assert self.pending is None, "model given a token while one is held"
        if token["stop"]:
            for sub in range(SUBS):
                self.close(sub)
            self.stop_waiting = True
            self.check_stop()
            return
        fields = token_fields(token)
        had = {}
        for sub in range(SUBS):
            half = self.current[sub]
            if half is None:
                continue
            record = self.records[2 * sub + half]
            blocks = fields["blocks"][sub]
            interval = fields["intervals"][sub]
            if (not blocks or fields["epochs"][sub] != self.epochs[sub]
                    or (token["t"] >> interval) != record.index or blocks != record.blocks
                    or self.sub_cfg(token, sub) != record.cfg):
                had[sub] = half
                self.close(sub)
        opening = [s for s in range(SUBS) if fields["blocks"][s] and self.current[s] is None]
        self.pending = (token, fields, opening, had)
        if not self.try_open():
            self.holds += 1

    @staticmethod
    def sub_cfg(token, sub):
        interval = (token["intervals"] >> (4 * sub)) & 0xF
        return (token["cfg"] & ~(0xF << 2)) | (interval << 2)

    def close(self, sub):
        half = self.current[sub]
        if half is None:
            return
        self.records[2 * sub + half].state = CLOSING
        self.close_order.append(2 * sub + half)
        self.current[sub] = None

    def can_open(self, sub, half, fields):
        if self.records[2 * sub + half].state != FREE:
            return False
        for other in range(SUBS):
            record = self.records[2 * other + half]
            if other == sub or record.state == FREE:
                continue
            if record.mode != fields["mode"] or record.blocks & fields["blocks"][sub]:
                return False
        return True

    def try_open(self):
        token, fields, opening, had = self.pending
        choice = {}
        for sub in opening:
            if sub in had:
                half = 1 - had[sub]
                if not self.can_open(sub, half, fields):
                    return False
            elif self.can_open(sub, 0, fields):
                half = 0
            elif self.can_open(sub, 1, fields):
                half = 1
            else:
                return False
            choice[sub] = half
        for sub, half in choice.items():
            record = self.records[2 * sub + half]
            record.state = ACCUM
            record.cfg = self.sub_cfg(token, sub)
            record.mode = fields["mode"]
            record.blocks = fields["blocks"][sub]
            record.index = token["t"] >> fields["intervals"][sub]
            record.error = False
            record.walsh = token["walsh"]
            self.current[sub] = half
            self.epochs[sub] = fields["epochs"][sub]
            self.opened.append(2 * sub + half)
        halves = 0
        firsts = 0
        group = token["group"]
        for sub in range(SUBS):
            if not fields["blocks"][sub]:
                continue
            half = self.current[sub]
            record = self.records[2 * sub + half]
            count = record.counts.get(group, 0)
            halves |= half << sub
            firsts |= int(count == 0) << sub
            record.counts[group] = (count + 1) & COUNT_MASK
            record.last_frame = self.frames_issued
        self.frames_issued += 1
        self.expected_frames.append({
            "slot": token["slot"], "slot2": token["slot2"], "group": group,
            "mask": token["mask"], "cfg": token["cfg"], "blocks": token["blocks"],
            "halves": halves, "firsts": firsts, "t": token["t"], "walsh": token["walsh"],
            "beam": token["beam"],
        })
        self.pending = None
        return True

    def frame_done(self):
        self.frames_done += 1

    def written(self, number):
        return self.records[number].last_frame < self.frames_done

    def next_offer(self):
        if self.taken < len(self.close_order):
            return self.close_order[self.taken]
        return None

    def take(self, number):
        self.records[number].state = READOUT
        self.taken += 1

    def record_done(self):
        number = self.close_order.pop(0)
        self.taken -= 1
        self.records[number].state = FREE
        if self.pending is not None:
            self.try_open()
        self.check_stop()
        return number

    def check_stop(self):
        if self.stop_waiting and self.all_free():
            self.stop_waiting = False
            self.stop_done += 1

    def info(self, number, group, clear):
        record = self.records[number]
        result = (record.counts.get(group, 0), group in record.saturated)
        if clear:
            record.counts[group] = 0
            record.saturated.discard(group)
        return result


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, seed=0, done_delay=(10, 60), frm_pause=0.2, update_pause=0.2,
                 readout_delay=(4, 40)):
        self.dut = dut
        self.build = build()
        self.ants = self.build["ants"]
        self.full_mask = (1 << self.ants) - 1
        self.rng = random.Random(seed)
        self.model = Model()
        self.ports = NamedPorts(dut)
        self.read = self.ports.read
        self.drive = self.ports.drive
        self.waiters = Waiters()
        self.done_delay = done_delay
        self.frm_pause = frm_pause
        self.update_pause = update_pause
        self.readout_delay = readout_delay
        self.cycle = 0
        self.errors = []
        self.in_reset = True
        # Knobs that tests set
        self.done_hold = False
        self.take_hold = False
        self.readout_hold = False
        self.sat_rate = 0.0
        self.err_rate = 0.0
        self.wgt_sweep_cycles = 0
        self.info_plan = None
        self.hold_after = None
        self.clear_state()

    def clear_state(self):
        self.tokens = deque()
        self.current_token = None
        self.last_accept = -DECISION_CYCLES
        self.last_done = -DECISION_CYCLES
        self.done_queue = deque()
        self.done_due = 0
        self.frames_seen = []
        self.frame_cycles = []
        self.updates_seen = 0
        self.update_busy = 0
        self.held_pulses = 0
        self.stop_pulses = 0
        self.offers = []
        self.taken = deque()
        self.readout = None
        self.readout_list = []
        self.events = deque()
        self.done_pending = False
        self.info_log = []
        self.wgt_sweep_left = self.wgt_sweep_cycles
        self.token_latency = []

    async def wait_until(self, condition, limit, what="condition"):
        """Wait for condition; a mismatch seen by the cycle loop ends the wait at once."""
        if not condition():
            event = self.waiters.add(lambda: bool(self.errors) or condition())
            try:
                await with_timeout(event.wait(), limit * CLOCK_NS, "ns")
            except SimTimeoutError as error:
                self.check_errors()
                raise AssertionError(f"{what} not reached within {limit} cycles") from error
        self.check_errors()

    def check_errors(self):
        assert not self.errors, "\n".join(self.errors[:10])

    async def start(self, watchdog_cycles):
        dut = self.dut
        dut.rst.value = 1
        for name in ("s_tok_valid", "s_tok_stop", "s_tok_t", "s_tok_group", "s_tok_slot",
                     "s_tok_slot2", "s_tok_mask", "s_tok_cfg", "s_tok_blocks",
                     "s_tok_intervals", "s_tok_epochs", "s_tok_walsh", "s_tok_beam",
                     "m_frm_ready",
                     "frame_done",
                     "sat_event", "sat_region", "sat_sub", "sat_group", "err_valid",
                     "err_region", "err_sub", "m_update_ready", "wgt_update_busy",
                     "wgt_sweep_busy", "m_record_ready", "record_done", "s_info_valid",
                     "s_info_sub", "s_info_region", "s_info_group", "s_info_clear"):
            getattr(dut, name).value = 0
        await Timer(CLOCK_NS // 2, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        cocotb.start_soon(self.watchdog(watchdog_cycles))
        cocotb.start_soon(self.environment())
        await self.reset()

    async def watchdog(self, limit):
        await Timer(limit * CLOCK_NS, unit="ns")
        raise AssertionError(f"cycle watchdog: test ran past {limit} cycles")

    async def reset(self, cycles=4, wait_sweep=True):
        self.in_reset = True
        self.drive("rst", 1)
        await ClockCycles(self.dut.clk, cycles)
        self.model.reset()
        self.clear_state()
        self.drive("rst", 0)
        self.in_reset = False
        await RisingEdge(self.dut.clk)
        if wait_sweep:
            await self.wait_until(lambda: not self.read("sweep_busy"), 2000, "sweep end")

    # Stimulus
    def send(self, config, t, group, mask=None):
        if mask is None:
            mask = self.full_mask
        slot = self.rng.randrange(6)
        slot2 = self.rng.randrange(6) if config.width else slot
        token = config.token(t, group, mask, slot, slot2)
        # Beam fields ride with the frame command only
        token["beam"] = self.rng.getrandbits(BEAM_W)
        self.tokens.append(token)

    def stop(self):
        self.tokens.append({"stop": 1, "t": 0, "group": 0, "slot": 0, "slot2": 0, "mask": 0,
                            "cfg": 0, "blocks": self.rng.getrandbits(32),
                            "intervals": self.rng.getrandbits(16),
                            "epochs": self.rng.getrandbits(4),
                            "walsh": self.rng.getrandbits(29),
                            "beam": self.rng.getrandbits(BEAM_W)})

    def sat(self, sub, half, group):
        self.events.append(("sat", sub, half, group))

    def mem_error(self, sub, half):
        self.events.append(("err", sub, half, 0))

    # Cycle loop: every stand-in unit and every monitor
    async def environment(self):
        read = self.read
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if self.in_reset:
                self.idle_inputs()
                if self.waiters:
                    self.waiters.wake()
                continue
            try:
                self.step()
            except AssertionError as error:
                self.errors.append(str(error))
            if read("token_held"):
                self.held_pulses += 1
            if read("stop_done"):
                self.stop_pulses += 1
            if self.waiters:
                self.waiters.wake()

    def idle_inputs(self):
        drive = self.drive
        self.current_token = None
        for name in ("s_tok_valid", "frame_done", "sat_event", "err_valid", "record_done",
                     "s_info_valid", "m_record_ready", "m_frm_ready", "m_update_ready",
                     "wgt_update_busy"):
            drive(name, 0)
        drive("wgt_sweep_busy", int(self.wgt_sweep_cycles > 0))

    def step(self):
        read = self.read
        drive = self.drive
        rng = self.rng
        model = self.model

        # Record done at this edge, before any token of the same edge
        if self.done_pending:
            self.done_pending = False
            number = model.record_done()
            if self.taken.popleft() != number:
                raise AssertionError(f"record_done freed {number} out of order")

        # Token taken at this edge
        if self.current_token is not None and read("s_tok_ready"):
            model.token(self.current_token)
            self.current_token["accepted"] = self.cycle
            self.last_accept = self.cycle
            self.current_token = None
            drive("s_tok_valid", 0)
        if self.current_token is None and self.tokens and rng.random() < 0.6:
            token = self.current_token = self.tokens.popleft()
            drive("s_tok_stop", token["stop"])
            drive("s_tok_t", token["t"])
            drive("s_tok_group", token["group"])
            drive("s_tok_slot", token["slot"])
            drive("s_tok_slot2", token["slot2"])
            drive("s_tok_mask", token["mask"])
            drive("s_tok_cfg", token["cfg"])
            drive("s_tok_blocks", token["blocks"])
            drive("s_tok_intervals", token["intervals"])
            drive("s_tok_epochs", token["epochs"])
            drive("s_tok_walsh", token["walsh"])
            drive("s_tok_beam", token["beam"])
            drive("s_tok_valid", 1)
            self.last_token = token

        # Frame commands against the reference
        if read("m_frm_valid") and read("m_frm_ready"):
            command = {
                "slot": read("m_frm_slot"), "slot2": read("m_frm_slot2"),
                "group": read("m_frm_group"), "mask": read("m_frm_mask"),
                "cfg": read("m_frm_cfg"), "blocks": read("m_frm_blocks"),
                "halves": read("m_frm_halves"), "firsts": read("m_frm_firsts"),
                "t": read("m_frm_t"), "walsh": read("m_frm_walsh"),
                "beam": read("m_frm_beam"),
            }
            position = len(self.frames_seen)
            self.frames_seen.append(command)
            self.frame_cycles.append(self.cycle)
            if not model.expected_frames:
                raise AssertionError(f"unexpected frame command {command}")
            expected = model.expected_frames.popleft()
            if command != expected:
                raise AssertionError(f"frame {position}: got {command}, want {expected}")
            self.done_due = max(self.done_due + 1, self.cycle + rng.randint(*self.done_delay))
            self.done_queue.append(self.done_due)
            self.frame_hazards(command)
        drive("m_frm_ready", int(rng.random() >= self.frm_pause))

        # Weight updates
        if read("m_update_valid") and read("m_update_ready"):
            self.updates_seen += 1
            self.update_busy = rng.randint(0, 6)
        drive("m_update_ready", int(rng.random() >= self.update_pause))
        drive("wgt_update_busy", int(self.update_busy > 0))
        if self.update_busy:
            self.update_busy -= 1

        # Frame completion in order
        fire = (not self.done_hold and self.done_queue and self.done_queue[0] <= self.cycle)
        if fire:
            self.done_queue.popleft()
            model.frame_done()
        drive("frame_done", int(bool(fire)))

        # Saturation and memory error reports
        drive("sat_event", 0)
        drive("err_valid", 0)
        if self.events:
            kind, sub, half, group = self.events.popleft()
            record = model.records[2 * sub + half]
            if kind == "sat":
                record.saturated.add(group)
                drive("sat_sub", sub)
                drive("sat_region", half)
                drive("sat_group", group)
                drive("sat_event", 1)
            else:
                record.error = True
                drive("err_sub", sub)
                drive("err_region", half)
                drive("err_valid", 1)

        self.readout_step()

        if self.wgt_sweep_left:
            self.wgt_sweep_left -= 1
        drive("wgt_sweep_busy", int(self.wgt_sweep_left > 0))

    def frame_hazards(self, command):
        """hx_lta stand-in: saturation and errors of the records of a frame."""
        for sub in range(SUBS):
            if not (command["blocks"] >> (8 * sub)) & 0xFF:
                continue
            half = (command["halves"] >> sub) & 1
            if self.rng.random() < self.sat_rate:
                self.sat(sub, half, command["group"])
            if self.rng.random() < self.err_rate:
                self.mem_error(sub, half)

    # hx_readout stand-in: takes records, fetches every group, frees them
    def readout_step(self):
        read = self.read
        drive = self.drive
        rng = self.rng
        model = self.model

        if read("m_record_valid") and read("m_record_ready"):
            offer = {
                "number": 2 * read("m_record_sub") + read("m_record_region"),
                "index": read("m_record_index"), "cfg": read("m_record_cfg"),
                "blocks": read("m_record_blocks"), "error": read("m_record_error"),
                "walsh": read("m_record_walsh"),
            }
            self.offers.append(offer)
            number = model.next_offer()
            if offer["number"] != number:
                raise AssertionError(f"record {offer['number']} offered, want {number}")
            if not model.written(number):
                raise AssertionError(f"record {number} offered before its frames were done")
            record = model.records[number]
            want = {"number": number, "index": record.index & 0xFFFFFFFF, "cfg": record.cfg,
                    "blocks": record.blocks, "error": int(record.error),
                    "walsh": record.walsh}
            if offer != want:
                raise AssertionError(f"record offer {offer}, want {want}")
            model.take(number)
            self.taken.append(number)
            groups = (record.cfg >> 6) & 0x1FF
            plan = list(range(groups))
            self.readout_queue_add(number, plan)
        drive("m_record_ready", int(len(self.taken) < 2 and not self.take_hold
                                    and rng.random() < 0.7))

        # Information transfer at this edge
        if self.readout is not None and self.readout.get("asked") and read("s_info_ready"):
            number, group, clear = self.readout["asked"]
            frames, saturated = read("info_frames"), read("info_saturated")
            want = model.info(number, group, clear)
            self.info_log.append((number, group, clear, frames, saturated))
            if (frames, bool(saturated)) != want:
                raise AssertionError(
                    f"info record {number} group {group}: got {(frames, saturated)}, want {want}")
            self.readout["asked"] = None
            self.readout["wait"] = rng.randint(0, 3)
            drive("s_info_valid", 0)
            if self.hold_after is not None and len(self.info_log) >= self.hold_after:
                self.readout_hold = True
                self.hold_after = None

        if self.readout is None and self.readout_list:
            number, plan = self.readout_list[0]
            self.readout = {"number": number, "plan": list(plan), "asked": None, "wait": 0,
                            "done_wait": None}
        state = self.readout
        if state is None or self.readout_hold:
            return
        if state["asked"] is not None:
            return
        if state["wait"]:
            state["wait"] -= 1
            return
        if state["plan"]:
            group = state["plan"].pop(0)
            clear = 1
            if self.info_plan is not None:
                clear = self.info_plan(state["number"], group)
            state["asked"] = (state["number"], group, clear)
            drive("s_info_sub", state["number"] // 2)
            drive("s_info_region", state["number"] % 2)
            drive("s_info_group", group)
            drive("s_info_clear", clear)
            drive("s_info_valid", 1)
            return
        if state["done_wait"] is None:
            state["done_wait"] = rng.randint(*self.readout_delay)
        if state["done_wait"]:
            state["done_wait"] -= 1
            return
        # record_done only away from a token's decision
        if (self.cycle - self.last_accept < DECISION_CYCLES
                or self.cycle - self.last_done < DECISION_CYCLES):
            return
        drive("record_done", 1)
        cocotb.start_soon(self.drop_done())
        self.done_pending = True
        self.last_done = self.cycle
        self.readout_list.pop(0)
        self.readout = None

    async def drop_done(self):
        await RisingEdge(self.dut.clk)
        self.drive("record_done", 0)

    def readout_queue_add(self, number, plan):
        self.readout_list.append((number, plan))

    # Checks
    async def drain(self, limit=20000, expect_stop=True):
        """Run until every token is handled and, after a stop, stop_done is seen."""
        await self.wait_until(lambda: not self.tokens and self.current_token is None
                              and self.model.pending is None and not self.model.expected_frames,
                              limit, "tokens handled")
        if expect_stop:
            await self.wait_until(lambda: self.stop_pulses >= self.model.stop_done
                                  and self.model.stop_done > 0 and not self.model.stop_waiting,
                                  limit, "stop_done")
        await ClockCycles(self.dut.clk, 8)

    def record_states(self):
        value = self.read("record_state")
        return [(value >> (2 * r)) & 3 for r in range(2 * SUBS)]

    def finish(self):
        assert not self.errors, "\n".join(self.errors[:10])
        assert self.held_pulses == self.model.holds, \
            f"token_held pulsed {self.held_pulses} times, reference {self.model.holds}"
        assert self.stop_pulses == self.model.stop_done, \
            f"stop_done pulsed {self.stop_pulses} times, reference {self.model.stop_done}"
        assert not self.model.expected_frames, f"{len(self.model.expected_frames)} frames missing"
        assert self.updates_seen == len(self.frames_seen), \
            f"{self.updates_seen} updates for {len(self.frames_seen)} frames"


async def new_bench(dut, seed=1, watchdog=40000, **options):
    bench = Bench(dut, seed=seed, **options)
    await bench.start(watchdog)
    return bench


def whole_array(bench, **options):
    return Config([low_blocks(bench.build["blocks"])], **options)


def split_halves(bench):
    """Blocks of the lower and upper half of the array."""
    half = bench.build["blocks"] // 2
    return low_blocks(half), low_blocks(half) << half


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_record_cycle(dut):
    """One subarray at n = 1 over three integrations: every transition, counts and first marks."""
    bench = await new_bench(dut, seed=11)
    config = whole_array(bench, groups=2, intervals=(1,))
    seen = set()
    for t in range(6):
        for group in range(2):
            bench.send(config, t, group)
    bench.stop()

    async def watch():
        previous = bench.record_states()
        while True:
            await RisingEdge(dut.clk)
            states = bench.record_states()
            for number in range(2 * SUBS):
                if states[number] != previous[number]:
                    seen.add((number, previous[number], states[number]))
            previous = states

    cocotb.start_soon(watch())
    await bench.drain()
    bench.finish()
    for half in range(2):
        for step in ((FREE, ACCUM), (ACCUM, CLOSING), (CLOSING, READOUT), (READOUT, FREE)):
            assert (half, *step) in seen, f"record {half} never went {step}"
    firsts = [frame["firsts"] & 1 for frame in bench.frames_seen]
    assert firsts == [1, 1, 0, 0] * 3, f"first marks {firsts}"
    assert [offer["number"] for offer in bench.offers] == [0, 1, 0]
    assert all(frames == 2 for _, _, _, frames, _ in bench.info_log)


@cocotb.test()
async def test_epoch_interval_step(dut):
    """An interval increase with an equal index still starts a record, by the epoch."""
    bench = await new_bench(dut, seed=12)
    config = whole_array(bench)
    for t in range(2):
        bench.send(config, t, 0)
    config.commit(intervals=(1,))
    for t in range(2, 6):
        bench.send(config, t, 0)
    config.commit()
    bench.send(config, 6, 0)
    bench.stop()
    await bench.drain()
    bench.finish()
    indices = [offer["index"] for offer in bench.offers]
    assert indices == [0, 1, 1, 2, 3], f"record indices {indices}"


@cocotb.test()
async def test_epoch_same_config(dut):
    """An epoch change alone, at an equal index and configuration, starts a record."""
    bench = await new_bench(dut, seed=27)
    config = whole_array(bench, intervals=(1,))
    bench.send(config, 0, 0)
    config.commit()
    bench.send(config, 1, 0)
    bench.stop()
    await bench.drain()
    bench.finish()
    assert [offer["number"] for offer in bench.offers] == [0, 1]
    assert [frame["firsts"] for frame in bench.frames_seen] == [1, 1]


@cocotb.test()
async def test_step_order(dut):
    """A token ends a record in half 0 and opens another subarray's record in half 0."""
    bench = await new_bench(dut, seed=13)
    lower, upper = split_halves(bench)
    config = Config([lower])
    bench.send(config, 0, 0)
    config.commit(names=(0, 1), blocks=[0, upper, 0, 0])
    bench.send(config, 1, 0)
    bench.stop()
    await bench.drain()
    bench.finish()
    last = bench.frames_seen[-1]
    assert last["halves"] == 0 and last["firsts"] == 0b10, f"last frame {last}"
    assert bench.held_pulses == 0


@cocotb.test()
async def test_new_subarray_half(dut):
    """A new subarray takes half 0, then the only free half, then waits for either."""
    bench = await new_bench(dut, seed=14)
    lower, upper = split_halves(bench)
    blocks_all = lower | upper

    # Both halves free after the start
    config = Config([lower, upper])
    bench.send(config, 0, 0)
    await bench.drain(expect_stop=False)
    assert bench.frames_seen[-1]["halves"] == 0

    # Only half 1 free: the record just closed in half 0 meets the new mask
    config.commit(blocks=[blocks_all, 0, 0, 0])
    bench.send(config, 1, 0)
    bench.send(config, 2, 0)
    await bench.drain(expect_stop=False)
    await bench.wait_until(lambda: bench.record_states()[1] == FREE, 4000, "record 1 read out")
    held = bench.held_pulses
    config.commit(blocks=[lower, upper, 0, 0])
    bench.send(config, 3, 0)
    await bench.drain(expect_stop=False)
    assert bench.frames_seen[-1]["halves"] == 0b11, bench.frames_seen[-1]
    assert bench.held_pulses == held, "split token held"

    # Neither at once: both halves hold records that meet the new mask
    bench.stop()
    await bench.drain()
    config.commit(blocks=[blocks_all, 0, 0, 0])
    bench.readout_hold = True
    for t in range(10, 12):
        bench.send(config, t, 0)
    await bench.wait_until(lambda: len(bench.frames_seen) == 6, 4000, "frames 10 and 11")
    held = bench.held_pulses
    config.commit(blocks=[lower, upper, 0, 0])
    bench.send(config, 12, 0)
    await bench.wait_until(lambda: bench.held_pulses == held + 1, 4000, "held token")
    await ClockCycles(dut.clk, 200)
    assert len(bench.frames_seen) == 6
    bench.readout_hold = False
    bench.stop()
    await bench.drain()
    bench.finish()
    assert bench.frames_seen[6]["halves"] == 0b00, bench.frames_seen[6]


async def reopen_case(dut, move):
    bench = await new_bench(dut, seed=15 + move)
    lower, upper = split_halves(bench)
    config = whole_array(bench, groups=2)
    if move:
        config.blocks[0] = lower
    for group in range(2):
        bench.send(config, 0, group)
    bench.send(config, 1, 0)
    # The readout takes record 0, fetches group 0 and stops
    bench.hold_after = 1
    await bench.wait_until(lambda: len(bench.info_log) >= 1, 4000, "first group read")
    bench.send(config, 1, 1)
    if move:
        config.commit(blocks=[upper, 0, 0, 0])
    bench.send(config, 2, 0)
    await bench.wait_until(lambda: bench.held_pulses == 1, 4000, "held token")
    await ClockCycles(dut.clk, 400)
    assert len(bench.frames_seen) == 4, "token opened a record still in READOUT"
    assert bench.record_states()[0] == READOUT
    assert len(bench.info_log) == 1
    bench.readout_hold = False
    bench.stop()
    await bench.drain()
    bench.finish()
    frame = bench.frames_seen[4]
    assert frame["halves"] == 0 and frame["firsts"] == 1, frame
    assert bench.info_log[1][:2] == (0, 1) and bench.info_log[1][3] == 1


@cocotb.test()
async def test_reopen_in_readout(dut):
    """A record in READOUT is not reopened; the token waits for record_done."""
    await reopen_case(dut, 0)


@cocotb.test()
async def test_reopen_in_readout_moved(dut):
    """As above, with a commit that moves the subarray to blocks the record lacks."""
    await reopen_case(dut, 1)


@cocotb.test()
async def test_split_opens_at_once(dut):
    """Splitting one subarray into two opens the new one in the free half without a hold."""
    bench = await new_bench(dut, seed=17)
    lower, upper = split_halves(bench)
    config = whole_array(bench)
    for t in range(3):
        bench.send(config, t, 0)
    await bench.drain(expect_stop=False)
    await bench.wait_until(lambda: bench.record_states()[1] == FREE, 4000, "half 1 free")
    held = bench.held_pulses
    config.commit(names=(0, 1), blocks=[lower, upper, 0, 0])
    bench.send(config, 3, 0)
    await bench.drain(expect_stop=False)
    assert bench.held_pulses == held, "split token held"
    bench.send(config, 4, 0)
    bench.stop()
    await bench.drain()
    bench.finish()
    assert bench.frames_seen[3]["halves"] == 0b11, bench.frames_seen[3]


@cocotb.test()
async def test_mode_change_opposite_halves(dut):
    """A mode change with subarrays in opposite halves waits for both readouts."""
    bench = await new_bench(dut, seed=18)
    lower, upper = split_halves(bench)
    config = Config([lower, upper], intervals=(0, 1))
    bench.send(config, 0, 0)
    bench.send(config, 1, 0)
    await bench.drain(expect_stop=False)
    assert bench.frames_seen[-1]["halves"] == 0b01
    bench.readout_hold = True
    await ClockCycles(dut.clk, 200)
    config.commit(mode=1)
    bench.send(config, 2, 0)
    await bench.wait_until(lambda: bench.held_pulses == 1, 4000, "held token")
    bench.readout_hold = False
    await bench.wait_until(lambda: len(bench.frames_seen) == 3, 8000, "mode change frame")
    assert not bench.readout_list, "token opened before both readouts ended"
    bench.stop()
    await bench.drain()
    bench.finish()
    assert bench.frames_seen[2]["halves"] == 0b10, bench.frames_seen[2]


@cocotb.test()
async def test_stop_close_order(dut):
    """A stop closes every record; one token or stop closing several offers by subarray."""
    bench = await new_bench(dut, seed=19)
    if bench.build["blocks"] == 8:
        blocks = [0x03, 0x0C, 0x30, 0xC0]
    else:
        blocks = [0x1, 0x2, 0x4, 0x8]
    config = Config(blocks, intervals=(0, 0, 1, 0))
    bench.send(config, 0, 0)
    bench.send(config, 1, 0)
    bench.stop()
    await bench.drain()
    # Stop with nothing open still completes
    bench.stop()
    await bench.drain()
    bench.finish()
    order = [offer["number"] for offer in bench.offers]
    assert order == [0, 2, 6, 1, 3, 4, 7], f"offer order {order}"
    assert bench.stop_pulses == 2


@cocotb.test()
async def test_frames_per_record(dut):
    """Records of different intervals reach READOUT only after their own frames are done."""
    bench = await new_bench(dut, seed=20)
    lower, upper = split_halves(bench)
    config = Config([lower, upper], groups=2, intervals=(1, 2))
    bench.done_hold = True
    for t in range(4):
        for group in range(2):
            bench.send(config, t, group)
    await bench.wait_until(lambda: len(bench.frames_seen) == 8, 6000, "frames of t 0 to 3")
    await ClockCycles(dut.clk, 100)
    assert not bench.offers, "record offered with frames in flight"
    # Release frames one at a time; record 0 holds the first four
    offered = []
    for released in range(1, 9):
        bench.done_hold = False
        await bench.wait_until(lambda: bench.model.frames_done >= released, 4000, "frame done")
        bench.done_hold = True
        await ClockCycles(dut.clk, 40)
        offered.append(len(bench.offers))
    assert offered == [0, 0, 0, 1, 1, 1, 1, 1], f"offers after each frame done {offered}"
    bench.done_hold = False
    bench.stop()
    await bench.drain()
    bench.finish()
    assert [offer["number"] for offer in bench.offers] == [0, 1, 2]


@cocotb.test()
async def test_saturation_and_errors(dut):
    """Saturation and memory errors mark only the record and group they name."""
    bench = await new_bench(dut, seed=21)
    lower, upper = split_halves(bench)
    config = Config([lower, upper], groups=3, intervals=(0, 1))
    bench.send(config, 0, 0)
    await bench.wait_until(lambda: len(bench.frames_seen) == 1, 2000, "first frame")
    bench.sat(0, 0, 2)
    bench.sat(1, 0, 1)
    bench.mem_error(1, 0)
    bench.mem_error(0, 0)
    for group in range(1, 3):
        bench.send(config, 0, group)
    bench.send(config, 1, 0)
    await bench.wait_until(lambda: len(bench.frames_seen) == 4, 2000, "first frame of t 1")
    bench.sat(0, 1, 0)
    bench.mem_error(0, 1)
    for group in range(1, 3):
        bench.send(config, 1, group)
    for t in range(2, 4):
        for group in range(3):
            bench.send(config, t, group)
    bench.stop()
    await bench.drain()
    bench.finish()
    flagged = [(n, g) for n, g, _, _, s in bench.info_log if s]
    assert sorted(flagged) == [(0, 2), (1, 0), (2, 1)], flagged
    errors = [(offer["number"], offer["error"]) for offer in bench.offers]
    assert errors == [(0, 1), (1, 1), (2, 1), (0, 0), (1, 0), (3, 0)], errors


@cocotb.test()
async def test_info_clear(dut):
    """An information request without clear changes nothing; with clear it zeroes the group."""
    bench = await new_bench(dut, seed=22)
    config = whole_array(bench, groups=2, intervals=(1,))
    asked = {}

    def plan(number, group):
        asked[(number, group)] = asked.get((number, group), 0) + 1
        return 1 if asked[(number, group)] > 1 else 0

    bench.info_plan = plan
    for t in range(2):
        for group in range(2):
            bench.send(config, t, group)
    await bench.wait_until(lambda: len(bench.frames_seen) == 1, 2000, "first frame")
    bench.sat(0, 0, 1)
    # Each group is asked twice: without clear, then with it
    original = bench.readout_queue_add

    def twice(number, groups):
        original(number, [group for group in groups for _ in range(2)])

    bench.readout_queue_add = twice
    for t in range(2, 4):
        for group in range(2):
            bench.send(config, t, group)
    bench.stop()
    await bench.drain()
    bench.finish()
    log = [(n, g, c, f, s) for n, g, c, f, s in bench.info_log if n == 0]
    assert log[0][2] == 0 and log[1][2] == 1 and log[0][3:] == log[1][3:] == (2, 0), log
    assert log[2][3:] == log[3][3:] == (2, 1), log


@cocotb.test()
async def test_first_marks(dut):
    """First marks per subarray and group, with groups arriving in key order."""
    bench = await new_bench(dut, seed=23)
    lower, upper = split_halves(bench)
    config = Config([lower, upper], groups=3, intervals=(1, 0))
    for t in range(4):
        for group in range(3):
            bench.send(config, t, group)
    bench.stop()
    await bench.drain()
    bench.finish()
    firsts = [frame["firsts"] for frame in bench.frames_seen]
    assert firsts == [0b11] * 3 + [0b10] * 3 + [0b11] * 3 + [0b10] * 3, firsts


@cocotb.test()
async def test_sweep(dut):
    """The sweep clears stale counts and sweep_busy waits for the weight sweep."""
    bench = Bench(dut, seed=24)
    bench.wgt_sweep_cycles = 600
    await bench.start(20000)
    config = whole_array(bench, groups=2)
    bench.take_hold = True
    for t in range(2):
        for group in range(2):
            bench.send(config, t, group)
    await bench.wait_until(lambda: len(bench.frames_seen) == 4, 4000, "frames")
    # Reset with counts in both halves, then check that nothing is taken early
    await bench.reset(wait_sweep=False)
    bench.take_hold = False
    start = bench.cycle
    bench.send(config, 4, 0)
    await bench.wait_until(lambda: not bench.read("sweep_busy"), 2000, "sweep end")
    busy = bench.cycle - start
    assert busy >= 590, f"sweep_busy low after {busy} cycles with the weight sweep at 600"
    assert not bench.frames_seen, "frame command during the sweep"
    bench.stop()
    await bench.drain()
    bench.finish()
    assert bench.frames_seen[0]["firsts"] == 1


@cocotb.test()
async def test_reset_held_token(dut):
    """Reset while a token is held, then a clean integration."""
    bench = await new_bench(dut, seed=25)
    config = whole_array(bench)
    bench.readout_hold = True
    for t in range(3):
        bench.send(config, t, 0)
    await bench.wait_until(lambda: bench.held_pulses == 1, 4000, "held token")
    await bench.reset()
    assert bench.read("record_state") == 0
    assert bench.read("s_tok_ready") == 1
    bench.readout_hold = False
    config.commit()
    for t in range(5, 8):
        bench.send(config, t, 0)
    bench.stop()
    await bench.drain()
    bench.finish()
    assert bench.frames_seen[0]["firsts"] == 1 and bench.frames_seen[0]["halves"] == 0


@cocotb.test()
async def test_full_rate_four_subarrays(dut):
    """Four subarrays at n = 0 with one group, a token every 200 cycles, none held."""
    bench = await new_bench(dut, seed=26, frm_pause=0.0, update_pause=0.0,
                            readout_delay=(2, 8), done_delay=(40, 80))
    if bench.build["blocks"] == 8:
        blocks = [0x03, 0x0C, 0x30, 0xC0]
    else:
        blocks = [0x1, 0x2, 0x4, 0x8]
    config = Config(blocks)
    latencies = []
    for t in range(16):
        bench.send(config, t, 0)
        start = bench.cycle
        await bench.wait_until(lambda: len(bench.frames_seen) == t + 1, 200, "frame command")
        latencies.append(bench.frame_cycles[-1] - bench.last_token["accepted"])
        await ClockCycles(dut.clk, 200 - (bench.cycle - start))
    bench.stop()
    await bench.drain()
    bench.finish()
    assert bench.held_pulses == 0
    dut._log.info("token transfer to frame command transfer: %d to %d cycles",
                  min(latencies), max(latencies))
    assert max(latencies) <= 40, f"token handling took {max(latencies)} cycles"


def random_partition(rng, blocks, mode):
    """Up to four disjoint masks; pairs of blocks stay together in parallel hand."""
    unit = 2 if mode else 1
    masks = [0] * SUBS
    for base in range(0, blocks, unit):
        owner = rng.randrange(SUBS + 1)
        if owner < SUBS:
            masks[owner] |= ((1 << unit) - 1) << base
    if not any(masks):
        masks[0] = (1 << unit) - 1
    return masks


def random_walsh(rng):
    """Legal Walsh fields (rule 7 of 5.3): p = 0 to 8 and B below 2^p."""
    step = rng.randint(0, 8)
    return (rng.randint(0, 1), step, rng.randrange(1 << step), rng.getrandbits(16))


async def random_stream(dut, seed, tokens):
    bench = await new_bench(dut, seed=seed, watchdog=120000, done_delay=(12, 300))
    rng = bench.rng
    # Walsh fields from a source of their own, so the other draws keep their seed
    walsh_rng = random.Random(seed + 1)
    blocks = bench.build["blocks"]
    config = Config(random_partition(rng, blocks, 0), groups=rng.randint(1, 3),
                    intervals=[rng.randint(0, 2) for _ in range(SUBS)])
    bench.sat_rate = 0.05
    bench.err_rate = 0.03
    t = rng.randrange(1 << 32)
    sent = 0
    while sent < tokens:
        roll = rng.random()
        if roll < 0.15:
            names = rng.sample(range(SUBS), rng.randint(1, SUBS))
            # A global change needs every subarray with blocks named
            named_all = sorted(names) == list(range(SUBS))
            mode = rng.randint(0, 1) if named_all else config.mode
            masks = random_partition(rng, blocks, mode) if named_all else None
            if masks is None:
                # Move blocks among the named subarrays only
                pool = 0
                for sub in names:
                    pool |= config.blocks[sub]
                masks = list(config.blocks)
                for sub in names:
                    masks[sub] = 0
                unit = 2 if config.mode else 1
                for base in range(0, blocks, unit):
                    if pool >> base & 1:
                        owner = rng.choice(names + [None])
                        if owner is not None:
                            masks[owner] |= ((1 << unit) - 1) << base
                if not any(masks):
                    continue
            config.commit(names=names, blocks=masks,
                          intervals=[rng.randint(0, 2) for _ in range(SUBS)], mode=mode,
                          groups=rng.randint(1, 3) if named_all else None,
                          walsh=random_walsh(walsh_rng) if named_all else None)
        elif roll < 0.20:
            bench.readout_hold = not bench.readout_hold
        for group in range(config.groups):
            bench.send(config, t, group, mask=rng.getrandbits(bench.ants))
            sent += 1
        t = (t + rng.choice((1, 1, 1, 2))) & 0xFFFFFFFF
        if rng.random() < 0.05:
            bench.readout_hold = False
            bench.stop()
            await bench.drain(limit=60000)
            config.commit()
        waited = 0
        while len(bench.tokens) > 4:
            await ClockCycles(dut.clk, 20)
            bench.check_errors()
            waited += 20
            if waited > 600:
                bench.readout_hold = False
        if bench.readout_hold and rng.random() < 0.3:
            await ClockCycles(dut.clk, rng.randint(50, 400))
            bench.readout_hold = False
    bench.readout_hold = False
    bench.stop()
    await bench.drain(limit=60000)
    bench.finish()
    dut._log.info("%d tokens, %d frames, %d records, %d held", sent, len(bench.frames_seen),
                  len(bench.offers), bench.held_pulses)
    assert len(bench.offers) > 10


@cocotb.test()
async def test_walsh_fields(dut):
    """Walsh fields and t pass to the frame command; each record keeps its opening token's."""
    bench = await new_bench(dut, seed=28)
    lower, upper = split_halves(bench)
    config = whole_array(bench, groups=2, intervals=(1,))
    settings = [(1, 3, 7, 0xFFF0), (1, 8, 255, 0x0001), (0, 8, 255, 0xFFFF), (1, 1, 1, 0x8000)]
    config.commit(walsh=settings[0])
    start = 0xFFFF_FFFC
    times = []
    for t in range(start, start + 4):
        for group in range(2):
            bench.send(config, t, group)
            times.append(t & 0xFFFF_FFFF)
    # A Walsh change names every subarray with blocks, so both restart at t_c
    config.commit(names=(0, 1), blocks=[lower, upper, 0, 0], intervals=(1, 1),
                  walsh=settings[1])
    for t in range(start + 4, start + 6):
        for group in range(2):
            bench.send(config, t, group)
            times.append(t & 0xFFFF_FFFF)
    config.commit(names=(0, 1), walsh=settings[2])
    bench.send(config, start + 6, 0)
    times.append((start + 6) & 0xFFFF_FFFF)
    config.commit(names=(0, 1), walsh=settings[3])
    bench.send(config, start + 7, 1)
    times.append((start + 7) & 0xFFFF_FFFF)
    bench.stop()
    await bench.drain()
    bench.finish()
    seen = [frame["t"] for frame in bench.frames_seen]
    assert seen == times, f"frame command times {seen}"
    buses = [make_walsh(*setting) for setting in settings]
    walsh_of_frames = [frame["walsh"] for frame in bench.frames_seen]
    assert walsh_of_frames == [buses[0]] * 8 + [buses[1]] * 4 + [buses[2], buses[3]]
    offered = [(offer["number"], offer["walsh"]) for offer in bench.offers]
    want = [(0, buses[0]), (1, buses[0]), (0, buses[1]), (2, buses[1]), (1, buses[2]),
            (3, buses[2]), (0, buses[3]), (2, buses[3])]
    assert offered == want, f"record offers {offered}"


@cocotb.test()
async def test_random_stream_a(dut):
    """Random commits, readout holds and completions against the reference."""
    await random_stream(dut, 101, 120)


@cocotb.test()
async def test_random_stream_b(dut):
    """As above on another seed."""
    await random_stream(dut, 202, 120)
