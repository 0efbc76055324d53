import os
import random
from bisect import bisect_right

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from kal_pytest import run_top
from kal_model import job as J
from kal_model.job import Candidate, PbchJob, PdcchJob, UciJob
from kal_model.job_stim import SlotBuilder, random_payload
from kal_top_env import TopEnv
from test_top import expected_uci_frame

# REGISTER MAP

RO, RW, W1C, WC, CTRL = "RO", "RW", "W1C", "WC", "CTRL"
CTRL_ENABLE, CTRL_ABORT = 1, 2
STATUS_BIT = {"BUSY": 1, "ABORTING": 2, "RUNNING": 4, "WAITING": 8, "UCI_ACTIVE": 16, "LLR_ACTIVE": 32}
# bit 10 is reserved, and it and its counter at 0x0E0 read 0 and take no write
CAUSES = ("DONE_HIGH", "DONE_LOW", "FETCH_ERROR", "AXI_ERROR", "RESULT_ERROR", "OVERFLOW", "WATCHDOG", "MALFORMED",
          "STALE_SLOT", "DEADLINE", None, "ABORT_DONE")
IRQ = {name: 1 << bit for bit, name in enumerate(CAUSES) if name}
IRQ_ALL = sum(IRQ.values())
RESERVED_CAUSE = 1 << CAUSES.index(None)
RESERVED_COUNTER = 0x0C0 + 4 * (CAUSES.index(None) - 2)
COUNTED = CAUSES[2:10]

# name: offset, access, reset value, field mask, range of a ranged field
REGISTERS = {
    "ID": (0x000, RO, 0x4B414C4D, 0, None),
    "VERSION": (0x004, RO, 0x00010001, 0, None),
    "CTRL": (0x008, CTRL, 0, CTRL_ENABLE, None),
    "STATUS": (0x00C, RO, 0, 0, None),
    "IRQ_STATUS": (0x010, W1C, 0, IRQ_ALL, None),
    "IRQ_ENABLE": (0x014, RW, 0, IRQ_ALL, None),
    "SLOT_TICK_COUNT": (0x018, RO, 0, 0, None),
    "DEADLINE_TICKS": (0x020, RW, 1, 0xF, (1, 15)),
    "WAIT_TICKS": (0x024, RW, 2, 0xF, (1, 15)),
    "METRIC_THR": (0x028, RW, 512, 0xFFFF, None),
    "ERASE_THR": (0x02C, RW, 1, 0x3FFF, None),
    "NORM_TARGET": (0x030, RW, 8, 0x1F, (1, 31)),
    "SHADOW_MARGIN": (0x034, RW, 16, 0xFFF, None),
    "BANK0_STATUS": (0x080, RO, 0, 0, None),
    "BANK1_STATUS": (0x084, RO, 0, 0, None),
    "FETCH_ERR_INFO": (0x090, RO, 0, 0, None),
    "FETCH_ERR_ADDR_LO": (0x094, RO, 0, 0, None),
    "FETCH_ERR_ADDR_HI": (0x098, RO, 0, 0, None),
    "RESULT_ERR_ADDR_LO": (0x09C, RO, 0, 0, None),
    "RESULT_ERR_ADDR_HI": (0x0A0, RO, 0, 0, None),
    "ATTEMPT_CYCLES_LAST": (0x0B0, RO, 0, 0, None),
    "ATTEMPT_CYCLES_MAX": (0x0B4, WC, 0, 0, None),
    "JOB_CYCLES_LAST": (0x0B8, RO, 0, 0, None),
    "DROPPED_BEATS": (0x0BC, WC, 0, 0, None),
}
RING_PREFIX = ("HIGH", "LOW")
for _ring, _base in enumerate((0x040, 0x060)):
    _prefix = RING_PREFIX[_ring]
    REGISTERS[f"{_prefix}_BASE_LO"] = (_base, RW, 0, 0xFFFFFFC0, None)
    REGISTERS[f"{_prefix}_BASE_HI"] = (_base + 0x4, RW, 0, 0xFF, None)
    REGISTERS[f"{_prefix}_SIZE"] = (_base + 0x8, RW, 4, 0xF, (1, 12))
    REGISTERS[f"{_prefix}_PRODUCER"] = (_base + 0xC, RW, 0, 0xFFF, None)
    REGISTERS[f"{_prefix}_CONSUMER"] = (_base + 0x10, RO, 0, 0, None)
for _bit, _cause in enumerate(CAUSES):
    if _cause in COUNTED:
        REGISTERS[f"COUNT_{_cause}"] = (0x0C0 + 4 * (_bit - 2), WC, 0, 0, None)
OFFSET = {name: spec[0] for name, spec in REGISTERS.items()}
NAME_AT = {spec[0]: name for name, spec in REGISTERS.items()}
UNMAPPED = [word for word in range(0, 0x1000, 4) if word not in NAME_AT]
# holes inside the map, and the words that alias a register when an address bit above 7 is dropped
UNMAPPED_NEAR = [word for word in UNMAPPED if word < 0x0E4] + [0x0E4, 0xFFC] + \
    [word | bit for word in sorted(NAME_AT) for bit in (0x100, 0x200, 0x400, 0x800)]
RING_LOCKED = ("BASE_LO", "BASE_HI", "SIZE")


def lanes(strb):
    return sum(0xFF << 8 * i for i in range(4) if strb >> i & 1)


class RegisterModel:
    """Register contents predicted from the map and the access types, while no job, packet or abort is held."""

    def __init__(self):
        self.values = {name: spec[2] for name, spec in REGISTERS.items()}

    def read(self, address):
        name = NAME_AT.get(address & 0xFFC)
        return 0 if name is None else self.values[name]

    def write(self, address, data, strb=0xF):
        name = NAME_AT.get(address & 0xFFC)
        if name is None or not strb:
            return
        _, access, _, mask, limits = REGISTERS[name]
        strobed = lanes(strb)
        old = self.values[name]
        merged = (old & ~strobed | data & strobed) & 0xFFFFFFFF
        if access == WC:
            self.values[name] = 0
        elif access == W1C:
            self.values[name] = old & ~(data & strobed)
        elif access == CTRL:
            # an abort with no job held completes and clears ENABLE
            if data & strobed & CTRL_ABORT:
                self.values["CTRL"] = 0
                self.values["IRQ_STATUS"] |= IRQ["ABORT_DONE"]
            else:
                self.values["CTRL"] = merged & CTRL_ENABLE
        elif access == RW:
            field = merged & mask
            prefix, _, rest = name.partition("_")
            if rest in RING_LOCKED and self.values["CTRL"] & CTRL_ENABLE:
                return
            if limits and not limits[0] <= field <= limits[1]:
                return
            if rest == "PRODUCER" and field >> self.values[f"{prefix}_SIZE"]:
                return
            self.values[name] = field
            if rest == "SIZE":
                self.values[f"{prefix}_PRODUCER"] = 0
                self.values[f"{prefix}_CONSUMER"] = 0


# BENCH


class HostEnv(TopEnv):
    """TopEnv that samples o_irq in every cycle the register manager samples, and follows IRQ_ENABLE."""

    async def start(self, reset_cycles=5, watch=False):
        await super().start(reset_cycles)
        self.irq_samples = {}
        self.enable_log = [(0, 0)]
        self.axil.on_window.append(self._sample_irq)
        self.axil.on_response.append(self._follow_irq)
        self.axil.watch = watch

    async def reset(self, cycles=4):
        await super().reset(cycles)
        self.enable_log.append((self.axil.now(), 0))

    def expect(self, condition, message):
        if not condition:
            self.mismatches.append(message)

    # INTERRUPT

    def _sample_irq(self, window):
        self.irq_samples[window] = int(self.dut.o_irq.value)

    def _follow_irq(self, access):
        if access.kind == "write" and access.address & 0xFFC == OFFSET["IRQ_ENABLE"]:
            # IRQ_ENABLE takes its new value at the end of the cycle after the handshakes
            previous = self.enable_log[-1][1]
            merged = (previous & ~lanes(access.strb) | access.data & lanes(access.strb)) & IRQ_ALL
            self.enable_log.append((access.accepted + 2, merged))
        if access.kind == "read" and access.address & 0xFFC == OFFSET["IRQ_STATUS"]:
            window = access.address_window
            want = int(bool(access.rdata & self.enable_at(window)))
            if self.irq_at(window) != want:
                self.expect(False, f"o_irq {self.irq_at(window)} in cycle {window}, where IRQ_STATUS read "
                                   f"0x{access.rdata:x} and IRQ_ENABLE is 0x{self.enable_at(window):x}")

    def irq_at(self, window):
        if window not in self.irq_samples:
            self.expect(False, f"o_irq was not sampled in cycle {window}")
        return self.irq_samples.get(window)

    def enable_at(self, window):
        return self.enable_log[bisect_right(self.enable_log, (window, 1 << 32)) - 1][1]

    def irq_rise_after(self, window):
        """First cycle after `window` with o_irq high, sampled while watching."""
        rises = [k for k, level in self.irq_samples.items() if k > window and level]
        if not rises:
            return None
        rise = min(rises)
        missing = [k for k in range(window, rise) if k not in self.irq_samples]
        self.expect(not missing, f"o_irq not sampled in cycles {missing[:4]} before its rise in cycle {rise}")
        return rise

    # REGISTERS

    async def read_reg(self, name):
        return await self.read(OFFSET[name])

    async def write_reg(self, name, value, strb=0xF):
        await self.write(OFFSET[name], value, strb)

    async def expect_reg(self, name, want, label):
        got = await self.read_reg(name)
        self.expect(got == want, f"{label}: {name} reads 0x{got:x}, expected 0x{want:x}")
        return got

    async def status(self):
        return await self.read_reg("STATUS")

    async def wait_status(self, mask, value=None, timeout=20_000):
        value = mask if value is None else value
        start = self.cycle
        while (await self.status()) & mask != value:
            if self.cycle - start > timeout:
                raise self.failure(f"STATUS & 0x{mask:x} never reached 0x{value:x}")
            await ClockCycles(self.dut.clk, 4)


