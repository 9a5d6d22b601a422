# ============================================================================
# test_hx_ingest.py : hx_ingest with hx_ftbuf against the ingest model
# ============================================================================

import logging
import os
import random
from collections import Counter

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import (ClockCycles, FallingEdge, ReadOnly, RisingEdge,
                             SimTimeoutError, Timer, with_timeout)
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

from ingest_ref import (ALL_SUBS, D, Config, EVENT_NAMES, KEEP_ALL, SK_WINDOW_RESET, SK_WINDOWS_RESET,
                        IngestRef, Packet, beam_bank, beam_fields, build_blocks, sk_fails,
                        t_at_or_after, walsh_fields, walsh_indices)
from unit_ports import NamedPorts, Waiters

HARNESS_SOURCES = [
    "rtl/hx_fifo.v",
    "rtl/hx_ram_macro.v",
    "rtl/hx_ram_sp.v",
    "rtl/hx_ingest_window.v",
    "rtl/hx_ingest_config.v",
    "rtl/hx_ingest_sk.v",
    "rtl/hx_ingest.v",
    "rtl/hx_ftbuf.v",
    "dv/tests/hx_input_harness.v",
    "dv/checkers/hx_ftbuf_checker.sv",
    "dv/checkers/hx_ingest_checker.sv",
    "dv/checkers/hx_input_binds.sv",
]

SUITES = [
    {
        "name": "ingest_large",
        "toplevel": "hx_input_harness",
        "sources": HARNESS_SOURCES,
        "includes": ["rtl"],
        "defines": {"HX_BUILD_LARGE": 1},
        "parameters": {},
        "checkers": True,
        "timeout_s": 600,
        "units": ["hx_ingest", "hx_ftbuf"],
    },
    {
        "name": "ingest_small",
        "toplevel": "hx_input_harness",
        "sources": HARNESS_SOURCES,
        "includes": ["rtl"],
        "defines": {"HX_BUILD_SMALL": 1},
        "parameters": {},
        "checkers": True,
        "timeout_s": 600,
        "units": ["hx_ingest", "hx_ftbuf"],
    },
]

FRAME_EVENTS = D["HX_EV_FRAME_INCOMPLETE"] + 1
PAYLOAD_BYTES = D["HX_PAYLOAD4_BYTES"]
QUADS_PER_ANT = D["HX_READ_ANTS"]
WORD_W = D["HX_FTBUF_WORD_W"]
WORD_MASK = (1 << WORD_W) - 1
T_MOD = 1 << D["HX_T_W"]
SLOT_W = D["HX_SLOT_W"]
SLOT_MASK = (1 << SLOT_W) - 1
NUM_SLOTS = D["HX_NUM_SLOTS"]
SLOT_STATE_W = D["HX_SLOT_STATE_W"]
SLOT_FREE = 0


def frame_cycles(num_ant):
    """Cycles to send one frame of packets back to back."""
    return num_ant * (D["HX_PAYLOAD4_BEATS"] + 1)


def value(signal):
    return signal.value.to_unsigned()


