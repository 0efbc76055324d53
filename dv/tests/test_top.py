import random
from collections import Counter
from pathlib import Path

import cocotb
import numpy as np
import py3gpp
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import kal_model as km
import kal_sim
from kal_pytest import run_top
from kal_model import job as J
from kal_model.construction import MODE_PDCCH, build_code, select_log2_n
from kal_model.encoder import encode_dci
from kal_model.frontend import CCE_LLRS, gold_sequence, pdcch_c_init
from kal_model.job import ATT, Candidate, PbchJob, PdcchJob, UciJob
from kal_model.job_stim import SlotBuilder, random_payload
from kal_top_env import REGS, TopEnv

RNTIS = (0x1234, 0xBEEF, 0x0001, 0x7FFF, 0x8000, 0x4A4A, 0x0F0F, 0xC3C3)
SCRAMBLE = ((41, 0x1234), (617, 0x0000), (3, 0x0005), (1007, 0xFFFF))
FIGURES = Path(kal_sim.REPO) / "build" / "top" / "figures.txt"
LATENCY_LIMIT = 1200
NOISE_LIMIT = 600
CAPACITY_LIMIT = 67_200
RANDOM_ATTEMPTS = 300
ATT_NAMES = {value: name for name, value in ATT.items()}
CAND_ADDR_MASK = 0xFF_FFFF_FFF8  # address bits that a descriptor's list address keeps

# STIMULUS


def address_field(env, address):
    """Result or list address with junk in the ignored bits 63:40 and 2:0."""
    return address | env.rng.randrange(1 << 24) << 40 | env.rng.randrange(8)


def junk(env, size=J.DESC_BYTES):
    return bytes(env.rng.randrange(256) for _ in range(size))


class Scoreboard:
    """Expected result per result address, checked once every job has retired."""

    def __init__(self, env):
        self.env = env
        self.expected = []

    def add(self, address, result, label):
        self.expected.append((address, result, label))

    def check(self):
        for address, result, label in self.expected:
            self.env.check(result, address, label)
        self.expected = []


async def post_pdcch(env, board, job, bank, config, label, ring=0, reserved_junk=True, stop=None):
    result_addr = env.result_slot(max(1, len(job.cands)))
    cand_raw = job.pack_candidates([env.rng.randrange(1 << 16) for _ in job.cands] if reserved_junk else None)
    cand_addr = env.place(cand_raw) if cand_raw else env.alloc(8)
    job.result_addr = address_field(env, result_addr)
    job.cand_addr = address_field(env, cand_addr)
    raw = job.pack(junk(env) if reserved_junk else None)
    d = J.parse_descriptor(raw)
    if J.job_check(d, ring) != J.JOB_OK or d["mode"] == J.MODE_CODE_PDCCH and d["cand_count"] == 0:
        expected = J.empty_job(raw, ring)
    else:
        expected = J.decode_job(raw, cand_raw, bank, config, stop=stop, ring=ring)
    board.add(result_addr, expected, label)
    await env.post(ring, raw)
    return raw, cand_raw, result_addr


async def post_pbch(env, board, job, bank, config, label):
    result_addr = env.result_slot(1)
    job.result_addr = address_field(env, result_addr)
    raw = job.pack(junk(env))
    d = J.parse_descriptor(raw)
    expected = J.decode_job(raw, b"", bank, config) if J.job_check(d, 0) == J.JOB_OK else J.empty_job(raw, 0)
    board.add(result_addr, expected, label)
    await env.post(0, raw)
    return raw, expected, result_addr


def place_dcis(rng, slot, cands, rnti_values, sigma=0.0, skip=()):
    """Places a DCI for every candidate not in skip. Returns the payloads."""
    payloads = {}
    for c, cand in enumerate(cands):
        if c in skip:
            continue
        payloads[c] = random_payload(rng, cand.a)
        slot.dci(cand, payloads[c], rnti_values[c], SCRAMBLE[cand.scramble & 3], sigma=sigma)
    return payloads


def record_figure(text):
    FIGURES.parent.mkdir(parents=True, exist_ok=True)
    with open(FIGURES, "a") as handle:
        handle.write(text + "\n")
    cocotb.log.info(text)


async def start_env(dut, seed, backpressure=0.0, **kwargs):
    env = TopEnv(dut, seed=seed, backpressure=backpressure, **kwargs)
    await env.start()
    await env.setup_rings(high_size=5, low_size=3)
    return env


def expected_uci_frame(words):
    """Bytes and per-byte tkeep of an m_axis_uci packet from the model's beats (word, keep mask)."""
    data = b"".join(word.to_bytes(4, "little") for word, _ in words)
    keep = [(mask >> i) & 1 for _, mask in words for i in range(4)]
    return data, keep


def check_uci_frame(frame, words, label):
    """One m_axis_uci packet against the model's beats (word, keep mask), data and keep."""
    want, want_keep = expected_uci_frame(words)
    got = bytes(frame.tdata)
    assert got == want, f"{label}: packet differs, expected {want.hex()} got {got.hex()}"
    assert list(frame.tkeep) == want_keep, f"{label}: tkeep differs, expected {want_keep} got {list(frame.tkeep)}"


async def post_uci(env, board, rng, tag, a, e, label):
    """Posts a UCI job with a random payload. Returns the model's coded bits."""
    payload = random_payload(rng, a)
    uci = UciJob(tag, payload, e=e)
    uci.payload_addr = address_field(env, env.place(uci.pack_payload()))
    result_addr = env.result_slot(0)
    uci.result_addr = address_field(env, result_addr)
    raw = uci.pack(junk(env))
    expected, bits = J.uci_job(raw, uci.pack_payload())
    board.add(result_addr, expected, label)
    await env.post(1, raw)
    return bits


async def run_and_check(env, board, high_jobs, low_jobs=0, timeout=600_000):
    await env.enable()
    await env.wait_consumer(0, high_jobs % (1 << env.ring_size[0]), timeout=timeout)
    if low_jobs:
        await env.wait_consumer(1, low_jobs % (1 << env.ring_size[1]), timeout=timeout)
    await env.wait_idle()
    board.check()


# PDCCH BLIND SEARCH


