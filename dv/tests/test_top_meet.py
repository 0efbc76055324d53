import os
import random

import cocotb
import numpy as np
import pytest
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge

from kal_axi_err_mem import DECERR, RESP_NAMES, SLVERR
from kal_pytest import run_top
from kal_model import job as J
from kal_model.job import Candidate, PbchJob, PdcchJob, UciJob
from kal_model.job_stim import SlotBuilder, random_payload
from kal_rings_env import RingsEnv
from kal_top_env import CLOCK_NS, REGS, RING_REG, TopEnv

RNTIS = (0x1234, 0xBEEF, 0x0001, 0x7FFF, 0x8000, 0x4A4A, 0x0F0F, 0xC3C3)
SCRAMBLE = ((41, 0x1234), (617, 0x0000), (3, 0x0005), (1007, 0xFFFF))
PACKET_CCES = 24
LONG_CANDS = [Candidate(2 * c, 1, 40, c % 4) for c in range(12)]  # twelve AL2 decodes at N = 256
SHORT_CANDS = [Candidate(0, 1, 20, 0, n=64), Candidate(4, 0, 12, 1, n=64)]


def window():
    """Window of the AXI4-Lite manager, which is also the cycle that ends with the handshakes made in it."""
    return int(get_sim_time("ns")) // CLOCK_NS


def sign(value):
    return (value > 0) - (value < 0)


