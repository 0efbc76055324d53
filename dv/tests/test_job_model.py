import shutil
import subprocess
import sys
from pathlib import Path

import numpy as np
import py3gpp
import pytest

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

from kal_model import job as J  # noqa: E402
from kal_model.job import ATT, Candidate, PbchJob, PdcchJob, UciJob  # noqa: E402
from kal_model.job_stim import SlotBuilder, random_payload  # noqa: E402

RNTIS = (0x1234, 0xBEEF, 0x0001, 0x7FFF, 0x8000, 0x4A4A, 0x0F0F, 0xC3C3)
SCRAMBLE = ((41, 0x1234), (617, 0x0000), (3, 0x0005), (1007, 0xFFFF))

# Fills the header's structs with the values the Python packers get, and prints their bytes
C_PROGRAM = r"""
#include <stdio.h>
#include <string.h>
#include "kal_regs.h"

static void dump(const void *p, size_t n) {
  const unsigned char *b = p;
  for (size_t i = 0; i < n; i++) printf("%02x", b[i]);
  printf("\n");
}

int main(void) {
  struct kal_desc_pdcch d;
  memset(&d, 0, sizeof d);
  d.tag = 0x89ABCDEFu; d.mode = KAL_MODE_PDCCH; d.list = KAL_LIST_4; d.rnti_count = 3; d.cand_count = 2;
  d.result_addr = 0x5A00012340ull; d.cand_addr = 0x5A00056780ull; d.slot = 0xBEEF;
  d.rnti[0] = 0x1234; d.rnti[1] = 0xBEEF; d.rnti[2] = 0x0001;
  d.scramble[0].n_id = 41; d.scramble[0].n_rnti = 0x1234; d.scramble[3].n_id = 1007; d.scramble[3].n_rnti = 0xFFFF;
  dump(&d, sizeof d);

  struct kal_desc_pbch p;
  memset(&p, 0, sizeof p);
  p.tag = 7; p.mode = KAL_MODE_PBCH; p.list = KAL_LIST_8; p.first_cce = 120; p.l_max = 64;
  p.result_addr = 0x123456789Aull; p.slot = 513; p.n_id_cell = 1007; p.ssb_index = 5;
  dump(&p, sizeof p);

  struct kal_desc_uci u;
  memset(&u, 0, sizeof u);
  u.tag = 0x55; u.mode = KAL_MODE_UCI; u.result_addr = 0x1000; u.payload_addr = 0x2008; u.a = 40; u.e = 200;
  u.n = 256;
  dump(&u, sizeof u);

  struct kal_cand c = {17, 3, 140, 2, 864, 512};
  dump(&c, sizeof c);

  struct kal_attempt a;
  memset(&a, 0, sizeof a);
  a.status_flags = KAL_ATT_GATED | KAL_ATT_MULTI; a.path_rnti = 5 | (6 << KAL_ATT_RNTI_SHIFT); a.dup_of = 0;
  a.leaves = 77; a.metric = 0xABCDE; a.e = 1728; a.n = 512;
  dump(&a, sizeof a);
  return 0;
}
"""


def c_bytes(tmp_path):
    compiler = shutil.which("gcc") or shutil.which("cc")
    assert compiler, "no C compiler for the header layout check"
    source = tmp_path / "layout.c"
    source.write_text(C_PROGRAM)
    binary = tmp_path / "layout"
    subprocess.run([compiler, "-std=c11", "-I", str(REPO / "include"), str(source), "-o", str(binary)], check=True)
    lines = subprocess.run([str(binary)], capture_output=True, text=True, check=True).stdout.split()
    return [bytes.fromhex(line) for line in lines]


def test_packing_matches_register_header(tmp_path):
    pdcch, pbch, uci, cand, attempt = c_bytes(tmp_path)
    job = PdcchJob(0x89ABCDEF, RNTIS[:3], [Candidate(0, 0, 1)] * 2, list_size=4, slot=0xBEEF,
                   scramble=((41, 0x1234), (0, 0), (0, 0), (1007, 0xFFFF)), result_addr=0x5A00012340,
                   cand_addr=0x5A00056780)
    assert job.pack() == pdcch
    assert PbchJob(7, 120, 1007, 5, 64, 8, 513, 0x123456789A).pack() == pbch
    assert UciJob(0x55, np.zeros(40, dtype=np.int64), 200, 256, 0x1000, 0x2008).pack() == uci
    assert Candidate(17, 3, 140, 2, 864, 512).pack() == cand
    record = J.AttemptRecord(status=ATT["GATED"], multi=True, path=5, rnti=6, leaves=77, metric=0xABCDE, e=1728,
                             n=512)
    assert record.pack() == attempt


