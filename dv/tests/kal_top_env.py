import logging
import random
import re
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, Event, FallingEdge, NextTimeStep, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiRam, AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from kal_axi_err_mem import KalAxiErrMem
from kal_model import job as J

REPO = Path(__file__).resolve().parents[2]
HEADER = REPO / "include" / "kal_regs.h"
CLOCK_NS = 10
MEM_BITS = 22
MEM_HIGH = 0x5A_0000_0000  # bits 39:22 of every address, so a dropped high bit shows


def read_header(path=HEADER):
    """Object-like #define values of the register header, evaluated in order.

    Continued lines are joined and comments removed first, as the preprocessor does, so a comment behind a value or
    over several lines is never taken as part of it. A define without a body, such as the include guard, carries no
    value and is passed over. Any other KAL_ define that does not evaluate to an integer raises, so a register the
    tests rely on is never lost silently.
    """
    text = path.read_text().replace("\\\n", " ")
    text = re.sub(r"/\*.*?\*/|//[^\n]*", lambda m: " " if m.group(0).startswith("/*") else "", text, flags=re.S)
    values = {}
    for line in text.splitlines():
        match = re.match(r"\s*#\s*define\s+KAL_(\w+)(\(?)(.*)$", line)
        if not match or match.group(2):
            continue
        name, body = match.group(1), match.group(3).strip()
        if not body:
            continue
        expression = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uUlL]+\b", r"\1", body)
        try:
            expression = re.sub(r"\bKAL_(\w+)\b", lambda m: str(values[m.group(1)]), expression)
            value = eval(expression, {"__builtins__": {}})
        except Exception as error:
            raise ValueError(f"{path.name}: #define KAL_{name} {body} does not evaluate ({error!r})") from None
        if not isinstance(value, int):
            raise ValueError(f"{path.name}: #define KAL_{name} {body} is {value!r}, not an integer")
        values[name] = value
    return values


REGS = read_header()
RING_REG = {0: "HIGH", 1: "LOW"}


def pause_pattern(rng, busy):
    """Pause generator that holds its channel off for a fraction `busy` of the cycles."""
    while True:
        yield rng.random() < busy


# AXI4-LITE MANAGER


class Access:
    """One register access and the cycles of its handshakes."""

    def __init__(self, kind, address, data=0, strb=0xF, prot=0, at=0, data_at=None):
        self.kind = kind
        self.address = address
        self.data = data
        self.strb = strb
        self.prot = prot
        self.at = at
        self.data_at = at if data_at is None else data_at
        self.address_window = None
        self.data_window = None
        self.offer_window = None
        self.response_window = None
        self.resp = None
        self.rdata = None
        self.done = Event()

    @property
    def accepted(self):
        if self.kind == "read":
            return self.address_window
        if self.address_window is None or self.data_window is None:
            return None
        return max(self.address_window, self.data_window)


