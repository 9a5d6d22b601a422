# ============================================================================
# hx_regs.py : register access over the s_axil port
# ============================================================================

from pathlib import Path

from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from hx_packets import DEFS

REGMAP = Path(__file__).resolve().parents[2] / "sw" / "regmap.tsv"

REGISTERS = {
    "ID":             0x000,
    "BUILD":          0x004,
    "CTRL":           0x008,
    "STATUS":         0x00C,
    "CONFIG":         0x010,
    "ANT_ENABLE_LO":  0x014,
    "ANT_ENABLE_HI":  0x018,
    "ACTIVE_CONFIG":  0x020,
    "ACTIVE_ANT_LO":  0x024,
    "ACTIVE_ANT_HI":  0x028,
    "REGION0_BASE":   0x030,
    "REGION1_BASE":   0x034,
    "CLOSE_TIMEOUT":  0x038,
    "WINDOW":         0x03C,
    "IRQ_STATUS":     0x040,
    "IRQ_ENABLE":     0x044,
    "RECORD_STATE":   0x0A0,
    "SK_ENABLE":      0x0A4,
    "ACTIVE_SK_ENABLE": 0x0A8,
    "SK_STATUS_LO":   0x0D0,
    "SK_STATUS_HI":   0x0D4,
    "BEAM_STATUS":    0x0D8,
    "WALSH_CTRL":     0x0E0,
    "WALSH_OFFSET":   0x0E4,
    "ACTIVE_WALSH_CTRL": 0x0E8,
    "ACTIVE_WALSH_OFFSET": 0x0EC,
    "COMMIT_TIME":    0x0F0,
    "COMMIT_TC":      0x0F4,
    "BEAM_CTRL":      0x0F8,
    "ACTIVE_BEAM_CTRL": 0x0FC,
    "CYCLES":         0x180,
}
ARRAYS = {
    "COUNT":          0x100,
    "ENGINE_BUSY":    0x184,
    "SUB_CONFIG":     0x070,
    "ACTIVE_SUB":     0x080,
    "SUB_SENT":       0x090,
    "SK_WINDOW":      0x0B0,
    "ACTIVE_SK_WINDOW": 0x0C0,
    "WALSH_INDEX":    0x200,
    "ACTIVE_WALSH_INDEX": 0x240,
}
WALSH_INDEX_REGISTERS = 16
COUNT_BASE = ARRAYS["COUNT"]
ENGINE_BUSY_BASE = ARRAYS["ENGINE_BUSY"]

CTRL_START = 1 << 0
CTRL_STOP = 1 << 1
CTRL_COMMIT = 1 << 2
CTRL_CLEAR_COUNTERS = 1 << 3
CTRL_SUBARRAYS_LSB = 4
CTRL_TIMED = 1 << 8
CTRL_SWAP = 1 << 9

RUN_STOPPED = 0
RUN_RUNNING = 1
RUN_STOPPING = 2

IRQ_BITS = {"INTEGRATION_SENT": 0, "FRAME_DROPPED": 1, "BAD_PACKET": 2, "SATURATION": 3, "STOPPED": 4,
            "COMMIT_DONE": 5, "COMMIT_REFUSED": 6, "MEM_ERROR": 7, "SK_FLAGGED": 8, "BEAM_DROPPED": 9}

RESP_OKAY = 0
RESP_SLVERR = 2

# ID of release 1.4, IDENT "HX"
ID_FIELDS = {"IDENT": 0x4858, "MAJOR": 1, "MINOR": 4}

# Weight window of the shadow bank: gains word (X real, X imaginary, Y real,
# Y imaginary, a byte each) and slope word (bits 15:0) of beam b, antenna a
BEAM_WINDOW_BASE = 0x800
BEAM_WORD_GAINS = 0
BEAM_WORD_SLOPE = 1
BEAM_STATUS_SHADOW_BANK = 1 << 0
BEAM_STATUS_SHADOW_BUSY = 1 << 1
BEAM_STATUS_BANK_FRAMES_LSB = 2


def address_of(name):
    if "[" in name:
        index = int(name[name.index("[") + 1:-1])
        return ARRAYS[name[:name.index("[")]] + 4 * index
    return REGISTERS[name]


def ctrl_commit(subarrays=0, timed=False, swap=False):
    """CTRL value of a COMMIT naming the subarrays in the bit mask (0 names all), TIMED and SWAP if asked."""
    return (CTRL_COMMIT | (subarrays << CTRL_SUBARRAYS_LSB) | (CTRL_TIMED if timed else 0)
            | (CTRL_SWAP if swap else 0))


def beam_window_address(beam, ant, word):
    """Byte address of window word (0 gains, 1 slope) of beam b, antenna a."""
    return BEAM_WINDOW_BASE + 0x200 * beam + 8 * ant + 4 * word


def gains_word(gains, beam, ant):
    """Gains word of antenna a from gains[b][s] = (re, im), s = 2a + p."""
    x_re, x_im = gains[beam][2 * ant]
    y_re, y_im = gains[beam][2 * ant + 1]
    return ((x_re & 0xFF) | ((x_im & 0xFF) << 8) | ((y_re & 0xFF) << 16) | ((y_im & 0xFF) << 24))


def beam_ctrl_value(enables, shifts):
    """BEAM_CTRL value of the beam enable mask and the four shifts."""
    return (enables & 0xF) | sum((shift & 0xF) << (4 + 4 * beam) for beam, shift in enumerate(shifts))


