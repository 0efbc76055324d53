import os

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import kal_sim
from kal_model.construction import MODE_PBCH, MODE_PDCCH, build_code
from kal_model.encoder import encode_dci
from kal_model.frontend import (READ_ALL_ZERO, READ_ERASED, candidate_readout, descramble, gold_sequence,
                                pdcch_c_init, port_saturate, rate_recover)
from kal_model.packing import read_layouts
from kal_model.scl import STATUS, Attempt, decode

CLOCK_NS = 10
CCE_LLRS = 108
CCES = 128
LLRS_PER_BEAT = 8
BANK_BEATS = 1728
READY_CYCLES_MAX = 10_000  # one LLR beat
A_PBCH = 32
E_PBCH = 864
PBCH_CCES = 8
MODE_CODE = {"PDCCH": 1, "PBCH": 2}
JOB_OK, JOB_ABORTED = 0, 4
STATUS_COUNT = 11
JOB_TIMEOUT = 200000
ABORT_BOUND = 16
ATTEMPTS = int(os.environ.get("SRCH_ATTEMPTS", 48))

LAYOUTS, _ = read_layouts(kal_sim.REPO / "rtl" / "kal_pkg.sv")
JOB = LAYOUTS["decode_job_t"]

# PBCH payload interleaver G of TS 38.212 clause 7.1.1
PBCH_G = [16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4, 9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28,
          29, 31]


# STIMULUS


def entry_word(first_cce, al_code, a, scramble=0, e=0, n=0):
    return first_cce | al_code << 8 | a << 16 | scramble << 24 | e << 32 | n << 48


def parse_entry(word):
    return {"first_cce": word & 0xFF, "al_code": (word >> 8) & 0xFF, "a": (word >> 16) & 0xFF,
            "scramble": (word >> 24) & 3, "e": (word >> 32) & 0xFFFF, "n": (word >> 48) & 0xFFFF}


def make_job(mode="PDCCH", list_log2=3, rntis=(0x1234,), scrambles=((41, 0),), cand_count=0, metric_thr=512,
             erase_thr=1, norm_target=8, shadow_margin=64, pbch_first_cce=0, pbch_l_max=8, pbch_n_id_cell=0,
             pbch_ssb_index=0):
    scrambles = list(scrambles) + [(0, 0)] * (4 - len(scrambles))
    rnti_list = list(rntis) + [0] * (8 - len(rntis))
    job = {"mode": MODE_CODE[mode], "list_log2": list_log2, "rnti_count": len(rntis), "rnti": rnti_list,
           "scramble": sum(((n_id << 16) | n_rnti) << (32 * s) for s, (n_id, n_rnti) in enumerate(scrambles)),
           "cand_count": 1 if mode == "PBCH" else cand_count, "pbch_first_cce": pbch_first_cce,
           "pbch_l_max": pbch_l_max, "pbch_n_id_cell": pbch_n_id_cell, "pbch_ssb_index": pbch_ssb_index,
           "metric_thr": metric_thr, "erase_thr": erase_thr, "norm_target": norm_target,
           "shadow_margin": shadow_margin}
    job["scramble_pairs"] = scrambles
    job["rnti_values"] = list(rntis)
    return job


def pack_job(job):
    return JOB.pack({key: value for key, value in job.items() if key in JOB.fields})


def dci_llrs(rng, payload, rnti, e, n_id, n_rnti=0, n=None, amp=40, noise=30):
    """Port LLRs of one DCI candidate at E, scrambled for the identity (n_ID, n_RNTI)."""
    _, bits = encode_dci(np.asarray(payload), rnti, e, n=n)
    sequence = gold_sequence(pdcch_c_init(n_rnti, n_id), e)
    tx = bits ^ sequence
    llr = (1 - 2 * tx) * amp + rng.integers(-noise, noise + 1, e)
    return np.clip(llr, -128, 127)


def near_rnti_llrs(payload, rnti_sent, rnti_near, e, n, n_id, strong=100, weak=12):
    """Port LLRs of one DCI candidate that favour rnti_sent only slightly over rnti_near."""
    _, sent = encode_dci(np.asarray(payload), rnti_sent, e, n=n)
    _, near = encode_dci(np.asarray(payload), rnti_near, e, n=n)
    magnitude = np.where(sent == near, strong, weak)
    sequence = gold_sequence(pdcch_c_init(0, n_id), e)
    return (1 - 2 * (sent ^ sequence)) * magnitude


def place(bank, first_cce, llrs):
    flat = bank.reshape(-1)
    flat[CCE_LLRS * first_cce:CCE_LLRS * first_cce + len(llrs)] = llrs


# REFERENCE


