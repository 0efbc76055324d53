import random

import cocotb
import numpy as np
import py3gpp
import pytest
from cocotb.triggers import ClockCycles

from kal_pytest import run_top
from kal_model import job as J
from kal_model.encoder import encode_uci
from kal_model.job import Candidate, PbchJob, PdcchJob
from kal_model.job_stim import SlotBuilder, random_payload
from kal_rings_env import RingsEnv, check_service_order, peer_uci_bits, rate_matching_class, uci_code_length
from kal_top_env import REGS, pause_pattern

RNTIS = (0x1234, 0xBEEF, 0x0001, 0x7FFF, 0x8000, 0x4A4A, 0x0F0F, 0xC3C3)
SCRAMBLE = ((41, 0x1234), (617, 0x0000), (3, 0x0005), (1007, 0xFFFF))
PACKET_CCES = 48
PACKET_BEATS = PACKET_CCES * 108 // 8

# UCI cases at N = 1024: (A, E, N field, rate matching, n_PC^wm)
UCI_N1024 = [
    (19, 1500, 1024, "repetition", 1),
    (12, 1100, 1024, "repetition", 1),
    (15, 600, 1024, "puncturing", 1),
    (17, 200, 1024, "puncturing", 0),
    (19, 40, 1024, "shortening", 0),
    (13, 30, 1024, "shortening", 0),
    (64, 8192, 0, "repetition", 0),
    (200, 1050, 0, "repetition", 0),
    (20, 1024, 1024, "repetition", 0),
    (1012, 1087, 0, "repetition", 0),
    (100, 900, 0, "puncturing", 0),
    (24, 100, 1024, "puncturing", 0),
    (340, 700, 0, "shortening", 0),
    (359, 800, 0, "shortening", 0),
]

# UCI limits: E at K + n_PC and at 8,192, N = 32 with 256 copies, A = 1,012, A = 359 and 360 around
# segmentation, and two blocks at E = 1,088, at E = 2 K_r and at the largest A and E
UCI_EDGES = [(12, 8192, 32), (12, 21, 32), (20, 31, 0), (1012, 1023, 0), (359, 8192, 0), (360, 1087, 0),
             (700, 711, 0), (19, 8192, 0), (360, 1088, 0), (1013, 1036, 0), (1706, 8192, 0)]
ONE_BLOCK_DRAWS = 14
TWO_BLOCK_DRAWS = 5

# STIMULUS


def pbch_block(rng, l_max=8):
    """PBCH coded bits from py3gpp nrBCH with the scrambling sequence of nrPBCHPRBS."""
    trblk = rng.integers(0, 2, 24)
    n_id_cell = int(rng.integers(0, 1008))
    ssb_index = int(rng.integers(0, l_max))
    coded = py3gpp.nrBCH(trblk, int(rng.integers(0, 1024)), 0, l_max, 0, n_id_cell).astype(np.int64)
    v = ssb_index & (3 if l_max == 4 else 7)
    sequence = py3gpp.nrPBCHPRBS(n_id_cell, v, 864).astype(np.int64)
    return coded, sequence, n_id_cell, ssb_index


def slot_with_jobs(rng, number, cands, pbch_first=40):
    """A 48-CCE packet with a DCI on each candidate and one PBCH block. Returns the packet and the PBCH fields."""
    slot = SlotBuilder(rng, cces=PACKET_CCES)
    for c, cand in enumerate(cands):
        slot.dci(cand, random_payload(rng, cand.a), RNTIS[c % 4], SCRAMBLE[cand.scramble], sigma=6.0)
    coded, sequence, n_id_cell, ssb_index = pbch_block(rng)
    slot.pbch(pbch_first, coded, n_id_cell, ssb_index, 8, sigma=6.0, sequence=sequence)
    return slot.packet(number, beats=PACKET_BEATS), (pbch_first, n_id_cell, ssb_index)