def mix_candidates():
    """Candidates over every rate-matching class, AL 1 to 16, selected N 128 to 512 and explicit N down to 32."""
    return [
        Candidate(0, 0, 12, 0),  # AL1, N=128, puncturing
        Candidate(2, 1, 40, 1),  # AL2, N=256, puncturing
        Candidate(4, 2, 60, 2),  # AL4, N=512, puncturing
        Candidate(8, 3, 40, 3),  # AL8, N=512, repetition
        Candidate(16, 4, 140, 0),  # AL16, K=164, repetition
        Candidate(32, 1, 60, 1, e=180),  # shortening at N=256
        Candidate(34, 0, 6, 2, n=32),  # explicit N=32, repetition
        Candidate(35, 0, 20, 3, e=100, n=64),  # explicit N=64
        Candidate(36, 0, 20, 0, e=100, n=128),  # explicit N=128, shortening
        Candidate(40, 2, 30, 1, e=300),  # explicit E, puncturing at N=512
        Candidate(48, 3, 40, 2),  # quarter of the CCEs erased
        Candidate(64, 4, 100, 3),  # AL16, quarter of the CCEs erased
        Candidate(80, 3, 40, 0),  # noise only
        Candidate(88, 2, 40, 1),  # DCI with an RNTI not in the list
        Candidate(96, 0, 40, 2),  # ALL_ZERO
        Candidate(97, 0, 20, 3),  # ERASED by the nonzero count
    ]


def mix_slot(rng, sigma):
    slot = SlotBuilder(rng)
    cands = mix_candidates()
    rnti_values = [RNTIS[c % 8] for c in range(len(cands))]
    rnti_values[13] = 0x5555
    payloads = place_dcis(rng, slot, cands, rnti_values, sigma=sigma, skip=(12, 14, 15))
    slot.zero(48, 2)
    for cce in (64, 69, 74, 79):
        slot.zero(cce)
    slot.zero(96)
    slot.zero(97)
    sparse = np.zeros(CCE_LLRS, dtype=np.int64)
    sparse[::11] = 20
    slot.place(97, sparse)
    return slot, cands, rnti_values, payloads


def malformed_candidates():
    return [
        Candidate(0, 3, 0),  # A = 0
        Candidate(0, 3, 141),  # A above 140
        Candidate(0, 3, 40, e=63),  # E below K
        Candidate(0, 1, 40, e=217),  # E above 108 AL
        Candidate(0, 3, 40, n=48),  # N not a power of two
        Candidate(0, 3, 40, n=1024),  # N above 512
        Candidate(0, 3, 100, n=64),  # N below K
        Candidate(0, 3, 40, n=16),  # N below 32
        Candidate(120, 4, 40),  # past CCE 128
        Candidate(127, 0, 40),  # last CCE, well formed
        Candidate(8, 3, 40, 3),  # well formed between malformed ones
    ]


def malformed_jobs(env):
    base = dict(tag=0, rntis=RNTIS[:2], cands=[Candidate(8, 3, 40)], slot=1, scramble=SCRAMBLE)
    jobs = [
        PdcchJob(**{**base, "tag": 0x7001}, mode=7),
        PdcchJob(**{**base, "tag": 0x7002}, mode=0),
        PdcchJob(**{**base, "tag": 0x7003}, list_code=0),
        PdcchJob(**{**base, "tag": 0x7004}, rnti_count=0),
        PdcchJob(**{**base, "tag": 0x7005}, rnti_count=9),
        PdcchJob(**{**base, "tag": 0x7006}, cand_count=49),
        PdcchJob(**{**base, "tag": 0x7007, "cands": []}),
        PdcchJob(**{**base, "tag": 0x7008}, mode=J.MODE_CODE_UCI),
    ]
    pbch = [
        PbchJob(tag=0x7101, first_cce=121, n_id_cell=5, slot=1),
        PbchJob(tag=0x7102, first_cce=0, n_id_cell=5, l_max=16, slot=1),
        PbchJob(tag=0x7103, first_cce=0, n_id_cell=1008, slot=1),
        PbchJob(tag=0x7104, first_cce=0, n_id_cell=5, slot=1, list_code=0),
    ]
    return jobs, pbch


@cocotb.test()
async def pdcch_mix(dut):
    """Covers: Acceptance (bit-exact PDCCH over every mode and list size), requirement 4, R10, R13."""
    env = await start_env(dut, seed=11)
    rng = np.random.default_rng(11)
    board = Scoreboard(env)
    config = J.Config()

    slot, cands, rnti_values, _ = mix_slot(rng, sigma=10.0)
    packet = slot.packet(1)
    await env.send(packet)
    bank = packet.bank()

    posted = 0
    await post_pdcch(env, board, PdcchJob(0x1001, RNTIS, cands, 8, 1, SCRAMBLE), bank, config, "mix L8 8 RNTIs")
    posted += 1
    for list_size, tag in ((4, 0x1002), (2, 0x1003)):
        for r in (0, 5):
            one = [c for i, c in enumerate(cands) if rnti_values[i] == RNTIS[r]] + cands[12:13]
            await post_pdcch(env, board, PdcchJob(tag + 0x10 * r, (RNTIS[r],), one, list_size, 1, SCRAMBLE), bank,
                             config, f"L{list_size} RNTI {r}")
            posted += 1
    noisy, _, _, _ = mix_slot(np.random.default_rng(12), sigma=20.0)
    await post_pdcch(env, board, PdcchJob(0x1004, RNTIS, malformed_candidates(), 8, 1, SCRAMBLE), bank, config,
                     "attempt-level malformed")
    posted += 1
    jobs, pbch = malformed_jobs(env)
    for job in jobs:
        await post_pdcch(env, board, job, bank, config, f"job-level 0x{job.tag:x}")
        posted += 1
    for job in pbch:
        await post_pbch(env, board, job, bank, config, f"job-level PBCH 0x{job.tag:x}")
        posted += 1
    await run_and_check(env, board, posted)

    # PDCCH in the low ring and a short packet
    await post_pdcch(env, board, PdcchJob(0x1101, RNTIS[:1], cands[:2], 8, 1, SCRAMBLE), bank, config,
                     "PDCCH in the low ring", ring=1)
    short = SlotBuilder(rng)
    short_cands = [Candidate(36, 1, 40, 0), Candidate(38, 1, 40, 1), Candidate(39, 0, 12, 2), Candidate(40, 0, 12, 3)]
    place_dcis(rng, short, short_cands[:3], [RNTIS[0]] * 3)
    short_packet = short.packet(2, beats=540)
    await env.send(short_packet)
    await post_pdcch(env, board, PdcchJob(0x1102, RNTIS, short_cands, 8, 2, SCRAMBLE), short_packet.bank(), config,
                     "short packet")
    noisy_packet = noisy.packet(3)
    await env.send(noisy_packet)
    await env.configure(metric_thr=900, norm_target=12, shadow_margin=0)
    await post_pdcch(env, board, PdcchJob(0x1103, RNTIS, mix_candidates(), 8, 3, SCRAMBLE), noisy_packet.bank(),
                     J.Config(metric_thr=900, erase_thr=1, norm_target=12, shadow_margin=0), "noisy slot",
                     reserved_junk=False)
    await run_and_check(env, board, posted + 2, low_jobs=1)
    env.finish()


