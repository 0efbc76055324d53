import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from kal_pytest import run_top
from kal_axi_err_mem import DECERR, SLVERR
from kal_model import job as J
from kal_model.job import Candidate, PbchJob, PdcchJob
from kal_model.job_stim import SlotBuilder, random_payload
from kal_rings_env import RingsEnv
from kal_top_env import REGS
from test_top_rings import RNTIS, SCRAMBLE, pbch_block, stall_consumer

# RESULT WRITER FAIRNESS

WRITE_RESPONSE_DELAY = 300  # cycles from the last W beat of a burst to its B response
STREAM_JOBS = 40
# A final low-ring job gets the writer after at most one high-ring record, so between the UCI packet being
# buffered and the UCI record, at most one high-ring record may begin. The cycle bound allows the record in
# flight, that one record and the UCI record itself, each at one slow write response plus 64 cycles.
FAIR_RECORDS = 1
FAIR_CYCLES = 3 * (WRITE_RESPONSE_DELAY + 64)


def malformed_high(tag, kind):
    """High-ring descriptors that end at once: job-level check failures, or an empty candidate list (OK)."""
    cands = [Candidate(0, 3, 40)]
    if kind == 0:
        return PdcchJob(tag, RNTIS[:2], cands, 4, 1, SCRAMBLE, mode=J.MODE_CODE_UCI)
    if kind == 1:
        return PdcchJob(tag, RNTIS[:2], cands, 4, 1, SCRAMBLE, list_code=0)
    if kind == 2:
        return PdcchJob(tag, RNTIS[:2], cands, 4, 1, SCRAMBLE, rnti_count=9)
    if kind == 3:
        return PdcchJob(tag, RNTIS[:2], cands, 4, 1, SCRAMBLE, cand_count=49)
    if kind == 4:
        return PbchJob(tag, first_cce=121, n_id_cell=5, slot=1)
    if kind == 5:
        return PbchJob(tag, first_cce=0, n_id_cell=5, l_max=16, slot=1)
    if kind == 6:
        return PdcchJob(tag, RNTIS[:2], [], 4, 1, SCRAMBLE)
    return PdcchJob(tag, RNTIS[:2], cands, 4, 1, SCRAMBLE, mode=7)


async def first_uci_valid(env, times):
    """Memory cycle of the first m_axis_uci_tvalid, which is no earlier than the UCI job's final status."""
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.rst_n.value and dut.m_axis_uci_tvalid.value:
            times["valid"] = env.ram.cycle
            return


async def poll_low_consumer(env, times, target):
    while True:
        value = await env.consumer(1)
        if value == target:
            times["consumer"] = env.ram.cycle
            return


def records(mem, job, length):
    """(first AW handshake, last B handshake) of the write bursts into a job's result slot."""
    bursts = [b for b in mem.bursts if b.channel == "write" and job.result_addr <= b.address < job.result_addr + length]
    if not bursts:
        return None
    ends = [b.done_cycle for b in bursts]
    return min(b.cycle for b in bursts), None if None in ends else max(ends)