def model_attempt(bank, cces, job, word):
    """Attempt record and hit of one entry, from the specification and the bit-exact model."""
    record = {"status": None, "multi": 0, "shadowed": 0, "path": 0, "rnti": 0, "dup_of": 0, "leaves": 0, "metric": 0,
              "e": 0, "n": 0, "decoded": False}
    if job["mode"] == MODE_CODE["PBCH"]:
        first, al, a, e_res, n_given = job["pbch_first_cce"], PBCH_CCES, A_PBCH, E_PBCH, 512
        if first + PBCH_CCES > cces:
            record["status"] = STATUS["MALFORMED"]
            return record, None
        v = job["pbch_ssb_index"] & (3 if job["pbch_l_max"] == 4 else 7)
        sequence = gold_sequence(job["pbch_n_id_cell"], e_res, offset=864 * v)
        code = build_code(a, e_res, MODE_PBCH, n=512)
        rntis = ()
    else:
        entry = parse_entry(word)
        al_code, a, e_field, n_field, first = (entry["al_code"] & 7, entry["a"], entry["e"], entry["n"],
                                               entry["first_cce"])
        al = 1 << al_code if al_code <= 4 else 0
        k = a + 24
        bad = al_code > 4 or a == 0 or a > 140
        bad |= e_field != 0 and (e_field < k or e_field > CCE_LLRS * al)
        bad |= n_field != 0 and (n_field not in (32, 64, 128, 256, 512) or n_field < k)
        bad |= first + al > CCES or first + al > cces
        if bad:
            record["status"] = STATUS["MALFORMED"]
            return record, None
        e_res = e_field or CCE_LLRS * al
        n_id, n_rnti = job["scramble_pairs"][entry["scramble"]]
        sequence = gold_sequence(pdcch_c_init(n_rnti, n_id), e_res)
        code = build_code(a, e_res, MODE_PDCCH, n=n_field or None)
        rntis = tuple(job["rnti_values"])

    record["e"], record["n"] = e_res, code.n
    read_status, llr = candidate_readout(port_saturate(bank[first:first + al]), e_res, job["erase_thr"],
                                         job["norm_target"])
    if int(read_status) == READ_ALL_ZERO:
        record["status"] = STATUS["ALL_ZERO"]
        return record, None
    if int(read_status) == READ_ERASED:
        record["status"] = STATUS["ERASED"]
        return record, None
    chan, nz = rate_recover(descramble(llr, sequence), code)
    if int(nz) < code.k:
        record["status"] = STATUS["ERASED"]
        return record, None

    gate = (job["metric_thr"] * e_res) >> 8
    att = Attempt(list_size=1 << job["list_log2"], rnti=rntis, gate=gate, shadow_margin=job["shadow_margin"])
    out = decode(chan, code, att).frame(0)
    record.update(status=out["status"], multi=int(out["multi"]), shadowed=int(out["shadowed"]), path=out["path"],
                  rnti=out["rnti_idx"], leaves=out["leaves"], metric=out["abs_metric"], decoded=True)
    hit = None
    if out["status"] == STATUS["HIT"]:
        payload = [int(bit) for bit in out["payload"]]
        if job["mode"] == MODE_CODE["PBCH"]:
            payload = pbch_payload(payload, job["pbch_n_id_cell"], job["pbch_l_max"])
        hit = {"a": a, "payload": payload, "rnti_idx": out["rnti_idx"], "metric": out["abs_metric"], "e": e_res,
               "rnti": rntis[out["rnti_idx"]] if rntis else 0}
    return record, hit


def pbch_payload(bits, n_id_cell, l_max):
    """Clause 7.1.2 descrambling, then clause 7.1.1 de-interleaving of the 32 decoded bits."""
    clear = {PBCH_G[7], PBCH_G[8], PBCH_G[10]}
    if l_max == 64:
        clear |= {PBCH_G[11], PBCH_G[12], PBCH_G[13]}
    m = 26 if l_max == 64 else 29
    v = 2 * bits[PBCH_G[7]] + bits[PBCH_G[8]]
    sequence = gold_sequence(n_id_cell, 32, offset=v * m)
    plain = list(bits)
    j = 0
    for i in range(32):
        if i not in clear:
            plain[i] ^= int(sequence[j])
            j += 1
    slots = []
    j_sfn, j_ssb, j_other = 0, 11, 14
    for i in range(32):
        if 1 <= i <= 6 or 24 <= i <= 27:
            slots.append(j_sfn)
            j_sfn += 1
        elif i == 28:
            slots.append(10)
        elif i >= 29:
            slots.append(j_ssb)
            j_ssb += 1
        else:
            slots.append(j_other)
            j_other += 1
    return [plain[PBCH_G[slots[i]]] for i in range(32)]