@cocotb.test()
async def pdcch_random(dut):
    """Covers: Acceptance (bit-exact on fixed seeds, several hundred attempts), R13."""
    env = await start_env(dut, seed=21)
    rng = np.random.default_rng(21)
    board = Scoreboard(env)
    config = J.Config()
    posted = 0
    attempts = 0
    slot_number = 0
    while attempts < RANDOM_ATTEMPTS:
        slot = SlotBuilder(rng)
        cands = []
        rnti_values = []
        cce = 0
        while cce < 128:
            al_code = int(rng.integers(0, 5))
            al = 1 << al_code
            cce = (cce + al - 1) // al * al
            if cce + al > 128:
                break
            a = int(rng.integers(1, 141)) if al > 1 else int(rng.integers(1, 85))
            k = a + 24
            e = 0 if rng.random() < 0.5 else int(rng.integers(k, CCE_LLRS * al + 1))
            cands.append(Candidate(cce, al_code, a, int(rng.integers(0, 4)), e=e))
            rnti_values.append(RNTIS[int(rng.integers(0, 8))])
            cce += al
        present = [c for c in range(len(cands)) if rng.random() < 0.7]
        place_dcis(rng, slot, cands, rnti_values, sigma=float(rng.choice([0.0, 8.0, 16.0])),
                   skip=[c for c in range(len(cands)) if c not in present])
        for cce in rng.choice(128, 8, replace=False):
            slot.zero(int(cce))
        packet = slot.packet(10 + slot_number)
        await env.send(packet)
        bank = packet.bank()
        order = rng.permutation(len(cands))[:40]
        for part in range(0, len(order), 20):
            chosen = [cands[i] for i in order[part:part + 20]]
            list_size = int(rng.choice([2, 4, 8]))
            count = int(rng.choice([1, 8]))
            await post_pdcch(env, board, PdcchJob(0x2000 + posted, RNTIS[:count], chosen, list_size,
                                                  10 + slot_number, SCRAMBLE), bank, config, f"random job {posted}")
            posted += 1
            attempts += len(chosen)
        await run_and_check(env, board, posted)
        slot_number += 1
    cocotb.log.info(f"pdcch_random: {attempts} attempts in {posted} jobs over {slot_number} slots")
    env.finish()


@cocotb.test()
async def k_above_resolved_e(dut):
    """Covers: requirement 4 (an AL1 candidate with A=100 has K=124 above its resolved E=108 and is MALFORMED),
    after 16 other candidates and alone."""
    env = await start_env(dut, seed=13)
    rng = np.random.default_rng(11)
    board = Scoreboard(env)
    slot, cands, _, _ = mix_slot(rng, sigma=10.0)
    packet = slot.packet(1)
    await env.send(packet)
    cands = cands + [Candidate(98, 0, 100, 0)]
    await post_pdcch(env, board, PdcchJob(0x1401, RNTIS, cands, 8, 1, SCRAMBLE), packet.bank(), J.Config(),
                     "K above E after 16 candidates")
    await post_pdcch(env, board, PdcchJob(0x1402, RNTIS, [Candidate(98, 0, 100, 0)], 8, 1, SCRAMBLE), packet.bank(),
                     J.Config(), "K above E alone")
    await run_and_check(env, board, 2, timeout=100_000)
    env.finish()


@cocotb.test()
async def attempt_malformed_al_code(dut):
    """Covers: requirement 4 (attempt-level MALFORMED for AL_CODE 5 to 7, the queue continues)."""
    env = await start_env(dut, seed=15)
    rng = np.random.default_rng(15)
    board = Scoreboard(env)
    slot = SlotBuilder(rng)
    good = Candidate(8, 3, 40, 3)
    place_dcis(rng, slot, [good], [RNTIS[0]])
    packet = slot.packet(4)
    await env.send(packet)
    cands = [good, Candidate(0, 5, 40), Candidate(0, 6, 40), Candidate(0, 7, 12), good]
    await post_pdcch(env, board, PdcchJob(0x1501, RNTIS, cands, 8, 4, SCRAMBLE), packet.bank(), J.Config(),
                     "AL_CODE above 4")
    await post_pdcch(env, board, PdcchJob(0x1502, RNTIS, [good], 8, 4, SCRAMBLE), packet.bank(), J.Config(),
                     "job after AL_CODE above 4")
    await run_and_check(env, board, 2, timeout=60_000)
    env.finish()


# PBCH


def pbch_case(rng, trial, l_max):
    trblk = rng.integers(0, 2, 24)
    sfn = int(rng.integers(0, 1024))
    hrf = trial & 1
    n_id_cell = int(rng.integers(0, 1008))
    ssb_index = int(rng.integers(0, 64 if l_max == 64 else l_max))
    coded = py3gpp.nrBCH(trblk, sfn, hrf, l_max, 0, n_id_cell).astype(np.int64)
    v = ssb_index & (3 if l_max == 4 else 7)
    sequence = py3gpp.nrPBCHPRBS(n_id_cell, v, 864).astype(np.int64)
    expected = np.concatenate([trblk, [(sfn >> 3) & 1, (sfn >> 2) & 1, (sfn >> 1) & 1, sfn & 1, hrf, 0, 0, 0]])
    return coded, sequence, n_id_cell, ssb_index, expected


