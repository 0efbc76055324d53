import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles

from kal_pytest import run_top
from kal_model import job as J
from kal_model.construction import RM_PUNCTURE, RM_REPEAT, RM_SHORTEN, build_code, select_log2_n, select_rm_mode
from kal_model.encoder import encode_dci
from kal_model.frontend import CCE_LLRS, MAG_MAX, candidate_readout, descramble, gold_sequence, pdcch_c_init, \
    rate_recover
from kal_model.job import ATT, Candidate, PdcchJob
from kal_model.job_stim import SlotBuilder, random_payload
from kal_model.scl import Attempt, decode
from kal_rings_env import RingsEnv
from kal_top_env import REGS

RNTIS = (0x3A5C, 0xC35A, 0x0102, 0xFEDC, 0x5A5A, 0x9009, 0x1F2E, 0x7777)
SCRAMBLE = ((41, 0x1234), (1007, 0xFFFF), (0, 0x0001), (500, 0x8000))
WATCHDOG_CYCLES = 120_000  # a test still running after this many cycles fails
NOT_DECODED = (ATT["ALL_ZERO"], ATT["ERASED"], ATT["MALFORMED"], ATT["SKIPPED"])

# STIMULUS


def resolved(cand):
    """K, E and N of a candidate entry."""
    k = cand.a + 24
    e = cand.e or CCE_LLRS * cand.al
    n = cand.n or 1 << select_log2_n(e, k, 9)
    return k, e, n


def scramble_sequence(cand):
    n_id, n_rnti = SCRAMBLE[cand.scramble & 3]
    return gold_sequence(pdcch_c_init(n_rnti, n_id), resolved(cand)[1])


def coded_bits(cand, payload, rnti):
    _, e, n = resolved(cand)
    return encode_dci(np.asarray(payload, dtype=np.int64), rnti, e, n=cand.n or None)[1]


def port_from_signs(cand, signs, magnitude, fill=None):
    """Port LLRs of a candidate's CCEs from the descrambled signs of its E read-out LLRs (+1 for bit 0, 0 for a
    zero). The LLRs past E get `fill` (the largest magnitude by default), with alternating signs."""
    e = len(signs)
    values = np.asarray(signs, dtype=np.int64) * np.asarray(magnitude, dtype=np.int64)
    port = np.where(scramble_sequence(cand) == 1, -values, values)
    block = np.zeros(CCE_LLRS * cand.al, dtype=np.int64)
    block[:e] = port
    rest = CCE_LLRS * cand.al - e
    if rest:
        level = magnitude if fill is None else fill
        block[e:] = np.where(np.arange(rest) % 2 == 0, 1, -1) * int(np.max(level))
    return block


def readout(bank, cand, config):
    """Read-out and descrambled LLRs of a candidate, before rate recovery."""
    _, e, _ = resolved(cand)
    _, llr = candidate_readout(bank.cce_block(cand.first_cce, cand.al), e, config.erase_thr, config.norm_target)
    return descramble(llr, scramble_sequence(cand))


def model_attempt(bank, cand, rntis, config, list_size=8):
    job = PdcchJob(0, rntis, [cand], list_size, bank.slot, SCRAMBLE)
    return J.pdcch_attempt(cand, bank, J.parse_descriptor(job.pack()), config)


def describe(result):
    return [(i, a.status, a.dup_of, a.metric) for i, a in enumerate(result.attempts)]


# RUNNING AND CHECKS


async def start_env(dut, seed):
    env = RingsEnv(dut, seed=seed, watchdog_cycles=WATCHDOG_CYCLES)
    await env.start()
    await env.setup_rings(high_size=4, low_size=2)
    return env


async def run_jobs(env, jobs, timeout=60_000):
    await env.wait_consumer(0, len(env.jobs) % (1 << env.ring_size[0]), timeout=timeout, poll=32)
    await env.wait_idle(timeout=timeout, poll=32)
    env.check_results(jobs)
    for job in jobs:
        check_cycles(env, job)


def check_cycles(env, job):
    """CYCLES, which the record comparison masks: 0 in every attempt that was not decoded and in a job that never
    started, nonzero in every attempt whose decode started."""
    view = J.unpack_result(env.read_result(job.result_addr))
    decoded = []
    for i, record in enumerate(view["records"]):
        if record["status"] in NOT_DECODED:
            if record["cycles"]:
                env.mismatches.append(f"{job.label}: attempt {i} of status {record['status']} has CYCLES "
                                      f"{record['cycles']}, expected 0")
        else:
            decoded.append(record["cycles"])
            if not record["cycles"]:
                env.mismatches.append(f"{job.label}: attempt {i} of status {record['status']} has CYCLES 0")
    if view["status"] == J.JOB_STALE_SLOT and view["cycles"]:
        env.mismatches.append(f"{job.label}: STALE_SLOT job has CYCLES {view['cycles']}, expected 0")
    if decoded and view["cycles"] < max(decoded):
        env.mismatches.append(f"{job.label}: job CYCLES {view['cycles']} below an attempt's {max(decoded)}")