def slot_a_candidates():
    return [
        Candidate(0, 1, 20, 0, n=64),  # repetition at N=64
        Candidate(2, 1, 40, 1, n=128),
        Candidate(4, 0, 12, 2, n=64),  # AL1
        Candidate(8, 2, 30, 3, e=200, n=128),
        Candidate(12, 1, 24, 0, e=120, n=128),  # puncturing
        Candidate(16, 0, 40, 1, e=80, n=128),  # shortening
        Candidate(20, 3, 60, 2, n=128),
        Candidate(28, 2, 16, 3, n=64),
    ]


async def start_env(dut, seed, high_size=4, low_size=4):
    env = RingsEnv(dut, seed=seed)
    await env.start()
    await env.setup_rings(high_size=high_size, low_size=low_size)
    return env


def consumer_pause(env, busy, seed):
    env.uci.set_pause_generator(pause_pattern(random.Random(seed), busy))


def stall_consumer(env):
    env.uci.set_pause_generator(None)
    env.uci.pause = True


async def wait_ring(env, ring, value, label, timeout=60_000):
    try:
        await env.wait_consumer(ring, value % (1 << env.ring_size[ring]), timeout=timeout, poll=32)
    except AssertionError as error:
        env.mismatches.append(f"{label}: {error}")
        env.finish()


def not_fetched(env, job, label):
    if env.fetched(job) is not None:
        env.mismatches.append(f"{label}: {job.label} descriptor read at cycle {env.fetched(job)}")


# PRIORITY OF THE RINGS