@cocotb.test()
async def pbch_round_trip(dut):
    """Covers: R3 (PBCH through py3gpp nrBCH), PBCH payload descrambling and de-interleaving."""
    env = await start_env(dut, seed=31)
    rng = np.random.default_rng(31)
    board = Scoreboard(env)
    config = J.Config()
    slot = SlotBuilder(rng)
    cases = []
    for trial, (l_max, first, list_size, sigma) in enumerate(((4, 0, 8, 0.0), (8, 8, 4, 10.0), (64, 120, 2, 6.0),
                                                              (8, 64, 8, 14.0))):
        coded, sequence, n_id_cell, ssb_index, expected = pbch_case(rng, trial, l_max)
        slot.pbch(first, coded, n_id_cell, ssb_index, l_max, sigma=sigma, sequence=sequence)
        cases.append((PbchJob(0x3000 + trial, first, n_id_cell, ssb_index, l_max, list_size, 5), expected))
    packet = slot.packet(5)
    await env.send(packet)
    bank = packet.bank()
    for job, expected in cases:
        _, result, _ = await post_pbch(env, board, job, bank, config, f"PBCH L_MAX {job.l_max}")
        record = result.attempts[0]
        assert record.status == ATT["HIT"], f"model misses the py3gpp PBCH block {job.tag:x}"
        assert np.array_equal(record.payload, expected), "model PBCH payload differs from the py3gpp input"
    short = SlotBuilder(rng)
    short_packet = short.packet(6, beats=100)  # seven complete CCEs
    await env.send(short_packet)
    await post_pbch(env, board, PbchJob(0x3100, 0, 17, 0, 8, 8, 6), short_packet.bank(), config, "PBCH short packet")
    await run_and_check(env, board, len(cases) + 1)
    env.finish()


# BACKPRESSURE AND UCI


@cocotb.test()
async def backpressure(dut):
    """Covers: backpressure on every port (AXI4 manager, AXI4-Lite, LLR stream), Acceptance (bit-exact)."""
    env = await start_env(dut, seed=45, backpressure=0.5)
    rng = np.random.default_rng(45)
    board = Scoreboard(env)
    config = J.Config()
    slot, cands, _, _ = mix_slot(rng, sigma=8.0)
    packet = slot.packet(8)
    await env.send(packet)
    many = [Candidate(8 * (c % 16), 3, 40, c % 4) for c in range(20)]
    await post_pdcch(env, board, PdcchJob(0x4101, RNTIS, cands, 8, 8, SCRAMBLE), packet.bank(), config,
                     "mix under backpressure")
    await post_pdcch(env, board, PdcchJob(0x4102, RNTIS[:1], many, 4, 8, SCRAMBLE), packet.bank(), config,
                     "20 candidates under backpressure")
    await run_and_check(env, board, 2)
    env.finish()


@cocotb.test()
async def uci_stall(dut):
    """Covers: R6 (UCI consumer stalled across a PDCCH job), UCI packet bits of one and two code blocks, backpressure
    on m_axis_uci."""
    env = await start_env(dut, seed=41, backpressure=0.4)
    rng = np.random.default_rng(41)
    board = Scoreboard(env)
    config = J.Config()

    # UCI packet buffered behind a stalled consumer
    env.uci.set_pause_generator(None)
    env.uci.pause = True
    packets = [("UCI", await post_uci(env, board, rng, 0x4001, 40, 200, "UCI"))]
    await env.enable()
    await env.wait_consumer(1, 1, timeout=50_000)

    # a PDCCH job runs while the UCI port stays stalled
    slot, cands, _, _ = mix_slot(rng, sigma=8.0)
    packet = slot.packet(7)
    await env.send(packet)
    await post_pdcch(env, board, PdcchJob(0x4002, RNTIS, cands, 8, 7, SCRAMBLE), packet.bank(), config,
                     "PDCCH under backpressure")
    await env.wait_consumer(0, 1, timeout=600_000)
    assert not env.uci_frames, "UCI packet left a stalled port"
    assert await env.read("STATUS") & REGS["STATUS_UCI_ACTIVE"], "STATUS.UCI_ACTIVE clear with a packet held"

    # two-block jobs queued behind the held packet
    for tag, a, e in ((0x4003, 361, 1089), (0x4004, 1013, 1036)):
        label = f"two-block UCI A={a} E={e}"
        packets.append((label, await post_uci(env, board, rng, tag, a, e, label)))

    # release the consumer with random backpressure
    release = random.Random(42)
    env.uci.set_pause_generator(iter(lambda: release.random() < 0.4, None))
    for _ in range(4000):
        if len(env.uci_frames) == len(packets):
            break
        await ClockCycles(dut.clk, 8)
    await env.wait_consumer(1, len(packets), timeout=50_000)
    await env.wait_idle()
    board.check()
    assert len(env.uci_frames) == len(packets), f"{len(env.uci_frames)} UCI packets, expected {len(packets)}"
    for frame, (label, bits) in zip(env.uci_frames, packets):
        check_uci_frame(frame, J.uci_beats(bits), label)
    env.finish()


# CORNER CASES