async def fairness_run(dut, seed, stalled, fetch_errors=True):
    """A UCI job finishes encoding while the writer waits for a slow write response, and a stream of high-ring
    jobs that end at once (malformed, empty candidate lists and, with fetch_errors, descriptor read errors)
    follows it.

    Returns the environment, the problems of the scenario, the fairness problems and the jobs.
    """
    env = RingsEnv(dut, seed=seed, memory="error")
    await env.start()
    mem = env.ram
    mem.set_delays(0.0)
    mem.write_response_delay = WRITE_RESPONSE_DELAY
    await env.setup_rings(high_size=7, low_size=2)
    if stalled:
        stall_consumer(env)
    rng = np.random.default_rng(seed)
    config = J.Config()
    scenario, fairness = [], []

    # the writer is busy with the first high-ring record while the UCI job encodes
    first = await env.post_decode(malformed_high(0x500, 0), None, config, "high 0x500 malformed", publish=False)
    uci = await env.post_uci(0x600, random_payload(rng, 20), 150, label="UCI 0x600 A=20 E=150", publish=False)
    await env.publish_jobs(0)
    await env.publish_jobs(1)
    times = {}
    cocotb.start_soon(first_uci_valid(env, times))
    await env.enable()
    await env.wait_read(uci.read_addr, 8, after=uci.posted)

    # the stream arrives while the UCI job holds the engine
    high = [first]
    unread = []
    for n in range(STREAM_JOBS):
        tag = 0x501 + n
        if fetch_errors and n % 5 == 2:
            job = await env.post_decode(PdcchJob(tag, RNTIS[:2], [Candidate(0, 3, 40)], 4, 1, SCRAMBLE), None,
                                        config, f"high 0x{tag:x} descriptor read error", publish=False)
            mem.add_error("read", job.desc_addr, J.DESC_BYTES, SLVERR if n % 2 else DECERR, beats=(n % 8,),
                          bursts=1)
            unread.append(job)
        else:
            kind = n % 8
            job = await env.post_decode(malformed_high(tag, kind), None, config, f"high 0x{tag:x} kind {kind}",
                                        publish=False)
        high.append(job)
    await env.publish_jobs(0)
    cocotb.start_soon(poll_low_consumer(env, times, 1))

    await env.wait_consumer(0, len(high), timeout=len(high) * (WRITE_RESPONSE_DELAY + 200) + 20_000, poll=64)
    await env.wait_consumer(1, 1, timeout=20_000, poll=64)
    await env.wait_idle()
    if stalled:
        env.uci.pause = False
    await env.wait_uci_sent()
    await ClockCycles(dut.clk, 300)

    # writer order around the final UCI job
    final = times.get("valid")
    uci_record = records(mem, uci, J.HEADER_BYTES + 64)
    spans = {id(job): records(mem, job, J.HEADER_BYTES + 64) for job in high if job not in unread}
    if final is None or uci_record is None:
        scenario.append(f"UCI packet offered at {final}, UCI record at {uci_record}")
        return env, scenario, fairness, high, unread, uci
    first_span = spans[id(first)]
    if first_span is None or first_span[1] is None or first_span[1] <= final:
        scenario.append(f"the first high-ring record {first_span} was not in flight when the UCI packet was "
                        f"offered at {final}")
    later = [job for job in high if job not in unread and spans[id(job)] and spans[id(job)][0] > final]
    if len(later) < FAIR_RECORDS + 2:
        scenario.append(f"only {len(later)} high-ring records began after the UCI job was final")
    ahead = [job for job in later if spans[id(job)][0] < uci_record[0]]
    retire = uci_record[1]
    for job in high:
        span = spans.get(id(job))
        if span is None or span[0] < uci_record[1]:
            cocotb.log.info(f"{job.label}: record {span}, descriptor read {env.fetched(job, job.posted or 0)}")
    cocotb.log.info(f"UCI packet offered at {final}, UCI record {uci_record}, {len(ahead)} high-ring records began "
                    f"in between, LOW_CONSUMER read 1 at {times.get('consumer')}")
    if len(ahead) > FAIR_RECORDS:
        fairness.append(f"UCI 0x600 final by cycle {final}: {len(ahead)} high-ring records began before its own at "
                        f"cycle {uci_record[0]} (bound {FAIR_RECORDS}), the last of them {ahead[-1].label}")
    if retire is None or retire - final > FAIR_CYCLES:
        fairness.append(f"UCI 0x600 final by cycle {final}: last write response at {retire}, bound "
                        f"{final + FAIR_CYCLES}")
    consumer = times.get("consumer")
    if consumer is None or consumer - final > FAIR_CYCLES + 32:
        fairness.append(f"UCI 0x600 final by cycle {final}: LOW_CONSUMER read 1 at cycle {consumer}, bound "
                        f"{final + FAIR_CYCLES + 32}")
    return env, scenario, fairness, high, unread, uci


def check_stream(env, high, unread, uci):
    """Every written high-ring record against the model, nothing written for unread descriptors, ring order."""
    mem = env.ram
    env.check_results([job for job in high if job not in unread] + [uci])
    env.check_uci_stream([uci])
    for job in unread:
        slot = J.HEADER_BYTES + 64
        if records(mem, job, slot) is not None or env.peek(job.result_addr, slot) != b"\xa5" * slot:
            env.mismatches.append(f"{job.label}: its result slot was written")
        if env.first_read(job.read_addr, 8) is not None:
            env.mismatches.append(f"{job.label}: its candidate list was read")
    ends = [(records(mem, job, J.HEADER_BYTES + 64) or (None, None))[1] for job in high if job not in unread]
    if None in ends or ends != sorted(ends):
        env.mismatches.append(f"high-ring records did not retire in ring order: {ends}")