async def mixed_run(dut):
    """Twelve UCI jobs, two of them with two code blocks, interleaved with PDCCH and PBCH jobs: the low ring busy
    while high-ring jobs arrive, the high ring busy while low-ring jobs arrive, and a decode job waiting for its bank
    while UCI jobs run.

    Returns the environment, every job in ring order, and the problems of the service order split into the
    priority rule and the rest.
    """
    env = await start_env(dut, seed=201)
    rng = np.random.default_rng(201)
    config = J.Config()
    cands = slot_a_candidates()
    packet_a, (pbch_first, n_id_cell, ssb_index) = slot_with_jobs(rng, 40, cands)
    packet_b, _ = slot_with_jobs(rng, 41, cands)
    bank_a, bank_b = packet_a.bank(), packet_b.bank()

    def pdcch(tag, chosen, list_size, slot=40, rntis=RNTIS[:4]):
        return PdcchJob(tag, rntis, chosen, list_size, slot, SCRAMBLE)

    # low ring busy: a UCI packet stalled on the port, then high-ring jobs arrive
    stall_consumer(env)
    uci = [await env.post_uci(0x100, random_payload(rng, 30), 400),
           await env.post_uci(0x101, random_payload(rng, 15), 250),
           await env.post_uci(0x102, random_payload(rng, 100), 600)]
    await env.enable()
    await wait_ring(env, 1, 1, "first UCI job")
    if not await env.read("STATUS") & REGS["STATUS_UCI_ACTIVE"]:
        env.mismatches.append("scenario: no UCI packet held on the stalled port")
    await env.send(packet_a)
    ready_a = env.cycle
    high = [await env.post_decode(pdcch(0x200, cands[:3], 4), bank_a, config, "PDCCH 0x200"),
            await env.post_decode(PbchJob(0x201, pbch_first, n_id_cell, ssb_index, 8, 2, 40), bank_a, config,
                                  "PBCH 0x201"),
            await env.post_decode(pdcch(0x202, cands[3:5], 8), bank_a, config, "PDCCH 0x202")]
    for job in high:
        job.ready = ready_a
    await wait_ring(env, 0, 3, "high-ring jobs behind a stalled UCI packet")
    if await env.consumer(1) != 1:
        env.mismatches.append("a UCI job retired while the previous packet was held")
    if env.uci_beats:
        env.mismatches.append("beats left a stalled port")
    not_fetched(env, uci[1], "rule 3 with the previous packet held")
    consumer_pause(env, 0.3, 2011)
    await wait_ring(env, 1, 3, "UCI jobs after the release")

    # high ring busy: a long PDCCH job runs while UCI and further decode jobs arrive
    long_job = await env.post_decode(pdcch(0x203, cands, 8, rntis=RNTIS), bank_a, config, "PDCCH 0x203 long")
    long_job.ready = ready_a
    await env.wait_read(long_job.read_addr, 8, after=long_job.posted)
    uci += [await env.post_uci(0x103, random_payload(rng, 40), 300),
            await env.post_uci(0x104, random_payload(rng, 11), 100, label="UCI 0x104 malformed A=11"),
            await env.post_uci(0x105, random_payload(rng, 19), 64),
            await env.post_uci(0x106, random_payload(rng, 700), 1500)]
    behind = [await env.post_decode(PbchJob(0x204, pbch_first, n_id_cell, ssb_index, 8, 4, 40), bank_a, config,
                                    "PBCH 0x204"),
              await env.post_decode(pdcch(0x205, cands[5:7], 2), bank_a, config, "PDCCH 0x205")]
    for job in behind:
        job.ready = ready_a
    posts_done = env.cycle
    await wait_ring(env, 0, 6, "decode jobs posted behind a running job")
    await wait_ring(env, 1, 7, "UCI jobs posted while the high ring was busy")
    long_end = env.result_cycle(long_job, long_job.posted)
    if long_end is None or long_end <= posts_done:
        env.mismatches.append(f"scenario: the long PDCCH job ended at {long_end}, before the posts at {posts_done}")
    high += [long_job] + behind

    # a decode job waits for its bank without holding the engine
    empty = await env.post_decode(pdcch(0x206, [], 8, slot=99), None, config, "PDCCH 0x206 no candidates")
    waiting = await env.post_decode(pdcch(0x207, cands[:4], 4, slot=41), None, config, "PDCCH 0x207 slot 41")
    after = await env.post_decode(PbchJob(0x208, pbch_first, n_id_cell, ssb_index, 8, 2, 40), bank_a, config,
                                  "PBCH 0x208 behind the waiting job")
    after.ready = ready_a
    high += [empty, waiting, after]
    await env.wait_status(REGS["STATUS_WAITING"])
    uci += [await env.post_uci(0x107, random_payload(rng, 12), 40),
            await env.post_uci(0x108, random_payload(rng, 64), 2000),
            await env.post_uci(0x109, random_payload(rng, 25), 128)]
    await wait_ring(env, 1, 10, "UCI jobs while a decode job waits for its bank")
    status = await env.read("STATUS")
    if not status & REGS["STATUS_WAITING"]:
        env.mismatches.append(f"STATUS 0x{status:x} without WAITING while the slot 41 job waits")
    if await env.consumer(0) != 7:
        env.mismatches.append(f"HIGH_CONSUMER {await env.consumer(0)} while the slot 41 job waits, expected 7")
    not_fetched(env, after, "at most one waiting job")

    # slot 41 completes while a UCI job holds the engine, then the waiting job goes first
    await env.send_held(packet_b)
    bank_state = (await env.read("BANK1_STATUS")) >> 16 & 3
    if bank_state != J.FILLING:
        env.mismatches.append(f"scenario: bank 1 in state {bank_state} with the slot 41 packet held before tlast")
    uci += [await env.post_uci(0x10A, random_payload(rng, 300), 1080),
            await env.post_uci(0x10B, random_payload(rng, 1013), 1100, 1024)]
    await env.wait_read(uci[-2].read_addr, 8, after=uci[-2].posted)
    await env.release_held()
    env.bank_ready([waiting], bank_b)
    encoding_end = env.result_cycle(uci[-2], uci[-2].posted)
    if encoding_end is not None and encoding_end < env.held_done:
        env.mismatches.append(f"scenario: UCI 0x10A was buffered at {encoding_end}, before slot 41 completed at "
                              f"{env.held_done}")
    await wait_ring(env, 0, 9, "decode jobs after slot 41")
    await wait_ring(env, 1, 12, "last UCI jobs")
    await env.wait_idle()
    await env.wait_uci_sent()

    order, priority, problems = check_service_order(env, high + uci)
    cocotb.log.info("service order: " + ", ".join(job.label.split()[1] for job in order))
    for job in order:
        cocotb.log.info(f"{job.label}: posted {job.posted} eligible {getattr(job, 'eligible_cycle', None)} "
                        f"fetched {job.fetch} started {job.start} result {job.result}")
    return env, high, uci, priority, problems


