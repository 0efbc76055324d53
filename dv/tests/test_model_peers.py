import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import py3gpp  # noqa: E402
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave  # noqa: E402

import kal_model as km  # noqa: E402
from kal_model.construction import MODE_NOCRC, MODE_PBCH, RM_PUNCTURE, RM_REPEAT, RM_SHORTEN, build_code  # noqa: E402
from kal_model.crc import crc24c_row, pbch_crc_attach, syndrome_seed  # noqa: E402
from kal_model.encoder import place_bits  # noqa: E402
from kal_model.float_scl import crc_select  # noqa: E402

RNG_SEED = 20240611


# CONSTRUCTION

@pytest.mark.parametrize("k,n", [(25, 32), (30, 64), (56, 512), (64, 128), (100, 256), (164, 512), (200, 1024)])
def test_frozen_set_matches_py3gpp_without_rate_matching(k, n):
    code = build_code(k, n, MODE_NOCRC, n=n, k=k, uplink=n > 512)
    _, info_pos = generate_5g_ranking(k, n)
    assert np.array_equal(code.info_pos, np.sort(info_pos))
    assert (~code.frozen).sum() == k


@pytest.mark.parametrize("e,k,n_max,expected", [(864, 56, 9, 512), (216, 64, 9, 256), (108, 36, 9, 128),
                                                 (1728, 164, 9, 512), (8192, 1000, 10, 1024), (54, 30, 9, 64),
                                                 (40, 25, 9, 64), (32, 25, 9, 32), (150, 60, 9, 256), (300, 30, 9, 256),
                                                 (545, 192, 10, 512), (544, 191, 10, 512), (518, 518, 10, 1024),
                                                 (4096, 864, 10, 1024), (750, 361, 10, 1024)])
def test_code_length_selection(e, k, n_max, expected):
    assert km.select_log2_n(e, k, n_max) == expected.bit_length() - 1


