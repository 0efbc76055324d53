import cocotb
import numpy as np
import py3gpp
import pytest

from kal_pytest import run_top
from kal_model import job as J
from kal_model.construction import LEAF_FROZEN, RM_PUNCTURE, RM_REPEAT, RM_SHORTEN, build_code, select_log2_n, \
    select_rm_mode
from kal_model.encoder import uci_pc_counts
from kal_model.frontend import CCE_LLRS, candidate_readout, gold_sequence, pdcch_c_init
from kal_model.job import ATT, Candidate, LlrPacket, PbchJob, PdcchJob, UciJob
from kal_model.job_stim import SlotBuilder, random_payload
from kal_model.scl import Attempt, decode
from kal_rings_env import RingsEnv, rate_matching_class, uci_blocks, uci_code_length
from kal_top_env import REGS

# RNTI values of both 16-bit extremes, index r at descriptor entry r
RNTIS = (0x0000, 0xFFFF, 0x1234, 0xBEEF, 0x4A4A, 0x8000, 0x7FFF, 0x0F0F)
# n_ID and n_RNTI at both extremes, so c_init reaches 2^31 - 1 and 0
SCRAMBLE = ((0xFFFF, 0xFFFF), (0, 0), (1007, 0x0001), (41, 0x8000))
RM_NAMES = {RM_REPEAT: "repetition", RM_PUNCTURE: "puncturing", RM_SHORTEN: "shortening"}
BANK_CCES = J.CCES_PER_BANK
RESERVED_CAUSE = 1 << 10  # reserved cause bit and its counter, both read 0
RESERVED_COUNTER = 0x0E0

# STIMULUS


def resolved(cand):
    """K, E and N of a candidate entry by the specification's rules."""
    k = cand.a + 24
    e = cand.e or CCE_LLRS * cand.al
    n = cand.n or 1 << select_log2_n(e, k, 9)
    return k, e, n


def peer_dci_bits(payload, rnti, e, n):
    """DCI chain of 38.212 clause 7.3 on py3gpp parts. nrPolarEncode takes no pre-freezing, so E >= N only."""
    assert e >= n
    c = py3gpp.nrCRCEncode(np.concatenate([np.ones(24, dtype=np.int64), payload]), "24C", rnti)[24:, 0]
    x = py3gpp.nrPolarEncode(c.astype(np.int64), e, nmax=n.bit_length() - 1, iil=True)
    return np.asarray(py3gpp.nrRateMatchPolar(x, len(c), e, ibil=False), dtype=np.int64)


def place_dci(slot, cand, payload, rnti, amplitude=24.0, sigma=0.0):
    """Places a DCI and, where py3gpp can encode the code, checks the model's coded bits against it."""
    bits = slot.dci(cand, payload, rnti, SCRAMBLE[cand.scramble], amplitude=amplitude, sigma=sigma)
    _, e, n = resolved(cand)
    if e >= n:
        want = peer_dci_bits(payload, rnti, e, n)
        assert np.array_equal(bits, want), f"model DCI bits differ from py3gpp for {cand}"
    return bits


def expect_hits(result, payloads, label):
    """A clean DCI must be a HIT with its own payload in the model, or the stimulus misses its corner."""
    for index, payload in payloads.items():
        record = result.attempts[index]
        assert record.status == ATT["HIT"], f"{label}: attempt {index} is {record.status} in the model, not HIT"
        assert np.array_equal(record.payload, payload), f"{label}: model payload of attempt {index} differs"


async def start_env(dut, seed):
    env = RingsEnv(dut, seed=seed)
    await env.start()
    await env.setup_rings(high_size=5, low_size=5)
    return env


async def run_jobs(env, jobs, timeout=200_000):
    """Waits until every posted job of both rings has retired, then checks the records of jobs."""
    for ring in (0, 1):
        count = sum(job.ring == ring for job in env.jobs)
        await env.wait_consumer(ring, count % (1 << env.ring_size[ring]), timeout=timeout, poll=32)
    await env.wait_idle()
    env.check_results(jobs)


# PDCCH CODE CORNERS

# (candidate, N, rate matching) of entries whose code sits at a limit or a switching point
CODE_CORNERS = [
    (Candidate(0, 0, 1, 0), 128, RM_PUNCTURE),  # smallest A, K = 25
    (Candidate(1, 1, 140, 1, e=164), 256, RM_SHORTEN),  # largest A at E = K
    (Candidate(3, 1, 140, 2), 256, RM_SHORTEN),  # largest A at AL 2
    (Candidate(5, 0, 8, 3, n=32), 32, RM_REPEAT),  # K = N, no frozen bit
    (Candidate(6, 0, 20, 0, n=512), 512, RM_PUNCTURE),  # explicit N = 512 far above E
    (Candidate(8, 3, 20, 1, n=256), 256, RM_REPEAT),  # explicit N = 256 below the rule's 512
    (Candidate(16, 1, 46, 2, e=160), 256, RM_PUNCTURE),  # 16K = 7E
    (Candidate(18, 1, 47, 3, e=160), 256, RM_SHORTEN),  # 16K = 7E + 16
    (Candidate(20, 2, 40, 0, e=256), 256, RM_REPEAT),  # E = N, a single copy
    (Candidate(24, 2, 40, 1, e=255), 256, RM_PUNCTURE),  # E = N - 1
    (Candidate(28, 2, 100, 2, e=255), 256, RM_SHORTEN),  # E = N - 1
    (Candidate(32, 1, 56, 3, e=144), 128, RM_REPEAT),  # 8E = 9 x 2^7 and 16K < 9E
    (Candidate(34, 1, 57, 0, e=144), 256, RM_SHORTEN),  # 16K = 9E
    (Candidate(36, 1, 56, 1, e=145), 256, RM_SHORTEN),  # 8E above 9 x 2^7
]