@cocotb.test()
async def rings_mixed(dut):
    """Every result of the mixed run against the model, every UCI bit against the model and py3gpp, ring order,
    the UCI packet rule and the waiting-job exception."""
    env, _, uci, _, problems = await mixed_run(dut)
    env.mismatches += problems
    env.check_results()
    env.check_uci_stream(uci)
    env.finish()


@cocotb.test()
async def rings_priority(dut):
    """The same run: PBCH and PDCCH above UCI at every job boundary."""
    env, _, _, priority, _ = await mixed_run(dut)
    env.mismatches += priority
    env.finish()


# UCI CODED BITS


def two_block_cases(draw, count):
    """Random two-block jobs over A from 360 to 1,706 and E up to 8,192, some with an explicit N, then one that
    fails each two-block check."""
    cases = []
    while len(cases) < count:
        a = draw.randint(360, 1706)
        k_r = (a + 1) // 2 + 11
        low = max(2 * k_r, 1088 if a < 1013 else 0)
        e = draw.randint(low, draw.choice([low + 64, 2 * low, 3 * low, 8192]))
        n = 0 if draw.random() < 0.6 else draw.choice([n for n in (256, 512, 1024) if n >= k_r])
        cases.append((a, e, n))
    a = draw.randint(1013, 1706)
    k_r = (a + 1) // 2 + 11
    cases.append((a, draw.randint(12, 2 * k_r - 1), 0))  # E below 2 K_r
    a = draw.randint(600, 1706)
    cases.append((a, draw.randint(1088, 8192), 256))  # N below K_r
    cases.append((draw.randint(360, 1706), draw.randint(8193, 0xFFFF), 0))
    return cases


def uci_cases():
    """The N = 1024 matrix, the limits, random sizes of one and two code blocks, then jobs that send no packet."""
    cases = [(a, e, n) for a, e, n, _, _ in UCI_N1024] + UCI_EDGES
    draw = random.Random(2021)
    while len(cases) < len(UCI_N1024) + len(UCI_EDGES) + ONE_BLOCK_DRAWS:
        a = draw.choice([draw.randint(12, 19), draw.randint(20, 359), draw.randint(360, 1012)])
        k, n_pc = (a + 6, 3) if a <= 19 else (a + 11, 0)
        high = 1087 if a >= 360 else 8192
        if k + n_pc > high:
            continue
        e = draw.randint(k + n_pc, min(high, 3 * (k + n_pc) + 64))
        n = 0 if draw.random() < 0.6 else draw.choice([n for n in (32, 64, 128, 256, 512, 1024) if n >= k + n_pc])
        cases.append((a, e, n))
    two_blocks = two_block_cases(random.Random(2024), TWO_BLOCK_DRAWS)
    cases += two_blocks[:TWO_BLOCK_DRAWS]
    cases += [(11, 100, 0), (30, 40, 0), (20, 100, 48), (40, 100, 32)] + two_blocks[TWO_BLOCK_DRAWS:]
    return cases


