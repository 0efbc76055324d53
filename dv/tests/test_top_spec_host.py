import numpy as np
import pytest

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from kal_axi_err_mem import DECERR, SLVERR
from kal_model import job as J
from kal_model.job import BankSet, Candidate, LlrPacket, PbchJob, PdcchJob, UciJob
from kal_model.job_stim import SlotBuilder
from kal_pytest import run_top
from kal_rings_env import RingsEnv
from kal_top_env import MEM_BITS, MEM_HIGH
from test_top import RNTIS, SCRAMBLE, place_dcis
from test_top_host import IRQ, IRQ_ALL, OFFSET, RESERVED_CAUSE, RESERVED_COUNTER, RegisterModel, check_map, low_job, \
    malformed_high
from test_top_meet import LONG_CANDS, sign, start_meet, window
from test_top_meet import slot_packet as short_packet

ADDRESS_MASK = (1 << 40) - 1
CTRL_ENABLE, CTRL_ABORT = 1, 2
BUSY, LLR_ACTIVE = 1, 32
NOT_DECODED = (J.ATT["ALL_ZERO"], J.ATT["ERASED"], J.ATT["MALFORMED"], J.ATT["SKIPPED"])

# m_axi payload signals held with their valid
AXI_PAYLOAD = {
    "aw": ("awaddr", "awlen", "awsize", "awburst", "awid", "awlock", "awcache", "awprot", "awqos"),
    "w": ("wdata", "wstrb", "wlast"),
    "ar": ("araddr", "arlen", "arsize", "arburst", "arid", "arlock", "arcache", "arprot", "arqos"),
}


def level(handle):
    value = handle.value
    return int(value) if value.is_resolvable else str(value)


class SparseMemory:
    """Byte store over the whole 40-bit space, read as 0xA5 where nothing was written."""

    def __init__(self):
        self.bytes = {}

    def __getitem__(self, address):
        return self.bytes.get(address, 0xA5)

    def __setitem__(self, address, value):
        self.bytes[address] = value


class SpecEnv(RingsEnv):
    """Ring environment on the error memory, widened to 40 address bits, with a check that every m_axi valid
    holds itself and its payload until its handshake."""

    HOLD_CYCLES = 400

    def __init__(self, dut, seed=1, **kwargs):
        super().__init__(dut, seed=seed, memory="error", **kwargs)
        self.windows = [(MEM_HIGH + 0x1000, MEM_HIGH + (1 << MEM_BITS))]
        self.hold_last_beats = None  # write beat addresses whose burst gets a late response
        self.axi_valid_cycles = 0
        self.axi_stalls = dict.fromkeys(AXI_PAYLOAD, 0)  # cycles with a valid and no ready, per channel
        self.uci_valid_cycles = 0
        self.responses = []  # window of every m_axi write response and last read beat

    async def start(self, reset_cycles=5):
        await super().start(reset_cycles)
        # Every address bit reaches the memory, so a lost carry lands on bytes never written.
        self.ram.mem = SparseMemory()
        self.ram.size = 1 << 40
        cocotb.start_soon(self._axi_stability())

    def expect(self, condition, message):
        if not condition:
            self.mismatches.append(message)

    def poke(self, address, data):
        self.ram.write(address & ADDRESS_MASK, bytes(data))

    def peek(self, address, length):
        return self.ram.read(address & ADDRESS_MASK, length)

    def _log_access(self, kind, address, length):
        (self.write_log if kind == "write" else self.read_log).append((self.cycle, address, length))
        if not any(low <= address and address + length <= high for low, high in self.windows):
            self.mismatches.append(f"{kind} beat outside the test's memory at 0x{address:x}")
        if kind == "write" and self.hold_last_beats is not None:
            # The memory takes the delay after the last beat of a burst, so that beat decides.
            self.ram.write_response_delay = self.HOLD_CYCLES if address in self.hold_last_beats else 0

    async def _axi_stability(self):
        dut = self.dut
        ports = {channel: (getattr(dut, f"m_axi_{channel}valid"), getattr(dut, f"m_axi_{channel}ready"),
                           [getattr(dut, f"m_axi_{name}") for name in names])
                 for channel, names in AXI_PAYLOAD.items()}
        held = dict.fromkeys(ports)
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not dut.rst_n.value:
                held = dict.fromkeys(ports)
                continue
            any_valid = False
            for channel, (valid, ready, fields) in ports.items():
                offered = int(valid.value)
                any_valid |= bool(offered)
                payload = tuple(level(field) for field in fields) if offered else None
                if held[channel] is not None and payload != held[channel]:
                    self.mismatches.append(f"m_axi {channel} at cycle {self.cycle}: offer {held[channel]} changed to "
                                           f"{payload} before its handshake")
                held[channel] = payload if offered and not int(ready.value) else None
                self.axi_stalls[channel] += held[channel] is not None
            self.axi_valid_cycles += any_valid
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value) or \
                    int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
                self.responses.append(window())
            self.uci_valid_cycles += int(dut.m_axis_uci_tvalid.value)

    # PLACEMENT

    def open_line(self, high):
        """Opens 4 KB on either side of the 4 GB line below address bits 39:32 = high."""
        line = high << 32
        self.windows.append((line - 0x1000, line + 0x1000))
        return line

    async def set_ring(self, ring, base, size):
        prefix = ("HIGH", "LOW")[ring]
        await self.write(f"{prefix}_BASE_LO", base & 0xFFFFFFFF)
        await self.write(f"{prefix}_BASE_HI", base >> 32)
        await self.write(f"{prefix}_SIZE", size)
        self.ring_base[ring], self.ring_size[ring] = base, size
        self.producer[ring] = 0

    def junk(self):
        return bytes(self.rng.randrange(256) for _ in range(J.DESC_BYTES))

    def address_field(self, address):
        return address | self.rng.randrange(1 << 24) << 40 | self.rng.randrange(8)

    async def post_pdcch(self, tag, cands, slot, bank, label, cand_addr=None, result_addr=None, publish=True):
        job = PdcchJob(tag, RNTIS, cands, 8, slot, SCRAMBLE)
        cand_raw = job.pack_candidates([self.rng.randrange(1 << 16) for _ in cands])
        if cand_addr is None:
            cand_addr = self.alloc(max(8, len(cand_raw)), align=8)
        if result_addr is None:
            result_addr = self.result_slot(max(1, len(cands)))
        self.poke(cand_addr, cand_raw)
        job.cand_addr = self.address_field(cand_addr)
        job.result_addr = self.address_field(result_addr)
        raw = job.pack(self.junk())
        if not cands:
            expected = J.empty_job(raw, 0)
        else:
            expected = None if bank is None else J.decode_job(raw, cand_raw, bank, J.Config())
        posted = await self.post_job(0, raw, label, result_addr, expected, cand_addr if cands else None,
                                     publish=publish)
        posted.cand_raw = cand_raw
        posted.cand_addr = cand_addr
        return posted

    async def post_uci_at(self, tag, a, e, label, payload_addr=None, result_addr=None, publish=True):
        payload = np.asarray([self.rng.randrange(2) for _ in range(a)], dtype=np.int64)
        uci = UciJob(tag, payload, e=e)
        payload_raw = uci.pack_payload()
        if payload_addr is None:
            payload_addr = self.alloc(len(payload_raw), align=8)
        if result_addr is None:
            result_addr = self.result_slot(0)
        self.poke(payload_addr, payload_raw)
        uci.payload_addr = self.address_field(payload_addr)
        uci.result_addr = self.address_field(result_addr)
        raw = uci.pack(self.junk())
        expected, bits = J.uci_job(raw, payload_raw)
        job = await self.post_job(1, raw, label, result_addr, expected, payload_addr, bits, publish)
        job.payload = payload
        job.payload_bytes = len(payload_raw)
        return job

    # WAITS

    async def settle(self, consumers, timeout=200_000):
        for ring, value in consumers.items():
            await self.wait_consumer(ring, value, timeout=timeout, poll=32)
        await self.wait_idle(timeout=timeout, poll=32)
        await self.wait_uci_sent()

    async def expect_reg(self, name, want, label):
        got = await self.read(name)
        self.expect(got == want, f"{label}: {name} reads 0x{got:x}, expected 0x{want:x}")
        return got

    # CHECKS

    def check_results(self, jobs=None):
        super().check_results(jobs)
        for job in jobs if jobs is not None else self.jobs:
            if job.expected is not None:
                self.check_cycles(job)

    def check_cycles(self, job):
        """The timing fields that the model does not predict, by the rules that fix them."""
        view = J.unpack_result(self.read_result(job.result_addr))
        spans = [record["cycles"] for record in view["records"]]
        for i, record in enumerate(view["records"]):
            if record["status"] in NOT_DECODED:
                self.expect(record["cycles"] == 0, f"{job.label}: attempt {i} with status {record['status']} has "
                                                   f"CYCLES {record['cycles']}")
            else:
                self.expect(record["cycles"] > 0, f"{job.label}: decoded attempt {i} has CYCLES 0")
        if view["status"] == J.JOB_STALE_SLOT:
            self.expect(view["cycles"] == 0, f"{job.label}: STALE_SLOT job that never started has CYCLES "
                                             f"{view['cycles']}")
        if any(spans):
            self.expect(view["cycles"] >= sum(spans), f"{job.label}: job CYCLES {view['cycles']} below the "
                                                      f"{sum(spans)} cycles of its decodes")
        if job.ring == 1 and view["status"] == J.JOB_OK:
            self.expect(view["cycles"] > 0, f"{job.label}: UCI job that ran has CYCLES 0")

    # ADDRESS CHECKS

    def beats_in(self, log, start, length):
        return [address for _, address, _ in log if start <= address < start + length]

    def check_region(self, log, start, length, label, times=1):
        """Every beat of [start, start + length) was moved `times` times, in address order each time."""
        got = self.beats_in(log, start, length)
        want = list(range(start, start + length, 8)) * times
        self.expect(got == want, f"{label}: beats at {[hex(a) for a in got[:6]]}... ({len(got)}), expected "
                                 f"{len(want)} from 0x{start:x}")


