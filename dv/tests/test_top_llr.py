import random
from collections import deque

import cocotb
import numpy as np
import py3gpp
import pytest
from cocotb.triggers import Event, FallingEdge, ReadOnly

from kal_pytest import run_top
from kal_model import job as J
from kal_model.encoder import encode_dci
from kal_model.frontend import CCE_LLRS, gold_sequence, pdcch_c_init
from kal_model.job import ATT, Candidate, LlrPacket, PbchJob, PdcchJob
from kal_rings_env import RingsEnv
from kal_top_env import REGS

RNTIS = (0x1234, 0xBEEF, 0x0001, 0x7FFF, 0x8000, 0x4A4A, 0x0F0F, 0xC3C3)
SCRAMBLE = ((41, 0x1234), (617, 0x0000), (3, 0x0005), (1007, 0xFFFF))
BANK_CCES = J.CCES_PER_BANK
BANK_BEATS = J.BANK_BEATS
WEAK_THR = 200  # ERASE_THR that erases a CCE of +-1 LLRs (sum 108) and no CCE of noise or DCI
PASSED = (ATT["HIT"], ATT["DUPLICATE"])


def clip8(values):
    return np.clip(np.round(values), -128, 127).astype(np.int64)


# SLOT CONTENTS


class ProfileSlot:
    """Port LLRs of one slot in which every CCE has a level of its own, so that the sums of neighbouring CCEs and of
    the same CCE in another slot differ. A CCE holds noise or a DCI at its level, weak LLRs of magnitude 1 or zeros."""

    def __init__(self, rng, levels):
        self.rng = rng
        self.level = np.asarray(levels, dtype=np.float64)
        self.llrs = clip8(rng.normal(0.0, 1.0, J.BANK_LLRS) * np.repeat(self.level, CCE_LLRS))

    def span(self, first, count=1):
        return slice(CCE_LLRS * first, CCE_LLRS * (first + count))

    def dci(self, cand, rnti, snr=2.5):
        """Places a DCI at the level of its CCEs with noise of level / snr, and returns its payload."""
        payload = self.rng.integers(0, 2, cand.a).astype(np.int64)
        e = cand.e or CCE_LLRS * cand.al
        _, bits = encode_dci(payload, rnti, e, n=cand.n or None)
        n_id, n_rnti = SCRAMBLE[cand.scramble & 3]
        signs = 1 - 2 * (bits ^ gold_sequence(pdcch_c_init(n_rnti, n_id), e))
        level = np.repeat(self.level[cand.first_cce:cand.first_cce + cand.al], CCE_LLRS)[:e]
        start = CCE_LLRS * cand.first_cce
        self.llrs[start:start + e] = clip8(signs * level + self.rng.normal(0.0, 1.0, e) * level / snr)
        return payload

    def pbch(self, first, n_id_cell, ssb_index, l_max, snr=2.5):
        """Places a PBCH block from py3gpp's nrBCH, scrambled by nrPBCHPRBS, and returns the payload it carries."""
        trblk = self.rng.integers(0, 2, 24).astype(np.int64)
        sfn = int(self.rng.integers(0, 1024))
        hrf = int(self.rng.integers(0, 2))
        coded = np.asarray(py3gpp.nrBCH(trblk, sfn, hrf, l_max, 0, n_id_cell), dtype=np.int64)
        v = ssb_index & (3 if l_max == 4 else 7)
        sequence = np.asarray(py3gpp.nrPBCHPRBS(n_id_cell, v, J.PBCH_E), dtype=np.int64)
        signs = 1 - 2 * (coded ^ sequence)
        level = np.repeat(self.level[first:first + J.PBCH_CCES], CCE_LLRS)
        self.llrs[self.span(first, J.PBCH_CCES)] = clip8(signs * level + self.rng.normal(0.0, 1.0, J.PBCH_E) * level
                                                         / snr)
        return np.concatenate([trblk, [(sfn >> 3) & 1, (sfn >> 2) & 1, (sfn >> 1) & 1, sfn & 1, hrf, 0, 0, 0]])

    def weak(self, first, count=1):
        """Keeps the signs and sets every magnitude to 1, so the CCE sum is 108."""
        part = self.llrs[self.span(first, count)]
        self.llrs[self.span(first, count)] = np.where(part < 0, -1, 1)

    def zero(self, first, count=1):
        self.llrs[self.span(first, count)] = 0

    def strong(self, first, count=1):
        self.llrs[self.span(first, count)] = self.rng.choice([-128, -127, 120, 127], CCE_LLRS * count)

    def packet(self, slot, beats=BANK_BEATS):
        """Packet of `beats` beats. Beats past the bank carry values of full scale, so that a dropped beat that
        reached a CCE sum would show."""
        llrs = self.rng.choice([-128, 127], 8 * beats).astype(np.int64)
        count = min(8 * beats, J.BANK_LLRS)
        llrs[:count] = self.llrs[:count]
        return LlrPacket(slot=slot, llrs=llrs)