class InputSource(AxiStreamSource):
    """AxiStreamSource that packs each beat with one conversion.

    The stock send loop builds TDATA and TKEEP one byte lane at a time, 64
    steps a beat. The loop below is the stock one for a bus of TDATA, TKEEP,
    TLAST, TVALID and TREADY, with the beat taken as one slice.
    """

    async def _run(self):
        frame = None
        frame_offset = 0
        self.active = False
        bus = self.bus
        lanes = self.byte_lanes
        clock_edge_event = RisingEdge(self.clock)

        while True:
            await clock_edge_event

            tready_sample = bus.tready.value
            tvalid_sample = bus.tvalid.value

            if (tready_sample and tvalid_sample) or not tvalid_sample:
                if not frame and not self.queue.empty():
                    frame = self.queue.get_nowait()
                    self.dequeue_event.set()
                    self.queue_occupancy_bytes -= len(frame)
                    self.queue_occupancy_frames -= 1
                    self.current_frame = frame
                    frame.sim_time_start = get_sim_time()
                    frame.sim_time_end = None
                    frame.normalize()
                    self.active = True
                    frame_offset = 0

                if frame and not self.pause:
                    end = min(frame_offset + lanes, len(frame.tdata))
                    data = int.from_bytes(bytes(frame.tdata[frame_offset:end]), "little")
                    keep = 0
                    for offset, bit in enumerate(frame.tkeep[frame_offset:end]):
                        keep |= (bit & 1) << offset
                    frame_offset = end
                    last = 0
                    if frame_offset >= len(frame.tdata):
                        last = 1
                        frame.sim_time_end = get_sim_time()
                        frame.handle_tx_complete()
                        frame = None
                        self.current_frame = None
                    bus.tdata.value = data
                    bus.tvalid.value = 1
                    bus.tlast.value = last
                    bus.tkeep.value = keep
                else:
                    bus.tvalid.value = 0
                    bus.tlast.value = 0
                    self.active = bool(frame)
                    if not frame and self.queue.empty():
                        self.idle_event.set()
                        self.active_event.clear()
                        await self.active_event.wait()


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------
class Tb:
    def __init__(self, dut, watchdog_cycles=200_000, seed_offset=0, use_source=True):
        self.dut = dut
        self.num_ant = len(dut.ant_enable_shadow)
        self.rng = random.Random(int(os.environ.get("HX_SEED", "1")) + seed_offset)
        self.cycle = 0
        self.in_reset = True
        self.events = Counter()
        self.tokens = []
        self.failures = []
        self.reads = []
        self.compute_queue = []
        self.compute_enabled = True
        self.compute_busy = False
        self.ports = NamedPorts(dut)
        self.read = self.ports.read
        self.sk_enable = 0
        self.sk_windows = SK_WINDOWS_RESET
        self.sk_flags = []
        self.drive_input = self.ports.drive
        self._tok_ready_high = True
        self.model = None
        self.read_checks = 0
        self.waiters = Waiters()
        self.commit_done = 0
        self.pending_seen = 0
        self.track_closes = False
        self.verdicts = []
        self.closes = []
        self.commit_cycles = []
        self.acks = []
        self.index_writes = []
        self.fill_starts = []
        self.index_entries = {}
        self.index_reads = []
        self.index_checks = 0
        self.decide_cycles = []
        self.slot_banks = {}
        self.free_before = False
        self.fill_start_before = False
        self.bank_checks = 0
        self.bank_frames_seen = 0
        self._held_before = {}

        # Reset from time zero, before any checker samples the random state
        dut.rst.value = 1
        logging.getLogger("cocotb.hx_input_harness.s_axis").setLevel(logging.WARNING)
        cocotb.start_soon(self._clock())
        self.source = None
        if use_source:
            self.source = InputSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.clk,
                                      dut.rst)
            self.source.log.setLevel(logging.WARNING)
        else:
            dut.s_axis_tvalid.value = 0
            dut.s_axis_tlast.value = 0
            dut.s_axis_tkeep.value = KEEP_ALL
        self.idle_inputs()
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._compute())
        cocotb.start_soon(self._watchdog(watchdog_cycles))

    def idle_inputs(self):
        dut = self.dut
        dut.run_start.value = 0
        dut.run_stop.value = 0
        dut.commit.value = 0
        dut.commit_timed.value = 0
        dut.commit_time.value = 0
        dut.commit_subs.value = ALL_SUBS
        dut.index_rd_valid.value = 0
        dut.index_rd_slot.value = 0
        dut.sk_enable_shadow.value = 0
        dut.acquire.value = 0
        dut.acquire_slot.value = 0
        dut.acquire_pair.value = 0
        dut.acquire_slot2.value = 0
        dut.rd_valid.value = 0
        dut.rd_slot.value = 0
        dut.rd_quad.value = 0
        dut.rd_ch.value = 0
        dut.rd_chunk.value = 0
        dut.release_valid.value = 0
        dut.release_slot.value = 0
        dut.release_pair.value = 0
        dut.release_slot2.value = 0
        dut.m_tok_ready.value = 1

    def configure(self, **kw):
        """New model and matching control inputs. Unless a test sets them, the
        Walsh values are random, so that every index write and read carries
        data."""
        kw.setdefault("walsh", self.random_walsh())
        kw.setdefault("walsh_index", self.random_indices())
        kw.setdefault("beam", self.random_beam())
        self.model = IngestRef(self.num_ant, **kw)
        dut = self.dut
        self.drive_shadow(self.model.shadow)
        dut.close_timeout.value = self.model.close_timeout
        dut.ahead_limit.value = self.model.ahead_limit
        dut.quorum.value = self.model.quorum
        return self.model

    def random_walsh(self):
        step = self.rng.randrange(D["HX_WALSH_MAX_STEP"] + 1)
        return walsh_fields(1, step, self.rng.randrange(1 << step),
                            self.rng.getrandbits(D["HX_WALSH_OFFSET_W"]))

    def random_beam(self):
        return beam_fields(self.rng.getrandbits(4), [self.rng.getrandbits(4) for _ in range(4)],
                           self.rng.getrandbits(1))

    def random_indices(self):
        return walsh_indices([self.rng.randrange(D["HX_WALSH_STEPS"])
                              for _ in range(self.num_ant)])

    def drive_shadow(self, shadow):
        # The model applies the SK values that the bench drives
        shadow.sk_enable = self.sk_enable
        shadow.sk_windows = self.sk_windows
        dut = self.dut
        dut.cfg_shadow.value = shadow.cfg
        dut.ant_enable_shadow.value = shadow.enable_mask
        dut.sub_blocks_shadow.value = shadow.blocks_word
        dut.sub_intervals_shadow.value = shadow.intervals_word
        dut.sk_enable_shadow.value = self.sk_enable
        dut.sk_windows_shadow.value = self.sk_windows
        dut.walsh_shadow.value = shadow.walsh
        dut.walsh_index_shadow.value = shadow.walsh_index
        dut.beam_shadow.value = shadow.beam

    async def _clock(self):
        # The first edge comes after reset is driven, so no checker samples
        # the random power-up state outside reset
        self.dut.clk.value = 0
        await Timer(1, unit="ns")
        await Clock(self.dut.clk, 2, unit="ns").start()

    async def _watchdog(self, cycles):
        # One timer of the whole limit, because the clock period is fixed
        await Timer(2 * cycles, unit="ns")
        raise AssertionError(f"cycle watchdog expired after {cycles} cycles")

    async def reset(self, cycles=4):
        self.dut.rst.value = 1
        self.in_reset = True
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst.value = 0
        self.in_reset = False
        await RisingEdge(self.dut.clk)

    async def _monitor(self):
        read = self.read
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            self.cycle += 1
            rst = read("rst")
            tready = read("s_axis_tready")
            if rst:
                self.slot_banks = {}
                self._held_before = {}
                self.free_before = False
                self.fill_start_before = False
            if rst and tready:
                self.failures.append(f"cycle {self.cycle}: tready high in reset")
            if not rst and not tready:
                self.failures.append(f"cycle {self.cycle}: tready low outside reset")
            if rst:
                continue
            events = read("events")
            if events:
                for index in range(FRAME_EVENTS):
                    if (events >> index) & 1:
                        self.events[EVENT_NAMES[index]] += 1
            if read("access_error"):
                self.failures.append(f"cycle {self.cycle}: frame buffer access error")
            self.commit_done += read("commit_done")
            if read("sk_flag"):
                self.sk_flags.append(read("sk_flag_ant"))
            self.pending_seen += read("commit_pending")
            self._track_commits()
            self._check_bank_frames()
            if self.track_closes:
                self._track_closes()
            if read("m_tok_valid") and read("m_tok_ready"):
                token = {"stop": read("m_tok_stop")}
                if not token["stop"]:
                    token.update(t=read("m_tok_t"), group=read("m_tok_group"),
                                 mask=read("m_tok_mask"), cfg=read("m_tok_cfg"),
                                 blocks=read("m_tok_blocks"),
                                 intervals=read("m_tok_intervals"),
                                 epochs=read("m_tok_epochs"), walsh=read("m_tok_walsh"),
                                 beam=read("m_tok_beam"))
                    slots = (read("m_tok_slot"), read("m_tok_slot2"))
                    for slot in slots:
                        self.slot_banks[slot] = beam_bank(token["beam"])
                    self._check_token_index(token, slots[0])
                    wide = (token["cfg"] >> D["HX_CFG_WIDTH_LSB"]) & 1
                    if (slots[0] != slots[1]) != bool(wide):
                        self.failures.append(f"cycle {self.cycle}: token slots {slots} "
                                             f"at width {wide}")
                    self.compute_queue.append((token, slots))
                self.tokens.append(token)
            if read("rd_data_valid"):
                self._check_read(read("rd_data"))
            if self.waiters:
                self.waiters.wake()

    def _track_commits(self):
        read = self.read
        if read("commit"):
            self.commit_cycles.append(self.cycle)
        if read("decide_debug"):
            self.decide_cycles.append(self.cycle)
        if read("commit_ack"):
            self.acks.append((self.cycle, read("commit_late")))
        if read("fill_start_debug"):
            self.fill_starts.append((self.cycle, read("fill_start_slot_debug")))
        if read("index_wr_valid"):
            slot = read("index_wr_slot")
            data = read("index_wr_data")
            self.index_writes.append((self.cycle, slot))
            self.index_entries[slot] = data
        if self.index_reads and self.index_reads[0][0] == self.cycle:
            _, key, want = self.index_reads.pop(0)
            got = read("index_rd_data")
            self.index_checks += 1
            if got != want:
                self.failures.append(f"cycle {self.cycle}: index entry of frame {key} read "
                                     f"{got:#x}, expected {want:#x}")

    def _check_bank_frames(self):
        """bank_frames (section 8.8) against the slot states of the cycle before: a slot
        that has left its token keeps its frame's bank set, and with every slot FREE and no
        fill_start in this cycle or the one before, no bank is set."""
        read = self.read
        banks = read("bank_frames")
        self.bank_frames_seen |= banks
        states = read("slot_state")
        fill_start = read("fill_start_debug")
        state = [(states >> (SLOT_STATE_W * slot)) & ((1 << SLOT_STATE_W) - 1)
                 for slot in range(NUM_SLOTS)]
        held = [slot for slot in range(NUM_SLOTS) if state[slot] != SLOT_FREE]
        for slot in range(NUM_SLOTS):
            if state[slot] == SLOT_FREE:
                self.slot_banks.pop(slot, None)
        if self.free_before and not self.fill_start_before and not fill_start:
            self.bank_checks += 1
            if banks:
                self.failures.append(f"cycle {self.cycle}: bank_frames {banks:#b} with every slot FREE")
        for slot, bank in self._held_before.items():
            self.bank_checks += 1
            if not banks >> bank & 1:
                self.failures.append(f"cycle {self.cycle}: bank_frames {banks:#b} while slot {slot} "
                                     f"of bank {bank} is held")
        # Slots whose token has left are held with a known bank, checked next cycle
        self._held_before = {slot: self.slot_banks[slot] for slot in held if slot in self.slot_banks}
        self.free_before = not held
        self.fill_start_before = bool(fill_start)

    def _check_token_index(self, token, slot):
        """The newest index write to the token's first slot holds its frame's indices."""
        key = (token["t"], token["group"])
        want = self.model.frame_index.get(key)
        got = self.index_entries.get(slot)
        self.index_checks += 1
        if want is None or got != want:
            self.failures.append(f"cycle {self.cycle}: index entry of slot {slot} for frame {key} "
                                 f"is {got if got is None else hex(got)}, expected "
                                 f"{want if want is None else hex(want)}")

    def _track_closes(self):
        read = self.read
        if read("verdict_debug"):
            self.verdicts.append((self.cycle, read("verdict_ant_debug"),
                                  read("verdict_slot_debug")))
        closing = read("close_debug")
        if closing:
            slots = read("close_slots_debug")
            for entry in range(2):
                if closing >> entry & 1:
                    self.closes.append((self.cycle, slots >> (entry * SLOT_W) & SLOT_MASK))

    @property
    def tok_ready_high(self):
        return self._tok_ready_high

    @tok_ready_high.setter
    def tok_ready_high(self, high):
        self._tok_ready_high = high
        cocotb.start_soon(self._apply_tok_ready())

    async def _apply_tok_ready(self):
        # The change reaches m_tok_ready at the next edge, as a test expects
        await RisingEdge(self.dut.clk)
        self.dut.m_tok_ready.value = 1 if self._tok_ready_high else 0

    # Compute side: acquire each token's slots, read every word, release
    async def _compute(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not self.compute_enabled or not self.compute_queue or self.in_reset:
                continue
            token, (slot, slot2) = self.compute_queue.pop(0)
            wide = (token["cfg"] >> D["HX_CFG_WIDTH_LSB"]) & 1
            self.compute_busy = True
            dut.acquire.value = 1
            dut.acquire_slot.value = slot
            dut.acquire_pair.value = wide
            dut.acquire_slot2.value = slot2
            await RisingEdge(dut.clk)
            dut.acquire.value = 0
            key = (token["t"], token["group"])
            expected = self.model.frame_data.get(key, {})
            halves = ((slot, 0), (slot2, 1)) if wide else ((slot, 0),)
            # The frame's index entry is read once, with its first chunk read
            self.drive_input("index_rd_valid", 1)
            self.drive_input("index_rd_slot", slot)
            self.index_reads.append((self.cycle + 1 + D["HX_FTBUF_RD_LATENCY"], key,
                                     self.model.frame_index.get(key)))
            first_read = True
            for read_slot, second in halves:
                for quad in range(self.num_ant // QUADS_PER_ANT):
                    for ch in range(D["HX_CH_PER_FRAME"]):
                        for chunk in range(D["HX_CHUNKS_PER_CH"]):
                            self.drive_input("rd_valid", 1)
                            self.drive_input("rd_slot", read_slot)
                            self.drive_input("rd_quad", quad)
                            self.drive_input("rd_ch", ch)
                            self.drive_input("rd_chunk", chunk)
                            self.reads.append((token, quad, ch, chunk, expected, wide, second))
                            await RisingEdge(dut.clk)
                            if first_read:
                                self.drive_input("index_rd_valid", 0)
                                first_read = False
            self.drive_input("rd_valid", 0)
            await ClockCycles(dut.clk, D["HX_FTBUF_RD_LATENCY"] + 1)
            dut.release_valid.value = 1
            dut.release_slot.value = slot
            dut.release_pair.value = wide
            dut.release_slot2.value = slot2
            await RisingEdge(dut.clk)
            dut.release_valid.value = 0
            self.model.release(2 if wide else 1)
            self.compute_busy = False

    def _check_read(self, data):
        if not self.reads:
            self.failures.append(f"cycle {self.cycle}: read data without a read")
            return
        token, quad, ch, chunk, expected, wide, second = self.reads.pop(0)
        for lane in range(QUADS_PER_ANT):
            ant = quad * QUADS_PER_ANT + lane
            if not (token["mask"] >> ant) & 1:
                continue
            got = (data >> (lane * WORD_W)) & WORD_MASK
            want = None
            if ant in expected:
                want = IngestRef.slot_word(expected[ant], ch, chunk, wide, second)
            self.read_checks += 1
            if got != want:
                self.failures.append(
                    f"frame {token['t']}/{token['group']} ant {ant} ch {ch} chunk {chunk} "
                    f"half {second}: word {got:#x} expected {want if want is None else hex(want)}")

    # Stimulus
    async def start(self):
        self.dut.run_start.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.run_start.value = 0
        self.model.start()
        await ClockCycles(self.dut.clk, 2)

    async def stop(self, settle=200):
        await self.source_idle()
        await ClockCycles(self.dut.clk, 20)
        self.model.advance(self.cycle)
        self.dut.run_stop.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.run_stop.value = 0
        self.model.stop()
        await ClockCycles(self.dut.clk, settle)

    async def commit(self, subs=ALL_SUBS, **kw):
        """New shadow values and a COMMIT pulse naming subs, with the source idle."""
        await self.source_idle()
        await ClockCycles(self.dut.clk, 8)
        self.model.advance(self.cycle)
        self.drive_shadow(self.model.set_shadow(**kw))
        return await self.pulse_commit(subs)

    async def pulse_commit(self, subs=ALL_SUBS):
        self.dut.commit_subs.value = subs
        self.dut.commit.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.commit.value = 0
        commit_t = self.model.commit(subs)
        await ClockCycles(self.dut.clk, 2)
        if commit_t is not None:
            assert int(self.dut.commit_pending.value) == 1, "commit not pending"
            assert value(self.dut.commit_tc) == commit_t, \
                f"commit time {value(self.dut.commit_tc)} expected {commit_t}"
        return commit_t

    async def commit_timed(self, time, subs=ALL_SUBS, **kw):
        """New shadow values and a timed COMMIT at t_c = time, with the source idle."""
        await self.source_idle()
        await ClockCycles(self.dut.clk, 8)
        self.model.advance(self.cycle)
        self.drive_shadow(self.model.set_shadow(**kw))
        return await self.pulse_timed(time, subs)

    async def pulse_timed(self, time, subs=ALL_SUBS):
        """Timed COMMIT pulse; checks its ack and, when accepted, the pending t_c."""
        dut = self.dut
        acks = len(self.acks)
        pending = int(dut.commit_pending.value)
        dut.commit_subs.value = subs
        dut.commit_timed.value = 1
        dut.commit_time.value = time % T_MOD
        dut.commit.value = 1
        await RisingEdge(dut.clk)
        dut.commit.value = 0
        dut.commit_timed.value = 0
        outcome = self.model.commit_timed(time, subs)
        await ClockCycles(dut.clk, 4)
        if outcome is None:
            assert len(self.acks) == acks, "ack for a commit that was not taken"
            return outcome
        assert len(self.acks) == acks + 1, "no ack for the timed commit"
        assert self.acks[-1][1] == int(outcome != "accepted"), \
            f"commit_late {self.acks[-1][1]} for an outcome of {outcome}"
        if outcome == "accepted":
            assert int(dut.commit_pending.value) == 1, "accepted timed commit not pending"
            assert value(dut.commit_tc) == time % T_MOD, \
                f"commit_tc {value(dut.commit_tc)}, expected {time % T_MOD}"
        else:
            assert int(dut.commit_pending.value) == pending, "refused commit changed the pending state"
        return outcome

    def payload(self, wide=0):
        size = D["HX_PAYLOAD8_BYTES"] if wide else PAYLOAD_BYTES
        return bytes(self.rng.getrandbits(8) for _ in range(size))

    def good(self, ant, t, group=0, **kw):
        """A well-formed packet at the width of the configuration of its t."""
        if "width" not in kw:
            kw["width"] = self.model.config_of(t % T_MOD)[0].wide
        return Packet.build(ant, group, t, self.payload(kw["width"]), **kw)

    async def send(self, packet, wait=False):
        # Hold at most one packet in the source queue, so that the model sees
        # each packet no earlier than one packet time before the design does
        while self.source is not None and self.source.queue_occupancy_frames:
            self.source.dequeue_event.clear()
            await self.source.dequeue_event.wait()
        outcome = self.model.packet(packet, self.cycle)
        data = b"".join(beat[0] for beat in packet.beats)
        keep = []
        for beat in packet.beats:
            keep.extend((beat[1] >> i) & 1 for i in range(D["HX_BEAT_BYTES"]))
        if self.source is None:
            await self.drive(packet)
            return outcome
        await self.source.send(AxiStreamFrame(tdata=data, tkeep=keep))
        if wait:
            await self.source.wait()
        return outcome

    async def drive(self, packet):
        """Beats driven by hand, one per cycle from the next edge on."""
        dut = self.dut
        for data, keep, last in packet.beats:
            dut.s_axis_tdata.value = int.from_bytes(data, "little")
            dut.s_axis_tkeep.value = keep
            dut.s_axis_tlast.value = int(last)
            dut.s_axis_tvalid.value = 1
            await RisingEdge(dut.clk)
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tlast.value = 0

    async def source_idle(self):
        if self.source is not None:
            await self.source.wait()

    async def frame(self, t, group=0, ants=None, wait=False):
        ants = range(self.num_ant) if ants is None else ants
        outcomes = []
        for ant in ants:
            outcomes.append(await self.send(self.good(ant, t, group)))
        if wait:
            await self.source_idle()
        return outcomes

    async def idle(self, cycles):
        await self.source_idle()
        await ClockCycles(self.dut.clk, cycles)
        self.model.advance(self.cycle)

    async def drain(self, cycles=4000):
        """Wait until every token has been read back."""
        await self.source_idle()
        event = self.waiters.add(lambda: not self.compute_queue and not self.compute_busy
                                 and not self.reads and len(self.tokens) == len(self.model.tokens))
        try:
            await with_timeout(event.wait(), 2 * cycles, "ns")
        except SimTimeoutError:
            pass
        await ClockCycles(self.dut.clk, 50)

    def check(self, expect_reads=True):
        model_tokens = self.model.tokens
        assert self.commit_done == self.model.commits_done, \
            f"{self.commit_done} commits done, model {self.model.commits_done}"
        assert self.tokens == model_tokens, \
            f"tokens differ:\n design {self.tokens}\n model  {model_tokens}"
        model_events = {k: v for k, v in self.model.events.items() if v}
        design_events = {k: v for k, v in self.events.items() if v}
        assert design_events == model_events, \
            f"event counts differ:\n design {design_events}\n model  {model_events}"
        assert not self.failures, "\n".join(self.failures[:20])
        assert value(self.dut.cfg_active) == self.model.active.cfg, \
            f"active configuration {value(self.dut.cfg_active):#x}, model {self.model.active.cfg:#x}"
        assert value(self.dut.ant_enable_active) == self.model.active.enable_mask
        assert value(self.dut.sub_blocks_active) == self.model.active.blocks_word, \
            f"masks in force {value(self.dut.sub_blocks_active):#x}, " \
            f"model {self.model.active.blocks_word:#x}"
        assert value(self.dut.sub_intervals_active) == self.model.active.intervals_word, \
            f"intervals in force {value(self.dut.sub_intervals_active):#x}, " \
            f"model {self.model.active.intervals_word:#x}"
        assert value(self.dut.sk_enable_active) == self.model.active.sk_enable, \
            f"SK enables in force {value(self.dut.sk_enable_active):#x}, " \
            f"model {self.model.active.sk_enable:#x}"
        assert value(self.dut.sk_windows_active) == self.model.active.sk_windows, \
            f"SK windows in force {value(self.dut.sk_windows_active):#x}, " \
            f"model {self.model.active.sk_windows:#x}"
        assert self.sk_flags == self.model.sk_flags, \
            f"SK flags on antennas {self.sk_flags}, model {self.model.sk_flags}"
        assert value(self.dut.walsh_active) == self.model.active.walsh, \
            f"Walsh fields in force {value(self.dut.walsh_active):#x}, " \
            f"model {self.model.active.walsh:#x}"
        assert value(self.dut.walsh_index_active) == self.model.active.walsh_index, \
            f"Walsh indices in force {value(self.dut.walsh_index_active):#x}, " \
            f"model {self.model.active.walsh_index:#x}"
        assert value(self.dut.beam_active) == self.model.active.beam, \
            f"beam fields in force {value(self.dut.beam_active):#x}, model {self.model.active.beam:#x}"
        self.check_acks()
        self.check_index_writes()
        if expect_reads:
            assert self.read_checks > 0, "no slot word was compared"


    def check_acks(self):
        """One ack per commit taken, one to three cycles after its pulse, late
        exactly for the model's rule 11 refusals."""
        assert len(self.acks) == self.model.acks, \
            f"{len(self.acks)} commit acks, model {self.model.acks}"
        for cycle, _ in self.acks:
            assert any(1 <= cycle - pulse <= 3 for pulse in self.commit_cycles), \
                f"ack at cycle {cycle} not 1 to 3 cycles after a commit {self.commit_cycles}"
        late = sum(late for _, late in self.acks)
        assert late == len(self.model.refusals), \
            f"{late} late acks, model refusals {self.model.refusals}"

    def check_index_writes(self):
        """Every index write in the cycle after a fill_start, to its slot."""
        starts = set((cycle + 1, slot) for cycle, slot in self.fill_starts)
        writes = set(self.index_writes)
        assert writes == starts, \
            f"index writes {sorted(writes - starts)} without a fill_start, fill_starts " \
            f"{sorted(starts - writes)} without an index write"
        assert self.index_checks >= len([t for t in self.tokens if not t["stop"]]), \
            "an index entry was left unchecked"


async def setup(dut, watchdog_cycles=200_000, use_source=True, **kw):
    tb = Tb(dut, watchdog_cycles, use_source=use_source)
    tb.configure(**kw)
    await tb.reset()
    return tb


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_complete_frames(dut):
    """Complete frames in two groups, every slot word read back."""
    tb = await setup(dut, groups=2, quorum=1)
    await tb.start()
    for t in (100, 101):
        for group in (0, 1):
            outcomes = await tb.frame(t, group)
            assert outcomes == ["PKT_ACCEPTED"] * tb.num_ant
    await tb.drain()
    await tb.stop()
    tb.check()
    assert int(dut.running.value) == 0
    assert tb.tokens[-1] == {"stop": 1}
    assert tb.model.events["FRAME_ACCEPTED"] == 4


@cocotb.test()
async def test_bad_headers(dut):
    """Every header rejection, in table order, and STOPPED_PKT."""
    tb = await setup(dut, groups=2, quorum=1, ant_enable=None)
    ant_enable = ((1 << tb.num_ant) - 1) & ~(1 << 3)
    tb.configure(groups=2, quorum=1, ant_enable=ant_enable)
    await tb.send(tb.good(0, 50), wait=True)
    await tb.start()
    cases = [
        ("BAD_MAGIC", dict(header_kw={"magic": 0x12345678})),
        ("BAD_VERSION", dict(header_kw={"version": 2})),
        ("BAD_WIDTH", dict(width=1, header_kw={"length": PAYLOAD_BYTES})),
        ("BAD_LENGTH", dict(header_kw={"length": PAYLOAD_BYTES * 2})),
        ("BAD_KEEP", dict(keep={0: KEEP_ALL ^ 1})),
        ("TRUNCATED", dict(truncate=0)),
    ]
    for name, kw in cases:
        outcome = await tb.send(Packet.build(1, 0, 60, tb.payload(), **kw))
        assert outcome == name, (name, outcome)
    assert await tb.send(Packet.build(tb.num_ant, 0, 60, tb.payload())) == "BAD_ANTENNA"
    assert await tb.send(Packet.build(255, 0, 60, tb.payload())) == "BAD_ANTENNA"
    assert await tb.send(Packet.build(3, 0, 60, tb.payload())) == "BAD_ANTENNA"
    assert await tb.send(Packet.build(1, 2, 60, tb.payload())) == "BAD_GROUP"
    assert await tb.send(Packet.build(1, 300, 60, tb.payload())) == "BAD_GROUP"
    # Magic wins over every later check
    assert await tb.send(Packet.build(255, 9, 60, tb.payload(),
                                      header_kw={"magic": 0}, truncate=0)) == "BAD_MAGIC"
    await tb.frame(61, ants=[a for a in range(tb.num_ant) if a != 3])
    await tb.drain()
    await tb.stop()
    await tb.send(tb.good(0, 70), wait=True)
    await tb.idle(100)
    tb.check()
    assert tb.model.events["STOPPED_PKT"] == 2


@cocotb.test()
async def test_payload_errors(dut):
    """Truncated, overlong and bad-keep payloads, then good packets."""
    tb = await setup(dut, quorum=1)
    await tb.start()
    assert await tb.send(tb.good(0, 10)) == "PKT_ACCEPTED"
    assert await tb.send(Packet.build(1, 0, 10, tb.payload(), truncate=5)) == "TRUNCATED"
    assert await tb.send(Packet.build(2, 0, 10, tb.payload(), extra=3)) == "OVERLONG"
    assert await tb.send(Packet.build(3, 0, 10, tb.payload(),
                                      keep={7: KEEP_ALL >> 1})) == "BAD_KEEP"
    assert await tb.send(Packet.build(4, 0, 10, tb.payload(),
                                      keep={32: KEEP_ALL ^ (1 << 40)})) == "BAD_KEEP"
    # One beat short and one beat long
    assert await tb.send(Packet.build(5, 0, 10, tb.payload(), truncate=31)) == "TRUNCATED"
    assert await tb.send(Packet.build(6, 0, 10, tb.payload(), extra=1)) == "OVERLONG"
    # The failed antennas can still arrive and succeed
    outcomes = await tb.frame(10, ants=range(1, tb.num_ant))
    assert outcomes == ["PKT_ACCEPTED"] * (tb.num_ant - 1)
    await tb.drain()
    await tb.stop()
    tb.check()


@cocotb.test()
async def test_missing_antenna_timeout(dut):
    """A missing antenna closes the frame by timeout, flagged in the mask."""
    timeout = 2 * frame_cycles(len(dut.ant_enable_shadow))
    tb = await setup(dut, quorum=1, close_timeout=timeout)
    await tb.start()
    await tb.frame(20, ants=[a for a in range(tb.num_ant) if a != 5])
    await tb.idle(timeout + 1000)
    await tb.drain()
    assert len(tb.tokens) == 1 and not (tb.tokens[0]["mask"] >> 5) & 1
    await tb.stop()
    tb.check()
    assert tb.model.events["FRAME_TIMEOUT"] == 1
    assert tb.model.events["FRAME_INCOMPLETE"] == 1


@cocotb.test()
async def test_timeout_under_packet(dut):
    """A frame that times out while a packet arrives makes that packet late."""
    tb = await setup(dut, quorum=1, close_timeout=50)
    await tb.start()
    assert await tb.send(tb.good(0, 25), wait=True) == "PKT_ACCEPTED"
    assert await tb.send(tb.good(1, 25), wait=True) == "LATE"
    await tb.idle(200)
    await tb.drain()
    await tb.stop()
    tb.check()
    assert tb.tokens[0]["mask"] == 1


@cocotb.test()
async def test_stop_under_packet(dut):
    """A stop closes the frame under a packet, which is late; later packets are stopped."""
    tb = await setup(dut, quorum=1)
    await tb.start()
    await tb.frame(60, ants=range(4), wait=True)
    await tb.send(tb.good(4, 60))
    await ClockCycles(dut.clk, 15)
    dut.run_stop.value = 1
    await RisingEdge(dut.clk)
    dut.run_stop.value = 0
    tb.model.stop(tb.cycle)
    assert tb.model.outcomes[-1] == "LATE"
    await tb.source_idle()
    assert await tb.send(tb.good(5, 60), wait=True) == "STOPPED_PKT"
    await tb.drain()
    await ClockCycles(dut.clk, 50)
    tb.check()
    assert int(dut.running.value) == 0
    assert tb.tokens[0]["mask"] == 0xF and tb.tokens[-1] == {"stop": 1}


@cocotb.test()
async def test_straggler_after_timeout(dut):
    """A straggler after its frame timed out is late and gives no token."""
    timeout = 2 * frame_cycles(len(dut.ant_enable_shadow))
    tb = await setup(dut, quorum=1, close_timeout=timeout)
    await tb.start()
    await tb.frame(30, ants=[a for a in range(tb.num_ant) if a != 2])
    await tb.idle(timeout + 1000)
    assert await tb.send(tb.good(2, 30), wait=True) == "LATE"
    await tb.idle(timeout + 1000)
    await tb.drain()
    await tb.stop()
    tb.check()
    assert len([t for t in tb.tokens if not t["stop"]]) == 1


@cocotb.test()
async def test_duplicate_after_complete(dut):
    """A duplicate for a complete frame waiting behind an older open frame."""
    tb = await setup(dut, quorum=1, close_timeout=4 * frame_cycles(len(dut.ant_enable_shadow)))
    await tb.start()
    await tb.frame(40, ants=range(1, tb.num_ant))
    await tb.frame(41)
    await tb.idle(100)
    assert len(tb.tokens) == 0
    assert await tb.send(tb.good(7, 41)) == "DUPLICATE"
    assert await tb.send(tb.good(0, 41)) == "DUPLICATE"
    assert await tb.send(tb.good(0, 40)) == "PKT_ACCEPTED"
    await tb.drain()
    await tb.stop()
    tb.check()
    assert [t["t"] for t in tb.tokens if not t["stop"]] == [40, 41]


@cocotb.test()
async def test_third_frame(dut):
    """A third frame forces the oldest closed, and an older key is late."""
    tb = await setup(dut, quorum=1, close_timeout=50000, ahead_limit=8)
    await tb.start()
    await tb.frame(12, ants=[0, 1])
    await tb.frame(13, ants=[0, 1, 2])
    assert await tb.send(tb.good(0, 11)) == "LATE"
    assert (await tb.frame(14, ants=[0]))[0] == "PKT_ACCEPTED"
    assert await tb.send(tb.good(3, 12)) == "LATE"
    assert await tb.send(tb.good(3, 13)) == "PKT_ACCEPTED"
    assert await tb.send(tb.good(0, 16)) == "PKT_ACCEPTED"
    # Between the two entries: the older one leaves and the new key goes first
    assert await tb.send(tb.good(0, 15)) == "PKT_ACCEPTED"
    assert await tb.send(tb.good(1, 16)) == "PKT_ACCEPTED"
    await tb.drain()
    await tb.stop()
    tb.check()
    assert [t["t"] for t in tb.tokens if not t["stop"]] == [12, 13, 14, 15, 16]


@cocotb.test()
async def test_drop_tokens_held(dut):
    """Tokens held back: slots stay READY and new frames are dropped."""
    tb = await setup(dut, quorum=1, close_timeout=50000)
    tb.tok_ready_high = False
    await tb.start()
    for t in range(200, 209):
        await tb.frame(t)
    await tb.idle(200)
    assert len(tb.tokens) == 0
    tb.tok_ready_high = True
    await tb.drain(20000)
    for t in range(209, 211):
        await tb.frame(t)
    await tb.drain(8000)
    await tb.stop()
    tb.check()
    assert tb.model.events["FRAME_DROPPED"] == 3


@cocotb.test()
async def test_drop_slots_held(dut):
    """Slots not released by compute: new frames are dropped, then recover."""
    tb = await setup(dut, groups=4, quorum=1, close_timeout=50000)
    tb.compute_enabled = False
    await tb.start()
    for t in (300, 301):
        for group in range(4):
            await tb.frame(t, group)
    await tb.idle(200)
    assert len(tb.tokens) == 6
    tb.compute_enabled = True
    await tb.drain(20000)
    await tb.frame(302, 0)
    await tb.drain(8000)
    await tb.stop()
    tb.check()
    assert tb.model.events["FRAME_DROPPED"] == 2
    assert tb.model.events["DROPPED_PKT"] == 2 * tb.num_ant


@cocotb.test()
async def test_anchor(dut):
    """Stray packets do not move the mark, and a quorum moves the anchor."""
    tb = await setup(dut, quorum=3, ahead_limit=4, close_timeout=200000)
    await tb.start()
    assert await tb.send(tb.good(0, 500)) == "UNANCHORED"
    assert await tb.send(tb.good(0, 500)) == "UNANCHORED"
    assert await tb.send(tb.good(1, 500)) == "UNANCHORED"
    assert await tb.send(tb.good(2, 500)) == "PKT_ACCEPTED"
    await tb.frame(500, ants=[a for a in range(tb.num_ant) if a != 2])
    # Strays far ahead are discarded, and a new t restarts the candidates
    assert await tb.send(tb.good(9, 90000)) == "UNANCHORED"
    assert await tb.send(tb.good(10, 90000)) == "UNANCHORED"
    assert await tb.send(tb.good(11, 95000)) == "UNANCHORED"
    assert await tb.send(tb.good(12, 90000)) == "UNANCHORED"
    outcomes = await tb.frame(503)
    assert outcomes == ["PKT_ACCEPTED"] * tb.num_ant
    assert await tb.send(tb.good(0, 508)) == "UNANCHORED"
    assert await tb.frame(504, ants=[0, 1]) == ["PKT_ACCEPTED"] * 2
    # A quorum at a far t moves the anchor there
    assert await tb.send(tb.good(4, 7000)) == "UNANCHORED"
    assert await tb.send(tb.good(5, 7000)) == "UNANCHORED"
    assert await tb.send(tb.good(6, 7000)) == "PKT_ACCEPTED"
    assert await tb.send(tb.good(7, 7003)) == "PKT_ACCEPTED"
    assert await tb.send(tb.good(8, 505)) == "LATE"
    await tb.drain()
    await tb.stop()
    tb.check()
    assert [t["t"] for t in tb.tokens if not t["stop"]] == [500, 503, 504, 7000, 7003]


@cocotb.test()
async def test_restart_earlier_t(dut):
    """A start invalidates the mark, so an earlier t is accepted."""
    tb = await setup(dut, quorum=1)
    await tb.start()
    await tb.frame(1000)
    await tb.drain()
    await tb.stop()
    await tb.start()
    outcomes = await tb.frame(10)
    assert outcomes == ["PKT_ACCEPTED"] * tb.num_ant
    await tb.drain()
    await tb.stop()
    tb.check()
    assert [t.get("t") for t in tb.tokens] == [1000, None, 10, None]


@cocotb.test()
async def test_t_wrap(dut):
    """Frames across the 2^32 wrap of t stay in order and are never late."""
    tb = await setup(dut, quorum=1, ahead_limit=4)
    await tb.start()
    keys = [T_MOD - 2, T_MOD - 1, 0, 1]
    for t in keys:
        outcomes = await tb.frame(t)
        assert outcomes == ["PKT_ACCEPTED"] * tb.num_ant
    assert await tb.send(tb.good(0, T_MOD - 1)) == "LATE"
    await tb.drain()
    await tb.stop()
    tb.check()
    assert [t["t"] for t in tb.tokens if not t["stop"]] == keys


@cocotb.test()
async def test_reset_mid_packet(dut):
    """Reset in mid-packet, then a header in the first cycle after reset."""
    tb = await setup(dut, quorum=1, use_source=False)
    await tb.start()
    await tb.frame(4)
    await tb.drain()
    packet = tb.good(0, 5)
    for data, keep, last in packet.beats[:10]:
        dut.s_axis_tdata.value = int.from_bytes(data, "little")
        dut.s_axis_tvalid.value = 1
        await RisingEdge(dut.clk)
    dut.s_axis_tvalid.value = 0
    dut.rst.value = 1
    tb.in_reset = True
    await ClockCycles(dut.clk, 3)
    await tb.drain(200)
    # Reset returns the values in force to their reset values
    tb.model.active = Config(tb.num_ant)
    tb.check()

    # The first beat after reset is a header, presented with reset release
    tb.configure(quorum=1)
    tb.tokens.clear()
    tb.events.clear()
    tb.compute_queue.clear()
    tb.reads.clear()
    fresh = tb.good(1, 6)
    dut.rst.value = 0
    tb.in_reset = False
    await tb.send(fresh)
    assert tb.model.outcomes == ["STOPPED_PKT"]
    await tb.start()
    await tb.send(tb.good(2, 7))
    await tb.frame(7, ants=[a for a in range(tb.num_ant) if a != 2])
    await tb.drain()
    await tb.stop()
    tb.check()


@cocotb.test()
async def test_back_to_back_random(dut):
    """Random keys, antennas and faults at full input rate."""
    tb = await setup(dut, groups=3, quorum=2, ahead_limit=3, close_timeout=200000,
                     watchdog_cycles=400_000)
    await tb.start()
    rng = tb.rng
    t = 1000
    for _ in range(10):
        group = rng.randrange(3)
        ants = list(range(tb.num_ant))
        rng.shuffle(ants)
        for ant in ants[: rng.randrange(tb.num_ant // 2, tb.num_ant + 1)]:
            kind = rng.random()
            if kind < 0.05:
                packet = Packet.build(ant, group, t, tb.payload(), truncate=rng.randrange(1, 32))
            elif kind < 0.08:
                packet = Packet.build(ant, group, t, tb.payload(), extra=rng.randrange(1, 3))
            elif kind < 0.1:
                packet = Packet.build(ant, group, t - 5, tb.payload())
            else:
                packet = Packet.build(ant, group, t, tb.payload())
            await tb.send(packet)
        t += rng.randrange(0, 2)
    await tb.drain(60000)
    await tb.stop()
    await tb.drain(4000)
    tb.check()


@cocotb.test()
async def test_short_packets(dut):
    """Short packets at full rate make a frame decision every other cycle."""
    tb = await setup(dut, groups=4, quorum=1, ahead_limit=16, close_timeout=200000)
    tb.compute_enabled = False
    await tb.start()
    rng = tb.rng
    for index in range(300):
        t = 50 + index // 25 + rng.randrange(-1, 2)
        group = rng.randrange(4)
        ant = rng.randrange(tb.num_ant)
        kind = rng.random()
        if kind < 0.6:
            packet = Packet.build(ant, group, t, tb.payload(), truncate=1)
        elif kind < 0.8:
            packet = Packet.build(ant, group, t, tb.payload(), truncate=0)
        else:
            packet = Packet.build(ant, group, t, tb.payload(), truncate=1,
                                  header_kw={"magic": 0})
        await tb.send(packet)
    await tb.idle(200)
    tb.compute_enabled = True
    await tb.drain(20000)
    await tb.stop()
    await tb.drain()
    tb.check(expect_reads=False)
    assert tb.model.events["FRAME_DROPPED"] > 0
    assert tb.model.events["FRAME_ACCEPTED"] >= 6


# ----------------------------------------------------------------------------
# 8-bit frames
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_wide_frames(dut):
    """8-bit frames on two slots each, every word of both slots read back."""
    tb = await setup(dut, wide=1, groups=2, quorum=1, watchdog_cycles=400_000)
    await tb.start()
    for t in (100, 101):
        for group in (0, 1):
            outcomes = await tb.frame(t, group)
            assert outcomes == ["PKT_ACCEPTED"] * tb.num_ant
    await tb.drain(20000)
    await tb.stop()
    tb.check()
    assert tb.model.events["FRAME_ACCEPTED"] == 4
    assert tb.read_checks == 4 * 2 * tb.num_ant * D["HX_CH_PER_FRAME"] * D["HX_CHUNKS_PER_CH"]


@cocotb.test()
async def test_wide_packet_errors(dut):
    """Width, length, truncated and overlong 8-bit packets against an 8-bit frame."""
    tb = await setup(dut, wide=1, quorum=1, watchdog_cycles=300_000)
    await tb.start()
    four_bit = Packet.build(0, 0, 10, tb.payload(0), width=0)
    assert await tb.send(four_bit) == "BAD_WIDTH"
    assert await tb.send(Packet.build(0, 0, 10, tb.payload(0), width=1,
                                      header_kw={"length": PAYLOAD_BYTES})) == "BAD_LENGTH"
    assert await tb.send(tb.good(0, 10)) == "PKT_ACCEPTED"
    assert await tb.send(tb.good(1, 10, truncate=32)) == "TRUNCATED"
    assert await tb.send(tb.good(2, 10, truncate=63)) == "TRUNCATED"
    assert await tb.send(tb.good(3, 10, extra=1)) == "OVERLONG"
    assert await tb.send(tb.good(4, 10, keep={40: KEEP_ALL >> 2})) == "BAD_KEEP"
    outcomes = await tb.frame(10, ants=range(1, tb.num_ant))
    assert outcomes == ["PKT_ACCEPTED"] * (tb.num_ant - 1)
    await tb.drain(20000)
    await tb.stop()
    tb.check()


@cocotb.test()
async def test_wide_too_few_slots(dut):
    """An 8-bit frame with one FREE slot is dropped, and the next one opens later."""
    tb = await setup(dut, quorum=1, close_timeout=200000, watchdog_cycles=400_000)
    tb.compute_enabled = False
    await tb.start()
    await tb.frame(10)
    assert await tb.commit(wide=1) == 11
    for t in (11, 12):
        assert await tb.frame(t) == ["PKT_ACCEPTED"] * tb.num_ant
    await tb.idle(200)
    assert value(dut.slot_state) != 0
    outcomes = await tb.frame(13)
    assert outcomes == ["DROPPED_PKT"] * tb.num_ant
    await tb.idle(200)
    tb.compute_enabled = True
    await tb.drain(30000)
    assert await tb.frame(14) == ["PKT_ACCEPTED"] * tb.num_ant
    await tb.drain(20000)
    await tb.stop()
    tb.check()
    assert tb.model.events["FRAME_DROPPED"] == 1


# ----------------------------------------------------------------------------
# Commit
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_commit_out_of_order(dut):
    """The frame at t_c opens before the frame at t_c - 1, each with its own configuration."""
    tb = await setup(dut, quorum=1, interval=2, ahead_limit=8, close_timeout=200000)
    await tb.start()
    await tb.frame(5)
    assert await tb.commit(interval=2, mode=1) == 8
    assert await tb.frame(8, ants=[0, 1]) == ["PKT_ACCEPTED"] * 2
    assert await tb.frame(7) == ["PKT_ACCEPTED"] * tb.num_ant
    assert await tb.frame(8, ants=range(2, tb.num_ant)) == ["PKT_ACCEPTED"] * (tb.num_ant - 2)
    await tb.drain()
    await tb.stop()
    tb.check()
    cfgs = [(t["t"], t["cfg"] & 1, t["epochs"]) for t in tb.tokens if not t["stop"]]
    assert [c[:2] for c in cfgs] == [(5, 0), (7, 0), (8, 1)], cfgs
    assert cfgs[1][2] == cfgs[0][2] != cfgs[2][2]
    assert tb.commit_done == 1


@cocotb.test()
async def test_commit_interval(dut):
    """A commit that raises the interval and one that lowers it."""
    tb = await setup(dut, quorum=1, close_timeout=200000)
    await tb.start()
    await tb.frame(10)
    assert await tb.commit(interval=3) == 16
    for t in (12, 14, 16, 17):
        assert await tb.frame(t) == ["PKT_ACCEPTED"] * tb.num_ant
    assert await tb.commit(interval=1) == 24
    for t in (20, 24):
        assert await tb.frame(t) == ["PKT_ACCEPTED"] * tb.num_ant
    await tb.drain()
    await tb.stop()
    tb.check()
    interval = [(t["cfg"] >> D["HX_CFG_INTERVAL_LSB"]) & 0xF for t in tb.tokens if not t["stop"]]
    assert interval == [0, 0, 0, 3, 3, 3, 1], interval
    assert tb.commit_done == 2


@cocotb.test()
async def test_commit_enable_mask(dut):
    """Two window frames on either side of t_c, complete against their own masks."""
    tb = await setup(dut, quorum=1, close_timeout=400000, watchdog_cycles=300_000)
    await tb.start()
    others = [a for a in range(tb.num_ant) if a != 3]
    await tb.frame(2, ants=others)
    enable = ((1 << tb.num_ant) - 1) & ~(1 << 3)
    assert await tb.commit(ant_enable=enable) == 3
    assert await tb.frame(3, ants=others) == ["PKT_ACCEPTED"] * len(others)
    await tb.idle(100)
    assert len(tb.tokens) == 0, "frame 2 closed against the new mask"
    assert await tb.send(tb.good(3, 3)) == "BAD_ANTENNA"
    assert await tb.send(tb.good(3, 2)) == "PKT_ACCEPTED"
    await tb.drain()
    assert int(dut.commit_pending.value) == 0
    await tb.stop()
    tb.check()
    masks = [t["mask"] for t in tb.tokens if not t["stop"]]
    assert masks == [(1 << tb.num_ant) - 1, enable]
    assert "FRAME_INCOMPLETE" not in tb.model.events
    assert "FRAME_TIMEOUT" not in tb.model.events
    assert value(dut.ant_enable_active) == enable


@cocotb.test()
async def test_commit_width(dut):
    """4-bit to 8-bit and back across t_c, with both frames of the window open."""
    tb = await setup(dut, quorum=1, close_timeout=400000, watchdog_cycles=400_000)
    await tb.start()
    await tb.frame(20, ants=[0])
    assert await tb.commit(wide=1) == 21
    assert await tb.send(tb.good(1, 21, width=0)) == "BAD_WIDTH"
    assert await tb.send(tb.good(1, 20, width=1)) == "BAD_WIDTH"
    await tb.frame(21, ants=range(tb.num_ant // 2))
    await tb.frame(20, ants=range(1, tb.num_ant))
    await tb.frame(21, ants=range(tb.num_ant // 2, tb.num_ant))
    await tb.drain(20000)
    assert await tb.commit(wide=0) == 22
    await tb.frame(22)
    await tb.drain(20000)
    await tb.stop()
    tb.check()
    widths = [(t["t"], (t["cfg"] >> D["HX_CFG_WIDTH_LSB"]) & 1) for t in tb.tokens if not t["stop"]]
    assert widths == [(20, 0), (21, 1), (22, 0)], widths


@cocotb.test()
async def test_commit_while_pending(dut):
    """A second commit while one is pending changes nothing."""
    tb = await setup(dut, quorum=1, close_timeout=400000)
    await tb.start()
    await tb.frame(30, ants=[0])
    assert await tb.commit(mode=1) == 31
    assert await tb.commit(mode=1, groups=2) is None
    assert int(dut.commit_pending.value) == 1
    assert await tb.send(tb.good(0, 31, group=1)) == "BAD_GROUP"
    await tb.frame(31)
    await tb.frame(30, ants=range(1, tb.num_ant))
    await tb.drain()
    await tb.stop()
    tb.check()
    assert tb.commit_done == 1


@cocotb.test()
async def test_commit_cancel(dut):
    """Stop and reset cancel a pending commit; a start applies the shadow at once."""
    tb = await setup(dut, quorum=1, close_timeout=400000)
    await tb.start()
    await tb.frame(40, ants=[0, 1])
    assert await tb.commit(mode=1) == 41
    await tb.frame(41, ants=[0])
    await tb.stop()
    assert int(dut.commit_pending.value) == 0
    await tb.drain()
    tb.check()
    assert tb.commit_done == 0
    # The open frame at t_c kept the new configuration
    assert [t["cfg"] & 1 for t in tb.tokens if not t["stop"]] == [0, 1]

    tb.model.set_shadow(groups=3)
    dut.cfg_shadow.value = tb.model.cfg
    await tb.start()
    assert value(dut.cfg_active) == tb.model.cfg
    await tb.frame(50, group=2)
    assert await tb.commit(groups=1) == 51
    await ClockCycles(dut.clk, 10)
    dut.rst.value = 1
    tb.in_reset = True
    await ClockCycles(dut.clk, 3)
    dut.rst.value = 0
    tb.in_reset = False
    await ClockCycles(dut.clk, 2)
    assert int(dut.commit_pending.value) == 0
    assert value(dut.cfg_active) == IngestRef(tb.num_ant).cfg
    assert int(dut.running.value) == 0

    # hx_csr never sends a start while running, but a start still cancels
    tb.configure(quorum=1, close_timeout=400000)
    tb.tokens.clear()
    await tb.start()
    await tb.frame(90, ants=[0])
    assert await tb.commit(mode=1) == 91
    dut.run_start.value = 1
    await RisingEdge(dut.clk)
    dut.run_start.value = 0
    await ClockCycles(dut.clk, 2)
    assert int(dut.commit_pending.value) == 0
    assert value(dut.cfg_active) == tb.model.cfg


@cocotb.test()
async def test_commit_token_leaving(dut):
    """A commit in the cycle a boundary token leaves; the token keeps its configuration."""
    tb = await setup(dut, quorum=1, close_timeout=400000)
    tb.tok_ready_high = False
    await tb.start()
    await tb.frame(60)
    await tb.idle(50)
    assert int(dut.m_tok_valid.value) == 1 and len(tb.tokens) == 0
    tb.model.advance(tb.cycle)
    shadow = tb.model.set_shadow(mode=1)
    dut.cfg_shadow.value = shadow.cfg
    tb.tok_ready_high = True
    await RisingEdge(dut.clk)
    dut.m_tok_ready.value = 1
    dut.commit.value = 1
    await ReadOnly()
    assert int(dut.m_tok_valid.value) == 1 and int(dut.m_tok_ready.value) == 1
    await RisingEdge(dut.clk)
    dut.commit.value = 0
    assert tb.model.commit() == 61
    await ClockCycles(dut.clk, 2)
    assert int(dut.commit_pending.value) == 1 and value(dut.commit_tc) == 61
    assert len(tb.tokens) == 1
    await tb.frame(61)
    await tb.drain()
    await tb.stop()
    tb.check()
    assert [t["cfg"] & 1 for t in tb.tokens if not t["stop"]] == [0, 1]


@cocotb.test()
async def test_commit_tokens_ahead(dut):
    """The first token after a commit queued behind two older ones; the commit ends as it leaves."""
    tb = await setup(dut, quorum=1, close_timeout=400000)
    tb.tok_ready_high = False
    await tb.start()
    await tb.frame(80)
    await tb.frame(81)
    commit_t = await tb.commit(mode=1)
    assert commit_t is not None, "commit refused"
    await tb.frame(commit_t)
    await tb.idle(100)
    assert len(tb.tokens) == 0 and len(tb.model.tokens) == 3, "three tokens expected in the queue"
    assert int(dut.commit_pending.value) == 1

    # Token handshakes and the commit end, in the order the design shows them
    order = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.m_tok_valid.value) and int(dut.m_tok_ready.value):
                order.append(f"mode {int(dut.m_tok_cfg.value) & 1}")
            if int(dut.commit_done.value):
                order.append("done")

    watcher = cocotb.start_soon(watch())
    tb.tok_ready_high = True
    await tb.drain()
    watcher.cancel()
    await tb.stop()
    tb.check()
    assert [t["cfg"] & 1 for t in tb.tokens if not t["stop"]] == [0, 0, 1]
    assert order[:3] == ["mode 0", "mode 0", "mode 1"] and order.count("done") == 1, order
    assert tb.commit_done == 1


async def commit_at_decision(tb):
    """Pulses commit in the next cycle with a frame decision, returning after its edge."""
    dut = tb.dut
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.decide_debug.value):
            break
    await FallingEdge(dut.clk)
    dut.commit.value = 1
    # The monitor samples after the rising edge, so it cannot see this pulse
    tb.commit_cycles.append(tb.cycle)
    await RisingEdge(dut.clk)
    dut.commit.value = 0


@cocotb.test()
async def test_commit_decision_cycle(dut):
    """A commit in the cycle of a frame decision counts the frame that opens."""
    tb = await setup(dut, quorum=1, close_timeout=400000, use_source=False)
    await tb.start()
    await tb.frame(70)
    await tb.idle(20)
    shadow = tb.model.set_shadow(mode=1)
    dut.cfg_shadow.value = shadow.cfg
    watcher = cocotb.start_soon(commit_at_decision(tb))
    assert await tb.send(tb.good(0, 71)) == "PKT_ACCEPTED"
    await watcher
    assert tb.model.commit() == 72
    await ClockCycles(dut.clk, 3)
    assert int(dut.commit_pending.value) == 1
    assert value(dut.commit_tc) == 72
    await tb.frame(71, ants=range(1, tb.num_ant))
    await tb.frame(72)
    await tb.drain()
    await tb.stop()
    tb.check()
    assert [t["cfg"] & 1 for t in tb.tokens if not t["stop"]] == [0, 0, 1]


@cocotb.test()
async def test_commit_before_frame(dut):
    """A commit before any frame has opened takes effect at once."""
    tb = await setup(dut, quorum=1)
    await tb.start()
    epoch_cfg = value(dut.cfg_active)
    assert await tb.commit(groups=2) is None
    await ClockCycles(dut.clk, 2)
    assert tb.commit_done == 1 and tb.pending_seen == 0
    assert value(dut.cfg_active) == tb.model.cfg != epoch_cfg
    await tb.frame(80, group=1)
    await tb.drain()
    await tb.stop()
    tb.check()
    assert tb.tokens[0]["epochs"] == tb.model.epoch_high


# ----------------------------------------------------------------------------
# Packets older than the configurations kept
# ----------------------------------------------------------------------------
def wide_header(ant, group, t, tb):
    """A 4-bit packet whose WIDTH alone says 8 bits."""
    return Packet.build(ant, group, t, tb.payload(), width=1, header_kw={"length": PAYLOAD_BYTES})


async def send_cases(tb, cases, where):
    """Each packet's model outcome as listed, then the event counts of design and model."""
    for want, packet in cases:
        header = packet.header
        name = (f"{where}: antenna {header >> D['HX_IN_ANT_LSB'] & 0xFF}, "
                f"t {header >> D['HX_IN_T_LSB'] & (T_MOD - 1)}")
        outcome = await tb.send(packet)
        assert outcome == want, f"{name}: model outcome {outcome}, planned {want}"
    await tb.idle(60)
    model = {k: v for k, v in tb.model.events.items() if v}
    design = {k: v for k, v in tb.events.items() if v}
    assert design == model, f"{where}: event counts differ:\n design {design}\n model  {model}"


async def old_packets_run(dut, timed):
    """G = 3 with frames 40 and 41 in every group, G = 2 from t_c1 = 42, then two
    more commits at t_c2 = 44 (G = 3, n = 2) and 48, untimed or timed."""
    tb = await setup(dut, groups=3, quorum=1, close_timeout=400000)
    await tb.start()
    for t in (40, 41):
        for group in range(3):
            assert await tb.frame(t, group) == ["PKT_ACCEPTED"] * tb.num_ant
    assert await tb.commit(groups=2) == 42
    for group in range(2):
        assert await tb.frame(42, group) == ["PKT_ACCEPTED"] * tb.num_ant
    await tb.idle(100)
    assert tb.commit_done == 1 and int(dut.commit_pending.value) == 0, "first commit not done"

    async def commit(t_c, **kw):
        if timed:
            assert await tb.commit_timed(t_c, **kw) == "accepted"
        else:
            assert await tb.commit(**kw) == t_c

    # Second commit pending
    await commit(44, groups=3, interval=2)
    await send_cases(tb, [
        ("LATE", tb.good(5, 41, group=2)),
        ("LATE", wide_header(6, 0, 41, tb)),
        ("TRUNCATED", Packet.build(7, 2, 41, tb.payload(), truncate=0)),
        ("BAD_KEEP", Packet.build(8, 2, 41, tb.payload(), keep={0: KEEP_ALL ^ 1})),
        ("BAD_MAGIC", Packet.build(9, 2, 41, tb.payload(), header_kw={"magic": 0x12345678})),
        ("BAD_GROUP", tb.good(10, 42, group=2)),
        ("BAD_WIDTH", wide_header(11, 0, 42, tb)),
        ("BAD_GROUP", tb.good(12, 43, group=2)),
        ("LATE", tb.good(13, 42, group=0)),
    ], "second commit pending")

    # Second commit done
    for group in range(3):
        assert await tb.frame(44, group) == ["PKT_ACCEPTED"] * tb.num_ant
    await tb.idle(100)
    assert tb.commit_done == 2 and int(dut.commit_pending.value) == 0, "second commit not done"
    await send_cases(tb, [
        ("LATE", tb.good(14, 41, group=2)),
        ("BAD_GROUP", tb.good(15, 42, group=2)),
    ], "second commit done")

    # Third commit pending, so t_c2 = 44 is the oldest t kept
    await commit(48, groups=2, interval=2)
    await send_cases(tb, [
        ("LATE", tb.good(16, 42, group=2)),
        ("LATE", wide_header(17, 0, 43, tb)),
        ("BAD_WIDTH", wide_header(18, 0, 44, tb)),
    ], "third commit pending")

    await tb.drain()
    await tb.stop()
    tb.check()
    assert tb.commit_done == 2
    assert tb.model.events["LATE"] == 6 and tb.model.events["FRAME_ACCEPTED"] == 11


@cocotb.test()
async def test_commit_old_packets(dut):
    """Untimed commits: a packet older than the commit before the newest is LATE after the
    configuration-free checks, one at or after it meets its own t's configuration."""
    await old_packets_run(dut, timed=False)


@cocotb.test()
async def test_timed_commit_old_packets(dut):
    """The same with the second and third commits timed."""
    await old_packets_run(dut, timed=True)


# ----------------------------------------------------------------------------
# Timed commits and Walsh values
# ----------------------------------------------------------------------------
def token_walsh(tb):
    return [(t["t"], t["cfg"] & 1, t["walsh"]) for t in tb.tokens if not t["stop"]]


def active_walsh(tb):
    return value(tb.dut.walsh_active), value(tb.dut.walsh_index_active)


@cocotb.test()
async def test_timed_commit_accepted(dut):
    """A timed commit: frames before t_c keep the old values, the token at t_c ends it."""
    tb = await setup(dut, quorum=1, interval=2, close_timeout=400000, watchdog_cycles=400_000)
    await tb.start()
    await tb.frame(9)
    old = tb.model.shadow
    new_walsh = walsh_fields(1, 3, 7, 0xFFF0)
    new_index = tb.random_indices()
    assert await tb.commit_timed(16, interval=2, mode=1, walsh=new_walsh,
                                 walsh_index=new_index) == "accepted"
    for t in (11, 15):
        assert await tb.frame(t) == ["PKT_ACCEPTED"] * tb.num_ant
    await tb.drain()
    assert int(dut.commit_pending.value) == 1 and value(dut.commit_tc) == 16
    assert tb.commit_done == 0
    assert active_walsh(tb) == (old.walsh, old.walsh_index)
    for t in (16, 17):
        assert await tb.frame(t) == ["PKT_ACCEPTED"] * tb.num_ant
    await tb.drain()
    assert int(dut.commit_pending.value) == 0
    await tb.stop()
    tb.check()
    assert token_walsh(tb) == [(9, 0, old.walsh), (11, 0, old.walsh), (15, 0, old.walsh),
                               (16, 1, new_walsh), (17, 1, new_walsh)], token_walsh(tb)
    assert active_walsh(tb) == (new_walsh, new_index)
    assert tb.commit_done == 1


@cocotb.test()
async def test_timed_commit_late(dut):
    """Timed commits at and before t_new, and half the t space ahead, are refused and change nothing."""
    tb = await setup(dut, quorum=1, close_timeout=400000, watchdog_cycles=400_000)
    await tb.start()
    await tb.frame(20)
    old = tb.model.shadow
    new_walsh = walsh_fields(1, 1, 1, 3)
    for t_c in (20, 19, 20 + (1 << 31)):
        assert await tb.commit_timed(t_c, mode=1, walsh=new_walsh) == "late", t_c
    assert int(dut.commit_pending.value) == 0
    await tb.frame(21)
    assert await tb.commit_timed(21, mode=1, walsh=new_walsh) == "late"
    assert await tb.commit_timed(22, mode=1, walsh=new_walsh) == "accepted"
    await tb.frame(22)
    await tb.drain()
    await tb.stop()
    tb.check()
    assert tb.model.refusals == ["late"] * 4
    assert token_walsh(tb) == [(20, 0, old.walsh), (21, 0, old.walsh), (22, 1, new_walsh)]
    assert tb.commit_done == 1


@cocotb.test()
async def test_timed_commit_wrap(dut):
    """A timed t_c of 0 is later than a t_new just below the wrap."""
    tb = await setup(dut, quorum=1, close_timeout=400000)
    await tb.start()
    await tb.frame(T_MOD - 2)
    assert await tb.commit_timed(0, mode=1) == "accepted"
    await tb.frame(T_MOD - 1)
    await tb.frame(0)
    await tb.drain()
    await tb.stop()
    tb.check()
    assert [(t, mode) for t, mode, _ in token_walsh(tb)] == [(T_MOD - 2, 0), (T_MOD - 1, 0), (0, 1)]


@cocotb.test()
async def test_timed_commit_not_multiple(dut):
    """Refusals of a t_c that is not a multiple of 2^m, with m of the named subarrays only."""
    tb = await setup(dut, quorum=1, close_timeout=400000, watchdog_cycles=400_000,
                     blocks=[0b0011, 0b1100, 0, 0], intervals=[1, 3, 0, 0])
    await tb.start()
    await tb.frame(9)
    # Naming subarray 0 only: m = max(1 old, 2 new) = 2, subarray 1's 3 does not count
    shadow = dict(blocks=[0b0011, 0b1100, 0, 0], intervals=[2, 3, 0, 0])
    for t_c in (13, 14, 10):
        assert await tb.commit_timed(t_c, subs=0b0001, **shadow) == "multiple", t_c
    assert await tb.commit_timed(12, subs=0b0001, **shadow) == "accepted"
    for t in (11, 12):
        assert await tb.frame(t) == ["PKT_ACCEPTED"] * tb.num_ant
    await tb.drain()
    assert int(dut.commit_pending.value) == 0

    # Naming only a subarray that is empty before and after: m = 0
    assert await tb.commit_timed(13, subs=0b1000, blocks=[0b0011, 0b1100, 0, 0],
                                 intervals=[2, 3, 0, 4]) == "accepted"
    await tb.frame(13)
    await tb.drain()
    await tb.stop()
    tb.check()
    assert tb.model.refusals == ["multiple"] * 3
    tokens = tokens_at(tb)
    assert tokens[11]["intervals"] == 1 | 3 << 4 and tokens[12]["intervals"] == 2 | 3 << 4
    assert tokens[13]["intervals"] == 2 | 3 << 4 | 4 << 12
    assert tb.commit_done == 2


@cocotb.test()
async def test_timed_pending_no_frame(dut):
    """A timed commit before any frame opens is pending, not applied at once."""
    tb = await setup(dut, quorum=1, close_timeout=400000)
    await tb.start()
    old = tb.model.shadow
    assert active_walsh(tb) == (old.walsh, old.walsh_index)
    new_walsh = walsh_fields(1, 8, 255, 0x1234)
    new_index = tb.random_indices()
    assert await tb.commit_timed(100, mode=1, walsh=new_walsh, walsh_index=new_index) == "accepted"
    await ClockCycles(dut.clk, 4)
    assert int(dut.commit_pending.value) == 1 and value(dut.commit_tc) == 100
    assert tb.commit_done == 0
    assert value(dut.cfg_active) == old.cfg
    assert active_walsh(tb) == (old.walsh, old.walsh_index)
    for t in (98, 99, 100):
        assert await tb.frame(t) == ["PKT_ACCEPTED"] * tb.num_ant
    await tb.drain()
    assert int(dut.commit_pending.value) == 0
    await tb.stop()
    tb.check()
    assert token_walsh(tb) == [(98, 0, old.walsh), (99, 0, old.walsh), (100, 1, new_walsh)]
    assert active_walsh(tb) == (new_walsh, new_index)
    assert tb.commit_done == 1


async def drive_with_timed_commit(tb, packet, beat, time):
    """Drive a packet by hand and a timed COMMIT pulse with the given beat."""
    dut = tb.dut
    for index, (data, keep, last) in enumerate(packet.beats):
        dut.s_axis_tdata.value = int.from_bytes(data, "little")
        dut.s_axis_tkeep.value = keep
        dut.s_axis_tlast.value = int(last)
        dut.s_axis_tvalid.value = 1
        if index == beat:
            dut.commit_timed.value = 1
            dut.commit_time.value = time
            dut.commit.value = 1
        await RisingEdge(dut.clk)
        dut.commit.value = 0
        dut.commit_timed.value = 0
    dut.s_axis_tvalid.value = 0
    dut.s_axis_tlast.value = 0


@cocotb.test()
async def test_timed_commit_decision_cycle(dut):
    """t_new counts a frame opened in the cycle of the commit or the cycle after it."""
    tb = await setup(dut, quorum=1, close_timeout=400000, watchdog_cycles=400_000,
                     use_source=False)
    await tb.start()
    await tb.frame(40)
    await tb.idle(20)
    tb.drive_shadow(tb.model.set_shadow(mode=1))

    # The header is decided two cycles after it is driven, so a pulse with
    # beat d comes 2 - d cycles before the decision
    for t, beat in ((41, 2), (42, 1)):
        packet = tb.good(0, t)
        assert tb.model.packet(packet, tb.cycle) == "PKT_ACCEPTED"
        commits = len(tb.commit_cycles)
        await drive_with_timed_commit(tb, packet, beat, t)
        assert tb.model.commit_timed(t) == "late"
        await ClockCycles(dut.clk, 6)
        decision = tb.decide_cycles[-1]
        assert decision - tb.commit_cycles[commits] == 2 - beat
        assert tb.acks[-1][1] == 1, f"timed commit at {t} not refused"
        await tb.frame(t, ants=range(1, tb.num_ant))
        await tb.idle(20)

    packet = tb.good(0, 43, width=0)
    assert tb.model.commit_timed(43) == "accepted"
    assert tb.model.packet(packet, tb.cycle) == "PKT_ACCEPTED"
    commits = len(tb.commit_cycles)
    await drive_with_timed_commit(tb, packet, 0, 43)
    await ClockCycles(dut.clk, 6)
    assert tb.decide_cycles[-1] - tb.commit_cycles[commits] == 2
    assert tb.acks[-1][1] == 0, "timed commit at 43 refused"
    await tb.frame(43, ants=range(1, tb.num_ant))
    await tb.drain()
    await tb.stop()
    tb.check()
    assert [(t, mode) for t, mode, _ in token_walsh(tb)] == [(40, 0), (41, 0), (42, 0), (43, 1)]


async def restart_with_shadow(tb, t, walsh):
    """After a cancelled commit, the next start applies the shadow values at once."""
    await tb.start()
    assert active_walsh(tb) == (walsh, tb.model.shadow.walsh_index)
    await tb.frame(t)
    await tb.drain()
    await tb.stop()
    tb.check()


@cocotb.test()
async def test_timed_commit_cancelled(dut):
    """A stop in the cycle after a timed commit cancels it before it is taken, with no ack."""
    tb = await setup(dut, quorum=1, close_timeout=400000)
    await tb.start()
    await tb.frame(50)
    await tb.drain()
    old_walsh = tb.model.shadow.walsh
    new_walsh = walsh_fields(1, 2, 3, 9)
    tb.drive_shadow(tb.model.set_shadow(mode=1, walsh=new_walsh))
    acks = len(tb.acks)
    dut.commit_timed.value = 1
    dut.commit_time.value = 52
    dut.commit.value = 1
    await RisingEdge(dut.clk)
    dut.commit.value = 0
    dut.commit_timed.value = 0
    dut.run_stop.value = 1
    await RisingEdge(dut.clk)
    dut.run_stop.value = 0
    tb.model.stop()
    await ClockCycles(dut.clk, 10)
    assert len(tb.acks) == acks, "ack for a cancelled commit"
    assert int(dut.commit_pending.value) == 0
    await tb.drain()
    tb.check()

    await restart_with_shadow(tb, 51, new_walsh)
    assert token_walsh(tb) == [(50, 0, old_walsh), (51, 1, new_walsh)]


@cocotb.test()
async def test_commit_cancelled_in_wait(dut):
    """A stop in the wait cycle of an untimed commit taken at a frame decision cancels it, with no ack."""
    tb = await setup(dut, quorum=1, close_timeout=400000, use_source=False)
    await tb.start()
    await tb.frame(70)
    await tb.idle(20)
    old_walsh = tb.model.shadow.walsh
    new_walsh = walsh_fields(1, 3, 5, 0x0F00)
    tb.drive_shadow(tb.model.set_shadow(mode=1, walsh=new_walsh))
    acks = len(tb.acks)
    seen = {}

    async def commit_then_stop():
        await commit_at_decision(tb)
        dut.run_stop.value = 1
        # The commit waits on the frame that opened, so it shows as pending
        await ReadOnly()
        seen["pending"] = int(dut.commit_pending.value)
        await RisingEdge(dut.clk)
        dut.run_stop.value = 0
        seen["stop"] = tb.cycle

    watcher = cocotb.start_soon(commit_then_stop())
    await tb.send(tb.good(0, 71))
    await watcher
    tb.model.stop(seen["stop"])
    await ClockCycles(dut.clk, 10)
    assert seen["pending"] == 1, "commit taken at the decision did not wait"
    assert len(tb.acks) == acks, "ack for a commit cancelled in its wait cycle"
    assert int(dut.commit_pending.value) == 0, "cancelled commit still pending"
    assert active_walsh(tb)[0] == old_walsh, "cancelled commit changed the Walsh fields in force"
    await tb.drain()
    tb.check()

    await restart_with_shadow(tb, 72, new_walsh)
    fields = token_walsh(tb)
    assert fields[-1] == (72, 1, new_walsh), f"token after the restart {fields[-1]}"
    assert all(mode == 0 and walsh == old_walsh for t, mode, walsh in fields[:-1]), \
        f"tokens before the stop {fields[:-1]}"


@cocotb.test()
async def test_walsh_untimed_commits(dut):
    """Walsh values in force and on tokens through a start, an at-once and a resolved commit."""
    tb = await setup(dut, quorum=1, close_timeout=400000, watchdog_cycles=600_000)
    await tb.start()
    first = tb.model.shadow
    assert active_walsh(tb) == (first.walsh, first.walsh_index)

    # Before any frame: at once
    second_walsh = walsh_fields(1, 0, 0, 0xFFFF)
    second_index = tb.random_indices()
    assert await tb.commit(walsh=second_walsh, walsh_index=second_index) is None
    await ClockCycles(dut.clk, 2)
    assert active_walsh(tb) == (second_walsh, second_index)
    await tb.frame(5)
    await tb.drain()

    # Resolved at t_c = 6, with 8-bit frames from there, so each entry is
    # written to the first slot of a pair
    third_walsh = walsh_fields(0, 8, 17, 0x8000)
    third_index = tb.random_indices()
    assert await tb.commit(wide=1, walsh=third_walsh, walsh_index=third_index) == 6
    assert active_walsh(tb) == (second_walsh, second_index)
    await tb.frame(6)
    await tb.frame(7)
    await tb.drain(40000)
    await tb.stop()
    tb.check()
    assert token_walsh(tb) == [(5, 0, second_walsh), (6, 0, third_walsh), (7, 0, third_walsh)]
    assert active_walsh(tb) == (third_walsh, third_index)
    assert tb.commit_done == 2


# ----------------------------------------------------------------------------
# Beam fields and weight banks
# ----------------------------------------------------------------------------
def token_beam(tb):
    return [(t["t"], t["beam"]) for t in tb.tokens if not t["stop"]]


@cocotb.test()
async def test_beam_timed_commit(dut):
    """Beam fields and bank of a timed commit: tokens before t_c keep the old ones, beam_active follows the token at t_c."""
    old = beam_fields(0b0101, (1, 2, 3, 4), 0)
    new = beam_fields(0b1010, (15, 0, 7, 9), 1)
    tb = await setup(dut, quorum=1, interval=2, close_timeout=400000, watchdog_cycles=400_000, beam=old)
    await tb.start()
    assert value(dut.beam_active) == old
    await tb.frame(9)
    assert await tb.commit_timed(16, interval=2, beam=new) == "accepted"
    for t in (11, 15):
        assert await tb.frame(t) == ["PKT_ACCEPTED"] * tb.num_ant
    await tb.drain()
    assert int(dut.commit_pending.value) == 1
    assert value(dut.beam_active) == old
    for t in (16, 17):
        assert await tb.frame(t) == ["PKT_ACCEPTED"] * tb.num_ant
    await tb.drain()
    assert int(dut.commit_pending.value) == 0
    assert value(dut.beam_active) == new
    await tb.stop()
    tb.check()
    assert token_beam(tb) == [(9, old), (11, old), (15, old), (16, new), (17, new)], token_beam(tb)


@cocotb.test()
async def test_beam_untimed_commits(dut):
    """Beam fields through a start, a commit at once and a commit resolved at t_c = 6."""
    first = beam_fields(0b0001, (3, 0, 0, 0), 0)
    second = beam_fields(0b1111, (0, 5, 10, 15), 1)
    third = beam_fields(0b0000, (2, 2, 2, 2), 0)
    tb = await setup(dut, quorum=1, close_timeout=400000, watchdog_cycles=600_000, beam=first)
    await tb.start()
    assert value(dut.beam_active) == first
    assert await tb.commit(beam=second) is None
    await ClockCycles(dut.clk, 2)
    assert value(dut.beam_active) == second
    await tb.frame(5)
    await tb.drain()
    assert await tb.commit(beam=third) == 6
    assert value(dut.beam_active) == second
    await tb.frame(6)
    await tb.frame(7)
    await tb.drain()
    await tb.stop()
    tb.check()
    assert token_beam(tb) == [(5, second), (6, third), (7, third)], token_beam(tb)
    assert value(dut.beam_active) == third


async def bank_frames_after(tb, cycles=4):
    await ClockCycles(tb.dut.clk, cycles)
    await ReadOnly()
    banks = value(tb.dut.bank_frames)
    await RisingEdge(tb.dut.clk)
    return banks


@cocotb.test()
async def test_bank_frames(dut):
    """bank_frames follows the bank of every frame from its opening until its slots are FREE again."""
    bank0 = beam_fields(0b0001, (0, 0, 0, 0), 0)
    bank1 = beam_fields(0b0001, (0, 0, 0, 0), 1)
    tb = await setup(dut, quorum=1, close_timeout=400000, watchdog_cycles=400_000, beam=bank0)
    await tb.start()
    assert await bank_frames_after(tb) == 0

    # An open frame (one antenna so far) holds its slot in FILL
    tb.compute_enabled = False
    await tb.frame(3, ants=[0], wait=True)
    assert await bank_frames_after(tb, 20) == 0b01
    await tb.frame(3, ants=range(1, tb.num_ant), wait=True)
    await ClockCycles(dut.clk, 100)
    assert len(tb.tokens) == 1
    assert await bank_frames_after(tb) == 0b01

    # A commit that swaps to bank 1 at t_c = 4, with frames of both banks held
    assert await tb.commit(beam=bank1) == 4
    await tb.frame(4, wait=True)
    await ClockCycles(dut.clk, 100)
    assert len(tb.tokens) == 2
    assert await bank_frames_after(tb) == 0b11

    # Compute releases both slots
    tb.compute_enabled = True
    await tb.drain()
    assert await bank_frames_after(tb) == 0
    await tb.stop()
    tb.check()
    assert token_beam(tb) == [(3, bank0), (4, bank1)]
    assert tb.bank_checks > 0 and tb.bank_frames_seen == 0b11


# ----------------------------------------------------------------------------
# Anchor at start
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_stuck_counter_at_start(dut):
    """A first packet 2^30 ahead after a start does not hold back the real frames."""
    tb = await setup(dut, quorum=2, ahead_limit=4, close_timeout=200000)
    await tb.start()
    stuck = 1000 + (1 << 30)
    assert await tb.send(tb.good(5, stuck)) == "UNANCHORED"
    for t in (1000, 1001):
        outcomes = await tb.frame(t, ants=[a for a in range(tb.num_ant) if a != 5])
        assert "LATE" not in outcomes
        assert await tb.send(tb.good(5, stuck + t - 1000)) == "UNANCHORED"
        if outcomes[0] == "UNANCHORED":
            assert await tb.send(tb.good(0, t)) == "PKT_ACCEPTED"
    await tb.drain()
    await tb.stop()
    tb.check()
    assert [t["t"] for t in tb.tokens if not t["stop"]] == [1000, 1001]
    assert "LATE" not in tb.model.events


# ----------------------------------------------------------------------------
# Subarrays
# ----------------------------------------------------------------------------
def tokens_at(tb):
    return {t["t"]: t for t in tb.tokens if not t["stop"]}


@cocotb.test()
async def test_sub_commit_named(dut):
    """A commit naming subarray 0 counts only its intervals; subarray 1 keeps its values."""
    tb = await setup(dut, quorum=1, close_timeout=200000,
                     blocks=[0b0011, 0b1100, 0, 0], intervals=[1, 3, 0, 0])
    await tb.start()
    await tb.frame(9)
    # Shadow values of subarray 1 differ but are not named, so neither they nor
    # its interval in force (3) count: m = max(1, 2) = 2, t_c = 12
    assert await tb.commit(subs=0b0001, blocks=[0b0011, 0b0100, 0, 0],
                           intervals=[2, 5, 0, 0]) == 12
    for t in (11, 12):
        assert await tb.frame(t) == ["PKT_ACCEPTED"] * tb.num_ant
    await tb.drain()
    await tb.stop()
    tb.check()
    tokens = tokens_at(tb)
    assert tokens[11]["epochs"] == tokens[9]["epochs"]
    assert tokens[12]["epochs"] ^ tokens[11]["epochs"] == 0b0001
    assert tokens[11]["intervals"] == 1 | 3 << 4 and tokens[12]["intervals"] == 2 | 3 << 4
    assert tokens[12]["blocks"] == 0b0011 | 0b1100 << 8
    assert (tokens[12]["cfg"] >> D["HX_CFG_INTERVAL_LSB"]) & 0xF == 2
    assert tb.commit_done == 1


@cocotb.test()
async def test_sub_commit_move(dut):
    """A commit naming subarrays 1 and 2 moves a block; subarray 0's shadow interval is not applied."""
    tb = await setup(dut, quorum=1, close_timeout=200000,
                     blocks=[0b0001, 0b0110, 0, 0], intervals=[0, 3, 0, 0])
    await tb.start()
    await tb.frame(9)
    # m = max(3 old of 1, 1 new of 1, 2 new of 2) = 3, t_c = 16; subarray 0's
    # shadow interval 5 would give 32
    assert await tb.commit(subs=0b0110, blocks=[0b0001, 0b0010, 0b0100, 0],
                           intervals=[5, 1, 2, 0]) == 16
    for t in (15, 16):
        assert await tb.frame(t) == ["PKT_ACCEPTED"] * tb.num_ant
    await tb.drain()
    await tb.stop()
    tb.check()
    tokens = tokens_at(tb)
    assert tokens[16]["epochs"] ^ tokens[15]["epochs"] == 0b0110
    assert tokens[15]["blocks"] == 0b0001 | 0b0110 << 8
    assert tokens[16]["blocks"] == 0b0001 | 0b0010 << 8 | 0b0100 << 16
    assert tokens[16]["intervals"] == 0 | 1 << 4 | 2 << 8
    assert (tokens[16]["cfg"] >> D["HX_CFG_INTERVAL_LSB"]) & 0xF == 0


@cocotb.test()
async def test_sub_commit_empty_named(dut):
    """A commit naming only an empty subarray takes m = 0 and changes enables of unused blocks."""
    tb = await setup(dut, quorum=1, close_timeout=400000, watchdog_cycles=300_000,
                     blocks=[0b0011, 0, 0, 0], intervals=[2, 0, 0, 0])
    await tb.start()
    await tb.frame(9)
    # Antenna 17 is in block 2, which no subarray holds
    enable = ((1 << tb.num_ant) - 1) & ~(1 << 17)
    assert await tb.commit(subs=0b1000, blocks=[0b0011, 0, 0, 0], intervals=[2, 0, 0, 3],
                           ant_enable=enable) == 10
    others = [a for a in range(tb.num_ant) if a != 17]
    assert await tb.frame(10, ants=others) == ["PKT_ACCEPTED"] * len(others)
    assert await tb.send(tb.good(17, 11)) == "BAD_ANTENNA"
    await tb.drain()
    await tb.stop()
    tb.check()
    tokens = tokens_at(tb)
    assert tokens[10]["epochs"] ^ tokens[9]["epochs"] == 0b1000
    assert tokens[10]["mask"] == enable
    assert tokens[10]["intervals"] == 2 | 3 << 12
    assert "FRAME_INCOMPLETE" not in tb.model.events


@cocotb.test()
async def test_sub_epochs_start_and_at_once(dut):
    """A start toggles every epoch, a commit before any frame toggles only the named ones."""
    tb = await setup(dut, quorum=1, close_timeout=200000,
                     blocks=[0b0001, 0b0010, 0, 0], intervals=[0, 1, 0, 0])
    await tb.start()
    assert value(dut.sub_blocks_active) == 0b0001 | 0b0010 << 8
    assert value(dut.sub_intervals_active) == 1 << 4
    assert await tb.commit(subs=0b0010, blocks=[0b0001, 0b0110, 0, 0],
                           intervals=[0, 4, 0, 0]) is None
    await ClockCycles(dut.clk, 2)
    assert tb.commit_done == 1 and tb.pending_seen == 0
    assert value(dut.sub_blocks_active) == 0b0001 | 0b0110 << 8
    assert value(dut.sub_intervals_active) == 4 << 4
    await tb.frame(3)
    await tb.drain()
    await tb.stop()
    await tb.start()
    await tb.frame(3)
    await tb.drain()
    await tb.stop()
    tb.check()
    epochs = [t["epochs"] for t in tb.tokens if not t["stop"]]
    # Reset 0b0000, start 0b1111, commit of subarray 1 0b1101, start 0b0010
    assert epochs == [0b1101, 0b0010], [bin(e) for e in epochs]
    assert [t["blocks"] for t in tb.tokens if not t["stop"]] == [0b0001 | 0b0110 << 8] * 2


# ----------------------------------------------------------------------------
# Spectral kurtosis
# ----------------------------------------------------------------------------
SK_UNIT = 1 << 12


def sk_window(lower, upper):
    """SK_WINDOW value of thresholds given as K."""
    return int(round(upper * SK_UNIT)) << 16 | int(round(lower * SK_UNIT))


def pack_samples(real, imag, wide):
    """Payload bytes from sample arrays shaped (channel, time, polarization)."""
    if wide:
        fields = np.stack([real, imag], axis=-1).astype(np.int8)
        return fields.tobytes()
    return (((real & 15) << 4) | (imag & 15)).astype(np.uint8).tobytes()


class SkPayloads:
    """Sample sets for the SK tests, from the bench's random generator."""

    def __init__(self, tb, wide=0):
        self.rng = np.random.default_rng(tb.rng.getrandbits(32))
        self.wide = wide
        self.limit = 127 if wide else 7
        self.sigma = 24.0 if wide else 2.0

    def clip(self, values):
        return np.clip(np.rint(values), -self.limit - 1, self.limit).astype(np.int64)

    def noise(self):
        shape = (4, 256, 2)
        return pack_samples(self.clip(self.rng.normal(0, self.sigma, shape)),
                            self.clip(self.rng.normal(0, self.sigma, shape)), self.wide)

    def tone(self):
        # Constant power at every sample, so K = 1
        scale = 10 if self.wide else 1
        points = np.array([(3, 4), (4, 3), (-3, 4), (5, 0), (0, -5), (-4, -3)]) * scale
        pick = points[self.rng.integers(0, len(points), (4, 256, 2))]
        return pack_samples(pick[..., 0], pick[..., 1], self.wide)

    def bursts(self):
        # Mostly silent with a few full-scale samples, so K is large
        real = np.zeros((4, 256, 2), dtype=np.int64)
        imag = np.zeros((4, 256, 2), dtype=np.int64)
        real[:, ::64, :] = self.limit
        imag[:, 1::64, :] = -self.limit - 1
        return pack_samples(real, imag, self.wide)

    def silent_pair(self):
        # Channel 2, polarization 1 has S1 = 0
        raw = bytearray(self.noise())
        if self.wide:
            for time in range(256):
                base = 2 * 1024 + 4 * time + 2
                raw[base:base + 2] = b"\0\0"
        else:
            for time in range(256):
                raw[2 * 512 + 2 * time + 1] = 0
        return bytes(raw)


class SkBench:
    """Packets with chosen samples, and the mask and flags the specification expects."""

    def __init__(self, tb):
        self.tb = tb
        self.failed = {}
        self.flagged = []

    def judged_window(self, ant, t, sk_sides):
        """Window of the packet, or None when it is not judged."""
        config, _ = self.tb.model.config_of(t % T_MOD)
        enable, windows = sk_sides(t)
        block = ant // D["HX_ANT_PER_BLOCK"]
        for sub in range(D["HX_NUM_SUB"]):
            if config.blocks[sub] >> block & 1:
                if enable >> sub & 1:
                    return windows >> (32 * sub) & 0xFFFFFFFF
                return None
        return None

    async def send(self, ant, t, payload, sk_sides, group=0):
        tb = self.tb
        wide = tb.model.config_of(t % T_MOD)[0].wide
        outcome = await tb.send(Packet.build(ant, group, t, payload, width=wide))
        if outcome == "PKT_ACCEPTED":
            window = self.judged_window(ant, t, sk_sides)
            if window is not None and sk_fails(payload, wide, window):
                self.failed[(t, group)] = self.failed.get((t, group), 0) | 1 << ant
                self.flagged.append(ant)
        return outcome

    def check(self):
        """Model tokens with the failed antennas taken out, then the bench checks."""
        for token in self.tb.model.tokens:
            if not token["stop"]:
                token["mask"] &= ~self.failed.get((token["t"], token["group"]), 0)
        self.tb.check()
        assert self.tb.sk_flags == self.flagged, \
            f"SK flags on antennas {self.tb.sk_flags}, expected {self.flagged}"


async def sk_setup(dut, enable, windows, **kw):
    tb = await setup(dut, **kw)
    tb.sk_enable = enable
    tb.sk_windows = windows
    tb.drive_shadow(tb.model.shadow)
    return tb, SkBench(tb)


async def sk_frames(dut, wide):
    window = sk_window(1.5, 2.5)
    tb, bench = await sk_setup(dut, 0b0001, SK_WINDOWS_RESET, wide=wide, quorum=1,
                               close_timeout=200000, watchdog_cycles=400_000)
    sides = lambda t: (0b0001, SK_WINDOWS_RESET)  # noqa: E731
    payloads = SkPayloads(tb, wide)
    special = {1: payloads.tone, 3: payloads.bursts, 4: payloads.silent_pair,
               tb.num_ant - 1: payloads.tone}
    await tb.start()
    for t in (20, 21):
        for ant in range(tb.num_ant):
            payload = special.get(ant, payloads.noise)()
            assert await bench.send(ant, t, payload, sides) == "PKT_ACCEPTED"
    await tb.drain(20000)
    await tb.stop()
    bench.check()
    # The chosen sets fail and most noise passes, or the test proves little
    for t in (20, 21):
        failed = bench.failed.get((t, 0), 0)
        assert all(failed >> ant & 1 for ant in special), f"t {t}: failed {failed:#x}"
        assert bin(failed).count("1") < tb.num_ant // 2, f"t {t}: failed {failed:#x}"
    assert window == SK_WINDOW_RESET
    assert value(dut.sk_enable_active) == 0b0001


@cocotb.test()
async def test_sk_flags(dut):
    """4-bit frames judged by SK: tone, bursts and a silent pair fail, the last packet too."""
    await sk_frames(dut, 0)


@cocotb.test()
async def test_sk_flags_wide(dut):
    """8-bit frames judged by SK with the same sample sets at full scale."""
    await sk_frames(dut, 1)


@cocotb.test()
async def test_sk_subarrays_and_commit(dut):
    """SK values by subarray, a block in no subarray, and a commit of SK values alone."""
    blocks = [0b0001, 0b0010, 0, 0]
    intervals = [0, 0, 0, 0]
    narrow = sk_window(1.25, 4.0)
    windows = SK_WINDOWS_RESET & ~(0xFFFFFFFF << 32) | narrow << 32
    tb, bench = await sk_setup(dut, 0b0001, SK_WINDOWS_RESET, blocks=blocks, intervals=intervals,
                               quorum=1, close_timeout=200000, watchdog_cycles=400_000)
    commit_t = None

    def sides(t):
        if commit_t is not None and t_at_or_after(t % T_MOD, commit_t):
            return 0b0011, windows
        return 0b0001, SK_WINDOWS_RESET

    payloads = SkPayloads(tb)
    # Antenna 1 in subarray 0, 9 in subarray 1, 17 in a block of no subarray
    tones = {1, 9, 17}
    await tb.start()
    for t in (5, 6):
        for ant in range(tb.num_ant):
            payload = payloads.tone() if ant in tones else payloads.noise()
            await bench.send(ant, t, payload, sides)
    tb.sk_enable = 0b0011
    tb.sk_windows = windows
    commit_t = await tb.commit(subs=0b0010, blocks=blocks, intervals=intervals)
    assert commit_t == 7
    for t in (7, 8):
        for ant in range(tb.num_ant):
            payload = payloads.tone() if ant in tones else payloads.noise()
            await bench.send(ant, t, payload, sides)
    await tb.drain(20000)
    await tb.stop()
    bench.check()
    for t in (5, 6):
        assert bench.failed[(t, 0)] >> 1 & 1 and not bench.failed[(t, 0)] >> 9 & 1
    for t in (7, 8):
        assert bench.failed[(t, 0)] >> 1 & 1 and bench.failed[(t, 0)] >> 9 & 1
    assert all(not mask >> 17 & 1 for mask in bench.failed.values())
    assert value(dut.sk_enable_active) == 0b0011
    assert value(dut.sk_windows_active) == windows
    assert tb.commit_done == 1


@cocotb.test()
async def test_sk_verdict_after_close(dut):
    """Failing packets whose frames close by a third frame, a timeout and a stop."""
    tb, bench = await sk_setup(dut, 0b0001, SK_WINDOWS_RESET, quorum=1, close_timeout=3000,
                               ahead_limit=8)
    sides = lambda t: (0b0001, SK_WINDOWS_RESET)  # noqa: E731
    payloads = SkPayloads(tb)
    await tb.start()
    for ant in (0, 1):
        await bench.send(ant, 30, payloads.noise(), sides)
        await bench.send(ant, 31, payloads.noise(), sides)
    # The tone of t = 30 ends right before the first packet of t = 32 forces it out
    assert await bench.send(2, 30, payloads.tone(), sides) == "PKT_ACCEPTED"
    assert await bench.send(0, 32, payloads.noise(), sides) == "PKT_ACCEPTED"
    # t = 31 and 32 time out; then a tone of t = 33 is cut off by the stop
    await tb.idle(3200)
    assert await bench.send(3, 33, payloads.tone(), sides) == "PKT_ACCEPTED"
    await tb.stop()
    await tb.drain()
    bench.check()
    assert bench.flagged == [2, 3]
    assert [t["t"] for t in tb.tokens if not t["stop"]] == [30, 31, 32, 33]


# ----------------------------------------------------------------------------
# Verdict in the cycle of its frame's close
# ----------------------------------------------------------------------------
# Each close cause is run with the verdict one cycle before, in and one cycle
# after the close, for a passing and for a failing packet. A lost write of a
# passing verdict drops the antenna from the token, and a failing one checks
# the flag on the same path.
SK_CLOSE_ROUNDS = [(delta, fail) for delta in (-1, 0, 1) for fail in (False, True)]
SK_CLOSE_WINDOW = sk_window(1.25, 4.0)
SK_CLOSE_ANT = 1


async def sk_close_setup(dut, **kw):
    tb = await setup(dut, use_source=False, quorum=1, **kw)
    tb.sk_enable = 0b0001
    tb.sk_windows = SK_WINDOWS_RESET & ~0xFFFFFFFF | SK_CLOSE_WINDOW
    tb.drive_shadow(tb.model.shadow)
    tb.track_closes = True
    return tb, SkPayloads(tb)


async def compute_idle(tb, settle=40):
    await ClockCycles(tb.dut.clk, settle)
    event = tb.waiters.add(lambda: not tb.compute_queue and not tb.compute_busy and not tb.reads)
    await event.wait()
    await RisingEdge(tb.dut.clk)


def sk_close_check(tb):
    """Model checks, then the verdict of every round placed on its frame's close."""
    tb.check()
    assert tb.model.sk_flags == [SK_CLOSE_ANT] * 3, f"model flags {tb.model.sk_flags}"
    offsets = []
    for cycle, ant, slot in tb.verdicts:
        if ant != SK_CLOSE_ANT:
            continue
        near = [cycle - close for close, close_slot in tb.closes
                if close_slot == slot and abs(cycle - close) <= 2]
        offsets.append(near[0] if len(near) == 1 else None)
    expected = [delta for delta, _ in SK_CLOSE_ROUNDS]
    assert offsets == expected, f"verdicts at {offsets} cycles from the close, expected {expected}"


@cocotb.test()
async def test_sk_verdict_at_third_frame_close(dut):
    """Verdicts one cycle before, in and one cycle after a third frame forces their frame out."""
    tb, payloads = await sk_close_setup(dut, ahead_limit=8)
    await tb.start()
    base = 40
    for t in (base, base + 1):
        assert await tb.send(Packet.build(0, 0, t, payloads.noise())) == "PKT_ACCEPTED"
    for index, (delta, fail) in enumerate(SK_CLOSE_ROUNDS):
        payload = payloads.tone() if fail else payloads.noise()
        assert await tb.send(Packet.build(SK_CLOSE_ANT, 0, base + index, payload)) == \
            "PKT_ACCEPTED"
        # Header and last beat meet the window at the same stage, so the
        # header taken 24 - delta cycles after the last beat closes the
        # frame delta cycles before the verdict
        await ClockCycles(dut.clk, 23 - delta)
        assert await tb.send(Packet.build(0, 0, base + index + 2, payloads.noise())) == \
            "PKT_ACCEPTED"
        await compute_idle(tb)
    await tb.stop()
    await tb.drain()
    sk_close_check(tb)
    assert [t["t"] for t in tb.tokens if not t["stop"]] == list(range(base, base + 8))


@cocotb.test()
async def test_sk_verdict_at_timeout_close(dut):
    """Verdicts one cycle before, in and one cycle after their frame's timeout."""
    tb, payloads = await sk_close_setup(dut)
    await tb.start()
    for index, (delta, fail) in enumerate(SK_CLOSE_ROUNDS):
        # The frame opens at its header and closes CLOSE_TIMEOUT + 1 cycles
        # later, and the verdict is written 32 + 24 cycles after the header
        timeout = 55 - delta
        dut.close_timeout.value = timeout
        tb.model.close_timeout = timeout
        payload = payloads.tone() if fail else payloads.noise()
        assert await tb.send(Packet.build(SK_CLOSE_ANT, 0, 60 + index, payload)) == \
            "PKT_ACCEPTED"
        await tb.idle(60)
        await compute_idle(tb)
    await tb.stop()
    await tb.drain()
    sk_close_check(tb)
    assert tb.model.events["FRAME_TIMEOUT"] == len(SK_CLOSE_ROUNDS)


@cocotb.test()
async def test_sk_verdict_at_stop_close(dut):
    """Verdicts one cycle before, in and one cycle after a stop closes their frame."""
    tb, payloads = await sk_close_setup(dut)
    for index, (delta, fail) in enumerate(SK_CLOSE_ROUNDS):
        await tb.start()
        payload = payloads.tone() if fail else payloads.noise()
        assert await tb.send(Packet.build(SK_CLOSE_ANT, 0, 80 + index, payload)) == \
            "PKT_ACCEPTED"
        # The window closes its open frames at the edge after the one that
        # takes run_stop
        await ClockCycles(dut.clk, 24 - delta)
        dut.run_stop.value = 1
        await RisingEdge(dut.clk)
        dut.run_stop.value = 0
        tb.model.stop(tb.cycle)
        await compute_idle(tb)
    await tb.drain()
    sk_close_check(tb)
    assert int(dut.running.value) == 0
    assert sum(t["stop"] for t in tb.tokens) == len(SK_CLOSE_ROUNDS)


# ----------------------------------------------------------------------------
# SK values in force
# ----------------------------------------------------------------------------
def check_sk_active(tb, config, where):
    enable, windows = value(tb.dut.sk_enable_active), value(tb.dut.sk_windows_active)
    assert (enable, windows) == (config.sk_enable, config.sk_windows), \
        f"{where}: SK values in force {enable:#x}/{windows:#x}, " \
        f"model {config.sk_enable:#x}/{config.sk_windows:#x}"


@cocotb.test()
async def test_sk_active_values(dut):
    """SK values in force after a commit before any frame, and on either side of t_c."""
    tb = await setup(dut, quorum=1, ant_enable=0xF)
    await tb.start()
    tb.sk_enable = 0b0001
    tb.sk_windows = SK_WINDOWS_RESET & ~0xFFFFFFFF | sk_window(1.5, 3.0)
    assert await tb.commit(subs=0b0001, ant_enable=0xF) is None
    check_sk_active(tb, tb.model.active, "commit before any frame")

    await tb.frame(5, ants=[0, 1])
    tb.sk_enable = 0b0011
    tb.sk_windows = SK_WINDOWS_RESET & ~((1 << 64) - 1) | sk_window(2.0, 2.25) << 32 | \
        sk_window(1.25, 4.0)
    commit_t = await tb.commit(subs=0b0011, ant_enable=0xF)
    assert commit_t == 6
    old, new = tb.model.config_of(5)[0], tb.model.config_of(6)[0]
    assert (old.sk_enable, old.sk_windows) != (new.sk_enable, new.sk_windows)
    check_sk_active(tb, old, "commit pending")

    # t = 5 leaves first, then t = 6 at t_c
    await tb.frame(6, ants=[0, 1])
    await tb.frame(5, ants=[2, 3])
    await tb.idle(60)
    assert [t["t"] for t in tb.tokens] == [5]
    check_sk_active(tb, old, "token before t_c")
    await tb.frame(6, ants=[2, 3])
    await tb.idle(60)
    check_sk_active(tb, new, "token at t_c")
    await tb.drain()
    await tb.stop()
    tb.check()
    assert tb.commit_done == 2