@cocotb.test()
async def pdcch_code_corners(dut):
    """PDCCH entries at the limits of A, E and N and at each switching point of N selection and rate matching."""
    env = await start_env(dut, seed=301)
    rng = np.random.default_rng(301)
    slot = SlotBuilder(rng)
    cands = []
    payloads = {}
    for c, (cand, n, mode) in enumerate(CODE_CORNERS):
        k, e, got_n = resolved(cand)
        assert (got_n, select_rm_mode(e, k, got_n)) == (n, mode), f"{cand} resolves to N={got_n} {RM_NAMES[select_rm_mode(e, k, got_n)]}"
        payloads[c] = random_payload(rng, cand.a)
        place_dci(slot, cand, payloads[c], RNTIS[c % 8])
        cands.append(cand)
    packet = slot.packet(31)
    await env.send(packet)
    bank = packet.bank()
    config = J.Config()
    jobs = []
    # The smallest list takes only the limits of A, E and N, which keeps the run short.
    for list_size, count in ((8, len(cands)), (2, 5)):
        job = PdcchJob(0x3100 + list_size, RNTIS, cands[:count], list_size, 31, SCRAMBLE)
        posted = await env.post_decode(job, bank, config, f"code corners L{list_size}")
        expect_hits(posted.expected, {c: payloads[c] for c in range(count)}, posted.label)
        jobs.append(posted)
    await env.enable()
    await run_jobs(env, jobs)
    env.finish()


# RNTI COUNTS


@cocotb.test()
async def pdcch_rnti_counts(dut):
    """RNTI_COUNT 1 to 8: a DCI for the last listed RNTI hits with its index, and a DCI for the RNTI in the first
    entry past RNTI_COUNT does not."""
    env = await start_env(dut, seed=302)
    rng = np.random.default_rng(302)
    slot = SlotBuilder(rng)
    cands = [Candidate(r, 0, 20, r % 4) for r in range(8)]
    payloads = {}
    for r, cand in enumerate(cands):
        payloads[r] = random_payload(rng, cand.a)
        place_dci(slot, cand, payloads[r], RNTIS[r], sigma=4.0)
    packet = slot.packet(32)
    await env.send(packet)
    bank = packet.bank()
    config = J.Config()
    jobs = []
    for count in range(1, 9):
        chosen = [cands[count - 1]] + ([cands[count]] if count < 8 else [])
        job = PdcchJob(0x3200 + count, RNTIS, chosen, (2, 4, 8)[count % 3], 32, SCRAMBLE, rnti_count=count)
        posted = await env.post_decode(job, bank, config, f"RNTI_COUNT {count}")
        listed = posted.expected.attempts[0]
        assert listed.status == ATT["HIT"] and listed.rnti == count - 1, f"{posted.label}: model {listed}"
        assert np.array_equal(listed.payload, payloads[count - 1])
        if count < 8:
            assert posted.expected.attempts[1].status != ATT["HIT"], f"{posted.label}: model hits an unlisted RNTI"
        jobs.append(posted)
    await env.enable()
    await run_jobs(env, jobs)
    env.finish()


# LLR FORMAT AND READ-OUT LIMITS


def full_scale(bits, sequence):
    """Port LLRs at both ends of the 8-bit range: +127 for bit 0 and -128 for bit 1."""
    return np.where((bits ^ sequence) == 1, -128, 127)


def extremes_slot(rng):
    """One slot at the limits of the LLR format. Returns the packet, the candidates and the clean DCI payloads."""
    slot = SlotBuilder(rng)
    cands = [
        Candidate(0, 4, 40, 0),  # AL16 at full scale, the largest magnitude sum S
        Candidate(16, 4, 8, 1, n=32),  # 54 copies of each LLR at full scale, repetition sum at its clamp
        Candidate(32, 3, 40, 2),  # an eighth of the bytes with tkeep low
        Candidate(40, 3, 60, 3),  # strong and weak LLRs mixed, read-out clamped at 31 for large targets
        Candidate(48, 0, 12, 0),  # one CCE of -128, the largest CCE sum
        Candidate(49, 0, 12, 1),  # all zero
        Candidate(50, 1, 30, 2),  # magnitude 1 everywhere
    ]
    payloads = {}
    keep = np.ones(BANK_CCES * CCE_LLRS, dtype=np.int64)
    for c in (0, 1, 2, 3):
        cand = cands[c]
        payloads[c] = random_payload(rng, cand.a)
        _, e, _ = resolved(cand)
        bits = place_dci(slot, cand, payloads[c], RNTIS[c])
        sequence = gold_sequence(pdcch_c_init(SCRAMBLE[cand.scramble][1], SCRAMBLE[cand.scramble][0]), e)
        values = full_scale(bits, sequence)
        if c == 3:
            values = np.where(np.arange(e) % 3 == 0, values, np.sign(values) * 3)
        slot.place(cand.first_cce, values)
    dropped = CCE_LLRS * 32 + np.flatnonzero(rng.random(CCE_LLRS * 8) < 0.125)
    keep[dropped] = 0
    slot.llrs[dropped] = -128  # dropped by tkeep, so the value must not show
    slot.place(48, np.full(CCE_LLRS, -128))
    slot.zero(49)
    slot.place(50, np.where(rng.integers(0, 2, 2 * CCE_LLRS) == 1, -1, 1))
    packet = LlrPacket(slot=33, llrs=slot.packet(33).llrs, keep=keep)
    return packet, cands, payloads