def test_uci_peer_matrix():
    """The case table reaches what it claims at N = 1024, and the model equals the py3gpp chain on every case."""
    rng = np.random.default_rng(202)
    for a, e, n, mode, wm in UCI_N1024:
        k = a + (6 if a <= 19 else 11)
        assert uci_code_length(a, e, n) == 1024, (a, e, n)
        assert rate_matching_class(k, e, 1024) == mode, (a, e, n)
        assert (1 if a <= 19 and e - k + 3 > 192 else 0) == wm, (a, e, n)
    modes = {(a <= 19, mode) for a, _, _, mode, _ in UCI_N1024}
    assert len(modes) == 6, modes
    for a, e, n in uci_cases():
        d = {"mode": J.MODE_CODE_UCI, "a": a, "e": e, "n": n}
        if J.job_check(d, 1) != J.JOB_OK:
            continue
        payload = random_payload(rng, a)
        code, bits = encode_uci(payload, e, n or None)
        want, length, _ = peer_uci_bits(payload, e, n)
        assert code.n == length, (a, e, n)
        assert np.array_equal(bits, want), (a, e, n)


@cocotb.test()
async def uci_coded_bits(dut):
    """Every coded bit on m_axis_uci against the model and the py3gpp chain: N = 1024 with CRC-6 and PC bits and
    with CRC-11 in each rate-matching class, random sizes, and jobs that send no packet, under random stalls."""
    env = await start_env(dut, seed=202, low_size=3)
    rng = np.random.default_rng(202)
    env.set_backpressure(0.3)
    consumer_pause(env, 0.5, 2022)
    await env.enable()
    uci = []
    cases = uci_cases()
    order = list(range(len(cases)))
    random.Random(2023).shuffle(order)
    for count, c in enumerate(order):
        a, e, n = cases[c]
        uci.append(await env.post_uci(0x300 + c, random_payload(rng, a), e, n))
        # eight entries, so the indices wrap several times
        if count % 7 == 6:
            await wait_ring(env, 1, len(uci), "UCI jobs", timeout=100_000)
    await wait_ring(env, 1, len(uci), "UCI jobs", timeout=100_000)
    await env.wait_idle()
    await env.wait_uci_sent()
    env.check_results()
    env.check_uci_stream(uci)
    sent = sum(job.expected.status == J.JOB_OK for job in uci)
    cocotb.log.info(f"{len(uci)} UCI jobs, {sent} packets, {sum(len(p) for p in env.uci_packets)} beats, "
                    f"{env.cycle} cycles")
    env.finish()


# ABORT