def test_prefreeze_rules():
    code = build_code(40, 216, n=256)  # K=64: puncturing, E >= 3N/4 is false
    assert code.rm_mode == RM_PUNCTURE
    assert code.frozen[code.pattern[:256 - 216]].all()
    assert code.frozen[:-(-(9 * 256 - 4 * 216) // 16)].all()
    code = build_code(40, 100, n=128)  # K=64, 16K > 7E: shortening
    assert code.rm_mode == RM_SHORTEN
    assert code.frozen[code.pattern[100:]].all()
    assert (~code.frozen).sum() == 64
    code = build_code(12, 200, n=256)  # K=36, E >= 3N/4
    assert code.rm_mode == RM_PUNCTURE
    assert code.frozen[:-(-(3 * 256 - 2 * 200) // 4)].all()


def test_crc_interleaver_is_the_38212_pattern():
    pattern = polar_precode_interleave(164)
    assert sorted(pattern) == list(range(164))
    assert list(pattern[:8]) == [0, 2, 4, 7, 9, 14, 19, 20]
    code = build_code(40, 864)
    assert np.array_equal(code.crc_idx, polar_precode_interleave(64))


def test_leaf_classes():
    code = build_code(40, 864)
    frozen = code.frozen.reshape(-1, 4)
    assert np.array_equal(code.leaf_class == 0, frozen.all(axis=1))
    assert np.array_equal(code.leaf_class == 2, ~frozen.any(axis=1))


# CRC

def test_dci_crc_matches_py3gpp():
    rng = np.random.default_rng(RNG_SEED)
    for a_len in (12, 40, 140):
        for rnti in (0, 0xFFFF, 0x4A3C):
            a = rng.integers(0, 2, a_len)
            ours = km.dci_crc_attach(a, rnti)
            peer = py3gpp.nrCRCEncode(np.concatenate([np.ones(24, int), a]), "24C", rnti)[:, 0]
            assert np.array_equal(ours, peer[24:])


@pytest.mark.parametrize("a_len", [12, 19, 20, 100])
def test_uci_crc_matches_py3gpp(a_len):
    a = np.random.default_rng(a_len).integers(0, 2, a_len)
    ours = km.uci_crc_attach(a)
    peer = py3gpp.nrCRCEncode(a, "6" if a_len <= 19 else "11")[:, 0]
    assert np.array_equal(ours, peer)


def test_distributed_syndrome_equals_crc():
    rng = np.random.default_rng(RNG_SEED + 1)
    for a_len, prefix in ((40, True), (32, False), (1, True)):
        a = rng.integers(0, 2, a_len)
        syndrome = syndrome_seed(a_len, prefix)
        for i in range(a_len):
            if a[i]:
                syndrome ^= crc24c_row(a_len - 1 - i)
        bits = (np.concatenate([np.ones(24, int), a]) if prefix else a)
        parity = km.crc_bits(bits, "24C")
        assert [(syndrome >> (23 - k)) & 1 for k in range(24)] == list(parity)


# ENCODING AND RATE MATCHING

@pytest.mark.parametrize("k,nmax,iil", [(56, 9, True), (164, 9, True), (100, 9, False), (300, 10, False)])
def test_polar_encode_matches_py3gpp(k, nmax, iil):
    c = np.random.default_rng(k).integers(0, 2, k)
    n = 1 << nmax
    mode = km.construction.MODE_PBCH if iil else MODE_NOCRC
    code = build_code(k - 24 if iil else k, n, mode, n=n, k=k, uplink=nmax == 10)
    ours = km.polar_encode(place_bits(code, c))
    assert np.array_equal(ours, py3gpp.nrPolarEncode(c, n, nmax=nmax, iil=iil))


@pytest.mark.parametrize("n,e", [(32, 32), (64, 100), (128, 250), (512, 864), (512, 1728)])
def test_repetition_rate_match_matches_py3gpp(n, e):
    x = np.random.default_rng(e).integers(0, 2, n)
    code = build_code(20, e, MODE_NOCRC, n=n, k=20)
    assert code.rm_mode == RM_REPEAT
    assert np.array_equal(km.rate_match(x, code), py3gpp.nrRateMatchPolar(x, 20, e))


@pytest.mark.parametrize("n,e,k", [(256, 216, 64), (128, 100, 64), (64, 50, 12), (512, 300, 100)])
def test_puncture_and_shorten_against_repetition_order(n, e, k):
    x = np.random.default_rng(n + e).integers(0, 2, n)
    code = build_code(k, e, MODE_NOCRC, n=n, k=k)
    full = py3gpp.nrRateMatchPolar(x, k, n)  # y_0..y_{N-1} in sub-block interleaved order
    expected = full[n - e:] if code.rm_mode == RM_PUNCTURE else full[:e]
    assert np.array_equal(km.rate_match(x, code), expected)


def test_repetition_rate_recover_matches_py3gpp():
    rng = np.random.default_rng(RNG_SEED + 2)
    code = build_code(32, 864, MODE_PBCH, n=512)
    llr = rng.integers(-20, 21, 864)
    ours, _ = km.rate_recover(llr, code)
    peer = py3gpp.nrRateRecoverPolar(llr.astype(float), 56, 512, False, False)
    assert np.array_equal(ours, peer.astype(int))


def test_rate_recover_inverts_rate_match():
    rng = np.random.default_rng(RNG_SEED + 3)
    for n, e, k in ((256, 216, 64), (128, 100, 64), (512, 1000, 64)):
        code = build_code(k, e, MODE_NOCRC, n=n, k=k)
        x = km.polar_encode(place_bits(code, rng.integers(0, 2, k)))
        d, nz = km.rate_recover(np.where(km.rate_match(x, code) == 1, -5, 5), code)
        seen = d != 0
        assert np.array_equal(np.where(d[seen] < 0, 1, 0), x[seen]) or code.rm_mode == RM_SHORTEN
        if code.rm_mode == RM_SHORTEN:
            kept = d != 127
            assert np.array_equal(np.where(d[kept] < 0, 1, 0), x[kept])
            assert (x[~kept] == 0).all()  # shortened positions carry frozen zeros
        assert nz == min(n, e)


def test_channel_interleaver_triangle():
    assert list(km.channel_interleave(np.arange(6))) == [0, 3, 5, 1, 4, 2]
    assert list(km.channel_interleave(np.arange(5))) == [0, 3, 1, 4, 2]
    out = km.channel_interleave(np.arange(1000))
    assert sorted(out) == list(range(1000))


# TWO UCI CODE BLOCKS

def triangle_interleave(bits):
    """38.212 clause 5.4.1.3 as written, NULL entries as None."""
    length = len(bits)
    t = 0
    while t * (t + 1) // 2 < length:
        t += 1
    v = [[None] * t for _ in range(t)]
    k = 0
    for i in range(t):
        for j in range(t - i):
            if k < length:
                v[i][j] = bits[k]
            k += 1
    out = []
    for j in range(t):
        for i in range(t - j):
            if v[i][j] is not None:
                out.append(v[i][j])
    return np.array(out, dtype=np.int64)


def peer_blocks(payload):
    padded = list(payload) if len(payload) % 2 == 0 else [0] + list(payload)
    half = len(padded) // 2
    return [np.array(padded[:half], dtype=np.int64), np.array(padded[half:], dtype=np.int64)]


def peer_block_bits(block, frozen, n, e):
    """CRC-11, polar code and rate matching by py3gpp on the model's frozen set, then the channel interleaver."""
    c = py3gpp.nrCRCEncode(block, "11")[:, 0].astype(np.int64)
    k = len(c)
    u = np.zeros(n, dtype=np.int64)
    u[~frozen] = c
    x = py3gpp.nrPolarEncode(u, n, nmax=n.bit_length() - 1)  # K = N, so u goes in as it is
    if e >= n:
        y = py3gpp.nrRateMatchPolar(x, k, e)
    else:
        full = py3gpp.nrRateMatchPolar(x, k, n)
        y = full[n - e:] if 16 * k <= 7 * e else full[:e]
    return c, triangle_interleave(y)


TWO_BLOCK_CASES = [(360, 1088, 0), (361, 1088, 0), (360, 1090, 0), (361, 1090, 0), (361, 1091, 0), (1013, 1036, 0),
                   (1013, 1037, 0), (1013, 8192, 0), (1706, 8192, 0), (1706, 1728, 0), (360, 2200, 512),
                   (1013, 2100, 1024), (360, 1088, 1024), (360, 1088, 256), (700, 1501, 0), (1013, 2048, 0)]


@pytest.mark.parametrize("a,e,n", TWO_BLOCK_CASES)
def test_two_uci_blocks_match_py3gpp_per_block(a, e, n):
    payload = np.random.default_rng(a * 10000 + e).integers(0, 2, a)
    code, packet = km.encode_uci(payload, e, n or None)
    blocks = peer_blocks(payload)
    k_r, e_r = len(blocks[0]) + 11, e // 2
    n_r = n or 1 << km.select_log2_n(e_r, k_r, 10)
    assert (code.k, code.e, code.n) == (k_r, e_r, n_r)
    assert tuple(km.uci_layout(a, e, n)) == (2, k_r, e_r, n_r, 0)
    assert (~code.frozen).sum() == k_r and not code.pc.any()
    if e_r >= n_r:
        _, info_pos = generate_5g_ranking(k_r, n_r)
        assert np.array_equal(np.flatnonzero(~code.frozen), np.sort(info_pos))

    assert len(packet) == e
    if e % 2:
        assert packet[-1] == 0
    for r, block in enumerate(blocks):
        c, want = peer_block_bits(block, code.frozen, n_r, e_r)
        assert np.array_equal(km.uci_crc_attach(block), c), f"block {r} CRC"
        assert np.array_equal(packet[r * e_r:(r + 1) * e_r], want), f"block {r} coded bits"


def test_random_two_block_sizes_match_py3gpp():
    rng = np.random.default_rng(RNG_SEED + 7)
    checked = 0
    while checked < 24:
        a = int(rng.integers(360, 1707))
        k_r = (a + 1) // 2 + 11
        e = int(rng.integers(2 * k_r, 8193))
        n = int(rng.choice([0, 256, 512, 1024]))
        if km.uci_layout(a, e).blocks != 2 or (n and n < k_r):
            continue
        payload = rng.integers(0, 2, a)
        code, packet = km.encode_uci(payload, e, n or None)
        e_r = e // 2
        for r, block in enumerate(peer_blocks(payload)):
            _, want = peer_block_bits(block, code.frozen, code.n, e_r)
            assert np.array_equal(packet[r * e_r:(r + 1) * e_r], want), f"A={a} E={e} N={n} block {r}"
        assert len(packet) == e and packet[2 * e_r:].sum() == 0
        checked += 1


SINGLE_BLOCK_HALVES = [case for case in TWO_BLOCK_CASES if (case[0] + 1) // 2 < 360 or case[1] // 2 < 1088]


@pytest.mark.parametrize("a,e,n", SINGLE_BLOCK_HALVES)
def test_two_block_packet_halves_are_single_block_packets(a, e, n):
    payload = np.random.default_rng(a + e).integers(0, 2, a)
    _, packet = km.encode_uci(payload, e, n or None)
    e_r = e // 2
    for r, block in enumerate(peer_blocks(payload)):
        assert km.uci_layout(len(block), e_r, n).blocks == 1
        code, single = km.encode_uci(block, e_r, n or None)
        assert code.k == len(block) + 11
        assert np.array_equal(packet[r * e_r:(r + 1) * e_r], single), f"block {r}"
    assert np.array_equal(packet[2 * e_r:], np.zeros(e % 2, dtype=np.int64))


def test_two_block_filler_and_offsets():
    payload = np.arange(361) % 2 ^ 1  # a_0 = 1, so a filler in the wrong place shows
    first, second = km.uci_code_blocks(payload)
    assert len(first) == len(second) == 181
    assert first[0] == 0 and np.array_equal(first[1:], payload[:180]) and np.array_equal(second, payload[180:])
    even = np.random.default_rng(4).integers(0, 2, 1706)
    first, second = km.uci_code_blocks(even)
    assert np.array_equal(first, even[:853]) and np.array_equal(second, even[853:])

    # the filler is a 0 ahead of a_0 in the coded bits too
    _, packet = km.encode_uci(payload, 1091)
    _, block0 = km.encode_uci(np.concatenate([[0], payload[:180]]), 545)
    _, block1 = km.encode_uci(payload[180:], 545)
    assert np.array_equal(packet, np.concatenate([block0, block1, [0]]))
    _, shifted = km.encode_uci(np.concatenate([payload[:180], [0]]), 545)
    assert not np.array_equal(block0, shifted)


def test_two_block_sizes_outside_the_checks_raise():
    zeros = np.zeros
    for a, e, n in ((1013, 1035, None), (1706, 1727, None), (1013, 8193, None), (1013, 2048, 512), (360, 1088, 128),
                    (360, 1088, 768), (360, 1088, 2048), (1707, 8192, None), (11, 100, None)):
        with pytest.raises(ValueError):
            km.encode_uci(zeros(a, dtype=np.int64), e, n)
    for a, e, n in ((1013, 1036, None), (1706, 1728, None), (1013, 2048, 1024), (360, 1088, 256)):
        assert len(km.encode_uci(zeros(a, dtype=np.int64), e, n)[1]) == e


# SCRAMBLING

def test_gold_sequence_matches_py3gpp():
    for c_init in (1, 0x5A5A5A5, km.pdcch_c_init(0x1234, 567)):
        assert np.array_equal(km.gold_sequence(c_init, 1000), py3gpp.nrPRBS(c_init, 1000))
    for v in (0, 3, 7):
        ours = km.gold_sequence(321, 864, offset=v * 864)
        assert np.array_equal(ours, py3gpp.nrPBCHPRBS(321, v, 864))


# PBCH

def test_pbch_round_trip_through_py3gpp():
    rng = np.random.default_rng(RNG_SEED + 4)
    for trial in range(3):
        trblk = rng.integers(0, 2, 24)
        cdblk = py3gpp.nrBCH(trblk, int(rng.integers(0, 1024)), trial & 1, 8, 0, int(rng.integers(0, 1008)))
        scrblk, crc_result = py3gpp.nrBCHDecode(1 - 2 * cdblk.astype(float), 8)[:2]
        assert crc_result == 0
        code, ours = km.encode_pbch_bits(scrblk)
        assert np.array_equal(ours, cdblk)

        noisy = 8 * (1 - 2 * cdblk) + rng.normal(0, 6, 864)
        llr = np.clip(np.round(noisy), -31, 31).astype(int)
        d, _ = km.rate_recover(llr, code)
        out = km.decode(d, code, km.Attempt(8, (), gate=1 << 19)).frame(0)
        assert out["status"] == km.STATUS["HIT"]
        assert np.array_equal(out["payload"], scrblk)
        peer_bits, peer_crc = py3gpp.nrBCHDecode(noisy, 8)[:2]
        assert peer_crc == 0 and np.array_equal(peer_bits, out["payload"])


def test_pbch_crc_attach_matches_nrbch_chain():
    payload = np.random.default_rng(5).integers(0, 2, 32)
    assert np.array_equal(pbch_crc_attach(payload), py3gpp.nrCRCEncode(payload, "24C")[:, 0])


# FLOAT DECODER PEER

def test_float_scl_equals_nrpolardecode_at_list_one():
    rng = np.random.default_rng(RNG_SEED + 5)
    k, n = 64, 512
    code = build_code(k, n, MODE_NOCRC, n=n, k=k)
    frames = 40
    c = rng.integers(0, 2, (frames, k))
    x = km.polar_encode(place_bits(code, c))
    chan = (1 - 2 * x) + rng.normal(0, 1.6, x.shape)
    info, _ = km.float_scl_decode(chan, code, 1)
    errors = 0
    for frame in range(frames):
        peer = py3gpp.nrPolarDecode(chan[frame], k, n, 1, nmax=9, iil=False)
        assert np.array_equal(info[frame, 0], peer)
        errors += int(not np.array_equal(peer, c[frame]))
    assert 0 < errors < frames  # the set holds both decoded and failed frames


def test_float_ca_scl_list_beats_sc():
    rng = np.random.default_rng(RNG_SEED + 6)
    a_len, e = 40, 864
    code = build_code(a_len, e)
    frames = 200
    payload = rng.integers(0, 2, (frames, a_len))
    cw = np.stack([km.encode_dci(p, 7, e)[1] for p in payload])
    llr = 2 * ((1 - 2 * cw) + rng.normal(0, 2.6, cw.shape))
    chan = np.zeros((frames, code.n))
    for j in range(e):
        chan[:, code.pattern[j % code.n]] += llr[:, j]
    ok = []
    for size in (1, 8):
        info, pm = km.float_scl_decode(chan, code, size)
        found, got, _ = crc_select(code, info, pm, [7])
        ok.append((found & (got == payload).all(axis=1)).sum())
    assert ok[1] > ok[0]


def test_pdcch_syndrome_seed_for_40_bits():
    assert syndrome_seed(40, True) == 0x2F11FD