def packet_beats(cces, rng):
    """A random beat count whose packet holds exactly `cces` complete CCEs."""
    low = -(-CCE_LLRS * cces // 8)
    high = (CCE_LLRS * (cces + 1) - 1) // 8
    return int(rng.integers(low, high + 1))


def levels(rng, low=4, high=40):
    return rng.permutation(np.linspace(low, high, BANK_CCES))


# LLR STREAM


class Beat:
    def __init__(self, data, keep, user, last, llrs, keep_bits):
        self.data = data
        self.keep = keep
        self.user = user
        self.last = last
        self.llrs = llrs
        self.keep_bits = keep_bits


class Sent:
    """One packet handed to the stream and what the port showed of it."""

    def __init__(self, label, beats):
        self.label = label
        self.beats = beats
        self.offered = None  # first cycle count at which its first beat could have been taken
        self.first = None  # cycle count after its first handshake
        self.last = None  # cycle count after its tlast handshake
        self.landed = None  # (bank, packet as the block received it) at its tlast
        self.dropped = False
        self.done = Event()


class LlrStream:
    """s_axis_llr driven at falling edges in place of the cocotbext source. A beat stays offered until it is taken,
    and an idle cycle follows a taken beat with probability `idle`. Handshakes are sampled in the read-only phase after
    the drive and recorded in the environment's cycle count after the rising edge that completes them.

    The stream also owns rst_n after start-up. A reset in mode "continue" keeps offering the current beat through the
    reset, so the block sees the rest of the packet as a new one. In mode "fresh" the current packet is dropped, and
    the next one is offered in the cycle in which rst_n rises, so its first beat can be taken at the first rising edge
    with rst_n high."""

    def __init__(self, env, idle=0.0, seed=0):
        self.env = env
        self.dut = env.dut
        self.rng = random.Random(seed)
        self.idle = idle
        self.queue = deque()
        self.block_beat = 0  # beat index within the packet as the block counts it
        self.block = None
        self.reset_plan = None  # (after beats taken, cycles, mode)
        self.reset_left = 0
        self.reset_mode = None
        self.reset_done = Event()
        self.released = None  # cycle count of the first rising edge with rst_n high after the last reset
        self.first_after_reset = None  # cycle count of the first handshake after the last reset
        self.taken = 0
        env.llr.assert_reset(True)
        cocotb.start_soon(self._run())

    def send(self, packet, label, users=None):
        words = packet.beat_words()
        if users is None:
            users = [packet.slot] + [self.rng.randrange(1 << 16) for _ in words[1:]]
        values = np.asarray(packet.llrs, dtype=np.int64).reshape(-1, 8)
        keep = np.ones_like(values) if packet.keep is None else np.asarray(packet.keep).reshape(-1, 8)
        beats = [Beat(data, mask, users[b], b == len(words) - 1, values[b], keep[b])
                 for b, (data, mask) in enumerate(words)]
        sent = Sent(label, beats)
        self.queue.append(sent)
        return sent

    def reset_after(self, beats, cycles=4, mode="continue"):
        """Asserts rst_n for `cycles` cycles once `beats` more beats have been taken (0 for at once)."""
        self.reset_plan = (self.taken + beats, cycles, mode)
        self.reset_done.clear()

    def _drive(self, beat):
        dut = self.dut
        if beat is None:
            dut.s_axis_llr_tvalid.value = 0
            return
        dut.s_axis_llr_tdata.value = beat.data
        dut.s_axis_llr_tkeep.value = beat.keep
        dut.s_axis_llr_tuser.value = beat.user
        dut.s_axis_llr_tlast.value = int(beat.last)
        dut.s_axis_llr_tvalid.value = 1

    async def _run(self):
        dut = self.dut
        current = None
        position = 0
        offered = False
        rest = False
        self._drive(None)
        while True:
            await FallingEdge(dut.clk)
            edge = self.env.cycle + 1  # cycle count after the coming rising edge
            release = False
            if self.reset_plan is not None and not self.reset_left and self.taken >= self.reset_plan[0]:
                _, self.reset_left, self.reset_mode = self.reset_plan
                self.reset_plan = None
                dut.rst_n.value = 0
                self.block, self.block_beat = None, 0
                self.env.banks = J.BankSet(deadline_ticks=REGS["DEADLINE_TICKS_RESET"])
                if self.reset_mode == "fresh" and current is not None:
                    current.dropped = True
                    current.done.set()
                    current, offered = None, False
            elif self.reset_left:
                self.reset_left -= 1
                if not self.reset_left:
                    dut.rst_n.value = 1
                    release = True
                    self.released = edge
                    self.first_after_reset = None
                    self.reset_done.set()
            in_reset = self.reset_left > 0

            if in_reset and self.reset_mode == "fresh":
                offered = False
            elif not offered:
                if rest and not release:
                    rest = False
                else:
                    if current is None and self.queue:
                        current, position = self.queue.popleft(), 0
                    if current is not None:
                        offered = True
                        if position == 0 and current.offered is None:
                            current.offered = edge
            self._drive(current.beats[position] if offered else None)

            await ReadOnly()
            if not offered or not dut.rst_n.value:
                continue
            if not dut.s_axis_llr_tready.value:
                if self.block_beat:
                    self.env.mismatches.append(f"s_axis_llr_tready low at cycle {edge} on beat {self.block_beat} "
                                               f"of a packet")
                continue
            beat = current.beats[position]
            self._take(edge, current, beat)
            position += 1
            offered = False
            rest = self.rng.random() < self.idle
            if beat.last:
                current.last = edge
                current.done.set()
                current = None

    def _take(self, edge, sent, beat):
        env = self.env
        self.taken += 1
        if self.first_after_reset is None:
            self.first_after_reset = edge
        if sent.first is None:
            sent.first = edge
        if self.block_beat == 0:
            bank = env.banks.packet_start(beat.user)
            if bank is None:
                env.mismatches.append(f"{sent.label}: first beat taken at cycle {edge} while the model has no bank")
            self.block = {"slot": beat.user, "bank": bank, "llrs": [], "keep": []}
        self.block["llrs"].append(beat.llrs)
        self.block["keep"].append(beat.keep_bits)
        if not beat.last:
            self.block_beat += 1
            return
        packet = LlrPacket(slot=self.block["slot"], llrs=np.concatenate(self.block["llrs"]),
                           keep=np.concatenate(self.block["keep"]))
        if self.block["bank"] is not None:
            env.banks.packet_end(self.block["bank"], packet)
        sent.landed = (self.block["bank"], packet)
        self.block, self.block_beat = None, 0


# ENVIRONMENT


class IntakeEnv(RingsEnv):
    """RingsEnv with the LLR stream of LlrStream and the model's bank set kept from the handshakes."""

    async def start(self, reset_cycles=5, idle=0.0):
        await super().start(reset_cycles)
        self.banks = J.BankSet(deadline_ticks=REGS["DEADLINE_TICKS_RESET"])
        self.stream = LlrStream(self, idle, seed=self.rng.randrange(1 << 30))
        self.checked = []

    async def send(self, packet, label, idle=None):
        """Sends one packet and waits for its tlast handshake. idle, when given, holds for later packets too."""
        if idle is not None:
            self.stream.idle = idle
        sent = self.stream.send(packet, label)
        await sent.done.wait()
        return sent

    async def tick(self, count=1, gap=3):
        for _ in range(count):
            await super().tick(1, gap)
            self.banks.tick()

    async def set_deadline(self, ticks):
        await self.write("DEADLINE_TICKS", ticks)
        self.banks.deadline_ticks = ticks

    async def after_reset(self):
        """Bookkeeping of a reset made by the stream, which has already cleared the model's banks."""
        self.producer = {0: 0, 1: 0}
        self.ring_base, self.ring_size = {}, {}
        self.jobs = []
        await self.write("IRQ_ENABLE", REGS["IRQ_ALL"])
        await self.setup_rings(high_size=4, low_size=2)

    def expect(self, condition, message):
        if not condition:
            self.mismatches.append(message)

    async def check_banks(self, label):
        for b in (0, 1):
            got = await self.read(f"BANK{b}_STATUS")
            want = self.banks.status_word(b)
            self.expect(got == want, f"{label}: BANK{b}_STATUS reads 0x{got:08x}, expected 0x{want:08x}")

    async def check_irq(self, want, label):
        """IRQ_STATUS must read exactly `want`, and o_irq must follow it with every cause enabled. Clears it."""
        got = await self.read("IRQ_STATUS")
        self.expect(got == want, f"{label}: IRQ_STATUS reads 0x{got:03x}, expected 0x{want:03x}")
        self.expect(int(self.dut.o_irq.value) == int(got != 0), f"{label}: o_irq {int(self.dut.o_irq.value)} with "
                                                                f"IRQ_STATUS 0x{got:03x}")
        if got:
            await self.write("IRQ_STATUS", got)

    async def expect_reg(self, name, want, label):
        got = await self.read(name)
        self.expect(got == want, f"{label}: {name} reads {got}, expected {want}")

    async def pdcch(self, tag, cands, slot, bank, config, label, list_size=8, rntis=RNTIS, publish=True):
        """Posts a PDCCH job. bank is the model's Bank, or None while its packet has not arrived."""
        job = PdcchJob(tag, rntis, cands, list_size, slot, SCRAMBLE)
        posted = await self.post_decode(job, bank, config, label, publish=publish)
        self.checked.append(posted)
        return posted

    async def pbch(self, tag, first, n_id_cell, ssb_index, l_max, slot, bank, config, label, list_size=8):
        job = PbchJob(tag, first, n_id_cell, ssb_index, l_max, list_size, slot)
        posted = await self.post_decode(job, bank, config, label)
        self.checked.append(posted)
        return posted

    async def drain(self, timeout=200_000):
        for ring in (0, 1):
            await self.wait_consumer(ring, self.producer[ring], timeout=timeout, poll=32)
        await self.wait_idle(timeout=timeout, poll=32)

    async def wait_in_use(self, bank, label, limit=400):
        for _ in range(limit):
            if (await self.read(f"BANK{bank}_STATUS")) & REGS["BANK_IN_USE"]:
                return self.cycle
        raise self.failure(f"{label}: BANK{bank}_STATUS never showed IN_USE")

    def result_span(self, job):
        """First and last cycle of the job's result write."""
        writes = self.result_writes(job, job.posted)
        if not writes:
            raise self.failure(f"{job.label}: no result write")
        return min(writes), max(writes)

    def check_jobs(self):
        assert self.checked, "no job to check"
        statuses = [record.status for job in self.checked if job.expected for record in job.expected.attempts]
        names = {code: name for name, code in ATT.items()}
        counts = {names[code]: statuses.count(code) for code in sorted(set(statuses))}
        cocotb.log.info(f"{len(self.checked)} records against the model, attempts {counts}")
        self.check_results(self.checked)
        self.checked = []


async def start_intake(dut, seed, idle=0.0, backpressure=0.0):
    env = IntakeEnv(dut, seed=seed, watchdog_cycles=200_000)
    await env.start(idle=idle)
    if backpressure:
        env.set_backpressure(backpressure)
    await env.write("IRQ_ENABLE", REGS["IRQ_ALL"])
    await env.setup_rings(high_size=4, low_size=2)
    return env


def expect_model(posted, indices, label, statuses=PASSED):
    """The model must give the stimulus the outcome it was built for, or the case misses its corner."""
    for index in indices:
        status = posted.expected.attempts[index].status
        assert status in statuses, f"{label}: model gives attempt {index} status {status}, not one of {statuses}"


def record_statuses(posted):
    return [record.status for record in posted.expected.attempts]


# CCE SUMS AT THE EDGES OF THE BANK


def edge_slot_a(rng):
    """128 CCEs with every aggregation level at CCE 0 and at the end of the bank, candidates whose only nonzero CCE is
    their first or last one, weak CCEs among strong ones and all-zero candidates."""
    slot = ProfileSlot(rng, levels(rng))
    dcis = [Candidate(0, 4, 60, 0), Candidate(16, 4, 40, 1), Candidate(32, 3, 40, 2), Candidate(40, 3, 40, 3),
            Candidate(48, 2, 30, 3), Candidate(52, 1, 20, 1), Candidate(56, 3, 40, 2), Candidate(96, 4, 100, 0),
            Candidate(112, 3, 40, 1), Candidate(120, 2, 30, 2), Candidate(124, 1, 20, 3), Candidate(126, 0, 12, 0),
            Candidate(127, 0, 16, 1)]
    for index, cand in enumerate(dcis):
        slot.dci(cand, RNTIS[index % 8])
    for cce in range(16, 32, 2):
        slot.weak(cce)
    slot.zero(32, 7)  # AL8 at 32 keeps only its last CCE
    slot.zero(41, 7)  # AL8 at 40 keeps only its first CCE
    slot.zero(48)
    slot.weak(49)
    slot.zero(51)
    slot.zero(54)
    slot.weak(55)
    slot.zero(64, 15)  # AL16 at 64 keeps only CCE 79
    slot.zero(81, 15)  # AL16 at 80 keeps only CCE 80
    cands = [Candidate(0, 0, 12, 0), Candidate(0, 1, 40, 0), Candidate(0, 2, 60, 0), Candidate(0, 3, 60, 0),
             Candidate(0, 4, 60, 0), Candidate(16, 4, 40, 1), Candidate(32, 3, 40, 2), Candidate(40, 3, 40, 3),
             Candidate(32, 4, 40, 2), Candidate(48, 2, 30, 3), Candidate(52, 1, 20, 1), Candidate(54, 0, 12, 0),
             Candidate(55, 0, 12, 1), Candidate(56, 3, 40, 2), Candidate(64, 4, 40, 0), Candidate(80, 4, 40, 1),
             Candidate(68, 2, 20, 2), Candidate(84, 3, 40, 3), Candidate(96, 4, 100, 0), Candidate(112, 3, 40, 1),
             Candidate(120, 2, 30, 2), Candidate(124, 1, 20, 3), Candidate(126, 0, 12, 0), Candidate(127, 0, 16, 1),
             Candidate(112, 4, 40, 2), Candidate(120, 3, 40, 3), Candidate(124, 2, 30, 0), Candidate(126, 1, 20, 1)]
    clean = [4, 10, 13, 18, 19, 20, 21, 22, 23]  # entries that must pass in the model
    return slot, cands, clean


def edge_slot_b(rng):
    """Another level for every CCE, PBCH blocks in the first and last eight CCEs, DCIs where slot A has zeros and
    zeros where slot A has DCIs."""
    slot = ProfileSlot(rng, levels(rng, 6, 48))
    payloads = {0: slot.pbch(0, 17, 2, 4), 120: slot.pbch(120, 1006, 5, 8)}
    dcis = [Candidate(8, 0, 12, 0), Candidate(9, 0, 30, 1), Candidate(10, 1, 20, 2), Candidate(12, 2, 40, 3),
            Candidate(16, 4, 140, 0), Candidate(64, 4, 40, 0), Candidate(80, 4, 40, 1), Candidate(32, 3, 40, 2)]
    for index, cand in enumerate(dcis):
        slot.dci(cand, RNTIS[(index + 3) % 8])
    slot.zero(96, 16)
    slot.weak(112, 8)
    slot.zero(54)
    slot.strong(55)
    cands = [Candidate(8, 0, 12, 0), Candidate(9, 0, 30, 1), Candidate(10, 1, 20, 2), Candidate(12, 2, 40, 3),
             Candidate(16, 4, 140, 0), Candidate(64, 4, 40, 0), Candidate(80, 4, 40, 1), Candidate(32, 3, 40, 2),
             Candidate(0, 0, 12, 0), Candidate(96, 4, 100, 0), Candidate(112, 3, 40, 1), Candidate(127, 0, 16, 1),
             Candidate(112, 4, 40, 2), Candidate(54, 0, 12, 0), Candidate(55, 0, 12, 1)]
    clean = [0, 1, 2, 3, 4, 5, 6, 7]
    return slot, cands, clean, payloads


@cocotb.test()
async def cce_edges(dut):
    """CCE sums and erasure flags at both ends of a full bank and of each candidate: every aggregation level at CCE 0
    and at CCE 127, candidates whose only nonzero CCE is their first or last, weak CCEs at two values of ERASE_THR,
    PBCH at FIRST_CCE 0 and 120, beats past the bank, and jobs that alternate between the two banks."""
    env = await start_intake(dut, seed=601, idle=0.3)
    rng = np.random.default_rng(601)
    slot_a, cands_a, clean_a = edge_slot_a(rng)
    slot_b, cands_b, clean_b, pbch_payloads = edge_slot_b(rng)
    extra = 6
    sent_a = await env.send(slot_a.packet(0x0101, BANK_BEATS + extra), "slot 0x0101")
    sent_b = await env.send(slot_b.packet(0x0102), "slot 0x0102")
    env.expect(sent_a.landed[0] == 0 and sent_b.landed[0] == 1, f"packets landed in banks {sent_a.landed[0]} and "
                                                                f"{sent_b.landed[0]}, expected 0 and 1")
    await env.check_banks("two full packets")
    await env.expect_reg("DROPPED_BEATS", extra, "beats past the bank")
    await env.expect_reg("ERR_COUNT_OVERFLOW", 1, "beats past the bank")
    await env.check_irq(REGS["IRQ_OVERFLOW"], "beats past the bank")
    bank_a, bank_b = sent_a.landed[1].bank(), sent_b.landed[1].bank()
    sums_a, sums_b = bank_a.sums(), bank_b.sums()
    assert len(set(sums_a[:8])) == 8 and np.count_nonzero(sums_a != sums_b) > 100, "CCE sums too much alike"

    config = J.Config()
    first = await env.pdcch(0x6101, cands_a, 0x0101, bank_a, config, "slot A, every edge")
    expect_model(first, clean_a, "slot A")
    second = await env.pdcch(0x6102, cands_b, 0x0102, bank_b, config, "slot B, every edge")
    expect_model(second, clean_b, "slot B")
    for tag, cce, n_id_cell, ssb_index, l_max in ((0x6103, 120, 1006, 5, 8), (0x6104, 0, 17, 2, 4)):
        posted = await env.pbch(tag, cce, n_id_cell, ssb_index, l_max, 0x0102, bank_b, config, f"PBCH at {cce}")
        expect_model(posted, [0], f"PBCH at {cce}")
        want = pbch_payloads[cce]
        assert np.array_equal(posted.expected.attempts[0].payload, want), "model PBCH payload differs from nrBCH"
    ends = [Candidate(127, 0, 16, 1), Candidate(0, 4, 60, 0), Candidate(126, 1, 20, 1), Candidate(0, 0, 12, 0),
            Candidate(112, 4, 40, 2), Candidate(32, 4, 40, 2), Candidate(55, 0, 12, 1), Candidate(16, 4, 40, 1)]
    await env.pdcch(0x6105, ends, 0x0101, bank_a, config, "slot A, ends first", list_size=4)
    await env.pdcch(0x6106, ends, 0x0102, bank_b, config, "slot B, ends first", list_size=2)
    await env.enable()
    await env.drain()
    env.check_jobs()
    await env.check_irq(REGS["IRQ_DONE_HIGH"], "first jobs")

    # weak CCEs erased
    weak = J.Config(erase_thr=WEAK_THR, norm_target=12)
    await env.configure(erase_thr=WEAK_THR, norm_target=12)
    erasing = [Candidate(16, 4, 40, 1), Candidate(48, 2, 30, 3), Candidate(55, 0, 12, 1), Candidate(54, 1, 20, 2),
               Candidate(127, 0, 16, 1), Candidate(0, 4, 60, 0)]
    posted = await env.pdcch(0x6107, erasing, 0x0101, bank_a, weak, "slot A, weak CCEs erased")
    statuses = record_statuses(posted)
    assert statuses[2] == ATT["ERASED"] and statuses[3] == ATT["ERASED"], f"weak CCEs not erased: {statuses}"
    posted = await env.pdcch(0x6108, [Candidate(112, 3, 40, 1), Candidate(112, 4, 40, 2), Candidate(108, 3, 40, 0),
                                      Candidate(55, 0, 12, 1)], 0x0102, bank_b, weak, "slot B, weak CCEs erased")
    statuses = record_statuses(posted)
    assert statuses[0] == ATT["ERASED"], f"slot B: weak AL8 at 112 not erased: {statuses}"
    await env.drain()
    env.check_jobs()
    await env.check_banks("end")
    await env.check_irq(REGS["IRQ_DONE_HIGH"], "end")
    env.finish()


# READ-OUT BESIDE A PACKET


def sparse_slot(rng):
    """Slot with DCIs at CCEs 0, 8 and 112, zeros from 16 to 111 and a weak CCE at every fourth of them. At ERASE_THR
    200 its job reads ERASED and ALL_ZERO candidates in turn, so that its read-outs follow each other closely and a
    weak CCE's sum comes just before an all-zero candidate."""
    slot = ProfileSlot(rng, levels(rng, 4, 30))
    dcis = [Candidate(0, 3, 40, 0), Candidate(8, 3, 60, 1), Candidate(112, 4, 40, 2)]
    for index, cand in enumerate(dcis):
        slot.dci(cand, RNTIS[index])
    slot.zero(16, 96)
    for cce in range(16, 112, 4):
        slot.weak(cce)
    quick = []
    for weak in (24, 40, 60, 76, 92, 108):
        # an ERASED candidate that ends on a weak CCE, then an ALL_ZERO one, four times
        wide = Candidate(weak - 15, 4, 40, 2) if weak >= 31 else Candidate(weak - 7, 3, 40, 2)
        quick += [Candidate(weak, 0, 12, 0), Candidate(weak + 1, 0, 12, 1), Candidate(weak - 1, 1, 20, 2),
                  Candidate(weak + 1, 1, 20, 3), Candidate(weak - 3, 2, 30, 0), Candidate(weak + 2, 0, 12, 1), wide,
                  Candidate(weak + 2, 1, 20, 3)]
    decodes = dcis + [Candidate(8, 4, 40, 1), Candidate(104, 4, 40, 3)]
    cands = []
    for c in range(48):
        cands.append(decodes[c // 10] if c % 10 == 9 else quick[c - c // 10])
    return slot, cands


def dense_slot(rng):
    """Slot of strong levels with DCIs where the sparse slot has zeros."""
    slot = ProfileSlot(rng, levels(rng, 20, 60))
    dcis = [Candidate(16 + 16 * c, 4, 40 + 10 * c, c % 4) for c in range(6)]
    dcis += [Candidate(0, 3, 40, 0), Candidate(127, 0, 12, 1)]
    for index, cand in enumerate(dcis):
        slot.dci(cand, RNTIS[(index + 2) % 8])
    return slot, dcis


@cocotb.test()
async def readout_beside_packet(dut):
    """A packet streams into one bank while a job reads candidates out of the other, the same CCEs being zero or weak
    in the bank read and strong in the bank written. Then a packet is written beside a job on the newer bank, and the
    packet after it waits on its first beat for the bank that job holds."""
    env = await start_intake(dut, seed=602, idle=0.2)
    rng = np.random.default_rng(602)
    config = J.Config(erase_thr=WEAK_THR)
    await env.configure(erase_thr=WEAK_THR)
    sparse, sparse_cands = sparse_slot(rng)
    sent = await env.send(sparse.packet(0x0200), "slot 0x0200")
    bank_sparse = sent.landed[1].bank()
    zero_runs = [await env.pdcch(0x6200 + n, sparse_cands, 0x0200, bank_sparse, config, f"sparse job {n}")
                 for n in range(2)]
    statuses = record_statuses(zero_runs[0])
    assert statuses.count(ATT["ALL_ZERO"]) >= 15 and statuses.count(ATT["ERASED"]) >= 15, \
        f"the sparse job reads {statuses} in the model"
    await env.enable()
    in_use_from = await env.wait_in_use(0, "sparse job")

    # packet beside the read-outs
    dense, dense_cands = dense_slot(rng)
    sent = await env.send(dense.packet(0x0201), "slot 0x0201 beside the sparse jobs")
    bank_dense = sent.landed[1].bank()
    env.expect(sent.landed[0] == 1, f"packet beside the sparse jobs landed in bank {sent.landed[0]}")
    await env.drain()
    result_start, _ = env.result_span(zero_runs[1])
    if not sent.first > in_use_from or not sent.last < result_start:
        raise env.failure(f"the packet streamed in cycles {sent.first} to {sent.last}, not inside the sparse jobs "
                          f"(bank 0 in use from cycle {in_use_from}, last result write from cycle {result_start})")
    env.check_jobs()
    await env.check_banks("after the packet beside the read-outs")

    # packet beside a job on the newer bank, then a packet held for the bank that job holds
    long_cands = dense_cands + [Candidate(0, 4, 40, 0), Candidate(112, 4, 40, 1)] + dense_cands[:4]
    runner = await env.pdcch(0x6210, long_cands, 0x0201, bank_dense, config, "job on the newer bank")
    expect_model(runner, range(len(dense_cands)), "job on the newer bank")
    in_use_from = await env.wait_in_use(1, "job on the newer bank")
    third, third_cands = dense_slot(rng)
    third.zero(0, 16)
    fourth, _ = sparse_slot(rng)
    beside = env.stream.send(third.packet(0x0202, packet_beats(100, rng)), "slot 0x0202 beside the job")
    held = env.stream.send(fourth.packet(0x0203), "slot 0x0203 held")
    await beside.done.wait()
    await held.done.wait()
    await env.drain()
    write_start, write_end = env.result_span(runner)
    env.expect(beside.landed[0] == 0 and held.landed[0] == 1, f"packets landed in banks {beside.landed[0]} and "
                                                              f"{held.landed[0]}, expected 0 and 1")
    env.expect(beside.first > in_use_from and beside.last < write_start,
               f"packet beside the job streamed in cycles {beside.first} to {beside.last}, not inside the job (bank 1 "
               f"in use from cycle {in_use_from}, result write from cycle {write_start})")
    env.expect(held.first > held.offered, f"the packet for the bank in use was taken at once at cycle {held.first}")
    env.expect(held.first <= write_end, f"the held packet was taken at cycle {held.first}, after the result write of "
                                        f"the job on its bank ended at cycle {write_end}")
    cocotb.log.info(f"job on the newer bank from cycle {in_use_from}, held packet offered at cycle {held.offered} and "
                    f"taken at cycle {held.first}, result written in cycles {write_start} to {write_end}")
    env.check_jobs()

    # jobs on the two new packets
    bank_third, bank_fourth = beside.landed[1].bank(), held.landed[1].bank()
    cces = beside.landed[1].cces
    third_list = [Candidate(cces - 1, 0, 12, 0), Candidate(cces - 16, 4, 40, 1), Candidate(cces, 0, 12, 2),
                  Candidate(0, 4, 40, 0)] + third_cands[:4]
    await env.pdcch(0x6220, third_list, 0x0202, bank_third, config, "short packet beside the job")
    await env.pdcch(0x6221, sparse_cands[:12], 0x0203, bank_fourth, config, "held packet")
    await env.drain()
    env.check_jobs()
    await env.check_banks("end")
    await env.check_irq(REGS["IRQ_DONE_HIGH"], "end")
    env.finish()


# RESET IN MID-PACKET


def reset_slot(rng):
    """DCIs at the first and last CCEs of the bank, with zeros between CCEs 32 and 63."""
    slot = ProfileSlot(rng, levels(rng))
    dcis = [Candidate(0, 0, 12, 0), Candidate(1, 1, 20, 1), Candidate(3, 0, 16, 2), Candidate(8, 3, 40, 3),
            Candidate(96, 4, 60, 0), Candidate(112, 3, 40, 1), Candidate(120, 2, 30, 2), Candidate(124, 1, 20, 3),
            Candidate(126, 0, 12, 0), Candidate(127, 0, 16, 1)]
    for index, cand in enumerate(dcis):
        slot.dci(cand, RNTIS[index % 8])
    slot.zero(32, 32)
    cands = dcis + [Candidate(0, 1, 20, 0), Candidate(0, 4, 60, 1), Candidate(32, 4, 40, 2), Candidate(112, 4, 40, 3),
                    Candidate(120, 3, 40, 0)]
    return slot, cands, list(range(len(dcis)))


def short_slot(rng, cces):
    """A packet of `cces` complete CCEs with DCIs at its first and last CCEs. The list starts at its last CCE."""
    slot = ProfileSlot(rng, levels(rng, 8, 50))
    last = cces - 1
    dcis = [Candidate(0, 0, 12, 0), Candidate(1, 2, 40, 1), Candidate(last - 8, 3, 40, 2), Candidate(last, 0, 16, 3)]
    for index, cand in enumerate(dcis):
        slot.dci(cand, RNTIS[(index + 4) % 8])
    slot.zero(8, 8)
    cands = [dcis[3]] + dcis[:3] + [Candidate(0, 4, 40, 0), Candidate(last - 15, 4, 40, 1), Candidate(cces, 0, 12, 2),
                                    Candidate(last, 1, 12, 3), Candidate(8, 3, 40, 0)]
    return slot, cands, list(range(len(dcis)))


@cocotb.test()
async def reset_mid_packet(dut):
    """A reset in the middle of a CCE, with the source going on with the rest of its packet through the reset, and a
    reset while a job reads out candidates beside a packet, with a new packet offered in the cycle rst_n rises. The
    beat taken first after each reset starts a new packet in bank 0 with its own tuser, and its first CCE sum holds
    nothing of the packet cut by the reset."""
    env = await start_intake(dut, seed=603, idle=0.1)
    rng = np.random.default_rng(603)
    config = J.Config()

    # the rest of the packet becomes a new one
    cut_at = 20  # beat 20 lies inside CCE 1, whose running sum then holds 52 LLRs of full scale
    tail, tail_cands, tail_clean = reset_slot(rng)
    tail_packet = tail.packet(0x0A31)
    whole = LlrPacket(slot=0x0A30, llrs=np.concatenate([rng.choice([-128, 127], 8 * cut_at), tail_packet.llrs]))
    users = [0x0A30] + [int(u) for u in rng.integers(0, 1 << 16, whole.beats - 1)]
    users[cut_at] = 0x0A31
    env.stream.reset_after(cut_at, cycles=4, mode="continue")
    sent = env.stream.send(whole, "packet cut by a reset", users)
    await env.stream.reset_done.wait()
    await env.after_reset()
    await sent.done.wait()
    bank, received = sent.landed
    env.expect(bank == 0 and received.slot == 0x0A31, f"rest of the packet landed in bank {bank} with slot "
                                                      f"0x{received.slot:04x}")
    assert np.array_equal(received.llrs, tail_packet.llrs), "the block took another first beat after the reset"
    cocotb.log.info(f"rest of the packet: first beat taken {env.stream.first_after_reset - env.stream.released} "
                    f"cycles after the first rising edge with rst_n high")
    await env.check_banks("rest of the packet after a reset")
    posted = await env.pdcch(0x6301, tail_cands, 0x0A31, tail_packet.bank(), config, "rest of the packet")
    expect_model(posted, tail_clean, "rest of the packet")
    await env.enable()
    await env.drain()
    env.check_jobs()
    await env.configure(erase_thr=WEAK_THR)
    await env.pdcch(0x6302, tail_cands[::-1], 0x0A31, tail_packet.bank(), J.Config(erase_thr=WEAK_THR), "rest of "
                    "the packet, reversed list", list_size=2)
    await env.drain()
    env.check_jobs()
    await env.check_irq(REGS["IRQ_DONE_HIGH"], "rest of the packet")

    # a job reads out while a packet streams, a reset, and the next packet at once
    zeros = [Candidate(32 + 16 * (c % 2), 4, 40, c % 4) for c in range(10)]
    reader = await env.pdcch(0x6303, (zeros + [tail_cands[4]]) * 4, 0x0A31, tail_packet.bank(), config,
                             "job cut by a reset")
    env.checked.remove(reader)
    await env.wait_in_use(0, "job cut by a reset")
    fresh, fresh_cands, fresh_clean = short_slot(rng, 40)
    fresh_packet = fresh.packet(0x0B41, packet_beats(40, rng))
    env.stream.idle = 0.0
    env.stream.reset_after(600, cycles=3, mode="fresh")
    dropped = env.stream.send(ProfileSlot(rng, levels(rng, 60, 120)).packet(0x0B40), "packet dropped by a reset")
    first = env.stream.send(fresh_packet, "packet in the first cycle after a reset")
    await env.stream.reset_done.wait()
    if env.result_writes(reader, reader.posted):
        raise env.failure("the job beside the packet wrote its result before the reset, so the reset did not cut it")
    await env.after_reset()
    waiting = await env.pdcch(0x6304, fresh_cands, 0x0B41, None, config, "packet after a reset")
    await env.enable()
    await first.done.wait()
    env.expect(dropped.dropped and dropped.landed is None, "the packet cut by the reset completed")
    bank, received = first.landed
    env.expect(bank == 0 and received.slot == 0x0B41 and received.beats == fresh_packet.beats,
               f"packet after the reset landed in bank {bank} with slot 0x{received.slot:04x} and {received.beats} "
               f"beats")
    cocotb.log.info(f"packet after the reset: offered {first.offered - env.stream.released} and taken "
                    f"{first.first - env.stream.released} cycles after the first rising edge with rst_n high")
    env.expect(first.offered == env.stream.released, "the packet after the reset was not offered at the first edge")
    env.expect(first.first == env.stream.released, "the packet after the reset was not taken at the first edge")
    env.bank_ready([waiting], fresh_packet.bank())
    expect_model(waiting, fresh_clean, "packet after a reset")
    fetched = env.fetched(waiting, waiting.posted)
    cocotb.log.info(f"job for the packet after the reset fetched at cycle {fetched}, tlast at cycle {first.last}")
    await env.drain()
    env.check_jobs()
    await env.check_banks("end")
    await env.check_irq(REGS["IRQ_DONE_HIGH"], "end")
    env.finish()


# EXPIRY WHILE A JOB WAITS


def swap_slot(rng, old):
    """A slot that is zero where `old` is strong and strong where `old` is zero, over the same CCEs."""
    slot = ProfileSlot(rng, levels(rng, 10, 50))
    old_zero = np.abs(old.llrs.reshape(BANK_CCES, CCE_LLRS)).sum(axis=1) == 0
    for cce in np.flatnonzero(~old_zero):
        slot.zero(int(cce))
    return slot


@cocotb.test()
async def expiry_while_waiting(dut):
    """A bank expires while a job waits for its slot, and the packet for that slot lands in the expired bank over
    other CCE sums. Then a job that holds its bank while it waits for the engine behind a UCI job reaches its
    deadline there: every attempt is SKIPPED, the job ends OK and DEADLINE is raised and counted."""
    env = await start_intake(dut, seed=604, idle=0.2)
    rng = np.random.default_rng(604)
    config = J.Config()
    await env.set_deadline(1)
    await env.configure(wait=15)
    await env.enable()

    # slot 0x0400 in bank 0, expiring at the first tick
    old = ProfileSlot(rng, levels(rng))
    old_dcis = [Candidate(0, 3, 40, 0), Candidate(8, 4, 60, 1), Candidate(24, 2, 30, 2), Candidate(28, 0, 12, 3)]
    for index, cand in enumerate(old_dcis):
        old.dci(cand, RNTIS[index])
    old.zero(32, 32)
    sent = await env.send(old.packet(0x0400), "slot 0x0400")
    await env.pdcch(0x6401, old_dcis, 0x0400, sent.landed[1].bank(), config, "slot 0x0400")
    await env.drain()
    env.check_jobs()

    # slot 0x0401 in bank 1, expiring at the third tick
    await env.set_deadline(3)
    other = ProfileSlot(rng, levels(rng))
    await env.send(other.packet(0x0401, packet_beats(90, rng)), "slot 0x0401")

    # a job for slot 0x0402 waits, and bank 0 expires meanwhile
    new = swap_slot(rng, old)
    new_dcis = [Candidate(32, 4, 40, 0), Candidate(48, 3, 40, 1), Candidate(56, 2, 30, 2), Candidate(63, 0, 12, 3)]
    for index, cand in enumerate(new_dcis):
        new.dci(cand, RNTIS[index + 4])
    # the first read-out after the tlast beat is of the packet's last complete CCE
    new_cands = [new_dcis[3], Candidate(60, 2, 20, 0)] + new_dcis[:3] + [
        Candidate(0, 3, 40, 0), Candidate(8, 4, 60, 1), Candidate(28, 0, 12, 3), Candidate(64, 0, 12, 1),
        Candidate(56, 3, 40, 2)]
    waiting = await env.pdcch(0x6402, new_cands, 0x0402, None, config, "job waiting over an expiry")
    await env.wait_status(REGS["STATUS_WAITING"])
    await env.tick()
    await env.check_banks("bank 0 expired while a job waits")
    new_packet = new.packet(0x0402, packet_beats(64, rng))
    sent = await env.send(new_packet, "slot 0x0402")
    env.expect(sent.landed[0] == 0, f"packet for the waiting job landed in bank {sent.landed[0]}, not the expired "
                                    f"bank 0")
    env.bank_ready([waiting], sent.landed[1].bank())
    statuses = record_statuses(waiting)
    assert statuses[5:8] == [ATT["ALL_ZERO"]] * 3 and statuses[8] == ATT["MALFORMED"], f"model statuses {statuses}"
    expect_model(waiting, [0, 2, 3, 4], "job waiting over an expiry")
    await env.drain()
    env.check_jobs()
    await env.check_banks("job done on the refilled bank")
    await env.check_irq(REGS["IRQ_DONE_HIGH"], "job done on the refilled bank")

    # a job locked behind a UCI job whose bank expires before it starts
    await env.set_deadline(1)
    late = ProfileSlot(rng, levels(rng))
    late_cands = [Candidate(0, 3, 40, 0), Candidate(8, 2, 30, 1), Candidate(15, 0, 12, 2)]
    for index, cand in enumerate(late_cands):
        late.dci(cand, RNTIS[index])
    held = await env.pdcch(0x6403, late_cands, 0x0403, None, config, "job behind a UCI job")
    await env.wait_status(REGS["STATUS_WAITING"])
    uci = await env.post_uci(0x6404, rng.integers(0, 2, 200), 8192, label="UCI ahead of the locked job")
    await env.wait_read(uci.read_addr, 8, after=uci.posted)
    late_packet = late.packet(0x0403, packet_beats(16, rng))
    sent = await env.send(late_packet, "slot 0x0403", idle=0.0)
    in_use = await env.wait_in_use(sent.landed[0], "job behind a UCI job")
    await env.tick()
    tick_cycle = env.cycle
    held.expected = J.decode_job(held.raw, held.cand_raw, sent.landed[1].bank(), config, stop=J.Stop(first_skipped=0))
    await env.drain()
    await env.wait_uci_sent()
    uci_result = env.result_cycle(uci, uci.posted)
    if uci_result is None or not tick_cycle < uci_result:
        raise env.failure(f"the tick at cycle {tick_cycle} came after the UCI job's result write at cycle "
                          f"{uci_result}, so the locked job may have started")
    cocotb.log.info(f"locked job: bank {sent.landed[0]} in use at cycle {in_use}, tick at cycle {tick_cycle}, UCI "
                    f"result write at cycle {uci_result}")
    env.check_jobs()
    env.check_results([uci])
    env.check_uci_stream([uci])
    await env.check_banks("locked job reached its deadline")
    await env.expect_reg("ERR_COUNT_DEADLINE", 1, "locked job reached its deadline")
    await env.check_irq(REGS["IRQ_DONE_HIGH"] | REGS["IRQ_DONE_LOW"] | REGS["IRQ_DEADLINE"],
                        "locked job reached its deadline")
    env.finish()


# RANDOM TRAFFIC


def random_slot(rng):
    """A packet, full or short, with DCIs and damaged CCEs at random. Returns the slot, its complete CCEs, its beats
    and its DCI candidates."""
    full = rng.random() < 0.5
    cces = BANK_CCES if full else int(rng.integers(10, BANK_CCES))
    beats = BANK_BEATS + int(rng.integers(0, 4)) if full else packet_beats(cces, rng)
    slot = ProfileSlot(rng, levels(rng, int(rng.integers(3, 10)), int(rng.integers(30, 70))))
    dcis = []
    cce = 0
    while cce < cces:
        al_code = int(rng.integers(0, 5))
        while cce + (1 << al_code) > cces:
            al_code -= 1
        al = 1 << al_code
        if rng.random() < 0.6:
            a = int(rng.integers(1, 85 if al == 1 else 141))
            e = 0 if rng.random() < 0.7 else int(rng.integers(a + 24, CCE_LLRS * al + 1))
            cand = Candidate(cce, al_code, a, int(rng.integers(0, 4)), e=e)
            slot.dci(cand, RNTIS[int(rng.integers(0, 8))], snr=float(rng.choice([2.0, 3.0, 5.0])))
            dcis.append(cand)
        cce += al
    for cce in rng.choice(cces, max(1, cces // 8), replace=False):
        (slot.zero, slot.weak, slot.strong)[int(rng.integers(0, 3))](int(cce))
    return slot, cces, beats, dcis


def random_candidate(rng, cces):
    al_code = int(rng.integers(0, 5))
    al = 1 << al_code
    a = int(rng.integers(1, 85 if al == 1 else 141))
    e = 0 if rng.random() < 0.8 else int(rng.integers(a + 24, CCE_LLRS * al + 1))
    first = int(rng.integers(0, max(1, cces - al + 1)))
    return Candidate(first, al_code, a, int(rng.integers(0, 4)), e=e)


def random_list(rng, cces, dcis, count):
    """Candidates at the first CCE, ending at the last complete CCE and just past it, DCIs and random ones."""
    al_code = int(rng.integers(0, 5))
    al = 1 << al_code
    edges = [Candidate(0, al_code, int(rng.integers(1, 85 if al == 1 else 141)), 0),
             Candidate(cces - min(al, cces), al_code, 40 if al > 1 else 12, 1),
             Candidate(cces - 1, 0, int(rng.integers(1, 85)), 2),
             Candidate(cces, 0, 12, 3)]
    chosen = [edges[i] for i in rng.choice(len(edges), 2, replace=False)]
    if dcis:
        chosen += [dcis[i] for i in rng.choice(len(dcis), min(len(dcis), count // 2), replace=False)]
    while len(chosen) < count:
        chosen.append(random_candidate(rng, cces))
    return [chosen[i] for i in rng.permutation(len(chosen))]


# register values and AXI4 backpressure of each seed
TRAFFIC = {
    611: (J.Config(metric_thr=512, erase_thr=WEAK_THR, norm_target=8), 0.3),
    612: (J.Config(metric_thr=640, erase_thr=0, norm_target=16), 0.0),
    613: (J.Config(metric_thr=512, erase_thr=400, norm_target=5), 0.5),
}


async def traffic(dut, seed):
    """Four slots, full or short, each with one or two jobs posted before or after its packet. Each packet streams
    with idle cycles while the jobs of the slot before may still read the other bank."""
    rng = np.random.default_rng(seed)
    pick = random.Random(seed)
    config, backpressure = TRAFFIC[seed]
    env = await start_intake(dut, seed, backpressure=backpressure)
    await env.configure(metric_thr=config.metric_thr, erase_thr=config.erase_thr, norm_target=config.norm_target,
                        wait=15)
    await env.set_deadline(15)
    await env.enable()
    number = pick.choice([0x0010, 0x7FFE, 0xFFFE])
    retired = []  # PRODUCER after the jobs of each slot
    slot_jobs = []
    packets = []
    overflow = False
    for index in range(4):
        if index >= 2:
            await env.wait_consumer(0, retired[index - 2], timeout=200_000, poll=32)
        slot, cces, beats, dcis = random_slot(rng)
        lists = [random_list(rng, cces, dcis, int(rng.integers(5, 10))) for _ in range(int(rng.integers(1, 3)))]
        ahead = rng.random() < 0.5
        label = f"slot 0x{number:04x} ({cces} CCEs, {beats} beats, jobs {'before' if ahead else 'after'} it)"
        jobs = []
        if ahead:
            for n, cands in enumerate(lists):
                jobs.append(await env.pdcch(0x7000 + 16 * index + n, cands, number, None, config, f"{label} job {n}",
                                            list_size=int(rng.choice([2, 4, 8]))))
        env.stream.idle = pick.choice([0.0, 0.2, 0.5])
        sent = await env.send(slot.packet(number, beats), label)
        packets.append(sent)
        overflow |= beats > BANK_BEATS
        if ahead:
            env.bank_ready(jobs, sent.landed[1].bank())
        else:
            for n, cands in enumerate(lists):
                jobs.append(await env.pdcch(0x7000 + 16 * index + n, cands, number, sent.landed[1].bank(), config,
                                            f"{label} job {n}", list_size=int(rng.choice([2, 4, 8]))))
        slot_jobs.append(jobs)
        retired.append(env.producer[0])
        cocotb.log.info(f"{label} landed in bank {sent.landed[0]}, idle {env.stream.idle}")
        number = (number + pick.randint(1, 3)) & 0xFFFF
    await env.drain()
    env.set_backpressure(0.0)
    beside = sum(any(env.result_span(job)[1] > packets[i].first for job in slot_jobs[i - 1]) for i in range(1, 4))
    cocotb.log.info(f"seed {seed}: {config}, AXI4 backpressure {backpressure}, {beside} of 3 packets started while a "
                    f"job of the slot before had not retired")
    if not beside:
        env.mismatches.append(f"seed {seed}: no packet streamed while a job of the slot before still ran")
    env.check_jobs()
    await env.check_banks("end")
    await env.expect_reg("DROPPED_BEATS", env.banks.dropped, "end")
    await env.check_irq(REGS["IRQ_DONE_HIGH"] | (REGS["IRQ_OVERFLOW"] if overflow else 0), "end")
    env.finish()


@cocotb.test()
async def traffic_611(dut):
    await traffic(dut, 611)


@cocotb.test()
async def traffic_612(dut):
    await traffic(dut, 612)


@cocotb.test()
async def traffic_613(dut):
    await traffic(dut, 613)


# PYTEST


TESTS = ["cce_edges", "readout_beside_packet", "reset_mid_packet", "expiry_while_waiting", "traffic_611",
         "traffic_612", "traffic_613"]


@pytest.mark.top
@pytest.mark.parametrize("name", TESTS)
def test_top_llr(name):
    run_top("test_top_llr", name)