# (label, METRIC_THR, ERASE_THR, NORM_TARGET, SHADOW_MARGIN)
READOUT_CONFIGS = [
    ("reset values", 512, 1, 8, 16),
    ("NORM_TARGET 31", 512, 1, 31, 16),
    ("NORM_TARGET 1", 512, 1, 1, 16),
    ("ERASE_THR 0 and METRIC_THR 65535", 65535, 0, 8, 0),
    ("ERASE_THR 16383", 512, 16383, 8, 16),
    ("METRIC_THR 0", 0, 1, 8, 4095),
]


@cocotb.test()
async def llr_extremes(dut):
    """Port LLRs of -128 and +127, tkeep low, the largest CCE and candidate sums, and the read-out registers at
    both ends of their ranges."""
    env = await start_env(dut, seed=303)
    rng = np.random.default_rng(303)
    packet, cands, payloads = extremes_slot(rng)
    bank = packet.bank()
    sums = bank.sums()
    assert sums[48] == 13_716 and sums[:16].sum() == 16 * 13_716 and sums[49] == 0
    _, mixed = candidate_readout(bank.cce_block(40, 8), 864, 1, 31)
    weak = np.arange(864) % 3 != 0
    assert np.abs(mixed).max() == 31 and np.abs(mixed[weak]).min() >= 1, "read-out clamp at 31 not reached"
    await env.send(packet)
    await env.enable()
    for step, (label, metric_thr, erase_thr, norm_target, shadow_margin) in enumerate(READOUT_CONFIGS):
        await env.configure(metric_thr=metric_thr, erase_thr=erase_thr, norm_target=norm_target,
                            shadow_margin=shadow_margin)
        config = J.Config(metric_thr=metric_thr, erase_thr=erase_thr, norm_target=norm_target,
                          shadow_margin=shadow_margin)
        job = PdcchJob(0x3300 + step, RNTIS[:4], cands, (8, 4, 2)[step % 3], 33, SCRAMBLE)
        posted = await env.post_decode(job, bank, config, label)
        statuses = [record.status for record in posted.expected.attempts]
        cocotb.log.info(f"{label}: model statuses {statuses}")
        if step == 0:
            expect_hits(posted.expected, payloads, label)
        if erase_thr > 13_716:
            assert statuses[5] == ATT["ALL_ZERO"] and statuses.count(ATT["ERASED"]) == len(cands) - 1
        # The registers are sampled at the job start, so the next value waits for this job to retire.
        await run_jobs(env, [posted])
    env.finish()


# PBCH


def pbch_coded(trblk, sfn, hrf, l_max, extra, n_id_cell):
    """38.212 clauses 7.1.1 to 7.1.5 with the three bits after the half-frame bit set, which nrBCH leaves at 0.

    The payload steps follow nrBCH, and the CRC, polar code and rate matching are py3gpp's.
    """
    g = J.PBCH_INTERLEAVER
    a = np.zeros(J.PBCH_A, dtype=np.int64)
    j_sfn, j_other = 0, 14
    for i in range(24):
        if 1 <= i <= 6:
            a[g[j_sfn]] = trblk[i]
            j_sfn += 1
        else:
            a[g[j_other]] = trblk[i]
            j_other += 1
    for bit in range(4):
        a[g[j_sfn + bit]] = sfn >> (3 - bit) & 1
    a[g[10]] = hrf
    for bit in range(3):
        a[g[11 + bit]] = extra[bit]

    plain = {g[7], g[8], g[10]} | ({g[11], g[12], g[13]} if l_max == 64 else set())
    m = J.PBCH_A - 3 if l_max in (4, 8) else J.PBCH_A - 6
    v = 2 * a[g[7]] + a[g[8]]
    sequence = np.asarray(py3gpp.nrPBCHPRBS(n_id_cell, 0, J.PBCH_A * 100), dtype=np.int64)[v * m:]
    j = 0
    for i in range(J.PBCH_A):
        if i not in plain:
            a[i] ^= sequence[j]
            j += 1
    bits = py3gpp.nrCRCEncode(a, "24C")[:, 0].astype(np.int64)
    encoded = py3gpp.nrPolarEncode(bits, 0, nmax=9, iil=True)
    return np.asarray(py3gpp.nrRateMatchPolar(encoded, 0, J.PBCH_E, ibil=False), dtype=np.int64)


