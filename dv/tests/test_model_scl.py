import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import kal_model as km  # noqa: E402
from kal_model.construction import MODE_NOCRC, MODE_PBCH, build_code, custom_code  # noqa: E402
from kal_model.crc import pbch_crc_attach  # noqa: E402
from kal_model.encoder import place_bits  # noqa: E402
from kal_model.float_scl import crc_select  # noqa: E402
from kal_model.stimulus import codeword, dci_frames, near_pair_channel, noise_channel  # noqa: E402
from kal_model.frontend import READ_ALL_ZERO, READ_ERASED, READ_OK, RECIP  # noqa: E402

import kal_winner_cases  # noqa: E402

HIT = km.STATUS["HIT"]
SHADOW_MARGIN = 64
RNTIS = (0x1234, 0xBEEF, 0x0001, 0x7FFF, 0x8000, 0x4A4A, 0x0F0F, 0xC3C3)
STATUS_NAMES = {value: name for name, value in km.STATUS.items()}
WINNER_CASES = kal_winner_cases.load()


def dci_channel(rng, payload, rnti, e, sigma):
    code, fixed, _, _ = dci_frames(rng, payload, rnti, e, sigma)
    return code, fixed[0]


# FRONT END

def test_recip_table_ends():
    assert RECIP[0] == 16257 and RECIP[63] == 8224


def test_normalization_by_hand():
    cce = np.full((1, 108), 16)
    cce[0, ::2] = -16
    status, out = km.candidate_readout(cce, 108)
    # S = 1728, e = 10, f = 44, RECIP[44] = 9664, M = 2038, sh = 12
    assert status == READ_OK
    assert (np.abs(out) == 8).all()
    assert (out[::2] < 0).all() and (out[1::2] > 0).all()


def test_normalization_saturates_and_rounds():
    cce = np.zeros((1, 108), dtype=int)
    cce[0, 0] = 127
    cce[0, 1] = -1
    status, out = km.candidate_readout(cce, 108)
    # S = 128, e = 7, f = 0, M = (864 * 16257) >> 12 = 3429, sh = 9
    assert out[0] == 31
    assert out[1] == -((3429 + 256) >> 9)
    assert (out[2:] == 0).all()


def test_all_zero_and_erased():
    status, _ = km.candidate_readout(np.zeros((2, 108), dtype=int), 216, erase_thr=5)
    assert status == READ_ALL_ZERO
    cand = np.zeros((2, 108), dtype=int)
    cand[0, 0] = 3
    status, _ = km.candidate_readout(cand, 216, erase_thr=5)
    assert status == READ_ERASED
    cand[1, :] = 20
    status, out = km.candidate_readout(cand, 216, erase_thr=5)
    assert status == READ_OK and (out[:108] == 0).all() and (out[108:] == 8).all()


def test_port_saturation():
    assert list(km.port_saturate(np.array([-128, -127, 0, 127]))) == [-127, -127, 0, 127]


def test_repetition_saturates_in_order():
    code = build_code(8, 64, MODE_NOCRC, n=32, k=8)
    llr = np.zeros(64, dtype=int)
    llr[0], llr[32] = 100, 100
    llr[1], llr[33] = 127, -127
    d, _ = km.rate_recover(llr, code)
    assert d[code.pattern[0]] == 127
    assert d[code.pattern[1]] == 0


def test_sparse_candidate_nonzero_count():
    code = build_code(40, 216)
    llr = np.zeros(216, dtype=int)
    llr[:50] = 5
    _, nz = km.rate_recover(llr, code)
    assert nz == 50 and nz < code.k


# DECODER

@pytest.mark.parametrize("a_len,e", [(8, 40), (16, 60), (20, 108), (40, 216), (40, 864), (100, 300), (140, 1728),
                                     (30, 70)])
@pytest.mark.parametrize("list_size", [2, 4, 8])
def test_clean_frames_hit(a_len, e, list_size):
    rng = np.random.default_rng(a_len * e + list_size)
    payload = rng.integers(0, 2, a_len)
    code, d = dci_channel(rng, payload, RNTIS[3], e, 0.05)
    out = km.decode(d, code, km.Attempt(list_size, RNTIS, gate=1 << 19)).frame(0)
    assert out["status"] == HIT
    assert out["rnti_idx"] == 3
    assert np.array_equal(out["payload"], payload)
    assert out["leaves"] == code.n // 4