def address_field(env, address):
    """Address field with junk in the ignored bits 63:40 and 2:0."""
    return address | env.rng.randrange(1 << 24) << 40 | env.rng.randrange(8)


def junk(env):
    return bytes(env.rng.randrange(256) for _ in range(J.DESC_BYTES))


def result_area(env):
    return env.alloc(J.HEADER_BYTES + 16, align=16)


async def start_host(dut, seed, watch=False):
    env = HostEnv(dut, seed=seed)
    await env.start(watch=watch)
    return env


async def post_empty(env, ring, job, label, board, publish=True):
    """Posts a job that needs no bank and no read besides its descriptor."""
    result_addr = result_area(env)
    job.result_addr = address_field(env, result_addr)
    if not hasattr(env, "spare"):
        env.spare = env.place(bytes(256))
    # neither a candidate list nor a payload is read for these jobs, so they share one area
    if isinstance(job, PdcchJob):
        job.cand_addr = env.spare
    elif isinstance(job, UciJob):
        job.payload_addr = env.spare
    raw = job.pack(junk(env))
    expected = J.empty_job(raw, ring)
    index = await env.post(ring, raw, publish=publish)
    board.append((result_addr, expected, label))
    return index, raw, expected


def empty_pdcch(tag):
    return PdcchJob(tag, (0x1234,), [], 2, 0)


def malformed_high(tag, kind):
    jobs = [
        PdcchJob(tag, (0x1234,), [Candidate(0, 0, 20)], 2, 0, mode=0),
        PdcchJob(tag, (0x1234,), [Candidate(0, 0, 20)], 2, 0, rnti_count=9),
        PbchJob(tag, first_cce=121, n_id_cell=3),
        PdcchJob(tag, (0x1234,), [Candidate(0, 0, 20)], 2, 0, mode=J.MODE_CODE_UCI),
        PdcchJob(tag, (0x1234,), [Candidate(0, 0, 20)], 2, 0, list_code=0),
        PdcchJob(tag, (0x1234,), [Candidate(0, 0, 20)], 2, 0, cand_count=49),
    ]
    return jobs[kind % len(jobs)]


def uci_job(tag, a, e, n=0, mode=J.MODE_CODE_UCI):
    return UciJob(tag, np.zeros(a, dtype=np.int64), e=e, n=n, mode=mode)


def low_job(tag, kind):
    jobs = [
        uci_job(tag, 11, 100),
        uci_job(tag, 1013, 1035),  # two blocks with E one below 2 K_r
        uci_job(tag, 20, 100, mode=J.MODE_CODE_PDCCH),
        uci_job(tag, 20, 30),
        uci_job(tag, 40, 200, n=48),
    ]
    return jobs[kind % len(jobs)]


def check_board(env, board):
    """Header-only records byte for byte, CYCLES masked, and nothing written past them."""
    for address, expected, label in board:
        want, mask = expected.pack(), expected.mask()
        got = env.peek(address, len(want) + 16)
        if any((w ^ g) & m for w, g, m in zip(want, got, mask)) or got[len(want):] != b"\xa5" * 16:
            env.mismatches.append(f"{label}: record at 0x{address:x} reads {got.hex()}, expected {want.hex()}")
    board.clear()


async def check_map(env, model, label, every_word=False):
    """Reads every register, and every unmapped word or a sample of them, with random bits 1:0 in the address."""
    rng = env.rng
    words = sorted(NAME_AT) + (UNMAPPED_NEAR if every_word else rng.sample(UNMAPPED_NEAR, 16))
    for word in words:
        got = await env.read(word | rng.randrange(4))
        want = model.read(word)
        name = NAME_AT.get(word, f"unmapped 0x{word:03x}")
        env.expect(got == want, f"{label}: {name} reads 0x{got:08x}, expected 0x{want:08x}")


# REGISTER MAP


@cocotb.test()
async def register_map(dut):
    """Reset values, unmapped and misaligned addresses, access types, byte strobes, ranged fields, the ring
    registers and their lock while ENABLE is 1, SLOT_TICK_COUNT, and the map after a second reset."""
    env = await start_host(dut, seed=301)
    model = RegisterModel()
    rng = env.rng

    await check_map(env, model, "after reset", every_word=True)

    # ALL ONES AND ALL ZEROS
    for word in sorted(NAME_AT):
        for value in (0xFFFFFFFF, 0x00000000, 0xFFFFFFFF):
            await env.write(word | rng.randrange(4), value)
            model.write(word, value)
            want = model.read(word)
            got = await env.read(word | rng.randrange(4))
            env.expect(got == want, f"{NAME_AT[word]} reads 0x{got:08x} after writing 0x{value:08x}, "
                                    f"expected 0x{want:08x}")
    await check_map(env, model, "after all ones and zeros")

    # UNMAPPED WORDS TAKE NO WRITE
    for word in UNMAPPED_NEAR:
        await env.write(word | rng.randrange(4), 0xFFFFFFFF)
    await check_map(env, model, "after writes to every unmapped word", every_word=True)

    # RANDOM WRITES WITH STROBES
    special = [0, 1, 2, 11, 12, 13, 15, 16, 31, 32, 0x3F, 0x40, 0xFF, 0x100, 0xFFF, 0x1000, 0xFFFF, 0x10000,
               0xFFFFFFFF, 0x80000000]
    names = [name for name, spec in REGISTERS.items() if spec[1] in (RW, CTRL)]
    for step in range(160):
        if rng.random() < 0.8:
            word = OFFSET[rng.choice(names)]
        else:
            word = rng.choice(sorted(NAME_AT) + rng.sample(UNMAPPED_NEAR, 4))
        value = rng.choice(special) << 8 * rng.randrange(4) & 0xFFFFFFFF if rng.random() < 0.6 \
            else rng.randrange(1 << 32)
        if word == OFFSET["CTRL"]:
            value &= ~CTRL_ENABLE  # a random PRODUCER with ENABLE 1 would fetch
        strb = rng.randrange(16)
        if NAME_AT.get(word, "").endswith("SIZE") and not strb:
            # SIZE writes without strobes have their own test, writes_without_strobes
            strb = 1 << rng.randrange(4)
        await env.axil.write_dword(word | rng.randrange(4), value, strb)
        model.write(word, value, strb)
        want = model.read(word)
        got = await env.read(word | rng.randrange(4))
        env.expect(got == want, f"random write {step}: 0x{word:03x} reads 0x{got:08x} after 0x{value:08x} with "
                                f"strobes {strb:04b}, expected 0x{want:08x}")
        if step % 40 == 39:
            await check_map(env, model, f"random write {step}")

    # RING CONFIGURATION LOCKED WHILE ENABLED
    for prefix in RING_PREFIX:
        await env.write_reg(f"{prefix}_SIZE", 3)
        model.write(OFFSET[f"{prefix}_SIZE"], 3)
    await env.write_reg("CTRL", CTRL_ENABLE)
    model.write(OFFSET["CTRL"], CTRL_ENABLE)
    for step in range(12):
        name = f"{rng.choice(RING_PREFIX)}_{rng.choice(RING_LOCKED)}"
        value = rng.choice([rng.randrange(1 << 32), rng.randrange(1, 13)])
        await env.write_reg(name, value)
        model.write(OFFSET[name], value)
        await env.expect_reg(name, model.values[name], f"write 0x{value:x} while ENABLE is 1")
    await env.write_reg("CTRL", 0)
    model.write(OFFSET["CTRL"], 0)
    await check_map(env, model, "after the locked writes")

    # SLOT TICKS, THEN RESET
    await env.tick(7, gap=2)
    model.values["SLOT_TICK_COUNT"] = 7
    await check_map(env, model, "after seven slot ticks")
    await env.reset()
    await check_map(env, RegisterModel(), "after a second reset", every_word=True)
    env.finish()


# AXI4-LITE HANDSHAKES


async def quiet(env, cycles=4):
    await ClockCycles(env.dut.clk, cycles)
    return env.axil.now() + 2