def deduplicate(records, hits):
    """Deduplication of the specification: equal A, payload and RNTI value, better is smaller M_a E_b vs M_b E_a."""
    members = [i for i, hit in enumerate(hits) if hit is not None and records[i]["status"] == STATUS["HIT"]]

    def better(x, y):
        left = hits[x]["metric"] * hits[y]["e"]
        right = hits[y]["metric"] * hits[x]["e"]
        return left < right or (left == right and x < y)

    for x in members:
        key = (hits[x]["a"], tuple(hits[x]["payload"]), hits[x]["rnti"])
        group = [y for y in members if (hits[y]["a"], tuple(hits[y]["payload"]), hits[y]["rnti"]) == key]
        best = [y for y in group if all(y == z or better(y, z) for z in group)]
        assert len(best) == 1
        if best[0] != x:
            records[x]["status"] = STATUS["DUPLICATE"]
            records[x]["dup_of"] = best[0]


def expected_job(bank, cces, job, words):
    records, hits = [], []
    for word in words:
        record, hit = model_attempt(bank, cces, job, word)
        records.append(record)
        hits.append(hit)
    deduplicate(records, hits)
    return records, hits


def decode_record(word):
    return {"status": word & 0xF, "multi": (word >> 4) & 1, "shadowed": (word >> 5) & 1, "path": (word >> 8) & 7,
            "rnti": (word >> 11) & 7, "dup_of": (word >> 16) & 0xFF, "leaves": (word >> 24) & 0xFF,
            "metric": (word >> 32) & 0xFFFFFFFF, "e": (word >> 64) & 0xFFFF, "n": (word >> 80) & 0xFFFF,
            "cycles": (word >> 96) & 0xFFFF, "reserved": word >> 112}


def hit_word(attempt, hit):
    payload = sum(bit << i for i, bit in enumerate(hit["payload"]))
    return attempt | hit["rnti_idx"] << 8 | hit["a"] << 16 | hit["metric"] << 32 | payload << 64


def check_record(index, got, want):
    fields = ["status", "multi", "shadowed", "path", "rnti", "dup_of", "leaves", "metric", "e", "n"]
    if want["status"] in (STATUS["ABORTED"], STATUS["WATCHDOG"]):
        fields = ["status", "multi", "shadowed", "path", "rnti", "dup_of", "metric", "e", "n"]
    for name in fields:
        assert got[name] == want[name], f"attempt {index}: {name} {got[name]} != {want[name]} ({got} vs {want})"
    assert got["reserved"] == 0, f"attempt {index}: reserved bytes {got['reserved']:#x}"
    if want.get("decoded") or want["status"] == STATUS["ABORTED"]:
        assert got["cycles"] > 0, f"attempt {index}: decoded attempt with 0 cycles"
    else:
        assert got["cycles"] == 0, f"attempt {index}: cycles {got['cycles']} for an attempt not decoded"


def skipped():
    return {"status": STATUS["SKIPPED"], "multi": 0, "shadowed": 0, "path": 0, "rnti": 0, "dup_of": 0, "leaves": 0,
            "metric": 0, "e": 0, "n": 0, "decoded": False}


# HARNESS