def slot_packet(rng, slot_number, cands, dci_count, zero=()):
    slot = SlotBuilder(rng)
    place_dcis(rng, slot, cands[:dci_count], [RNTIS[c % 8] for c in range(dci_count)], sigma=4.0)
    for cce, count in zero:
        slot.zero(cce, count)
    return slot.packet(slot_number)


def six_candidates():
    # four DCIs, then two candidates on zeroed CCEs that end ALL_ZERO without a decode
    return [Candidate(0, 1, 20, 0), Candidate(2, 1, 30, 1), Candidate(4, 0, 12, 2), Candidate(8, 2, 40, 3),
            Candidate(16, 1, 24, 0), Candidate(20, 0, 16, 1)]


# 40-BIT ADDRESSES


@cocotb.test()
async def address_carry(dut):
    """Rings, candidate lists, UCI payloads and result records that straddle a 4 GB line, so each address carries
    into bits 39:32. Both rings wrap twice at SIZE 2, a result write fails on the burst after the line and a
    descriptor read fails above it."""
    env = SpecEnv(dut, seed=701)
    await env.start()
    rng = np.random.default_rng(701)
    lines = iter(range(0x5B, 0x80, 2))

    # high ring entries 2 and 3 sit above the line, low ring entries 2 and 3 carry into bit 39
    high_base = env.open_line(next(lines)) - 0x80
    low_base = env.open_line(0x80) - 0x80
    await env.set_ring(0, high_base, 2)
    await env.set_ring(1, low_base, 2)

    cands = six_candidates()
    packet = slot_packet(rng, 7, cands, 4, zero=((16, 2), (20, 1)))
    bank = packet.bank()
    await env.send(packet)
    high, low = [], []

    # ROUND 1: ENTRIES 0 TO 2
    failing_result = env.open_line(next(lines))
    env.ram.add_error("write", failing_result, 64, SLVERR)
    high.append(await env.post_pdcch(0x7010, cands, 7, bank, "PDCCH with list and record across the line",
                                     cand_addr=env.open_line(next(lines)) - 24, result_addr=failing_result - 64))
    high.append(await env.post_pdcch(0x7011, [], 7, bank, "empty PDCCH with header across the line",
                                     result_addr=env.open_line(next(lines)) - 16))
    high.append(await env.post_pdcch(0x7012, cands[:2], 7, bank, "PDCCH fetched above the line",
                                     cand_addr=env.open_line(next(lines)) - 8,
                                     result_addr=env.open_line(next(lines)) - 48))
    low.append(await env.post_uci_at(0x7020, 200, 600, "UCI 4-beat payload across the line",
                                     payload_addr=env.open_line(next(lines)) - 16,
                                     result_addr=env.open_line(next(lines)) - 16))
    low.append(await env.post_uci_at(0x7021, 1000, 1050, "UCI 16-beat payload across the line",
                                     payload_addr=env.open_line(next(lines)) - 64,
                                     result_addr=env.open_line(next(lines)) - 24))
    low.append(await env.post_uci_at(0x7022, 12, 60, "UCI fetched across bit 39",
                                     result_addr=env.open_line(next(lines)) - 8))
    await env.write("CTRL", CTRL_ENABLE)
    await env.settle({0: 3, 1: 3})

    # ROUND 2: ENTRIES 3, 0 AND 1
    high.append(await env.post_pdcch(0x7013, [], 7, bank, "empty PDCCH at entry 3"))
    high.append(await env.post_pdcch(0x7014, cands, 7, bank, "PDCCH at entry 0 after the wrap",
                                     result_addr=env.open_line(next(lines)) - 8))
    high.append(await env.post_pdcch(0x7015, [], 7, bank, "empty PDCCH at entry 1 after the wrap"))
    low.append(await env.post_uci_at(0x7023, 40, 300, "UCI at entry 3"))
    low.append(await env.post_uci_at(0x7024, 200, 600, "UCI at entry 0 after the wrap"))
    low.append(await env.post_uci_at(0x7025, 300, 800, "UCI at entry 1 with its payload across the line",
                                     payload_addr=env.open_line(next(lines)) - 24,
                                     result_addr=env.open_line(next(lines)) - 32))
    await env.settle({0: 2, 1: 2})

    # ROUND 3: A FAILING DESCRIPTOR READ ABOVE THE LINE
    env.ram.add_error("read", high_base + 0x80, J.DESC_BYTES, DECERR, beats=(5,), bursts=1)
    index = await env.post(0, env.junk())
    low.append(await env.post_uci_at(0x7026, 20, 200, "UCI at entry 2 again"))
    await env.settle({0: 3, 1: 3})

    # RESULTS AND LOGS
    env.check_results()
    env.check_uci_stream(low, peer=False)
    await env.expect_reg("FETCH_ERR_INFO", index, "descriptor read error at entry 2")
    await env.expect_reg("FETCH_ERR_ADDR_LO", (high_base + 0x80) & 0xFFFFFFFF, "descriptor read error")
    await env.expect_reg("FETCH_ERR_ADDR_HI", (high_base + 0x80) >> 32, "descriptor read error")
    await env.expect_reg("RESULT_ERR_ADDR_LO", failing_result & 0xFFFFFFFF, "result write error past the line")
    await env.expect_reg("RESULT_ERR_ADDR_HI", failing_result >> 32, "result write error past the line")
    await env.expect_reg("ERR_COUNT_FETCH", 1, "one failed descriptor")
    # the failed descriptor does not retire, so the last UCI job wrote JOB_CYCLES_LAST
    last = int.from_bytes(env.peek(low[-1].result_addr, J.HEADER_BYTES)[20:24], "little")
    await env.expect_reg("JOB_CYCLES_LAST", last, "after the failed descriptor")
    await env.expect_reg("ERR_COUNT_RESULT", 1, "one failed record")
    await env.expect_reg("IRQ_STATUS", IRQ["DONE_HIGH"] | IRQ["DONE_LOW"] | IRQ["FETCH_ERROR"] | IRQ["RESULT_ERROR"],
                         "after three rounds")

    # every descriptor read is one 8-beat burst at BASE + 64 i, in ring order
    for ring, base, order in ((0, high_base, [0, 1, 2, 3, 0, 1, 2]), (1, low_base, [0, 1, 2, 3, 0, 1, 2])):
        bursts = [(b.address, b.beats) for b in env.ram.bursts
                  if b.channel == "read" and base <= b.address < base + 4 * J.DESC_BYTES]
        want = [(base + J.DESC_BYTES * i, 8) for i in order]
        env.expect(bursts == want, f"ring {ring} descriptor bursts {[(hex(a), n) for a, n in bursts]}, expected "
                                   f"{[(hex(a), n) for a, n in want]}")
    for job in env.jobs:
        if job.read_addr is not None:
            length = len(job.cand_raw) if job.ring == 0 else job.payload_bytes
            env.check_region(env.read_log, job.read_addr, length, f"{job.label}: list or payload read")
        env.check_region(env.write_log, job.result_addr, len(job.expected.pack()), f"{job.label}: result write")
    env.finish()


# RETIREMENT


async def held_retire(env, job, ring, before, label):
    """Polls the ring's registers while the write response of the job's last result burst is held. None of them
    may show the job retired before that response, and all must once it has come."""
    prefix = ("HIGH", "LOW")[ring]
    done_bit = IRQ[("DONE_HIGH", "DONE_LOW")[ring]]
    last_beat = job.result_addr + len(job.expected.pack()) - 8
    env.hold_last_beats = {last_beat}

    def last_burst():
        return next((b for b in env.ram.bursts if b.channel == "write" and
                     b.address <= last_beat < b.address + 8 * b.beats), None)

    held_polls = 0
    for _ in range(4000):
        consumer = await env.read(f"{prefix}_CONSUMER")
        status = await env.read("IRQ_STATUS")
        cycles = await env.read("JOB_CYCLES_LAST")
        busy = await env.read("STATUS") & BUSY
        burst = last_burst()
        if burst is not None and burst.done_cycle is not None:
            break
        if burst is not None:
            held_polls += 1
            env.expect(consumer == before and not status & done_bit and cycles == env.last_job_cycles and busy,
                       f"{label}: with the last write response held, CONSUMER {consumer} (before {before}), "
                       f"IRQ_STATUS 0x{status:x}, JOB_CYCLES_LAST {cycles} (before {env.last_job_cycles}), "
                       f"BUSY {busy}")
        await ClockCycles(env.dut.clk, 2)
    env.hold_last_beats = None
    env.expect(held_polls >= 8, f"{label}: only {held_polls} polls fell inside the held response")
    await ClockCycles(env.dut.clk, 4)
    header = env.peek(job.result_addr, J.HEADER_BYTES)
    env.last_job_cycles = int.from_bytes(header[20:24], "little")
    await env.expect_reg(f"{prefix}_CONSUMER", before + 1, f"{label}: after the last write response")
    got = await env.read("IRQ_STATUS")
    env.expect(got & done_bit, f"{label}: IRQ_STATUS 0x{got:x} after the last write response")
    await env.expect_reg("JOB_CYCLES_LAST", env.last_job_cycles, f"{label}: after the last write response")
    await env.write("IRQ_STATUS", done_bit)