class LiteManager:
    """AXI4-Lite manager of the s_axil port, deciding once per cycle at the falling edge.

    A window is one clock cycle, numbered by simulation time. A handshake in window k completes at the rising edge
    that ends it. A hold on a channel returns true for the windows in which it keeps a new address or data offer back,
    or bready or rready low. A paused manager drives bready and rready low as soon as the pause is set and offers
    nothing new. A response taken in the window that has not yet ended still completes at its rising edge, with its
    ready low after it. Once its offers have been taken and no request it made is left in the block, the paused
    manager drives nothing at all, so another driver can use the port.
    """

    LIMIT = 100  # problems kept

    def __init__(self, dut, problems, rng):
        self.dut = dut
        self.problems = problems
        self.rng = rng
        self.aw, self.w, self.ar = deque(), deque(), deque()
        self.writes, self.reads = deque(), deque()
        self.hold = dict.fromkeys(("aw", "w", "ar", "b", "r"))
        self.offer = dict.fromkeys(("aw", "w", "ar"))
        self.stalled = {"b": None, "r": None}
        self.closing = set()  # response channels whose handshake completes at the coming rising edge
        self.completed = []
        self.on_window = []  # called with the window in every cycle sampled out of reset
        self.on_response = []  # called with each access as its response is taken
        self.window = 0
        self.count = 0
        self.driven = {}
        self._watch = False
        self._paused = False
        self._refresh = True  # drive every input in the next cycle
        self.wake = Event()
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            self._drive(name, 0, now=True)
        cocotb.start_soon(self._run())

    def now(self):
        return int(get_sim_time("ns")) // CLOCK_NS

    def problem(self, text):
        self.count += 1
        if self.count <= self.LIMIT:
            self.problems.append(text)

    @property
    def watch(self):
        """Samples every cycle, with or without traffic."""
        return self._watch

    @watch.setter
    def watch(self, value):
        self._watch = bool(value)
        self.wake.set()

    @property
    def pause(self):
        return self._paused

    @pause.setter
    def pause(self, value):
        value = bool(value)
        if value == self._paused:
            return
        self._paused = value
        self.stalled = {"b": None, "r": None}
        if value:
            # A handshake taken in this window is kept, because its caller may already have its response. _run lowers
            # that ready after the edge.
            closing = self.closing if not int(self.dut.clk.value) else set()
            for channel in ("b", "r"):
                if channel not in closing:
                    self._drive(f"{channel}ready", 0, now=True)
        else:
            # another driver may have used the port, so every input is driven again
            self.driven.clear()
            self._refresh = True
        self.wake.set()

    # REQUESTS

    def write_access(self, address, data, strb=0xF, at=0, data_at=None, prot=None):
        access = Access("write", address, data, strb, self.rng.randrange(8) if prot is None else prot, at, data_at)
        self.aw.append(access)
        self.w.append(access)
        self.writes.append(access)
        self.wake.set()
        return access

    def read_access(self, address, at=0, prot=None):
        access = Access("read", address, prot=self.rng.randrange(8) if prot is None else prot, at=at)
        self.ar.append(access)
        self.wake.set()
        return access

    async def finish(self, access):
        await access.done.wait()
        if access.resp is None:
            self.problem(f"{access.kind} at 0x{access.address:03x} dropped by a reset")
        elif access.resp != 0:
            self.problem(f"{access.kind} at 0x{access.address:03x} answered {access.resp}, not OKAY")
        return access

    async def write_dword(self, address, value, strb=0xF):
        return await self.finish(self.write_access(address, value, strb))

    async def read_dword(self, address):
        access = await self.finish(self.read_access(address))
        return access.rdata

    # DRIVER

    def _held(self, channel, k):
        hold = self.hold[channel]
        return hold is not None and hold(k)

    def _drive(self, name, value, now=False):
        # only changes are written, because every write costs the simulator another evaluation
        if self.driven.get(name) != value:
            self.driven[name] = value
            getattr(self.dut, f"s_axil_{name}").value = Immediate(value) if now else value

    def _pending(self):
        return self.aw or self.w or self.ar or self.writes or self.reads

    def _in_flight(self):
        return self.reads or any(a.address_window is not None or a.data_window is not None for a in self.writes)

    def _asleep(self):
        if self._refresh:
            return False
        busy = any(self.offer.values()) or any(self.driven.get(f"{c}valid") for c in ("aw", "w", "ar"))
        if self._paused:
            # Stay awake while the block holds a request, so that a reset during the pause drops it.
            return not (busy or self._in_flight())
        return not (busy or self._pending() or self._watch)

    def _start(self, channel, queue, k, due):
        if self.offer[channel] is None and queue and due(queue[0]) <= k and not self._paused \
                and not self._held(channel, k):
            self.offer[channel] = queue[0]
        return self.offer[channel]

    async def _run(self):
        dut = self.dut
        while True:
            while self._asleep():
                self.wake.clear()
                await self.wake.wait()
            await FallingEdge(dut.clk)
            if self._asleep():
                continue
            k = self.now()
            self.window = k
            aw = w = ar = None
            if dut.rst_n.value:
                aw = self._start("aw", self.aw, k, lambda access: access.at)
                w = self._start("w", self.w, k, lambda access: access.data_at)
                ar = self._start("ar", self.ar, k, lambda access: access.at)
            else:
                self._reset()
            bready = not self._paused and not self._held("b", k)
            rready = not self._paused and not self._held("r", k)
            self._drive("awvalid", int(aw is not None))
            if aw is not None:
                self._drive("awaddr", aw.address)
                self._drive("awprot", aw.prot)
            self._drive("wvalid", int(w is not None))
            if w is not None:
                self._drive("wdata", w.data)
                self._drive("wstrb", w.strb)
            self._drive("arvalid", int(ar is not None))
            if ar is not None:
                self._drive("araddr", ar.address)
                self._drive("arprot", ar.prot)
            self._drive("bready", int(bready))
            self._drive("rready", int(rready))
            self._refresh = False
            await ReadOnly()
            if dut.rst_n.value:
                self._sample(k, aw, w, ar, bready, rready)
            else:
                self._reset()
            if self.completed:
                # callers resume after the read-only phase, so that they can drive signals at once
                await NextTimeStep()
                completed, self.completed = self.completed, []
                for access in completed:
                    access.done.set()
            if self.closing:
                # A pause set before this edge left the ready of the handshake high.
                await RisingEdge(dut.clk)
                if self._paused:
                    for channel in self.closing:
                        self._drive(f"{channel}ready", 0)
                self.closing.clear()

    def _reset(self):
        """Drops the offers, and every access that the block had taken in part, because reset forgets them."""
        self.offer = dict.fromkeys(self.offer)
        self.stalled = {"b": None, "r": None}
        dropped = [a for a in self.writes if a.address_window is not None or a.data_window is not None]
        dropped += [a for a in self.reads if a.address_window is not None]
        if not dropped:
            return
        for name in ("aw", "w", "ar", "writes", "reads"):
            setattr(self, name, deque(a for a in getattr(self, name) if a not in dropped))
        self.completed += dropped

    def _sample(self, k, aw, w, ar, bready, rready):
        dut = self.dut
        actual = {name: int(getattr(dut, f"s_axil_{name}").value)
                  for name in ("awvalid", "wvalid", "arvalid", "bready", "rready")}
        for name, value in actual.items():
            if self.driven.get(name) != value:
                self.problem(f"s_axil_{name} is {value} in cycle {k}, but the manager drives "
                             f"{self.driven.get(name)}: another driver is on the port")
                self.driven.pop(name, None)
        for hook in self.on_window:
            hook(k)
        if aw is not None and actual["awvalid"] and int(dut.s_axil_awready.value):
            aw.address_window = k
            self.aw.popleft()
            self.offer["aw"] = None
        if w is not None and actual["wvalid"] and int(dut.s_axil_wready.value):
            w.data_window = k
            self.w.popleft()
            self.offer["w"] = None
        if ar is not None and actual["arvalid"] and int(dut.s_axil_arready.value):
            ar.address_window = k
            self.ar.popleft()
            self.offer["ar"] = None
            self.reads.append(ar)
        if bready or not self._paused:
            self._response("b", k, self.writes, int(dut.s_axil_bvalid.value), actual["bready"],
                           lambda: (int(dut.s_axil_bresp.value), None))
        if rready or not self._paused:
            self._response("r", k, self.reads, int(dut.s_axil_rvalid.value), actual["rready"],
                           lambda: (int(dut.s_axil_rresp.value), int(dut.s_axil_rdata.value)))

    def _response(self, channel, k, queue, valid, ready, payload):
        stalled = self.stalled[channel]
        self.stalled[channel] = None
        if not valid:
            if stalled is not None:
                self.problem(f"{channel}valid dropped in cycle {k} before its response was taken")
            return
        value = payload()
        if stalled is not None and value != stalled:
            self.problem(f"{channel} response changed from {stalled} to {value} in cycle {k} while held")
        head = queue[0] if queue else None
        if head is None or head.accepted is None or head.accepted >= k:
            self.problem(f"{channel}valid in cycle {k} without an accepted request")
            return
        if head.offer_window is None:
            head.offer_window = k
        if not ready:
            self.stalled[channel] = value
            return
        head.response_window = k
        head.resp, head.rdata = value
        self.closing.add(channel)
        queue.popleft()
        for hook in self.on_response:
            hook(head)
        self.completed.append(head)