class Harness:

    def __init__(self, dut):
        self.dut = dut

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("s_axis_llr_tvalid", "s_axis_llr_tdata", "s_axis_llr_tkeep", "s_axis_llr_tlast",
                     "s_axis_llr_tuser", "i_expire", "i_lock_req", "i_lock_slot", "i_cand_wr", "i_cand_wr_idx",
                     "i_cand_wr_data", "i_job_start", "i_job", "i_deadline", "i_abort", "i_rec_idx", "i_hit_idx"):
            getattr(dut, name).value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def load_bank(self, slot, bank, beats=BANK_BEATS):
        """Send one LLR packet and lock its bank."""
        dut = self.dut
        flat = bank.reshape(-1)
        dut.i_lock_req.value = 0
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        for beat in range(beats):
            data = 0
            for lane in range(LLRS_PER_BEAT):
                data |= (int(flat[LLRS_PER_BEAT * beat + lane]) & 0xFF) << (8 * lane)
            dut.s_axis_llr_tvalid.value = 1
            dut.s_axis_llr_tdata.value = data
            dut.s_axis_llr_tkeep.value = 0xFF
            dut.s_axis_llr_tlast.value = int(beat == beats - 1)
            dut.s_axis_llr_tuser.value = slot
            for _ in range(READY_CYCLES_MAX):
                await RisingEdge(dut.clk)
                if int(dut.s_axis_llr_tready.value):
                    break
            else:
                raise AssertionError(f"LLR beat {beat} not taken within {READY_CYCLES_MAX} cycles")
            await FallingEdge(dut.clk)
        dut.s_axis_llr_tvalid.value = 0
        dut.s_axis_llr_tlast.value = 0
        await FallingEdge(dut.clk)
        dut.i_lock_req.value = 1
        dut.i_lock_slot.value = slot
        for _ in range(10):
            await FallingEdge(dut.clk)
            if int(dut.o_lock_valid.value):
                return
        raise AssertionError("bank lock not granted")

    async def write_entries(self, words):
        dut = self.dut
        for index, word in enumerate(words):
            dut.i_cand_wr.value = 1
            dut.i_cand_wr_idx.value = index
            dut.i_cand_wr_data.value = word
            await FallingEdge(dut.clk)
        dut.i_cand_wr.value = 0

    async def run_job(self, job, deadline_at=None, abort_at=None):
        """Run one job. Cycle c counts from the job start cycle, and an event at c is driven for that cycle."""
        dut = self.dut
        trace = {"core_start": [], "core_done": [], "attempt_end": [], "rd_start": [],
                 "rrec_done": []}
        dut.i_job.value = pack_job(job)
        dut.i_job_start.value = 1
        cycle = 0
        done_cycle = None
        while done_cycle is None:
            if cycle > JOB_TIMEOUT:
                raise AssertionError("job did not end")
            await FallingEdge(dut.clk)
            cycle += 1
            dut.i_job_start.value = 0
            for name, signal in (("core_start", dut.o_core_start), ("core_done", dut.o_core_done),
                                 ("rd_start", dut.o_rd_start), ("rrec_done", dut.o_rrec_done)):
                if int(signal.value):
                    trace[name].append(cycle)
            if int(dut.o_attempt_end.value):
                trace["attempt_end"].append((cycle, int(dut.o_attempt_cycles.value), int(dut.o_attempt_watchdog.value)))
            if int(dut.o_job_done.value):
                done_cycle = cycle
                result = {"status": int(dut.o_job_status.value), "attempts": int(dut.o_att_count.value),
                          "hits": int(dut.o_hit_count.value)}
                counts = int(dut.o_status_count.value)
                result["counts"] = [(counts >> (7 * s)) & 0x7F for s in range(STATUS_COUNT)]
            dut.i_deadline.value = int(deadline_at is not None and cycle == deadline_at)
            dut.i_abort.value = int(abort_at is not None and cycle >= abort_at and done_cycle is None)
        dut.i_deadline.value = 0
        dut.i_abort.value = 0
        result["cycles"] = done_cycle
        result["trace"] = trace

        records = []
        for index in range(result["attempts"]):
            dut.i_rec_idx.value = index
            await FallingEdge(dut.clk)
            records.append(decode_record(int(dut.o_rec.value)))
        hits = []
        for index in range(result["hits"]):
            dut.i_hit_idx.value = index
            await FallingEdge(dut.clk)
            hits.append(int(dut.o_hit.value))
        result["records"] = records
        result["hit_words"] = hits
        await FallingEdge(dut.clk)
        assert int(dut.o_job_idle.value), "engine not idle after the job"
        return result


def check_job(result, want_records, want_hits, job_status=JOB_OK):
    assert result["status"] == job_status, f"job status {result['status']} != {job_status}"
    assert result["attempts"] == len(want_records)
    for index, (got, want) in enumerate(zip(result["records"], want_records)):
        check_record(index, got, want)
    counts = [sum(1 for r in want_records if r["status"] == s) for s in range(STATUS_COUNT)]
    assert result["counts"] == counts, f"COUNT {result['counts']} != {counts}"
    expected_hits = [hit_word(i, want_hits[i]) for i, r in enumerate(want_records) if r["status"] == STATUS["HIT"]]
    assert result["hits"] == len(expected_hits) == counts[STATUS["HIT"]]
    for h, (got, want) in enumerate(zip(result["hit_words"], expected_hits)):
        assert got == want, f"hit {h}: {got:#x} != {want:#x}"

    # CYCLES of each decoded attempt against its decode at the core's ports, and the attempt-end pulse of each.
    # run_job samples o_core_start before it drives that cycle's deadline and abort, which can withdraw the start, so
    # each o_core_done is paired with the last start before it.
    trace = result["trace"]
    decodes = [done - max((start for start in trace["core_start"] if start < done), default=done)
               for done in trace["core_done"]]
    timed = [got["cycles"] for got in result["records"] if got["cycles"]]
    assert timed == decodes, f"attempt CYCLES {timed}, decodes at the core's ports {decodes}"
    pulses = [cycles for _, cycles, _ in trace["attempt_end"]]
    assert pulses == timed, f"attempt-end pulses carry {pulses} cycles, the records {timed}"