@cocotb.test()
async def retire_on_last_response(dut):
    """A job retires only with the write response of its last result burst: CONSUMER, the DONE bit and
    JOB_CYCLES_LAST keep their values while that response is held, on a PDCCH record of several bursts and on a
    UCI header."""
    env = SpecEnv(dut, seed=702)
    await env.start()
    await env.setup_rings(high_size=3, low_size=3)
    rng = np.random.default_rng(702)
    cands = six_candidates() + [Candidate(24 + 2 * c, 1, 20, c % 4) for c in range(14)]
    packet = slot_packet(rng, 5, cands, 4, zero=((16, 2), (20, 1), (24, 28)))
    bank = packet.bank()
    await env.send(packet)

    # the first job sets JOB_CYCLES_LAST, the second holds its last response
    first = await env.post_pdcch(0x7101, cands[:2], 5, bank, "PDCCH before")
    await env.write("CTRL", CTRL_ENABLE)
    await env.settle({0: 1})
    env.last_job_cycles = int.from_bytes(env.peek(first.result_addr, J.HEADER_BYTES)[20:24], "little")
    await env.write("IRQ_STATUS", IRQ["DONE_HIGH"])
    await env.expect_reg("JOB_CYCLES_LAST", env.last_job_cycles, "after the first job")

    job = await env.post_pdcch(0x7102, cands, 5, bank, "PDCCH with 20 attempts", publish=False)
    env.hold_last_beats = {job.result_addr + len(job.expected.pack()) - 8}
    await env.publish_jobs(0)
    await held_retire(env, job, 0, 1, "PDCCH record of several bursts")
    env.expect(len(env.beats_in(env.write_log, job.result_addr, 4096)) > 16, "the PDCCH record fits one burst")

    uci = await env.post_uci_at(0x7103, 100, 400, "UCI", publish=False)
    env.hold_last_beats = {uci.result_addr + J.HEADER_BYTES - 8}
    await env.publish_jobs(1)
    await held_retire(env, uci, 1, 0, "UCI header")
    await env.settle({0: 2, 1: 1})
    env.check_results()
    env.check_uci_stream([uci], peer=False)
    env.finish()


# AXI4 MANAGER UNDER STALLS


@cocotb.test()
async def manager_stalls(dut):
    """Every m_axi channel stalled at random with long response delays, the LLR stream paused and the UCI consumer
    stalled. The block must hold each address and write beat with its valid until the handshake, and every record
    and packet must still match the model."""
    env = SpecEnv(dut, seed=703)
    await env.start()
    await env.setup_rings(high_size=3, low_size=3)
    env.set_backpressure(0.5)
    env.ram.junk = True
    env.ram.set_delays(0.7, latency=24, seed=704)
    rng = np.random.default_rng(703)
    cands = six_candidates() + [Candidate(32 + c % 8, 0, 12 + c, c % 4) for c in range(30)]
    packet = slot_packet(rng, 3, cands, 3, zero=((16, 2), (20, 1), (32, 8)))
    bank = packet.bank()
    await env.send(packet)
    await env.post_pdcch(0x7201, cands, 3, bank, "PDCCH with 36 entries")
    await env.post_pdcch(0x7202, cands[:3], 3, bank, "PDCCH with 3 entries")
    uci = [await env.post_uci_at(0x7210, 1000, 1050, "UCI 16-beat payload"),
           await env.post_uci_at(0x7211, 17, 250, "UCI CRC-6")]
    await env.write("CTRL", CTRL_ENABLE)
    await env.settle({0: 2, 1: 2}, timeout=300_000)
    env.check_results()
    env.check_uci_stream(uci, peer=False)
    cocotb.log.info(f"stalled m_axi offers per channel: {env.axi_stalls}")
    env.expect(min(env.axi_stalls.values()) >= 20, f"too few stalled m_axi offers to test: {env.axi_stalls}")
    env.finish()


# AXI4-LITE WRITE CHANNELS APART