class TopEnv:

    def __init__(self, dut, seed=1, backpressure=0.0, watchdog_cycles=2_000_000, memory="ram"):
        self.dut = dut
        self.seed = seed
        self.memory = memory  # "ram" for the cocotbext-axi RAM, "error" for the memory with error responses
        self.rng = random.Random(seed)
        self.backpressure = backpressure
        self.watchdog_cycles = watchdog_cycles
        self.cycle = 0
        self.next_free = 0x1000
        self.producer = {0: 0, 1: 0}
        self.ring_base = {}
        self.ring_size = {}
        self.write_log = []  # (cycle, address, bytes) per written beat
        self.read_log = []
        self.irq_rises = 0
        self.tick_count = 0
        self.mismatches = []
        self.finished = False
        self.uci_frames = []
        self.reset_cycles = 0

    # SET-UP

    async def start(self, reset_cycles=5):
        dut = self.dut
        dut.rst_n.value = 0
        dut.i_slot_tick.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        self.axil = LiteManager(dut, self.mismatches, random.Random(f"s_axil {self.seed}"))
        if self.memory == "error":
            self.ram = KalAxiErrMem(dut, dut.clk, dut.rst_n, size=1 << MEM_BITS, seed=self.rng.randrange(1 << 30))
        else:
            self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, reset_active_level=False,
                              size=1 << MEM_BITS)
        self.llr = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_llr"), dut.clk, dut.rst_n,
                                   reset_active_level=False)
        self.uci = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_uci"), dut.clk, dut.rst_n,
                                 reset_active_level=False)
        logs = [self.llr.log, self.uci.log]
        if self.memory != "error":
            logs += [self.ram.write_if.log, self.ram.read_if.log]
        for log in logs:
            log.setLevel(logging.WARNING)
        self.ram.mem[:] = b"\xa5" * (1 << MEM_BITS)
        self._hook_ram()
        if self.backpressure:
            self.set_backpressure(self.backpressure)
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._uci_monitor())
        cocotb.start_soon(self._report_at_end())
        await ClockCycles(dut.clk, reset_cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def set_backpressure(self, busy):
        rng = random.Random(self.rng.random())
        ram = self.ram
        axil = self.axil
        if self.memory == "error":
            ram.set_delays(busy, latency=8 if busy else 0, seed=rng.random())
            channels = []
        else:
            channels = [ram.write_if.aw_channel, ram.write_if.w_channel, ram.write_if.b_channel,
                        ram.read_if.ar_channel, ram.read_if.r_channel]
        channels += [self.llr, self.uci]
        for channel in channels:
            channel.set_pause_generator(pause_pattern(random.Random(rng.random()), busy) if busy else None)
            if not busy:
                channel.pause = False
        for name in ("aw", "w", "b", "ar", "r"):
            pattern = pause_pattern(random.Random(rng.random()), busy) if busy else None
            axil.hold[name] = (lambda k, pattern=pattern: next(pattern)) if busy else None

    def _hook_ram(self):
        env = self
        if self.memory == "error":
            self.ram.on_write = lambda address, data: env._log_access("write", address, len(data))
            self.ram.on_read = lambda address, length: env._log_access("read", address, length)
            return
        write_if, read_if = self.ram.write_if, self.ram.read_if
        plain_write, plain_read = write_if._write, read_if._read

        async def logged_write(address, data):
            env.write_log.append((env.cycle, address, len(data)))
            if address >> MEM_BITS != MEM_HIGH >> MEM_BITS:
                env.mismatches.append(f"write outside memory at 0x{address:x}")
            await plain_write(address, data)

        async def logged_read(address, length):
            env.read_log.append((env.cycle, address, length))
            if address >> MEM_BITS != MEM_HIGH >> MEM_BITS:
                env.mismatches.append(f"read outside memory at 0x{address:x}")
            return await plain_read(address, length)

        write_if._write = logged_write
        read_if._read = logged_read

    def _log_access(self, kind, address, length):
        (self.write_log if kind == "write" else self.read_log).append((self.cycle, address, length))
        if address >> MEM_BITS != MEM_HIGH >> MEM_BITS:
            self.mismatches.append(f"{kind} outside memory at 0x{address:x}")

    async def _monitor(self):
        """Cycle count, watchdog, reset levels, interrupt edges and AXI manager burst rules, in one coroutine."""
        dut = self.dut
        fixed = {"size": 3, "burst": 1, "lock": 0, "cache": 0b0011, "prot": 0b010, "qos": 0, "id": 0}
        reset_outputs = ["s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
                         "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
                         "s_axis_llr_tready", "m_axis_uci_tvalid", "o_irq"]
        previous_irq = 0
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.cycle >= self.watchdog_cycles:
                raise self.failure(f"watchdog: test still running after {self.cycle} cycles")
            await ReadOnly()
            if not dut.rst_n.value:
                self.reset_cycles += 1
                for name in reset_outputs:
                    value = getattr(dut, name).value
                    if not value.is_resolvable or int(value) != 0:
                        self.mismatches.append(f"{name} is {value} in reset at cycle {self.cycle}")
                continue

            irq = dut.o_irq.value
            level = int(irq) if irq.is_resolvable else 0
            if level and not previous_irq:
                self.irq_rises += 1
            previous_irq = level

            for channel in ("aw", "ar"):
                if not (getattr(dut, f"m_axi_{channel}valid").value and getattr(dut, f"m_axi_{channel}ready").value):
                    continue
                address = int(getattr(dut, f"m_axi_{channel}addr").value)
                beats = int(getattr(dut, f"m_axi_{channel}len").value) + 1
                problems = [f"{channel}{name} {int(getattr(dut, f'm_axi_{channel}{name}').value)}"
                            for name, value in fixed.items()
                            if int(getattr(dut, f"m_axi_{channel}{name}").value) != value]
                if address & 7:
                    problems.append(f"{channel}addr 0x{address:x} not 8-byte aligned")
                if beats > 16:
                    problems.append(f"{channel}len {beats - 1}")
                if (address & 0xFFF) + 8 * beats > 0x1000:
                    problems.append(f"{channel} burst at 0x{address:x} of {beats} beats crosses 4 KB")
                for problem in problems:
                    self.mismatches.append(f"AXI manager at cycle {self.cycle}: {problem}")
            if dut.m_axi_wvalid.value and dut.m_axi_wready.value and int(dut.m_axi_wstrb.value) != 0xFF:
                self.mismatches.append(f"AXI manager at cycle {self.cycle}: wstrb {int(dut.m_axi_wstrb.value):x}")

    async def _uci_monitor(self):
        while True:
            frame = await self.uci.recv(compact=False)
            self.uci_frames.append(frame)

    async def reset(self, cycles=4):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.producer = {0: 0, 1: 0}
        self.ring_base, self.ring_size = {}, {}

    # REGISTERS

    def offset(self, name):
        return name if isinstance(name, int) else REGS[name]

    async def write(self, name, value, strb=0xF):
        await self.axil.write_dword(self.offset(name), value, strb)

    async def read(self, name):
        return await self.axil.read_dword(self.offset(name))

    async def configure(self, metric_thr=None, erase_thr=None, norm_target=None, deadline=None, wait=None,
                        shadow_margin=None):
        for name, value in (("METRIC_THR", metric_thr), ("ERASE_THR", erase_thr), ("NORM_TARGET", norm_target),
                            ("DEADLINE_TICKS", deadline), ("WAIT_TICKS", wait), ("SHADOW_MARGIN", shadow_margin)):
            if value is not None:
                await self.write(name, value)

    # MEMORY

    def alloc(self, size, align=64):
        address = (self.next_free + align - 1) // align * align
        self.next_free = address + size
        assert self.next_free < 1 << MEM_BITS, "test memory exhausted"
        return MEM_HIGH | address

    def poke(self, address, data):
        self.ram.write(address % (1 << MEM_BITS), bytes(data))

    def peek(self, address, length):
        return bytes(self.ram.read(address % (1 << MEM_BITS), length))

    async def setup_rings(self, high_size=4, low_size=4):
        for ring, size in ((0, high_size), (1, low_size)):
            base = self.alloc(J.DESC_BYTES << size, align=64)
            prefix = RING_REG[ring]
            await self.write(f"{prefix}_BASE_LO", base & 0xFFFFFFFF)
            await self.write(f"{prefix}_BASE_HI", base >> 32)
            await self.write(f"{prefix}_SIZE", size)
            self.ring_base[ring], self.ring_size[ring] = base, size
            self.producer[ring] = 0

    async def enable(self):
        await self.write("CTRL", REGS["CTRL_ENABLE"])

    def result_slot(self, attempts=J.CAND_MAX):
        size = J.HEADER_BYTES + attempts * (J.ATTEMPT_BYTES + J.HIT_BYTES)
        return self.alloc(size + 64)

    def place(self, data, align=8):
        address = self.alloc(max(len(data), 8), align=align)
        self.poke(address, data)
        return address

    async def post(self, ring, raw_desc, publish=True):
        """Writes a descriptor at the ring's producer index and advances PRODUCER."""
        index = self.producer[ring]
        self.poke(self.ring_base[ring] + J.DESC_BYTES * index, raw_desc)
        self.producer[ring] = (index + 1) % (1 << self.ring_size[ring])
        if publish:
            await self.write(f"{RING_REG[ring]}_PRODUCER", self.producer[ring])
        return index

    async def publish(self, ring):
        await self.write(f"{RING_REG[ring]}_PRODUCER", self.producer[ring])

    async def consumer(self, ring):
        return await self.read(f"{RING_REG[ring]}_CONSUMER")

    async def wait_consumer(self, ring, value, timeout=400_000, poll=64):
        start = self.cycle
        while (await self.consumer(ring)) != value:
            if self.cycle - start > timeout:
                raise self.failure(f"ring {ring}: CONSUMER not at {value} after {timeout} cycles")
            await ClockCycles(self.dut.clk, poll)

    async def wait_idle(self, timeout=400_000, poll=64):
        start = self.cycle
        while (await self.read("STATUS")) & REGS["STATUS_BUSY"]:
            if self.cycle - start > timeout:
                raise self.failure(f"STATUS.BUSY still set after {timeout} cycles")
            await ClockCycles(self.dut.clk, poll)

    # STREAMS AND TICKS

    def llr_frame(self, packet, junk_user=True):
        data = bytearray()
        keep = []
        tuser = []
        for beat, (word, mask) in enumerate(packet.beat_words()):
            data += word.to_bytes(8, "little")
            keep += [(mask >> i) & 1 for i in range(8)]
            # tuser is sampled on the first beat only
            user = packet.slot if beat == 0 or not junk_user else self.rng.randrange(1 << 16)
            tuser += [user] * 8
        return AxiStreamFrame(tdata=bytes(data), tkeep=keep, tuser=tuser)

    async def send(self, packet, wait=True):
        await self.llr.send(self.llr_frame(packet))
        if wait:
            await self.llr.wait()

    async def wait_llr_done(self):
        await self.llr.wait()

    async def tick(self, count=1, gap=3):
        for _ in range(count):
            await FallingEdge(self.dut.clk)
            self.dut.i_slot_tick.value = 1
            await FallingEdge(self.dut.clk)
            self.dut.i_slot_tick.value = 0
            self.tick_count += 1
            if gap:
                await ClockCycles(self.dut.clk, gap)

    # RESULTS

    def read_result(self, address):
        header = self.peek(address, J.HEADER_BYTES)
        return self.peek(address, J.record_length(header))

    def check(self, expected, address, label):
        """Compares one result record with the model and records every difference."""
        got = self.read_result(address)
        diffs = J.compare_result(expected, got)
        length = len(expected.pack())
        tail = self.peek(address + length, 16)
        if tail != b"\xa5" * 16:
            diffs.append(f"bytes written past the record end: {tail.hex()}")
        for diff in diffs:
            self.mismatches.append(f"{label}: {diff}")
        return got

    def recorded(self):
        return self.mismatches + (self.ram.problems if self.memory == "error" else [])

    def failure(self, message):
        """Error for a check that ends the test at once, naming the first mismatch recorded before it."""
        earlier = self.recorded()
        if earlier:
            message += f" (earlier mismatches: {len(earlier)}, the first: {earlier[0]})"
        return AssertionError(message)

    async def _report_at_end(self):
        # An exception that ends the test skips finish(), so the mismatches are logged when the test's tasks end.
        try:
            await Event().wait()
        finally:
            left = [] if self.finished else self.recorded()
            if left:
                cocotb.log.error(f"the test ended before finish(), with these mismatches ({len(left)}):\n  " +
                                 "\n  ".join(left[:40]))

    def finish(self):
        self.finished = True
        if self.memory == "error":
            self.mismatches += self.ram.problems
        assert not self.mismatches, "\n".join(self.mismatches[:40])

    def writes_after(self, cycle):
        return [entry for entry in self.write_log if entry[0] > cycle]