def random_payload(rng, a):
    return rng.integers(0, 2, a)


def report_timing(dut, result):
    trace = result["trace"]
    decode = [end - start for start, end in zip(trace["core_start"], trace["core_done"])]
    gaps = [start - done for done, start in zip(trace["core_done"], trace["core_start"][1:])]
    ends = trace["rd_start"][1:] + [result["cycles"]]
    prepare = [next((done - start for done in trace["rrec_done"] if start < done < end), None)
               for start, end in zip(trace["rd_start"], ends)]
    dut._log.info(f"decode cycles {decode}, core idle between attempts {gaps}, prepare cycles (read-out start to "
                  f"rate recovery done) {prepare}, job {result['cycles']} cycles")
    return decode, gaps


# TESTS


@cocotb.test()
async def test_candidate_walk(dut):
    """Decoded, malformed, all-zero and erased entries of one list, checked field by field."""
    harness = Harness(dut)
    await harness.reset()
    rng = np.random.default_rng(11)
    rntis = (0x4A11, 0xC0DE, 0x0F0F)
    job = make_job(rntis=rntis, scrambles=((41, 0), (977, 0x2222)), list_log2=3, erase_thr=300)
    bank = np.zeros((CCES, CCE_LLRS), dtype=np.int64)

    # DCIs at AL 8, 4, 2, 1 and 16 with RNTIs and scrambling identities of the job
    place(bank, 0, dci_llrs(rng, random_payload(rng, 40), rntis[1], 864, 41))
    place(bank, 8, dci_llrs(rng, random_payload(rng, 57), rntis[0], 432, 977, 0x2222))
    place(bank, 12, dci_llrs(rng, random_payload(rng, 20), rntis[2], 216, 41))
    place(bank, 14, dci_llrs(rng, random_payload(rng, 12), rntis[0], 100, 41, n=64))
    place(bank, 32, dci_llrs(rng, random_payload(rng, 140), rntis[2], 1728, 41))
    # CCEs 48 to 55 are noise, 56 to 59 stay zero, 60 to 63 are weak enough to be erased
    bank[48:56] = rng.integers(-20, 21, (8, CCE_LLRS))
    bank[60:64] = rng.integers(-2, 3, (4, CCE_LLRS))
    # CCE 64 carries ten strong LLRs only, so it is not erased but recovers fewer than K nonzero LLRs
    bank[64, :10] = 40 * (1 - 2 * rng.integers(0, 2, 10))
    words = [
        entry_word(0, 3, 40),
        entry_word(0, 5, 40),  # AL_CODE above 4
        entry_word(8, 2, 57, scramble=1),
        entry_word(0, 3, 0),  # A of 0
        entry_word(0, 3, 141),  # A above 140
        entry_word(12, 1, 20),
        entry_word(0, 1, 40, e=63),  # E below K
        entry_word(0, 1, 40, e=217),  # E above 108 x AL
        entry_word(14, 0, 12, e=100, n=64),
        entry_word(0, 3, 40, n=96),  # N not a power of two
        entry_word(0, 3, 40, n=32),  # N below K
        entry_word(120, 4, 40),  # CCE range past 128
        entry_word(32, 4, 140),
        entry_word(56, 2, 30),  # all zero
        entry_word(60, 2, 30),  # erased
        entry_word(48, 3, 40),  # noise
        entry_word(8, 2, 57),  # right CCEs, wrong scrambling identity
        entry_word(64, 0, 20),  # sparse
    ]
    job["cand_count"] = len(words)
    await harness.load_bank(7, bank)
    await harness.write_entries(words)
    want_records, want_hits = expected_job(bank, CCES, job, words)
    statuses = [r["status"] for r in want_records]
    for name in ("HIT", "MALFORMED", "ALL_ZERO", "ERASED"):
        assert STATUS[name] in statuses, f"stimulus lacks a {name} attempt"
    assert statuses[-1] == STATUS["ERASED"] and statuses[-4] == STATUS["ERASED"], "stimulus lacks both ERASED causes"
    result = await harness.run_job(job)
    report_timing(dut, result)
    check_job(result, want_records, want_hits)


