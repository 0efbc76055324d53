from collections import deque

import numpy as np
import pytest

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from kal_axi_err_mem import DECERR, SLVERR
from kal_model import job as J
from kal_model.job import BankSet, Candidate, PbchJob, PdcchJob, UciJob
from kal_model.job_stim import SlotBuilder, random_payload
from kal_pytest import run_top
from kal_top_env import REGS
from test_top import RNTIS, SCRAMBLE
from test_top_meet import MeetEnv, abort_complete, window
from test_top_spec_host import SpecEnv

WATCHDOG_CYCLES = 80_000
SETTLE_CYCLES = 20_000
REGION_BYTES = 512  # list or payload region, more than any refused descriptor can name
CTRL_ENABLE, CTRL_ENABLE_ABORT = 1, 3


class StartEnv(SpecEnv, MeetEnv):
    """SpecEnv with the cycle log of MeetEnv, every offered m_axi read address and every read beat by window."""

    def __init__(self, dut, seed=1, **kwargs):
        super().__init__(dut, seed=seed, watchdog_cycles=WATCHDOG_CYCLES, **kwargs)
        self.read_offers = []  # (window, address, beats) in every cycle with arvalid
        self.read_beats = []  # (window, address) of every read data handshake
        self.open_reads = deque()

    async def start(self, reset_cycles=5):
        await super().start(reset_cycles)
        self.on_fall.append(self._watch_reads)

    def _watch_reads(self, k):
        dut = self.dut
        if not dut.rst_n.value:
            self.open_reads.clear()
            return
        if dut.m_axi_rvalid.value and dut.m_axi_rready.value:
            if not self.open_reads:
                self.mismatches.append(f"read beat in window {k} without an open burst")
            else:
                burst = self.open_reads[0]
                self.read_beats.append((k, burst[0] + 8 * burst[2]))
                burst[2] += 1
                if burst[2] == burst[1]:
                    self.open_reads.popleft()
        if dut.m_axi_arvalid.value:
            address, beats = int(dut.m_axi_araddr.value), int(dut.m_axi_arlen.value) + 1
            self.read_offers.append((k, address, beats))
            if dut.m_axi_arready.value:
                self.open_reads.append([address, beats, 0])

    def reads_of(self, address, length):
        """Read addresses offered whose burst overlaps [address, address + length)."""
        return [(k, a, n) for k, a, n in self.read_offers if a < address + length and address < a + 8 * n]

    def beat_window(self, address):
        return next((k for k, a in self.read_beats if a == address), None)

    def header_cycles(self, job):
        return int.from_bytes(self.peek(job.result_addr, J.HEADER_BYTES)[20:24], "little")

    def region(self):
        """A fresh list or payload region of random bytes that nothing else reads."""
        data = bytes(self.rng.randrange(256) for _ in range(REGION_BYTES))
        address = self.alloc(REGION_BYTES, align=8)
        self.poke(address, data)
        return address, data

    async def run(self, ring):
        await self.settle({ring: self.producer[ring]}, timeout=SETTLE_CYCLES)

    async def primer(self, tag):
        """Runs a short UCI job, so that JOB_CYCLES_LAST holds a count above 0 before the job under test."""
        job = await self.post_uci_at(tag, 12, 40, f"primer 0x{tag:x}")
        await self.run(1)
        cycles = self.header_cycles(job)
        self.expect(cycles > 0, f"{job.label}: CYCLES 0 for a UCI job that ran")
        await self.expect_reg("JOB_CYCLES_LAST", cycles, job.label)
        self.expect(self.reads_of(job.read_addr, 8), f"{job.label}: its payload read was not seen")
        return job

    async def check_unstarted(self, job, forbidden=None):
        """Record against the model, CYCLES 0 in the header and in JOB_CYCLES_LAST, and no read of `forbidden`."""
        self.check_results([job])
        cycles = self.header_cycles(job)
        self.expect(cycles == 0, f"{job.label}: CYCLES {cycles} for a job that ended before its start")
        await self.expect_reg("JOB_CYCLES_LAST", 0, job.label)
        if forbidden is not None:
            reads = self.reads_of(forbidden, REGION_BYTES)
            self.expect(not reads, f"{job.label}: read addresses (window, address, beats) "
                                   f"{[(k, hex(a), n) for k, a, n in reads[:4]]} in its list or payload")