def test_fixed_point_tracks_float_at_moderate_noise():
    rng = np.random.default_rng(11)
    payload = rng.integers(0, 2, (400, 40))
    code, chan, chan_float, _ = dci_frames(rng, payload, RNTIS[0], 216, 1.25)
    out = km.decode(chan, code, km.Attempt(8, RNTIS[:1], gate=1 << 19))
    ok = ((out.status == HIT) & (out.payload == payload).all(axis=1)).mean()
    info, pm = km.float_scl_decode(chan_float, code, 8)
    found, got, _ = crc_select(code, info, pm, list(RNTIS[:1]))
    ok_float = (found & (got == payload).all(axis=1)).mean()
    assert 0.3 < ok_float < 0.99
    assert ok > ok_float - 0.08


# The delta bits land on masked CRC bits whose u rows are light enough for the second codeword to stay in the list.
NEAR_CASES = [(128, 0x8000), (128, 0x0800), (256, 0x0080)]


@pytest.mark.parametrize("n,delta", NEAR_CASES)
def test_near_rnti_is_shadowed(n, delta):
    rng = np.random.default_rng(12)
    code = build_code(40, n, n=n)
    for trial in range(3):
        payload = rng.integers(0, 2, 40)
        chan = near_pair_channel(code, payload, 0x5A5A, 0x5A5A ^ delta, strong=100, weak=1)
        out = km.decode(chan, code, km.Attempt(8, (0x5A5A ^ delta,), gate=1 << 19, shadow_margin=0)).frame(0)
        assert out["status"] == km.STATUS["NO_HIT"] and out["shadowed"]


