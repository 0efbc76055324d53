import random

import cocotb
import numpy as np
import pytest
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge

from kal_pytest import run_top
from kal_model import job as J
from kal_model.job import Candidate, PbchJob, PdcchJob, UciJob
from kal_model.job_stim import SlotBuilder, random_payload
from kal_rings_env import RingsEnv
from kal_top_env import CLOCK_NS, REGS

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
        """Posts a job that ends at once: an empty PDCCH job or a malformed one on the high ring, a malformed or an
        unsupported UCI job on the low ring."""
        if ring == 0:
            job = PdcchJob(tag, RNTIS[:2], [], 2, 1, SCRAMBLE) if kind == 0 else \
                PdcchJob(tag, RNTIS[:2], [Candidate(0, 1, 20)], 2, 1, SCRAMBLE, list_code=0)
            return await self.post_decode(job, None, J.Config(), f"empty 0x{tag:x}", publish=publish)
        a, e = ((11, 100), (1013, 1100))[kind]
        return await self.post_uci(tag, np.zeros(a, dtype=np.int64), e, label=f"refused UCI 0x{tag:x}",
                                   publish=publish)


async def start_meet(dut, seed, high_size=4, low_size=2, deadline=15, wait=15):
    env = MeetEnv(dut, seed=seed, watchdog_cycles=100_000)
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
        ("unsupported UCI descriptor", 1, (1013, 1100), J.JOB_ABORTED),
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
         "abort_meets_read", "ctrl_write_at_abort_done", "drop_counters_same_cycle", "producer_writes_during_fetch"]


@pytest.mark.top
@pytest.mark.parametrize("name", TESTS)
def test_top_meet(name):
    run_top("test_top_meet", name)