async def configure(env, config):
    await env.configure(metric_thr=config.metric_thr, erase_thr=config.erase_thr, norm_target=config.norm_target,
                        shadow_margin=config.shadow_margin)


async def run_one(env, job, bank, config, label, check=None):
    """Runs one job alone with its own register values, which the block samples when the job starts. check, when
    given, is called with the posted job before the wait, so a stimulus that misses its case fails at once."""
    await configure(env, config)
    posted = await env.post_decode(job, bank, config, label)
    if check is not None:
        check(posted)
    await run_jobs(env, [posted])
    return posted


# DEDUPLICATION KEYS


def dedup_slot(rng):
    """One slot of DCIs whose hits differ only in A, in the RNTI, or in a single payload bit, groups of two and three
    with the best member first, in the middle or last, and equal ratios. Returns the packet and the candidate
    list, whose entry numbers check_dedup_case names."""
    slot = SlotBuilder(rng)
    cands = []

    def put(cand, payload, rnti_index, sigma):
        slot.dci(cand, payload, RNTIS[rnti_index], SCRAMBLE[cand.scramble], sigma=sigma)
        cands.append(cand)

    bits_40 = random_payload(rng, 40)
    put(Candidate(0, 3, 40, 0), bits_40, 0, 15.0)
    put(Candidate(8, 3, 41, 1), np.append(bits_40, 0), 0, 15.0)  # the same bytes at A = 41
    shared = random_payload(rng, 40)
    put(Candidate(16, 3, 40, 2), shared, 0, 8.0)
    put(Candidate(24, 3, 40, 3), shared, 1, 8.0)  # the same payload for another RNTI
    wide = random_payload(rng, 140)
    for c, flip in enumerate((None, 139, 128, 0)):
        bits = wide.copy()
        if flip is not None:
            bits[flip] ^= 1
        put(Candidate(32 + 8 * c, 3, 140, c), bits, 2, 6.0)
    put(Candidate(64, 3, 140, 1), wide, 2, 6.0)  # the first of them again
    triple = random_payload(rng, 20)
    for c, sigma in enumerate((16.0, 0.0, 16.0)):
        put(Candidate(72 + 4 * c, 2, 20, c), triple, 3, sigma)

    # A clean AL8 DCI read with E = 600 and with E = 864 is the same N = 512 code, and both metrics are 0.
    for first, rnti_index, order in ((88, 5, (600, 0)), (104, 6, (0, 600))):
        payload = random_payload(rng, 40)
        slot.dci(Candidate(first, 3, 40, 0), payload, RNTIS[rnti_index], SCRAMBLE[0])
        cands += [Candidate(first, 3, 40, 0, e=e) for e in order]

    # AL8 and AL16 copies of one DCI whose raw metrics and metric ratios rank them in opposite orders
    ratio = random_payload(rng, 40)
    low, high = Candidate(96, 3, 40, 1), Candidate(112, 4, 40, 2)
    for seed in range(200):
        trial_rng = np.random.default_rng(5000 + seed)
        for cand, sigma in ((low, 11.0), (high, 15.0)):
            part = SlotBuilder(trial_rng, cces=cand.al, background=0.0)
            part.dci(Candidate(0, cand.al_code, 40, cand.scramble), ratio, RNTIS[4], SCRAMBLE[cand.scramble],
                     sigma=sigma)
            slot.place(cand.first_cce, part.llrs)
        bank = slot.packet(1).bank()
        small, large = (model_attempt(bank, cand, RNTIS, J.Config()) for cand in (low, high))
        if small.status == large.status == ATT["HIT"] and small.metric < large.metric < 2 * small.metric:
            break
    else:
        raise AssertionError("no noise seed ranks the AL8 and AL16 copies in opposite orders")
    cands += [low, high, cands[0]]
    return slot.packet(1), cands