def test_descriptor_round_trip_ignores_reserved_bits():
    rng = np.random.default_rng(3)
    job = PdcchJob(0x1234, RNTIS[:5], [Candidate(8, 3, 40, 1)], 2, 77, SCRAMBLE, result_addr=0x5A_0000_1008,
                   cand_addr=0x5A_0000_2000)
    clean = J.parse_descriptor(job.pack())
    dirty = J.parse_descriptor(job.pack(bytes(rng.integers(0, 256, 64).astype(np.uint8))))
    for key in ("tag", "mode", "list", "rnti_count", "cand_count", "cand_addr", "slot", "scramble", "result_addr"):
        assert clean[key] == dirty[key], key
    assert clean["rntis"][:5] == dirty["rntis"][:5]
    raw = job.pack_candidates([0xFFFF])
    assert Candidate.unpack(raw).al == 8 and Candidate.unpack(raw).scramble & 3 == 1


def mix():
    rng = np.random.default_rng(5)
    slot = SlotBuilder(rng)
    cands = [Candidate(0, 0, 12, 0), Candidate(2, 1, 40, 1), Candidate(4, 2, 60, 2), Candidate(8, 3, 40, 3),
             Candidate(16, 4, 140, 0), Candidate(32, 1, 60, 1, e=180), Candidate(34, 0, 6, 2, n=32),
             Candidate(36, 0, 20, 0, e=100, n=128), Candidate(40, 2, 30, 1, e=300)]
    payloads = []
    for c, cand in enumerate(cands):
        payloads.append(random_payload(rng, cand.a))
        slot.dci(cand, payloads[-1], RNTIS[c % 8], SCRAMBLE[cand.scramble], sigma=4.0)
    cands += [Candidate(96, 0, 40, 0), Candidate(97, 0, 20, 0), Candidate(98, 0, 100, 0), Candidate(0, 5, 40),
              Candidate(0, 3, 141), Candidate(0, 3, 40, e=63), Candidate(0, 3, 40, n=48), Candidate(124, 3, 40)]
    slot.zero(96)
    slot.zero(97)
    sparse = np.zeros(108, dtype=np.int64)
    sparse[::11] = 20
    slot.place(97, sparse)
    return slot.packet(3), cands, payloads


def test_pdcch_job_decodes_every_class():
    packet, cands, payloads = mix()
    job = PdcchJob(0x42, RNTIS, cands, 8, 3, SCRAMBLE)
    result = J.decode_job(job.pack(), job.pack_candidates(), packet.bank())
    for c, payload in enumerate(payloads):
        att = result.attempts[c]
        assert att.status == ATT["HIT"], (c, att.status)
        assert att.rnti == c % 8 and np.array_equal(att.payload, payload)
    tail = [att.status for att in result.attempts[len(payloads):]]
    # Candidate 98 has K = 124 above its resolved E = 108, so it is MALFORMED like the five after it
    assert tail == [ATT["ALL_ZERO"], ATT["ERASED"]] + [ATT["MALFORMED"]] * 6
    assert [att.n for att in result.attempts[:len(payloads)]] == [128, 256, 512, 512, 512, 256, 32, 128, 512]

    raw = result.pack()
    view = J.unpack_result(raw)
    assert view["hits"] == len(payloads) and view["count"][ATT["HIT"]] == len(payloads)
    assert len(raw) == J.HEADER_BYTES + 16 * len(cands) + 32 * len(payloads)
    for h, entry in enumerate(view["hit_entries"]):
        assert bytes.fromhex(entry["payload"]) == J.pack_bits(payloads[h])
    assert J.compare_result(result, raw) == []
    corrupted = bytearray(raw)
    corrupted[J.HEADER_BYTES + 3] ^= 1
    assert J.compare_result(result, bytes(corrupted))
    corrupted = bytearray(raw)
    corrupted[J.HEADER_BYTES + 12] ^= 0xFF  # CYCLES
    assert J.compare_result(result, bytes(corrupted)) == []


