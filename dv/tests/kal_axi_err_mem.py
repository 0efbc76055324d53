import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

OKAY, EXOKAY, SLVERR, DECERR = range(4)
RESP_NAMES = {OKAY: "OKAY", EXOKAY: "EXOKAY", SLVERR: "SLVERR", DECERR: "DECERR"}
BEAT_BYTES = 8


@dataclass
class ErrorRule:
    """Error response for the beats whose address lies in [start, end)."""
    channel: str  # "read" or "write"
    start: int
    end: int
    resp: int = SLVERR
    beats: tuple = None  # beat numbers within a burst, None for every beat
    bursts: int = None  # bursts left to hit, None for no limit
    hits: int = 0

    def matches(self, address, beat):
        if self.bursts is not None and self.bursts <= 0:
            return False
        return self.start <= address < self.end and (self.beats is None or beat in self.beats)


@dataclass
class Burst:
    channel: str
    address: int
    beats: int
    cycle: int  # address handshake
    resp: list = field(default_factory=list)  # per beat for reads, one entry for writes
    done_cycle: int = None  # last R beat or B handshake
    beat_cycles: list = field(default_factory=list)  # R handshake per beat
    ready_cycle: int = 0  # first cycle the response may be offered

    @property
    def failed(self):
        return any(r in (SLVERR, DECERR) for r in self.resp)