@cocotb.test()
async def corners(dut):
    """Covers: corner cases repetition with half the copies erased, nested AL16 and AL8 in both orders (R11),
    two RNTIs passing on different paths of one list."""
    env = await start_env(dut, seed=51)
    rng = np.random.default_rng(51)
    board = Scoreboard(env)
    config = J.Config()
    slot = SlotBuilder(rng)

    # repetition at N=512 (E = 1,728, 3.375 copies) with every other one of the 16 CCEs erased
    repeat = Candidate(0, 4, 12, 0)
    place_dcis(rng, slot, [repeat], [RNTIS[0]], sigma=8.0)
    for cce in range(0, 16, 2):
        slot.zero(cce)

    # one DCI on AL16 at CCE 16, read also as the AL8 candidate at CCE 16 with E = 864
    nested16 = Candidate(16, 4, 40, 1)
    nested8 = Candidate(16, 3, 40, 1, e=864)
    place_dcis(rng, slot, [nested16], [RNTIS[1]], sigma=6.0)

    # two RNTIs that differ in their most significant bit, which lands on CRC bit 8 and a low-weight row, so the
    # two codewords differ in few positions; those get weak LLRs and both paths pass
    pair_rntis = (0x1234, 0xBEEF, 0x0001, 0x7FFF, 0x8000, 0x4A4A, 0x0F0F, 0xFFFF)
    pair = Candidate(32, 4, 40, 2)
    payload = random_payload(rng, 40)
    pair_e = CCE_LLRS * 16
    pair_n = 1 << select_log2_n(pair_e, pair.a + 24, 9)
    _, first = encode_dci(payload, pair_rntis[3], pair_e)
    _, second = encode_dci(payload, pair_rntis[7], pair_e)
    n_id, n_rnti = SCRAMBLE[2]
    sequence = gold_sequence(pdcch_c_init(n_rnti, n_id), pair_e)
    magnitude = np.where(first == second, 40, 1)
    slot.place(32, np.where((first ^ sequence) == 1, -magnitude, magnitude))

    packet = slot.packet(9)
    await env.send(packet)
    bank = packet.bank()
    posted = 0
    for order, label in (([nested16, nested8], "AL16 then AL8"), ([nested8, nested16], "AL8 then AL16")):
        _, cand_raw, _ = await post_pdcch(env, board, PdcchJob(0x5001 + posted, RNTIS, order, 8, 9, SCRAMBLE), bank,
                                          config, f"nested {label}")
        posted += 1
    result = J.decode_job(PdcchJob(0, RNTIS, [nested16, nested8], 8, 9, SCRAMBLE).pack(),
                          PdcchJob(0, RNTIS, [nested16, nested8], 8, 9, SCRAMBLE).pack_candidates(), bank, config)
    statuses = sorted(att.status for att in result.attempts)
    assert statuses == [ATT["HIT"], ATT["DUPLICATE"]], f"nested case does not exercise dedup: {statuses}"
    for list_size in (8, 4, 2):
        await post_pdcch(env, board, PdcchJob(0x5010 + list_size, RNTIS, [repeat], list_size, 9, SCRAMBLE), bank,
                         config, f"repetition half erased L{list_size}")
        await post_pdcch(env, board, PdcchJob(0x5020 + list_size, pair_rntis, [pair], list_size, 9, SCRAMBLE), bank,
                         config, f"two RNTIs L{list_size}")
        posted += 2
    pair_job = PdcchJob(0, pair_rntis, [pair], 8, 9, SCRAMBLE)
    pair_result = J.decode_job(pair_job.pack(), pair_job.pack_candidates(), bank, config)
    pair_record = pair_result.attempts[0]
    assert pair_record.status == ATT["HIT"] and pair_record.multi, "two-RNTI case does not leave two passing paths"

    # MULTI is also set by one path alive for two RNTIs, so the model's trace must show two paths with one each
    _, chan = J.front_end(bank.cce_block(pair.first_cce, pair.al), pair_e, pair.a + 24, pair_n, sequence, config)
    pair_code = build_code(pair.a, pair_e, MODE_PDCCH, n=pair_n)
    for list_size in (8, 4, 2):
        attempt = km.Attempt(list_size, pair_rntis, gate=config.gate(pair_e), shadow_margin=config.shadow_margin)
        end = km.decode(chan, pair_code, attempt, trace=True).frame(0)["trace"][-1]
        masks = [int(end["alive"][path]) for path in range(list_size) if end["active"][path] and not end["failed"][path]]
        assert len(masks) == 2 and all(bin(mask).count("1") == 1 for mask in masks) and masks[0] != masks[1], \
            f"two-RNTI case at L={list_size}: unfailed paths alive for RNTI masks {masks}"
    await run_and_check(env, board, posted)
    env.finish()


# SLOTS, DEADLINE AND ABORT


def slot_jobs(rng, slot_number, count=4):
    slot = SlotBuilder(rng)
    cands = [Candidate(8 * c, 3, 40, c % 4) for c in range(count)]
    place_dcis(rng, slot, cands, [RNTIS[c] for c in range(count)], sigma=6.0)
    return slot.packet(slot_number), cands


@cocotb.test()
async def slots_ahead_and_loss(dut):
    """Covers: R4 (jobs posted one and two slots ahead), R5 (a lost packet), the packet-loss cascade, WAIT_TICKS."""
    env = await start_env(dut, seed=61)
    rng = np.random.default_rng(61)
    board = Scoreboard(env)
    config = J.Config()
    await env.configure(deadline=1, wait=4)
    await env.enable()
    retired = 0

    # jobs for slots 100, 101 and 102 posted before any of their data
    packets = {}
    for number in (100, 101, 102):
        packets[number], cands = slot_jobs(rng, number)
        await post_pdcch(env, board, PdcchJob(0x6000 + number, RNTIS, cands, 8, number, SCRAMBLE),
                         packets[number].bank(), config, f"slot {number} posted ahead")
    for number in (100, 101, 102):
        await env.send(packets[number])
        retired += 1
        await env.wait_consumer(0, retired)
        await env.tick()

    # slot 110 lost: its job ends STALE_SLOT when slot 111 starts, and slot 111 decodes its own data
    kept, kept_cands = slot_jobs(rng, 111)
    await post_stale(env, board, PdcchJob(0x6110, RNTIS, kept_cands, 8, 110, SCRAMBLE), "lost slot 110")
    await post_pdcch(env, board, PdcchJob(0x6111, RNTIS, kept_cands, 8, 111, SCRAMBLE), kept.bank(), config,
                     "slot 111 after a loss")
    await env.tick()
    await env.send(kept)
    retired += 2
    await env.wait_consumer(0, retired)
    await env.tick()

    # slots 120 and 121 lost: decoding resumes with slot 122
    later, later_cands = slot_jobs(rng, 122)
    for number in (120, 121):
        await post_stale(env, board, PdcchJob(0x6000 + number, RNTIS, later_cands, 8, number, SCRAMBLE),
                         f"cascade slot {number}")
    await post_pdcch(env, board, PdcchJob(0x6122, RNTIS, later_cands, 8, 122, SCRAMBLE), later.bank(), config,
                     "cascade resumes at 122")
    await env.send(later)
    retired += 3
    await env.wait_consumer(0, retired)
    await env.tick()

    # no packet at all: STALE_SLOT at the fourth tick of the wait
    await post_stale(env, board, PdcchJob(0x6130, RNTIS, later_cands, 8, 130, SCRAMBLE), "no packet")
    await ClockCycles(dut.clk, 200)
    for t in range(3):
        await env.tick()
        await ClockCycles(dut.clk, 50)
        assert await env.consumer(0) == retired, f"job ended STALE_SLOT after {t + 1} of 4 ticks"
    await env.tick()
    retired += 1
    await env.wait_consumer(0, retired, timeout=20_000)
    await env.wait_idle()
    board.check()
    env.finish()