def slot_packet(rng, number, cands, cces=PACKET_CCES):
    """Packet of `cces` CCEs with a DCI on every candidate, each with fresh payload bits."""
    slot = SlotBuilder(rng, cces=cces)
    for c, cand in enumerate(cands):
        slot.dci(cand, random_payload(rng, cand.a), RNTIS[c % len(RNTIS)], SCRAMBLE[cand.scramble], sigma=4.0)
    return slot.packet(number, beats=cces * 108 // 8)


# ENVIRONMENT


class MeetEnv(RingsEnv):
    """RingsEnv that records the LLR and AXI4 address handshakes and o_irq in every cycle, and that pulses
    i_slot_tick in chosen cycles.

    Cycles are windows of the AXI4-Lite manager. A register write whose handshakes complete in window k meets the
    events of window k + 1, and its new value shows from window k + 2. An event in window k shows in o_irq from
    window k + 1.
    """

    async def start(self, reset_cycles=5):
        await super().start(reset_cycles)
        self.llr_beats = []  # (window, cycle, beat index in its packet, tlast)
        self.llr_offers = []  # window in which each packet first offered its first beat
        self.addresses = []  # (window, cycle, channel, address, beats) per m_axi address handshake
        self.read_ends = []  # window of every m_axi read beat with rlast
        self.irq_level = {}
        self.tick_at = set()
        self.on_fall = []  # hooks called with the window at every falling edge, before the tick is driven
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        index = 0
        offered = False
        tick = 0
        while True:
            await FallingEdge(dut.clk)
            k = window()
            if dut.rst_n.value:
                self.irq_level[k] = int(dut.o_irq.value)
                valid = int(dut.s_axis_llr_tvalid.value)
                if valid and index == 0 and not offered:
                    self.llr_offers.append(k)
                    offered = True
                if valid and dut.s_axis_llr_tready.value:
                    last = int(dut.s_axis_llr_tlast.value)
                    self.llr_beats.append((k, self.cycle, index, last))
                    index = 0 if last else index + 1
                    offered = False
                for channel in ("ar", "aw"):
                    if getattr(dut, f"m_axi_{channel}valid").value and getattr(dut, f"m_axi_{channel}ready").value:
                        self.addresses.append((k, self.cycle, channel, int(getattr(dut, f"m_axi_{channel}addr").value),
                                               int(getattr(dut, f"m_axi_{channel}len").value) + 1))
                if dut.m_axi_rvalid.value and dut.m_axi_rready.value and dut.m_axi_rlast.value:
                    self.read_ends.append(k)
            else:
                index, offered = 0, False
            for hook in list(self.on_fall):
                hook(k)
            want = int(k in self.tick_at)
            if want != tick:
                dut.i_slot_tick.value = want
                tick = want
            if want:
                self.tick_count += 1

    # TICKS AND WRITES AT CHOSEN CYCLES

    def tick_near_tlast(self, beats, offset):
        """Pulses i_slot_tick `offset` cycles from the tlast handshake of the next packet, which has `beats` beats
        and streams without a pause. Returns a dict that receives the windows of the tick and of tlast."""
        state = {"tick": None, "tlast": None}
        start = len(self.llr_beats)

        def hook(k):
            beat = self.llr_beats[-1] if len(self.llr_beats) > start else None
            if beat is not None and beat[0] == k:
                if beat[3]:
                    state["tlast"] = k
                if offset <= 0 and beat[2] == beats - 1 + offset and state["tick"] is None:
                    self.tick_at.add(k)
                    state["tick"] = k
            if offset > 0 and state["tlast"] is not None and k == state["tlast"] + offset:
                self.tick_at.add(k)
                state["tick"] = k
            if state["tick"] is not None and state["tlast"] is not None:
                self.on_fall.remove(hook)

        self.on_fall.append(hook)
        return state

    def write_near_first_beat(self, name, value, distance):
        """Offers a register write once the next packet's first beat is taken, so that its handshakes complete
        `distance` cycles after that beat. Returns a dict that receives the access and the first beat's window."""
        state = {"access": None, "first": None}
        start = len(self.llr_beats)

        def hook(k):
            if len(self.llr_beats) > start:
                state["first"] = self.llr_beats[start][0]
                state["access"] = self.axil.write_access(REGS[name], value, at=state["first"] + distance)
                self.on_fall.remove(hook)

        self.on_fall.append(hook)
        return state

    async def wait_consumer(self, ring, value, timeout=30_000, poll=16):
        await super().wait_consumer(ring, value, timeout=timeout, poll=poll)

    async def wait_idle(self, timeout=30_000, poll=16):
        await super().wait_idle(timeout=timeout, poll=poll)

    def irq_rise_after(self, k):
        rises = [w for w, level in self.irq_level.items() if w > k and level]
        return min(rises) if rises else None

    def packets_since(self, start):
        """(first beat, last beat) of every packet completed in llr_beats[start:]."""
        packets, first = [], None
        for beat in self.llr_beats[start:]:
            if beat[2] == 0:
                first = beat
            if beat[3]:
                packets.append((first, beat))
        return packets

    def expect(self, condition, message):
        if not condition:
            self.mismatches.append(message)

    async def check_banks(self, banks, label):
        for b in (0, 1):
            got = await self.read(f"BANK{b}_STATUS")
            want = banks.status_word(b)
            self.expect(got == want, f"{label}: BANK{b}_STATUS reads 0x{got:08x}, expected 0x{want:08x}")

    async def expect_reg(self, name, want, label):
        got = await self.read(name)
        self.expect(got == want, f"{label}: {name} reads 0x{got:x}, expected 0x{want:x}")
        return got

    async def run_empty(self, ring, tag, kind, publish=True):
        """Posts a job that ends at once: an empty PDCCH job or a malformed one on the high ring, a malformed UCI job
        of one or two code blocks on the low ring."""
        if ring == 0:
            job = PdcchJob(tag, RNTIS[:2], [], 2, 1, SCRAMBLE) if kind == 0 else \
                PdcchJob(tag, RNTIS[:2], [Candidate(0, 1, 20)], 2, 1, SCRAMBLE, list_code=0)
            return await self.post_decode(job, None, J.Config(), f"empty 0x{tag:x}", publish=publish)
        a, e = ((11, 100), (1013, 1035))[kind]
        return await self.post_uci(tag, np.zeros(a, dtype=np.int64), e, label=f"refused UCI 0x{tag:x}",
                                   publish=publish)


async def start_meet(dut, seed, high_size=4, low_size=2, deadline=15, wait=15, memory="ram"):
    env = MeetEnv(dut, seed=seed, watchdog_cycles=100_000, memory=memory)
    await env.start()
    await env.setup_rings(high_size=high_size, low_size=low_size)
    await env.configure(deadline=deadline, wait=wait)
    return env


def record_cycles(env, job):
    return [r["cycles"] for r in J.unpack_result(env.read_result(job.result_addr))["records"]]


def result_beats(env, job):
    length = len(job.expected.pack())
    return [c for c, a, _ in env.write_log if job.result_addr <= a < job.result_addr + length]


def hold_reads_of(env, address, length):
    """Holds the read data channel from the first beat of [address, address + length) that the memory reads."""
    start = len(env.read_log)

    def pauses():
        held = False
        while True:
            held = held or any(address <= a < address + length for _, a, _ in env.read_log[start:])
            yield held

    env.ram.read_if.r_channel.set_pause_generator(pauses())


def release_reads(env):
    env.ram.read_if.r_channel.set_pause_generator(None)
    env.ram.read_if.r_channel.pause = False


# PACKETS AND BANKS


@cocotb.test()
async def packet_meets_bank_in_use(dut):
    """A packet that needs the older bank while a job decodes from it waits on its first beat until the job's
    attempts have ended, and the job decodes the old contents. While the job's candidate list is read no job holds
    the bank, so the packet takes it at once and the job ends STALE_SLOT. A packet arriving while a job reads the
    newer bank takes the older bank at once, and a job for the slot it overwrote ends STALE_SLOT."""
    env = await start_meet(dut, seed=401)
    rng = np.random.default_rng(401)
    config = J.Config()
    banks = J.BankSet(deadline_ticks=15)
    cands = LONG_CANDS[:6]
    packets = {n: slot_packet(rng, n, cands) for n in (10, 11, 12, 13, 14)}
    # slot 11 goes first, so that no bank holds a slot later than that of the job on the older bank
    for n in (11, 10):
        await env.send(packets[n])
        banks.packet(packets[n])
    await env.check_banks(banks, "two READY banks")
    await env.enable()

    async def bank1_in_use():
        for _ in range(200):
            if (await env.read("BANK1_STATUS")) & REGS["BANK_IN_USE"]:
                return
        raise env.failure("BANK1_STATUS never showed IN_USE while the job on bank 1 ran")

    async def held_behind(job, number, label):
        """Offers packet `number` while `job` runs on the older bank and checks when its first beat is taken."""
        start = len(env.llr_beats)
        sending = cocotb.start_soon(env.send(packets[number]))
        list_read = label == "list read"
        if list_read:
            await ClockCycles(dut.clk, 200)
            status = await env.read("STATUS")
            env.expect(status & REGS["STATUS_RUNNING"], f"{label}: STATUS 0x{status:x} while the list read is held")
            taken = len(env.llr_beats) > start
            release_reads(env)
        await sending
        await env.wait_consumer(0, env.producer[0], poll=16)
        banks.in_use = [False, False]
        first = env.llr_beats[start]
        offered = max(k for k in env.llr_offers if k <= first[0])
        fetch = env.fetched(job, job.posted)
        decoded = fetch + sum(record_cycles(env, job))
        writes = result_beats(env, job)
        status = env.read_result(job.result_addr)[4]
        cocotb.log.info(f"{label}: packet offered in window {offered}, first beat taken in window {first[0]} (cycle "
                        f"{first[1]}), job fetched at cycle {fetch}, attempts take {decoded - fetch} cycles, result "
                        f"written in cycles {min(writes)} to {max(writes)}, job status {status}")
        if list_read:
            # The job matches its bank only after the list read, so the packet takes the bank in the window of its
            # offer. The job then finds its slot gone and a later one in the bank.
            env.expect(taken and first[0] == offered, f"{label}: first beat offered in window {offered} was taken in "
                                                      f"window {first[0]}, not at once")
            job.expected = J.all_skipped(job.raw, J.JOB_STALE_SLOT)
            return
        env.expect(first[1] > decoded, f"{label}: first beat of the held packet taken at cycle {first[1]}, before "
                                       f"the job's attempts could have ended (descriptor read at {fetch} plus "
                                       f"{decoded - fetch} cycles of attempts)")
        # the bank is free once the last attempt has ended, which is before the result write starts
        env.expect(first[1] <= max(writes), f"{label}: first beat of the held packet taken at cycle {first[1]}, "
                                            f"after the job's result write ended at cycle {max(writes)}")

    # THE JOB'S CANDIDATE LIST READ IS HELD
    job = await env.post_decode(PdcchJob(0x4011, RNTIS, cands, 4, 11, SCRAMBLE), packets[11].bank(), config,
                                "slot 11, packet offered during the list read", publish=False)
    hold_reads_of(env, job.read_addr, len(job.cand_raw))
    await env.publish_jobs(0)
    await env.wait_read(job.read_addr, len(job.cand_raw), after=job.posted)
    await held_behind(job, 12, "list read")
    env.expect(banks.packet(packets[12]) == 0, "model did not put the packet held in the list read in bank 0")
    await env.check_banks(banks, "packet taken after the list read")

    # THE JOB DECODES
    job = await env.post_decode(PdcchJob(0x4010, RNTIS, cands, 4, 10, SCRAMBLE), packets[10].bank(), config,
                                "slot 10, packet offered during the decode")
    await bank1_in_use()
    await held_behind(job, 13, "decode")
    env.expect(banks.packet(packets[13]) == 1, "model did not put the packet held in the decode in bank 1")
    await env.check_banks(banks, "packet taken after the decode")

    # THE JOB READS THE NEWER BANK
    newer = await env.post_decode(PdcchJob(0x4013, RNTIS, cands, 4, 13, SCRAMBLE), packets[13].bank(), config,
                                  "slot 13 on the newer bank")
    await bank1_in_use()
    banks.in_use[1] = True
    start = len(env.llr_beats)
    await env.send(packets[14])
    env.expect(banks.packet(packets[14]) == 0, "model did not put the packet beside the running job in bank 0")
    running = await env.consumer(0) != env.producer[0]
    env.expect(running, "the job on the newer bank ended before the packet beside it did")
    banks.in_use[1] = running
    await env.check_banks(banks, "packet beside the running job")
    await env.wait_consumer(0, env.producer[0], poll=16)
    banks.in_use = [False, False]
    _, last = env.packets_since(start)[0]
    writes = result_beats(env, newer)
    env.expect(last[1] < min(writes), f"packet beside the running job ended at cycle {last[1]}, after the job's "
                                      f"result write began at cycle {min(writes)}")

    # JOBS ON THE BANKS LEFT
    stale = await env.post_decode(PdcchJob(0x4012, RNTIS[:2], cands[:2], 2, 12, SCRAMBLE), None, config,
                                  "slot 12 overwritten")
    stale.expected = J.all_skipped(stale.raw, J.JOB_STALE_SLOT)
    await env.post_decode(PdcchJob(0x4014, RNTIS, cands[:3], 4, 14, SCRAMBLE), packets[14].bank(), config,
                          "slot 14 in the older bank")
    await env.wait_consumer(0, env.producer[0], poll=16)
    await env.wait_idle()
    await env.check_banks(banks, "end")
    env.check_results()
    env.finish()


@cocotb.test()
async def match_beside_later_slot(dut):
    """A job whose slot is READY in one bank matches it while the other bank holds a later slot, READY or FILLING.
    The later-slot rule ends only a job that does not match."""
    env = await start_meet(dut, seed=402)
    rng = np.random.default_rng(402)
    config = J.Config()
    packets = {n: slot_packet(rng, n, SHORT_CANDS, cces=8) for n in (10, 11, 12)}
    for n in (10, 11):
        await env.send(packets[n])
    await env.enable()
    await env.post_decode(PdcchJob(0x4020, RNTIS[:2], SHORT_CANDS, 2, 10, SCRAMBLE), packets[10].bank(), config,
                          "slot 10 beside a READY slot 11")
    await env.wait_consumer(0, 1, poll=16)

    # slot 12 fills the older bank, which held slot 10, and its tlast is held back
    await env.send_held(packets[12])
    await env.post_decode(PdcchJob(0x4021, RNTIS[:2], SHORT_CANDS, 2, 11, SCRAMBLE), packets[11].bank(), config,
                          "slot 11 beside a FILLING slot 12")
    await env.wait_consumer(0, 2, poll=16)
    await env.release_held()
    await env.wait_idle()
    env.check_results()
    env.finish()


@cocotb.test()
async def packets_with_one_slot(dut):
    """Three packets with the same slot number: a waiting job takes the first, jobs posted after the second take
    the second, which completed last, and a job after the third takes it from the older bank."""
    env = await start_meet(dut, seed=403)
    rng = np.random.default_rng(403)
    config = J.Config()
    banks = J.BankSet(deadline_ticks=15)
    cands = SHORT_CANDS
    packets = [slot_packet(rng, 20, cands, cces=8) for _ in range(3)]
    probe = PdcchJob(0, RNTIS[:2], cands, 2, 20, SCRAMBLE)
    results = [J.decode_job(probe.pack(), probe.pack_candidates(), p.bank(), config).pack() for p in packets]
    env.expect(len(set(results)) == 3, "the three packets give equal results, so the case cannot tell them apart")
    await env.enable()

    waiting = await env.post_decode(PdcchJob(0x4030, RNTIS[:2], cands, 2, 20, SCRAMBLE), None, config,
                                    "waiting job")
    await env.wait_status(REGS["STATUS_WAITING"], poll=4)
    await env.send(packets[0])
    banks.packet(packets[0])
    waiting.expected = J.decode_job(waiting.raw, waiting.cand_raw, packets[0].bank(), config)
    await env.send(packets[1])
    env.expect(banks.packet(packets[1]) == 1, "model did not put the second packet in bank 1")
    await env.wait_consumer(0, 1, poll=16)
    await env.check_banks(banks, "second packet")

    for tag in (0x4031, 0x4032):
        await env.post_decode(PdcchJob(tag, RNTIS[:2], cands, 2, 20, SCRAMBLE), packets[1].bank(), config,
                              f"0x{tag:x} after the second packet")
    await env.wait_consumer(0, 3, poll=16)
    await env.send(packets[2])
    env.expect(banks.packet(packets[2]) == 0, "model did not put the third packet in bank 0")
    await env.check_banks(banks, "third packet")
    await env.post_decode(PdcchJob(0x4033, RNTIS[:2], cands, 2, 20, SCRAMBLE), packets[2].bank(), config,
                          "0x4033 after the third packet")
    await env.wait_consumer(0, 4, poll=16)
    await env.wait_idle()
    env.check_results()
    env.finish()


# SLOT TICKS AND TIMER WRITES


@cocotb.test()
async def tick_at_tlast(dut):
    """A slot tick from two cycles before to two cycles after a tlast handshake: it counts toward the bank's
    deadline only after the tlast cycle. A job waiting for that slot counts the tick first, so a WAIT_TICKS-th tick
    in the tlast cycle or before it ends the job STALE_SLOT, and the next job for the slot decodes it."""
    env = await start_meet(dut, seed=404, deadline=2, wait=2)
    rng = np.random.default_rng(404)
    config = J.Config()
    banks = J.BankSet(deadline_ticks=2)
    await env.enable()

    # THE BANK DEADLINE
    for trial, offset in enumerate((0, -1, 1, 0, -2, 2)):
        packet = SlotBuilder(rng, cces=2).packet(0x10 + trial, beats=27)
        state = env.tick_near_tlast(packet.beats, offset)
        await env.send(packet)
        await ClockCycles(dut.clk, 6)
        label = f"tick {offset} cycles from tlast"
        env.expect(state["tick"] is not None and state["tick"] - state["tlast"] == offset,
                   f"{label}: tick in window {state['tick']}, tlast in window {state['tlast']}")
        bank = banks.packet_start(packet.slot)
        if offset <= 0:
            banks.tick()
            banks.packet_end(bank, packet)
        else:
            banks.packet_end(bank, packet)
            banks.tick()
        await env.check_banks(banks, label)
        await env.tick()
        banks.tick()
        await env.check_banks(banks, f"{label}, one tick later")

    # A JOB WAITING FOR THE SLOT
    done = 0
    for trial, offset in enumerate((0, -1, 100)):
        number = 0x40 + trial
        packet = slot_packet(rng, number, SHORT_CANDS, cces=8)
        label = f"wait ends {offset} cycles from tlast"
        first = await env.post_decode(PdcchJob(0x4400 + trial, RNTIS[:2], SHORT_CANDS, 2, number, SCRAMBLE),
                                      packet.bank(), config, f"{label}, waiting job")
        second = await env.post_decode(PdcchJob(0x4410 + trial, RNTIS[:2], SHORT_CANDS, 2, number, SCRAMBLE),
                                       packet.bank(), config, f"{label}, job behind")
        await env.wait_status(REGS["STATUS_WAITING"], poll=4)
        await env.tick()
        banks.tick()
        state = env.tick_near_tlast(packet.beats, offset)
        await env.send(packet)
        while state["tick"] is None:
            await ClockCycles(dut.clk, 8)
        env.expect(state["tick"] - state["tlast"] == offset,
                   f"{label}: tick in window {state['tick']}, tlast in window {state['tlast']}")
        bank = banks.packet_start(number)
        if offset <= 0:
            banks.tick()
            banks.packet_end(bank, packet)
            first.expected = J.all_skipped(first.raw, J.JOB_STALE_SLOT)
        else:
            banks.packet_end(bank, packet)
            banks.tick()
        done += 2
        await env.wait_consumer(0, done, poll=16)
        await env.wait_idle()
        await env.check_banks(banks, label)
    await env.expect_reg("SLOT_TICK_COUNT", env.tick_count, "end")
    env.check_results()
    env.finish()


@cocotb.test()
async def deadline_write_at_tlast(dut):
    """DEADLINE_TICKS written from three cycles before to three cycles after a tlast handshake: a bank that
    completes in the cycle of the write, or before it, counts from the old value."""
    env = await start_meet(dut, seed=405, deadline=3)
    rng = np.random.default_rng(405)
    banks = J.BankSet(deadline_ticks=3)
    seen = set()
    for trial, offset in enumerate((0, -1, 1, 0, -2, 2, 3, -3)):
        old, new = (3, 7) if trial % 2 == 0 else (7, 3)
        await env.write("DEADLINE_TICKS", old)
        packet = SlotBuilder(rng, cces=2).packet(0x100 + trial, beats=27)
        # the write's handshakes end in the window before the tlast handshake at offset 0
        state = env.write_near_first_beat("DEADLINE_TICKS", new, packet.beats - 2 + offset)
        await env.send(packet)
        access = await env.axil.finish(state["access"])
        tlast = env.llr_beats[-1][0]
        meet = access.accepted + 1 - tlast
        seen.add(sign(meet))
        label = f"DEADLINE_TICKS {old} to {new} written {meet} cycles from tlast"
        banks.deadline_ticks = new if meet < 0 else old
        banks.packet(packet)
        await env.check_banks(banks, label)
        await env.tick()
        banks.tick()
        await env.check_banks(banks, f"{label}, one tick later")
    env.expect(seen == {-1, 0, 1}, f"writes met tlast only at {seen}")
    env.finish()


@cocotb.test()
async def wait_ticks_write_at_wait(dut):
    """WAIT_TICKS written from before the PRODUCER write of a PBCH job to well after the job starts to wait. The
    wait counts the new value up to some write cycle and the old one from then on, with a single switch."""
    env = await start_meet(dut, seed=406, wait=1)
    config = J.Config()
    await env.enable()
    rows = []
    for trial, delay in enumerate(list(range(-2, 28)) + [60]):
        await env.write("WAIT_TICKS", 1)
        job = await env.post_decode(PbchJob(0x4600 + trial, first_cce=0, n_id_cell=5, slot=0x500 + trial), None,
                                    config, f"PBCH waiting, WAIT_TICKS written {delay} cycles after PRODUCER",
                                    publish=False)
        job.expected = J.all_skipped(job.raw, J.JOB_STALE_SLOT)
        at = window() + 4
        writes = [(at, REGS["HIGH_PRODUCER"], env.producer[0]), (at + delay, REGS["WAIT_TICKS"], 2)]
        accesses = [env.axil.write_access(address, value, at=when) for when, address, value in sorted(writes)]
        for access in accesses:
            await env.axil.finish(access)
        job.posted = env.cycle
        producer, change = sorted(accesses, key=lambda a: a.address != REGS["HIGH_PRODUCER"])
        await env.wait_status(REGS["STATUS_WAITING"], poll=4)
        ticks = 0
        while await env.consumer(0) != env.producer[0] and ticks < 4:
            await env.tick()
            ticks += 1
            await ClockCycles(dut.clk, 12)
        rows.append((change.accepted - producer.accepted, ticks))
    rows.sort()
    counts = [ticks for _, ticks in rows]
    switches = sum(a != b for a, b in zip(counts, counts[1:]))
    cocotb.log.info(f"(write distance, ticks to STALE_SLOT): {rows}")
    env.expect(set(counts) <= {1, 2}, f"waits of {sorted(set(counts))} ticks, expected 1 (old) or 2 (new)")
    env.expect(counts[0] == 2 and counts[-1] == 1 and switches == 1,
               f"ticks to STALE_SLOT by write distance {rows}: expected the new value 2 up to one distance and the "
               f"old value 1 after it")
    await env.wait_idle()
    env.check_results()
    env.finish()


@cocotb.test()
async def expiry_meets_match(dut):
    """The slot tick that expires a bank, swept across the cycles in which a job posted for that bank is fetched and
    matches it. Ticks up to some cycle end the job STALE_SLOT and later ones reach it as a deadline with a stop the
    specification allows. No tick lets the job decode as if its bank had not expired."""
    env = await start_meet(dut, seed=412, deadline=1, wait=1)
    rng = np.random.default_rng(412)
    config = J.Config()
    cands = LONG_CANDS[:2]
    full = {}
    rows = {}
    await env.enable()

    async def trial(delay):
        number = 0x900 + len(rows)
        packet = slot_packet(rng, number, cands, cces=8)
        await env.send(packet)
        label = f"expiring tick {delay} cycles after PRODUCER"
        job = await env.post_decode(PdcchJob(0x5200 + len(rows), RNTIS[:2], cands, 2, number, SCRAMBLE),
                                    packet.bank(), config, label, publish=False)
        at = window() + 4
        producer = env.axil.write_access(REGS["HIGH_PRODUCER"], env.producer[0], at=at)
        env.tick_at.add(at + 1 + delay)
        await env.axil.finish(producer)
        job.posted = env.cycle
        await ClockCycles(dut.clk, 150 + delay)
        if await env.consumer(0) != env.producer[0]:
            await env.tick()
        await env.wait_consumer(0, env.producer[0], poll=16)
        got = env.read_result(job.result_addr)
        key = min(env.tick_at) - (producer.accepted + 1)
        env.tick_at.clear()
        full[number] = J.outcomes(job.raw, job.cand_raw, packet.bank(), config)
        stop = J.infer_stop(got)
        if got[4] == J.JOB_STALE_SLOT:
            job.expected = J.all_skipped(job.raw, J.JOB_STALE_SLOT)
            rows[key] = "stale"
        elif stop.first_skipped == len(cands) and stop.aborted is None:
            env.expect(False, f"{label}: the job decoded every attempt although its bank expired")
            rows[key] = "decoded"
        else:
            env.expect(J.legal_stop(full[number], stop), f"{label}: stop {stop} is not one the specification allows")
            job.expected = J.decode_job(job.raw, job.cand_raw, packet.bank(), config, stop=stop, full=full[number])
            rows[key] = "deadline"

    for delay in range(0, 48, 6):
        await trial(delay)
    stale = [key for key, kind in rows.items() if kind == "stale"]
    later = [key for key, kind in rows.items() if kind != "stale"]
    if stale and later:
        for delay in range(max(stale) - 1, min(later) + 2):
            if delay not in rows:
                await trial(delay)
    kinds = [kind for _, kind in sorted(rows.items())]
    cocotb.log.info(f"outcome by tick distance from the PRODUCER write: {sorted(rows.items())}")
    env.expect(kinds[0] == "stale" and kinds[-1] == "deadline" and
               sum(a != b for a, b in zip(kinds, kinds[1:])) == 1,
               f"outcomes by tick distance {sorted(rows.items())}: expected STALE_SLOT up to one distance and a "
               f"deadline stop after it")
    await env.wait_idle()
    env.check_results()
    env.finish()


# ABORT


def abort_candidates():
    """Decodes, an ALL_ZERO, a malformed, a duplicate and a noise candidate on 16 CCEs (CCEs 14 and 15 zero)."""
    return [Candidate(0, 1, 40, 0), Candidate(14, 1, 30, 1), Candidate(2, 0, 20, 2, n=64), Candidate(0, 5, 40),
            Candidate(0, 1, 40, 0), Candidate(4, 1, 40, 3), Candidate(8, 1, 24, 1), Candidate(10, 1, 40, 2)]


def abort_packet(rng, number):
    slot = SlotBuilder(rng, cces=16)
    cands = abort_candidates()
    for c in (0, 2, 5, 7):
        slot.dci(cands[c], random_payload(rng, cands[c].a), RNTIS[c % 4], SCRAMBLE[cands[c].scramble], sigma=4.0)
    slot.zero(14, 2)
    return slot.packet(number, beats=16 * 108 // 8)


async def abort_complete(env, label, timeout=4000):
    """Polls CTRL until the abort completes. ENABLE must read 1 while ABORTING is 1."""
    start = env.cycle
    while True:
        # ABORTING clears together with ENABLE, so it can only still be set after a read of ENABLE 1
        ctrl = await env.read("CTRL")
        status = await env.read("STATUS")
        if status & REGS["STATUS_ABORTING"]:
            env.expect(ctrl & REGS["CTRL_ENABLE"], f"{label}: ENABLE reads 0 while ABORTING")
        elif not ctrl & REGS["CTRL_ENABLE"]:
            return env.cycle
        if env.cycle - start > timeout:
            raise env.failure(f"{label}: the abort did not complete in {timeout} cycles")


@cocotb.test()
async def abort_meets_decode(dut):
    """CTRL.ABORT at random points of a PDCCH job, from its candidate-list read to its result write, and once with
    the result's write response held. A job aborted in decode ends ABORTED with a stop the specification allows. A
    job whose result write has begun keeps status OK and its whole record. The empty job behind it is fetched once
    the first job's status is final. If that happened before the abort it ends with the abort, ABORTED if its
    descriptor read was still in flight, and otherwise it stays in the ring until ENABLE is set again."""
    env = await start_meet(dut, seed=407)
    rng = np.random.default_rng(407)
    config = J.Config()
    packet = abort_packet(rng, 30)
    bank = packet.bank()
    cands = abort_candidates()
    await env.send(packet)
    await env.enable()

    # CALIBRATION RUN WITHOUT ABORT
    full_job = await env.post_decode(PdcchJob(0x4700, RNTIS[:4], cands, 2, 30, SCRAMBLE), bank, config, "no abort")
    await env.wait_consumer(0, 1, poll=16)
    full = J.outcomes(full_job.raw, full_job.cand_raw, bank, config)
    statuses = [a.status for a in full_job.expected.attempts]
    env.expect(statuses.count(J.ATT["HIT"]) >= 3 and J.ATT["DUPLICATE"] in statuses and J.ATT["ALL_ZERO"] in statuses,
               f"model statuses {statuses} lack the hits, duplicate and ALL_ZERO the case needs")
    length = env.result_cycle(full_job, full_job.posted) - env.first_read(full_job.read_addr, 8, full_job.posted)
    cocotb.log.info(f"job of {len(cands)} candidates: candidate list read to result write in {length} cycles")

    draw = random.Random(407)
    # the last three meet the window of the descriptor read's last beat of the job behind and the two after it
    delays = [0] + sorted(draw.randrange(length) for _ in range(4)) + [length - 2, length + 2, "held"]
    delays += [length + 4, length + 5, length + 6]
    retired = 1
    for trial, delay in enumerate(delays):
        label = f"abort {delay} cycles into the job"
        job = await env.post_decode(PdcchJob(0x4710 + trial, RNTIS[:4], cands, 2, 30, SCRAMBLE), bank, config,
                                    label, publish=False)
        behind = await env.run_empty(0, 0x4750 + trial, 0, publish=False)
        await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
        marks = len(env.addresses)
        if delay == "held":
            env.ram.write_if.b_channel.pause = True
        await env.publish_jobs(0)
        if delay == "held":
            while env.result_cycle(job, job.posted) is None:
                await ClockCycles(dut.clk, 4)
            await ClockCycles(dut.clk, 20)
            abort = await env.axil.finish(env.axil.write_access(REGS["CTRL"], 3))
            await ClockCycles(dut.clk, 20)
            status = await env.read("STATUS")
            env.expect(status & REGS["STATUS_ABORTING"], f"{label}: STATUS 0x{status:x} while the write is held")
            env.ram.write_if.b_channel.pause = False
        else:
            await env.wait_read(job.read_addr, 8, after=job.posted)
            abort = await env.axil.finish(env.axil.write_access(REGS["CTRL"], 3, at=window() + delay))
        complete = await abort_complete(env, label)
        met = abort.accepted + 1

        # the job behind, fetched before the abort or left in the ring
        behind_reads = [k for k, _, channel, address, _ in env.addresses[marks:]
                        if channel == "ar" and address == behind.desc_addr]
        held = bool(behind_reads) and behind_reads[0] <= met + 1
        env.expect(held or not behind_reads, f"{label}: the job behind was fetched in cycle {behind_reads[:1]}, "
                                             f"after the abort met cycle {met}")
        retired += 1 + held
        await env.expect_reg("HIGH_CONSUMER", retired % 16, f"{label}: abort complete")
        if held:
            descriptor_end = min(k for k in env.read_ends if k > behind_reads[0])
            behind_status = env.read_result(behind.result_addr)[4]
            cocotb.log.info(f"{label}: job behind fetched in cycle {behind_reads[0]}, descriptor read ended "
                            f"{descriptor_end}, status {behind_status}")
            # An abort that meets the window of the last descriptor beat or an earlier one finds the read in flight,
            # and one that meets a window two or more later finds the status final. The descriptor is checked in the
            # window between, so either outcome is allowed there.
            after_end = met - descriptor_end
            if after_end <= 0 or (after_end == 1 and behind_status == J.JOB_ABORTED):
                behind.expected = J.all_skipped(behind.raw, J.JOB_ABORTED)
            env.expect(after_end <= 1 or behind_status != J.JOB_ABORTED,
                       f"{label}: the job behind ended ABORTED, but the abort met it {after_end} cycles after its "
                       f"descriptor read ended")

        # the record against the stop it shows
        list_read = min(k for k, _, channel, address, _ in env.addresses
                        if channel == "ar" and address == job.read_addr)
        list_end = min(k for k in env.read_ends if k > list_read)
        result_start = min(k for k, _, channel, address, _ in env.addresses
                           if channel == "aw" and job.result_addr <= address < job.result_addr + 64)
        got = env.read_result(job.result_addr)
        stop = J.infer_stop(got, J.JOB_ABORTED)
        kept = stop.first_skipped == len(cands) and stop.aborted is None
        cocotb.log.info(f"{label}: abort met cycle {met}, list read ended {list_end}, result began {result_start}, "
                        f"job status {got[4]}, first skipped {stop.first_skipped}, aborted {stop.aborted}")
        if kept:
            env.expect(got[4] == J.JOB_OK, f"{label}: every attempt kept its outcome, but the job status is {got[4]}")
        else:
            env.expect(J.legal_stop(full, stop), f"{label}: stop {stop} is not one the specification allows")
            job.expected = J.decode_job(job.raw, job.cand_raw, bank, config, stop=stop, full=full)
        if met < list_end:
            env.expect(stop.first_skipped == 0, f"{label}: abort before the list read ended, yet attempts ran")
        if met > result_start:
            env.expect(kept, f"{label}: abort after the result write began, yet the record shows a stop")

        irq = await env.read("IRQ_STATUS")
        want = REGS["IRQ_ABORT_DONE"] | REGS["IRQ_DONE_HIGH"]
        env.expect(irq == want, f"{label}: IRQ_STATUS 0x{irq:x}, expected 0x{want:x}")
        await ClockCycles(dut.clk, 40)
        late = env.writes_after(complete)
        env.expect(not late, f"{label}: memory writes after the abort completed: {late[:3]}")
        env.expect(held or env.fetched(behind, behind.posted) is None,
                   f"{label}: the job behind was fetched before ENABLE was set again")
        await env.enable()
        retired += 1 - held
        await env.wait_consumer(0, retired % 16, poll=16)
    await env.expect_reg("ERR_COUNT_DEADLINE", 0, "end")
    await env.wait_idle()
    env.check_results()
    env.finish()


@cocotb.test()
async def abort_meets_read(dut):
    """CTRL.ABORT while a descriptor read, a candidate-list read or a UCI payload read is held in flight. A
    malformed descriptor still ends MALFORMED, any other job ends ABORTED with every attempt SKIPPED and reads
    nothing more, and a list or payload read runs to its last beat first."""
    env = await start_meet(dut, seed=408)
    rng = np.random.default_rng(408)
    config = J.Config()
    await env.enable()
    many = [Candidate(8 * (c % 3), 3, 40, c % 4) for c in range(40)]
    cases = [
        ("PDCCH descriptor", 0, lambda tag: PdcchJob(tag, RNTIS[:2], SHORT_CANDS, 2, 3, SCRAMBLE), J.JOB_ABORTED),
        ("PBCH descriptor", 0, lambda tag: PbchJob(tag, 0, 7, slot=3), J.JOB_ABORTED),
        ("empty PDCCH descriptor", 0, lambda tag: PdcchJob(tag, RNTIS[:2], [], 2, 3, SCRAMBLE), J.JOB_ABORTED),
        ("malformed PDCCH descriptor", 0, lambda tag: PdcchJob(tag, RNTIS[:2], SHORT_CANDS, 2, 3, SCRAMBLE,
                                                               rnti_count=9), J.JOB_MALFORMED),
        ("UCI descriptor", 1, (40, 200), J.JOB_ABORTED),
        ("malformed UCI descriptor", 1, (11, 100), J.JOB_MALFORMED),
        ("two-block UCI descriptor", 1, (1013, 1100), J.JOB_ABORTED),
        ("malformed two-block UCI descriptor", 1, (1013, 5), J.JOB_MALFORMED),
        ("candidate list", 0, lambda tag: PdcchJob(tag, RNTIS[:2], many, 2, 3, SCRAMBLE), J.JOB_ABORTED),
        ("UCI payload", 1, (1000, 1050), J.JOB_ABORTED),
    ]
    causes = {J.JOB_MALFORMED: REGS["IRQ_MALFORMED"], J.JOB_ABORTED: 0}
    retired = {0: 0, 1: 0}
    for trial, (label, ring, make, status) in enumerate(cases):
        tag = 0x4800 + trial
        if ring == 0:
            job = await env.post_decode(make(tag), None, config, label, publish=False)
            job.expected = J.all_skipped(job.raw, status) if status == J.JOB_ABORTED else J.empty_job(job.raw, 0)
        else:
            a, e = make
            job = await env.post_uci(tag, random_payload(rng, a), e, label=label, publish=False)
            job.expected = J.Result(tag=tag, status=status, mode=J.MODE_CODE_UCI)
        behind = await env.run_empty(ring, 0x4850 + trial, 0, publish=False)
        await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
        packets = len(env.uci_packets)
        reads = len(env.read_log)
        descriptor = "descriptor" in label
        if descriptor:
            held, length = job.desc_addr, J.DESC_BYTES
            env.ram.read_if.r_channel.pause = True
        else:
            held, length = job.read_addr, 8 * len(many) if ring == 0 else len(UciJob(0, job.payload, 0).pack_payload())
            hold_reads_of(env, held, length)
        await env.publish_jobs(ring)
        await env.wait_read(held, length, after=job.posted)
        await ClockCycles(dut.clk, 4)
        abort = await env.axil.finish(env.axil.write_access(REGS["CTRL"], 3))
        abort_cycle = env.cycle
        await ClockCycles(dut.clk, 8)
        release_reads(env)
        await abort_complete(env, label)
        retired[ring] += 1
        await env.expect_reg(f"{('HIGH', 'LOW')[ring]}_CONSUMER", retired[ring] % (1 << env.ring_size[ring]),
                             f"{label}: abort complete")

        beats = [(c, a) for c, a, _ in env.read_log[reads:] if held <= a < held + length]
        env.expect(sorted({a for _, a in beats}) == list(range(held, held + length, 8)),
                   f"{label}: {len(beats)} beats of the held read were read, expected {length // 8}")
        env.expect(max(c for c, _ in beats) > abort_cycle, f"{label}: the held read ended before the abort")
        if descriptor and job.read_addr is not None and status == J.JOB_ABORTED:
            env.expect(env.first_read(job.read_addr, 8, job.posted) is None,
                       f"{label}: the candidate list or payload was read after the abort")
        env.expect(len(env.uci_packets) == packets, f"{label}: a UCI packet was sent")
        irq = await env.read("IRQ_STATUS")
        want = REGS["IRQ_ABORT_DONE"] | (REGS["IRQ_DONE_HIGH"], REGS["IRQ_DONE_LOW"])[ring] | causes[status]
        env.expect(irq == want, f"{label}: IRQ_STATUS 0x{irq:x}, expected 0x{want:x}")
        env.expect(env.fetched(behind, behind.posted) is None, f"{label}: the job behind was fetched")
        await env.enable()
        retired[ring] += 1
        await env.wait_consumer(ring, retired[ring] % (1 << env.ring_size[ring]), poll=16)
    await env.wait_idle()
    env.check_results()
    env.finish()


@cocotb.test()
async def ctrl_write_at_abort_done(dut):
    """CTRL.ENABLE written from two cycles before to two cycles after the cycle in which an abort of a waiting job
    completes. A write in that cycle or before it is ignored, and one after it sets ENABLE, so the job behind is
    fetched."""
    env = await start_meet(dut, seed=409)
    config = J.Config()
    await env.write("IRQ_ENABLE", REGS["IRQ_ABORT_DONE"])
    delay = None
    seen = set()
    retired = 0
    for trial, offset in enumerate((None, 0, -1, 1, 0, -2, 2, 1, -1)):
        await env.enable()
        job = await env.post_decode(PdcchJob(0x4900 + trial, RNTIS[:2], SHORT_CANDS, 2, 0x600 + trial, SCRAMBLE),
                                    None, config, f"waiting job {trial}")
        job.expected = J.all_skipped(job.raw, J.JOB_ABORTED)
        behind = await env.run_empty(0, 0x4950 + trial, 1)
        await env.wait_status(REGS["STATUS_WAITING"], poll=4)
        await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
        at = window() + 4
        abort = env.axil.write_access(REGS["CTRL"], 3, at=at)
        enable = None if offset is None else env.axil.write_access(REGS["CTRL"], 1, at=at + delay + offset - 2)
        await env.axil.finish(abort)
        if enable is not None:
            await env.axil.finish(enable)
        await ClockCycles(dut.clk, 60)
        rise = env.irq_rise_after(abort.accepted)
        if rise is None:
            raise env.failure(f"trial {trial}: ABORT_DONE never raised o_irq")
        retired += 1
        if offset is None:
            delay = rise - abort.accepted
            await env.expect_reg("CTRL", 0, "abort alone")
            taken = False
        else:
            meet = enable.accepted + 2 - rise
            seen.add(sign(meet))
            taken = meet > 0
            await env.expect_reg("CTRL", int(taken), f"ENABLE written {meet} cycles from the abort's completion")
        fetched = env.fetched(behind, behind.posted) is not None
        env.expect(fetched == taken, f"trial {trial}: the job behind was {'' if fetched else 'not '}fetched with "
                                     f"ENABLE {int(taken)}")
        await env.enable()
        retired += 1
        await env.wait_consumer(0, retired % 16, poll=16)
        await env.write("CTRL", 0)
    env.expect({-1, 0, 1} <= seen, f"writes met the completion cycle only at {seen}")
    await env.wait_idle()
    env.check_results()
    env.finish()


def release_at(env, hold, k):
    """Ends the hold of a read beat in window k."""

    def hook(now):
        if now == k:
            hold["burst"] = None
            env.on_fall.remove(hook)

    env.on_fall.append(hook)


@cocotb.test()
async def abort_meets_failing_fetch(dut):
    """CTRL.ABORT while a descriptor read that returns SLVERR or DECERR is in flight: with its first beat held, after
    its error beat, and meeting the windows from two before to two after its last beat, and once well after that
    beat. The descriptor is
    discarded as a descriptor read error in every case. FETCH_ERROR is raised and counted once, FETCH_ERR_* name it,
    CONSUMER steps past it before the abort completes, nothing is written for it and no DONE bit is set for it. The
    job behind it ends ABORTED if its descriptor read started before the abort took effect, and otherwise stays in
    its ring until ENABLE is set again and then runs in full."""
    env = await start_meet(dut, seed=414, memory="error")
    mem = env.ram
    rng = np.random.default_rng(414)
    config = J.Config()
    packet = slot_packet(rng, 3, SHORT_CANDS, cces=8)
    await env.send(packet)
    await env.write("IRQ_ENABLE", REGS["IRQ_ABORT_DONE"])
    await env.enable()
    hold = {"burst": None, "beat": None}
    mem.read_hold = lambda burst, beat: burst.address == hold["burst"] and beat == hold["beat"]
    # (ring, descriptor, failing beats, response, beat held at the abort or the abort's window from the last beat)
    cases = [
        (0, "PDCCH", (0,), SLVERR, ("held", 0)),
        (1, "UCI", (7,), DECERR, ("held", 0)),
        (0, "PBCH", (2,), DECERR, ("held", 5)),
        (1, "UCI", (0, 3), SLVERR, ("held", 6)),
        (0, "PDCCH", (7,), SLVERR, ("last", None)),
        (0, "PDCCH", (7,), SLVERR, ("last", 0)),
        (0, "PDCCH", (7,), DECERR, ("last", -1)),
        (1, "UCI", (6,), SLVERR, ("last", 1)),
        (0, "PBCH", None, DECERR, ("last", 2)),
        (1, "UCI", (7,), DECERR, ("last", 0)),
        (0, "PDCCH", (5,), SLVERR, ("last", 1)),
        (1, "UCI", None, SLVERR, ("last", 2)),
        (0, "PDCCH", (7,), DECERR, ("last", -2)),
    ]
    retired = {0: 0, 1: 0}
    errors = 0
    delay = None
    seen = set()
    uci_jobs = []
    for trial, (ring, kind, beats, resp, (phase, where)) in enumerate(cases):
        tag = 0x5400 + trial
        label = f"{kind} descriptor, {RESP_NAMES[resp]} on beats {beats or 'all'}, abort at {phase} {where}"
        if kind == "UCI":
            job = await env.post_uci(tag, random_payload(rng, 40), 200, label=label, publish=False)
        elif kind == "PBCH":
            job = await env.post_decode(PbchJob(tag, 0, 17, slot=3), None, config, label, publish=False)
        else:
            job = await env.post_decode(PdcchJob(tag, RNTIS[:2], SHORT_CANDS, 2, 3, SCRAMBLE), None, config, label,
                                        publish=False)
        env.jobs.remove(job)  # its descriptor is discarded, so no result may be written
        if ring == 0:
            behind = await env.post_decode(PdcchJob(0x5450 + trial, RNTIS[:2], SHORT_CANDS, 2, 3, SCRAMBLE),
                                           packet.bank(), config, f"{label}, job behind", publish=False)
        else:
            behind = await env.post_uci(0x5450 + trial, random_payload(rng, 20), 100, label=f"{label}, job behind",
                                        publish=False)
        mem.add_error("read", job.desc_addr, J.DESC_BYTES, resp, beats=beats, bursts=1)
        await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
        writes = len(env.write_log)
        bursts = len(mem.bursts)
        marks = len(env.addresses)
        hold.update(burst=job.desc_addr, beat=0 if phase == "last" else where)

        await env.publish_jobs(ring)
        for _ in range(500):
            if any(b.address == job.desc_addr for b in mem.bursts[bursts:]):
                break
            await ClockCycles(dut.clk, 2)
        else:
            raise env.failure(f"{label}: the descriptor was never read")
        burst = next(b for b in mem.bursts[bursts:] if b.address == job.desc_addr)
        await ClockCycles(dut.clk, 6)
        ends = len(env.read_ends)
        if phase == "held":
            abort = await env.axil.finish(env.axil.write_access(REGS["CTRL"], 3))
            await ClockCycles(dut.clk, 6)
            hold["burst"] = None
        else:
            release = window() + 4
            release_at(env, hold, release)
            # the first run of this kind aborts well after the read and gives the delay from release to last beat
            aim = release + 20 if delay is None else release + delay + where - 1
            abort = await env.axil.finish(env.axil.write_access(REGS["CTRL"], 3, at=aim))
        met = abort.accepted + 1

        # CONSUMER read back to back until ABORT_DONE has raised o_irq
        polls = []
        start = env.cycle
        while True:
            access = await env.axil.finish(env.axil.read_access(REGS[f"{RING_REG[ring]}_CONSUMER"]))
            polls.append((access.address_window, access.rdata))
            rise = env.irq_rise_after(met)
            if rise is not None and access.address_window > rise:
                break
            if env.cycle - start > 4000:
                raise env.failure(f"{label}: ABORT_DONE never raised o_irq")
        last = env.read_ends[ends] if len(env.read_ends) > ends else None
        if phase == "last":
            if delay is None:
                delay = last - release
                label = f"{kind} descriptor, {RESP_NAMES[resp]} on beats {beats or 'all'}, abort {met - last} " \
                        f"cycles after the last beat"
            seen.add(sign(met - last))
        behind_reads = [k for k, _, channel, address, _ in env.addresses[marks:]
                        if channel == "ar" and address == behind.desc_addr]
        held = bool(behind_reads)
        cocotb.log.info(f"{label}: abort met window {met}, last descriptor beat in window {last}, job behind fetched "
                        f"in window {behind_reads[:1]}, ABORT_DONE raised o_irq in window {rise}")
        env.expect(burst.failed and burst.beats == 8 and len(burst.beat_cycles) == 8,
                   f"{label}: the descriptor read was not one failing burst of 8 beats")
        if phase == "held":
            env.expect(last is not None and last > met, f"{label}: the last descriptor beat in window {last} came "
                                                        f"before the abort met window {met}")
        env.expect(not held or behind_reads[0] <= met + 1, f"{label}: the job behind was fetched in window "
                                                           f"{behind_reads[0] if held else None}, after the abort "
                                                           f"met window {met}")
        size = 1 << env.ring_size[ring]
        done = (retired[ring] + 1 + held) % size
        stale = [(k, value) for k, value in polls if value != done and k >= rise]
        env.expect(not stale, f"{label}: CONSUMER read {stale[:1]} (window, value) when ABORT_DONE was already set, "
                              f"expected {done}")
        early = [k for k, value in polls if value != retired[ring] % size and last is not None and k <= last]
        env.expect(not early, f"{label}: CONSUMER stepped by window {early[:1]}, before the last beat in {last}")
        errors += 1
        retired[ring] += 1 + held
        done_bit = (REGS["IRQ_DONE_HIGH"], REGS["IRQ_DONE_LOW"])[ring] if held else 0
        if held:
            behind.expected = J.all_skipped(behind.raw, J.JOB_ABORTED) if ring == 0 else \
                J.Result(tag=behind.expected.tag, status=J.JOB_ABORTED, mode=J.MODE_CODE_UCI)
        elif ring == 1:
            uci_jobs.append(behind)

        await env.expect_reg("IRQ_STATUS", REGS["IRQ_FETCH_ERROR"] | REGS["IRQ_ABORT_DONE"] | done_bit, label)
        await env.expect_reg("CTRL", 0, label)
        await env.expect_reg("STATUS", 0, label)
        await env.expect_reg("ERR_COUNT_FETCH", errors, label)
        await env.expect_reg("FETCH_ERR_INFO", job.index | ring << 16, label)
        await env.expect_reg("FETCH_ERR_ADDR_LO", job.desc_addr & 0xFFFFFFFF, label)
        await env.expect_reg("FETCH_ERR_ADDR_HI", job.desc_addr >> 32, label)
        await ClockCycles(dut.clk, 40)
        stray = [w for w in env.write_log[writes:] if not behind.result_addr <= w[1] < behind.result_addr + 64]
        env.expect(not stray, f"{label}: memory written outside the result of the job behind at {stray[:2]}")
        if job.read_addr is not None:
            env.expect(env.first_read(job.read_addr, 8, job.posted) is None,
                       f"{label}: the candidate list or payload was read")
        if held:
            await env.enable()
            continue

        # the job behind runs once ENABLE is set again
        env.expect(env.fetched(behind, behind.posted) is None, f"{label}: the job behind was fetched")
        await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
        await env.enable()
        retired[ring] += 1
        await env.wait_consumer(ring, retired[ring] % size, poll=16)
        await env.expect_reg("IRQ_STATUS", (REGS["IRQ_DONE_HIGH"], REGS["IRQ_DONE_LOW"])[ring], f"{label}, job behind")
    env.expect({-1, 0, 1} <= seen, f"aborts met the last descriptor beat only at {seen}")
    for name in ("AXI", "MALFORMED", "RESULT"):
        await env.expect_reg(f"ERR_COUNT_{name}", 0, "end")
    await env.wait_idle()
    env.check_results()
    env.check_uci_stream(uci_jobs)
    env.finish()


# ATTEMPT ENDS


def poll_register(env, name, first, last):
    """Queues reads of `name` for every second window from `first` to `last`, which is as fast as the port takes
    them. Returns the accesses."""
    return [env.axil.read_access(REGS[name], at=k) for k in range(first, last, 2)]


async def polled(env, accesses):
    for access in accesses:
        await env.axil.finish(access)
    return [(access.address_window, access.rdata) for access in accesses]


def change_windows(polls, old, new=None):
    """Windows [low, high] in which the event happened that changed the register from `old` (to `new`). A read in
    window k returns the value registered before the events of window k."""
    for (k0, v0), (k1, v1) in zip(polls, polls[1:]):
        if v0 == old and v1 != old and (new is None or v1 == new):
            return k0, k1 - 1
    return None


def narrow(bounds, found, label):
    """Intersects the window range of one run with that of the earlier runs."""
    if found is None:
        raise AssertionError(f"{label}: the polled register never showed the attempt's end")
    low, high = found if bounds is None else (max(bounds[0], found[0]), min(bounds[1], found[1]))
    if low > high:
        raise AssertionError(f"{label}: the attempt ended {found} cycles after PRODUCER, earlier runs {bounds}")
    return low, high


@cocotb.test()
async def max_clear_at_attempt_end(dut):
    """ATTEMPT_CYCLES_MAX cleared from three cycles before to three cycles after the cycle in which the last attempt
    of a job ends and ATTEMPT_CYCLES_LAST takes its cycles. The first attempt is the longer one, so MAX reads the
    second attempt's cycles when the clear comes first, as the specification states for the same cycle, 0 when it
    comes after, and the first attempt's cycles if the clear were lost."""
    env = await start_meet(dut, seed=415)
    rng = np.random.default_rng(415)
    config = J.Config()
    cands = [LONG_CANDS[0], SHORT_CANDS[1]]
    packet = slot_packet(rng, 5, cands, cces=8)
    await env.send(packet)
    await env.enable()
    end = None  # windows from the PRODUCER handshakes to the last attempt's end
    seen = set()
    for trial, offset in enumerate([None, None, 0, -1, 1, 0, -2, 2, -3, 3]):
        label = f"clear {offset} cycles from the attempt end" if offset is not None else f"calibration run {trial}"
        job = await env.post_decode(PdcchJob(0x5600 + trial, RNTIS[:2], cands, 2, 5, SCRAMBLE), packet.bank(),
                                    config, label, publish=False)
        await env.write("ATTEMPT_CYCLES_MAX", 0)
        at = window() + 4
        producer = env.axil.write_access(REGS["HIGH_PRODUCER"], env.producer[0], at=at)
        if offset is None:
            reads = poll_register(env, "ATTEMPT_CYCLES_LAST", at + trial, at + 2_000)
        else:
            target = at + end[0]
            reads = poll_register(env, "ATTEMPT_CYCLES_LAST", target - 20 + trial % 2, target + 20)
            clear = env.axil.write_access(REGS["ATTEMPT_CYCLES_MAX"], 0, at=target + offset - 1)
        await env.axil.finish(producer)
        job.posted = env.cycle
        polls = await polled(env, reads)
        await env.wait_consumer(0, env.producer[0], poll=16)
        first, last = record_cycles(env, job)
        env.expect(first > last, f"{label}: attempt cycles {first} and {last}, so the case cannot tell a lost clear")
        found = change_windows(polls, first, last)
        found = None if found is None else (found[0] - producer.accepted, found[1] - producer.accepted)
        if offset is None:
            end = narrow(end, found, label)
            want = first
            if trial == 1:
                env.expect(end[0] == end[1], f"{label}: two runs left the attempt end at {end} cycles")
                cocotb.log.info(f"the last attempt ends {end[0]} cycles after PRODUCER, attempts of {first} and "
                                f"{last} cycles")
        else:
            narrow(end, found, label)
            meet = clear.accepted + 1 - (producer.accepted + end[0])
            seen.add(sign(meet))
            want = last if meet <= 0 else 0
            label = f"clear {meet} cycles from the attempt end"
        await env.expect_reg("ATTEMPT_CYCLES_LAST", last, label)
        got = await env.expect_reg("ATTEMPT_CYCLES_MAX", want, label)
        cocotb.log.info(f"{label}: ATTEMPT_CYCLES_MAX reads {got}")
    env.expect({-1, 0, 1} <= seen, f"clears met the attempt end only at {seen}")
    await env.wait_idle()
    env.check_results()
    env.finish()


@cocotb.test()
async def tick_at_decode_end(dut):
    """The slot tick that expires the bank of a one-attempt job, from three cycles before to three cycles after the
    cycle in which the attempt's decode ends and ATTEMPT_CYCLES_MAX takes its cycles, and twice well inside the
    decode. A decode that ends in the tick's cycle or earlier keeps its outcome, so the job is OK in full and no
    DEADLINE is raised. One still decoding after it is ABORTED, stops within 16 cycles of the tick, and raises and
    counts DEADLINE."""
    env = await start_meet(dut, seed=416, deadline=1)
    rng = np.random.default_rng(416)
    config = J.Config()
    cands = SHORT_CANDS[:1]
    packet = slot_packet(rng, 6, cands, cces=8)
    await env.enable()
    end = None  # windows from the PRODUCER handshakes to the decode end
    seen = set()
    deadlines = 0
    for trial, offset in enumerate([None, None, 0, -1, 1, 0, -2, 2, -3, 3, -60, -30]):
        label = f"tick {offset} cycles from the decode end" if offset is not None else f"calibration run {trial}"
        await env.send(packet)
        job = await env.post_decode(PdcchJob(0x5700 + trial, RNTIS[:2], cands, 2, 6, SCRAMBLE), packet.bank(), config,
                                    label, publish=False)
        full = J.outcomes(job.raw, job.cand_raw, packet.bank(), config)
        env.expect(full[0].status == J.ATT["HIT"], f"{label}: the model's attempt is {full[0].status}, not a HIT")
        await env.write("ATTEMPT_CYCLES_MAX", 0)
        await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
        at = window() + 4
        producer = env.axil.write_access(REGS["HIGH_PRODUCER"], env.producer[0], at=at)
        if offset is None:
            reads = poll_register(env, "ATTEMPT_CYCLES_MAX", at + trial, at + 1_000)
        else:
            target = at + end[0]
            reads = poll_register(env, "ATTEMPT_CYCLES_MAX", target + min(offset, 0) - 6 + trial % 2, target + 40)
            env.tick_at.add(target + offset)
        await env.axil.finish(producer)
        job.posted = env.cycle
        polls = await polled(env, reads)
        await env.wait_consumer(0, env.producer[0], poll=16)
        got = env.read_result(job.result_addr)
        cycles = record_cycles(env, job)[0]
        found = change_windows(polls, 0)
        if offset is None:
            found = None if found is None else (found[0] - producer.accepted, found[1] - producer.accepted)
            end = narrow(end, found, label)
            if trial == 1:
                env.expect(end[0] == end[1], f"{label}: two runs left the decode end at {end} cycles")
                cocotb.log.info(f"the decode ends {end[0]} cycles after PRODUCER, in {cycles} cycles")
            await env.tick()
            kept = True
        else:
            tick = min(env.tick_at)
            env.tick_at.clear()
            meet = tick - (producer.accepted + end[0])
            seen.add(sign(meet))
            label = f"tick {meet} cycles from the decode end"
            kept = meet >= 0
            if not kept:
                job.expected = J.decode_job(job.raw, job.cand_raw, packet.bank(), config, stop=J.Stop(1, aborted=0),
                                            full=full)
                deadlines += 1
                stop = None if found is None else found[1] - tick
                cocotb.log.info(f"{label}: the ABORTED attempt ended at most {stop} cycles after the tick")
                env.expect(stop is not None and stop <= 16, f"{label}: the ABORTED attempt ended {stop} cycles after "
                                                            f"the tick")
        status = J.unpack_result(got)["records"][0]["status"]
        env.expect((status == J.ATT["ABORTED"]) != kept, f"{label}: attempt status {status}")
        cause = 0 if kept else REGS["IRQ_DEADLINE"]
        await env.expect_reg("IRQ_STATUS", REGS["IRQ_DONE_HIGH"] | cause, label)
        await env.expect_reg("ERR_COUNT_DEADLINE", deadlines, label)
        await env.expect_reg("ATTEMPT_CYCLES_LAST", cycles, label)
        await env.expect_reg("ATTEMPT_CYCLES_MAX", cycles, label)
    env.expect({-1, 0, 1} <= seen, f"ticks met the decode end only at {seen}")
    await env.expect_reg("SLOT_TICK_COUNT", env.tick_count, "end")
    await env.wait_idle()
    env.check_results()
    env.finish()


@cocotb.test()
async def abort_stop_in_decode(dut):
    """CTRL.ABORT at points spread over the decode of the longest attempt (N = 512, L = 8, eight RNTIs), up to the
    cycle before it ends. The attempt is ABORTED and its decode stops within 16 cycles of the cycle in which the
    abort takes effect, taken from when ATTEMPT_CYCLES_MAX takes its cycles. Each point runs twice with the reads a
    cycle apart, which fixes that cycle exactly."""
    env = await start_meet(dut, seed=417)
    rng = np.random.default_rng(417)
    config = J.Config()
    cands = [Candidate(0, 3, 140, 1)]
    packet = slot_packet(rng, 7, cands, cces=8)
    await env.send(packet)
    await env.write("IRQ_ENABLE", REGS["IRQ_ABORT_DONE"])
    await env.enable()
    end = None  # windows from the PRODUCER handshakes to the decode end
    cycles = None
    stops = {}  # decode cycles at the abort: windows from the abort to the stop
    points = [None, None]
    trial = 0
    while trial < len(points):
        point = points[trial]
        label = f"abort {point} cycles into the decode" if point is not None else f"calibration run {trial}"
        job = await env.post_decode(PdcchJob(0x5800 + trial, RNTIS, cands, 8, 7, SCRAMBLE), packet.bank(), config,
                                    label, publish=False)
        await env.write("ATTEMPT_CYCLES_MAX", 0)
        await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
        at = window() + 4
        producer = env.axil.write_access(REGS["HIGH_PRODUCER"], env.producer[0], at=at)
        if point is None:
            reads = poll_register(env, "ATTEMPT_CYCLES_MAX", at + trial, at + 2_000)
        else:
            target = at + end[0] - cycles + point
            reads = poll_register(env, "ATTEMPT_CYCLES_MAX", target - 4 + trial % 2, target + 40)
            abort = env.axil.write_access(REGS["CTRL"], 3, at=target - 1)
        await env.axil.finish(producer)
        job.posted = env.cycle
        polls = await polled(env, reads)
        found = change_windows(polls, 0)
        if point is None:
            await env.wait_consumer(0, env.producer[0], poll=16)
            cycles = record_cycles(env, job)[0]
            found = None if found is None else (found[0] - producer.accepted, found[1] - producer.accepted)
            end = narrow(end, found, label)
            if trial == 1:
                env.expect(end[0] == end[1], f"{label}: two runs left the decode end at {end} cycles")
                cocotb.log.info(f"the decode ends {end[0]} cycles after PRODUCER, in {cycles} cycles")
                for spot in [3, 4, 40, 150, 333, cycles // 2, cycles - 40, cycles - 2, cycles - 1]:
                    points += [spot, spot]
            await env.expect_reg("IRQ_STATUS", REGS["IRQ_DONE_HIGH"], label)
        else:
            await abort_complete(env, label)
            met = abort.accepted + 1
            decoded = met - (producer.accepted + end[0] - cycles)
            label = f"abort {decoded} cycles into the decode"
            job.expected = J.decode_job(job.raw, job.cand_raw, packet.bank(), config,
                                        stop=J.Stop(0 if decoded < 0 else 1, aborted=0, job_status=J.JOB_ABORTED))
            found = None if found is None else (found[0] - met, found[1] - met)
            stops[decoded] = narrow(stops.get(decoded), found, label)
            if trial % 2:
                cocotb.log.info(f"{label}: the attempt stopped {stops[decoded]} cycles after the abort took effect")
                env.expect(stops[decoded][1] <= 16, f"{label}: the attempt stopped {stops[decoded]} cycles after "
                                                    f"the abort took effect")
            status = J.unpack_result(env.read_result(job.result_addr))["records"][0]["status"]
            env.expect(status == J.ATT["ABORTED"], f"{label}: attempt status {status}")
            await env.expect_reg("IRQ_STATUS", REGS["IRQ_ABORT_DONE"] | REGS["IRQ_DONE_HIGH"], label)
            await env.enable()
        last = record_cycles(env, job)[0]
        await env.expect_reg("ATTEMPT_CYCLES_LAST", last, label)
        await env.expect_reg("ATTEMPT_CYCLES_MAX", last, label)
        trial += 1
    await env.expect_reg("ERR_COUNT_DEADLINE", 0, "end")
    await env.wait_idle()
    env.check_results()
    env.finish()


END_CANDS = [Candidate(16, 0, 12, 1, n=64), Candidate(0, 4, 40, 0, n=128)]  # AL1 decode, then a longer AL16 read-out


def change_after(polls, old):
    """(low, high, value): the windows of the event that first changed a polled register from `old`, and its new
    value."""
    for (k0, v0), (k1, v1) in zip(polls, polls[1:]):
        if v0 == old and v1 != old:
            return k0, k1 - 1, v1
    return None


def end_outcomes(job, bank, config, full, attempt, meet):
    """(order, result) of every outcome allowed for an abort that takes effect `meet` cycles from the decode end of
    `attempt`. An attempt that keeps its outcome leaves the attempts after it SKIPPED, or the job final if it was
    the last."""
    first = J.decode_job(job.raw, job.cand_raw, bank, config, full=full,
                         stop=J.Stop(attempt + 1, aborted=attempt, job_status=J.JOB_ABORTED))
    last = attempt == len(full) - 1
    kept = J.decode_job(job.raw, job.cand_raw, bank, config, full=full,
                        stop=None if last else J.Stop(attempt + 1, job_status=J.JOB_ABORTED))
    allowed = [("abort first", first)] if meet <= 0 else []
    if meet >= 0:
        allowed.append(("outcome first", kept))
    return allowed


def pick_outcome(env, job, allowed, attempt, label):
    """Takes the allowed result whose status of `attempt` the record shows. The whole record is compared later."""
    got = J.unpack_result(env.read_result(job.result_addr))
    status = got["records"][attempt]["status"] if len(got["records"]) > attempt else None
    for order, result in allowed:
        if result.attempts[attempt].status == status:
            job.expected = result
            return order
    env.expect(False, f"{label}: attempt {attempt} has status {status} and the job {got['status']}, but only "
                      f"{[(order, result.attempts[attempt].status) for order, result in allowed]} are allowed")
    job.expected = allowed[-1][1]
    return None


def ring_reads(env, marks, ring=0):
    """(window, index) of every descriptor read address of the ring since env.addresses[marks]."""
    base = env.ring_base[ring]
    end = base + (J.DESC_BYTES << env.ring_size[ring])
    return [(k, (address - base) // J.DESC_BYTES) for k, _, channel, address, _ in env.addresses[marks:]
            if channel == "ar" and base <= address < end]


async def check_abort_done(env, met, complete, label, done_bit=REGS["IRQ_DONE_HIGH"]):
    await env.expect_reg("IRQ_STATUS", REGS["IRQ_ABORT_DONE"] | done_bit, label)
    await env.expect_reg("CTRL", 0, label)
    await env.expect_reg("STATUS", 0, label)
    env.expect(env.irq_rise_after(met) is not None and int(env.dut.o_irq.value),
               f"{label}: ABORT_DONE did not raise o_irq")
    await ClockCycles(env.dut.clk, 20)
    late = env.writes_after(complete)
    env.expect(not late, f"{label}: memory writes after the abort completed: {late[:3]}")


@cocotb.test()
async def abort_at_decode_end(dut):
    """CTRL.ABORT taking effect from one cycle before to two cycles after the decode end of a job's first attempt,
    while the second is still in read-out, and of its last attempt. In the end cycle either the abort comes first
    and the attempt is ABORTED, or the attempt keeps its outcome and the abort meets the next phase, which skips the
    second attempt or finds the job status final. Before the end only the first and after it only the second is
    allowed. An empty job behind ends ABORTED if its read address went out by the cycle after the abort took effect,
    and otherwise stays in the ring until ENABLE is set again."""
    env = await start_meet(dut, seed=418)
    rng = np.random.default_rng(418)
    config = J.Config()
    cands = END_CANDS
    packet = slot_packet(rng, 8, cands, cces=18)
    bank = packet.bank()
    await env.send(packet)
    await env.write("IRQ_ENABLE", REGS["IRQ_ABORT_DONE"])
    await env.enable()
    bounds = [None, None]
    ends = None  # windows from the PRODUCER handshakes to the decode end of each attempt
    cycles = None
    full = None
    retired = 0
    orders = []
    seen = {0: set(), 1: set()}
    runs = [(None, None)] * 2 + [(attempt, offset) for attempt in (0, 1) for offset in (0, -1, 1, 2, 0)]
    for trial, (attempt, offset) in enumerate(runs):
        label = f"abort {offset} cycles from the end of attempt {attempt}" if attempt is not None else \
            f"calibration run {trial}"
        job = await env.post_decode(PdcchJob(0x5900 + trial, RNTIS[:2], cands, 2, 8, SCRAMBLE), bank, config, label,
                                    publish=False)
        behind = await env.run_empty(0, 0x5950 + trial, 0, publish=False)
        full = full or J.outcomes(job.raw, job.cand_raw, bank, config)
        await env.write("ATTEMPT_CYCLES_MAX", 0)
        await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
        marks = len(env.addresses)
        at = window() + 4
        producer = env.axil.write_access(REGS["HIGH_PRODUCER"], env.producer[0], at=at)
        if attempt is None:
            reads = poll_register(env, "ATTEMPT_CYCLES_MAX", at + trial, at + 1_500)
        else:
            target = at + ends[attempt] + offset
            reads = poll_register(env, "ATTEMPT_CYCLES_MAX", target - 6 + trial % 2, target + 40)
            abort = env.axil.write_access(REGS["CTRL"], 3, at=target - 1)
        await env.axil.finish(producer)
        job.posted = behind.posted = env.cycle
        polls = await polled(env, reads)

        # CALIBRATION
        if attempt is None:
            await env.wait_consumer(0, env.producer[0], poll=16)
            retired += 2
            cycles = record_cycles(env, job)
            env.expect(cycles[0] < cycles[1], f"{label}: attempt cycles {cycles}, so ATTEMPT_CYCLES_MAX cannot show "
                                              f"the second end")
            for a, (old, new) in enumerate(((0, cycles[0]), (cycles[0], cycles[1]))):
                found = change_windows(polls, old, new)
                found = None if found is None else (found[0] - producer.accepted, found[1] - producer.accepted)
                bounds[a] = narrow(bounds[a], found, f"{label}, attempt {a}")
            if trial == 1:
                env.expect(all(low == high for low, high in bounds), f"{label}: two runs left the ends at {bounds}")
                ends = [low for low, _ in bounds]
                gap = ends[1] - cycles[1] - ends[0]
                env.expect(gap >= 8, f"{label}: the second decode starts about {gap} cycles after the first one ends, "
                                     f"so an abort after that end can meet it in decode")
                cocotb.log.info(f"the decodes end {ends} cycles after PRODUCER, in {cycles} cycles, the second "
                                f"starting about {gap} cycles after the first ends")
            await env.expect_reg("IRQ_STATUS", REGS["IRQ_DONE_HIGH"], label)
            continue

        # ABORT NEAR A DECODE END
        await env.axil.finish(abort)
        met = abort.accepted + 1
        end = producer.accepted + ends[attempt]
        meet = met - end
        seen[attempt].add(meet)
        label = f"abort {meet} cycles from the end of attempt {attempt}"
        complete = await abort_complete(env, label)
        order = pick_outcome(env, job, end_outcomes(job, bank, config, full, attempt, meet), attempt, label)
        old = 0 if attempt == 0 else cycles[0]
        found = change_after(polls, old)
        if found is None:
            env.expect(False, f"{label}: ATTEMPT_CYCLES_MAX stayed at {old} in windows {polls[0][0]} to {polls[-1][0]}")
        elif order == "outcome first":
            env.expect(found[2] == cycles[attempt] and found[0] <= end <= found[1],
                       f"{label}: ATTEMPT_CYCLES_MAX took {found[2]} in windows {found[:2]}, the calibration runs "
                       f"took {cycles[attempt]} in window {end}")
        elif order == "abort first":
            env.expect(found[1] - met <= 16, f"{label}: the ABORTED attempt stopped up to {found[1] - met} cycles "
                                             f"after the abort took effect")
        if meet == 0:
            orders.append((attempt, order))

        # THE JOB BEHIND
        reads = ring_reads(env, marks)
        late = [(k, index) for k, index in reads if k > met + 1]
        env.expect(not late, f"{label}: descriptor read addresses (window, index) {late} after the abort took effect "
                             f"in window {met}")
        fetched = any(index == behind.index for _, index in reads)
        if fetched:
            behind.expected = J.all_skipped(behind.raw, J.JOB_ABORTED)
        cocotb.log.info(f"{label}: {order}, job status {env.read_result(job.result_addr)[4]}, job behind "
                        f"{'fetched' if fetched else 'left in the ring'}")
        retired += 1 + fetched
        await env.expect_reg("HIGH_CONSUMER", retired % 16, f"{label}: abort complete")
        await check_abort_done(env, met, complete, label)
        await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
        await env.enable()
        retired += not fetched
        await env.wait_consumer(0, retired % 16, poll=16)
    for attempt in (0, 1):
        env.expect({-1, 0, 1, 2} <= seen[attempt], f"aborts met the end of attempt {attempt} only at {seen[attempt]}")
    cocotb.log.info(f"orders in the end cycle (attempt, order): {orders}")
    await env.expect_reg("ERR_COUNT_DEADLINE", 0, "end")
    await env.wait_idle()
    env.check_results()
    env.finish()


@cocotb.test()
async def abort_meets_next_fetch(dut):
    """CTRL.ABORT taking effect from two cycles before to three cycles after the cycle in which the read address of
    the second of three descriptors goes out, once the first job's status is final, on the high ring and on the low
    ring. A descriptor whose read address went out by the cycle after the abort took effect ends ABORTED with every
    attempt SKIPPED and its candidate list or payload unread. No read address goes out later, the descriptors not
    fetched stay in the ring with CONSUMER at the first of them, and once ENABLE is set again they run in full and no
    descriptor is read twice."""
    env = await start_meet(dut, seed=419, low_size=3)
    rng = np.random.default_rng(419)
    config = J.Config()
    packet = slot_packet(rng, 9, SHORT_CANDS, cces=8)
    bank = packet.bank()
    await env.send(packet)
    await env.write("IRQ_ENABLE", REGS["IRQ_ABORT_DONE"])
    await env.enable()
    full = None
    uci_jobs = []
    sent = {0: {}, 1: {}}

    async def post_three(ring, trial, label):
        if ring == 0:
            return (await env.post_decode(PdcchJob(0x5A00 + trial, RNTIS[:2], SHORT_CANDS[:1], 2, 9, SCRAMBLE), bank,
                                          config, f"{label}, first job", publish=False),
                    await env.post_decode(PdcchJob(0x5A40 + trial, RNTIS[:2], SHORT_CANDS, 2, 9, SCRAMBLE), bank,
                                          config, f"{label}, second job", publish=False),
                    await env.run_empty(0, 0x5A80 + trial, 0, publish=False))
        jobs = []
        for n, (tag, a, e) in enumerate(((0x5B00, 20, 100), (0x5B40, 40, 200), (0x5B80, 24, 120))):
            jobs.append(await env.post_uci(tag + trial, random_payload(rng, a), e,
                                           label=f"{label}, {('first', 'second', 'third')[n]} job", publish=False))
        uci_jobs.extend(jobs)
        return tuple(jobs)

    for ring in (0, 1):
        size = 1 << env.ring_size[ring]
        done_bit = (REGS["IRQ_DONE_HIGH"], REGS["IRQ_DONE_LOW"])[ring]
        end = None  # windows from the PRODUCER handshakes to the first job's decode end, high ring only
        fetch = None  # window from the PRODUCER handshakes to the second descriptor's read address
        retired = 0
        for trial, offset in enumerate([None, None, 0, -1, 1, -2, 2, 3, -1]):
            label = f"{RING_REG[ring]} ring, " + (f"abort {offset} cycles from the second read address"
                                                  if offset is not None else f"calibration run {trial}")
            jobs = await post_three(ring, trial, label)
            first, second, _ = jobs
            if ring == 0:
                full = full or J.outcomes(first.raw, first.cand_raw, bank, config)
            await env.write("ATTEMPT_CYCLES_MAX", 0)
            await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
            marks = len(env.addresses)
            at = window() + 4
            producer = env.axil.write_access(REGS[f"{RING_REG[ring]}_PRODUCER"], env.producer[ring], at=at)
            reads = []
            if ring == 0:
                reads = poll_register(env, "ATTEMPT_CYCLES_MAX", at + trial, at + 600) if offset is None else \
                    poll_register(env, "ATTEMPT_CYCLES_MAX", at + end[0] - 6 + trial % 2, at + end[0] + 8)
            if offset is not None:
                abort = env.axil.write_access(REGS["CTRL"], 3, at=at + fetch + offset - 1)
            await env.axil.finish(producer)
            for job in jobs:
                job.posted = env.cycle
            polls = await polled(env, reads)

            # CALIBRATION
            if offset is None:
                await env.wait_consumer(ring, env.producer[ring], poll=16)
                retired += len(jobs)
                if ring == 0:
                    found = change_windows(polls, 0, record_cycles(env, first)[0])
                    found = None if found is None else (found[0] - producer.accepted, found[1] - producer.accepted)
                    end = narrow(end, found, label)
                window_sent = [k for k, index in ring_reads(env, marks, ring) if index == second.index][0] - \
                    producer.accepted
                env.expect(fetch in (None, window_sent), f"{label}: second read address {window_sent} cycles after "
                                                         f"PRODUCER, {fetch} in the first run")
                fetch = window_sent
                if trial == 1 and ring == 0:
                    env.expect(end[0] == end[1], f"{label}: two runs left the decode end at {end} cycles")
                    env.expect(fetch - end[0] >= 3, f"{label}: the second read address goes out {fetch - end[0]} "
                                                    f"cycles after the first decode ends, so the earliest abort meets "
                                                    f"it")
                    cocotb.log.info(f"{label}: the first decode ends {end[0]} cycles after PRODUCER, and the second "
                                    f"read address goes out {fetch - end[0]} cycles after that")
                elif trial == 1:
                    cocotb.log.info(f"{label}: the second read address goes out {fetch} cycles after PRODUCER")
                await env.expect_reg("IRQ_STATUS", done_bit, label)
                continue

            # ABORT NEAR THE NEXT FETCH
            await env.axil.finish(abort)
            met = abort.accepted + 1
            meet = met - (producer.accepted + fetch)
            label = f"{RING_REG[ring]} ring, abort {meet} cycles from the second read address"
            for job in jobs:
                job.label = f"{label}, {job.label.split(', ')[-1]}"
            complete = await abort_complete(env, label)
            if ring == 0:
                pick_outcome(env, first, end_outcomes(first, bank, config, full, 0, met - (producer.accepted + end[0])),
                             0, label)
            reads = ring_reads(env, marks, ring)
            late = [(k, index) for k, index in reads if k > met + 1]
            env.expect(not late, f"{label}: descriptor read addresses (window, index) {late} after the abort took "
                                 f"effect in window {met}")
            fetched = [job for job in jobs[1:] if any(index == job.index for _, index in reads)]
            for job in fetched:
                job.expected = J.all_skipped(job.raw, J.JOB_ABORTED) if ring == 0 else \
                    J.Result(tag=job.expected.tag, status=J.JOB_ABORTED, mode=J.MODE_CODE_UCI)
                env.expect(job.read_addr is None or env.first_read(job.read_addr, 8, job.posted) is None,
                           f"{label}: the candidate list or payload of a descriptor fetched at the abort was read")
            window_sent = [k for k, index in reads if index == second.index]
            if meet >= 0:
                env.expect(window_sent == [producer.accepted + fetch],
                           f"{label}: second read address in windows {window_sent}, the calibration runs sent it in "
                           f"window {producer.accepted + fetch}")
            sent[ring].setdefault(meet, []).append(bool(window_sent))
            cocotb.log.info(f"{label}: descriptors fetched at the abort {[job.index for job in fetched]}")
            retired += 1 + len(fetched)
            await env.expect_reg(f"{RING_REG[ring]}_CONSUMER", retired % size, f"{label}: abort complete")
            await check_abort_done(env, met, complete, label, done_bit)

            # THE REST RUNS ONCE ENABLE IS SET AGAIN
            await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
            await env.enable()
            retired += len(jobs) - 1 - len(fetched)
            await env.wait_consumer(ring, retired % size, poll=16)
            await env.expect_reg("IRQ_STATUS", done_bit, f"{label}, after ENABLE")
            counts = [sum(index == job.index for _, index in ring_reads(env, marks, ring)) for job in jobs]
            env.expect(counts == [1, 1, 1], f"{label}: descriptors read {counts} times")
        env.expect({-2, -1, 0, 1, 2, 3} <= set(sent[ring]),
                   f"{RING_REG[ring]} ring: aborts met the second read address only at {sorted(sent[ring])}")
        cocotb.log.info(f"{RING_REG[ring]} ring: second read address sent by abort distance "
                        f"{sorted(sent[ring].items())}")
    await env.expect_reg("ERR_COUNT_DEADLINE", 0, "end")
    await env.wait_idle()
    await env.wait_uci_sent()
    env.check_results()
    env.check_uci_stream(uci_jobs)
    env.finish()


# COUNTERS


@cocotb.test()
async def drop_counters_same_cycle(dut):
    """ERR_COUNT_OVERFLOW cleared from one cycle before to one cycle after its event, and DROPPED_BEATS cleared
    in the cycle of a dropped beat. The clear applies first, so the event of that cycle is counted."""
    env = await start_meet(dut, seed=410)
    rng = np.random.default_rng(410)
    await env.write("IRQ_ENABLE", REGS["IRQ_OVERFLOW"])
    extra = 10
    dropped, overflows = 0, 0
    seen = set()
    trials = [("ERR_COUNT_OVERFLOW", 0, "DROPPED_BEATS", 5), ("ERR_COUNT_OVERFLOW", -1, "DROPPED_BEATS", 4),
              ("ERR_COUNT_OVERFLOW", 1, "DROPPED_BEATS", 7), ("DROPPED_BEATS", 0, "ERR_COUNT_OVERFLOW", 5),
              ("DROPPED_BEATS", -1, "ERR_COUNT_OVERFLOW", 4)]
    for trial, (first_name, first_offset, second_name, second_offset) in enumerate(trials):
        await env.write("IRQ_STATUS", REGS["IRQ_ALL"])
        packet = SlotBuilder(rng, cces=2).packet(0x700 + trial, beats=J.BANK_BEATS + extra)
        # offset 0 puts a write's handshakes in the window before the first dropped beat
        states = {name: env.write_near_first_beat(name, 0, J.BANK_BEATS - 1 + offset)
                  for name, offset in ((first_name, first_offset), (second_name, second_offset))}
        beats_before = len(env.llr_beats)
        await env.send(packet)
        for state in states.values():
            await env.axil.finish(state["access"])
        await ClockCycles(dut.clk, 4)
        drops = [k for k, _, index, _ in env.llr_beats[beats_before:] if index >= J.BANK_BEATS]
        rise = env.irq_rise_after(drops[0] - 1)
        event = rise - 1
        env.expect(event == drops[0], f"trial {trial}: OVERFLOW raised o_irq in window {rise}, the first dropped "
                                      f"beat was taken in window {drops[0]}")
        lag = event - drops[0]
        met = {name: state["access"].accepted + 1 for name, state in states.items()}
        overflows = 1 if met["ERR_COUNT_OVERFLOW"] <= event else 0
        dropped = sum(k + lag >= met["DROPPED_BEATS"] for k in drops)
        seen.add(("ERR_COUNT_OVERFLOW", sign(met["ERR_COUNT_OVERFLOW"] - event)))
        seen.add(("DROPPED_BEATS", sign(met["DROPPED_BEATS"] - event)))
        label = f"clears in cycles {met}, first dropped beat counted in cycle {event}"
        await env.expect_reg("ERR_COUNT_OVERFLOW", overflows, label)
        await env.expect_reg("DROPPED_BEATS", dropped, label)
        await env.expect_reg("IRQ_STATUS", REGS["IRQ_OVERFLOW"], label)
    want = {(name, s) for name in ("ERR_COUNT_OVERFLOW", "DROPPED_BEATS") for s in (-1, 0)} | \
        {("ERR_COUNT_OVERFLOW", 1), ("DROPPED_BEATS", 1)}
    env.expect(want <= seen, f"clears met the events only at {sorted(seen)}")
    env.finish()


SATURATED = 0xFFFF


@cocotb.test()
async def counter_saturation(dut):
    """ERR_COUNT_FETCH driven by descriptor reads that fail on every beat, 65,533 of them, then one at a time past
    65,535. The counter stays at 65,535 and every further error still sets IRQ_STATUS.FETCH_ERROR and o_irq. A
    write then clears it and the next error counts 1."""
    env = TopEnv(dut, seed=413, memory="error", watchdog_cycles=1_500_000)
    await env.start()
    mem = env.ram
    await env.setup_rings(high_size=REGS["RING_SIZE_MAX"], low_size=1)
    size = 1 << REGS["RING_SIZE_MAX"]
    mem.add_error("read", env.ring_base[0], J.DESC_BYTES * size, DECERR)
    await env.enable()

    # THE BULK, ONE PRODUCER WRITE PER LAP OF THE RING
    fetched = 0
    bulk = SATURATED - 2
    while fetched < bulk:
        fetched = min(bulk, fetched + size - 1)
        await env.write("HIGH_PRODUCER", fetched % size)
        await env.wait_consumer(0, fetched % size, timeout=100_000, poll=2_000)
    mismatches = env.mismatches

    async def expect_state(count, label):
        got = await env.read("ERR_COUNT_FETCH")
        if got != count:
            mismatches.append(f"{label}: ERR_COUNT_FETCH reads {got}, expected {count}")
        info = await env.read("FETCH_ERR_INFO")
        index = (fetched - 1) % size
        if info != index:
            mismatches.append(f"{label}: FETCH_ERR_INFO reads 0x{info:x}, expected index 0x{index:x} of the high ring")
        address = await env.read("FETCH_ERR_ADDR_LO") | await env.read("FETCH_ERR_ADDR_HI") << 32
        want = env.ring_base[0] + J.DESC_BYTES * index
        if address != want:
            mismatches.append(f"{label}: FETCH_ERR_ADDR reads 0x{address:x}, expected 0x{want:x}")
        irq = await env.read("IRQ_STATUS")
        if irq != REGS["IRQ_FETCH_ERROR"]:
            mismatches.append(f"{label}: IRQ_STATUS 0x{irq:x}, expected FETCH_ERROR alone")
        if not int(dut.o_irq.value):
            mismatches.append(f"{label}: o_irq low with FETCH_ERROR pending and enabled")
        await env.write("IRQ_STATUS", REGS["IRQ_FETCH_ERROR"])
        await ClockCycles(dut.clk, 2)
        if int(dut.o_irq.value):
            mismatches.append(f"{label}: o_irq high after FETCH_ERROR was cleared")

    await env.write("IRQ_ENABLE", REGS["IRQ_FETCH_ERROR"])
    await expect_state(bulk, f"after {bulk} errors")

    # ONE AT A TIME ACROSS THE SATURATION VALUE
    for count in (SATURATED - 1, SATURATED, SATURATED, SATURATED):
        fetched += 1
        await env.write("HIGH_PRODUCER", fetched % size)
        await env.wait_consumer(0, fetched % size, poll=16)
        await expect_state(count, f"error {fetched}")

    # ANY WRITE CLEARS, THEN COUNTING STARTS AGAIN
    await env.write("ERR_COUNT_FETCH", SATURATED)
    got = await env.read("ERR_COUNT_FETCH")
    if got != 0:
        mismatches.append(f"ERR_COUNT_FETCH reads {got} after a write of 0x{SATURATED:x}, expected 0")
    fetched += 1
    await env.write("HIGH_PRODUCER", fetched % size)
    await env.wait_consumer(0, fetched % size, poll=16)
    await expect_state(1, "first error after the clear")

    for name in ("AXI", "RESULT", "OVERFLOW", "WATCHDOG", "MALFORMED", "STALE_SLOT", "DEADLINE"):
        got = await env.read(f"ERR_COUNT_{name}")
        if got:
            mismatches.append(f"ERR_COUNT_{name} reads {got}, expected 0")
    got = await env.read(0x0E0)
    if got:
        mismatches.append(f"the reserved counter at 0x0E0 reads {got}, expected 0")
    failed = [b for b in mem.bursts if b.channel == "read" and b.failed]
    if len(failed) != fetched or len(mem.bursts) != fetched:
        mismatches.append(f"{len(mem.bursts)} bursts, {len(failed)} of them failing reads, for {fetched} descriptors")
    if env.write_log:
        mismatches.append(f"{len(env.write_log)} memory writes, the first {env.write_log[0]}")
    await env.wait_idle(poll=16)
    cocotb.log.info(f"{fetched} descriptor read errors in {env.cycle} cycles")
    env.finish()


# RING INDICES


@cocotb.test()
async def producer_writes_during_fetch(dut):
    """PRODUCER written on both rings in steps of one and two, zero to eight cycles apart, while the block fetches
    and retires jobs that end at once. Every descriptor is read exactly once, in ring order, and never before the
    cycle after the PRODUCER write that covers it takes effect."""
    env = await start_meet(dut, seed=411, high_size=3, low_size=3)
    draw = random.Random(411)
    await env.enable()
    covering = {0: [], 1: []}  # (write access, jobs published by it)
    jobs = {0: [], 1: []}
    for round_number in range(5):
        steps = []
        for ring in (0, 1):
            count = draw.randint(4, 7)
            for n in range(count):
                jobs[ring].append(await env.run_empty(ring, 0x5000 + 0x100 * ring + len(jobs[ring]),
                                                      draw.randrange(2), publish=False))
            published = len(jobs[ring]) - count
            while published < len(jobs[ring]):
                published = min(len(jobs[ring]), published + draw.choice((1, 1, 2)))
                steps.append((ring, published))
        draw.shuffle(steps)
        steps.sort(key=lambda step: step[1])
        at = window() + 4
        for ring, published in steps:
            value = published % (1 << env.ring_size[ring])
            access = env.axil.write_access(REGS[f"{('HIGH', 'LOW')[ring]}_PRODUCER"], value, at=at)
            covering[ring].append((access, published))
            at += draw.randrange(9)
        for ring in (0, 1):
            for access, _ in covering[ring]:
                await env.axil.finish(access)
            env.producer[ring] = len(jobs[ring]) % (1 << env.ring_size[ring])
            for job in jobs[ring]:
                job.posted = job.posted or 0
        for ring in (0, 1):
            await env.wait_consumer(ring, env.producer[ring], poll=16)

    for ring in (0, 1):
        base, size = env.ring_base[ring], 1 << env.ring_size[ring]
        reads = [(k, (address - base) // J.DESC_BYTES) for k, _, channel, address, _ in env.addresses
                 if channel == "ar" and base <= address < base + J.DESC_BYTES * size]
        want = [n % size for n in range(len(jobs[ring]))]
        env.expect([index for _, index in reads] == want,
                   f"ring {ring}: descriptors read {[index for _, index in reads]}, expected {want}")
        distances = []
        for n, (k, _) in enumerate(reads[:len(jobs[ring])]):
            access = next(access for access, published in covering[ring] if published > n)
            distances.append(k - access.accepted)
            env.expect(k >= access.accepted + 2, f"ring {ring}: descriptor {n} read in window {k}, the PRODUCER write "
                                                 f"covering it had its handshakes in window {access.accepted}")
        cocotb.log.info(f"ring {ring}: {len(reads)} descriptor reads, the first of them {min(distances)} cycles after "
                        f"the handshakes of the PRODUCER write that covers it")
    await env.wait_idle()
    env.check_results()
    env.finish()


# PYTEST

TESTS = ["packet_meets_bank_in_use", "match_beside_later_slot", "packets_with_one_slot", "tick_at_tlast",
         "deadline_write_at_tlast", "wait_ticks_write_at_wait", "expiry_meets_match", "abort_meets_decode",
         "abort_meets_read", "ctrl_write_at_abort_done", "drop_counters_same_cycle", "producer_writes_during_fetch",
         "abort_meets_failing_fetch", "max_clear_at_attempt_end", "tick_at_decode_end", "abort_stop_in_decode",
         "abort_at_decode_end", "abort_meets_next_fetch"]


@pytest.mark.top
@pytest.mark.parametrize("name", TESTS)
def test_top_meet(name):
    run_top("test_top_meet", name)


# counter_saturation takes 738,700 cycles, about ten minutes in the simulator, which CI cannot afford.
LONG_TESTS = ["counter_saturation"]
LONG = os.environ.get("KAL_MEET_LONG", "0") not in ("", "0")


@pytest.mark.top
@pytest.mark.skipif(not LONG, reason="65,538 descriptor read errors take 738,700 cycles, so this test runs only "
                                     "by hand with KAL_MEET_LONG=1")
@pytest.mark.parametrize("name", LONG_TESTS)
def test_top_meet_long(name):
    run_top("test_top_meet", name)