def check_dedup_case(result, order, label):
    """The model's statuses must show every property the slot was built for. order maps list position to the
    entry of dedup_slot."""
    position = {entry: p for p, entry in enumerate(order)}
    att = result.attempts

    def status(entry):
        return att[position[entry]].status

    def duplicate_of(entry, best):
        return status(entry) == ATT["DUPLICATE"] and att[position[entry]].dup_of == position[best]

    problems = []
    for entry in (1, 2, 3, 5, 6, 7):
        if status(entry) != ATT["HIT"]:
            problems.append(f"entry {entry} is not a HIT")
    if not (duplicate_of(4, 8) and status(8) == ATT["HIT"] or duplicate_of(8, 4) and status(4) == ATT["HIT"]):
        problems.append("entries 4 and 8 are not one HIT and its DUPLICATE")
    if not (status(10) == ATT["HIT"] and duplicate_of(9, 10) and duplicate_of(11, 10)):
        problems.append("the group of three does not keep its middle entry")
    metrics = [att[position[entry]].metric for entry in range(9, 12)]
    if not metrics[1] < min(metrics[0], metrics[2]):
        problems.append(f"group of three metrics {metrics}")
    for first, second in ((12, 13), (14, 15)):
        a, b = sorted((first, second), key=lambda entry: position[entry])
        if att[position[a]].metric or att[position[b]].metric or status(a) != ATT["HIT"] or not duplicate_of(b, a):
            problems.append(f"zero-metric tie of entries {first} and {second} is not kept by the earlier one")
    if not (status(17) == ATT["HIT"] and duplicate_of(16, 17)):
        problems.append("the AL16 copy with the better ratio does not win")
    a, b = sorted((0, 18), key=lambda entry: position[entry])
    if not (status(a) == ATT["HIT"] and duplicate_of(b, a) and att[position[a]].metric):
        problems.append("the repeated entry is not a nonzero tie kept by the earlier one")
    assert not problems, f"{label}: the model misses the case: {problems}, records {describe(result)}"


@cocotb.test()
async def dedup_keys(dut):
    """Hits that differ only in A, only in the RNTI, or in bit 0, 128 or 139 of the payload stay HIT. Groups of two
    and three keep the member with the best metric ratio, which is not the one with the smallest metric, the
    earlier member keeps a tie, and DUP_OF names the kept member. The list runs forward and reversed."""
    env = await start_env(dut, seed=501)
    rng = np.random.default_rng(501)
    packet, cands = dedup_slot(rng)
    await env.send(packet)
    bank = packet.bank()
    config = J.Config()
    await env.enable()
    jobs = []
    for tag, order in ((0x5101, list(range(len(cands)))), (0x5102, list(range(len(cands)))[::-1])):
        listed = [cands[entry] for entry in order]
        posted = await env.post_decode(PdcchJob(tag, RNTIS, listed, 8, 1, SCRAMBLE), bank, config,
                                       f"dedup keys 0x{tag:x}")
        check_dedup_case(posted.expected, order, posted.label)
        jobs.append(posted)
    await run_jobs(env, jobs)
    env.finish()


# DEDUPLICATION AFTER A DEADLINE


def deadline_slot(rng):
    """Two groups of AL2 copies and fourteen long AL8 decodes between them. The better copy of the first group is
    the last entry."""
    slot = SlotBuilder(rng)
    first, second = random_payload(rng, 20), random_payload(rng, 20)
    worse_first = Candidate(0, 1, 20, 0)
    better_first = Candidate(2, 1, 20, 1)
    better_second = Candidate(4, 1, 20, 2)
    worse_second = Candidate(6, 1, 20, 3)
    for cand, payload, sigma in ((worse_first, first, 16.0), (better_first, first, 0.0),
                                 (better_second, second, 0.0), (worse_second, second, 16.0)):
        slot.dci(cand, payload, RNTIS[0], SCRAMBLE[cand.scramble], sigma=sigma)
    long = [Candidate(8 * c, 3, 140, c % 4) for c in range(1, 15)]
    for c, cand in enumerate(long):
        slot.dci(cand, random_payload(rng, 140), RNTIS[c % 8], SCRAMBLE[cand.scramble], sigma=6.0)
    slot.zero(120)
    tail = [Candidate(0, 5, 40, 0), Candidate(120, 0, 12, 1)]  # MALFORMED and ALL_ZERO when reached
    return slot.packet(99), [worse_first, better_second, worse_second] + long + [better_first] + tail