async def post_stale(env, board, job, label):
    result_addr = env.result_slot(len(job.cands))
    cand_raw = job.pack_candidates()
    job.cand_addr = address_field(env, env.place(cand_raw))
    job.result_addr = address_field(env, result_addr)
    raw = job.pack(junk(env))
    board.add(result_addr, J.all_skipped(raw, J.JOB_STALE_SLOT), label)
    await env.post(0, raw)
    return raw, cand_raw, result_addr


@cocotb.test()
async def deadline_mid_leaf(dut):
    """Covers: corner case slot tick mid-leaf (deadline abort), requirement 3 (skipped at the slot tick), R4."""
    env = await start_env(dut, seed=71)
    rng = np.random.default_rng(71)
    board = Scoreboard(env)
    config = J.Config()
    await env.configure(deadline=1, wait=15)
    slot = SlotBuilder(rng)
    cands = [Candidate(8 * (c % 16), 3, 140 if c % 2 else 40, c % 4) for c in range(24)]
    place_dcis(rng, slot, cands[:16], [RNTIS[c % 8] for c in range(16)], sigma=8.0)
    slot.zero(120)
    cands.insert(10, Candidate(120, 0, 20, 0))  # ALL_ZERO between decodes
    packet = slot.packet(200)
    job = PdcchJob(0x7200, RNTIS, cands, 8, 200, SCRAMBLE)
    result_addr = env.result_slot(len(cands))
    cand_raw = job.pack_candidates()
    job.cand_addr = address_field(env, env.place(cand_raw))
    job.result_addr = address_field(env, result_addr)
    raw = job.pack()
    await env.post(0, raw)
    await env.enable()
    await ClockCycles(dut.clk, 500)
    await env.send(packet)
    done_cycle = env.cycle
    await ClockCycles(dut.clk, 4000)
    await env.tick()
    await env.wait_consumer(0, 1)
    await env.wait_idle()

    got = env.read_result(result_addr)
    full = J.outcomes(raw, cand_raw, packet.bank(), config)
    stop = J.infer_stop(got)
    assert J.legal_stop(full, stop), f"deadline left an illegal status pattern: {J.unpack_result(got)['records']}"
    assert stop.aborted is not None, "no attempt was ABORTED by a tick 4,000 cycles into the decode"
    assert stop.first_skipped < len(cands), "no attempt was SKIPPED at the deadline"
    env.check(J.decode_job(raw, cand_raw, packet.bank(), config, stop=stop, full=full), result_addr, "deadline")
    irq = await env.read("IRQ_STATUS")
    assert irq & REGS["IRQ_DEADLINE"], f"IRQ_STATUS 0x{irq:x} without DEADLINE"
    assert await env.read("ERR_COUNT_DEADLINE") == 1
    cocotb.log.info(f"deadline: tick {4000} cycles after the last beat (cycle {done_cycle}), aborted attempt "
                    f"{stop.aborted}, first skipped {stop.first_skipped}")
    env.finish()


@cocotb.test()
async def abort_waiting(dut):
    """Covers: review case on abort with a fetched waiting job (ABORTED result, no writes after ENABLE reads 0)."""
    env = await start_env(dut, seed=81)
    rng = np.random.default_rng(81)
    board = Scoreboard(env)
    await env.configure(wait=15)
    await env.write("IRQ_ENABLE", REGS["IRQ_ALL"])
    _, cands = slot_jobs(rng, 300)
    job = PdcchJob(0x8300, RNTIS, cands, 8, 300, SCRAMBLE)
    result_addr = env.result_slot(len(cands))
    cand_raw = job.pack_candidates()
    job.cand_addr = address_field(env, env.place(cand_raw))
    job.result_addr = address_field(env, result_addr)
    raw = job.pack(junk(env))
    board.add(result_addr, J.all_skipped(raw, J.JOB_ABORTED), "aborted while waiting")
    await env.post(0, raw)
    await env.post(0, raw, publish=False)
    await env.enable()
    for _ in range(100):
        if await env.read("STATUS") & REGS["STATUS_WAITING"]:
            break
        await ClockCycles(dut.clk, 20)
    else:
        raise AssertionError("job never waited for its bank")
    await env.write("CTRL", REGS["CTRL_ABORT"] | REGS["CTRL_ENABLE"])
    enable_zero_cycle = None
    for _ in range(2000):
        ctrl = await env.read("CTRL")
        if not ctrl & REGS["CTRL_ENABLE"]:
            enable_zero_cycle = env.cycle
            break
        status = await env.read("STATUS")
        if not status & REGS["STATUS_ABORTING"]:
            assert not await env.read("CTRL") & REGS["CTRL_ENABLE"], \
                f"ENABLE reads 1 but STATUS 0x{status:x} shows no abort"
    assert enable_zero_cycle is not None, "abort never completed"
    await ClockCycles(dut.clk, 500)
    late = env.writes_after(enable_zero_cycle)
    assert not late, f"writes after ENABLE read 0: {late[:4]}"
    assert await env.consumer(0) == 1
    irq = await env.read("IRQ_STATUS")
    assert irq & REGS["IRQ_ABORT_DONE"] and irq & REGS["IRQ_DONE_HIGH"], f"IRQ_STATUS 0x{irq:x}"
    assert int(dut.o_irq.value) == 1
    await env.write("IRQ_STATUS", irq)
    assert await env.read("IRQ_STATUS") == 0
    assert int(dut.o_irq.value) == 0
    board.check()

    # the descriptor left in the ring runs once ENABLE is set again
    packet, _ = slot_jobs(np.random.default_rng(81), 300)
    await env.publish(0)
    expected_rerun = J.decode_job(raw, cand_raw, packet.bank(), J.Config())
    await env.send(packet)
    await env.enable()
    await env.wait_consumer(0, 2)
    env.check(expected_rerun, result_addr, "job after the abort")
    env.finish()