async def check_counters(env, unread, high):
    fetch = await env.read("ERR_COUNT_FETCH")
    if fetch != len(unread):
        env.mismatches.append(f"ERR_COUNT_FETCH {fetch}, expected {len(unread)}")
    malformed = sum(job.expected is not None and job.expected.status == J.JOB_MALFORMED for job in high)
    count = await env.read("ERR_COUNT_MALFORMED")
    if count != malformed:
        env.mismatches.append(f"ERR_COUNT_MALFORMED {count}, expected {malformed}")


@cocotb.test()
async def writer_fairness_results(dut):
    """The stream's records against the model, the UCI record and packet, counters and ring order."""
    env, scenario, _, high, unread, uci = await fairness_run(dut, 301, stalled=False)
    env.mismatches += scenario
    check_stream(env, high, unread, uci)
    await check_counters(env, unread, high)
    env.finish()


@cocotb.test()
async def writer_fairness_bound(dut):
    """A final UCI job gets the writer after at most one high-ring record while high-ring jobs keep ending."""
    env, scenario, fairness, _, _, _ = await fairness_run(dut, 301, stalled=False)
    env.mismatches += scenario + fairness
    env.finish()


@cocotb.test()
async def writer_fairness_malformed(dut):
    """The bound and the records with a stream of malformed and empty jobs only, each of which writes a record."""
    env, scenario, fairness, high, unread, uci = await fairness_run(dut, 303, stalled=False, fetch_errors=False)
    env.mismatches += scenario + fairness
    check_stream(env, high, unread, uci)
    await check_counters(env, unread, high)
    env.finish()


@cocotb.test()
async def writer_fairness_stalled(dut):
    """The same with the UCI port stalled until the end: the bound, the records and the packet."""
    env, scenario, fairness, high, unread, uci = await fairness_run(dut, 302, stalled=True)
    env.mismatches += scenario + fairness
    check_stream(env, high, unread, uci)
    await check_counters(env, unread, high)
    env.finish()


# SHARED CONSTRUCTION

PACKET_CCES = 40
PACKET_BEATS = PACKET_CCES * 108 // 8
PBCH_FIRST = 32
DCI_CANDS = {
    "rep64": Candidate(0, 1, 20, 0, n=64),
    "al1": Candidate(2, 0, 12, 1, n=64),
    "punct512": Candidate(16, 2, 30, 3, e=300),
}
ZERO = Candidate(8, 3, 40, 2)  # CCEs 8 to 15 are zero, so read-out ends it beside an N=512 build
SPARSE = Candidate(24, 0, 20, 3)  # ten nonzero LLRs, ERASED after rate recovery
BAD = Candidate(0, 5, 40)  # AL_CODE 5, never built
# Candidate lists that end in a prepare-time outcome, so the last construction can still run when the job ends
JOB_VARIANTS = [
    [DCI_CANDS["rep64"], ZERO],
    [ZERO],
    [DCI_CANDS["punct512"], SPARSE],
    [DCI_CANDS["al1"], DCI_CANDS["rep64"], ZERO],
    "PBCH",
    [DCI_CANDS["punct512"]],
    [SPARSE, ZERO],
    [DCI_CANDS["rep64"], BAD],
]
# (A, E, N field): CRC-6 with PC bits and CRC-11, builds up to N = 1024
UCI_VARIANTS = [(20, 150, 0), (12, 1100, 1024), (200, 1050, 0), (15, 600, 1024), (100, 900, 0), (19, 40, 1024),
                (40, 300, 0), (64, 2000, 0)]
LIST_SIZES = (2, 4, 8)


