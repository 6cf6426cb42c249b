"""AXI master that changes its outputs just after the falling edge of clk."""

from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Event, FallingEdge, ReadOnly, Timer

from signals import known_int

# Delay after the falling edge at which the master changes its outputs
DRIVE_DELAY_PS = 1

INCR = 1


@dataclass
class Burst:
    id: int
    address: int
    length: int
    offer_cycle: int
    burst: int = INCR
    beats: list = field(default_factory=list)
    response: list = field(default_factory=list)
    accept_cycle: int = None
    done: Event = field(default_factory=Event)


@dataclass
class Beat:
    data: int
    strobe: int
    last: bool
    offer_cycle: int
    accept_cycle: int = None


def park_cocotbext(axi):
    """Stop cocotbext-axi's channel drivers, so that this master alone drives the pins.

    The drivers have no public stop, and a driver left running would drive
    VALID and READY at the rising edge against this master.
    """
    write, read = axi.write_if, axi.read_if
    for channel in (write.aw_channel, write.w_channel, write.b_channel, read.ar_channel, read.r_channel):
        channel._handle_reset(True)


class LateMaster:
    """Holds each VALID and payload from just after a falling edge through every rising edge until READY.

    A transfer is taken at a rising edge where VALID and READY are both high.
    The pins are read in the read-only phase after the master drives, when
    they hold what the next rising edge samples, since the slave changes its
    outputs only after a rising edge. Every transfer and every rule break seen
    at the pins is logged.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.writes = deque()
        self.w_beats = deque()
        self.reads = deque()
        self.aw_accepted = deque()
        self.ar_accepted = deque()
        self.w_done = 0
        self.b_count = 0
        self.bready = lambda cycle: True
        self.rready = lambda cycle: True
        self.faults = []
        self.sample = None
        self.r_beat = 0
        self._drive_idle()

    def start(self):
        cocotb.start_soon(self._run())
        return self

    def write(self, id, address, words, offer_cycle=None, w_offer_cycle=None, burst=INCR):
        """Queue a burst of 64-bit words, AW offered from ``offer_cycle`` and W from ``w_offer_cycle``."""
        now = self.cycle + 1
        aw_cycle = now if offer_cycle is None else offer_cycle
        w_cycle = now if w_offer_cycle is None else w_offer_cycle
        burst_item = Burst(id=id, address=address, length=len(words) - 1, offer_cycle=aw_cycle, burst=burst)
        self.writes.append(burst_item)
        for index, word in enumerate(words):
            beat = Beat(data=word, strobe=0xFF, last=index == len(words) - 1, offer_cycle=w_cycle)
            burst_item.beats.append(beat)
            self.w_beats.append(beat)
        return burst_item

    def read(self, id, address, beats, offer_cycle=None):
        burst_item = Burst(id=id, address=address, length=beats - 1,
                           offer_cycle=self.cycle + 1 if offer_cycle is None else offer_cycle)
        self.reads.append(burst_item)
        return burst_item

    async def wait(self, bursts):
        for burst_item in bursts:
            await burst_item.done.wait()

    # Pins

    def _set(self, name, value):
        getattr(self.dut, f"s_axi_{name}").value = value

    def _get(self, name):
        value = known_int(getattr(self.dut, f"s_axi_{name}").value)
        if value is None:
            self.faults.append(f"cycle {self.cycle}: s_axi_{name} is not resolvable")
            return 0
        return value

    def _drive_idle(self):
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            self._set(name, 0)

    def _drive(self):
        cycle = self.cycle
        aw = next((item for item in self.writes if item.accept_cycle is None), None)
        if aw is not None and aw.offer_cycle <= cycle:
            self._set("awid", aw.id)
            self._set("awaddr", aw.address)
            self._set("awlen", aw.length)
            self._set("awsize", 3)
            self._set("awburst", aw.burst)
            self._set("awvalid", 1)
        else:
            self._set("awvalid", 0)
        if self.w_beats and self.w_beats[0].offer_cycle <= cycle:
            beat = self.w_beats[0]
            self._set("wdata", beat.data)
            self._set("wstrb", beat.strobe)
            self._set("wlast", int(beat.last))
            self._set("wvalid", 1)
        else:
            self._set("wvalid", 0)
        ar = self.reads[0] if self.reads else None
        if ar is not None and ar.offer_cycle <= cycle:
            self._set("arid", ar.id)
            self._set("araddr", ar.address)
            self._set("arlen", ar.length)
            self._set("arsize", 3)
            self._set("arburst", ar.burst)
            self._set("arvalid", 1)
        else:
            self._set("arvalid", 0)
        self._set("bready", int(bool(self.bready(cycle))))
        self._set("rready", int(bool(self.rready(cycle))))

    def _read_pins(self):
        names = ("awvalid", "awready", "wvalid", "wready", "arvalid", "arready", "bvalid", "bready", "bid", "bresp",
                 "rvalid", "rready", "rid", "rdata", "rresp", "rlast")
        return {name: self._get(name) for name in names}

    # Transfers at the rising edge that closes the sampled cycle

    def _take(self, pins):
        cycle = self.cycle - 1
        if pins["bvalid"] and self.w_done <= self.b_count:
            self.faults.append(f"cycle {cycle}: BVALID before the last W beat of its burst was taken")
        if pins["rvalid"] and not self.ar_accepted:
            self.faults.append(f"cycle {cycle}: RVALID with no read burst outstanding")
        if pins["awvalid"] and pins["awready"]:
            aw = next(item for item in self.writes if item.accept_cycle is None)
            aw.accept_cycle = cycle
            self.aw_accepted.append(aw)
        if pins["wvalid"] and pins["wready"]:
            beat = self.w_beats.popleft()
            beat.accept_cycle = cycle
            if beat.last:
                self.w_done += 1
        if pins["arvalid"] and pins["arready"]:
            ar = self.reads.popleft()
            ar.accept_cycle = cycle
            self.ar_accepted.append(ar)
        if pins["bvalid"] and pins["bready"]:
            self.b_count += 1
            if not self.aw_accepted:
                self.faults.append(f"cycle {cycle}: B id {pins['bid']} with no write outstanding")
            else:
                aw = self.aw_accepted.popleft()
                self.writes.remove(aw)
                aw.response = [(pins["bid"], pins["bresp"], cycle)]
                aw.done.set()
        if pins["rvalid"] and pins["rready"] and self.ar_accepted:
            ar = self.ar_accepted[0]
            ar.response.append((pins["rid"], pins["rdata"], pins["rresp"], pins["rlast"], cycle))
            if len(ar.response) == ar.length + 1:
                self.ar_accepted.popleft()
                ar.done.set()

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            await Timer(DRIVE_DELAY_PS, unit="ps")
            self.cycle += 1
            if self.sample is not None:
                self._take(self.sample)
            self._drive()
            await ReadOnly()
            self.sample = self._read_pins()


def burst_faults(label, burst_item, write):
    """What the port got wrong on one finished burst: ID, response, beat count and RLAST."""
    faults = []
    if write:
        bid, bresp, cycle = burst_item.response[0]
        last_w = max(beat.accept_cycle for beat in burst_item.beats)
        if bid != burst_item.id:
            faults.append(f"{label}: BID {bid}, expected {burst_item.id}")
        if bresp != 0:
            faults.append(f"{label}: BRESP {bresp}")
        if cycle <= last_w:
            faults.append(f"{label}: B taken in cycle {cycle}, not after the last W beat in {last_w}")
        return faults
    for index, (rid, _, rresp, rlast, _) in enumerate(burst_item.response):
        if rid != burst_item.id:
            faults.append(f"{label}: beat {index} RID {rid}, expected {burst_item.id}")
        if rresp != 0:
            faults.append(f"{label}: beat {index} RRESP {rresp}")
        if rlast != int(index == burst_item.length):
            faults.append(f"{label}: beat {index} of {burst_item.length + 1} RLAST {rlast}")
    return faults


def read_words(burst_item):
    return [data for _, data, _, _, _ in burst_item.response]