def readies(dut):
    return int(dut.s_axil_bready.value), int(dut.s_axil_rready.value)


async def hand_access(dut, address, data=None, limit=20):
    """A write of data, or a read when data is None, driven on s_axil by hand at falling edges. Returns the response
    and the read data."""

    def port(name):
        return getattr(dut, f"s_axil_{name}")

    await FallingEdge(dut.clk)
    if data is None:
        port("araddr").value = address
        port("arprot").value = 0
        requests, response = {"ar"}, "r"
    else:
        port("awaddr").value = address
        port("awprot").value = 0
        port("wdata").value = data
        port("wstrb").value = 0xF
        requests, response = {"aw", "w"}, "b"
    for channel in requests:
        port(f"{channel}valid").value = 1
    port(f"{response}ready").value = 1

    for _ in range(limit):
        await ReadOnly()
        taken = {channel for channel in requests if int(port(f"{channel}ready").value)}
        answer = None
        if not requests and int(port(f"{response}valid").value):
            answer = (int(port(f"{response}resp").value), int(port("rdata").value) if data is None else None)
        await FallingEdge(dut.clk)
        for channel in taken:
            port(f"{channel}valid").value = 0
        requests -= taken
        if answer is not None:
            port(f"{response}ready").value = 0
            return answer
    raise AssertionError(f"access by hand to 0x{address:03x} not answered in {limit} cycles")


@cocotb.test()
async def axil_handshakes(dut):
    """Reads and writes offered in the same cycle, write timing against o_irq, address and data channels in either
    order, and back-to-back accesses with bready and rready held low."""
    env = await start_host(dut, seed=302)
    manager = env.axil
    rng = env.rng

    # o_irq needs a status bit, and an abort with no job held sets ABORT_DONE at once
    await env.write_reg("CTRL", CTRL_ABORT)
    await ClockCycles(dut.clk, 16)
    await env.expect_reg("IRQ_STATUS", IRQ["ABORT_DONE"], "abort with no job")

    # WRITE TIMING AGAINST O_IRQ
    # The write takes effect at the end of the cycle after its handshakes, so o_irq and bvalid change together.
    samples = []
    for step in range(12):
        value = IRQ["ABORT_DONE"] if step % 2 == 0 else 0
        at = await quiet(env)
        skew = rng.randrange(-3, 4) if step >= 4 else 0
        hold = rng.randrange(0, 6) if step >= 6 else 0
        manager.hold["b"] = (lambda k, end=at + max(0, skew) + 2 + hold: k < end) if hold else None
        access = manager.write_access(OFFSET["IRQ_ENABLE"], value, at=at + max(0, -skew), data_at=at + max(0, skew))
        await manager.finish(access)
        manager.hold["b"] = None
        effect = access.accepted + 2
        env.expect(access.offer_window == effect,
                   f"IRQ_ENABLE write {step}: bvalid first high in cycle {access.offer_window}, handshakes done in "
                   f"cycle {access.accepted}")
        want = int(bool(value))
        env.expect(env.irq_at(effect - 1) != want and env.irq_at(effect) == want,
                   f"IRQ_ENABLE write {step} with handshakes in cycle {access.accepted}: o_irq "
                   f"{env.irq_at(effect - 1)} then {env.irq_at(effect)} in cycles {effect - 1} and {effect}, "
                   f"expected the change to {want} in cycle {effect}")
        samples.append((access.address_window, access.data_window))
    env.expect(any(a < d for a, d in samples) and any(d < a for a, d in samples) and any(a == d for a, d in samples),
               f"address and data handshakes never came in each order: {samples}")

    # READ AND WRITE IN THE SAME CYCLE AND AFTER IT
    offsets = set()
    value = 0
    for step in range(30):
        name = ("METRIC_THR", "SHADOW_MARGIN", "ERASE_THR")[step % 3]
        old = await env.read_reg(name)
        value = rng.randrange(1, 1 << 11)
        at = await quiet(env)
        write = manager.write_access(OFFSET[name], value, at=at)
        read = manager.read_access(OFFSET[name] | rng.randrange(4), at=at + step % 5 - 1)
        await manager.finish(write)
        await manager.finish(read)
        distance = read.address_window - write.accepted
        offsets.add(distance)
        want = value if distance >= 2 else old
        env.expect(read.rdata == want, f"{name} read in cycle {read.address_window}, {distance} after a write of "
                                       f"0x{value:x} (old 0x{old:x}), returned 0x{read.rdata:x}")
    cocotb.log.info(f"read address handshakes at {sorted(offsets)} cycles from the write handshakes")
    env.expect({0, 1, 2} <= offsets, f"reads never came in the cycle of a write's handshakes, in the next one and "
                                     f"in the one after: distances {sorted(offsets)}")

    # BREADY HELD LOW OVER QUEUED WRITES
    values = [0x1111, 0x2222, 0x3333, 0x0444]
    at = await quiet(env)
    manager.hold["b"] = lambda k, end=at + 30: k < end
    writes = [manager.write_access(OFFSET["METRIC_THR"], v) for v in values]
    for access in writes:
        await manager.finish(access)
    manager.hold["b"] = None
    env.expect([a.response_window for a in writes] == sorted(a.response_window for a in writes)
               and writes[0].response_window >= at + 30, "write responses out of order or taken while held")
    await env.expect_reg("METRIC_THR", values[-1], "after queued writes")

    # RREADY HELD LOW OVER QUEUED READS
    names = ["ID", "VERSION", "DEADLINE_TICKS", "WAIT_TICKS", "METRIC_THR", "NORM_TARGET", "HIGH_SIZE", "LOW_SIZE"]
    want = [REGISTERS[n][2] for n in names]
    want[names.index("METRIC_THR")] = values[-1]
    at = await quiet(env)
    manager.hold["r"] = lambda k, end=at + 25: k < end
    reads = [manager.read_access(OFFSET[n] | rng.randrange(4)) for n in names]
    got = [(await manager.finish(access)).rdata for access in reads]
    manager.hold["r"] = None
    env.expect(got == want, f"queued reads returned {[hex(v) for v in got]}, expected {[hex(v) for v in want]}")

    # RANDOM MIX WITH BOTH RESPONSES HELD AT RANDOM
    # A read returns the newest write whose handshakes ended at least two cycles before the read's handshake.
    manager.hold["b"] = lambda k: rng.random() < 0.5
    manager.hold["r"] = lambda k: rng.random() < 0.5
    registers = ("METRIC_THR", "SHADOW_MARGIN", "IRQ_ENABLE")
    history = {name: [(-1, await env.read_reg(name))] for name in registers}
    accesses = []
    for step in range(160):
        name = rng.choice(registers)
        at = manager.now() + rng.randrange(0, 3)
        if rng.random() < 0.5:
            value = rng.randrange(1 << 12)
            accesses.append((name, manager.write_access(OFFSET[name], value, at=at, data_at=at + rng.randrange(-1, 2)),
                             value))
        else:
            accesses.append((name, manager.read_access(OFFSET[name] | rng.randrange(4), at=at), None))
        if rng.random() < 0.3:
            await ClockCycles(dut.clk, rng.randrange(1, 4))
    for _, access, _ in accesses:
        await manager.finish(access)
    manager.hold["b"] = manager.hold["r"] = None
    for name, access, value in accesses:
        if access.kind == "write":
            history[name].append((access.accepted, value & REGISTERS[name][3]))
    for name, access, _ in accesses:
        if access.kind == "read":
            visible = [v for k, v in sorted(history[name]) if k + 2 <= access.address_window]
            env.expect(access.rdata == visible[-1], f"{name} read in cycle {access.address_window} returned "
                                                    f"0x{access.rdata:x}, expected 0x{visible[-1]:x}")
    await env.write_reg("IRQ_ENABLE", IRQ_ALL)
    await env.expect_reg("IRQ_STATUS", IRQ["ABORT_DONE"], "after the mix")

    # PAUSE JUST AFTER AN EDGE, THEN ACCESSES BY HAND
    await quiet(env)
    env.expect(readies(dut) == (1, 1), f"readies {readies(dut)} before the pause, so the check below proves nothing")
    await RisingEdge(dut.clk)
    manager.pause = True
    await ReadOnly()
    env.expect(readies(dut) == (0, 0), f"readies {readies(dut)} in the cycle the pause was set")
    value = rng.randrange(1, 1 << 16)
    bresp, _ = await hand_access(dut, OFFSET["METRIC_THR"], value)
    rresp, got = await hand_access(dut, OFFSET["METRIC_THR"])
    manager.pause = False
    env.expect(bresp == 0 and rresp == 0 and got == value,
               f"accesses by hand: write response {bresp}, read response {rresp} and data 0x{got:x} after 0x{value:x}")
    await env.expect_reg("METRIC_THR", value, "after the accesses by hand")

    # READ RESPONSE OWED OVER A PAUSE
    # The response must stay held while paused and be taken once after the release.
    await quiet(env)
    manager.hold["r"] = lambda k: True
    read = manager.read_access(OFFSET["METRIC_THR"])
    while read.address_window is None:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 2)
    manager.pause = True
    manager.hold["r"] = None
    await ReadOnly()
    env.expect(readies(dut) == (0, 0) and int(dut.s_axil_rvalid.value) == 1,
               f"readies {readies(dut)} and rvalid {int(dut.s_axil_rvalid.value)} with a read response owed")
    await ClockCycles(dut.clk, 4)
    env.expect(read.response_window is None and int(dut.s_axil_rvalid.value) == 1,
               f"owed read response taken in cycle {read.response_window} while paused")
    manager.pause = False
    await manager.finish(read)
    env.expect(read.rdata == value, f"owed read returned 0x{read.rdata:x}, expected 0x{value:x}")

    # PAUSE SET WHERE A RESPONSE RESUMES ITS CALLER
    # The handshake was taken in the current window, so it completes at the coming edge and rvalid then falls.
    read = await manager.finish(manager.read_access(OFFSET["METRIC_THR"]))
    before_edge = int(dut.clk.value) == 0
    manager.pause = True
    await RisingEdge(dut.clk)
    await ReadOnly()
    env.expect(before_edge and readies(dut) == (0, 0),
               f"readies {readies(dut)} after the edge of a response taken before the pause, set before the edge: "
               f"{before_edge}")
    await FallingEdge(dut.clk)
    await ReadOnly()
    env.expect(int(dut.s_axil_rvalid.value) == 0, "rvalid still high after the response taken before the pause")
    await FallingEdge(dut.clk)
    manager.pause = False
    env.expect(read.rdata == value, f"read before the pause returned 0x{read.rdata:x}, expected 0x{value:x}")
    await env.expect_reg("METRIC_THR", value, "after the pauses")
    env.finish()