class SharedBench:
    """One slot with DCIs, an all-zero and a sparse candidate and a PBCH block, and cached model outcomes."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.config = J.Config()
        slot = SlotBuilder(rng, cces=PACKET_CCES)
        for c, (name, cand) in enumerate(DCI_CANDS.items()):
            slot.dci(cand, random_payload(rng, cand.a), RNTIS[c], SCRAMBLE[cand.scramble], sigma=4.0)
        slot.zero(ZERO.first_cce, ZERO.al)
        sparse = np.zeros(108, dtype=np.int64)
        sparse[::11] = 20
        slot.place(SPARSE.first_cce, sparse)
        coded, sequence, self.n_id_cell, self.ssb_index = pbch_block(rng)
        slot.pbch(PBCH_FIRST, coded, self.n_id_cell, self.ssb_index, 8, sigma=4.0, sequence=sequence)
        self.slot = slot
        self.outcomes = {}
        self.tag = 0x1000

    def packet(self, number):
        return self.slot.packet(number, beats=PACKET_BEATS)

    async def post_decode(self, variant, list_size, slot, bank, publish=True):
        """Posts a decode job of JOB_VARIANTS[variant]. bank is None when the packet is not yet complete."""
        self.tag += 1
        cands = JOB_VARIANTS[variant]
        if cands == "PBCH":
            job = PbchJob(self.tag, PBCH_FIRST, self.n_id_cell, self.ssb_index, 8, list_size, slot)
            label = f"PBCH 0x{self.tag:x} L={list_size}"
        else:
            job = PdcchJob(self.tag, RNTIS[:4], cands, list_size, slot, SCRAMBLE)
            label = f"PDCCH 0x{self.tag:x} variant {variant} L={list_size}"
        posted = await self.env.post_decode(job, None, self.config, label, publish=publish)
        posted.variant = (variant, list_size)
        if bank is not None:
            self.expect(posted, bank)
        return posted

    def expect(self, posted, bank):
        key = posted.variant
        if key not in self.outcomes:
            self.outcomes[key] = J.outcomes(posted.raw, posted.cand_raw, bank, self.config)
        posted.expected = J.decode_job(posted.raw, posted.cand_raw, bank, self.config, full=self.outcomes[key])

    async def post_uci(self, variant, publish=True):
        self.tag += 1
        a, e, n = UCI_VARIANTS[variant]
        return await self.env.post_uci(self.tag, random_payload(self.rng, a), e, n, publish=publish)


async def start_shared(dut, seed):
    env = RingsEnv(dut, seed=seed, memory="error")
    await env.start()
    # random read and write latency, so the gap between one job's end and the next job's start varies
    env.ram.set_delays(0.1, latency=6, seed=seed)
    await env.setup_rings(high_size=4, low_size=4)
    bench = SharedBench(env, np.random.default_rng(seed))
    return env, bench


async def wait_rings(env, timeout=60_000):
    for ring in (0, 1):
        await env.wait_consumer(ring, env.producer[ring], timeout=timeout, poll=16)


def gaps(env, decode, uci):
    """Which job ran first, and the cycles from its first result write to the other job's first read after its
    descriptor (the UCI payload, or the candidate list of a PDCCH job and the result write of a PBCH job)."""
    decode_fetch, uci_fetch = env.fetched(decode, decode.posted), env.fetched(uci, uci.posted)
    decode_end, uci_end = env.result_cycle(decode, decode.posted), env.result_cycle(uci, uci.posted)
    uci_start = env.first_read(uci.read_addr, 8, uci.posted)
    decode_start = env.first_read(decode.read_addr, 8, decode.posted) if decode.read_addr is not None else decode_end
    if None in (decode_fetch, uci_fetch, decode_end, uci_end, uci_start, decode_start):
        return None
    if decode_fetch < uci_fetch:
        return "decode first", uci_start - decode_end
    return "UCI first", decode_start - uci_end


OFFSETS = range(-300, 601, 15)


@cocotb.test()
async def shared_posting_sweep(dut):
    """A PDCCH or PBCH job and a UCI job per step, the UCI job posted from 300 cycles before to 600 cycles after
    the decode job. Every decode result and UCI packet against the model, and the packets against py3gpp."""
    env, bench = await start_shared(dut, 311)
    packet = bench.packet(7)
    await env.send(packet)
    bank = packet.bank()
    await env.enable()
    decodes, ucis, order = [], [], []
    for step, offset in enumerate(OFFSETS):
        variant = step % len(JOB_VARIANTS)
        decode = await bench.post_decode(variant, LIST_SIZES[step % 3], 7, bank, publish=False)
        uci = await bench.post_uci((step // len(JOB_VARIANTS) + step) % len(UCI_VARIANTS), publish=False)
        first, second = (1, 0) if offset < 0 else (0, 1)
        await env.publish_jobs(first)
        await ClockCycles(dut.clk, abs(offset) or 1)
        await env.publish_jobs(second)
        await wait_rings(env)
        decodes.append(decode)
        ucis.append(uci)
        order.append((offset, decode.label, uci.label, gaps(env, decode, uci)))
    await env.wait_idle()
    await env.wait_uci_sent()
    for offset, decode, uci, gap in order:
        cocotb.log.info(f"offset {offset:4d}: {decode}, {uci}: {gap}")
    first_after = sorted(g[1] for *_, g in order if g and g[0] == "decode first")
    cocotb.log.info(f"UCI payload reads after the decode result: {first_after[:8]} ... cycles")
    env.check_results(decodes + ucis)
    env.check_uci_stream(ucis)
    env.finish()


ROUNDS = range(0, 480, 12)


@cocotb.test()
async def shared_waiting_sweep(dut):
    """A decode job waits for its slot while UCI jobs run, and the slot completes from 0 to 468 cycles after the
    first UCI payload read, so the decode starts at each point of the UCI encodes. Every result and packet against
    the model."""
    env, bench = await start_shared(dut, 312)
    await env.enable()
    decodes, ucis = [], []
    for round_number, delay in enumerate(ROUNDS):
        slot = 100 + round_number
        packet = bench.packet(slot)
        await env.send_held(packet)
        decode = await bench.post_decode(round_number % len(JOB_VARIANTS), LIST_SIZES[round_number % 3], slot, None)
        await env.wait_status(REGS["STATUS_WAITING"])
        batch = [await bench.post_uci((round_number + k) % len(UCI_VARIANTS), publish=False) for k in range(3)]
        await env.publish_jobs(1)
        await env.wait_read(batch[0].read_addr, 8, after=batch[0].posted)
        await ClockCycles(dut.clk, delay or 1)
        await env.release_held()
        bench.expect(decode, packet.bank())
        await wait_rings(env)
        decodes.append(decode)
        ucis += batch
        cocotb.log.info(f"round {round_number}, slot complete {delay} cycles after the first UCI start: decode "
                        f"result at {env.result_cycle(decode, decode.posted)}, UCI payload reads "
                        f"{[env.first_read(u.read_addr, 8, u.posted) for u in batch]}")
    await env.wait_idle()
    await env.wait_uci_sent()
    env.check_results(decodes + ucis)
    env.check_uci_stream(ucis)
    env.finish()


ABORT_DELAYS = range(0, 160, 8)


@cocotb.test()
async def shared_abort_in_build(dut):
    """CTRL.ABORT from 0 to 152 cycles after a UCI payload read at N = 1024, so its construction may still run, then
    ENABLE at once with a decode job posted. Every decode result against the model, and the UCI job either ABORTED
    without a packet or OK with its packet."""
    env, bench = await start_shared(dut, 313)
    packet = bench.packet(9)
    await env.send(packet)
    bank = packet.bank()
    decodes, ucis = [], []
    for step, delay in enumerate(ABORT_DELAYS):
        uci = await bench.post_uci(1 if step % 2 else 3)
        decode = await bench.post_decode((0, 1, 4, 5)[step % 4], LIST_SIZES[step % 3], 9, bank, publish=False)
        await env.enable()
        await env.wait_read(uci.read_addr, 8, after=uci.posted)
        start = env.first_read(uci.read_addr, 8, uci.posted)
        await ClockCycles(dut.clk, delay or 1)
        await env.write("CTRL", REGS["CTRL_ABORT"] | REGS["CTRL_ENABLE"])
        for _ in range(400):
            if not await env.read("CTRL") & REGS["CTRL_ENABLE"]:
                break
        else:
            env.mismatches.append(f"abort {delay} cycles into {uci.label} never completed")
            break
        # the decode job is published only now, so the abort never meets it
        await env.publish_jobs(0)
        await env.enable()
        await wait_rings(env)
        got = J.unpack_result(env.read_result(uci.result_addr))
        if got["status"] == J.JOB_ABORTED:
            uci.expected = J.Result(tag=uci.expected.tag, status=J.JOB_ABORTED, mode=J.MODE_CODE_UCI)
        prepare = env.first_read(decode.read_addr, 8, decode.posted) if decode.read_addr is not None else None
        cocotb.log.info(f"abort {delay} cycles into {uci.label}: UCI status {got['status']}, decode descriptor "
                        f"read {env.fetched(decode, decode.posted) - start} and candidate read "
                        f"{None if prepare is None else prepare - start} cycles after the UCI payload read")
        decodes.append(decode)
        ucis.append(uci)
        await env.write("CTRL", 0)
    await env.wait_idle()
    await env.wait_uci_sent()
    env.check_results(decodes + ucis)
    env.check_uci_stream(ucis)
    env.finish()


DEADLINE_CANDS = [DCI_CANDS["punct512"], DCI_CANDS["rep64"], DCI_CANDS["punct512"], DCI_CANDS["al1"],
                  DCI_CANDS["punct512"]]
DEADLINE_BEATS = 20 * 108 // 8  # CCEs 0 to 19 hold every candidate above
DEADLINE_DELAYS = range(0, 1500, 53)


@cocotb.test()
async def shared_deadline_sweep(dut):
    """The slot tick that expires a running PDCCH job's bank from 0 to 1,484 cycles after STATUS shows it running,
    with a UCI job queued behind it, so the UCI construction starts while an abandoned prepare may still run. The stop
    point read back must be one the specification allows, and the rest of the record and every UCI packet must
    equal the model."""
    env, bench = await start_shared(dut, 314)
    await env.enable()
    decodes, ucis = [], []
    for step, delay in enumerate(DEADLINE_DELAYS):
        slot = 200 + step
        packet = bench.slot.packet(slot, beats=DEADLINE_BEATS)
        await env.send(packet)
        bank = packet.bank()
        bench.tag += 1
        job = PdcchJob(bench.tag, RNTIS[:4], DEADLINE_CANDS, LIST_SIZES[step % 3], slot, SCRAMBLE)
        decode = await env.post_decode(job, None, bench.config, f"PDCCH 0x{bench.tag:x} deadline {delay}")
        await env.wait_read(decode.read_addr, 8, after=decode.posted)
        # A tick before the job takes its bank would expire the bank, and the job would then wait for WAIT_TICKS more
        # ticks, which the sweep never sends, to end STALE_SLOT.
        await env.wait_status(REGS["STATUS_RUNNING"], poll=1)
        uci = await bench.post_uci(step % len(UCI_VARIANTS))
        await ClockCycles(dut.clk, delay or 1)
        await env.tick()
        await wait_rings(env)
        # every packet carries the same LLRs, so the outcomes depend on the list size only
        key = ("deadline", LIST_SIZES[step % 3])
        if key not in bench.outcomes:
            bench.outcomes[key] = J.outcomes(decode.raw, decode.cand_raw, bank, bench.config)
        full = bench.outcomes[key]
        got = env.read_result(decode.result_addr)
        stop = J.infer_stop(got)
        if not J.legal_stop(full, stop):
            env.mismatches.append(f"{decode.label}: stop {stop} is not one the specification allows")
        decode.expected = J.decode_job(decode.raw, decode.cand_raw, bank, bench.config, stop=stop, full=full)
        gap = env.first_read(uci.read_addr, 8, uci.posted) - env.result_cycle(decode, decode.posted)
        cocotb.log.info(f"{decode.label}: first skipped {stop.first_skipped}, aborted {stop.aborted}, UCI payload "
                        f"read {gap} cycles after the decode result")
        decodes.append(decode)
        ucis.append(uci)
    await env.wait_idle()
    await env.wait_uci_sent()
    env.check_results(decodes + ucis)
    env.check_uci_stream(ucis)
    env.finish()


# PYTEST

TESTS = ["writer_fairness_results", "writer_fairness_bound", "writer_fairness_malformed", "writer_fairness_stalled",
         "shared_posting_sweep", "shared_waiting_sweep", "shared_abort_in_build", "shared_deadline_sweep"]


@pytest.mark.top
@pytest.mark.parametrize("name", TESTS)
def test_top_fair(name):
    run_top("test_top_fair", name)