def test_job_level_checks():
    base = PdcchJob(1, RNTIS[:2], [Candidate(0, 0, 12)])
    assert J.job_check(J.parse_descriptor(base.pack()), 0) == J.JOB_OK
    assert J.job_check(J.parse_descriptor(base.pack()), 1) == J.JOB_MALFORMED
    for change in ({"mode": 4}, {"list_code": 0}, {"rnti_count": 0}, {"rnti_count": 9}, {"cand_count": 49}):
        job = PdcchJob(1, RNTIS[:2], [Candidate(0, 0, 12)], **change)
        assert J.job_check(J.parse_descriptor(job.pack()), 0) == J.JOB_MALFORMED, change
    for change in ({"first_cce": 121}, {"l_max": 16}, {"n_id_cell": 1008}, {"list_code": 0}):
        job = PbchJob(**{**dict(tag=1, first_cce=0, n_id_cell=0), **change})
        assert J.job_check(J.parse_descriptor(job.pack()), 0) == J.JOB_MALFORMED, change
    payload = np.zeros(40, dtype=np.int64)
    assert J.job_check(J.parse_descriptor(UciJob(1, payload, 51).pack()), 1) == J.JOB_OK
    assert J.job_check(J.parse_descriptor(UciJob(1, payload, 50).pack()), 1) == J.JOB_MALFORMED
    assert J.job_check(J.parse_descriptor(UciJob(1, np.zeros(12), 20).pack()), 1) == J.JOB_MALFORMED
    assert J.job_check(J.parse_descriptor(UciJob(1, np.zeros(12), 21).pack()), 1) == J.JOB_OK
    assert J.job_check(J.parse_descriptor(UciJob(1, np.zeros(1013), 2000).pack()), 1) == J.JOB_OK
    assert J.job_check(J.parse_descriptor(UciJob(1, np.zeros(360), 1088).pack()), 1) == J.JOB_OK
    assert J.job_check(J.parse_descriptor(UciJob(1, np.zeros(1013), 1035).pack()), 1) == J.JOB_MALFORMED
    assert J.job_check(J.parse_descriptor(UciJob(1, np.zeros(1706), 8193).pack()), 1) == J.JOB_MALFORMED
    assert J.job_check(J.parse_descriptor(UciJob(1, payload, 200, n=48).pack()), 1) == J.JOB_MALFORMED
    empty = J.empty_job(PdcchJob(9, RNTIS[:1], []).pack())
    assert empty.status == J.JOB_OK and empty.pack()[6] == 0


def uci_check(a, e, n=0):
    return J.job_check(J.parse_descriptor(UciJob(1, np.zeros(a, dtype=np.int64), e, n).pack()), 1)


@pytest.mark.parametrize("a,e,blocks", [(359, 1087, 1), (359, 1088, 1), (360, 1087, 1), (360, 1088, 2), (1012, 1087, 1),
                                        (1012, 1088, 2), (1013, 1087, 2), (1013, 1036, 2), (1706, 8192, 2),
                                        (12, 8192, 1), (359, 8192, 1)])