# INTERRUPTS AND COUNTERS


class Causes:
    """Expected IRQ_STATUS and error counters."""

    def __init__(self, env):
        self.env = env
        self.status = 0
        self.counts = dict.fromkeys(COUNTED, 0)

    def event(self, *causes):
        for cause in causes:
            self.status |= IRQ[cause]
            if cause in self.counts:
                self.counts[cause] = min(self.counts[cause] + 1, 0xFFFF)

    async def check(self, label):
        env = self.env
        await env.expect_reg("IRQ_STATUS", self.status, label)
        for cause, count in self.counts.items():
            await env.expect_reg(f"COUNT_{cause}", count, label)
        got = await env.read(RESERVED_COUNTER)
        env.expect(got == 0, f"{label}: reserved counter 0x{RESERVED_COUNTER:03x} reads 0x{got:x}")

    async def masks(self, label):
        """o_irq under IRQ_ENABLE: the read of IRQ_STATUS checks o_irq in the cycle of its address handshake."""
        env = self.env
        for bit in range(len(CAUSES)):
            await env.write_reg("IRQ_ENABLE", 1 << bit)
            await env.read_reg("IRQ_STATUS")
        await env.write_reg("IRQ_ENABLE", IRQ_ALL & ~self.status)
        await env.read_reg("IRQ_STATUS")
        env.expect(int(env.dut.o_irq.value) == 0, f"{label}: o_irq high with only clear causes enabled")
        await env.write_reg("IRQ_ENABLE", IRQ_ALL)
        await env.read_reg("IRQ_STATUS")
        env.expect(int(env.dut.o_irq.value) == int(bool(self.status)), f"{label}: o_irq with every cause enabled")

    async def clear(self, bits, strb=0xF):
        await self.env.write_reg("IRQ_STATUS", bits, strb)
        self.status &= ~(bits & lanes(strb))


async def wait_rings(env, targets, timeout=100_000):
    for ring, value in targets.items():
        await env.wait_consumer(ring, value % (1 << env.ring_size[ring]), timeout=timeout, poll=16)
    await env.wait_idle(timeout=timeout, poll=16)


async def same_cycle_sweep(env, causes, board, name, data, strb):
    """Clears `name` with a write that takes effect a few cycles before, in, and after the cycle a malformed
    high-ring job retires. The cause must win in its own cycle."""
    manager = env.axil
    manager.watch = True
    await env.write_reg("IRQ_ENABLE", IRQ["MALFORMED"])
    delay = None
    seen = set()
    for trial in range(16):
        await causes.clear(IRQ_ALL)
        await env.write_reg(name if name != "IRQ_STATUS" else "COUNT_MALFORMED", 0)
        causes.counts["MALFORMED"] = 0
        await ClockCycles(env.dut.clk, 8)
        await post_empty(env, 0, malformed_high(0x6600 + trial, trial), f"sweep {name} {trial}", board,
                         publish=False)
        producer = await manager.finish(manager.write_access(OFFSET["HIGH_PRODUCER"], env.producer[0]))
        start = producer.accepted
        clear = None
        if delay is not None:
            offset = (0, -1, 1, -2, 2, 0, -1, 1, 0, -3, 3, 0, 0, 0, 0)[trial - 1]
            at = start + delay + offset - 2
            clear = manager.write_access(OFFSET[name] | env.rng.randrange(4), data, strb, at=at)
            await manager.finish(clear)
        await wait_rings(env, {0: env.producer[0]})
        rise = env.irq_rise_after(start)
        if rise is None:
            env.expect(False, f"sweep {name} {trial}: o_irq never rose for MALFORMED")
            return
        if delay is None:
            delay = rise - start
            causes.event("DONE_HIGH", "MALFORMED")
            await causes.check(f"sweep {name} calibration")
            continue
        effect = clear.accepted + 2
        seen.add(max(-1, min(1, effect - rise)))
        survives = effect <= rise
        causes.event("DONE_HIGH", "MALFORMED")
        if not survives:
            if name == "IRQ_STATUS":
                causes.status &= ~IRQ["MALFORMED"]
            else:
                causes.counts["MALFORMED"] = 0
        label = f"{name} cleared in cycle {effect}, MALFORMED raised in cycle {rise}"
        await causes.check(label)
        if name == "IRQ_STATUS" and not survives:
            env.expect(env.irq_at(effect - 1) == 1 and env.irq_at(effect) == 0,
                       f"{label}: o_irq did not fall in cycle {effect}")
        if {-1, 0, 1} <= seen and trial >= 5:
            break
    env.expect({-1, 0, 1} <= seen, f"{name} sweep never cleared before, in and after the cause's cycle: {seen}")
    manager.watch = False
    await causes.clear(IRQ_ALL)