@cocotb.test()
async def abort_streaming_uci(dut):
    """CTRL.ABORT while a UCI packet streams and a decode job waits for its bank, then an abort in UCI encoding."""
    env = await start_env(dut, seed=203)
    rng = np.random.default_rng(203)
    config = J.Config()
    await env.write("IRQ_ENABLE", REGS["IRQ_ALL"])
    cands = slot_a_candidates()[:3]
    packet, _ = slot_with_jobs(rng, 50, cands)

    consumer_pause(env, 0.7, 2031)
    streaming = await env.post_uci(0x400, random_payload(rng, 64), 8192)
    queued = await env.post_uci(0x401, random_payload(rng, 30), 500)
    await env.enable()
    await env.wait_read(streaming.read_addr, 8, after=streaming.posted)
    waiting = await env.post_decode(PdcchJob(0x402, RNTIS[:2], cands, 4, 50, SCRAMBLE), None, config,
                                    "PDCCH 0x402 waiting")
    await env.wait_status(REGS["STATUS_WAITING"])
    while not env.open_packet:
        await ClockCycles(dut.clk, 4)
    if env.uci_packets:
        env.mismatches.append("scenario: the UCI packet ended before the abort")
    not_fetched(env, queued, "UCI job behind a streaming packet")

    # abort
    await env.write("CTRL", REGS["CTRL_ABORT"] | REGS["CTRL_ENABLE"])
    abort_cycle = env.cycle
    beats_at_abort = len(env.open_packet)
    complete = None
    for _ in range(500):
        ctrl = await env.read("CTRL")
        status = await env.read("STATUS")
        if status & REGS["STATUS_ABORTING"] and not ctrl & REGS["CTRL_ENABLE"]:
            env.mismatches.append(f"ENABLE read 0 at cycle {env.cycle} before the abort completed")
        if not ctrl & REGS["CTRL_ENABLE"]:
            complete = env.cycle
            break
    assert complete is not None, "the abort never completed"
    status = await env.read("STATUS")
    if status & REGS["STATUS_ABORTING"]:
        env.mismatches.append(f"STATUS 0x{status:x} with ABORTING after ENABLE cleared")
    if not env.uci_packets and not status & REGS["STATUS_UCI_ACTIVE"]:
        env.mismatches.append(f"STATUS 0x{status:x} without UCI_ACTIVE while the packet still streams")
    irq = await env.read("IRQ_STATUS")
    for name in ("IRQ_ABORT_DONE", "IRQ_DONE_HIGH", "IRQ_DONE_LOW"):
        if not irq & REGS[name]:
            env.mismatches.append(f"IRQ_STATUS 0x{irq:x} without {name[4:]} after the abort")

    waiting.expected = J.all_skipped(waiting.raw, J.JOB_ABORTED)
    for _ in range(2000):
        if env.uci_packets:
            break
        await ClockCycles(dut.clk, 8)
    await ClockCycles(dut.clk, 200)
    cocotb.log.info(f"abort at {abort_cycle} with {beats_at_abort} of 256 beats sent, complete at {complete}, "
                    f"packet ended at {env.uci_packets[0][-1][0] if env.uci_packets else None}")
    if env.fetched(queued) is not None:
        env.mismatches.append(f"UCI 0x401 fetched at {env.fetched(queued)} while ENABLE was 0")
    status = await env.read("STATUS")
    if status & (REGS["STATUS_UCI_ACTIVE"] | REGS["STATUS_BUSY"] | REGS["STATUS_WAITING"]):
        env.mismatches.append(f"STATUS 0x{status:x} after the abort and the packet")
    for ring, want in ((0, 1), (1, 1)):
        if await env.consumer(ring) != want:
            env.mismatches.append(f"ring {ring} CONSUMER {await env.consumer(ring)} after the abort, expected {want}")
    env.check_results([streaming, waiting])
    env.check_uci_stream([streaming])

    # the queued UCI job and the decode job run once ENABLE is set again
    await env.send(packet)
    rerun = await env.post_decode(PdcchJob(0x403, RNTIS[:2], cands, 4, 50, SCRAMBLE), packet.bank(), config,
                                  "PDCCH 0x403 after the abort")
    await env.enable()
    await wait_ring(env, 1, 2, "UCI job left in the ring")
    await wait_ring(env, 0, 2, "decode job after the abort")

    # abort during encoding: either ABORTED with no packet, or OK with its whole packet if it was buffered first
    consumer_pause(env, 0.0, 2032)
    encoding = await env.post_uci(0x404, random_payload(rng, 300), 1080)
    await env.wait_read(encoding.read_addr, 8, after=encoding.posted)
    await env.write("CTRL", REGS["CTRL_ABORT"] | REGS["CTRL_ENABLE"])
    for _ in range(500):
        if not await env.read("CTRL") & REGS["CTRL_ENABLE"]:
            break
    else:
        env.mismatches.append("the second abort never completed")
    await ClockCycles(dut.clk, 400)
    got = J.unpack_result(env.read_result(encoding.result_addr))
    if got["status"] == J.JOB_ABORTED:
        encoding.expected = J.Result(tag=0x404, status=J.JOB_ABORTED, mode=J.MODE_CODE_UCI)
    cocotb.log.info(f"abort in encoding: job status {got['status']}")
    env.check_results([queued, rerun, encoding])
    env.check_uci_stream([streaming, queued, encoding])
    env.finish()


# PYTEST


TESTS = ["rings_mixed", "rings_priority", "uci_coded_bits", "abort_streaming_uci"]


@pytest.mark.top
@pytest.mark.parametrize("name", TESTS)
def test_top_rings(name):
    run_top("test_top_rings", name)