# RESET


async def raw_read_first_cycle(dut, offset):
    """Read with arvalid set before reset ends, so the handshake can complete in the first cycle. Returns arready in
    that cycle, the data and response of the first read response, and the number of responses in 20 cycles."""
    await FallingEdge(dut.clk)
    dut.s_axil_araddr.value = offset
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    first_cycle_ready = int(dut.s_axil_arready.value)
    await FallingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    responses = []
    for _ in range(20):
        if int(dut.s_axil_rvalid.value):
            responses.append((int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)))
        await FallingEdge(dut.clk)
    dut.s_axil_rready.value = 0
    value, resp = responses[0] if responses else (None, None)
    return first_cycle_ready, value, resp, len(responses)


@cocotb.test()
async def reset_cases(dut):
    """Covers: reset alone, reset mid LLR packet and mid AXI burst, an access in the first cycle after reset,
    random initial state."""
    env = TopEnv(dut, seed=91)
    for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid", "s_axil_bready", "s_axil_rready",
                 "s_axis_llr_tvalid", "m_axis_uci_tready", "i_slot_tick"):
        getattr(dut, name).value = 0
    await env.start()
    await env.setup_rings(high_size=4, low_size=3)
    rng = np.random.default_rng(91)
    board = Scoreboard(env)
    config = J.Config()

    # register values after the first reset
    assert await env.read("ID") == REGS["ID_VALUE"]
    assert await env.read("DEADLINE_TICKS") == REGS["DEADLINE_TICKS_RESET"]

    # reset in the middle of an LLR packet
    cocotb.log.info("reset mid packet")
    slot, cands = slot_jobs(rng, 400, count=6)
    sending = cocotb.start_soon(env.send(slot, wait=True))
    for _ in range(10_000):
        await RisingEdge(dut.clk)
        if (await env.read("STATUS")) & REGS["STATUS_LLR_ACTIVE"]:
            break
    await ClockCycles(dut.clk, 300)
    await env.reset()
    sending.cancel()
    env.llr.clear()
    for name in ("BANK0_STATUS", "BANK1_STATUS", "STATUS", "HIGH_CONSUMER"):
        assert await env.read(name) == 0, f"{name} not cleared by reset"
    await env.setup_rings(high_size=4, low_size=3)
    fresh, fresh_cands = slot_jobs(rng, 401, count=6)
    await env.send(fresh)
    await post_pdcch(env, board, PdcchJob(0x9401, RNTIS, fresh_cands, 8, 401, SCRAMBLE), fresh.bank(), config,
                     "after reset mid packet")
    await run_and_check(env, board, 1)

    # reset in the middle of a candidate-list read burst under read backpressure
    cocotb.log.info("reset mid read burst")
    env.set_backpressure(0.6)
    many = [Candidate(8 * (c % 16), 3, 40, c % 4) for c in range(40)]
    await post_pdcch(env, board, PdcchJob(0x9402, RNTIS, many, 8, 401, SCRAMBLE), fresh.bank(), config,
                     "interrupted by reset")
    board.expected = []
    reads_before = len(env.read_log)
    await env.enable()
    for _ in range(20_000):
        await RisingEdge(dut.clk)
        if len(env.read_log) > reads_before + 12:
            break
    await env.reset()
    env.set_backpressure(0.0)
    assert await env.read("CTRL") == 0

    # reset in the middle of a result write burst
    cocotb.log.info("reset mid write burst")
    await env.setup_rings(high_size=4, low_size=3)
    await env.send(fresh)
    await post_pdcch(env, board, PdcchJob(0x9403, RNTIS, many[:8], 8, 401, SCRAMBLE), fresh.bank(), config,
                     "result interrupted by reset")
    board.expected = []
    env.set_backpressure(0.6)
    writes_before = len(env.write_log)
    await env.enable()
    for _ in range(100_000):
        await RisingEdge(dut.clk)
        if len(env.write_log) > writes_before + 3:
            break
    assert len(env.write_log) > writes_before, "result write never started"
    await env.reset()
    env.set_backpressure(0.0)

    # a clean job after both resets
    cocotb.log.info("job after resets")
    await env.setup_rings(high_size=4, low_size=3)
    await env.send(fresh)
    await post_pdcch(env, board, PdcchJob(0x9404, RNTIS, fresh_cands, 4, 401, SCRAMBLE), fresh.bank(), config,
                     "after reset mid burst")
    await run_and_check(env, board, 1)

    # reset alone, then a read in the first cycle after it, driven by hand while the register manager is paused
    cocotb.log.info("reset alone")
    env.axil.pause = True
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    ready, value, resp, responses = await raw_read_first_cycle(dut, REGS["ID"])
    env.axil.pause = False
    assert ready == 1, "arready low in the first cycle after reset"
    assert responses == 1, f"{responses} read responses to the one raw read"
    assert value == REGS["ID_VALUE"], f"ID read 0x{value:x} in the first cycle after reset"
    assert resp == 0, f"raw read response is {resp}, not OKAY"

    # DEADLINE_TICKS resets to another value than ID, so a stale response would show
    assert REGS["DEADLINE_TICKS_RESET"] != REGS["ID_VALUE"]
    assert await env.read("DEADLINE_TICKS") == REGS["DEADLINE_TICKS_RESET"], "register read after the raw read"
    assert env.reset_cycles > 0
    env.finish()


# LATENCY AND CAPACITY


def job_span(env, cand_addr, cand_len, result_addr):
    """Cycles from the first read of a job's candidate list to the first write of its result record, at the ports."""
    reads = [c for c, address, _ in env.read_log if cand_addr <= address < cand_addr + cand_len]
    writes = [c for c, address, _ in env.write_log if address == result_addr]
    assert reads and writes, f"candidate list at 0x{cand_addr:x} read {len(reads)} times, result at " \
        f"0x{result_addr:x} written {len(writes)} times"
    return min(writes) - min(reads)