@cocotb.test()
async def test_short_packet(dut):
    """A candidate past the complete CCEs of a short packet is MALFORMED, one inside it decodes."""
    harness = Harness(dut)
    await harness.reset()
    rng = np.random.default_rng(12)
    job = make_job(rntis=(0x7777,))
    bank = np.zeros((CCES, CCE_LLRS), dtype=np.int64)
    place(bank, 16, dci_llrs(rng, random_payload(rng, 39), 0x7777, 432, 41))
    beats = 300  # floor(8 x 300 / 108) = 22 complete CCEs
    words = [entry_word(16, 2, 39), entry_word(20, 2, 39), entry_word(19, 2, 39)]
    job["cand_count"] = len(words)
    await harness.load_bank(3, bank, beats=beats)
    await harness.write_entries(words)
    cces = (LLRS_PER_BEAT * beats) // CCE_LLRS
    want_records, want_hits = expected_job(bank, cces, job, words)
    assert [r["status"] for r in want_records][1:] == [STATUS["MALFORMED"], STATUS["MALFORMED"]]
    result = await harness.run_job(job)
    check_job(result, want_records, want_hits)


async def nested_job(dut, al8_first):
    harness = Harness(dut)
    await harness.reset()
    rng = np.random.default_rng(21)
    rntis = (0x1111, 0x2222)
    job = make_job(rntis=rntis, list_log2=3)
    bank = np.zeros((CCES, CCE_LLRS), dtype=np.int64)
    payload = random_payload(rng, 40)
    llrs = dci_llrs(rng, payload, rntis[1], 1728, 41, noise=8)
    # Errors on every copy of three positions cost both candidates, and errors on positions that the AL8
    # candidate holds only once cost it alone, so the AL16 hit is the better one.
    for position in (10, 20, 30):
        llrs[position::512] *= -1
    for position in (400, 420, 440, 460):
        llrs[position] *= -1
    place(bank, 0, llrs)
    place(bank, 64, dci_llrs(rng, payload, rntis[0], 864, 41))
    al16, al8 = entry_word(0, 4, 40), entry_word(0, 3, 40)
    # the same DCI under another RNTI is no duplicate, and the AL16 entry listed again ties and keeps the first
    words = ([al8, al16] if al8_first else [al16, al8]) + [entry_word(64, 3, 40), al16]
    job["cand_count"] = len(words)
    await harness.load_bank(9, bank)
    await harness.write_entries(words)
    want_records, want_hits = expected_job(bank, CCES, job, words)
    dut._log.info(f"nested metrics: {[(h['metric'], h['e']) if h else None for h in want_hits]}")
    assert sum(1 for r in want_records if r["status"] == STATUS["DUPLICATE"]) == 2, "stimulus lacks the duplicates"
    first16 = 0 if not al8_first else 1
    assert want_records[first16]["status"] == STATUS["HIT"], "stimulus does not make the AL16 hit the better one"
    assert all(h["metric"] > 0 for h in want_hits[:2]), "nested hits without a metric test nothing but the tie"
    result = await harness.run_job(job)
    check_job(result, want_records, want_hits)
    return want_records


@cocotb.test()
async def test_dedup_nested_al8_first(dut):
    """R11: AL8 listed before AL16 of the same DCI, the better of the two per M x E stays HIT."""
    await nested_job(dut, True)


@cocotb.test()
async def test_dedup_nested_al16_first(dut):
    """R11: AL16 listed before AL8 of the same DCI."""
    await nested_job(dut, False)


@cocotb.test()
async def test_48_hits(dut):
    """R10: 48 attempts with 48 distinct DCIs give 48 hit entries in attempt order (ATTEMPTS in a reduced build)."""
    harness = Harness(dut)
    await harness.reset()
    rng = np.random.default_rng(31)
    rntis = tuple(int(r) for r in rng.integers(1, 0xFFFF, 8))
    job = make_job(rntis=rntis, list_log2=2)
    bank = np.zeros((CCES, CCE_LLRS), dtype=np.int64)
    words = []
    for attempt in range(ATTEMPTS):
        a = 20 + attempt % 5
        place(bank, 2 * attempt, dci_llrs(rng, random_payload(rng, a), rntis[attempt % 8], 216, 41, noise=10))
        words.append(entry_word(2 * attempt, 1, a))
    job["cand_count"] = len(words)
    await harness.load_bank(11, bank)
    await harness.write_entries(words)
    want_records, want_hits = expected_job(bank, CCES, job, words)
    assert all(r["status"] == STATUS["HIT"] for r in want_records), f"stimulus lacks {ATTEMPTS} hits"
    result = await harness.run_job(job)
    report_timing(dut, result)
    check_job(result, want_records, want_hits)


def timing_bank(rng, rntis, count=6):
    bank = np.zeros((CCES, CCE_LLRS), dtype=np.int64)
    words = []
    for attempt in range(count):
        place(bank, 8 * attempt, dci_llrs(rng, random_payload(rng, 64), rntis[0], 864, 41))
        words.append(entry_word(8 * attempt, 3, 64))
    return bank, words