@cocotb.test()
async def irq_causes(dut):
    """Each cause that the host side can raise with the cheap memory: its IRQ_STATUS bit, its counter, o_irq under
    every mask, W1C and WC with strobes, re-raise after a clear, no count for attempt-level MALFORMED, an abort with
    no job held, and a clear in the cycle of the cause."""
    env = await start_host(dut, seed=303)
    rng = np.random.default_rng(303)
    causes = Causes(env)
    board = []
    await env.setup_rings(high_size=3, low_size=3)
    await env.write_reg("WAIT_TICKS", 1)
    await env.enable()
    await causes.check("after reset")

    # MALFORMED HIGH-RING JOB
    await post_empty(env, 0, malformed_high(0x6001, 0), "malformed high", board)
    await wait_rings(env, {0: 1})
    causes.event("DONE_HIGH", "MALFORMED")
    await causes.check("malformed high")
    await causes.masks("malformed high")

    # W1C AND WC WITH STROBES
    await causes.clear(IRQ_ALL, strb=0)
    await causes.clear(IRQ_ALL, strb=0b1110)
    await causes.check("W1C without the byte of the set bits")
    await causes.clear(IRQ["MALFORMED"], strb=0b0001)
    await causes.check("W1C of MALFORMED")
    await env.write_reg("COUNT_MALFORMED", 0xFFFFFFFF, strb=0)
    await causes.check("counter write without strobes")

    # RE-RAISE AFTER A CLEAR
    await causes.clear(IRQ_ALL)
    await ClockCycles(dut.clk, 100)
    await causes.check("cleared and no new event")
    await post_empty(env, 0, malformed_high(0x6002, 2), "malformed PBCH", board)
    await wait_rings(env, {0: 2})
    causes.event("DONE_HIGH", "MALFORMED")
    await causes.check("second malformed job")
    await env.write_reg("COUNT_MALFORMED", 0, strb=0b1000)
    causes.counts["MALFORMED"] = 0
    await causes.check("counter cleared by a write to its unused byte")
    await causes.clear(IRQ_ALL)

    # STALE SLOT
    stale = PdcchJob(0x6003, (0x1234, 0x4321), [Candidate(0, 1, 20), Candidate(2, 0, 12)], 4, 77)
    result_addr = env.result_slot(len(stale.cands))
    stale.result_addr = address_field(env, result_addr)
    stale.cand_addr = env.place(stale.pack_candidates())
    raw = stale.pack(junk(env))
    board.append((result_addr, J.all_skipped(raw, J.JOB_STALE_SLOT), "stale slot"))
    await env.post(0, raw)
    await env.wait_status(STATUS_BIT["WAITING"])
    await env.tick()
    await wait_rings(env, {0: 3})
    causes.event("DONE_HIGH", "STALE_SLOT")
    await causes.check("stale slot")
    await causes.masks("stale slot")
    await causes.clear(IRQ_ALL, strb=0b0010)
    await causes.check("W1C of the second byte")
    await causes.clear(IRQ_ALL)

    # MALFORMED LOW-RING JOBS, TWO BLOCKS AND ONE
    await post_empty(env, 1, low_job(0x6004, 1), "malformed two-block UCI", board)
    await wait_rings(env, {1: 1})
    causes.event("DONE_LOW", "MALFORMED")
    await causes.check("malformed two-block UCI")
    await causes.masks("malformed two-block UCI")
    await env.write_reg("IRQ_ENABLE", RESERVED_CAUSE)
    await env.expect_reg("IRQ_ENABLE", 0, "write of the reserved cause bit alone")
    await env.write_reg("IRQ_STATUS", RESERVED_CAUSE)
    await causes.check("W1C of the reserved cause bit")
    await post_empty(env, 1, low_job(0x6005, 0), "malformed UCI", board)
    await wait_rings(env, {1: 2})
    causes.event("DONE_LOW", "MALFORMED")
    await causes.check("malformed UCI")
    await causes.clear(IRQ_ALL)

    # OVERFLOW AND DROPPED BEATS
    dropped = 0
    packets = []
    for extra, slot in ((5, 0x0105), (3, 0x0106)):
        packet = SlotBuilder(rng).packet(slot, beats=J.BANK_BEATS + extra)
        await env.send(packet)
        packets.append(packet)
        dropped += extra
        causes.event("OVERFLOW")
        await causes.check(f"packet with {extra} beats too many")
        await env.expect_reg("DROPPED_BEATS", dropped, "after an overflow")
    await causes.masks("overflow")
    await env.write_reg("DROPPED_BEATS", 0xFFFFFFFF, strb=0)
    await env.expect_reg("DROPPED_BEATS", dropped, "DROPPED_BEATS after a write without strobes")
    await env.write_reg("DROPPED_BEATS", 0, strb=0b0100)
    await env.expect_reg("DROPPED_BEATS", 0, "DROPPED_BEATS after a write")
    await causes.clear(IRQ_ALL)

    # ATTEMPT-LEVEL MALFORMED IS NOT COUNTED
    cands = [Candidate(0, 5, 20), Candidate(0, 0, 0), Candidate(126, 2, 20)]
    job = PdcchJob(0x6006, (0x1234,), cands, 2, 0x0106)
    result_addr = env.result_slot(len(cands))
    job.result_addr = address_field(env, result_addr)
    cand_raw = job.pack_candidates()
    job.cand_addr = env.place(cand_raw)
    raw = job.pack(junk(env))
    expected = J.decode_job(raw, cand_raw, packets[1].bank())
    env.expect(all(a.status == J.ATT["MALFORMED"] for a in expected.attempts),
               f"model statuses {[a.status for a in expected.attempts]}, the case needs three MALFORMED attempts")
    board.append((result_addr, expected, "attempt-level MALFORMED"))
    await env.post(0, raw)
    await wait_rings(env, {0: 4})
    causes.event("DONE_HIGH")
    await causes.check("attempt-level MALFORMED")
    await causes.clear(IRQ_ALL)

    # ABORT WITH NO JOB HELD
    await env.write_reg("CTRL", CTRL_ENABLE | CTRL_ABORT)
    await ClockCycles(dut.clk, 16)
    await env.expect_reg("CTRL", 0, "abort with no job held")
    await env.expect_reg("STATUS", 0, "abort with no job held")
    causes.event("ABORT_DONE")
    await causes.check("abort with no job held")
    await causes.masks("abort with no job held")
    await causes.clear(IRQ_ALL)
    await env.enable()

    # CLEAR IN THE CYCLE OF THE CAUSE
    await same_cycle_sweep(env, causes, board, "IRQ_STATUS", IRQ["MALFORMED"], 0xF)
    await same_cycle_sweep(env, causes, board, "COUNT_MALFORMED", 0, 0b0001)
    check_board(env, board)
    env.finish()


# COUNTERS, LOGS AND BANKS


def decoded_cycles(result_raw):
    view = J.unpack_result(result_raw)
    started = (J.ATT["HIT"], J.ATT["DUPLICATE"], J.ATT["NO_HIT"], J.ATT["EARLY_STOP"], J.ATT["GATED"],
               J.ATT["ABORTED"], J.ATT["WATCHDOG"])
    return view["cycles"], [r["cycles"] for r in view["records"] if r["status"] in started]


async def check_banks(env, banks, label, filling=None):
    for b in (0, 1):
        want = banks.status_word(b)
        got = await env.read_reg(f"BANK{b}_STATUS")
        if b == filling:
            # CCES counts complete CCEs, so only SLOT and STATE are fixed while the packet streams
            want, got = want & 0x3FFFF, got & 0x3FFFF
        env.expect(got == want, f"{label}: BANK{b}_STATUS reads 0x{got:08x}, expected 0x{want:08x}")


@cocotb.test()
async def counters_and_banks(dut):
    """SLOT_TICK_COUNT, BANKn_STATUS through filling, READY, ticks and expiry, DEADLINE_TICKS sampled at
    completion, JOB_CYCLES_LAST and the attempt cycle counters against the result records, ATTEMPT_CYCLES_MAX
    cleared by a write, and the STATUS levels during a decode."""
    env = await start_host(dut, seed=304)
    rng = np.random.default_rng(304)
    banks = J.BankSet(deadline_ticks=1)
    await env.setup_rings(high_size=3, low_size=3)

    # SLOT TICKS
    await env.tick(5, gap=1)
    await env.expect_reg("SLOT_TICK_COUNT", 5, "after five ticks")
    await check_banks(env, banks, "ticks with no bank")

    # FILLING, READY AND EXPIRY
    await env.write_reg("DEADLINE_TICKS", 3)
    banks.deadline_ticks = 3
    slot = SlotBuilder(rng, cces=16)
    rntis = (0x1234, 0xBEEF)
    scramble = ((41, 0x1234), (617, 0))
    dcis = [Candidate(0, 2, 20, 0), Candidate(8, 3, 40, 1)]
    for cand, rnti in zip(dcis, rntis):
        slot.dci(cand, random_payload(rng, cand.a), rnti, scramble[cand.scramble], sigma=4.0)
    first = slot.packet(0x1234)
    sending = cocotb.start_soon(env.send(first))
    await env.wait_status(STATUS_BIT["LLR_ACTIVE"])
    env.llr.pause = True
    bank = banks.packet_start(first.slot)
    await check_banks(env, banks, "packet paused in its middle", filling=bank)
    await env.expect_reg("STATUS", STATUS_BIT["LLR_ACTIVE"], "packet paused in its middle")
    env.llr.pause = False
    await sending
    banks.packet_end(bank, first)
    await check_banks(env, banks, "first packet complete")
    await env.write_reg("DEADLINE_TICKS", 9)
    banks.deadline_ticks = 9
    await env.tick()
    banks.tick()
    await check_banks(env, banks, "one tick after the first packet")
    short = SlotBuilder(rng, cces=1).packet(0x1235, beats=3)
    await env.send(short)
    banks.packet(short)
    await check_banks(env, banks, "three-beat packet")
    await env.tick(2)
    banks.tick()
    banks.tick()
    await check_banks(env, banks, "first bank expired")
    decode = slot.packet(0x2000)
    await env.send(decode)
    banks.packet(decode)
    await check_banks(env, banks, "decode packet")
    await env.expect_reg("SLOT_TICK_COUNT", 8, "after eight ticks")

    # DECODE JOBS AND CYCLE COUNTERS
    noise = [Candidate(2, 1, 12, 0), Candidate(4, 0, 30, 1), Candidate(5, 1, 24, 0, n=64)]
    maximum = 0
    for round_number, cands in enumerate((dcis + noise, noise[::-1] + dcis[:1])):
        job = PdcchJob(0x7000 + round_number, rntis, cands, 2, 0x2000, scramble)
        result_addr = env.result_slot(len(cands))
        job.result_addr = address_field(env, result_addr)
        cand_raw = job.pack_candidates()
        job.cand_addr = env.place(cand_raw)
        raw = job.pack(junk(env))
        expected = J.decode_job(raw, cand_raw, decode.bank())
        await env.post(0, raw)
        if round_number == 0:
            await env.enable()
        seen = set()
        in_use = set()
        while await env.consumer(0) != round_number + 1:
            status = await env.status()
            seen.add(status)
            in_use.add((await env.read_reg(f"BANK{banks.match(0x2000)}_STATUS")) >> 18 & 1)
        bad = [s for s in seen if s >> 6 or s & (STATUS_BIT["RUNNING"] | STATUS_BIT["WAITING"]) and not s & 1
               or s & (STATUS_BIT["ABORTING"] | STATUS_BIT["WAITING"] | STATUS_BIT["LLR_ACTIVE"])]
        env.expect(not bad, f"decode {round_number}: STATUS values {[hex(s) for s in bad]}")
        env.expect(any(s & STATUS_BIT["RUNNING"] for s in seen), f"decode {round_number}: RUNNING never read")
        env.expect(1 in in_use, f"decode {round_number}: IN_USE never read while the job ran")
        await env.wait_idle(poll=16)
        got = env.check(expected, result_addr, f"decode {round_number}")
        job_cycles, attempt_cycles = decoded_cycles(got)
        env.expect(job_cycles > 0 and len(attempt_cycles) >= 3, f"decode {round_number}: no decoded attempts")
        maximum = max([maximum] + attempt_cycles)
        await env.expect_reg("JOB_CYCLES_LAST", job_cycles, f"decode {round_number}")
        await env.expect_reg("ATTEMPT_CYCLES_LAST", attempt_cycles[-1], f"decode {round_number}")
        await env.expect_reg("ATTEMPT_CYCLES_MAX", maximum, f"decode {round_number}")
        await check_banks(env, banks, f"after decode {round_number}")
        if round_number == 0:
            await env.write_reg("ATTEMPT_CYCLES_MAX", 0xFFFFFFFF, strb=0)
            await env.expect_reg("ATTEMPT_CYCLES_MAX", maximum, "after a write without strobes")
            await env.write_reg("ATTEMPT_CYCLES_MAX", 0, strb=0b1000)
            await env.expect_reg("ATTEMPT_CYCLES_MAX", 0, "after a write to its unused byte")
            maximum = 0

    # A JOB THAT NEVER STARTS
    board = []
    await post_empty(env, 0, malformed_high(0x7010, 1), "malformed after decodes", board)
    await wait_rings(env, {0: 3})
    check_board(env, board)
    await env.expect_reg("JOB_CYCLES_LAST", 0, "after a malformed job")
    await env.expect_reg("ATTEMPT_CYCLES_MAX", maximum, "after a malformed job")
    await env.expect_reg("SLOT_TICK_COUNT", 8, "at the end")
    env.finish()


