import random

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

import kal_sim
from kal_model.frontend import READ_ALL_ZERO, READ_ERASED, READ_OK, candidate_readout

CLOCK_NS = 10
CCE_LLRS = 108
CCES = 128
BANK_BEATS = 1728
LLRS_PER_BEAT = 8
SEND_CYCLES_MAX = 20_000  # a whole bank of beats with room for stalls
EMPTY, FILLING, READY, EXPIRED = range(4)
ERASE_THR_RESET = 1
NORM_TARGET_RESET = 8
TIMEOUT = 20000
READ_LATENCY = 11  # verdict to the first beat of an even first CCE, then one beat per cycle


# REFERENCE


def stored_llrs(port, keep):
    """Bank LLRs as signed values: -128 taken as -127, bytes with tkeep low as 0."""
    values = np.maximum(np.asarray(port, dtype=np.int64), -127)
    return np.where(np.asarray(keep, dtype=bool), values, 0)


def complete_cces(beats):
    return min(CCES, (LLRS_PER_BEAT * beats) // CCE_LLRS)


class BankModel:
    """Bank selection of the interface specification, section LLR packets and banks."""

    def __init__(self):
        self.state = [EMPTY, EMPTY]
        self.slot = [0, 0]
        self.llr = [None, None]
        self.cces = [0, 0]
        self.newest = 1
        self.in_use = None

    def pick(self):
        free = [self.state[b] in (EMPTY, EXPIRED) and self.in_use != b for b in range(2)]
        if all(free):
            return 1 - self.newest
        if free[0]:
            return 0
        if free[1]:
            return 1
        older = 1 - self.newest
        if self.state[older] == READY and self.in_use != older:
            return older
        return None

    def fill(self, bank, slot, llr, beats):
        self.state[bank] = READY
        self.slot[bank] = slot
        self.llr[bank] = llr
        self.cces[bank] = complete_cces(beats)
        self.newest = bank

    def match(self, slot):
        banks = [b for b in range(2) if self.state[b] == READY and self.slot[b] == slot]
        if len(banks) == 2:
            return self.newest
        return banks[0] if banks else None


# STIMULUS


def random_packet(rng, beats, style="random"):
    count = beats * LLRS_PER_BEAT
    if style == "low":
        port = [rng.randint(-2, 2) for _ in range(count)]
    elif style == "extreme":
        port = [rng.choice([-128, -127, 127, 0, 1, -1]) for _ in range(count)]
    else:
        port = [rng.randint(-128, 127) for _ in range(count)]
    keep = [1] * count
    if style == "random":
        for i in rng.sample(range(count), count // 50):
            keep[i] = 0
    return port, keep


def shape_cces(port, keep, rng, zero=(), low=(), single=()):
    """Overwrite whole CCEs with zeros, a few small LLRs or a single +-1, to reach the erasure rules."""
    for c in list(zero) + list(single):
        for i in range(CCE_LLRS * c, CCE_LLRS * (c + 1)):
            port[i] = 0
    for c in single:
        i = CCE_LLRS * c + rng.randrange(CCE_LLRS)
        port[i] = rng.choice([-1, 1])
        keep[i] = 1
    for c in low:
        for i in range(CCE_LLRS * c, CCE_LLRS * (c + 1)):
            port[i] = rng.choice([0, 0, 0, 1, -1, 2])
            keep[i] = 1


# BENCH


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_llr"), dut.clk)
        self.model = BankModel()
        self.dropped = 0
        self.overflows = 0
        self.fills = [0, 0]
        self.dones = [0, 0]
        self.beats = 0
        self.cycle = 0
        self.done_cycle = None
        self.idle_inputs()
        cocotb.start_soon(self.count_events())
        cocotb.start_soon(self.check_reset())

    def idle_inputs(self):
        dut = self.dut
        dut.i_erase_thr.value = ERASE_THR_RESET
        dut.i_norm_target.value = NORM_TARGET_RESET
        dut.i_lock_req.value = 0
        dut.i_lock_slot.value = 0
        dut.i_expire.value = 0
        dut.i_rd_start.value = 0
        dut.i_rd_bank.value = 0
        dut.i_rd_cce.value = 0
        dut.i_rd_ncce.value = 1
        dut.i_rd_e.value = 1
        dut.i_rd_abort.value = 0

    async def check_reset(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if dut.rst_n.value == 0:
                assert dut.s_axis_llr_tready.value == 0, "tready high in reset"

    async def count_events(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if dut.rst_n.value != 1:
                continue
            if int(dut.o_bank_done.value):
                self.done_cycle = self.cycle
            self.beats += int(dut.s_axis_llr_tvalid.value and dut.s_axis_llr_tready.value)
            self.dropped += int(dut.o_beat_dropped.value)
            self.overflows += int(dut.o_overflow.value)
            for b in range(2):
                self.fills[b] += (int(dut.o_bank_fill.value) >> b) & 1
                self.dones[b] += (int(dut.o_bank_done.value) >> b) & 1

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model = BankModel()

    async def send(self, slot, port, keep, tuser_tail=None):
        """Send one packet; tuser_tail, when given, is driven on every beat after the first."""
        tuser = [slot] * LLRS_PER_BEAT
        tuser += [slot if tuser_tail is None else tuser_tail] * (len(port) - LLRS_PER_BEAT)
        frame = AxiStreamFrame(bytes(v & 0xFF for v in port), tkeep=list(keep), tuser=tuser)
        await self.source.send(frame)
        for _ in range(SEND_CYCLES_MAX):
            if self.source.idle():
                break
            await RisingEdge(self.dut.clk)
        else:
            raise AssertionError(f"packet for slot {slot} not taken within {SEND_CYCLES_MAX} cycles")

    async def packet(self, slot, port, keep):
        """Send a packet and update the bank model with the bank the specification picks."""
        bank = self.model.pick()
        assert bank is not None, "test sends a packet that can take no bank"
        fills = list(self.fills)
        await self.send(slot, port, keep)
        await FallingEdge(self.dut.clk)
        assert self.fills[bank] == fills[bank] + 1, f"packet for slot {slot} did not take bank {bank}"
        beats = len(port) // LLRS_PER_BEAT
        llr = stored_llrs(port[:BANK_BEATS * LLRS_PER_BEAT], keep[:BANK_BEATS * LLRS_PER_BEAT])
        self.model.fill(bank, slot, llr, beats)
        self.check_banks()
        return bank

    def check_banks(self):
        dut = self.dut
        states = int(dut.o_bank_state.value)
        slots = int(dut.o_bank_slot.value)
        cces = int(dut.o_bank_cces.value)
        for b in range(2):
            assert (states >> (2 * b)) & 3 == self.model.state[b], (
                f"bank {b} state {(states >> (2 * b)) & 3}, expected {self.model.state[b]}")
            if self.model.state[b] != EMPTY:
                assert (slots >> (16 * b)) & 0xFFFF == self.model.slot[b], f"bank {b} slot"
                assert (cces >> (8 * b)) & 0xFF == self.model.cces[b], f"bank {b} complete CCEs"

    async def lock(self, slot):
        dut = self.dut
        dut.i_lock_req.value = 1
        dut.i_lock_slot.value = slot
        for _ in range(4):
            await FallingEdge(dut.clk)
            if dut.o_lock_valid.value == 1:
                bank = int(dut.o_lock_bank.value)
                assert bank == self.model.match(slot), f"slot {slot} locked bank {bank}"
                assert int(dut.o_lock_cces.value) == self.model.cces[bank]
                self.model.in_use = bank
                return bank
        assert self.model.match(slot) is None, f"slot {slot} did not lock a READY bank"
        return None

    async def unlock(self):
        self.dut.i_lock_req.value = 0
        await FallingEdge(self.dut.clk)
        self.model.in_use = None

    async def expire(self, bank):
        self.dut.i_expire.value = 1 << bank
        await FallingEdge(self.dut.clk)
        self.dut.i_expire.value = 0
        if self.model.state[bank] == READY:
            self.model.state[bank] = EXPIRED

    async def read(self, bank, first, ncce, e, erase_thr, norm_target):
        """Run one read-out and return (verdict, LLR list) as seen at the ports."""
        dut = self.dut
        dut.i_erase_thr.value = erase_thr
        dut.i_norm_target.value = norm_target
        dut.i_rd_start.value = 1
        dut.i_rd_bank.value = bank
        dut.i_rd_cce.value = first
        dut.i_rd_ncce.value = ncce
        dut.i_rd_e.value = e
        await FallingEdge(dut.clk)
        dut.i_rd_start.value = 0
        # The inputs are sampled at the start, so changing them now must not matter.
        dut.i_erase_thr.value = ERASE_THR_RESET if erase_thr != ERASE_THR_RESET else 0
        dut.i_norm_target.value = 31 if norm_target != 31 else 1
        verdict = None
        llrs = []
        for cycle in range(1, TIMEOUT):
            if dut.o_rd_verdict_valid.value == 1:
                assert verdict is None, "two verdicts"
                assert cycle == ncce + 3, f"verdict in cycle {cycle} after the start"
                verdict_cycle = cycle
                verdict = READ_ALL_ZERO if dut.o_rd_all_zero.value else READ_ERASED if dut.o_rd_erased.value else READ_OK
            if dut.o_llr_valid.value == 1:
                assert verdict == READ_OK, "LLRs streamed without an OK verdict"
                expected_cycle = verdict_cycle + READ_LATENCY + (first & 1) + len(llrs) // LLRS_PER_BEAT
                assert cycle == expected_cycle, f"beat {len(llrs) // LLRS_PER_BEAT} in cycle {cycle}"
                word = int(dut.o_llr.value)
                for lane in range(LLRS_PER_BEAT):
                    field = (word >> (6 * lane)) & 0x3F
                    assert field != 0x20, "negative zero streamed"
                    llrs.append(-(field & 0x1F) if field & 0x20 else field)
                if dut.o_llr_last.value == 1:
                    break
            if verdict in (READ_ALL_ZERO, READ_ERASED) and dut.o_rd_idle.value == 1:
                break
            await FallingEdge(dut.clk)
        else:
            raise AssertionError("read-out did not finish")
        await FallingEdge(dut.clk)
        assert dut.o_rd_idle.value == 1
        return verdict, llrs

    async def check_read(self, bank, first, ncce, e, erase_thr=ERASE_THR_RESET, norm_target=NORM_TARGET_RESET):
        cand = self.model.llr[bank][CCE_LLRS * first:CCE_LLRS * (first + ncce)].reshape(ncce, CCE_LLRS)
        status, expected = candidate_readout(cand, e, erase_thr, norm_target)
        verdict, got = await self.read(bank, first, ncce, e, erase_thr, norm_target)
        label = f"bank {bank} CCE {first} AL {ncce} E {e} thr {erase_thr} target {norm_target}"
        assert verdict == int(status), f"{label}: verdict {verdict}, expected {int(status)}"
        if verdict == READ_OK:
            padded = [int(x) for x in expected] + [0] * (-e % LLRS_PER_BEAT)
            wrong = [i for i in range(len(padded)) if got[i] != padded[i]] if len(got) == len(padded) else ["length"]
            assert not wrong, f"{label}: {len(wrong)} LLRs differ, first at {wrong[:4]}, got {len(got)} of {len(padded)}"
        return verdict


async def setup(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
    bench = Bench(dut)
    await bench.reset()
    return bench


def random_candidate(rng, cces):
    ncce = rng.choice([1, 2, 4, 8, 16, 8])
    ncce = min(ncce, cces)
    first = rng.randrange(cces - ncce + 1)
    e = rng.choice([CCE_LLRS * ncce, rng.randint(1, CCE_LLRS * ncce)])
    return first, ncce, e


# TESTS


@cocotb.test()
async def readout_normalization(dut):
    bench = await setup(dut)
    rng = random.Random(21)
    bench.source.set_pause_generator(iter(lambda: rng.random() < 0.2, None))
    port, keep = random_packet(rng, BANK_BEATS)
    shape_cces(port, keep, rng, zero=[3, 40, 41], low=[5, 6, 7, 90])
    bank = await bench.packet(100, port, keep)
    assert await bench.lock(100) == bank
    cases = [(0, 16, 1728), (1, 16, 1728), (127, 1, 108), (120, 8, 864), (3, 1, 108), (2, 4, 300), (40, 2, 216),
             (5, 2, 200), (6, 2, 100), (88, 4, 7)]
    for first, ncce, e in cases:
        await bench.check_read(bank, first, ncce, e)
    for _ in range(40):
        first, ncce, e = random_candidate(rng, CCES)
        await bench.check_read(bank, first, ncce, e, erase_thr=rng.choice([0, 1, 100, 2000, 6000]),
                               norm_target=rng.randint(1, 31))
    await bench.unlock()


@cocotb.test()
async def erasure_and_all_zero(dut):
    bench = await setup(dut)
    rng = random.Random(22)
    port, keep = random_packet(rng, BANK_BEATS, "low")
    shape_cces(port, keep, rng, zero=range(0, 16), low=range(16, 32), single=range(32, 36))
    big, big_keep = random_packet(rng, 16 * CCE_LLRS // LLRS_PER_BEAT, "extreme")
    port[64 * CCE_LLRS:80 * CCE_LLRS] = big
    keep[64 * CCE_LLRS:80 * CCE_LLRS] = big_keep
    bank = await bench.packet(7, port, keep)
    await bench.lock(7)
    seen = set()
    for first, ncce, e, thr in [(0, 16, 1728, 1), (0, 8, 864, 0), (16, 16, 1728, 1), (16, 16, 1728, 300),
                                (8, 16, 1728, 300), (64, 16, 1728, 0), (60, 8, 800, 200), (16, 1, 108, 16383),
                                (64, 16, 1500, 16383), (64, 16, 1728, 13716), (32, 4, 432, 1), (32, 4, 432, 2),
                                (30, 4, 400, 2), (12, 8, 864, 2)]:
        seen.add(await bench.check_read(bank, first, ncce, e, erase_thr=thr, norm_target=rng.randint(1, 31)))
    for _ in range(20):
        first, ncce, e = random_candidate(rng, CCES)
        seen.add(await bench.check_read(bank, first, ncce, e, erase_thr=rng.choice([0, 1, 20, 150]),
                                        norm_target=rng.randint(1, 31)))
    assert seen == {READ_OK, READ_ALL_ZERO, READ_ERASED}, f"verdicts covered: {seen}"


@cocotb.test()
async def bank_selection(dut):
    bench = await setup(dut)
    rng = random.Random(23)
    bench.source.set_pause_generator(iter(lambda: rng.random() < 0.1, None))
    short = lambda: random_packet(rng, 60)

    assert await bench.packet(1, *short()) == 0
    assert await bench.packet(2, *short()) == 1
    assert await bench.lock(2) == 1
    assert await bench.packet(3, *short()) == 0, "the older bank is free, so it is refilled"
    await bench.unlock()
    assert await bench.lock(1) is None, "slot 1 was overwritten"

    # Both READY, the older bank in use: the first beat waits until the lock is released
    assert await bench.lock(2) == 1
    assert bench.model.pick() is None
    port, keep = short()
    fills = list(bench.fills)
    sender = cocotb.start_soon(bench.send(4, port, keep))
    for _ in range(50):
        await FallingEdge(dut.clk)
        assert dut.s_axis_llr_tready.value == 0, "tready high with no bank free"
    assert bench.fills == fills
    await bench.unlock()
    await sender
    await FallingEdge(dut.clk)
    assert bench.fills[1] == fills[1] + 1
    bench.model.fill(1, 4, stored_llrs(port, keep), len(port) // LLRS_PER_BEAT)
    bench.check_banks()
    assert await bench.lock(3) == 0
    await bench.unlock()

    # Expired banks are free again, and the one not filled last goes first
    await bench.expire(0)
    await bench.expire(1)
    bench.check_banks()
    assert await bench.lock(4) is None, "an expired bank matched"
    assert await bench.packet(5, *short()) == 0
    assert await bench.packet(6, *short()) == 1

    # Two packets with the same slot: the job takes the one completed last
    assert await bench.packet(6, *short()) == 0
    assert await bench.lock(6) == 0
    await bench.unlock()

    # Expiry in the cycle a lock request would match
    dut.i_lock_req.value = 1
    dut.i_lock_slot.value = 6
    dut.i_expire.value = 1
    await FallingEdge(dut.clk)
    dut.i_expire.value = 0
    bench.model.state[0] = EXPIRED
    await FallingEdge(dut.clk)
    assert int(dut.o_lock_bank.value) == 1 and dut.o_lock_valid.value == 1, "expired bank 0 was locked"
    bench.model.in_use = 1
    await bench.unlock()

    # Later slots mark a waiting job stale, earlier ones do not
    for job_slot, stale in [(6, False), (5, True), (0xFFF0, True), (7, False), (6 + 0x8000, False)]:
        dut.i_lock_req.value = 1
        dut.i_lock_slot.value = job_slot
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        lock_valid = int(dut.o_lock_valid.value)
        assert int(dut.o_lock_stale.value) == int(stale and not lock_valid), f"stale flag for job slot {job_slot:#x}"
        await bench.unlock()
    assert bench.dones == bench.fills


@cocotb.test()
async def grant_meets_expiry(dut):
    """kal_jobq refuses a grant that arrives with its bank's expiry pulse and drops the request for one cycle."""
    bench = await setup(dut)
    rng = random.Random(27)
    assert await bench.packet(1, *random_packet(rng, 60)) == 0
    assert await bench.packet(2, *random_packet(rng, 60)) == 1

    dut.i_lock_req.value = 1
    dut.i_lock_slot.value = 2
    await FallingEdge(dut.clk)
    assert dut.o_lock_valid.value == 1 and int(dut.o_lock_bank.value) == 1, "slot 2 did not lock bank 1"

    # Grant and expiry in one cycle, and the one-beat packet queued to be offered in the next
    dut.i_expire.value = 0b10
    port, keep = random_packet(rng, 1)
    fills = list(bench.fills)
    sender = cocotb.start_soon(bench.send(3, port, keep))
    await FallingEdge(dut.clk)
    bench.model.state[1] = EXPIRED

    # Request low while the packet is offered
    dut.i_expire.value = 0
    dut.i_lock_req.value = 0
    assert dut.s_axis_llr_tvalid.value == 1, "packet not offered in the cycle the request is low"
    assert dut.s_axis_llr_tready.value == 1, "tready low with bank 1 EXPIRED"
    in_use = int(dut.o_bank_in_use.value)
    bench.check_banks()
    await sender
    await FallingEdge(dut.clk)
    assert bench.fills[1] == fills[1] + 1 and bench.fills[0] == fills[0], (
        f"packet took bank fills {[bench.fills[b] - fills[b] for b in range(2)]}, expected bank 1")
    assert in_use == 0, f"in use {in_use:#b} after the refused grant"
    bench.model.fill(1, 3, stored_llrs(port, keep), 1)
    bench.check_banks()

    # The request is back and finds slot 3 later than the job's slot
    dut.i_lock_req.value = 1
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert dut.o_lock_valid.value == 0 and dut.o_lock_stale.value == 1, "the request after the refusal was not stale"
    await bench.unlock()
    assert await bench.lock(1) == 0, "slot 1 was overwritten"
    await bench.check_read(0, 0, 4, 432)
    await bench.unlock()


@cocotb.test()
async def overflow_and_short_packets(dut):
    bench = await setup(dut)
    rng = random.Random(24)
    port, keep = random_packet(rng, BANK_BEATS + 37)
    bank = await bench.packet(9, port, keep)
    assert bench.dropped == 37 and bench.overflows == 1, f"dropped {bench.dropped}, overflows {bench.overflows}"
    await bench.lock(9)
    await bench.check_read(bank, 112, 16, 1728)
    await bench.check_read(bank, 0, 4, 432)
    await bench.unlock()

    for beats in [1, 13, 14, 27, 100, 1727]:
        port, keep = random_packet(rng, beats)
        slot = 200 + beats
        bank = await bench.packet(slot, port, keep)
        cces = complete_cces(beats)
        if cces:
            await bench.lock(slot)
            await bench.check_read(bank, cces - 1, 1, 108)
            first, ncce, e = random_candidate(rng, cces)
            await bench.check_read(bank, first, ncce, e)
            await bench.unlock()
    assert bench.dropped == 37 and bench.overflows == 1


@cocotb.test()
async def read_right_after_tlast(dut):
    """A job already waiting locks the bank as soon as it is READY and reads the last CCE at once."""
    bench = await setup(dut)
    rng = random.Random(27)
    cases = [(BANK_BEATS, 112, 16), (BANK_BEATS, 127, 1), (27 * 10, 19, 1), (27 * 10 + 14, 16, 4)]
    for index, (beats, first, ncce) in enumerate(cases):
        port, keep = random_packet(rng, beats)
        slot = 300 + index
        dut.i_lock_req.value = 1
        dut.i_lock_slot.value = slot
        bank = await bench.packet(slot, port, keep)
        if dut.o_lock_valid.value == 0:
            await FallingEdge(dut.clk)
        assert dut.o_lock_valid.value == 1 and int(dut.o_lock_bank.value) == bank, "lock not granted at once"
        # The handshake edge is counted as cycle 0, so 1 means valid from the second cycle after tlast
        assert bench.cycle - bench.done_cycle == 1, f"lock valid {bench.cycle - bench.done_cycle} edges after tlast"
        bench.model.in_use = bank
        await bench.check_read(bank, first, ncce, CCE_LLRS * ncce)
        await bench.unlock()


@cocotb.test()
async def read_abort(dut):
    bench = await setup(dut)
    rng = random.Random(25)
    port, keep = random_packet(rng, BANK_BEATS)
    bank = await bench.packet(11, port, keep)
    await bench.lock(11)
    for delay in [0, 3, 20, 40, 150]:
        dut.i_rd_start.value = 1
        dut.i_rd_bank.value = bank
        dut.i_rd_cce.value = 1
        dut.i_rd_ncce.value = 16
        dut.i_rd_e.value = 1728
        await FallingEdge(dut.clk)
        dut.i_rd_start.value = 0
        for _ in range(delay):
            await FallingEdge(dut.clk)
        dut.i_rd_abort.value = 1
        await FallingEdge(dut.clk)
        dut.i_rd_abort.value = 0
        assert dut.o_rd_idle.value == 1 and dut.o_llr_valid.value == 0, "abort did not stop the read-out"
        await bench.check_read(bank, rng.randrange(100), 8, 864)


@cocotb.test()
async def reset_behaviour(dut):
    bench = await setup(dut)
    rng = random.Random(26)

    # Reset while idle clears the banks
    await bench.packet(30, *random_packet(rng, 100))
    await bench.reset()
    bench.check_banks()
    assert await bench.lock(30) is None, "a bank survived reset"
    await bench.unlock()

    # Reset as a packet starts, then its next beat in the first cycle after reset
    bench.source.set_pause_generator(None)
    port, keep = random_packet(rng, 200)
    sender = cocotb.start_soon(bench.send(31, port, keep))
    await RisingEdge(dut.clk)
    await bench.reset()
    fills = list(bench.fills)
    await RisingEdge(dut.clk)
    assert dut.s_axis_llr_tready.value == 1 and dut.s_axis_llr_tvalid.value == 1, "beat not taken after reset"
    await sender
    await FallingEdge(dut.clk)
    assert bench.fills[0] == fills[0] + 1

    # Reset in mid-packet: the rest of the packet starts a new one in bank 0 with its own tuser
    await bench.reset()
    port, keep = random_packet(rng, BANK_BEATS)
    before = bench.beats
    sender = cocotb.start_soon(bench.send(40, port, keep, tuser_tail=41))
    for _ in range(500):
        await FallingEdge(dut.clk)
    assert dut.o_llr_active.value == 1
    taken = bench.beats - before
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.o_bank_state.value) == 0 and dut.o_llr_active.value == 0, "reset left a bank or packet open"
    dut.rst_n.value = 1
    bench.model = BankModel()
    await sender
    await FallingEdge(dut.clk)
    tail = LLRS_PER_BEAT * taken
    bench.model.fill(0, 41, stored_llrs(port[tail:], keep[tail:]), BANK_BEATS - taken)
    bench.check_banks()
    await bench.lock(41)
    await bench.check_read(0, 0, 16, 1728)
    await bench.unlock()

    # Reset during a read-out
    await bench.lock(41)
    dut.i_rd_start.value = 1
    dut.i_rd_bank.value = 0
    dut.i_rd_cce.value = 0
    dut.i_rd_ncce.value = 1
    dut.i_rd_e.value = 108
    await FallingEdge(dut.clk)
    dut.i_rd_start.value = 0
    for _ in range(8):
        await FallingEdge(dut.clk)
    dut.i_lock_req.value = 0
    await bench.reset()
    assert dut.o_rd_idle.value == 1 and dut.o_llr_valid.value == 0 and dut.o_lock_valid.value == 0
    port, keep = random_packet(rng, BANK_BEATS)
    bank = await bench.packet(50, port, keep)
    await bench.lock(50)
    await bench.check_read(bank, 17, 16, 1700)
    await bench.unlock()


# RUNNER


def test_llr_in():
    kal_sim.run("kal_llr_in", "kal_llr_in", "test_llr_in", filelists=("kal_llr_in",))
