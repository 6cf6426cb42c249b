"""Reference model of the host port's memory windows, from the interface specification."""

import random
import zlib

from cocotbext.axi import AxiBurstType

OKAY = 0
SLVERR = 2
DECERR = 3

# Windows (interface specification, Address map)
CSR = 0x00000
CAL_SHADOW = 0x01000
CAL_ACTIVE = 0x01800
OPTABLE = 0x02000
RESULTS = 0x04000
HISTOGRAM = 0x06000
SCRATCHPAD = 0x08000
PROGRAM = 0x10000
FLUX_ENV = 0x20000
WEIGHTS = 0x30000
TONE_ENV = 0x40000
ADDR_SPACE = 1 << 20

LANE_CNT = 0x100
ACTIVITY = 0x200


def beat_addresses(address, beats, size, burst):
    """Byte address of every beat of an AXI burst (AXI4 rules for FIXED, INCR and WRAP)."""
    nbytes = 1 << size
    aligned = address & ~(nbytes - 1)
    addresses = [address]
    if burst == AxiBurstType.FIXED:
        return [address] * beats
    if burst == AxiBurstType.WRAP:
        container = nbytes * beats
        lower = address & ~(container - 1)
        current = aligned
        for _ in range(beats - 1):
            current += nbytes
            if current >= lower + container:
                current = lower
            addresses.append(current)
        return addresses
    current = aligned
    for _ in range(beats - 1):
        current = (current + nbytes) % ADDR_SPACE
        addresses.append(current)
    return addresses


def active_lanes(address, size):
    """Byte lanes of a beat on the 64-bit bus."""
    nbytes = 1 << size
    base = address & 7 & ~(nbytes - 1)
    first = address & 7
    return [lane for lane in range(base, base + nbytes) if lane >= first]


def decode(address):
    """(kind, detail) of a byte address, as the address map defines the windows."""
    page = address >> 12
    if page == 0x00:
        offset = address & 0xFFF
        if LANE_CNT <= offset < LANE_CNT + 8 * 24:
            return "regbus", "tl"
        if ACTIVITY <= offset < ACTIVITY + 8 * 24:
            return "regbus", "pwr"
        return "csr", None
    if page in (0x01, 0x02, 0x03):
        return "regbus", "cal"
    if page in (0x04, 0x06):
        return "regbus", "res"
    if page == 0x08:
        return "spad", None
    if 0x10000 <= address < 0x20000:
        return "prog", None
    if 0x20000 <= address < 0x30000:
        channel = (address - FLUX_ENV) >> 12
        return "lmem", ("flux", 64 + channel, ((address >> 4) & 0xFF))
    if 0x30000 <= address < 0x40000:
        qubit = (address - WEIGHTS) >> 12
        return "lmem", ("weight", 80 + qubit, ((address >> 4) & 0xFF))
    if 0x40000 <= address < 0x80000:
        offset = address - TONE_ENV
        tone = offset >> 13
        word = (offset & 0x1FFF) >> 4
        return "lmem", ("tone", 2 * tone + (word & 1), word >> 1)
    return "decerr", None


def device_word(key, width_bytes, seed=0x5EED):
    """Content a testbench target holds before anything writes it."""
    rng = random.Random(zlib.crc32(repr((seed,) + tuple(key)).encode()))
    return rng.getrandbits(8 * width_bytes)


class HostModel:
    """Memory windows as the host sees them.

    Program and scratchpad bytes that were never written are unknown (None).
    Lane memory words and register bus words start from device_word(), which
    the testbench's targets use as well.
    """

    def __init__(self):
        self.prog = {}
        self.spad = {}
        self.lmem = {}
        self.hold = {"tone": [None] * 16, "flux": [None] * 16, "weight": [None] * 16}
        self.regbus = {}
        self.running = False
        self.drained = True
        self.busy_events = 0

    # Targets
    def lmem_word(self, sel, address):
        key = (sel, address)
        if key not in self.lmem:
            self.lmem[key] = list(device_word(("lmem", sel, address), 16).to_bytes(16, "little"))
        return self.lmem[key]

    def regbus_word(self, target, address):
        key = (target, address & ~7)
        if key not in self.regbus:
            self.regbus[key] = device_word(("rb", target, address & ~7), 8)
        return self.regbus[key]

    # Beats
    def write_beat(self, address, size, data, strb):
        kind, detail = decode(address)
        lanes = [lane for lane in active_lanes(address, size) if strb >> lane & 1]
        if kind == "decerr":
            return DECERR
        if kind == "prog" and self.running:
            self.busy_events += 1
            return SLVERR
        if kind == "lmem" and not self.drained:
            self.busy_events += 1
            return SLVERR
        if kind in ("prog", "spad"):
            memory = self.prog if kind == "prog" else self.spad
            for lane in lanes:
                memory[(address & ~7) + lane] = data >> (8 * lane) & 0xFF
            return OKAY
        if kind == "lmem":
            window, sel, ram_address = detail
            hold = self.hold[window]
            half = address >> 3 & 1
            for lane in lanes:
                hold[8 * half + lane] = data >> (8 * lane) & 0xFF
            if half:
                word = self.lmem_word(sel, ram_address)
                for index in range(16):
                    # Bytes of the holding register that no beat has set
                    # since reset are unknown
                    word[index] = hold[index]
            return OKAY
        if kind == "regbus":
            if detail in ("tl", "pwr"):
                return OKAY
            value = self.regbus_word(detail, address)
            for lane in lanes:
                value = value & ~(0xFF << 8 * lane) | (data >> 8 * lane & 0xFF) << 8 * lane
            self.regbus[(detail, address & ~7)] = value
            return OKAY
        return OKAY

    def read_beat(self, address, size):
        """(response, {lane: byte or None}) for the lanes of the beat."""
        kind, detail = decode(address)
        lanes = active_lanes(address, size)
        if kind == "decerr":
            return DECERR, {}
        if kind == "prog" and self.running:
            self.busy_events += 1
            return SLVERR, {}
        if kind == "lmem" and not self.drained:
            self.busy_events += 1
            return SLVERR, {}
        if kind in ("prog", "spad"):
            memory = self.prog if kind == "prog" else self.spad
            return OKAY, {lane: memory.get((address & ~7) + lane) for lane in lanes}
        if kind == "lmem":
            _, sel, ram_address = detail
            word = self.lmem_word(sel, ram_address)
            half = address >> 3 & 1
            return OKAY, {lane: word[8 * half + lane] for lane in lanes}
        if kind == "regbus":
            value = self.regbus_word(detail, address)
            return OKAY, {lane: value >> 8 * lane & 0xFF for lane in lanes}
        return OKAY, {}

    def write_burst(self, address, beats, size, burst):
        """Apply a burst of (data, strb) beats; return (B response, beat responses)."""
        responses = [
            self.write_beat(beat_address, size, data, strb)
            for beat_address, (data, strb) in zip(beat_addresses(address, len(beats), size, burst), beats)
        ]
        return max(responses), responses

    def read_burst(self, address, beats, size, burst):
        return [self.read_beat(beat_address, size) for beat_address in beat_addresses(address, beats, size, burst)]
