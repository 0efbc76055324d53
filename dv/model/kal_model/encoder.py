import numpy as np

from .construction import MODE_PBCH, MODE_PDCCH, RM_PUNCTURE, RM_REPEAT, build_code
from .crc import dci_crc_attach, pbch_crc_attach, uci_crc_attach


def polar_encode(u):
    x = np.array(u, dtype=np.int64) & 1
    n = x.shape[-1]
    h = 1
    while h < n:
        view = x.reshape(x.shape[:-1] + (n // (2 * h), 2, h))
        view[..., 0, :] ^= view[..., 1, :]
        h *= 2
    return x


def place_bits(code, c):
    """u vector for the decode-side construction (no PC bits)."""
    c = np.asarray(c, dtype=np.int64)
    u = np.zeros(c.shape[:-1] + (code.n,), dtype=np.int64)
    u[..., code.info_pos] = c[..., code.crc_idx]
    return u


def rate_match(x, code):
    y = np.asarray(x)[..., code.pattern]
    n, e = code.n, code.e
    if code.rm_mode == RM_REPEAT:
        return y[..., np.arange(e) % n]
    if code.rm_mode == RM_PUNCTURE:
        return y[..., n - e:]
    return y[..., :e]


def channel_interleave(e_bits):
    e_bits = np.asarray(e_bits)
    length = e_bits.shape[-1]
    t = 0
    while t * (t + 1) // 2 < length:
        t += 1
    grid = -np.ones((t, t), dtype=np.int64)
    k = 0
    for i in range(t):
        for j in range(t - i):
            if k < length:
                grid[i, j] = k
            k += 1
    order = [grid[i, j] for j in range(t) for i in range(t - j) if grid[i, j] >= 0]
    return e_bits[..., np.array(order, dtype=np.int64)]


def encode_dci(payload, rnti, e, n=None):
    code = build_code(len(payload), e, MODE_PDCCH, n=n)
    c = dci_crc_attach(payload, rnti)
    return code, rate_match(polar_encode(place_bits(code, c)), code)


def encode_pbch_bits(scrambled_payload):
    """38.212 clause 7.1.3 onwards for the 32-bit payload after clause 7.1.2."""
    code = build_code(32, 864, MODE_PBCH, n=512)
    c = pbch_crc_attach(scrambled_payload)
    return code, rate_match(polar_encode(place_bits(code, c)), code)


def uci_pc_counts(a, e):
    if 12 <= a <= 19:
        k = a + 6
        return 3, (1 if e - k + 3 > 192 else 0)
    return 0, 0


def encode_uci(payload, e, n=None):
    payload = np.asarray(payload, dtype=np.int64)
    a = len(payload)
    if a < 12 or a >= 1013 or (a >= 360 and e >= 1088):
        raise ValueError("UCI size outside the single-segment polar range")
    n_pc, n_pc_wm = uci_pc_counts(a, e)
    c = uci_crc_attach(payload)
    code = build_code(a, e, mode=None, n=n, k=len(c), uplink=True, n_pc=n_pc, n_pc_wm=n_pc_wm)

    u = np.zeros(code.n, dtype=np.int64)
    shift = [0] * 5
    k = 0
    for index in range(code.n):
        shift = shift[1:] + shift[:1]
        if code.frozen[index] and not code.pc[index]:
            continue
        if code.pc[index]:
            u[index] = shift[0]
        else:
            u[index] = c[k]
            k += 1
            shift[0] ^= u[index]
    return code, channel_interleave(rate_match(polar_encode(u), code))