@cocotb.test()
async def test_prepare_hidden(dut):
    """At N = 512 the next attempt is prepared while the current one decodes, so the core never waits."""
    harness = Harness(dut)
    await harness.reset()
    rng = np.random.default_rng(41)
    job = make_job(rntis=(0x5555,), list_log2=3)
    bank, words = timing_bank(rng, (0x5555,))
    bank[48:64] = rng.integers(-30, 31, (16, CCE_LLRS))
    words += [entry_word(48, 4, 140), entry_word(48, 4, 140), entry_word(48, 3, 40), entry_word(56, 3, 40)]
    job["cand_count"] = len(words)
    await harness.load_bank(5, bank)
    await harness.write_entries(words)
    want_records, want_hits = expected_job(bank, CCES, job, words)
    result = await harness.run_job(job)
    decode_cycles, gaps = report_timing(dut, result)
    check_job(result, want_records, want_hits)
    assert len(decode_cycles) == len(words)
    assert max(gaps[:5]) <= 1, f"the core waited for a prepare: gaps {gaps}"


@cocotb.test()
async def test_deadline_mid_decode(dut):
    """The deadline stops the decode in flight within 16 cycles, ended attempts keep their status."""
    harness = Harness(dut)
    await harness.reset()
    rng = np.random.default_rng(51)
    job = make_job(rntis=(0x5555,), list_log2=3)
    bank, words = timing_bank(rng, (0x5555,))
    words.insert(3, entry_word(0, 6, 64))
    job["cand_count"] = len(words)
    await harness.load_bank(5, bank)
    await harness.write_entries(words)
    want_records, want_hits = expected_job(bank, CCES, job, words)
    reference = await harness.run_job(job)
    check_job(reference, want_records, want_hits)
    trace = reference["trace"]

    # deadline half way through the second decode
    at = (trace["core_start"][1] + trace["core_done"][1]) // 2
    result = await harness.run_job(job, deadline_at=at)
    expect = [want_records[0], dict(skipped(), status=STATUS["ABORTED"], e=864, n=512)] + [skipped()] * (len(words) - 2)
    check_job(result, expect, want_hits)
    done = result["trace"]["core_done"][1]
    assert 0 < done - at <= ABORT_BOUND, f"decode stopped {done - at} cycles after the deadline"
    assert len(result["trace"]["core_start"]) == 2

    # deadline in the cycle the first decode presents its outcome: the deadline wins
    at = trace["core_done"][0]
    result = await harness.run_job(job, deadline_at=at)
    expect = [dict(skipped(), status=STATUS["ABORTED"], e=864, n=512)] + [skipped()] * (len(words) - 1)
    check_job(result, expect, want_hits)
    assert result["records"][0]["leaves"] == want_records[0]["leaves"]

    # deadline one cycle later: the first attempt keeps its outcome, and the second is ABORTED only if its decode
    # started before the deadline cycle
    result = await harness.run_job(job, deadline_at=at + 1)
    second = dict(skipped(), status=STATUS["ABORTED"], e=864, n=512)
    if trace["core_start"][1] >= at + 1:
        second = skipped()
    expect = [want_records[0], second] + [skipped()] * (len(words) - 2)
    check_job(result, expect, want_hits)


@cocotb.test()
async def test_deadline_mid_prepare(dut):
    """A deadline while the first attempt is prepared skips it and every later entry, malformed or not."""
    harness = Harness(dut)
    await harness.reset()
    rng = np.random.default_rng(52)
    job = make_job(rntis=(0x5555,), list_log2=3)
    bank, words = timing_bank(rng, (0x5555,), count=3)
    words = [entry_word(0, 7, 64)] + words + [entry_word(0, 7, 64)]
    job["cand_count"] = len(words)
    await harness.load_bank(5, bank)
    await harness.write_entries(words)
    reference = await harness.run_job(job)
    at = reference["trace"]["rd_start"][0] + 20
    assert at < reference["trace"]["core_start"][0]
    result = await harness.run_job(job, deadline_at=at)
    expect = [dict(skipped(), status=STATUS["MALFORMED"])] + [skipped()] * (len(words) - 1)
    check_job(result, expect, [None] * len(words))
    assert result["trace"]["core_start"] == []