def regmap_mismatches(events):
    """Names whose address differs between this table and the register map, or that it lacks.

    The map writes an array element as the name with its index appended, and
    an event counter as COUNT_ with the event's name.
    """
    offsets = {}
    for line in REGMAP.read_text().splitlines():
        if line and not line.startswith("#"):
            name, offset = line.split("\t")[:2]
            offsets[name] = int(offset, 16)
    wanted = dict(REGISTERS)
    for array in ("SUB_CONFIG", "ACTIVE_SUB", "SUB_SENT", "ENGINE_BUSY", "SK_WINDOW", "ACTIVE_SK_WINDOW"):
        wanted.update({f"{array}{index}": address_of(f"{array}[{index}]") for index in range(4)})
    for array in ("WALSH_INDEX", "ACTIVE_WALSH_INDEX"):
        wanted.update({f"{array}{index}": address_of(f"{array}[{index}]") for index in range(WALSH_INDEX_REGISTERS)})
    wanted.update({f"COUNT_{name}": address_of(f"COUNT[{index}]") for index, name in enumerate(events)})
    return sorted(name for name, address in wanted.items() if offsets.get(name) != address)


def fields_of(register, value):
    """Field values of a register value, with the field names and places of the regmap."""
    for line in REGMAP.read_text().splitlines():
        if line.startswith(register + "\t"):
            fields = {}
            for field in line.split("\t")[4].split(","):
                name, place = field.split("@")
                lsb, width = (int(part) for part in place.split("+"))
                fields[name] = (value >> lsb) & ((1 << width) - 1)
            return fields
    raise KeyError(register)


class Status:
    def __init__(self, value):
        self.value = value
        self.run = value & 0x3
        self.sweep_busy = (value >> 2) & 1
        self.commit_pending = (value >> 3) & 1
        self.records = ((value >> 4) & 0x3, (value >> 6) & 0x3)
        self.regions = self.records
        self.config_error = (value >> 8) & 1
        self.commit_refused = (value >> 9) & 1


def record_states(value):
    """States of the eight records from RECORD_STATE, record r = 2 * subarray + half."""
    return tuple((value >> (2 * record)) & 0x3 for record in range(DEFS["HX_NUM_RECORDS"]))


class Registers:
    """Register helpers named as in the register map."""

    def __init__(self, dut):
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                    reset_active_level=False)

    async def read(self, name):
        value, _ = await self.read_resp(name)
        return value

    async def read_resp(self, name):
        response = await self.master.read(address_of(name), 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def write(self, name, value, strobe_bytes=None):
        response = await self.write_resp(name, value, strobe_bytes)
        return response

    async def write_resp(self, name, value, strobe_bytes=None):
        address = address_of(name)
        data = (value & 0xFFFFFFFF).to_bytes(4, "little")
        if strobe_bytes is not None:
            low, high = strobe_bytes
            response = await self.master.write(address + low, data[low:high])
        else:
            response = await self.master.write(address, data)
        return int(response.resp)

    async def status(self):
        return Status(await self.read("STATUS"))

    # Weight window

    async def write_window(self, beam, ant, word, value):
        """Writes one window word and returns the write response (RESP_OKAY or RESP_SLVERR)."""
        data = (value & 0xFFFFFFFF).to_bytes(4, "little")
        response = await self.master.write(beam_window_address(beam, ant, word), data)
        return int(response.resp)

    async def read_window(self, beam, ant, word):
        response = await self.master.read(beam_window_address(beam, ant, word), 4)
        return int.from_bytes(response.data, "little")

    async def write_weights(self, gains, slopes, num_ant):
        """Writes the gains and slope words of beams 0 to 3 and antennas 0 to num_ant - 1.

        gains[b][s] is (re, im) for signal s = 2a + p and slopes[b][a] an int.
        Returns the number of writes refused with SLVERR.
        """
        refused = 0
        for beam in range(4):
            for ant in range(num_ant):
                words = ((BEAM_WORD_GAINS, gains_word(gains, beam, ant)),
                         (BEAM_WORD_SLOPE, slopes[beam][ant] & 0xFFFF))
                for word, value in words:
                    if await self.write_window(beam, ant, word, value) != RESP_OKAY:
                        refused += 1
        return refused

    async def counts(self):
        return [await self.read(f"COUNT[{index}]") for index in range(DEFS["HX_NUM_EVENTS"])]

    async def ctrl(self, bits):
        return await self.write("CTRL", bits)

    async def write_resp_all(self, writes):
        """Answers of a list of (name, value) writes, by name."""
        return {name: await self.write_resp(name, value) for name, value in writes}

    # Walsh demodulation

    async def read_walsh(self, build, active=False):
        """(WALSH_CTRL, WALSH_OFFSET, WALSH_INDEX values) of the shadow or, with active, the values in force."""
        prefix = "ACTIVE_" if active else ""
        ctrl = await self.read(f"{prefix}WALSH_CTRL")
        offset = await self.read(f"{prefix}WALSH_OFFSET")
        indices = [await self.read(f"{prefix}WALSH_INDEX[{i}]") for i in range(WALSH_INDEX_REGISTERS)]
        return ctrl, offset, indices


def walsh_writes(config, build):
    """Register writes that load a Config's Walsh fields: control, offset, then the build's index registers."""
    writes = [("WALSH_CTRL", config.walsh_ctrl_register()), ("WALSH_OFFSET", config.walsh_offset_register())]
    writes += [(f"WALSH_INDEX[{i}]", config.walsh_index_register(build, i)) for i in range(build.num_ant // 4)]
    return writes


def walsh_expected(config, build):
    """Read-back of the Walsh registers for a Config, with every index register of both builds."""
    indices = [config.walsh_index_register(build, i) if i < build.num_ant // 4 else 0
               for i in range(WALSH_INDEX_REGISTERS)]
    return config.walsh_ctrl_register(), config.walsh_offset_register(), indices