def pbch_cases(rng):
    """Every SFN pair that selects the payload scrambling, with both half frames, at each L_MAX."""
    cases = []
    for l_max in (4, 8, 64):
        for v in range(4):
            for hrf in (0, 1):
                index = len(cases)
                high_sfn = (0, 0x7F, int(rng.integers(0, 128)))[index % 3]
                sfn = high_sfn << 3 | v << 1 | (hrf ^ v) & 1
                trblk = (np.zeros(24), np.ones(24), rng.integers(0, 2, 24))[(index // 3) % 3].astype(np.int64)
                extra = [index >> bit & 1 for bit in range(3)]
                n_id_cell = (0, 1007, int(rng.integers(0, 1008)))[index % 3]
                used = 3 if l_max == 4 else 7
                ssb_v = int(rng.integers(0, used + 1))
                if l_max == 64:
                    ssb_index = 0xC0 | extra[0] << 5 | extra[1] << 4 | extra[2] << 3 | ssb_v
                else:
                    ssb_index = (0xFF & ~used) | ssb_v  # bits above the used ones are set and ignored
                cases.append(dict(l_max=l_max, sfn=sfn, hrf=hrf, trblk=trblk, extra=extra, n_id_cell=n_id_cell,
                                  ssb_index=ssb_index, v=ssb_v))
    return cases


@cocotb.test()
async def pbch_patterns(dut):
    """PBCH at each L_MAX with each value of the SFN bits that select the payload scrambling, both half frames,
    the three bits after the half-frame bit, SSB_INDEX bits above the used ones, and N_ID_CELL 0 and 1007."""
    env = await start_env(dut, seed=304)
    rng = np.random.default_rng(304)
    config = J.Config()
    cases = pbch_cases(rng)
    for part in range(0, len(cases), 16):
        slot = SlotBuilder(rng)
        number = 40 + part // 16
        chosen = cases[part:part + 16]
        for c, case in enumerate(chosen):
            coded = pbch_coded(case["trblk"], case["sfn"], case["hrf"], case["l_max"], case["extra"],
                               case["n_id_cell"])
            if not any(case["extra"]):
                peer = py3gpp.nrBCH(case["trblk"], case["sfn"], case["hrf"], case["l_max"], 0, case["n_id_cell"])
                assert np.array_equal(coded, np.asarray(peer, dtype=np.int64)), "PBCH chain differs from nrBCH"
            sequence = np.asarray(py3gpp.nrPBCHPRBS(case["n_id_cell"], case["v"], J.PBCH_E), dtype=np.int64)
            slot.pbch(8 * c, coded, case["n_id_cell"], case["ssb_index"], case["l_max"],
                      sigma=(0.0, 6.0)[c % 2], sequence=sequence)
        packet = slot.packet(number)
        await env.send(packet)
        bank = packet.bank()
        for c, case in enumerate(chosen):
            sfn = case["sfn"]
            want = np.concatenate([case["trblk"], [sfn >> 3 & 1, sfn >> 2 & 1, sfn >> 1 & 1, sfn & 1, case["hrf"]],
                                   case["extra"]]).astype(np.int64)
            job = PbchJob(0x3400 + part + c, 8 * c, case["n_id_cell"], case["ssb_index"], case["l_max"],
                          (2, 4, 8)[c % 3], number)
            label = (f"PBCH L_MAX {case['l_max']} SFN {sfn} HRF {case['hrf']} bits {case['extra']} "
                     f"SSB_INDEX 0x{case['ssb_index']:02x}")
            posted = await env.post_decode(job, bank, config, label)
            record = posted.expected.attempts[0]
            assert record.status == ATT["HIT"], f"{label}: model status {record.status}"
            assert np.array_equal(record.payload, want), f"{label}: model payload differs from the encoded one"
        await env.enable()
        await run_jobs(env, env.jobs[part:])
    env.finish()


# UCI

# (A, E, N field, N, rate matching, n_PC^wm) at the limits of each CRC branch and at the encoder's switching points
UCI_CORNERS = [
    (19, 28, 0, 32, "shortening", 0),  # CRC-6, largest A at its smallest E
    (20, 8192, 0, 256, "repetition", 0),  # CRC-11, smallest A at the largest E
    (12, 21, 1024, 1024, "shortening", 0),  # smallest E at the largest N, 21 positions left
    (20, 31, 1024, 1024, "shortening", 0),
    (21, 40, 32, 32, "repetition", 0),  # N = K, no frozen bit
    (12, 207, 0, 256, "puncturing", 0),  # E - K + 3 = 192
    (12, 208, 0, 256, "puncturing", 1),
    (19, 214, 0, 256, "puncturing", 0),
    (19, 215, 0, 256, "puncturing", 1),
    (15, 48, 0, 64, "puncturing", 0),  # 16K = 7E with K = A + 6
    (16, 48, 0, 64, "shortening", 0),
    (59, 160, 0, 256, "puncturing", 0),  # 16K = 7E with CRC-11
    (60, 160, 0, 256, "shortening", 0),
    (100, 1024, 0, 1024, "repetition", 0),  # E = N
    (100, 1023, 0, 1024, "puncturing", 0),
    (700, 1023, 0, 1024, "shortening", 0),
    (69, 144, 0, 128, "repetition", 0),  # 8E = 9 x 2^7 and 16K < 9E
    (70, 144, 0, 256, "shortening", 0),  # 16K = 9E
    (69, 145, 0, 256, "shortening", 0),
    (359, 1088, 0, 1024, "repetition", 0),  # largest A without segmentation at E = 1,088
    (20, 33, 0, 64, "shortening", 0),  # one coded bit in the last beat
    (12, 8191, 0, 256, "repetition", 1),
]
# (A, E, N field, N, rate matching) of two-block jobs, N and rate matching per block from K_r and E_r
UCI_TWO_BLOCK_CORNERS = [
    (360, 1088, 0, 512, "repetition"),  # segmentation at both thresholds
    (361, 1091, 0, 512, "repetition"),  # odd A and odd E, filler bit and a 0 after the blocks
    (1013, 1036, 0, 1024, "shortening"),  # smallest A segmented at any E, E = 2 K_r
    (1706, 1728, 0, 1024, "shortening"),  # largest A at E = 2 K_r
    (1706, 8192, 0, 1024, "repetition"),  # largest A at the largest E
    (400, 2000, 0, 1024, "puncturing"),
    (360, 1088, 256, 256, "repetition"),  # explicit N between K_r and A + 11
]
# (A, E, N field, job status) of jobs that send no packet
UCI_REFUSED = [
    (12, 20, 0, J.JOB_MALFORMED),  # E one below K + n_PC
    (19, 27, 0, J.JOB_MALFORMED),
    (20, 30, 0, J.JOB_MALFORMED),
    (12, 8193, 0, J.JOB_MALFORMED),  # E above 8,192
    (359, 8193, 0, J.JOB_MALFORMED),
    (40, 100, 2048, J.JOB_MALFORMED),  # N above 1,024
    (21, 40, 16, J.JOB_MALFORMED),  # N below 32
    (1013, 5, 0, J.JOB_MALFORMED),  # segmentation decided before the E and N checks
    (1013, 1035, 0, J.JOB_MALFORMED),  # E = 2 K_r - 1
    (360, 1100, 48, J.JOB_MALFORMED),  # N not a power of two in a two-block job
    (360, 1088, 128, J.JOB_MALFORMED),  # N below K_r
    (1706, 1100, 0, J.JOB_MALFORMED),  # largest A, E below 2 K_r
    (1706, 8193, 0, J.JOB_MALFORMED),
    (1707, 1100, 0, J.JOB_MALFORMED),  # A above 1,706
]


@cocotb.test()
async def uci_corners(dut):
    """UCI at the limits of A, E and N of both CRC branches and of two code blocks, at the n_PC^wm switch and at the
    rate-matching and N selection switching points, against the model and the py3gpp chain, and the jobs refused at
    each limit."""
    env = await start_env(dut, seed=305)
    rng = np.random.default_rng(305)
    for a, e, n, code_length, mode, watermark in UCI_CORNERS:
        k = a + (6 if a <= 19 else 11)
        assert uci_blocks(a, e) == 1, f"A={a} E={e} is segmented"
        got = (uci_code_length(a, e, n), rate_matching_class(k, e, code_length), uci_pc_counts(a, e)[1])
        assert got == (code_length, mode, watermark), f"A={a} E={e} N={n} reaches {got}"
    for a, e, n, code_length, mode in UCI_TWO_BLOCK_CORNERS:
        k_r = (a + 1) // 2 + 11
        got = (uci_blocks(a, e), uci_code_length(a, e, n), rate_matching_class(k_r, e // 2, code_length))
        assert got == (2, code_length, mode), f"A={a} E={e} N={n} reaches {got}"
    corners = [corner[:3] for corner in UCI_CORNERS + UCI_TWO_BLOCK_CORNERS]
    cases = corners + [refused[:3] for refused in UCI_REFUSED]
    status_want = [J.JOB_OK] * len(corners) + [refused[3] for refused in UCI_REFUSED]
    order = rng.permutation(len(cases))
    jobs = []
    await env.enable()
    for count, c in enumerate(order):
        a, e, n = cases[c]
        posted = await env.post_uci(0x3500 + int(c), random_payload(rng, a), e, n)
        assert posted.expected.status == status_want[c], f"{posted.label}: model status {posted.expected.status}"
        jobs.append(posted)
        if count % 16 == 15:
            await run_jobs(env, [])
    await run_jobs(env, jobs)
    await env.wait_uci_sent()
    env.check_uci_stream(jobs)
    env.finish()


# DESCRIPTOR EDGES

# (candidate, N, rate matching) of well-formed entries at the edges of K, E and N
EDGE_CANDIDATES = [
    (Candidate(0, 0, 1, 0, e=25), 32, RM_SHORTEN),  # K = E, N = 32 by selection
    (Candidate(1, 0, 8, 1, e=32), 32, RM_REPEAT),  # K = E = N = 32
    (Candidate(2, 0, 40, 2, e=64), 64, RM_REPEAT),  # K = E = N = 64 by selection
    (Candidate(3, 0, 84, 3), 128, RM_SHORTEN),  # largest A at AL 1, K = E = 108
    (Candidate(4, 2, 104, 0, n=128), 128, RM_REPEAT),  # explicit N = K = 128
    (Candidate(8, 2, 140, 1, e=384), 512, RM_PUNCTURE),  # 4E = 3N, where the low-index pre-freezing bound changes
    (Candidate(12, 2, 140, 2, e=383), 512, RM_PUNCTURE),
    (Candidate(16, 2, 137, 3, e=368), 512, RM_PUNCTURE),  # 16K = 7E
    (Candidate(20, 2, 138, 0, e=368), 512, RM_SHORTEN),
    (Candidate(24, 1, 140, 1, e=164, n=512), 512, RM_SHORTEN),  # largest K, 348 positions shortened
    (Candidate(26, 1, 59, 2, e=192), 256, RM_PUNCTURE),  # 4E = 3N
    (Candidate(28, 1, 59, 3, e=191), 256, RM_PUNCTURE),
    (Candidate(30, 0, 17, 0, e=96), 128, RM_PUNCTURE),  # 4E = 3N
    (Candidate(31, 0, 17, 1, e=95), 128, RM_PUNCTURE),
    (Candidate(32, 4, 8, 2), 256, RM_REPEAT),  # 8K = 2^8
    (Candidate(48, 4, 9, 3), 512, RM_REPEAT),
    (Candidate(64, 4, 8, 0, n=32), 32, RM_REPEAT),
    (Candidate(80, 4, 40, 1, e=1728), 512, RM_REPEAT),  # E field at 108 x AL
    (Candidate(112, 4, 20, 2), 512, RM_REPEAT),  # ends on the last CCE
]
# Entries that fail one attempt-level check at its limit. The wide values would pass if a field were cut to the
# width of its legal range.
EDGE_MALFORMED = [
    Candidate(0, 0, 1, 0, e=24),  # E = K - 1 at the smallest K
    Candidate(3, 0, 85, 1),  # resolved E = 108 = K - 1
    Candidate(80, 4, 40, 2, e=1729),  # E one above 108 x AL
    Candidate(8, 2, 140, 3, n=128),  # N below the largest K
    Candidate(113, 4, 20, 0),  # one CCE past the bank
    Candidate(32, 3, 40, 1, n=0x8000),
    Candidate(32, 3, 40, 2, e=0x4000),
    Candidate(32, 3, 40, 3, e=0x4000 | 864),
    Candidate(32, 3, 0xFF, 0),
]


def edge_decode_jobs(listed):
    """(job, job status) of the high ring: the entries of listed, and job-level failures at the limits of their
    fields between the well-formed jobs."""
    firsts = [cand for cand, _, _ in EDGE_CANDIDATES[:8]]
    lasts = [cand for cand, _, _ in EDGE_CANDIDATES[8:]]
    return [
        (PdcchJob(0x3601, RNTIS, listed, 8, 36, SCRAMBLE), J.JOB_OK),
        (PdcchJob(0x3602, RNTIS, firsts, 2, 36, SCRAMBLE, mode=0xF4), J.JOB_MALFORMED),
        (PdcchJob(0x3603, RNTIS, firsts, 4, 36, SCRAMBLE), J.JOB_OK),
        (PdcchJob(0x3604, RNTIS, firsts, 4, 36, SCRAMBLE, mode=0x0F), J.JOB_MALFORMED),
        (PdcchJob(0x3605, RNTIS, firsts, 4, 36, SCRAMBLE, rnti_count=0x81), J.JOB_MALFORMED),
        (PdcchJob(0x3606, RNTIS, firsts, 4, 36, SCRAMBLE, cand_count=0x41), J.JOB_MALFORMED),
        (PbchJob(0x3607, first_cce=0, n_id_cell=5, l_max=0x48, slot=36), J.JOB_MALFORMED),
        (PbchJob(0x3608, first_cce=0, n_id_cell=0x8000 | 1007, slot=36), J.JOB_MALFORMED),
        (PdcchJob(0x3609, RNTIS, lasts, 2, 36, SCRAMBLE), J.JOB_OK),
    ]


# (A, E, N field, N) of UCI jobs at the switching points of N selection and rate matching
EDGE_UCI = [
    (13, 36, 0, 32),  # 8E = 9 x 2^5 and 16K < 9E
    (12, 37, 0, 64),
    (20, 72, 0, 64),  # 8E = 9 x 2^6
    (20, 73, 0, 128),
    (100, 288, 0, 256),  # 8E = 9 x 2^8
    (100, 289, 0, 512),
    (200, 576, 0, 512),  # 8E = 9 x 2^9
    (200, 577, 0, 1024),
    (312, 576, 0, 512),  # 16K = 9E - 16
    (313, 576, 0, 1024),  # 16K = 9E
    (21, 8192, 0, 256),  # 8K = 2^8
    (22, 8192, 0, 512),
    (53, 8192, 0, 512),  # 8K = 2^9
    (54, 8192, 0, 1024),
    (300, 768, 0, 1024),  # 4E = 3N
    (300, 767, 0, 1024),
    (325, 768, 0, 1024),  # 16K = 7E
    (326, 768, 0, 1024),
    (19, 768, 1024, 1024),  # PC bits with n_PC^wm under puncturing
    (12, 42, 1024, 1024),  # fewest coded bits that puncture N = 1024
    (12, 41, 1024, 1024),
    (12, 8192, 1024, 1024),  # largest E and N with PC bits
    (400, 1152, 0, 512),  # two blocks, 8 E_r = 9 x 2^9
    (400, 1154, 0, 1024),
]


def edge_low_jobs(rng):
    """(job, job status) of low-ring descriptors that fail a job-level check at a limit."""
    zeros = np.zeros(64, dtype=np.int64)
    return [
        (UciJob(0x3701, random_payload(rng, 1012), e=1022), J.JOB_MALFORMED),  # E = K - 1 at the largest A
        (UciJob(0x3702, random_payload(rng, 400), e=410), J.JOB_MALFORMED),  # E below K ahead of segmentation
        (UciJob(0x3703, random_payload(rng, 22), e=40, n=32), J.JOB_MALFORMED),  # N one power of two below K
        (UciJob(0x3704, random_payload(rng, 20), e=100, n=96), J.JOB_MALFORMED),
        (UciJob(0x3705, random_payload(rng, 20), e=100, n=0x8000), J.JOB_MALFORMED),
        (UciJob(0x3706, random_payload(rng, 20), e=0x4000 | 100), J.JOB_MALFORMED),
        (UciJob(0x3707, zeros[:0], e=100), J.JOB_MALFORMED),  # A = 0
        (UciJob(0x3708, zeros, e=100, a=0x8000 | 40), J.JOB_MALFORMED),
        (UciJob(0x3709, random_payload(rng, 1012), e=0xFFFF), J.JOB_MALFORMED),  # two blocks, then E too large
        (UciJob(0x370A, zeros[:40], e=100, mode=0), J.JOB_MALFORMED),
        (UciJob(0x370B, zeros[:40], e=100, mode=0x54), J.JOB_MALFORMED),
        (UciJob(0x370C, zeros[:40], e=100, mode=0x0F), J.JOB_MALFORMED),
        (PbchJob(0x370D, first_cce=0, n_id_cell=5, slot=36), J.JOB_MALFORMED),  # PBCH in the low ring
    ]


async def post_low(env, job, label):
    """Posts a descriptor that ends at once on the low ring."""
    result_addr = env.result_slot(0)
    job.result_addr = result_addr
    read_addr = None
    if isinstance(job, UciJob):
        read_addr = env.place(job.pack_payload())
        job.payload_addr = read_addr
    raw = job.pack()
    return await env.post_job(1, raw, label, result_addr, J.empty_job(raw, 1), read_addr)


@cocotb.test()
async def descriptor_edges(dut):
    """Candidate entries and UCI jobs at the limits of K, E and N and at the switching points of N selection and
    rate matching, each check of a descriptor field at its limit, and the queue going on after every failed job."""
    env = await start_env(dut, seed=306)
    rng = np.random.default_rng(306)
    slot = SlotBuilder(rng)
    listed = []
    hits = {}
    malformed_at = []
    for c, (cand, n, mode) in enumerate(EDGE_CANDIDATES):
        k, e, got_n = resolved(cand)
        assert (got_n, select_rm_mode(e, k, got_n)) == (n, mode), f"{cand} resolves to N={got_n}"
        hits[len(listed)] = random_payload(rng, cand.a)
        place_dci(slot, cand, hits[len(listed)], RNTIS[c % 8])
        listed.append(cand)
        if c < len(EDGE_MALFORMED):
            malformed_at.append(len(listed))
            listed.append(EDGE_MALFORMED[c])
    packet = slot.packet(36)
    await env.send(packet)
    bank = packet.bank()
    config = J.Config()
    await env.enable()

    decode = []
    for job, status in edge_decode_jobs(listed):
        posted = await env.post_decode(job, bank, config, f"edge job 0x{job.tag:x}")
        assert posted.expected.status == status, f"{posted.label}: model status {posted.expected.status}"
        decode.append(posted)
    statuses = [record.status for record in decode[0].expected.attempts]
    assert all(statuses[i] == ATT["MALFORMED"] for i in malformed_at), f"model statuses {statuses}"
    expect_hits(decode[0].expected, hits, decode[0].label)

    # The low ring holds 31 jobs, so the jobs are run in groups.
    uci = []
    refused = []
    low = edge_low_jobs(rng)
    for c, (a, e, n, code_length) in enumerate(EDGE_UCI):
        assert uci_code_length(a, e, n) == code_length, f"A={a} E={e} N={n}"
        uci.append(await env.post_uci(0x3800 + c, random_payload(rng, a), e, n))
        if c < len(low):
            job, status = low[c]
            posted = await post_low(env, job, f"low-ring edge 0x{job.tag:x}")
            assert posted.expected.status == status, f"{posted.label}: model status {posted.expected.status}"
            refused.append(posted)
        if c % 8 == 7:
            await run_jobs(env, [])
    await run_jobs(env, decode + uci + refused)
    # A UCI job retires while its packet may still be on the port.
    await env.wait_uci_sent()
    env.check_uci_stream(uci)

    # one count per failed job, none per malformed entry, and nothing in the reserved cause
    malformed = sum(job.expected.status == J.JOB_MALFORMED for job in env.jobs)
    assert await env.read("ERR_COUNT_MALFORMED") == malformed
    assert await env.read(RESERVED_COUNTER) == 0
    irq = await env.read("IRQ_STATUS")
    assert irq & REGS["IRQ_MALFORMED"] and not irq & RESERVED_CAUSE, f"IRQ_STATUS 0x{irq:x}"
    await env.write("IRQ_ENABLE", 0xFFF)
    enabled = await env.read("IRQ_ENABLE")
    await env.write("IRQ_ENABLE", 0)
    assert enabled == 0xFFF & ~RESERVED_CAUSE, f"IRQ_ENABLE reads 0x{enabled:x} after a write of 0xFFF"
    env.finish()


# BEST-METRIC WINNER

WINNER_SENT = 0x1234
# (label, candidate, noise sigma, noise seed, second RNTI, the lower-index path ends with the larger PM)
# Found by a model-only search of noise seeds 0 to 255 at sigma 20 and 28 for two unfailed paths in reversed or equal
# order at the end, with the second RNTI taken from the masked CRC bits of another path of the list.
WINNER_CASES = [
    ("winner far ahead of a lower-index path", Candidate(0, 0, 7, 1, e=69, n=128), 20.0, 51, 0x1316, True),
    ("winner one step ahead of a lower-index path", Candidate(8, 1, 22, 2, e=105, n=256), 28.0, 212, 0x2DCC, True),
    ("two unfailed paths tied", Candidate(8, 1, 22, 2, e=105, n=256), 28.0, 212, 0x2CB1, False),
]


def winner_block(cand, sigma, seed):
    """Port LLRs of the candidate's CCEs, a DCI for WINNER_SENT with noise from its own seed, and its payload."""
    rng = np.random.default_rng(seed)
    source = SlotBuilder(rng, cces=cand.al, background=0.0)
    payload = random_payload(rng, cand.a)
    alone = Candidate(0, cand.al_code, cand.a, cand.scramble, e=cand.e, n=cand.n)
    source.dci(alone, payload, WINNER_SENT, SCRAMBLE[cand.scramble], sigma=sigma)
    return source.llrs, payload


def check_winner_case(record, bank, cand, rntis, config, reordered, payload, label):
    """Checks from the model's trace that the attempt ends with two unfailed paths in the order the case needs."""
    k, e, n = resolved(cand)
    n_id, n_rnti = SCRAMBLE[cand.scramble]
    prepared, chan = J.front_end(bank.cce_block(cand.first_cce, cand.al), e, k, n,
                                 gold_sequence(pdcch_c_init(n_rnti, n_id), e), config)
    assert prepared is None, f"{label}: model read-out status {prepared}"
    code = build_code(cand.a, e, n=n)
    attempt = Attempt(8, rntis, gate=config.gate(e), shadow_margin=config.shadow_margin)
    out = decode(chan, code, attempt, trace=True).frame(0)
    assert (out["status"], out["path"], out["rnti_idx"], out["abs_metric"]) == \
        (record.status, record.path, record.rnti, record.metric), f"{label}: traced decode differs from {record}"
    assert out["leaves"] == code.leaves, f"{label}: the attempt stopped after leaf {out['leaves']}"

    last_info = int(np.flatnonzero(code.leaf_class != LEAF_FROZEN).max())
    assert last_info < code.leaves - 1, f"{label}: no frozen leaf after the last information leaf"
    end = out["trace"][-1]
    unfailed = np.flatnonzero(end["active"] & ~end["failed"])
    assert len(unfailed) == 2, f"{label}: unfailed paths {unfailed.tolist()} at the end"
    low, high = (int(q) for q in unfailed)
    sorted_pm = out["trace"][last_info]["pm"]
    assert sorted_pm[low] <= sorted_pm[high], f"{label}: paths {low} and {high} out of order after the last sort"
    if reordered:
        assert end["pm"][low] > end["pm"][high], f"{label}: PMs {end['pm'].tolist()} keep {low} ahead of {high}"
        winner = high
    else:
        assert end["pm"][low] == end["pm"][high], f"{label}: PMs {end['pm'].tolist()} do not tie"
        winner = low
    assert record.status == ATT["HIT"] and record.path == winner and record.multi, f"{label}: model {record}"
    if reordered:
        assert rntis[record.rnti] == WINNER_SENT and np.array_equal(record.payload, payload), \
            f"{label}: the winner is not the DCI that was sent"


@cocotb.test()
async def pdcch_winner_order(dut):
    """Attempts that end with two unfailed paths whose order the frozen leaves after the last sort have reversed or
    tied. The best-metric path wins, the lower index on a tie."""
    env = await start_env(dut, seed=307)
    slot = SlotBuilder(np.random.default_rng(307))
    payloads = []
    for _, cand, sigma, seed, _, _ in WINNER_CASES:
        block, payload = winner_block(cand, sigma, seed)
        slot.place(cand.first_cce, block)
        payloads.append(payload)
    packet = slot.packet(37)
    await env.send(packet)
    bank = packet.bank()
    config = J.Config()
    jobs = []
    for c, (label, cand, _, _, other, reordered) in enumerate(WINNER_CASES):
        rntis = (WINNER_SENT, other)
        posted = await env.post_decode(PdcchJob(0x3900 + c, rntis, [cand], 8, 37, SCRAMBLE), bank, config, label)
        check_winner_case(posted.expected.attempts[0], bank, cand, rntis, config, reordered, payloads[c], label)
        jobs.append(posted)
    await env.enable()
    await run_jobs(env, jobs)
    env.finish()


# PYTEST


TESTS = ["pdcch_code_corners", "pdcch_rnti_counts", "llr_extremes", "pbch_patterns", "uci_corners",
         "descriptor_edges", "pdcch_winner_order"]


@pytest.mark.top
@pytest.mark.parametrize("name", TESTS)
def test_top_corners(name):
    run_top("test_top_corners", name)