@cocotb.test()
async def lite_channels_apart(dut):
    """AXI4-Lite writes whose address and data come up to 45 cycles apart in either order, a second write's
    address or data offered before the first write's other half, and reads in between, then 24 writes and 24 reads
    queued behind held responses. Every read returns the newest write that has taken effect, two cycles after its
    later handshake."""
    env = SpecEnv(dut, seed=704)
    await env.start()
    manager = env.axil
    rng = env.rng
    names = ("METRIC_THR", "SHADOW_MARGIN", "ERASE_THR", "IRQ_ENABLE")
    masks = {"METRIC_THR": 0xFFFF, "SHADOW_MARGIN": 0xFFF, "ERASE_THR": 0x3FFF, "IRQ_ENABLE": IRQ_ALL}
    history = {name: [(-10, await env.read(OFFSET[name]))] for name in names}
    accesses = []

    for step in range(40):
        batch = []
        at = manager.now() + 2
        gap = rng.choice((1, 3, 7, 12, 20, 30, 45)) * rng.choice((-1, 1))
        pair = step % 4 == 3
        count = 2 if pair else 1
        for part in range(count):
            name = rng.choice(names)
            value = rng.randrange(1 << 16)
            offset = 2 * part
            address_at = at + offset + max(0, -gap)
            data_at = at + offset + max(0, gap)
            write = manager.write_access(OFFSET[name] | rng.randrange(4), value, at=address_at, data_at=data_at)
            batch.append((name, write, value & masks[name]))
        for _ in range(rng.randrange(2, 6)):
            name = rng.choice(names)
            read = manager.read_access(OFFSET[name] | rng.randrange(4), at=at + rng.randrange(0, abs(gap) + 6))
            batch.append((name, read, None))
        manager.hold["b"] = (lambda k, end=at + rng.randrange(0, 30): k < end) if step % 3 == 0 else None
        for _, access, _ in batch:
            await manager.finish(access)
        accesses += batch
        manager.hold["b"] = None

    # 24 WRITES AND 24 READS WITH BOTH RESPONSES HELD
    # The port may stall its readies, but no request may be lost, answered twice or answered out of order.
    at = manager.now() + 2
    manager.hold["b"] = manager.hold["r"] = lambda k, end=at + 120: k < end
    batch = []
    for step in range(48):
        name = rng.choice(names)
        if step % 2:
            batch.append((name, manager.read_access(OFFSET[name] | rng.randrange(4), at=at + step // 4), None))
        else:
            value = rng.randrange(1 << 16)
            batch.append((name, manager.write_access(OFFSET[name], value, at=at + step // 4,
                                                     data_at=at + step // 4 + rng.randrange(-2, 3)),
                          value & masks[name]))
    for _, access, _ in batch:
        await manager.finish(access)
    manager.hold["b"] = manager.hold["r"] = None
    for kind in ("read", "write"):
        order = [access.response_window for _, access, _ in batch if access.kind == kind]
        env.expect(order == sorted(order) and order[0] >= at + 120, f"held {kind} responses out of order or early")
    accesses += batch

    writes = [(name, access, value) for name, access, value in accesses if access.kind == "write"]
    for name, access, value in writes:
        history[name].append((access.accepted, value))
    for name, access, _ in accesses:
        if access.kind != "read":
            continue
        visible = [v for k, v in sorted(history[name]) if k + 2 <= access.address_window]
        env.expect(access.rdata == visible[-1], f"{name} read in cycle {access.address_window} returned "
                                                f"0x{access.rdata:x}, expected 0x{visible[-1]:x}")
    order = [access.response_window for _, access, _ in writes]
    env.expect(order == sorted(order), "write responses out of write order")
    apart = [access.data_window - access.address_window for _, access, _ in writes]
    env.expect(min(apart) <= -30 and max(apart) >= 30, f"address and data never 30 cycles apart: {sorted(apart)}")
    for name in names:
        await env.expect_reg(name, sorted(history[name])[-1][1], "after the writes")
    env.finish()


# ONE-CYCLE RESET


async def first_cycle_accesses(dut, read_address, write_address, write_data):
    """Releases reset at a falling edge with a read and a write already offered on s_axil by hand. Returns the
    readies of the first cycle with rst_n high, the read response and data and the write response."""

    def port(name):
        return getattr(dut, f"s_axil_{name}")

    dut.rst_n.value = 1
    port("araddr").value = read_address
    port("awaddr").value = write_address
    port("wdata").value = write_data
    port("wstrb").value = 0xF
    for name in ("arprot", "awprot"):
        port(name).value = 0
    for name in ("arvalid", "awvalid", "wvalid", "rready", "bready"):
        port(name).value = 1
    await ReadOnly()
    readies = tuple(int(port(f"{name}ready").value) for name in ("ar", "aw", "w"))
    await FallingEdge(dut.clk)
    for name in ("arvalid", "awvalid", "wvalid"):
        port(name).value = 0
    read = write = None
    for _ in range(20):
        await ReadOnly()
        if read is None and int(port("rvalid").value):
            read = (int(port("rresp").value), int(port("rdata").value))
        if write is None and int(port("bvalid").value):
            write = int(port("bresp").value)
        await FallingEdge(dut.clk)
        if read is not None:
            port("rready").value = 0
        if write is not None:
            port("bready").value = 0
    return readies, read, write


@cocotb.test()
async def one_cycle_reset(dut):
    """A reset of one clock edge while an LLR packet streams into bank 1, a UCI packet is stalled in its middle with
    its result write waiting for a response, a descriptor read waits for its data, an AXI4-Lite write has its
    address taken and a read response is held. Every port goes quiet, a read and a write offered as rst_n rises
    complete at the first edge, the whole map reads its reset values, the next packet lands in bank 0 and jobs on
    both rings then run as after a long reset."""
    env = SpecEnv(dut, seed=705)
    await env.start()
    await env.setup_rings(high_size=3, low_size=3)
    manager = env.axil
    rng = np.random.default_rng(705)
    cands = six_candidates()

    # bank 0 complete, then a UCI packet held after a few beats with its record unanswered
    first = slot_packet(rng, 20, cands, 4, zero=((16, 2), (20, 1)))
    await env.send(first)
    env.ram.write_response_delay = 100_000
    env.uci.pause = True
    uci = await env.post_uci_at(0x7301, 1000, 1050, "UCI cut by reset")
    await env.write("CTRL", CTRL_ENABLE)
    await env.wait_status(16)
    env.uci.pause = False
    while len(env.open_packet) < 6:
        await RisingEdge(dut.clk)
    env.uci.pause = True
    for _ in range(2000):
        if env.result_writes(uci):
            break
        await ClockCycles(dut.clk, 4)
    env.expect(bool(env.result_writes(uci)), "the UCI record was never written")

    # a descriptor read held in flight and a packet streaming into bank 1
    env.ram.read_hold = lambda burst, beat: burst is not None and burst.address == env.ring_base[0]
    second = slot_packet(rng, 21, cands, 4)
    waiting = await env.post_pdcch(0x7302, cands, 21, second.bank(), "PDCCH whose descriptor read is held")
    for _ in range(2000):
        if any(b.address == waiting.desc_addr for b in env.ram.bursts):
            break
        await ClockCycles(dut.clk, 4)
    env.expect(any(b.address == waiting.desc_addr for b in env.ram.bursts), "the descriptor read never started")
    sending = cocotb.start_soon(env.send(second))
    await env.wait_status(LLR_ACTIVE, timeout=5_000)
    await ClockCycles(dut.clk, 200)
    got = await env.read("BANK1_STATUS")
    env.expect(got & 0x7FFFF == 21 | J.FILLING << 16, f"BANK1_STATUS 0x{got:x} while the second packet streams")

    status = await env.read("STATUS")
    env.expect(status & (BUSY | 16 | LLR_ACTIVE) == BUSY | 16 | LLR_ACTIVE and not status & 0xA,
               f"STATUS 0x{status:x} before the reset")

    # an AXI4-Lite write with its address taken, and a held read response
    manager.hold["r"] = lambda k: True
    read = manager.read_access(OFFSET["METRIC_THR"])
    write = manager.write_access(OFFSET["METRIC_THR"], 0x1357, at=manager.now(), data_at=manager.now() + 10_000)
    while read.address_window is None or write.address_window is None:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 3)
    manager.pause = True
    manager.hold["r"] = None

    # ONE EDGE OF RESET
    packet_before = len(env.open_packet)
    writes_before = len(env.write_log)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.i_slot_tick.value = 1  # sampled with the reset, so it must not count
    await FallingEdge(dut.clk)
    dut.i_slot_tick.value = 0
    readies, read_response, write_response = await first_cycle_accesses(dut, OFFSET["ID"], OFFSET["ERASE_THR"], 77)
    sending.cancel()
    env.llr.clear()
    env.ram.read_hold = None
    env.ram.write_response_delay = 0
    manager.pause = False
    env.producer = {0: 0, 1: 0}
    env.expect(readies == (1, 1, 1), f"arready, awready and wready {readies} in the first cycle after reset")
    env.expect(read_response == (0, 0x4B414C4D), f"first-cycle read of ID answered {read_response}")
    env.expect(write_response == 0, f"first-cycle write answered {write_response}")
    env.expect(read.resp is None and write.resp is None, "an access taken before the reset was answered")
    cut = env.open_packet
    env.open_packet = []
    env.expect(0 < packet_before < len(J.uci_beats(uci.bits)) and len(cut) == packet_before,
               f"UCI packet cut after {packet_before} beats, {len(cut)} seen before the next packet")

    # QUIET PORTS AND RESET VALUES
    axi_before, uci_before = env.axi_valid_cycles, env.uci_valid_cycles
    env.uci.pause = False
    model = RegisterModel()
    model.write(OFFSET["ERASE_THR"], 77)
    await check_map(env, model, "after one edge of reset", every_word=True)
    env.expect(env.axi_valid_cycles == axi_before, "an m_axi valid rose after the reset with ENABLE 0")
    env.expect(env.uci_valid_cycles == uci_before, "m_axis_uci offered a beat after the reset")
    env.expect(len(env.write_log) == writes_before, "memory written after the reset")
    bank_set = BankSet()
    third = slot_packet(rng, 22, cands, 4, zero=((16, 2), (20, 1)))
    await env.send(third)
    bank_set.packet(third)
    await env.expect_reg("BANK0_STATUS", bank_set.status_word(0), "first packet after the reset")
    await env.expect_reg("BANK1_STATUS", 0, "first packet after the reset")

    # JOBS AFTER THE RESET
    env.jobs = []
    await env.setup_rings(high_size=3, low_size=3)
    await env.write("ERASE_THR", 1)
    decode = await env.post_pdcch(0x7303, cands, 22, third.bank(), "PDCCH after the reset")
    again = await env.post_uci_at(0x7304, 1000, 1050, "UCI after the reset")
    await env.write("CTRL", CTRL_ENABLE)
    await env.settle({0: 1, 1: 1})
    env.check_results([decode, again])
    env.check_uci_stream([again], peer=False)
    late = [a for _, a, _ in env.write_log[writes_before:] if uci.result_addr <= a < uci.result_addr + 64]
    env.expect(not late, f"the cut UCI record was written again after the reset at {[hex(a) for a in late]}")
    env.finish()


# STROBES ON RING REGISTERS


async def run_empty(env, ring, count, tag):
    jobs = []
    for t in range(count):
        if ring == 0:
            jobs.append(await env.post_pdcch(tag + t, [], 0, None, f"empty PDCCH 0x{tag + t:x}"))
        else:
            jobs.append(await env.post_uci_at(tag + t, 11, 100, f"malformed UCI 0x{tag + t:x}"))
    return jobs


@cocotb.test()
async def ring_strobes(dut):
    """SIZE written through one byte lane while CONSUMER is not 0: a write in range after the byte merge clears
    both indices even when SIZE keeps its value, an out-of-range one changes nothing, and the next descriptor is
    read from entry 0. PRODUCER and the tick registers take their range check on the merged value."""
    env = SpecEnv(dut, seed=706)
    await env.start()
    await env.setup_rings(high_size=4, low_size=4)
    await env.write("CTRL", CTRL_ENABLE)

    for ring, prefix in enumerate(("HIGH", "LOW")):
        await run_empty(env, ring, 3, 0x7400 + 0x100 * ring)
        await env.settle({ring: 3})
        await env.write("CTRL", 0)
        await env.wait_idle()

        # a lane outside the field leaves SIZE at 4, which is in range, so both indices clear
        lane = (0b0010, 0b1000)[ring]
        await env.write(f"{prefix}_SIZE", 0, strb=lane)
        await env.expect_reg(f"{prefix}_SIZE", 4, f"{prefix}_SIZE through lane {lane:04b}")
        await env.expect_reg(f"{prefix}_PRODUCER", 0, f"{prefix}_SIZE through lane {lane:04b}")
        await env.expect_reg(f"{prefix}_CONSUMER", 0, f"{prefix}_SIZE through lane {lane:04b}")

        # the next job is read from entry 0
        env.producer[ring] = 0
        reads_before = len(env.read_log)
        await env.write("CTRL", CTRL_ENABLE)
        await run_empty(env, ring, 2, 0x7410 + 0x100 * ring)
        await env.settle({ring: 2})
        base = env.ring_base[ring]
        fetched = [a for _, a, _ in env.read_log[reads_before:] if base <= a < base + (J.DESC_BYTES << 4)]
        want = [base + 8 * beat for beat in range(16)]
        env.expect(fetched == want, f"{prefix} ring after the clear: descriptor beats {[hex(a) for a in fetched[::8]]},"
                                    f" expected entries 0 and 1 from 0x{base:x}")
        await env.write("CTRL", 0)
        await env.wait_idle()

        # SIZE 13 in lane 0 is out of range and clears nothing, SIZE 4 again in lane 0 clears both
        await env.write(f"{prefix}_SIZE", 0xFFFFFF0D, strb=0b0001)
        await env.expect_reg(f"{prefix}_SIZE", 4, "SIZE 13 through lane 0")
        await env.expect_reg(f"{prefix}_CONSUMER", 2, "SIZE 13 through lane 0")
        await env.expect_reg(f"{prefix}_PRODUCER", 2, "SIZE 13 through lane 0")
        await env.write(f"{prefix}_SIZE", 0x0D0D0D04, strb=0b0001)
        await env.expect_reg(f"{prefix}_CONSUMER", 0, "SIZE 4 written again through lane 0")
        await env.expect_reg(f"{prefix}_PRODUCER", 0, "SIZE 4 written again through lane 0")

        # PRODUCER merged over two lanes at SIZE 12 and SIZE 9
        await env.write(f"{prefix}_SIZE", 12)
        await env.write(f"{prefix}_PRODUCER", 0xFF, strb=0b0001)
        await env.write(f"{prefix}_PRODUCER", 0x0A00, strb=0b0010)
        await env.expect_reg(f"{prefix}_PRODUCER", 0xAFF, "PRODUCER merged at SIZE 12")
        await env.write(f"{prefix}_PRODUCER", 0x1000, strb=0b0010)
        await env.expect_reg(f"{prefix}_PRODUCER", 0x0FF, "PRODUCER with bit 12 in lane 1 at SIZE 12")
        await env.write(f"{prefix}_SIZE", 9)
        await env.write(f"{prefix}_PRODUCER", 0x1FF, strb=0b0011)
        await env.write(f"{prefix}_PRODUCER", 0x0200, strb=0b0010)
        await env.expect_reg(f"{prefix}_PRODUCER", 0x1FF, "PRODUCER 0x2FF merged at SIZE 9")
        await env.write(f"{prefix}_PRODUCER", 0xFFFF0000, strb=0b0001)
        await env.expect_reg(f"{prefix}_PRODUCER", 0x100, "PRODUCER lane 0 cleared at SIZE 9")
        await env.write(f"{prefix}_PRODUCER", 0)
        await env.write(f"{prefix}_SIZE", 4)
        env.producer[ring] = 0
        await env.write("CTRL", CTRL_ENABLE)

    # ABORT only through lane 0
    waiting = await env.post_pdcch(0x7420, six_candidates(), 0x4242, None, "PDCCH waiting for its bank")
    waiting.expected = J.all_skipped(waiting.raw, J.JOB_ABORTED)
    await env.wait_status(8, poll=4)
    await env.write("CTRL", 0xFFFFFFFF, strb=0b1110)
    await ClockCycles(dut.clk, 40)
    await env.expect_reg("STATUS", BUSY | 8, "ABORT written without lane 0")
    await env.expect_reg("CTRL", CTRL_ENABLE, "ABORT written without lane 0")
    await env.write("CTRL", CTRL_ENABLE | CTRL_ABORT, strb=0b0001)
    await env.wait_status(BUSY | 2, 0, poll=4)
    await env.expect_reg("CTRL", 0, "abort through lane 0")
    await env.expect_reg("HIGH_CONSUMER", env.producer[0], "abort through lane 0")
    got = await env.read("IRQ_STATUS")
    env.expect(got & IRQ["ABORT_DONE"], f"IRQ_STATUS 0x{got:x} after the abort")

    # ranged tick fields checked on the merged value
    await env.write("DEADLINE_TICKS", 0x0000_0010, strb=0b0001)
    await env.expect_reg("DEADLINE_TICKS", 1, "DEADLINE_TICKS field 0 after the merge")
    await env.write("DEADLINE_TICKS", 0x0000_0F00, strb=0b0010)
    await env.expect_reg("DEADLINE_TICKS", 1, "DEADLINE_TICKS with only lane 1")
    await env.write("WAIT_TICKS", 0xFFFF_FF1F, strb=0b0001)
    await env.expect_reg("WAIT_TICKS", 15, "WAIT_TICKS field 15 after the merge")
    await env.write("NORM_TARGET", 0x20, strb=0b0001)
    await env.expect_reg("NORM_TARGET", 8, "NORM_TARGET field 0 after the merge")
    env.check_results()
    env.finish()


# PRODUCER MOVED BACK


@cocotb.test()
async def producer_moved_back(dut):
    """PRODUCER moved back over a fetched job that waits for its bank. The block cannot tell, so once that job has
    retired it fetches on around the ring from CONSUMER until its fetch index meets PRODUCER."""
    env = SpecEnv(dut, seed=707)
    await env.start()
    await env.setup_rings(high_size=2, low_size=2)
    rng = np.random.default_rng(707)
    cands = six_candidates()
    packet = slot_packet(rng, 30, cands, 4, zero=((16, 2), (20, 1)))

    await env.write("CTRL", CTRL_ENABLE)
    waiting = await env.post_pdcch(0x7501, cands[:3], 30, packet.bank(), "job at entry 0")
    await env.wait_status(8)
    # entries 1 to 3 hold jobs that software never published
    behind = [await env.post_pdcch(0x7502 + t, [], 0, None, f"empty PDCCH at entry {t + 1}", publish=False)
              for t in range(3)]
    await env.write("HIGH_PRODUCER", 0)
    await env.expect_reg("HIGH_PRODUCER", 0, "PRODUCER moved back")
    await ClockCycles(dut.clk, 200)
    env.expect(not any(env.fetched(job) for job in behind), "an unpublished entry was read while the job waited")

    await env.send(packet)
    env.bank_ready([waiting], packet.bank())
    # CONSUMER passes 1 to 3 on its way back to 0, so the records show the end
    for _ in range(25_000):
        if all(env.result_writes(job) for job in [waiting] + behind):
            break
        await ClockCycles(dut.clk, 4)
    await env.wait_idle()
    await ClockCycles(dut.clk, 200)
    await env.expect_reg("HIGH_CONSUMER", 0, "after the fetch index met PRODUCER")
    await env.expect_reg("STATUS", 0, "after the fetch index met PRODUCER")
    env.check_results()
    base = env.ring_base[0]
    fetched = [(a - base) // J.DESC_BYTES for _, a, _ in env.read_log if base <= a < base + 4 * J.DESC_BYTES][::8]
    env.expect(fetched == [0, 1, 2, 3], f"descriptors read from entries {fetched}, expected [0, 1, 2, 3]")
    env.finish()


# ABORT AND EXPIRY


@cocotb.test()
async def abort_then_expiry(dut):
    """The tick that expires the bank of a decoding PDCCH job, from the cycle in which CTRL.ABORT takes effect to
    eight cycles after it. The job ends ABORTED and the expiry raises no DEADLINE. A tick well before the abort
    ends the job on its deadline instead, which raises and counts DEADLINE."""
    env = await start_meet(dut, seed=708, deadline=1)
    rng = np.random.default_rng(708)
    config = J.Config()
    deadlines = 0
    for trial, offset in enumerate((0, 1, 2, 3, 5, 8, -80, 0)):
        label = f"tick {offset} cycles from the abort"
        number = 0x800 + trial
        packet = short_packet(rng, number, LONG_CANDS)
        await env.send(packet)
        await env.enable()
        job = await env.post_decode(PdcchJob(0x7600 + trial, RNTIS[:2], LONG_CANDS, 8, number, SCRAMBLE),
                                    packet.bank(), config, label)
        full = J.outcomes(job.raw, job.cand_raw, packet.bank(), config)
        await env.wait_status(4, poll=4)
        await ClockCycles(dut.clk, 400 + 37 * trial)
        await env.write("IRQ_STATUS", IRQ["DONE_HIGH"] | IRQ["ABORT_DONE"] | IRQ["DEADLINE"])

        at = window() + 4
        abort = env.axil.write_access(OFFSET["CTRL"], CTRL_ABORT, at=at - min(offset, 0))
        env.tick_at.add(at + 1 + max(offset, 0))
        await env.axil.finish(abort)
        await env.wait_status(2, 0, poll=4)
        await env.wait_idle()
        tick = min(env.tick_at)
        env.tick_at.clear()
        meet = tick - (abort.accepted + 1)
        label = f"tick {meet} cycles from the abort"
        got = env.read_result(job.result_addr)
        status = got[4] & 7
        words = [await env.read(f"BANK{b}_STATUS") for b in (0, 1)]
        state = [word >> 16 & 3 for word in words if word & 0xFFFF == number]
        env.expect(state == [J.EXPIRED], f"{label}: the job's bank in state {state} after the tick")
        if meet >= 0:
            stop = J.infer_stop(got, J.JOB_ABORTED)
            env.expect(J.legal_stop(full, stop), f"{label}: stop {stop} is not one the abort allows")
            job.expected = J.decode_job(job.raw, job.cand_raw, packet.bank(), config, stop=stop, full=full)
            env.expect(status == J.JOB_ABORTED, f"{label}: job status {status}, expected ABORTED")
            want = IRQ["DONE_HIGH"] | IRQ["ABORT_DONE"]
        else:
            stop = J.infer_stop(got, J.JOB_OK)
            env.expect(J.legal_stop(full, stop), f"{label}: stop {stop} is not one the deadline allows")
            job.expected = J.decode_job(job.raw, job.cand_raw, packet.bank(), config, stop=stop, full=full)
            env.expect(status == J.JOB_OK, f"{label}: job status {status}, expected OK")
            deadlines += 1
            want = IRQ["DONE_HIGH"] | IRQ["ABORT_DONE"] | IRQ["DEADLINE"]
        await env.expect_reg("IRQ_STATUS", want, label)
        await env.expect_reg("ERR_COUNT_DEADLINE", deadlines, label)
    env.check_results()
    env.finish()


# SHORT AND LONG PACKETS


def beat_packet(rng, slot, beats):
    return LlrPacket(slot=slot, llrs=rng.integers(-128, 128, 8 * beats).astype(np.int64))


@cocotb.test()
async def packet_lengths(dut):
    """Three one-beat packets back to back, whose first beat is also their tlast beat, then a 14-beat packet with
    one complete CCE, each picking its bank by the rules. Jobs on the empty banks end with MALFORMED attempts, a
    decode on the one CCE runs, the ticks count down and expire every bank, and packets of 1,728 and 1,729 beats
    drop nothing and one beat."""
    env = await start_meet(dut, seed=709, deadline=3)
    rng = np.random.default_rng(709)
    config = J.Config()
    banks = BankSet(deadline_ticks=3)

    async def check_banks(label):
        for b in (0, 1):
            await env.expect_reg(f"BANK{b}_STATUS", banks.status_word(b), label)

    # ONE-BEAT PACKETS
    start = len(env.llr_beats)
    singles = [beat_packet(rng, 50 + p, 1) for p in range(3)]
    for packet in singles:
        await env.llr.send(env.llr_frame(packet))
    await env.llr.wait()
    await ClockCycles(dut.clk, 4)
    windows = [beat[0] for beat in env.llr_beats[start:]]
    env.expect(len(windows) == 3 and windows[2] - windows[0] == 2 and
               all(beat[3] for beat in env.llr_beats[start:]), f"one-beat packets taken at {windows}")
    for packet in singles:
        banks.packet(packet)
    await check_banks("three one-beat packets")
    await env.expect_reg("STATUS", 0, "after the one-beat packets")

    # ONE COMPLETE CCE
    cands = [Candidate(0, 0, 12, 0), Candidate(1, 0, 12, 1)]
    slot = SlotBuilder(rng, cces=2)
    place_dcis(rng, slot, cands[:1], [RNTIS[0]], sigma=2.0)
    one_cce = slot.packet(53, beats=14)
    await env.send(one_cce)
    banks.packet(one_cce)
    await check_banks("a 14-beat packet")
    on_cce = await env.post_decode(PdcchJob(0x7701, RNTIS, cands, 4, 53, SCRAMBLE), one_cce.bank(), config,
                                   "PDCCH on one complete CCE")
    env.expect(on_cce.expected.attempts[1].status == J.ATT["MALFORMED"], "the model does not find the short packet")
    empty_bank = banks.contents[banks.match(52)]
    await env.post_decode(PdcchJob(0x7702, RNTIS, cands[:1], 4, 52, SCRAMBLE), empty_bank, config,
                          "PDCCH on a bank without CCEs")
    await env.post_decode(PbchJob(0x7703, first_cce=0, n_id_cell=5, slot=52), empty_bank, config,
                          "PBCH on a bank without CCEs")
    await env.enable()
    await env.wait_consumer(0, 3, poll=16)
    await env.wait_idle()

    # TICKS DOWN TO EXPIRY
    for tick in range(3):
        await env.tick()
        banks.tick()
        await check_banks(f"after tick {tick + 1}")

    # FULL BANK AND ONE BEAT PAST IT
    for beats, dropped in ((J.BANK_BEATS, 0), (J.BANK_BEATS + 1, 1)):
        packet = SlotBuilder(rng).packet(60 + dropped, beats=beats)
        await env.send(packet)
        banks.packet(packet)
        await check_banks(f"a packet of {beats} beats")
        await env.expect_reg("DROPPED_BEATS", dropped, f"a packet of {beats} beats")
        await env.expect_reg("ERR_COUNT_OVERFLOW", dropped, f"a packet of {beats} beats")
    await env.expect_reg("IRQ_STATUS", IRQ["DONE_HIGH"] | IRQ["OVERFLOW"], "end")
    await env.expect_reg("SLOT_TICK_COUNT", 3, "end")
    env.check_results()
    env.finish()


# WRITES TO READ-ONLY REGISTERS IN TRAFFIC


RO_TARGETS = ("STATUS", "HIGH_CONSUMER", "LOW_CONSUMER", "SLOT_TICK_COUNT", "JOB_CYCLES_LAST", "ATTEMPT_CYCLES_LAST",
              "BANK0_STATUS", "BANK1_STATUS", "FETCH_ERR_INFO", "FETCH_ERR_ADDR_LO", "FETCH_ERR_ADDR_HI",
              "RESULT_ERR_ADDR_LO", "RESULT_ERR_ADDR_HI", "ID", "VERSION")


async def hammer(env, stop, effects):
    """Writes all ones to read-only registers, 0 to IRQ_STATUS, ENABLE to CTRL and junk to unmapped words, back to
    back, and keeps the window in which each write meets the events."""
    rng = env.rng
    targets = [(OFFSET[name], 0xFFFFFFFF) for name in RO_TARGETS] + \
        [(OFFSET["IRQ_STATUS"], 0), (OFFSET["CTRL"], CTRL_ENABLE), (0x01C, 0xFFFFFFFF), (0x0E4, 0xFFFFFFFF),
         (RESERVED_COUNTER, 0xFFFFFFFF), (OFFSET["IRQ_STATUS"], RESERVED_CAUSE)]
    while not stop["now"]:
        address, value = rng.choice(targets)
        access = await env.axil.write_dword(address | rng.randrange(4), value, strb=rng.choice((0xF, 0xF, 0x3, 0xC)))
        effects.append((address, access.accepted + 1))


async def ticker(env, stop):
    rng = env.rng
    while not stop["now"]:
        await ClockCycles(env.dut.clk, rng.randrange(12, 30))
        if not stop["now"]:
            await env.tick(gap=0)


@cocotb.test()
async def ro_writes_in_traffic(dut):
    """Writes to the read-only registers, zero writes to IRQ_STATUS and ENABLE writes to CTRL, back to back through
    a stream of empty, malformed and UCI jobs, failing descriptor reads, slot ticks and a decode. The
    writes must change nothing, so every index step, tick, count, log and cycle register must still land."""
    env = SpecEnv(dut, seed=710)
    await env.start()
    await env.setup_rings(high_size=6, low_size=6)
    rng = np.random.default_rng(710)
    stop = {"now": False}
    effects = []
    await env.write("CTRL", CTRL_ENABLE)
    writer = cocotb.start_soon(hammer(env, stop, effects))
    ticks = cocotb.start_soon(ticker(env, stop))

    # PHASE 1: JOBS WITHOUT A BANK, WITH TICKS
    counts = {"MALFORMED": 0, "FETCH": 0}
    failed = None
    for t in range(40):
        if t % 5 == 4:
            index = env.producer[0]
            env.ram.add_error("read", env.ring_base[0] + J.DESC_BYTES * index, J.DESC_BYTES, SLVERR,
                              beats=(t % 8,))
            await env.post(0, env.junk(), publish=False)
            counts["FETCH"] += 1
            failed = index
        elif t % 3 == 0:
            await env.post_pdcch(0x7800 + t, [], 0, None, f"empty PDCCH {t}", publish=False)
        else:
            job = malformed_high(0x7800 + t, t)
            job.result_addr = env.address_field(env.result_slot(0))
            if isinstance(job, PdcchJob):
                job.cand_addr = env.alloc(8)
            raw = job.pack(env.junk())
            await env.post_job(0, raw, f"malformed {t}", job.result_addr & ((1 << 40) - 8), J.empty_job(raw, 0),
                               publish=False)
            counts["MALFORMED"] += 1
    for t in range(24):
        if t % 3 == 0:
            job = low_job(0x7900 + t, t)
            job.result_addr = env.address_field(env.result_slot(0))
            job.payload_addr = env.alloc(8)
            raw = job.pack(env.junk())
            expected = J.empty_job(raw, 1)
            counts["MALFORMED"] += 1
            await env.post_job(1, raw, f"refused UCI {t}", job.result_addr & ((1 << 40) - 8), expected, publish=False)
        else:
            await env.post_uci_at(0x7900 + t, 12 + t, 64 + 8 * t, f"UCI {t}", publish=False)
    await env.publish_jobs(0)
    await env.publish_jobs(1)
    await env.settle({0: 40, 1: 24})

    # PHASE 2: A DECODE WITHOUT TICKS
    stop["now"] = True
    await ticks
    stop["now"] = False
    ticks_sent = env.tick_count
    cands = six_candidates()
    packet = slot_packet(rng, 11, cands, 4, zero=((16, 2), (20, 1)))
    await env.send(packet)
    banks = BankSet()
    banks.packet(packet)
    decode = await env.post_pdcch(0x7A00, cands, 11, packet.bank(), "PDCCH")
    await env.settle({0: 41})
    stop["now"] = True
    await writer

    # EVERY UPDATE LANDED
    env.check_results()
    env.check_uci_stream([job for job in env.jobs if job.ring == 1], peer=False)
    header = env.peek(decode.result_addr, J.HEADER_BYTES)
    records = J.unpack_result(env.read_result(decode.result_addr))["records"]
    decoded = [r for r in records if r["status"] in J.DECODED]
    await env.expect_reg("HIGH_CONSUMER", 41, "end")
    await env.expect_reg("LOW_CONSUMER", 24, "end")
    await env.expect_reg("SLOT_TICK_COUNT", ticks_sent, "end")
    await env.expect_reg("JOB_CYCLES_LAST", int.from_bytes(header[20:24], "little"), "end")
    await env.expect_reg("ATTEMPT_CYCLES_LAST", decoded[-1]["cycles"], "end")
    await env.expect_reg("FETCH_ERR_INFO", failed, "end")
    await env.expect_reg("FETCH_ERR_ADDR_LO", (env.ring_base[0] + J.DESC_BYTES * failed) & 0xFFFFFFFF, "end")
    await env.expect_reg("FETCH_ERR_ADDR_HI", env.ring_base[0] >> 32, "end")
    for cause in ("MALFORMED", "FETCH"):
        await env.expect_reg(f"ERR_COUNT_{cause}", counts[cause], "end")
    await env.expect_reg(RESERVED_COUNTER, 0, "end")
    for b in (0, 1):
        await env.expect_reg(f"BANK{b}_STATUS", banks.status_word(b), "end")
    await env.expect_reg("IRQ_STATUS", IRQ["DONE_HIGH"] | IRQ["DONE_LOW"] | IRQ["FETCH_ERROR"] | IRQ["MALFORMED"],
                         "end")
    await env.expect_reg("CTRL", CTRL_ENABLE, "end")

    # the writes must have met the updates they could have lost
    near = sum(1 for address, k in effects if address in (OFFSET["HIGH_CONSUMER"], OFFSET["LOW_CONSUMER"])
               and any(0 <= k - r <= 3 for r in env.responses))
    cocotb.log.info(f"{len(effects)} writes, {near} to a CONSUMER within 3 cycles of an m_axi response, "
                    f"{ticks_sent} ticks")
    env.expect(near >= 4, f"only {near} CONSUMER writes met an m_axi response")
    env.finish()


# RING LOCK FROM EACH SOURCE OF BUSY


async def locked_rings(env, label):
    """With ENABLE 0 and STATUS.BUSY 1, BASE and SIZE of both rings ignore writes and PRODUCER takes them."""
    status = await env.read("STATUS")
    env.expect(status & BUSY, f"{label}: STATUS 0x{status:x} without BUSY")
    await env.expect_reg("CTRL", 0, label)
    for ring, prefix in enumerate(("HIGH", "LOW")):
        for field, value in (("BASE_LO", 0x12345640), ("BASE_HI", 0x33), ("SIZE", 5)):
            before = await env.read(f"{prefix}_{field}")
            await env.write(f"{prefix}_{field}", value)
            await env.expect_reg(f"{prefix}_{field}", before, f"{label}: {prefix}_{field} written while BUSY")
        await env.write(f"{prefix}_PRODUCER", (env.producer[ring] + 5) % 16)
        await env.expect_reg(f"{prefix}_PRODUCER", (env.producer[ring] + 5) % 16, f"{label}: PRODUCER while BUSY")
        await env.publish(ring)


@cocotb.test()
async def busy_locks_rings(dut):
    """STATUS.BUSY from each of its sources keeps BASE and SIZE of both rings from taking writes while ENABLE is 0:
    a descriptor read, a candidate-list read and a UCI payload read held in flight, and a result write waiting for
    its response on each ring. Each job then retires on its own ring and address."""
    env = SpecEnv(dut, seed=711)
    await env.start()
    await env.setup_rings(high_size=4, low_size=4)
    rng = np.random.default_rng(711)
    cands = six_candidates()
    packet = slot_packet(rng, 12, cands, 4, zero=((16, 2), (20, 1)))
    await env.send(packet)
    retired = {0: 0, 1: 0}

    def decode():
        return env.post_pdcch(0x7B00 + sum(retired.values()), cands, 12, packet.bank(), "PDCCH")

    def uci():
        return env.post_uci_at(0x7B10 + sum(retired.values()), 300, 700, "UCI")

    def started(channel, address):
        return any(b.channel == channel and b.address <= address < b.address + 8 * b.beats for b in env.ram.bursts)

    for label, ring, post, held in (
            ("descriptor read held", 0, decode, lambda job: job.desc_addr),
            ("candidate-list read held", 0, decode, lambda job: job.read_addr),
            ("UCI payload read held", 1, uci, lambda job: job.read_addr),
            ("PDCCH result response held", 0, decode, None),
            ("UCI result response held", 1, uci, None)):
        await env.write("CTRL", CTRL_ENABLE)
        job = await post()
        if held is not None:
            channel, address = "read", held(job)
            env.ram.read_hold = lambda burst, beat, address=address: burst.address == address
        else:
            channel, address = "write", job.result_addr + len(job.expected.pack()) - 8
            env.hold_last_beats = {address}
        for _ in range(5000):
            if started(channel, address):
                break
            await ClockCycles(dut.clk, 2)
        env.expect(started(channel, address), f"{label}: the {channel} of 0x{address:x} never started")
        await env.write("CTRL", 0)
        await locked_rings(env, label)
        env.ram.read_hold = None
        env.hold_last_beats = None
        retired[ring] += 1
        await env.settle({ring: retired[ring]})
        await env.expect_reg(f"{('HIGH', 'LOW')[ring]}_CONSUMER", retired[ring], f"{label}: after the job")

    env.check_results()
    env.check_uci_stream([job for job in env.jobs if job.ring == 1], peer=False)
    env.finish()


# JOBS THAT NEVER STARTED


@cocotb.test()
async def never_started(dut):
    """A job that never reaches the engine, ended STALE_SLOT by WAIT_TICKS, STALE_SLOT by a later slot or ABORTED
    while it waits, has CYCLES 0 in its header and sets JOB_CYCLES_LAST to 0. A decode between them sets it to its
    own CYCLES again."""
    env = SpecEnv(dut, seed=712)
    await env.start()
    await env.setup_rings(high_size=3, low_size=3)
    await env.configure(wait=2, deadline=15)
    rng = np.random.default_rng(712)
    cands = six_candidates()
    await env.write("CTRL", CTRL_ENABLE)
    retired = 0

    async def decode(slot):
        nonlocal retired
        packet = slot_packet(rng, slot, cands, 4, zero=((16, 2), (20, 1)))
        await env.send(packet)
        job = await env.post_pdcch(0x7C00 + retired, cands, slot, packet.bank(), f"PDCCH for slot {slot}")
        retired += 1
        await env.settle({0: retired})
        cycles = int.from_bytes(env.peek(job.result_addr, J.HEADER_BYTES)[20:24], "little")
        env.expect(cycles > 0, f"{job.label}: CYCLES 0")
        await env.expect_reg("JOB_CYCLES_LAST", cycles, job.label)

    async def never(label, end, status):
        nonlocal retired
        job = await env.post_pdcch(0x7C00 + retired, cands, 0x3000 + retired, None, label)
        job.expected = J.all_skipped(job.raw, status)
        await env.wait_status(8, poll=4)
        await end()
        retired += 1
        await env.settle({0: retired})
        await env.expect_reg("JOB_CYCLES_LAST", 0, label)

    async def ticks():
        await env.tick(2)

    async def later_slot():
        await env.send(slot_packet(rng, 0x3000 + retired + 1, cands, 0))

    async def abort():
        await env.write("CTRL", CTRL_ABORT)
        await env.wait_status(2, 0, poll=4)
        await env.write("CTRL", CTRL_ENABLE)

    await decode(40)
    await never("STALE_SLOT at WAIT_TICKS", ticks, J.JOB_STALE_SLOT)
    await decode(41)
    await never("STALE_SLOT at a later slot", later_slot, J.JOB_STALE_SLOT)
    await decode(42)
    await never("ABORTED while waiting", abort, J.JOB_ABORTED)
    env.check_results()
    for job in env.jobs[1::2]:
        cycles = int.from_bytes(env.peek(job.result_addr, J.HEADER_BYTES)[20:24], "little")
        env.expect(cycles == 0, f"{job.label}: CYCLES {cycles} for a job that never started")
    env.finish()


# CLEARS AT EACH COUNTED CAUSE


async def post_cause(env, cause, tag):
    """Posts one job that raises `cause` once published. Returns its ring, or None for the tick-driven cause."""
    config = J.Config()
    base = env.ring_base[0] + J.DESC_BYTES * env.producer[0]
    if cause == "FETCH":
        env.ram.add_error("read", base, J.DESC_BYTES, SLVERR, beats=(7,), bursts=1)
        await env.post(0, bytes(env.rng.randrange(256) for _ in range(J.DESC_BYTES)), publish=False)
        return 0
    if cause == "MALFORMED":
        await env.post_uci(tag, [tag >> b & 1 for b in range(1013)], 1035, publish=False)
        return 1
    cands = [] if cause == "RESULT" else [Candidate(0, 1, 20, 0), Candidate(2, 1, 30, 1), Candidate(4, 0, 12, 2)]
    job = await env.post_decode(PdcchJob(tag, RNTIS[:2], cands, 4, 0x5000 + tag % 0x100, SCRAMBLE), None, config,
                                f"{cause} job 0x{tag:x}", publish=cause == "STALE_SLOT")
    if cause == "AXI":
        env.ram.add_error("read", job.read_addr, J.CAND_BYTES, DECERR, bursts=1)
        job.expected = J.all_skipped(job.raw, J.JOB_AXI_ERROR)
    if cause == "RESULT":
        env.ram.add_error("write", job.result_addr, J.HEADER_BYTES, SLVERR, bursts=1)
    if cause == "STALE_SLOT":
        job.expected = J.all_skipped(job.raw, J.JOB_STALE_SLOT)
        await env.wait_status(8, poll=4)
    return 0


@cocotb.test()
async def clears_meet_causes(dut):
    """ERR_COUNT_FETCH, ERR_COUNT_AXI, ERR_COUNT_RESULT, ERR_COUNT_STALE_SLOT and ERR_COUNT_MALFORMED cleared from
    two cycles before to two cycles after the cycle of their cause, and the IRQ_STATUS bit of each cleared from one
    cycle before to one after. The clear applies first and the set wins, so both read 1 up to the cycle of the
    cause and 0 after it. The cycle of the cause is where o_irq rises less one."""
    env = await start_meet(dut, seed=713, high_size=4, low_size=4, deadline=15, wait=1, memory="error")
    await env.enable()
    tag = 0x7D00
    for cause in ("FETCH", "AXI", "RESULT", "STALE_SLOT", "MALFORMED"):
        bit = IRQ["STALE_SLOT" if cause == "STALE_SLOT" else f"{cause}_ERROR" if cause in ("FETCH", "AXI", "RESULT")
                  else cause]
        counter = f"ERR_COUNT_{cause}"
        await env.write("IRQ_ENABLE", bit)
        delta = None
        count = await env.read(counter)
        seen = set()
        trials = [(None, None), (None, None)] + [(counter, o) for o in (0, -1, 1, -2, 2)] + \
            [("IRQ_STATUS", o) for o in (0, -1, 1)]
        for trial, (target, offset) in enumerate(trials):
            tag += 1
            await env.write("IRQ_STATUS", IRQ_ALL)
            ring = await post_cause(env, cause, tag)
            await ClockCycles(dut.clk, 8)
            at = window() + 4
            if cause == "STALE_SLOT":
                env.tick_at.add(at)
                trigger = None
            else:
                trigger = env.axil.write_access(env.offset(f"{('HIGH', 'LOW')[ring]}_PRODUCER"), env.producer[ring],
                                                at=at)
            clear = None
            if target is not None:
                clear = env.axil.write_access(env.offset(target), bit if target == "IRQ_STATUS" else 0,
                                              at=at + delta + offset - 1)
            if trigger is not None:
                await env.axil.finish(trigger)
                start = trigger.accepted
            else:
                start = at
            if clear is not None:
                await env.axil.finish(clear)
            await env.wait_consumer(ring, env.producer[ring], poll=16)
            await ClockCycles(dut.clk, 20)
            env.tick_at.clear()
            rise = env.irq_rise_after(start)
            if rise is None:
                raise env.failure(f"{cause} trial {trial}: o_irq never rose")
            event = rise - 1
            if target is None:
                env.expect(delta in (None, event - start), f"{cause}: the two calibration runs put the cause "
                                                           f"{delta} and {event - start} cycles after the trigger")
                delta = event - start
                count += 1
                await env.expect_reg(counter, count, f"{cause} calibration {trial}")
                continue
            meet = clear.accepted + 1 - event
            seen.add((target == counter, sign(meet)))
            label = f"{target} cleared {meet} cycles from the {cause} cause"
            if target == counter:
                count = 1 if meet <= 0 else 0
                await env.expect_reg(counter, count, label)
            else:
                count += 1
                await env.expect_reg(counter, count, label)
                got = await env.read("IRQ_STATUS")
                env.expect(bool(got & bit) == (meet <= 0), f"{label}: IRQ_STATUS 0x{got:x}")
        cocotb.log.info(f"{cause}: cause {delta} cycles after its trigger, clears met it at {sorted(seen)}")
        env.expect({(True, -1), (True, 0), (True, 1), (False, -1), (False, 0), (False, 1)} <= seen,
                   f"{cause}: clears met the cause only at {sorted(seen)}")
    await env.wait_idle()
    env.check_results()
    env.finish()


# CONFIGURATION HELD PER JOB


@cocotb.test()
async def config_held_per_job(dut):
    """METRIC_THR, ERASE_THR, NORM_TARGET and SHADOW_MARGIN written after a PDCCH job's first attempt has ended. Every
    attempt of that job keeps the values it started with, and the next job takes the new ones. A job waiting for
    its bank when they are written has not started, so it takes them too."""
    env = SpecEnv(dut, seed=714)
    await env.start()
    await env.setup_rings(high_size=3, low_size=3)
    rng = np.random.default_rng(714)
    old = J.Config()
    new = J.Config(metric_thr=300, erase_thr=2200, norm_target=13, shadow_margin=0)
    values = {"METRIC_THR": new.metric_thr, "ERASE_THR": new.erase_thr, "NORM_TARGET": new.norm_target,
              "SHADOW_MARGIN": new.shadow_margin}
    cands = LONG_CANDS
    packet = short_packet(rng, 0x90, cands)
    bank = packet.bank()
    await env.send(packet)

    async def write_all(config):
        for name, value in (("METRIC_THR", config.metric_thr), ("ERASE_THR", config.erase_thr),
                            ("NORM_TARGET", config.norm_target), ("SHADOW_MARGIN", config.shadow_margin)):
            await env.write(name, value)

    # the two settings must give other records, or the test shows nothing
    raw_probe = PdcchJob(0, RNTIS, cands, 8, 0x90, SCRAMBLE)
    probe_raw = raw_probe.pack()
    probe_cands = raw_probe.pack_candidates()
    env.expect(J.decode_job(probe_raw, probe_cands, bank, old).pack() != J.decode_job(probe_raw, probe_cands, bank,
                                                                                      new).pack(),
               "the old and new configuration give the same records")

    # WRITTEN AFTER THE FIRST ATTEMPT
    await env.write("CTRL", CTRL_ENABLE)
    await env.post_pdcch(0x7E01, cands, 0x90, bank, "PDCCH running over the writes")
    for _ in range(5000):
        if await env.read("ATTEMPT_CYCLES_LAST"):
            break
        await ClockCycles(dut.clk, 4)
    await write_all(new)
    await env.expect_reg("HIGH_CONSUMER", 0, "the writes landed after the job retired, so the test shows nothing")
    second = await env.post_pdcch(0x7E02, cands, 0x90, bank, "PDCCH after the writes")
    second.expected = J.decode_job(second.raw, second.cand_raw, bank, new)
    await env.settle({0: 2})
    for name, value in values.items():
        await env.expect_reg(name, value, "after the first two jobs")

    # WRITTEN WHILE A JOB WAITS FOR ITS BANK
    await write_all(old)
    later = short_packet(rng, 0x91, cands)
    waiting = await env.post_pdcch(0x7E03, cands, 0x91, later.bank(), "PDCCH waiting over the writes")
    waiting.expected = J.decode_job(waiting.raw, waiting.cand_raw, later.bank(), new)
    await env.wait_status(8, poll=4)
    await write_all(new)
    await env.send(later)
    await env.settle({0: 3})
    env.check_results()
    env.finish()


# BANK RELEASE BEFORE THE RECORD


@cocotb.test()
async def bank_free_before_record(dut):
    """A decode job holds its bank until its decode has finished, which is before its record is written. With the
    record's last write response held, IN_USE has cleared, and a packet that needs the job's bank as the older
    READY one is taken at once and lands there."""
    env = SpecEnv(dut, seed=715)
    await env.start()
    await env.setup_rings(high_size=3, low_size=3)
    env.HOLD_CYCLES = 3000
    rng = np.random.default_rng(715)
    cands = six_candidates()
    banks = BankSet()
    older = slot_packet(rng, 0xA0, cands, 4, zero=((16, 2), (20, 1)))
    newer = slot_packet(rng, 0xA1, cands, 2)
    for packet in (older, newer):
        await env.send(packet)
        banks.packet(packet)
    await env.write("CTRL", CTRL_ENABLE)
    job = await env.post_pdcch(0x7F01, cands, 0xA0, older.bank(), "PDCCH on the older bank", publish=False)
    last = job.result_addr + len(job.expected.pack()) - 8
    env.hold_last_beats = {last}
    await env.publish_jobs(0)

    # IN USE ONCE THE FIRST ATTEMPT HAS ENDED
    for _ in range(5000):
        if await env.read("ATTEMPT_CYCLES_LAST"):
            break
        await ClockCycles(dut.clk, 4)
    got = await env.read("BANK0_STATUS")
    env.expect(got >> 18 & 1, f"BANK0_STATUS 0x{got:x} without IN_USE while its job decodes")

    def held():
        return next((b for b in env.ram.bursts if b.channel == "write" and b.address <= last < b.address + 8 * b.beats),
                    None)

    for _ in range(10_000):
        if held() is not None:
            break
        await ClockCycles(dut.clk, 4)
    env.expect(held() is not None and held().done_cycle is None, "the record's last burst was not held")
    status = await env.read("STATUS")
    env.expect(status & BUSY, f"STATUS 0x{status:x} with the record's last response held")
    await env.expect_reg("BANK0_STATUS", banks.status_word(0), "decode finished, record not answered")

    # THE NEXT PACKET TAKES THE OLDER BANK AT ONCE
    third = slot_packet(rng, 0xA2, cands, 1)
    await env.send(third)
    banks.packet(third)
    env.expect(held().done_cycle is None, "the packet waited for the record's write response")
    await env.expect_reg("BANK0_STATUS", banks.status_word(0), "third packet")
    await env.expect_reg("BANK1_STATUS", banks.status_word(1), "third packet")
    await env.expect_reg("HIGH_CONSUMER", 0, "third packet")
    env.hold_last_beats = None
    await env.settle({0: 1}, timeout=20_000)
    env.check_results()
    env.finish()


# BASE MOVED WITHOUT A SIZE WRITE


@cocotb.test()
async def base_moved(dut):
    """BASE_LO and BASE_HI rewritten while the block is idle, without a SIZE write, so CONSUMER keeps its value. The
    next descriptor is read from the new BASE + 64 CONSUMER, on both rings, after a move of BASE_LO alone, of
    BASE_HI alone and of both."""
    env = SpecEnv(dut, seed=716)
    await env.start()
    await env.setup_rings(high_size=3, low_size=3)
    await env.write("CTRL", CTRL_ENABLE)
    reads = []
    for move, (low_bits, high_bits) in enumerate(((True, False), (False, True), (True, True))):
        for ring, prefix in enumerate(("HIGH", "LOW")):
            await run_empty(env, ring, 2, 0x8000 + 0x100 * move + 0x10 * ring)
            await env.settle({ring: env.producer[ring]})
            await env.write("CTRL", 0)
            await env.wait_idle()

            old = env.ring_base[ring]
            line = (0x60 + 2 * move + ring) << 32
            moved = old
            if low_bits:
                moved = moved & ~0xFFFFFFFF | (line - 0x800 + 0x40 * move) & 0xFFFFFFFF
            if high_bits:
                moved = moved & 0xFFFFFFFF | line & ~0xFFFFFFFF
            env.windows.append((moved, moved + (J.DESC_BYTES << 3)))
            if low_bits:
                await env.write(f"{prefix}_BASE_LO", moved & 0xFFFFFFFF)
            if high_bits:
                await env.write(f"{prefix}_BASE_HI", moved >> 32)
            consumer = await env.read(f"{prefix}_CONSUMER")
            env.expect(consumer == env.producer[ring], f"{prefix}: CONSUMER {consumer} changed by a BASE write")
            env.ring_base[ring] = moved

            before = len(env.read_log)
            await env.write("CTRL", CTRL_ENABLE)
            job = (await run_empty(env, ring, 1, 0x8080 + 0x100 * move + 0x10 * ring))[0]
            await env.settle({ring: env.producer[ring]})
            fetched = sorted({a & ~0x3F for _, a, _ in env.read_log[before:] if a & ~0x3F != job.result_addr & ~0x3F})
            reads.append(fetched)
            env.expect(fetched == [moved + J.DESC_BYTES * consumer],
                       f"{prefix} ring, BASE moved from 0x{old:x} to 0x{moved:x} with CONSUMER {consumer}: "
                       f"descriptor read at {[hex(a) for a in fetched]}")
    env.check_results()
    env.finish()


# POWER-ON RESET OF ONE EDGE


@cocotb.test()
async def power_on_one_edge(dut):
    """A power-on reset of a single clock edge over the random initial state. No port offers anything before
    ENABLE, the map reads its reset values, the first packet lands in bank 0 and jobs on both rings match the
    model."""
    env = SpecEnv(dut, seed=717)
    for name in ("s_axis_llr_tvalid", "m_axis_uci_tready", "i_slot_tick"):
        getattr(dut, name).value = 0
    await env.start(reset_cycles=1)
    env.expect(env.reset_cycles == 1, f"{env.reset_cycles} edges in reset")
    await check_map(env, RegisterModel(), "after one edge of power-on reset", every_word=True)
    env.expect(env.axi_valid_cycles == 0 and env.uci_valid_cycles == 0,
               f"m_axi valids high in {env.axi_valid_cycles} cycles and m_axis_uci in {env.uci_valid_cycles} before "
               f"ENABLE")
    env.expect(not env.read_log and not env.write_log, "memory accessed before ENABLE")

    rng = np.random.default_rng(717)
    cands = six_candidates()
    packet = slot_packet(rng, 0xB0, cands, 4, zero=((16, 2), (20, 1)))
    await env.send(packet)
    banks = BankSet()
    banks.packet(packet)
    await env.expect_reg("BANK0_STATUS", banks.status_word(0), "first packet")
    await env.expect_reg("BANK1_STATUS", 0, "first packet")
    await env.setup_rings(high_size=3, low_size=3)
    await env.post_pdcch(0x8101, cands, 0xB0, packet.bank(), "PDCCH")
    await env.post_pdcch(0x8102, [], 0, None, "empty PDCCH")
    uci = [await env.post_uci_at(0x8103, 200, 600, "UCI"), await env.post_uci_at(0x8104, 11, 100, "malformed UCI")]
    await env.write("CTRL", CTRL_ENABLE)
    await env.settle({0: 2, 1: 2})
    env.check_results()
    env.check_uci_stream(uci, peer=False)
    await env.expect_reg("IRQ_STATUS", IRQ["DONE_HIGH"] | IRQ["DONE_LOW"] | IRQ["MALFORMED"], "end")
    await env.expect_reg("ERR_COUNT_MALFORMED", 1, "end")
    env.finish()


TESTS = ["address_carry", "retire_on_last_response", "manager_stalls", "lite_channels_apart", "one_cycle_reset",
         "ring_strobes", "producer_moved_back", "abort_then_expiry", "packet_lengths",
         "ro_writes_in_traffic", "busy_locks_rings", "never_started",
         "clears_meet_causes", "config_held_per_job",
         "bank_free_before_record", "base_moved", "power_on_one_edge"]


@pytest.mark.top
@pytest.mark.parametrize("name", TESTS)
def test_top_spec_host(name):
    run_top("test_top_spec_host", name)
