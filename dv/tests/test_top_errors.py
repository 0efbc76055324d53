import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from kal_pytest import run_top
from kal_axi_err_mem import DECERR, EXOKAY, RESP_NAMES, SLVERR
from kal_model import job as J
from kal_model.job import Candidate, PbchJob, PdcchJob, Result, UciJob
from kal_model.job_stim import SlotBuilder, random_payload
from kal_top_env import MEM_HIGH, REGS, TopEnv
from test_top import RNTIS, SCRAMBLE, Scoreboard, address_field, expected_uci_frame, junk, place_dcis

SLOT = 1
DCI_CANDS = [Candidate(c, 0, 12 + 4 * c, c % 4) for c in range(4)]  # AL1 at N=128, so decodes are short
PBCH_FIRST_CCE = 64
COUNTERS = ("FETCH", "AXI", "RESULT", "OVERFLOW", "WATCHDOG", "MALFORMED", "STALE_SLOT", "DEADLINE")
RESERVED_COUNTER = 0x0E0  # counter of the reserved cause bit 10, reads 0
DONE = {0: REGS["IRQ_DONE_HIGH"], 1: REGS["IRQ_DONE_LOW"]}
RING_NAME = {0: "high", 1: "low"}

# STIMULUS


class ErrorBench:
    """Top-level environment with the error memory, one READY bank and the expected state of the error logs."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.board = Scoreboard(env)
        self.counters = dict.fromkeys(COUNTERS, 0)
        self.fetch_log = (0, 0)  # FETCH_ERR_INFO and the 40-bit address
        self.result_log = 0
        self.uci_expected = []  # (label, coded bits) per UCI packet, in low-ring order
        self.results = []  # (address, length) of every result record a posted job may write
        self.bank = None
        self.boundary = None
        self.tag = 0x100

    @property
    def mem(self):
        return self.env.ram

    def straddle(self, before):
        """Makes the next allocation start `before` bytes below a 4 KB boundary, so that it crosses it."""
        env = self.env
        boundary = (env.next_free + before + 0x1000) & ~0xFFF
        env.next_free = boundary - before
        self.boundary = MEM_HIGH | boundary

    def expect_result(self, address, result, label):
        self.board.add(address, result, label)
        self.results.append((address, len(result.pack())))

    def next_tag(self):
        self.tag += 1
        return self.tag

    async def fill_bank(self):
        slot = SlotBuilder(self.rng)
        place_dcis(self.rng, slot, DCI_CANDS, [RNTIS[c] for c in range(len(DCI_CANDS))], sigma=6.0)
        packet = slot.packet(SLOT)
        await self.env.send(packet)
        self.bank = packet.bank()

    # jobs that run

    async def pdcch(self, cands=None, list_size=2, rnti_count=4, label="PDCCH", slot=SLOT, expected=None,
                    publish=True, result_before_4k=None, cand_before_4k=None):
        env = self.env
        cands = DCI_CANDS[:1] if cands is None else cands
        job = PdcchJob(self.next_tag(), RNTIS[:rnti_count], cands, list_size, slot, SCRAMBLE)
        if result_before_4k is not None:
            self.straddle(result_before_4k)
        result_addr = env.result_slot(len(cands))
        cand_raw = job.pack_candidates()
        if cand_before_4k is not None:
            self.straddle(cand_before_4k)
        cand_addr = env.place(cand_raw)
        job.result_addr = address_field(env, result_addr)
        job.cand_addr = address_field(env, cand_addr)
        raw = job.pack(junk(env))
        if expected is None:
            expected = J.decode_job(raw, cand_raw, self.bank, J.Config())
        self.expect_result(result_addr, expected(raw) if callable(expected) else expected, label)
        index = await env.post(0, raw, publish=publish)
        return dict(raw=raw, index=index, result=result_addr, cand=cand_addr, cand_bytes=len(cand_raw))

    async def pbch(self, label="PBCH", publish=True):
        env = self.env
        job = PbchJob(self.next_tag(), PBCH_FIRST_CCE, int(self.rng.integers(0, 1008)), int(self.rng.integers(0, 8)),
                      8, 2, SLOT)
        result_addr = env.result_slot(1)
        job.result_addr = address_field(env, result_addr)
        raw = job.pack(junk(env))
        self.expect_result(result_addr, J.decode_job(raw, b"", self.bank, J.Config()), label)
        index = await env.post(0, raw, publish=publish)
        return dict(raw=raw, index=index, result=result_addr)

    async def uci(self, a=20, e=120, label="UCI", read_error=False, publish=True, payload_before_4k=None):
        env = self.env
        job = UciJob(self.next_tag(), random_payload(self.rng, a), e)
        payload = job.pack_payload()
        if payload_before_4k is not None:
            self.straddle(payload_before_4k)
        payload_addr = env.place(payload)
        result_addr = env.result_slot(0)
        job.payload_addr = address_field(env, payload_addr)
        job.result_addr = address_field(env, result_addr)
        raw = job.pack(junk(env))
        if read_error:
            expected = Result(tag=job.tag, status=J.JOB_AXI_ERROR, mode=J.MODE_CODE_UCI)
        else:
            expected, bits = J.uci_job(raw, payload)
            assert expected.status == J.JOB_OK, f"{label}: model status {expected.status}"
            self.uci_expected.append((label, bits))
        self.expect_result(result_addr, expected, label)
        index = await env.post(1, raw, publish=publish)
        return dict(raw=raw, index=index, result=result_addr, payload=payload_addr, payload_bytes=len(payload))

    async def traffic(self, ring, count, label):
        """Good jobs on one ring, posted and published together."""
        jobs = []
        for n in range(count):
            if ring == 0:
                jobs.append(await (self.pbch(f"{label} PBCH {n}") if n % 2 else
                                   self.pdcch(DCI_CANDS[n % 4:n % 4 + 1], label=f"{label} PDCCH {n}")))
            else:
                jobs.append(await self.uci(a=12 + 7 * n, e=100 + 20 * n, label=f"{label} UCI {n}"))
        return jobs

    # descriptors that cannot be read

    async def unread(self, ring, kind):
        """A well-formed descriptor whose fetch fails. Nothing of it is added to the scoreboard."""
        env = self.env
        if kind == "UCI":
            job = UciJob(self.next_tag(), random_payload(self.rng, 40), 200)
            extra = env.place(job.pack_payload())
            job.payload_addr = address_field(env, extra)
            extra_bytes = len(job.pack_payload())
            slot_bytes = J.HEADER_BYTES
        elif kind == "PBCH":
            job = PbchJob(self.next_tag(), PBCH_FIRST_CCE, 17, 1, 8, 2, SLOT)
            extra, extra_bytes = None, 0
            slot_bytes = J.HEADER_BYTES + J.ATTEMPT_BYTES + J.HIT_BYTES
        else:
            job = PdcchJob(self.next_tag(), RNTIS[:2], DCI_CANDS, 2, SLOT, SCRAMBLE)
            cand_raw = job.pack_candidates()
            extra = env.place(cand_raw)
            job.cand_addr = address_field(env, extra)
            extra_bytes = len(cand_raw)
            slot_bytes = J.HEADER_BYTES + len(DCI_CANDS) * (J.ATTEMPT_BYTES + J.HIT_BYTES)
        result_addr = env.result_slot(4)
        job.result_addr = address_field(env, result_addr)
        raw = job.pack(junk(env))
        index = env.producer[ring]
        address = env.ring_base[ring] + J.DESC_BYTES * index
        await env.post(ring, raw, publish=False)
        return dict(raw=raw, index=index, address=address, result=result_addr, result_bytes=slot_bytes + 64,
                    extra=extra, extra_bytes=extra_bytes, kind=kind)

    # CHECKS

    def expect(self, condition, message):
        if not condition:
            self.env.mismatches.append(message)

    async def check_counters(self, label):
        for name in COUNTERS:
            got = await self.env.read(f"ERR_COUNT_{name}")
            self.expect(got == self.counters[name],
                        f"{label}: ERR_COUNT_{name} expected {self.counters[name]} got {got}")
        got = await self.env.read(RESERVED_COUNTER)
        self.expect(got == 0, f"{label}: reserved counter 0x{RESERVED_COUNTER:03x} reads {got}")

    async def check_logs(self, label):
        env = self.env
        info, address = self.fetch_log
        got = tuple([await env.read(name) for name in ("FETCH_ERR_INFO", "FETCH_ERR_ADDR_LO", "FETCH_ERR_ADDR_HI")])
        want = (info, address & 0xFFFFFFFF, address >> 32)
        self.expect(got == want, f"{label}: FETCH_ERR_INFO, _ADDR_LO, _ADDR_HI expected "
                                 f"{[hex(v) for v in want]} got {[hex(v) for v in got]}")
        got = (await env.read("RESULT_ERR_ADDR_LO"), await env.read("RESULT_ERR_ADDR_HI"))
        want = (self.result_log & 0xFFFFFFFF, self.result_log >> 32)
        self.expect(got == want, f"{label}: RESULT_ERR_ADDR_LO, _HI expected {[hex(v) for v in want]} "
                                 f"got {[hex(v) for v in got]}")

    async def check_irq(self, cause, label, present=True, absent=0):
        """IRQ_STATUS holds `cause` (and none of `absent`), o_irq follows IRQ_ENABLE, and W1C clears it."""
        env, dut = self.env, self.env.dut
        status = await env.read("IRQ_STATUS")
        if not present:
            self.expect(not status & cause, f"{label}: IRQ_STATUS 0x{status:x} has 0x{cause:x}")
            return status
        self.expect(status & cause == cause, f"{label}: IRQ_STATUS 0x{status:x} without 0x{cause:x}")
        self.expect(not status & absent, f"{label}: IRQ_STATUS 0x{status:x} has 0x{status & absent:x}")
        await env.write("IRQ_ENABLE", 0)
        await RisingEdge(dut.clk)
        self.expect(int(dut.o_irq.value) == 0, f"{label}: o_irq high with IRQ_ENABLE 0")
        await env.write("IRQ_ENABLE", cause)
        await RisingEdge(dut.clk)
        self.expect(int(dut.o_irq.value) == 1, f"{label}: o_irq low with IRQ_STATUS 0x{status:x} and IRQ_ENABLE "
                                               f"0x{cause:x}")
        await env.write("IRQ_STATUS", cause)
        after = await env.read("IRQ_STATUS")
        self.expect(not after & cause, f"{label}: IRQ_STATUS 0x{after:x} after W1C of 0x{cause:x}")
        await RisingEdge(dut.clk)
        self.expect(int(dut.o_irq.value) == 0, f"{label}: o_irq high after W1C of 0x{cause:x}")
        await env.write("IRQ_ENABLE", 0)
        return status

    def check_untouched(self, bad, label, reads_after):
        env = self.env
        low, high = bad["result"], bad["result"] + bad["result_bytes"]
        writes = [w for w in env.write_log if low <= w[1] < high]
        self.expect(not writes, f"{label}: {len(writes)} writes to the result slot of a descriptor that was not "
                                f"read, first at 0x{writes[0][1]:x}" if writes else "")
        self.expect(env.peek(low, high - low) == b"\xa5" * (high - low), f"{label}: result slot changed")
        if bad["extra"] is not None:
            low, high = bad["extra"], bad["extra"] + bad["extra_bytes"]
            reads = [r for r in env.read_log[reads_after:] if low <= r[1] < high]
            self.expect(not reads, f"{label}: {bad['kind']} list or payload of a descriptor that was not read was "
                                   f"read at 0x{reads[0][1]:x}" if reads else "")

    def check_uci(self, label):
        frames = self.env.uci_frames
        self.expect(len(frames) == len(self.uci_expected),
                    f"{label}: {len(frames)} UCI packets, expected {len(self.uci_expected)}")
        for frame, (name, bits) in zip(frames, self.uci_expected):
            want, want_keep = expected_uci_frame(J.uci_beats(bits))
            self.expect(bytes(frame.tdata) == want and list(frame.tkeep) == want_keep,
                        f"{label}: UCI packet of {name} differs from the model")

    def failed_reads(self, address, length, after):
        return [b for b in self.mem.bursts[after:] if b.channel == "read" and b.failed
                and b.address < address + length and address < b.address + 8 * b.beats]

    async def wait_rings(self, targets, timeout=200_000):
        env = self.env
        for ring, value in targets.items():
            await env.wait_consumer(ring, value % (1 << env.ring_size[ring]), timeout=timeout, poll=16)
        await env.wait_idle(timeout=timeout, poll=16)

    def finish(self, label):
        stray = [(cycle, address) for cycle, address, _ in self.env.write_log
                 if not any(start <= address < start + length for start, length in self.results)]
        self.expect(not stray, f"{label}: {len(stray)} writes outside every result record, first at cycle "
                               f"{stray[0][0]} to 0x{stray[0][1]:x}" if stray else "")
        self.board.check()
        self.check_uci(label)
        self.env.finish()


async def start_bench(dut, seed, busy=0.3):
    env = TopEnv(dut, seed=seed, memory="error")
    await env.start()
    env.ram.set_delays(busy, latency=4, seed=seed)
    await env.setup_rings(high_size=3, low_size=3)
    await env.configure(wait=15)
    bench = ErrorBench(env, np.random.default_rng(seed))
    await bench.fill_bank()
    await env.enable()
    return bench


# DESCRIPTOR READ ERRORS


async def poll_consumer(bench, ring, target, timeout=50_000):
    """Reads CONSUMER back to back until it reaches target. Returns (memory cycle at the read's end, value)."""
    env, polls = bench.env, []
    while not polls or polls[-1][1] != target:
        assert len(polls) < timeout // 4, f"ring {ring}: CONSUMER not at {target}"
        value = await env.consumer(ring)
        polls.append((bench.mem.cycle, value))
    return polls


async def descriptor_case(bench, ring, resp, beats, kind, label, step_timing=False):
    """One failing descriptor fetch on `ring` with traffic on the other ring, then a good job on `ring`.

    With step_timing, CONSUMER is read back to back during the fetch and must not step before the last beat."""
    env, mem = bench.env, bench.mem
    other = 1 - ring
    await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
    bad = await bench.unread(ring, kind)
    mem.add_error("read", bad["address"], J.DESC_BYTES, resp, beats=beats, bursts=1)
    bursts_before = len(mem.bursts)
    reads_before = len(env.read_log)
    traffic = await bench.traffic(other, 1, label)
    await env.publish(other)
    await env.publish(ring)
    if step_timing:
        polls = await poll_consumer(bench, ring, env.producer[ring])
    await bench.wait_rings({ring: env.producer[ring], other: env.producer[other]})

    failed = bench.failed_reads(bad["address"], J.DESC_BYTES, bursts_before)
    if step_timing and failed:
        burst = failed[0]
        first_error = burst.beat_cycles[min(beats)]
        early = [cycle for cycle, value in polls if value == env.producer[ring] and cycle < burst.done_cycle]
        bench.expect(not early, f"{label}: CONSUMER stepped by cycle {early[:1]}, before the last beat at cycle "
                                f"{burst.done_cycle}")
        between = [cycle for cycle, value in polls if first_error < cycle < burst.done_cycle]
        bench.expect(between, f"{label}: no CONSUMER read between the error beat and the last beat, so the case "
                              f"does not test the step")
    bench.expect(len(failed) == 1 and failed[0].address == bad["address"] and failed[0].beats == 8,
                 f"{label}: the descriptor was not read as one failing 8-beat burst "
                 f"({[(hex(b.address), b.beats) for b in failed]})")
    bench.counters["FETCH"] += 1
    bench.fetch_log = (bad["index"] | ring << 16, bad["address"])
    await bench.check_irq(REGS["IRQ_FETCH_ERROR"], label, absent=DONE[ring] | REGS["IRQ_AXI_ERROR"])
    await bench.check_logs(label)
    await bench.check_counters(label)
    bench.check_untouched(bad, label, reads_before)
    mem.clear_errors()

    # the ring goes on with the next descriptor
    await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
    if ring == 0:
        await bench.pdcch(DCI_CANDS[1:2], label=f"{label}, next job")
    else:
        await bench.uci(a=30, e=150, label=f"{label}, next job")
    await bench.wait_rings({ring: env.producer[ring]})
    status = await env.read("IRQ_STATUS")
    bench.expect(status & DONE[ring], f"{label}: no DONE after the next job, IRQ_STATUS 0x{status:x}")
    return traffic


async def descriptor_pair_case(bench, resp, label):
    """Failing descriptor fetches on both rings at once: two errors, and the log holds the later one."""
    env, mem = bench.env, bench.mem
    await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
    bursts_before = len(mem.bursts)
    bad = {}
    for ring, kind, beat in ((0, "PDCCH", 6), (1, "UCI", 3)):
        bad[ring] = await bench.unread(ring, kind)
        mem.add_error("read", bad[ring]["address"], J.DESC_BYTES, resp, beats=(beat,), bursts=1)
    await env.publish(0)
    await env.publish(1)
    await bench.wait_rings({0: env.producer[0], 1: env.producer[1]})
    failed = {ring: bench.failed_reads(bad[ring]["address"], J.DESC_BYTES, bursts_before) for ring in (0, 1)}
    bench.expect(all(len(f) == 1 for f in failed.values()), f"{label}: failing descriptor bursts {failed}")
    if all(len(f) == 1 for f in failed.values()):
        last = max((0, 1), key=lambda ring: failed[ring][0].done_cycle)
        bench.fetch_log = (bad[last]["index"] | last << 16, bad[last]["address"])
    bench.counters["FETCH"] += 2
    await bench.check_irq(REGS["IRQ_FETCH_ERROR"], label, absent=DONE[0] | DONE[1])
    await bench.check_logs(label)
    await bench.check_counters(label)
    for ring in (0, 1):
        bench.check_untouched(bad[ring], label, 0)
    mem.clear_errors()
    await bench.traffic(0, 1, f"{label}, next job")
    await bench.traffic(1, 1, f"{label}, next job")
    await env.publish(0)
    await env.publish(1)
    await bench.wait_rings({0: env.producer[0], 1: env.producer[1]})


@cocotb.test()
async def descriptor_beat_errors(dut):
    """Covers: R8 at the top (SLVERR and DECERR on each of the eight descriptor beats, PDCCH, PBCH and UCI
    descriptors, both rings with traffic on the other ring, CONSUMER step after the last beat)."""
    bench = await start_bench(dut, seed=201)
    for ring in (0, 1):
        for resp in (SLVERR, DECERR):
            for beat in range(8):
                kind = "UCI" if ring else ("PBCH" if beat % 2 else "PDCCH")
                label = f"{RING_NAME[ring]} ring {kind} descriptor {RESP_NAMES[resp]} on beat {beat}"
                cocotb.log.info(label)
                await descriptor_case(bench, ring, resp, (beat,), kind, label)
    # every beat of one descriptor fails: still one error
    for ring, kind in ((0, "PDCCH"), (1, "UCI")):
        await descriptor_case(bench, ring, DECERR, None, kind, f"{RING_NAME[ring]} ring, every beat DECERR")
    # both rings fail together
    for resp in (SLVERR, DECERR):
        await descriptor_pair_case(bench, resp, f"both rings {RESP_NAMES[resp]}")
    # slow read data: CONSUMER steps only once the last beat has arrived
    bench.mem.set_delays(0.85, latency=4)
    for ring, kind in ((0, "PBCH"), (1, "UCI")):
        await descriptor_case(bench, ring, SLVERR, (0,), kind, f"{RING_NAME[ring]} ring, slow read, SLVERR on beat 0",
                              step_timing=True)
    # a write to the counter clears it, and the next error counts from 0
    bench.mem.set_delays(0.3, latency=4)
    await bench.env.axil.write_dword(REGS["ERR_COUNT_FETCH"] + 1, 0, strb=0b0010)
    bench.counters["FETCH"] = 0
    await bench.check_counters("after clearing ERR_COUNT_FETCH with one strobe")
    await descriptor_case(bench, 1, DECERR, (7,), "UCI", "low ring DECERR on beat 7 after the counter clear")
    bench.finish("descriptor errors")


# JOB READ ERRORS


async def read_error_job(bench, ring, resp, beats_of, label, cands=40, slot=SLOT, a=300, e=600, before_4k=None):
    """A job whose candidate list (high ring) or UCI payload (low ring) read fails, with traffic on the other ring,
    followed by a good job on the same ring."""
    env, mem = bench.env, bench.mem
    other = 1 - ring
    await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
    bursts_before = len(mem.bursts)
    if ring == 0:
        many = [Candidate(8 * (c % 16), 3, 40, c % 4) for c in range(cands)]
        job = await bench.pdcch(many, list_size=8, rnti_count=8, label=label, slot=slot, publish=False,
                                expected=lambda raw: J.all_skipped(raw, J.JOB_AXI_ERROR), cand_before_4k=before_4k)
        area, length = job["cand"], job["cand_bytes"]
    else:
        job = await bench.uci(a=a, e=e, label=label, read_error=True, publish=False, payload_before_4k=before_4k)
        area, length = job["payload"], job["payload_bytes"]
    beats = beats_of(length // 8)
    for beat in beats:
        mem.add_error("read", area + 8 * beat, 8, resp)
    frames_before = len(env.uci_frames)
    if ring == 0:
        await bench.pdcch(DCI_CANDS[2:3], label=f"{label}, next job", publish=False)
    else:
        await bench.uci(a=25, e=140, label=f"{label}, next job", publish=False)
    await bench.traffic(other, 2, label)
    await env.publish(other)
    await env.publish(ring)
    await bench.wait_rings({ring: env.producer[ring], other: env.producer[other]})

    failed = bench.failed_reads(area, length, bursts_before)
    bench.expect(failed, f"{label}: no failing read burst reached the job")
    bench.counters["AXI"] += 1
    await bench.check_irq(REGS["IRQ_AXI_ERROR"] | DONE[ring], label,
                          absent=REGS["IRQ_FETCH_ERROR"] | REGS["IRQ_RESULT_ERROR"])
    await bench.check_logs(label)
    await bench.check_counters(label)
    if ring == 1:
        sent = len(env.uci_frames) - frames_before
        bench.expect(sent == 1, f"{label}: {sent} UCI packets for an AXI_ERROR job and a good job, expected 1")
    mem.clear_errors()


async def exokay_jobs(bench, label):
    """EXOKAY on every beat of a descriptor, a candidate list, a UCI payload and a result is success."""
    env, mem = bench.env, bench.mem
    await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
    jobs = [await bench.pdcch(DCI_CANDS, list_size=4, label=f"{label} PDCCH", publish=False),
            await bench.uci(a=64, e=256, label=f"{label} UCI", publish=False)]
    for job in jobs:
        mem.add_error("write", job["result"], 512, EXOKAY)
    mem.add_error("read", jobs[0]["cand"], jobs[0]["cand_bytes"], EXOKAY)
    mem.add_error("read", jobs[1]["payload"], jobs[1]["payload_bytes"], EXOKAY)
    for ring in (0, 1):
        mem.add_error("read", env.ring_base[ring], J.DESC_BYTES << env.ring_size[ring], EXOKAY)
    await env.publish(0)
    await env.publish(1)
    await bench.wait_rings({0: env.producer[0], 1: env.producer[1]})
    status = await env.read("IRQ_STATUS")
    bench.expect(status == DONE[0] | DONE[1], f"{label}: IRQ_STATUS 0x{status:x}, expected DONE_HIGH and DONE_LOW")
    await bench.check_logs(label)
    await bench.check_counters(label)
    mem.clear_errors()


@cocotb.test()
async def job_read_errors(dut):
    """Covers: job read errors at the top (candidate list and UCI payload, first, middle, last and every beat,
    SLVERR and DECERR), AXI_ERROR results, both rings with traffic on the other ring, EXOKAY taken as success, a
    read error with an abort pending, rid and rlast ignored."""
    bench = await start_bench(dut, seed=202)
    bench.mem.junk = True
    await exokay_jobs(bench, "EXOKAY")
    cases = [
        (0, SLVERR, lambda n: [0], "list beat 0 SLVERR"),
        (0, DECERR, lambda n: [17], "list beat 17 DECERR"),
        (0, SLVERR, lambda n: [n - 1], "list last beat SLVERR"),
        (0, DECERR, lambda n: range(n), "list every beat DECERR"),
        (1, SLVERR, lambda n: [0], "payload beat 0 SLVERR"),
        (1, DECERR, lambda n: [n - 1], "payload last beat DECERR"),
        (1, DECERR, lambda n: range(n), "payload every beat DECERR"),
    ]
    for ring, resp, beats_of, label in cases:
        cocotb.log.info(label)
        await read_error_job(bench, ring, resp, beats_of, label)
    # lists and payloads across a 4 KB boundary, error on the first beat past it
    await read_error_job(bench, 0, DECERR, lambda n: [5], "list across 4 KB, beat 5 DECERR", before_4k=40)
    await read_error_job(bench, 1, SLVERR, lambda n: [8], "payload across 4 KB, beat 8 SLVERR", a=1000, e=1050,
                         before_4k=64)
    # 16-beat payload, error on its last beat
    await read_error_job(bench, 1, SLVERR, lambda n: [n - 1], "16-beat payload last beat SLVERR", a=1000, e=1050)
    # a list error ends the job although no bank holds its slot
    await abort_in_failing_read(bench, "abort during a failing list read")
    await read_error_job(bench, 0, SLVERR, lambda n: [3], "list error, slot not received", cands=8, slot=77)
    bench.finish("job read errors")


async def abort_in_failing_read(bench, label):
    """CTRL.ABORT while a failing candidate-list burst is in flight: the job still ends AXI_ERROR."""
    env, mem = bench.env, bench.mem
    await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
    mem.set_delays(0.8, latency=20)
    many = [Candidate(8 * (c % 16), 3, 40, c % 4) for c in range(40)]
    job = await bench.pdcch(many, list_size=8, rnti_count=8, label=label, publish=False,
                            expected=lambda raw: J.all_skipped(raw, J.JOB_AXI_ERROR))
    area = job["cand"]
    mem.add_error("read", area + 8 * 5, 8, SLVERR)
    reads_before = len(env.read_log)
    bursts_before = len(mem.bursts)
    await env.publish(0)
    for _ in range(20_000):
        await RisingEdge(env.dut.clk)
        if any(area <= r[1] < area + 8 * len(many) for r in env.read_log[reads_before:]):
            break
    else:
        raise AssertionError(f"{label}: the candidate list read never started")
    await env.write("CTRL", REGS["CTRL_ABORT"])
    abort_cycle = mem.cycle
    await bench.wait_rings({0: env.producer[0]})
    failed = bench.failed_reads(area, 8 * len(many), bursts_before)
    bench.expect(failed and failed[0].done_cycle > abort_cycle,
                 f"{label}: the failing burst was not in flight when the abort was written")
    bench.counters["AXI"] += 1
    status = await env.read("IRQ_STATUS")
    want = REGS["IRQ_AXI_ERROR"] | REGS["IRQ_DONE_HIGH"] | REGS["IRQ_ABORT_DONE"]
    bench.expect(status & want == want, f"{label}: IRQ_STATUS 0x{status:x}, expected 0x{want:x} set")
    ctrl = await env.read("CTRL")
    bench.expect(ctrl == 0, f"{label}: CTRL 0x{ctrl:x} after the abort completed")
    await bench.check_counters(label)
    mem.clear_errors()
    mem.set_delays(0.3, latency=4)
    await env.enable()


# RESULT WRITE ERRORS


async def write_error_job(bench, ring, kind, errors, label, before_4k=None):
    """A job whose result write gets an error on the given result beats, (beat, resp) pairs, with negative beats
    counted from the record end."""
    env, mem = bench.env, bench.mem
    other = 1 - ring
    await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
    if kind == "PDCCH":
        job = await bench.pdcch(DCI_CANDS * 3, list_size=4, rnti_count=4, label=label, publish=False,
                                result_before_4k=before_4k)
    elif kind == "PBCH":
        job = await bench.pbch(label=label, publish=False)
    elif kind == "UCI read error":
        job = await bench.uci(a=100, e=300, label=label, read_error=True, publish=False)
        mem.add_error("read", job["payload"], 8, SLVERR)
    else:
        job = await bench.uci(a=40, e=200, label=label, publish=False)
    result = job["result"]
    length = len(bench.board.expected[-1][1].pack())
    errors = [(beat % (length // 8), resp) for beat, resp in errors]
    for beat, resp in errors:
        mem.add_error("write", result + 8 * beat, 8, resp)
    bursts_before = len(mem.bursts)
    await bench.traffic(other, 2, label)
    await env.publish(other)
    await env.publish(ring)
    await bench.wait_rings({ring: env.producer[ring], other: env.producer[other]})

    writes = [b for b in mem.bursts[bursts_before:] if b.channel == "write" and result <= b.address < result + length]
    failed = [b for b in writes if b.failed]
    error_beats = {result + 8 * beat for beat, _ in errors}
    bench.expect(failed and all(any(b.address <= a < b.address + 8 * b.beats for b in failed) for a in error_beats),
                 f"{label}: the result bursts {[(hex(b.address), b.beats, b.resp) for b in writes]} do not carry "
                 f"the errors")
    if failed:
        bench.result_log = failed[0].address
    bench.counters["RESULT"] += 1
    cause = REGS["IRQ_RESULT_ERROR"] | DONE[ring]
    if kind == "UCI read error":
        bench.counters["AXI"] += 1
        cause |= REGS["IRQ_AXI_ERROR"]
    await bench.check_irq(cause, label, absent=REGS["IRQ_FETCH_ERROR"])
    await bench.check_logs(label)
    await bench.check_counters(label)
    mem.clear_errors()
    return writes


async def result_pair_case(bench, label):
    env, mem = bench.env, bench.mem
    await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
    jobs = {0: await bench.pdcch(DCI_CANDS * 3, list_size=4, label=f"{label} PDCCH", publish=False),
            1: await bench.uci(a=40, e=200, label=f"{label} UCI", publish=False)}
    lengths = {ring: len(bench.board.expected[ring - 2][1].pack()) for ring in (0, 1)}
    mem.add_error("write", jobs[0]["result"] + 8 * (lengths[0] // 8 - 1), 8, DECERR)
    mem.add_error("write", jobs[1]["result"], 8, SLVERR)
    bursts_before = len(mem.bursts)
    await env.publish(0)
    await env.publish(1)
    await bench.wait_rings({0: env.producer[0], 1: env.producer[1]})
    writes = {ring: [b for b in mem.bursts[bursts_before:] if b.channel == "write"
                     and jobs[ring]["result"] <= b.address < jobs[ring]["result"] + lengths[ring]] for ring in (0, 1)}
    failed = {ring: [b for b in writes[ring] if b.failed] for ring in (0, 1)}
    bench.expect(all(failed.values()), f"{label}: failing bursts {failed}")
    if all(failed.values()):
        last = max((0, 1), key=lambda ring: max(b.done_cycle for b in writes[ring]))
        bench.result_log = failed[last][0].address
    bench.counters["RESULT"] += 2
    await bench.check_irq(REGS["IRQ_RESULT_ERROR"] | DONE[0] | DONE[1], label, absent=REGS["IRQ_FETCH_ERROR"])
    await bench.check_logs(label)
    await bench.check_counters(label)
    mem.clear_errors()


@cocotb.test()
async def result_write_errors(dut):
    """Covers: result write errors at the top (first beat, a later beat, both, the burst after a 4 KB boundary),
    PDCCH, PBCH and UCI results, both rings with traffic on the other ring, both rings failing together, bid
    ignored."""
    bench = await start_bench(dut, seed=203)
    # write responses up to 40 cycles late, so a job's responses can arrive after the next job's bursts
    bench.mem.set_delays(0.3, latency=40)
    bench.mem.junk = True
    cases = [
        (0, "PDCCH", [(0, SLVERR)], "PDCCH result beat 0 SLVERR"),
        (0, "PDCCH", [(20, DECERR)], "PDCCH result beat 20 DECERR"),
        (0, "PDCCH", [(0, DECERR), (30, SLVERR)], "PDCCH result beats 0 and 30"),
        (0, "PBCH", [(0, DECERR)], "PBCH result beat 0 DECERR"),
        (0, "PBCH", [(-1, SLVERR)], "PBCH result last beat SLVERR"),
        (1, "UCI", [(0, SLVERR)], "UCI result beat 0 SLVERR"),
        (1, "UCI", [(-1, DECERR)], "UCI result last beat DECERR"),
        (1, "UCI read error", [(2, SLVERR)], "UCI AXI_ERROR result beat 2 SLVERR"),
    ]
    for ring, kind, errors, label in cases:
        cocotb.log.info(label)
        writes = await write_error_job(bench, ring, kind, errors, label)
        if kind == "PDCCH" and errors[0][0] == 20:
            bench.expect(len(writes) > 1 and writes[0].address < bench.result_log,
                         f"{label}: the failing burst is the first one, so the case does not test a later burst")

    # the burst after a 4 KB boundary fails: the logged address is the boundary
    label = "PDCCH result across 4 KB, beat 24 SLVERR"
    await write_error_job(bench, 0, "PDCCH", [(24, SLVERR)], label, before_4k=192)
    boundary = bench.boundary
    bench.expect(bench.result_log == boundary, f"{label}: first failing burst at 0x{bench.result_log:x}, expected "
                                               f"the boundary 0x{boundary:x}")

    # both rings fail their result writes together: two errors, the log holds the job that retired last
    await result_pair_case(bench, "both rings")
    bench.finish("result write errors")


# RESET IN AN ERROR BURST


async def release_with_access(dut, write_offset, write_value, read_offset):
    """Ends reset with a register write and a register read already offered, so both handshakes can complete on
    the first clock edge with rst_n high."""
    await FallingEdge(dut.clk)
    dut.s_axil_awaddr.value = write_offset
    dut.s_axil_awprot.value = 0
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = write_value
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    dut.s_axil_araddr.value = read_offset
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    ready = {name: int(getattr(dut, f"s_axil_{name}").value) for name in ("awready", "wready", "arready")}
    await FallingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.s_axil_arvalid.value = 0
    read_value = bresp = rresp = None
    for _ in range(20):
        if read_value is None and int(dut.s_axil_rvalid.value):
            read_value, rresp = int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)
        if bresp is None and int(dut.s_axil_bvalid.value):
            bresp = int(dut.s_axil_bresp.value)
        if read_value is not None and bresp is not None:
            break
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.s_axil_bready.value = 0
    dut.s_axil_rready.value = 0
    return ready, read_value, rresp, bresp


@cocotb.test()
async def reset_in_error_burst(dut):
    """Covers: reset in the middle of a failing descriptor read, candidate-list read and result write, a register
    write and read in the first cycle after reset, error logs and counters cleared by reset."""
    env = TopEnv(dut, seed=204, memory="error")
    for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid", "s_axil_bready", "s_axil_rready",
                 "s_axis_llr_tvalid", "m_axis_uci_tready", "i_slot_tick"):
        getattr(dut, name).value = 0
    await env.start()
    bench = ErrorBench(env, np.random.default_rng(204))
    mem = env.ram

    for phase in ("descriptor read", "candidate list read", "result write"):
        cocotb.log.info(f"reset in a failing {phase}")
        mem.set_delays(0.0)
        await env.setup_rings(high_size=3, low_size=3)
        await bench.fill_bank()
        # a fetch error and a result error first, so that reset has logs and counters to clear
        bad = await bench.unread(1, "UCI")
        mem.add_error("read", bad["address"], J.DESC_BYTES, SLVERR, beats=(5,), bursts=1)
        job = await bench.uci(label=f"before reset in a {phase}", publish=False)
        mem.add_error("write", job["result"], 8, DECERR)
        await env.publish(1)
        await env.enable()
        await bench.wait_rings({1: env.producer[1]})
        bench.counters["FETCH"] += 1
        bench.counters["RESULT"] += 1
        await bench.check_counters(f"before reset in a {phase}")
        mem.clear_errors()
        bench.board.check()

        # slow memory, every beat of the target burst fails
        mem.set_delays(0.6, latency=20)
        if phase == "descriptor read":
            target = await bench.unread(0, "PDCCH")
            area, length = target["address"], J.DESC_BYTES
        elif phase == "candidate list read":
            target = await bench.pdcch([Candidate(8 * (c % 16), 3, 40, c % 4) for c in range(40)], publish=False,
                                       expected=lambda raw: J.all_skipped(raw, J.JOB_AXI_ERROR))
            area, length = target["cand"], target["cand_bytes"]
        else:
            target = await bench.pdcch(DCI_CANDS * 3, list_size=4, publish=False)
            area, length = target["result"], len(bench.board.expected[-1][1].pack())
        bench.board.expected = []
        mem.add_error("write" if phase == "result write" else "read", area, length, DECERR)
        reads_before = len(env.read_log)
        bursts_before = len(mem.bursts)
        await env.write("IRQ_ENABLE", REGS["IRQ_ALL"])
        await env.publish(0)
        for _ in range(100_000):
            await RisingEdge(dut.clk)
            if phase == "result write":
                answered = [b for b in mem.bursts[bursts_before:] if b.channel == "write" and b.failed
                            and b.done_cycle is not None]
                if answered:
                    break
            elif len([r for r in env.read_log[reads_before:] if area <= r[1] < area + length]) >= 3:
                break
        else:
            raise AssertionError(f"the failing {phase} never started")
        if phase == "result write":
            answered = [b for b in mem.bursts[bursts_before:] if b.channel == "write" and b.done_cycle is not None]
            bench.expect(8 * sum(b.beats for b in answered) < length,
                         f"reset in a failing {phase}: every result burst was answered before the reset")
        else:
            in_flight = [b for b in mem.bursts if b.channel == "read" and b.failed and b.done_cycle is None]
            bench.expect(in_flight, f"reset in a failing {phase}: no failing burst in flight at the reset")

        # reset, then a write and a read offered in the first cycle after it, driven by hand while the register
        # manager is paused
        env.axil.pause = True
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        mem.set_delays(0.0)
        ready, count, rresp, bresp = await release_with_access(dut, REGS["IRQ_ENABLE"], REGS["IRQ_FETCH_ERROR"],
                                                                REGS["ERR_COUNT_FETCH"])
        env.axil.pause = False
        label = f"reset in a failing {phase}"
        bench.expect(all(ready.values()), f"{label}: readies in the first cycle after reset {ready}")
        bench.expect(count == 0, f"{label}: ERR_COUNT_FETCH read {count} in the first cycle after reset")
        bench.expect(rresp == 0 and bresp == 0, f"{label}: responses {rresp}, {bresp} to the first access")
        env.producer = {0: 0, 1: 0}
        env.ring_base, env.ring_size = {}, {}
        mem.clear_errors()
        await ClockCycles(dut.clk, 50)
        enable = await env.read("IRQ_ENABLE")
        bench.expect(enable == REGS["IRQ_FETCH_ERROR"], f"{label}: IRQ_ENABLE 0x{enable:x} after the first write")
        for name in ("IRQ_STATUS", "STATUS", "CTRL", "HIGH_CONSUMER", "LOW_CONSUMER", "FETCH_ERR_INFO",
                     "FETCH_ERR_ADDR_LO", "FETCH_ERR_ADDR_HI", "RESULT_ERR_ADDR_LO", "RESULT_ERR_ADDR_HI"):
            value = await env.read(name)
            bench.expect(value == 0, f"{label}: {name} reads 0x{value:x} after reset")
        bench.counters = dict.fromkeys(COUNTERS, 0)
        bench.fetch_log, bench.result_log = (0, 0), 0
        await bench.check_counters(label)
        bench.expect(int(dut.o_irq.value) == 0, f"{label}: o_irq high after reset")
        await env.write("IRQ_ENABLE", 0)

    # the block works after the resets: one fetch error and one good job
    mem.set_delays(0.3, latency=4)
    await env.setup_rings(high_size=3, low_size=3)
    await bench.fill_bank()
    await env.enable()
    await descriptor_case(bench, 0, SLVERR, (2,), "PDCCH", "after the resets")
    bench.finish("reset in an error burst")


# PYTEST

ERROR_TESTS = ["descriptor_beat_errors", "job_read_errors", "result_write_errors", "reset_in_error_burst"]


@pytest.mark.top
@pytest.mark.parametrize("name", ERROR_TESTS)
def test_kal_top_errors(name):
    run_top("test_top_errors", name)