class KalAxiErrMem:
    """AXI4 subordinate memory on the m_axi_* port with error responses per address range and per beat.

    Reads and writes are served in order, as the block uses one ID per direction. A burst that meets a rule still
    reads or writes memory, so a failed result write can be compared with the model.
    """

    def __init__(self, dut, clock, reset_n, size, prefix="m_axi", seed=0):
        self.dut = dut
        self.clock = clock
        self.reset_n = reset_n
        self.prefix = prefix
        self.handles = {}
        self.size = size
        self.mem = bytearray(size)
        self.rules = []
        self.bursts = []  # every accepted burst, in handshake order per channel
        self.problems = []
        self.on_read = None  # callback(address, length) per beat
        self.on_write = None  # callback(address, data) per beat
        self.cycle = 0
        self.rng = random.Random(seed)
        self.busy = 0.0
        self.latency = 0
        self.write_response_delay = 0  # fixed cycles added before every write response
        self.junk = False  # random rid, bid and rlast, which the block must ignore
        self.read_hold = None  # called with (burst, beat) before a read beat is offered, true holds it back
        self._clear_state()
        self.driven = {}
        for name in ("awready", "wready", "bvalid", "arready", "rvalid", "rlast", "bid", "bresp", "rid", "rresp"):
            self._drive(name, 0)
        self._signal("rdata").value = 0
        cocotb.start_soon(self._run())

    def _signal(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = self.handles[name] = getattr(self.dut, f"{self.prefix}_{name}")
        return handle

    # SET-UP

    def set_delays(self, busy, latency=0, seed=None):
        """Holds each ready and valid output low for a fraction `busy` of the cycles, and delays each response by
        up to `latency` cycles after its address handshake."""
        if seed is not None:
            self.rng = random.Random(seed)
        self.busy = busy
        self.latency = latency

    def add_error(self, channel, start, length, resp=SLVERR, beats=None, bursts=None):
        assert channel in ("read", "write")
        rule = ErrorRule(channel, start, start + length, resp, tuple(beats) if beats is not None else None, bursts)
        self.rules.append(rule)
        return rule

    def clear_errors(self):
        self.rules = []

    def write(self, address, data):
        for i, byte in enumerate(data):
            self.mem[(address + i) % self.size] = byte

    def read(self, address, length):
        return bytes(self.mem[(address + i) % self.size] for i in range(length))

    def failed_bursts(self, channel=None, after=0):
        return [b for b in self.bursts[after:] if b.failed and (channel is None or b.channel == channel)]

    # CHANNELS

    def _clear_state(self):
        self.read_queue = deque()
        self.read_current = None
        self.read_beat = 0
        self.write_queue = deque()
        self.write_data = deque()  # complete W bursts as lists of (data, strb)
        self.write_beats = []
        self.b_queue = deque()
        self.r_valid = 0
        self.b_valid = 0
        self.pending_r = None
        self.pending_b = None

    def _held(self):
        return self.read_hold is not None and self.read_hold(self.read_current, self.read_beat)

    def _pause(self):
        return self.busy > 0 and self.rng.random() < self.busy

    def _resp_for(self, channel, address, beats):
        """Response per beat (reads) or for the burst (writes), from the first rule that each beat meets."""
        responses = []
        hit = []
        for beat in range(beats):
            rule = next((r for r in self.rules if r.channel == channel and r.matches(address + BEAT_BYTES * beat,
                                                                                  beat)), None)
            responses.append(OKAY if rule is None else rule.resp)
            if rule is not None and all(rule is not r for r in hit):
                hit.append(rule)
        for rule in hit:
            rule.hits += 1
            if rule.bursts is not None:
                rule.bursts -= 1
        if channel == "write":
            failed = [r for r in responses if r != OKAY]
            responses = [failed[0] if failed else OKAY]
        return responses

    def _drive(self, name, value):
        if self.driven.get(name) != value:
            self._signal(name).value = value
            self.driven[name] = value

    def _drive_idle(self):
        for name in ("awready", "wready", "bvalid", "arready", "rvalid", "rlast"):
            self._drive(name, 0)

    async def _run(self):
        # outputs are written only when they change and inputs are read only when they can complete a handshake,
        # because every handle access costs simulation time
        s = self._signal
        drive = self._drive
        edge = RisingEdge(self.clock)
        while True:
            await edge
            self.cycle += 1
            if not self.reset_n.value:
                # a reset abandons every burst, as the block abandons its own side
                self._clear_state()
                self._drive_idle()
                continue
            arready, awready, wready = self.driven["arready"], self.driven["awready"], self.driven["wready"]

            # READ ADDRESS
            if arready and int(s("arvalid").value):
                address = int(s("araddr").value)
                beats = int(s("arlen").value) + 1
                burst = Burst("read", address, beats, self.cycle, self._resp_for("read", address, beats),
                              ready_cycle=self.cycle + self.rng.randint(0, self.latency))
                self.bursts.append(burst)
                self.read_queue.append(burst)

            # READ DATA
            if self.r_valid and int(s("rready").value):
                burst = self.read_current
                burst.beat_cycles.append(self.cycle)
                self.read_beat += 1
                if self.read_beat == burst.beats:
                    burst.done_cycle = self.cycle
                    self.read_current = None
                self.r_valid = 0
            if not self.r_valid:
                if self.read_current is None and self.read_queue and self.read_queue[0].ready_cycle <= self.cycle:
                    self.read_current = self.read_queue.popleft()
                    self.read_beat = 0
                if self.read_current is not None and not self._pause() and not self._held():
                    burst = self.read_current
                    address = burst.address + BEAT_BYTES * self.read_beat
                    if self.on_read:
                        self.on_read(address, BEAT_BYTES)
                    s("rdata").value = int.from_bytes(self.read(address, BEAT_BYTES), "little")
                    drive("rresp", burst.resp[self.read_beat])
                    if self.junk:
                        drive("rlast", self.rng.randrange(2))
                        drive("rid", self.rng.randrange(16))
                    else:
                        drive("rlast", int(self.read_beat == burst.beats - 1))
                    self.r_valid = 1
            drive("rvalid", self.r_valid)

            # WRITE ADDRESS AND DATA
            if awready and int(s("awvalid").value):
                address = int(s("awaddr").value)
                beats = int(s("awlen").value) + 1
                self.write_queue.append(Burst("write", address, beats, self.cycle))
            if wready and int(s("wvalid").value):
                self.write_beats.append((int(s("wdata").value), int(s("wstrb").value), int(s("wlast").value)))
                if self.write_beats[-1][2]:
                    self.write_data.append(self.write_beats)
                    self.write_beats = []
            while self.write_queue and self.write_data:
                burst = self.write_queue.popleft()
                beats = self.write_data.popleft()
                if len(beats) != burst.beats:
                    self.problems.append(f"write burst at 0x{burst.address:x}: awlen {burst.beats - 1} but wlast "
                                         f"on beat {len(beats) - 1}")
                for beat, (data, strb, _) in enumerate(beats):
                    address = burst.address + BEAT_BYTES * beat
                    raw = data.to_bytes(BEAT_BYTES, "little")
                    if self.on_write:
                        self.on_write(address, raw)
                    for i in range(BEAT_BYTES):
                        if strb >> i & 1:
                            self.mem[(address + i) % self.size] = raw[i]
                burst.resp = self._resp_for("write", burst.address, burst.beats)
                burst.ready_cycle = self.cycle + self.write_response_delay + self.rng.randint(0, self.latency)
                self.bursts.append(burst)
                self.b_queue.append(burst)

            # WRITE RESPONSE
            if self.b_valid and int(s("bready").value):
                self.b_queue.popleft().done_cycle = self.cycle
                self.b_valid = 0
            if not self.b_valid and self.b_queue and self.b_queue[0].ready_cycle <= self.cycle and not self._pause():
                drive("bresp", self.b_queue[0].resp[0])
                if self.junk:
                    drive("bid", self.rng.randrange(16))
                self.b_valid = 1
            drive("bvalid", self.b_valid)

            # READIES FOR THE NEXT CYCLE
            drive("arready", int(not self._pause()))
            drive("awready", int(not self._pause()))
            drive("wready", int(not self._pause()))