def test_uci_block_count_at_the_thresholds(a, e, blocks):
    layout = J.uci_layout(a, e)
    assert layout.blocks == blocks
    if blocks == 2:
        assert (layout.k, layout.e) == ((a + 1) // 2 + 11, e // 2)
    else:
        assert (layout.k, layout.e) == (a + 6 if a <= 19 else a + 11, e)
    assert uci_check(a, e) == J.JOB_OK


@pytest.mark.parametrize("a,e,n,status", [
    (1013, 1035, 0, J.JOB_MALFORMED),  # E = 2 K_r - 1
    (1013, 1036, 0, J.JOB_OK),
    (1706, 1727, 0, J.JOB_MALFORMED),
    (1706, 1728, 0, J.JOB_OK),
    (1013, 10, 0, J.JOB_MALFORMED),
    (1013, 8193, 0, J.JOB_MALFORMED),
    (1013, 8192, 0, J.JOB_OK),
    (1013, 2048, 512, J.JOB_MALFORMED),  # N below K_r = 518
    (1013, 2048, 1024, J.JOB_OK),
    (360, 1088, 128, J.JOB_MALFORMED),
    (360, 1088, 256, J.JOB_OK),  # below K + n_PC of one block, but not below K_r
    (360, 1087, 256, J.JOB_MALFORMED),
    (360, 1088, 384, J.JOB_MALFORMED),
    (360, 1088, 2048, J.JOB_MALFORMED),
    (1707, 8192, 0, J.JOB_MALFORMED),
    (359, 8193, 0, J.JOB_MALFORMED),
])
def test_uci_two_block_checks(a, e, n, status):
    assert uci_check(a, e, n) == status


def test_former_unsupported_code_is_gone():
    assert not hasattr(J, "JOB_UNSUPPORTED")
    assert (J.JOB_OK, J.JOB_MALFORMED, J.JOB_STALE_SLOT, J.JOB_AXI_ERROR, J.JOB_ABORTED) == (0, 1, 2, 3, 4)


@pytest.mark.parametrize("a,e,n,header", [(361, 1091, 0, (545, 512, 2, 192)), (1706, 8192, 0, (4096, 1024, 2, 864)),
                                          (360, 1088, 256, (544, 256, 2, 191)), (40, 200, 0, (200, 256, 1, 51)),
                                          (12, 21, 0, (21, 32, 1, 18)), (1013, 1035, 0, (0, 0, 0, 0))])
def test_uci_result_header_fields(a, e, n, header):
    payload = random_payload(np.random.default_rng(a), a)
    job = UciJob(7, payload, e, n)
    result, bits = J.uci_job(job.pack(), job.pack_payload())
    raw = result.pack()
    assert len(raw) == J.HEADER_BYTES
    e_field, n_field, blocks, k = header
    assert int.from_bytes(raw[24:26], "little") == e_field and int.from_bytes(raw[26:28], "little") == n_field
    assert raw[28] == blocks and raw[29] == 0 and int.from_bytes(raw[30:32], "little") == k
    view = J.unpack_result(raw)
    assert (view["e"], view["n"], view["blocks"], view["k"], view["reserved"]) == (*header, 0)
    if blocks == 0:
        assert result.status == J.JOB_MALFORMED and bits is None
        return
    assert result.status == J.JOB_OK and len(bits) == e
    assert np.array_equal(bits, J.encode_uci(payload, e, n or None)[1])
    for offset in (28, 30, 31):
        corrupted = bytearray(raw)
        corrupted[offset] ^= 1
        assert J.compare_result(result, bytes(corrupted)), offset


def test_two_block_uci_packet_beats():
    payload = random_payload(np.random.default_rng(9), 361)
    job = UciJob(3, payload, 1091)
    _, bits = J.uci_job(job.pack(), job.pack_payload())
    _, block0 = J.encode_uci(np.concatenate([[0], payload[:180]]), 545)
    _, block1 = J.encode_uci(payload[180:], 545)
    beats = J.uci_beats(bits)
    assert len(beats) == 35 and beats[-1][1] == 0x1 and beats[-1][0] >> 3 == 0
    data, _ = beats[17]
    assert data & 1 == block0[544]
    assert [(data >> j) & 1 for j in range(1, 32)] == list(block1[:31])
    assert (beats[-1][0] >> 2) & 1 == 0  # f_1090, the pad bit of odd E


@pytest.mark.parametrize("l_max", [4, 8, 64])
def test_pbch_job_round_trip_through_py3gpp(l_max):
    rng = np.random.default_rng(l_max)
    trblk = rng.integers(0, 2, 24)
    sfn, hrf, n_id_cell, ssb_index = int(rng.integers(0, 1024)), 1, int(rng.integers(0, 1008)), 6
    coded = py3gpp.nrBCH(trblk, sfn, hrf, l_max, 0, n_id_cell).astype(np.int64)
    v = ssb_index & (3 if l_max == 4 else 7)
    slot = SlotBuilder(rng)
    slot.pbch(16, coded, n_id_cell, ssb_index, l_max, sigma=6.0,
              sequence=py3gpp.nrPBCHPRBS(n_id_cell, v, 864).astype(np.int64))
    job = PbchJob(5, 16, n_id_cell, ssb_index, l_max, 8, 2)
    result = J.decode_job(job.pack(), b"", slot.packet(2).bank())
    att = result.attempts[0]
    expected = np.concatenate([trblk, [(sfn >> 3) & 1, (sfn >> 2) & 1, (sfn >> 1) & 1, sfn & 1, hrf, 0, 0, 0]])
    assert att.status == ATT["HIT"] and att.e == 864 and att.n == 512
    assert np.array_equal(att.payload, expected)


@pytest.mark.parametrize("first", [0, 1])
def test_dedup_of_nested_candidates_in_both_orders(first):
    rng = np.random.default_rng(8)
    slot = SlotBuilder(rng)
    al16, al8 = Candidate(16, 4, 40, 1), Candidate(16, 3, 40, 1)
    payload = random_payload(rng, 40)
    slot.dci(al16, payload, RNTIS[1], SCRAMBLE[1], sigma=6.0)
    order = [al16, al8] if first == 0 else [al8, al16]
    job = PdcchJob(1, RNTIS, order, scramble=SCRAMBLE)
    result = J.decode_job(job.pack(), job.pack_candidates(),
                          slot.packet(0).bank())
    a, b = result.attempts
    assert sorted([a.status, b.status]) == [ATT["HIT"], ATT["DUPLICATE"]]
    best, other = (a, b) if a.status == ATT["HIT"] else (b, a)
    assert best.metric * other.e <= other.metric * best.e
    assert other.dup_of == result.attempts.index(best)
    assert len(result.hits) == 1


def test_bank_pick_match_and_expiry():
    banks = J.BankSet(deadline_ticks=2)
    packet = J.LlrPacket(slot=10, llrs=np.zeros(8 * 1728, dtype=np.int64))
    assert banks.packet(packet) == 0
    assert banks.packet(J.LlrPacket(slot=11, llrs=np.zeros(8 * 100, dtype=np.int64))) == 1
    assert banks.cces[1] == 7 and banks.match(10) == 0 and banks.match(12) is None
    assert banks.later_slot_seen(10) and not banks.later_slot_seen(11)
    banks.in_use[0] = True
    assert banks.pick() is None
    banks.in_use[0] = False
    assert banks.pick() == 0
    banks.tick()
    assert banks.tick() == [0, 1]
    assert banks.match(10) is None and banks.pick() == 0
    assert J.slot_later(0, 0xFFFF) and not J.slot_later(0xFFFF, 0) and not J.slot_later(5, 5)
    big = J.LlrPacket(slot=1, llrs=np.zeros(8 * 1800, dtype=np.int64))
    assert big.dropped == 72 and big.cces == 128


def test_bank_store_saturates_and_honours_tkeep():
    llrs = np.array([-128, -127, 0, 5, 127, -3, 9, 1] * 14, dtype=np.int64)
    keep = np.ones_like(llrs)
    keep[3] = 0
    bank = J.LlrPacket(slot=0, llrs=llrs, keep=keep).bank()
    assert list(bank.llrs[:8]) == [-127, -127, 0, 0, 127, -3, 9, 1]
    assert bank.cces == 1


def test_stop_points():
    packet, cands, _ = mix()
    job = PdcchJob(0x42, RNTIS, cands, 8, 3, SCRAMBLE)
    full = J.outcomes(job.pack(), job.pack_candidates(), packet.bank(), J.Config())
    stop = J.Stop(first_skipped=4, aborted=3)
    assert J.legal_stop(full, stop)
    result = J.decode_job(job.pack(), job.pack_candidates(), packet.bank(), stop=stop, full=full)
    statuses = [att.status for att in result.attempts]
    assert statuses[:3] == [ATT["HIT"]] * 3 and statuses[3] == ATT["ABORTED"]
    assert set(statuses[4:]) == {ATT["SKIPPED"]}
    assert J.infer_stop(result.pack()) == stop
    assert not J.legal_stop(full, J.Stop(first_skipped=5, aborted=3))
    assert J.legal_stop(full, J.Stop(first_skipped=12, aborted=8))  # prepared outcomes after the abort
    skipped = J.all_skipped(job.pack(), J.JOB_STALE_SLOT)
    assert skipped.pack()[6] == len(cands) and skipped.counts()[ATT["SKIPPED"]] == len(cands)


def test_uci_job_and_beats():
    rng = np.random.default_rng(2)
    payload = random_payload(rng, 40)
    job = UciJob(3, payload, 200)
    result, bits = J.uci_job(job.pack(), job.pack_payload())
    assert result.status == J.JOB_OK and result.e == 200 and len(bits) == 200
    beats = J.uci_beats(bits)
    assert len(beats) == 7 and beats[-1][1] == 0x1 and all(mask == 0xF for _, mask in beats[:-1])
    assert beats[0][0] == sum(int(b) << j for j, b in enumerate(bits[:32]))