@cocotb.test()
async def dedup_at_deadline(dut):
    """A deadline skips the better copy of a hit, so the worse copy stays HIT, while a group decoded before the
    deadline is deduplicated as usual. A malformed and an all-zero entry after the deadline are SKIPPED. A
    STALE_SLOT job before it has CYCLES 0."""
    env = await start_env(dut, seed=502)
    rng = np.random.default_rng(502)
    config = J.Config()
    await env.configure(deadline=1, wait=1)
    await env.enable()

    stale_job = PdcchJob(0x5201, RNTIS, [Candidate(0, 3, 40, 0)], 8, 98, SCRAMBLE)
    stale = await env.post_decode(stale_job, None, config, "stale before the deadline job")
    stale.expected = J.all_skipped(stale.raw, J.JOB_STALE_SLOT)
    await env.wait_status(REGS["STATUS_WAITING"], timeout=5_000)
    await env.tick()
    await env.wait_consumer(0, 1, timeout=5_000)
    await env.configure(wait=15)

    packet, cands = deadline_slot(rng)
    bank = packet.bank()
    job = await env.post_decode(PdcchJob(0x5202, RNTIS, cands, 8, 99, SCRAMBLE), bank, config, "deadline")
    full = J.outcomes(job.raw, job.cand_raw, bank, config)
    last = len(cands) - 3
    assert [record.status for record in full[-2:]] == [ATT["MALFORMED"], ATT["ALL_ZERO"]]
    assert job.expected.attempts[0].status == ATT["DUPLICATE"] and job.expected.attempts[0].dup_of == last, \
        f"model without the deadline: {describe(job.expected)}"
    assert job.expected.attempts[2].status == ATT["DUPLICATE"] and job.expected.attempts[2].dup_of == 1
    await env.wait_status(REGS["STATUS_WAITING"], timeout=5_000)
    await env.send(packet)
    await ClockCycles(dut.clk, 3_000)
    await env.tick()
    await env.wait_consumer(0, 2, timeout=30_000)
    await env.wait_idle(timeout=10_000)

    got = env.read_result(job.result_addr)
    stop = J.infer_stop(got)
    assert J.legal_stop(full, stop), f"deadline left an illegal status pattern: {J.unpack_result(got)['records']}"
    assert 3 <= stop.first_skipped < last, f"the tick did not land among the long decodes: {stop}"
    job.expected = J.decode_job(job.raw, job.cand_raw, bank, config, stop=stop, full=full)
    assert job.expected.attempts[0].status == ATT["HIT"], f"model after the deadline: {describe(job.expected)}"
    env.check_results([stale, job])
    for posted in (stale, job):
        check_cycles(env, posted)
    assert await env.read("ERR_COUNT_DEADLINE") == 1
    assert await env.read("ERR_COUNT_STALE_SLOT") == 1
    env.finish()


# GATE AND ERASURE THRESHOLDS


def threshold_slot(rng):
    """A noisy AL4 DCI read with E = 256, so that its gate equals METRIC_THR, a noisy AL16 DCI, a clean AL8 DCI of
    magnitude 24 (every CCE sum 2,592) and an AL2 DCI whose first CCE has magnitude 10 (sum 1,080) with a tenth of
    its signs wrong and whose second has magnitude 30."""
    slot = SlotBuilder(rng)
    narrow = Candidate(0, 2, 40, 0, e=256)
    wide = Candidate(16, 4, 40, 1)
    flat = Candidate(32, 3, 40, 2)
    split = Candidate(40, 1, 20, 3)
    slot.dci(narrow, random_payload(rng, 40), RNTIS[0], SCRAMBLE[0], sigma=16.0)
    slot.dci(wide, random_payload(rng, 40), RNTIS[1], SCRAMBLE[1], sigma=20.0)
    slot.dci(flat, random_payload(rng, 40), RNTIS[2], SCRAMBLE[2], amplitude=24.0)
    bits = coded_bits(split, random_payload(rng, 20), RNTIS[3])
    signs = 1 - 2 * bits
    wrong = np.flatnonzero(rng.random(CCE_LLRS) < 0.1)
    signs[wrong] = -signs[wrong]
    magnitude = np.where(np.arange(len(bits)) < CCE_LLRS, 10, 30)
    slot.place(split.first_cce, port_from_signs(split, signs, magnitude))
    return slot.packet(3), narrow, wide, flat, split


