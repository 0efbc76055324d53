from typing import NamedTuple

import numpy as np

from .construction import MODE_PBCH, MODE_PDCCH, RM_PUNCTURE, RM_REPEAT, build_code, select_log2_n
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


UCI_A_MIN, UCI_A_MAX, UCI_E_MAX = 12, 1706, 8192
UCI_N_MIN, UCI_N_MAX = 32, 1024


class UciLayout(NamedTuple):
    blocks: int  # C
    k: int  # per block, CRC included, n_PC not
    e: int  # per block
    n: int  # per block
    n_pc: int = 0


def is_power_of_two_in(value, low, high):
    return low <= value <= high and value & (value - 1) == 0


def uci_blocks(a, e):
    return 2 if a >= 1013 or (a >= 360 and e >= 1088) else 1


def uci_layout(a, e, n=0):
    """C and the per-block K, E and N of a UCI job from its A, E and N fields (N = 0 selects N)."""
    if uci_blocks(a, e) == 2:
        k, e_block, n_pc = (a + 1) // 2 + 11, e // 2, 0
    elif a <= 19:
        k, e_block, n_pc = a + 6, e, 3
    else:
        k, e_block, n_pc = a + 11, e, 0
    if not n:
        n = 1 << select_log2_n(e_block, k, 10)
    return UciLayout(uci_blocks(a, e), k, e_block, n, n_pc)


def uci_fields_legal(a, e, n=0):
    """False exactly when the UCI job-level checks make the job MALFORMED."""
    if not UCI_A_MIN <= a <= UCI_A_MAX:
        return False
    layout = uci_layout(a, e, n)
    if layout.blocks == 2:
        e_min, n_min = 2 * layout.k, layout.k
    else:
        e_min = n_min = layout.k + layout.n_pc
    if e < e_min or e > UCI_E_MAX:
        return False
    return n == 0 or (is_power_of_two_in(n, UCI_N_MIN, UCI_N_MAX) and n >= n_min)


def uci_pc_counts(a, e):
    if 12 <= a <= 19:
        k = a + 6
        return 3, (1 if e - k + 3 > 192 else 0)
    return 0, 0


def uci_code_blocks(payload):
    """Payloads of the two code blocks, a filler 0 ahead of an odd payload."""
    payload = np.asarray(payload, dtype=np.int64)
    padded = np.concatenate([np.zeros(len(payload) % 2, dtype=np.int64), payload])
    half = len(padded) // 2
    return padded[:half], padded[half:]


def uci_block_bits(c, code):
    """f_0 to f_(E-1) of one code block from its CRC-attached bits."""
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
    return channel_interleave(rate_match(polar_encode(u), code))


def encode_uci(payload, e, n=None):
    """(code of one block, the E packet bits). For two blocks the code has K_r and E_r."""
    payload = np.asarray(payload, dtype=np.int64)
    a = len(payload)
    if not uci_fields_legal(a, e, n or 0):
        raise ValueError(f"UCI job with A = {a}, E = {e}, N = {n} is malformed")
    layout = uci_layout(a, e, n or 0)

    if layout.blocks == 1:
        n_pc, n_pc_wm = uci_pc_counts(a, e)
        code = build_code(a, e, mode=None, n=layout.n, k=layout.k, uplink=True, n_pc=n_pc, n_pc_wm=n_pc_wm)
        return code, uci_block_bits(uci_crc_attach(payload), code)

    blocks = uci_code_blocks(payload)
    code = build_code(len(blocks[0]), layout.e, mode=None, n=layout.n, k=layout.k, uplink=True)
    coded = [uci_block_bits(uci_crc_attach(block), code) for block in blocks]
    return code, np.concatenate(coded + [np.zeros(e % 2, dtype=np.int64)])