@pytest.mark.parametrize("n,delta", NEAR_CASES)
def test_near_rnti_margin(n, delta):
    """With the reset margin, a near tie below it is a hit and a gap of exactly the margin is shadowed."""
    rng = np.random.default_rng(17)
    code = build_code(40, n, n=n)
    rnti = (0x5A5A ^ delta,)
    for trial in range(3):
        payload = rng.integers(0, 2, 40)
        tie = near_pair_channel(code, payload, 0x5A5A, 0x5A5A ^ delta, strong=100, weak=1)
        out = km.decode(tie, code, km.Attempt(8, rnti, gate=1 << 19, shadow_margin=SHADOW_MARGIN))
        assert 0 < out.shadow_gap[0] < SHADOW_MARGIN
        assert out.status[0] == HIT and not out.shadowed[0] and np.array_equal(out.payload[0], payload)

        # The gap is the weak magnitude times the distance of the two codewords
        distance = int((codeword(code, payload, 0x5A5A) != codeword(code, payload, 0x5A5A ^ delta)).sum())
        assert SHADOW_MARGIN % distance == 0
        wide = near_pair_channel(code, payload, 0x5A5A, 0x5A5A ^ delta, strong=100, weak=SHADOW_MARGIN // distance)
        out = km.decode(wide, code, km.Attempt(8, rnti, gate=1 << 19, shadow_margin=SHADOW_MARGIN))
        assert out.shadow_gap[0] == SHADOW_MARGIN
        assert out.status[0] == km.STATUS["NO_HIT"] and out.shadowed[0]
        out = km.decode(wide, code, km.Attempt(8, rnti, gate=1 << 19, shadow_margin=SHADOW_MARGIN + 1))
        assert out.status[0] == HIT and not out.shadowed[0]


def test_pbch_masked_crc_bits_act_unmasked():
    """A better PBCH path that fails CRC bit 9 is an ordinary failed path, so the correct path behind it wins."""
    code = build_code(32, 864, MODE_PBCH, n=512)
    payload = np.random.default_rng(21).integers(0, 2, 32)
    sent = pbch_crc_attach(payload)
    flipped = sent.copy()
    flipped[32 + 9] ^= 1
    first = km.polar_encode(place_bits(code, flipped))
    second = km.polar_encode(place_bits(code, sent))
    magnitude = np.where(first == second, 100, 1)
    chan = np.where(first == 1, -magnitude, magnitude)
    out = km.decode(chan, code, km.Attempt(8, (), gate=1 << 19, shadow_margin=0), trace=True).frame(0)
    last = out["trace"][-1]
    assert last["failed"][0] and last["alive"][0] == 0
    assert out["status"] == HIT and out["path"] == 1 and not out["shadowed"]
    assert np.array_equal(out["payload"], payload)


@pytest.mark.parametrize("n,delta", NEAR_CASES)
def test_two_rntis_pass_on_different_paths(n, delta):
    rng = np.random.default_rng(16)
    code = build_code(40, n, n=n)
    payload = rng.integers(0, 2, 40)
    chan = near_pair_channel(code, payload, 0x5A5A, 0x5A5A ^ delta, strong=100, weak=1)
    out = km.decode(chan, code, km.Attempt(8, (0x0001, 0x5A5A ^ delta, 0x5A5A), gate=1 << 19)).frame(0)
    assert out["status"] == HIT and out["rnti_idx"] == 2 and out["path"] == 0 and out["multi"]
    assert np.array_equal(out["payload"], payload)


def test_wrong_rnti_is_not_a_hit():
    rng = np.random.default_rng(13)
    for trial in range(10):
        payload = rng.integers(0, 2, 60)
        code, d = dci_channel(rng, payload, 0x1111, 432, 0.1)
        out = km.decode(d, code, km.Attempt(8, (0x2222, 0x3333), gate=1 << 19)).frame(0)
        assert out["status"] in (km.STATUS["EARLY_STOP"], km.STATUS["NO_HIT"])


def test_trace_invariants():
    rng = np.random.default_rng(14)
    payload = rng.integers(0, 2, 40)
    code, d = dci_channel(rng, payload, RNTIS[1], 216, 0.7)
    out = km.decode(d, code, km.Attempt(8, RNTIS, gate=1 << 19), trace=True).frame(0)
    assert len(out["trace"]) == out["leaves"]
    for entry in out["trace"]:
        active = entry["active"]
        count = int(active.sum())
        assert active[:count].all() and not active[count:].any()
        assert entry["pm"][active].min() == 0
        if entry["frozen"]:
            assert (entry["parent"] == np.arange(8)).all() and (entry["pattern"] == 0).all()


def test_nocrc_single_information_leaf():
    rng = np.random.default_rng(15)
    for k in range(1, 5):
        code = custom_code(32, np.arange(32 - k, 32))
        assert (code.leaf_class != 0).sum() == 1
        c = rng.integers(0, 2, k)
        x = km.polar_encode(place_bits(code, c))
        out = km.decode(np.where(x == 1, -20, 20), code, km.Attempt(8, (), gate=1 << 19)).frame(0)
        assert out["status"] == HIT and np.array_equal(out["payload"], c)


# GATE STOP (review R1)

@pytest.mark.parametrize("a_len", [40, 140])
def test_gate_stop_never_changes_outcome(a_len):
    rng = np.random.default_rng(a_len)
    e = 864
    code = build_code(a_len, e)
    chan = list(noise_channel(rng, code, 150))
    for frame in range(150):
        payload = rng.integers(0, 2, a_len)
        chan.append(dci_channel(rng, payload, RNTIS[frame % 8], e, 0.2 + frame / 150)[1])
    chan = np.array(chan)
    stopped = 0
    for metric_thr in (16, 64, 256):
        gate = (metric_thr * e) >> 8
        full = km.decode(chan, code, km.Attempt(8, RNTIS, gate=gate, gate_stop=False))
        fast = km.decode(chan, code, km.Attempt(8, RNTIS, gate=gate))
        assert np.array_equal(full.status == HIT, fast.status == HIT)
        hits = full.status == HIT
        assert np.array_equal(full.payload[hits], fast.payload[hits])
        assert np.array_equal(full.rnti_idx[hits], fast.rnti_idx[hits])
        assert np.array_equal(full.abs_metric[hits], fast.abs_metric[hits])
        early = (fast.status == km.STATUS["GATED"]) & (fast.leaves < full.leaves)
        stopped += early.sum()
        assert (fast.leaves <= full.leaves).all()
    assert stopped > 0


# WINNER

@pytest.mark.parametrize("case", WINNER_CASES, ids=[case["kind"] + "-" + str(case["n"]) for case in WINNER_CASES])
def test_winner_follows_rule(case):
    """The record matches the winner and stopping rules applied to the trace, on cases where the smallest metric is
    not on the lowest unfailed path, where two paths tie, where the winner has saturated and where a gate stop
    follows a frozen leaf."""
    rnti = tuple(case["rnti"]) if case["mode"] == "PDCCH" else ()
    att = km.Attempt(case["list_size"], rnti, gate=case["gate"], shadow_margin=case["shadow_margin"])
    out = km.decode(case["chan"], case["code"], att, trace=True).frame(0)
    want = kal_winner_cases.expected(case, out)
    got = {"status": STATUS_NAMES[out["status"]], "path": out["path"], "rnti_idx": out["rnti_idx"],
           "multi": out["multi"], "abs_metric": out["abs_metric"]}
    assert got == want
    assert not out["shadowed"]
