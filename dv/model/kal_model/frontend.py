import numpy as np

from .construction import RM_PUNCTURE, RM_REPEAT, RM_SHORTEN

CCE_LLRS = 108
GOLD_NC = 1600
MAG_MAX = 127
NMAG_MAX = 31

READ_OK = 0
READ_ALL_ZERO = 1
READ_ERASED = 2

RECIP = np.array([(2 * (1 << 21) + (129 + 2 * f)) // (2 * (129 + 2 * f)) for f in range(64)], dtype=np.int64)


def gold_sequence(c_init, length, offset=0):
    total = GOLD_NC + offset + length
    x1 = np.zeros(total + 31, dtype=np.uint8)
    x2 = np.zeros(total + 31, dtype=np.uint8)
    x1[0] = 1
    for i in range(31):
        x2[i] = (c_init >> i) & 1
    for i in range(total):
        x1[i + 31] = x1[i + 3] ^ x1[i]
        x2[i + 31] = x2[i + 3] ^ x2[i + 2] ^ x2[i + 1] ^ x2[i]
    start = GOLD_NC + offset
    return (x1[start:start + length] ^ x2[start:start + length]).astype(np.int64)


def pdcch_c_init(n_rnti, n_id):
    return (n_rnti * (1 << 16) + n_id) % (1 << 31)


def pbch_offset(ssb_index, l_max):
    v = ssb_index & (3 if l_max == 4 else 7)
    return v * 864


def port_saturate(port):
    """Two's-complement port LLRs to the signed value of the bank's sign-magnitude word."""
    return np.maximum(np.asarray(port, dtype=np.int64), -127)


def cce_sums(bank):
    """Per-CCE 14-bit magnitude sums of a (..., cces, 108) array of saturated LLRs."""
    return np.abs(bank).sum(axis=-1)


def leading_one(value):
    value = np.asarray(value, dtype=np.int64)
    e = np.zeros(value.shape, dtype=np.int64)
    for bit in range(18):
        e = np.where((value >> bit) > 0, bit, e)
    return e


def candidate_readout(cand, e_len, erase_thr=0, norm_target=8):
    """Normalized read-out of a (..., AL, 108) candidate. Returns (status, llrs of length e_len)."""
    cand = np.asarray(cand, dtype=np.int64)
    sums = cce_sums(cand)
    erased = sums < erase_thr
    all_zero = (sums == 0).all(axis=-1)
    all_erased = erased.all(axis=-1)
    status = np.where(all_zero, READ_ALL_ZERO, np.where(all_erased, READ_ERASED, READ_OK))

    s = np.where(erased, 0, sums).sum(axis=-1)
    c = (~erased).sum(axis=-1)
    t = norm_target * CCE_LLRS * c
    s_safe = np.maximum(s, 1)
    e = leading_one(s_safe)
    f = ((s_safe * 64) >> e) - 64
    m = (t * RECIP[f]) >> 12
    sh = e + 2

    mag = np.abs(cand)
    out_mag = np.minimum(NMAG_MAX, (mag * m[..., None, None] + (1 << (sh - 1))[..., None, None]) >> sh[..., None, None])
    out_mag = np.where(erased[..., None], 0, out_mag)
    out = np.where(cand < 0, -out_mag, out_mag)
    flat = out.reshape(out.shape[:-2] + (-1,))
    return status, flat[..., :e_len]


def descramble(llr, sequence):
    return np.where(np.asarray(sequence) == 1, -llr, llr)


def sat_add(a, b):
    return np.clip(a + b, -MAG_MAX, MAG_MAX)


def rate_recover(llr, code):
    """Channel LLRs d (length N) from E received LLRs, and the nonzero count."""
    llr = np.asarray(llr, dtype=np.int64)
    n, e = code.n, code.e
    shape = llr.shape[:-1]
    y = np.zeros(shape + (n,), dtype=np.int64)
    shortened = np.zeros(n, dtype=bool)
    if code.rm_mode == RM_REPEAT:
        y[..., :] = llr[..., :n]
        for k in range(n, e):
            y[..., k % n] = sat_add(y[..., k % n], llr[..., k])
    elif code.rm_mode == RM_PUNCTURE:
        y[..., n - e:] = llr
    else:
        y[..., :e] = llr
        y[..., e:] = MAG_MAX
        shortened[e:] = True
    d = np.zeros_like(y)
    d[..., code.pattern] = y
    nz = ((y != 0) & ~shortened).sum(axis=-1)
    return d, nz


def nonzero_count(llr, code):
    return rate_recover(llr, code)[1]


def attempt_channel(port, code, scramble, erase_thr=1, norm_target=8):
    """Port LLRs of a batch of candidates (B, AL, 108) to channel LLRs.

    Returns the read-out status (READ_OK, READ_ALL_ZERO or READ_ERASED, the last also for NZ < K) and the
    channel LLRs (B, N).
    """
    status, llr = candidate_readout(port_saturate(port), code.e, erase_thr, norm_target)
    chan, nz = rate_recover(descramble(llr, scramble), code)
    status = np.where((status == READ_OK) & (nz < code.k), READ_ERASED, status)
    return status, chan