@cocotb.test()
async def gate_and_erase_edges(dut):
    """METRIC_THR at the winner's metric and one below it, where the gate (METRIC_THR x E) >> 8 moves from HIT to
    GATED, at E = 256 and E = 1,728. ERASE_THR equal to a CCE sum and one above it."""
    env = await start_env(dut, seed=503)
    rng = np.random.default_rng(503)
    packet, narrow, wide, flat, split = threshold_slot(rng)
    bank = packet.bank()
    sums = bank.sums()
    assert sums[32:40].tolist() == [2592] * 8 and sums[40] == 1080 and sums[41] == 3240, "CCE sums off their values"
    await env.send(packet)
    await env.enable()

    cases = []
    for cand in (narrow, wide):
        _, e, _ = resolved(cand)
        metric = model_attempt(bank, cand, RNTIS, J.Config(metric_thr=0xFFFF)).metric
        assert metric > 0, f"{cand}: winner metric 0"
        high = -(-256 * metric // e)
        assert (high * e) >> 8 >= metric > ((high - 1) * e) >> 8
        if e == 256:
            assert (high * e) >> 8 == metric, "the gate does not land on the metric"
        cases += [(cand, J.Config(metric_thr=high), ATT["HIT"]), (cand, J.Config(metric_thr=high - 1), ATT["GATED"])]
    for threshold in (1080, 1081, 2592, 2593):
        cases.append((None, J.Config(erase_thr=threshold), None))

    tag = 0x5300
    outcomes = {}
    for cand, config, want in cases:
        tag += 1
        listed = [cand] if cand is not None else [flat, split]
        posted = await run_one(env, PdcchJob(tag, RNTIS, listed, 8, 3, SCRAMBLE), bank, config,
                               f"METRIC_THR {config.metric_thr} ERASE_THR {config.erase_thr} on {len(listed)} "
                               f"entries")
        records = posted.expected.attempts
        if want is not None:
            assert records[0].status == want, f"{posted.label}: model status {records[0].status}"
        outcomes[config.erase_thr] = [(r.status, r.metric) for r in records]
    assert outcomes[2592][0][0] == ATT["HIT"] and outcomes[2593][0][0] == ATT["ERASED"], f"model {outcomes}"
    assert outcomes[1080][1] != outcomes[1081][1], f"erasing the weak CCE leaves the record as it was: {outcomes}"
    env.finish()


# METRICS ABOVE 4,095

# (first CCE, payload, noise sigma, noise seed) of AL16 DCIs for A = 12 at NORM_TARGET 31, found by a model-only
# search of seeds 0 to 11. The first pair has both metrics above 4,095 with the later one smaller, and the second
# has the earlier metric above 4,095 and the later one below it but above the earlier one less 4,096.
LARGE_CASES = [(0, 0, 96.0, 5), (16, 0, 96.0, 2), (32, 1, 96.0, 3), (48, 1, 72.0, 0)]
LARGE_THRESHOLDS = (9710, 0xFFFF)  # 9,710 x 1,728 is just above 2^24


def large_slot(rng):
    payloads = [random_payload(rng, 12), random_payload(rng, 12)]
    slot = SlotBuilder(rng, background=0.0)
    cands = []
    for first, which, sigma, seed in LARGE_CASES:
        cand = Candidate(first, 4, 12, first // 16)
        part = SlotBuilder(np.random.default_rng(seed), cces=16, background=0.0)
        part.dci(Candidate(0, 4, 12, cand.scramble), payloads[which], RNTIS[0], SCRAMBLE[cand.scramble], sigma=sigma)
        slot.place(first, part.llrs)
        cands.append(cand)
    return slot.packet(6), cands


@cocotb.test()
async def large_metric_dedup(dut):
    """Hits whose absolute metrics pass 4,095 under a gate of (METRIC_THR x E) >> 8 whose product passes 2^24.
    Deduplication must compare the whole 20-bit metrics, so a metric cut to 12 bits or saturated at 4,095 would
    keep the wrong member of a pair."""
    env = await start_env(dut, seed=506)
    rng = np.random.default_rng(506)
    packet, cands = large_slot(rng)
    bank = packet.bank()
    assert LARGE_THRESHOLDS[0] * 1728 >= 1 << 24
    await env.send(packet)
    await env.enable()
    for step, threshold in enumerate(LARGE_THRESHOLDS):
        config = J.Config(metric_thr=threshold, norm_target=31)
        full = [model_attempt(bank, cand, RNTIS, config) for cand in cands]
        metrics = [record.metric for record in full]
        assert all(record.status == ATT["HIT"] for record in full), f"model statuses {[r.status for r in full]}"
        first, second, third, fourth = metrics
        assert first > second > 4095 and third > 4095 > fourth > third - 4096, f"model metrics {metrics}"
        cocotb.log.info(f"METRIC_THR {threshold}: metrics {metrics}")

        def pairs(job):
            statuses = [(record.status, record.dup_of) for record in job.expected.attempts]
            assert statuses == [(ATT["DUPLICATE"], 1), (ATT["HIT"], 0), (ATT["DUPLICATE"], 3), (ATT["HIT"], 0)], \
                f"{job.label}: model {statuses}"

        await run_one(env, PdcchJob(0x5601 + step, RNTIS, cands, 8, 6, SCRAMBLE), bank, config,
                      f"large metrics at METRIC_THR {threshold}", check=pairs)
    env.finish()


# SHADOW MARGIN


def near_rnti_block(rng, cand, payload, sent, listed, strong=40, weak=3):
    """Port LLRs of a DCI for `sent`, with weak magnitudes where its codeword differs from the one for `listed`."""
    first = coded_bits(cand, payload, sent)
    second = coded_bits(cand, payload, listed)
    magnitude = np.where(first == second, strong, weak)
    return port_from_signs(cand, 1 - 2 * first, magnitude)


def shadow_gap(bank, cand, rntis, list_size):
    """PM_w - PM_q of the shadowing path in the model, with the margin at 0, or None when no path shadows."""
    k, e, n = resolved(cand)
    config = J.Config(shadow_margin=0)
    prepared, chan = J.front_end(bank.cce_block(cand.first_cce, cand.al), e, k, n, scramble_sequence(cand), config)
    assert prepared is None
    code = build_code(cand.a, e, n=n)
    out = decode(chan, code, Attempt(list_size, tuple(rntis), gate=config.gate(e), shadow_margin=0))
    return int(out.shadow_gap[0]) if out.shadowed[0] else None


# (candidate, RNTI sent, RNTI listed, list size)
SHADOW_CASES = [
    (Candidate(0, 2, 40, 0), 25172, 57940, 8),
    (Candidate(8, 1, 12, 1), 8426, 24810, 4),
]


@cocotb.test()
async def shadow_margin_edges(dut):
    """DCIs for RNTIs one bit away from a listed one, with SHADOW_MARGIN one below, at and one above the metric gap
    of the shadowing path, 0 and 4,095: NO_HIT with SHADOWED up to the gap, HIT above it. A shadowed attempt takes
    no part in deduplication, so a worse hit with its payload stays HIT. An RNTI value listed twice leaves two
    RNTIs in the winner's mask, so the hit has MULTI and the lower index."""
    env = await start_env(dut, seed=504)
    rng = np.random.default_rng(504)
    slot = SlotBuilder(rng)
    gaps = []
    payloads = []
    for cand, sent, listed, list_size in SHADOW_CASES:
        payloads.append(random_payload(rng, cand.a))
        slot.place(cand.first_cce, near_rnti_block(rng, cand, payloads[-1], sent, listed))
    # a noisy DCI for the listed RNTI with the payload of the first case, whose hit a shadowed attempt must not
    # mark DUPLICATE
    echo = Candidate(24, 2, 40, 3)
    slot.dci(echo, payloads[0], SHADOW_CASES[0][2], SCRAMBLE[3], sigma=20.0)
    twice = Candidate(16, 3, 40, 2)
    slot.dci(twice, random_payload(rng, 40), RNTIS[3], SCRAMBLE[2], sigma=6.0)
    packet = slot.packet(4)
    bank = packet.bank()
    for cand, sent, listed, list_size in SHADOW_CASES:
        gap = shadow_gap(bank, cand, (RNTIS[0], listed), list_size)
        assert gap is not None and gap >= 2, f"{cand}: model gap {gap}"
        gaps.append(gap)
    cocotb.log.info(f"shadow gaps {gaps}")
    await env.send(packet)
    await env.enable()

    margins = sorted({0, 4095} | {gap + step for gap in gaps for step in (-1, 0, 1)})
    for step, margin in enumerate(margins):
        config = J.Config(shadow_margin=margin)
        for case, ((cand, _, listed, list_size), gap) in enumerate(zip(SHADOW_CASES, gaps)):
            listed_cands = [cand, echo] if case == 0 else [cand]
            job = PdcchJob(0x5400 + 16 * step + list_size, (RNTIS[0], listed), listed_cands, list_size, 4, SCRAMBLE)
            posted = await run_one(env, job, bank, config, f"SHADOW_MARGIN {margin} gap {gap} L{list_size}")
            record = posted.expected.attempts[0]
            want = (ATT["NO_HIT"], True) if margin <= gap else (ATT["HIT"], False)
            assert (record.status, record.shadowed) == want, f"{posted.label}: model {record}"
            if margin > gap:
                assert record.rnti == 1, f"{posted.label}: the hit is not for the listed RNTI"
            if case == 0:
                other = posted.expected.attempts[1]
                want = ATT["HIT"] if margin <= gap else ATT["DUPLICATE"]
                assert other.status == want and other.metric > record.metric, f"{posted.label}: model {other}"

    rntis = (0x1111, RNTIS[3], 0x2222, RNTIS[3])
    posted = await run_one(env, PdcchJob(0x54F0, rntis, [twice], 8, 4, SCRAMBLE), bank, J.Config(),
                           "RNTI value listed twice")
    record = posted.expected.attempts[0]
    assert record.status == ATT["HIT"] and record.rnti == 1 and record.multi, f"{posted.label}: model {record}"
    env.finish()


# RATE RECOVERY


def clamp_order_signs(bits, n, traps):
    """Descrambled signs of a repeated code: at each trap position ten right copies, six wrong ones, then
    alternating copies, so the clamped sum in increasing k has the wrong sign and the plain sum the right one."""
    signs = 1 - 2 * np.asarray(bits, dtype=np.int64)
    for m in traps:
        for j, k in enumerate(range(m, len(bits), n)):
            wrong = 10 <= j < 16 or j >= 16 and j % 2 == 1
            signs[k] = -signs[k] if wrong else signs[k]
    return signs


def cancel_signs(bits, n, zeros):
    """Signs whose copies alternate at the positions in zeros, so that their repetition sums are exactly 0."""
    signs = 1 - 2 * np.asarray(bits, dtype=np.int64)
    for m in zeros:
        for j, k in enumerate(range(m, len(bits), n)):
            signs[k] = signs[m] if j % 2 == 0 else -signs[m]
    return signs


def other_recovery(y_copies, n, reverse=False, clamp=True):
    """Repetition sum of descrambled read-out LLRs in another order, or without the clamp of each addition."""
    e = len(y_copies)
    order = range(e - 1, -1, -1) if reverse else range(e)
    y = np.zeros(n, dtype=np.int64)
    for k in order:
        y[k % n] = y[k % n] + y_copies[k]
        if clamp:
            y[k % n] = np.clip(y[k % n], -MAG_MAX, MAG_MAX)
    return np.clip(y, -MAG_MAX, MAG_MAX)


def rate_slot(rng):
    """Repetition whose clamp order decides the sign of six positions, repetition sums that cancel to 0, zeros
    under shortening and puncturing, each with exactly K and K - 1 nonzero recovered LLRs, and DCIs on unaligned
    candidates. Returns the packet and the candidate list with the nonzero count each entry is built for."""
    slot = SlotBuilder(rng)
    entries = []

    clamp = Candidate(0, 4, 8, 0, n=64)
    bits = coded_bits(clamp, random_payload(rng, 8), RNTIS[0])
    traps = rng.choice(64, 6, replace=False)
    slot.place(0, port_from_signs(clamp, clamp_order_signs(bits, 64, traps), 60))
    entries.append((clamp, None))

    for first, zeros in ((16, 32), (32, 33)):
        cand = Candidate(first, 4, 8, 1, e=1664, n=64)
        bits = coded_bits(cand, random_payload(rng, 8), RNTIS[1])
        slot.place(first, port_from_signs(cand, cancel_signs(bits, 64, rng.choice(64, zeros, replace=False)), 60))
        entries.append((cand, 64 - zeros))

    for first, cand_a, e, rnti in ((48, 60, 180, 2), (52, 20, 200, 3)):
        for offset, nonzero in ((0, cand_a + 24), (2, cand_a + 23)):
            cand = Candidate(first + offset, 1, cand_a, offset // 2 + 2, e=e)
            signs = 1 - 2 * coded_bits(cand, random_payload(rng, cand_a), RNTIS[rnti])
            signs[rng.choice(e, e - nonzero, replace=False)] = 0
            slot.place(cand.first_cce, port_from_signs(cand, signs, 40))
            entries.append((cand, nonzero))

    # E = 300 of AL8 reads into the first three CCEs alone. Zeros there with strong CCEs after them are ERASED by
    # the nonzero count, and a DCI there with zero CCEs after them is normalized over those three.
    empty_read = Candidate(76, 3, 40, 0, e=300)
    slot.zero(76, 3)
    slot.noise(79, 5, sigma=30.0)
    entries.append((empty_read, 0))
    short_read = Candidate(88, 3, 40, 1, e=300)
    slot.dci(short_read, random_payload(rng, 40), RNTIS[5], SCRAMBLE[1], sigma=10.0)
    slot.zero(91, 5)
    entries.append((short_read, None))

    for cand in (Candidate(57, 2, 20, 0), Candidate(61, 1, 30, 1), Candidate(67, 3, 60, 2), Candidate(101, 4, 40, 3),
                 Candidate(119, 0, 12, 0)):
        slot.dci(cand, random_payload(rng, cand.a), RNTIS[4], SCRAMBLE[cand.scramble], sigma=4.0)
        entries.append((cand, None))
    return slot.packet(5), entries


def check_rate_case(bank, entries, result, config, label):
    """The model must reach every corner the slot was built for."""
    problems = []
    for c, (cand, nonzero) in enumerate(entries):
        k, e, n = resolved(cand)
        record = result.attempts[c]
        if c == 0:
            copies = readout(bank, cand, config)
            assert np.abs(copies).tolist() == [31] * e, f"{label}: clamp case read-out is not 31 everywhere"
            code = build_code(cand.a, e, n=n)
            attempt = Attempt(8, RNTIS, gate=config.gate(e), shadow_margin=config.shadow_margin)
            model_y, _ = rate_recover(copies, code)
            for name, y in (("reverse order", other_recovery(copies, n, reverse=True)),
                            ("clamp at the end", other_recovery(copies, n, clamp=False))):
                chan = np.zeros(n, dtype=np.int64)
                chan[code.pattern] = y
                out = decode(chan, code, attempt).frame(0)
                if (out["status"], out["abs_metric"]) == (record.status, record.metric):
                    problems.append(f"clamp case: a sum in {name} gives the same record")
            if record.status == ATT["ERASED"]:
                problems.append("clamp case is ERASED")
        elif nonzero is not None:
            rm = select_rm_mode(e, k, n)
            code = build_code(cand.a, e, n=n)
            _, count = rate_recover(readout(bank, cand, config), code)
            if int(count) != nonzero:
                problems.append(f"entry {c}: {int(count)} nonzero recovered LLRs, built for {nonzero}")
            want_erased = nonzero < k
            if (record.status == ATT["ERASED"]) != want_erased:
                problems.append(f"entry {c}: status {record.status} at {nonzero} nonzero of K = {k}")
            if c in (1, 2) and rm != RM_REPEAT or c in (3, 4) and rm != RM_SHORTEN or c in (5, 6) and \
                    rm != RM_PUNCTURE:
                problems.append(f"entry {c}: rate matching {rm}")
        elif record.status != ATT["HIT"]:
            problems.append(f"entry {c} is not a HIT")
    assert not problems, f"{label}: the model misses the case: {problems}"


@cocotb.test()
async def rate_recovery_edges(dut):
    """Repetition sums clamped in increasing k where another order or a clamp at the end flips the sign,
    repetition sums that cancel to 0, shortened and punctured codes with exactly K and K - 1 nonzero recovered
    LLRs (ERASED only below K), zero read-out CCEs before nonzero ones that E does not reach, and DCIs on candidates
    not aligned to their aggregation level."""
    env = await start_env(dut, seed=505)
    rng = np.random.default_rng(505)
    packet, entries = rate_slot(rng)
    bank = packet.bank()
    config = J.Config(norm_target=31)
    await env.send(packet)
    await env.enable()
    cands = [cand for cand, _ in entries]
    posted = await run_one(env, PdcchJob(0x5501, RNTIS, cands, 8, 5, SCRAMBLE), bank, config, "rate recovery",
                           check=lambda job: check_rate_case(bank, entries, job.expected, config, job.label))
    cocotb.log.info(f"rate recovery model records {describe(posted.expected)}")

    # At NORM_TARGET 8 the scale of the short read-out shows whether its five zero CCEs were left out.
    config = J.Config()
    short_read = entries[8][0]
    kept = model_attempt(bank, short_read, RNTIS, config)
    counted = model_attempt(bank, short_read, RNTIS, J.Config(erase_thr=0))
    assert kept.status == ATT["HIT"] and (kept.metric, kept.leaves) != (counted.metric, counted.leaves), \
        f"normalizing over all eight CCEs gives the same record: {kept}"
    await run_one(env, PdcchJob(0x5502, RNTIS, [short_read, entries[7][0]], 4, 5, SCRAMBLE), bank, config,
                  "read-out of three CCEs")
    env.finish()


# PYTEST


TESTS = ["dedup_keys", "dedup_at_deadline", "gate_and_erase_edges", "large_metric_dedup", "shadow_margin_edges",
         "rate_recovery_edges"]


@pytest.mark.top
@pytest.mark.parametrize("name", TESTS)
def test_top_spec_decode(name):
    run_top("test_top_spec_decode", name)