@cocotb.test()
async def test_abort(dut):
    """CTRL.ABORT during the second decode: job ABORTED, first attempt kept, second ABORTED, rest SKIPPED."""
    harness = Harness(dut)
    await harness.reset()
    rng = np.random.default_rng(53)
    job = make_job(rntis=(0x5555,), list_log2=3)
    bank, words = timing_bank(rng, (0x5555,), count=4)
    job["cand_count"] = len(words)
    await harness.load_bank(5, bank)
    await harness.write_entries(words)
    want_records, want_hits = expected_job(bank, CCES, job, words)
    reference = await harness.run_job(job)
    trace = reference["trace"]
    at = trace["core_start"][1] + 37
    result = await harness.run_job(job, abort_at=at)
    expect = [want_records[0], dict(skipped(), status=STATUS["ABORTED"], e=864, n=512)] + [skipped()] * 2
    check_job(result, expect, want_hits, job_status=JOB_ABORTED)
    assert 0 < result["trace"]["core_done"][1] - at <= ABORT_BOUND

    # an abort in the first cycle of the job skips everything
    result = await harness.run_job(job, abort_at=0)
    check_job(result, [skipped()] * len(words), want_hits, job_status=JOB_ABORTED)


@cocotb.test()
async def test_shadow_margin(dut):
    """The job's SHADOW_MARGIN reaches the core: a near RNTI with a small gap is shadowed at 0 and a hit at 64."""
    harness = Harness(dut)
    await harness.reset()
    rng = np.random.default_rng(71)
    sent_rnti, near_rnti = 0x5A5A, 0x5A5A ^ 0x8000
    bank = np.zeros((CCES, CCE_LLRS), dtype=np.int64)
    place(bank, 0, near_rnti_llrs(random_payload(rng, 40), sent_rnti, near_rnti, 128, 128, 41))
    words = [entry_word(0, 1, 40, e=128, n=128)]
    await harness.load_bank(5, bank)
    await harness.write_entries(words)
    for margin, status in ((0, "NO_HIT"), (64, "HIT")):
        job = make_job(rntis=(near_rnti,), shadow_margin=margin, cand_count=1)
        want_records, want_hits = expected_job(bank, CCES, job, words)
        assert want_records[0]["status"] == STATUS[status], f"stimulus at margin {margin}: {want_records[0]}"
        assert want_records[0]["shadowed"] == int(margin == 0)
        result = await harness.run_job(job)
        check_job(result, want_records, want_hits)


@cocotb.test()
async def test_pbch(dut):
    """PBCH round trip through py3gpp's nrBCH: the hit payload is the MIB, SFN, half-frame and SSB bits."""
    from py3gpp import nrBCH

    harness = Harness(dut)
    await harness.reset()
    rng = np.random.default_rng(61)
    for l_max, ssb_index, n_id_cell, first_cce in ((8, 5, 503, 40), (64, 6, 1007, 0), (4, 2, 17, 120)):
        trblk = [int(b) for b in rng.integers(0, 2, 24)]
        sfn = int(rng.integers(0, 1024))
        hrf = int(rng.integers(0, 2))
        coded = np.asarray(nrBCH(trblk, sfn, hrf, l_max, 0, n_id_cell), dtype=np.int64)
        v = ssb_index & (3 if l_max == 4 else 7)
        scrambled = coded ^ gold_sequence(n_id_cell, E_PBCH, offset=E_PBCH * v)
        llrs = np.clip((1 - 2 * scrambled) * 30 + rng.integers(-25, 26, E_PBCH), -128, 127)
        bank = np.zeros((CCES, CCE_LLRS), dtype=np.int64)
        place(bank, first_cce, llrs)
        job = make_job(mode="PBCH", list_log2=3, pbch_first_cce=first_cce, pbch_l_max=l_max,
                       pbch_n_id_cell=n_id_cell, pbch_ssb_index=ssb_index)
        await harness.load_bank(20 + l_max, bank)
        want_records, want_hits = expected_job(bank, CCES, job, [0])
        mib = trblk + [(sfn >> bit) & 1 for bit in (3, 2, 1, 0)] + [hrf, 0, 0, 0]
        assert want_hits[0] is not None and want_hits[0]["payload"] == mib, "model disagrees with nrBCH"
        result = await harness.run_job(job)
        check_job(result, want_records, want_hits)


def test_srch():
    kal_sim.run("kal_srch_tb", "kal_srch_tb", "test_srch",
                filelists=("kal_llr_in", "kal_rrec", "kal_cons", "kal_core", "kal_srch"),
                sources=(kal_sim.REPO / "dv" / "tb" / "kal_srch_tb.sv",))


def test_srch_reduced():
    """The layout size, ATTEMPTS = 12, on the jobs that fit it."""
    kal_sim.run("kal_srch_tb_a12", "kal_srch_tb", "test_srch",
                filelists=("kal_llr_in", "kal_rrec", "kal_cons", "kal_core", "kal_srch"),
                sources=(kal_sim.REPO / "dv" / "tb" / "kal_srch_tb.sv",), parameters={"ATTEMPTS": 12},
                extra_env={"SRCH_ATTEMPTS": "12"},
                test_filter="test_48_hits|test_dedup_nested|test_short_packet|test_abort|test_deadline_mid_decode")