async def start_env(dut, seed):
    env = StartEnv(dut, seed=seed)
    await env.start()
    await env.setup_rings(high_size=4, low_size=4)
    return env


def dci_packet(rng, slot_number, cands, cces=16, sigma=14.0):
    slot = SlotBuilder(rng, cces=cces)
    for c, cand in enumerate(cands):
        slot.dci(cand, random_payload(rng, cand.a), RNTIS[c % 8], SCRAMBLE[cand.scramble & 3], sigma=sigma)
    return slot.packet(slot_number, beats=cces * 108 // 8)


async def post_high(env, job, label, publish=True):
    """Posts a PDCCH or PBCH descriptor on the high ring with a candidate list region of its own, expecting the
    record of a job that needs no bank. Returns the job and the region, which a PBCH descriptor cannot name."""
    address = None
    if isinstance(job, PdcchJob):
        address, _ = env.region()
        env.poke(address, job.pack_candidates())
        job.cand_addr = env.address_field(address)
    result_addr = env.result_slot(max(1, len(job.cands) if isinstance(job, PdcchJob) else 1))
    job.result_addr = env.address_field(result_addr)
    raw = job.pack(env.junk())
    cand_raw = job.pack_candidates() if isinstance(job, PdcchJob) else b""
    posted = await env.post_job(0, raw, label, result_addr, J.empty_job(raw, 0), address, publish=publish)
    posted.cand_raw = cand_raw
    return posted, address


async def post_low(env, tag, a, e, n=0, mode=J.MODE_CODE_UCI, label="", publish=True):
    """Posts a UCI-ring descriptor with a payload region of its own. Returns the job and the region."""
    address, data = env.region()
    uci = UciJob(tag, np.zeros(a, dtype=np.int64), e=e, n=n, mode=mode)
    uci.payload_addr = env.address_field(address)
    result_addr = env.result_slot(0)
    uci.result_addr = env.address_field(result_addr)
    raw = uci.pack(env.junk())
    expected, _ = J.uci_job(raw, data)
    job = await env.post_job(1, raw, label, result_addr, expected, address, publish=publish)
    return job, address


# REFUSED AT THE DESCRIPTOR CHECK

PDCCH_CANDS = [Candidate(0, 1, 20, 0), Candidate(2, 1, 30, 1)]

HIGH_REFUSED = [
    ("MODE 0", lambda tag: PdcchJob(tag, RNTIS[:2], PDCCH_CANDS, 2, 1, SCRAMBLE, mode=0), J.JOB_MALFORMED),
    ("MODE 15", lambda tag: PdcchJob(tag, RNTIS[:2], PDCCH_CANDS, 2, 1, SCRAMBLE, mode=15), J.JOB_MALFORMED),
    ("UCI on the high ring", lambda tag: PdcchJob(tag, RNTIS[:2], PDCCH_CANDS, 2, 1, SCRAMBLE, mode=3),
     J.JOB_MALFORMED),
    ("PDCCH LIST 0", lambda tag: PdcchJob(tag, RNTIS[:2], PDCCH_CANDS, 2, 1, SCRAMBLE, list_code=0), J.JOB_MALFORMED),
    ("PDCCH RNTI_COUNT 0", lambda tag: PdcchJob(tag, RNTIS[:2], PDCCH_CANDS, 2, 1, SCRAMBLE, rnti_count=0),
     J.JOB_MALFORMED),
    ("PDCCH RNTI_COUNT 9", lambda tag: PdcchJob(tag, RNTIS[:2], PDCCH_CANDS, 2, 1, SCRAMBLE, rnti_count=9),
     J.JOB_MALFORMED),
    ("PDCCH CAND_COUNT 49", lambda tag: PdcchJob(tag, RNTIS[:2], PDCCH_CANDS * 24, 2, 1, SCRAMBLE, cand_count=49),
     J.JOB_MALFORMED),
    ("PDCCH without candidates", lambda tag: PdcchJob(tag, RNTIS[:2], [], 2, 1, SCRAMBLE), J.JOB_OK),
    ("PBCH FIRST_CCE 121", lambda tag: PbchJob(tag, first_cce=121, n_id_cell=5, slot=1), J.JOB_MALFORMED),
    ("PBCH L_MAX 5", lambda tag: PbchJob(tag, first_cce=0, n_id_cell=5, l_max=5, slot=1), J.JOB_MALFORMED),
    ("PBCH N_ID_CELL 1008", lambda tag: PbchJob(tag, first_cce=0, n_id_cell=1008, slot=1), J.JOB_MALFORMED),
    ("PBCH LIST 0", lambda tag: PbchJob(tag, first_cce=0, n_id_cell=5, slot=1, list_code=0), J.JOB_MALFORMED),
]

# (label, A, E, N, MODE, job status)
LOW_REFUSED = [
    ("PDCCH on the low ring", 20, 100, 0, J.MODE_CODE_PDCCH, J.JOB_MALFORMED),
    ("PBCH on the low ring", 20, 100, 0, J.MODE_CODE_PBCH, J.JOB_MALFORMED),
    ("MODE 0", 20, 100, 0, 0, J.JOB_MALFORMED),
    ("MODE 9", 20, 100, 0, 9, J.JOB_MALFORMED),
    ("A 0", 0, 100, 0, J.MODE_CODE_UCI, J.JOB_MALFORMED),
    ("A 11", 11, 100, 0, J.MODE_CODE_UCI, J.JOB_MALFORMED),
    ("A 1707", 1707, 4000, 0, J.MODE_CODE_UCI, J.JOB_MALFORMED),
    ("E below K + n_PC, CRC-6", 12, 20, 0, J.MODE_CODE_UCI, J.JOB_MALFORMED),
    ("E below K, CRC-11", 20, 30, 0, J.MODE_CODE_UCI, J.JOB_MALFORMED),
    ("E 8193", 100, 8193, 0, J.MODE_CODE_UCI, J.JOB_MALFORMED),
    ("N 48", 40, 200, 48, J.MODE_CODE_UCI, J.JOB_MALFORMED),
    ("N 2048", 40, 200, 2048, J.MODE_CODE_UCI, J.JOB_MALFORMED),
    ("N 32 below K", 40, 200, 32, J.MODE_CODE_UCI, J.JOB_MALFORMED),
    ("A 1013 with E 10", 1013, 10, 0, J.MODE_CODE_UCI, J.JOB_MALFORMED),
    ("A 1013 with E below 2 K_r", 1013, 1035, 0, J.MODE_CODE_UCI, J.JOB_MALFORMED),
    ("A 1706 with E below 2 K_r", 1706, 1727, 0, J.MODE_CODE_UCI, J.JOB_MALFORMED),
    ("A 1013 with E 8193", 1013, 8193, 0, J.MODE_CODE_UCI, J.JOB_MALFORMED),
    ("A 360 with E 1088 and N below K_r", 360, 1088, 128, J.MODE_CODE_UCI, J.JOB_MALFORMED),
]


@cocotb.test()
async def refused_high(dut):
    """Every job-level failure of the high ring, and a PDCCH job without candidates, ends at its descriptor check.
    Its header has CYCLES 0, it sets JOB_CYCLES_LAST from the primer's count to 0, and no read address touches the
    list region that its descriptor names."""
    env = await start_env(dut, seed=801)
    await env.write("CTRL", CTRL_ENABLE)
    for trial, (label, make, status) in enumerate(HIGH_REFUSED):
        await env.primer(0x8100 + trial)
        job, region = await post_high(env, make(0x8180 + trial), label)
        env.expect(job.expected.status == status, f"{label}: the model gives job status {job.expected.status}")
        await env.run(0)
        await env.check_unstarted(job, region)
    env.check_uci_stream([job for job in env.jobs if job.ring == 1], peer=False)
    env.finish()


@cocotb.test()
async def refused_low(dut):
    """Every job-level failure of the low ring, with one code block and with two, has CYCLES 0 in its header, sets
    JOB_CYCLES_LAST to 0 and reads nothing of the payload region that its descriptor names."""
    env = await start_env(dut, seed=802)
    await env.write("CTRL", CTRL_ENABLE)
    for trial, (label, a, e, n, mode, status) in enumerate(LOW_REFUSED):
        await env.primer(0x8200 + trial)
        job, region = await post_low(env, 0x8280 + trial, a, e, n, mode, label)
        env.expect(job.expected.status == status, f"{label}: the model gives job status {job.expected.status}")
        await env.run(1)
        await env.check_unstarted(job, region)
    env.check_uci_stream([job for job in env.jobs if job.ring == 1], peer=False)
    env.finish()


# ENDED BEFORE THE FIRST ATTEMPT


async def wait_burst(env, address, label, timeout=4000):
    start = env.cycle
    while not any(b.channel == "read" and b.address == address for b in env.ram.bursts):
        if env.cycle - start > timeout:
            raise env.failure(f"{label}: no read burst at 0x{address:x} in {timeout} cycles")
        await ClockCycles(env.dut.clk, 2)


async def abort_held(env, job, address, label):
    """CTRL.ABORT with the read burst at `address` held before its first beat, then the release and a new ENABLE."""
    env.ram.read_hold = lambda burst, beat: burst is not None and burst.address == address
    await env.publish_jobs(job.ring)
    await wait_burst(env, address, label)
    await ClockCycles(env.dut.clk, 4)
    await env.write("CTRL", CTRL_ENABLE_ABORT)
    await ClockCycles(env.dut.clk, 8)
    env.ram.read_hold = None
    await abort_complete(env, label)
    await env.write("CTRL", CTRL_ENABLE)


@cocotb.test()
async def ended_before_start(dut):
    """Jobs that end after their descriptor check and before their first attempt or payload read: aborted with the
    descriptor read held (PDCCH, PBCH, malformed PDCCH and UCI), aborted with the candidate-list read held, aborted
    while waiting for a bank, STALE_SLOT at a later slot seen at once and at WAIT_TICKS, and AXI_ERROR from a
    candidate-list read on the first beat, the last beat, the second burst and without a bank. Each has CYCLES 0 and sets JOB_CYCLES_LAST
    to 0, and an abort in the descriptor read leaves the list or payload unread."""
    env = await start_env(dut, seed=803)
    rng = np.random.default_rng(803)
    cands = [Candidate(0, 1, 20, 0), Candidate(2, 1, 30, 1), Candidate(4, 2, 40, 2)]
    long_list = [Candidate(2 * (c % 8), 1, 20 + c, c % 4) for c in range(20)]
    packet = dci_packet(rng, 0x40, cands)
    await env.send(packet)
    bank = packet.bank()
    await env.write("CTRL", CTRL_ENABLE)
    tag = 0x8300

    def pdcch(slot=0x40, entries=cands, **fields):
        return PdcchJob(tag, RNTIS[:3], entries, 4, slot, SCRAMBLE, **fields)

    # ABORTED IN THE DESCRIPTOR READ
    for label, make, status in (
            ("PDCCH aborted in its descriptor read", lambda: pdcch(), J.JOB_ABORTED),
            ("PBCH aborted in its descriptor read", lambda: PbchJob(tag, 0, 7, slot=0x40), J.JOB_ABORTED),
            ("malformed PDCCH aborted in its descriptor read", lambda: pdcch(rnti_count=9), J.JOB_MALFORMED)):
        tag += 1
        await env.primer(tag + 0x80)
        job, region = await post_high(env, make(), label, publish=False)
        if status == J.JOB_ABORTED:
            job.expected = J.all_skipped(job.raw, status)
        await abort_held(env, job, job.desc_addr, label)
        await env.run(0)
        await env.check_unstarted(job, region)

    tag += 1
    await env.primer(tag + 0x80)
    label = "UCI aborted in its descriptor read"
    job, region = await post_low(env, tag, 40, 200, label=label, publish=False)
    job.expected = J.Result(tag=tag, status=J.JOB_ABORTED, mode=J.MODE_CODE_UCI)
    await abort_held(env, job, job.desc_addr, label)
    await env.run(1)
    await env.check_unstarted(job, region)

    # ABORTED IN THE LIST READ AND WHILE WAITING
    tag += 1
    await env.primer(tag + 0x80)
    label = "PDCCH aborted in its candidate-list read"
    job, region = await post_high(env, pdcch(), label, publish=False)
    job.expected = J.all_skipped(job.raw, J.JOB_ABORTED)
    await abort_held(env, job, region, label)
    await env.run(0)
    await env.check_unstarted(job)

    tag += 1
    await env.primer(tag + 0x80)
    label = "PDCCH aborted while waiting for its bank"
    job, _ = await post_high(env, pdcch(slot=0x50), label)
    job.expected = J.all_skipped(job.raw, J.JOB_ABORTED)
    await env.wait_status(REGS["STATUS_WAITING"], timeout=4000, poll=4)
    await env.write("CTRL", CTRL_ENABLE_ABORT)
    await abort_complete(env, label)
    await env.write("CTRL", CTRL_ENABLE)
    await env.run(0)
    await env.check_unstarted(job)

    # STALE AT ONCE
    tag += 1
    await env.primer(tag + 0x80)
    label = "PDCCH for slot 0x3E with slot 0x40 READY"
    job, _ = await post_high(env, pdcch(slot=0x3E), label)
    job.expected = J.all_skipped(job.raw, J.JOB_STALE_SLOT)
    await env.run(0)
    await env.check_unstarted(job)

    # CANDIDATE-LIST READ ERRORS
    for label, entries, failing, resp, slot in (
            ("list read DECERR on its first beat", cands, 0, DECERR, 0x40),
            ("list read SLVERR on its last beat", cands, 2, SLVERR, 0x40),
            ("list read SLVERR on entry 19 of 20", long_list, 19, SLVERR, 0x40),
            ("list read DECERR without a bank", cands, 1, DECERR, 0x51)):
        tag += 1
        await env.primer(tag + 0x80)
        job, region = await post_high(env, pdcch(slot=slot, entries=entries), label)
        job.expected = J.all_skipped(job.raw, J.JOB_AXI_ERROR)
        env.ram.add_error("read", region + 8 * failing, 8, resp, bursts=1)
        await env.run(0)
        await env.check_unstarted(job)
        env.expect(len(env.reads_of(region, 8 * len(entries))) >= 1, f"{label}: the list was not read")

    # STALE AT WAIT_TICKS, LAST BECAUSE THE TICKS EXPIRE THE BANK
    tag += 1
    await env.primer(tag + 0x80)
    label = "PDCCH stale at the second tick of its wait"
    job, _ = await post_high(env, pdcch(slot=0x52), label)
    job.expected = J.all_skipped(job.raw, J.JOB_STALE_SLOT)
    await env.wait_status(REGS["STATUS_WAITING"], timeout=4000, poll=4)
    at = window() + 4
    env.tick_at.update({at, at + 6})
    await ClockCycles(dut.clk, 16)
    env.tick_at.clear()
    await env.run(0)
    await env.check_unstarted(job)
    env.check_uci_stream([job for job in env.jobs if job.ring == 1], peer=False)
    env.finish()


# CCES WHILE A BANK FILLS


def packet_of(rng, slot, beats):
    values = rng.integers(-128, 128, 8 * beats).astype(np.int64)
    return J.LlrPacket(slot=slot, llrs=values)


@cocotb.test()
async def cces_while_filling(dut):
    """BANKn_STATUS read in every second cycle around the first and the last beat of packets that refill a bank
    holding another CCE count, and at random cycles between. A read whose address handshake is in the cycle of the
    first beat or before returns the old word, one after it and up to the cycle of tlast returns FILLING with CCES
    0, and one after tlast returns READY with the new count. The expected words are the model's BankSet."""
    env = await start_env(dut, seed=804)
    rng = np.random.default_rng(804)
    banks = BankSet(deadline_ticks=1)
    gap = 16  # cycles the tlast beat is held
    seen = {"first": set(), "last": set()}

    # beats per packet: 128, 1, 0, 100, 127, 2 and 128 CCEs, the last one with a dropped beat
    lengths = [1728, 14, 3, 1350, 1715, 27, 1729]
    previous = {}
    for index, beats in enumerate(lengths):
        packet = packet_of(rng, 0x200 + index, beats)
        bank = banks.pick()
        env.expect(bank is not None, f"packet {index}: no bank free in the model")
        if bank in previous:
            env.expect(previous[bank] != packet.cces, f"packet {index}: bank {bank} already held {packet.cces} CCEs")
        previous[bank] = packet.cces
        name = f"BANK{bank}_STATUS"
        words = {"old": banks.status_word(bank)}
        banks.packet_start(packet.slot)
        words["filling"] = banks.status_word(bank)
        banks.packet_end(bank, packet)
        words["ready"] = banks.status_word(bank)
        parity = index % 2

        # first beat held until `release`, reads from six cycles before it to seven after
        env.llr.pause = True
        await env.llr.send(env.llr_frame(packet))
        await FallingEdge(dut.clk)
        release = window() + 12
        state = {"held": None}
        reads = [env.axil.read_access(REGS[name], at=release + 1 + offset) for offset in range(parity - 6, 8, 2)]
        if beats > 60:
            middle = sorted(rng.integers(release + 20, release + beats - 20, 4))
            reads += [env.axil.read_access(REGS[name], at=int(k)) for k in middle]
        tail = []

        def hook(k, packet_beats=beats, state=state, tail=tail, name=name, parity=parity):
            if k == release:
                env.llr.pause = False
            beat = env.llr_beats[-1] if env.llr_beats else None
            if state["held"] is None and beat is not None and beat[0] == k and beat[2] == packet_beats - 2:
                # the source drives the next beat at this edge, so a pause now holds the tlast beat
                env.llr.pause = True
                state["held"] = k
                tail.extend(env.axil.read_access(REGS[name], at=k + gap + 1 + offset)
                            for offset in range(parity - 7, 8, 2))
            if state["held"] is not None and k == state["held"] + gap:
                env.llr.pause = False
                env.on_fall.remove(hook)

        start = len(env.llr_beats)
        env.on_fall.append(hook)
        await env.llr.wait()
        for _ in range(beats + 200):
            if any(beat[3] for beat in env.llr_beats[start:]):
                break
            await ClockCycles(dut.clk, 1)
        for access in reads + tail:
            await env.axil.finish(access)
        packets = env.packets_since(start)
        if len(packets) != 1 or state["held"] is None:
            raise env.failure(f"packet {index}: {len(packets)} packets seen, tlast held {state['held']}")
        (first, *_), (last, *_) = packets[0]

        for access in reads + tail:
            k = access.address_window
            phase = "old" if k <= first else "filling" if k <= last else "ready"
            if abs(k - first) <= 3:
                seen["first"].add(k - first)
            if abs(k - last) <= 3:
                seen["last"].add(k - last)
            env.expect(access.rdata == words[phase],
                       f"packet {index} of {beats} beats on bank {bank}: {name} read {k - first} cycles after the "
                       f"first beat and {k - last} after tlast returned 0x{access.rdata:08x}, expected the "
                       f"{phase} word 0x{words[phase]:08x}")
        other = 1 - bank
        await env.expect_reg(f"BANK{other}_STATUS", banks.status_word(other), f"packet {index}: the other bank")

    cocotb.log.info(f"reads met the first beat at {sorted(seen['first'])} and tlast at {sorted(seen['last'])}")
    for edge in ("first", "last"):
        env.expect(set(range(-3, 4)) <= seen[edge], f"reads met the {edge} beat only at {sorted(seen[edge])}")
    env.finish()


# CONFIGURATION WRITTEN DURING THE FETCH


@cocotb.test()
async def config_during_fetch(dut):
    """METRIC_THR, and then all four configuration registers, written while a PDCCH job's descriptor read is held
    before its first beat, while its candidate-list read is held before its first beat and while it is held at its
    last beat. The bank is READY throughout, so only the read holds the job back. Each write applies to that job,
    which turns its HITs into GATED and back."""
    env = await start_env(dut, seed=805)
    rng = np.random.default_rng(805)
    cands = [Candidate(0, 1, 20, 0), Candidate(2, 1, 30, 1), Candidate(4, 2, 40, 2)]
    slot = SlotBuilder(rng, cces=16)
    for c, cand in enumerate(cands):
        slot.dci(cand, random_payload(rng, cand.a), RNTIS[c], SCRAMBLE[cand.scramble], sigma=14.0)
    packet = slot.packet(0x60, beats=16 * 108 // 8)
    bank = packet.bank()
    await env.send(packet)
    await env.write("CTRL", CTRL_ENABLE)

    default = J.Config()
    tight = J.Config(metric_thr=8)
    other = J.Config(metric_thr=512, erase_thr=900, norm_target=20, shadow_margin=0)
    steps = [("descriptor read held", "descriptor", 0, default, tight),
             ("list read held at its first beat", "list", 0, tight, default),
             ("list read held at its last beat", "list", 2, default, tight),
             ("list read held at its last beat, all four", "list", 2, tight, other)]
    for trial, (label, held, beat, before, after) in enumerate(steps):
        job, region = await post_high(env, PdcchJob(0x8500 + trial, RNTIS, cands, 8, 0x60, SCRAMBLE), label,
                                      publish=False)
        job.expected = J.decode_job(job.raw, job.cand_raw, bank, after)
        was = J.decode_job(job.raw, job.cand_raw, bank, before)
        env.expect([a.status for a in was.attempts] != [a.status for a in job.expected.attempts] or
                   was.pack() != job.expected.pack(), f"{label}: both settings give the same record")
        if trial == 0:
            env.expect([a.status for a in was.attempts] == [J.ATT["HIT"]] * 3 and
                       [a.status for a in job.expected.attempts] == [J.ATT["GATED"]] * 3,
                       f"{label}: the stimulus does not turn three HITs into GATED")
        address = job.desc_addr if held == "descriptor" else region + 8 * beat
        env.ram.read_hold = lambda burst, index, address=address: burst is not None and \
            burst.address + 8 * index == address
        await env.publish_jobs(0)
        for _ in range(2000):
            if any(b.channel == "read" and b.address <= address < b.address + 8 * b.beats for b in env.ram.bursts):
                break
            await ClockCycles(dut.clk, 2)
        await ClockCycles(dut.clk, 6)
        writes = []
        for name, value in (("METRIC_THR", after.metric_thr), ("ERASE_THR", after.erase_thr),
                            ("NORM_TARGET", after.norm_target), ("SHADOW_MARGIN", after.shadow_margin)):
            if getattr(before, name.lower()) != value:
                writes.append(await env.axil.write_dword(REGS[name], value))
        await ClockCycles(dut.clk, 4)
        env.ram.read_hold = None
        await env.run(0)
        landed = env.beat_window(address)
        env.expect(landed is not None and landed > max(w.accepted for w in writes) + 1,
                   f"{label}: the held beat at 0x{address:x} arrived in window {landed}, the last write's handshakes "
                   f"were in window {max(w.accepted for w in writes)}")
        env.check_results([job])
    env.finish()


TESTS = ["refused_high", "refused_low", "ended_before_start", "cces_while_filling", "config_during_fetch"]


@pytest.mark.top
@pytest.mark.parametrize("name", TESTS)
def test_top_spec_start(name):
    run_top("test_top_spec_start", name)