# RINGS


class LightEnv(HostEnv):
    """HostEnv with a cycle counter that wakes every 64 cycles, for long runs."""

    async def _monitor(self):
        while True:
            await ClockCycles(self.dut.clk, 64)
            self.cycle += 64
            if self.cycle >= self.watchdog_cycles:
                raise self.failure(f"watchdog: test still running after {self.cycle} cycles")


RING_SIZES = tuple(range(1, 13))
# A wrap at SIZE s takes 2^s + 1 jobs per ring, so CI wraps the small sizes and KAL_HOST_WRAP_MAX widens the run.
WRAP_MAX = int(os.environ.get("KAL_HOST_WRAP_MAX", "5"))


@cocotb.test()
async def ring_wrap(dut):
    """Both rings at every SIZE from 1 to 12: BASE, the PRODUCER range and SIZE clearing the indices, then a full
    ring and the wrap of the fetch index, CONSUMER and PRODUCER up to SIZE WRAP_MAX and three jobs above it, with
    descriptor addresses and results checked."""
    env = LightEnv(dut, seed=305, watchdog_cycles=3_000_000)
    await env.start(watch=False)
    board = []
    expected_irq = 0
    counts = {"MALFORMED": 0}
    tag = 0
    for size in RING_SIZES:
        capacity = 1 << size
        await env.write_reg("CTRL", 0)
        await env.wait_idle(poll=16)
        bases = {}
        for ring, prefix in enumerate(RING_PREFIX):
            base = env.alloc(J.DESC_BYTES * (capacity + 1), align=64)
            bases[ring] = base
            await env.write_reg(f"{prefix}_BASE_LO", base & 0xFFFFFFFF | env.rng.randrange(64))
            await env.write_reg(f"{prefix}_BASE_HI", base >> 32 | env.rng.randrange(1, 256) << 8)
            await env.write_reg(f"{prefix}_PRODUCER", capacity - 1)
            await env.write_reg(f"{prefix}_SIZE", size)
            label = f"{prefix} ring at SIZE {size}"
            await env.expect_reg(f"{prefix}_BASE_LO", base & 0xFFFFFFC0, label)
            await env.expect_reg(f"{prefix}_BASE_HI", base >> 32, label)
            await env.expect_reg(f"{prefix}_SIZE", size, label)
            await env.expect_reg(f"{prefix}_PRODUCER", 0, f"{label}, after the SIZE write")
            await env.expect_reg(f"{prefix}_CONSUMER", 0, f"{label}, after the SIZE write")
            for value in (capacity, 0xFFF, capacity | capacity >> 1):
                if value < 0x1000 and value >= capacity:
                    await env.write_reg(f"{prefix}_PRODUCER", value)
                    await env.expect_reg(f"{prefix}_PRODUCER", 0, f"{label}, PRODUCER 0x{value:x} written")
            env.ring_base[ring], env.ring_size[ring] = base, size
            env.producer[ring] = 0
            # the entry past the end holds junk, which a fetch past the ring's end would show
            env.poke(base + J.DESC_BYTES * capacity, junk(env))
        reads_before = len(env.read_log)

        wraps = size <= WRAP_MAX
        # a ring holds at most 2^SIZE - 1 jobs, so at SIZE 1 the last two go one at a time
        batches = ([capacity - 1] + ([1, 1] if capacity == 2 else [2])) if wraps else [3]
        for rounds, count in enumerate(batches):
            for ring in (0, 1):
                for _ in range(count):
                    tag += 1
                    job = empty_pdcch(0x10000 * size + tag) if ring == 0 and tag % 3 else \
                        malformed_high(0x10000 * size + tag, tag) if ring == 0 else low_job(0x10000 * size + tag, tag)
                    _, _, expected = await post_empty(env, ring, job, f"SIZE {size} tag 0x{tag:x}", board,
                                                      publish=False)
                    expected_irq |= IRQ[("DONE_HIGH", "DONE_LOW")[ring]]
                    if expected.status == J.JOB_MALFORMED:
                        counts["MALFORMED"] += 1
                        expected_irq |= IRQ["MALFORMED"]
                await env.publish(ring)
            if rounds == 0:
                await env.write_reg("CTRL", CTRL_ENABLE)
            await wait_rings(env, {0: env.producer[0], 1: env.producer[1]}, timeout=400_000)
            for ring, prefix in enumerate(RING_PREFIX):
                await env.expect_reg(f"{prefix}_PRODUCER", env.producer[ring], f"SIZE {size} round {rounds}")
        check_board(env, board)

        for ring in (0, 1):
            base = bases[ring]
            beats = [address - base for _, address, _ in env.read_log[reads_before:]
                     if base <= address < base + J.DESC_BYTES * (capacity + 1)]
            fetched = [offset // J.DESC_BYTES for offset in beats[::8]]
            indices = list(range(capacity)) + [0] if wraps else [0, 1, 2]
            want = [J.DESC_BYTES * i + 8 * b for i in indices for b in range(8)]
            env.expect(beats == want, f"{RING_PREFIX[ring]} ring at SIZE {size}: descriptors read "
                                      f"{fetched[:6]}...{fetched[-3:]}, expected {indices[:6]}...{indices[-3:]}")
        await env.expect_reg("IRQ_STATUS", expected_irq, f"SIZE {size}")
        for cause, count in counts.items():
            await env.expect_reg(f"COUNT_{cause}", count, f"SIZE {size}")
        got = await env.read(RESERVED_COUNTER)
        env.expect(got == 0, f"SIZE {size}: reserved counter 0x{RESERVED_COUNTER:03x} reads 0x{got:x}")
        cocotb.log.info(f"SIZE {size}: {env.producer[0]} high and {env.producer[1]} low by cycle {env.cycle}")
    env.finish()


# RING CONTROL AND ABORT


async def post_waiting(env, tag, slot, board, status=J.JOB_ABORTED):
    """Posts a PDCCH job whose slot has no bank, so it waits once fetched."""
    job = PdcchJob(tag, (0x1234, 0x0042), [Candidate(0, 1, 20), Candidate(4, 0, 12), Candidate(6, 1, 30)], 2, slot)
    result_addr = env.result_slot(3)
    job.result_addr = address_field(env, result_addr)
    cand_raw = job.pack_candidates()
    job.cand_addr = env.place(cand_raw)
    raw = job.pack(junk(env))
    index = await env.post(0, raw)
    if status is not None:
        board.append((result_addr, J.all_skipped(raw, status), f"waiting job 0x{tag:x}"))
    return index, raw, cand_raw, result_addr


def descriptor_reads(env, ring, index, after):
    address = env.ring_base[ring] + J.DESC_BYTES * index
    return [entry for entry in env.read_log[after:] if entry[1] == address]


async def held_abort(env, board, enable_before, label):
    """An abort that a held result write keeps open: CTRL writes while ABORTING is 1 change nothing."""
    await env.write_reg("IRQ_STATUS", IRQ_ALL)
    await env.enable()
    index, _, _, _ = await post_waiting(env, 0x8100 + enable_before, 0x3300 + enable_before, board)
    await env.wait_status(STATUS_BIT["WAITING"])
    behind, _, _ = await post_empty(env, 0, empty_pdcch(0x8110 + enable_before), f"{label}: job behind", board)
    reads_before = len(env.read_log)
    if not enable_before:
        await env.write_reg("CTRL", 0)
    await env.expect_reg("CTRL", int(enable_before), f"{label}: before the abort")
    writes_before = len(env.write_log)
    env.ram.write_if.b_channel.pause = True
    await env.write_reg("CTRL", CTRL_ENABLE | CTRL_ABORT)
    await env.wait_status(STATUS_BIT["ABORTING"])
    for _ in range(400):
        if len(env.write_log) > writes_before:
            break
        await ClockCycles(env.dut.clk, 4)
    env.expect(len(env.write_log) > writes_before, f"{label}: the aborted job wrote no result")
    await ClockCycles(env.dut.clk, 40)
    await env.expect_reg("CTRL", int(enable_before), f"{label}: ABORTING")
    for value in (CTRL_ENABLE if not enable_before else 0, CTRL_ABORT, CTRL_ENABLE | CTRL_ABORT, 0):
        await env.write_reg("CTRL", value)
        await env.expect_reg("CTRL", int(enable_before), f"{label}: CTRL 0x{value:x} written while ABORTING")
    status = await env.status()
    env.expect(status & STATUS_BIT["ABORTING"] and status & STATUS_BIT["BUSY"],
               f"{label}: STATUS 0x{status:x} while the result write is held")
    await env.expect_reg("IRQ_STATUS", 0, f"{label}: result write held")
    env.ram.write_if.b_channel.pause = False
    await env.wait_status(STATUS_BIT["ABORTING"] | STATUS_BIT["BUSY"], 0)
    await env.expect_reg("CTRL", 0, f"{label}: abort complete")
    await env.expect_reg("IRQ_STATUS", IRQ["ABORT_DONE"] | IRQ["DONE_HIGH"], f"{label}: abort complete")
    await env.expect_reg("HIGH_CONSUMER", index + 1, f"{label}: abort complete")
    await ClockCycles(env.dut.clk, 200)
    env.expect(not descriptor_reads(env, 0, behind, reads_before), f"{label}: the job behind was fetched")
    await env.enable()
    await wait_rings(env, {0: behind + 1})
    env.expect(len(descriptor_reads(env, 0, behind, reads_before)) == 1, f"{label}: the job behind was not fetched "
                                                                         f"once after ENABLE")


@cocotb.test()
async def ring_control(dut):
    """Fetching only while ENABLE is 1, jobs already fetched finishing after ENABLE clears, ring configuration
    ignored while BUSY is 1, PRODUCER always writable, aborts with no job held, and CTRL writes ignored while an
    abort is in progress with ENABLE 1 and 0 before it."""
    env = await start_host(dut, seed=306)
    rng = np.random.default_rng(306)
    board = []
    await env.setup_rings(high_size=3, low_size=3)
    await env.write_reg("IRQ_ENABLE", IRQ_ALL)

    # NO FETCH WHILE ENABLE IS 0
    for tag in (0x8001, 0x8002):
        await post_empty(env, 0, empty_pdcch(tag), f"posted disabled 0x{tag:x}", board)
    await post_empty(env, 1, low_job(0x8003, 0), "posted disabled low", board)
    await ClockCycles(dut.clk, 300)
    env.expect(not env.read_log, f"{len(env.read_log)} reads while ENABLE is 0")
    await env.expect_reg("STATUS", 0, "jobs posted while ENABLE is 0")
    await env.expect_reg("HIGH_CONSUMER", 0, "jobs posted while ENABLE is 0")
    await env.enable()
    await wait_rings(env, {0: 2, 1: 1})
    check_board(env, board)

    # ENABLE CLEARED UNDER A WAITING JOB
    index, raw, cand_raw, result_addr = await post_waiting(env, 0x8004, 0x2222, board, status=None)
    await env.wait_status(STATUS_BIT["WAITING"])
    behind, _, _ = await post_empty(env, 0, empty_pdcch(0x8005), "behind the waiting job", board)
    board.pop()
    reads_before = len(env.read_log)
    await env.write_reg("CTRL", 0)
    await env.expect_reg("STATUS", STATUS_BIT["BUSY"] | STATUS_BIT["WAITING"], "ENABLE cleared under a waiting job")
    locked = {}
    for prefix in RING_PREFIX:
        for field in RING_LOCKED:
            name = f"{prefix}_{field}"
            locked[name] = await env.read_reg(name)
            await env.write_reg(name, {"BASE_LO": 0x12345640, "BASE_HI": 0x33, "SIZE": 5}[field])
            await env.expect_reg(name, locked[name], f"{name} written while BUSY is 1")
    await env.expect_reg("HIGH_CONSUMER", index, "ring writes while BUSY is 1")
    await env.write_reg("HIGH_PRODUCER", (behind + 3) % 8)
    await env.expect_reg("HIGH_PRODUCER", (behind + 3) % 8, "PRODUCER written while BUSY is 1")
    await env.publish(0)
    await env.expect_reg("HIGH_PRODUCER", env.producer[0], "PRODUCER written back")

    packet = SlotBuilder(rng, cces=8).packet(0x2222)
    await env.send(packet)
    board.append((result_addr, J.decode_job(raw, cand_raw, packet.bank()), "job that waited over ENABLE 0"))
    await env.wait_consumer(0, index + 1, poll=16)
    await env.wait_idle(poll=16)
    await ClockCycles(dut.clk, 300)
    env.expect(not descriptor_reads(env, 0, behind, reads_before), "a descriptor was fetched while ENABLE is 0")
    await env.expect_reg("HIGH_CONSUMER", index + 1, "ENABLE 0 after the waiting job")
    await env.write_reg("HIGH_SIZE", 3)
    await env.expect_reg("HIGH_PRODUCER", 0, "SIZE written when idle")
    await env.expect_reg("HIGH_CONSUMER", 0, "SIZE written when idle")
    env.producer[0] = 0
    check_board(env, board)

    # ABORT WITH NO JOB HELD
    await env.write_reg("IRQ_STATUS", IRQ_ALL)
    await env.write_reg("CTRL", CTRL_ENABLE | CTRL_ABORT)
    await ClockCycles(dut.clk, 16)
    await env.expect_reg("CTRL", 0, "abort from ENABLE 0 with no job")
    await env.expect_reg("IRQ_STATUS", IRQ["ABORT_DONE"], "abort from ENABLE 0 with no job")
    await env.write_reg("IRQ_STATUS", IRQ_ALL)
    await env.enable()
    await env.write_reg("CTRL", CTRL_ENABLE | CTRL_ABORT)
    await ClockCycles(dut.clk, 16)
    await env.expect_reg("CTRL", 0, "abort from ENABLE 1 with no job")
    await env.expect_reg("IRQ_STATUS", IRQ["ABORT_DONE"], "abort from ENABLE 1 with no job")

    # ABORT HELD OPEN BY A RESULT WRITE
    await held_abort(env, board, True, "abort with ENABLE 1")
    await held_abort(env, board, False, "abort with ENABLE 0")
    check_board(env, board)
    env.finish()


# WRITES WITHOUT STROBES

WRITABLE = [name for name, spec in REGISTERS.items() if spec[1] != RO]


def taken_value(name, values):
    """A value that changes the register when it is written with every strobe."""
    _, access, _, mask, limits = REGISTERS[name]
    current = values[name]
    prefix, _, rest = name.partition("_")
    if access == CTRL:
        return current ^ CTRL_ENABLE | CTRL_ABORT
    if access == W1C:
        return current or IRQ_ALL
    if access == WC:
        return 0
    if rest == "PRODUCER":
        return (current + 1) % (1 << values[f"{prefix}_SIZE"])
    if limits:
        return current % limits[1] + 1
    return current ^ mask


async def check_all(env, values, label):
    for name in sorted(REGISTERS, key=OFFSET.get):
        got = await env.read(OFFSET[name] | env.rng.randrange(4))
        env.expect(got == values[name], f"{label}: {name} reads 0x{got:08x}, expected 0x{values[name]:08x}")
    irq = int(bool(values["IRQ_STATUS"] & values["IRQ_ENABLE"]))
    env.expect(int(env.dut.o_irq.value) == irq, f"{label}: o_irq {int(env.dut.o_irq.value)}, expected {irq}")


async def write_without_strobes(env, values, label):
    """Writes all ones, all zeros and a value it would take to every writable register with WSTRB 0, and reads the
    whole map after each write. The SIZE registers go last, because a SIZE write that is taken also clears the
    ring's indices."""
    reads, writes = len(env.read_log), len(env.write_log)
    order = sorted(WRITABLE, key=lambda name: (name.endswith("_SIZE"), OFFSET[name]))
    for name in order:
        for value in (0xFFFFFFFF, 0, taken_value(name, values)):
            await env.axil.write_dword(OFFSET[name] | env.rng.randrange(4), value, strb=0)
            await check_all(env, values, f"{label}, after 0x{value:x} was written to {name} with WSTRB 0")
    env.expect(len(env.read_log) == reads and len(env.write_log) == writes,
               f"{label}: {len(env.read_log) - reads} memory reads and {len(env.write_log) - writes} writes during "
               f"the writes without strobes")


@cocotb.test()
async def writes_without_strobes(dut):
    """A write with WSTRB 0 to every writable register changes no register, first with ENABLE and BUSY set and then
    with both clear, so that the ring registers would take a write. In the first pass a job waits for its bank on the
    high ring, and in the second that job has ended STALE_SLOT. In both a UCI packet is held on a stalled m_axis_uci,
    the ring indices, counters and cycle registers are not 0, interrupts are pending, and every register is read
    after each write."""
    env = await start_host(dut, seed=307)
    rng = np.random.default_rng(307)
    board = []
    values = {name: spec[2] for name, spec in REGISTERS.items()}

    # CONFIGURATION AWAY FROM RESET VALUES
    await env.setup_rings(high_size=3, low_size=4)
    for ring, prefix in enumerate(RING_PREFIX):
        values[f"{prefix}_BASE_LO"] = env.ring_base[ring] & 0xFFFFFFFF
        values[f"{prefix}_BASE_HI"] = env.ring_base[ring] >> 32
        values[f"{prefix}_SIZE"] = env.ring_size[ring]
    settings = {"DEADLINE_TICKS": 9, "WAIT_TICKS": 1, "METRIC_THR": 0x2A0, "ERASE_THR": 3, "NORM_TARGET": 11,
                "SHADOW_MARGIN": 21, "IRQ_ENABLE": IRQ["MALFORMED"] | IRQ["DONE_LOW"] | IRQ["WATCHDOG"]}
    for name, value in settings.items():
        await env.write_reg(name, value)
        values[name] = value
    config = J.Config(metric_thr=0x2A0, erase_thr=3, norm_target=11, shadow_margin=21)
    banks = J.BankSet(deadline_ticks=9)

    # A PACKET WITH DROPPED BEATS
    slot = SlotBuilder(rng)
    rntis = (0x1234, 0xBEEF)
    scramble = ((41, 0x1234), (617, 0))
    cands = [Candidate(0, 1, 20, 0), Candidate(4, 0, 12, 1)]
    slot.dci(cands[0], random_payload(rng, cands[0].a), rntis[0], scramble[0], sigma=4.0)
    packet = slot.packet(0x0305, beats=J.BANK_BEATS + 4)
    await env.send(packet)
    banks.packet(packet)
    values["DROPPED_BEATS"] = banks.dropped
    values["COUNT_OVERFLOW"] = banks.overflows
    values["IRQ_STATUS"] |= IRQ["OVERFLOW"]

    # FINISHED JOBS ON BOTH RINGS
    await env.enable()
    values["CTRL"] = CTRL_ENABLE
    await post_empty(env, 0, malformed_high(0x7701, 0), "malformed", board)
    await wait_rings(env, {0: 1})
    job = PdcchJob(0x7702, rntis, cands, 2, 0x0305, scramble)
    result_addr = env.result_slot(len(cands))
    job.result_addr = address_field(env, result_addr)
    cand_raw = job.pack_candidates()
    job.cand_addr = env.place(cand_raw)
    raw = job.pack(junk(env))
    expected = J.decode_job(raw, cand_raw, packet.bank(), config)
    await env.post(0, raw)
    await wait_rings(env, {0: 2})
    _, attempt_cycles = decoded_cycles(env.check(expected, result_addr, "decode"))
    env.expect(attempt_cycles, "decode: no attempt was decoded")
    await post_empty(env, 1, low_job(0x7703, 1), "malformed two-block UCI", board)
    await wait_rings(env, {1: 1})
    values["IRQ_STATUS"] |= IRQ["DONE_HIGH"] | IRQ["MALFORMED"] | IRQ["DONE_LOW"]
    values["COUNT_MALFORMED"] = 2
    await env.tick(2)
    banks.tick()
    banks.tick()
    values["SLOT_TICK_COUNT"] = 2

    # HELD TRAFFIC
    env.uci.set_pause_generator(None)
    env.uci.pause = True
    uci = UciJob(0x7704, random_payload(rng, 20), e=100)
    uci.payload_addr = address_field(env, env.place(uci.pack_payload()))
    uci_result = result_area(env)
    uci.result_addr = address_field(env, uci_result)
    raw_uci = uci.pack(junk(env))
    uci_expected, bits = J.uci_job(raw_uci, uci.pack_payload())
    board.append((uci_result, uci_expected, "UCI held on the port"))
    await env.post(1, raw_uci)
    await env.wait_consumer(1, 2, poll=16)
    await env.wait_status(STATUS_BIT["UCI_ACTIVE"])
    await post_waiting(env, 0x7705, 0x0400, board, status=J.JOB_STALE_SLOT)
    await env.wait_status(STATUS_BIT["WAITING"])
    await ClockCycles(dut.clk, 100)
    for ring, prefix in enumerate(RING_PREFIX):
        values[f"{prefix}_PRODUCER"] = env.producer[ring]
    values["HIGH_CONSUMER"], values["LOW_CONSUMER"] = 2, 2
    values["STATUS"] = STATUS_BIT["BUSY"] | STATUS_BIT["WAITING"] | STATUS_BIT["UCI_ACTIVE"]
    for b in (0, 1):
        values[f"BANK{b}_STATUS"] = banks.status_word(b)

    # CYCLE REGISTERS
    # Their values come from the engine's timing, so each is read once and must then hold through the writes.
    for name in ("ATTEMPT_CYCLES_LAST", "ATTEMPT_CYCLES_MAX", "JOB_CYCLES_LAST"):
        values[name] = await env.read_reg(name)
    uci_cycles = J.unpack_result(env.read_result(uci_result))["cycles"]
    for name, want in (("ATTEMPT_CYCLES_LAST", attempt_cycles[-1] if attempt_cycles else 0),
                       ("ATTEMPT_CYCLES_MAX", max(attempt_cycles, default=0)), ("JOB_CYCLES_LAST", uci_cycles)):
        env.expect(values[name] == want, f"{name} reads {values[name]}, but the result records give {want}")
    await check_all(env, values, "ENABLE and BUSY set, before the writes")
    await write_without_strobes(env, values, "ENABLE and BUSY set")

    # ENABLE AND BUSY CLEAR
    # The waiting job ends STALE_SLOT at the tick, and jobs posted with ENABLE 0 stay in the rings.
    await env.write_reg("CTRL", 0)
    await env.tick()
    banks.tick()
    await env.wait_consumer(0, 3, poll=16)
    await env.wait_status(STATUS_BIT["BUSY"], 0)
    await post_empty(env, 0, empty_pdcch(0x7706), "posted with ENABLE 0", [])
    await post_empty(env, 1, low_job(0x7707, 3), "posted with ENABLE 0", [])
    await ClockCycles(dut.clk, 100)
    values["CTRL"] = 0
    values["SLOT_TICK_COUNT"] = 3
    values["IRQ_STATUS"] |= IRQ["DONE_HIGH"] | IRQ["STALE_SLOT"]
    values["COUNT_STALE_SLOT"] = 1
    values["HIGH_CONSUMER"] = 3
    values["HIGH_PRODUCER"], values["LOW_PRODUCER"] = env.producer[0], env.producer[1]
    values["STATUS"] = STATUS_BIT["UCI_ACTIVE"]
    for b in (0, 1):
        values[f"BANK{b}_STATUS"] = banks.status_word(b)
    values["JOB_CYCLES_LAST"] = await env.read_reg("JOB_CYCLES_LAST")
    stale_cycles = J.unpack_result(env.read_result(board[-1][0]))["cycles"]
    env.expect(values["JOB_CYCLES_LAST"] == stale_cycles,
               f"JOB_CYCLES_LAST reads {values['JOB_CYCLES_LAST']}, but the STALE_SLOT record gives {stale_cycles}")
    await check_all(env, values, "ENABLE and BUSY clear, before the writes")
    await write_without_strobes(env, values, "ENABLE and BUSY clear")

    # THE HELD PACKET
    env.uci.pause = False
    for _ in range(200):
        if env.uci_frames:
            break
        await ClockCycles(dut.clk, 8)
    want, _ = expected_uci_frame(J.uci_beats(bits))
    got = bytes(env.uci_frames[0].tdata) if env.uci_frames else b""
    env.expect(len(env.uci_frames) == 1 and got == want,
               f"{len(env.uci_frames)} UCI packets after the release, the first {got.hex()}, expected {want.hex()}")
    check_board(env, board)
    env.finish()


# PYTEST

HOST_TESTS = ["register_map", "axil_handshakes", "irq_causes", "counters_and_banks", "ring_wrap", "ring_control",
              "writes_without_strobes"]


@pytest.mark.top
@pytest.mark.parametrize("name", HOST_TESTS)
def test_top_host(name):
    run_top("test_top_host", name)