@cocotb.test()
async def latency(dut):
    """Covers: target Latency (1,200 cycles per attempt over A=12..140, noise-only average 600 at A=40 and A=140),
    R1, R14."""
    env = await start_env(dut, seed=101)
    rng = np.random.default_rng(101)
    board = Scoreboard(env)
    config = J.Config()
    sizes = (12, 20, 40, 64, 100, 140)
    slot = SlotBuilder(rng)
    clean = [Candidate(8 * i, 3, a, i % 4) for i, a in enumerate(sizes)]
    place_dcis(rng, slot, clean, [RNTIS[7 - i] for i in range(len(sizes))], sigma=6.0)

    # Each of the 24 noise attempts at one A pairs one of eight CCE positions with its own scrambling, so no two of
    # them decode the same LLRs.
    noise = [Candidate(64 + 8 * (i % 8), 3, 40 if i < 24 else 140, (i // 8) % 4) for i in range(48)]
    packet = slot.packet(500)
    await env.send(packet)
    bank = packet.bank()
    jobs = []
    for tag, cands in ((0xA001, clean), (0xA002, noise[:24]), (0xA003, noise[24:])):
        job = PdcchJob(tag, RNTIS, cands, 8, 500, SCRAMBLE)
        _, cand_raw, address = await post_pdcch(env, board, job, bank, config, f"latency 0x{tag:x}")
        jobs.append((address, job.cand_addr & CAND_ADDR_MASK, len(cand_raw)))
    expected = [board.expected[-3 + i][1] for i in range(3)]
    await run_and_check(env, board, 3)
    cycles = [[r["cycles"] for r in J.unpack_result(env.read_result(a))["records"]] for a, _, _ in jobs]
    statuses = [[ATT_NAMES[att.status] for att in result.attempts] for result in expected]
    worst = max(cycles[0])
    record_figure(f"latency: largest attempt {worst} cycles at N=512 L=8 eight RNTIs A=12..140 "
                  f"({dict(zip(sizes, cycles[0]))}), limit {LATENCY_LIMIT} (make test)")
    averages = [sum(c) / len(c) for c in cycles[1:]]
    record_figure(f"latency: noise-only average {averages[0]:.0f} cycles at A=40 and {averages[1]:.0f} at A=140, "
                  f"limit {NOISE_LIMIT} (make test)")

    # CYCLES is the design's own count, so each job's attempts must fit in the job's span at the ports.
    spans = [job_span(env, cand_addr, cand_len, address) for address, cand_addr, cand_len in jobs]
    for (address, _, _), span, counts, names in zip(jobs, spans, cycles, statuses):
        cocotb.log.info(f"latency job at 0x{address:x}: attempts {dict(Counter(names))}, CYCLES sum {sum(counts)}, "
                        f"{span} cycles from the list read to the result write ({span / len(counts):.0f} per attempt)")
        assert all(counts), f"job at 0x{address:x}: an attempt reports 0 cycles: {counts}"
        assert sum(counts) <= span, f"job at 0x{address:x}: CYCLES add up to {sum(counts)}, but the job took {span}"
    assert statuses[0] == ["HIT"] * len(sizes), f"clean attempts ended {statuses[0]}"
    assert "HIT" not in statuses[1] + statuses[2], f"noise-only attempts ended {statuses[1:]}"
    attempt_max = await env.read("ATTEMPT_CYCLES_MAX")
    assert attempt_max >= max(max(c) for c in cycles), "ATTEMPT_CYCLES_MAX below an attempt's CYCLES"
    env.finish()
    assert worst <= LATENCY_LIMIT, f"attempt took {worst} cycles"
    assert max(averages) <= NOISE_LIMIT, f"noise-only averages {averages} cycles"


@cocotb.test()
async def capacity(dut):
    """Covers: target Capacity (48 attempts at N=512, L=8, eight RNTIs within 67,200 cycles of the last LLR beat),
    R4 (job posted ahead of its slot), R10 (48 attempts)."""
    env = await start_env(dut, seed=102)
    rng = np.random.default_rng(102)
    board = Scoreboard(env)
    await env.enable()
    slot = SlotBuilder(rng)
    dcis = [Candidate(8 * i, 3, 140, i % 4) for i in range(16)]
    place_dcis(rng, slot, dcis, [RNTIS[i % 8] for i in range(16)], sigma=6.0)
    packet = slot.packet(501)
    _, _, result_addr = await post_pdcch(env, board, PdcchJob(0xA010, RNTIS, dcis * 3, 8, 501, SCRAMBLE),
                                         packet.bank(), J.Config(), "capacity")
    expected = board.expected[-1][1]
    await ClockCycles(dut.clk, 200)
    await env.send(packet)
    last_beat = env.cycle
    writes_before = len(env.write_log)
    await env.wait_consumer(0, 1, timeout=200_000)
    record_end = result_addr + len(expected.pack())
    record_writes = [c for c, address, _ in env.write_log[writes_before:] if result_addr <= address < record_end]
    assert record_writes, "no write of the capacity result record"
    board.check()
    decoded = sum(att.status in J.DECODED for att in expected.attempts)
    assert decoded == 48, f"the model decodes {decoded} of the 48 attempts"
    first, capacity = min(record_writes) - last_beat, max(record_writes) - last_beat
    record_figure(f"capacity: 48 attempts at N=512 L=8 eight RNTIs ended {capacity} cycles after the last LLR beat "
                  f"(last result burst, the first {first}), limit {CAPACITY_LIMIT} (make test)")
    env.finish()
    assert capacity <= CAPACITY_LIMIT, f"48 attempts took {capacity} cycles"


# PYTEST


TOP_TESTS = ["pdcch_mix", "k_above_resolved_e", "attempt_malformed_al_code", "pdcch_random", "pbch_round_trip", "backpressure", "uci_stall", "corners", "slots_ahead_and_loss",
             "deadline_mid_leaf", "abort_waiting", "reset_cases", "latency", "capacity"]


@pytest.mark.top
@pytest.mark.parametrize("name", TOP_TESTS)
def test_kal_top(name):
    run_top("test_top", name)
    if FIGURES.exists():
        print(FIGURES.read_text())
